// Cycle cost of online analysis at the top level
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "hb_repair_model.h"
#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_fuse.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tests.h"

namespace {

constexpr int hammer_entry = 2;

using entries = hb_spare_set;

int spare_count(hb_tb_env& env) { return env.build.spare_rows + env.build.spare_cols; }

// Analysis steps that may change the state of one memory in one pass: the fail store (2RC),
// the stored cells that new spares free (2RC), the spares, and the step that finds no cover
uint64_t changing_words(hb_tb_env& env) {
  uint64_t rows = env.build.spare_rows;
  uint64_t cols = env.build.spare_cols;
  return 2 * rows * cols + 2 * rows * cols + rows + cols + 1;
}

uint64_t chain_length(hb_tb_env& env) {
  uint64_t length = 0;
  for (int i = 0; i < env.nmem; i++)
    length += env.build.spare_rows * (1 + env.mems[i].raw) +
              env.build.spare_cols * (1 + env.mems[i].bw);
  return length;
}

// Repair register contents

uint64_t bits_of(hb_tb_env& env, int mem, const entries& list) {
  hb_repair_table table(env.build, env.mems, env.nmem);
  table.set_entries(mem, list);
  return table.repair_bits(mem);
}

entries entries_of(hb_tb_env& env, int mem, uint64_t bits) {
  hb_mem_model decoder(env.mems[mem], env.build.spare_rows, env.build.spare_cols);
  decoder.set_repair_bits(bits);
  entries list(spare_count(env));
  for (int s = 0; s < spare_count(env); s++) {
    hb_spare spare = s < env.build.spare_rows ? decoder.spare_row(s)
                                              : decoder.spare_col(s - env.build.spare_rows);
    list[s].valid = spare.valid;
    list[s].target = spare.valid ? spare.target : 0;
  }
  return list;
}

std::vector<entries> read_table(hb_tb_env& env) {
  std::vector<entries> table(env.nmem, entries(spare_count(env)));
  for (int i = 0; i < env.nmem; i++)
    for (int s = 0; s < spare_count(env); s++)
      table[i][s] = hb_repair_entry::from_reg(env.apb->read(hb_reg::repair + 16 * i + 4 * s));
  return table;
}

// Cover search

std::vector<hb_fail_cell> fail_cells(hb_tb_env& env, int mem, const hb_mem_result& result) {
  std::vector<hb_fail_cell> cells;
  for (const hb_fail& fail : result.fails)
    for (int b = 0; b < env.mems[mem].width; b++)
      if (fail.bits.bit(b)) {
        hb_fail_cell cell;
        cell.row = static_cast<int>(fail.addr >> env.mems[mem].caw);
        cell.bit = b;
        cells.push_back(cell);
      }
  std::sort(cells.begin(), cells.end());
  cells.erase(std::unique(cells.begin(), cells.end()), cells.end());
  return cells;
}

std::vector<bool> new_spares(const entries& before, const entries& after) {
  std::vector<bool> fresh(after.size());
  for (size_t s = 0; s < after.size(); s++) fresh[s] = after[s].valid && !before[s].valid;
  return fresh;
}

bool covers(hb_tb_env& env, const entries& before, const entries& after,
            const std::vector<hb_fail_cell>& cells) {
  std::vector<bool> fresh = new_spares(before, after);
  for (const hb_fail_cell& cell : cells)
    if (!hb_covered(after, fresh, env.build.spare_rows, cell)) return false;
  return true;
}

// Any cover must serve the first uncovered cell with a free spare on its row or bit, so
// trying each free spare there in turn is a complete search
bool find_cover(hb_tb_env& env, entries& trial, std::vector<bool>& fresh,
                const std::vector<hb_fail_cell>& cells) {
  const hb_fail_cell* open = nullptr;
  for (const hb_fail_cell& cell : cells)
    if (!hb_covered(trial, fresh, env.build.spare_rows, cell)) {
      open = &cell;
      break;
    }
  if (!open) return true;
  for (int s = 0; s < spare_count(env); s++) {
    if (trial[s].valid) continue;
    trial[s].valid = true;
    trial[s].target = s < env.build.spare_rows ? open->row : open->bit;
    fresh[s] = true;
    if (hb_covered(trial, fresh, env.build.spare_rows, *open) && find_cover(env, trial, fresh, cells))
      return true;
    trial[s] = hb_repair_entry();
    fresh[s] = false;
  }
  return false;
}

bool cover_exists(hb_tb_env& env, const entries& current, const std::vector<hb_fail_cell>& cells) {
  entries trial = current;
  std::vector<bool> fresh(current.size(), false);
  return find_cover(env, trial, fresh, cells);
}

// Faults, placed on physical cells

hb_fault stuck_cell(const hb_cell& cell, int value, const char* label) {
  hb_fault fault;
  fault.kind = hb_fault_kind::stuck_at;
  fault.victim = cell;
  fault.value = value;
  fault.label = label;
  return fault;
}

int place_hammer_cell(hb_tb_env& env, int mem) {
  hb_mem_model& model = env.srams[mem]->mem;
  int row = env.mems[mem].rows / 3;
  int bit = env.mems[mem].width / 2;
  hb_cell cell = model.cell_of(model.pin_address(row, 1 % env.mems[mem].cmux), bit);
  model.inject(stuck_cell(cell, 1, "hammered cell"));
  return 1;
}

int place_bitline(hb_tb_env& env, int mem) {
  hb_mem_model& model = env.srams[mem]->mem;
  int bit = env.mems[mem].width - 2;
  int col = model.bitline(bit, env.mems[mem].cmux - 1);
  for (int row = 0; row < env.mems[mem].rows; row++)
    model.inject(stuck_cell({row, col}, 0, "stuck bitline"));
  return env.mems[mem].rows;
}

// Every word of the two rows fails each read, half its bits stuck at 0 and half at 1
int place_dead_rows(hb_tb_env& env, int mem) {
  hb_mem_model& model = env.srams[mem]->mem;
  const hb_mem_cfg& cfg = env.mems[mem];
  int rows[2] = {2, cfg.rows - 3};
  for (int row : rows)
    for (int position = 0; position < cfg.cmux; position++)
      for (int bit = 0; bit < cfg.width; bit++)
        model.inject(stuck_cell(model.cell_of(model.pin_address(row, position), bit), bit & 1,
                                "dead row"));
  return 2 * cfg.cmux * cfg.width;
}

// Bits 0 and 1 of every word stuck at 0 and 1. The data generator undoes the bitline
// twist, so a solid background stores the same value in every cell.
int place_every_read(hb_tb_env& env, int mem) {
  hb_mem_model& model = env.srams[mem]->mem;
  for (uint32_t addr = 0; addr < static_cast<uint32_t>(env.mems[mem].depth); addr++)
    for (int bit = 0; bit < 2; bit++) model.inject(stuck_cell(model.cell_of(addr, bit), bit, "every read"));
  return 2 * env.mems[mem].depth;
}

struct fault_case {
  const char* name;
  int alg;
  int (*place)(hb_tb_env&, int);
};

const fault_case fault_cases[] = {
    {"hammer", HB_ALG_DISTURB, place_hammer_cell},
    {"bitline", HB_ALG_MARCHCM, place_bitline},
    {"rows", HB_ALG_MARCHCM, place_dead_rows},
    {"every", HB_ALG_MARCHCM, place_every_read},
};

// Edges of one run as seen at the pins

class run_probe {
 public:
  explicit run_probe(hb_tb_env& env_ref) : env(env_ref) {
    before_hook = env.before_clk.size();
    after_hook = env.after_clk.size();
    env.before_clk.push_back([this] {
      const Vhb_top& top = *env.top;
      if (armed && !start && top.psel && top.penable && top.pwrite && top.paddr == hb_reg::cmd &&
          (top.pwdata & hb_reg::cmd_start))
        start = env.clk_cycles + 1;
    });
    env.after_clk.push_back([this] {
      if (!armed || !start) return;
      if (!request && get_bit(env.top->own_req, mem)) request = env.clk_cycles;
      if (!irq && env.irq_rise_cycle == env.clk_cycles) irq = env.clk_cycles;
      bool shifting = env.top->rep_shift;
      if (shifting && !shift_before && !irq) shift_starts.push_back(env.clk_cycles);
      shift_before = shifting;
    });
  }

  // The hooks stay in their places, so later ones keep their indices
  ~run_probe() {
    env.before_clk[before_hook] = [] {};
    env.after_clk[after_hook] = [] {};
  }

  void arm(int memory) {
    mem = memory;
    update_mark = env.srams[mem]->update_cycles.size();
    start = request = irq = 0;
    shift_starts.clear();
    shift_before = false;
    env.srams[mem]->ops.clear();
    env.srams[mem]->trace_ops = true;
    armed = true;
  }

  void disarm() {
    armed = false;
    env.srams[mem]->trace_ops = false;
    edges.clear();
    for (const auto& op : env.srams[mem]->ops) edges.push_back(op.edge);
    env.srams[mem]->ops.clear();
  }

  hb_tb_env& env;
  size_t before_hook = 0;
  size_t after_hook = 0;
  bool armed = false;
  int mem = 0;
  size_t update_mark = 0;
  uint64_t start = 0;
  uint64_t request = 0;
  uint64_t irq = 0;
  bool shift_before = false;
  std::vector<uint64_t> shift_starts;
  std::vector<uint64_t> edges;
};

// One run and what it took
struct run_figures {
  bool done = false;
  uint64_t total = 0;
  uint64_t from_request = 0;
  std::vector<uint64_t> test_spans;
  std::vector<uint64_t> spans;
  uint64_t access_to_irq = 0;
  uint64_t update_to_irq = 0;
  uint64_t update_to_access = 0;
  uint64_t head = 0;
  uint64_t tail = 0;
  uint64_t end = 0;
};

class cycle_bench {
 public:
  cycle_bench(hb_tb_env& env_ref, run_probe& probe_ref, int mem_index, uint32_t hammer_count)
      : env(env_ref), probe(probe_ref), mem(mem_index), hammer(hammer_count) {}

  hb_ref_model model() const {
    hb_ref_model result(env.build, env.mems, env.nmem);
    result.param_write(hammer_entry, hammer);
    return result;
  }

  // Blank fuses leave every spare free, so a session with analysis tests both kinds
  int test_passes(const hb_run_cfg& run_cfg) const {
    if (!run_cfg.bira_en) return 0;
    return env.build.spare_cols > 0 ? 2 : 1;
  }

  uint64_t accesses_per_pass(int alg) const {
    uint64_t count = 0;
    for (const hb_op& op : model().op_stream(mem, alg)) count += op.kind == hb_op_kind::rwc ? 2 : 1;
    return count;
  }

  // Fresh BIST domain with blank fuses loaded, as a run with BIRA_EN needs
  bool bring_up(const char* label) {
    std::fill(env.fuse->array.begin(), env.fuse->array.end(), 0);
    if (!env.power_up(false)) return false;
    hb_tb_master& master = *env.masters[mem];
    master.traffic = false;
    master.grant_delay_max = 0;
    if (env.apb->write(hb_reg::cmd, hb_reg::cmd_repair_apply)) {
      env.error("%s: CMD.REPAIR_APPLY refused after power-up", label);
      return false;
    }
    uint32_t status = env.apb->read(hb_reg::fuse_status);
    for (int poll = 0; poll < 200 && (status & hb_reg::fs_busy); poll++) {
      env.run_cycles(100);
      status = env.apb->read(hb_reg::fuse_status);
    }
    bool idle = !(status & hb_reg::fs_busy);
    bool refused = env.apb->write(hb_reg::param + 4 * hammer_entry, hammer);
    return env.check(idle && (status & hb_reg::fs_loaded) && !refused,
                     "%s: FUSE_STATUS 0x%08x after loading blank fuses, PARAM write refused %d",
                     label, status, refused);
  }

  hb_run_cfg cfg(int alg, bool bira, bool repair) const {
    hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
    run_cfg.alg = alg;
    run_cfg.bira_en = bira;
    run_cfg.repair_en = repair;
    run_cfg.max_fails = 1u << 24;
    return run_cfg;
  }

  run_figures run(const hb_run_cfg& run_cfg, const char* label) {
    run_figures figures;
    env.run_cycles(20);
    probe.arm(mem);
    if (!start_run(env, run_cfg, false)) {
      probe.disarm();
      env.error("%s: CMD.START refused", label);
      return figures;
    }
    uint64_t passes = (run_cfg.repair_en ? spare_count(env) + 1 : 1) + test_passes(run_cfg);
    uint64_t limit = run_cycle_bound(env, run_cfg) * passes + passes * 4 * (chain_length(env) + 200) +
                     accesses_per_pass(run_cfg.alg) * passes * 2;
    env.wait_for([&] { return probe.irq != 0; }, limit);
    probe.disarm();
    if (!probe.irq || !probe.start || !probe.request) {
      env.error("%s: irq did not rise within %llu cycles of the start", label,
                static_cast<unsigned long long>(limit));
      return figures;
    }
    figures.done = true;
    figures.total = probe.irq - probe.start;
    figures.from_request = probe.irq - probe.request;

    // Passes of one program each, in access order, the spare test first
    uint64_t per_pass = accesses_per_pass(run_cfg.alg);
    size_t tests = test_passes(run_cfg);
    const std::vector<uint64_t>& edges = probe.edges;
    if (!env.check(per_pass && edges.size() % per_pass == 0 && edges.size() / per_pass > tests,
                   "%s: %zu test accesses, not %zu spare-test passes and some analysis passes of "
                   "%llu", label, edges.size(), tests, static_cast<unsigned long long>(per_pass)))
      return figures;
    for (size_t first = 0; first < edges.size(); first += per_pass) {
      uint64_t span = edges[first + per_pass - 1] - edges[first];
      (first / per_pass < tests ? figures.test_spans : figures.spans).push_back(span);
    }

    // Pass 1 starts at its first access. The last repair update before it is the table
    // broadcast that ends the spare test, or the run has none.
    uint64_t first_access = edges[tests * per_pass];
    figures.access_to_irq = probe.irq - first_access;
    const std::vector<uint64_t>& updates = env.srams[mem]->update_cycles;
    uint64_t update = 0;
    for (size_t n = probe.update_mark; n < updates.size(); n++)
      if (updates[n] < first_access) update = updates[n];
    if (update) {
      figures.update_to_irq = probe.irq - update;
      figures.update_to_access = first_access - update;
    }

    // From own_req to the first access of pass 1, from the last access of pass 1 to the
    // broadcast after it (or irq), and from the last access of the run to irq
    figures.head = first_access - probe.request;
    figures.end = probe.irq - edges.back();
    uint64_t last = edges[(tests + 1) * per_pass - 1];
    uint64_t end = probe.irq;
    for (uint64_t edge : probe.shift_starts)
      if (edge > last) {
        end = edge;
        break;
      }
    figures.tail = end - last;
    return figures;
  }

  // Passes of a run with BIRA_EN replayed on the model: each pass's fail cells from the
  // model, the entries from the next broadcast, checked against the cover rule and the
  // complete search. Returns the number of passes, 0 when the run cannot be judged.
  int check_repair(const hb_run_cfg& run_cfg, const std::vector<entries>& start_table,
                   const std::vector<size_t>& update_marks, uint64_t accesses_before,
                   const char* label) {
    int errors_before = env.errors;
    const hb_mem_model* snapshot = env.srams[mem]->snapshot();
    if (!env.check(snapshot != nullptr, "%s: the window of mem %d never opened", label, mem)) return 0;
    hb_mem_model copy = *snapshot;
    hb_ref_model reference = model();
    const std::vector<uint64_t>& history = env.srams[mem]->update_values;

    entries current = start_table[mem];
    uint64_t bits = bits_of(env, mem, current);
    copy.set_repair_bits(bits);
    size_t position = update_marks[mem];

    // Spare-test images and the table broadcast that ends the spare test
    int tests = 0;
    if (run_cfg.bira_en) {
      hb_spare_test spare_test(env.mems[mem], env.build.spare_rows, env.build.spare_cols, current);
      for (int kind = 0; kind < 2; kind++) {
        if (!spare_test.has_image(kind + 1)) continue;
        uint64_t image = bits_of(env, mem, spare_test.image(kind + 1));
        if (!env.check(position < history.size() && history[position] == image,
                       "%s: mem %d image %d should be 0x%llx", label, mem, kind + 1,
                       static_cast<unsigned long long>(image)))
          return 0;
        position++;
        tests++;
      }
      if (tests && !env.check(position < history.size() && history[position] == bits,
                              "%s: mem %d should get its table entries back after the spare test",
                              label, mem))
        return 0;
      if (tests) position++;
      env.check(tests == test_passes(run_cfg), "%s: mem %d had %d spare-test images, %d expected",
                label, mem, tests, test_passes(run_cfg));
    }

    int max_passes = run_cfg.repair_en ? spare_count(env) + 1 : 1;
    int passes = 0;
    uint32_t count = 0;
    bool fail = false;
    bool repaired = false;
    bool unrep = false;
    for (int pass = 1;; pass++) {
      std::vector<hb_mem_model*> pointers(env.nmem, nullptr);
      pointers[mem] = &copy;
      hb_run_cfg one = run_cfg;
      one.bira_en = false;
      one.repair_en = false;
      hb_run_result result = reference.run(one, pointers);
      passes = pass;
      count += result.mems[mem].count;
      fail |= result.mems[mem].fail;
      std::vector<hb_fail_cell> cells = fail_cells(env, mem, result.mems[mem]);
      if (cells.empty()) {
        repaired = pass > 1;
        break;
      }
      size_t next = position;
      while (next < history.size() && history[next] == bits) next++;
      if (pass == max_passes && run_cfg.repair_en) {
        unrep = true;
        break;
      }
      if (!cover_exists(env, current, cells)) {
        env.check(next == history.size(), "%s: pass %d has %zu fail cells and no cover, but mem %d "
                  "got new entries", label, pass, cells.size(), mem);
        unrep = true;
        break;
      }
      if (next == history.size()) {
        env.error("%s: pass %d has %zu fail cells (first row %d bit %d) and a cover, and no "
                  "broadcast gave mem %d new entries", label, pass, cells.size(), cells[0].row,
                  cells[0].bit, mem);
        unrep = true;
        break;
      }
      entries after = entries_of(env, mem, history[next]);
      for (int s = 0; s < spare_count(env); s++)
        if (current[s].valid)
          env.check(after[s].valid && after[s].target == current[s].target,
                    "%s: spare %d of mem %d moved from target %d in pass %d", label, s, mem,
                    current[s].target, pass);
      env.check(covers(env, current, after, cells),
                "%s: entries %s after pass %d leave some of its %zu fail cells uncovered", label,
                hb_spare_text(after, env.build.spare_rows).c_str(), pass, cells.size());
      env.info("%s: pass %d, %zu fail cells, entries now %s", label, pass, cells.size(),
               hb_spare_text(after, env.build.spare_rows).c_str());
      current = after;
      bits = history[next];
      copy.set_repair_bits(bits);
      position = next + 1;
      if (!run_cfg.repair_en) break;
    }
    for (size_t n = position; n < history.size(); n++)
      if (!env.check(history[n] == bits, "%s: mem %d repair register changed to 0x%llx after its "
                     "last pass", label, mem, static_cast<unsigned long long>(history[n])))
        break;

    // March C- maps against the exhaustive allocator of the model
    if (run_cfg.alg == HB_ALG_MARCHCM && run_cfg.repair_en) {
      hb_repair_alloc allocator(reference, mem);
      hb_alloc_result verdict = allocator.solve(*snapshot, start_table[mem]);
      env.check(verdict.failing == fail && (!fail || verdict.repairable == repaired),
                "%s: the allocator model says failing %d repairable %d, the replay failing %d "
                "repaired %d", label, verdict.failing, verdict.repairable, fail, repaired);
    }

    // Registers of the run
    uint32_t bit = 1u << mem;
    uint32_t status = env.apb->read(hb_reg::status);
    bool pass_expected = (!fail || repaired) && !unrep;
    env.check((status & 0xF) == (hb_reg::st_done | (pass_expected ? hb_reg::st_pass : 0)),
              "%s: STATUS 0x%08x, DONE and PASS %d expected", label, status, pass_expected);
    uint32_t err = env.apb->read(hb_reg::err);
    env.check(err == (unrep ? hb_reg::err_unrep : 0u), "%s: ERR 0x%03x, 0x%03x expected", label, err,
              unrep ? hb_reg::err_unrep : 0u);
    uint32_t mem_done = env.apb->read(hb_reg::mem_done);
    uint32_t mem_fail = env.apb->read(hb_reg::mem_fail);
    uint32_t mem_unrep = env.apb->read(hb_reg::mem_unrep);
    uint32_t mem_repaired = env.apb->read(hb_reg::mem_repaired);
    env.check(mem_done == bit, "%s: MEM_DONE 0x%08x, 0x%08x expected", label, mem_done, bit);
    env.check(mem_fail == (fail ? bit : 0), "%s: MEM_FAIL 0x%08x, model says %d", label, mem_fail, fail);
    env.check(mem_unrep == (unrep ? bit : 0), "%s: MEM_UNREP 0x%08x, model says %d", label, mem_unrep,
              unrep);
    env.check(mem_repaired == (repaired ? bit : 0), "%s: MEM_REPAIRED 0x%08x, model says %d", label,
              mem_repaired, repaired);
    uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * mem);
    uint32_t want = std::min<uint32_t>(count, HB_FAIL_COUNT_MAX);
    env.check((stat & 0xFFFF) == want, "%s: MEM_STAT.COUNT %u, model says %u over %d passes", label,
              stat & 0xFFFF, want, passes);
    env.check(((stat >> hb_reg::ms_fail) & 1) == fail && ((stat >> hb_reg::ms_unrep) & 1) == unrep &&
                  ((stat >> hb_reg::ms_repaired) & 1) == repaired,
              "%s: MEM_STAT 0x%08x, FAIL %d UNREP %d REPAIRED %d expected", label, stat, fail, unrep,
              repaired);
    uint64_t accesses = env.srams[mem]->test_reads + env.srams[mem]->test_writes - accesses_before;
    uint64_t expected = accesses_per_pass(run_cfg.alg) * (passes + tests);
    env.check(accesses == expected, "%s: %llu test accesses, %d spare-test and %d analysis "
              "passes give %llu", label, static_cast<unsigned long long>(accesses), tests, passes,
              static_cast<unsigned long long>(expected));

    // Every entry of the table and every repair register
    std::vector<entries> expected_table = start_table;
    expected_table[mem] = current;
    std::vector<entries> seen = read_table(env);
    for (int i = 0; i < env.nmem; i++) {
      env.check(hb_same_entries(seen[i], expected_table[i]), "%s: REPAIR of mem %d reads %s, %s expected",
                label, i, hb_spare_text(seen[i], env.build.spare_rows).c_str(),
                hb_spare_text(expected_table[i], env.build.spare_rows).c_str());
      uint64_t held = env.srams[i]->mem.repair_bits();
      uint64_t table_bits = bits_of(env, i, expected_table[i]);
      env.check(held == table_bits, "%s: mem %d repair register 0x%llx, the table gives 0x%llx", label,
                i, static_cast<unsigned long long>(held), static_cast<unsigned long long>(table_bits));
      if (i == mem) continue;
      const std::vector<uint64_t>& others = env.srams[i]->update_values;
      for (size_t n = update_marks[i]; n < others.size(); n++)
        if (!env.check(others[n] == table_bits, "%s: mem %d outside the run got 0x%llx at a broadcast",
                       label, i, static_cast<unsigned long long>(others[n])))
          break;
    }
    if (env.errors != errors_before) return 0;
    return passes;
  }

  // A run with BIRA_EN and its repair results
  run_figures analysed_run(const hb_run_cfg& run_cfg, int& passes, const char* label) {
    std::vector<entries> start_table = read_table(env);
    std::vector<size_t> marks;
    for (auto& sram : env.srams) marks.push_back(sram->update_values.size());
    uint64_t accesses = env.srams[mem]->test_reads + env.srams[mem]->test_writes;
    run_figures figures = run(run_cfg, label);
    passes = figures.done ? check_repair(run_cfg, start_table, marks, accesses, label) : 0;
    if (figures.done && passes)
      env.check(figures.spans.size() == static_cast<size_t>(passes),
                "%s: %zu passes at the memory, %d expected", label, figures.spans.size(), passes);
    return figures;
  }

  // A run without analysis, checked against the model
  run_figures plain_run(int alg, const char* label) {
    hb_run_cfg run_cfg = cfg(alg, false, false);
    run_figures figures = run(run_cfg, label);
    if (!figures.done) return figures;
    std::vector<hb_mem_model> copies;
    for (int i = 0; i < env.nmem; i++) {
      const hb_mem_model* snapshot = env.srams[i]->snapshot();
      copies.push_back(snapshot ? *snapshot : env.srams[i]->mem);
    }
    std::vector<hb_mem_model*> pointers;
    for (auto& copy : copies) pointers.push_back(&copy);
    compare_results(env, model().run(run_cfg, pointers), false, label);
    env.check(figures.spans.size() == 1, "%s: %zu passes at the memory, one expected", label,
              figures.spans.size());
    return figures;
  }

  hb_tb_env& env;
  run_probe& probe;
  int mem;
  uint32_t hammer;
};

std::string span_list(const std::vector<uint64_t>& spans) {
  std::string text;
  for (size_t k = 0; k < spans.size(); k++) text += (k ? "," : "") + std::to_string(spans[k]);
  return text.empty() ? "-" : text;
}

std::string added_list(const std::vector<uint64_t>& spans, uint64_t plain, uint64_t& worst) {
  std::string text;
  worst = 0;
  for (size_t k = 0; k < spans.size(); k++) {
    int64_t added = static_cast<int64_t>(spans[k]) - static_cast<int64_t>(plain);
    if (added > static_cast<int64_t>(worst)) worst = static_cast<uint64_t>(added);
    text += (k ? "," : "") + std::to_string(added);
  }
  return text.empty() ? "-" : text;
}

// Runs with analysis that +modes names: bira, bira+repair, or both by default
bool wanted_modes(hb_tb_env& env, bool run_mode[2]) {
  std::string modes = "," + env.plusarg("modes", "bira,bira+repair") + ",";
  run_mode[0] = modes.find(",bira,") != std::string::npos;
  run_mode[1] = modes.find(",bira+repair,") != std::string::npos;
  return env.check(run_mode[0] || run_mode[1], "+modes=%s names no mode",
                   env.plusarg("modes", "").c_str());
}

// Memories of the clean case: the deepest, and the smallest with the longest pipeline.
// +picks names either or both.
std::vector<int> clean_picks(hb_tb_env& env, const std::string& wanted) {
  int deepest = 0;
  int longest = -1;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_cfg& cfg = env.mems[i];
    if (cfg.depth > env.mems[deepest].depth) deepest = i;
    if (longest < 0) {
      longest = i;
      continue;
    }
    const hb_mem_cfg& best = env.mems[longest];
    int pipe = cfg.rlat + cfg.stages;
    int best_pipe = best.rlat + best.stages;
    if (pipe > best_pipe || (pipe == best_pipe && cfg.depth < best.depth)) longest = i;
  }
  std::vector<int> picks;
  if (wanted.find(",deepest,") != std::string::npos) picks.push_back(deepest);
  if (wanted.find(",longest,") != std::string::npos && (picks.empty() || longest != deepest))
    picks.push_back(longest);
  return picks;
}

}  // namespace

// AR-1: March C- with BIRA_EN and no fail against 10N+64 and the run without BIRA_EN

HB_TB_TEST(ar1_clean_cycles) {
  env.watchdog_cycles = 40000000;
  std::string wanted = "," + env.plusarg("picks", "deepest,longest") + ",";
  std::vector<int> picks = clean_picks(env, wanted);
  if (!env.check(!picks.empty(), "+picks=%s names no memory", env.plusarg("picks", "").c_str()))
    return;
  bool run_mode[2];
  if (!wanted_modes(env, run_mode)) return;
  run_probe probe(env);
  for (int mem : picks) {
    cycle_bench bench(env, probe, mem, 1);
    char label[96];
    std::snprintf(label, sizeof label, "mem %d clean", mem);
    clear_faults(env);
    if (!bench.bring_up(label)) return;
    uint64_t depth = env.mems[mem].depth;
    uint64_t bound = 10 * depth + 64;
    run_figures plain = bench.plain_run(HB_ALG_MARCHCM, label);
    if (!plain.done || plain.spans.empty()) continue;

    for (int repair = 0; repair < 2; repair++) {
      if (!run_mode[repair]) continue;
      if (repair && !bench.bring_up(label)) return;
      const char* mode = repair ? "bira+repair" : "bira";
      std::snprintf(label, sizeof label, "mem %d clean, %s", mem, mode);
      int passes = 0;
      run_figures bira = bench.analysed_run(bench.cfg(HB_ALG_MARCHCM, true, repair), passes, label);
      if (!bira.done || bira.spans.empty()) continue;
      std::printf("AR1 build=%s mem=%d depth=%llu rlat=%d stages=%d mode=%s run=%llu "
                  "spare_passes=%zu spare_spans=%s update_to_access=%llu update_to_irq=%llu "
                  "plain_request_to_irq=%llu pass=%llu plain_pass=%llu bound=%llu span=%llu "
                  "plain_span=%llu end=%llu plain_end=%llu\n",
                  HB_TB_BUILD_NAME, mem, static_cast<unsigned long long>(depth), env.mems[mem].rlat,
                  env.mems[mem].stages, mode, static_cast<unsigned long long>(bira.total),
                  bira.test_spans.size(), span_list(bira.test_spans).c_str(),
                  static_cast<unsigned long long>(bira.update_to_access),
                  static_cast<unsigned long long>(bira.update_to_irq),
                  static_cast<unsigned long long>(plain.from_request),
                  static_cast<unsigned long long>(bira.access_to_irq),
                  static_cast<unsigned long long>(plain.access_to_irq),
                  static_cast<unsigned long long>(bound),
                  static_cast<unsigned long long>(bira.spans[0]),
                  static_cast<unsigned long long>(plain.spans[0]),
                  static_cast<unsigned long long>(bira.end), static_cast<unsigned long long>(plain.end));
      env.check(passes == 1, "%s: %d passes, one expected without fails", label, passes);
      env.check(bira.access_to_irq <= bound,
                "%s: the analysis pass took %llu cycles from its first access to irq, bound "
                "10N+64 = %llu", label,
                static_cast<unsigned long long>(bira.access_to_irq),
                static_cast<unsigned long long>(bound));

      // Both runs are compared from the first access of the pass. START crosses from pclk
      // with a varying latency, the spare test holds the window from own_req on, and pass 1
      // starts later after the table broadcast than a plain run does after own_req.
      env.check(bira.access_to_irq == plain.access_to_irq && bira.spans[0] == plain.spans[0],
                "%s: pass 1 took %llu cycles from its first access to irq (accesses over %llu), "
                "without BIRA_EN %llu (%llu)", label,
                static_cast<unsigned long long>(bira.access_to_irq),
                static_cast<unsigned long long>(bira.spans[0]),
                static_cast<unsigned long long>(plain.access_to_irq),
                static_cast<unsigned long long>(plain.spans[0]));
    }
    env.masters[mem]->traffic = true;
    env.masters[mem]->grant_delay_max = 6;
  }
}

// AR-5: added cycles of a pass with fails and analysis against the specification's bound

HB_TB_TEST(ar5_fail_cycles) {
  env.watchdog_cycles = 100000000;
  int mem = static_cast<int>(env.plusarg_int("mem", 0));
  uint32_t hammer = static_cast<uint32_t>(env.plusarg_int("hammer", 32));
  std::string wanted = "," + env.plusarg("faults", "hammer,bitline,rows,every") + ",";
  if (!env.check(mem >= 0 && mem < env.nmem, "+mem=%d is not a memory of this build", mem)) return;
  bool run_mode[2];
  if (!wanted_modes(env, run_mode)) return;
  uint64_t bound = changing_words(env);
  run_probe probe(env);
  cycle_bench bench(env, probe, mem, hammer);
  int cases = 0;

  for (const fault_case& fault : fault_cases) {
    if (wanted.find("," + std::string(fault.name) + ",") == std::string::npos) continue;
    cases++;
    char label[96];
    std::snprintf(label, sizeof label, "mem %d %s", mem, fault.name);
    // The faults go in once the broadcast has cleared the last case's spares, because cell_of
    // follows the repair register
    clear_faults(env);
    if (!bench.bring_up(label)) return;
    int cells = fault.place(env, mem);
    run_figures plain = bench.plain_run(fault.alg, label);
    if (!plain.done || plain.spans.empty()) continue;
    hb_mem_result predicted;
    {
      std::vector<hb_mem_model*> pointers(env.nmem, nullptr);
      hb_mem_model copy = *env.srams[mem]->snapshot();
      pointers[mem] = &copy;
      predicted = bench.model().run(bench.cfg(fault.alg, false, false), pointers).mems[mem];
    }
    env.check(predicted.fail, "%s: the model finds no fail, so the case measures nothing", label);
    if (fault.alg == HB_ALG_DISTURB)
      env.check(predicted.count >= hammer, "%s: the model fails %u reads, the hammer alone gives %u",
                label, predicted.count, hammer);
    if (std::string(fault.name) == "every")
      env.check(predicted.count * 2 == bench.accesses_per_pass(fault.alg),
                "%s: the model fails %u reads of %llu accesses, every read must fail", label,
                predicted.count, static_cast<unsigned long long>(bench.accesses_per_pass(fault.alg)));

    for (int repair = 0; repair < 2; repair++) {
      if (!run_mode[repair]) continue;
      if (!bench.bring_up(label)) return;
      const char* mode = repair ? "bira+repair" : "bira";
      std::snprintf(label, sizeof label, "mem %d %s, %s", mem, fault.name, mode);
      int passes = 0;
      run_figures bira = bench.analysed_run(bench.cfg(fault.alg, true, repair), passes, label);
      if (!bira.done) continue;
      uint64_t worst = 0;
      std::string added = added_list(bira.spans, plain.spans[0], worst);
      std::printf("AR5 build=%s mem=%d depth=%llu case=%s cells=%d alg=%d hammer=%u mode=%s "
                  "fails=%u passes=%d plain_span=%llu spans=%s added=%s worst=%llu bound=%llu "
                  "cycles=%llu plain=%llu tail=%llu plain_tail=%llu\n",
                  HB_TB_BUILD_NAME, mem, static_cast<unsigned long long>(env.mems[mem].depth),
                  fault.name, cells, fault.alg, fault.alg == HB_ALG_DISTURB ? hammer : 1, mode,
                  predicted.count, passes, static_cast<unsigned long long>(plain.spans[0]),
                  span_list(bira.spans).c_str(), added.c_str(), static_cast<unsigned long long>(worst),
                  static_cast<unsigned long long>(bound), static_cast<unsigned long long>(bira.total),
                  static_cast<unsigned long long>(plain.total),
                  static_cast<unsigned long long>(bira.tail),
                  static_cast<unsigned long long>(plain.tail));
      for (size_t k = 0; k < bira.spans.size(); k++)
        env.check(bira.spans[k] >= plain.spans[0] && bira.spans[k] - plain.spans[0] <= bound,
                  "%s: pass %zu took %llu cycles from its first to its last access, the run "
                  "without BIRA_EN %llu, at most %llu more allowed", label, k + 1,
                  static_cast<unsigned long long>(bira.spans[k]),
                  static_cast<unsigned long long>(plain.spans[0]),
                  static_cast<unsigned long long>(bound));
    }
  }
  env.check(cases > 0, "+faults=%s names no case", env.plusarg("faults", "").c_str());
  env.masters[mem]->traffic = true;
  env.masters[mem]->grant_delay_max = 6;
}
