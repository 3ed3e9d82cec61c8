// One-time-programmable fuse array behind the fuse pins
#include "hb_tb_fuse.h"

#include "hb_tb_bits.h"

hb_tb_fuse::hb_tb_fuse(hb_tb_env& env_ref)
    : env(env_ref),
      words(env_ref.build.fuse_words),
      array(env_ref.build.fuse_words, 0),
      blank_mask(env_ref.build.fuse_words, 0),
      late_mask(env_ref.build.fuse_words, 0) {}

uint32_t hb_tb_fuse::payload(int mem, int spare, int target) {
  return (mem & 0x1F) | ((spare & 0x3) << 5) | ((target & 0x1FFF) << 7);
}

void hb_tb_fuse::preload_record(int record, int mem, int spare, int target) {
  uint32_t value = payload(mem, spare, target);
  preload_words(record, value, (~value & 0xFFFFF) | (3u << 30));
}

void hb_tb_fuse::preload_words(int record, uint32_t even, uint32_t odd) {
  array.at(2 * record) = even;
  array.at(2 * record + 1) = odd;
}

void hb_tb_fuse::blank() {
  for (auto& word : array) word = 0;
}

void hb_tb_fuse::clear_cells() {
  for (auto& mask : blank_mask) mask = 0;
  for (auto& mask : late_mask) mask = 0;
}

void hb_tb_fuse::finish_stuck(bool blow) {
  if (!stuck_) return;
  if (blow) array[pgm_addr_] |= 1u << pgm_bit_;
  stuck_ = false;
  busy_ = false;
}

void hb_tb_fuse::sample() {
  const Vhb_top& top = *env.top;
  int addr = static_cast<int>(top.fuse_addr);
  start_busy_ = false;
  if (top.fuse_rd && top.fuse_pgm) env.error("fuse_rd and fuse_pgm are high together");
  if (top.fuse_rd) {
    if (addr >= words)
      env.error("fuse read at word %d, the macro has %d", addr, words);
    else
      rdata_ = array[addr];
    reads++;
    if (busy_) reads_while_busy++;
    read_log.push_back({addr, env.clk_cycles});
  }

  // A program while busy is ignored, as the macro does
  if (top.fuse_pgm) {
    if (busy_) {
      ignored_programs++;
    } else if (addr >= words) {
      env.error("fuse program at word %d, the macro has %d", addr, words);
    } else {
      programs++;
      pgm_addr_ = addr;
      pgm_bit_ = top.fuse_pgm_bit & 31;
      if (programs == wrong_program) pgm_bit_ = wrong_bit & 31;
      start_busy_ = true;
      program_log.push_back({addr, static_cast<int>(top.fuse_pgm_bit & 31), env.clk_cycles});
    }
  }

  if (busy_ && !stuck_ && --busy_left_ <= 0) {
    if (blow_) array[pgm_addr_] |= 1u << pgm_bit_;
    busy_ = false;
  }
}

void hb_tb_fuse::drive() {
  Vhb_top& top = *env.top;
  if (start_busy_) {
    busy_ = true;
    stuck_ = programs == stuck_program;
    int span = busy_max > busy_min ? busy_max - busy_min + 1 : 1;
    busy_left_ = busy_min + static_cast<int>(env.rng() % span);
    uint32_t cell = 1u << pgm_bit_;
    blow_ = !(blank_mask[pgm_addr_] & cell);
    if (late_mask[pgm_addr_] & cell) busy_left_ = late_cycles;
  }
  top.fuse_busy = busy_;
  top.fuse_rdata = rdata_;
}
