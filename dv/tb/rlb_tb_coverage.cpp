// Coverage data of a failing run
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Write the run's coverage data now, as the end of a passing run does. A failing run stops
// through $fatal, which exits before the data would be written.
extern "C" void rlb_tb_save_coverage() {
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif
}
