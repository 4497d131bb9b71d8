// Top-level test registry

#ifndef TB_TESTS_H
#define TB_TESTS_H

#include <cstdint>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestCase {
  const char* name;
  void (*run)(Env& env);
  uint64_t budget;  // watchdog, in cycles
};

inline std::vector<TestCase>& registry() {
  static std::vector<TestCase> tests;
  return tests;
}

struct Register {
  Register(const char* name, void (*run)(Env&), uint64_t budget) {
    registry().push_back({name, run, budget});
  }
};

}  // namespace tb

#define TB_TEST(name, budget)                                      \
  static void test_##name(tb::Env& env);                           \
  static tb::Register register_##name(#name, test_##name, budget); \
  static void test_##name(tb::Env& env)

#endif
