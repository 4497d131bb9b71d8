// Top-level test runner

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);

  // Report a failed assertion through the bench, so that its cycle is printed
  Verilated::fatalOnError(false);
  const char* arg = Verilated::commandArgsPlusMatch("test=");
  if (!arg || !*arg) {
    printf("usage: %s +test=<name> [+seed=<n>]\n", argv[0]);
    for (const tb::TestCase& t : tb::registry()) printf("  %s\n", t.name);
    return 2;
  }
  std::string name = std::string(arg).substr(strlen("+test="));
  uint64_t seed = 1;
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) seed = strtoull(seed_arg + strlen("+seed="), nullptr, 0);

  const tb::TestCase* test = nullptr;
  for (const tb::TestCase& t : tb::registry())
    if (name == t.name) test = &t;
  if (!test) {
    printf("unknown test %s\n", name.c_str());
    return 2;
  }

  static std::string label = "top_" + name;
  tb::Log::get().test = label.c_str();
  tb::info("seed %llu, watchdog %llu cycles", static_cast<unsigned long long>(seed),
           static_cast<unsigned long long>(test->budget));
  bool ok = true;
  {
    tb::Env env(seed);
    env.bench.budget = test->budget;
    try {
      test->run(env);
      env.check_once();
    } catch (const tb::Fatal& e) {
      printf("[%10llu] %s: FATAL %s\n", static_cast<unsigned long long>(env.bench.now()),
             label.c_str(), e.what());
      ok = false;
    }
    if (env.bench.design_stops)
      tb::info("%llu cycles with a failed assertion",
               static_cast<unsigned long long>(env.bench.design_stops));
    if (tb::Log::get().errors) ok = false;
    tb::info("%llu cycles", static_cast<unsigned long long>(env.bench.now()));
  }
  printf("%s: %s (%d errors)\n", label.c_str(), ok ? "PASSED" : "FAILED", tb::Log::get().errors);
  return ok ? 0 : 1;
}
