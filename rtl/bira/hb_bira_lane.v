// Lane part of the redundancy analysis. Each failing read is split against the old spares
// and registered, and one update step per cycle then works on it together with the fail
// store. The step takes every spare that the word and the stored cells force at the current
// free counts, drops the stored cells those spares cover and stores the open cells that are
// left. Any re-check that an allocation causes is finished by the following steps while the
// next words are already being taken.
module hb_bira_lane (
    clk,
    rst_n,
    sched_bira_clr_p,
    bira_en,
    tab_valid,
    tab_target,
    lane_cmp_fail_s1,
    lane_cmp_bits_s1,
    lane_cmp_addr_s1,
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
  parameter integer SPARE_ROWS = HB_SPARE_ROWS;
  parameter integer SPARE_COLS = HB_SPARE_COLS;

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
  localparam integer MOST = (SR > SC) ? SR : SC;
  localparam integer CW = (MOST < 3) ? 2 : 4;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire bira_en;
  input wire [S-1:0] tab_valid;
  input wire [S*TW-1:0] tab_target;
  input wire lane_cmp_fail_s1;
  input wire [DW-1:0] lane_cmp_bits_s1;
  input wire [AW-1:0] lane_cmp_addr_s1;
  output wire bira_busy;
  output wire bira_fail;
  output wire bira_unrep;
  output wire [S-1:0] bira_new_valid;
  output wire [S*TW-1:0] bira_new_target;
  output wire [EV-1:0] bira_store_valid;
  output wire [EV*TW-1:0] bira_store_row;
  output wire [EV*SBW-1:0] bira_store_bit;

  integer spare;
  integer other;
  integer entry;
  integer peer;
  integer item;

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

  hb_bira_word #(
      .RAW(RAW),
      .DW(DW),
      .BW(BW),
      .SPARE_ROWS(SR),
      .SPARE_COLS(SC)
  ) u_word (
      .tab_valid(tab_valid),
      .tab_target(tab_target),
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
  reg bira_alloc_q;

  // Counts saturate just above the largest spare count, which is all any rule compares with
  function [CW-1:0] count_up;
    input [CW-1:0] count;
    input one;
    begin
      count_up = (one && count != {CW{1'b1}}) ? count + 1'b1 : count;
    end
  endfunction

  function [CW-1:0] count_sum;
    input [CW-1:0] first;
    input [CW-1:0] second;
    reg [CW:0] total;
    begin
      total = {1'b0, first} + {1'b0, second};
      count_sum = total[CW] ? {CW{1'b1}} : total[CW-1:0];
    end
  endfunction

  // Free spares
  reg [ SR-1:0] free_row;
  reg [SCV-1:0] free_col;
  reg [ CW-1:0] free_rows;
  reg [ CW-1:0] free_cols;

  always @(*) begin
    free_rows = {CW{1'b0}};
    free_cols = {CW{1'b0}};
    free_col  = {SCV{1'b0}};
    for (spare = 0; spare < SR; spare = spare + 1) begin
      free_row[spare] = !tab_valid[spare] && !bira_nr_valid_q[spare];
      free_rows = count_up(free_rows, free_row[spare]);
    end
    for (spare = 0; spare < SC; spare = spare + 1) begin
      free_col[spare] = !tab_valid[SR+spare] && !bira_nc_valid_q[spare];
      free_cols = count_up(free_cols, free_col[spare]);
    end
  end

  // Word against the new spares and the store
  reg row_new;
  reg [EV-1:0] row_match;
  reg [CW-1:0] stored_in_row;
  reg [SCV-1:0] a_open;
  reg [CW-1:0] a_count;
  reg [KV-1:0] b_open;
  reg [KV-1:0] b_fresh;
  reg [CW-1:0] b_count;
  reg [EV*KV-1:0] bit_match;
  reg [BW-1:0] old_col_bit[0:SCV-1];

  function col_taken;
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

  always @(*) begin
    row_new = 1'b0;
    for (spare = 0; spare < SR; spare = spare + 1) begin
      if (bira_nr_valid_q[spare] && bira_nr_row_q[spare*RAW+:RAW] == bira_row_s2) row_new = 1'b1;
    end

    stored_in_row = {CW{1'b0}};
    row_match = {EV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      row_match[entry] = bira_st_valid_q[entry] && bira_st_row_q[entry*RAW+:RAW] == bira_row_s2;
      stored_in_row = count_up(stored_in_row, row_match[entry]);
    end

    a_count = {CW{1'b0}};
    a_open  = {SCV{1'b0}};
    for (spare = 0; spare < SCV; spare = spare + 1) begin
      old_col_bit[spare] = {BW{1'b0}};
    end
    for (spare = 0; spare < SC; spare = spare + 1) begin
      old_col_bit[spare] = tab_target[(SR+spare)*TW+:BW];
      a_open[spare] = bira_valid_s2 && bira_ahit_s2[spare] &&
          !col_taken(bira_nc_valid_q, bira_nc_bit_q, old_col_bit[spare]);
      a_count = count_up(a_count, a_open[spare]);
    end

    b_count = {CW{1'b0}};
    b_open = {KV{1'b0}};
    b_fresh = {KV{1'b0}};
    bit_match = {EV * KV{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      b_open[item] = bira_valid_s2 && bira_cell_valid_s2[item] && !row_new &&
          !col_taken(bira_nc_valid_q, bira_nc_bit_q, bira_cell_bit_s2[item*BW+:BW]);
      b_fresh[item] = b_open[item];
      for (entry = 0; entry < E; entry = entry + 1) begin
        bit_match[entry*KV+item] = bira_st_valid_q[entry] &&
            bira_st_bit_q[entry*BW+:BW] == bira_cell_bit_s2[item*BW+:BW];
        if (row_match[entry] && bit_match[entry*KV+item]) b_fresh[item] = 1'b0;
      end
      b_count = count_up(b_count, b_fresh[item]);
    end
  end

  // Stored cells among themselves
  wire [EV*EV-1:0] same_row;
  wire [EV*EV-1:0] same_bit;
  wire [EV*CW-1:0] row_count;

  generate
    if (E > 0) begin : g_pairs
      reg [EV*EV-1:0] row_equal;
      reg [EV*EV-1:0] bit_equal;
      reg [EV*CW-1:0] count;

      always @(*) begin
        row_equal = {EV * EV{1'b0}};
        bit_equal = {EV * EV{1'b0}};
        count = {EV * CW{1'b0}};
        for (entry = 0; entry < E; entry = entry + 1) begin
          for (peer = 0; peer < E; peer = peer + 1) begin
            row_equal[entry*EV+peer] = bira_st_valid_q[entry] && bira_st_valid_q[peer] &&
                bira_st_row_q[entry*RAW+:RAW] == bira_st_row_q[peer*RAW+:RAW];
            bit_equal[entry*EV+peer] = bira_st_valid_q[entry] && bira_st_valid_q[peer] &&
                bira_st_bit_q[entry*BW+:BW] == bira_st_bit_q[peer*BW+:BW];
            count[entry*CW+:CW] = count_up(count[entry*CW+:CW], row_equal[entry*EV+peer]);
          end
        end
      end

      assign same_row  = row_equal;
      assign same_bit  = bit_equal;
      assign row_count = count;
    end else begin : g_no_pairs
      assign same_row  = 1'b0;
      assign same_bit  = 1'b0;
      assign row_count = {CW{1'b0}};
    end
  endgenerate

  // Row requests
  // The word row counts its cells on old columns too. Those take columns of their own, so
  // the row needs a spare row once the rest of its cells cannot fit in the columns left.
  // With no other cell in the row the request is harmless, because the old-column cells
  // alone then need more columns than are free and the step gives up anyway.
  reg row_want;
  reg [EV-1:0] entry_row_want;
  reg [EV-1:0] entry_row_first;
  reg [CW-1:0] row_cells;

  always @(*) begin
    row_cells = count_sum(b_count, stored_in_row);
    row_want = bira_valid_s2 && !row_new &&
        (bira_many_s2 || (count_sum(a_count, row_cells) > free_cols));

    entry_row_want = {EV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      entry_row_want[entry] = bira_st_valid_q[entry] && !(bira_valid_s2 && row_match[entry]) &&
          (row_count[entry*CW+:CW] > free_cols);
    end

    entry_row_first = entry_row_want;
    for (entry = 0; entry < E; entry = entry + 1) begin
      for (peer = 0; peer < entry; peer = peer + 1) begin
        if (entry_row_want[peer] && same_row[entry*EV+peer]) entry_row_first[entry] = 1'b0;
      end
    end
  end

  // Spare assignment
  // Each request takes the lowest free spare of its kind that it may use. The usable sets
  // are nested (everything above some index), so taking the requests in a fixed order
  // finds an assignment whenever one exists.
  reg [SR-1:0] row_left;
  reg [SCV-1:0] col_left;
  reg [SR-1:0] row_grant;
  reg [SR*RAW-1:0] row_grant_target;
  reg [SCV-1:0] col_grant;
  reg [SCV*BW-1:0] col_grant_target;
  reg [SR-1:0] row_pick;
  reg [SCV-1:0] col_pick;
  reg [SCV-1:0] col_usable;
  reg short_rows;
  reg short_cols;

  function [SR-1:0] lowest_row;
    input [SR-1:0] usable;
    integer index;
    begin
      lowest_row = {SR{1'b0}};
      for (index = SR - 1; index >= 0; index = index - 1) begin
        if (usable[index]) begin
          lowest_row = {SR{1'b0}};
          lowest_row[index] = 1'b1;
        end
      end
    end
  endfunction

  function [SCV-1:0] lowest_col;
    input [SCV-1:0] usable;
    integer index;
    begin
      lowest_col = {SCV{1'b0}};
      for (index = SC - 1; index >= 0; index = index - 1) begin
        if (usable[index]) begin
          lowest_col = {SCV{1'b0}};
          lowest_col[index] = 1'b1;
        end
      end
    end
  endfunction

  always @(*) begin
    row_left = free_row;
    row_pick = {SR{1'b0}};
    row_grant = {SR{1'b0}};
    row_grant_target = {SR * RAW{1'b0}};
    short_rows = 1'b0;

    if (row_want) begin
      row_pick = lowest_row(bira_elig_s2 & row_left);
      if (row_pick == {SR{1'b0}}) short_rows = 1'b1;
      for (spare = 0; spare < SR; spare = spare + 1) begin
        if (row_pick[spare]) row_grant_target[spare*RAW+:RAW] = bira_row_s2;
      end
      row_grant = row_grant | row_pick;
      row_left  = row_left & ~row_pick;
    end
    for (entry = 0; entry < E; entry = entry + 1) begin
      if (entry_row_first[entry]) begin
        row_pick = lowest_row(bira_st_elig_q[entry*SR+:SR] & row_left);
        if (row_pick == {SR{1'b0}}) short_rows = 1'b1;
        for (spare = 0; spare < SR; spare = spare + 1) begin
          if (row_pick[spare]) row_grant_target[spare*RAW+:RAW] = bira_st_row_q[entry*RAW+:RAW];
        end
        row_grant = row_grant | row_pick;
        row_left  = row_left & ~row_pick;
      end
    end
  end

  // Column requests, counted after this step's spare rows
  // Taking the rows first lets one step follow a row with the columns it forces, which
  // keeps the longest chain of re-checks after the last fail to three steps.
  reg [EV-1:0] row_drop;
  reg [CW-1:0] rows_after;
  reg [CW-1:0] bit_count[0:EV-1];
  reg [CW-1:0] stored_on_bit[0:KV-1];
  reg [EV-1:0] entry_col_want;
  reg [EV-1:0] entry_col_first;
  reg [KV-1:0] cell_col_want;
  reg word_row_open;

  always @(*) begin
    rows_after = {CW{1'b0}};
    for (spare = 0; spare < SR; spare = spare + 1) begin
      rows_after = count_up(rows_after, row_left[spare]);
    end
    word_row_open = |(bira_elig_s2 & row_left);

    row_drop = {EV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      row_drop[entry] = bira_st_valid_q[entry] &&
          (entry_row_want[entry] || (row_want && row_match[entry]));
    end

    entry_col_want = {EV{1'b0}};
    for (entry = 0; entry < EV; entry = entry + 1) begin
      bit_count[entry] = {CW{1'b0}};
    end
    for (entry = 0; entry < E; entry = entry + 1) begin
      for (peer = 0; peer < E; peer = peer + 1) begin
        bit_count[entry] = count_up(bit_count[entry], same_bit[entry*EV+peer] && !row_drop[peer]);
      end
      entry_col_want[entry] = bira_st_valid_q[entry] && !row_drop[entry] &&
          ((bit_count[entry] > rows_after) ||
           !(|(bira_st_elig_q[entry*SR+:SR] & row_left)));
    end

    cell_col_want = {KV{1'b0}};
    for (item = 0; item < KV; item = item + 1) begin
      stored_on_bit[item] = {CW{1'b0}};
    end
    for (item = 0; item < K; item = item + 1) begin
      for (entry = 0; entry < E; entry = entry + 1) begin
        stored_on_bit[item] =
            count_up(stored_on_bit[item], bit_match[entry*KV+item] && !row_drop[entry]);
      end
      cell_col_want[item] = b_fresh[item] && !row_want &&
          ((count_up(stored_on_bit[item], 1'b1) > rows_after) || !word_row_open);
    end

    entry_col_first = entry_col_want;
    for (entry = 0; entry < E; entry = entry + 1) begin
      for (peer = 0; peer < entry; peer = peer + 1) begin
        if (entry_col_want[peer] && same_bit[entry*EV+peer]) entry_col_first[entry] = 1'b0;
      end
      for (item = 0; item < K; item = item + 1) begin
        if (cell_col_want[item] && bit_match[entry*KV+item]) entry_col_first[entry] = 1'b0;
      end
    end
  end

  always @(*) begin
    col_left = free_col;
    col_pick = {SCV{1'b0}};
    col_usable = {SCV{1'b0}};
    col_grant = {SCV{1'b0}};
    col_grant_target = {SCV * BW{1'b0}};
    short_cols = 1'b0;

    // Cells on old columns may only use the columns above them
    for (spare = 0; spare < SC; spare = spare + 1) begin
      if (a_open[spare]) begin
        col_usable = col_left;
        for (other = 0; other <= spare; other = other + 1) col_usable[other] = 1'b0;
        col_pick = lowest_col(col_usable);
        if (col_pick == {SCV{1'b0}}) short_cols = 1'b1;
        for (other = 0; other < SC; other = other + 1) begin
          if (col_pick[other]) col_grant_target[other*BW+:BW] = old_col_bit[spare];
        end
        col_grant = col_grant | col_pick;
        col_left  = col_left & ~col_pick;
      end
    end
    for (item = 0; item < K; item = item + 1) begin
      if (cell_col_want[item]) begin
        col_pick = lowest_col(col_left);
        if (col_pick == {SCV{1'b0}}) short_cols = 1'b1;
        for (other = 0; other < SC; other = other + 1) begin
          if (col_pick[other]) col_grant_target[other*BW+:BW] = bira_cell_bit_s2[item*BW+:BW];
        end
        col_grant = col_grant | col_pick;
        col_left  = col_left & ~col_pick;
      end
    end
    for (entry = 0; entry < E; entry = entry + 1) begin
      if (entry_col_first[entry]) begin
        col_pick = lowest_col(col_left);
        if (col_pick == {SCV{1'b0}}) short_cols = 1'b1;
        for (other = 0; other < SC; other = other + 1) begin
          if (col_pick[other]) col_grant_target[other*BW+:BW] = bira_st_bit_q[entry*BW+:BW];
        end
        col_grant = col_grant | col_pick;
        col_left  = col_left & ~col_pick;
      end
    end
  end

  // Store update
  // Covered cells leave the store in the same step, so the store holds only open cells and
  // a full store means a real overflow.
  reg [EV-1:0] drop;
  reg [KV-1:0] cell_col_covered;
  reg [KV-1:0] cell_left;
  reg [EV-1:0] slot_free;
  reg [EV-1:0] slot_fill;
  reg [EV*BW-1:0] slot_bit;
  reg [EV-1:0] slot_pick;
  reg overflow;

  function [EV-1:0] lowest_slot;
    input [EV-1:0] usable;
    integer index;
    begin
      lowest_slot = {EV{1'b0}};
      for (index = E - 1; index >= 0; index = index - 1) begin
        if (usable[index]) begin
          lowest_slot = {EV{1'b0}};
          lowest_slot[index] = 1'b1;
        end
      end
    end
  endfunction

  always @(*) begin
    drop = {EV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      drop[entry] = row_drop[entry];
      for (peer = 0; peer < E; peer = peer + 1) begin
        if (entry_col_want[peer] && same_bit[entry*EV+peer]) drop[entry] = 1'b1;
      end
      for (item = 0; item < K; item = item + 1) begin
        if (cell_col_want[item] && bit_match[entry*KV+item]) drop[entry] = 1'b1;
      end
      drop[entry] = drop[entry] && bira_st_valid_q[entry];
    end

    cell_col_covered = cell_col_want;
    cell_left = {KV{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      for (entry = 0; entry < E; entry = entry + 1) begin
        if (entry_col_want[entry] && bit_match[entry*KV+item]) cell_col_covered[item] = 1'b1;
      end
      cell_left[item] = b_fresh[item] && !row_want && !cell_col_covered[item];
    end

    slot_free = ~bira_st_valid_q | drop;
    slot_fill = {EV{1'b0}};
    slot_pick = {EV{1'b0}};
    slot_bit  = {EV * BW{1'b0}};
    overflow  = 1'b0;
    for (item = 0; item < K; item = item + 1) begin
      if (cell_left[item]) begin
        slot_pick = lowest_slot(slot_free);
        if (slot_pick == {EV{1'b0}}) overflow = 1'b1;
        for (entry = 0; entry < E; entry = entry + 1) begin
          if (slot_pick[entry]) slot_bit[entry*BW+:BW] = bira_cell_bit_s2[item*BW+:BW];
        end
        slot_fill = slot_fill | slot_pick;
        slot_free = slot_free & ~slot_pick;
      end
    end
  end

  // State
  // Only a word or the re-check after an allocation can change the state. Holding it
  // otherwise keeps the results still after the pass, when the allocator starts writing the
  // new spares into the table and the free counts seen here drop.
  wire step_live = bira_valid_s2 || bira_alloc_q;
  wire step_unrep = short_rows || short_cols || overflow;
  wire step_alloc = (row_grant != {SR{1'b0}}) || (col_grant != {SCV{1'b0}});

  always @(posedge clk or negedge rst_n) begin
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
      bira_alloc_q <= 1'b0;
    end else if (sched_bira_clr_p) begin
      bira_nr_valid_q <= {SR{1'b0}};
      bira_nc_valid_q <= {SCV{1'b0}};
      bira_st_valid_q <= {EV{1'b0}};
      bira_unrep_q <= 1'b0;
      bira_alloc_q <= 1'b0;
    end else if (bira_unrep_q || (step_live && step_unrep)) begin
      // The state holds from the step that found no cover
      bira_unrep_q <= 1'b1;
      bira_alloc_q <= 1'b0;
    end else if (step_live) begin
      bira_alloc_q <= step_alloc;
      bira_nr_valid_q <= bira_nr_valid_q | row_grant;
      for (spare = 0; spare < SR; spare = spare + 1) begin
        if (row_grant[spare]) bira_nr_row_q[spare*RAW+:RAW] <= row_grant_target[spare*RAW+:RAW];
      end
      bira_nc_valid_q <= bira_nc_valid_q | col_grant;
      for (spare = 0; spare < SC; spare = spare + 1) begin
        if (col_grant[spare]) bira_nc_bit_q[spare*BW+:BW] <= col_grant_target[spare*BW+:BW];
      end
      bira_st_valid_q <= (bira_st_valid_q & ~drop) | slot_fill;
      for (entry = 0; entry < E; entry = entry + 1) begin
        if (slot_fill[entry]) begin
          bira_st_row_q[entry*RAW+:RAW] <= bira_row_s2;
          bira_st_bit_q[entry*BW+:BW]   <= slot_bit[entry*BW+:BW];
          bira_st_elig_q[entry*SR+:SR]  <= bira_elig_s2;
        end
      end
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
  assign bira_busy  = bira_accept_s1 || bira_valid_s2 || bira_alloc_q;
  assign bira_fail  = bira_fail_q;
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
