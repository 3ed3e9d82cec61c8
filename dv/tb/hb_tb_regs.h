// Register map of interface.rst as the testbench sees it
#ifndef HB_TB_REGS_H
#define HB_TB_REGS_H

#include <cstdint>

#include "hb_cfg_types.h"

namespace hb_reg {

constexpr uint32_t id = 0x000;
constexpr uint32_t build = 0x004;
constexpr uint32_t cmd = 0x008;
constexpr uint32_t run_cfg = 0x00C;
constexpr uint32_t group_en = 0x010;
constexpr uint32_t mem_en = 0x014;
constexpr uint32_t budget = 0x018;
constexpr uint32_t wdog = 0x01C;
constexpr uint32_t status = 0x020;
constexpr uint32_t err = 0x024;
constexpr uint32_t mem_done = 0x028;
constexpr uint32_t mem_fail = 0x02C;
constexpr uint32_t mem_skip = 0x030;
constexpr uint32_t mem_unrep = 0x034;
constexpr uint32_t mem_repaired = 0x038;
constexpr uint32_t irq_en = 0x03C;
constexpr uint32_t err_info = 0x040;
constexpr uint32_t scratch = 0x044;
constexpr uint32_t mem_ports = 0x048;
constexpr uint32_t log_status = 0x050;
constexpr uint32_t log_free = 0x054;
constexpr uint32_t fuse_status = 0x060;
constexpr uint32_t safe_ctrl = 0x070;
constexpr uint32_t safe_period = 0x074;
constexpr uint32_t safe_mask = 0x078;
constexpr uint32_t safe_gnt_to = 0x07C;
constexpr uint32_t safe_status = 0x080;
constexpr uint32_t safe_failed = 0x084;
constexpr uint32_t safe_skipped = 0x088;
constexpr uint32_t mem_stat = 0x100;
constexpr uint32_t repair = 0x200;
constexpr uint32_t prog = 0x400;
constexpr uint32_t param = 0x600;
constexpr uint32_t log = 0x800;
constexpr uint32_t spare = 0xC00;

constexpr uint32_t cmd_start = 1u << 0;
constexpr uint32_t cmd_abort = 1u << 1;
constexpr uint32_t cmd_fuse_append = 1u << 4;
constexpr uint32_t cmd_repair_apply = 1u << 5;

constexpr uint32_t st_busy = 1u << 0;
constexpr uint32_t st_done = 1u << 1;
constexpr uint32_t st_pass = 1u << 2;
constexpr uint32_t st_aborted = 1u << 3;
constexpr uint32_t st_ready = 1u << 4;
constexpr uint32_t st_ready_pass = 1u << 5;
constexpr uint32_t st_por_ran = 1u << 6;
constexpr uint32_t st_log_wait = 1u << 7;
constexpr int st_owner_lsb = 8;
constexpr int st_elem_lsb = 16;

constexpr int st_elem_width = 6;

constexpr uint32_t irq_done = 1u << 0;
constexpr uint32_t irq_log = 1u << 1;
constexpr uint32_t irq_safe = 1u << 2;

constexpr uint32_t err_prog = 1u << 0;
constexpr uint32_t err_wdog = 1u << 1;
constexpr uint32_t err_budget = 1u << 2;
constexpr uint32_t err_port = 1u << 4;
constexpr uint32_t err_release = 1u << 5;
constexpr uint32_t err_fuse = 1u << 6;
constexpr uint32_t err_repair = 1u << 7;
constexpr uint32_t err_unrep = 1u << 8;
constexpr uint32_t err_log = 1u << 10;
constexpr uint32_t err_all = 0x7FF;

constexpr int ms_fail = 16;
constexpr int ms_done = 17;
constexpr int ms_skip = 18;
constexpr int ms_unrep = 19;
constexpr int ms_repaired = 20;

// LOG_STATUS and the words of a log slot
constexpr uint32_t log_count_mask = 0x3F;
constexpr int log_next_lsb = 8;
constexpr int log_slot_bytes = 32;
constexpr int log_words = 8;
constexpr int log_seq_lsb = 0;
constexpr int log_mem_lsb = 8;
constexpr int log_elem_lsb = 16;
constexpr int log_op_lsb = 24;
constexpr uint32_t log_valid = 1u << 31;
constexpr int log_iter_lsb = 16;

// FUSE_STATUS, REPAIR and SPARE
constexpr uint32_t fs_busy = 1u << 0;
constexpr uint32_t fs_loaded = 1u << 1;
constexpr int fs_used_lsb = 8;
constexpr int fs_bad_lsb = 16;
constexpr uint32_t rep_valid = 1u << 16;
constexpr uint32_t rep_fused = 1u << 17;
constexpr uint32_t spare_pos_mask = 0x1FFF;
constexpr uint32_t spare_tested = 1u << 13;
constexpr int spare_pos1_lsb = 16;
constexpr int spare_count_lsb = 29;
constexpr uint32_t spare_more = 1u << 31;

constexpr uint32_t ir_idcode = 0x1;
constexpr uint32_t ir_regacc = 0x8;
constexpr uint32_t ir_bypass = 0xF;
constexpr uint32_t ir_capture = 0x5;
constexpr int ir_width = 4;
constexpr uint32_t idcode = 0x1B157A5B;
constexpr int ra_width = 44;
constexpr int ra_min_idle = 4;

enum class access { none, ro, rw, wo, w1c, w1p };

struct info {
  access kind = access::none;
  uint32_t reset = 0;
  uint32_t writable = 0;
  const char* name = "unmapped";
  int index = -1;
};

inline uint32_t mem_mask(int count) { return count >= 32 ? 0xFFFFFFFFu : ((1u << count) - 1); }

// What the specification says about one word address
inline info lookup(uint32_t addr, const hb_build_cfg& b) {
  info r;
  uint32_t all_mems = mem_mask(b.nmem);
  auto set = [&](access kind, uint32_t reset, uint32_t writable, const char* name) {
    r.kind = kind;
    r.reset = reset;
    r.writable = writable;
    r.name = name;
  };
  int spares = b.spare_rows + b.spare_cols;
  if (addr >= mem_stat && addr < mem_stat + 4u * b.nmem) {
    set(access::ro, 0, 0, "MEM_STAT");
    r.index = (addr - mem_stat) / 4;
    return r;
  }
  if (addr >= repair && addr < repair + 16u * b.nmem) {
    int spare = ((addr - repair) % 16) / 4;
    if (spare < spares) set(access::ro, 0, 0, "REPAIR");
    r.index = (addr - repair) / 16;
    return r;
  }
  if (addr >= spare && addr < spare + 16u * b.nmem) {
    int spare_index = ((addr - spare) % 16) / 4;
    if (spare_index < spares) set(access::ro, 0, 0, "SPARE");
    r.index = (addr - spare) / 16;
    return r;
  }
  if (addr >= prog && addr < prog + 8u * 64) {
    set(access::rw, 0, 0xFFFFFFFFu, "PROG");
    r.index = (addr - prog) / 8;
    return r;
  }
  if (addr >= param && addr < param + 4u * 16) {
    int entry = (addr - param) / 4;
    uint32_t resets[3] = {0, 16, 1024};
    if (entry == 0)
      set(access::ro, 0, 0, "PARAM");
    else
      set(access::rw, entry < 3 ? resets[entry] : 0, 0xFFFFFFFFu, "PARAM");
    r.index = entry;
    return r;
  }
  if (addr >= log && addr < log + log_slot_bytes * static_cast<uint32_t>(b.log_depth)) {
    set(access::ro, 0, 0, "LOG");
    r.index = (addr - log) / log_slot_bytes;
    return r;
  }
  uint32_t build_value = (b.nmem & 0x3F) | ((b.ngrp - 1) << 8) | (b.spare_rows << 12) |
                         (b.spare_cols << 16) | ((b.log_depth - 1) << 18);
  switch (addr) {
    case id: set(access::ro, 0x48420001u | (b.build_id << 8), 0, "ID"); break;
    case build: set(access::ro, build_value, 0, "BUILD"); break;
    case cmd: set(access::w1p, 0, 0, "CMD"); break;
    case run_cfg: set(access::rw, 0x4, 0x00073F1F, "RUN_CFG"); break;
    case group_en: set(access::rw, mem_mask(b.ngrp), mem_mask(b.ngrp), "GROUP_EN"); break;
    case mem_en: set(access::rw, all_mems, all_mems, "MEM_EN"); break;
    case budget: set(access::rw, 0xFFFF, 0xFFFF, "BUDGET"); break;
    case wdog: set(access::rw, 0x10000, 0xFFFFFFFFu, "WDOG"); break;
    case status: set(access::ro, 0, 0, "STATUS"); break;
    case err: set(access::w1c, 0, 0, "ERR"); break;
    case mem_done: set(access::ro, 0, 0, "MEM_DONE"); break;
    case mem_fail: set(access::ro, 0, 0, "MEM_FAIL"); break;
    case mem_skip: set(access::ro, 0, 0, "MEM_SKIP"); break;
    case mem_unrep: set(access::ro, 0, 0, "MEM_UNREP"); break;
    case mem_repaired: set(access::ro, 0, 0, "MEM_REPAIRED"); break;
    case irq_en: set(access::rw, 0, irq_done | irq_log | irq_safe, "IRQ_EN"); break;
    case err_info: set(access::ro, 0, 0, "ERR_INFO"); break;
    case scratch: set(access::rw, 0, 0xFFFFFFFFu, "SCRATCH"); break;
    // The value comes from the memory table, which the build record does not hold
    case mem_ports: set(access::ro, 0, 0, "MEM_PORTS"); break;
    case log_status: set(access::ro, 0, 0, "LOG_STATUS"); break;
    case log_free: set(access::wo, 0, 0, "LOG_FREE"); break;
    case fuse_status: set(access::ro, 0, 0, "FUSE_STATUS"); break;
    case safe_ctrl: set(access::rw, 0, 0x7F03, "SAFE_CTRL"); break;
    case safe_period: set(access::rw, 0x00100000, 0xFFFFFFFFu, "SAFE_PERIOD"); break;
    case safe_mask: set(access::rw, 0, all_mems, "SAFE_MASK"); break;
    case safe_gnt_to: set(access::rw, 0x1000, 0xFFFF, "SAFE_GNT_TO"); break;
    case safe_status: set(access::ro, 0, 0, "SAFE_STATUS"); break;
    case safe_failed: set(access::w1c, 0, 0, "SAFE_FAILED"); break;
    case safe_skipped: set(access::w1c, 0, 0, "SAFE_SKIPPED"); break;
    default: break;
  }
  return r;
}

}  // namespace hb_reg

#endif
