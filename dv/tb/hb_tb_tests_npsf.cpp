// Procedure II (static NPSF test) at the top level against the reference model
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "hb_npsf_observer.h"
#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tests.h"

namespace {

uint32_t parse_mask(hb_tb_env& env, const char* name, uint32_t fallback) {
  return static_cast<uint32_t>(env.plusarg_int(name, fallback)) & hb_reg::mem_mask(env.nmem);
}

hb_run_cfg npsf_cfg(hb_tb_env& env, uint32_t mem_en) {
  hb_run_cfg run_cfg = march_cfg(env, groups_of(env, mem_en), mem_en);
  run_cfg.alg = HB_ALG_PROC2;
  return run_cfg;
}

std::vector<uint64_t> test_reads(hb_tb_env& env) {
  std::vector<uint64_t> counts;
  for (auto& sram : env.srams) counts.push_back(sram->test_reads);
  return counts;
}

std::vector<uint64_t> test_writes(hb_tb_env& env) {
  std::vector<uint64_t> counts;
  for (auto& sram : env.srams) counts.push_back(sram->test_writes);
  return counts;
}

// Reads and writes at the pins that the model's stream of one memory asks for, an RWC
// counting one of each
void model_op_counts(hb_tb_env& env, int mem, uint64_t& reads, uint64_t& writes) {
  hb_ref_model model(env.build, env.mems, env.nmem);
  reads = 0;
  writes = 0;
  model.for_each_op(mem, HB_ALG_PROC2, 0, model.bounds(mem), [&](const hb_op& op) {
    if (op.kind != hb_op_kind::write) reads++;
    if (op.kind != hb_op_kind::read) writes++;
  });
}

void check_op_counts(hb_tb_env& env, uint32_t mask, const std::vector<uint64_t>& reads_before,
                     const std::vector<uint64_t>& writes_before, const char* label) {
  for (int i = 0; i < env.nmem; i++) {
    uint64_t reads = env.srams[i]->test_reads - reads_before[i];
    uint64_t writes = env.srams[i]->test_writes - writes_before[i];
    uint64_t want_reads = 0;
    uint64_t want_writes = 0;
    if (mask >> i & 1) model_op_counts(env, i, want_reads, want_writes);
    env.check(reads == want_reads && writes == want_writes,
              "%s: mem %d saw %llu test reads and %llu test writes, the model's stream has %llu "
              "and %llu", label, i, static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(writes), static_cast<unsigned long long>(want_reads),
              static_cast<unsigned long long>(want_writes));
  }
}

// One Procedure II run with its prediction; returns the prediction
hb_run_result run_npsf(hb_tb_env& env, uint32_t mem_en, const char* label, bool& ran) {
  hb_run_cfg run_cfg = npsf_cfg(env, mem_en);
  auto reads = test_reads(env);
  auto writes = test_writes(env);
  ran = false;
  if (!start_run(env, run_cfg, false)) {
    env.error("%s: CMD.START with ALG 9 was refused", label);
    return hb_run_result();
  }
  if (!wait_run_done(env, run_cycle_bound(env, run_cfg))) return hb_run_result();
  ran = true;
  hb_run_result expected = predict_run(env, run_cfg);
  compare_results(env, expected, false, label);
  check_op_counts(env, mem_en, reads, writes, label);
  return expected;
}

// Records the combinations at every test read of the observed memories. The hook runs
// before the memories sample the edge, so the model holds what the read will find.
struct pin_observers {
  std::vector<int> mems;
  std::vector<std::unique_ptr<hb_npsf_observer>> observers;

  void attach(hb_tb_env& env) {
    for (int mem : mems) observers.emplace_back(new hb_npsf_observer(env.srams[mem]->mem));
    env.before_clk.push_back([this, &env] {
      const Vhb_top& top = *env.top;
      for (size_t n = 0; n < mems.size(); n++) {
        int mem = mems[n];
        const hb_mem_cfg& cfg = env.mems[mem];
        const hb_tb_sram& sram = *env.srams[mem];
        if (!sram.window || !get_bit(top.own_req, mem)) continue;
        bool ce = get_bit(top.mem_ce, mem) == (cfg.ce_pol != 0);
        bool we = get_bit(top.mem_we, mem) == (cfg.we_pol != 0);
        if (ce && !we)
          observers[n]->read(static_cast<uint32_t>(get_bits(top.mem_addr, cfg.aoff, cfg.aw)));
      }
    });
  }
};

// Memory of the build whose physical array is nearest to that of a 256-word by 16-bit
// memory with the given column mux (rows plus columns apart)
int nearest(hb_tb_env& env, int cmux) {
  int want_rows = 256 / cmux;
  int want_cols = 16 * cmux;
  int best = -1;
  int best_score = 0;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_cfg& cfg = env.mems[i];
    if (cfg.cmux != cmux) continue;
    int score = std::abs(cfg.rows - want_rows) + std::abs(cfg.width * cfg.cmux - want_cols);
    if (best < 0 || score < best_score) {
      best = i;
      best_score = score;
    }
  }
  return best;
}

// Victims of the fault runs: the corners of the inner cells, cells of the first row and
// column, then random inner cells. The pattern and the forced (or blocked) value step
// through all 32 pairs over the picks, with an offset per memory.
hb_fault npsf_fault(const hb_mem_cfg& cfg, std::mt19937_64& rng, int pick, int mem,
                    hb_fault_kind kind) {
  int rows = cfg.rows;
  int cols = cfg.width * cfg.cmux;
  hb_fault fault;
  fault.kind = kind;
  // The last row and column can border a spare, which Procedure II never writes
  const hb_cell corners[7] = {{1, 1},        {rows - 2, cols - 2}, {1, cols - 2}, {rows - 2, 1},
                              {0, cols / 2}, {rows / 2, 0},        {0, 0}};
  if (pick < 7) {
    fault.victim = corners[pick];
  } else {
    fault.victim.row = 1 + static_cast<int>(rng() % static_cast<uint64_t>(rows - 2));
    fault.victim.col = 1 + static_cast<int>(rng() % static_cast<uint64_t>(cols - 2));
  }
  int pair = static_cast<int>((pick * 7 + mem * 5 + (rng() & 1)) % 32);
  fault.pattern = pair & 15;
  fault.value = pair >> 4;
  char text[64];
  if (kind == hb_fault_kind::npsf_blocked)
    std::snprintf(text, sizeof text, "npsf_blocked p%x to%d r%d c%d", fault.pattern, fault.value,
                  fault.victim.row, fault.victim.col);
  else
    std::snprintf(text, sizeof text, "npsf p%x v%d r%d c%d", fault.pattern, fault.value,
                  fault.victim.row, fault.victim.col);
  fault.label = text;
  return fault;
}

// The model's result for the memories as the last run's windows found them, under the
// four-operation list
hb_run_result predict_four_op(hb_tb_env& env, const hb_run_cfg& run_cfg) {
  hb_run_cfg four = run_cfg;
  four.alg = HB_ALG_USER;
  four.ustart = 0;
  return predict_run(env, four, hb_ref_model::procedure_2_four_op());
}

// The specification's bound for a run of one memory: the issue slots of the stream (193N
// with 16 steps), at most 5 cycles per element boundary and 64 for the start and the end
const char* const npsf_cycle_formula = "193N + 5(E - 1) + 64";

uint64_t npsf_cycle_bound(hb_tb_env& env, int mem, uint64_t& slots, uint64_t& elements) {
  hb_ref_model model(env.build, env.mems, env.nmem);
  std::vector<uint64_t> steps = model.element_slots(mem, HB_ALG_PROC2, 0, model.bounds(mem));
  slots = 0;
  for (uint64_t value : steps) slots += value;
  elements = steps.size();
  return slots + 5 * (elements - 1) + 64;
}

}  // namespace

// Procedure II on a set of memories with no injected fault
HB_TB_TEST(npsf_clean) {
  env.watchdog_cycles = env.plusarg_int("watchdog", 40000000);
  if (!env.power_up(false)) return;
  uint32_t mask = parse_mask(env, "mems", hb_reg::mem_mask(env.nmem));
  clear_faults(env);
  bool ran = false;
  hb_run_result expected = run_npsf(env, mask, "clean", ran);
  if (!ran) return;
  env.check(expected.pass && expected.mem_fail == 0,
            "the model fails a fault-free memory under Procedure II (MEM_FAIL 0x%08x)",
            expected.mem_fail);
  env.info("clean: memories 0x%08x, %zu sessions", mask, expected.sessions.size());
}

// One static NPSF per memory and run, every injection detected with the model's counts.
// The memories of +mems take a forced-value fault and those of +blocked_mems a blocked
// transition in every run, and the +blocked_runs runs after them give every memory of
// +mems a blocked transition.
HB_TB_TEST(npsf_faults) {
  env.watchdog_cycles = env.plusarg_int("watchdog", 40000000);
  if (!env.power_up(false)) return;
  uint32_t forced = parse_mask(env, "mems", hb_reg::mem_mask(env.nmem));
  uint32_t blocked = parse_mask(env, "blocked_mems", 0) & ~forced;
  int runs = static_cast<int>(env.plusarg_int("runs", 2));
  int blocked_runs = static_cast<int>(env.plusarg_int("blocked_runs", 0));
  int first = static_cast<int>(env.plusarg_int("first", 0));

  int injected[2] = {0, 0};
  int detected[2] = {0, 0};
  for (int run = 0; run < runs + blocked_runs; run++) {
    // Each run draws from its own number, so a run gives the same faults in any shard
    bool blocked_run = run >= runs;
    int number = blocked_run ? 1000 + first + run - runs : first + run;
    std::mt19937_64 rng(env.seed * 1000003u + static_cast<uint64_t>(number));
    clear_faults(env);
    uint32_t mask = forced | blocked;
    std::vector<hb_fault> faults(env.nmem);
    for (int i = 0; i < env.nmem; i++) {
      if (!(mask >> i & 1)) continue;
      bool block = blocked_run || (blocked >> i & 1);
      faults[i] = npsf_fault(env.mems[i], rng, blocked_run ? number - 1000 : number, i,
                             block ? hb_fault_kind::npsf_blocked : hb_fault_kind::npsf_static);
      env.srams[i]->mem.inject(faults[i]);
    }
    char label[48];
    std::snprintf(label, sizeof label, "%sfault run %d", blocked_run ? "blocked " : "",
                  blocked_run ? number - 1000 : number);
    bool ran = false;
    hb_run_result expected = run_npsf(env, mask, label, ran);
    if (!ran) continue;
    uint32_t fail = env.apb->read(hb_reg::mem_fail);
    for (int i = 0; i < env.nmem; i++) {
      if (!(mask >> i & 1)) continue;
      int kind = faults[i].kind == hb_fault_kind::npsf_blocked;
      injected[kind]++;
      bool seen = fail >> i & 1;
      detected[kind] += seen;
      env.check(expected.mems[i].fail, "%s: the model misses %s on mem %d", label,
                faults[i].label.c_str(), i);
      env.check(seen, "%s: %s on mem %d is not detected (MEM_FAIL 0x%08x)", label,
                faults[i].label.c_str(), i, fail);
      env.info("%s: mem %d %s, model count %u", label, i, faults[i].label.c_str(),
               expected.mems[i].count);
    }
  }
  clear_faults(env);
  env.info("npsf faults: %d injected, %d detected (forced value %d of %d, blocked transition %d "
           "of %d)", injected[0] + injected[1], detected[0] + detected[1], detected[0],
           injected[0], detected[1], injected[1]);
  env.check(injected[0] + injected[1] > 0, "no fault was injected");
}

// Blocked transitions on one cell of one memory (+mem, +bit, +row for the physical row and
// +position for the column position): a blocked fall under +fall that the four-operation
// list misses, and a blocked rise under +rise, each in a run of that memory alone
HB_TB_TEST(npsf_blocked) {
  env.watchdog_cycles = env.plusarg_int("watchdog", 40000000);
  if (!env.power_up(false)) return;
  int mem = static_cast<int>(env.plusarg_int("mem", 1000));
  if (mem >= env.nmem) {
    env.error("+mem=%d names no memory of this build", mem);
    return;
  }
  const hb_mem_cfg& cfg = env.mems[mem];
  int bit = static_cast<int>(env.plusarg_int("bit", 0));
  int row = static_cast<int>(env.plusarg_int("row", 0));
  int position = static_cast<int>(env.plusarg_int("position", 0));
  if (bit >= cfg.width || row >= cfg.rows || position >= cfg.cmux) {
    env.error("mem %d has no bit %d, physical row %d or column position %d", mem, bit, row,
              position);
    return;
  }
  hb_cell victim = {row, hb_bitline(cfg, bit, position)};
  const int patterns[2] = {static_cast<int>(env.plusarg_int("fall", 0)) & 15,
                           static_cast<int>(env.plusarg_int("rise", 0)) & 15};

  for (int value = 0; value < 2; value++) {
    hb_fault fault;
    fault.kind = hb_fault_kind::npsf_blocked;
    fault.victim = victim;
    fault.pattern = patterns[value];
    fault.value = value;
    char label[80];
    std::snprintf(label, sizeof label, "blocked %s p%x mem %d bit %d row %d position %d",
                  value ? "rise" : "fall", fault.pattern, mem, bit, row, position);
    clear_faults(env);
    env.srams[mem]->mem.inject(fault);
    bool ran = false;
    hb_run_result expected = run_npsf(env, 1u << mem, label, ran);
    if (!ran) continue;
    uint32_t fail = env.apb->read(hb_reg::mem_fail);
    uint32_t count = env.apb->read(hb_reg::mem_stat + 4 * mem) & 0xFFFF;
    env.check(expected.mems[mem].fail, "%s: the model misses it", label);
    env.check(fail >> mem & 1, "%s: MEM_FAIL 0x%08x, bit %d set expected (MEM_STAT.COUNT %u, "
              "model %u)", label, fail, mem, count, expected.mems[mem].count);
    hb_run_result four = predict_four_op(env, npsf_cfg(env, 1u << mem));
    if (!value)
      env.check(!four.mems[mem].fail, "%s: the four-operation list finds it too, so the case "
                "does not need the last r0", label);
    std::printf("INFO  %s (cell %d, %d): MEM_FAIL %d, MEM_STAT.COUNT %u, model %u, %u fails "
                "under the four-operation list\n", label, victim.row, victim.col, fail >> mem & 1,
                count, expected.mems[mem].count, four.mems[mem].count);
  }
  clear_faults(env);
}

// DR-3 on the memories of the build nearest to 256 by 16 with column mux 2 and 1
HB_TB_TEST(npsf_patterns) {
  env.watchdog_cycles = env.plusarg_int("watchdog", 40000000);
  if (!env.power_up(false)) return;
  pin_observers watch;
  for (int cmux : {2, 1}) {
    int mem = nearest(env, cmux);
    if (mem < 0) {
      env.error("no memory with column mux %d in this build", cmux);
      continue;
    }
    if (std::find(watch.mems.begin(), watch.mems.end(), mem) == watch.mems.end())
      watch.mems.push_back(mem);
  }
  if (watch.mems.empty()) return;
  clear_faults(env);
  watch.attach(env);

  uint32_t mask = 0;
  for (int mem : watch.mems) mask |= 1u << mem;
  bool ran = false;
  hb_run_result expected = run_npsf(env, mask, "patterns", ran);
  if (!ran) {
    env.before_clk.pop_back();
    return;
  }
  env.check(expected.pass, "the model fails a fault-free memory under Procedure II");

  for (size_t n = 0; n < watch.mems.size(); n++) {
    int mem = watch.mems[n];
    const hb_mem_cfg& cfg = env.mems[mem];
    const hb_npsf_observer& observer = *watch.observers[n];
    int cells = observer.interior_cells();
    int complete = observer.complete_cells();
    std::printf("INFO  DR-3 mem %d (%d x %d, column mux %d): %d of %d cells with four "
                "neighbors saw all 32 combinations in %llu reads\n",
                mem, cfg.depth, cfg.width, cfg.cmux, complete, cells,
                static_cast<unsigned long long>(observer.reads()));
    env.check(cells > 0 && complete == cells,
              "mem %d: %d of %d cells with four neighbors saw all 32 combinations, never seen "
              "anywhere 0x%08x", mem, complete, cells, observer.missing_everywhere());
    for (const std::string& line : observer.incomplete(4)) env.info("mem %d: %s", mem, line.c_str());
  }
  env.before_clk.pop_back();
}

// Cycles of Procedure II on one fault-free memory, from the CMD.START write to irq
HB_TB_TEST(npsf_cycles) {
  env.watchdog_cycles = env.plusarg_int("watchdog", 40000000);
  if (!env.power_up(false)) return;

  int mem = static_cast<int>(env.plusarg_int("mem", 1000));
  if (mem >= env.nmem) {
    for (int i = 0; i < env.nmem; i++) {
      const hb_mem_cfg& cfg = env.mems[i];
      if (cfg.rlat != 2 || cfg.stages != 2) continue;
      if (mem >= env.nmem || cfg.depth < env.mems[mem].depth) mem = i;
    }
  }
  if (mem >= env.nmem) {
    env.error("no memory with L = 2 and two stages in this build");
    return;
  }
  const hb_mem_cfg& cfg = env.mems[mem];
  hb_tb_master& master = *env.masters[mem];
  master.traffic = false;
  master.grant_delay_max = 0;
  env.run_cycles(20);
  clear_faults(env);

  uint64_t start_edge = 0;
  uint64_t irq_edge = 0;
  bool armed = false;
  env.before_clk.push_back([&] {
    const Vhb_top& top = *env.top;
    if (armed && !start_edge && top.psel && top.penable && top.pwrite &&
        top.paddr == hb_reg::cmd && (top.pwdata & hb_reg::cmd_start))
      start_edge = env.clk_cycles + 1;
  });
  env.after_clk.push_back([&] {
    if (start_edge && !irq_edge && env.irq_rise_cycle == env.clk_cycles) irq_edge = env.clk_cycles;
  });

  hb_run_cfg run_cfg = npsf_cfg(env, 1u << mem);
  auto reads = test_reads(env);
  auto writes = test_writes(env);
  arm_snapshots(env);
  env.apb->write(hb_reg::err, hb_reg::err_all);
  env.apb->write(hb_reg::run_cfg, HB_ALG_PROC2);
  env.apb->write(hb_reg::group_en, run_cfg.group_en);
  env.apb->write(hb_reg::mem_en, run_cfg.mem_en);
  env.apb->write(hb_reg::budget, run_cfg.budget);
  env.apb->write(hb_reg::irq_en, hb_reg::irq_done);
  armed = true;
  bool refused = env.apb->write(hb_reg::cmd, hb_reg::cmd_start);
  uint64_t slots = 0;
  uint64_t elements = 0;
  uint64_t bound = npsf_cycle_bound(env, mem, slots, elements);
  uint64_t want_reads = 0;
  uint64_t want_writes = 0;
  model_op_counts(env, mem, want_reads, want_writes);
  env.check(slots == 193ull * cfg.depth && elements == 65 && want_reads == 96ull * cfg.depth &&
                want_writes == 97ull * cfg.depth,
            "the model's Procedure II has %llu slots, %llu elements, %llu reads and %llu writes, "
            "193N, 65, 96N and 97N expected",
            static_cast<unsigned long long>(slots), static_cast<unsigned long long>(elements),
            static_cast<unsigned long long>(want_reads),
            static_cast<unsigned long long>(want_writes));
  if (refused) {
    env.error("CMD.START with ALG 9 was refused");
  } else {
    env.wait_for([&] { return irq_edge != 0; }, 2 * bound + 2000);
    if (!irq_edge || !start_edge) {
      env.error("mem %d: irq did not rise within %llu cycles of the start", mem,
                static_cast<unsigned long long>(2 * bound + 2000));
    } else {
      uint64_t cycles = irq_edge - start_edge;
      std::printf("INFO  Procedure II cycles: mem %d, N = %d, L = %d, %d stages, E = %llu: %llu "
                  "cycles, bound %s = %llu\n",
                  mem, cfg.depth, cfg.rlat, cfg.stages, static_cast<unsigned long long>(elements),
                  static_cast<unsigned long long>(cycles), npsf_cycle_formula,
                  static_cast<unsigned long long>(bound));
      env.check(cycles <= bound, "mem %d: Procedure II took %llu cycles, bound %s = %llu", mem,
                static_cast<unsigned long long>(cycles), npsf_cycle_formula,
                static_cast<unsigned long long>(bound));
      hb_run_result expected = predict_run(env, run_cfg);
      compare_results(env, expected, false, "cycles");
      check_op_counts(env, 1u << mem, reads, writes, "cycles");
      env.check(expected.pass, "the model fails a fault-free memory under Procedure II");
    }
  }
  armed = false;
  env.before_clk.pop_back();
  env.after_clk.pop_back();
}
