// Fuse macro model
#ifndef HB_TB_FUSE_H
#define HB_TB_FUSE_H

#include <cstdint>
#include <vector>

#include "hb_tb_env.h"

class hb_tb_fuse {
 public:
  explicit hb_tb_fuse(hb_tb_env& env);

  void sample();
  void drive();

  // Test preloads. The array is never touched by a reset of the BIST domain, only here.
  void preload_record(int record, int mem, int spare, int target);
  void preload_words(int record, uint32_t even, uint32_t odd);
  void blank();
  static uint32_t payload(int mem, int spare, int target);

  // Ends a program that stuck_program left hanging, with or without blowing its bit
  void finish_stuck(bool blow);
  bool busy() const { return busy_; }

  // Weak cells of the array. A blank cell takes its pulse and drops fuse_busy in time but
  // does not blow. A late cell holds fuse_busy for late_cycles and blows when it drops.
  void blank_cell(int word, int bit) { blank_mask.at(word) |= 1u << bit; }
  void late_cell(int word, int bit) { late_mask.at(word) |= 1u << bit; }
  void clear_cells();

  struct program {
    int addr;
    int bit;
    uint64_t cycle;
  };
  struct read {
    int addr;
    uint64_t cycle;
  };

  hb_tb_env& env;
  int words;
  std::vector<uint32_t> array;

  // Program time in cycles of fuse_busy, within the 16 to 200 of the macro
  int busy_min = 16;
  int busy_max = 200;

  // Macro faults, by accepted program number (programs counts them from 1), 0 off.
  // A stuck program never drops fuse_busy, and a wrong one blows wrong_bit instead.
  uint64_t stuck_program = 0;
  uint64_t wrong_program = 0;
  int wrong_bit = 31;
  std::vector<uint32_t> blank_mask;
  std::vector<uint32_t> late_mask;
  int late_cycles = 300;

  uint64_t reads = 0;
  uint64_t programs = 0;
  uint64_t ignored_programs = 0;
  uint64_t reads_while_busy = 0;
  std::vector<program> program_log;
  std::vector<read> read_log;

 private:
  uint32_t rdata_ = 0;
  bool busy_ = false;
  bool stuck_ = false;
  int busy_left_ = 0;
  int pgm_addr_ = 0;
  int pgm_bit_ = 0;
  bool start_busy_ = false;
  bool blow_ = true;
};

#endif
