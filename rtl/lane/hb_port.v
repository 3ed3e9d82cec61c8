// Memory port of one lane. Issued operations pass STAGES registers toward the memory and
// are muxed onto the pins while the lane is in test mode. Read data comes back through the
// same number of registers with the expected word kept beside it. Outside test mode the pins
// are a plain combinational copy of the functional master, and any BIST operation that
// arrives then is dropped and flagged. On a two-port register file the chip enable and
// address belong to the read port, and the write port takes its own address and data.
module hb_port (
    clk,
    rst_n,
    agen_valid_s1,
    agen_rd_s1,
    agen_wr_s1,
    agen_cw_s1,
    agen_addr_s1,
    agen_waddr_s1,
    agen_rtag_s1,
    dgen_data_s1,
    dgen_wdata_s1,
    sched_por_tm,
    own_req,
    own_gnt,
    fn_ce,
    fn_we,
    fn_addr,
    fn_waddr,
    fn_wdata,
    fn_bmask,
    fn_rdata,
    mem_ce,
    mem_we,
    mem_addr,
    mem_waddr,
    mem_wdata,
    mem_bmask,
    mem_rdata,
    lane_window,
    lane_port_err_p,
    port_ret_valid,
    port_ret_rdata,
    port_ret_expect,
    port_ret_rtag,
    port_busy
);
  parameter integer AW = 6;
  parameter integer DW = 8;
  parameter integer STAGES = 0;
  parameter integer RLAT = 1;
  parameter integer CE_POL = 1;
  parameter integer WE_POL = 1;
  parameter integer MASK_POL = 1;
  parameter integer RTAG_W = 1;
  parameter integer TWO_PORT = 0;

  localparam CE_ACTIVE = (CE_POL != 0);
  localparam WE_ACTIVE = (WE_POL != 0);
  localparam MASK_ACTIVE = (MASK_POL != 0);

  // Operation word toward the memory: {valid, rd, wr, cw, write address and data of a
  // two-port memory, read tag, addr, data}
  localparam integer WPORT_W = (TWO_PORT != 0) ? AW + DW : 0;
  localparam integer OP_W = 4 + WPORT_W + RTAG_W + AW + DW;
  localparam integer OP_VALID = OP_W - 1;
  localparam integer OP_RD = OP_W - 2;
  localparam integer OP_WR = OP_W - 3;
  localparam integer OP_CW = OP_W - 4;

  // Read in flight: {rd, read tag, expected}, and on the way back {rd, read tag, expected,
  // rdata}
  localparam integer LAT_W = 1 + RTAG_W + DW;
  localparam integer RET_W = 1 + RTAG_W + 2 * DW;

  input wire clk;
  input wire rst_n;
  input wire agen_valid_s1;
  input wire agen_rd_s1;
  input wire agen_wr_s1;
  input wire agen_cw_s1;
  input wire [AW-1:0] agen_addr_s1;
  input wire [AW-1:0] agen_waddr_s1;
  input wire [RTAG_W-1:0] agen_rtag_s1;
  input wire [DW-1:0] dgen_data_s1;
  input wire [DW-1:0] dgen_wdata_s1;
  input wire sched_por_tm;
  input wire own_req;
  input wire own_gnt;
  input wire fn_ce;
  input wire fn_we;
  input wire [AW-1:0] fn_addr;
  input wire [AW-1:0] fn_waddr;
  input wire [DW-1:0] fn_wdata;
  input wire [DW-1:0] fn_bmask;
  output wire [DW-1:0] fn_rdata;
  output wire mem_ce;
  output wire mem_we;
  output wire [AW-1:0] mem_addr;
  output wire [AW-1:0] mem_waddr;
  output wire [DW-1:0] mem_wdata;
  output wire [DW-1:0] mem_bmask;
  input wire [DW-1:0] mem_rdata;
  output wire lane_window;
  output wire lane_port_err_p;
  output wire port_ret_valid;
  output wire [DW-1:0] port_ret_rdata;
  output wire [DW-1:0] port_ret_expect;
  output wire [RTAG_W-1:0] port_ret_rtag;
  output wire port_busy;

  // Window flag
  reg port_window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_window_q <= 1'b0;
    else port_window_q <= own_req && (port_window_q || own_gnt);
  end

  // The flag falls in the cycle own_req drops, because the owner may drive the memory in
  // that same cycle.
  assign lane_window = port_window_q && own_req;
  wire port_tm = sched_por_tm || lane_window;

  // Stages toward the memory
  wire [(STAGES+1)*OP_W-1:0] out_chain;
  wire [OP_W-1:0] pin_op = out_chain[STAGES*OP_W+:OP_W];
  wire [STAGES:0] out_valid;

  assign out_valid[0] = 1'b0;

  genvar stage;
  generate
    if (TWO_PORT != 0) begin : g_op_two
      assign out_chain[0+:OP_W] = {
        agen_valid_s1,
        agen_rd_s1,
        agen_wr_s1,
        agen_cw_s1,
        agen_waddr_s1,
        dgen_wdata_s1,
        agen_rtag_s1,
        agen_addr_s1,
        dgen_data_s1
      };
    end else begin : g_op_one
      wire op_unused = ^{agen_waddr_s1, dgen_wdata_s1};
      assign out_chain[0+:OP_W] = {
        agen_valid_s1, agen_rd_s1, agen_wr_s1, agen_cw_s1, agen_rtag_s1, agen_addr_s1, dgen_data_s1
      };
    end

    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_out
      reg [OP_W-1:0] op_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) op_q <= {OP_W{1'b0}};
        else op_q <= out_chain[stage*OP_W+:OP_W];
      end
      assign out_chain[(stage+1)*OP_W+:OP_W] = op_q;
      assign out_valid[stage+1] = op_q[OP_VALID];
    end
  endgenerate

  // Pins
  wire pin_valid = pin_op[OP_VALID];
  wire pin_cw = pin_op[OP_CW];
  wire pin_write = pin_op[OP_WR] || pin_cw;
  wire [AW-1:0] pin_addr = pin_op[DW+:AW];
  wire [DW-1:0] pin_data = pin_op[0+:DW];
  wire [RTAG_W-1:0] pin_rtag = pin_op[DW+AW+:RTAG_W];
  wire pin_ce_on;
  wire [DW-1:0] pin_wdata;

  // Write port of a two-port memory
  generate
    if (TWO_PORT != 0) begin : g_pins_two
      assign pin_ce_on = pin_valid && pin_op[OP_RD];
      wire [AW-1:0] pin_waddr = pin_op[DW+AW+RTAG_W+DW+:AW];
      assign pin_wdata = pin_op[DW+AW+RTAG_W+:DW];
      assign mem_waddr = port_tm ? pin_waddr : fn_waddr;
    end else begin : g_pins_one
      wire fn_waddr_unused = ^fn_waddr;
      assign pin_ce_on = pin_valid;
      assign pin_wdata = pin_data;
      assign mem_waddr = {AW{1'b0}};
    end
  endgenerate

  wire bist_ce = pin_ce_on ? CE_ACTIVE : !CE_ACTIVE;
  wire bist_we = (pin_valid && pin_write) ? WE_ACTIVE : !WE_ACTIVE;
  wire [DW-1:0] bist_wdata = pin_cw ? ~mem_rdata : pin_wdata;

  assign mem_ce = port_tm ? bist_ce : fn_ce;
  assign mem_we = port_tm ? bist_we : fn_we;
  assign mem_addr = port_tm ? pin_addr : fn_addr;
  assign mem_wdata = port_tm ? bist_wdata : fn_wdata;
  assign mem_bmask = port_tm ? {DW{MASK_ACTIVE}} : fn_bmask;
  assign fn_rdata = mem_rdata;
  assign lane_port_err_p = pin_valid && !port_tm;

  // Read latency
  wire pin_read = pin_valid && pin_op[OP_RD] && port_tm;
  wire [(RLAT+1)*LAT_W-1:0] lat_chain;
  wire [RLAT:0] lat_valid;

  assign lat_chain[0+:LAT_W] = {pin_read, pin_rtag, pin_data};
  assign lat_valid[0] = 1'b0;

  genvar cycle;
  generate
    for (cycle = 0; cycle < RLAT; cycle = cycle + 1) begin : g_lat
      reg [LAT_W-1:0] read_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) read_q <= {LAT_W{1'b0}};
        else read_q <= lat_chain[cycle*LAT_W+:LAT_W];
      end
      assign lat_chain[(cycle+1)*LAT_W+:LAT_W] = read_q;
      assign lat_valid[cycle+1] = read_q[LAT_W-1];
    end
  endgenerate

  // Return stages
  wire [(STAGES+1)*RET_W-1:0] ret_chain;
  wire [STAGES:0] ret_valid;

  assign ret_chain[0+:RET_W] = {lat_chain[RLAT*LAT_W+:LAT_W], mem_rdata};
  assign ret_valid[0] = 1'b0;

  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_ret
      reg [RET_W-1:0] ret_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) ret_q <= {RET_W{1'b0}};
        else ret_q <= ret_chain[stage*RET_W+:RET_W];
      end
      assign ret_chain[(stage+1)*RET_W+:RET_W] = ret_q;
      assign ret_valid[stage+1] = ret_q[RET_W-1];
    end
  endgenerate

  assign port_ret_valid = ret_chain[STAGES*RET_W+RET_W-1];
  assign port_ret_expect = ret_chain[STAGES*RET_W+DW+:DW];
  assign port_ret_rtag = ret_chain[STAGES*RET_W+2*DW+:RTAG_W];
  assign port_ret_rdata = ret_chain[STAGES*RET_W+:DW];
  assign port_busy = (|out_valid) || (|lat_valid) || (|ret_valid);

endmodule
