// Coverage file of a stopped run

#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

// Replace the runtime's fatal stop (built with VL_USER_FATAL) to write the coverage file first.
// $fatal, $stop and a failed assertion end here, and the generated main writes the file only
// after a $finish, so a test that stops at a failed check would otherwise leave none.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) VL_MT_UNSAFE {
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

    // Write what the run has counted so far
    context->coveragep()->write();
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}
