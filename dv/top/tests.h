#pragma once

#include <functional>
#include <string>
#include <vector>

#include "bench.h"

namespace rpk {

struct TestCase {
  std::string name;
  std::function<void(BenchOptions&)> options;
  std::function<void(Bench&)> body;
};

const std::vector<TestCase>& test_cases();
const std::vector<TestCase>& private_test_cases();
const std::vector<TestCase>& key_test_cases();
const std::vector<TestCase>& ecc_test_cases();
const std::vector<TestCase>& ecdsa_test_cases();
const std::vector<TestCase>& welch_test_cases();
const std::vector<TestCase>& span_test_cases();
const std::vector<TestCase>& abort_test_cases();
const std::vector<TestCase>& upset_test_cases();
const std::vector<TestCase>& dma_upset_test_cases();
const std::vector<TestCase>& job_upset_test_cases();
const std::vector<TestCase>& rules_pair_test_cases();
const std::vector<TestCase>& rules_zeroize_test_cases();
const std::vector<TestCase>& abort_sweep_test_cases();
const std::vector<TestCase>& alarm_record_test_cases();
const std::vector<TestCase>& abort_banks_test_cases();
std::vector<TestCase> all_test_cases();

}  // namespace rpk
