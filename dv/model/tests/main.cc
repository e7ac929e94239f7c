#include "check.h"

Tally tally;

int main() {
  test_config();
  test_integer();
  test_fixed_point();
  test_widening();
  test_mask();
  test_permute();
  test_reduction();
  test_perm_rules();
  test_memory();
  test_faults();
  test_quarantine();
  test_pmp();
  test_fp();
  test_softfp_random();
  std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
