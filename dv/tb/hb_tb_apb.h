// APB4 requester with random idle cycles
#ifndef HB_TB_APB_H
#define HB_TB_APB_H

#include <cstdint>
#include <deque>
#include <memory>

#include "hb_tb_env.h"

struct hb_apb_xfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  bool done = false;
  bool slverr = false;
  bool dropped = false;
  uint32_t rdata = 0;
  int waits = 0;
  uint64_t setup_pclk = 0;
  uint64_t setup_ps = 0;
  uint64_t done_ps = 0;
  bool bist_reset_seen = false;
};

class hb_tb_apb {
 public:
  explicit hb_tb_apb(hb_tb_env& env);

  void sample();
  void drive();
  void reset();
  void hold(int cycles) { idle_left_ = cycles; }
  // No setup phase starts at a pclk edge before time_ps
  void hold_until(uint64_t time_ps) { not_before_ps_ = time_ps; }

  std::shared_ptr<hb_apb_xfer> issue(bool write, uint32_t addr, uint32_t data = 0,
                                     uint8_t strb = 0xF);
  bool wait(const std::shared_ptr<hb_apb_xfer>& xfer, uint64_t max_cycles = 4000);
  uint32_t read(uint32_t addr, bool* slverr = nullptr);
  bool write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  bool idle() const { return !current_ && queue_.empty(); }
  std::shared_ptr<hb_apb_xfer> current() const { return current_; }
  bool in_access() const { return phase_ == phase::access; }

  hb_tb_env& env;
  int max_idle = 3;
  int wait_limit = 64;
  bool check_waits = true;
  uint64_t transfers = 0;

 private:
  enum class phase { idle, setup, access, finished };

  phase phase_ = phase::idle;
  int idle_left_ = 0;
  uint64_t not_before_ps_ = 0;
  std::shared_ptr<hb_apb_xfer> current_;
  std::deque<std::shared_ptr<hb_apb_xfer>> queue_;
};

#endif
