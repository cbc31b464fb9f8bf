#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vagd_replay_default.h"
#include "Vagd_replay_small.h"
#include "verilated.h"
#include "../coverage/agd_coverage.h"

// The bench is compiled once per configuration, so its header has no include guard.
#define AGD_SMALL 0
#define BENCH_MODEL Vagd_replay_default
#define BENCH_NAMESPACE replay_default
#include "agd_replay_bench.h"
#undef AGD_SMALL
#undef BENCH_MODEL
#undef BENCH_NAMESPACE

#define AGD_SMALL 1
#define BENCH_MODEL Vagd_replay_small
#define BENCH_NAMESPACE replay_small
#include "agd_replay_bench.h"
#undef AGD_SMALL
#undef BENCH_MODEL
#undef BENCH_NAMESPACE

// A test name ending in _small runs at the small configuration.
int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);

  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }

  const std::string suffix = "_small";
  size_t base = test.size() > suffix.size() ? test.size() - suffix.size() : 0;
  int result;
  if (base > 0 && test.compare(base, suffix.size(), suffix) == 0) {
    result = replay_small::run(ctx.get(), test.substr(0, base), seed);
  } else {
    result = replay_default::run(ctx.get(), test, seed);
  }
  if (result < 0) {
    std::printf("unknown test '%s'\nTEST FAILED\n", test.c_str());
    return 1;
  }
  return result;
}
