// IEEE 1149.1 driver and register access through REGACC
#ifndef HB_TB_TAP_H
#define HB_TB_TAP_H

#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "hb_tb_env.h"

enum class hb_tap_state {
  reset,
  idle,
  select_dr,
  capture_dr,
  shift_dr,
  exit1_dr,
  pause_dr,
  exit2_dr,
  update_dr,
  select_ir,
  capture_ir,
  shift_ir,
  exit1_ir,
  pause_ir,
  exit2_ir,
  update_ir,
};

hb_tap_state hb_tap_next(hb_tap_state state, bool tms);

struct hb_tap_bit {
  uint8_t tms;
  uint8_t tdi;
  uint8_t capture;
};

struct hb_tap_op {
  std::vector<hb_tap_bit> bits;
  std::vector<uint8_t> captured;
  size_t position = 0;
  bool done = false;
  bool aborted = false;
  bool ir = false;
  // Rising tck edge that entered Update-DR, 0 for an operation that ends elsewhere
  uint64_t update_ps = 0;
};

struct hb_regacc_status {
  uint32_t data = 0;
  bool done = false;
  bool busy = false;
  bool refused = false;
  bool error = false;
  bool not_ready = false;
  uint32_t upper = 0;
};

class hb_tb_tap {
 public:
  explicit hb_tb_tap(hb_tb_env& env);

  void rise_sample();
  void fall_drive();
  void reset();

  // Raw scans, queued behind each other
  std::shared_ptr<hb_tap_op> queue_reset();
  std::shared_ptr<hb_tap_op> queue_ir(uint32_t value);
  std::shared_ptr<hb_tap_op> queue_dr(const std::vector<uint8_t>& bits);
  std::shared_ptr<hb_tap_op> queue_idle(int cycles);
  bool wait(const std::shared_ptr<hb_tap_op>& op, uint64_t max_tck = 20000);

  // Blocking helpers
  uint32_t ir_scan(uint32_t value);
  std::vector<uint8_t> dr_scan(const std::vector<uint8_t>& bits, int idle_after);
  uint32_t read_idcode();
  hb_regacc_status regacc_scan(bool go, bool write, uint32_t addr, uint32_t data,
                               int idle_after);
  uint32_t read(uint32_t addr, bool* error = nullptr);
  bool write(uint32_t addr, uint32_t data);
  hb_regacc_status access(bool write, uint32_t addr, uint32_t data);

  static std::vector<uint8_t> regacc_bits(bool go, bool write, uint32_t addr, uint32_t data);
  static hb_regacc_status decode(const std::vector<uint8_t>& bits);

  hb_tb_env& env;
  hb_tap_state state = hb_tap_state::reset;
  uint32_t current_ir = 1;
  int idle_count = 4;
  int poll_limit = 64;
  // A poll after at least HB_RA_MIN_IDLE idle cycles must find the access done
  bool strict_idle = true;
  int last_polls = 0;
  uint64_t last_update_ps = 0;
  uint64_t accesses = 0;
  uint64_t busy_polls = 0;

 private:
  hb_tap_state planned_ = hb_tap_state::reset;
  std::deque<std::shared_ptr<hb_tap_op>> queue_;
  std::shared_ptr<hb_tap_op> presented_;
  size_t presented_index_ = 0;
  void append(const std::shared_ptr<hb_tap_op>& op);
  void move_to_scan_start(std::vector<hb_tap_bit>& bits);
};

#endif
