// Built-in algorithms and random user programs checked against the reference model
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_flow.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tests.h"

namespace {

// Parameter entries of the random programs
constexpr int pause_entries[] = {1, 2, 3, 4};
constexpr uint32_t pause_values[] = {0, 40, 300, 2500};
constexpr int hammer_entries[] = {5, 6, 7, 8};
constexpr uint32_t hammer_values[] = {0, 2, 3, 5};
constexpr int count_entries[] = {9, 10, 11, 12, 13};
constexpr uint32_t count_values[] = {0, 1, 2, 3, 2};
constexpr int bound_rows = 14;
constexpr int bound_wbg = 15;

constexpr int kind_write = 0;
constexpr int kind_read = 1;
constexpr int kind_rwc = 2;
constexpr int kind_pair = 3;

// Unmodeled cycles allowed per executed element when judging a retention fault
constexpr uint64_t element_overhead = 64;

struct tally {
  int runs = 0;
  int memories = 0;
  int mismatches = 0;
  int ambiguous = 0;
};

void print_tally(hb_tb_env& env, const char* name, const tally& totals) {
  env.info("%s summary: %d runs, %d memories compared, %d mismatches, %d left out as timing "
           "dependent", name, totals.runs, totals.memories, totals.mismatches, totals.ambiguous);
}

// Program store and parameter writes go to the block and to the model together
bool write_element(hb_tb_env& env, hb_ref_model& model, int index, uint64_t value) {
  bool refused = env.apb->write(hb_reg::prog + 8 * index, static_cast<uint32_t>(value));
  refused |= env.apb->write(hb_reg::prog + 8 * index + 4, static_cast<uint32_t>(value >> 32));
  model.prog_write(index, value);
  return env.check(!refused, "PROG element %d write refused", index);
}

bool write_param(hb_tb_env& env, hb_ref_model& model, int entry, uint32_t value) {
  bool refused = env.apb->write(hb_reg::param + 4 * entry, value);
  model.param_write(entry, value);
  return env.check(!refused, "PARAM[%d] write refused", entry);
}

void write_param_table(hb_tb_env& env, hb_ref_model& model) {
  for (int k = 0; k < 4; k++) write_param(env, model, pause_entries[k], pause_values[k]);
  for (int k = 0; k < 4; k++) write_param(env, model, hammer_entries[k], hammer_values[k]);
  for (int k = 0; k < 5; k++) write_param(env, model, count_entries[k], count_values[k]);
}

// Cycles of a run, as issue slots of the slowest lane per element plus pauses
uint64_t run_estimate(const hb_ref_model& model, const hb_run_cfg& run_cfg,
                      uint64_t per_element, uint64_t* executed = nullptr) {
  uint32_t skip = 0;
  uint64_t cycles = 0;
  uint64_t steps_seen = 0;
  for (const auto& session : model.sessions(run_cfg, skip)) {
    std::vector<hb_step> steps;
    int error_element = 0;
    model.schedule(run_cfg.alg, run_cfg.ustart, model.bounds(session), steps, error_element);
    for (const hb_step& step : steps) {
      uint64_t longest = 0;
      for (int mem : session) longest = std::max(longest, model.step_slots(mem, step));
      cycles += longest + step.pause + per_element;
    }
    steps_seen += steps.size();
  }
  if (executed) *executed = steps_seen;
  return cycles;
}

uint64_t cycle_bound(const hb_ref_model& model, const hb_run_cfg& run_cfg) {
  return run_estimate(model, run_cfg, element_overhead) * 5 / 4 + 4000;
}

// Model copies start from the snapshots taken as each window opened
hb_run_result predict(hb_tb_env& env, const hb_ref_model& model, const hb_run_cfg& run_cfg,
                      std::vector<hb_mem_model>& copies, uint64_t retention_slack = 0) {
  copies.clear();
  copies.reserve(env.nmem);
  std::vector<int> missing;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_model* snapshot = env.srams[i]->snapshot();
    if (!snapshot) missing.push_back(i);
    copies.push_back(snapshot ? *snapshot : env.srams[i]->mem);
  }

  // Shortened retention times stand in for the pipeline cycles the model leaves out
  if (retention_slack) {
    for (auto& copy : copies) {
      std::vector<hb_fault> faults = copy.faults();
      bool any = false;
      for (auto& fault : faults) {
        if (fault.kind != hb_fault_kind::retention) continue;
        fault.count = fault.count > retention_slack ? fault.count - retention_slack : 1;
        any = true;
      }
      if (!any) continue;
      copy.clear_faults();
      for (const auto& fault : faults) copy.inject(fault);
    }
  }

  std::vector<hb_mem_model*> pointers;
  for (auto& copy : copies) pointers.push_back(&copy);
  hb_run_result result = model.run(run_cfg, pointers);
  if (result.unmodeled)
    env.error("the reference model cannot predict this run: %s", result.note.c_str());
  for (int i : missing)
    if (result.mems[i].tested)
      env.error("mem %d is tested but its window never opened", i);
  return result;
}

bool has_retention(const hb_mem_model& mem) {
  for (const auto& fault : mem.faults())
    if (fault.kind == hb_fault_kind::retention) return true;
  return false;
}

// Per-memory and run results against the model. A memory in ambiguous is left out because
// its result depends on cycles the model does not count.
int compare_run(hb_tb_env& env, const hb_run_result& expected, uint32_t ambiguous,
                bool pass_known, const char* label, tally& totals) {
  int before = env.errors;
  uint32_t all = hb_reg::mem_mask(env.nmem);
  uint32_t status = env.apb->read(hb_reg::status);
  env.check((status & hb_reg::st_done) && !(status & hb_reg::st_busy),
            "%s: STATUS 0x%08x, DONE set and BUSY clear expected", label, status);
  env.check(!(status & hb_reg::st_aborted), "%s: STATUS.ABORTED set", label);
  if (pass_known)
    env.check(!!(status & hb_reg::st_pass) == expected.pass, "%s: STATUS.PASS %d, model says %d",
              label, !!(status & hb_reg::st_pass), expected.pass);
  uint32_t err = env.apb->read(hb_reg::err);
  env.check(err == expected.err, "%s: ERR 0x%03x, model says 0x%03x", label, err, expected.err);
  if (expected.err >> HB_ERR_PROG & 1) {
    uint32_t elem = (status >> hb_reg::st_elem_lsb) & 0x3F;
    env.check(elem == static_cast<uint32_t>(expected.elem),
              "%s: STATUS.ELEM %u, model says %d (%s)", label, elem, expected.elem,
              hb_element_error_name(expected.prog_error));
  }

  uint32_t keep = all & ~ambiguous;
  uint32_t done = env.apb->read(hb_reg::mem_done);
  uint32_t fail = env.apb->read(hb_reg::mem_fail);
  uint32_t skip = env.apb->read(hb_reg::mem_skip);
  env.check((done & keep) == (expected.mem_done & keep), "%s: MEM_DONE 0x%08x, model says 0x%08x",
            label, done & keep, expected.mem_done & keep);
  env.check((fail & keep) == (expected.mem_fail & keep), "%s: MEM_FAIL 0x%08x, model says 0x%08x",
            label, fail & keep, expected.mem_fail & keep);
  env.check(skip == (expected.mem_skip & all), "%s: MEM_SKIP 0x%08x, model says 0x%08x", label,
            skip, expected.mem_skip & all);

  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_result& mem = expected.mems[i];
    if (ambiguous >> i & 1) {
      totals.ambiguous++;
      continue;
    }
    uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * i);
    uint32_t count = std::min(mem.count, HB_FAIL_COUNT_MAX);
    bool same = (stat & 0xFFFF) == count && ((stat >> hb_reg::ms_fail) & 1) == mem.fail &&
                ((stat >> hb_reg::ms_done) & 1) == mem.done;
    if (!same) {
      std::string first = "none";
      if (!mem.fails.empty()) {
        const hb_fail& head = mem.fails.front();
        char text[96];
        std::snprintf(text, sizeof text, "element %d iteration %u op %d address 0x%x",
                      head.element, head.iteration, head.op_index, head.addr);
        first = text;
      }
      env.error("%s: mem %d MEM_STAT 0x%08x (count %u, fail %u, done %u), model says count %u, "
                "fail %d, done %d, first model fail at %s", label, i, stat, stat & 0xFFFF,
                (stat >> hb_reg::ms_fail) & 1, (stat >> hb_reg::ms_done) & 1, count, mem.fail,
                mem.done, first.c_str());
    }
    if (mem.tested) totals.memories++;
  }
  totals.runs++;
  totals.mismatches += env.errors - before;
  return env.errors - before;
}

// Start, wait, predict and compare one run
int run_and_compare(hb_tb_env& env, const hb_ref_model& model, const hb_run_cfg& run_cfg,
                    const char* label, tally& totals, std::vector<hb_mem_model>* copies_out = nullptr) {
  int before = env.errors;
  if (!start_run(env, run_cfg, false)) {
    env.error("%s: CMD.START refused", label);
    totals.mismatches++;
    return 1;
  }
  if (!wait_run_done(env, cycle_bound(model, run_cfg))) {
    totals.mismatches++;
    return env.errors - before;
  }

  std::vector<hb_mem_model> copies;
  hb_run_result expected = predict(env, model, run_cfg, copies);

  uint32_t ambiguous = 0;
  bool pass_known = true;
  bool any_retention = false;
  for (int i = 0; i < env.nmem; i++)
    if (expected.mems[i].tested && has_retention(env.srams[i]->mem)) any_retention = true;
  if (any_retention) {
    uint64_t steps = 0;
    run_estimate(model, run_cfg, 0, &steps);
    std::vector<hb_mem_model> slow_copies;
    hb_run_result slow = predict(env, model, run_cfg, slow_copies, steps * element_overhead);
    for (int i = 0; i < env.nmem; i++)
      if (slow.mems[i].count != expected.mems[i].count || slow.mems[i].fail != expected.mems[i].fail)
        ambiguous |= 1u << i;
    pass_known = slow.pass == expected.pass;
  }

  compare_run(env, expected, ambiguous, pass_known, label, totals);
  env.info("%s: memories 0x%08x, model fails 0x%08x, counts checked on 0x%08x", label,
           run_cfg.mem_en, expected.mem_fail, run_cfg.mem_en & ~ambiguous);
  if (copies_out) *copies_out = std::move(copies);
  return env.errors - before;
}

std::vector<hb_fault> full_campaign(hb_tb_env& env, int mem) {
  return hb_fault_campaign(env.mems[mem], env.build.spare_rows, env.build.spare_cols,
                           env.seed_name, false);
}

bool coupling(hb_fault_kind kind) {
  return kind == hb_fault_kind::coupling_inversion || kind == hb_fault_kind::coupling_idempotent;
}

bool basic(hb_fault_kind kind) {
  switch (kind) {
    case hb_fault_kind::stuck_at:
    case hb_fault_kind::transition:
    case hb_fault_kind::decoder_no_access:
    case hb_fault_kind::decoder_many_to_one:
    case hb_fault_kind::decoder_one_to_many:
      return true;
    default:
      return false;
  }
}

// Retention victim in the middle of the memory, far from both ends of every sweep
hb_fault retention_fault(hb_tb_env& env, int mem, uint64_t count) {
  const hb_mem_model& model = env.srams[mem]->mem;
  const hb_mem_cfg& cfg = env.mems[mem];
  uint32_t pin = model.pin_address(cfg.rows / 2, cfg.cmux / 2);
  hb_fault fault;
  fault.kind = hb_fault_kind::retention;
  fault.victim = model.cell_of(pin, static_cast<int>(env.rng() % cfg.width));
  fault.value = static_cast<int>(env.rng() & 1);
  fault.count = count;
  fault.label = "retention middle";
  return fault;
}

// One or two faults in most memories of mask, of the classes the program is meant to catch
uint32_t inject_faults(hb_tb_env& env, uint32_t mask, bool with_coupling, bool with_disturb,
                       uint64_t retention_count) {
  uint32_t injected = 0;
  for (int i = 0; i < env.nmem; i++) {
    if (!(mask >> i & 1) || env.rng() % 4 == 0) continue;
    std::vector<hb_fault> menu;
    for (const auto& fault : full_campaign(env, i)) {
      bool wanted = basic(fault.kind) || (with_coupling && coupling(fault.kind)) ||
                    (with_disturb && fault.kind == hb_fault_kind::disturb);
      if (wanted) menu.push_back(fault);
    }
    std::vector<hb_fault> picked;
    int faults = menu.empty() ? 0 : 1 + static_cast<int>(env.rng() % 2);
    for (int k = 0; k < faults; k++) picked.push_back(menu[env.rng() % menu.size()]);
    if (retention_count && env.rng() % 2) picked.push_back(retention_fault(env, i, retention_count));
    for (const hb_fault& fault : picked) {
      env.srams[i]->mem.inject(fault);
      env.info("mem %d fault %s (%s)", i, fault.label.c_str(), hb_fault_kind_name(fault.kind));
    }
    if (picked.empty()) continue;
    injected |= 1u << i;
  }
  return injected;
}

hb_run_cfg make_run_cfg(hb_tb_env& env, int alg, int ustart, uint32_t mem_en) {
  hb_run_cfg run_cfg;
  run_cfg.alg = alg;
  run_cfg.ustart = ustart;
  run_cfg.mem_en = mem_en & hb_reg::mem_mask(env.nmem);
  run_cfg.group_en = groups_of(env, run_cfg.mem_en);
  run_cfg.budget = 0xFFFF;
  return run_cfg;
}

}  // namespace

HB_TB_TEST(builtins) {
  env.watchdog_cycles = 50000000;
  if (!env.power_up(false)) return;
  hb_ref_model model(env.build, env.mems, env.nmem);
  write_param(env, model, 2, 3);

  // Cheapest algorithm first, paired with the largest memory
  const int algs[] = {HB_ALG_MATS,    HB_ALG_MATSP,   HB_ALG_MATSPP, HB_ALG_MARCHX,
                      HB_ALG_DISTURB, HB_ALG_MARCHCM, HB_ALG_MARCHC, HB_ALG_MARCHA,
                      HB_ALG_MARCHB,  HB_ALG_PROC1};
  const int runs = 10;
  std::vector<int> by_depth;
  for (int i = 0; i < env.nmem; i++) by_depth.push_back(i);
  std::stable_sort(by_depth.begin(), by_depth.end(),
                   [&](int a, int b) { return env.mems[a].depth > env.mems[b].depth; });

  // Every memory in one run, then small memories fill runs of fewer than three
  std::vector<uint32_t> masks(runs, 0);
  for (size_t p = 0; p < by_depth.size(); p++) masks[p % runs] |= 1u << by_depth[p];
  for (auto& mask : masks)
    for (auto it = by_depth.rbegin(); it != by_depth.rend() && __builtin_popcount(mask) < 3; ++it)
      mask |= 1u << *it;

  tally totals;
  for (int run = 0; run < runs; run++) {
    int alg = algs[run];
    clear_faults(env);
    bool marches = alg != HB_ALG_MATS && alg != HB_ALG_MATSP && alg != HB_ALG_MATSPP;
    inject_faults(env, masks[run], marches && alg != HB_ALG_DISTURB, alg == HB_ALG_DISTURB, 0);
    char label[48];
    std::snprintf(label, sizeof label, "ALG %d", alg);
    run_and_compare(env, model, make_run_cfg(env, alg, 0, masks[run]), label, totals);
  }

  // The two-port March on every register file and the three smallest single-port memories
  uint32_t twoport_mask = two_port_mask(env);
  int single = 0;
  for (auto it = by_depth.rbegin(); it != by_depth.rend() && single < 3; ++it) {
    if (twoport_mask >> *it & 1) continue;
    twoport_mask |= 1u << *it;
    single++;
  }
  clear_faults(env);
  inject_faults(env, twoport_mask, true, false, 0);
  run_and_compare(env, model, make_run_cfg(env, HB_ALG_TWOPORT, 0, twoport_mask), "ALG 12",
                  totals);
  clear_faults(env);
  print_tally(env, "builtins", totals);
}

namespace {

struct loop_plan {
  int first = -1;
  int last = -1;
  int lcount = 0;
};

// Set by +pairs, so that random elements also hold pairs with random partner fields
bool random_pairs = false;

hb_element random_element(hb_tb_env& env) {
  hb_element element;
  element.nops = 1 + static_cast<int>(env.rng() % 8);
  const int kinds[] = {kind_write, kind_read, kind_rwc, kind_pair};
  int choices = random_pairs ? 4 : 3;
  for (int k = 0; k < element.nops; k++) {
    element.op_kind[k] = kinds[env.rng() % choices];
    element.op_inv[k] = static_cast<int>(env.rng() & 1);
  }
  if (random_pairs) {
    element.prow = static_cast<int>(env.rng() % 3);
    element.pcol = static_cast<int>(env.rng() & 1);
    element.ppol = static_cast<int>(env.rng() & 1);
    element.spol = static_cast<int>(env.rng() & 1);
  }
  element.dir = static_cast<int>(env.rng() & 1);
  element.order = static_cast<int>(env.rng() & 1);
  element.amode = static_cast<int>(env.rng() % 3);
  element.bg = static_cast<int>(env.rng() % 5);
  element.isel = static_cast<int>(env.rng() & 1);
  if (env.rng() % 3 == 0) element.hammer = hammer_entries[env.rng() % 4];
  if (env.rng() % 4 == 0) element.pause = pause_entries[env.rng() % 4];
  return element;
}

int random_lcount(hb_tb_env& env) {
  switch (env.rng() % 4) {
    case 0: return bound_rows;
    case 1: return bound_wbg;
    default: return count_entries[env.rng() % 5];
  }
}

// Elements inside a loop over every wordline sweep one or two wordlines only, to keep the
// run near N operations
std::vector<uint64_t> random_program(hb_tb_env& env, int ustart, int length) {
  std::vector<hb_element> elements;
  hb_element init;
  init.nops = 1;
  init.op_kind[0] = kind_write;
  init.op_inv[0] = static_cast<int>(env.rng() & 1);
  init.dir = static_cast<int>(env.rng() & 1);
  init.order = static_cast<int>(env.rng() & 1);
  init.bg = static_cast<int>(env.rng() % 4);
  elements.push_back(init);
  for (int k = 1; k < length; k++) elements.push_back(random_element(env));

  // Outer loop, sometimes with an inner one that closes before it
  loop_plan outer;
  loop_plan inner;
  if (length >= 2 && env.rng() % 4 != 0) {
    outer.first = 1 + static_cast<int>(env.rng() % (length - 1));
    outer.last = outer.first + static_cast<int>(env.rng() % (length - outer.first));
    outer.lcount = random_lcount(env);
    if (outer.last > outer.first && env.rng() % 2) {
      inner.first = outer.first + static_cast<int>(env.rng() % (outer.last - outer.first));
      inner.last = inner.first + static_cast<int>(env.rng() % (outer.last - inner.first));
      inner.lcount = random_lcount(env);
      if (outer.lcount == bound_rows && inner.lcount == bound_rows) inner.lcount = bound_wbg;
    }
  }

  for (int k = 0; k < length; k++) {
    hb_element& element = elements[k];
    bool in_outer = k >= outer.first && k <= outer.last && outer.first >= 0;
    bool in_inner = k >= inner.first && k <= inner.last && inner.first >= 0;
    bool rows_loop = (in_outer && outer.lcount == bound_rows) ||
                     (in_inner && inner.lcount == bound_rows);
    if (rows_loop && element.amode == 0) element.amode = 1 + static_cast<int>(env.rng() % 2);
    if (k == outer.last) {
      element.loop = 1;
      element.lvl = 0;
      element.lstart = ustart + outer.first;
      element.lcount = outer.lcount;
    }
    if (k == inner.last) {
      element.loop = 1;
      element.lvl = 1;
      element.lstart = ustart + inner.first;
      element.lcount = inner.lcount;
    }
  }
  elements.back().end = 1;

  std::vector<uint64_t> values;
  for (const auto& element : elements) values.push_back(element.encode());
  return values;
}

uint32_t random_memories(hb_tb_env& env, int count) {
  uint32_t mask = 0;
  while (__builtin_popcount(mask) < std::min(count, env.nmem))
    mask |= 1u << (env.rng() % env.nmem);
  return mask;
}

std::string describe(const std::vector<uint64_t>& program, int ustart) {
  std::string text;
  char word[40];
  for (size_t k = 0; k < program.size(); k++) {
    std::snprintf(word, sizeof word, "%s[%zu]=%016llx", k ? " " : "", ustart + k,
                  static_cast<unsigned long long>(program[k]));
    text += word;
  }
  return text;
}

// Differences between the memories as they are and the model's copies after the run
int compare_contents(hb_tb_env& env, const std::vector<hb_mem_model>& copies, uint32_t mask,
                     const char* label) {
  int differing = 0;
  for (int i = 0; i < env.nmem; i++) {
    if (!(mask >> i & 1)) continue;
    const hb_mem_model& actual = env.srams[i]->mem;
    int cells = 0;
    hb_cell first;
    for (int row = 0; row < actual.grid_rows(); row++)
      for (int col = 0; col < actual.grid_cols(); col++)
        if (actual.stored({row, col}) != copies[i].stored({row, col})) {
          if (!cells) first = {row, col};
          cells++;
        }
    if (cells) {
      env.error("%s: mem %d has %d cells that differ from the model, first at row %d column %d",
                label, i, cells, first.row, first.col);
      differing++;
    }
  }
  return differing;
}

struct illegal_case {
  const char* name;
  hb_element_error error;
};

}  // namespace

HB_TB_TEST(user_programs) {
  env.watchdog_cycles = 50000000;
  int programs = static_cast<int>(env.plusarg_int("programs", 12));
  uint64_t cost_limit = env.plusarg_int("cost", 40000);
  random_pairs = env.plusarg_int("pairs", 0) != 0;
  if (!env.power_up(false)) return;

  // With pairs every random program also runs on a register file
  std::vector<int> register_files;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].ports == 2) register_files.push_back(i);
  bool usable = !random_pairs || !register_files.empty();
  if (!env.check(usable, "+pairs on a build without register files")) return;
  hb_ref_model model(env.build, env.mems, env.nmem);
  write_param_table(env, model);
  tally totals;

  // Random legal programs
  for (int n = 0; n < programs; n++) {
    int ustart = 0;
    std::vector<uint64_t> program;
    hb_run_cfg run_cfg;
    uint64_t cost = 0;
    for (int attempt = 0; attempt < 200; attempt++) {
      ustart = static_cast<int>(env.rng() % 48);
      program = random_program(env, ustart, 2 + static_cast<int>(env.rng() % 6));
      uint32_t mems = random_memories(env, 2 + static_cast<int>(env.rng() % 4));
      if (random_pairs) mems |= 1u << register_files[env.rng() % register_files.size()];
      run_cfg = make_run_cfg(env, HB_ALG_USER, ustart, mems);
      hb_ref_model trial = model;
      for (size_t k = 0; k < program.size(); k++) trial.prog_write(ustart + k, program[k]);
      cost = run_estimate(trial, run_cfg, 24);
      if (cost <= cost_limit) break;
    }
    for (size_t k = 0; k < program.size(); k++) write_element(env, model, ustart + k, program[k]);

    clear_faults(env);
    bool paused = false;
    for (uint64_t value : program) paused |= hb_element::decode(value).pause != 0;
    inject_faults(env, run_cfg.mem_en, true, true, paused ? 1000 : 0);
    char label[48];
    std::snprintf(label, sizeof label, "program %d", n);
    env.info("%s: USTART %d, about %llu cycles, %s", label, ustart,
             static_cast<unsigned long long>(cost), describe(program, ustart).c_str());
    run_and_compare(env, model, run_cfg, label, totals);
  }

  // Row-bounded loop whose elements take the other counter. The RWC flips wordline 0 on
  // every pass, so each pass a memory should have skipped adds fails. The group with the most
  // memories of up to 1,024 words runs it, so that their row counts differ in one session.
  {
    clear_faults(env);
    uint32_t mask = 0;
    for (int group = 0; group < env.build.ngrp; group++) {
      uint32_t members = 0;
      for (int i = 0; i < env.nmem; i++)
        if (env.mems[i].group == group && env.mems[i].depth <= 1024) members |= 1u << i;
      if (__builtin_popcount(members) > __builtin_popcount(mask)) mask = members;
    }
    hb_element fill;
    hb_element sweep;
    sweep.op_kind[0] = kind_rwc;
    sweep.amode = 1;
    sweep.isel = 1;
    sweep.loop = 1;
    sweep.lvl = 0;
    sweep.lstart = 1;
    sweep.lcount = bound_rows;
    sweep.end = 1;
    write_element(env, model, 0, fill.encode());
    write_element(env, model, 1, sweep.encode());
    run_and_compare(env, model, make_run_cfg(env, HB_ALG_USER, 0, mask), "bounded loop, ISEL 1",
                    totals);
  }

  // Illegal programs: legal elements, then the bad one, then one that must never run
  const illegal_case cases[] = {
      {"parity", hb_element_error::parity},
      {"reserved AMODE", hb_element_error::amode},
      {"reserved BG", hb_element_error::background},
      {"reserved PROW", hb_element_error::pair_row},
      {"reserved bit 62", hb_element_error::reserved_bits},
      {"pair on BG 5 or 6", hb_element_error::pair_background},
      {"LSTART above own index", hb_element_error::loop_start},
      {"element 63 without END", hb_element_error::past_end},
  };
  clear_faults(env);
  for (const illegal_case& item : cases) {
    bool past_end = item.error == hb_element_error::past_end;
    for (int before = 0; before < (past_end ? 3 : 2); before++) {
      int ahead = past_end ? before : before * (1 + static_cast<int>(env.rng() % 2));
      int ustart = past_end ? HB_PROG_DEPTH - 1 - ahead : static_cast<int>(env.rng() % 40);
      std::vector<uint64_t> program;
      for (int k = 0; k < ahead; k++) {
        hb_element element = random_element(env);
        element.amode = 1 + static_cast<int>(env.rng() % 2);
        program.push_back(element.encode());
      }

      hb_element bad = random_element(env);
      bad.end = past_end ? 0 : static_cast<int>(env.rng() & 1);
      int index = ustart + ahead;
      switch (item.error) {
        case hb_element_error::amode:
          bad.amode = 3;
          break;
        case hb_element_error::background:
          bad.bg = 7 + static_cast<int>(env.rng() % 9);
          break;
        case hb_element_error::pair_row:
          bad.prow = 3;
          break;
        case hb_element_error::reserved_bits:
          bad.reserved = 1;
          break;
        case hb_element_error::pair_background:
          bad.bg = 5 + static_cast<int>(env.rng() & 1);
          bad.op_kind[env.rng() % bad.nops] = kind_pair;
          break;
        case hb_element_error::loop_start:
          bad.loop = 1;
          bad.lvl = 0;
          bad.lcount = count_entries[3];
          bad.lstart = index + 1 + static_cast<int>(env.rng() % (HB_PROG_DEPTH - 1 - index));
          break;
        default:
          break;
      }
      uint64_t value = bad.encode();
      if (item.error == hb_element_error::parity) value ^= 1ull << (env.rng() % 64);
      program.push_back(value);
      if (!past_end) {
        hb_element after = random_element(env);
        after.end = 1;
        program.push_back(after.encode());
      }

      for (size_t k = 0; k < program.size(); k++) write_element(env, model, ustart + k, program[k]);
      std::vector<hb_step> steps;
      int error_element = -1;
      hb_element_error seen =
          model.schedule(HB_ALG_USER, ustart, model.bounds(0), steps, error_element);
      if (seen != item.error || error_element != index)
        env.error("illegal case %s: the model stops at element %d with %s, the testbench is wrong",
                  item.name, error_element, hb_element_error_name(seen));

      // Traffic stops so the contents after the run can be compared
      hb_run_cfg run_cfg = make_run_cfg(env, HB_ALG_USER, ustart,
                                        random_memories(env, 2 + static_cast<int>(env.rng() % 2)));
      for (int i = 0; i < env.nmem; i++)
        if (run_cfg.mem_en >> i & 1) env.masters[i]->traffic = false;
      env.run_cycles(8);
      char label[64];
      std::snprintf(label, sizeof label, "illegal %s, %d before", item.name, ahead);
      env.info("%s: USTART %d, %s", label, ustart, describe(program, ustart).c_str());
      std::vector<hb_mem_model> copies;
      run_and_compare(env, model, run_cfg, label, totals, &copies);
      env.run_cycles(16);
      if (!copies.empty()) totals.mismatches += compare_contents(env, copies, run_cfg.mem_en, label);
      for (auto& master : env.masters) master->traffic = true;
    }
  }
  print_tally(env, "user_programs", totals);
}
