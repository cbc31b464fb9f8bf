#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

namespace agd {

// Error and note log shared by every checker of one run
class Report {
 public:
  void error(uint64_t time, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    errors_++;
    if (silent || errors_ > kMaxPrinted) return;
    va_list args;
    va_start(args, format);
    std::printf("[%8llu] ERROR ", static_cast<unsigned long long>(time));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
    if (errors_ == kMaxPrinted) std::printf("[%8llu] further errors are counted only\n", static_cast<unsigned long long>(time));
  }

  void note(uint64_t time, const char* format, ...) __attribute__((format(printf, 3, 4))) {
    if (quiet) return;
    va_list args;
    va_start(args, format);
    std::printf("[%8llu] ", static_cast<unsigned long long>(time));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }

  // Measured figures go out in one greppable form
  void measure(const char* name, double value, const char* unit, const char* target, bool met) {
    std::printf("MEASURE %-28s %12.3f %-8s target %-10s %s\n", name, value, unit, target, met ? "met" : "MISSED");
    if (!met) errors_++;
  }

  // A figure with no target at this configuration, printed in the same form and never failing
  void figure(const char* name, double value, const char* unit) {
    std::printf("MEASURE %-28s %12.3f %-8s target %-10s %s\n", name, value, unit, "none", "reported");
  }

  uint64_t errors() const { return errors_; }
  bool quiet = false;   // notes off
  bool silent = false;  // errors counted only, for checks that expect them

 private:
  static constexpr uint64_t kMaxPrinted = 40;
  uint64_t errors_ = 0;
};

}  // namespace agd
