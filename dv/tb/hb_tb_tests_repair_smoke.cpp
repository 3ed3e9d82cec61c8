// Smoke check of the repair path through the top level
#include <cstdio>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_flow.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tests.h"

namespace {

int first_of_group0(hb_tb_env& env) {
  int mem = 0;
  while (mem < env.nmem && env.mems[mem].group != 0) mem++;
  return mem;
}

void inject_stuck_cell(hb_tb_env& env, int mem) {
  hb_fault fault;
  fault.kind = hb_fault_kind::stuck_at;
  fault.victim.row = 1;
  fault.victim.col = 0;
  fault.value = 1;
  fault.label = "stuck-at-1 at row 1, column 0";
  env.srams[mem]->mem.inject(fault);
}

}  // namespace

// One stuck cell in the first memory of group 0, found by a run with analysis and repair
// passes, repaired through the table and the chain, and clean on its retest
HB_TB_TEST(repair_smoke) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(true)) return;
  uint32_t fuse_status = env.apb->read(hb_reg::fuse_status);
  env.check(fuse_status & 2u, "FUSE_STATUS 0x%08x after power-on, LOADED expected", fuse_status);

  int mem = first_of_group0(env);
  inject_stuck_cell(env, mem);
  uint64_t updates = env.srams[mem]->updates;

  hb_run_cfg run_cfg = march_cfg(env, 1u, 1u << mem);
  run_cfg.bira_en = true;
  run_cfg.repair_en = true;
  if (!start_run(env, run_cfg, false)) {
    env.error("CMD.START with BIRA_EN and REPAIR_EN refused after power-on");
    return;
  }
  if (!wait_run_done(env, 40 * run_cycle_bound(env, run_cfg))) return;

  uint32_t bit = 1u << mem;
  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t err = env.apb->read(hb_reg::err);
  env.check((status & hb_reg::st_done) && (status & hb_reg::st_pass),
            "STATUS 0x%08x, DONE and PASS expected after the repair", status);
  env.check(env.apb->read(hb_reg::mem_fail) == bit, "MEM_FAIL only memory %d expected", mem);
  env.check(env.apb->read(hb_reg::mem_done) == bit, "MEM_DONE only memory %d expected", mem);
  env.check(env.apb->read(hb_reg::mem_repaired) == bit, "MEM_REPAIRED only memory %d expected",
            mem);
  env.check(env.apb->read(hb_reg::mem_unrep) == 0, "MEM_UNREP should be clear");
  env.check((err & 0x1C0u) == 0, "ERR 0x%08x has FUSE, REPAIR or UNREP", err);

  int soft = 0;
  int spares = env.build.spare_rows + env.build.spare_cols;
  for (int spare = 0; spare < spares; spare++) {
    uint32_t entry = env.apb->read(hb_reg::repair + 16 * mem + 4 * spare);
    if ((entry >> 16 & 1) && !(entry >> 17 & 1)) soft++;
  }
  env.check(soft >= 1, "memory %d has no soft REPAIR entry after the run", mem);
  env.check(env.srams[mem]->updates > updates && env.srams[mem]->mem.repair_bits() != 0,
            "memory %d: its repair register was not updated with the new entry", mem);
  env.info("repair smoke: memory %d repaired with %d soft entries", mem, soft);
}

// The same stuck cell repaired by the power-on sequence with por_repair_en
HB_TB_TEST(repair_smoke_por) {
  env.watchdog_cycles = 20000000;
  int mem = first_of_group0(env);
  inject_stuck_cell(env, mem);
  if (!env.power_up(true, true)) return;
  uint32_t bit = 1u << mem;
  uint32_t status = env.apb->read(hb_reg::status);
  env.check(env.top->ready_pass && (status & hb_reg::st_ready_pass),
            "ready_pass %d, STATUS 0x%08x: the repaired memory should pass", env.top->ready_pass,
            status);
  env.check(env.apb->read(hb_reg::mem_fail) == bit, "power-on MEM_FAIL only memory %d expected",
            mem);
  env.check(env.apb->read(hb_reg::mem_repaired) == bit,
            "power-on MEM_REPAIRED only memory %d expected", mem);
  env.check(env.apb->read(hb_reg::mem_unrep) == 0, "power-on MEM_UNREP should be clear");
  env.check(env.srams[mem]->mem.repair_bits() != 0, "memory %d: repair register still empty",
            mem);
}

// The repair of one stuck cell appended to the fuses, then loaded and broadcast by the next
// power-on, so that the power-on self-test passes without a repair pass of its own
HB_TB_TEST(repair_smoke_fuse) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(true)) return;
  int mem = first_of_group0(env);
  inject_stuck_cell(env, mem);
  hb_run_cfg run_cfg = march_cfg(env, 1u, 1u << mem);
  run_cfg.bira_en = true;
  run_cfg.repair_en = true;
  if (!start_run(env, run_cfg, false)) {
    env.error("CMD.START with BIRA_EN and REPAIR_EN refused after power-on");
    return;
  }
  if (!wait_run_done(env, 40 * run_cycle_bound(env, run_cfg))) return;
  env.check(env.apb->read(hb_reg::mem_repaired) == 1u << mem, "memory %d not repaired", mem);

  int spares = env.build.spare_rows + env.build.spare_cols;
  std::vector<uint32_t> entries;
  for (int spare = 0; spare < spares; spare++)
    entries.push_back(env.apb->read(hb_reg::repair + 16 * mem + 4 * spare));

  // Append, then wait for FUSE_STATUS.BUSY to fall
  if (reg_write(env, false, hb_reg::cmd, hb_reg::cmd_fuse_append)) {
    env.error("CMD.FUSE_APPEND refused with the fuses loaded and the engine free");
    return;
  }
  uint32_t fuse_status = 1;
  for (int poll = 0; poll < 400 && (fuse_status & 1u); poll++) {
    env.run_cycles(500);
    fuse_status = env.apb->read(hb_reg::fuse_status);
  }
  int soft = 0;
  for (uint32_t entry : entries)
    if ((entry >> 16 & 1) && !(entry >> 17 & 1)) soft++;
  uint32_t err = env.apb->read(hb_reg::err);
  env.check(!(fuse_status & 1u) && (fuse_status >> 8 & 0xFF) == static_cast<uint32_t>(soft),
            "FUSE_STATUS 0x%08x after the append, %d used records expected", fuse_status, soft);
  env.check(!(err & 0x40u), "ERR 0x%08x: ERR.FUSE after the append", err);
  for (int spare = 0; spare < spares; spare++) {
    uint32_t entry = env.apb->read(hb_reg::repair + 16 * mem + 4 * spare);
    uint32_t expected = entries[spare] | ((entries[spare] >> 16 & 1) << 17);
    env.check(entry == expected, "REPAIR[%d][%d] 0x%08x after the append, 0x%08x expected", mem,
              spare, entry, expected);
  }

  // The next power-on loads the record and the self-test passes
  if (!env.power_up(true)) return;
  uint32_t status = env.apb->read(hb_reg::status);
  fuse_status = env.apb->read(hb_reg::fuse_status);
  env.check(env.top->ready_pass && (status & hb_reg::st_ready_pass),
            "ready_pass %d, STATUS 0x%08x: the fused repair should make memory %d pass",
            env.top->ready_pass, status, mem);
  env.check(env.apb->read(hb_reg::mem_fail) == 0, "power-on MEM_FAIL should be clear");
  env.check((fuse_status & 2u) && (fuse_status >> 8 & 0xFF) == static_cast<uint32_t>(soft) &&
                (fuse_status >> 16 & 0xFF) == 0,
            "FUSE_STATUS 0x%08x after the second power-on", fuse_status);
  for (int spare = 0; spare < spares; spare++) {
    uint32_t entry = env.apb->read(hb_reg::repair + 16 * mem + 4 * spare);
    uint32_t expected = entries[spare] | ((entries[spare] >> 16 & 1) << 17);
    env.check(entry == expected, "REPAIR[%d][%d] 0x%08x after the load, 0x%08x expected", mem,
              spare, entry, expected);
  }
}
