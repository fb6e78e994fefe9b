#include "save_off.h"

#include "bench.h"

// Verilator cannot save a model that counts coverage. Saving writes nothing, so a state
// fingerprint holds the testbench alone, and a restore fails the test.
VerilatedSerialize& operator<<(VerilatedSerialize& os, Vwdw_top&) { return os; }

VerilatedDeserialize& operator>>(VerilatedDeserialize& os, Vwdw_top&) {
  (void)os;
  wdw::fail("the coverage build cannot restore a saved model");
}
