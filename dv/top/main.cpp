#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tests.h"

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) name = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
  }
  for (const rpk::TestCase& test : rpk::all_test_cases()) {
    if (test.name != name) continue;
    rpk::BenchOptions options;
    options.seed = seed;
    if (test.options) test.options(options);
    rpk::Bench bench(argc, argv, options);
    printf("test %s seed %llu\n", name.c_str(), (unsigned long long)seed);
    test.body(bench);
    return bench.finish();
  }
  fprintf(stderr, "unknown test '%s'; tests:", name.c_str());
  for (const rpk::TestCase& test : rpk::all_test_cases()) fprintf(stderr, " %s", test.name.c_str());
  fprintf(stderr, "\n");
  return 2;
}
