// March C- runs, faults, aborts, resets, functional traffic and power-on
#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tap.h"
#include "hb_tb_tests.h"

namespace {

uint32_t group_members(hb_tb_env& env, int group) {
  uint32_t mask = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].group == group) mask |= 1u << i;
  return mask;
}

// One random campaign fault in about half of the memories in mask
uint32_t inject_some(hb_tb_env& env, uint32_t mask) {
  uint32_t injected = 0;
  for (int i = 0; i < env.nmem; i++) {
    if (!(mask >> i & 1) || (env.rng() & 1)) continue;
    std::vector<hb_fault> faults = campaign_faults(env, i);
    if (faults.empty()) continue;
    env.srams[i]->mem.inject(faults[env.rng() % faults.size()]);
    injected |= 1u << i;
  }
  return injected;
}

// March C- applies five reads and five writes to every address
void check_op_counts(hb_tb_env& env, uint32_t mask, const std::vector<uint64_t>& reads_before,
                     const std::vector<uint64_t>& writes_before, const char* label) {
  for (int i = 0; i < env.nmem; i++) {
    uint64_t reads = env.srams[i]->test_reads - reads_before[i];
    uint64_t writes = env.srams[i]->test_writes - writes_before[i];
    uint64_t expected = (mask >> i & 1) ? 5ull * env.mems[i].depth : 0;
    env.check(reads == expected && writes == expected,
              "%s: mem %d saw %llu test reads and %llu test writes, March C- needs %llu each",
              label, i, static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(writes), static_cast<unsigned long long>(expected));
  }
}

std::vector<uint64_t> snapshot_reads(hb_tb_env& env) {
  std::vector<uint64_t> counts;
  for (auto& sram : env.srams) counts.push_back(sram->test_reads);
  return counts;
}

std::vector<uint64_t> snapshot_writes(hb_tb_env& env) {
  std::vector<uint64_t> counts;
  for (auto& sram : env.srams) counts.push_back(sram->test_writes);
  return counts;
}

uint32_t poll_status_done(hb_tb_env& env, bool via_tap, uint64_t max_cycles) {
  uint64_t end = env.clk_cycles + max_cycles;
  uint32_t status = 0;
  while (env.clk_cycles < end) {
    status = reg_read(env, via_tap, hb_reg::status);
    if (status & hb_reg::st_done) return status;
    env.run_cycles(200);
  }
  env.error("STATUS.DONE did not rise within %llu cycles", static_cast<unsigned long long>(max_cycles));
  return status;
}

}  // namespace

HB_TB_TEST(marchc_group) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;
  for (int group = 0; group < env.build.ngrp; group++) {
    uint32_t members = group_members(env, group);
    clear_faults(env);
    uint32_t injected = inject_some(env, members);
    hb_run_cfg run_cfg = march_cfg(env, 1u << group, hb_reg::mem_mask(env.nmem));
    auto reads = snapshot_reads(env);
    auto writes = snapshot_writes(env);
    char label[64];
    std::snprintf(label, sizeof label, "group %d", group);
    if (!start_run(env, run_cfg, group & 1)) {
      env.error("%s: CMD.START refused", label);
      continue;
    }
    if (!wait_run_done(env, run_cycle_bound(env, run_cfg))) continue;
    hb_run_result expected = predict_run(env, run_cfg);
    compare_results(env, expected, false, label);
    compare_results(env, expected, true, label);
    check_op_counts(env, members, reads, writes, label);
    env.info("%s: faults in 0x%08x, model fails 0x%08x", label, injected, expected.mem_fail);
  }
}

namespace {

// Word slots (wordline, column position) whose reads a campaign fault can change
std::set<std::pair<int, int>> fault_slots(const hb_mem_cfg& cfg, const hb_fault& fault) {
  std::set<std::pair<int, int>> slots;
  auto add = [&](const hb_cell& slot) {
    if (slot.col < 0) {
      for (int position = 0; position < cfg.cmux; position++) slots.insert({slot.row, position});
    } else {
      slots.insert({slot.row, slot.col});
    }
  };
  switch (fault.kind) {
    case hb_fault_kind::stuck_at:
    case hb_fault_kind::transition: {
      int bit = fault.victim.col / cfg.cmux;
      if (bit < cfg.width)
        for (int position = 0; position < cfg.cmux; position++)
          if (hb_bitline(cfg, bit, position) == fault.victim.col)
            slots.insert({fault.victim.row, position});
      // A cell off the main bitlines takes its whole wordline, to stay on the safe side
      if (slots.empty()) add({fault.victim.row, -1});
      break;
    }
    default:
      add(fault.victim);
      add(fault.aggressor);
      break;
  }
  return slots;
}

// Faults of one memory packed into rounds, first fit in list order. Faults of one round touch
// no common word, so under March C- each one fails its own reads only and the model's count
// is the sum of theirs.
struct campaign_group {
  std::vector<hb_fault> faults;
  std::vector<std::set<std::pair<int, int>>> slots;
};

std::vector<campaign_group> pack_faults(const hb_mem_cfg& cfg, const std::vector<hb_fault>& list) {
  std::vector<campaign_group> rounds;
  for (const hb_fault& fault : list) {
    auto slots = fault_slots(cfg, fault);
    size_t round = 0;
    for (; round < rounds.size(); round++) {
      bool free = true;
      for (const auto& taken : rounds[round].slots)
        for (const auto& slot : slots)
          if (taken.count(slot)) free = false;
      if (free) break;
    }
    if (round == rounds.size()) rounds.emplace_back();
    rounds[round].faults.push_back(fault);
    rounds[round].slots.push_back(slots);
  }
  return rounds;
}

}  // namespace

HB_TB_TEST(fault_campaign) {
  env.watchdog_cycles = 200000000;
  int shards = static_cast<int>(env.plusarg_int("shards", 1));
  int shard = static_cast<int>(env.plusarg_int("shard", 0));
  uint32_t groups = static_cast<uint32_t>(env.plusarg_int("groups", 0xFFFFFFFFu));
  if (!env.power_up(false)) return;
  for (auto& master : env.masters) master->access_percent = 10;

  // A memory's faults and rounds depend on its own table row and the seed alone, so a line
  // that takes some groups runs exactly their share of the whole campaign
  std::vector<std::vector<campaign_group>> plans(env.nmem);
  size_t longest = 0;
  size_t listed = 0;
  int chosen = 0;
  for (int i = 0; i < env.nmem; i++) {
    if (!(groups >> env.mems[i].group & 1)) continue;
    std::vector<hb_fault> list = campaign_faults(env, i);
    listed += list.size();
    plans[i] = pack_faults(env.mems[i], list);
    longest = std::max(longest, plans[i].size());
    chosen++;
  }
  if (!env.check(chosen > 0, "+groups=0x%x selects no memory", groups)) return;
  env.info("fault campaign: %zu faults over %d memories in %zu rounds", listed, chosen, longest);

  int injections = 0;
  int detected = 0;
  int missed = 0;
  int mismatched = 0;
  for (size_t round = shard; round < longest; round += shards) {
    clear_faults(env);
    uint32_t mask = 0;
    for (int i = 0; i < env.nmem; i++) {
      if (round >= plans[i].size()) continue;
      for (const hb_fault& fault : plans[i][round].faults) env.srams[i]->mem.inject(fault);
      mask |= 1u << i;
    }
    hb_run_cfg run_cfg = march_cfg(env, groups_of(env, mask), mask);
    if (!start_run(env, run_cfg, false)) {
      env.error("round %zu: CMD.START refused", round);
      continue;
    }
    if (!wait_run_done(env, run_cycle_bound(env, run_cfg))) break;
    hb_run_result expected = predict_run(env, run_cfg);
    int round_faults = 0;
    int round_memories = 0;
    for (int i = 0; i < env.nmem; i++) {
      if (!(mask >> i & 1)) continue;
      round_faults += static_cast<int>(plans[i][round].faults.size());
      round_memories++;
    }
    env.info("round %zu: %d faults on %d memories", round, round_faults, round_memories);
    uint32_t fail = env.apb->read(hb_reg::mem_fail);
    for (int i = 0; i < env.nmem; i++) {
      if (!(mask >> i & 1)) continue;
      const campaign_group& group = plans[i][round];
      int count_in_group = static_cast<int>(group.faults.size());
      injections += count_in_group;

      // Each of the model's fails belongs to the one fault that touches its word
      std::vector<int> model_fails(group.faults.size(), 0);
      for (const hb_fail& model_fail : expected.mems[i].fails) {
        uint32_t physical = hb_unscramble(env.mems[i], model_fail.addr);
        std::pair<int, int> slot = {static_cast<int>(physical >> env.mems[i].caw),
                                    static_cast<int>(physical & (env.mems[i].cmux - 1))};
        for (size_t k = 0; k < group.faults.size(); k++)
          if (group.slots[k].count(slot)) model_fails[k]++;
      }
      std::string labels;
      for (size_t k = 0; k < group.faults.size(); k++) {
        const hb_fault& fault = group.faults[k];
        labels += (k ? ", " : "") + std::string(hb_fault_kind_name(fault.kind)) + " " + fault.label;
        if (!model_fails[k])
          env.error("round %zu: the model does not detect %s fault %s on mem %d", round,
                    hb_fault_kind_name(fault.kind), fault.label.c_str(), i);
      }

      uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * i);
      bool fail_bit = fail >> i & 1;
      uint32_t count = std::min<uint32_t>(expected.mems[i].count, HB_FAIL_COUNT_MAX);
      bool same_count = (stat & 0xFFFF) == count;
      if (!fail_bit) {
        missed += count_in_group;
        env.error("round %zu: mem %d missed %s", round, i, labels.c_str());
      } else if (same_count || count_in_group == 1) {
        detected += count_in_group;
      }
      if (fail_bit != expected.mems[i].fail || !same_count) {
        mismatched++;
        env.error("round %zu: mem %d with %s: FAIL %d COUNT %u, model FAIL %d COUNT %u", round, i,
                  labels.c_str(), fail_bit, stat & 0xFFFF, expected.mems[i].fail, count);
      }
    }
    uint32_t status = env.apb->read(hb_reg::status);
    env.check(!(status & hb_reg::st_pass), "round %zu: STATUS.PASS set with faults in every memory",
              round);
  }
  std::printf("INFO  fault campaign shard %d of %d: %d injections ran, %d detected, %d missed, "
              "%d memory rounds differ from the model\n",
              shard, shards, injections, detected, missed, mismatched);
  env.check(injections > 0, "the fault campaign ran no injection");
}

HB_TB_TEST(last_read_fail) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;

  // Every memory of the group with the longest pipeline gets one bad read, the last one
  int chosen = 0;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_cfg& m = env.mems[i];
    const hb_mem_cfg& c = env.mems[chosen];
    if (m.rlat + m.stages > c.rlat + c.stages ||
        (m.rlat + m.stages == c.rlat + c.stages && m.depth < c.depth))
      chosen = i;
  }
  int group = env.mems[chosen].group;
  uint32_t members = group_members(env, group);
  uint32_t victims = 1u << chosen;
  for (int i = 0; i < env.nmem; i++)
    if ((members >> i & 1) && env.mems[i].depth <= 4096) victims |= 1u << i;
  for (int i = 0; i < env.nmem; i++) {
    if (!(victims >> i & 1)) continue;
    env.srams[i]->corrupt_read = env.srams[i]->test_reads + 5ull * env.mems[i].depth;
    env.srams[i]->corrupt_bits = hb_word();
    env.srams[i]->corrupt_bits.set_bit(static_cast<int>(env.rng() % env.mems[i].width), true);
  }
  hb_run_cfg run_cfg = march_cfg(env, 1u << group, victims);
  auto reads = snapshot_reads(env);
  auto writes = snapshot_writes(env);
  if (!start_run(env, run_cfg, false)) {
    env.error("CMD.START refused");
    return;
  }
  if (!wait_run_done(env, run_cycle_bound(env, run_cfg))) return;
  check_op_counts(env, victims, reads, writes, "last read");

  // The specification fixes the outcome: one fail on each memory, nothing else
  uint32_t fail = env.apb->read(hb_reg::mem_fail);
  uint32_t done = env.apb->read(hb_reg::mem_done);
  uint32_t status = env.apb->read(hb_reg::status);
  env.check(fail == victims, "MEM_FAIL 0x%08x, 0x%08x expected", fail, victims);
  env.check(done == victims, "MEM_DONE 0x%08x, 0x%08x expected", done, victims);
  env.check(!(status & hb_reg::st_pass), "STATUS.PASS set after a failing last read");
  for (int i = 0; i < env.nmem; i++) {
    if (!(victims >> i & 1)) continue;
    uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * i);
    env.check((stat & 0xFFFF) == 1, "mem %d (L %d, %d stages) counted %u fails, one expected", i,
              env.mems[i].rlat, env.mems[i].stages, stat & 0xFFFF);
    env.srams[i]->corrupt_read = 0;
  }
}

HB_TB_TEST(abort_restart) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;
  int deep = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].depth > env.mems[deep].depth) deep = i;
  int group = env.mems[deep].group;
  uint32_t members = group_members(env, group);
  clear_faults(env);
  uint32_t injected = inject_some(env, members);
  hb_run_cfg run_cfg = march_cfg(env, 1u << group, members);

  // Abort through the TAP in the middle of element 2 of the deepest memory
  if (!start_run(env, run_cfg, true)) {
    env.error("CMD.START refused");
    return;
  }
  hb_tb_sram& sram = *env.srams[deep];
  uint64_t base = sram.test_reads + sram.test_writes;
  uint64_t target = base + 3ull * env.mems[deep].depth + env.mems[deep].depth / 2;
  if (!env.wait_for([&] { return sram.test_reads + sram.test_writes >= target; },
                    20ull * env.mems[deep].depth + 5000)) {
    env.error("the run never reached element 2 of mem %d", deep);
    return;
  }
  env.check(!env.tap->write(hb_reg::cmd, hb_reg::cmd_abort), "CMD.ABORT refused");
  uint32_t status = poll_status_done(env, true, 20000);
  env.check((status & hb_reg::st_aborted) && !(status & hb_reg::st_pass) && !(status & hb_reg::st_busy),
            "STATUS 0x%08x after abort, DONE and ABORTED set, PASS and BUSY clear expected", status);
  uint32_t done = env.tap->read(hb_reg::mem_done);
  env.check((done & members) == 0, "MEM_DONE 0x%08x after aborting the session", done);
  env.wait_for([&] { return get_bits(env.top->own_req, 0, env.nmem) == 0; }, 200);
  env.check(get_bits(env.top->own_req, 0, env.nmem) == 0, "own_req still high after the abort");
  env.check(env.masters[deep]->windows > 0 && !env.masters[deep]->last_intact,
            "mem %d was released with own_intact high after an aborted march", deep);

  // A fresh start gives the results of a clean run
  char label[64];
  std::snprintf(label, sizeof label, "restart after abort, faults 0x%08x", injected);
  march_and_compare(env, run_cfg, true, true, label);
}

HB_TB_TEST(mixed_latency) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;
  int pairs = 0;
  for (int group = 0; group < env.build.ngrp; group++) {
    int fast = -1;
    int slow = -1;
    for (int i = 0; i < env.nmem; i++) {
      if (env.mems[i].group != group) continue;
      int& pick = env.mems[i].rlat == 1 ? fast : slow;
      if (pick < 0 || env.mems[i].depth < env.mems[pick].depth) pick = i;
    }
    if (fast < 0 || slow < 0) continue;
    pairs++;
    uint32_t mask = (1u << fast) | (1u << slow);
    clear_faults(env);
    for (int i : {fast, slow}) {
      auto faults = campaign_faults(env, i);
      if (!faults.empty() && (env.rng() % 3)) env.srams[i]->mem.inject(faults[env.rng() % faults.size()]);
    }
    auto reads = snapshot_reads(env);
    auto writes = snapshot_writes(env);
    char label[96];
    std::snprintf(label, sizeof label, "group %d, mem %d (L 1) and mem %d (L 2)", group, fast, slow);
    march_and_compare(env, march_cfg(env, 1u << group, mask), false, false, label);
    check_op_counts(env, mask, reads, writes, label);
  }
  env.check(pairs > 0, "no group holds memories of both latencies");
}

HB_TB_TEST(domain_reset_run) {
  env.watchdog_cycles = 30000000;
  if (!env.power_up(false)) return;
  int deep = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].group == 0 && env.mems[i].depth > env.mems[deep].depth) deep = i;
  uint32_t members = group_members(env, 0);
  hb_run_cfg run_cfg = march_cfg(env, 1, members);

  for (int which = 0; which < 3; which++) {
    const char* name = which == 0 ? "presetn" : which == 1 ? "trst_n" : "rst_n";
    clear_faults(env);
    inject_some(env, members);
    if (!start_run(env, run_cfg, false)) {
      env.error("%s: CMD.START refused", name);
      continue;
    }
    env.run_cycles(2ull * env.mems[deep].depth + env.rng() % 500);
    if (which == 0) {
      env.set_presetn(false);
      env.run_pclk(5);
      env.set_presetn(true);
    } else if (which == 1) {
      env.set_trst_n(false);
      env.run_tck(3);
      env.set_trst_n(true);
    } else {
      env.set_rst_n(false);
      env.run_cycles(3);
      env.check(get_bits(env.top->own_req, 0, env.nmem) == 0 &&
                    get_bits(env.top->own_intact, 0, env.nmem) == 0 && !env.top->ready,
                "own_req, own_intact and ready must be low while rst_n is low");
      hb_regacc_status status = env.tap->regacc_scan(true, false, hb_reg::status, 0, 4);
      status = env.tap->regacc_scan(false, false, 0, 0, 4);
      env.check(status.not_ready, "REGACC capture shows NOT_READY clear during rst_n");
      bool error = false;
      env.apb->read(hb_reg::status, &error);
      env.check(error, "APB read during rst_n completed without PSLVERR");
      env.set_rst_n(true);
      if (!env.wait_ready(40)) {
        env.error("ready did not return after rst_n");
        return;
      }
      uint32_t status_value = env.apb->read(hb_reg::status);
      env.check(status_value == (hb_reg::st_ready | hb_reg::st_ready_pass),
                "STATUS 0x%08x after rst_n during a run", status_value);
      env.check(env.apb->read(hb_reg::mem_done) == 0 && env.apb->read(hb_reg::run_cfg) == 4,
                "MEM_DONE or RUN_CFG not at reset values after rst_n");
      env.check(!env.masters[deep]->last_intact, "own_intact was high when rst_n ended a window");
      march_and_compare(env, run_cfg, false, true, "rerun after rst_n");
      continue;
    }
    char label[64];
    std::snprintf(label, sizeof label, "run across %s", name);
    if (wait_run_done(env, run_cycle_bound(env, run_cfg), which == 0)) {
      hb_run_result expected = predict_run(env, run_cfg);
      compare_results(env, expected, false, label);
      compare_results(env, expected, true, label);
    }
  }
}

namespace {

// Functional accesses that the masters drove, less the one still on the pins, and those that
// reached the memories
struct functional_counts {
  std::vector<uint64_t> driven[3];
  std::vector<uint64_t> seen[3];
  std::vector<uint64_t> checked;
};

functional_counts functional_now(hb_tb_env& env) {
  functional_counts counts;
  for (int i = 0; i < env.nmem; i++) {
    const hb_tb_master& master = *env.masters[i];
    const hb_tb_sram& sram = *env.srams[i];
    counts.driven[0].push_back(master.reads_issued - master.driving_read);
    counts.driven[1].push_back(master.writes_issued - master.driving_write);
    counts.driven[2].push_back(master.dual_issued - (master.driving_read && master.driving_write));
    counts.seen[0].push_back(sram.fn_reads);
    counts.seen[1].push_back(sram.fn_writes);
    counts.seen[2].push_back(sram.fn_dual);
    counts.checked.push_back(master.checked_reads);
  }
  return counts;
}

// Every access a master drove since before reached its memory unchanged in kind, on both
// ports of a register file, and its reads came back
void check_pass_through(hb_tb_env& env, const functional_counts& before, const char* label) {
  functional_counts now = functional_now(env);
  const char* kinds[3] = {"reads", "writes", "cycles with both ports"};
  for (int i = 0; i < env.nmem; i++) {
    for (int k = 0; k < 3; k++) {
      uint64_t driven = now.driven[k][i] - before.driven[k][i];
      uint64_t seen = now.seen[k][i] - before.seen[k][i];
      env.check(driven == seen, "%s: mem %d master drove %llu functional %s, the memory saw %llu",
                label, i, static_cast<unsigned long long>(driven), kinds[k],
                static_cast<unsigned long long>(seen));
    }
    uint64_t reads = now.driven[0][i] - before.driven[0][i];
    uint64_t writes = now.driven[1][i] - before.driven[1][i];
    uint64_t dual = now.driven[2][i] - before.driven[2][i];
    uint64_t checked = now.checked[i] - before.checked[i];
    env.check(reads > 0 && writes > 0 && checked > 0,
              "%s: mem %d had %llu functional reads, %llu writes and %llu reads checked", label, i,
              static_cast<unsigned long long>(reads), static_cast<unsigned long long>(writes),
              static_cast<unsigned long long>(checked));
    if (env.mems[i].ports == 2)
      env.check(dual > 0, "%s: register file %d had no cycle with both ports", label, i);
  }
}

}  // namespace

HB_TB_TEST(functional_traffic) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;
  for (auto& master : env.masters) master->access_percent = 70;

  // Block idle
  functional_counts idle = functional_now(env);
  env.run_cycles(3000);
  check_pass_through(env, idle, "block idle");
  functional_counts start = functional_now(env);

  for (int group = 0; group < env.build.ngrp; group++) {
    uint32_t members = group_members(env, group);
    // Leave one member out of MEM_EN, it must stay functional
    int left_out = -1;
    for (int i = env.nmem - 1; i >= 0; i--)
      if (members >> i & 1) {
        left_out = i;
        break;
      }
    uint32_t tested = members & ~(1u << left_out);
    if (!tested) tested = members;
    std::vector<uint64_t> fn_before;
    for (auto& sram : env.srams) fn_before.push_back(sram->fn_reads + sram->fn_writes);
    std::vector<uint64_t> windows_before;
    for (auto& master : env.masters) windows_before.push_back(master->windows);
    auto reads = snapshot_reads(env);
    auto writes = snapshot_writes(env);
    auto ports = port_counts(env);
    char label[64];
    std::snprintf(label, sizeof label, "traffic around group %d", group);
    hb_run_cfg run_cfg = march_cfg(env, 1u << group, tested);
    march_and_compare(env, run_cfg, false, false, label);
    check_op_counts(env, tested, reads, writes, label);
    check_port_counts(env, run_cfg, ports, label);
    for (int i = 0; i < env.nmem; i++) {
      uint64_t windows = env.masters[i]->windows - windows_before[i];
      if (tested >> i & 1)
        env.check(windows >= 1 && !env.masters[i]->last_intact,
                  "%s: mem %d had %llu windows, last intact %d", label, i,
                  static_cast<unsigned long long>(windows), env.masters[i]->last_intact);
      else
        env.check(windows == 0 && env.srams[i]->fn_reads + env.srams[i]->fn_writes > fn_before[i],
                  "%s: mem %d outside the run had %llu windows or no functional traffic", label, i,
                  static_cast<unsigned long long>(windows));
    }

    // Traffic resumes on the tested memories after the run, on both ports of a register file
    functional_counts after = functional_now(env);
    env.run_cycles(2000);
    char between[64];
    std::snprintf(between, sizeof between, "after the run of group %d", group);
    check_pass_through(env, after, between);
  }
  check_pass_through(env, start, "whole test");

  uint64_t checked = 0;
  uint64_t dual = 0;
  uint64_t violations = 0;
  uint64_t conflicts = 0;
  for (auto& master : env.masters) checked += master->checked_reads;
  for (auto& sram : env.srams) {
    violations += sram->mode_violations;
    conflicts += sram->port_conflicts;
    dual += sram->fn_dual;
  }
  env.info("functional traffic: %llu reads checked, %llu cycles with both ports of a register "
           "file, %llu functional-mode violations, %llu cycles with both ports on one word",
           static_cast<unsigned long long>(checked), static_cast<unsigned long long>(dual),
           static_cast<unsigned long long>(violations), static_cast<unsigned long long>(conflicts));
}

namespace {

void power_on_test(hb_tb_env& env, bool por, bool with_fault) {
  env.watchdog_cycles = 30000000;
  uint32_t injected = 0;
  if (with_fault) {
    for (int tries = 0; tries < 8 && !injected; tries++)
      injected = inject_some(env, hb_reg::mem_mask(env.nmem) & (env.rng() | (env.rng() << 16)));
  }
  hb_run_cfg run_cfg = march_cfg(env, hb_reg::mem_mask(env.build.ngrp), hb_reg::mem_mask(env.nmem));
  arm_snapshots(env);
  if (!env.power_up(por)) return;
  hb_run_result expected;
  if (por) expected = predict_run(env, run_cfg);

  bool pass = por ? expected.pass : true;
  env.check(!!env.top->ready_pass == pass, "ready_pass %d, expected %d (faults 0x%08x)",
            env.top->ready_pass, pass, injected);
  uint32_t status = env.apb->read(hb_reg::status);
  env.check(!!(status & hb_reg::st_ready) && !!(status & hb_reg::st_ready_pass) == pass,
            "STATUS 0x%08x: READY and READY_PASS %d expected", status, pass);
  env.check(!!(status & hb_reg::st_por_ran) == por, "STATUS.POR_RAN %d with por_en %d",
            !!(status & hb_reg::st_por_ran), por);
  env.check(((status >> hb_reg::st_owner_lsb) & 3) == 0, "STATUS.OWNER %u after power-on",
            (status >> hb_reg::st_owner_lsb) & 3);
  if (por) {
    uint32_t all = hb_reg::mem_mask(env.nmem);
    uint32_t fail = env.apb->read(hb_reg::mem_fail);
    uint32_t done = env.apb->read(hb_reg::mem_done);
    env.check(fail == (expected.mem_fail & all), "power-on MEM_FAIL 0x%08x, model says 0x%08x",
              fail, expected.mem_fail & all);
    env.check(done == all, "power-on MEM_DONE 0x%08x, every memory expected", done);
    for (int i = 0; i < env.nmem; i++) {
      uint64_t expected_ops = 5ull * env.mems[i].depth;
      env.check(env.srams[i]->test_reads == expected_ops && env.srams[i]->test_writes == expected_ops,
                "power-on: mem %d saw %llu reads and %llu writes, %llu each expected", i,
                static_cast<unsigned long long>(env.srams[i]->test_reads),
                static_cast<unsigned long long>(env.srams[i]->test_writes),
                static_cast<unsigned long long>(expected_ops));
      uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * i);
      env.check((stat & 0xFFFF) == std::min<uint32_t>(expected.mems[i].count, HB_FAIL_COUNT_MAX),
                "power-on: mem %d COUNT %u, model says %u", i, stat & 0xFFFF, expected.mems[i].count);
    }
    // Groups run in index order
    for (int i = 0; i < env.nmem; i++)
      for (int j = 0; j < env.nmem; j++)
        if (env.mems[i].group < env.mems[j].group)
          env.check(env.srams[i]->last_test_op_cycle < env.srams[j]->first_test_op_cycle,
                    "power-on: group %d (mem %d) still running when group %d (mem %d) started",
                    env.mems[i].group, i, env.mems[j].group, j);
  } else {
    for (int i = 0; i < env.nmem; i++)
      env.check(env.srams[i]->test_reads + env.srams[i]->test_writes == 0,
                "mem %d got test accesses with por_en low", i);
  }

  // The memories belong to their masters now
  env.run_cycles(2000);
  for (int i = 0; i < env.nmem; i++)
    env.check(env.srams[i]->fn_reads + env.srams[i]->fn_writes > 0,
              "mem %d got no functional traffic after ready", i);
}

}  // namespace

HB_TB_TEST(por_off) { power_on_test(env, false, false); }
HB_TB_TEST(por_on) { power_on_test(env, true, false); }
HB_TB_TEST(por_fault) { power_on_test(env, true, true); }

HB_TB_TEST(cycle_target) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;

  int max_depth = static_cast<int>(env.plusarg_int("max_depth", 1 << 30));
  std::vector<int> candidates;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].rlat == 2 && env.mems[i].stages == 2 && env.mems[i].depth <= max_depth)
      candidates.push_back(i);
  if (candidates.empty()) {
    env.error("no memory of up to %d words with L = 2 and two stages in this build", max_depth);
    return;
  }
  std::vector<int> picks;
  auto by_depth = [&](int a, int b) { return env.mems[a].depth < env.mems[b].depth; };
  std::sort(candidates.begin(), candidates.end(), by_depth);
  picks.push_back(candidates.front());
  for (int i : candidates)
    if (env.mems[i].depth & (env.mems[i].depth - 1)) {
      picks.push_back(i);
      break;
    }
  picks.push_back(candidates.back());
  picks.erase(std::unique(picks.begin(), picks.end()), picks.end());

  uint64_t start_edge = 0;
  uint64_t irq_edge = 0;
  bool armed = false;
  env.before_clk.push_back([&] {
    const Vhb_top& top = *env.top;
    if (armed && !start_edge && top.psel && top.penable && top.pwrite &&
        top.paddr == hb_reg::cmd && (top.pwdata & hb_reg::cmd_start))
      start_edge = env.clk_cycles + 1;
  });
  env.after_clk.push_back([&] {
    if (start_edge && !irq_edge && env.irq_rise_cycle == env.clk_cycles) irq_edge = env.clk_cycles;
  });

  for (int mem : picks) {
    hb_tb_master& master = *env.masters[mem];
    master.traffic = false;
    master.grant_delay_max = 0;
    env.run_cycles(20);
    hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
    arm_snapshots(env);
    start_edge = 0;
    irq_edge = 0;

    uint32_t cfg_value = HB_ALG_MARCHCM;
    env.apb->write(hb_reg::err, 0x7FF);
    env.apb->write(hb_reg::run_cfg, cfg_value);
    env.apb->write(hb_reg::group_en, run_cfg.group_en);
    env.apb->write(hb_reg::mem_en, run_cfg.mem_en);
    env.apb->write(hb_reg::budget, run_cfg.budget);
    env.apb->write(hb_reg::irq_en, 1);
    armed = true;
    if (env.apb->write(hb_reg::cmd, hb_reg::cmd_start)) {
      env.error("CMD.START refused");
      continue;
    }
    uint64_t depth = env.mems[mem].depth;
    env.wait_for([&] { return irq_edge != 0; }, 12 * depth + 2000);
    armed = false;
    if (!irq_edge || !start_edge) {
      env.error("mem %d: irq did not rise after the start", mem);
      continue;
    }
    uint64_t cycles = irq_edge - start_edge;
    uint64_t bound = 10 * depth + 64;
    std::printf("INFO  March C- cycle target: mem %d, N = %llu, L = 2, 2 stages: %llu cycles, bound %llu\n",
                mem, static_cast<unsigned long long>(depth), static_cast<unsigned long long>(cycles),
                static_cast<unsigned long long>(bound));
    env.check(cycles <= bound, "mem %d: March C- took %llu cycles, bound 10N+64 = %llu", mem,
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(bound));
    compare_results(env, predict_run(env, run_cfg), false, "cycle target");
    master.traffic = true;
    master.grant_delay_max = 6;
  }
}

// Two-port March and March C- on each register file alone: cycles from the START write to
// irq against 16N+64 and 10N+64, results and port accesses against the model

HB_TB_TEST(twoport_targets) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;
  uint32_t two_port = two_port_mask(env);
  if (!env.check(two_port != 0, "the memory table has no two-port memory")) return;
  hb_run_timer timer(env);

  struct target {
    int alg;
    const char* name;
    uint64_t per_word;
  };
  const target targets[] = {{HB_ALG_TWOPORT, "two-port March", 16},
                            {HB_ALG_MARCHCM, "March C-", 10}};
  int measured = 0;
  for (int mem = 0; mem < env.nmem; mem++) {
    if (!(two_port >> mem & 1)) continue;
    const hb_mem_cfg& cfg = env.mems[mem];
    hb_tb_master& master = *env.masters[mem];
    master.traffic = false;
    master.grant_delay_max = 0;
    env.run_cycles(20);

    for (const target& item : targets) {
      char label[96];
      std::snprintf(label, sizeof label, "%s on mem %d", item.name, mem);
      hb_run_cfg run_cfg = march_cfg(env, 1u << cfg.group, 1u << mem);
      run_cfg.alg = item.alg;
      auto before = port_counts(env);
      uint64_t depth = cfg.depth;
      uint64_t bound = item.per_word * depth + 64;
      timer.arm();
      if (!start_run(env, run_cfg, false)) {
        env.error("%s: CMD.START refused", label);
        continue;
      }
      if (!timer.wait(2 * bound + 2000)) {
        env.error("%s: irq did not rise after the start", label);
        continue;
      }
      uint64_t cycles = timer.cycles();
      std::printf("TARGET %s: mem %d, N = %llu, L = %d, %d stages: %llu cycles, bound "
                  "%lluN+64 = %llu\n",
                  item.name, mem, static_cast<unsigned long long>(depth), cfg.rlat, cfg.stages,
                  static_cast<unsigned long long>(cycles),
                  static_cast<unsigned long long>(item.per_word),
                  static_cast<unsigned long long>(bound));
      env.check(cycles <= bound, "%s: %llu cycles, bound %llu", label,
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(bound));
      measured++;

      hb_run_result expected = predict_run(env, run_cfg);
      env.check(expected.pass, "%s: the model fails a memory without faults", label);
      compare_results(env, expected, false, label);
      check_port_counts(env, run_cfg, before, label);

      // Every pair and plain operation takes one slot, so operations are reads plus writes
      // less the cycles that had both
      hb_tb_sram& sram = *env.srams[mem];
      uint64_t operations = (sram.test_reads - before[mem].reads) +
                            (sram.test_writes - before[mem].writes) -
                            (sram.test_dual - before[mem].dual);
      env.check(operations == item.per_word * depth, "%s: %llu operations, %lluN = %llu expected",
                label, static_cast<unsigned long long>(operations),
                static_cast<unsigned long long>(item.per_word),
                static_cast<unsigned long long>(item.per_word * depth));
    }
    master.traffic = true;
    master.grant_delay_max = 6;
  }
  env.check(measured == 2 * __builtin_popcount(two_port), "%d of %d runs measured", measured,
            2 * __builtin_popcount(two_port));
}

// Two-port March over sessions that mix single-port and two-port memories, first clean and
// then with faults in at least one memory of each kind, against the model

HB_TB_TEST(twoport_mixed) {
  env.watchdog_cycles = 40000000;
  if (!env.power_up(false)) return;
  int max_depth = static_cast<int>(env.plusarg_int("max_depth", 1 << 30));
  uint32_t two_port = two_port_mask(env);
  uint32_t chosen = 0;
  uint32_t groups = 0;
  for (int i = 0; i < env.nmem; i++)
    if (two_port >> i & 1) groups |= 1u << env.mems[i].group;
  for (int i = 0; i < env.nmem; i++) {
    bool small_enough = (two_port >> i & 1) || env.mems[i].depth <= max_depth;
    if ((groups >> env.mems[i].group & 1) && small_enough) chosen |= 1u << i;
  }
  if (!env.check((chosen & ~two_port) != 0 && (chosen & two_port) != 0,
                 "no session mixes single-port and two-port memories (0x%08x)", chosen))
    return;
  env.info("sessions of groups 0x%x on memories 0x%08x, two-port 0x%08x", groups, chosen,
           chosen & two_port);

  for (int round = 0; round < 2; round++) {
    clear_faults(env);
    uint32_t injected = round ? inject_some(env, chosen) : 0;
    for (uint32_t kind : {two_port, ~two_port}) {
      if (!round || (injected & kind & chosen)) continue;
      int first = __builtin_ctz(chosen & kind);
      std::vector<hb_fault> faults = campaign_faults(env, first);
      if (faults.empty()) continue;
      env.srams[first]->mem.inject(faults[env.rng() % faults.size()]);
      injected |= 1u << first;
    }
    hb_run_cfg run_cfg = march_cfg(env, groups, chosen);
    run_cfg.alg = HB_ALG_TWOPORT;
    auto before = port_counts(env);
    char label[96];
    std::snprintf(label, sizeof label, "two-port March, faults in 0x%08x", injected);
    if (!start_run(env, run_cfg, round & 1)) {
      env.error("%s: CMD.START refused", label);
      continue;
    }
    if (!wait_run_done(env, run_cycle_bound(env, run_cfg))) continue;
    hb_run_result expected = predict_run(env, run_cfg);
    if (!round) env.check(expected.pass, "%s: the model fails memories without faults", label);
    compare_results(env, expected, false, label);
    compare_results(env, expected, true, label);
    check_port_counts(env, run_cfg, before, label);

    // A pair on a single-port memory is a plain read or write, so it never has both
    for (int i = 0; i < env.nmem; i++)
      if ((chosen >> i & 1) && !(two_port >> i & 1))
        env.check(env.srams[i]->test_dual == before[i].dual,
                  "%s: single-port mem %d saw cycles with both ports", label, i);
    env.info("%s: model fails 0x%08x", label, expected.mem_fail);
  }
  clear_faults(env);
}
