// In-field manager invariants: requests only over a low grant and only while the manager
// holds the engine, engine commands only inside the claim, release within its bound
module hb_safe_chk (
    clk,
    rst_n,
    own_gnt,
    safe_req,
    safe_claim,
    sched_safe_grant_p,
    safe_seq_start_p,
    safe_seq_abort,
    safe_check_p,
    safe_restore_p,
    mem_q,
    window_q,
    gnt_q,
    in_window,
    check_first,
    check_second,
    sig_word_q,
    sig_q,
    safe_check_mask,
    lane_window,
    acc_safe_gnt_to
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire [HB_NMEM-1:0] own_gnt;
  input wire [HB_NMEM-1:0] safe_req;
  input wire safe_claim;
  input wire sched_safe_grant_p;
  input wire safe_seq_start_p;
  input wire safe_seq_abort;
  input wire safe_check_p;
  input wire safe_restore_p;
  input wire [HB_NMEM-1:0] mem_q;
  input wire window_q;
  input wire gnt_q;
  input wire in_window;
  input wire check_first;
  input wire check_second;
  input wire [HB_MISR_W-1:0] sig_word_q;
  input wire [HB_MISR_W-1:0] sig_q;
  input wire [HB_MISR_W-1:0] safe_check_mask;
  input wire [HB_NMEM-1:0] lane_window;
  input wire [15:0] acc_safe_gnt_to;

  // The engine is held from the granted claim until the claim falls
  reg held_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else if (sched_safe_grant_p) held_q <= 1'b1;
    else if (!safe_claim) held_q <= 1'b0;
  end

  // Release bound: 2N+64 cycles for the N words of the memory
  integer depth;
  integer mem_index;
  always @(*) begin
    depth = 0;
    for (mem_index = 0; mem_index < HB_NMEM; mem_index = mem_index + 1) begin
      if (mem_q[mem_index]) depth = {16'd0, HB_MEM_DEPTH[16*mem_index+:16]};
    end
  end

  reg releasing_q;
  integer release_cycles_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      releasing_q <= 1'b0;
      release_cycles_q <= 0;
    end else if (safe_req == {HB_NMEM{1'b0}}) begin
      releasing_q <= 1'b0;
      release_cycles_q <= 0;
    end else if (releasing_q || (in_window && window_q && !gnt_q)) begin
      releasing_q <= 1'b1;
      release_cycles_q <= release_cycles_q + 1;
    end
  end

  // Cycles since the request rose while no grant has been seen, against the timeout taken
  // with the grant of the claim
  reg [15:0] gnt_to_q;
  reg waiting_q;
  integer wait_q;
  reg [HB_NMEM-1:0] req_past;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_to_q <= 16'd0;
      waiting_q <= 1'b0;
      wait_q <= 0;
      req_past <= {HB_NMEM{1'b0}};
    end else begin
      req_past <= safe_req;
      if (sched_safe_grant_p) gnt_to_q <= acc_safe_gnt_to;
      if (safe_req == {HB_NMEM{1'b0}}) begin
        waiting_q <= 1'b0;
        wait_q <= 0;
      end else if (req_past == {HB_NMEM{1'b0}}) begin
        waiting_q <= (own_gnt & safe_req) == {HB_NMEM{1'b0}};
        wait_q <= 1;
      end else if (waiting_q) begin
        waiting_q <= (own_gnt & safe_req) == {HB_NMEM{1'b0}};
        wait_q <= wait_q + 1;
      end
    end
  end

  // Self-check signatures: d1, then d1 with the check bit flipped, each entered from zero,
  // which leaves the word itself in the register
  reg [HB_MISR_W-1:0] check_word_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_word_q <= {HB_MISR_W{1'b0}};
    else if (check_first) check_word_q <= sig_word_q;
  end

  // Earlier cycles, never reset, as $past gives them
  logic [  HB_NMEM-1:0] req_d1;
  logic [  HB_NMEM-1:0] gnt_d1;
  logic [  HB_NMEM-1:0] gnt_d2;
  logic [  HB_NMEM-1:0] window_d1;
  logic [  HB_NMEM-1:0] window_d2;
  logic [HB_MISR_W-1:0] sig_word_d1;
  logic [HB_MISR_W-1:0] check_word_d1;
  logic [HB_MISR_W-1:0] check_mask_d1;

  always @(posedge clk) begin
    req_d1 <= safe_req;
    gnt_d1 <= own_gnt;
    gnt_d2 <= gnt_d1;
    window_d1 <= lane_window;
    window_d2 <= window_d1;
    sig_word_d1 <= sig_word_q;
    check_word_d1 <= check_word_q;
    check_mask_d1 <= safe_check_mask;
  end

  // A check word taken in the cycle before. A reset drops it, as it drops the attempt.
  logic check_first_d1;
  logic check_second_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_first_d1  <= 1'b0;
      check_second_d1 <= 1'b0;
    end else begin
      check_first_d1  <= check_first;
      check_second_d1 <= check_second;
    end
  end

  // Rules
  localparam int RULES = 11;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    a_commands_held,
    a_req_held,
    a_req_one_memory,
    a_req_after_gnt_low,
    a_check_first_from_zero,
    a_check_second_from_zero,
    a_req_one_hot,
    a_command_in_window,
    a_gnt_timeout_late,
    a_gnt_timeout_early,
    a_release_bound
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;

    // One client: every engine command of the manager lies inside its granted claim
    broken[a_commands_held] = (safe_seq_start_p || safe_seq_abort || safe_check_p ||
        safe_restore_p) && !held_q;
    broken[a_req_held] = safe_req != {HB_NMEM{1'b0}} && !held_q;
    broken[a_req_one_memory] = (safe_req & ~mem_q) != {HB_NMEM{1'b0}};
    broken[a_req_one_hot] = !$onehot0(safe_req);

    // A window never opens on a stale grant: the request rises only over a low grant
    broken[a_req_after_gnt_low] = (safe_req & ~req_d1 & gnt_d1) != {HB_NMEM{1'b0}};

    broken[a_check_first_from_zero] = check_first_d1 && sig_q != sig_word_d1;
    broken[a_check_second_from_zero] = check_second_d1 && sig_q != (check_word_d1 ^ check_mask_d1);

    // A check or march starts only on a window that a high grant over the request opened
    broken[a_command_in_window] = (safe_seq_start_p || safe_check_p) &&
        (req_d1 & gnt_d2 & window_d2) == {HB_NMEM{1'b0}};

    // Without a grant the request falls between SAFE_GNT_TO and SAFE_GNT_TO + 4 cycles after
    // it rose
    broken[a_gnt_timeout_late] = waiting_q && wait_q > {16'd0, gnt_to_q} + 4;
    broken[a_gnt_timeout_early] = waiting_q && (req_past & ~safe_req) != {HB_NMEM{1'b0}} &&
        wait_q < {16'd0, gnt_to_q};

    broken[a_release_bound] = releasing_q && release_cycles_q > 2 * depth + 64;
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
  else $error("hb_safe_chk: broken:%s", rule_names($sampled(broken)));

endmodule
