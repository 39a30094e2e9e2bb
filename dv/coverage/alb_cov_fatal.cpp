// Coverage write on a failed run

#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

// Write the coverage data before a $fatal or a failed assertion ends the run.
// The stock handler exits without it, and runs that are expected to fail count too.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
    (void)hier;
    VerilatedContext* const contextp = Verilated::threadContextp();
    contextp->gotError(true);
    contextp->gotFinish(true);
    VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
    Verilated::runFlushCallbacks();
    contextp->coveragep()->write();
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}
