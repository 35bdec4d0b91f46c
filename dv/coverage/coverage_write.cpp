#include "verilated.h"
#include "verilated_cov.h"

extern "C" void mk_coverage_write() {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
}
