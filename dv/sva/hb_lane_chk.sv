// Lane invariants: every element applies its list once per hammer repeat to every address
// of its sequence, in order, with each pair's partner, and reports its tag only after the
// last issue
module hb_lane_chk (
    clk,
    rst_n,
    seq_bc_start,
    seq_bc_tag,
    seq_bc_run,
    seq_bc_abort,
    seq_bc_ops,
    seq_bc_pair,
    seq_bc_nops,
    seq_bc_dir,
    seq_bc_order,
    seq_bc_amode,
    seq_bc_hammer,
    seq_bc_iter,
    seq_bc_skip,
    sched_lane_act,
    agen_valid_s1,
    agen_rd_s1,
    agen_wr_s1,
    agen_cw_s1,
    agen_addr_s1,
    agen_pair_s1,
    agen_pform_s1,
    agen_paddr_s1,
    sched_por_tm,
    lane_window,
    mem_ce,
    mem_we,
    mem_addr,
    mem_waddr,
    lane_tag,
    lane_idle,
    sched_clr_p,
    lane_fail,
    lane_fail_count,
    agen_hold,
    lane_bira_hold,
    lane_log_live_s0,
    lane_credit_free_s0,
    lane_credit_ret_s0,
    lane_credit_clean,
    lane_credit_drop,
    lane_ctx_s0,
    lane_ctx_s1
);
  parameter integer LANE = 0;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  localparam int ROWS = int'(HB_MEM_ROWS[16*LANE+:16]);
  localparam int CMUX = int'(HB_MEM_CMUX[16*LANE+:16]);
  localparam int AW = int'(HB_MEM_AW[16*LANE+:16]);
  localparam int RLAT = int'(HB_MEM_RLAT[16*LANE+:16]);
  localparam int STAGES = int'(HB_MEM_STAGES[16*LANE+:16]);
  localparam bit TWO_PORT = HB_MEM_PORTS[16*LANE+:16] == 16'd2;
  localparam bit CE_ACTIVE = HB_MEM_CE_POL[16*LANE+:16] != 16'd0;
  localparam bit WE_ACTIVE = HB_MEM_WE_POL[16*LANE+:16] != 16'd0;
  localparam int READ_TRIP = 2 * STAGES + RLAT + 1;
  localparam logic [63:0] APERM = HB_MEM_APERM[64*LANE+:64];
  localparam logic [15:0] AINV = HB_MEM_AINV[16*LANE+:16];

  input wire clk;
  input wire rst_n;
  input wire seq_bc_start;
  input wire seq_bc_tag;
  input wire seq_bc_run;
  input wire seq_bc_abort;
  input wire [HB_EL_OPS_W-1:0] seq_bc_ops;
  input wire [HB_PAIR_W-1:0] seq_bc_pair;
  input wire [HB_EL_NOPS_W-1:0] seq_bc_nops;
  input wire seq_bc_dir;
  input wire seq_bc_order;
  input wire [HB_EL_AMODE_W-1:0] seq_bc_amode;
  input wire [15:0] seq_bc_hammer;
  input wire [15:0] seq_bc_iter;
  input wire seq_bc_skip;
  input wire sched_lane_act;
  input wire agen_valid_s1;
  input wire agen_rd_s1;
  input wire agen_wr_s1;
  input wire agen_cw_s1;
  input wire [AW-1:0] agen_addr_s1;
  input wire agen_pair_s1;
  input wire agen_pform_s1;
  input wire [AW-1:0] agen_paddr_s1;
  input wire sched_por_tm;
  input wire lane_window;
  input wire mem_ce;
  input wire mem_we;
  input wire [AW-1:0] mem_addr;
  input wire [AW-1:0] mem_waddr;
  input wire lane_tag;
  input wire lane_idle;
  input wire sched_clr_p;
  input wire lane_fail;
  input wire [HB_MS_COUNT_W-1:0] lane_fail_count;
  input wire agen_hold;
  input wire lane_bira_hold;
  input wire lane_log_live_s0;
  input wire [HB_LS_COUNT_W-1:0] lane_credit_free_s0;
  input wire lane_credit_ret_s0;
  input wire lane_credit_clean;
  input wire lane_credit_drop;
  input wire [HB_CTX_W-1:0] lane_ctx_s0;
  input wire [HB_CTX_W-1:0] lane_ctx_s1;

  // Two cycles back, and an idle lane a cycle back
  logic [1:0] act_past;
  logic [1:0] run_past;
  logic fail_past;
  logic [HB_MS_COUNT_W-1:0] fail_count_past;
  logic idle_q;

  always @(posedge clk) begin
    act_past <= {act_past[0], sched_lane_act};
    run_past <= {run_past[0], seq_bc_run};
    fail_past <= lane_fail;
    fail_count_past <= lane_fail_count;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_q <= 1'b0;
    else idle_q <= lane_idle && !sched_clr_p;
  end

  // Log credits at the end of a logged run, tracked from the credit count further below
  int credit_count;
  int credit_free;
  int credit_back;
  bit credit_live;
  bit credit_was_live;

  // Issue only inside a session and a run, and an idle lane has no compare left, so its
  // results hold. When a logged run ends, the credits that the lane counted must equal the
  // log's free entries that it reloads from. A two-port lane never has both ports on one
  // word in test mode.
  localparam int RULES = 6;
  localparam int RULE_W = $clog2(RULES);

  typedef enum logic [RULE_W-1:0] {
    ISSUE_ACTIVE,
    ISSUE_RUNNING,
    IDLE_RESULTS,
    IDLE_QUIET,
    CREDIT_AT_END,
    PORTS_APART
  } rule_e;

  logic [RULES-1:0] broken;

  always_comb begin
    broken = '0;
    broken[ISSUE_ACTIVE] = agen_valid_s1 && !act_past[1];
    broken[ISSUE_RUNNING] = agen_valid_s1 && !run_past[1];
    broken[IDLE_RESULTS] = idle_q && (lane_fail != fail_past || lane_fail_count != fail_count_past);
    broken[IDLE_QUIET] = lane_idle && agen_valid_s1;
    broken[CREDIT_AT_END] = credit_was_live && !credit_live &&
        credit_count + credit_back != credit_free;
    broken[PORTS_APART] = TWO_PORT && (sched_por_tm || lane_window) && mem_ce == CE_ACTIVE &&
        mem_we == WE_ACTIVE && mem_addr == mem_waddr;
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
  else $error("hb_lane_chk %0d: broken:%s", LANE, rule_names($sampled(broken)));

  // Element fields as broadcast
  logic [HB_EL_OPS_W-1:0] el_ops;
  logic [HB_PAIR_W-1:0] el_pair;
  int el_nops;
  bit el_dir;
  bit el_order;
  logic [HB_EL_AMODE_W-1:0] el_amode;
  int el_hammer;
  int el_iter;
  bit el_tag;
  bit el_skip;
  bit [1:0] start_delay;
  bit [1:0] abort_delay;

  // The analysis hold is a level that the address generator applies at a read boundary
  // only, and agen_hold shows log holds alone, so we register the level here to line it up
  // with the issue register.
  logic bira_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bira_hold_q <= 1'b0;
    else bira_hold_q <= lane_bira_hold;
  end

  // Position in the expected stream: address n of count, operation, repeat and slot
  bit live;
  int count;
  int position;
  int op_index;
  int repeat_index;
  int slot;

  function automatic int scramble(int row, int col);
    int phys;
    int pin;
    phys = row * CMUX + col;
    pin  = 0;
    for (int k = 0; k < AW; k++) begin
      pin |= (((phys >> int'(APERM[4*k+:4])) & 1) ^ int'(AINV[k])) << k;
    end
    return pin;
  endfunction

  // Wordline w of the neighbor list of target t
  function automatic int neighbor(int t, int w);
    if (w == 0 && t >= 1) return t - 1;
    return t + 1;
  endfunction

  // Physical row and column position of address n of the sequence
  function automatic void expected_place(int n, output int row, output int col);
    int m;
    m = el_dir ? count - 1 - n : n;
    if (el_amode == HB_AMODE_WL) begin
      row = el_iter;
      col = m;
    end else if (el_amode == HB_AMODE_NBR) begin
      row = neighbor(el_iter, m / CMUX);
      col = m % CMUX;
    end else if (el_order) begin
      row = m % ROWS;
      col = m / ROWS;
    end else begin
      row = m / CMUX;
      col = m % CMUX;
    end
  endfunction

  function automatic int expected_pin(int n);
    int row;
    int col;
    expected_place(n, row, col);
    return scramble(row, col);
  endfunction

  // A pair's secondary access happens on a two-port memory when its partner lies in the
  // array and is another word. The partner's pin address comes back in pin.
  function automatic bit partner_access(int n, output int pin);
    int row;
    int col;
    int prow;
    int pcol;
    expected_place(n, row, col);
    prow = int'(el_pair[HB_PAIR_PROW_LSB+:2]);
    pcol = int'(el_pair[HB_PAIR_PCOL_BIT]);
    pin  = scramble(row + prow, (col + pcol) % CMUX);
    if (!TWO_PORT || row + prow >= ROWS) return 0;
    return prow != 0 || (pcol != 0 && CMUX > 1);
  endfunction

  function automatic int element_count(logic [HB_EL_AMODE_W-1:0] amode, int t);
    if (amode == HB_AMODE_WL) return (t < ROWS) ? CMUX : 0;
    if (amode == HB_AMODE_NBR) begin
      if (t >= ROWS) return 0;
      return (((t >= 1) ? 1 : 0) + ((t + 1 < ROWS) ? 1 : 0)) * CMUX;
    end
    return ROWS * CMUX;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      start_delay <= 2'b00;
      abort_delay <= 2'b00;
    end else begin
      int kind;
      bit form;
      bit pair;
      bit secondary;
      bit reads;
      bit writes;
      bit pair_ok;
      int partner;
      bit want_valid;
      bit want_rd;
      bit want_wr;
      bit want_cw;

      start_delay <= {start_delay[0], seq_bc_start};
      abort_delay <= {abort_delay[0], seq_bc_abort};

      if (seq_bc_start) begin
        el_ops <= seq_bc_ops;
        el_pair <= seq_bc_pair;
        el_nops <= int'(seq_bc_nops);
        el_dir <= seq_bc_dir;
        el_order <= seq_bc_order;
        el_amode <= seq_bc_amode;
        el_hammer <= (seq_bc_hammer == 16'd0) ? 1 : int'(seq_bc_hammer);
        el_iter <= int'(seq_bc_iter);
        el_tag <= seq_bc_tag;
        count <= element_count(seq_bc_amode, int'(seq_bc_iter));
        el_skip <= !sched_lane_act || seq_bc_abort || seq_bc_skip || element_count(
            seq_bc_amode, int'(seq_bc_iter)
        ) == 0;
      end

      if (start_delay[1]) begin
        a_no_overlap :
        assert (!live)
        else $error("hb_lane_chk %0d: element started while the previous one still issues", LANE);
      end

      if (start_delay[1] && el_skip) begin
        live <= 1'b0;
        a_skip_tag :
        assert (!agen_valid_s1 && lane_tag == el_tag)
        else $error("hb_lane_chk %0d: excluded element did not echo its tag at once", LANE);
      end else if (start_delay[1] || live) begin
        int next_position;
        int next_op;
        int next_repeat;
        int next_slot;
        bit done;
        kind = int'(el_ops[HB_OP_W*(start_delay[1]?0 : op_index)+1+:2]);
        form = el_ops[HB_OP_W*(start_delay[1]?0 : op_index)];
        next_position = start_delay[1] ? 0 : position;
        next_op = start_delay[1] ? 0 : op_index;
        next_repeat = start_delay[1] ? 0 : repeat_index;
        next_slot = start_delay[1] ? 0 : slot;

        // A pair reads in form 0 and writes in form 1, and does both with its secondary access
        pair = kind == int'(HB_OPK_PAIR);
        secondary = pair && partner_access(next_position, partner);
        reads = pair ? (!form || secondary) : kind != int'(HB_OPK_W);
        writes = pair ? (form || secondary) : kind == int'(HB_OPK_W);
        if (next_slot == 0 && abort_delay[1]) begin
          // Cut by an abort at this operation boundary
          a_abort_stop :
          assert (!agen_valid_s1 && lane_tag == el_tag)
          else $error("hb_lane_chk %0d: abort did not stop at the operation boundary", LANE);
          live <= 1'b0;
        end else if (agen_hold || (bira_hold_q && next_slot == 0 && reads)) begin
          // Held for a log or analysis credit: nothing issues and the position stays
          a_hold_at_read :
          assert (next_slot == 0 && reads && !agen_valid_s1)
          else
            $error("hb_lane_chk %0d: held away from a read boundary, or issued while held", LANE);
          a_tag_held :
          assert (lane_tag != el_tag)
          else $error("hb_lane_chk %0d: tag reported while held", LANE);
          position <= next_position;
          op_index <= next_op;
          repeat_index <= next_repeat;
          slot <= next_slot;
          live <= 1'b1;
        end else begin
          want_valid = (next_slot == 0) || (next_slot == RLAT);
          want_rd = (next_slot == 0) && reads;
          want_wr = (next_slot == 0) && writes;
          want_cw = (next_slot != 0) && (next_slot == RLAT);
          a_issue_kind :
          assert (agen_valid_s1 == want_valid && (!want_valid ||
              (agen_rd_s1 == want_rd && agen_wr_s1 == want_wr && agen_cw_s1 == want_cw)))
          else
            $error(
                "hb_lane_chk %0d: slot %0d of address %0d issued the wrong kind",
                LANE,
                next_slot,
                next_position
            );
          pair_ok = agen_pair_s1 == (next_slot == 0 && secondary);
          if (agen_pair_s1 && secondary) begin
            pair_ok = pair_ok && agen_pform_s1 == form;
            pair_ok = pair_ok && int'(agen_paddr_s1) == partner;
          end
          a_issue_pair :
          assert (pair_ok)
          else
            $error(
                "hb_lane_chk %0d: pair of address %0d issued secondary %0d form %0d partner %0h",
                LANE,
                next_position,
                agen_pair_s1,
                agen_pform_s1,
                agen_paddr_s1
            );
          if (want_valid) begin
            a_issue_address :
            assert (int'(agen_addr_s1) == expected_pin(next_position))
            else
              $error(
                  "hb_lane_chk %0d: address %0d of the sequence is %0h, expected %0h",
                  LANE,
                  next_position,
                  agen_addr_s1,
                  expected_pin(
                      next_position
                  )
              );
          end

          // Advance to the next slot
          done = 1'b0;
          if (kind == int'(HB_OPK_RWC) && next_slot < RLAT) begin
            next_slot = next_slot + 1;
          end else begin
            next_slot = 0;
            next_op   = next_op + 1;
            if (next_op > el_nops) begin
              next_op = 0;
              next_repeat = next_repeat + 1;
              if (next_repeat >= el_hammer) begin
                next_repeat = 0;
                next_position = next_position + 1;
                done = (next_position >= count);
              end
            end
          end
          position <= next_position;
          op_index <= next_op;
          repeat_index <= next_repeat;
          slot <= next_slot;
          live <= !done;
          if (done) begin
            a_tag_at_end :
            assert (lane_tag == el_tag)
            else $error("hb_lane_chk %0d: tag missing after the last issue", LANE);
          end else begin
            a_tag_not_early :
            assert (lane_tag != el_tag)
            else $error("hb_lane_chk %0d: tag reported before the last issue", LANE);
          end
        end
      end else begin
        a_no_stray_issue :
        assert (!agen_valid_s1 && !agen_hold && !agen_pair_s1)
        else $error("hb_lane_chk %0d: issue or hold outside an element", LANE);
      end
    end
  end

  // Log credits
  // We rebuild the count one cycle late, when the issue register shows what was decided.
  // A read may issue only with a credit, a hold needs an empty count, and the count stays
  // within the log.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count <= 0;
      credit_live <= 1'b0;
      credit_was_live <= 1'b0;
      credit_free <= 0;
      credit_back <= 0;
    end else begin
      int count_now;
      if (credit_live) begin
        a_credit_read :
        assert (!agen_rd_s1 || credit_count > 0)
        else $error("hb_lane_chk %0d: read issued without a log credit", LANE);
        a_credit_hold :
        assert (!agen_hold || credit_count == 0)
        else $error("hb_lane_chk %0d: held with %0d credits", LANE, credit_count);
        count_now = credit_count + credit_back - int'(agen_rd_s1);
      end else begin
        a_credit_idle :
        assert (!agen_hold)
        else $error("hb_lane_chk %0d: held outside a logged session", LANE);
        count_now = credit_free;
      end
      a_credit_range :
      assert (count_now >= 0 && count_now <= HB_LOG_DEPTH)
      else $error("hb_lane_chk %0d: credit count %0d outside the log", LANE, count_now);
      credit_count <= count_now;
      credit_live <= lane_log_live_s0;
      credit_was_live <= credit_live;
      credit_free <= int'(lane_credit_free_s0);
      credit_back <= int'(lane_credit_ret_s0) + int'(lane_credit_clean) + int'(lane_credit_drop);
    end
  end

  // Element context ring
  // A context is rewritten at an element start, and a read that carries it reads the ring
  // at its compare, READ_TRIP cycles after issue. The rewrite must come after that compare.
  longint ring_cycle;
  longint ring_last_read[HB_CTX_DEPTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_cycle <= 0;
      for (int k = 0; k < HB_CTX_DEPTH; k++) ring_last_read[k] <= -longint'(READ_TRIP);
    end else begin
      int slot_written;
      slot_written = (int'(lane_ctx_s0) + 1) % HB_CTX_DEPTH;
      ring_cycle <= ring_cycle + 1;
      if (agen_rd_s1) ring_last_read[lane_ctx_s1] <= ring_cycle;
      if (seq_bc_start) begin
        a_ring_free :
        assert (ring_cycle - ring_last_read[slot_written] >= longint'(READ_TRIP))
        else
          $error(
              "hb_lane_chk %0d: context %0d rewritten %0d cycles after a read of it issued",
              LANE,
              slot_written,
              ring_cycle - ring_last_read[slot_written]
          );
      end
    end
  end

endmodule
