// ============================================================================
// test_check.h : pass and fail counting for model self-tests
// ============================================================================

#ifndef JX_TEST_CHECK_H
#define JX_TEST_CHECK_H

#include <cstdio>
#include <string>

namespace jx_test {

inline int passed = 0;
inline int failed = 0;

inline void check(bool ok, const std::string& what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

inline void check_eq(long got, long want, const std::string& what) {
  check(got == want, what + " got " + std::to_string(got) + " want " + std::to_string(want));
}

// Summary line and exit status
inline int summary() {
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

}  // namespace jx_test

#endif
