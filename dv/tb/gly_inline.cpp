// Linked ahead of the model, so that calls the model does not inline reach
// optimized copies of the runtime's inline functions and not the -O0 copies of
// a test process file.
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "verilated_timing.h"
