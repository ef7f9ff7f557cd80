// ============================================================================
// tb_collar.cpp : test runner of the collar unit bench
// ============================================================================
#include <cstdio>
#include <string>
#include <vector>

#include "collar_tests.h"

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::vector<std::string> only;
  bool list_only = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--seed" && i + 1 < argc) {
      seed = std::stoull(argv[++i]);
    } else if (arg == "--test" && i + 1 < argc) {
      only.push_back(argv[++i]);
    } else if (arg == "--list") {
      list_only = true;
    }
  }

  std::vector<CollarTest> tests;
  shape_a::register_tests(tests);
  shape_b::register_tests(tests);
  shape_c::register_tests(tests);
  shape_d::register_tests(tests);
  // The transparent tests come last, so the earlier tests keep their seeds.
  shape_a::register_tp_tests(tests);
  shape_b::register_tp_tests(tests);
  shape_c::register_tp_tests(tests);
  // The ECC tests follow for the same reason.
  shape_a::register_ecc_tests(tests);
  shape_b::register_ecc_tests(tests);
  // The margin sweep tests follow last.
  shape_a::register_margin_tests(tests);
  shape_b::register_margin_tests(tests);
  shape_c::register_margin_tests(tests);
  shape_d::register_margin_tests(tests);

  int passed = 0;
  int failed = 0;
  for (size_t t = 0; t < tests.size(); t++) {
    const CollarTest& test = tests[t];
    if (!only.empty()) {
      bool wanted = false;
      for (const auto& name : only) wanted |= name == test.name;
      if (!wanted) continue;
    }
    if (list_only) {
      printf("%s\n", test.name.c_str());
      continue;
    }
    std::string error = test.run(seed * 1000 + t);
    if (error.empty()) {
      printf("PASS %s\n", test.name.c_str());
      passed++;
    } else {
      printf("FAIL %s: %s\n", test.name.c_str(), error.c_str());
      failed++;
    }
    fflush(stdout);
  }
  if (list_only) return 0;
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
