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

  // Writes a well-formed two-word record k, as a test preload
  void preload_record(int record, int mem, int spare, int target);

  hb_tb_env& env;
  int words;
  std::vector<uint32_t> array;
  uint64_t reads = 0;
  uint64_t programs = 0;
  uint64_t ignored_programs = 0;

  // Programming time of one bit in cycles, within the specified 16 to 200
  int busy_min = 16;
  int busy_max = 200;

 private:
  uint32_t rdata_ = 0;
  bool busy_ = false;
  int busy_left_ = 0;
  int pgm_addr_ = 0;
  int pgm_bit_ = 0;
  bool start_busy_ = false;
};

#endif
