// In-field manager. A period counter makes a test due, and the test claims the engine from
// hb_sched, takes the next memory of SAFE_MASK through the window protocol, runs the
// comparator self-check and transparent March C- (ALG 11) on it and gives it back. We keep
// the one signature register here and feed it from the active lane's read words, which
// arrive through two register stages. An early release stops the sequencer and has the lane
// restore the complemented addresses before the request falls.
module hb_safe (
    clk,
    rst_n,
    acc_safe_ctrl,
    acc_safe_period,
    acc_safe_mask,
    acc_safe_gnt_to,
    sched_ready,
    sched_safe_grant_p,
    sched_req,
    seq_done_p,
    own_gnt,
    lane_window,
    lane_sig_valid,
    lane_sig_data,
    lane_restore_done_p,
    safe_claim,
    safe_lane_act,
    safe_seq_start_p,
    safe_seq_abort,
    safe_check_p,
    safe_restore_p,
    safe_check_mask,
    safe_req,
    own_intact,
    safe_err_safe_p,
    safe_err_gnt_p,
    safe_failed_set,
    safe_skipped_set,
    safe_status
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam integer NM = HB_NMEM;
  localparam integer MW = HB_MISR_W;
  localparam integer WORD_W = 14;
  localparam integer TIMEOUT_W = 17;
  localparam integer INDEX_W = 5;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CLAIM = 3'd1;
  localparam [2:0] ST_REQ = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_MARCH = 3'd4;
  localparam [2:0] ST_RESTORE = 3'd5;

  // Transparent March C- elements
  localparam [2:0] EL_PREDICT = 3'd0;
  localparam [2:0] EL_DOWN_FIRST = 3'd3;
  localparam [2:0] EL_DOWN_SECOND = 3'd4;
  localparam [2:0] EL_LAST = 3'd5;
  localparam [2:0] EL_INV_FIRST = 3'd2;

  // Cycles we allow for the last words to reach the signature after the sequencer is done,
  // and for the two self-check words to come back
  localparam [2:0] DRAIN_LAST = 3'd6;
  localparam [4:0] CHECK_WAIT_LAST = 5'd31;

  input wire clk;
  input wire rst_n;
  input wire [31:0] acc_safe_ctrl;
  input wire [31:0] acc_safe_period;
  input wire [NM-1:0] acc_safe_mask;
  input wire [15:0] acc_safe_gnt_to;
  input wire sched_ready;
  input wire sched_safe_grant_p;
  input wire [NM-1:0] sched_req;
  input wire seq_done_p;
  input wire [NM-1:0] own_gnt;
  input wire [NM-1:0] lane_window;
  input wire [NM-1:0] lane_sig_valid;
  input wire [HB_DW_SUM-1:0] lane_sig_data;
  input wire [NM-1:0] lane_restore_done_p;
  output wire safe_claim;
  output wire [NM-1:0] safe_lane_act;
  output wire safe_seq_start_p;
  output wire safe_seq_abort;
  output wire safe_check_p;
  output wire safe_restore_p;
  output wire [MW-1:0] safe_check_mask;
  output wire [NM-1:0] safe_req;
  output wire [NM-1:0] own_intact;
  output wire safe_err_safe_p;
  output wire safe_err_gnt_p;
  output wire [NM-1:0] safe_failed_set;
  output wire [NM-1:0] safe_skipped_set;
  output wire [31:0] safe_status;

  function automatic [MW-1:0] misr_forward;
    input [MW-1:0] state;
    input [MW-1:0] word;
    begin
      misr_forward = {state[MW-2:0], 1'b0} ^ (state[MW-1] ? HB_MISR_POLY : {MW{1'b0}}) ^ word;
    end
  endfunction

  function automatic [MW-1:0] misr_inverse;
    input [MW-1:0] state;
    input [MW-1:0] word;
    reg [MW-1:0] undone;
    reg [MW-1:1] shifted;
    begin
      undone = state ^ word;
      shifted = undone[MW-1:1] ^ (undone[0] ? HB_MISR_POLY[MW-1:1] : {(MW - 1) {1'b0}});
      misr_inverse = {undone[0], shifted};
    end
  endfunction

  // Configuration
  wire cfg_en = acc_safe_ctrl[HB_SAFE_CTRL_EN];
  wire cfg_selfcheck = acc_safe_ctrl[HB_SAFE_CTRL_SELFCHECK];
  wire [HB_SAFE_CTRL_BIT_W-1:0] cfg_bit = acc_safe_ctrl[HB_SAFE_CTRL_BIT_LSB+:HB_SAFE_CTRL_BIT_W];
  wire ctrl_unused = ^{acc_safe_ctrl[31:HB_SAFE_CTRL_BIT_LSB+HB_SAFE_CTRL_BIT_W],
                       acc_safe_ctrl[HB_SAFE_CTRL_BIT_LSB-1:HB_SAFE_CTRL_SELFCHECK+1]};

  reg [2:0] state_q;
  reg [NM-1:0] mem_q;
  reg [INDEX_W-1:0] last_q;
  reg first_test_q;
  reg selfcheck_q;
  reg [HB_SAFE_CTRL_BIT_W-1:0] bit_q;
  reg [15:0] gnt_to_q;

  // Next memory in turn, from the mask of the claim cycle
  reg [NM-1:0] above_last;
  wire [NM-1:0] mask_above = acc_safe_mask & above_last;
  wire [NM-1:0] pick_source = (first_test_q || (mask_above == {NM{1'b0}})) ? acc_safe_mask :
      mask_above;
  reg [NM-1:0] pick_below;
  reg [NM-1:0] pick_lowest;
  reg [INDEX_W-1:0] next_index;
  wire next_any = |acc_safe_mask;

  // The lowest set bit comes from a prefix OR in log2(NM) steps, because an increment
  // across the mask was a carry chain on the path from last_q back to itself.
  always @(*) begin : next_pick
    integer mem_index;
    integer span;
    for (mem_index = 0; mem_index < NM; mem_index = mem_index + 1) begin
      above_last[mem_index] = (mem_index > last_q);
    end
    pick_below = pick_source << 1;
    for (span = 1; span < NM; span = span * 2) begin
      pick_below = pick_below | (pick_below << span);
    end
    pick_lowest = pick_source & ~pick_below;
    next_index  = {INDEX_W{1'b0}};
    for (mem_index = 0; mem_index < NM; mem_index = mem_index + 1) begin
      if (pick_lowest[mem_index]) next_index = next_index | mem_index[INDEX_W-1:0];
    end
  end

  // Memory constants of the claimed memory
  reg [WORD_W-1:0] last_word_q;
  reg [MW-1:0] width_mask_q;
  reg [MW-1:0] check_mask_q;
  reg [WORD_W-1:0] last_word_d;
  reg [MW-1:0] width_mask_d;
  reg [7:0] width_d;

  always @(*) begin : claimed_constants
    integer mem_index;
    last_word_d  = {WORD_W{1'b0}};
    width_mask_d = {MW{1'b0}};
    width_d      = 8'd0;
    for (mem_index = 0; mem_index < NM; mem_index = mem_index + 1) begin
      if (mem_q[mem_index]) begin
        last_word_d = last_word_d | (HB_MEM_DEPTH[16*mem_index+:WORD_W] - 1'b1);
        width_mask_d = width_mask_d | ~({MW{1'b1}} << HB_MEM_WIDTH[16*mem_index+:8]);
        width_d = width_d | HB_MEM_WIDTH[16*mem_index+:8];
      end
    end
  end

  wire [HB_SAFE_CTRL_BIT_W-1:0] check_bit = ({1'b0, bit_q} < width_d) ? bit_q :
      {HB_SAFE_CTRL_BIT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_q  <= {WORD_W{1'b0}};
      width_mask_q <= {MW{1'b0}};
      check_mask_q <= {MW{1'b0}};
    end else begin
      last_word_q  <= last_word_d;
      width_mask_q <= width_mask_d;
      check_mask_q <= {{(MW - 1) {1'b0}}, 1'b1} << check_bit;
    end
  end

  // Grant and window of the claimed memory
  wire gnt_now = |(own_gnt & mem_q);
  reg  gnt_q;
  reg  window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_q <= 1'b0;
      window_q <= 1'b0;
    end else begin
      gnt_q <= gnt_now;
      window_q <= |(lane_window & mem_q);
    end
  end

  // Read words of the active lane
  reg [MW-1:0] lane_words;
  reg sig_valid_q;
  reg [MW-1:0] sig_word_q;
  reg restore_done_q;

  wire [NM*MW-1:0] lane_words_wide;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < NM; lane_index = lane_index + 1) begin : g_word
      localparam integer DOFF = HB_MEM_DOFF[16*lane_index+:16];
      localparam integer DW = HB_MEM_WIDTH[16*lane_index+:16];
      if (DW < MW) begin : g_pad
        assign lane_words_wide[MW*lane_index+:MW] = {{(MW - DW) {1'b0}}, lane_sig_data[DOFF+:DW]};
      end else begin : g_full
        assign lane_words_wide[MW*lane_index+:MW] = lane_sig_data[DOFF+:MW];
      end
    end
  endgenerate

  // Only the active lane drives its words, so the lanes are simply ORed
  always @(*) begin : lane_word_or
    integer mem_index;
    lane_words = {MW{1'b0}};
    for (mem_index = 0; mem_index < NM; mem_index = mem_index + 1) begin
      lane_words = lane_words | lane_words_wide[MW*mem_index+:MW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_valid_q <= 1'b0;
      sig_word_q <= {MW{1'b0}};
      restore_done_q <= 1'b0;
    end else begin
      sig_valid_q <= |lane_sig_valid;
      sig_word_q <= lane_words;
      restore_done_q <= |(lane_restore_done_p & mem_q);
    end
  end

  // Period counter. It counts the cycles of a period from 1, SAFE_PERIOD is registered, and
  // the counter ends a period on an equal count. A count already past a period that software
  // has just shortened ends it one cycle later through over_q, so no magnitude compare and
  // no 32-bit carry chain sits in front of the counter. The high half counts on the low
  // half's carry.
  reg [15:0] period_low_q;
  reg [15:0] period_high_q;
  reg [31:0] period_value_q;
  reg period_zero_q;
  reg period_over_q;
  wire [31:0] period_count = {period_high_q, period_low_q};
  wire period_end = cfg_en && sched_ready && !period_zero_q &&
      ((period_count == period_value_q) || period_over_q);
  wire period_clear = !cfg_en || period_zero_q || period_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_value_q <= 32'd0;
      period_zero_q  <= 1'b1;
      period_over_q  <= 1'b0;
    end else begin
      period_value_q <= acc_safe_period;
      period_zero_q  <= (acc_safe_period == 32'd0);
      period_over_q  <= !period_clear && (period_count > period_value_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_low_q  <= 16'd1;
      period_high_q <= 16'd0;
    end else if (period_clear) begin
      period_low_q  <= 16'd1;
      period_high_q <= 16'd0;
    end else if (sched_ready) begin
      period_low_q <= period_low_q + 16'd1;
      if (period_low_q == 16'hFFFF) period_high_q <= period_high_q + 16'd1;
    end
  end

  // Test control
  reg req_up_q;
  reg [TIMEOUT_W-1:0] timeout_q;
  reg release_q;
  reg seq_run_q;
  reg seq_ended_q;
  reg [2:0] drain_q;
  reg [1:0] check_words_q;
  reg [4:0] check_wait_q;
  reg alarm_seen_q;
  reg start_p_q;
  reg check_p_q;
  reg restore_p_q;
  reg active_q;
  reg [NM-1:0] req_q;
  reg [NM-1:0] intact_q;
  reg err_gnt_q;
  reg [NM-1:0] skipped_set_q;

  wire granted = (state_q == ST_CLAIM) && sched_safe_grant_p;
  wire timed_out = (timeout_q >= {1'b0, gnt_to_q});
  wire window_open = (state_q == ST_REQ) && req_up_q && window_q;
  wire in_window = (state_q == ST_CHECK) || (state_q == ST_MARCH) || window_open;
  wire release_seen = in_window && window_q && !gnt_q;
  wire release_now = release_q || release_seen;

  // Signature unit
  reg [MW-1:0] sig_q;
  reg [MW-1:0] predict_q;
  reg [WORD_W-1:0] word_q;
  reg [2:0] elem_q;
  reg march_done_q;
  reg compare_q;
  reg compare_zero_q;
  reg check_bits_bad_q;
  reg check_sig_q;
  reg check_sig_equal_q;
  reg check_sig_late_q;

  // Words keep coming after a release until the lane has stopped, and an element whose
  // last word arrives is still compared. The cut element never reaches its last word.
  wire take_word = sig_valid_q;
  wire check_first = take_word && (state_q == ST_CHECK) && (check_words_q == 2'd2);
  wire check_second = take_word && (state_q == ST_CHECK) && (check_words_q == 2'd1);
  wire march_word = take_word && (state_q == ST_MARCH) && !march_done_q;
  wire elem_inverse = (elem_q == EL_DOWN_FIRST) || (elem_q == EL_DOWN_SECOND);
  wire elem_inverted = (elem_q == EL_INV_FIRST) || (elem_q == EL_DOWN_SECOND);
  wire [MW-1:0] march_entry = sig_word_q ^ (elem_inverted ? width_mask_q : {MW{1'b0}});
  wire [MW-1:0] march_base = (word_q != {WORD_W{1'b0}}) ? sig_q :
      elem_inverse ? predict_q : {MW{1'b0}};
  wire [MW-1:0] march_next = elem_inverse ? misr_inverse(
      march_base, march_entry
  ) : misr_forward(
      march_base, march_entry
  );
  wire elem_last_word = (word_q == last_word_q);

  // Alarms
  wire alarm_signature = compare_q && (sig_q != (compare_zero_q ? {MW{1'b0}} : predict_q));
  wire alarm_cmp_check = check_sig_q && check_bits_bad_q;
  wire alarm_sig_check = check_sig_late_q && check_sig_equal_q;
  wire missing_words = (state_q == ST_MARCH) && seq_ended_q && (drain_q == DRAIN_LAST) &&
      !march_done_q && !release_q;
  wire check_lost = (state_q == ST_CHECK) && (check_wait_q == CHECK_WAIT_LAST) && !release_q;
  wire alarm_now = alarm_signature || alarm_cmp_check || alarm_sig_check || missing_words ||
      check_lost;
  wire [3:0] alarm_code = (alarm_sig_check) ? HB_ALARM_SIG_CHECK :
      (alarm_cmp_check || check_lost) ? HB_ALARM_CMP_CHECK : HB_ALARM_SIGNATURE;

  // End of a test: normal, skipped after the grant timeout, or released
  wire normal_end = (state_q == ST_MARCH) && !release_q && seq_ended_q && !compare_q &&
      (march_done_q || (drain_q == DRAIN_LAST));
  wire skip_end = (state_q == ST_REQ) && !window_q && timed_out && (req_up_q || gnt_now);
  wire restore_end = (state_q == ST_RESTORE) && restore_done_q;
  wire finish = normal_end || skip_end || restore_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      mem_q <= {NM{1'b0}};
      last_q <= {INDEX_W{1'b0}};
      first_test_q <= 1'b1;
      selfcheck_q <= 1'b0;
      bit_q <= {HB_SAFE_CTRL_BIT_W{1'b0}};
      gnt_to_q <= 16'd0;
      req_up_q <= 1'b0;
      timeout_q <= {TIMEOUT_W{1'b0}};
      release_q <= 1'b0;
      seq_run_q <= 1'b0;
      seq_ended_q <= 1'b0;
      drain_q <= 3'd0;
      check_words_q <= 2'd0;
      check_wait_q <= 5'd0;
      alarm_seen_q <= 1'b0;
      start_p_q <= 1'b0;
      check_p_q <= 1'b0;
      restore_p_q <= 1'b0;
      active_q <= 1'b0;
      req_q <= {NM{1'b0}};
      err_gnt_q <= 1'b0;
      skipped_set_q <= {NM{1'b0}};
    end else begin
      start_p_q <= 1'b0;
      check_p_q <= 1'b0;
      restore_p_q <= 1'b0;
      err_gnt_q <= 1'b0;
      skipped_set_q <= {NM{1'b0}};

      if (alarm_now) alarm_seen_q <= 1'b1;
      if (release_seen) release_q <= 1'b1;
      if (seq_done_p) seq_run_q <= 1'b0;
      if (seq_done_p && seq_run_q) seq_ended_q <= 1'b1;
      if (seq_ended_q && (drain_q != DRAIN_LAST)) drain_q <= drain_q + 3'd1;

      case (state_q)
        ST_IDLE: begin
          if (period_end && next_any) state_q <= ST_CLAIM;
        end

        // A grant in the cycle that EN falls still wins, because the engine has changed
        // hands in that cycle.
        // An engine handed over with the mask just cleared is given back at once.
        ST_CLAIM: begin
          if (granted && !next_any) begin
            state_q <= ST_IDLE;
          end else if (granted) begin
            state_q <= ST_REQ;
            active_q <= 1'b1;
            mem_q <= pick_lowest;
            last_q <= next_index;
            first_test_q <= 1'b0;
            selfcheck_q <= cfg_selfcheck;
            bit_q <= cfg_bit;
            gnt_to_q <= acc_safe_gnt_to;
            req_up_q <= 1'b0;
            timeout_q <= {TIMEOUT_W{1'b0}};
            release_q <= 1'b0;
            seq_run_q <= 1'b0;
            seq_ended_q <= 1'b0;
            drain_q <= 3'd0;
            alarm_seen_q <= 1'b0;
          end else if (!cfg_en || !next_any) begin
            state_q <= ST_IDLE;
          end
        end

        // The request rises only in a cycle in which the owner's grant is low. A grant
        // left high from an earlier window counts against the same timeout.
        ST_REQ: begin
          if (!timeout_q[TIMEOUT_W-1]) timeout_q <= timeout_q + 1'b1;
          if (!req_up_q) begin
            req_q <= mem_q & ~own_gnt;
            if (|(mem_q & ~own_gnt)) begin
              req_up_q  <= 1'b1;
              timeout_q <= {TIMEOUT_W{1'b0}};
            end
          end
          if (window_open) begin
            if (!gnt_q) begin
              restore_p_q <= 1'b1;
              state_q <= ST_RESTORE;
            end else if (selfcheck_q) begin
              check_p_q <= 1'b1;
              check_words_q <= 2'd2;
              check_wait_q <= 5'd0;
              state_q <= ST_CHECK;
            end else begin
              start_p_q <= 1'b1;
              seq_run_q <= 1'b1;
              state_q   <= ST_MARCH;
            end
          end
        end

        ST_CHECK: begin
          if (check_wait_q != CHECK_WAIT_LAST) check_wait_q <= check_wait_q + 5'd1;
          if (sig_valid_q && (check_words_q != 2'd0)) check_words_q <= check_words_q - 2'd1;
          if ((check_words_q == 2'd0) || (check_wait_q == CHECK_WAIT_LAST)) begin
            if (release_now) begin
              restore_p_q <= 1'b1;
              state_q <= ST_RESTORE;
            end else begin
              start_p_q <= 1'b1;
              seq_run_q <= 1'b1;
              state_q   <= ST_MARCH;
            end
          end
        end

        ST_MARCH: begin
          if (release_q && !seq_run_q) begin
            restore_p_q <= 1'b1;
            state_q <= ST_RESTORE;
          end
        end

        default: ;
      endcase

      // The request falls with the claim, and the lane has finished every access by then
      if (finish) begin
        state_q  <= ST_IDLE;
        active_q <= 1'b0;
        req_q    <= {NM{1'b0}};
        if (skip_end) begin
          err_gnt_q <= 1'b1;
          skipped_set_q <= mem_q;
        end
      end
    end
  end

  // Signature register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sig_q <= {MW{1'b0}};
      predict_q <= {MW{1'b0}};
      word_q <= {WORD_W{1'b0}};
      elem_q <= EL_PREDICT;
      march_done_q <= 1'b0;
      compare_q <= 1'b0;
      compare_zero_q <= 1'b0;
      check_bits_bad_q <= 1'b0;
      check_sig_q <= 1'b0;
      check_sig_equal_q <= 1'b0;
      check_sig_late_q <= 1'b0;
    end else begin
      compare_q <= 1'b0;
      check_sig_q <= 1'b0;
      check_sig_late_q <= check_sig_q;
      check_sig_equal_q <= (sig_q == predict_q);

      if (granted) begin
        word_q <= {WORD_W{1'b0}};
        elem_q <= EL_PREDICT;
        march_done_q <= 1'b0;
      end

      // Self-check: d1 from zero, then d1 with bit b flipped from zero, and the two
      // signatures go to the comparator
      if (check_first) begin
        sig_q <= misr_forward({MW{1'b0}}, sig_word_q);
        predict_q <= sig_word_q;
      end
      if (check_second) begin
        sig_q <= misr_forward({MW{1'b0}}, predict_q ^ check_mask_q);
        predict_q <= sig_q;
        check_bits_bad_q <= (sig_word_q != check_mask_q);
        check_sig_q <= 1'b1;
      end

      // March words
      if (march_word) begin
        sig_q <= march_next;
        if (elem_last_word) begin
          word_q <= {WORD_W{1'b0}};
          if (elem_q == EL_PREDICT) predict_q <= march_next;
          else compare_q <= 1'b1;
          compare_zero_q <= elem_inverse;
          if (elem_q == EL_LAST) march_done_q <= 1'b1;
          else elem_q <= elem_q + 3'd1;
        end else begin
          word_q <= word_q + 1'b1;
        end
      end
    end
  end

  // Alarm and status
  reg [3:0] code_q;
  reg [INDEX_W-1:0] amem_q;
  reg err_safe_q;
  reg [NM-1:0] failed_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q <= HB_ALARM_NONE;
      amem_q <= {INDEX_W{1'b0}};
      err_safe_q <= 1'b0;
      failed_set_q <= {NM{1'b0}};
    end else begin
      err_safe_q   <= alarm_now;
      failed_set_q <= alarm_now ? mem_q : {NM{1'b0}};
      if (alarm_now) begin
        code_q <= alarm_code;
        amem_q <= last_q;
      end
    end
  end

  // Contents flags. A manufacturing window never preserves the contents, and a skipped
  // memory was never touched.
  wire intact_result = !alarm_seen_q && !alarm_now;

  always @(posedge clk or negedge rst_n) begin : intact_flags
    integer mem_index;
    if (!rst_n) begin
      intact_q <= {NM{1'b0}};
    end else begin
      for (mem_index = 0; mem_index < NM; mem_index = mem_index + 1) begin
        if (sched_req[mem_index]) begin
          intact_q[mem_index] <= 1'b0;
        end else if (mem_q[mem_index] && req_q[mem_index]) begin
          if (skip_end) intact_q[mem_index] <= 1'b1;
          else if (finish) intact_q[mem_index] <= intact_result;
        end
      end
    end
  end

  assign safe_claim = (state_q != ST_IDLE);
  assign safe_lane_act = mem_q;
  assign safe_seq_start_p = start_p_q;
  assign safe_seq_abort = (state_q == ST_MARCH) && release_q && seq_run_q;
  assign safe_check_p = check_p_q;
  assign safe_restore_p = restore_p_q;
  assign safe_check_mask = check_mask_q;
  assign safe_req = req_q;
  assign own_intact = intact_q;
  assign safe_err_safe_p = err_safe_q;
  assign safe_err_gnt_p = err_gnt_q;
  assign safe_failed_set = failed_set_q;
  assign safe_skipped_set = skipped_set_q;
  assign safe_status = {3'd0, amem_q, 7'd0, active_q, 4'd0, code_q, 3'd0, last_q};

endmodule
