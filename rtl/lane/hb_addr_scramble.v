// Physical row and column of a lane's memory to its pin address
module hb_addr_scramble (
    scramble_row,
    scramble_col,
    scramble_addr
);
  parameter integer RAW = 6;
  parameter integer CAW = 0;
  parameter integer AW = 6;
  parameter [63:0] APERM = 64'hFEDC_BA98_7654_3210;
  parameter [15:0] AINV = 16'd0;

  localparam integer COL_W = (CAW > 0) ? CAW : 1;

  input wire [RAW-1:0] scramble_row;
  input wire [COL_W-1:0] scramble_col;
  output wire [AW-1:0] scramble_addr;

  // Pin bit k takes physical bit APERM[4k+3:4k]. The padding bit of a memory without a
  // column field sits below the row, so the indices are shifted past it.
  wire [RAW+COL_W-1:0] phys_ext = {scramble_row, scramble_col};
  genvar pin_bit;
  generate
    for (pin_bit = 0; pin_bit < AW; pin_bit = pin_bit + 1) begin : g_scramble
      localparam integer SOURCE = {28'd0, APERM[4*pin_bit+:4]} + COL_W - CAW;
      assign scramble_addr[pin_bit] = phys_ext[SOURCE] ^ AINV[pin_bit];
    end
  endgenerate

endmodule
