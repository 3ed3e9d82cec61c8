// Spare and cell counts of the redundancy analysis parts
// The including module declares SPARE_ROWS and SPARE_COLS before this file, and takes
// only the names it needs.

localparam integer SR = SPARE_ROWS;
localparam integer SC = SPARE_COLS;
localparam integer S = SR + SC;

// Fail store entries, spare columns and the cells of a failing word, each at least one wide
localparam integer E = 2 * SR * SC;
localparam integer EV = (E > 0) ? E : 1;
localparam integer SCV = (SC > 0) ? SC : 1;
localparam integer K = 2 * SC;
localparam integer KV = (K > 0) ? K : 1;

// Cells of the allocator search: the stored cells, then two recorded positions per spare,
// rows first
localparam integer SLOTS = 2 * S;
localparam integer NCELL = EV + SLOTS;
localparam [S-1:0] ROW_SPARES = (1 << SR) - 1;
localparam [S-1:0] COL_SPARES = ~ROW_SPARES;
localparam [NCELL-1:0] COL_SLOT_CELLS = ((1 << (2 * SC)) - 1) << (EV + 2 * SR);
