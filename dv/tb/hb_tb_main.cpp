// Top-level testbench entry: +test=NAME selects the test
#include <cstdio>
#include <exception>

#include "hb_tb_env.h"
#include "hb_tb_tests.h"

std::map<std::string, hb_tb_test>& hb_tb_registry() {
  static std::map<std::string, hb_tb_test> tests;
  return tests;
}

int main(int argc, char** argv) {
  hb_tb_env env(argc, argv);
  std::string name = env.plusarg("test");
  auto found = hb_tb_registry().find(name);
  if (found == hb_tb_registry().end()) {
    std::printf("FAIL unknown test '%s'; the tests are:\n", name.c_str());
    for (const auto& entry : hb_tb_registry()) std::printf("  %s\n", entry.first.c_str());
    return 1;
  }
  std::printf("INFO  build %s, test %s, seed %s (%llu)\n", HB_TB_BUILD_NAME, name.c_str(),
              env.seed_name.c_str(), static_cast<unsigned long long>(env.seed));
  try {
    found->second(env);
  } catch (const hb_tb_fatal& fatal) {
    env.error("fatal: %s", fatal.what());
  } catch (const std::exception& failure) {
    env.error("exception: %s", failure.what());
  }
  std::printf("INFO  %llu clk cycles, %.3f us simulated\n",
              static_cast<unsigned long long>(env.clk_cycles), env.now_ps / 1e6);
  if (env.errors) {
    std::printf("FAIL %s: %d errors\n", name.c_str(), env.errors);
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
