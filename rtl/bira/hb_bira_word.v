// Failing word of the lane analysis, split against the old spares of the pass
module hb_bira_word (
    tab_valid,
    tab_target,
    word_row,
    word_bits,
    word_elig,
    word_ahit,
    word_cell_valid,
    word_cell_bit,
    word_many
);
  parameter integer RAW = 6;
  parameter integer DW = 8;
  parameter integer BW = 3;
  parameter integer SPARE_ROWS = 1;
  parameter integer SPARE_COLS = 0;
  `include "hb_defs.vh"
  `include "hb_bira_params.vh"

  localparam integer TW = HB_TARGET_W;
  // Leaves of the bit trees, a power of two
  localparam integer LG = (DW > 1) ? $clog2(DW) : 1;
  localparam integer P = 1 << LG;
  // Count levels: at least 1, 2, ... 2C+1 open bits
  localparam integer M = K + 1;
  // Pick node: SC rank flags, then SC bit indices
  localparam integer PW = SCV + SCV * BW;

  input wire [S-1:0] tab_valid;
  input wire [S*TW-1:0] tab_target;
  input wire [RAW-1:0] word_row;
  input wire [DW-1:0] word_bits;
  output reg [SR-1:0] word_elig;
  output wire [SCV-1:0] word_ahit;
  output reg [KV-1:0] word_cell_valid;
  output reg [KV*BW-1:0] word_cell_bit;
  output reg word_many;

  wire [TW-1:0] row_target = {{(TW - RAW) {1'b0}}, word_row};

  // Counts as thermometer codes: bit k says that at least k + 1 bits are set
  function automatic [M-1:0] count_merge;
    input [M-1:0] left;
    input [M-1:0] right;
    integer level;
    integer part;
    begin
      for (level = 0; level < M; level = level + 1) begin
        count_merge[level] = left[level] | right[level];
        for (part = 0; part < level; part = part + 1) begin
          count_merge[level] = count_merge[level] | (left[part] & right[level-1-part]);
        end
      end
    end
  endfunction

  // The first SC set bits of two halves, the near half taking the first ranks. An index
  // past the count is zero, so an empty rank reads as bit 0.
  function automatic [PW-1:0] pick_merge;
    input [PW-1:0] near;
    input [PW-1:0] far;
    reg [SCV-1:0] near_rank;
    reg [SCV-1:0] far_rank;
    reg [SCV-1:0] rank;
    reg [SCV*BW-1:0] index;
    reg near_count;
    integer item;
    integer shift;
    begin
      near_rank = near[SCV-1:0];
      far_rank = far[SCV-1:0];
      index = {SCV * BW{1'b0}};
      for (item = 0; item < SCV; item = item + 1) begin
        rank[item] = near_rank[item] | far_rank[item];
        for (shift = 0; shift < item; shift = shift + 1) begin
          rank[item] = rank[item] | (near_rank[shift] & far_rank[item-1-shift]);
        end
        if (near_rank[item]) begin
          index[item*BW+:BW] = near[SCV+item*BW+:BW];
        end else begin
          for (shift = 0; shift <= item; shift = shift + 1) begin
            near_count = (shift == 0) ? !near_rank[0] : (near_rank[shift-1] && !near_rank[shift]);
            if (near_count) index[item*BW+:BW] = index[item*BW+:BW] | far[SCV+(item-shift)*BW+:BW];
          end
        end
      end
      pick_merge = {index, rank};
    end
  endfunction

  // Free spare rows above every old row of this row
  always @(*) begin : b_elig
    integer spare;
    integer other;
    for (spare = 0; spare < SR; spare = spare + 1) begin
      word_elig[spare] = !tab_valid[spare];
      for (other = spare + 1; other < SR; other = other + 1) begin
        if (tab_valid[other] && tab_target[other*TW+:TW] == row_target) word_elig[spare] = 1'b0;
      end
    end
  end

  // Bits held by old spare columns
  wire [DW-1:0] oldcol_mask;

  generate
    if (SC > 0) begin : g_oldcol
      reg [DW-1:0] held;
      reg [SC-1:0] hit;

      always @(*) begin : b_held
        integer spare;
        integer other;
        integer data_bit;
        held = {DW{1'b0}};
        hit  = {SC{1'b0}};
        for (spare = 0; spare < SC; spare = spare + 1) begin
          for (data_bit = 0; data_bit < DW; data_bit = data_bit + 1) begin
            if (tab_valid[SR+spare] && tab_target[(SR+spare)*TW+:TW] == data_bit[TW-1:0]) begin
              held[data_bit] = 1'b1;
              if (word_bits[data_bit]) hit[spare] = 1'b1;
            end
          end
        end

        // Two old columns on one bit: only the higher one is in use
        for (spare = 0; spare < SC; spare = spare + 1) begin
          for (other = spare + 1; other < SC; other = other + 1) begin
            if (tab_valid[SR+other] && tab_target[(SR+other)*TW+:TW] == tab_target[(SR+spare)*TW+:TW])
              hit[spare] = 1'b0;
          end
        end
      end

      assign oldcol_mask = held;
      assign word_ahit   = hit;
    end else begin : g_no_oldcol
      assign oldcol_mask = {DW{1'b0}};
      assign word_ahit   = 1'b0;
    end
  endgenerate

  wire [DW-1:0] rest_bits = word_bits & ~oldcol_mask;

  // Count tree
  // Heap order: node n has the children 2n and 2n + 1, the leaves are P + bit, and node n
  // is stored at n - 1.
  wire [(2*P-1)*M-1:0] count_tree;

  genvar node;
  generate
    for (node = 0; node < P; node = node + 1) begin : g_count_leaf
      if (node < DW) begin : g_bit
        assign count_tree[(P+node-1)*M+:M] = {{(M - 1) {1'b0}}, rest_bits[node]};
      end else begin : g_pad
        assign count_tree[(P+node-1)*M+:M] = {M{1'b0}};
      end
    end
    for (node = 1; node < P; node = node + 1) begin : g_count_node
      assign count_tree[(node-1)*M+:M] = count_merge(
          count_tree[(2*node-1)*M+:M], count_tree[2*node*M+:M]
      );
    end
  endgenerate

  wire [M-1:0] open_count = count_tree[0+:M];

  // Cells from both ends
  // We take the C lowest and the C highest open bits from two pick trees rather than 2C
  // from one end, to keep the depth at one tree. When more bits are open than that, the
  // word row needs a spare row whatever the rest are.
  wire [SCV*BW-1:0] low_bit;
  wire [SCV*BW-1:0] high_bit;

  generate
    if (SC > 0) begin : g_pick
      wire [(2*P-1)*PW-1:0] low_tree;
      wire [(2*P-1)*PW-1:0] high_tree;

      for (node = 0; node < P; node = node + 1) begin : g_pick_leaf
        if (node < DW) begin : g_bit
          localparam [BW-1:0] LEAF_INDEX = node;
          wire [BW-1:0] leaf_index = rest_bits[node] ? LEAF_INDEX : {BW{1'b0}};
          wire [PW-1:0] leaf = {{(PW - 1) {1'b0}}, rest_bits[node]} |
              ({{(PW - BW) {1'b0}}, leaf_index} << SCV);
          assign low_tree[(P+node-1)*PW+:PW]  = leaf;
          assign high_tree[(P+node-1)*PW+:PW] = leaf;
        end else begin : g_pad
          assign low_tree[(P+node-1)*PW+:PW]  = {PW{1'b0}};
          assign high_tree[(P+node-1)*PW+:PW] = {PW{1'b0}};
        end
      end

      for (node = 1; node < P; node = node + 1) begin : g_pick_node
        assign low_tree[(node-1)*PW+:PW] = pick_merge(
            low_tree[(2*node-1)*PW+:PW], low_tree[2*node*PW+:PW]
        );
        assign high_tree[(node-1)*PW+:PW] = pick_merge(
            high_tree[2*node*PW+:PW], high_tree[(2*node-1)*PW+:PW]
        );
      end

      // The root ranks repeat the count tree
      wire rank_unused = ^{low_tree[0+:SCV], high_tree[0+:SCV]};
      assign low_bit  = low_tree[SCV+:SCV*BW];
      assign high_bit = high_tree[SCV+:SCV*BW];
    end else begin : g_no_pick
      assign low_bit  = {BW{1'b0}};
      assign high_bit = {BW{1'b0}};
    end
  endgenerate

  // High cell i is distinct from the low ones when at least C + i + 1 bits are open
  always @(*) begin : b_cells
    integer item;
    word_cell_valid = {KV{1'b0}};
    word_cell_bit   = {KV * BW{1'b0}};
    for (item = 0; item < SC; item = item + 1) begin
      word_cell_valid[item] = open_count[item];
      word_cell_bit[item*BW+:BW] = low_bit[item*BW+:BW];
      word_cell_valid[SC+item] = open_count[SC+item];
      word_cell_bit[(SC+item)*BW+:BW] = high_bit[item*BW+:BW];
    end
    word_many = open_count[K];
  end

endmodule
