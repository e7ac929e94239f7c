#include "tb_util.h"

namespace tb {

uint64_t cycle = 0;
bool verbose = false;
bool reset_settled = false;
static int failures = 0;

// each kind of failure is printed a few times, so a flood of one kind cannot hide another
void fail(const char* format, ...) {
  failures++;
  static std::map<const char*, int> printed;
  if (++printed[format] > 3) return;
  va_list args;
  va_start(args, format);
  std::fprintf(stdout, "[%8llu] FAIL: ", (unsigned long long)cycle);
  std::vfprintf(stdout, format, args);
  std::fputc('\n', stdout);
  va_end(args);
  if (printed[format] == 3) std::fprintf(stdout, "[%8llu] further failures of this kind not printed\n", (unsigned long long)cycle);
}

void note(const char* format, ...) {
  if (!verbose) return;
  va_list args;
  va_start(args, format);
  std::fprintf(stdout, "[%8llu] ", (unsigned long long)cycle);
  std::vfprintf(stdout, format, args);
  std::fputc('\n', stdout);
  va_end(args);
}

int failure_count() { return failures; }

}  // namespace tb
