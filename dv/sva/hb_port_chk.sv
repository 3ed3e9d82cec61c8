// Memory port invariants: functional pins untouched outside test mode, window protocol
module hb_port_chk (
    clk,
    rst_n,
    sched_por_tm,
    own_req,
    own_gnt,
    port_window_q,
    lane_window,
    lane_port_err_p,
    pin_valid,
    pin_cw,
    fn_ce,
    fn_we,
    fn_addr,
    fn_wdata,
    fn_bmask,
    fn_rdata,
    mem_ce,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_bmask,
    mem_rdata
);
  parameter integer AW = 6;
  parameter integer DW = 8;
  parameter integer CE_POL = 1;
  parameter integer MASK_POL = 1;

  localparam CE_ACTIVE = (CE_POL != 0);
  localparam MASK_ACTIVE = (MASK_POL != 0);

  input wire clk;
  input wire rst_n;
  input wire sched_por_tm;
  input wire own_req;
  input wire own_gnt;
  input wire port_window_q;
  input wire lane_window;
  input wire lane_port_err_p;
  input wire pin_valid;
  input wire pin_cw;
  input wire fn_ce;
  input wire fn_we;
  input wire [AW-1:0] fn_addr;
  input wire [DW-1:0] fn_wdata;
  input wire [DW-1:0] fn_bmask;
  input wire [DW-1:0] fn_rdata;
  input wire mem_ce;
  input wire mem_we;
  input wire [AW-1:0] mem_addr;
  input wire [DW-1:0] mem_wdata;
  input wire [DW-1:0] mem_bmask;
  input wire [DW-1:0] mem_rdata;

  wire test_mode = sched_por_tm || lane_window;

  // Functional mode, checked in reset too
  a_functional_pins :
  assert property (@(posedge clk) !test_mode |->
      (mem_ce === fn_ce) && (mem_we === fn_we) && (mem_addr === fn_addr) &&
      (mem_wdata === fn_wdata) && (mem_bmask === fn_bmask));

  a_read_copy :
  assert property (@(posedge clk) fn_rdata === mem_rdata);

  a_reset_functional :
  assert property (@(posedge clk) !rst_n |-> !lane_window);

  // Window protocol
  a_window_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      port_window_q
  ) |-> $past(
      own_gnt && own_req
  ));

  a_window_needs_request :
  assert property (@(posedge clk) lane_window |-> own_req);

  a_window_holds :
  assert property (@(posedge clk) disable iff (!rst_n) lane_window && own_req |=>
      lane_window || !own_req);

  // Dropped operations and the error pulse
  a_port_error :
  assert property (@(posedge clk) disable iff (!rst_n) lane_port_err_p == (pin_valid && !test_mode));

  // BIST drive in test mode
  a_chip_enable :
  assert property (@(posedge clk) disable iff (!rst_n) test_mode |->
      (mem_ce == (pin_valid ? CE_ACTIVE : !CE_ACTIVE)));

  a_full_mask :
  assert property (@(posedge clk) disable iff (!rst_n) test_mode |-> (mem_bmask == {DW{MASK_ACTIVE}}));

  a_complement_write :
  assert property (@(posedge clk) disable iff (!rst_n) test_mode && pin_valid && pin_cw |->
      (mem_wdata == ~mem_rdata));

endmodule
