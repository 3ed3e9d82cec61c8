// Random register traffic and TAP against APB on one register
#include <cstring>
#include <map>
#include <memory>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_flow.h"
#include "hb_tb_regs.h"
#include "hb_tb_tap.h"
#include "hb_tb_tests.h"

namespace {

struct build_facts {
  const char* name;
  int build_id;
  int memories;
  int groups;
  int spare_rows;
  int spare_cols;
  int log_entries;
  uint32_t two_port;
};

const uint32_t prog_elements = 64;
const uint32_t param_entries = 16;

const build_facts known_builds[] = {
    {"large", 1, 32, 4, 2, 2, 32, 0x08022048},
    {"small", 2, 8, 1, 1, 0, 8, 0x00000030},
    {"large8", 3, 8, 4, 2, 2, 32, 0x00000048},
};

enum class access_type { hole, read_only, read_write, write_only, clear_on_one, command };

struct register_word {
  access_type type = access_type::hole;
  uint32_t mask = 0;
  uint32_t reset = 0;
  const char* name = "unmapped";
};

uint32_t low_bits(int count) { return count >= 32 ? 0xFFFFFFFFu : (1u << count) - 1; }

uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++)
    if (strb & (1u << byte)) mask |= 0xFFu << (8 * byte);
  return mask;
}

uint32_t merge(uint32_t old_value, uint32_t data, uint8_t strb) {
  uint32_t bytes = strobe_mask(strb);
  return (old_value & ~bytes) | (data & bytes);
}

class register_model {
 public:
  explicit register_model(const build_facts& facts) : facts_(facts) {
    for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
      register_word word = describe(addr);
      if (word.type == access_type::read_write) stored_[addr] = word.reset;
    }
  }

  register_word describe(uint32_t addr) const {
    register_word word;
    auto set = [&](access_type type, uint32_t mask, uint32_t reset, const char* name) {
      word.type = type;
      word.mask = mask;
      word.reset = reset;
      word.name = name;
    };
    uint32_t memories = low_bits(facts_.memories);
    uint32_t spares = facts_.spare_rows + facts_.spare_cols;

    // Windows
    if (addr >= 0x100 && addr < 0x100 + 4u * facts_.memories) {
      set(access_type::read_only, 0, 0, "MEM_STAT");
      return word;
    }
    if (addr >= 0x200 && addr < 0x200 + 16u * facts_.memories) {
      if (((addr >> 2) & 3) < spares) set(access_type::read_only, 0, 0, "REPAIR");
      return word;
    }
    if (addr >= 0xC00 && addr < 0xC00 + 16u * facts_.memories) {
      if (((addr >> 2) & 3) < spares) set(access_type::read_only, 0, 0, "SPARE");
      return word;
    }
    if (addr >= 0x400 && addr < 0x600) {
      set(access_type::read_write, 0xFFFFFFFFu, 0, "PROG");
      return word;
    }
    if (addr >= 0x600 && addr < 0x640) {
      uint32_t entry = (addr - 0x600) / 4;
      if (entry == 0)
        set(access_type::read_only, 0, 0, "PARAM[0]");
      else
        set(access_type::read_write, 0xFFFFFFFFu, entry == 1 ? 16 : entry == 2 ? 1024 : 0,
            "PARAM");
      return word;
    }
    if (addr >= 0x800 && addr < 0x800 + 32u * facts_.log_entries) {
      set(access_type::read_only, 0, 0, "LOG");
      return word;
    }

    // Single registers
    uint32_t build_value = facts_.memories | (facts_.groups - 1) << 8 | facts_.spare_rows << 12 |
                           facts_.spare_cols << 16 | (facts_.log_entries - 1) << 18;
    switch (addr) {
      case 0x000: set(access_type::read_only, 0, 0x48420001u | facts_.build_id << 8, "ID"); break;
      case 0x004: set(access_type::read_only, 0, build_value, "BUILD"); break;
      case 0x008: set(access_type::command, 0, 0, "CMD"); break;
      case 0x00C: set(access_type::read_write, 0x00073F1F, 0x4, "RUN_CFG"); break;
      case 0x010:
        set(access_type::read_write, low_bits(facts_.groups), low_bits(facts_.groups), "GROUP_EN");
        break;
      case 0x014: set(access_type::read_write, memories, memories, "MEM_EN"); break;
      case 0x018: set(access_type::read_write, 0xFFFF, 0xFFFF, "BUDGET"); break;
      case 0x01C: set(access_type::read_write, 0xFFFFFFFFu, 0x10000, "WDOG"); break;
      case 0x020: set(access_type::read_only, 0, hb_reg::st_ready | hb_reg::st_ready_pass, "STATUS");
        break;
      case 0x024: set(access_type::clear_on_one, 0, 0, "ERR"); break;
      case 0x028: set(access_type::read_only, 0, 0, "MEM_DONE"); break;
      case 0x02C: set(access_type::read_only, 0, 0, "MEM_FAIL"); break;
      case 0x030: set(access_type::read_only, 0, 0, "MEM_SKIP"); break;
      case 0x034: set(access_type::read_only, 0, 0, "MEM_UNREP"); break;
      case 0x038: set(access_type::read_only, 0, 0, "MEM_REPAIRED"); break;
      case 0x03C: set(access_type::read_write, 0x7, 0, "IRQ_EN"); break;
      case 0x040: set(access_type::read_only, 0, 0, "ERR_INFO"); break;
      case 0x044: set(access_type::read_write, 0xFFFFFFFFu, 0, "SCRATCH"); break;
      case 0x048: set(access_type::read_only, 0, facts_.two_port, "MEM_PORTS"); break;
      case 0x050: set(access_type::read_only, 0, 0, "LOG_STATUS"); break;
      case 0x054: set(access_type::write_only, 0, 0, "LOG_FREE"); break;
      case 0x060: set(access_type::read_only, 0, 0, "FUSE_STATUS"); break;
      case 0x070: set(access_type::read_write, 0x7F03, 0, "SAFE_CTRL"); break;
      case 0x074: set(access_type::read_write, 0xFFFFFFFFu, 0x00100000, "SAFE_PERIOD"); break;
      case 0x078: set(access_type::read_write, memories, 0, "SAFE_MASK"); break;
      case 0x07C: set(access_type::read_write, 0xFFFF, 0x1000, "SAFE_GNT_TO"); break;
      case 0x080: set(access_type::read_only, 0, 0, "SAFE_STATUS"); break;
      case 0x084: set(access_type::clear_on_one, 0, 0, "SAFE_FAILED"); break;
      case 0x088: set(access_type::clear_on_one, 0, 0, "SAFE_SKIPPED"); break;
      default: break;
    }
    return word;
  }

  bool read_matches(uint32_t addr, uint32_t value) const { return value == expected(addr); }

  uint32_t expected(uint32_t addr) const {
    register_word word = describe(addr);
    if (word.type == access_type::read_write) return stored_.at(addr);
    if (word.type == access_type::read_only) return word.reset;
    if (addr == 0x024) return err_;
    return 0;
  }

  // The log stays empty, so every free names no valid entry and sets ERR.LOG
  void write(uint32_t addr, uint32_t data, uint8_t strb) {
    register_word word = describe(addr);
    if (addr == 0x024) err_ &= ~(data & strobe_mask(strb));
    if (addr == 0x054 && (strb & 1)) err_ |= hb_reg::err_log;
    if (word.type != access_type::read_write) return;
    stored_[addr] = merge(stored_[addr], data, strb) & word.mask;
  }

  // Only commands that must be refused while idle with blank, unloaded fuses are sent,
  // apart from ABORT alone, which does nothing while idle
  bool refuses_command(uint32_t data, uint8_t strb) const {
    uint32_t bits = data & strobe_mask(strb);
    int commands = !!(bits & hb_reg::cmd_start) + !!(bits & hb_reg::cmd_fuse_append) +
                   !!(bits & hb_reg::cmd_repair_apply);
    return commands > 1 || (bits & hb_reg::cmd_fuse_append);
  }

  void force(uint32_t addr, uint32_t value) { stored_[addr] = value; }

  bool refuses_write(uint32_t addr) const {
    access_type type = describe(addr).type;
    return type == access_type::hole || type == access_type::read_only;
  }

 private:
  const build_facts& facts_;
  std::map<uint32_t, uint32_t> stored_;
  uint32_t err_ = 0;
};

const build_facts* facts_of_build(hb_tb_env& env) {
  for (const build_facts& facts : known_builds) {
    if (std::strcmp(facts.name, HB_TB_BUILD_NAME) != 0) continue;
    bool agrees = env.nmem == facts.memories && env.build.ngrp == facts.groups &&
                  env.build.spare_rows == facts.spare_rows &&
                  env.build.spare_cols == facts.spare_cols &&
                  env.build.log_depth == facts.log_entries &&
                  two_port_mask(env) == facts.two_port;
    env.check(agrees, "memory table of build %s disagrees with the build table", facts.name);
    return &facts;
  }
  env.error("no build table for build %s", HB_TB_BUILD_NAME);
  return nullptr;
}

struct traffic_counts {
  int reads = 0;
  int writes = 0;
  int refused_writes = 0;
  int hole_reads = 0;
};

class traffic {
 public:
  traffic(hb_tb_env& env, register_model& model) : env_(env), model_(model) {
    for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
      register_word word = model.describe(addr);
      if (word.type == access_type::hole) holes_.push_back(addr);
      else readable_.push_back(addr);
      if (word.type == access_type::read_only) read_only_.push_back(addr);
    }
    const uint32_t singles[] = {hb_reg::scratch,     hb_reg::irq_en,      hb_reg::run_cfg,
                                hb_reg::group_en,    hb_reg::mem_en,      hb_reg::budget,
                                hb_reg::wdog,        hb_reg::safe_ctrl,   hb_reg::safe_period,
                                hb_reg::safe_mask,   hb_reg::safe_gnt_to};
    for (uint32_t addr : singles) targets_.push_back({addr, 1});
    targets_.push_back({hb_reg::prog, 2 * prog_elements});
    targets_.push_back({hb_reg::param + 4, param_entries - 1});
  }

  uint32_t pick_target() {
    const auto& target = targets_[env_.rng() % targets_.size()];
    return target.first + 4 * static_cast<uint32_t>(env_.rng() % target.second);
  }

  // Two or three commands, FUSE_APPEND alone or ABORT alone, with random other bits
  uint32_t pick_command() {
    const uint32_t choices[6] = {
        hb_reg::cmd_start | hb_reg::cmd_fuse_append, hb_reg::cmd_start | hb_reg::cmd_repair_apply,
        hb_reg::cmd_fuse_append | hb_reg::cmd_repair_apply,
        hb_reg::cmd_start | hb_reg::cmd_fuse_append | hb_reg::cmd_repair_apply,
        hb_reg::cmd_fuse_append, hb_reg::cmd_abort};
    uint32_t noise = static_cast<uint32_t>(env_.rng()) & ~0x33u;
    return choices[env_.rng() % 6] | (env_.rng() % 2 ? hb_reg::cmd_abort : 0) | noise;
  }

  uint8_t pick_strobe() {
    // Full words half of the time, so a register also sees whole values
    return static_cast<uint8_t>(env_.rng() % 2 ? 0xF : env_.rng() & 0xF);
  }

  void read(uint32_t addr) {
    bool hole = model_.describe(addr).type == access_type::hole;
    auto xfer = env_.apb->issue(false, addr | (env_.rng() & 3));
    env_.apb->wait(xfer);
    counts.reads++;
    if (hole) {
      counts.hole_reads++;
      env_.check(xfer->slverr && xfer->rdata == 0,
                 "APB read of unmapped 0x%03x: PSLVERR %d, data 0x%08x", addr, xfer->slverr,
                 xfer->rdata);
      return;
    }
    const char* name = model_.describe(addr).name;
    env_.check(!xfer->slverr, "APB read of %s at 0x%03x ended with PSLVERR", name, addr);
    env_.check(model_.read_matches(addr, xfer->rdata),
               "APB read of %s at 0x%03x returned 0x%08x, model 0x%08x", name, addr, xfer->rdata,
               model_.expected(addr));
  }

  void write(uint32_t addr, uint32_t data, uint8_t strb) {
    bool refuse =
        addr == hb_reg::cmd ? model_.refuses_command(data, strb) : model_.refuses_write(addr);
    auto xfer = env_.apb->issue(true, addr | (env_.rng() & 3), data, strb);
    env_.apb->wait(xfer);
    counts.writes++;
    if (refuse) counts.refused_writes++;
    env_.check(xfer->slverr == refuse,
               "APB write of 0x%08x strobes 0x%x to %s at 0x%03x: PSLVERR %d, %d expected", data,
               strb, model_.describe(addr).name, addr, xfer->slverr, refuse);
    if (!xfer->slverr) model_.write(addr, data, strb);
  }

  void step() {
    int roll = static_cast<int>(env_.rng() % 100);
    uint32_t data = static_cast<uint32_t>(env_.rng());
    if (roll < 45) {
      uint32_t addr = pick_target();
      // SAFE_CTRL.EN stays low so that no in-field test can take the engine mid-traffic
      if (addr == hb_reg::safe_ctrl) data &= ~1u;
      write(addr, data, pick_strobe());
    } else if (roll < 82) {
      read(readable_[env_.rng() % readable_.size()]);
    } else if (roll < 86) {
      read(holes_[env_.rng() % holes_.size()]);
    } else if (roll < 89) {
      write(holes_[env_.rng() % holes_.size()], data, pick_strobe());
    } else if (roll < 93) {
      if (env_.rng() % 2)
        read(hb_reg::param);
      else
        write(hb_reg::param, data, static_cast<uint8_t>(1 + env_.rng() % 15));
    } else if (roll < 95) {
      write(read_only_[env_.rng() % read_only_.size()], data,
            static_cast<uint8_t>(1 + env_.rng() % 15));
    } else if (roll < 96) {
      write(hb_reg::err, data, pick_strobe());
    } else if (roll < 98) {
      write(hb_reg::log_free, data, pick_strobe());
    } else {
      write(hb_reg::cmd, pick_command(), pick_strobe());
    }
    env_.check(!env_.top->irq, "irq high during register traffic");
  }

  void sweep() {
    for (uint32_t addr = 0; addr < 0x1000; addr += 4) read(addr);
  }

  traffic_counts counts;

 private:
  hb_tb_env& env_;
  register_model& model_;
  std::vector<uint32_t> holes_;
  std::vector<uint32_t> readable_;
  std::vector<uint32_t> read_only_;
  std::vector<std::pair<uint32_t, uint32_t>> targets_;
};

// Both ports on SCRATCH

enum class race { both_write, tap_reads, apb_reads };

const char* race_name(race kind) {
  switch (kind) {
    case race::both_write: return "TAP write against APB write";
    case race::tap_reads: return "TAP read against APB write";
    default: return "APB read against TAP write";
  }
}

struct race_counts {
  int trials = 0;
  int overlapped = 0;
  int tap_first = 0;
  int apb_first = 0;
};

// Polls the last REGACC access; with HB_RA_MIN_IDLE idle cycles the first poll must find it
bool finish_tap(hb_tb_env& env, hb_regacc_status& status) {
  for (int poll = 0; poll < env.tap->poll_limit; poll++) {
    status = env.tap->regacc_scan(false, false, 0, 0, hb_reg::ra_min_idle);
    if (status.done && !status.busy) return true;
    if (poll == 0)
      env.error("REGACC access racing an APB access not done at the first poll (busy %d)",
                status.busy);
  }
  env.error("REGACC access racing an APB access still not done after %d polls",
            env.tap->poll_limit);
  return false;
}

void run_race(hb_tb_env& env, register_model& model, race kind, int64_t offset_ps,
              race_counts& counts) {
  const char* label = race_name(kind);
  uint32_t old_value = static_cast<uint32_t>(env.rng());
  uint32_t tap_value = static_cast<uint32_t>(env.rng());
  uint32_t apb_value = ~tap_value ^ static_cast<uint32_t>(env.rng() & 0xFF00FF00u);
  uint8_t strb = static_cast<uint8_t>(env.rng() % 2 ? 0xF : 1 + env.rng() % 15);
  bool tap_write = kind != race::tap_reads;
  bool apb_write = kind != race::apb_reads;

  // Known starting value
  env.check(!env.apb->write(hb_reg::scratch, old_value), "%s: set-up write refused", label);
  env.run_pclk(env.rng() % 5);

  // The APB setup phase is placed against the predicted Update-DR of the TAP scan
  auto scan = env.tap->queue_dr(hb_tb_tap::regacc_bits(true, tap_write, hb_reg::scratch,
                                                       tap_write ? tap_value : 0));
  auto idle = env.tap->queue_idle(hb_reg::ra_min_idle);
  const size_t lead = 8;
  size_t length = scan->bits.size();
  env.wait_for([&] { return scan->position >= length - lead; }, 20000);
  uint64_t predicted = env.now_ps + (length - scan->position) * env.tck.period;
  env.apb->hold_until(static_cast<uint64_t>(static_cast<int64_t>(predicted) + offset_ps));
  auto xfer = env.apb->issue(apb_write, hb_reg::scratch, apb_write ? apb_value : 0,
                             apb_write ? strb : 0);
  env.tap->wait(idle);
  env.apb->wait(xfer);
  hb_regacc_status status;
  bool tap_done = finish_tap(env, status);
  counts.trials++;

  // The TAP access may be outstanding until HB_RA_MIN_IDLE tck periods after Update-DR, so an
  // APB access open at some point of that window counts as in flight together
  uint64_t tap_window_end = scan->update_ps + hb_reg::ra_min_idle * env.tck.period;
  if (xfer->setup_ps < tap_window_end && xfer->done_ps >= scan->update_ps) counts.overlapped++;

  env.check(!xfer->slverr, "%s at offset %lld ps: APB access ended with PSLVERR", label,
            static_cast<long long>(offset_ps));
  if (!tap_done) return;
  env.check(!status.error && !status.refused,
            "%s at offset %lld ps: REGACC ended with ERROR %d REFUSED %d", label,
            static_cast<long long>(offset_ps), status.error, status.refused);

  uint32_t apb_merged = merge(old_value, apb_value, strb);
  uint32_t final_value = env.apb->read(hb_reg::scratch);
  bool consistent = false;
  switch (kind) {
    case race::both_write: {
      uint32_t apb_over_tap = merge(tap_value, apb_value, strb);
      consistent = final_value == tap_value || final_value == apb_over_tap;
      env.check(status.data == 0, "%s: REGACC write returned data 0x%08x", label, status.data);
      env.check(consistent,
                "%s at offset %lld ps: SCRATCH 0x%08x, TAP wrote 0x%08x, APB wrote 0x%08x "
                "strobes 0x%x over 0x%08x",
                label, static_cast<long long>(offset_ps), final_value, tap_value, apb_value, strb,
                old_value);
      if (final_value == tap_value && tap_value != apb_over_tap) counts.apb_first++;
      if (final_value == apb_over_tap && tap_value != apb_over_tap) counts.tap_first++;
      break;
    }
    case race::tap_reads:
      consistent = status.data == old_value || status.data == apb_merged;
      env.check(consistent,
                "%s at offset %lld ps: TAP read 0x%08x, old 0x%08x, new 0x%08x", label,
                static_cast<long long>(offset_ps), status.data, old_value, apb_merged);
      env.check(final_value == apb_merged, "%s: SCRATCH 0x%08x after it, 0x%08x expected", label,
                final_value, apb_merged);
      if (status.data == old_value && old_value != apb_merged) counts.tap_first++;
      if (status.data == apb_merged && old_value != apb_merged) counts.apb_first++;
      break;
    case race::apb_reads:
      consistent = xfer->rdata == old_value || xfer->rdata == tap_value;
      env.check(consistent,
                "%s at offset %lld ps: APB read 0x%08x, old 0x%08x, new 0x%08x", label,
                static_cast<long long>(offset_ps), xfer->rdata, old_value, tap_value);
      env.check(final_value == tap_value, "%s: SCRATCH 0x%08x after it, 0x%08x expected", label,
                final_value, tap_value);
      if (xfer->rdata == old_value && old_value != tap_value) counts.apb_first++;
      if (xfer->rdata == tap_value && old_value != tap_value) counts.tap_first++;
      break;
  }
  model.force(hb_reg::scratch, final_value);
}

}  // namespace

HB_TB_TEST(regs_random) {
  env.watchdog_cycles = 6000000;
  const build_facts* facts = facts_of_build(env);
  if (!facts || !env.power_up(false)) return;
  register_model model(*facts);
  traffic traffic(env, model);

  // Random traffic
  int accesses = static_cast<int>(env.plusarg_int("accesses", 3000));
  env.apb->max_idle = 10;
  for (int k = 0; k < accesses; k++) traffic.step();
  traffic.sweep();
  env.info("register traffic: %d reads (%d unmapped) and %d writes (%d refused) checked",
           traffic.counts.reads, traffic.counts.hole_reads, traffic.counts.writes,
           traffic.counts.refused_writes);

  // TAP and APB together
  env.apb->max_idle = 0;
  env.run_pclk(20);
  if (env.tap->current_ir != hb_reg::ir_regacc) env.tap->ir_scan(hb_reg::ir_regacc);
  int trials = static_cast<int>(env.plusarg_int("race_trials", 24));
  for (race kind : {race::both_write, race::tap_reads, race::apb_reads}) {
    race_counts counts;
    for (int k = 0; k < trials; k++) {
      // Sweep the APB setup from 2 tck periods before Update-DR to 3 after, with jitter, to
      // cover both served orders
      int64_t span = 5 * static_cast<int64_t>(env.tck.period);
      int64_t offset = -2 * static_cast<int64_t>(env.tck.period) + span * k / trials +
                       static_cast<int64_t>(env.rng() % env.pclk.period);
      run_race(env, model, kind, offset, counts);
    }
    env.info("%s: %d trials, %d with both in flight, served TAP first %d, APB first %d",
             race_name(kind), counts.trials, counts.overlapped, counts.tap_first,
             counts.apb_first);
    env.check(2 * counts.overlapped >= counts.trials,
              "%s: only %d of %d trials had both accesses in flight", race_name(kind),
              counts.overlapped, counts.trials);
  }

  // Nothing else moved
  traffic.sweep();
  env.info("regs_random: %d APB accesses and %d TAP/APB trials checked",
           traffic.counts.reads + traffic.counts.writes, 3 * trials);
}
