// Count to physical address of a lane's sweep, and the next count in the element's order
module hb_addr_map (
    map_row_count,
    map_col_count,
    map_row_end,
    map_dir,
    map_col_fast,
    map_row_phys,
    map_col_phys,
    map_row_last,
    map_col_last,
    map_row_next,
    map_col_next
);
  parameter integer ROWS = 64;
  parameter integer CMUX = 1;
  parameter integer RAW = 6;
  parameter integer CAW = 0;

  localparam integer COL_W = (CAW > 0) ? CAW : 1;
  localparam integer ROW_LAST = ROWS - 1;
  localparam integer COL_LAST = CMUX - 1;
  localparam integer ROWS_POW2 = (ROWS == (1 << RAW)) ? 1 : 0;

  input wire [RAW-1:0] map_row_count;
  input wire [COL_W-1:0] map_col_count;
  input wire [RAW-1:0] map_row_end;
  input wire map_dir;
  input wire map_col_fast;
  output wire [RAW-1:0] map_row_phys;
  output wire [COL_W-1:0] map_col_phys;
  output wire map_row_last;
  output wire map_col_last;
  output reg [RAW-1:0] map_row_next;
  output reg [COL_W-1:0] map_col_next;

  // Physical address
  // A down sweep counts up too and is mirrored here. Rows that are not a power of two
  // mirror about the last row rather than by complement.
  wire [RAW-1:0] row_down;
  generate
    if (ROWS_POW2 != 0) begin : g_row_complement
      assign row_down = ~map_row_count;
    end else begin : g_row_adjust
      assign row_down = ROW_LAST[RAW-1:0] - map_row_count;
    end
  endgenerate

  assign map_row_phys = map_dir ? row_down : map_row_count;

  generate
    if (CAW > 0) begin : g_col
      assign map_col_phys = map_dir ? ~map_col_count : map_col_count;
    end else begin : g_no_col
      assign map_col_phys = 1'b0;
    end
  endgenerate

  // Stepping
  assign map_row_last = (map_row_count == map_row_end);
  assign map_col_last = (map_col_count == COL_LAST[COL_W-1:0]);
  wire [  RAW-1:0] row_wrap = map_row_last ? {RAW{1'b0}} : map_row_count + 1'b1;
  wire [COL_W-1:0] col_wrap = map_col_last ? {COL_W{1'b0}} : map_col_count + 1'b1;

  always @(*) begin
    map_row_next = map_row_count;
    map_col_next = map_col_count;
    if (map_col_fast) begin
      map_row_next = row_wrap;
      if (map_row_last) map_col_next = col_wrap;
    end else begin
      map_col_next = col_wrap;
      if (map_col_last) map_row_next = row_wrap;
    end
  end

endmodule
