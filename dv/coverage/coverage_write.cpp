#include <cstdio>
#include <fstream>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void mk_coverage_write() {
#if VM_COVERAGE
  VerilatedContext* context = Verilated::threadContextp();
  VerilatedCovContext* coverage = context->coveragep();
  const std::string name = context->coverageFilename();
  coverage->write(name);

  // Verilator adds up the instances of a point as it writes, so the points of the range unit,
  // which the bag former and the scatter-add path both hold, are written again per instance and
  // appended. The other points stay added up to keep the file small.
  const std::string shared = name + ".shared";
  coverage->clearNonMatch("u_mk_index_streamer_range_cov");
  coverage->forcePerInstance(true);
  coverage->write(shared);

  std::ifstream in{shared};
  std::ofstream out{name, std::ios::app};
  std::string line;
  while (std::getline(in, line)) {
    if (line.rfind("#", 0) != 0) out << line << '\n';
  }
  in.close();
  std::remove(shared.c_str());
#endif
}
