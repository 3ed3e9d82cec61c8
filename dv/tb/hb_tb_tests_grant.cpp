// Back-to-back runs on a memory whose owner drops the old grant late
#include <algorithm>
#include <cstdio>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tests.h"

namespace {

// Window protocol of one memory seen from its pins, edge by edge
struct grant_monitor {
  int mem = 0;
  bool req_prev = false;
  bool gnt_prev = false;
  bool low_seen = false;
  uint64_t grant_edge = 0;
  uint64_t req_rise_edge = 0;
  uint64_t gnt_fall_edge = 0;
  uint64_t fall_before_rise = 0;
  uint64_t first_access_edge = 0;
  uint64_t early_accesses = 0;
  uint64_t stale_rises = 0;
};

bool pins_follow_functional(hb_tb_env& env, int mem) {
  const Vhb_top& top = *env.top;
  const hb_mem_cfg& cfg = env.mems[mem];
  return get_bit(top.mem_ce, mem) == get_bit(top.fn_ce, mem) &&
         get_bit(top.mem_we, mem) == get_bit(top.fn_we, mem) &&
         get_bits(top.mem_addr, cfg.aoff, cfg.aw) == get_bits(top.fn_addr, cfg.aoff, cfg.aw) &&
         get_word(top.mem_wdata, cfg.doff, cfg.width) ==
             get_word(top.fn_wdata, cfg.doff, cfg.width) &&
         get_word(top.mem_bmask, cfg.doff, cfg.width) ==
             get_word(top.fn_bmask, cfg.doff, cfg.width) &&
         (cfg.ports != 2 ||
          get_bits(top.mem_waddr, cfg.waoff, cfg.aw) == get_bits(top.fn_waddr, cfg.waoff, cfg.aw));
}

void watch_edge(hb_tb_env& env, grant_monitor& monitor) {
  const Vhb_top& top = *env.top;
  int mem = monitor.mem;
  uint64_t edge = env.clk_cycles + 1;
  bool req = get_bit(top.own_req, mem);
  bool gnt = get_bit(top.own_gnt, mem);

  // A request decided at the last edge must have seen the grant low there
  if (req && !monitor.req_prev) {
    monitor.req_rise_edge = edge;
    monitor.fall_before_rise = monitor.gnt_fall_edge;
    monitor.grant_edge = 0;
    monitor.first_access_edge = 0;
    monitor.low_seen = !gnt;
    if (monitor.gnt_prev) {
      monitor.stale_rises++;
      env.error("mem %d own_req rose after an edge that sampled the old own_gnt high", mem);
    }
  } else if (req) {
    if (!gnt)
      monitor.low_seen = true;
    else if (monitor.low_seen && !monitor.grant_edge)
      monitor.grant_edge = edge;
  }
  if (!gnt && monitor.gnt_prev) monitor.gnt_fall_edge = edge;

  // A test access needs the window, which opens one cycle after a fresh grant is sampled
  // A register file's write port accesses on its own
  const hb_mem_cfg& cfg = env.mems[mem];
  bool ce = get_bit(top.mem_ce, mem) == (cfg.ce_pol != 0);
  bool we = get_bit(top.mem_we, mem) == (cfg.we_pol != 0);
  bool active = cfg.ports == 2 ? ce || we : ce;
  if (env.ready_seen && env.rst_n() && active && !pins_follow_functional(env, mem)) {
    if (!monitor.first_access_edge && req) monitor.first_access_edge = edge;
    bool allowed = req && monitor.grant_edge && edge >= monitor.grant_edge + 2;
    if (!allowed) {
      monitor.early_accesses++;
      env.error("mem %d test access at edge %llu before a new grant opened its window "
                "(own_req %d, fresh grant sampled at edge %llu)",
                mem, static_cast<unsigned long long>(edge), req,
                static_cast<unsigned long long>(monitor.grant_edge));
    }
  }
  monitor.req_prev = req;
  monitor.gnt_prev = gnt;
}

std::vector<int> small_members(hb_tb_env& env, int group, int max_depth) {
  std::vector<int> list;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].group == group && env.mems[i].depth <= max_depth) list.push_back(i);
  return list;
}

}  // namespace

HB_TB_TEST(stale_grant) {
  env.watchdog_cycles = 30000000;
  if (!env.power_up(false)) return;
  int trials = static_cast<int>(env.plusarg_int("trials", 24));
  int max_linger = static_cast<int>(env.plusarg_int("max_linger", 40));

  std::vector<grant_monitor> monitors(env.nmem);
  for (int i = 0; i < env.nmem; i++) monitors[i].mem = i;
  env.before_clk.push_back([&] {
    for (auto& monitor : monitors) watch_edge(env, monitor);
  });

  int overlapped = 0;
  int compared = 0;
  uint64_t shortest_gap = ~0ull;
  uint64_t longest_gap = 0;
  for (int trial = 0; trial < trials; trial++) {
    // One or two small memories of a group, the first with a stale grant
    int group = trial % env.build.ngrp;
    std::vector<int> pool = small_members(env, group, 1024);
    if (pool.empty()) continue;
    std::vector<int> chosen = {pool[env.rng() % pool.size()]};
    if (pool.size() > 1 && (env.rng() & 1)) {
      int other = pool[env.rng() % pool.size()];
      if (other != chosen[0]) chosen.push_back(other);
    }
    int stale = chosen[0];
    uint32_t mask = 0;
    for (int mem : chosen) mask |= 1u << mem;
    int linger = 1 + (trial * 7 + static_cast<int>(env.rng() % 3)) % max_linger;
    for (int mem : chosen) {
      uint64_t other = env.rng() % 3 ? 0 : 1 + env.rng() % 5;
      env.masters[mem]->stale_grant = mem == stale ? linger : other;
      env.masters[mem]->grant_delay_max = static_cast<int>(env.rng() % 4);
    }
    char label[96];
    std::snprintf(label, sizeof label, "trial %d, mem %d grant held %d cycles", trial, stale,
                  linger);

    // First run
    hb_run_cfg run_cfg = march_cfg(env, 1u << group, mask);
    auto reads_before = env.srams[stale]->test_reads;
    if (!start_run(env, run_cfg, false)) {
      env.error("%s: first CMD.START refused", label);
      continue;
    }
    uint64_t bound = run_cycle_bound(env, run_cfg);
    if (!env.wait_for([&] { return env.top->irq != 0; }, bound)) {
      env.error("%s: first run did not end within %llu cycles", label,
                static_cast<unsigned long long>(bound));
      break;
    }

    // Second run at once, while the old grant may still be up
    env.run_cycles(env.rng() % 3);
    arm_snapshots(env);
    uint64_t first_req_fall = env.masters[stale]->last_intact_cycle;
    auto xfer = env.apb->issue(true, hb_reg::cmd, hb_reg::cmd_start);
    env.apb->wait(xfer);
    bool lingering = env.masters[stale]->mode == hb_tb_master::state::lingering;
    if (xfer->slverr || xfer->dropped) {
      env.error("%s: CMD.START right after DONE was refused", label);
      continue;
    }
    if (lingering) overlapped++;
    env.info("%s: START accepted %llu cycles after the request fell%s", label,
             static_cast<unsigned long long>(env.clk_cycles - first_req_fall),
             lingering ? ", old grant still up" : "");
    if (!wait_run_done(env, bound)) {
      env.error("%s: second run did not end within %llu cycles", label,
                static_cast<unsigned long long>(bound));
      break;
    }
    compare_results(env, predict_run(env, run_cfg), false, label);

    // Each run gave five reads per address, and the second window opened on a new grant
    const grant_monitor& monitor = monitors[stale];
    uint64_t reads = env.srams[stale]->test_reads - reads_before;
    env.check(reads == 10ull * env.mems[stale].depth,
              "%s: %llu test reads over both runs, %llu expected", label,
              static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(10ull * env.mems[stale].depth));
    env.check(monitor.req_rise_edge > monitor.fall_before_rise &&
                  monitor.fall_before_rise > first_req_fall,
              "%s: second request rose at edge %llu, old grant fell at %llu", label,
              static_cast<unsigned long long>(monitor.req_rise_edge),
              static_cast<unsigned long long>(monitor.fall_before_rise));
    env.check(monitor.first_access_edge >= monitor.grant_edge + 2 && monitor.grant_edge,
              "%s: first test access at edge %llu, fresh grant sampled at edge %llu", label,
              static_cast<unsigned long long>(monitor.first_access_edge),
              static_cast<unsigned long long>(monitor.grant_edge));
    if (monitor.req_rise_edge > monitor.fall_before_rise) {
      uint64_t gap = monitor.req_rise_edge - monitor.fall_before_rise;
      shortest_gap = std::min(shortest_gap, gap);
      longest_gap = std::max(longest_gap, gap);
    }
    compared++;
    for (int mem : chosen) env.masters[mem]->stale_grant = 0;
  }

  uint64_t early = 0;
  uint64_t stale_rises = 0;
  for (const auto& monitor : monitors) {
    early += monitor.early_accesses;
    stale_rises += monitor.stale_rises;
  }
  env.info("stale grant: %d trials compared, %d with the second START accepted while the old "
           "grant was up, request %llu to %llu edges after the grant fell, %llu early accesses, "
           "%llu requests over a high grant",
           compared, overlapped, static_cast<unsigned long long>(shortest_gap),
           static_cast<unsigned long long>(longest_gap), static_cast<unsigned long long>(early),
           static_cast<unsigned long long>(stale_rises));
  env.check(compared == trials, "only %d of %d trials ran both runs", compared, trials);
  env.check(3 * overlapped >= compared,
            "only %d of %d second starts met a stale grant, the case is not exercised", overlapped,
            compared);
}
