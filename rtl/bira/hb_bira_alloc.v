// Shared spare allocator. After an analysis pass it takes the failing memories of the mask in
// index order, latches one memory's lane state and spare-test records through a registered
// mux, and runs every ordering of the spare kinds at once, one step per cycle, giving each
// step's spare to the first open cell. A spare that is given brings the cells of its recorded
// fails, and when free spares carry records four rounds vary the order within each kind. The
// covering ordering with the fewest spares is written with the online spares, one per cycle.
module hb_bira_alloc (
    clk,
    rst_n,
    sched_alloc_start_p,
    sched_alloc_mask,
    lane_bira_fail,
    lane_bira_unrep,
    lane_bira_new_valid,
    lane_bira_new_target,
    lane_bira_store_valid,
    lane_bira_store_row,
    lane_bira_store_bit,
    lane_spare_tested,
    lane_spare_count,
    lane_spare_more,
    lane_spare_pos,
    fuse_tab_valid,
    fuse_tab_target,
    alloc_wr_p,
    alloc_wr_mem,
    alloc_wr_spare,
    alloc_wr_target,
    alloc_busy,
    alloc_done_p,
    alloc_new,
    alloc_unrep
);
  `include "hb_defs.vh"
  `include "hb_cfg.vh"

  function integer bits_for;
    input integer value;
    integer width;
    begin
      bits_for = 1;
      for (width = 1; width < 32; width = width + 1) begin
        if ((value >> width) != 0) bits_for = width + 1;
      end
    end
  endfunction

  // The code of an ordering gives the kind of step 0, 1, ... from its top bit down, 1 for a column
  function integer popcount;
    input integer value;
    integer bit_index;
    begin
      popcount = 0;
      for (bit_index = 0; bit_index < 31; bit_index = bit_index + 1) begin
        popcount = popcount + ((value >> bit_index) & 1);
      end
    end
  endfunction

  function integer order_count;
    input integer spares;
    input integer columns;
    integer code;
    begin
      order_count = 0;
      for (code = 0; code < (1 << spares); code = code + 1) begin
        if (popcount(code) == columns) order_count = order_count + 1;
      end
    end
  endfunction

  // Orderings whose first two steps are of different kinds come first. A cover that uses
  // one spare of each kind leaves the higher-numbered spare of both kinds free, and a spare
  // that turns out faulty in the retest can then still be overridden on its target.
  function integer order_code;
    input integer spares;
    input integer columns;
    input integer rank;
    integer code;
    integer seen;
    integer round;
    integer mixed;
    begin
      order_code = 0;
      seen = 0;
      for (round = 0; round < 2; round = round + 1) begin
        for (code = 0; code < (1 << spares); code = code + 1) begin
          mixed = (spares < 2) ? 1 : (((code >> (spares - 1)) ^ (code >> (spares - 2))) & 1);
          if ((popcount(code) == columns) && ((round == 0) == (mixed != 0))) begin
            if (seen == rank) order_code = code;
            seen = seen + 1;
          end
        end
      end
    end
  endfunction

  // Spare counts of the build
  localparam integer SPARE_ROWS = HB_SPARE_ROWS;
  localparam integer SPARE_COLS = HB_SPARE_COLS;
  `include "hb_bira_params.vh"

  localparam integer NM = HB_NMEM;
  localparam integer TW = HB_TARGET_W;
  localparam integer BIT_W = 7;
  localparam integer MEM_W = 5;
  localparam integer COUNT_W = bits_for(S);
  localparam integer NORD = order_count(S, SC);
  localparam integer CELL_W = bits_for(NCELL - 1);

  // Rounds: a kind with two spares is taken in ascending and in descending order, which is
  // every order for the at most two spares per kind of the builds
  localparam integer ROUNDS = ((SR > 1) ? 2 : 1) * ((SC > 1) ? 2 : 1);
  localparam integer ROUND_W = bits_for(ROUNDS - 1);
  localparam integer ROUND_FINAL = ROUNDS - 1;
  localparam integer ROUND_EXTRA = ROUND_FINAL * (S + 2);
  localparam integer GAP_W = bits_for(S + 1 + ROUND_EXTRA);

  // Lane state of one memory as the mux carries it
  localparam integer F_TAB_TARGET = 0;
  localparam integer F_TAB_VALID = F_TAB_TARGET + S * TW;
  localparam integer F_BIT = F_TAB_VALID + S;
  localparam integer F_ROW = F_BIT + EV * BIT_W;
  localparam integer F_CELL = F_ROW + EV * TW;
  localparam integer F_NEW_TARGET = F_CELL + EV;
  localparam integer F_NEW_VALID = F_NEW_TARGET + S * TW;
  localparam integer F_UNREP = F_NEW_VALID + S;
  localparam integer F_TESTED = F_UNREP + 1;
  localparam integer F_COUNT = F_TESTED + S;
  localparam integer F_MORE = F_COUNT + 2 * S;
  localparam integer F_POS = F_MORE + S;
  localparam integer POS_ROWS_W = 2 * SR * BIT_W;
  localparam integer STATE_W = F_POS + POS_ROWS_W + 2 * SC * TW;

  localparam integer ISSUE_GAP = S + 1;
  localparam [GAP_W-1:0] GAP_ISSUE = ISSUE_GAP[GAP_W-1:0];
  localparam [GAP_W-1:0] GAP_ROUNDS = ROUND_EXTRA[GAP_W-1:0];
  localparam [GAP_W-1:0] GAP_ZERO = 0;
  localparam [GAP_W-1:0] GAP_ONE = 1;
  localparam [ROUND_W-1:0] ROUND_LAST = ROUND_FINAL[ROUND_W-1:0];
  localparam [ROUND_W-1:0] ROUND_ONE = 1;
  localparam [NM-1:0] MEM_ONE = 1;
  localparam [S-1:0] SPARE_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire sched_alloc_start_p;
  input wire [NM-1:0] sched_alloc_mask;
  input wire [NM-1:0] lane_bira_fail;
  input wire [NM-1:0] lane_bira_unrep;
  input wire [NM*S-1:0] lane_bira_new_valid;
  input wire [NM*S*TW-1:0] lane_bira_new_target;
  input wire [NM*EV-1:0] lane_bira_store_valid;
  input wire [NM*EV*TW-1:0] lane_bira_store_row;
  input wire [NM*EV*BIT_W-1:0] lane_bira_store_bit;
  input wire [NM*S-1:0] lane_spare_tested;
  input wire [NM*2*S-1:0] lane_spare_count;
  input wire [NM*S-1:0] lane_spare_more;
  input wire [NM*SLOTS*TW-1:0] lane_spare_pos;
  input wire [NM*S-1:0] fuse_tab_valid;
  input wire [NM*S*TW-1:0] fuse_tab_target;
  output wire alloc_wr_p;
  output wire [MEM_W-1:0] alloc_wr_mem;
  output wire [1:0] alloc_wr_spare;
  output wire [TW-1:0] alloc_wr_target;
  output wire alloc_busy;
  output wire alloc_done_p;
  output wire [NM-1:0] alloc_new;
  output wire [NM-1:0] alloc_unrep;

  function [MEM_W-1:0] mem_index;
    input [NM-1:0] onehot;
    integer index;
    begin
      mem_index = {MEM_W{1'b0}};
      for (index = 0; index < NM; index = index + 1) begin
        if (onehot[index]) mem_index = mem_index | index[MEM_W-1:0];
      end
    end
  endfunction

  function [1:0] spare_index;
    input [S-1:0] onehot;
    integer index;
    begin
      spare_index = 2'd0;
      for (index = 0; index < S; index = index + 1) begin
        if (onehot[index]) spare_index = spare_index | index[1:0];
      end
    end
  endfunction

  // Run control
  reg busy_q;
  reg done_q;
  reg [NM-1:0] pend_q;
  reg [GAP_W-1:0] gap_q;
  reg [NM-1:0] new_q;
  reg [NM-1:0] unrep_q;
  wire start_take;
  wire issue;
  wire [NM-1:0] issue_onehot;
  wire idle_now;

  // Pipeline
  reg valid_s0;
  reg [NM-1:0] sel_s0;
  reg [MEM_W-1:0] mem_s0;
  reg valid_s1;
  reg [MEM_W-1:0] mem_s1;
  reg [STATE_W-1:0] state_s1;
  reg [STATE_W-1:0] state_mux;
  reg valid_s2;
  reg [MEM_W-1:0] mem_s2;
  reg unrep_s2;
  reg rounds_s2;
  reg [EV-1:0] cell_s2;
  reg [NCELL*TW-1:0] row_s2;
  reg [NCELL*TW-1:0] bit_s2;
  reg [S-1:0] online_s2;
  reg [S-1:0] tested_s2;
  reg [S*TW-1:0] online_target_s2;
  reg [SLOTS-1:0] slot_on_s2;
  reg [SLOTS-1:0] slot_live_s2;
  reg [NCELL*NCELL-1:0] same_row_s2;
  reg [NCELL*NCELL-1:0] same_bit_s2;
  reg [NCELL*S-1:0] fit_s2;
  reg [NCELL-1:0] block_s2;
  reg [NCELL-1:0] cover_s2;
  reg [S:1] step_q;
  reg take_q;
  reg restart_q;
  reg [ROUND_W-1:0] round_q;

  // Writer
  reg [S-1:0] wr_left_q;
  reg [S*TW-1:0] wr_target_q;
  reg [MEM_W-1:0] wr_mem_q;
  reg wr_p_q;
  reg [MEM_W-1:0] wr_mem_out_q;
  reg [1:0] wr_spare_q;
  reg [TW-1:0] wr_target_out_q;

  // Lane state of every memory, packed for the mux
  // Recorded positions of spare rows are bit indices, so only their low BIT_W bits are
  // carried. The bits above are always zero.
  wire [NM*STATE_W-1:0] lane_state;
  wire [NM*2*SR*(TW-BIT_W)-1:0] pos_high;

  genvar mem;
  genvar slot;
  generate
    for (mem = 0; mem < NM; mem = mem + 1) begin : g_pack
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        if (slot < 2 * SR) begin : g_row
          assign lane_state[STATE_W*mem+F_POS+BIT_W*slot+:BIT_W] =
              lane_spare_pos[TW*(SLOTS*mem+slot)+:BIT_W];
          assign pos_high[(TW-BIT_W)*(2*SR*mem+slot)+:TW-BIT_W] =
              lane_spare_pos[TW*(SLOTS*mem+slot)+BIT_W+:TW-BIT_W];
        end else begin : g_col
          assign lane_state[STATE_W*mem+F_POS+POS_ROWS_W+TW*(slot-2*SR)+:TW] =
              lane_spare_pos[TW*(SLOTS*mem+slot)+:TW];
        end
      end

      assign lane_state[STATE_W*mem+:F_POS] = {
        lane_spare_more[S*mem+:S],
        lane_spare_count[2*S*mem+:2*S],
        lane_spare_tested[S*mem+:S],
        lane_bira_unrep[mem],
        lane_bira_new_valid[S*mem+:S],
        lane_bira_new_target[S*TW*mem+:S*TW],
        lane_bira_store_valid[EV*mem+:EV],
        lane_bira_store_row[EV*TW*mem+:EV*TW],
        lane_bira_store_bit[EV*BIT_W*mem+:EV*BIT_W],
        fuse_tab_valid[S*mem+:S],
        fuse_tab_target[S*TW*mem+:S*TW]
      };
    end
  endgenerate

  wire pos_unused = ^pos_high;

  // Start, issue and done
  wire rounds_s1;
  wire step_start = valid_s2 || restart_q;
  assign start_take = sched_alloc_start_p && !busy_q;
  assign issue = busy_q && (pend_q != {NM{1'b0}}) && (gap_q == GAP_ZERO);
  assign issue_onehot = pend_q & ~(pend_q - MEM_ONE);
  assign idle_now = (pend_q == {NM{1'b0}}) && !valid_s0 && !valid_s1 && !step_start &&
      (step_q == {S{1'b0}}) && !take_q && (wr_left_q == {S{1'b0}});

  // A memory whose free spares carry records keeps the search for every round, so the next
  // issue waits that much longer. The gap is still above zero when stage 1 decides this.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      pend_q <= {NM{1'b0}};
      gap_q  <= GAP_ZERO;
    end else begin
      done_q <= busy_q && idle_now && !done_q;
      if (start_take) begin
        busy_q <= 1'b1;
        pend_q <= sched_alloc_mask & lane_bira_fail;
        gap_q  <= GAP_ZERO;
      end else begin
        if (done_q) busy_q <= 1'b0;
        if (issue) begin
          pend_q <= pend_q & ~issue_onehot;
          gap_q  <= GAP_ISSUE;
        end else if (gap_q != GAP_ZERO) begin
          gap_q <= gap_q - GAP_ONE + ((valid_s1 && rounds_s1) ? GAP_ROUNDS : GAP_ZERO);
        end
      end
    end
  end

  // Stage 0, the memory taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      sel_s0   <= {NM{1'b0}};
      mem_s0   <= {MEM_W{1'b0}};
    end else begin
      valid_s0 <= issue;
      if (issue) begin
        sel_s0 <= issue_onehot;
        mem_s0 <= mem_index(issue_onehot);
      end
    end
  end

  // Stage 1, registered select of that memory's lane state
  always @(*) begin : b_mux_index
    integer mux_index;
    state_mux = {STATE_W{1'b0}};
    for (mux_index = 0; mux_index < NM; mux_index = mux_index + 1) begin
      state_mux = state_mux |
          ({STATE_W{sel_s0[mux_index]}} & lane_state[STATE_W*mux_index+:STATE_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  // Datapath registers, not reset: each is read only with the valid bit of its stage
  always @(posedge clk) begin
    if (valid_s0) begin
      mem_s1   <= mem_s0;
      state_s1 <= state_mux;
    end
  end

  // Stage 2, target compares
  wire [S*TW-1:0] tab_target_s1 = state_s1[F_TAB_TARGET+:S*TW];
  wire [S-1:0] tab_valid_s1 = state_s1[F_TAB_VALID+:S];
  wire [EV*BIT_W-1:0] bit_s1 = state_s1[F_BIT+:EV*BIT_W];
  wire [EV*TW-1:0] row_s1 = state_s1[F_ROW+:EV*TW];
  wire [EV-1:0] cell_s1 = state_s1[F_CELL+:EV];
  wire [S*TW-1:0] new_target_s1 = state_s1[F_NEW_TARGET+:S*TW];
  wire [S-1:0] new_valid_s1 = state_s1[F_NEW_VALID+:S];
  wire unrep_s1 = state_s1[F_UNREP];
  wire [S-1:0] tested_s1 = state_s1[F_TESTED+:S];
  wire [2*S-1:0] count_s1 = state_s1[F_COUNT+:2*S];
  wire [S-1:0] more_s1 = state_s1[F_MORE+:S];
  wire [STATE_W-F_POS-1:0] pos_s1 = state_s1[STATE_W-1:F_POS];

  // Cells, fits and start cover
  wire [S-1:0] online_s1;
  wire [S-1:0] free_s1;
  wire [S-1:0] has_rec_s1;
  wire online_more_s1;
  wire [SLOTS-1:0] slot_on_s1;
  wire [SLOTS-1:0] slot_live_s1;
  wire [NCELL*TW-1:0] row_value_s1;
  wire [NCELL*TW-1:0] bit_value_s1;
  wire [NCELL*NCELL-1:0] same_row_s1;
  wire [NCELL*NCELL-1:0] same_bit_s1;
  wire [NCELL*S-1:0] fit_s1;
  wire [NCELL-1:0] block_s1;
  wire [NCELL-1:0] cover_s1;

  hb_bira_cells #(
      .SPARE_ROWS(SR),
      .SPARE_COLS(SC),
      .BIT_W(BIT_W)
  ) u_cells (
      .cells_tab_valid(tab_valid_s1),
      .cells_tab_target(tab_target_s1),
      .cells_store_valid(cell_s1),
      .cells_store_row(row_s1),
      .cells_store_bit(bit_s1),
      .cells_new_valid(new_valid_s1),
      .cells_new_target(new_target_s1),
      .cells_tested(tested_s1),
      .cells_count(count_s1),
      .cells_more(more_s1),
      .cells_pos(pos_s1),
      .cells_online(online_s1),
      .cells_free(free_s1),
      .cells_has_rec(has_rec_s1),
      .cells_online_more(online_more_s1),
      .cells_slot_on(slot_on_s1),
      .cells_slot_live(slot_live_s1),
      .cells_row(row_value_s1),
      .cells_bit(bit_value_s1),
      .cells_same_row(same_row_s1),
      .cells_same_bit(same_bit_s1),
      .cells_fit(fit_s1),
      .cells_block(block_s1),
      .cells_cover(cover_s1)
  );

  assign rounds_s1 = (ROUNDS > 1) && ((free_s1 & has_rec_s1) != {S{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      mem_s2 <= mem_s1;
      unrep_s2 <= unrep_s1 || online_more_s1;
      rounds_s2 <= rounds_s1;
      cell_s2 <= cell_s1;
      row_s2 <= row_value_s1;
      bit_s2 <= bit_value_s1;
      online_s2 <= online_s1;
      tested_s2 <= tested_s1;
      online_target_s2 <= new_target_s1;
      slot_on_s2 <= slot_on_s1;
      slot_live_s2 <= slot_live_s1;
      same_row_s2 <= same_row_s1;
      same_bit_s2 <= same_bit_s1;
      fit_s2 <= fit_s1;
      block_s2 <= block_s1;
      cover_s2 <= cover_s1;
    end
  end

  // Search steps
  // Step t of a round runs in the cycle of step_start (t = 0) or step_q[t]. The round's
  // winner is registered in step_q[S], and in the cycle after it (take_q) its spares go to
  // the best cover or, after the last round, to the writer. The orderings load their start
  // state in the cycle before step 0, from stage 1 for the first round and from stage 2 for
  // the others, so no step waits on that select. Stage 2 holds its memory until the pick,
  // because the next memory issues only after the last round.
  wire [S:0] step_all = {step_q, step_start};
  wire [S-1:0] step_on = step_all[S-1:0];
  wire round_end = step_all[S];
  wire more_rounds = rounds_s2 && (round_q != ROUND_LAST);
  wire restart = take_q && more_rounds;
  wire pick = take_q && !more_rounds;
  wire descend_cols = (SC > 1) && round_q[0];
  wire descend_rows = (SR > 1) && round_q[ROUND_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= {S{1'b0}};
      take_q <= 1'b0;
      restart_q <= 1'b0;
      round_q <= {ROUND_W{1'b0}};
    end else begin
      step_q <= step_on;
      take_q <= round_end;
      restart_q <= restart;
      if (valid_s1) round_q <= {ROUND_W{1'b0}};
      else if (restart) round_q <= round_q + ROUND_ONE;
    end
  end

  wire [NORD-1:0] order_ok;
  wire [NORD*S-1:0] order_used;
  wire [NORD*S*CELL_W-1:0] order_pick;

  genvar order;
  generate
    for (order = 0; order < NORD; order = order + 1) begin : g_order
      localparam integer CODE = order_code(S, SC, order);
      hb_bira_order #(
          .SPARE_ROWS(SR),
          .SPARE_COLS(SC),
          .CELL_W(CELL_W),
          .KINDS(CODE)
      ) u_order (
          .clk(clk),
          .order_load(valid_s1),
          .order_restart(restart),
          .order_step(step_on),
          .order_descend_cols(descend_cols),
          .order_descend_rows(descend_rows),
          .order_load_cover(cover_s1),
          .order_load_slots(slot_live_s1),
          .order_restart_cover(cover_s2),
          .order_restart_slots(slot_live_s2),
          .order_cells(cell_s2),
          .order_slot_on(slot_on_s2),
          .order_tested(tested_s2),
          .order_fit(fit_s2),
          .order_same_row(same_row_s2),
          .order_same_bit(same_bit_s2),
          .order_block(block_s2),
          .order_ok(order_ok[order]),
          .order_used(order_used[S*order+:S]),
          .order_pick(order_pick[S*CELL_W*order+:S*CELL_W])
      );
    end
  endgenerate

  // Best cover over the rounds
  wire [S-1:0] search_used;
  wire [S*CELL_W-1:0] search_pick;
  wire search_found;

  hb_bira_best #(
      .SPARES (S),
      .ORDERS (NORD),
      .CELL_W (CELL_W),
      .COUNT_W(COUNT_W)
  ) u_best (
      .clk(clk),
      .rst_n(rst_n),
      .best_clear(valid_s1),
      .best_round_end(round_end),
      .best_restart(restart),
      .best_order_ok(order_ok),
      .best_order_used(order_used),
      .best_order_pick(order_pick),
      .best_used(search_used),
      .best_pick(search_pick),
      .best_found(search_found)
  );

  wire unrep_pick = unrep_s2 || !search_found;

  reg [S*TW-1:0] pick_target;
  reg [CELL_W-1:0] target_cell;

  always @(*) begin : b_target_spare
    integer target_entry;
    integer target_spare;
    pick_target = online_target_s2;
    target_cell = {CELL_W{1'b0}};
    for (target_spare = 0; target_spare < S; target_spare = target_spare + 1) begin
      target_cell = search_pick[CELL_W*target_spare+:CELL_W];
      if (!online_s2[target_spare]) begin
        pick_target[TW*target_spare+:TW] = {TW{1'b0}};
        for (target_entry = 0; target_entry < NCELL; target_entry = target_entry + 1) begin
          if (target_cell == target_entry[CELL_W-1:0]) begin
            if (target_spare < SR) pick_target[TW*target_spare+:TW] = row_s2[TW*target_entry+:TW];
            else pick_target[TW*target_spare+:TW] = bit_s2[TW*target_entry+:TW];
          end
        end
      end
    end
  end

  wire [ S-1:0] pick_writes = unrep_pick ? {S{1'b0}} : (online_s2 | search_used);
  wire [NM-1:0] pick_mem = MEM_ONE << mem_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_q   <= {NM{1'b0}};
      unrep_q <= {NM{1'b0}};
    end else if (start_take) begin
      new_q   <= {NM{1'b0}};
      unrep_q <= {NM{1'b0}};
    end else if (pick) begin
      if (pick_writes != {S{1'b0}}) new_q <= new_q | pick_mem;
      if (unrep_pick) unrep_q <= unrep_q | pick_mem;
    end
  end

  // Writes, one per cycle
  // A memory brings at most S writes and the next one arrives S + 2 cycles later, so the
  // queue is always empty when it is loaded.
  wire [S-1:0] wr_next = wr_left_q & ~(wr_left_q - SPARE_ONE);
  wire [1:0] wr_next_index = spare_index(wr_next);

  reg [TW-1:0] wr_next_target;
  always @(*) begin : b_wr_index
    integer wr_index;
    wr_next_target = {TW{1'b0}};
    for (wr_index = 0; wr_index < S; wr_index = wr_index + 1) begin
      if (wr_next[wr_index]) wr_next_target = wr_next_target | wr_target_q[TW*wr_index+:TW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_left_q <= {S{1'b0}};
      wr_target_q <= {S * TW{1'b0}};
      wr_mem_q <= {MEM_W{1'b0}};
      wr_p_q <= 1'b0;
      wr_mem_out_q <= {MEM_W{1'b0}};
      wr_spare_q <= 2'd0;
      wr_target_out_q <= {TW{1'b0}};
    end else begin
      wr_p_q <= (wr_left_q != {S{1'b0}});
      if (wr_left_q != {S{1'b0}}) begin
        wr_mem_out_q <= wr_mem_q;
        wr_spare_q <= wr_next_index;
        wr_target_out_q <= wr_next_target;
      end
      if (pick) begin
        wr_left_q <= pick_writes;
        wr_target_q <= pick_target;
        wr_mem_q <= mem_s2;
      end else begin
        wr_left_q <= wr_left_q & ~wr_next;
      end
    end
  end

  assign alloc_wr_p = wr_p_q;
  assign alloc_wr_mem = wr_mem_out_q;
  assign alloc_wr_spare = wr_spare_q;
  assign alloc_wr_target = wr_target_out_q;
  assign alloc_busy = busy_q;
  assign alloc_done_p = done_q;
  assign alloc_new = new_q;
  assign alloc_unrep = unrep_q;

endmodule
