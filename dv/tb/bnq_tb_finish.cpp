#include "verilated.h"

// The testbench prints its own verdict as the last line of the log, so the
// notice that the simulator normally adds on $finish is left out.
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
  (void)filename;
  (void)linenum;
  (void)hier;
  Verilated::threadContextp()->gotFinish(true);
}
