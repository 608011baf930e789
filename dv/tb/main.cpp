// Top-level testbench entry
#include <cstdlib>
#include <memory>

#include "tests.h"

#ifdef TB_BEHAVIORAL_BRIDGE
#include "model_bridge.h"
#else
#include "dut_verilated.h"
#endif

using namespace tb;

int main(int argc, char** argv) {
  Args args(argc, argv);
  std::string name = args.get("test");
  Log::verbose = int(args.get_int("verbose", 0));
  uint64_t seed = args.get_int("seed", 1);

  const TestEntry* entry = nullptr;
  for (const TestEntry& t : test_registry())
    if (t.name == name) entry = &t;
  if (!entry) {
    printf("usage: +test=<name> [+seed=N] [+verbose=N]; tests:");
    for (const TestEntry& t : test_registry()) printf(" %s", t.name.c_str());
    printf("\n%s: FAIL unknown test\n", name.empty() ? "tb" : name.c_str());
    return 2;
  }
  Log::test = name;

#ifdef TB_BEHAVIORAL_BRIDGE
  std::unique_ptr<Dut> dut(make_model_bridge(args.get("fault")));
#else
  std::unique_ptr<Dut> dut(make_verilated_dut(argc, argv, seed));
#endif

  // A test list line may ask for a build size
  if (args.has("tb_size") && int(args.get_int("tb_size", 0)) != dut->num_wt()) {
    printf("%s: FAIL built with %d write trackers, the test asks for %d\n", name.c_str(), dut->num_wt(),
           int(args.get_int("tb_size", 0)));
    return 1;
  }

  info("seed %llu, %s with %d write trackers", (unsigned long long)seed, dut->name(), dut->num_wt());
  Env env(*dut, seed);
  env.watchdog = args.get_int("cycles", entry->watchdog);
  env.wall_limit = double(args.get_int("seconds", 120));
  env.rtl_errors_warn = args.get("rtl_errors") == "warn";
  try {
    env.reset(8);
    entry->fn(env, args);
  } catch (const TestAbort&) {
  }
  env.print_summary();
  dut->finish();

  if (Log::failed) {
    printf("%s: FAIL %s\n", name.c_str(), Log::reason.c_str());
    return 1;
  }
  printf("%s: PASS\n", name.c_str());
  return 0;
}
