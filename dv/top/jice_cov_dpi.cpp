// DPI-C glue of the coverage builds (make coverage, JICE_TB_COVERAGE): writes the coverage data
// of the run so far. A failing test ends in $fatal, which stops the simulation before the
// generated main writes coverage.dat; tb_jice_top calls jice_cov_write() just before each of its
// $fatal calls at the end of a test (test failed, watchdog), so that a known failure keeps its
// coverage. The file is the one the run names with +verilator+coverage+file (coverage.dat
// without it).
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void jice_cov_write() { Verilated::threadContextp()->coveragep()->write(); }
