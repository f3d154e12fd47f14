// elm_cov_file: DPI-C function that names the coverage data file of the run (a build with
// --coverage-user writes it at the end), so that every program and configuration has its own.
#include "verilated.h"

extern "C" void elm_cov_file(const char* name) {
  Verilated::threadContextp()->coverageFilename(name);
}
