// Testbench access to the simulator's error count

#include "verilated.h"

extern "C" int dof_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// Keep running after a failed assertion so the summary line still counts it
extern "C" void dof_tb_set_error_limit(int limit) {
  Verilated::threadContextp()->errorLimit(limit);
}
