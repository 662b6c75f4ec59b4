#include "tests.h"

namespace rpk {

const std::vector<TestCase>& key_test_cases() {
  static const std::vector<TestCase> cases = {};
  return cases;
}

}  // namespace rpk
