#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

namespace bss {

// Error counting shared by the model, the scoreboard and the tests
class Report {
 public:
  uint64_t cycle = 0;
  int errors = 0;
  int max_printed = 40;
  bool verbose = false;

  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    errors++;
    if (errors > max_printed) return;
    va_list args;
    va_start(args, format);
    std::fprintf(stdout, "ERROR cycle %llu: ", (unsigned long long)cycle);
    std::vfprintf(stdout, format, args);
    std::fputc('\n', stdout);
    va_end(args);
    if (errors == max_printed) std::fprintf(stdout, "further errors are counted, not printed\n");
  }

  void info(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    std::vfprintf(stdout, format, args);
    std::fputc('\n', stdout);
    va_end(args);
  }

  void debug(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (!verbose) return;
    va_list args;
    va_start(args, format);
    std::fprintf(stdout, "%llu: ", (unsigned long long)cycle);
    std::vfprintf(stdout, format, args);
    std::fputc('\n', stdout);
    va_end(args);
  }
};

Report& report();

}  // namespace bss
