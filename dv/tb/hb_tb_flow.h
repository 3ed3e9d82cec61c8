// Run helpers shared by the top-level tests
#ifndef HB_TB_FLOW_H
#define HB_TB_FLOW_H

#include <cstdint>
#include <vector>

#include "hb_ref_model.h"
#include "hb_tb_env.h"

uint32_t reg_read(hb_tb_env& env, bool via_tap, uint32_t addr, bool* error = nullptr);
bool reg_write(hb_tb_env& env, bool via_tap, uint32_t addr, uint32_t data);

hb_run_cfg march_cfg(hb_tb_env& env, uint32_t group_en, uint32_t mem_en);
uint32_t groups_of(hb_tb_env& env, uint32_t mem_mask);

// Prediction of the last run, from the snapshots taken as each window opened. Functional
// masters keep writing until they grant, so a copy taken before the start is too early.
void arm_snapshots(hb_tb_env& env);
hb_run_result predict_run(hb_tb_env& env, const hb_run_cfg& run_cfg);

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

std::vector<hb_fault> campaign_faults(hb_tb_env& env, int mem);
void clear_faults(hb_tb_env& env);

#endif
