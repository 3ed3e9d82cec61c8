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

  localparam integer SR = SPARE_ROWS;
  localparam integer SC = SPARE_COLS;
  localparam integer S = SR + SC;
  localparam integer TW = HB_TARGET_W;
  localparam integer SCV = (SC > 0) ? SC : 1;
  localparam integer K = 2 * SC;
  localparam integer KV = (K > 0) ? K : 1;
  localparam integer LAST = SCV - 1;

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

  integer spare;
  integer other;
  integer data_bit;
  integer item;

  // Free spare rows above every old row of this row
  always @(*) begin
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

      always @(*) begin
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

  // Cells from both ends
  // We take the SC lowest and the SC highest failing bits in parallel rather than 2*SC
  // from one end, to keep the priority chains short. When more bits fail than that, the
  // word row needs a spare row whatever the rest are.
  wire [DW-1:0] rest_bits = word_bits & ~oldcol_mask;
  reg [DW-1:0] low_left;
  reg [DW-1:0] high_left;
  reg [DW-1:0] low_taken;
  reg [DW-1:0] high_taken;
  reg [BW-1:0] low_bit[0:SCV-1];
  reg [BW-1:0] high_bit[0:SCV-1];
  reg [SCV-1:0] low_ok;
  reg [SCV-1:0] high_ok;

  always @(*) begin
    low_left   = rest_bits;
    high_left  = rest_bits;
    low_taken  = {DW{1'b0}};
    high_taken = {DW{1'b0}};
    low_ok     = {SCV{1'b0}};
    high_ok    = {SCV{1'b0}};
    for (item = 0; item < SCV; item = item + 1) begin
      low_bit[item]  = {BW{1'b0}};
      high_bit[item] = {BW{1'b0}};
    end
    for (item = 0; item < SC; item = item + 1) begin
      for (data_bit = DW - 1; data_bit >= 0; data_bit = data_bit - 1) begin
        if (low_left[data_bit]) low_bit[item] = data_bit[BW-1:0];
      end
      for (data_bit = 0; data_bit < DW; data_bit = data_bit + 1) begin
        if (high_left[data_bit]) high_bit[item] = data_bit[BW-1:0];
      end
      low_ok[item]  = |low_left;
      high_ok[item] = |high_left;
      if (low_ok[item]) begin
        low_taken[low_bit[item]] = 1'b1;
        low_left[low_bit[item]]  = 1'b0;
      end
      if (high_ok[item]) begin
        high_taken[high_bit[item]] = 1'b1;
        high_left[high_bit[item]]  = 1'b0;
      end
    end
  end

  // A high cell counts only when it lies above every low one, which keeps the cells distinct
  always @(*) begin
    word_cell_valid = {KV{1'b0}};
    word_cell_bit   = {KV * BW{1'b0}};
    for (item = 0; item < SC; item = item + 1) begin
      word_cell_valid[item] = low_ok[item];
      word_cell_bit[item*BW+:BW] = low_bit[item];
      word_cell_valid[SC+item] = high_ok[item] && low_ok[LAST] && (high_bit[item] > low_bit[LAST]);
      word_cell_bit[(SC+item)*BW+:BW] = high_bit[item];
    end
    word_many = |(rest_bits & ~low_taken & ~high_taken);
  end

endmodule
