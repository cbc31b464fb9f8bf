#pragma once

#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Call before the models of a context are deleted. The points are cleared after the write
// because the context keeps pointers into the models. A later save in the same run goes to
// a numbered file beside the first, so a test that builds its bench twice loses nothing.
inline void agd_coverage_save(VerilatedContext* context) {
#if VM_COVERAGE
  static int saves = 0;
  std::string name = context->coverageFilename();
  if (saves > 0) {
    const size_t dot = name.rfind(".dat");
    const std::string suffix = "." + std::to_string(saves);
    if (dot == std::string::npos) {
      name += suffix;
    } else {
      name.insert(dot, suffix);
    }
  }
  context->coveragep()->write(name);
  context->coveragep()->clear();
  saves++;
#else
  (void)context;
#endif
}
