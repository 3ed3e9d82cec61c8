// One ordering of the allocator's cover search. Each step looks at the first open cell and
// gives it the next free spare of the kind that KINDS names for that step, taken in the
// round's order, and the cells the spare reaches are covered. The ordering stops for good
// when a step has an open cell but no spare for it, or would spend a spare on nothing.
module hb_bira_order (
    clk,
    order_load,
    order_restart,
    order_step,
    order_descend_cols,
    order_descend_rows,
    order_load_cover,
    order_load_slots,
    order_restart_cover,
    order_restart_slots,
    order_cells,
    order_slot_on,
    order_tested,
    order_fit,
    order_same_row,
    order_same_bit,
    order_block,
    order_ok,
    order_used,
    order_pick
);
  parameter integer SPARE_ROWS = 1;
  parameter integer SPARE_COLS = 0;
  parameter integer CELL_W = 2;
  parameter integer KINDS = 0;
  `include "hb_bira_params.vh"

  localparam [S-1:0] STEP_COLUMN = KINDS[S-1:0];
  localparam [NCELL-1:0] CELL_ONE = 1;
  localparam [S-1:0] SPARE_ONE = 1;

  input wire clk;
  input wire order_load;
  input wire order_restart;
  input wire [S-1:0] order_step;
  input wire order_descend_cols;
  input wire order_descend_rows;
  input wire [NCELL-1:0] order_load_cover;
  input wire [SLOTS-1:0] order_load_slots;
  input wire [NCELL-1:0] order_restart_cover;
  input wire [SLOTS-1:0] order_restart_slots;
  input wire [EV-1:0] order_cells;
  input wire [SLOTS-1:0] order_slot_on;
  input wire [S-1:0] order_tested;
  input wire [NCELL*S-1:0] order_fit;
  input wire [NCELL*NCELL-1:0] order_same_row;
  input wire [NCELL*NCELL-1:0] order_same_bit;
  input wire [NCELL-1:0] order_block;
  output wire order_ok;
  output wire [S-1:0] order_used;
  output wire [S*CELL_W-1:0] order_pick;

  function [CELL_W-1:0] cell_index;
    input [NCELL-1:0] onehot;
    integer index;
    begin
      cell_index = {CELL_W{1'b0}};
      for (index = 0; index < NCELL; index = index + 1) begin
        if (onehot[index]) cell_index = cell_index | index[CELL_W-1:0];
      end
    end
  endfunction

  // Lowest or highest set bit, for candidates of one kind
  function [S-1:0] first_spare;
    input [S-1:0] candidates;
    input descending;
    integer index;
    begin
      first_spare = {S{1'b0}};
      for (index = 0; index < S; index = index + 1) begin
        if (descending) begin
          if (candidates[index]) first_spare = SPARE_ONE << index;
        end else if (candidates[S-1-index]) begin
          first_spare = SPARE_ONE << (S - 1 - index);
        end
      end
    end
  endfunction

  reg [NCELL-1:0] cover_q;
  reg [SLOTS-1:0] slot_q;
  reg [S-1:0] used_q;
  reg bad_q;
  reg [S*CELL_W-1:0] pick_q;

  reg column;
  reg [NCELL-1:0] open_cells;
  reg [NCELL-1:0] first_open;
  reg [CELL_W-1:0] first_cell;
  reg [S-1:0] fit_first;
  reg [NCELL-1:0] row_reach;
  reg [NCELL-1:0] bit_reach;
  reg [S-1:0] candidate;
  reg [S-1:0] chosen;
  reg [SLOTS-1:0] chosen_slots;
  reg [NCELL-1:0] row_slots;
  reg [NCELL-1:0] cover_next;
  reg [SLOTS-1:0] slot_next;
  reg [S-1:0] used_next;
  reg bad_next;
  reg [S*CELL_W-1:0] pick_next;

  wire step_any = (order_step != {S{1'b0}});

  always @(*) begin : b_step
    integer step;
    integer open_cell;
    integer spare_slot;

    // Kind of this step
    column = 1'b0;
    for (step = 0; step < S; step = step + 1) begin
      if (order_step[step] && STEP_COLUMN[S-1-step]) column = 1'b1;
    end

    // First open cell and what its row or bit reaches
    open_cells = {slot_q, order_cells} & ~cover_q;
    for (open_cell = 0; open_cell < NCELL; open_cell = open_cell + 1) begin
      first_open[open_cell] = open_cells[open_cell] &&
          ((open_cells & ((CELL_ONE << open_cell) - CELL_ONE)) == {NCELL{1'b0}});
    end
    first_cell = cell_index(first_open);
    fit_first  = {S{1'b0}};
    row_reach  = {NCELL{1'b0}};
    bit_reach  = {NCELL{1'b0}};
    for (open_cell = 0; open_cell < NCELL; open_cell = open_cell + 1) begin
      if (first_open[open_cell]) begin
        fit_first = fit_first | order_fit[S*open_cell+:S];
        row_reach = row_reach | order_same_row[NCELL*open_cell+:NCELL];
        bit_reach = bit_reach | order_same_bit[NCELL*open_cell+:NCELL];
      end
    end

    // Next free spare of the kind that fits, in this round's order
    candidate = fit_first & ~used_q & (column ? COL_SPARES : ROW_SPARES);
    chosen = first_spare(candidate, column ? order_descend_cols : order_descend_rows);
    for (spare_slot = 0; spare_slot < SLOTS; spare_slot = spare_slot + 1) begin
      chosen_slots[spare_slot] = chosen[spare_slot>>1];
    end

    // A row without TESTED reaches the stored cells of its row but hides no recorded row
    row_slots  = ((chosen & order_tested) != {S{1'b0}}) ? {NCELL{1'b1}} : ~COL_SLOT_CELLS;

    cover_next = cover_q;
    slot_next  = slot_q;
    used_next  = used_q;
    bad_next   = bad_q;
    pick_next  = pick_q;
    // A row would not cover a cell whose bit has a valid or online column, nor a recorded
    // bit, and a column not a recorded row. The ordering ends there rather than spend a
    // spare on nothing.
    if (!bad_q && open_cells != {NCELL{1'b0}}) begin
      if (chosen == {S{1'b0}} || (!column && (first_open & order_block) != {NCELL{1'b0}}) ||
          (column && (first_open & COL_SLOT_CELLS) != {NCELL{1'b0}})) begin
        bad_next = 1'b1;
      end else begin
        used_next = used_q | chosen;
        slot_next = slot_q | (chosen_slots & order_slot_on);
        if (column) cover_next = cover_q | bit_reach;
        else cover_next = cover_q | (row_reach & ~order_block & row_slots);
        for (spare_slot = 0; spare_slot < S; spare_slot = spare_slot + 1) begin
          if (chosen[spare_slot]) pick_next[CELL_W*spare_slot+:CELL_W] = first_cell;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (order_load) begin
      cover_q <= order_load_cover;
      slot_q  <= order_load_slots;
      used_q  <= {S{1'b0}};
      bad_q   <= 1'b0;
    end else if (order_restart) begin
      cover_q <= order_restart_cover;
      slot_q  <= order_restart_slots;
      used_q  <= {S{1'b0}};
      bad_q   <= 1'b0;
    end else if (step_any) begin
      cover_q <= cover_next;
      slot_q  <= slot_next;
      used_q  <= used_next;
      bad_q   <= bad_next;
      pick_q  <= pick_next;
    end
  end

  assign order_ok   = !bad_q && (({slot_q, order_cells} & ~cover_q) == {NCELL{1'b0}});
  assign order_used = used_q;
  assign order_pick = pick_q;

endmodule
