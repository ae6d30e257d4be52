// Coverage data on a fatal stop

#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

// Write the coverage data before exiting. A testbench that fails ends in $fatal,
// and the stock handler exits without writing it.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
    (void)hier;
    VerilatedContext* const context = Verilated::threadContextp();
    context->gotError(true);
    context->gotFinish(true);
    if (filename && filename[0]) {
        VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
    } else {
        VL_PRINTF("%%Error: %s\n", msg);
    }
    Verilated::runFlushCallbacks();

    context->coveragep()->write();
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}
