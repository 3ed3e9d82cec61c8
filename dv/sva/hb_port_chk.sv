// Memory port invariants: functional pins untouched outside test mode on every port, window
// protocol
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
    pin_wr,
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
    pin_rd,
    port_ret_valid
);
  parameter integer AW = 6;
  parameter integer DW = 8;
  parameter integer CE_POL = 1;
  parameter integer WE_POL = 1;
  parameter integer MASK_POL = 1;
  parameter integer STAGES = 0;
  parameter integer RLAT = 1;
  parameter integer TWO_PORT = 0;

  localparam CE_ACTIVE = (CE_POL != 0);
  localparam WE_ACTIVE = (WE_POL != 0);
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
  input wire pin_wr;
  input wire fn_ce;
  input wire fn_we;
  input wire [AW-1:0] fn_addr;
  input wire [AW-1:0] fn_waddr;
  input wire [DW-1:0] fn_wdata;
  input wire [DW-1:0] fn_bmask;
  input wire [DW-1:0] fn_rdata;
  input wire mem_ce;
  input wire mem_we;
  input wire [AW-1:0] mem_addr;
  input wire [AW-1:0] mem_waddr;
  input wire [DW-1:0] mem_wdata;
  input wire [DW-1:0] mem_bmask;
  input wire [DW-1:0] mem_rdata;
  input wire pin_rd;
  input wire port_ret_valid;

  wire  test_mode = sched_por_tm || lane_window;

  // Enables of a BIST operation at the pins. On a two-port memory the chip enable is the
  // read port's and the write enable the write port's.
  wire  bist_read = pin_valid && (TWO_PORT == 0 || pin_rd);
  wire  bist_write = pin_valid && (pin_wr || pin_cw);
  wire  write_port_copy = TWO_PORT == 0 || mem_waddr === fn_waddr;

  // Previous cycle
  logic window_past;
  logic grant_past;
  logic held_q;

  always @(posedge clk) begin
    window_past <= port_window_q;
    grant_past  <= own_gnt && own_req;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else held_q <= lane_window && own_req;
  end

  // The rules in reset hold once the reset has reached the lane's flops, at a fall of
  // rst_n or at the first clk edge when rst_n starts low. Before that they hold whatever
  // the simulator started them with, so this flag alone starts from a known value.
  logic reset_seen_q;

  initial reset_seen_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // Reads taken at the pins in test mode, on their way back
  localparam int BACK = RLAT + STAGES;
  wire taken = pin_valid && pin_rd && test_mode;
  logic [BACK-1:0] back_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) back_q <= '0;
    else back_q <= BACK'({back_q, taken});
  end

  // Rules, the first four checked in reset too
  localparam int RULES = 12;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    FUNCTIONAL_PINS,
    READ_COPY,
    RESET_FUNCTIONAL,
    WINDOW_NEEDS_REQUEST,
    WINDOW_NEEDS_GRANT,
    WINDOW_HOLDS,
    PORT_ERROR,
    CHIP_ENABLE,
    FULL_MASK,
    COMPLEMENT_WRITE,
    RETURN_FROM_TEST,
    WRITE_ENABLE
  } rule_e;

  localparam logic [RULES-1:0] IN_RESET = RULES'(4'b1111);

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // Functional mode
    broken[FUNCTIONAL_PINS] = !test_mode && !((mem_ce === fn_ce) && (mem_we === fn_we) &&
        (mem_addr === fn_addr) && (mem_wdata === fn_wdata) && (mem_bmask === fn_bmask) &&
        write_port_copy);
    broken[READ_COPY] = fn_rdata !== mem_rdata;
    broken[RESET_FUNCTIONAL] = !rst_n && lane_window;

    // Window protocol
    broken[WINDOW_NEEDS_REQUEST] = lane_window && !own_req;
    broken[WINDOW_NEEDS_GRANT] = port_window_q && !window_past && !grant_past;
    broken[WINDOW_HOLDS] = held_q && !(lane_window || !own_req);

    // Dropped operations and the error pulse
    broken[PORT_ERROR] = lane_port_err_p != (pin_valid && !test_mode);
    broken[RETURN_FROM_TEST] = port_ret_valid != back_q[BACK-1];

    // BIST drive in test mode
    broken[CHIP_ENABLE] = test_mode && mem_ce != (bist_read ? CE_ACTIVE : !CE_ACTIVE);
    broken[WRITE_ENABLE] = test_mode && mem_we != (bist_write ? WE_ACTIVE : !WE_ACTIVE);
    broken[FULL_MASK] = test_mode && mem_bmask != {DW{MASK_ACTIVE}};
    broken[COMPLEMENT_WRITE] = test_mode && pin_valid && pin_cw && mem_wdata != ~mem_rdata;
  end

  function automatic string rule_names(logic [RULES-1:0] rules);
    string names = "";
    rule_e rule;
    for (int index = 0; index < RULES; index++) begin
      rule = rule_e'(index);
      if (rules[index]) names = {names, " ", rule.name()};
    end
    return names;
  endfunction

  a_rules_always :
  assert property (@(posedge clk) reset_seen_q |-> (broken & IN_RESET) == '0)
  else $error("hb_port_chk %m: broken:%s", rule_names($sampled(broken & IN_RESET)));

  a_rules :
  assert property (@(posedge clk) disable iff (!rst_n) (broken & ~IN_RESET) == '0)
  else $error("hb_port_chk %m: broken:%s", rule_names($sampled(broken & ~IN_RESET)));

endmodule
