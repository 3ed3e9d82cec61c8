// Stage 1 of the allocator: the cells of one memory and how its spares relate to them. The
// stored fail cells come first, then two slots per spare for its recorded positions, rows
// first. For every cell we find the cells on its row and on its bit, the free spares that
// fit it, and whether the valid and online spares already cover or block it.
module hb_bira_cells (
    cells_tab_valid,
    cells_tab_target,
    cells_store_valid,
    cells_store_row,
    cells_store_bit,
    cells_new_valid,
    cells_new_target,
    cells_tested,
    cells_count,
    cells_more,
    cells_pos,
    cells_online,
    cells_free,
    cells_has_rec,
    cells_online_more,
    cells_slot_on,
    cells_slot_live,
    cells_row,
    cells_bit,
    cells_same_row,
    cells_same_bit,
    cells_fit,
    cells_block,
    cells_cover
);
  parameter integer SPARE_ROWS = 1;
  parameter integer SPARE_COLS = 0;
  parameter integer BIT_W = 7;
  `include "hb_defs.vh"
  `include "hb_bira_params.vh"

  localparam integer TW = HB_TARGET_W;
  localparam integer POS_ROWS_W = 2 * SR * BIT_W;
  localparam integer POS_W = POS_ROWS_W + 2 * SC * TW;

  input wire [S-1:0] cells_tab_valid;
  input wire [S*TW-1:0] cells_tab_target;
  input wire [EV-1:0] cells_store_valid;
  input wire [EV*TW-1:0] cells_store_row;
  input wire [EV*BIT_W-1:0] cells_store_bit;
  input wire [S-1:0] cells_new_valid;
  input wire [S*TW-1:0] cells_new_target;
  input wire [S-1:0] cells_tested;
  input wire [2*S-1:0] cells_count;
  input wire [S-1:0] cells_more;
  input wire [POS_W-1:0] cells_pos;
  output wire [S-1:0] cells_online;
  output wire [S-1:0] cells_free;
  output reg [S-1:0] cells_has_rec;
  output wire cells_online_more;
  output reg [SLOTS-1:0] cells_slot_on;
  output reg [SLOTS-1:0] cells_slot_live;
  output reg [NCELL*TW-1:0] cells_row;
  output reg [NCELL*TW-1:0] cells_bit;
  output reg [NCELL*NCELL-1:0] cells_same_row;
  output reg [NCELL*NCELL-1:0] cells_same_bit;
  output reg [NCELL*S-1:0] cells_fit;
  output reg [NCELL-1:0] cells_block;
  output reg [NCELL-1:0] cells_cover;

  // A lane never reports an online spare on a valid entry, and masking it here keeps any
  // such spare from being written over a valid entry.
  assign cells_online = cells_new_valid & ~cells_tab_valid;

  // Records count only where the spare test wrote them (TESTED)
  reg [S-1:0] more_rec;

  always @(*) begin : b_record_spare
    integer record_spare;
    more_rec = cells_tested & cells_more;
    cells_has_rec = {S{1'b0}};
    cells_slot_on = {SLOTS{1'b0}};
    for (record_spare = 0; record_spare < S; record_spare = record_spare + 1) begin
      if (cells_tested[record_spare]) begin
        cells_slot_on[2*record_spare]   = (cells_count[2*record_spare+:2] != 2'd0);
        cells_slot_on[2*record_spare+1] = cells_count[2*record_spare+1];
      end
      cells_has_rec[record_spare] = cells_slot_on[2*record_spare];
    end
  end

  assign cells_free = ~cells_tab_valid & ~cells_online & ~more_rec;
  assign cells_online_more = ((cells_online & more_rec) != {S{1'b0}});

  // Row and bit of every cell. A recorded bit of a spare row has no row of its own (its row
  // is the target that the spare gets), and a recorded row of a spare column no bit.
  reg [NCELL-1:0] row_source;
  reg [NCELL-1:0] bit_source;

  always @(*) begin : b_value_cell
    integer value_cell;
    cells_row  = {NCELL * TW{1'b0}};
    cells_bit  = {NCELL * TW{1'b0}};
    row_source = {NCELL{1'b0}};
    bit_source = {NCELL{1'b0}};
    for (value_cell = 0; value_cell < NCELL; value_cell = value_cell + 1) begin
      if (value_cell < EV) begin
        cells_row[TW*value_cell+:TW] = cells_store_row[TW*value_cell+:TW];
        cells_bit[TW*value_cell+:TW] = {
          {(TW - BIT_W) {1'b0}}, cells_store_bit[BIT_W*value_cell+:BIT_W]
        };
        row_source[value_cell] = 1'b1;
        bit_source[value_cell] = 1'b1;
      end else if (value_cell < EV + 2 * SR) begin
        cells_bit[TW*value_cell+:TW] = {
          {(TW - BIT_W) {1'b0}}, cells_pos[BIT_W*(value_cell-EV)+:BIT_W]
        };
        bit_source[value_cell] = 1'b1;
      end else begin
        cells_row[TW*value_cell+:TW] = cells_pos[POS_ROWS_W+TW*(value_cell-EV-2*SR)+:TW];
        row_source[value_cell] = 1'b1;
      end
    end
    for (value_cell = 0; value_cell < SLOTS; value_cell = value_cell + 1) begin
      cells_slot_live[value_cell] = cells_slot_on[value_cell] && cells_online[value_cell>>1];
    end
  end

  reg [TW-1:0] cell_target;
  reg [S-1:0] old_hit;
  reg [S-1:0] online_hit;
  reg [S-1:0] fit;
  reg row_online;
  reg row_hides;
  reg row_above;
  reg col_online;
  reg col_any;
  always @(*) begin : b_relations
    integer entry;
    integer spare;
    integer higher;
    integer other;
    cells_same_row = {NCELL * NCELL{1'b0}};
    cells_same_bit = {NCELL * NCELL{1'b0}};
    cells_fit = {NCELL * S{1'b0}};
    cells_block = {NCELL{1'b0}};
    cells_cover = {NCELL{1'b0}};
    cell_target = {TW{1'b0}};
    old_hit = {S{1'b0}};
    online_hit = {S{1'b0}};
    fit = {S{1'b0}};
    row_online = 1'b0;
    row_hides = 1'b0;
    row_above = 1'b0;
    col_online = 1'b0;
    col_any = 1'b0;
    for (entry = 0; entry < NCELL; entry = entry + 1) begin
      for (other = 0; other < NCELL; other = other + 1) begin
        cells_same_row[NCELL*entry+other] = row_source[entry] && row_source[other] &&
            (cells_row[TW*other+:TW] == cells_row[TW*entry+:TW]);
        cells_same_bit[NCELL*entry+other] = bit_source[entry] && bit_source[other] &&
            (cells_bit[TW*other+:TW] == cells_bit[TW*entry+:TW]);
      end

      // Spares aimed at the cell's row or bit
      for (spare = 0; spare < S; spare = spare + 1) begin
        if (spare < SR) cell_target = cells_row[TW*entry+:TW];
        else cell_target = cells_bit[TW*entry+:TW];
        old_hit[spare] = cells_tab_valid[spare] && (cells_tab_target[TW*spare+:TW] == cell_target);
        online_hit[spare] = cells_online[spare] && (cells_new_target[TW*spare+:TW] == cell_target);
      end

      // A spare fits when it is free and no old spare of its kind at or above it holds the
      // target
      for (spare = 0; spare < S; spare = spare + 1) begin
        fit[spare] = 1'b1;
        for (higher = spare; higher < S; higher = higher + 1) begin
          if ((higher < SR) == (spare < SR) && old_hit[higher]) fit[spare] = 1'b0;
        end
      end
      cells_fit[S*entry+:S] = fit & cells_free & ((row_source[entry] ? ROW_SPARES : {S{1'b0}}) |
                                            (bit_source[entry] ? COL_SPARES : {S{1'b0}}));
      if (COL_SLOT_CELLS[entry]) cells_fit[S*entry+:S] = cells_fit[S*entry+:S] & cells_tested;

      row_online = ((online_hit & fit & ROW_SPARES) != {S{1'b0}});
      col_online = ((online_hit & fit & COL_SPARES) != {S{1'b0}});
      col_any = (((old_hit | online_hit) & COL_SPARES) != {S{1'b0}});

      // Rows that moved the access of the cell's row since the spare test: a row free at the
      // test (TESTED), online or valid from an earlier pass, above every row valid at the test
      row_hides = ((online_hit & fit & ROW_SPARES & cells_tested) != {S{1'b0}});
      for (spare = 0; spare < SR; spare = spare + 1) begin
        row_above = old_hit[spare] && cells_tested[spare];
        for (higher = spare + 1; higher < SR; higher = higher + 1) begin
          if (old_hit[higher] && !cells_tested[higher]) row_above = 1'b0;
        end
        if (row_above) row_hides = 1'b1;
      end

      // A stored cell is covered as in the analysis rules. A recorded bit of a spare row is
      // hidden by any column on it, and a recorded row of a spare column only by a tested row
      // that wins on it. No row ever covers a recorded bit, so those count as blocked.
      if (entry < EV) begin
        cells_block[entry] = col_any;
        cells_cover[entry] = cells_store_valid[entry] && (col_online || (row_online && !col_any));
      end else if (entry < EV + 2 * SR) begin
        cells_block[entry] = 1'b1;
        cells_cover[entry] = col_any;
      end else begin
        cells_block[entry] = 1'b0;
        cells_cover[entry] = row_hides;
      end
    end
  end

endmodule
