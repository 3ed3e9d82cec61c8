// Shared spare allocator. After an analysis pass it takes the failing memories of the mask in
// index order, latches one memory's lane state through a registered mux, and searches every
// ordering of the spare kinds at once, one step per cycle, giving each step's spare to the
// first stored fail cell that is still open. The first ordering that covers every cell wins,
// and its spares and the lane's online spares go to the repair table one write per cycle.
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

  localparam integer NM = HB_NMEM;
  localparam integer SR = HB_SPARE_ROWS;
  localparam integer SC = HB_SPARE_COLS;
  localparam integer S = SR + SC;
  localparam integer E = 2 * SR * SC;
  localparam integer EV = (E > 0) ? E : 1;
  localparam integer TW = HB_TARGET_W;
  localparam integer BIT_W = 7;
  localparam integer MEM_W = 5;
  localparam integer CELL_W = (EV > 1) ? bits_for(EV - 1) : 1;
  localparam integer GAP_W = bits_for(S);
  localparam integer NORD = order_count(S, SC);

  // Lane state of one memory as the mux carries it
  localparam integer F_TAB_TARGET = 0;
  localparam integer F_TAB_VALID = F_TAB_TARGET + S * TW;
  localparam integer F_BIT = F_TAB_VALID + S;
  localparam integer F_ROW = F_BIT + EV * BIT_W;
  localparam integer F_CELL = F_ROW + EV * TW;
  localparam integer F_NEW_TARGET = F_CELL + EV;
  localparam integer F_NEW_VALID = F_NEW_TARGET + S * TW;
  localparam integer F_UNREP = F_NEW_VALID + S;
  localparam integer STATE_W = F_UNREP + 1;

  localparam [S-1:0] ROW_SPARES = (1 << SR) - 1;
  localparam [S-1:0] COL_SPARES = ~ROW_SPARES;
  localparam [GAP_W-1:0] GAP_ISSUE = S[GAP_W-1:0];
  localparam [GAP_W-1:0] GAP_ZERO = 0;
  localparam [GAP_W-1:0] GAP_ONE = 1;
  localparam [NM-1:0] MEM_ONE = 1;
  localparam [EV-1:0] CELL_ONE = 1;
  localparam [S-1:0] SPARE_ONE = 1;
  localparam [NORD-1:0] ORDER_ONE = 1;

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

  function [CELL_W-1:0] cell_index;
    input [EV-1:0] onehot;
    integer index;
    begin
      cell_index = {CELL_W{1'b0}};
      for (index = 0; index < EV; index = index + 1) begin
        if (onehot[index]) cell_index = cell_index | index[CELL_W-1:0];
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
  reg [EV-1:0] cell_s2;
  reg [EV*TW-1:0] row_s2;
  reg [EV*BIT_W-1:0] bit_s2;
  reg [S-1:0] online_s2;
  reg [S*TW-1:0] online_target_s2;
  reg [S-1:0] free_s2;
  reg [EV*EV-1:0] same_row_s2;
  reg [EV*EV-1:0] same_bit_s2;
  reg [EV*S-1:0] fit_s2;
  reg [EV-1:0] block_s2;
  reg [EV-1:0] cover_s2;
  reg [S:1] step_q;

  // Writer
  reg [S-1:0] wr_left_q;
  reg [S*TW-1:0] wr_target_q;
  reg [MEM_W-1:0] wr_mem_q;
  reg wr_p_q;
  reg [MEM_W-1:0] wr_mem_out_q;
  reg [1:0] wr_spare_q;
  reg [TW-1:0] wr_target_out_q;

  // Lane state of every memory, packed for the mux
  wire [NM*STATE_W-1:0] lane_state;

  genvar mem;
  generate
    for (mem = 0; mem < NM; mem = mem + 1) begin : g_pack
      assign lane_state[STATE_W*mem+:STATE_W] = {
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

  // Start, issue and done
  assign start_take = sched_alloc_start_p && !busy_q;
  assign issue = busy_q && (pend_q != {NM{1'b0}}) && (gap_q == GAP_ZERO);
  assign issue_onehot = pend_q & ~(pend_q - MEM_ONE);
  assign idle_now = (pend_q == {NM{1'b0}}) && !valid_s0 && !valid_s1 && !valid_s2 &&
      (step_q == {S{1'b0}}) && (wr_left_q == {S{1'b0}});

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
          gap_q <= gap_q - GAP_ONE;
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
  integer mux_index;
  always @(*) begin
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

  // A lane never reports an online spare on a valid entry, and masking it here keeps any
  // such spare from being written over a valid entry.
  wire [S-1:0] online_s1 = new_valid_s1 & ~tab_valid_s1;

  reg [EV*EV-1:0] same_row_s1;
  reg [EV*EV-1:0] same_bit_s1;
  reg [EV*S-1:0] fit_s1;
  reg [EV-1:0] block_s1;
  reg [EV-1:0] cover_s1;
  reg [TW-1:0] cell_target;
  reg [S-1:0] old_hit;
  reg [S-1:0] online_hit;
  reg [S-1:0] fit;
  reg row_online;
  reg col_online;
  integer entry;
  integer other;
  integer spare;
  integer higher;

  always @(*) begin
    same_row_s1 = {EV * EV{1'b0}};
    same_bit_s1 = {EV * EV{1'b0}};
    fit_s1 = {EV * S{1'b0}};
    block_s1 = {EV{1'b0}};
    cover_s1 = {EV{1'b0}};
    cell_target = {TW{1'b0}};
    old_hit = {S{1'b0}};
    online_hit = {S{1'b0}};
    fit = {S{1'b0}};
    row_online = 1'b0;
    col_online = 1'b0;
    for (entry = 0; entry < EV; entry = entry + 1) begin
      for (other = 0; other < EV; other = other + 1) begin
        same_row_s1[EV*entry+other] = cell_s1[other] &&
            (row_s1[TW*other+:TW] == row_s1[TW*entry+:TW]);
        same_bit_s1[EV*entry+other] = cell_s1[other] &&
            (bit_s1[BIT_W*other+:BIT_W] == bit_s1[BIT_W*entry+:BIT_W]);
      end

      // Spares aimed at the cell's row or bit
      for (spare = 0; spare < S; spare = spare + 1) begin
        if (spare < SR) cell_target = row_s1[TW*entry+:TW];
        else cell_target = {{(TW - BIT_W) {1'b0}}, bit_s1[BIT_W*entry+:BIT_W]};
        old_hit[spare] = tab_valid_s1[spare] && (tab_target_s1[TW*spare+:TW] == cell_target);
        online_hit[spare] = online_s1[spare] && (new_target_s1[TW*spare+:TW] == cell_target);
      end

      // A spare fits when no old spare of its kind at or above it holds the target
      for (spare = 0; spare < S; spare = spare + 1) begin
        fit[spare] = 1'b1;
        for (higher = spare; higher < S; higher = higher + 1) begin
          if ((higher < SR) == (spare < SR) && old_hit[higher]) fit[spare] = 1'b0;
        end
      end
      fit_s1[S*entry+:S] = fit;

      row_online = ((online_hit & fit & ROW_SPARES) != {S{1'b0}});
      col_online = ((online_hit & fit & COL_SPARES) != {S{1'b0}});
      block_s1[entry] = (((old_hit | online_hit) & COL_SPARES) != {S{1'b0}});
      cover_s1[entry] = cell_s1[entry] && (col_online || (row_online && !block_s1[entry]));
    end
  end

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
      unrep_s2 <= unrep_s1;
      cell_s2 <= cell_s1;
      row_s2 <= row_s1;
      bit_s2 <= bit_s1;
      online_s2 <= online_s1;
      online_target_s2 <= new_target_s1;
      free_s2 <= ~tab_valid_s1 & ~online_s1;
      same_row_s2 <= same_row_s1;
      same_bit_s2 <= same_bit_s1;
      fit_s2 <= fit_s1;
      block_s2 <= block_s1;
      cover_s2 <= cover_s1;
    end
  end

  // Search steps
  // Step t runs in the cycle of valid_s2 (t = 0) or step_q[t], and the pick in step_q[S].
  // Stage 2 holds its memory until the pick, because the next memory issues S + 1 cycles later.
  wire [S:0] step_all = {step_q, valid_s2};
  wire [S-1:0] step_on = step_all[S-1:0];
  wire step_first = valid_s2;
  wire step_any = (step_on != {S{1'b0}});
  wire pick = step_all[S];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= {S{1'b0}};
    end else begin
      step_q <= step_on;
    end
  end

  wire [NORD-1:0] order_ok;
  wire [NORD*S-1:0] order_used;
  wire [NORD*S*CELL_W-1:0] order_pick;

  genvar order;
  generate
    for (order = 0; order < NORD; order = order + 1) begin : g_order
      localparam integer CODE = order_code(S, SC, order);
      localparam [S-1:0] KINDS = CODE[S-1:0];

      reg [EV-1:0] cover_q;
      reg [S-1:0] used_q;
      reg bad_q;
      reg [S*CELL_W-1:0] pick_q;

      reg [EV-1:0] cover_in;
      reg [S-1:0] used_in;
      reg bad_in;
      reg [S*CELL_W-1:0] pick_in;
      reg column;
      reg [EV-1:0] open_cells;
      reg [EV-1:0] first_open;
      reg [CELL_W-1:0] first_cell;
      reg [S-1:0] fit_first;
      reg [EV-1:0] row_reach;
      reg [EV-1:0] bit_reach;
      reg [S-1:0] candidate;
      reg [S-1:0] chosen;
      reg [EV-1:0] cover_next;
      reg [S-1:0] used_next;
      reg bad_next;
      reg [S*CELL_W-1:0] pick_next;
      integer step;
      integer open_cell;
      integer spare_slot;

      always @(*) begin
        cover_in = step_first ? cover_s2 : cover_q;
        used_in  = step_first ? {S{1'b0}} : used_q;
        bad_in   = step_first ? 1'b0 : bad_q;
        pick_in  = step_first ? {S * CELL_W{1'b0}} : pick_q;

        // Kind of this step in this ordering
        column   = 1'b0;
        for (step = 0; step < S; step = step + 1) begin
          if (step_on[step] && KINDS[S-1-step]) column = 1'b1;
        end

        // First open cell and what its row or bit reaches
        open_cells = cell_s2 & ~cover_in;
        first_open = open_cells & ~(open_cells - CELL_ONE);
        first_cell = cell_index(first_open);
        fit_first  = {S{1'b0}};
        row_reach  = {EV{1'b0}};
        bit_reach  = {EV{1'b0}};
        for (open_cell = 0; open_cell < EV; open_cell = open_cell + 1) begin
          if (first_open[open_cell]) begin
            fit_first = fit_first | fit_s2[S*open_cell+:S];
            row_reach = row_reach | same_row_s2[EV*open_cell+:EV];
            bit_reach = bit_reach | same_bit_s2[EV*open_cell+:EV];
          end
        end

        // Lowest free spare of the kind that fits
        candidate = fit_first & free_s2 & ~used_in & (column ? COL_SPARES : ROW_SPARES);
        chosen = candidate & ~(candidate - SPARE_ONE);

        cover_next = cover_in;
        used_next = used_in;
        bad_next = bad_in;
        pick_next = pick_in;
        // A row would not cover a cell whose bit has a valid or online column, and the
        // ordering that gives it one ends there rather than spend a spare on nothing.
        if (!bad_in && open_cells != {EV{1'b0}}) begin
          if (chosen == {S{1'b0}} || (!column && (first_open & block_s2) != {EV{1'b0}})) begin
            bad_next = 1'b1;
          end else begin
            used_next = used_in | chosen;
            if (column) cover_next = cover_in | bit_reach;
            else cover_next = cover_in | (row_reach & ~block_s2);
            for (spare_slot = 0; spare_slot < S; spare_slot = spare_slot + 1) begin
              if (chosen[spare_slot]) pick_next[CELL_W*spare_slot+:CELL_W] = first_cell;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (step_any) begin
          cover_q <= cover_next;
          used_q  <= used_next;
          bad_q   <= bad_next;
          pick_q  <= pick_next;
        end
      end

      assign order_ok[order] = !bad_q && ((cell_s2 & ~cover_q) == {EV{1'b0}});
      assign order_used[S*order+:S] = used_q;
      assign order_pick[S*CELL_W*order+:S*CELL_W] = pick_q;
    end
  endgenerate

  // Covering ordering with the fewest spares, the first one of those on a tie. Spares left
  // free are what a retest can still use when a new spare turns out faulty.
  reg [NORD-1:0] fewest;
  reg [NORD-1:0] fewest_found;
  reg [GAP_W-1:0] used_count[0:NORD-1];
  integer spare_count;
  integer count_order;
  integer count_spare;

  always @(*) begin
    for (count_order = 0; count_order < NORD; count_order = count_order + 1) begin
      used_count[count_order] = {GAP_W{1'b0}};
      for (count_spare = 0; count_spare < S; count_spare = count_spare + 1) begin
        used_count[count_order] = used_count[count_order] +
            {{(GAP_W - 1) {1'b0}}, order_used[S*count_order+count_spare]};
      end
    end
    fewest = {NORD{1'b0}};
    fewest_found = {NORD{1'b0}};
    for (spare_count = S; spare_count >= 0; spare_count = spare_count - 1) begin
      for (count_order = 0; count_order < NORD; count_order = count_order + 1) begin
        fewest_found[count_order] = order_ok[count_order] &&
            (used_count[count_order] == spare_count[GAP_W-1:0]);
      end
      if (fewest_found != {NORD{1'b0}}) fewest = fewest_found;
    end
  end

  wire [NORD-1:0] winner = fewest & ~(fewest - ORDER_ONE);
  wire unrep_pick = unrep_s2 || (order_ok == {NORD{1'b0}});

  reg [S-1:0] search_used;
  reg [S*CELL_W-1:0] search_pick;
  reg [S*TW-1:0] pick_target;
  reg [CELL_W-1:0] target_cell;
  integer win_index;
  integer target_spare;
  integer target_entry;

  always @(*) begin
    search_used = {S{1'b0}};
    search_pick = {S * CELL_W{1'b0}};
    for (win_index = 0; win_index < NORD; win_index = win_index + 1) begin
      if (winner[win_index]) begin
        search_used = search_used | order_used[S*win_index+:S];
        search_pick = search_pick | order_pick[S*CELL_W*win_index+:S*CELL_W];
      end
    end
    pick_target = online_target_s2;
    target_cell = {CELL_W{1'b0}};
    for (target_spare = 0; target_spare < S; target_spare = target_spare + 1) begin
      target_cell = search_pick[CELL_W*target_spare+:CELL_W];
      if (!online_s2[target_spare]) begin
        pick_target[TW*target_spare+:TW] = {TW{1'b0}};
        for (target_entry = 0; target_entry < EV; target_entry = target_entry + 1) begin
          if (target_cell == target_entry[CELL_W-1:0]) begin
            if (target_spare < SR) pick_target[TW*target_spare+:TW] = row_s2[TW*target_entry+:TW];
            else
              pick_target[TW*target_spare+:TW] = {
                {(TW - BIT_W) {1'b0}}, bit_s2[BIT_W*target_entry+:BIT_W]
              };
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
  // A memory brings at most S writes and the next one arrives S + 1 cycles later, so the
  // queue is always empty when it is loaded.
  wire [S-1:0] wr_next = wr_left_q & ~(wr_left_q - SPARE_ONE);
  wire [1:0] wr_next_index = spare_index(wr_next);

  reg [TW-1:0] wr_next_target;
  integer wr_index;
  always @(*) begin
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
