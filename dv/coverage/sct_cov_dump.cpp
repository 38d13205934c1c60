#include "verilated.h"
#include "verilated_cov.h"

// The harness has its own main and never writes the counters, so the final block of the bound
// sct_cov_dump does it, to the file named by +verilator+coverage+file+.
extern "C" void sct_cov_write() { Verilated::threadContextp()->coveragep()->write(); }
