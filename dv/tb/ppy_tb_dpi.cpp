// Error count of the simulation, so every $error anywhere fails the test
#include "verilated.h"

extern "C" int ppy_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// Keep running past the first $error so a test reports all its mismatches
extern "C" void ppy_tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }
