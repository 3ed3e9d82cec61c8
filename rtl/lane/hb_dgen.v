// Write and expected data of the issued operation, one background bit per data bit
module hb_dgen (
    agen_row_s1,
    agen_col_s1,
    agen_inv_s1,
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
  `include "hb_defs.vh"

  localparam integer COUNT_W = 16;
  localparam integer BIT_INDEX_W = 16;

  // Twist rules
  localparam integer TWIST_COL = 1;
  localparam integer TWIST_COL_ROW1 = 2;

  input wire [RAW-1:0] agen_row_s1;
  input wire [COL_W-1:0] agen_col_s1;
  input wire agen_inv_s1;
  input wire [HB_EL_BG_W-1:0] lane_bc_bg_s0;
  input wire [COUNT_W-1:0] lane_bc_iter_s0;
  output wire [DW-1:0] dgen_data_s1;

  // Only the low row and column bits decide the patterns built so far. The neighborhood
  // backgrounds will need the rest.
  wire dgen_unused = ^{agen_row_s1, agen_col_s1};
  wire row_odd = agen_row_s1[0];
  wire col_odd = (CMUX > 1) ? agen_col_s1[0] : 1'b0;

  // Word-oriented background i takes bit i-1 of the bit index
  wire iter_zero = (lane_bc_iter_s0 == {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] word_index = lane_bc_iter_s0 - 1'b1;
  wire word_index_small = (word_index[COUNT_W-1:4] == {(COUNT_W - 4) {1'b0}});

  genvar data_bit;
  generate
    for (data_bit = 0; data_bit < DW; data_bit = data_bit + 1) begin : g_bit
      localparam [BIT_INDEX_W-1:0] BIT_INDEX = data_bit;
      localparam BIT_ODD = BIT_INDEX[0];
      localparam FLIPPED = (LAYOUT == 1) && (BIT_INDEX[0] == 1'b1);

      // Physical column parity
      wire pc_odd = (CMUX == 1) ? BIT_ODD : (col_odd ^ FLIPPED);
      wire word_bit = !iter_zero && word_index_small && BIT_INDEX[word_index[3:0]];
      reg  pattern_bit;
      wire twist_bit;

      always @(*) begin
        case (lane_bc_bg_s0)
          HB_BG_CHECKER: pattern_bit = row_odd ^ pc_odd;
          HB_BG_ROWSTRIPE: pattern_bit = row_odd;
          HB_BG_COLSTRIPE: pattern_bit = pc_odd;
          HB_BG_WORD: pattern_bit = word_bit;
          // Codes 5 and 6 (neighborhood patterns) are not built and run as solid
          default: pattern_bit = 1'b0;
        endcase
      end

      if (TWIST == TWIST_COL) begin : g_twist_col
        assign twist_bit = pc_odd;
      end else if (TWIST == TWIST_COL_ROW1) begin : g_twist_col_row1
        assign twist_bit = pc_odd && agen_row_s1[1];
      end else begin : g_no_twist
        assign twist_bit = 1'b0;
      end

      assign dgen_data_s1[data_bit] = pattern_bit ^ agen_inv_s1 ^ twist_bit;
    end
  endgenerate

endmodule
