// Repair chain invariants: one control at a time, the shift counts and the cycle bound
module hb_rchain_chk (
    clk,
    rst_n,
    sched_chain_start_p,
    fuse_tab_valid,
    fuse_tab_target,
    rep_shift,
    rep_update,
    rep_capture,
    rchain_busy,
    rchain_done_p,
    rchain_err_p,
    rep_sdi_first
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int S = HB_SPARE_ROWS + HB_SPARE_COLS;
  localparam int NE = HB_NMEM * S;
  localparam int TW = HB_TARGET_W;

  input wire clk;
  input wire rst_n;
  input wire sched_chain_start_p;
  input wire [NE-1:0] fuse_tab_valid;
  input wire [NE*TW-1:0] fuse_tab_target;
  input wire rep_shift;
  input wire rep_update;
  input wire rep_capture;
  input wire rep_sdi_first;
  input wire rchain_busy;
  input wire rchain_done_p;
  input wire rchain_err_p;

  function automatic int chain_length();
    int length = 0;
    for (int mem = 0; mem < HB_NMEM; mem++) begin
      length += HB_SPARE_ROWS * (int'(HB_MEM_RAW[16*mem+:16]) + 1);
      length += HB_SPARE_COLS * (int'(HB_MEM_BW[16*mem+:16]) + 1);
    end
    return length;
  endfunction

  localparam int LEN = chain_length();

  // Progress of the current broadcast
  int shifts;
  int cycles;
  int updates;
  int captures;
  bit err_seen;
  bit active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifts   <= 0;
      cycles   <= 0;
      updates  <= 0;
      captures <= 0;
      err_seen <= 1'b0;
      active   <= 1'b0;
    end else if (sched_chain_start_p) begin
      shifts   <= 0;
      cycles   <= 1;
      updates  <= 0;
      captures <= 0;
      err_seen <= 1'b0;
      active   <= 1'b1;
    end else begin
      if (rep_shift) shifts <= shifts + 1;
      else if (rep_update || rep_capture) shifts <= 0;
      if (active) cycles <= cycles + 1;
      if (rchain_done_p) active <= 1'b0;
      if (rep_update) updates <= updates + 1;
      if (rep_capture) captures <= captures + 1;
      if (rchain_err_p) err_seen <= 1'b1;
    end
  end

  // Previous cycle
  // The table is compared against a plain copy, because the simulator samples a wide
  // vector under $stable far more slowly than it compares two of them.
  logic update_q;
  logic busy_past;
  logic [NE-1:0] valid_past;
  logic [NE*TW-1:0] target_past;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) update_q <= 1'b0;
    else update_q <= rep_update;
  end

  always @(posedge clk) begin
    busy_past   <= rchain_busy;
    valid_past  <= fuse_tab_valid;
    target_past <= fuse_tab_target;
  end

  // Rules
  localparam int RULES = 12;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    CONTROLS_ONEHOT,
    CONTROLS_BUSY,
    START_IDLE,
    UPDATE_AFTER_SHIFT,
    CAPTURE_AFTER_UPDATE,
    DONE_COUNTS,
    DONE_IN_TIME,
    BUSY_IN_TIME,
    ERR_ONCE,
    TABLE_STABLE,
    SDI_WITH_SHIFT,
    DONE_IDLE
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // Exactly one of the three controls, or none
    broken[CONTROLS_ONEHOT] = !$onehot0({rep_shift, rep_update, rep_capture});
    broken[CONTROLS_BUSY] = (rep_shift || rep_update || rep_capture) && !rchain_busy;
    broken[START_IDLE] = sched_chain_start_p && rchain_busy;
    broken[SDI_WITH_SHIFT] = rep_sdi_first && !rep_shift;
    broken[DONE_IDLE] = rchain_done_p && rchain_busy;

    // One full shift, one update, one capture, one full shift
    broken[UPDATE_AFTER_SHIFT] = rep_update && !(shifts == LEN && updates == 0);
    broken[CAPTURE_AFTER_UPDATE] = update_q && !rep_capture;
    broken[DONE_COUNTS] = rchain_done_p && !(shifts == LEN && updates == 1 && captures == 1);
    broken[DONE_IN_TIME] = rchain_done_p && cycles > 2 * LEN + 16;
    broken[BUSY_IN_TIME] = active && cycles > 2 * LEN + 16;
    broken[ERR_ONCE] = rchain_err_p && err_seen;

    // The table holds still while it is broadcast
    broken[TABLE_STABLE] = rchain_busy && busy_past &&
        (fuse_tab_valid != valid_past || fuse_tab_target != target_past);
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

  a_rules :
  assert property (@(posedge clk) disable iff (!rst_n) broken == '0)
  else $error("hb_rchain_chk: broken:%s", rule_names($sampled(broken)));

endmodule
