// Simulator hooks for the testbench
#include <cstdio>
#include <cstdlib>

#include "verilated.h"

extern "C" int seq_sim_errors() { return Verilated::threadContextp()->errorCount(); }

extern "C" void seq_exit(int code) {
  std::fflush(stdout);
  std::exit(code);
}
