// Register, TAP, PSLVERR and crossing tests
#include <cstdio>
#include <string>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_fuse.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tap.h"
#include "hb_tb_tests.h"

namespace {

// MEM_PORTS comes from the memory table
uint32_t reset_value(hb_tb_env& env, const hb_reg::info& info, uint32_t addr) {
  return addr == hb_reg::mem_ports ? two_port_mask(env) : info.reset;
}

bool reset_value_matches(hb_tb_env& env, const hb_reg::info& info, uint32_t addr,
                         uint32_t value) {
  // Read after power-on with por_en low, so STATUS shows ready and no fuse has been read
  if (addr == hb_reg::status) return value == (hb_reg::st_ready | hb_reg::st_ready_pass);
  return value == reset_value(env, info, addr);
}

void sweep_reset_values(hb_tb_env& env, bool via_tap) {
  const char* port = via_tap ? "TAP" : "APB";
  int mapped = 0;
  int holes = 0;
  std::vector<uint32_t> addrs;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) addrs.push_back(addr);

  auto judge = [&](uint32_t addr, uint32_t value, bool error) {
    hb_reg::info info = hb_reg::lookup(addr, env.build);
    if (info.kind == hb_reg::access::none) {
      holes++;
      env.check(error, "%s read of unmapped 0x%03x gave no error", port, addr);
      env.check(value == 0 || via_tap, "%s read of unmapped 0x%03x returned 0x%08x", port, addr,
                value);
    } else {
      mapped++;
      env.check(!error, "%s read of %s at 0x%03x gave an error", port, info.name, addr);
      env.check(reset_value_matches(env, info, addr, value),
                "%s read of %s at 0x%03x returned 0x%08x, reset value 0x%08x", port, info.name,
                addr, value, reset_value(env, info, addr));
    }
  };

  if (!via_tap) {
    for (uint32_t addr : addrs) {
      bool error = false;
      uint32_t value = env.apb->read(addr, &error);
      judge(addr, value, error);
    }
  } else {
    // Each scan starts the next read and captures the one before it
    for (size_t k = 0; k <= addrs.size(); k++) {
      bool go = k < addrs.size();
      hb_regacc_status status =
          env.tap->regacc_scan(go, false, go ? addrs[k] : 0, 0, hb_reg::ra_min_idle);
      if (k == 0) continue;
      env.check(status.done && !status.busy, "TAP read of 0x%03x not done at the next capture",
                addrs[k - 1]);
      judge(addrs[k - 1], status.data, status.error);
    }
  }
  env.info("%s reset sweep: %d mapped words and %d unmapped words read", port, mapped, holes);
}

uint32_t pack(const std::vector<uint8_t>& bits, size_t from, size_t count) {
  uint32_t value = 0;
  for (size_t k = 0; k < count && from + k < bits.size(); k++)
    value |= (bits[from + k] & 1u) << k;
  return value;
}

void check_tap_registers(hb_tb_env& env) {
  hb_tb_tap& tap = *env.tap;

  // Test-Logic-Reset selects IDCODE
  tap.wait(tap.queue_reset());
  std::vector<uint8_t> zeros(32, 0);
  auto captured = tap.dr_scan(zeros, 1);
  env.check(pack(captured, 0, 32) == hb_reg::idcode, "DR after Test-Logic-Reset is 0x%08x",
            pack(captured, 0, 32));
  env.check(tap.read_idcode() == hb_reg::idcode, "IDCODE instruction reads a wrong value");

  // BYPASS and an unused code both give the one-bit bypass register
  const uint32_t codes[2] = {hb_reg::ir_bypass, 0x3};
  for (uint32_t code : codes) {
    tap.ir_scan(code);
    std::vector<uint8_t> pattern(24);
    for (auto& bit : pattern) bit = env.rng() & 1;
    auto out = tap.dr_scan(pattern, 1);
    bool ok = out.size() == pattern.size() && out[0] == 0;
    for (size_t k = 1; ok && k < pattern.size(); k++) ok = out[k] == pattern[k - 1];
    env.check(ok, "IR 0x%x does not behave as a bypass register capturing 0", code);
  }

  // trst_n returns the IR to IDCODE
  env.set_trst_n(false);
  env.run_tck(3);
  env.set_trst_n(true);
  env.run_tck(2);
  captured = tap.dr_scan(zeros, 1);
  env.check(pack(captured, 0, 32) == hb_reg::idcode, "DR after trst_n is 0x%08x",
            pack(captured, 0, 32));
}

// Fuse records for the first REPAIR_APPLY: two good ones and a repeat of the first
struct fuse_plan {
  int mem[2];
  int spare[2];
  int target[2];
};

fuse_plan preload_fuses(hb_tb_env& env) {
  fuse_plan plan;
  int spares = env.build.spare_rows + env.build.spare_cols;
  plan.mem[0] = static_cast<int>(env.rng() % env.nmem);
  plan.spare[0] = 0;
  plan.mem[1] = (plan.mem[0] + 1 + static_cast<int>(env.rng() % (env.nmem - 1))) % env.nmem;
  plan.spare[1] = spares - 1;
  for (int k = 0; k < 2; k++) {
    const hb_mem_cfg& cfg = env.mems[plan.mem[k]];
    bool column = plan.spare[k] >= env.build.spare_rows;
    int limit = column ? cfg.width : 1 << cfg.raw;
    plan.target[k] = static_cast<int>(env.rng() % limit);
    env.fuse->preload_record(k, plan.mem[k], plan.spare[k], plan.target[k]);
  }
  env.fuse->preload_record(2, plan.mem[0], plan.spare[0], (plan.target[0] + 1) % 2);
  return plan;
}

bool wait_fuse_idle(hb_tb_env& env, uint32_t& fuse_status) {
  for (int poll = 0; poll < 400; poll++) {
    fuse_status = env.apb->read(hb_reg::fuse_status);
    if (!(fuse_status & hb_reg::fs_busy)) return true;
    env.run_cycles(40);
  }
  return false;
}

void check_first_apply(hb_tb_env& env, const fuse_plan& plan) {
  env.check(env.fuse->reads == 0, "%llu fuse reads with por_en low before any REPAIR_APPLY",
            static_cast<unsigned long long>(env.fuse->reads));

  // The masters stop, because the broadcast changes the mapping under their data
  for (auto& master : env.masters) master->traffic = false;
  env.run_cycles(10);
  env.apb->write(hb_reg::err, hb_reg::err_all);
  env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_repair_apply),
            "first CMD.REPAIR_APPLY with the engine free was refused");
  uint32_t fuse_status = 0;
  if (!wait_fuse_idle(env, fuse_status)) {
    env.error("FUSE_STATUS.BUSY still set 16,000 cycles after REPAIR_APPLY");
    return;
  }

  // Three records used, the repeat is bad
  uint32_t expected_status =
      hb_reg::fs_loaded | 3u << hb_reg::fs_used_lsb | 1u << hb_reg::fs_bad_lsb;
  env.check(fuse_status == expected_status, "FUSE_STATUS 0x%08x after the load, 0x%08x expected",
            fuse_status, expected_status);
  uint32_t err = env.apb->read(hb_reg::err);
  env.check(err == hb_reg::err_fuse,
            "ERR 0x%03x after a load with one bad record, FUSE alone expected", err);
  int spares = env.build.spare_rows + env.build.spare_cols;
  for (int m = 0; m < env.nmem; m++) {
    for (int s = 0; s < spares; s++) {
      uint32_t want = 0;
      for (int k = 0; k < 2; k++)
        if (plan.mem[k] == m && plan.spare[k] == s)
          want = static_cast<uint32_t>(plan.target[k]) | hb_reg::rep_valid | hb_reg::rep_fused;
      uint32_t value = env.apb->read(hb_reg::repair + 16u * m + 4u * s);
      env.check(value == want, "REPAIR[%d][%d] 0x%08x after the load, 0x%08x expected", m, s, value,
                want);

      // The memory's own repair register holds the table
      bool column = s >= env.build.spare_rows;
      hb_spare spare = column ? env.srams[m]->mem.spare_col(s - env.build.spare_rows)
                              : env.srams[m]->mem.spare_row(s);
      bool valid = want & hb_reg::rep_valid;
      env.check(spare.valid == valid && (!valid || spare.target == static_cast<int>(want & 0x1FFF)),
                "mem %d spare %d holds valid %d target %d after the broadcast, table says 0x%08x",
                m, s, spare.valid, spare.target, want);
    }
  }
  env.check(env.apb->read(hb_reg::err_info) == 0, "ERR_INFO not zero after a clean broadcast");

  // A second apply broadcasts again without reading the fuses
  uint64_t reads = env.fuse->reads;
  uint64_t updates = env.srams[0]->updates;
  env.check(!env.tap->write(hb_reg::cmd, hb_reg::cmd_repair_apply),
            "second CMD.REPAIR_APPLY through the TAP was refused");
  if (!wait_fuse_idle(env, fuse_status)) {
    env.error("FUSE_STATUS.BUSY stuck after the second REPAIR_APPLY");
    return;
  }
  env.check(fuse_status == expected_status, "FUSE_STATUS 0x%08x after the second apply, 0x%08x",
            fuse_status, expected_status);
  env.check(env.fuse->reads == reads, "the second REPAIR_APPLY read the fuses again");
  env.check(env.srams[0]->updates == updates + 1,
            "the second REPAIR_APPLY pulsed rep_update %llu times",
            static_cast<unsigned long long>(env.srams[0]->updates - updates));
  for (auto& master : env.masters) {
    master->forget();
    master->traffic = true;
  }
}

}  // namespace

HB_TB_TEST(regs_reset) {
  env.watchdog_cycles = 4000000;
  fuse_plan plan = preload_fuses(env);
  if (!env.power_up(false)) return;
  sweep_reset_values(env, false);
  check_tap_registers(env);
  sweep_reset_values(env, true);
  check_first_apply(env, plan);
}

// PSLVERR cases at the top, and the TAP's ERROR for the same accesses

namespace {

void expect_refused(hb_tb_env& env, bool via_tap, uint32_t addr, uint32_t data, const char* why) {
  hb_reg::info info = hb_reg::lookup(addr, env.build);
  bool readable = info.kind != hb_reg::access::none && info.kind != hb_reg::access::wo &&
                  info.kind != hb_reg::access::w1p;
  uint32_t before = readable ? reg_read(env, via_tap, addr) : 0;
  bool error = reg_write(env, via_tap, addr, data);
  env.check(error, "%s write of 0x%08x to 0x%03x (%s) was not refused", via_tap ? "TAP" : "APB",
            data, addr, why);
  if (readable) {
    uint32_t after = reg_read(env, via_tap, addr);
    env.check(after == before, "refused write changed 0x%03x from 0x%08x to 0x%08x", addr, before,
              after);
  }
}

void expect_no_run(hb_tb_env& env, const char* why) {
  env.run_cycles(50);
  uint32_t status = env.apb->read(hb_reg::status);
  env.check(!(status & hb_reg::st_busy), "a refused start (%s) left STATUS.BUSY set", why);
  env.check(get_bits(env.top->own_req, 0, env.nmem) == 0, "a refused start (%s) raised own_req",
            why);
}

// Fuse and chain activity, to show that a refused command started nothing
struct fuse_activity {
  uint64_t reads = 0;
  uint64_t programs = 0;
  uint64_t shifts = 0;
  uint64_t updates = 0;
};

fuse_activity activity_now(hb_tb_env& env, uint64_t shifts) {
  fuse_activity now;
  now.reads = env.fuse->reads;
  now.programs = env.fuse->programs;
  now.shifts = shifts;
  now.updates = env.srams[0]->updates;
  return now;
}

void expect_no_command(hb_tb_env& env, bool via_tap, uint32_t data, const uint64_t& shifts,
                       const char* why) {
  fuse_activity before = activity_now(env, shifts);
  uint32_t fuse_before = env.apb->read(hb_reg::fuse_status);
  env.check(reg_write(env, via_tap, hb_reg::cmd, data),
            "%s CMD write 0x%02x (%s) was not refused", via_tap ? "TAP" : "APB", data, why);
  expect_no_run(env, why);
  fuse_activity after = activity_now(env, shifts);
  env.check(after.reads == before.reads && after.programs == before.programs &&
                after.shifts == before.shifts && after.updates == before.updates,
            "refused CMD 0x%02x (%s) moved the fuse or the chain: %llu reads, %llu programs, "
            "%llu shifts",
            data, why, static_cast<unsigned long long>(after.reads - before.reads),
            static_cast<unsigned long long>(after.programs - before.programs),
            static_cast<unsigned long long>(after.shifts - before.shifts));
  uint32_t fuse_after = env.apb->read(hb_reg::fuse_status);
  env.check(fuse_after == fuse_before,
            "refused CMD 0x%02x (%s) changed FUSE_STATUS 0x%08x to 0x%08x",
            data, why, fuse_before, fuse_after);
}

int smallest_memory(hb_tb_env& env) {
  int pick = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].depth < env.mems[pick].depth) pick = i;
  return pick;
}

// With por_en low the fuses wait for the first REPAIR_APPLY
void check_unloaded_commands(hb_tb_env& env, const uint64_t& shifts) {
  uint32_t fuse_status = env.apb->read(hb_reg::fuse_status);
  env.check(fuse_status == 0, "FUSE_STATUS 0x%08x after a power-up with por_en low", fuse_status);
  int mem = smallest_memory(env);
  hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
  env.apb->write(hb_reg::group_en, run_cfg.group_en);
  env.apb->write(hb_reg::mem_en, run_cfg.mem_en);
  for (int port = 0; port < 2; port++) {
    bool tap = port;
    expect_no_command(env, tap, hb_reg::cmd_fuse_append, shifts, "FUSE_APPEND before the load");
    env.check(!reg_write(env, tap, hb_reg::run_cfg, HB_ALG_MARCHCM | 1u << 17),
              "RUN_CFG write with BIRA_EN refused while idle");
    expect_no_command(env, tap, hb_reg::cmd_start, shifts, "START with BIRA_EN before the load");
  }
  env.apb->write(hb_reg::run_cfg, HB_ALG_MARCHCM);

  // Commands that land while the load and the broadcast run
  for (auto& master : env.masters) master->traffic = false;
  env.run_cycles(10);
  uint64_t shifts_before = shifts;
  uint64_t updates_before = env.srams[0]->updates;
  env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_repair_apply),
            "first REPAIR_APPLY with por_en low was refused");
  const uint32_t during[3] = {hb_reg::cmd_start, hb_reg::cmd_fuse_append, hb_reg::cmd_repair_apply};
  uint64_t chain_bits = 0;
  for (auto& sram : env.srams) chain_bits += sram->shift.size();
  for (uint32_t command : during) {
    bool refused = env.apb->write(hb_reg::cmd, command);
    bool still_busy = shifts - shifts_before < 2 * chain_bits;
    env.check(still_busy, "CMD 0x%02x completed after the broadcast had ended, so the BUSY case "
              "was not reached", command);
    env.check(refused, "CMD 0x%02x while FUSE_STATUS.BUSY was not refused", command);
  }
  if (!wait_fuse_idle(env, fuse_status)) {
    env.error("FUSE_STATUS.BUSY still set 16,000 cycles after REPAIR_APPLY");
    return;
  }
  env.check(fuse_status == hb_reg::fs_loaded, "FUSE_STATUS 0x%08x after loading a blank array",
            fuse_status);
  env.check(shifts - shifts_before == 2 * chain_bits,
            "the broadcast shifted the chain %llu times, twice its %llu bits expected",
            static_cast<unsigned long long>(shifts - shifts_before),
            static_cast<unsigned long long>(chain_bits));
  env.check(env.srams[0]->updates == updates_before + 1,
            "rep_update pulsed %llu times by one broadcast",
            static_cast<unsigned long long>(env.srams[0]->updates - updates_before));
  for (auto& master : env.masters) {
    master->forget();
    master->traffic = true;
  }

  // Loaded: an append with nothing soft, and a run with analysis
  uint64_t programs = env.fuse->programs;
  env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append),
            "FUSE_APPEND with the fuses loaded and the engine free was refused");
  if (wait_fuse_idle(env, fuse_status))
    env.check(fuse_status == hb_reg::fs_loaded && env.fuse->programs == programs,
              "an append with no soft entry gave FUSE_STATUS 0x%08x and %llu programs", fuse_status,
              static_cast<unsigned long long>(env.fuse->programs - programs));
  else
    env.error("FUSE_STATUS.BUSY stuck after an append with no soft entry");
  run_cfg.bira_en = true;
  march_and_compare(env, run_cfg, false, false, "BIRA_EN run after the load");
  env.check(env.apb->read(hb_reg::mem_unrep) == 0 && env.apb->read(hb_reg::mem_repaired) == 0,
            "a clean run with BIRA_EN reported MEM_UNREP or MEM_REPAIRED");
}

}  // namespace

HB_TB_TEST(pslverr) {
  env.watchdog_cycles = 6000000;
  uint64_t shifts = 0;
  env.before_clk.push_back([&] {
    if (env.top->rep_shift) shifts++;
  });

  // Power-on client holds the engine: run registers and START are refused
  env.top->por_en = 1;
  env.por_en = true;
  env.run_cycles(5);
  env.set_trst_n(true);
  env.set_presetn(true);
  env.set_rst_n(true);
  env.run_cycles(40);
  if (!env.top->ready) {
    for (int port = 0; port < 2; port++) {
      expect_refused(env, port, hb_reg::run_cfg, 0x3, "power-on holds the engine");
      expect_refused(env, port, hb_reg::cmd, hb_reg::cmd_start, "START before ready");
      expect_refused(env, port, hb_reg::cmd, hb_reg::cmd_repair_apply, "REPAIR_APPLY before ready");
      expect_refused(env, port, hb_reg::cmd, hb_reg::cmd_fuse_append, "FUSE_APPEND before ready");
    }
  } else {
    env.error("ready rose 40 cycles into a power-on self-test");
  }
  if (!env.wait_ready(env.por_cycle_bound())) {
    env.error("ready did not rise after the power-on self-test");
    return;
  }

  for (int port = 0; port < 2; port++) {
    bool tap = port;
    // Unmapped words
    std::vector<uint32_t> holes = {0x04C, 0x058, 0x05C, 0x064, 0x08C, 0x0FC,
                                   0x100 + 4u * env.nmem, 0x640, 0x7FC,
                                   0x800 + 32u * env.build.log_depth, 0xFFC};
    if (env.nmem < 32) holes.push_back(0x200 + 16u * env.nmem);
    if (env.build.spare_rows + env.build.spare_cols < 4)
      holes.push_back(0x200 + 4u * (env.build.spare_rows + env.build.spare_cols));
    for (uint32_t addr : holes) {
      if (hb_reg::lookup(addr, env.build).kind != hb_reg::access::none) continue;
      bool error = false;
      uint32_t value = reg_read(env, tap, addr, &error);
      env.check(error, "%s read of unmapped 0x%03x was not refused", tap ? "TAP" : "APB", addr);
      if (!tap) env.check(value == 0, "unmapped read of 0x%03x returned 0x%08x", addr, value);
      expect_refused(env, tap, addr, 0xFFFFFFFF, "unmapped");
    }

    // Read-only registers
    std::vector<uint32_t> read_only = {hb_reg::id,          hb_reg::build,        hb_reg::status,
                                       hb_reg::mem_done,    hb_reg::mem_fail,     hb_reg::mem_skip,
                                       hb_reg::mem_unrep,   hb_reg::mem_repaired, hb_reg::err_info,
                                       hb_reg::log_status,  hb_reg::fuse_status,  hb_reg::safe_status,
                                       hb_reg::mem_stat,    hb_reg::repair,       hb_reg::log,
                                       hb_reg::param,       hb_reg::mem_ports};
    for (uint32_t addr : read_only) expect_refused(env, tap, addr, 0xA5A5A5A5, "read-only");

    // Undefined algorithms and the in-field one
    const int algs[4] = {HB_ALG_TMARCHCM, 13, 20, 30};
    for (int alg : algs) {
      env.check(!reg_write(env, tap, hb_reg::run_cfg, alg), "RUN_CFG write refused while idle");
      env.check(reg_write(env, tap, hb_reg::cmd, hb_reg::cmd_start),
                "CMD.START with ALG %d was not refused", alg);
      expect_no_run(env, "undefined ALG");
    }
  }
  env.apb->write(hb_reg::run_cfg, 0x4);

  // The power-on sequence loaded the blank fuse array
  uint32_t fuse_status = env.apb->read(hb_reg::fuse_status);
  env.check(fuse_status == hb_reg::fs_loaded,
            "FUSE_STATUS 0x%08x after a power-on with por_en high", fuse_status);

  // More than one of START, FUSE_APPEND and REPAIR_APPLY
  const uint32_t combined[5] = {
      hb_reg::cmd_start | hb_reg::cmd_fuse_append, hb_reg::cmd_start | hb_reg::cmd_repair_apply,
      hb_reg::cmd_fuse_append | hb_reg::cmd_repair_apply,
      hb_reg::cmd_start | hb_reg::cmd_fuse_append | hb_reg::cmd_repair_apply,
      hb_reg::cmd_start | hb_reg::cmd_repair_apply | hb_reg::cmd_abort};
  for (int port = 0; port < 2; port++)
    for (uint32_t data : combined) expect_no_command(env, port, data, shifts, "two commands");

  // LOG_FREE naming no valid entry sets ERR.LOG, and a write without byte 0 does nothing
  for (int port = 0; port < 2; port++) {
    bool tap = port;
    env.apb->write(hb_reg::err, hb_reg::err_all);
    env.check(!reg_write(env, tap, hb_reg::log_free, env.rng() & 0xFF),
              "%s write to LOG_FREE was refused", tap ? "TAP" : "APB");
    uint32_t err = env.apb->read(hb_reg::err);
    env.check(err == hb_reg::err_log, "ERR 0x%03x after freeing an entry of an empty log", err);
  }
  env.apb->write(hb_reg::err, hb_reg::err_all);
  env.check(!env.apb->write(hb_reg::log_free, 0x00, 0xE), "LOG_FREE write without byte 0 refused");
  env.check(env.apb->read(hb_reg::err) == 0, "LOG_FREE write without byte 0 set ERR 0x%03x",
            env.apb->read(hb_reg::err));
  uint32_t log_status = env.apb->read(hb_reg::log_status);
  env.check(log_status == 0, "LOG_STATUS 0x%08x with an empty log", log_status);

  // While busy: run registers, program store and parameter table are refused, START too
  uint32_t deepest = 0;
  int deep_mem = 0;
  for (int i = 0; i < env.nmem; i++)
    if (static_cast<uint32_t>(env.mems[i].depth) > deepest) {
      deepest = env.mems[i].depth;
      deep_mem = i;
    }
  hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[deep_mem].group, 1u << deep_mem);
  if (!start_run(env, run_cfg, false)) {
    env.error("CMD.START refused with the engine free");
    return;
  }
  env.run_cycles(200);
  for (int port = 0; port < 2; port++) {
    bool tap = port;
    expect_refused(env, tap, hb_reg::run_cfg, 0x1, "busy");
    expect_refused(env, tap, hb_reg::group_en, 0x0, "busy");
    expect_refused(env, tap, hb_reg::mem_en, 0x0, "busy");
    expect_refused(env, tap, hb_reg::budget, 0x1, "busy");
    expect_refused(env, tap, hb_reg::prog, 0x12345678, "busy");
    expect_refused(env, tap, hb_reg::prog + 12, 0x12345678, "busy");
    expect_refused(env, tap, hb_reg::param + 4, 0x55, "busy");
    env.check(reg_write(env, tap, hb_reg::cmd, hb_reg::cmd_start),
              "CMD.START while busy was not refused");
    env.check(reg_write(env, tap, hb_reg::cmd, hb_reg::cmd_fuse_append),
              "CMD.FUSE_APPEND during a run was not refused");
    env.check(reg_write(env, tap, hb_reg::cmd, hb_reg::cmd_repair_apply),
              "CMD.REPAIR_APPLY during a run was not refused");

    // The ABORT of a refused write is dropped, so the run still ends normally
    env.check(reg_write(env, tap, hb_reg::cmd, hb_reg::cmd_start | hb_reg::cmd_abort),
              "CMD.START with ABORT while busy was not refused");
    env.check(reg_write(env, tap, hb_reg::cmd, hb_reg::cmd_fuse_append | hb_reg::cmd_abort),
              "CMD.FUSE_APPEND with ABORT during a run was not refused");
    uint32_t value = 0x600DF00Du + port;
    env.check(!reg_write(env, tap, hb_reg::scratch, value), "SCRATCH write refused while busy");
    env.check(reg_read(env, tap, hb_reg::scratch) == value, "SCRATCH lost a write while busy");
  }
  if (wait_run_done(env, run_cycle_bound(env, run_cfg)))
    compare_results(env, predict_run(env, run_cfg), false, "busy run");

  // START and ABORT in one write while idle: the ABORT does nothing and the run goes on
  int small_mem = smallest_memory(env);
  hb_run_cfg small_cfg = march_cfg(env, 1u << env.mems[small_mem].group, 1u << small_mem);
  arm_snapshots(env);
  env.apb->write(hb_reg::group_en, small_cfg.group_en);
  env.apb->write(hb_reg::mem_en, small_cfg.mem_en);
  env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_start | hb_reg::cmd_abort),
            "CMD.START with ABORT while idle was refused");
  if (wait_run_done(env, run_cycle_bound(env, small_cfg)))
    compare_results(env, predict_run(env, small_cfg), false, "START with ABORT");

  // BIST domain in reset: PSLVERR within 4 pclk cycles, TAP shows NOT_READY
  env.set_rst_n(false);
  env.run_cycles(8);
  for (int k = 0; k < 4; k++) {
    auto xfer = env.apb->issue(k & 1, hb_reg::scratch, 0x1234);
    env.apb->wait(xfer);
    env.check(xfer->slverr, "APB access during BIST reset completed without PSLVERR");
    env.check(xfer->waits <= 4, "APB access during BIST reset took %d wait states", xfer->waits);
  }
  hb_regacc_status status = env.tap->regacc_scan(true, false, hb_reg::id, 0, hb_reg::ra_min_idle);
  status = env.tap->regacc_scan(false, false, 0, 0, hb_reg::ra_min_idle);
  env.check(status.not_ready, "REGACC capture during BIST reset has NOT_READY clear");
  env.check(!status.done || status.error, "REGACC read during BIST reset completed without ERROR");

  // presetn released while the BIST domain is still in reset
  env.set_presetn(false);
  env.run_pclk(3);
  env.set_presetn(true);
  env.run_pclk(2);
  auto xfer = env.apb->issue(false, hb_reg::id);
  env.apb->wait(xfer);
  env.check(xfer->slverr && xfer->waits <= 4,
            "APB read after presetn release during BIST reset: PSLVERR %d after %d waits",
            xfer->slverr, xfer->waits);
  env.top->por_en = 0;
  env.por_en = false;
  env.set_rst_n(true);
  if (!env.wait_ready(40)) env.error("ready did not return after the BIST reset");
  bool error = false;
  env.check(env.apb->read(hb_reg::id, &error) == hb_reg::lookup(hb_reg::id, env.build).reset && !error,
            "ID not readable after the BIST reset");
  check_unloaded_commands(env, shifts);
}

// DR-6: reset of one domain at many offsets of an APB or a TAP access

namespace {

enum class domain { bist, apb, tap };

const char* domain_name(domain which) {
  return which == domain::bist ? "rst_n" : which == domain::apb ? "presetn" : "trst_n";
}

void pulse_reset(hb_tb_env& env, domain which, int hold) {
  switch (which) {
    case domain::bist:
      env.set_rst_n(false);
      env.run_cycles(hold);
      env.set_rst_n(true);
      break;
    case domain::apb:
      env.set_presetn(false);
      env.run_pclk(hold);
      env.set_presetn(true);
      break;
    case domain::tap:
      env.set_trst_n(false);
      env.run_tck(hold);
      env.set_trst_n(true);
      break;
  }
}

// Where the start of an access falls against a BIST reset. sample_ps is how long after its
// start the block first samples the access.
enum class reset_timing { in_flight, during, early, served };

reset_timing classify(hb_tb_env& env, uint64_t start_ps, uint64_t sample_ps, uint64_t period_ps) {
  if (start_ps < env.rst_assert_ps) return reset_timing::in_flight;
  if (start_ps + sample_ps < env.rst_release_ps) return reset_timing::during;
  if (start_ps < env.rst_release_ps + 3 * period_ps) return reset_timing::early;
  return reset_timing::served;
}

const char* timing_name(reset_timing timing) {
  switch (timing) {
    case reset_timing::in_flight: return "in flight at the assertion";
    case reset_timing::during: return "started inside the reset";
    case reset_timing::early: return "started within 3 cycles of the release";
    default: return "started 3 or more cycles after the release";
  }
}

// Polls REGACC until the last access is done, false when it never is
bool poll_done(hb_tb_env& env, hb_regacc_status& status) {
  for (int poll = 0; poll < env.tap->poll_limit; poll++) {
    status = env.tap->regacc_scan(false, false, 0, 0, hb_reg::ra_min_idle);
    if (status.done && !status.busy) return true;
  }
  return false;
}

// Outcome of one write across a BIST reset
void judge_bist_trial(hb_tb_env& env, bool via_tap, int offset, reset_timing timing,
                      bool completed_before, bool refused, uint32_t scratch, uint32_t new_value) {
  const char* port = via_tap ? "TAP" : "APB";
  const char* refusal = via_tap ? "ERROR" : "PSLVERR";
  if (completed_before)
    env.check(!refused, "rst_n: %s write at offset %d completed with %s before the reset",
              port, offset, refusal);
  if (timing == reset_timing::served) {
    env.check(!refused, "rst_n: %s write at offset %d %s ended with %s", port, offset,
              timing_name(timing), refusal);
    env.check(scratch == new_value,
              "rst_n: %s write at offset %d %s left SCRATCH 0x%08x, 0x%08x expected", port,
              offset, timing_name(timing), scratch, new_value);
  } else if (timing == reset_timing::during) {
    env.check(refused && scratch == 0,
              "rst_n: %s write at offset %d %s ended %s and left SCRATCH 0x%08x", port, offset,
              timing_name(timing), refused ? refusal : "normally", scratch);
  } else if (timing == reset_timing::in_flight) {
    // Served before the reset or refused, either way the reset clears the register
    env.check(scratch == 0, "rst_n: %s write at offset %d %s left SCRATCH 0x%08x, reset value 0 "
              "expected", port, offset, timing_name(timing), scratch);
  } else {
    uint32_t want = refused ? 0 : new_value;
    env.check(scratch == want,
              "rst_n: %s write at offset %d %s ended %s but left SCRATCH 0x%08x", port, offset,
              timing_name(timing), refused ? refusal : "normally", scratch);
  }
}

}  // namespace

HB_TB_TEST(dr6_resets) {
  env.watchdog_cycles = 8000000;
  if (!env.power_up(false)) return;
  const uint32_t budget_value = 0x0000BEEF;
  int trials = 0;
  int outcomes[4][2] = {};

  for (domain which : {domain::apb, domain::tap, domain::bist}) {
    for (int via_tap = 0; via_tap < 2; via_tap++) {
      int offsets = via_tap ? 64 : 14;
      for (int offset = 0; offset < offsets; offset += via_tap ? 3 : 1) {
        uint32_t old_value = static_cast<uint32_t>(env.rng());
        uint32_t new_value = ~old_value;
        env.check(!env.apb->write(hb_reg::scratch, old_value) &&
                      !env.apb->write(hb_reg::budget, budget_value),
                  "set-up writes before a %s trial were refused", domain_name(which));

        // Start the access, then reset one domain at the offset
        std::shared_ptr<hb_apb_xfer> xfer;
        std::shared_ptr<hb_tap_op> scan;
        std::shared_ptr<hb_tap_op> idle;
        if (!via_tap) {
          xfer = env.apb->issue(true, hb_reg::scratch, new_value);
          env.run_pclk(offset);
        } else {
          if (env.tap->current_ir != hb_reg::ir_regacc) env.tap->ir_scan(hb_reg::ir_regacc);
          scan = env.tap->queue_dr(hb_tb_tap::regacc_bits(true, true, hb_reg::scratch, new_value));
          idle = env.tap->queue_idle(hb_reg::ra_min_idle);
          env.run_tck(offset);
        }
        pulse_reset(env, which, 2 + static_cast<int>(env.rng() % 4));
        trials++;

        if (which == domain::bist && !env.wait_ready(40)) {
          env.error("ready did not return after rst_n");
          return;
        }
        if (xfer) env.apb->wait(xfer);
        if (idle) env.tap->wait(idle);
        env.wait_for([&] { return env.apb->idle(); }, 2000);
        env.run_tck(80);
        if (which == domain::tap) env.tap->wait(env.tap->queue_reset());

        // Outcome of the access itself
        bool refused = false;
        bool completed_before = false;
        reset_timing timing = reset_timing::served;
        if (which == domain::bist) {
          if (xfer) {
            refused = xfer->slverr || xfer->dropped;
            completed_before = xfer->done_ps < env.rst_assert_ps;
            timing = classify(env, xfer->setup_ps, env.pclk.period, env.pclk.period);
          } else {
            hb_regacc_status status;
            if (!poll_done(env, status)) {
              env.error("rst_n: TAP write at offset %d still not done after %d polls", offset,
                        env.tap->poll_limit);
              return;
            }
            refused = status.error;
            timing = classify(env, scan->update_ps, env.tck.period / 2, env.tck.period);
          }
          outcomes[static_cast<int>(timing)][refused ? 1 : 0]++;
        }

        uint32_t scratch = env.apb->read(hb_reg::scratch);
        uint32_t budget = env.apb->read(hb_reg::budget);
        if (which == domain::bist) {
          judge_bist_trial(env, via_tap, offset, timing, completed_before, refused, scratch,
                           new_value);
          env.check(budget == 0xFFFF, "BUDGET 0x%08x after rst_n, reset value expected", budget);
          uint32_t run_cfg = env.apb->read(hb_reg::run_cfg);
          uint32_t err = env.apb->read(hb_reg::err);
          env.check(run_cfg == 0x4 && err == 0,
                    "RUN_CFG 0x%08x and ERR 0x%08x after rst_n, reset values expected", run_cfg,
                    err);
        } else {
          bool other_port_reset = (which == domain::apb) == static_cast<bool>(via_tap);
          if (other_port_reset)
            env.check(scratch == new_value,
                      "%s during a %s write left SCRATCH 0x%08x, the write must land (0x%08x)",
                      domain_name(which), via_tap ? "TAP" : "APB", scratch, new_value);
          else
            env.check(scratch == old_value || scratch == new_value,
                      "%s at offset %d of a %s write left SCRATCH 0x%08x, old 0x%08x new 0x%08x",
                      domain_name(which), offset, via_tap ? "TAP" : "APB", scratch, old_value,
                      new_value);
          env.check(budget == budget_value, "%s changed BUDGET to 0x%08x", domain_name(which),
                    budget);
        }
        uint32_t status = env.apb->read(hb_reg::status);
        env.check(!(status & hb_reg::st_busy), "%s at offset %d started a run (STATUS 0x%08x)",
                  domain_name(which), offset, status);
        env.check(get_bits(env.top->own_req, 0, env.nmem) == 0, "%s raised own_req",
                  domain_name(which));

        // Both ports still work
        uint32_t probe = static_cast<uint32_t>(env.rng());
        env.check(!env.tap->write(hb_reg::scratch, probe), "TAP write failed after %s",
                  domain_name(which));
        env.check(env.apb->read(hb_reg::scratch) == probe, "APB does not see the TAP write after %s",
                  domain_name(which));
      }
    }
  }
  env.info("DR-6: %d resets at access offsets", trials);
  for (int timing = 0; timing < 4; timing++)
    env.info("DR-6: rst_n, accesses %s: %d served, %d refused",
             timing_name(static_cast<reset_timing>(timing)), outcomes[timing][0],
             outcomes[timing][1]);

  // An APB write whose setup phase starts exactly 3 pclk cycles after the release of rst_n.
  // The release falls just after a pclk edge is evaluated, so the edge still saw the reset.
  uint32_t apb_value = static_cast<uint32_t>(env.rng());
  env.set_rst_n(false);
  env.run_pclk(6);
  env.run_until_time(env.pclk.next);
  uint64_t release_ps = env.now_ps;
  env.set_rst_n(true);
  auto xfer = env.apb->issue(true, hb_reg::scratch, apb_value);
  env.apb->wait(xfer);
  env.check(xfer->setup_ps == release_ps + 3 * env.pclk.period,
            "the APB write after the release started %llu ps after it, 3 pclk cycles wanted",
            static_cast<unsigned long long>(xfer->setup_ps - release_ps));
  env.check(!xfer->slverr && !xfer->dropped,
            "APB write 3 pclk cycles after the release of rst_n ended with PSLVERR");
  if (!env.wait_ready(40)) {
    env.error("ready did not return after rst_n");
    return;
  }
  uint32_t scratch = env.apb->read(hb_reg::scratch);
  env.check(scratch == apb_value, "SCRATCH 0x%08x after the APB write 3 pclk cycles after the "
            "release of rst_n, 0x%08x expected", scratch, apb_value);

  // A TAP write whose Update-DR comes exactly 3 tck cycles after the release. The reset is
  // asserted and released at rising tck edges inside the scan, 3 edges before Update-DR.
  uint32_t tap_value = static_cast<uint32_t>(env.rng());
  if (env.tap->current_ir != hb_reg::ir_regacc) env.tap->ir_scan(hb_reg::ir_regacc);
  auto scan = env.tap->queue_dr(hb_tb_tap::regacc_bits(true, true, hb_reg::scratch, tap_value));
  size_t bits = scan->bits.size();
  env.wait_for([&] { return scan->position >= bits - 5; }, 2000);
  env.set_rst_n(false);
  env.wait_for([&] { return scan->position >= bits - 3; }, 2000);
  release_ps = env.now_ps;
  env.set_rst_n(true);
  env.tap->wait(scan);
  env.tap->wait(env.tap->queue_idle(hb_reg::ra_min_idle));
  env.check(scan->update_ps == release_ps + 3 * env.tck.period,
            "the TAP write reached Update-DR %llu ps after the release, 3 tck cycles wanted",
            static_cast<unsigned long long>(scan->update_ps - release_ps));
  hb_regacc_status status;
  if (!poll_done(env, status)) {
    env.error("TAP write 3 tck cycles after the release of rst_n never completed");
    return;
  }
  env.check(!status.error, "TAP write 3 tck cycles after the release of rst_n ended with ERROR");
  if (!env.wait_ready(40)) {
    env.error("ready did not return after rst_n");
    return;
  }
  scratch = env.apb->read(hb_reg::scratch);
  env.check(scratch == tap_value, "SCRATCH 0x%08x after the TAP write 3 tck cycles after the "
            "release of rst_n, 0x%08x expected", scratch, tap_value);
}

// rst_n asserted and released next to a rising clk edge

namespace {

// Bus pins of every memory, compared word by word
template <typename T>
bool pins_equal(const T& mem_bus, const T& fn_bus, int width) {
  for (int lsb = 0; lsb < width; lsb += 32) {
    int bits = width - lsb < 32 ? width - lsb : 32;
    if (get_bits(mem_bus, lsb, bits) != get_bits(fn_bus, lsb, bits)) return false;
  }
  return true;
}

// Outputs that the reset sets at once, with no clk edge after the assertion. irq and alarm
// follow registers whose reset values clear them.
void check_held_in_reset(hb_tb_env& env, const char* when) {
  const Vhb_top& top = *env.top;
  int n = env.nmem;
  env.check(!top.ready && !top.irq && !top.alarm, "%s: ready %d, irq %d, alarm %d with rst_n low",
            when, top.ready, top.irq, top.alarm);
  env.check(get_bits(top.own_req, 0, n) == 0 && get_bits(top.own_intact, 0, n) == 0,
            "%s: own_req or own_intact high with rst_n low", when);
  bool copy = get_bits(top.mem_ce, 0, n) == get_bits(top.fn_ce, 0, n) &&
              get_bits(top.mem_we, 0, n) == get_bits(top.fn_we, 0, n) &&
              pins_equal(top.mem_addr, top.fn_addr, env.build.aw_sum) &&
              pins_equal(top.mem_wdata, top.fn_wdata, env.build.dw_sum) &&
              pins_equal(top.mem_bmask, top.fn_bmask, env.build.dw_sum);
  env.check(copy, "%s: memory pins are not the functional pins with rst_n low", when);
}

// Moves to the given distance from the next rising clk edge, after it for a positive one
void to_phase(hb_tb_env& env, int64_t phase_ps) {
  uint64_t edge = env.clk.next;
  if (phase_ps < 0) {
    env.run_until_time(edge - static_cast<uint64_t>(-phase_ps));
  } else {
    env.run_until_time(edge);
    env.run_until_time(edge + static_cast<uint64_t>(phase_ps));
  }
}

}  // namespace

HB_TB_TEST(domain_reset_phase) {
  env.watchdog_cycles = 4000000;
  const int64_t half = static_cast<int64_t>(env.clk.period / 2);
  const int64_t phases[] = {-1, 1, -50, 50, -half + 1, half - 1};
  const int trials = sizeof phases / sizeof phases[0];
  int64_t ready_edges = -1;

  // The first release leaves the start state, with every reset low since time zero and
  // the other two domains already up
  env.run_cycles(4 + env.rng() % 4);
  env.set_trst_n(true);
  env.set_presetn(true);
  env.run_cycles(2 + env.rng() % 3);

  for (int trial = 0; trial < trials; trial++) {
    int64_t release_phase = phases[trial];
    int64_t assert_phase = phases[(trial + 3) % trials];
    char when[64];
    std::snprintf(when, sizeof when, "release %+lld ps", static_cast<long long>(release_phase));

    if (trial > 0) {
      // Leave state behind that the reset must clear, then assert next to an edge
      env.apb->write(hb_reg::scratch, static_cast<uint32_t>(env.rng()) | 1);
      env.apb->write(hb_reg::budget, 0x1234);
      env.apb->write(hb_reg::irq_en, 0x3);
      to_phase(env, assert_phase);
      env.set_rst_n(false);
      check_held_in_reset(env, "at the assertion");
      env.run_cycles(1 + env.rng() % 3);
      check_held_in_reset(env, "in reset");
    }

    // Release, and count the clk edges to ready from the first edge after it
    uint64_t reads_before = env.fuse->reads;
    to_phase(env, release_phase);
    env.set_rst_n(true);
    if (!env.wait_ready(40)) {
      env.error("%s: ready did not rise within 40 cycles", when);
      return;
    }
    int64_t edges = static_cast<int64_t>(env.ready_rise_cycle - env.rst_release_cycle);
    env.check(edges <= 16, "%s: ready rose %lld cycles after rst_n, at most 16 specified", when,
              static_cast<long long>(edges));
    if (ready_edges < 0) ready_edges = edges;
    env.check(edges == ready_edges,
              "%s: ready rose at clk edge %lld after the release, %lld after the others", when,
              static_cast<long long>(edges), static_cast<long long>(ready_edges));
    env.check(env.top->ready_pass, "%s: ready_pass low after a power-up with por_en low", when);
    env.check(env.fuse->reads == reads_before, "%s: fuses read with por_en low", when);
    for (int i = 0; i < env.nmem; i++)
      env.check(env.srams[i]->test_reads + env.srams[i]->test_writes == 0,
                "%s: mem %d got test accesses with por_en low", when, i);

    // Every register at its reset value, on both ports for the first release
    sweep_reset_values(env, false);
    if (trial == 0) sweep_reset_values(env, true);
  }
  env.info("rst_n released at %d phases next to a rising clk edge, ready %lld edges after each",
           trials, static_cast<long long>(ready_edges));

  // por_en is sampled at the third rising clk edge after rst_n rises. It is high in reset
  // and falls just before that edge in one case and just after it in the other, and the
  // power-on sequence must follow the value at the edge.
  for (int after = 0; after < 2; after++) {
    bool por_at_edge = after == 1;
    env.set_rst_n(false);
    env.top->por_en = 1;
    env.por_en = true;
    env.run_cycles(3);
    to_phase(env, -half + 1);
    env.set_rst_n(true);
    env.run_cycles(2);
    to_phase(env, after ? 1 : -1);
    env.top->por_en = 0;
    uint64_t reads_before = env.fuse->reads;
    bool risen = env.wait_for([&] { return env.top->ready != 0; }, 40);
    if (por_at_edge) {
      env.check(!risen && env.fuse->reads > reads_before,
                "por_en fell just after the sampling edge: ready %d and %llu fuse reads within "
                "40 cycles, a power-on self-test expected",
                risen, static_cast<unsigned long long>(env.fuse->reads - reads_before));
    } else {
      env.check(risen && env.fuse->reads == reads_before,
                "por_en fell just before the sampling edge: ready %d and %llu fuse reads, no "
                "power-on self-test expected",
                risen, static_cast<unsigned long long>(env.fuse->reads - reads_before));
    }
  }

  // Leave with por_en low and the block ready
  env.set_rst_n(false);
  env.top->por_en = 0;
  env.por_en = false;
  env.run_cycles(2);
  env.set_rst_n(true);
  if (!env.wait_ready(40)) env.error("ready did not return after the last release");
}

// DR-11: REGACC with no idle cycles and with the minimum count

HB_TB_TEST(dr11_idle) {
  env.watchdog_cycles = 6000000;
  if (!env.power_up(false)) return;
  for (int idle : {0, hb_reg::ra_min_idle}) {
    env.tap->idle_count = idle;
    uint64_t busy_before = env.tap->busy_polls;
    int first_poll_done = 0;
    const int rounds = 60;
    for (int round = 0; round < rounds; round++) {
      // Background APB reads make TAP accesses wait behind them now and then
      if (round % 3 == 0) {
        env.apb->issue(false, hb_reg::id);
        env.apb->issue(false, hb_reg::status);
      }
      uint32_t value = static_cast<uint32_t>(env.rng());
      env.check(!env.tap->write(hb_reg::scratch, value), "TAP write failed (idle %d)", idle);
      if (env.tap->last_polls == 1) first_poll_done++;
      uint32_t got = env.tap->read(hb_reg::scratch);
      if (env.tap->last_polls == 1) first_poll_done++;
      env.check(got == value, "TAP read 0x%08x after writing 0x%08x (idle %d)", got, value, idle);
      env.run_cycles(env.rng() % 7);
    }
    env.info("DR-11: idle %d, %d of %d accesses done at the first poll, %llu busy polls", idle,
             first_poll_done, 2 * rounds,
             static_cast<unsigned long long>(env.tap->busy_polls - busy_before));
    if (idle >= hb_reg::ra_min_idle)
      env.check(first_poll_done == 2 * rounds, "with %d idle cycles every access must be done at the first poll",
                idle);
  }
}

// MEM_PORTS against the memory table and the specification's list of register files

HB_TB_TEST(mem_ports) {
  env.watchdog_cycles = 4000000;
  if (!env.power_up(false)) return;

  struct listing {
    const char* build;
    std::vector<int> mems;
  };
  const listing listings[] = {
      {"large", {3, 6, 13, 17, 27}},
      {"small", {4, 5}},
      {"large8", {3, 6}},
  };
  uint32_t listed = 0;
  bool found = false;
  for (const listing& entry : listings) {
    if (std::string(entry.build) != HB_TB_BUILD_NAME) continue;
    found = true;
    for (int mem : entry.mems) listed |= 1u << mem;
  }
  if (!env.check(found, "no list of two-port memories for build %s", HB_TB_BUILD_NAME)) return;
  uint32_t table = two_port_mask(env);
  env.check(table == listed,
            "the memory table gives two ports to 0x%08x, the specification to 0x%08x", table,
            listed);

  // Both ports read it, and neither can write it
  for (bool tap : {false, true}) {
    const char* port = tap ? "TAP" : "APB";
    bool error = false;
    uint32_t value = reg_read(env, tap, hb_reg::mem_ports, &error);
    env.check(!error, "%s read of MEM_PORTS gave an error", port);
    env.check(value == listed, "%s read of MEM_PORTS returned 0x%08x, 0x%08x expected", port,
              value, listed);
    expect_refused(env, tap, hb_reg::mem_ports, ~listed, "MEM_PORTS is read-only");
    expect_refused(env, tap, hb_reg::mem_ports, 0, "MEM_PORTS is read-only");
  }

  // The value holds while a run is busy
  int mem = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].ports == 1 &&
        (env.mems[mem].ports == 2 || env.mems[i].depth < env.mems[mem].depth))
      mem = i;
  hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
  if (!env.check(start_run(env, run_cfg, false), "CMD.START refused")) return;
  env.run_cycles(env.mems[mem].depth);
  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t busy_value = env.apb->read(hb_reg::mem_ports);
  env.check(status & hb_reg::st_busy, "STATUS 0x%08x, the run was over before MEM_PORTS was read",
            status);
  env.check(busy_value == listed, "MEM_PORTS read 0x%08x during a run, 0x%08x expected",
            busy_value, listed);
  if (wait_run_done(env, run_cycle_bound(env, run_cfg)))
    compare_results(env, predict_run(env, run_cfg), false, "run around the MEM_PORTS read");
  env.info("MEM_PORTS 0x%08x on build %s", listed, HB_TB_BUILD_NAME);
}
