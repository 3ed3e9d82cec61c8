// Top-level tests of the spare test before allocation
#include <algorithm>
#include <cstdio>
#include <memory>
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

constexpr uint32_t spare_window = 0xC00;

using entries = hb_spare_set;
using table = std::vector<entries>;

int spare_count(hb_tb_env& env) { return env.build.spare_rows + env.build.spare_cols; }

bool is_row(hb_tb_env& env, int spare) { return spare < env.build.spare_rows; }

// Repair register contents

uint64_t bits_of(hb_tb_env& env, int mem, const entries& list) {
  hb_repair_table model(env.build, env.mems, env.nmem);
  model.set_entries(mem, list);
  return model.repair_bits(mem);
}

entries entries_of(hb_tb_env& env, int mem, uint64_t bits) {
  hb_mem_model decoder(env.mems[mem], env.build.spare_rows, env.build.spare_cols);
  decoder.set_repair_bits(bits);
  entries list(spare_count(env));
  for (int s = 0; s < spare_count(env); s++) {
    hb_spare spare = is_row(env, s) ? decoder.spare_row(s) : decoder.spare_col(s - env.build.spare_rows);
    list[s].valid = spare.valid;
    list[s].target = spare.valid ? spare.target : 0;
  }
  return list;
}

std::string text_of(hb_tb_env& env, const entries& list) {
  return hb_spare_text(list, env.build.spare_rows);
}

table read_table(hb_tb_env& env) {
  table seen(env.nmem, entries(spare_count(env)));
  for (int i = 0; i < env.nmem; i++)
    for (int s = 0; s < spare_count(env); s++)
      seen[i][s] = hb_repair_entry::from_reg(env.apb->read(hb_reg::repair + 16 * i + 4 * s));
  return seen;
}

// Spare-test records, as SPARE[i][s] shows them

using records = hb_spare_records;

std::string record_text(hb_tb_env& env, const records& list) {
  return hb_record_text(list, env.build.spare_rows);
}

bool allowed(hb_tb_env& env, const entries& list, const std::vector<bool>& fresh, const records& recs) {
  return hb_cover_allowed(list, fresh, env.build.spare_rows, recs);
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

bool cover_exists(hb_tb_env& env, const entries& current, const std::vector<hb_fail_cell>& cells,
                  const records& recs) {
  entries trial = current;
  std::vector<bool> fresh(current.size(), false);
  return hb_each_cover(trial, fresh, env.build.spare_rows, cells, recs, -1,
                       [](const hb_spare_set&, const std::vector<bool>&) { return true; });
}

// Faults by pin coordinates

hb_fault stuck(const hb_cell& cell, int value, const char* label) {
  hb_fault fault;
  fault.kind = hb_fault_kind::stuck_at;
  fault.victim = cell;
  fault.value = value;
  fault.label = label;
  return fault;
}

uint32_t pin_of(hb_tb_env& env, int mem, int row, int position) {
  return (static_cast<uint32_t>(row) << env.mems[mem].caw) | static_cast<uint32_t>(position);
}

// Main cell of a pin row, position and bit, whatever the repair register holds
hb_cell main_cell(hb_tb_env& env, int mem, int row, int position, int bit) {
  const hb_mem_model& model = env.srams[mem]->mem;
  int physical_row;
  int physical_position;
  model.physical(pin_of(env, mem, row, position), physical_row, physical_position);
  return {physical_row, model.bitline(bit, physical_position)};
}

int physical_row_of(hb_tb_env& env, int mem, int row) {
  int physical_row;
  int position;
  env.srams[mem]->mem.physical(pin_of(env, mem, row, 0), physical_row, position);
  return physical_row;
}

hb_cell spare_row_cell(hb_tb_env& env, int mem, int spare, int position, int bit) {
  const hb_mem_model& model = env.srams[mem]->mem;
  int physical_row;
  int physical_position;
  model.physical(pin_of(env, mem, 0, position), physical_row, physical_position);
  return {env.mems[mem].rows + spare, model.bitline(bit, physical_position)};
}

hb_cell spare_col_cell(hb_tb_env& env, int mem, int spare, int row, int position) {
  const hb_mem_cfg& cfg = env.mems[mem];
  int physical_row;
  int physical_position;
  env.srams[mem]->mem.physical(pin_of(env, mem, row, position), physical_row, physical_position);
  return {physical_row, cfg.width * cfg.cmux + spare * cfg.cmux + physical_position};
}

void inject(hb_tb_env& env, int mem, const hb_fault& fault) { env.srams[mem]->mem.inject(fault); }

// Every cell of one pin row fails, spare column cells on its wordline included
void dead_wordline(hb_tb_env& env, int mem, int row) {
  const hb_mem_cfg& cfg = env.mems[mem];
  for (int position = 0; position < cfg.cmux; position++) {
    for (int bit = 0; bit < cfg.width; bit++)
      inject(env, mem, stuck(main_cell(env, mem, row, position, bit), bit & 1, "dead wordline"));
    for (int j = 0; j < env.build.spare_cols; j++)
      inject(env, mem, stuck(spare_col_cell(env, mem, j, row, position), 1, "dead wordline"));
  }
}

// One bit stuck at 0 at one column position in every main row, and in the spare rows
void stuck_bitline(hb_tb_env& env, int mem, int bit, int position, bool into_spares) {
  for (int row = 0; row < env.mems[mem].rows; row++)
    inject(env, mem, stuck(main_cell(env, mem, row, position, bit), 0, "stuck bitline"));
  if (into_spares)
    for (int k = 0; k < env.build.spare_rows; k++)
      inject(env, mem, stuck(spare_row_cell(env, mem, k, position, bit), 0, "stuck bitline"));
}

void stuck_main(hb_tb_env& env, int mem, int row, int bit, int value = 1) {
  inject(env, mem, stuck(main_cell(env, mem, row, 0, bit), value, "single cell"));
}

// Session of one memory replayed on the model

struct outcome {
  bool judged = false;
  bool fail = false;
  bool repaired = false;
  bool unrep = false;
  int passes = 0;
  int test_passes = 0;
  uint32_t count = 0;
  entries final_entries;
  records recs;
  size_t table_update = 0;
};

hb_run_cfg mem_cfg(hb_tb_env& env, int mem, int alg) {
  hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
  run_cfg.alg = alg;
  run_cfg.max_fails = 1u << 24;
  return run_cfg;
}

hb_mem_result run_model(hb_tb_env& env, int mem, hb_mem_model& copy, uint64_t bits, int alg) {
  hb_ref_model model(env.build, env.mems, env.nmem);
  copy.set_repair_bits(bits);
  std::vector<hb_mem_model*> pointers(env.nmem, nullptr);
  pointers[mem] = &copy;
  return model.run(mem_cfg(env, mem, alg), pointers).mems[mem];
}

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

class session_replay {
 public:
  session_replay(hb_tb_env& env_ref, int alg_value) : env(env_ref), alg(alg_value) {}

  // The start contents are the snapshot taken as the window opened, and history the repair
  // register values from mark on
  outcome replay(int mem, const hb_mem_model& start_contents, const entries& start,
                 size_t mark, bool analysis, bool repair_en, const char* label) {
    outcome out;
    out.final_entries = start;
    out.recs.assign(spare_count(env), hb_spare_record());
    const std::vector<uint64_t>& history = env.srams[mem]->update_values;
    hb_mem_model copy = start_contents;
    uint64_t table_bits = bits_of(env, mem, start);
    size_t position = mark;
    while (position < history.size() && history[position] == table_bits) position++;

    // Spare test
    if (analysis) {
      hb_spare_test spare_test(env.mems[mem], env.build.spare_rows, env.build.spare_cols, start);
      for (int kind = 0; kind < 2; kind++) {
        if (!spare_test.has_image(kind + 1)) continue;
        entries image = spare_test.image(kind + 1);
        uint64_t image_bits = bits_of(env, mem, image);
        if (!env.check(position < history.size() && history[position] == image_bits,
                       "%s: mem %d image %d should be %s (0x%llx), the memory got %s", label, mem,
                       kind + 1, text_of(env, image).c_str(),
                       static_cast<unsigned long long>(image_bits),
                       position < history.size()
                           ? text_of(env, entries_of(env, mem, history[position])).c_str()
                           : "no further update"))
          return out;
        position++;
        out.test_passes++;
        hb_mem_result result = run_model(env, mem, copy, image_bits, alg);
        for (const hb_fail& fail : result.fails) spare_test.fail(kind + 1, fail.addr, fail.bits);
      }
      out.recs = spare_test.records();
      if (out.test_passes) {
        if (!env.check(position < history.size() && history[position] == table_bits,
                       "%s: mem %d should get its table entries %s back after the spare test",
                       label, mem, text_of(env, start).c_str()))
          return out;
        out.table_update = position;
        position++;
      }
      env.info("%s: mem %d spare test records %s", label, mem, record_text(env, out.recs).c_str());
    }

    // Analysis passes, each cover taken from the next broadcast that changes the memory
    entries current = start;
    uint64_t bits = table_bits;
    int max_passes = repair_en ? spare_count(env) + 1 : 1;
    for (int pass = 1;; pass++) {
      hb_mem_result result = run_model(env, mem, copy, bits, alg);
      out.passes = pass;
      out.count += result.count;
      out.fail |= result.fail;
      std::vector<hb_fail_cell> cells = fail_cells(env, mem, result);
      if (cells.empty()) {
        out.repaired = pass > 1;
        break;
      }
      if (!analysis) break;
      size_t next = position;
      while (next < history.size() && history[next] == bits) next++;
      if (pass == max_passes && repair_en) {
        out.unrep = true;
        break;
      }
      if (!cover_exists(env, current, cells, out.recs)) {
        env.check(next == history.size(), "%s: mem %d has no allowed cover in pass %d but got "
                  "new entries", label, mem, pass);
        env.info("%s: mem %d pass %d: %zu fail cells and no allowed cover", label, mem, pass,
                 cells.size());
        out.unrep = true;
        break;
      }
      if (next == history.size()) {
        env.error("%s: mem %d pass %d has %zu fail cells (first row %d bit %d) and an allowed "
                  "cover, and no broadcast gave it new entries", label, mem, pass, cells.size(),
                  cells[0].row, cells[0].bit);
        out.unrep = true;
        break;
      }
      entries after = entries_of(env, mem, history[next]);
      for (int s = 0; s < spare_count(env); s++) {
        after[s].fused = current[s].fused;
        if (current[s].valid)
          env.check(after[s].valid && after[s].target == current[s].target,
                    "%s: mem %d spare %d moved from target %d in pass %d", label, mem, s,
                    current[s].target, pass);
      }
      std::vector<bool> fresh = new_spares(current, after);
      env.check(covers(env, current, after, cells), "%s: mem %d entries %s leave fail cells of "
                "pass %d uncovered", label, mem, text_of(env, after).c_str(), pass);
      env.check(allowed(env, after, fresh, out.recs), "%s: mem %d entries %s use a spare whose "
                "recorded fails they do not hide (records %s)", label, mem,
                text_of(env, after).c_str(), record_text(env, out.recs).c_str());
      env.info("%s: mem %d pass %d: %zu fail cells, entries now %s", label, mem, pass, cells.size(),
               text_of(env, after).c_str());
      current = after;
      bits = history[next];
      position = next + 1;
      out.final_entries = current;
      if (!repair_en) break;
    }
    for (size_t n = position; n < history.size(); n++)
      if (!env.check(history[n] == bits, "%s: mem %d repair register changed to %s after its "
                     "session", label, mem, text_of(env, entries_of(env, mem, history[n])).c_str()))
        break;
    out.judged = true;
    return out;
  }

  hb_tb_env& env;
  int alg;
};

// Every memory's record through the SPARE window
int check_records(hb_tb_env& env, const std::vector<records>& expected, const char* label) {
  int before = env.errors;
  for (int i = 0; i < env.nmem; i++)
    for (int s = 0; s < spare_count(env); s++) {
      uint32_t value = env.apb->read(spare_window + 16 * i + 4 * s);
      uint32_t want = expected[i][s].reg();
      env.check(value == want, "%s: SPARE[%d][%d] reads 0x%08x, 0x%08x expected (%s)", label, i, s,
                value, want, record_text(env, expected[i]).c_str());
    }
  return env.errors - before;
}

// REPAIR window and repair registers against a table
int check_table(hb_tb_env& env, const table& expected, const char* label) {
  int before = env.errors;
  table seen = read_table(env);
  for (int i = 0; i < env.nmem; i++) {
    env.check(hb_same_entries(seen[i], expected[i]), "%s: REPAIR of mem %d reads %s, %s expected", label,
              i, text_of(env, seen[i]).c_str(), text_of(env, expected[i]).c_str());
    uint64_t held = env.srams[i]->mem.repair_bits();
    uint64_t want = bits_of(env, i, expected[i]);
    env.check(held == want, "%s: mem %d repair register holds %s, the table gives %s", label, i,
              text_of(env, entries_of(env, i, held)).c_str(), text_of(env, expected[i]).c_str());
  }
  return env.errors - before;
}

// At every rep_update, a memory whose window is clear must get exactly its table entries
class window_watch {
 public:
  explicit window_watch(hb_tb_env& env_ref) : env(env_ref) {
    hook = env.after_clk.size();
    env.after_clk.push_back([this] { sample(); });
    seen.assign(env.nmem, 0);
  }

  ~window_watch() { env.after_clk[hook] = [] {}; }

  void arm(const table& current) {
    expected = current;
    for (int i = 0; i < env.nmem; i++) seen[i] = env.srams[i]->update_values.size();
    armed = true;
  }

  void sample() {
    if (!armed) return;
    for (int i = 0; i < env.nmem; i++) {
      const hb_tb_sram& sram = *env.srams[i];
      if (sram.update_values.size() == seen[i]) continue;
      seen[i] = sram.update_values.size();
      updates++;
      if (sram.window) continue;
      uint64_t want = bits_of(env, i, expected[i]);
      if (sram.update_values.back() != want) {
        violations++;
        env.error("mem %d outside its window got %s at a broadcast, its table entries are %s", i,
                  text_of(env, entries_of(env, i, sram.update_values.back())).c_str(),
                  text_of(env, expected[i]).c_str());
      }
    }
  }

  hb_tb_env& env;
  size_t hook = 0;
  bool armed = false;
  table expected;
  std::vector<size_t> seen;
  uint64_t updates = 0;
  int violations = 0;
};

// One memory's run with BIRA_EN and its checks

struct session_case {
  int mem = 0;
  int alg = HB_ALG_MARCHCM;
  bool repair_en = true;
};

struct run_marks {
  table start;
  std::vector<size_t> updates;
  std::vector<uint64_t> accesses;
};

run_marks mark_run(hb_tb_env& env) {
  run_marks marks;
  marks.start = read_table(env);
  for (auto& sram : env.srams) {
    marks.updates.push_back(sram->update_values.size());
    marks.accesses.push_back(sram->test_reads + sram->test_writes);
  }
  return marks;
}

uint64_t accesses_per_pass(hb_tb_env& env, int mem, int alg) {
  uint64_t count = 0;
  for (const hb_op& op : hb_ref_model(env.build, env.mems, env.nmem).op_stream(mem, alg))
    count += op.kind == hb_op_kind::rwc ? 2 : 1;
  return count;
}

uint64_t session_bound(hb_tb_env& env, const hb_run_cfg& run_cfg) {
  uint64_t chain = 0;
  for (int i = 0; i < env.nmem; i++)
    chain += env.build.spare_rows * (1 + env.mems[i].raw) + env.build.spare_cols * (1 + env.mems[i].bw);
  uint64_t passes = spare_count(env) + 3;
  return run_cycle_bound(env, run_cfg) * passes + passes * 2 * (2 * chain + 216) + 20000;
}

// Checks MEM_* and MEM_STAT of the run's memories and the table against the replay
int check_run(hb_tb_env& env, const std::vector<int>& mems, const std::vector<outcome>& outs,
              const run_marks& marks, int alg, const char* label) {
  int before = env.errors;
  uint32_t fail = 0;
  uint32_t unrep = 0;
  uint32_t repaired = 0;
  uint32_t tested = 0;
  bool pass = true;
  table expected = marks.start;
  std::vector<records> recs(env.nmem, records(spare_count(env)));
  for (size_t n = 0; n < mems.size(); n++) {
    int mem = mems[n];
    const outcome& out = outs[n];
    tested |= 1u << mem;
    fail |= out.fail ? 1u << mem : 0;
    unrep |= out.unrep ? 1u << mem : 0;
    repaired |= out.repaired ? 1u << mem : 0;
    pass &= (!out.fail || out.repaired) && !out.unrep;
    expected[mem] = out.final_entries;
    recs[mem] = out.recs;
    uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * mem);
    uint32_t count = std::min<uint32_t>(out.count, HB_FAIL_COUNT_MAX);
    env.check((stat & 0xFFFF) == count && ((stat >> hb_reg::ms_fail) & 1) == out.fail &&
                  ((stat >> hb_reg::ms_unrep) & 1) == out.unrep &&
                  ((stat >> hb_reg::ms_repaired) & 1) == out.repaired,
              "%s: mem %d MEM_STAT 0x%08x, COUNT %u FAIL %d UNREP %d REPAIRED %d expected", label,
              mem, stat, count, out.fail, out.unrep, out.repaired);
    uint64_t accesses = env.srams[mem]->test_reads + env.srams[mem]->test_writes - marks.accesses[mem];
    uint64_t want = accesses_per_pass(env, mem, alg) * (out.passes + out.test_passes);
    env.check(accesses == want, "%s: mem %d saw %llu test accesses, %d spare-test and %d analysis "
              "passes give %llu", label, mem, static_cast<unsigned long long>(accesses),
              out.test_passes, out.passes, static_cast<unsigned long long>(want));
  }
  uint32_t all = hb_reg::mem_mask(env.nmem);
  uint32_t seen_fail = env.apb->read(hb_reg::mem_fail);
  uint32_t seen_unrep = env.apb->read(hb_reg::mem_unrep);
  uint32_t seen_repaired = env.apb->read(hb_reg::mem_repaired);
  uint32_t seen_done = env.apb->read(hb_reg::mem_done);
  env.check(seen_fail == (fail & all), "%s: MEM_FAIL 0x%08x, 0x%08x expected", label, seen_fail, fail);
  env.check(seen_unrep == (unrep & all), "%s: MEM_UNREP 0x%08x, 0x%08x expected", label, seen_unrep,
            unrep);
  env.check(seen_repaired == (repaired & all), "%s: MEM_REPAIRED 0x%08x, 0x%08x expected", label,
            seen_repaired, repaired);
  env.check(seen_done == (tested & all), "%s: MEM_DONE 0x%08x, 0x%08x expected", label, seen_done,
            tested);
  uint32_t status = env.apb->read(hb_reg::status);
  env.check((status & 0xF) == (hb_reg::st_done | (pass ? hb_reg::st_pass : 0)),
            "%s: STATUS 0x%08x, DONE and PASS %d expected", label, status, pass);
  uint32_t err = env.apb->read(hb_reg::err);
  env.check(err == (unrep ? hb_reg::err_unrep : 0u), "%s: ERR 0x%03x, 0x%03x expected", label, err,
            unrep ? hb_reg::err_unrep : 0u);
  check_table(env, expected, label);
  check_records(env, recs, label);
  return env.errors - before;
}

// Blank or preloaded fuses, loaded by CMD.REPAIR_APPLY with por_en low
bool bring_up(hb_tb_env& env, const char* label) {
  if (!env.power_up(false)) return false;
  if (env.apb->write(hb_reg::cmd, hb_reg::cmd_repair_apply)) {
    env.error("%s: CMD.REPAIR_APPLY refused after power-up", label);
    return false;
  }
  uint32_t status = env.apb->read(hb_reg::fuse_status);
  for (int poll = 0; poll < 200 && (status & hb_reg::fs_busy); poll++) {
    env.run_cycles(100);
    status = env.apb->read(hb_reg::fuse_status);
  }
  return env.check(!(status & hb_reg::fs_busy) && (status & hb_reg::fs_loaded),
                   "%s: FUSE_STATUS 0x%08x after the load", label, status);
}

// A run with BIRA_EN on some memories, replayed and checked
std::vector<outcome> analysed_run(hb_tb_env& env, const std::vector<int>& mems, bool repair_en,
                                  const char* label) {
  uint32_t mask = 0;
  for (int mem : mems) mask |= 1u << mem;
  hb_run_cfg run_cfg = march_cfg(env, groups_of(env, mask), mask);
  run_cfg.bira_en = true;
  run_cfg.repair_en = repair_en;
  run_marks marks = mark_run(env);
  std::vector<outcome> outs;
  if (!start_run(env, run_cfg, false)) {
    env.error("%s: CMD.START refused", label);
    return outs;
  }
  if (!wait_run_done(env, session_bound(env, run_cfg))) return outs;
  session_replay replay(env, HB_ALG_MARCHCM);
  for (int mem : mems) {
    const hb_mem_model* snapshot = env.srams[mem]->snapshot();
    if (!env.check(snapshot != nullptr, "%s: the window of mem %d never opened", label, mem)) return {};
    outs.push_back(replay.replay(mem, *snapshot, marks.start[mem], marks.updates[mem], true,
                                 repair_en, label));
  }
  for (const outcome& out : outs)
    if (!out.judged) return outs;
  check_run(env, mems, outs, marks, HB_ALG_MARCHCM, label);
  return outs;
}

void quiet(hb_tb_env& env, int mem) {
  env.masters[mem]->traffic = false;
}

// The memory of the directed cases: the deepest of up to 1,024 words with read latency 2 and
// one stage, 1,024 words on the large build and 1,000 on the small one and on large8
int directed_mem(hb_tb_env& env) {
  int pick = -1;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_cfg& cfg = env.mems[i];
    if (cfg.depth > 1024 || cfg.rlat != 2 || cfg.stages != 1) continue;
    if (pick < 0 || cfg.depth > env.mems[pick].depth) pick = i;
  }
  if (pick < 0) throw hb_tb_fatal("no memory of up to 1,024 words with L = 2 and one stage");
  return pick;
}

// Waits until a memory of the session gets its n-th test image, as the test targets make it
bool wait_image(hb_tb_env& env, int mem, const entries& start, size_t mark, int n, uint64_t limit) {
  hb_spare_test spare_test(env.mems[mem], env.build.spare_rows, env.build.spare_cols, start);
  std::vector<uint64_t> images;
  for (int image = 1; image <= 2; image++)
    if (spare_test.has_image(image)) images.push_back(bits_of(env, mem, spare_test.image(image)));
  if (!env.check(n <= static_cast<int>(images.size()), "mem %d has no image %d", mem, n)) return false;
  uint64_t want = images[n - 1];
  size_t seen = mark;
  return env.wait_for(
      [&] {
        const std::vector<uint64_t>& history = env.srams[mem]->update_values;
        for (; seen < history.size(); seen++)
          if (history[seen] == want) return true;
        return false;
      },
      limit);
}

}  // namespace

// AR-2: a run after ready on one memory while the masters use every other memory

HB_TB_TEST(spare_traffic) {
  env.watchdog_cycles = 40000000;
  if (!bring_up(env, "traffic")) return;
  int mem = directed_mem(env);
  quiet(env, mem);
  stuck_main(env, mem, 9, 3);
  window_watch watch(env);
  watch.arm(read_table(env));
  std::vector<uint64_t> data_errors;
  std::vector<uint64_t> traffic;
  std::vector<uint64_t> violations;
  for (int i = 0; i < env.nmem; i++) {
    data_errors.push_back(env.masters[i]->data_errors);
    traffic.push_back(env.srams[i]->fn_reads + env.srams[i]->fn_writes);
    violations.push_back(env.srams[i]->mode_violations);
  }
  std::vector<outcome> outs = analysed_run(env, {mem}, true, "traffic");
  if (!outs.empty())
    env.check(outs[0].repaired, "traffic: mem %d with one stuck cell was not repaired", mem);
  for (int i = 0; i < env.nmem; i++) {
    if (i == mem) continue;
    env.check(env.masters[i]->data_errors == data_errors[i], "traffic: master %d saw %llu wrong "
              "words during the run", i,
              static_cast<unsigned long long>(env.masters[i]->data_errors - data_errors[i]));
    env.check(env.srams[i]->fn_reads + env.srams[i]->fn_writes > traffic[i],
              "traffic: mem %d had no functional access during the run", i);
    env.check(env.srams[i]->mode_violations == violations[i],
              "traffic: mem %d got an access outside its mode", i);
  }
  env.info("traffic: %llu repair register updates watched, %d outside a window with other entries",
           static_cast<unsigned long long>(watch.updates), watch.violations);
  env.check(watch.updates > 0, "traffic: no broadcast during the run");
}

// AR-3: directed maps whose faults reach into the spares, against the complete search

HB_TB_TEST(spare_maps) {
  env.watchdog_cycles = 40000000;
  int mem = directed_mem(env);
  const hb_mem_cfg& cfg = env.mems[mem];
  const char* names[3] = {"dead wordline", "bitline into the spare rows",
                          "spare row failing under the cover's column"};
  for (int map = 0; map < 3; map++) {
    clear_faults(env);
    if (!bring_up(env, names[map])) return;
    quiet(env, mem);
    if (map == 0) {
      // The dead row 5 is seen by both spare columns in image 2, and bit 3 needs a column
      dead_wordline(env, mem, 5);
      for (int row : {10, 20, 30}) stuck_main(env, mem, row, 3);
    } else if (map == 1) {
      stuck_bitline(env, mem, cfg.width - 3, 1, true);
      stuck_main(env, mem, 17, 2);
      stuck_main(env, mem, 40, 5, 0);
    } else {
      inject(env, mem, stuck(spare_row_cell(env, mem, 0, 0, 6), 1, "spare row cell"));
      stuck_bitline(env, mem, 6, 2, false);
      for (int bit = 0; bit < cfg.width; bit += 5) stuck_main(env, mem, 33, bit);
    }
    std::vector<outcome> outs = analysed_run(env, {mem}, true, names[map]);
    if (outs.empty() || !outs[0].judged) continue;
    const outcome& out = outs[0];
    env.info("%s: mem %d ends with %s, records %s", names[map], mem,
             text_of(env, out.final_entries).c_str(), record_text(env, out.recs).c_str());
    env.check(out.fail, "%s: the map makes no fail", names[map]);

    // The complete search on the whole map, and a clean March C- with what the block chose
    if (out.repaired) {
      hb_ref_model model(env.build, env.mems, env.nmem);
      hb_repair_alloc allocator(model, mem);
      hb_repair_check retest = allocator.check(env.srams[mem]->mem, out.final_entries);
      env.check(retest.pass, "%s: reported repaired with %s, which leaves %u fails", names[map],
                text_of(env, out.final_entries).c_str(), retest.count);
    }
    if (env.build.spare_cols)
      env.check(out.repaired, "%s: a cover that the spare rules allow exists, but mem %d is not "
                "repaired", names[map], mem);
  }
}

// AR-4: a reset of the BIST domain in each image with por_en high

HB_TB_TEST(spare_resets) {
  env.watchdog_cycles = 80000000;
  int mem = directed_mem(env);
  int other = (mem + 3) % env.nmem;
  env.fuse->blank();
  env.fuse->preload_record(0, other, 0, 7);
  if (env.build.spare_rows > 1) env.fuse->preload_record(1, mem, env.build.spare_rows - 1, 2);
  hb_repair_table fused(env.build, env.mems, env.nmem);
  fused.load(env.fuse->array);
  table expected(env.nmem);
  for (int i = 0; i < env.nmem; i++) expected[i] = fused.entries(i);
  int images = 0;
  for (int s = 0; s < spare_count(env); s++)
    if (!expected[mem][s].valid) images |= is_row(env, s) ? 1 : 2;
  int count = (images & 1) + ((images >> 1) & 1);
  if (!env.check(count > 0, "mem %d has no free spare, so no image to reset in", mem)) return;

  int first = static_cast<int>(env.plusarg_int("image", 1));
  int last = static_cast<int>(env.plusarg_int("image", count));
  if (!env.check(first >= 1 && last <= count, "+image=%d: mem %d has %d images", last, mem, count))
    return;

  // The reset in one image leads into the power-on sequence, which the next image starts from
  if (!env.power_up(true)) return;
  for (int image = first; image <= last; image++) {
    char label[64];
    std::snprintf(label, sizeof label, "reset in image %d", image);
    quiet(env, mem);
    check_table(env, expected, "before the run");
    hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
    run_cfg.bira_en = true;
    run_cfg.repair_en = true;
    size_t mark = env.srams[mem]->update_values.size();
    if (!start_run(env, run_cfg, false)) {
      env.error("%s: CMD.START refused", label);
      return;
    }
    if (!wait_image(env, mem, expected[mem], mark, image, session_bound(env, run_cfg))) {
      env.error("%s: mem %d never got image %d", label, mem, image);
      return;
    }

    // Into the image's pass, then rst_n alone
    env.run_cycles(200 + env.rng() % 200);
    env.set_rst_n(false);
    env.run_cycles(3);
    env.set_rst_n(true);
    if (!env.wait_ready(env.por_cycle_bound() * 3)) {
      env.error("%s: ready did not rise after the reset", label);
      return;
    }
    check_table(env, expected, label);

    // rst_n clears every record, and a power-on without analysis tests no spare
    check_records(env, std::vector<records>(env.nmem, records(spare_count(env))), label);
  }
}

// Faulty spares that a cover must leave out, and a test target next to a fused entry

HB_TB_TEST(spare_faulty) {
  env.watchdog_cycles = 40000000;
  int mem = directed_mem(env);
  const hb_mem_cfg& cfg = env.mems[mem];

  // Spare row 0 and spare column 0 fail at more positions than they can record, so the row
  // and the bitline must take the other spares
  clear_faults(env);
  env.fuse->blank();
  if (!bring_up(env, "faulty spares")) return;
  quiet(env, mem);
  for (int bit = 9; bit < 12; bit++)
    inject(env, mem, stuck(spare_row_cell(env, mem, 0, 1, bit), 1, "spare row cell"));
  for (int row = 60; row < 63 && env.build.spare_cols; row++)
    inject(env, mem, stuck(spare_col_cell(env, mem, 0, row, 3), 1, "spare column cell"));
  for (int bit = 0; bit < cfg.width; bit += 3) stuck_main(env, mem, 21, bit);
  if (env.build.spare_cols) stuck_bitline(env, mem, 4, 0, false);
  std::vector<outcome> outs = analysed_run(env, {mem}, true, "faulty spares");
  if (!outs.empty() && outs[0].judged) {
    if (env.build.spare_cols)
      env.check(outs[0].repaired && !outs[0].final_entries[0].valid &&
                    !outs[0].final_entries[env.build.spare_rows].valid,
                "faulty spares: mem %d ends with %s, a repair on spare row 1 and spare column 1 "
                "expected", mem, text_of(env, outs[0].final_entries).c_str());
    else
      env.check(outs[0].unrep, "faulty spares: mem %d ends with %s, unrepairable expected because "
                "its only spare row recorded a fail", mem, text_of(env, outs[0].final_entries).c_str());
  }

  // A fused spare row 0 on row 0, so spare row 1 is tested on row 1
  if (env.build.spare_rows < 2) return;
  clear_faults(env);
  env.fuse->blank();
  env.fuse->preload_record(0, mem, 0, 0);
  if (!bring_up(env, "fused neighbor")) return;
  quiet(env, mem);
  inject(env, mem, stuck(spare_row_cell(env, mem, 1, 0, 8), 1, "spare row cell"));
  stuck_main(env, mem, 50, 11);
  outs = analysed_run(env, {mem}, true, "fused neighbor");
  if (!outs.empty() && outs[0].judged)
    env.check(outs[0].recs[1].tested && outs[0].recs[1].count == 1 && outs[0].recs[1].pos[0] == 8,
              "fused neighbor: spare row 1 records %s, bit 8 expected", record_text(env, outs[0].recs).c_str());
}

// An abort through the TAP during each image: the table is back in every memory before
// the requests fall

HB_TB_TEST(spare_abort) {
  env.watchdog_cycles = 40000000;
  int mem = directed_mem(env);
  int count = env.build.spare_cols ? 2 : 1;
  for (int image = 1; image <= count; image++) {
    char label[64];
    std::snprintf(label, sizeof label, "abort in image %d", image);
    clear_faults(env);
    if (!bring_up(env, label)) return;
    quiet(env, mem);
    stuck_main(env, mem, 12, 1);
    table start = read_table(env);

    // The register of the session memory when its request falls
    bool requested = false;
    bool checked = false;
    uint64_t at_release = 0;
    size_t hook = env.after_clk.size();
    env.after_clk.push_back([&] {
      bool req = get_bit(env.top->own_req, mem);
      if (requested && !req && !checked) {
        at_release = env.srams[mem]->mem.repair_bits();
        checked = true;
      }
      requested = req;
    });

    hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
    run_cfg.bira_en = true;
    run_cfg.repair_en = true;
    size_t mark = env.srams[mem]->update_values.size();
    if (!start_run(env, run_cfg, false)) {
      env.error("%s: CMD.START refused", label);
      env.after_clk[hook] = [] {};
      continue;
    }
    if (!wait_image(env, mem, start[mem], mark, image, session_bound(env, run_cfg))) {
      env.error("%s: mem %d never got image %d", label, mem, image);
      env.after_clk[hook] = [] {};
      continue;
    }
    env.run_cycles(100 + env.rng() % 300);
    if (reg_write(env, true, hb_reg::cmd, hb_reg::cmd_abort))
      env.error("%s: CMD.ABORT through the TAP refused", label);
    if (wait_run_done(env, session_bound(env, run_cfg), true)) {
      uint32_t status = env.apb->read(hb_reg::status);
      env.check((status & hb_reg::st_aborted) && !(status & hb_reg::st_pass),
                "%s: STATUS 0x%08x, ABORTED expected", label, status);
      env.check(!(env.apb->read(hb_reg::mem_done) >> mem & 1), "%s: MEM_DONE set for mem %d", label,
                mem);
      env.check(checked && at_release == bits_of(env, mem, start[mem]),
                "%s: mem %d held %s when its request fell, its table entries are %s", label, mem,
                text_of(env, entries_of(env, mem, at_release)).c_str(),
                text_of(env, start[mem]).c_str());
      check_table(env, start, label);
    }
    env.after_clk[hook] = [] {};
  }
}

// Power-on with por_repair_en: a clean set and one faulty spare, with the time to ready

HB_TB_TEST(spare_por) {
  env.watchdog_cycles = 200000000;
  int mem = directed_mem(env);
  int first = static_cast<int>(env.plusarg_int("faulty", 0));
  int last = static_cast<int>(env.plusarg_int("faulty", 1));
  for (int faulty = first; faulty <= last; faulty++) {
    const char* label = faulty ? "power-on, faulty spare" : "power-on, clean";
    clear_faults(env);
    env.fuse->blank();
    if (faulty) {
      inject(env, mem, stuck(spare_row_cell(env, mem, 0, 0, 4), 1, "spare row cell"));
      stuck_main(env, mem, 70, 4);
    }
    std::vector<size_t> marks;
    for (auto& sram : env.srams) marks.push_back(sram->update_values.size());
    arm_snapshots(env);
    quiet(env, mem);
    if (!env.power_up(true, true)) continue;
    uint64_t cycles = env.ready_rise_cycle - env.rst_release_cycle;
    std::printf("SPARE_POR build=%s case=%s ready_cycles=%llu\n", HB_TB_BUILD_NAME,
                faulty ? "faulty_spare" : "clean", static_cast<unsigned long long>(cycles));

    // Every memory ran its spare test in its group's session
    session_replay replay(env, HB_ALG_MARCHCM);
    table empty(env.nmem, entries(spare_count(env)));
    table expected = empty;
    std::vector<records> recs(env.nmem, records(spare_count(env)));
    bool pass = true;
    for (int i = 0; i < env.nmem; i++) {
      const hb_mem_model* snapshot = env.srams[i]->snapshot();
      if (!env.check(snapshot != nullptr, "%s: no start copy of mem %d", label, i)) return;
      outcome out = replay.replay(i, *snapshot, empty[i], marks[i], true, true, label);
      if (!out.judged) continue;
      expected[i] = out.final_entries;
      recs[i] = out.recs;
      pass &= (!out.fail || out.repaired) && !out.unrep;
      bool small = env.build.spare_cols == 0;
      if (i == mem && faulty)
        env.check(small ? out.recs[0].more && out.unrep
                        : out.recs[0].count == 1 && out.recs[0].pos[0] == 4 && out.repaired,
                  "%s: mem %d records %s and ends with %s", label, mem,
                  record_text(env, out.recs).c_str(), text_of(env, out.final_entries).c_str());
    }
    env.check(!!env.top->ready_pass == pass, "%s: ready_pass %d, %d expected", label,
              env.top->ready_pass, pass);
    check_table(env, expected, label);
    check_records(env, recs, label);
  }
}
