// Data generator of one lane. We compute the write and expected data of an operation in the
// cycle that hb_agen decides to issue it, from the same physical row, column position and
// polarity, and register the word beside the issue register. Every bit takes its background
// from its own physical row and column, so the neighborhood patterns add no logic between the
// issue register and the memory.
module hb_dgen (
    clk,
    rst_n,
    agen_load_s0,
    agen_row_s0,
    agen_col_s0,
    agen_inv_s0,
    lane_bc_bg_s0,
    lane_bc_iter_s0,
    dgen_data_s1
);
  parameter integer DW = 8;
  parameter integer CMUX = 1;
  parameter integer RAW = 6;
  parameter integer COL_W = 1;
  parameter integer LAYOUT = 0;
  parameter integer TWIST = 0;
  parameter integer NPSF = 1;
  `include "hb_defs.vh"

  localparam integer COUNT_W = 16;
  localparam integer BIT_INDEX_W = 16;

  // Twist rules
  localparam integer TWIST_COL = 1;
  localparam integer TWIST_COL_ROW1 = 2;

  // Neighborhood code width: the set rule repeats every 8 rows and columns
  localparam integer CODE_W = 3;

  input wire clk;
  input wire rst_n;
  input wire agen_load_s0;
  input wire [RAW-1:0] agen_row_s0;
  input wire [COL_W-1:0] agen_col_s0;
  input wire agen_inv_s0;
  input wire [HB_EL_BG_W-1:0] lane_bc_bg_s0;
  input wire [COUNT_W-1:0] lane_bc_iter_s0;
  output reg [DW-1:0] dgen_data_s1;

  // Only the low three row and column bits decide any background
  wire dgen_unused = ^{agen_row_s0, agen_col_s0};
  wire [CODE_W-1:0] row_low;
  wire [CODE_W-1:0] col_low;

  generate
    if (RAW >= CODE_W) begin : g_row_low
      assign row_low = agen_row_s0[CODE_W-1:0];
    end else begin : g_row_pad
      assign row_low = {{(CODE_W - RAW) {1'b0}}, agen_row_s0};
    end
    if (CMUX == 1) begin : g_col_none
      assign col_low = {CODE_W{1'b0}};
    end else if (COL_W >= CODE_W) begin : g_col_low
      assign col_low = agen_col_s0[CODE_W-1:0];
    end else begin : g_col_pad
      assign col_low = {{(CODE_W - COL_W) {1'b0}}, agen_col_s0};
    end
  endgenerate

  wire row_odd = row_low[0];
  wire col_odd = col_low[0];

  // Word-oriented background i takes bit i-1 of the bit index
  wire iter_zero = (lane_bc_iter_s0 == {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] word_index = lane_bc_iter_s0 - 1'b1;
  wire word_index_small = (word_index[COUNT_W-1:4] == {(COUNT_W - 4) {1'b0}});

  wire npsf;
  wire [3:0] subgroup_value;
  wire [CODE_W-1:0] code_up;
  wire [CODE_W-1:0] code_mirror;

  generate
    if (NPSF != 0) begin : g_npsf
      // Neighborhood set and pattern step
      wire [CODE_W-1:0] set_b = {{(CODE_W - 1) {1'b0}}, lane_bc_bg_s0 == HB_BG_NPSF_B};
      wire [3:0] step = lane_bc_iter_s0[3:0];
      wire [3:0] gray = step ^ {1'b0, step[3:1]};

      assign npsf = (lane_bc_bg_s0 == HB_BG_NPSF_A) || (lane_bc_bg_s0 == HB_BG_NPSF_B);

      // Subgroup values, indexed by subgroup T, B, L, R
      assign subgroup_value = {gray[0], gray[1], gray[2], gray[3]};

      // Code (pc - 3r - s) mod 8 without the bit's own column offset, once for bits whose
      // physical column counts up with the column position and once for the mirrored odd
      // bits of layout 1
      wire [CODE_W-1:0] row_triple = row_low + {row_low[CODE_W-2:0], 1'b0};
      assign code_up = col_low - row_triple - set_b;
      assign code_mirror = {CODE_W{1'b0}} - col_low - row_triple - set_b;
    end else begin : g_no_npsf
      // Only the partner's word is built this way. A pair on background 5 or 6 is a program
      // error at fetch, so that word is never used there and we let it be the solid word.
      wire code_unused = ^{row_low, col_low};

      assign npsf = 1'b0;
      assign subgroup_value = 4'd0;
      assign code_up = {CODE_W{1'b0}};
      assign code_mirror = {CODE_W{1'b0}};
    end
  endgenerate

  wire [DW-1:0] dgen_data_s0;

  genvar data_bit;
  generate
    for (data_bit = 0; data_bit < DW; data_bit = data_bit + 1) begin : g_bit
      localparam [BIT_INDEX_W-1:0] BIT_INDEX = data_bit;
      localparam BIT_ODD = BIT_INDEX[0];
      localparam FLIPPED = (LAYOUT == 1) && (BIT_INDEX[0] == 1'b1);

      // Physical column of column position 0 (mirrored bits count down from their last one)
      localparam integer PC_FIRST = FLIPPED ? (data_bit * CMUX + CMUX - 1) : (data_bit * CMUX);
      localparam [31:0] PC_FIRST_BITS = PC_FIRST;
      localparam [CODE_W-1:0] PC_OFFSET = PC_FIRST_BITS[CODE_W-1:0];

      // Physical column parity
      wire pc_odd = (CMUX == 1) ? BIT_ODD : (col_odd ^ FLIPPED);
      wire word_bit = !iter_zero && word_index_small && BIT_INDEX[word_index[3:0]];

      // Neighborhood role: odd code is a base cell, even code names the subgroup
      wire [CODE_W-1:0] code = PC_OFFSET + (FLIPPED ? code_mirror : code_up);
      wire base_cell = code[0];
      wire neighbor_value = subgroup_value[code[2:1]];

      reg pattern_bit;
      wire twist_bit;

      always @(*) begin
        case (lane_bc_bg_s0)
          HB_BG_CHECKER: pattern_bit = row_odd ^ pc_odd;
          HB_BG_ROWSTRIPE: pattern_bit = row_odd;
          HB_BG_COLSTRIPE: pattern_bit = pc_odd;
          HB_BG_WORD: pattern_bit = word_bit;
          HB_BG_NPSF_A, HB_BG_NPSF_B: pattern_bit = !base_cell && neighbor_value;
          default: pattern_bit = 1'b0;
        endcase
      end

      if (TWIST == TWIST_COL) begin : g_twist_col
        assign twist_bit = pc_odd;
      end else if (TWIST == TWIST_COL_ROW1) begin : g_twist_col_row1
        assign twist_bit = pc_odd && row_low[1];
      end else begin : g_no_twist
        assign twist_bit = 1'b0;
      end

      // The polarity of a neighborhood pattern is the base value and leaves the neighbors
      wire polarity = agen_inv_s0 && !(npsf && !base_cell);

      assign dgen_data_s0[data_bit] = pattern_bit ^ polarity ^ twist_bit;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dgen_data_s1 <= {DW{1'b0}};
    end else if (agen_load_s0) begin
      dgen_data_s1 <= dgen_data_s0;
    end
  end

endmodule
