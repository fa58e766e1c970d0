#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// $fatal leaves through the exit callbacks and skips the write at the end of main, so a failing
// run would add no coverage. The data file is written from an exit callback instead.
static void apf_cov_write(void*) { Verilated::threadContextp()->coveragep()->write(); }

extern "C" void apf_cov_write_on_exit() {
    static bool registered = false;
    if (registered) return;
    registered = true;
    Verilated::addExitCb(apf_cov_write, nullptr);
}
