// ============================================================================
// collar_tests.h : test list shared by the shape benches
// ============================================================================
#ifndef COLLAR_TESTS_H
#define COLLAR_TESTS_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

// run returns an empty string on a pass, otherwise the first failure
struct CollarTest {
  std::string name;
  std::function<std::string(uint64_t seed)> run;
};

namespace shape_a {
void register_tests(std::vector<CollarTest>& list);
void register_tp_tests(std::vector<CollarTest>& list);
void register_ecc_tests(std::vector<CollarTest>& list);
void register_margin_tests(std::vector<CollarTest>& list);
}
namespace shape_b {
void register_tests(std::vector<CollarTest>& list);
void register_tp_tests(std::vector<CollarTest>& list);
void register_ecc_tests(std::vector<CollarTest>& list);
void register_margin_tests(std::vector<CollarTest>& list);
}
namespace shape_c {
void register_tests(std::vector<CollarTest>& list);
void register_tp_tests(std::vector<CollarTest>& list);
void register_margin_tests(std::vector<CollarTest>& list);
}
namespace shape_d {
void register_tests(std::vector<CollarTest>& list);
void register_margin_tests(std::vector<CollarTest>& list);
}

#endif
