// Shared definitions
// The include files hold only localparams, and every module reads a few of them. Warnings
// located in these files are suppressed, so an unused parameter of a module's own still
// warns.
--suppress-warnings rtl/include/*.vh,rtl/cfg/*/*.vh

// Deliberately unused bits
// Bits that a module reads on purpose for nothing are gathered in a wire whose name
// contains "unused", which Verilator accepts. slang has no such rule, so unused nets are
// left to Verilator, which still reports every other one.
-Wno-unused-net
