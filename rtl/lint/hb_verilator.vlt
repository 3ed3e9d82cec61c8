`verilator_config

// Shared definitions
// Every module includes hb_defs.vh and its build's hb_cfg.vh and reads only the few
// names it needs. Only unused names with the shared HB_ prefix are waived, so an unused
// parameter of a module's own still warns.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'HB_*'"

// Analysis counts
// Every analysis part includes the whole set of spare and cell counts from
// hb_bira_params.vh and reads some of them. Only unused names declared in that file are
// waived.
lint_off -rule UNUSEDPARAM -file "*rtl/include/hb_bira_params.vh" -match "Parameter is not used: *"

// Per-memory table fields
// The packed tables in hb_cfg.vh hold 16-bit fields, and each lane unpacks its own into
// integer localparams. The zero extension is intended, so only that exact message is
// waived.
lint_off -rule WIDTHEXPAND -file "*" -match "*expects 32 bits on the Initial value, but Initial value's SEL generates 16 bits*"

// Resets in bound checkers
// A checker's disable iff reads a reset that the RTL uses asynchronously, which Verilator
// counts as a synchronous use. The waiver holds only where the synchronous use lies in
// dv/sva, so such a use inside the RTL still warns.
lint_off -rule SYNCASYNCNET -file "*" -match "*dv/sva/*Location of sync usage*"
