// OpenOCD drives the TAP over remote_bitbang
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cstdio>
#include <string>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_bitbang.h"
#include "hb_tb_flow.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tap.h"
#include "hb_tb_tests.h"

HB_TB_TEST(openocd) {
  env.watchdog_cycles = 40000000;
  std::string cases = env.plusarg("cases", "dv/tests/cases");
  std::string openocd = env.plusarg("openocd", "openocd");
  if (!env.power_up(false)) return;

  // A short session of small memories with one fault
  uint32_t mask = 0;
  int victim = -1;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].group == 0 && env.mems[i].depth <= 256) {
      mask |= 1u << i;
      if (victim < 0) victim = i;
    }
  if (victim < 0) {
    env.error("no small memory in group 0");
    return;
  }
  auto faults = campaign_faults(env, victim);
  if (!faults.empty()) env.srams[victim]->mem.inject(faults[env.rng() % faults.size()]);
  hb_run_cfg run_cfg = march_cfg(env, 1, mask);
  // The script checks only MEM_DONE and MEM_FAIL, which March C- gives for these faults
  // whatever the contents, so it takes them from a prediction made now
  hb_run_result planned = predict_now(env, run_cfg);
  arm_snapshots(env);

  hb_tb_bitbang server(env);
  int first_port = static_cast<int>(env.plusarg_int("port", 20000 + env.seed % 20000));
  if (!server.listen_loopback(first_port, 32)) {
    env.error("no free loopback port from %d on", first_port);
    return;
  }
  char settings[512];
  std::snprintf(settings, sizeof settings,
                "set hb_port %d; set hb_idle %d; set hb_group_en 0x%x; set hb_mem_en 0x%x; "
                "set hb_expect_done 0x%x; set hb_expect_fail 0x%x; set hb_expect_id 0x%08x",
                server.port, hb_reg::ra_min_idle, run_cfg.group_en, run_cfg.mem_en,
                planned.mem_done, planned.mem_fail, hb_reg::lookup(hb_reg::id, env.build).reset);
  std::string config = cases + "/hb_openocd.cfg";
  std::string script = cases + "/hb_regacc.tcl";
  env.info("starting %s on port %d", openocd.c_str(), server.port);
  std::fflush(stdout);
  pid_t child = fork();
  if (child == 0) {
    std::vector<const char*> args = {openocd.c_str(), "-c", settings, "-f", config.c_str(),
                                     "-f", script.c_str(), nullptr};
    execvp(args[0], const_cast<char* const*>(args.data()));
    std::perror("exec openocd");
    _exit(127);
  }
  if (child < 0) {
    env.error("fork failed");
    return;
  }
  int status = 0;
  bool served = server.serve(child, 30, 600, status);
  env.check(served, "the remote_bitbang session did not end cleanly");
  env.check(WIFEXITED(status) && WEXITSTATUS(status) == 0, "OpenOCD exited with status 0x%x", status);
  env.check(server.reads > 0, "OpenOCD never read TDO");
  env.info("remote_bitbang: %llu commands, %llu TDO reads",
           static_cast<unsigned long long>(server.commands), static_cast<unsigned long long>(server.reads));

  // Results again through APB, against the model
  env.set_trst_n(false);
  env.run_tck(2);
  env.set_trst_n(true);
  hb_run_result expected = predict_run(env, run_cfg);
  env.check(expected.mem_done == planned.mem_done && expected.mem_fail == planned.mem_fail,
            "the prediction for the OpenOCD script changed with the start contents");
  compare_results(env, expected, false, "OpenOCD run");
}
