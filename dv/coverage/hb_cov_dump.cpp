// Writes the coverage counters to the file named by +verilator+coverage+file+
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void hb_cov_write() { Verilated::threadContextp()->coveragep()->write(); }
