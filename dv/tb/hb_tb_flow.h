// Run helpers shared by the top-level tests
#ifndef HB_TB_FLOW_H
#define HB_TB_FLOW_H

#include <cstdint>
#include <memory>
#include <vector>

#include "hb_ref_model.h"
#include "hb_tb_env.h"

uint32_t reg_read(hb_tb_env& env, bool via_tap, uint32_t addr, bool* error = nullptr);
bool reg_write(hb_tb_env& env, bool via_tap, uint32_t addr, uint32_t data);

hb_run_cfg march_cfg(hb_tb_env& env, uint32_t group_en, uint32_t mem_en);
uint32_t groups_of(hb_tb_env& env, uint32_t mem_mask);

// Prediction of the last run, from the snapshots taken as each window opened. Functional
// masters keep writing until they grant, so a copy taken before the start is too early.
// A program, where given, is loaded into the model's program store first.
void arm_snapshots(hb_tb_env& env);
hb_run_result predict_run(hb_tb_env& env, const hb_run_cfg& run_cfg,
                          const std::vector<uint64_t>& program = {});

// Prediction from the memories as they are now, for results that do not depend on the
// contents (sessions, slots, MEM_DONE)
hb_run_result predict_now(hb_tb_env& env, const hb_run_cfg& run_cfg);
uint64_t run_cycle_bound(hb_tb_env& env, const hb_run_cfg& run_cfg);

// Arms the snapshots, programs the run registers and writes CMD.START, true when accepted
bool start_run(hb_tb_env& env, const hb_run_cfg& run_cfg, bool via_tap);
bool wait_run_done(hb_tb_env& env, uint64_t max_cycles, bool via_tap = false);

// Compares STATUS, ERR and the per-memory results with the prediction
int compare_results(hb_tb_env& env, const hb_run_result& expected, bool via_tap,
                    const char* label);

// One March C- run with its own prediction and comparison
int march_and_compare(hb_tb_env& env, const hb_run_cfg& run_cfg, bool start_via_tap,
                      bool read_via_tap, const char* label);

// Test accesses at a memory's pins. reads are on the read port and writes on the write port
// of a two-port memory, and dual counts the cycles that used both.
struct hb_port_counts {
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t dual = 0;
};

std::vector<hb_port_counts> port_counts(hb_tb_env& env);

// The accesses of every memory in a run from the model's operation streams. A pair counts
// its secondary access, and a dual cycle, only where the model says the access happens.
std::vector<hb_port_counts> expected_port_counts(hb_tb_env& env, const hb_run_cfg& run_cfg);

// Accesses since before against the model, errors counted
int check_port_counts(hb_tb_env& env, const hb_run_cfg& run_cfg,
                      const std::vector<hb_port_counts>& before, const char* label);

// Memories that the table gives two ports
uint32_t two_port_mask(hb_tb_env& env);

// Cycles from the first access cycle of a CMD.START write at the APB to the rise of irq
class hb_run_timer {
 public:
  explicit hb_run_timer(hb_tb_env& env);
  void arm();
  bool wait(uint64_t max_cycles);
  uint64_t cycles() const { return state_->irq_edge - state_->start_edge; }

 private:
  struct edges {
    bool armed = false;
    uint64_t start_edge = 0;
    uint64_t irq_edge = 0;
  };
  hb_tb_env& env_;
  std::shared_ptr<edges> state_;
};

std::vector<hb_fault> campaign_faults(hb_tb_env& env, int mem);
void clear_faults(hb_tb_env& env);

#endif
