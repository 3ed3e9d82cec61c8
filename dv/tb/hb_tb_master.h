// Functional master of one memory or register file, following the ownership protocol
#ifndef HB_TB_MASTER_H
#define HB_TB_MASTER_H

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "hb_mem_model.h"
#include "hb_tb_env.h"

class hb_tb_master {
 public:
  hb_tb_master(hb_tb_env& env, int index);

  enum class state { own, draining, granted, releasing, lingering };

  void sample();
  void drive();
  void forget();

  hb_tb_env& env;
  int index;
  const hb_mem_cfg& cfg;

  // Traffic settings
  bool traffic = true;
  int access_percent = 40;
  int grant_delay_min = 0;
  int grant_delay_max = 6;
  // Drops the grant this many cycles into a window to ask for early release, 0 never
  uint64_t release_after = 0;
  // Drops the grant in the first cycle of a window in which this returns true, for a
  // release at a chosen operation of the block
  std::function<bool()> release_when;
  // Keeps the grant up this many cycles after own_req falls, as a slow owner may. The
  // owner already drives its own accesses while the old grant is still high.
  uint64_t stale_grant = 0;

  state mode = state::own;
  uint64_t windows = 0;
  uint64_t intact_windows = 0;
  uint64_t lost_windows = 0;
  uint64_t releases_asked = 0;
  uint64_t checked_reads = 0;
  uint64_t data_errors = 0;
  uint64_t last_intact_cycle = 0;
  bool last_intact = false;
  uint64_t stale_grants = 0;

  // Accesses driven, and the cycles that drove both ports of a register file. The driving
  // flags give the access on the pins now, which the memory samples at the next clk edge.
  uint64_t reads_issued = 0;
  uint64_t writes_issued = 0;
  uint64_t dual_issued = 0;
  bool driving_read = false;
  bool driving_write = false;

 private:
  struct pending_read {
    uint32_t addr;
    int64_t due;
    hb_word expect;
    hb_word known;
  };
  struct shadow_word {
    hb_word value;
    hb_word known;
    uint64_t epoch = 0;
  };

  void drive_idle();
  void issue();
  void issue_two_port();
  uint32_t pick_address();
  void drive_write(uint32_t addr);
  void drive_junk_write_data();
  void expect_read(uint32_t addr);
  shadow_word& shadow(uint32_t addr);
  void clear_shadow() { shadow_epoch_++; }

  bool req_ = false;
  bool req_prev_ = false;
  bool gnt_ = false;
  int grant_wait_ = 0;
  uint64_t granted_cycles_ = 0;
  uint64_t linger_left_ = 0;
  bool two_port_;
  std::deque<pending_read> reads_;
  // One word per address. A clear moves to a new epoch instead of touching every word,
  // because it runs on every cycle of a power-on reset.
  std::vector<shadow_word> shadow_;
  uint64_t shadow_epoch_ = 1;
  std::vector<uint32_t> hot_;
  hb_word width_mask_;
};

#endif
