// Formal harness of hb_port: functional pins of both ports, window flag, enables and dropped
// operations
module fv_port (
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
    mem_rdata
);
  localparam integer AW = 3;
  localparam integer DW = 4;
  localparam integer STAGES = `FV_STAGES;
  localparam integer RLAT = `FV_RLAT;
  localparam integer POL = `FV_POL;
  localparam integer TWO_PORT = `FV_TWO_PORT;
  localparam integer RTAG_W = 2;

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
  input wire [DW-1:0] mem_rdata;

  wire [DW-1:0] fn_rdata;
  wire mem_ce;
  wire mem_we;
  wire [AW-1:0] mem_addr;
  wire [AW-1:0] mem_waddr;
  wire [DW-1:0] mem_wdata;
  wire [DW-1:0] mem_bmask;
  wire lane_window;
  wire lane_port_err_p;
  wire port_ret_valid;
  wire [DW-1:0] port_ret_rdata;
  wire [DW-1:0] port_ret_expect;
  wire [RTAG_W-1:0] port_ret_rtag;
  wire port_busy;

  hb_port #(
      .AW      (AW),
      .DW      (DW),
      .STAGES  (STAGES),
      .RLAT    (RLAT),
      .CE_POL  (POL),
      .WE_POL  (POL),
      .MASK_POL(1 - POL),
      .RTAG_W  (RTAG_W),
      .TWO_PORT(TWO_PORT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .agen_valid_s1(agen_valid_s1),
      .agen_rd_s1(agen_rd_s1),
      .agen_wr_s1(agen_wr_s1),
      .agen_cw_s1(agen_cw_s1),
      .agen_addr_s1(agen_addr_s1),
      .agen_waddr_s1(agen_waddr_s1),
      .agen_rtag_s1(agen_rtag_s1),
      .dgen_data_s1(dgen_data_s1),
      .dgen_wdata_s1(dgen_wdata_s1),
      .sched_por_tm(sched_por_tm),
      .own_req(own_req),
      .own_gnt(own_gnt),
      .fn_ce(fn_ce),
      .fn_we(fn_we),
      .fn_addr(fn_addr),
      .fn_waddr(fn_waddr),
      .fn_wdata(fn_wdata),
      .fn_bmask(fn_bmask),
      .fn_rdata(fn_rdata),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_waddr(mem_waddr),
      .mem_wdata(mem_wdata),
      .mem_bmask(mem_bmask),
      .mem_rdata(mem_rdata),
      .lane_window(lane_window),
      .lane_port_err_p(lane_port_err_p),
      .port_ret_valid(port_ret_valid),
      .port_ret_rdata(port_ret_rdata),
      .port_ret_expect(port_ret_expect),
      .port_ret_rtag(port_ret_rtag),
      .port_busy(port_busy)
  );

  // Reset in the first step, free after it. The scheduler's power-on flag is low in reset.
  reg fv_first = 1'b1;
  always @(posedge clk) fv_first <= 1'b0;
  always @(*) begin
    if (fv_first) assume (!rst_n);
    if (!rst_n) assume (!sched_por_tm);
  end

  wire fv_test = sched_por_tm || lane_window;

  // Operations on their way to the pins, and reads taken at the pins on their way back
  reg [STAGES:0] fv_op_q;
  reg [STAGES:0] fv_rd_q;
  reg [STAGES:0] fv_wr_q;
  reg [RLAT+STAGES:0] fv_back_q;
  integer index;

  always @(*) begin
    fv_op_q[0] = agen_valid_s1;
    fv_rd_q[0] = agen_valid_s1 && agen_rd_s1;
    fv_wr_q[0] = agen_valid_s1 && (agen_wr_s1 || agen_cw_s1);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 1; index <= STAGES; index = index + 1) begin
        fv_op_q[index] <= 1'b0;
        fv_rd_q[index] <= 1'b0;
        fv_wr_q[index] <= 1'b0;
      end
      fv_back_q[RLAT+STAGES:1] <= {(RLAT + STAGES) {1'b0}};
    end else begin
      for (index = 1; index <= STAGES; index = index + 1) begin
        fv_op_q[index] <= fv_op_q[index-1];
        fv_rd_q[index] <= fv_rd_q[index-1];
        fv_wr_q[index] <= fv_wr_q[index-1];
      end
      fv_back_q[RLAT+STAGES:1] <= fv_back_q[RLAT+STAGES-1:0];
    end
  end

  always @(*) fv_back_q[0] = fv_rd_q[STAGES] && fv_test;

  // Enables that the operation at the pins asks for. A single-port memory is enabled for
  // every operation, a two-port memory's read port for reads only.
  wire fv_read_on = TWO_PORT ? fv_rd_q[STAGES] : fv_op_q[STAGES];
  wire fv_ce = fv_read_on ? (POL != 0) : (POL == 0);
  wire fv_we = fv_wr_q[STAGES] ? (POL != 0) : (POL == 0);

  // Window flag history
  reg fv_window_q;
  reg fv_granted_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_window_q  <= 1'b0;
      fv_granted_q <= 1'b0;
    end else begin
      fv_window_q  <= lane_window;
      fv_granted_q <= own_req && own_gnt;
    end
  end

  always @(posedge clk) begin
    if (!fv_first) begin
      // Functional mode, in reset too
      if (!fv_test) begin
        assert (mem_ce == fn_ce && mem_we == fn_we && mem_addr == fn_addr &&
                mem_wdata == fn_wdata && mem_bmask == fn_bmask);
        if (TWO_PORT) assert (mem_waddr == fn_waddr);
      end
      assert (fn_rdata == mem_rdata);
      if (!rst_n) assert (!lane_window);
    end
    if (rst_n && !fv_first) begin
      // Window protocol
      if (lane_window) assert (own_req);
      if (lane_window && !fv_window_q) assert (fv_granted_q);
      if (fv_window_q && own_req) assert (lane_window);

      // A dropped operation is flagged, and only reads taken in test mode come back
      assert (lane_port_err_p == (fv_op_q[STAGES] && !fv_test));
      assert (port_ret_valid == fv_back_q[RLAT+STAGES]);

      // In test mode both enables follow the operation at the pins
      if (fv_test) assert (mem_ce == fv_ce && mem_we == fv_we);
    end
  end

endmodule
