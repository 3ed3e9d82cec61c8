// Lane part of the redundancy analysis. A failing read is split against the old spares and
// registered, and a filter on the registered state drops it when the spares of the pass or
// the fail store already hold each of its failing bits. Passed words wait in a queue for a
// two-stage update step: the first stage checks the word again and works out the row
// requests and row picks, the second the column requests, column picks and store update.
// The lane holds a read while the queue could not take the fails of that read and of every
// read still in flight.
module hb_bira_lane (
    clk,
    rst_n,
    sched_bira_clr_p,
    bira_en,
    tab_valid,
    tab_target,
    spare_flag,
    spare_more,
    lane_read_p,
    lane_credit_clean,
    lane_credit_drop,
    lane_cmp_fail_s1,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
    bira_hold,
    bira_busy,
    bira_fail,
    bira_unrep,
    bira_new_valid,
    bira_new_target,
    bira_store_valid,
    bira_store_row,
    bira_store_bit
);
  parameter integer LANE = 0;
  `include "hb_defs.vh"
  `include "hb_cfg.vh"
  parameter integer RAW = HB_MEM_RAW[16*LANE+:16];
  parameter integer CAW = HB_MEM_CAW[16*LANE+:16];
  parameter integer AW = HB_MEM_AW[16*LANE+:16];
  parameter integer DW = HB_MEM_WIDTH[16*LANE+:16];
  parameter integer BW = HB_MEM_BW[16*LANE+:16];
  parameter integer STAGES = HB_MEM_STAGES[16*LANE+:16];
  parameter integer RLAT = HB_MEM_RLAT[16*LANE+:16];
  parameter integer SPARE_ROWS = HB_SPARE_ROWS;
  parameter integer SPARE_COLS = HB_SPARE_COLS;
  // A read returns its credit at the latest two cycles after its compare (the word register
  // and the registered filter drop), so this covers every read the lane has in flight.
  parameter integer DEPTH = 5 + 2 * STAGES + RLAT;

  localparam integer SR = SPARE_ROWS;
  localparam integer SC = SPARE_COLS;
  localparam integer S = SR + SC;
  localparam integer E = 2 * SR * SC;
  localparam integer EV = (E > 0) ? E : 1;
  localparam integer SCV = (SC > 0) ? SC : 1;
  localparam integer K = 2 * SC;
  localparam integer KV = (K > 0) ? K : 1;
  localparam integer TW = HB_TARGET_W;
  localparam integer SBW = 7;
  localparam integer CT = ((SC > SR) ? SC : SR) + 1;
  localparam integer CRW = (DEPTH < 16) ? 4 : 6;
  localparam integer RQ = 1 + EV;
  localparam integer CQ = SCV + KV + EV;
  localparam integer QW = RAW + SR + SCV + KV + KV * BW + 1;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire bira_en;
  input wire [S-1:0] tab_valid;
  input wire [S*TW-1:0] tab_target;
  input wire [S-1:0] spare_flag;
  input wire [S-1:0] spare_more;
  input wire lane_read_p;
  input wire lane_credit_clean;
  input wire lane_credit_drop;
  input wire lane_cmp_fail_s1;
  input wire [DW-1:0] lane_cmp_bits_s1;
  input wire [AW-1:0] lane_cmp_addr_s1;
  output wire bira_hold;
  output wire bira_busy;
  output wire bira_fail;
  output wire bira_unrep;
  output wire [S-1:0] bira_new_valid;
  output wire [S*TW-1:0] bira_new_target;
  output wire [EV-1:0] bira_store_valid;
  output wire [EV*TW-1:0] bira_store_row;
  output wire [EV*SBW-1:0] bira_store_bit;

  // Counts are thermometer trees over up to 16 flags. Bit k says that at least k + 1 flags
  // are set, up to one more than the spares of either kind, which is all that a count is
  // ever compared with.
  function automatic [CT-1:0] count_floor;
    input [15:0] flags;
    reg [16*CT-1:0] nodes;
    reg [CT-1:0] left;
    reg [CT-1:0] right;
    integer width;
    integer node;
    integer level;
    integer part;
    begin
      for (node = 0; node < 16; node = node + 1) begin
        nodes[node*CT+:CT] = {{(CT - 1) {1'b0}}, flags[node]};
      end
      for (width = 8; width >= 1; width = width / 2) begin
        for (node = 0; node < width; node = node + 1) begin
          left  = nodes[2*node*CT+:CT];
          right = nodes[(2*node+1)*CT+:CT];
          for (level = 0; level < CT; level = level + 1) begin
            nodes[node*CT+level] = left[level] | right[level];
            for (part = 0; part < level; part = part + 1) begin
              nodes[node*CT+level] = nodes[node*CT+level] | (left[part] & right[level-1-part]);
            end
          end
        end
      end
      count_floor = nodes[0+:CT];
    end
  endfunction

  // Entry n of a decreasing flag vector, n given as a thermometer code
  function automatic at_rows;
    input [SR:0] over;
    input [CT-1:0] rows;
    integer index;
    begin
      at_rows = over[0];
      for (index = 1; index <= SR; index = index + 1) begin
        at_rows = at_rows & (over[index] | !rows[index-1]);
      end
    end
  endfunction

  function automatic col_taken;
    input [SCV-1:0] valid;
    input [SCV*BW-1:0] bits;
    input [BW-1:0] target;
    integer index;
    begin
      col_taken = 1'b0;
      for (index = 0; index < SC; index = index + 1) begin
        if (valid[index] && bits[index*BW+:BW] == target) col_taken = 1'b1;
      end
    end
  endfunction

  // Whether a flag is the lowest set one of up to 16, from an OR of the flags below it
  // rather than from a carry chain
  function automatic lowest_at;
    input [15:0] flags;
    input integer index;
    begin
      lowest_at = flags[index] && !(|(flags & ((16'd1 << index) - 16'd1)));
    end
  endfunction

  // Spare choice: the lowest usable spare without recorded fails, else the lowest one
  // without MORE
  function automatic [SR-1:0] pick_row;
    input [SR-1:0] usable;
    input [SR-1:0] flag;
    input [SR-1:0] more;
    reg [SR-1:0] clean;
    reg [SR-1:0] plain;
    integer spare;
    begin
      clean = usable & ~flag & ~more;
      plain = (clean != {SR{1'b0}}) ? clean : (usable & ~more);
      for (spare = 0; spare < SR; spare = spare + 1) begin
        pick_row[spare] = lowest_at({{(16 - SR) {1'b0}}, plain}, spare);
      end
    end
  endfunction

  function automatic [SCV-1:0] pick_col;
    input [SCV-1:0] usable;
    input [SCV-1:0] flag;
    input [SCV-1:0] more;
    reg [SCV-1:0] clean;
    reg [SCV-1:0] plain;
    integer spare;
    begin
      clean = usable & ~flag & ~more;
      plain = (clean != {SCV{1'b0}}) ? clean : (usable & ~more);
      for (spare = 0; spare < SCV; spare = spare + 1) begin
        pick_col[spare] = lowest_at({{(16 - SCV) {1'b0}}, plain}, spare);
      end
    end
  endfunction

  // Analysis state
  reg [SR-1:0] bira_nr_valid_q;
  reg [SR*RAW-1:0] bira_nr_row_q;
  reg [SCV-1:0] bira_nc_valid_q;
  reg [SCV*BW-1:0] bira_nc_bit_q;
  reg [EV-1:0] bira_st_valid_q;
  reg [EV*RAW-1:0] bira_st_row_q;
  reg [EV*BW-1:0] bira_st_bit_q;
  reg [EV*SR-1:0] bira_st_elig_q;
  reg bira_unrep_q;
  reg bira_fail_q;
  reg bira_recheck_q;

  // Spares of each kind
  wire [SR-1:0] flag_row = spare_flag[SR-1:0];
  wire [SR-1:0] more_row = spare_more[SR-1:0];
  wire [SCV-1:0] flag_col;
  wire [SCV-1:0] more_col;
  wire [SCV*BW-1:0] old_col_bit;

  genvar spare_index;
  generate
    if (SC > 0) begin : g_col_spares
      assign flag_col = spare_flag[S-1:SR];
      assign more_col = spare_more[S-1:SR];
      for (spare_index = 0; spare_index < SC; spare_index = spare_index + 1) begin : g_old
        assign old_col_bit[spare_index*BW+:BW] = tab_target[(SR+spare_index)*TW+:BW];
      end
    end else begin : g_no_col_spares
      assign flag_col = 1'b0;
      assign more_col = 1'b0;
      assign old_col_bit = {BW{1'b0}};
    end
  endgenerate

  wire [ SR-1:0] free_row = ~tab_valid[SR-1:0] & ~bira_nr_valid_q;
  wire [SCV-1:0] free_col;
  generate
    if (SC > 0) begin : g_free_col
      assign free_col = ~tab_valid[S-1:SR] & ~bira_nc_valid_q;
    end else begin : g_no_free_col
      assign free_col = 1'b0;
    end
  endgenerate
  wire [CT-1:0] free_cols = count_floor({{(16 - SCV) {1'b0}}, free_col});

  // Word split
  wire bira_accept_s1 = bira_en && lane_cmp_fail_s1 && !sched_bira_clr_p;
  wire [RAW-1:0] bira_row_s1 = lane_cmp_addr_s1[AW-1:CAW];
  wire [SR-1:0] bira_elig_s1;
  wire [SCV-1:0] bira_ahit_s1;
  wire [KV-1:0] bira_cell_valid_s1;
  wire [KV*BW-1:0] bira_cell_bit_s1;
  wire bira_many_s1;

  generate
    if (CAW > 0) begin : g_col_part
      wire bira_col_unused = ^lane_cmp_addr_s1[CAW-1:0];
    end
  endgenerate

  // Table copy for the word split
  // The table changes only between passes, a broadcast or more before the next failing
  // read, so the split may see it a cycle late. That takes the table's fan-out off the path
  // into the split registers.
  reg [S-1:0] split_tab_valid_q;
  reg [S*TW-1:0] split_tab_target_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_tab_valid_q  <= {S{1'b0}};
      split_tab_target_q <= {S * TW{1'b0}};
    end else begin
      split_tab_valid_q  <= tab_valid;
      split_tab_target_q <= tab_target;
    end
  end

  hb_bira_word #(
      .RAW(RAW),
      .DW(DW),
      .BW(BW),
      .SPARE_ROWS(SR),
      .SPARE_COLS(SC)
  ) u_word (
      .tab_valid(split_tab_valid_q),
      .tab_target(split_tab_target_q),
      .word_row(bira_row_s1),
      .word_bits(lane_cmp_bits_s1),
      .word_elig(bira_elig_s1),
      .word_ahit(bira_ahit_s1),
      .word_cell_valid(bira_cell_valid_s1),
      .word_cell_bit(bira_cell_bit_s1),
      .word_many(bira_many_s1)
  );

  reg bira_valid_s2;
  reg [RAW-1:0] bira_row_s2;
  reg [SR-1:0] bira_elig_s2;
  reg [SCV-1:0] bira_ahit_s2;
  reg [KV-1:0] bira_cell_valid_s2;
  reg [KV*BW-1:0] bira_cell_bit_s2;
  reg bira_many_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_valid_s2 <= 1'b0;
    end else begin
      bira_valid_s2 <= bira_accept_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_row_s2 <= {RAW{1'b0}};
      bira_elig_s2 <= {SR{1'b0}};
      bira_ahit_s2 <= {SCV{1'b0}};
      bira_cell_valid_s2 <= {KV{1'b0}};
      bira_cell_bit_s2 <= {KV * BW{1'b0}};
      bira_many_s2 <= 1'b0;
    end else if (bira_accept_s1) begin
      bira_row_s2 <= bira_row_s1;
      bira_elig_s2 <= bira_elig_s1;
      bira_ahit_s2 <= bira_ahit_s1;
      bira_cell_valid_s2 <= bira_cell_valid_s1;
      bira_cell_bit_s2 <= bira_cell_bit_s1;
      bira_many_s2 <= bira_many_s1;
    end
  end

  // Filter
  // Cells that are covered here stay covered, since spares are never given back and a
  // stored cell leaves the store only under a new spare, so the queue keeps only the rest.
  reg filter_row_new;
  reg [SCV-1:0] filter_ahit;
  reg [KV-1:0] filter_cell;
  reg filter_many;
  wire filter_push;
  wire filter_drop;

  always @(*) begin : b_filter
    integer spare;
    integer item;
    integer entry;
    filter_row_new = 1'b0;
    for (spare = 0; spare < SR; spare = spare + 1) begin
      if (bira_nr_valid_q[spare] && bira_nr_row_q[spare*RAW+:RAW] == bira_row_s2)
        filter_row_new = 1'b1;
    end
    filter_ahit = {SCV{1'b0}};
    for (spare = 0; spare < SC; spare = spare + 1) begin
      filter_ahit[spare] = bira_ahit_s2[spare] &&
          !col_taken(bira_nc_valid_q, bira_nc_bit_q, old_col_bit[spare*BW+:BW]);
    end
    filter_cell = {KV{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      filter_cell[item] = bira_cell_valid_s2[item] && !filter_row_new &&
          !col_taken(bira_nc_valid_q, bira_nc_bit_q, bira_cell_bit_s2[item*BW+:BW]);
      for (entry = 0; entry < E; entry = entry + 1) begin
        if (bira_st_valid_q[entry] && bira_st_row_q[entry*RAW+:RAW] == bira_row_s2 &&
            bira_st_bit_q[entry*BW+:BW] == bira_cell_bit_s2[item*BW+:BW])
          filter_cell[item] = 1'b0;
      end
    end
    filter_many = bira_many_s2 && !filter_row_new;
  end

  assign filter_push = bira_valid_s2 && !bira_unrep_q && !sched_bira_clr_p &&
      ((filter_ahit != {SCV{1'b0}}) || (filter_cell != {KV{1'b0}}) || filter_many);
  assign filter_drop = bira_valid_s2 && !filter_push;

  // Queue
  // Entries shift toward the head, so the first stage always reads register 0.
  wire [QW-1:0] queue_in = {
    bira_row_s2, bira_elig_s2, filter_ahit, filter_cell, bira_cell_bit_s2, filter_many
  };
  reg [DEPTH*QW-1:0] queue_q;
  reg [CRW-1:0] queue_count_q;
  reg queue_head_valid_q;
  reg step_s2_q;
  wire queue_pop = queue_head_valid_q && !step_s2_q;
  wire [CRW-1:0] queue_count_next = queue_count_q + {{(CRW - 1) {1'b0}}, filter_push} -
      {{(CRW - 1) {1'b0}}, queue_pop};

  // The head flag is a register of its own because every stage 1 term reads it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= {CRW{1'b0}};
      queue_head_valid_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      queue_count_q <= {CRW{1'b0}};
      queue_head_valid_q <= 1'b0;
    end else begin
      queue_count_q <= queue_count_next;
      queue_head_valid_q <= (queue_count_next != {CRW{1'b0}});
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_queue
      wire [QW-1:0] behind;
      if (slot + 1 < DEPTH) begin : g_shift
        assign behind = queue_q[(slot+1)*QW+:QW];
      end else begin : g_last
        assign behind = queue_q[slot*QW+:QW];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_q[slot*QW+:QW] <= {QW{1'b0}};
        end else if (queue_pop) begin
          queue_q[slot*QW+:QW] <= (filter_push && queue_count_q == slot + 1) ? queue_in : behind;
        end else if (filter_push && queue_count_q == slot) begin
          queue_q[slot*QW+:QW] <= queue_in;
        end
      end
    end
  endgenerate

  // Credits
  // Every read of the lane takes one at issue and gives it back on a clean compare, a drop
  // at the port, a filter drop (registered) or when its word leaves the queue.
  reg [CRW-1:0] bira_credit_q;
  reg bira_drop_q;
  wire [CRW-1:0] credit_back = {{(CRW - 1) {1'b0}}, lane_credit_clean} +
      {{(CRW - 1) {1'b0}}, lane_credit_drop} + {{(CRW - 1) {1'b0}}, bira_drop_q} +
      {{(CRW - 1) {1'b0}}, queue_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_credit_q <= DEPTH[CRW-1:0];
      bira_drop_q   <= 1'b0;
    end else begin
      bira_drop_q <= filter_drop && !sched_bira_clr_p;
      if (!bira_en || sched_bira_clr_p) bira_credit_q <= DEPTH[CRW-1:0];
      else bira_credit_q <= bira_credit_q + credit_back - {{(CRW - 1) {1'b0}}, lane_read_p};
    end
  end

  assign bira_hold = bira_en && (bira_credit_q == {CRW{1'b0}});

  // First stage: the head word against the state
  wire [RAW-1:0] head_row;
  wire [SR-1:0] head_elig;
  wire [SCV-1:0] head_ahit;
  wire [KV-1:0] head_cell;
  wire [KV*BW-1:0] head_cell_bit;
  wire head_many;
  assign head_many = queue_q[0];
  assign head_cell_bit = queue_q[1+:KV*BW];
  assign head_cell = queue_q[1+KV*BW+:KV];
  assign head_ahit = queue_q[1+KV*BW+KV+:SCV];
  assign head_elig = queue_q[1+KV*BW+KV+SCV+:SR];
  assign head_row = queue_q[1+KV*BW+KV+SCV+SR+:RAW];

  // Stage 1 results count only when step_go is high, so the word terms are gated by the
  // head flag alone and step_s2_q stays off their paths
  wire step_go = !step_s2_q && !bira_unrep_q && (queue_head_valid_q || bira_recheck_q);
  wire word_live = queue_head_valid_q;

  reg row_new;
  reg [EV-1:0] row_match;
  reg [SCV-1:0] a_open;
  reg [KV-1:0] b_fresh;
  reg [EV*KV-1:0] bit_match;
  reg [CT-1:0] row_cells;
  reg row_want;

  always @(*) begin : b_word
    integer spare;
    integer item;
    integer entry;
    reg [KV-1:0] b_open;
    row_new = 1'b0;
    for (spare = 0; spare < SR; spare = spare + 1) begin
      if (bira_nr_valid_q[spare] && bira_nr_row_q[spare*RAW+:RAW] == head_row) row_new = 1'b1;
    end
    row_new   = row_new && word_live;

    row_match = {EV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      row_match[entry] = word_live && bira_st_valid_q[entry] &&
          bira_st_row_q[entry*RAW+:RAW] == head_row;
    end

    a_open = {SCV{1'b0}};
    for (spare = 0; spare < SC; spare = spare + 1) begin
      a_open[spare] = word_live && head_ahit[spare] &&
          !col_taken(bira_nc_valid_q, bira_nc_bit_q, old_col_bit[spare*BW+:BW]);
    end

    b_open = {KV{1'b0}};
    b_fresh = {KV{1'b0}};
    bit_match = {EV * KV{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      b_open[item] = word_live && head_cell[item] && !row_new &&
          !col_taken(bira_nc_valid_q, bira_nc_bit_q, head_cell_bit[item*BW+:BW]);
      b_fresh[item] = b_open[item];
      for (entry = 0; entry < E; entry = entry + 1) begin
        bit_match[entry*KV+item] = bira_st_valid_q[entry] &&
            bira_st_bit_q[entry*BW+:BW] == head_cell_bit[item*BW+:BW];
        if (row_match[entry] && bit_match[entry*KV+item]) b_fresh[item] = 1'b0;
      end
    end

    row_cells = count_floor({{(16 - EV - KV - SCV) {1'b0}}, row_match, b_fresh, a_open});
    row_want  = word_live && !row_new && (head_many || ((row_cells & ~free_cols) != {CT{1'b0}}));
  end

  // Stored cells among themselves
  reg [EV*EV-1:0] same_row;
  reg [EV*EV-1:0] same_bit;

  always @(*) begin : b_pairs
    integer entry;
    integer peer;
    for (entry = 0; entry < EV; entry = entry + 1) begin
      for (peer = 0; peer < EV; peer = peer + 1) begin
        same_row[entry*EV+peer] = (entry < E) && bira_st_valid_q[entry] && bira_st_valid_q[peer] &&
            bira_st_row_q[entry*RAW+:RAW] == bira_st_row_q[peer*RAW+:RAW];
        same_bit[entry*EV+peer] = (entry < E) && bira_st_valid_q[entry] && bira_st_valid_q[peer] &&
            bira_st_bit_q[entry*BW+:BW] == bira_st_bit_q[peer*BW+:BW];
      end
    end
  end

  // Row requests
  // The word row counts its cells on old columns too. Those take columns of their own, so
  // the row needs a spare row once the rest of its cells cannot fit in the columns left.
  reg [EV-1:0] entry_row_want;
  reg [EV-1:0] entry_row_first;

  always @(*) begin : b_row_requests
    integer entry;
    integer peer;
    entry_row_want = {EV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      entry_row_want[entry] = !bira_unrep_q && bira_st_valid_q[entry] && !row_match[entry] &&
          ((count_floor({{(16 - EV) {1'b0}}, same_row[entry*EV+:EV]}) & ~free_cols) != {CT{1'b0}});
    end
    // Entries of one row all want or all do not, so the first entry of each row asks for
    // it, whatever the others want
    entry_row_first = entry_row_want;
    for (entry = 0; entry < E; entry = entry + 1) begin
      for (peer = 0; peer < entry; peer = peer + 1) begin
        if (same_row[entry*EV+peer]) entry_row_first[entry] = 1'b0;
      end
    end
  end

  // Row picks
  // Requests are served in a fixed order, the word row first, each from the spares above
  // the old rows on its target. The usable sets are nested, so the fixed order finds an
  // assignment whenever one exists. The word row's request is the latest input, so the
  // picks are made both with and without it and the request selects one set at the end.
  // The targets and the shortage are left to stage 2, which reads the same state.
  reg [SR*RQ-1:0] row_chosen;
  reg [SR*SR-1:0] row_pick;
  reg [SR-1:0] row_grant;
  reg row_extra;
  reg [CT-1:0] row_rows_after;
  reg row_word_open;
  reg [EV-1:0] row_entry_closed;

  always @(*) begin : b_row_picks
    integer round;
    integer request;
    integer entry;
    reg [EV-1:0] entries_left;
    reg [EV-1:0] first;
    reg [SR*EV-1:0] entry_rank;
    reg [SR*RQ-1:0] chosen_with;
    reg [SR*RQ-1:0] chosen_without;
    reg [SR*SR-1:0] pick_with;
    reg [SR*SR-1:0] pick_without;
    reg [SR-1:0] left_with;
    reg [SR-1:0] left_without;
    reg [CT-1:0] rows_after_with;
    reg [CT-1:0] rows_after_without;
    reg [EV-1:0] closed_with;
    reg [EV-1:0] closed_without;
    reg extra_with;
    reg extra_without;
    reg [RQ-1:0] chosen;
    reg [SR-1:0] usable;
    reg [SR-1:0] pick;

    // Stored rows in request order
    entries_left = entry_row_first;
    extra_with   = 1'b0;
    for (round = 0; round < SR; round = round + 1) begin
      for (entry = 0; entry < EV; entry = entry + 1) begin
        first[entry] = lowest_at({{(16 - EV) {1'b0}}, entries_left}, entry);
      end
      entry_rank[round*EV+:EV] = first;
      entries_left = entries_left & ~first;
      if (round == SR - 1) extra_with = (first != {EV{1'b0}});
    end
    extra_without = (entries_left != {EV{1'b0}});
    extra_with = extra_with || extra_without;

    for (round = 0; round < SR; round = round + 1) begin
      chosen_without[round*RQ+:RQ] = {entry_rank[round*EV+:EV], 1'b0};
      if (round == 0) chosen_with[0+:RQ] = {{(RQ - 1) {1'b0}}, 1'b1};
      else chosen_with[round*RQ+:RQ] = {entry_rank[(round-1)*EV+:EV], 1'b0};
    end

    // With the word row
    left_with = free_row;
    for (round = 0; round < SR; round = round + 1) begin
      chosen = chosen_with[round*RQ+:RQ];
      usable = chosen[0] ? head_elig : {SR{1'b0}};
      for (request = 1; request < RQ; request = request + 1) begin
        if (chosen[request]) usable = usable | bira_st_elig_q[(request-1)*SR+:SR];
      end
      pick = pick_row(usable & left_with, flag_row, more_row);
      pick_with[round*SR+:SR] = pick;
      left_with = left_with & ~pick;
    end

    // Without it
    left_without = free_row;
    for (round = 0; round < SR; round = round + 1) begin
      chosen = chosen_without[round*RQ+:RQ];
      usable = {SR{1'b0}};
      for (request = 1; request < RQ; request = request + 1) begin
        if (chosen[request]) usable = usable | bira_st_elig_q[(request-1)*SR+:SR];
      end
      pick = pick_row(usable & left_without, flag_row, more_row);
      pick_without[round*SR+:SR] = pick;
      left_without = left_without & ~pick;
    end

    // Row terms of the column requests, for both choices, so stage 2 starts from registers
    rows_after_with = count_floor({{(16 - SR) {1'b0}}, left_with});
    rows_after_without = count_floor({{(16 - SR) {1'b0}}, left_without});
    for (entry = 0; entry < EV; entry = entry + 1) begin
      closed_with[entry] = !(|(bira_st_elig_q[entry*SR+:SR] & left_with));
      closed_without[entry] = !(|(bira_st_elig_q[entry*SR+:SR] & left_without));
    end
    row_rows_after = row_want ? rows_after_with : rows_after_without;
    row_word_open = |(head_elig & (row_want ? left_with : left_without));
    row_entry_closed = row_want ? closed_with : closed_without;

    row_chosen = row_want ? chosen_with : chosen_without;
    row_pick = row_want ? pick_with : pick_without;
    row_extra = row_want ? extra_with : extra_without;
    row_grant = {SR{1'b0}};
    for (round = 0; round < SR; round = round + 1) row_grant = row_grant | row_pick[round*SR+:SR];
  end

  reg [EV-1:0] row_drop;

  always @(*) begin : b_row_drop
    integer entry;
    for (entry = 0; entry < EV; entry = entry + 1) begin
      row_drop[entry] = (entry < E) && bira_st_valid_q[entry] &&
          (entry_row_want[entry] || (row_want && row_match[entry]));
    end
  end

  // Column counts against every possible number of rows left, so the second stage only
  // selects by the count that the row picks leave
  localparam integer RC = SR + 1;
  reg [EV*RC-1:0] bit_over;
  reg [KV*RC-1:0] cell_over;

  always @(*) begin : b_col_counts
    integer entry;
    integer item;
    integer rows;
    reg [CT-1:0] cells;
    reg [EV-1:0] on_bit;
    bit_over = {EV * RC{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      cells = count_floor({{(16 - EV) {1'b0}}, same_bit[entry*EV+:EV] & ~row_drop});
      for (rows = 0; rows < RC; rows = rows + 1) bit_over[entry*RC+rows] = cells[rows];
    end
    cell_over = {KV * RC{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      for (entry = 0; entry < EV; entry = entry + 1) begin
        on_bit[entry] = bit_match[entry*KV+item] && !row_drop[entry];
      end
      cells = count_floor({{(16 - EV) {1'b0}}, on_bit});
      cell_over[item*RC] = 1'b1;
      for (rows = 1; rows < RC; rows = rows + 1) cell_over[item*RC+rows] = cells[rows-1];
    end
  end

  // A step changes nothing when its word is covered and no stored row asks for a spare
  wire step_change = row_want || (a_open != {SCV{1'b0}}) || (b_fresh != {KV{1'b0}}) ||
      (entry_row_want != {EV{1'b0}});

  // Second stage registers
  // They load in every cycle and only step_s2_q says that they hold a step. An enable
  // would put the late step_change on a few hundred flops.
  reg [RAW-1:0] step_row_q;
  reg [SR-1:0] step_elig_q;
  reg [KV*BW-1:0] step_cell_bit_q;
  reg [KV-1:0] step_fresh_q;
  reg [SCV-1:0] step_a_open_q;
  reg step_row_want_q;
  reg [EV*KV-1:0] step_bit_match_q;
  reg [EV*EV-1:0] step_same_bit_q;
  reg [EV*RC-1:0] step_bit_over_q;
  reg [KV*RC-1:0] step_cell_over_q;
  reg [EV-1:0] step_row_drop_q;
  reg [SR-1:0] step_row_grant_q;
  reg [SR*RQ-1:0] step_row_chosen_q;
  reg [SR*SR-1:0] step_row_pick_q;
  reg step_row_extra_q;
  reg [CT-1:0] step_rows_after_q;
  reg step_word_open_q;
  reg [EV-1:0] step_entry_closed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s2_q <= 1'b0;
    end else begin
      step_s2_q <= step_go && step_change && !sched_bira_clr_p;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_row_q <= {RAW{1'b0}};
      step_elig_q <= {SR{1'b0}};
      step_cell_bit_q <= {KV * BW{1'b0}};
      step_fresh_q <= {KV{1'b0}};
      step_a_open_q <= {SCV{1'b0}};
      step_row_want_q <= 1'b0;
      step_bit_match_q <= {EV * KV{1'b0}};
      step_same_bit_q <= {EV * EV{1'b0}};
      step_bit_over_q <= {EV * RC{1'b0}};
      step_cell_over_q <= {KV * RC{1'b0}};
      step_row_drop_q <= {EV{1'b0}};
      step_row_grant_q <= {SR{1'b0}};
      step_row_chosen_q <= {SR * RQ{1'b0}};
      step_row_pick_q <= {SR * SR{1'b0}};
      step_row_extra_q <= 1'b0;
      step_rows_after_q <= {CT{1'b0}};
      step_word_open_q <= 1'b0;
      step_entry_closed_q <= {EV{1'b0}};
    end else begin
      step_row_q <= head_row;
      step_elig_q <= head_elig;
      step_cell_bit_q <= head_cell_bit;
      step_fresh_q <= b_fresh;
      step_a_open_q <= a_open;
      step_row_want_q <= row_want;
      step_bit_match_q <= bit_match;
      step_same_bit_q <= same_bit;
      step_bit_over_q <= bit_over;
      step_cell_over_q <= cell_over;
      step_row_drop_q <= row_drop;
      step_row_grant_q <= row_grant;
      step_row_chosen_q <= row_chosen;
      step_row_pick_q <= row_pick;
      step_row_extra_q <= row_extra;
      step_rows_after_q <= row_rows_after;
      step_word_open_q <= row_word_open;
      step_entry_closed_q <= row_entry_closed;
    end
  end

  // Row targets and shortage of the row picks
  reg [SR*RAW-1:0] step_row_target;
  reg step_short_rows;

  always @(*) begin : b_row_targets
    integer round;
    integer request;
    integer spare;
    reg [RQ-1:0] chosen;
    reg [SR-1:0] pick;
    reg [RAW-1:0] target;
    step_row_target = {SR * RAW{1'b0}};
    step_short_rows = step_row_extra_q;
    for (round = 0; round < SR; round = round + 1) begin
      chosen = step_row_chosen_q[round*RQ+:RQ];
      pick   = step_row_pick_q[round*SR+:SR];
      target = chosen[0] ? step_row_q : {RAW{1'b0}};
      for (request = 1; request < RQ; request = request + 1) begin
        if (chosen[request]) target = target | bira_st_row_q[(request-1)*RAW+:RAW];
      end
      if (chosen != {RQ{1'b0}} && pick == {SR{1'b0}}) step_short_rows = 1'b1;
      for (spare = 0; spare < SR; spare = spare + 1) begin
        if (pick[spare]) step_row_target[spare*RAW+:RAW] = target;
      end
    end
  end

  // Column requests, counted after the rows of the same step
  reg [CT-1:0] rows_after;
  reg word_row_open;
  reg [EV-1:0] entry_col_want;
  reg [EV-1:0] entry_col_first;
  reg [KV-1:0] cell_col_want;

  always @(*) begin : b_col_requests
    integer entry;
    integer peer;
    integer item;
    rows_after = step_rows_after_q;
    word_row_open = step_word_open_q;

    entry_col_want = {EV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      entry_col_want[entry] = bira_st_valid_q[entry] && !step_row_drop_q[entry] &&
          (at_rows(step_bit_over_q[entry*RC+:RC], rows_after) || step_entry_closed_q[entry]);
    end

    cell_col_want = {KV{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      cell_col_want[item] = step_fresh_q[item] && !step_row_want_q &&
          (at_rows(step_cell_over_q[item*RC+:RC], rows_after) || !word_row_open);
    end

    entry_col_first = entry_col_want;
    for (entry = 0; entry < E; entry = entry + 1) begin
      for (peer = 0; peer < entry; peer = peer + 1) begin
        if (entry_col_want[peer] && step_same_bit_q[entry*EV+peer]) entry_col_first[entry] = 1'b0;
      end
      for (item = 0; item < K; item = item + 1) begin
        if (cell_col_want[item] && step_bit_match_q[entry*KV+item]) entry_col_first[entry] = 1'b0;
      end
    end
  end

  // Column picks
  // Cells on old columns come first and may only use the columns above theirs. Every other
  // request may use any free column.
  reg [SCV-1:0] col_grant;
  reg [SCV*BW-1:0] col_grant_target;
  reg short_cols;

  always @(*) begin : b_col_picks
    integer request;
    integer round;
    integer spare;
    reg [CQ-1:0] pending;
    reg [CQ-1:0] chosen;
    reg [SCV-1:0] usable;
    reg [SCV-1:0] left;
    reg [BW-1:0] target;
    reg [SCV-1:0] pick;
    pending = {entry_col_first, cell_col_want, step_a_open_q};
    left = free_col;
    col_grant = {SCV{1'b0}};
    col_grant_target = {SCV * BW{1'b0}};
    short_cols = 1'b0;
    for (round = 0; round < SC; round = round + 1) begin
      for (request = 0; request < CQ; request = request + 1) begin
        chosen[request] = lowest_at({{(16 - CQ) {1'b0}}, pending}, request);
      end
      usable = {SCV{1'b0}};
      target = {BW{1'b0}};
      for (request = 0; request < CQ; request = request + 1) begin
        if (chosen[request]) begin
          if (request < SCV) begin
            for (spare = 0; spare < SCV; spare = spare + 1) usable[spare] = (spare > request);
            target = old_col_bit[request*BW+:BW];
          end else if (request < SCV + KV) begin
            usable = {SCV{1'b1}};
            target = step_cell_bit_q[(request-SCV)*BW+:BW];
          end else begin
            usable = {SCV{1'b1}};
            target = bira_st_bit_q[(request-SCV-KV)*BW+:BW];
          end
        end
      end
      pick = pick_col(usable & left, flag_col, more_col);
      if (chosen != {CQ{1'b0}} && pick == {SCV{1'b0}}) short_cols = 1'b1;
      for (spare = 0; spare < SC; spare = spare + 1) begin
        if (pick[spare]) col_grant_target[spare*BW+:BW] = target;
      end
      col_grant = col_grant | pick;
      left = left & ~pick;
      pending = pending & ~chosen;
    end
    if (pending != {CQ{1'b0}}) short_cols = 1'b1;
  end

  // Store update
  // Covered cells leave the store in the same step, so the store holds only open cells and
  // a full store means a real overflow.
  reg [EV-1:0] drop;
  reg [KV-1:0] cell_left;
  reg [EV-1:0] slot_fill;
  reg [EV*BW-1:0] slot_bit;
  reg overflow;

  always @(*) begin : b_store
    integer entry;
    integer peer;
    integer item;
    integer round;
    reg [KV-1:0] covered;
    reg [KV-1:0] pending;
    reg [KV-1:0] chosen;
    reg [EV-1:0] slot_free;
    reg [EV-1:0] slot_pick;
    reg [BW-1:0] cell_bit;
    drop = {EV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      drop[entry] = step_row_drop_q[entry];
      for (peer = 0; peer < E; peer = peer + 1) begin
        if (entry_col_want[peer] && step_same_bit_q[entry*EV+peer]) drop[entry] = 1'b1;
      end
      for (item = 0; item < K; item = item + 1) begin
        if (cell_col_want[item] && step_bit_match_q[entry*KV+item]) drop[entry] = 1'b1;
      end
      drop[entry] = drop[entry] && bira_st_valid_q[entry];
    end

    covered   = cell_col_want;
    cell_left = {KV{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      for (entry = 0; entry < E; entry = entry + 1) begin
        if (entry_col_want[entry] && step_bit_match_q[entry*KV+item]) covered[item] = 1'b1;
      end
      cell_left[item] = step_fresh_q[item] && !step_row_want_q && !covered[item];
    end

    slot_free = ~bira_st_valid_q | drop;
    slot_fill = {EV{1'b0}};
    slot_bit  = {EV * BW{1'b0}};
    overflow  = 1'b0;
    pending   = cell_left;
    for (round = 0; round < K; round = round + 1) begin
      for (item = 0; item < KV; item = item + 1) begin
        chosen[item] = lowest_at({{(16 - KV) {1'b0}}, pending}, item);
      end
      cell_bit = {BW{1'b0}};
      for (item = 0; item < K; item = item + 1) begin
        if (chosen[item]) cell_bit = step_cell_bit_q[item*BW+:BW];
      end
      for (entry = 0; entry < EV; entry = entry + 1) begin
        slot_pick[entry] = (chosen != {KV{1'b0}}) &&
            lowest_at({{(16 - EV) {1'b0}}, slot_free}, entry);
      end
      if (chosen != {KV{1'b0}} && slot_pick == {EV{1'b0}}) overflow = 1'b1;
      for (entry = 0; entry < E; entry = entry + 1) begin
        if (slot_pick[entry]) slot_bit[entry*BW+:BW] = cell_bit;
      end
      slot_fill = slot_fill | slot_pick;
      slot_free = slot_free & ~slot_pick;
      pending   = pending & ~chosen;
    end
  end

  // State
  // Only the second stage writes it, and it holds otherwise. After the pass the allocator
  // writes the new spares into the table and the free counts seen here drop, so a step
  // running on its own then would start taking spares again.
  wire step_unrep = step_short_rows || short_cols || overflow;
  wire step_alloc = (step_row_grant_q != {SR{1'b0}}) || (col_grant != {SCV{1'b0}});


  always @(posedge clk or negedge rst_n) begin : b_state_spare
    integer state_entry;
    integer state_spare;
    if (!rst_n) begin
      bira_nr_valid_q <= {SR{1'b0}};
      bira_nr_row_q <= {SR * RAW{1'b0}};
      bira_nc_valid_q <= {SCV{1'b0}};
      bira_nc_bit_q <= {SCV * BW{1'b0}};
      bira_st_valid_q <= {EV{1'b0}};
      bira_st_row_q <= {EV * RAW{1'b0}};
      bira_st_bit_q <= {EV * BW{1'b0}};
      bira_st_elig_q <= {EV * SR{1'b0}};
      bira_unrep_q <= 1'b0;
      bira_recheck_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      bira_nr_valid_q <= {SR{1'b0}};
      bira_nc_valid_q <= {SCV{1'b0}};
      bira_st_valid_q <= {EV{1'b0}};
      bira_unrep_q <= 1'b0;
      bira_recheck_q <= 1'b0;
    end else if (bira_unrep_q) begin
      bira_recheck_q <= 1'b0;
    end else if (step_s2_q) begin
      // The step that finds no cover still writes, so its late result only sets the flag
      // and does not gate every state register. The allocator ignores the state of an
      // unrepairable lane, and the state holds from the next cycle on.
      bira_unrep_q <= step_unrep;
      // Each allocation lowers a free count, which can force a stored row in the next step
      bira_recheck_q <= step_alloc && !step_unrep;
      bira_nr_valid_q <= bira_nr_valid_q | step_row_grant_q;
      for (state_spare = 0; state_spare < SR; state_spare = state_spare + 1) begin
        if (step_row_grant_q[state_spare])
          bira_nr_row_q[state_spare*RAW+:RAW] <= step_row_target[state_spare*RAW+:RAW];
      end
      bira_nc_valid_q <= bira_nc_valid_q | col_grant;
      for (state_spare = 0; state_spare < SC; state_spare = state_spare + 1) begin
        if (col_grant[state_spare])
          bira_nc_bit_q[state_spare*BW+:BW] <= col_grant_target[state_spare*BW+:BW];
      end
      bira_st_valid_q <= (bira_st_valid_q & ~drop) | slot_fill;
      for (state_entry = 0; state_entry < E; state_entry = state_entry + 1) begin
        if (slot_fill[state_entry]) begin
          bira_st_row_q[state_entry*RAW+:RAW] <= step_row_q;
          bira_st_bit_q[state_entry*BW+:BW]   <= slot_bit[state_entry*BW+:BW];
          bira_st_elig_q[state_entry*SR+:SR]  <= step_elig_q;
        end
      end
    end else if (step_go) begin
      bira_recheck_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_fail_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      bira_fail_q <= 1'b0;
    end else if (bira_accept_s1) begin
      bira_fail_q <= 1'b1;
    end
  end

  // Outputs
  assign bira_busy = bira_accept_s1 || bira_valid_s2 || queue_head_valid_q || step_s2_q ||
      bira_recheck_q;
  assign bira_fail = bira_fail_q;
  assign bira_unrep = bira_unrep_q;

  genvar out_index;
  generate
    for (out_index = 0; out_index < SR; out_index = out_index + 1) begin : g_new_row
      assign bira_new_valid[out_index] = bira_nr_valid_q[out_index];
      assign bira_new_target[out_index*TW+:TW] = {
        {(TW - RAW) {1'b0}}, bira_nr_row_q[out_index*RAW+:RAW]
      };
    end
    for (out_index = 0; out_index < SC; out_index = out_index + 1) begin : g_new_col
      assign bira_new_valid[SR+out_index] = bira_nc_valid_q[out_index];
      assign bira_new_target[(SR+out_index)*TW+:TW] = {
        {(TW - BW) {1'b0}}, bira_nc_bit_q[out_index*BW+:BW]
      };
    end
    if (E > 0) begin : g_store
      for (out_index = 0; out_index < E; out_index = out_index + 1) begin : g_entry
        assign bira_store_valid[out_index] = bira_st_valid_q[out_index];
        assign bira_store_row[out_index*TW+:TW] = {
          {(TW - RAW) {1'b0}}, bira_st_row_q[out_index*RAW+:RAW]
        };
        assign bira_store_bit[out_index*SBW+:SBW] = {
          {(SBW - BW) {1'b0}}, bira_st_bit_q[out_index*BW+:BW]
        };
      end
    end else begin : g_no_store
      assign bira_store_valid = 1'b0;
      assign bira_store_row   = {TW{1'b0}};
      assign bira_store_bit   = {SBW{1'b0}};
    end
  endgenerate

endmodule
