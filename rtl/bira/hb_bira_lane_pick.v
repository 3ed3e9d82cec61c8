// Spare picks of the lane analysis update step. The first stage serves the row requests in
// a fixed order, the word row first, and the second stage serves the column requests, cells
// on old columns first. Each request takes the lowest usable spare without recorded fails,
// else the lowest one without MORE.
module hb_bira_lane_pick (
    free_row,
    flag_row,
    more_row,
    head_elig,
    bira_st_elig_q,
    entry_row_first,
    row_want,
    free_col,
    flag_col,
    more_col,
    old_col_bit,
    entry_col_first,
    cell_col_want,
    step_a_open_q,
    step_cell_bit_q,
    bira_st_bit_q,
    row_chosen,
    row_pick,
    row_grant,
    row_extra,
    row_left_with,
    row_left_without,
    col_grant,
    col_grant_target,
    short_cols
);
  parameter integer BW = 3;
  parameter integer SPARE_ROWS = 1;
  parameter integer SPARE_COLS = 0;
  `include "hb_bira_params.vh"

  localparam integer RQ = 1 + EV;
  localparam integer CQ = SCV + KV + EV;
  localparam integer PW = (SR > SCV) ? SR : SCV;

  input wire [SR-1:0] free_row;
  input wire [SR-1:0] flag_row;
  input wire [SR-1:0] more_row;
  input wire [SR-1:0] head_elig;
  input wire [EV*SR-1:0] bira_st_elig_q;
  input wire [EV-1:0] entry_row_first;
  input wire row_want;
  input wire [SCV-1:0] free_col;
  input wire [SCV-1:0] flag_col;
  input wire [SCV-1:0] more_col;
  input wire [SCV*BW-1:0] old_col_bit;
  input wire [EV-1:0] entry_col_first;
  input wire [KV-1:0] cell_col_want;
  input wire [SCV-1:0] step_a_open_q;
  input wire [KV*BW-1:0] step_cell_bit_q;
  input wire [EV*BW-1:0] bira_st_bit_q;
  output reg [SR*RQ-1:0] row_chosen;
  output reg [SR*SR-1:0] row_pick;
  output reg [SR-1:0] row_grant;
  output reg row_extra;
  output reg [SR-1:0] row_left_with;
  output reg [SR-1:0] row_left_without;
  output reg [SCV-1:0] col_grant;
  output reg [SCV*BW-1:0] col_grant_target;
  output reg short_cols;

  `include "hb_bira_funcs.vh"

  // Rows and columns share this pick over PW bits. The narrower kind passes its sets
  // zero-extended, so the bits above its own spares are never picked.
  function automatic [PW-1:0] pick_spare;
    input [PW-1:0] usable;
    input [PW-1:0] flag;
    input [PW-1:0] more;
    reg [PW-1:0] clean;
    reg [PW-1:0] plain;
    integer spare;
    begin
      clean = usable & ~flag & ~more;
      plain = (clean != {PW{1'b0}}) ? clean : (usable & ~more);
      for (spare = 0; spare < PW; spare = spare + 1) begin
        pick_spare[spare] = lowest_at({{(16 - PW) {1'b0}}, plain}, spare);
      end
    end
  endfunction

  // Row picks
  // Requests are served in a fixed order, the word row first, each from the spares above
  // the old rows on its target. The usable sets are nested, so the fixed order finds an
  // assignment whenever one exists. The word row's request is the latest input, so the
  // picks are made both with and without it and the request selects one set at the end.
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
    reg extra_with;
    reg extra_without;
    reg [RQ-1:0] chosen;
    reg [SR-1:0] usable;
    reg [PW-1:0] usable_wide;
    reg [PW-1:0] flag_wide;
    reg [PW-1:0] more_wide;
    reg [PW-1:0] pick_wide;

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

    flag_wide = {PW{1'b0}};
    flag_wide[SR-1:0] = flag_row;
    more_wide = {PW{1'b0}};
    more_wide[SR-1:0] = more_row;
    usable_wide = {PW{1'b0}};

    // With the word row
    row_left_with = free_row;
    for (round = 0; round < SR; round = round + 1) begin
      chosen = chosen_with[round*RQ+:RQ];
      usable = chosen[0] ? head_elig : {SR{1'b0}};
      for (request = 1; request < RQ; request = request + 1) begin
        if (chosen[request]) usable = usable | bira_st_elig_q[(request-1)*SR+:SR];
      end
      usable_wide[SR-1:0] = usable & row_left_with;
      pick_wide = pick_spare(usable_wide, flag_wide, more_wide);
      pick_with[round*SR+:SR] = pick_wide[SR-1:0];
      row_left_with = row_left_with & ~pick_wide[SR-1:0];
    end

    // Without it
    row_left_without = free_row;
    for (round = 0; round < SR; round = round + 1) begin
      chosen = chosen_without[round*RQ+:RQ];
      usable = {SR{1'b0}};
      for (request = 1; request < RQ; request = request + 1) begin
        if (chosen[request]) usable = usable | bira_st_elig_q[(request-1)*SR+:SR];
      end
      usable_wide[SR-1:0] = usable & row_left_without;
      pick_wide = pick_spare(usable_wide, flag_wide, more_wide);
      pick_without[round*SR+:SR] = pick_wide[SR-1:0];
      row_left_without = row_left_without & ~pick_wide[SR-1:0];
    end

    row_chosen = row_want ? chosen_with : chosen_without;
    row_pick   = row_want ? pick_with : pick_without;
    row_extra  = row_want ? extra_with : extra_without;
    row_grant  = {SR{1'b0}};
    for (round = 0; round < SR; round = round + 1) row_grant = row_grant | row_pick[round*SR+:SR];
  end

  // Column picks
  // Cells on old columns come first and may only use the columns above theirs. Every other
  // request may use any free column.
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
    reg [PW-1:0] usable_wide;
    reg [PW-1:0] flag_wide;
    reg [PW-1:0] more_wide;
    reg [PW-1:0] pick_wide;
    pending = {entry_col_first, cell_col_want, step_a_open_q};
    left = free_col;
    col_grant = {SCV{1'b0}};
    col_grant_target = {SCV * BW{1'b0}};
    short_cols = 1'b0;
    flag_wide = {PW{1'b0}};
    flag_wide[SCV-1:0] = flag_col;
    more_wide = {PW{1'b0}};
    more_wide[SCV-1:0] = more_col;
    usable_wide = {PW{1'b0}};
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
      usable_wide[SCV-1:0] = usable & left;
      pick_wide = pick_spare(usable_wide, flag_wide, more_wide);
      pick = pick_wide[SCV-1:0];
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

endmodule
