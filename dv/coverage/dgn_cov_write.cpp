// =============================================================================
// dgn_cov_write.cpp : DPI side of the top-level coverage writer
// =============================================================================
#include "Vdgn_top__Dpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// The file name follows +verilator+coverage+file+, default coverage.dat
void dgn_cov_write_file() { Verilated::threadContextp()->coveragep()->write(); }
