// SRAM pin model, repair port and functional-mode checker of one memory or register file
#ifndef HB_TB_SRAM_H
#define HB_TB_SRAM_H

#include <cstdint>
#include <memory>
#include <vector>

#include "hb_mem_model.h"
#include "hb_tb_env.h"

class hb_tb_sram {
 public:
  hb_tb_sram(hb_tb_env& env, int index);

  void sample();
  void drive();
  void power_on_reset();

  // The prediction of a run starts from the memory as the block finds it, so an armed
  // snapshot is taken when the window opens, or at the release of rst_n for power-on
  void arm_snapshot();
  void take_snapshot();
  bool snapshot_armed() const { return snapshot_armed_; }
  const hb_mem_model* snapshot() const { return snapshot_.get(); }
  uint64_t snapshot_cycle = 0;

  hb_tb_env& env;
  int index;
  const hb_mem_cfg& cfg;
  bool two_port;
  hb_mem_model mem;

  // Window flag as the protocol defines it, rebuilt from own_req and own_gnt
  bool window = false;
  uint64_t window_edge = 0;
  uint64_t windows = 0;

  // Operation counts. On a two-port memory every read is on the read port and every write
  // on the write port, and the dual counts are the cycles with both ports active.
  uint64_t test_reads = 0;
  uint64_t test_writes = 0;
  uint64_t test_dual = 0;
  uint64_t fn_reads = 0;
  uint64_t fn_writes = 0;
  uint64_t fn_dual = 0;
  uint64_t first_test_op_cycle = 0;
  uint64_t last_test_op_cycle = 0;
  uint64_t mode_violations = 0;
  uint64_t range_errors = 0;
  uint64_t port_conflicts = 0;

  // Every test access while trace_ops is set, with the read data as the block receives it.
  // A dual cycle gives its read and then its write, both with the same edge.
  struct traced_op {
    uint64_t edge;
    bool write;
    uint32_t addr;
    hb_word data;
    hb_word mask;
  };
  bool trace_ops = false;
  std::vector<traced_op> ops;

  // Corrupts the data of test read number corrupt_read (1 is the first) and of the
  // corrupt_count - 1 reads after it, 0 off
  uint64_t corrupt_read = 0;
  uint64_t corrupt_count = 1;
  hb_word corrupt_bits;

  // Repair port. corrupt_shift_bit inverts every bit that moves into that position of
  // the shift register, and corrupt_update_bit inverts that bit on its way from the shift
  // register into the repair register; -1 is off.
  std::vector<uint8_t> shift;
  uint64_t shifts = 0;
  uint64_t updates = 0;
  uint64_t captures = 0;
  int corrupt_shift_bit = -1;
  int corrupt_update_bit = -1;
  std::vector<uint64_t> update_values;
  std::vector<uint64_t> update_cycles;

 private:
  bool copy_of_functional() const;
  void perform(bool test_mode);
  hb_word cycle(bool read, uint32_t addr, bool write, uint32_t waddr, const hb_word& data,
                const hb_word& mask);

  bool snapshot_armed_ = false;
  std::unique_ptr<hb_mem_model> snapshot_;

  hb_word rdata_;
  bool pipe_valid_ = false;
  hb_word pipe_;
};

#endif
