#include "verilated.h"
#include "verilated_cov.h"

extern "C" void sbm_coverage_write() {
  // The file name comes from +verilator+coverage+file+ on the command line.
  Verilated::threadContextp()->coveragep()->write();
}
