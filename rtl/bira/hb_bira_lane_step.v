// Two-stage update step of the lane analysis. The first stage checks the queue head against
// the analysis state again and works out the row requests, the row picks and the column
// requests, which it builds for every set of rows the picks could leave. The second stage
// adds the column picks and the store update, which the lane writes into its state.
module hb_bira_lane_step (
    clk,
    rst_n,
    sched_bira_clr_p,
    flag_row,
    more_row,
    flag_col,
    more_col,
    old_col_bit,
    free_row,
    free_col,
    queue_head_valid_q,
    queue_head,
    bira_nr_valid_q,
    bira_nr_row_q,
    bira_nc_valid_q,
    bira_nc_bit_q,
    bira_st_valid_q,
    bira_st_row_q,
    bira_st_bit_q,
    bira_st_elig_q,
    bira_unrep_q,
    bira_recheck_q,
    step_go,
    step_s2_q,
    step_row_q,
    step_elig_q,
    step_row_grant_q,
    step_row_target,
    col_grant,
    col_grant_target,
    drop,
    slot_fill,
    slot_bit,
    cell_left,
    step_unrep,
    step_alloc
);
  parameter integer RAW = 6;
  parameter integer BW = 3;
  parameter integer SPARE_ROWS = 1;
  parameter integer SPARE_COLS = 0;
  `include "hb_bira_params.vh"

  localparam integer CT = ((SC > SR) ? SC : SR) + 1;
  localparam integer RQ = 1 + EV;
  localparam integer RC = SR + 1;
  localparam integer LV = 1 << SR;
  localparam integer QW = RAW + SR + SCV + KV + KV * BW + 1;

  input wire clk;
  input wire rst_n;
  input wire sched_bira_clr_p;
  input wire [SR-1:0] flag_row;
  input wire [SR-1:0] more_row;
  input wire [SCV-1:0] flag_col;
  input wire [SCV-1:0] more_col;
  input wire [SCV*BW-1:0] old_col_bit;
  input wire [SR-1:0] free_row;
  input wire [SCV-1:0] free_col;
  input wire queue_head_valid_q;
  input wire [QW-1:0] queue_head;
  input wire [SR-1:0] bira_nr_valid_q;
  input wire [SR*RAW-1:0] bira_nr_row_q;
  input wire [SCV-1:0] bira_nc_valid_q;
  input wire [SCV*BW-1:0] bira_nc_bit_q;
  input wire [EV-1:0] bira_st_valid_q;
  input wire [EV*RAW-1:0] bira_st_row_q;
  input wire [EV*BW-1:0] bira_st_bit_q;
  input wire [EV*SR-1:0] bira_st_elig_q;
  input wire bira_unrep_q;
  input wire bira_recheck_q;
  output wire step_go;
  output reg step_s2_q;
  output reg [RAW-1:0] step_row_q;
  output reg [SR-1:0] step_elig_q;
  output reg [SR-1:0] step_row_grant_q;
  output reg [SR*RAW-1:0] step_row_target;
  output wire [SCV-1:0] col_grant;
  output wire [SCV*BW-1:0] col_grant_target;
  output reg [EV-1:0] drop;
  output reg [EV-1:0] slot_fill;
  output reg [EV*BW-1:0] slot_bit;
  output reg [KV-1:0] cell_left;
  output wire step_unrep;
  output wire step_alloc;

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

  `include "hb_bira_funcs.vh"

  wire [CT-1:0] free_cols = count_floor({{(16 - SCV) {1'b0}}, free_col});

  // First stage: the head word against the state
  wire [RAW-1:0] head_row;
  wire [SR-1:0] head_elig;
  wire [SCV-1:0] head_ahit;
  wire [KV-1:0] head_cell;
  wire [KV*BW-1:0] head_cell_bit;
  wire head_many;
  assign head_many = queue_head[0];
  assign head_cell_bit = queue_head[1+:KV*BW];
  assign head_cell = queue_head[1+KV*BW+:KV];
  assign head_ahit = queue_head[1+KV*BW+KV+:SCV];
  assign head_elig = queue_head[1+KV*BW+KV+SCV+:SR];
  assign head_row = queue_head[1+KV*BW+KV+SCV+SR+:RAW];

  // Stage 1 results count only when step_go is high, so the word terms are gated by the
  // head flag alone and step_s2_q stays off their paths
  assign step_go = !step_s2_q && !bira_unrep_q && (queue_head_valid_q || bira_recheck_q);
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

  // Pick results
  wire [SR*RQ-1:0] row_chosen;
  wire [SR*SR-1:0] row_pick;
  wire [SR-1:0] row_grant;
  wire row_extra;
  wire [SR-1:0] row_left_with;
  wire [SR-1:0] row_left_without;
  wire short_cols;

  reg [EV-1:0] row_drop;

  always @(*) begin : b_row_drop
    integer entry;
    for (entry = 0; entry < EV; entry = entry + 1) begin
      row_drop[entry] = (entry < E) && bira_st_valid_q[entry] &&
          (entry_row_want[entry] || (row_want && row_match[entry]));
    end
  end

  // Column counts of the stored bits and new cells after the row requests, with and without
  // the word row
  reg [EV*RC-1:0] bit_over_with;
  reg [EV*RC-1:0] bit_over_without;
  reg [KV*RC-1:0] cell_over;
  reg [EV-1:0] open_with;
  reg [EV-1:0] open_without;

  always @(*) begin : b_col_counts
    integer entry;
    integer item;
    integer rows;
    reg [CT-1:0] cells;
    reg [EV-1:0] on_bit;
    for (entry = 0; entry < EV; entry = entry + 1) begin
      open_with[entry] = bira_st_valid_q[entry] && !entry_row_want[entry] && !row_match[entry];
      open_without[entry] = bira_st_valid_q[entry] && !entry_row_want[entry];
    end
    bit_over_with = {EV * RC{1'b0}};
    bit_over_without = {EV * RC{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      cells = count_floor({{(16 - EV) {1'b0}}, same_bit[entry*EV+:EV] & open_with});
      bit_over_with[entry*RC+:RC] = cells[RC-1:0];
      cells = count_floor({{(16 - EV) {1'b0}}, same_bit[entry*EV+:EV] & open_without});
      bit_over_without[entry*RC+:RC] = cells[RC-1:0];
    end
    cell_over = {KV * RC{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      for (entry = 0; entry < EV; entry = entry + 1) begin
        on_bit[entry] = bit_match[entry*KV+item] && open_without[entry];
      end
      cells = count_floor({{(16 - EV) {1'b0}}, on_bit});
      cell_over[item*RC] = 1'b1;
      for (rows = 1; rows < RC; rows = rows + 1) cell_over[item*RC+rows] = cells[rows-1];
    end
  end

  // Column requests
  // Each request is worked out for every set of spare rows that the row picks could leave.
  // The word row's request selects between the sets with and without it here, and stage 2
  // selects by the rows that are left, so the row picks end at a register.
  reg [EV*LV-1:0] col_want_at;
  reg [KV*LV-1:0] cell_want_at;
  wire [SR-1:0] row_left = row_want ? row_left_with : row_left_without;

  always @(*) begin : b_col_requests
    integer entry;
    integer item;
    integer left;
    reg [SR-1:0] left_set;
    reg [LV*CT-1:0] rows_left;
    reg closed;
    reg want_with;
    reg want_without;
    for (left = 0; left < LV; left = left + 1) begin
      left_set = left[SR-1:0];
      rows_left[left*CT+:CT] = count_floor({{(16 - SR) {1'b0}}, left_set});
    end

    // Stored bits
    col_want_at = {EV * LV{1'b0}};
    for (entry = 0; entry < E; entry = entry + 1) begin
      for (left = 0; left < LV; left = left + 1) begin
        left_set = left[SR-1:0];
        closed = !(|(bira_st_elig_q[entry*SR+:SR] & left_set));
        want_with = open_with[entry] &&
            (at_rows(bit_over_with[entry*RC+:RC], rows_left[left*CT+:CT]) || closed);
        want_without = open_without[entry] &&
            (at_rows(bit_over_without[entry*RC+:RC], rows_left[left*CT+:CT]) || closed);
        col_want_at[entry*LV+left] = row_want ? want_with : want_without;
      end
    end

    // New cells, which only ask when the word row takes no spare
    cell_want_at = {KV * LV{1'b0}};
    for (item = 0; item < K; item = item + 1) begin
      for (left = 0; left < LV; left = left + 1) begin
        left_set = left[SR-1:0];
        cell_want_at[item*LV+left] = b_fresh[item] && !row_want &&
            (at_rows(cell_over[item*RC+:RC], rows_left[left*CT+:CT]) || !(|(head_elig & left_set)));
      end
    end
  end

  // Column ranks and store terms for every set of rows left
  reg [EV*LV-1:0] col_first_at;
  reg [EV*LV-1:0] drop_at;
  reg [KV*LV-1:0] cell_left_at;

  always @(*) begin : b_col_ranks
    integer entry;
    integer peer;
    integer item;
    integer left;
    reg covered;
    col_first_at = {EV * LV{1'b0}};
    drop_at = {EV * LV{1'b0}};
    cell_left_at = {KV * LV{1'b0}};
    for (left = 0; left < LV; left = left + 1) begin
      for (entry = 0; entry < E; entry = entry + 1) begin
        col_first_at[entry*LV+left] = col_want_at[entry*LV+left];
        drop_at[entry*LV+left] = row_drop[entry];
        for (peer = 0; peer < E; peer = peer + 1) begin
          if (col_want_at[peer*LV+left] && same_bit[entry*EV+peer]) begin
            drop_at[entry*LV+left] = 1'b1;
            if (peer < entry) col_first_at[entry*LV+left] = 1'b0;
          end
        end
        for (item = 0; item < K; item = item + 1) begin
          if (cell_want_at[item*LV+left] && bit_match[entry*KV+item]) begin
            drop_at[entry*LV+left] = 1'b1;
            col_first_at[entry*LV+left] = 1'b0;
          end
        end
        drop_at[entry*LV+left] = drop_at[entry*LV+left] && bira_st_valid_q[entry];
      end
      for (item = 0; item < K; item = item + 1) begin
        covered = cell_want_at[item*LV+left];
        for (entry = 0; entry < E; entry = entry + 1) begin
          if (col_want_at[entry*LV+left] && bit_match[entry*KV+item]) covered = 1'b1;
        end
        cell_left_at[item*LV+left] = b_fresh[item] && !row_want && !covered;
      end
    end
  end

  // A step changes nothing when its word is covered and no stored row asks for a spare
  wire step_change = row_want || (a_open != {SCV{1'b0}}) || (b_fresh != {KV{1'b0}}) ||
      (entry_row_want != {EV{1'b0}});

  // Second stage registers
  // They load in every cycle and only step_s2_q says that they hold a step. An enable
  // would put the late step_change on a few hundred flops.
  reg [KV*BW-1:0] step_cell_bit_q;
  reg [SCV-1:0] step_a_open_q;
  reg [EV*LV-1:0] step_col_first_at_q;
  reg [EV*LV-1:0] step_drop_at_q;
  reg [KV*LV-1:0] step_cell_want_at_q;
  reg [KV*LV-1:0] step_cell_left_at_q;
  reg [SR-1:0] step_row_left_q;
  reg [SR*RQ-1:0] step_row_chosen_q;
  reg [SR*SR-1:0] step_row_pick_q;
  reg step_row_extra_q;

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
      step_a_open_q <= {SCV{1'b0}};
      step_col_first_at_q <= {EV * LV{1'b0}};
      step_drop_at_q <= {EV * LV{1'b0}};
      step_cell_want_at_q <= {KV * LV{1'b0}};
      step_cell_left_at_q <= {KV * LV{1'b0}};
      step_row_left_q <= {SR{1'b0}};
      step_row_grant_q <= {SR{1'b0}};
      step_row_chosen_q <= {SR * RQ{1'b0}};
      step_row_pick_q <= {SR * SR{1'b0}};
      step_row_extra_q <= 1'b0;
    end else begin
      step_row_q <= head_row;
      step_elig_q <= head_elig;
      step_cell_bit_q <= head_cell_bit;
      step_a_open_q <= a_open;
      step_col_first_at_q <= col_first_at;
      step_drop_at_q <= drop_at;
      step_cell_want_at_q <= cell_want_at;
      step_cell_left_at_q <= cell_left_at;
      step_row_left_q <= row_left;
      step_row_grant_q <= row_grant;
      step_row_chosen_q <= row_chosen;
      step_row_pick_q <= row_pick;
      step_row_extra_q <= row_extra;
    end
  end

  // Row targets and shortage of the row picks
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

  // Column requests and store terms at the rows left
  reg [EV-1:0] entry_col_first;
  reg [KV-1:0] cell_col_want;

  always @(*) begin : b_col_select
    integer entry;
    integer item;
    reg [LV-1:0] first_options;
    reg [LV-1:0] drop_options;
    reg [LV-1:0] want_options;
    reg [LV-1:0] left_options;
    for (entry = 0; entry < EV; entry = entry + 1) begin
      first_options = step_col_first_at_q[entry*LV+:LV];
      drop_options = step_drop_at_q[entry*LV+:LV];
      entry_col_first[entry] = first_options[step_row_left_q];
      drop[entry] = drop_options[step_row_left_q];
    end
    for (item = 0; item < KV; item = item + 1) begin
      want_options = step_cell_want_at_q[item*LV+:LV];
      left_options = step_cell_left_at_q[item*LV+:LV];
      cell_col_want[item] = want_options[step_row_left_q];
      cell_left[item] = left_options[step_row_left_q];
    end
  end

  // Spare picks
  // The row half works on first-stage terms and the column half on second-stage
  // registers. The two halves share no path.
  hb_bira_lane_pick #(
      .BW(BW),
      .SPARE_ROWS(SR),
      .SPARE_COLS(SC)
  ) u_pick (
      .free_row(free_row),
      .flag_row(flag_row),
      .more_row(more_row),
      .head_elig(head_elig),
      .bira_st_elig_q(bira_st_elig_q),
      .entry_row_first(entry_row_first),
      .row_want(row_want),
      .free_col(free_col),
      .flag_col(flag_col),
      .more_col(more_col),
      .old_col_bit(old_col_bit),
      .entry_col_first(entry_col_first),
      .cell_col_want(cell_col_want),
      .step_a_open_q(step_a_open_q),
      .step_cell_bit_q(step_cell_bit_q),
      .bira_st_bit_q(bira_st_bit_q),
      .row_chosen(row_chosen),
      .row_pick(row_pick),
      .row_grant(row_grant),
      .row_extra(row_extra),
      .row_left_with(row_left_with),
      .row_left_without(row_left_without),
      .col_grant(col_grant),
      .col_grant_target(col_grant_target),
      .short_cols(short_cols)
  );

  // Store update
  // Covered cells leave the store in the same step, so the store holds only open cells and
  // a full store means a real overflow.
  reg overflow;

  always @(*) begin : b_store
    integer entry;
    integer item;
    integer round;
    reg [KV-1:0] pending;
    reg [KV-1:0] chosen;
    reg [EV-1:0] slot_free;
    reg [EV-1:0] slot_pick;
    reg [BW-1:0] cell_bit;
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

  // Step results
  assign step_unrep = step_short_rows || short_cols || overflow;
  assign step_alloc = (step_row_grant_q != {SR{1'b0}}) || (col_grant != {SCV{1'b0}});

endmodule
