// Invariants of the diagnosis log
module hb_log_chk (
    clk,
    rst_n,
    sched_clr_p,
    log_act_q,
    lane_take,
    rec_fail_s2,
    slot_valid_q,
    log_count_q,
    log_next_q,
    log_write,
    free_req_q,
    free_hot,
    log_wait_q,
    log_err_q,
    acc_win_wr,
    acc_win_addr,
    acc_win_strb0
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_clr_p;
  input wire [HB_NMEM-1:0] log_act_q;
  input wire [HB_NMEM-1:0] lane_take;
  input wire rec_fail_s2;
  input wire [HB_LOG_DEPTH-1:0] slot_valid_q;
  input wire [HB_LS_COUNT_W-1:0] log_count_q;
  input wire [HB_LOG_SEQ_W-1:0] log_next_q;
  input wire log_write;
  input wire free_req_q;
  input wire [HB_LOG_DEPTH-1:0] free_hot;
  input wire log_wait_q;
  input wire log_err_q;
  input wire acc_win_wr;
  input wire [HB_REG_AW-1:0] acc_win_addr;
  input wire acc_win_strb0;

  // Previous cycle, and a freed slot two cycles back
  logic clr_past;
  logic write_past;
  logic free_none_past;
  logic full_past;
  logic [HB_LOG_SEQ_W-1:0] next_past;
  logic [1:0] freed_q;

  always @(posedge clk) begin
    clr_past <= sched_clr_p;
    write_past <= log_write;
    free_none_past <= free_req_q && free_hot == '0;
    full_past <= &slot_valid_q;
    next_past <= log_next_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) freed_q <= 2'b00;
    else freed_q <= {freed_q[0], free_hot != '0};
  end

  // LOG_FREE writes on the window bus, one and two cycles back. A write during reset does
  // not count, so an error pulse right after rst_n has no write to follow.
  logic [1:0] free_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_write_q <= 2'b00;
    else
      free_write_q <= {
        free_write_q[0], acc_win_wr && acc_win_addr == HB_REG_LOG_FREE && acc_win_strb0
      };
  end

  // Rules
  localparam int RULES = 10;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    SLOT_FOR_RECORD,
    ONE_SESSION_LANE,
    ONE_RECORD,
    COUNT_VALID,
    NEXT_STEPS,
    FREE_ONE,
    ERR_FROM_FREE,
    ERR_FROM_WRITE,
    WAIT_FULL,
    WAIT_FALLS
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // No fail is dropped
    broken[SLOT_FOR_RECORD] = rec_fail_s2 && !sched_clr_p && !log_write;
    broken[ONE_SESSION_LANE] = !$onehot0(log_act_q);
    broken[ONE_RECORD] = !$onehot0(lane_take);

    // Bookkeeping
    broken[COUNT_VALID] = int'(log_count_q) != $countones(slot_valid_q);
    broken[NEXT_STEPS] = !clr_past && log_next_q != next_past + HB_LOG_SEQ_W'(write_past);
    broken[FREE_ONE] = !($onehot0(free_hot) && (free_req_q || free_hot == '0));
    broken[ERR_FROM_FREE] = log_err_q && !free_none_past;
    broken[ERR_FROM_WRITE] = log_err_q && !free_write_q[1];
    broken[WAIT_FULL] = log_wait_q && !full_past;

    // A held lane has no read in flight, so a freed slot stays free long enough for LOG_WAIT
    // to fall
    broken[WAIT_FALLS] = freed_q[1] && log_wait_q;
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

  // SLOT_FOR_RECORD means a failing record found every slot valid
  a_rules :
  assert property (@(posedge clk) disable iff (!rst_n) broken == '0)
  else $error("hb_log_chk: broken:%s", rule_names($sampled(broken)));

endmodule
