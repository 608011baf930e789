// Top-level tests
#pragma once

#include <functional>
#include <map>
#include <string>

#include "env.h"

namespace tb {

class Args {
 public:
  Args(int argc, char** argv);
  bool has(const std::string& key) const { return values_.count(key) != 0; }
  std::string get(const std::string& key, const std::string& fallback = "") const;
  uint64_t get_int(const std::string& key, uint64_t fallback) const;

 private:
  std::map<std::string, std::string> values_;
};

using TestFn = std::function<void(Env&, const Args&)>;

struct TestEntry {
  std::string name;
  TestFn fn;
  uint64_t watchdog;
};

std::vector<TestEntry>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn, uint64_t watchdog) { test_registry().push_back({name, fn, watchdog}); }
};

#define TB_TEST(name, watchdog)                                              \
  static void test_##name(Env& env, const Args& args);                       \
  static TestRegistrar registrar_##name(#name, test_##name, watchdog);       \
  static void test_##name(Env& env, [[maybe_unused]] const Args& args)

// Shared helpers for the tests
Line cpu_load(Env& env, int cpu, uint64_t line, bool uncached = false);
// Store from a CPU agent and wait for it. seen, when given, takes the line as the store left it.
bool cpu_store(Env& env, int cpu, uint64_t line, Mask mask, Line* seen = nullptr, uint64_t max_cycles = 50000);
bool wait_b(Env& env, AxiWrite* w, uint64_t max_cycles);

struct Traffic {
  std::vector<int> ids;
  uint64_t region_line = 0;
  int region_lines = 64;
  uint64_t ns_line = 0;
  int ns_lines = 0;
  double relaxed = 0.2;
  double nosnoop = 0.1;
  double outside_lane = 0.05;
  double empty = 0.01;
  int max_lines = 4;
};
// Address of a WRAP burst of len + 1 beats whose container lies in [first, end); size may be narrowed
uint64_t wrap_address(Rng& rng, uint64_t first, uint64_t end, int len, int& size);
AxiWrite* random_write(Env& env, const Traffic& t);
AxiRead* random_read(Env& env, const Traffic& t);
void randomize_fabric(Env& env, bool faults);
void randomize_axi(Env& env);

}  // namespace tb
