// Stop hook for the coverage build

#include "verilated.h"

// End the run on $stop or $fatal without exiting, so that main still writes the coverage of a failing test
void vl_stop(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    (void)hier;
    Verilated::threadContextp()->gotError(true);
    Verilated::threadContextp()->gotFinish(true);
    VL_PRINTF("%%Error: %s:%d: Verilog $stop\n", filename, linenum);
    Verilated::runFlushCallbacks();
}
