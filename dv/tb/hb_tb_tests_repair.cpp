// Top-level tests of the repair path
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_fuse.h"
#include "hb_tb_master.h"
#include "hb_repair_model.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tap.h"
#include "hb_tb_tests.h"

namespace {

constexpr int ms_unrep = 19;
constexpr int ms_repaired = 20;
constexpr uint32_t fs_busy = 1u << 0;
constexpr uint32_t fs_loaded = 1u << 1;
constexpr uint32_t err_fuse = 1u << HB_ERR_FUSE;
constexpr uint32_t err_repair = 1u << HB_ERR_REPAIR;
constexpr uint32_t err_unrep = 1u << HB_ERR_UNREP;

using cell_set = std::set<std::pair<int, int>>;

int spare_count(hb_tb_env& env) { return env.build.spare_rows + env.build.spare_cols; }

bool is_column(hb_tb_env& env, int spare) { return spare >= env.build.spare_rows; }

int target_limit(hb_tb_env& env, int mem, int spare) {
  return is_column(env, spare) ? env.mems[mem].width : 1 << env.mems[mem].raw;
}

// Repair table

using entry = hb_repair_entry;
using entries = hb_spare_set;
using table = std::vector<entries>;

table empty_table(hb_tb_env& env) { return table(env.nmem, entries(spare_count(env))); }

hb_repair_table model_table(hb_tb_env& env, const table& current) {
  hb_repair_table model(env.build, env.mems, env.nmem);
  for (int i = 0; i < env.nmem; i++) model.set_entries(i, current[i]);
  return model;
}

uint64_t bits_of(hb_tb_env& env, int mem, const entries& list) {
  hb_repair_table model(env.build, env.mems, env.nmem);
  model.set_entries(mem, list);
  return model.repair_bits(mem);
}

entries entries_of(hb_tb_env& env, int mem, uint64_t bits) {
  entries list(spare_count(env));
  int offset = 0;
  for (int s = 0; s < spare_count(env); s++) {
    int width = is_column(env, s) ? env.mems[mem].bw : env.mems[mem].raw;
    list[s].target = static_cast<int>((bits >> offset) & ((1u << width) - 1));
    list[s].valid = (bits >> (offset + width)) & 1;
    if (!list[s].valid) list[s].target = 0;
    offset += width + 1;
  }
  return list;
}

std::string describe(hb_tb_env& env, const entries& list) {
  std::string text;
  for (int s = 0; s < spare_count(env); s++) {
    char part[48];
    if (list[s].valid)
      std::snprintf(part, sizeof part, "%s%d=%d%s", is_column(env, s) ? "c" : "r",
                    is_column(env, s) ? s - env.build.spare_rows : s, list[s].target,
                    list[s].fused ? "f" : "");
    else
      std::snprintf(part, sizeof part, "%s%d=-", is_column(env, s) ? "c" : "r",
                    is_column(env, s) ? s - env.build.spare_rows : s);
    text += (s ? " " : "") + std::string(part);
  }
  return text;
}

table read_table(hb_tb_env& env) {
  table seen = empty_table(env);
  for (int i = 0; i < env.nmem; i++)
    for (int s = 0; s < spare_count(env); s++) {
      uint32_t value = env.apb->read(hb_reg::repair + 16 * i + 4 * s);
      seen[i][s] = hb_repair_entry::from_reg(value);
      if (value & ~0x31FFFu)
        env.error("REPAIR[%d][%d] 0x%08x has bits set outside its fields", i, s, value);
    }
  return seen;
}

// Compares the REPAIR window and every memory's repair register with the expected table
int check_table(hb_tb_env& env, const table& expected, const char* label) {
  int before = env.errors;
  table seen = read_table(env);
  for (int i = 0; i < env.nmem; i++) {
    bool same = hb_same_entries(seen[i], expected[i]);
    for (const entry& a : seen[i])
      if (!a.valid && (a.target || a.fused)) same = false;
    env.check(same, "%s: mem %d REPAIR reads %s, expected %s", label, i,
              describe(env, seen[i]).c_str(), describe(env, expected[i]).c_str());
    uint64_t bits = env.srams[i]->mem.repair_bits();
    uint64_t want = bits_of(env, i, expected[i]);
    env.check(bits == want, "%s: mem %d repair register 0x%llx, the table gives 0x%llx", label, i,
              static_cast<unsigned long long>(bits), static_cast<unsigned long long>(want));
  }
  return env.errors - before;
}

// Fuse records

struct fuse_load {
  table entries;
  int used = 0;
  int bad = 0;
  int reads = 0;
};

// The load reads both words of every record up to and including the first blank one
fuse_load expect_load(hb_tb_env& env, const std::vector<uint32_t>& array) {
  hb_repair_table model(env.build, env.mems, env.nmem);
  hb_fuse_load result = model.load(array);
  fuse_load load;
  load.entries = empty_table(env);
  for (int i = 0; i < env.nmem; i++) load.entries[i] = model.entries(i);
  load.used = result.used;
  load.bad = result.bad;
  load.reads = 2 * std::min(result.used + 1, model.records());
  return load;
}

uint32_t fuse_status_of(const fuse_load& load) {
  return fs_loaded | (static_cast<uint32_t>(load.used & 0xFF) << 8) |
         (static_cast<uint32_t>(load.bad & 0xFF) << 16);
}

// Waits for FUSE_STATUS.BUSY to clear, which a read after the command write must show set
// until the command has finished
uint32_t wait_fuse_idle(hb_tb_env& env, uint64_t max_cycles, const char* label) {
  uint64_t end = env.clk_cycles + max_cycles;
  uint32_t status = env.apb->read(hb_reg::fuse_status);
  while ((status & fs_busy) && env.clk_cycles < end) {
    env.run_cycles(40);
    status = env.apb->read(hb_reg::fuse_status);
  }
  env.check(!(status & fs_busy), "%s: FUSE_STATUS.BUSY still set after %llu cycles", label,
            static_cast<unsigned long long>(max_cycles));
  return status;
}

int chain_length(hb_tb_env& env) {
  int total = 0;
  for (auto& sram : env.srams) total += sram->mem.repair_length();
  return total;
}

// CMD.REPAIR_APPLY. The first one may remap memories, so the functional masters pause
// around it and forget what they wrote to a memory whose mapping changed.
bool repair_apply(hb_tb_env& env, const char* label) {
  uint64_t updates = env.srams[0]->updates;
  std::vector<uint64_t> mapping;
  for (int i = 0; i < env.nmem; i++) {
    mapping.push_back(env.srams[i]->mem.repair_bits());
    env.masters[i]->traffic = false;
  }
  env.run_cycles(8);
  bool refused = env.apb->write(hb_reg::cmd, hb_reg::cmd_repair_apply);
  uint32_t status = refused ? 0 : wait_fuse_idle(env, 2000 + 4 * env.fuse->words + 3 * chain_length(env), label);
  for (int i = 0; i < env.nmem; i++) {
    if (env.srams[i]->mem.repair_bits() != mapping[i]) env.masters[i]->forget();
    env.masters[i]->traffic = true;
  }
  if (refused) {
    env.error("%s: CMD.REPAIR_APPLY refused", label);
    return false;
  }
  env.check(status & fs_loaded, "%s: FUSE_STATUS 0x%08x has LOADED clear after REPAIR_APPLY", label,
            status);
  env.check(env.srams[0]->updates == updates + 1,
            "%s: REPAIR_APPLY pulsed rep_update %llu times, once expected", label,
            static_cast<unsigned long long>(env.srams[0]->updates - updates));
  return true;
}

struct soft_entry {
  int mem;
  int spare;
  int target;
};

std::vector<soft_entry> soft_entries(hb_tb_env& env, const table& current) {
  std::vector<soft_entry> list;
  for (int i = 0; i < env.nmem; i++)
    for (int s = 0; s < spare_count(env); s++)
      if (current[i][s].valid && !current[i][s].fused) list.push_back({i, s, current[i][s].target});
  return list;
}

// Checks the pulses and reads of a complete append that started at the given log positions
int check_append_trace(hb_tb_env& env, size_t pulse_from, size_t read_from,
                       const hb_fuse_append& plan, const char* label) {
  int before = env.errors;
  const auto& log = env.fuse->program_log;
  const auto& reads = env.fuse->read_log;
  std::vector<std::pair<int, int>> expected;
  std::vector<size_t> record_ends;
  for (size_t n = 0; n < plan.pulses.size(); n++) {
    expected.push_back({plan.pulses[n].word, plan.pulses[n].bit});
    if (n + 1 == plan.pulses.size() || plan.pulses[n + 1].record != plan.pulses[n].record)
      record_ends.push_back(n + 1);
  }
  size_t seen = log.size() - pulse_from;
  env.check(seen == expected.size(), "%s: the append gave %zu fuse_pgm pulses, %zu expected", label,
            seen, expected.size());
  for (size_t n = 0; n < expected.size() && n < seen; n++) {
    const auto& pulse = log[pulse_from + n];
    if (!env.check(pulse.addr == expected[n].first && pulse.bit == expected[n].second,
                   "%s: pulse %zu programs word %d bit %d, word %d bit %d expected", label, n,
                   pulse.addr, pulse.bit, expected[n].first, expected[n].second))
      break;
  }

  // Each word is read back after its last pulse and before the next word's first one
  if (seen == expected.size()) {
    auto read_between = [&](int addr, uint64_t after, uint64_t before_cycle) {
      for (size_t r = read_from; r < reads.size(); r++)
        if (reads[r].addr == addr && reads[r].cycle > after && reads[r].cycle < before_cycle)
          return true;
      return false;
    };
    for (size_t n = 0; n + 1 < expected.size(); n++) {
      bool word_change = expected[n].first != expected[n + 1].first;
      bool record_end = std::find(record_ends.begin(), record_ends.end(), n + 1) != record_ends.end();
      if (word_change || record_end)
        env.check(read_between(expected[n].first, log[pulse_from + n].cycle,
                               log[pulse_from + n + 1].cycle),
                  "%s: word %d was not read back between pulses %zu and %zu", label,
                  expected[n].first, n, n + 1);
      // The commit field comes after the read-back of the other bits of word 2k+1
      if (expected[n + 1].second == 30 && expected[n].second != 30 && expected[n].first == expected[n + 1].first)
        env.check(read_between(expected[n].first, log[pulse_from + n].cycle,
                               log[pulse_from + n + 1].cycle),
                  "%s: word %d was not read back before its commit field", label, expected[n].first);
    }
    if (!expected.empty())
      env.check(read_between(expected.back().first, log.back().cycle, ~0ull),
                "%s: the last record was not read back after its commit field", label);
  }
  env.check(env.fuse->ignored_programs == 0, "%s: %llu fuse_pgm pulses came while fuse_busy was high",
            label, static_cast<unsigned long long>(env.fuse->ignored_programs));
  env.check(env.fuse->reads_while_busy == 0, "%s: %llu fuse reads came while fuse_busy was high",
            label, static_cast<unsigned long long>(env.fuse->reads_while_busy));
  return env.errors - before;
}

// Analysis

// A pair's read counts at the row that the write port wrote in its cycle, which the model
// gives as the fail's row. Pass 1 of a session with REPAIR_EN defers pair reads instead.
cell_set fail_cells(hb_tb_env& env, int mem, const hb_mem_result& result, bool defer = false) {
  cell_set cells;
  for (const hb_fail& fail : result.fails) {
    if (defer && fail.pair_read) continue;
    for (int b = 0; b < env.mems[mem].width; b++)
      if (fail.bits.bit(b)) cells.insert({fail.row, b});
  }
  return cells;
}

bool pair_read_failed(const hb_mem_result& result) {
  for (const hb_fail& fail : result.fails)
    if (fail.pair_read) return true;
  return false;
}

// Test reads of one pass
uint64_t pass_reads(hb_tb_env& env, int mem, int alg) {
  uint64_t reads = 0;
  for (const hb_op& op : hb_ref_model(env.build, env.mems, env.nmem).op_stream(mem, alg))
    if (op.reads()) reads++;
  return reads;
}

// One pass of the program on one memory model
hb_mem_result march_one(hb_tb_env& env, int mem, hb_mem_model& copy, int alg) {
  hb_ref_model model(env.build, env.mems, env.nmem);
  hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
  run_cfg.alg = alg;
  run_cfg.max_fails = 1u << 22;
  std::vector<hb_mem_model*> pointers(env.nmem, nullptr);
  pointers[mem] = &copy;
  hb_run_result result = model.run(run_cfg, pointers);
  return result.mems[mem];
}

bool cell_covered(hb_tb_env& env, const entries& before, const entries& after, int row, int bit) {
  std::vector<bool> is_new(after.size());
  for (size_t s = 0; s < after.size(); s++) is_new[s] = after[s].valid && !before[s].valid;
  hb_fail_cell cell;
  cell.row = row;
  cell.bit = bit;
  return hb_covered(after, is_new, env.build.spare_rows, cell);
}

bool covers(hb_tb_env& env, const entries& before, const entries& after, const cell_set& cells) {
  for (const auto& cell : cells)
    if (!cell_covered(env, before, after, cell.first, cell.second)) return false;
  return true;
}

// Any cover that the spare rules allow, by the model's complete search
bool cover_allowed(hb_tb_env& env, const entries& before, const cell_set& cells,
                   const hb_spare_records& records) {
  std::vector<hb_fail_cell> list;
  for (const auto& cell : cells) {
    hb_fail_cell fail_cell;
    fail_cell.row = cell.first;
    fail_cell.bit = cell.second;
    list.push_back(fail_cell);
  }
  entries trial = before;
  std::vector<bool> is_new(trial.size(), false);
  return hb_each_cover(trial, is_new, env.build.spare_rows, list, records, -1,
                       [](const entries&, const std::vector<bool>&) { return true; });
}

struct mem_outcome {
  bool tested = false;
  uint32_t count = 0;
  bool fail = false;
  bool repaired = false;
  bool unrep = false;
  bool deferred = false;
  int passes = 0;
  int max_passes = 0;
  int test_passes = 0;
  entries final_entries;
  hb_spare_records records;
};

// Replays the passes of one memory's session on a copy of the memory. The spare test comes
// first, with the images of the model. The allocator's choice is free, so each analysis pass
// takes the next repair register value that the memory saw at a broadcast, checks that it is
// a cover the spare rules allow, and predicts the retest from it. A run that was stopped
// replays only the passes that were analyzed before the stop (analyzed, all when negative).
mem_outcome replay(hb_tb_env& env, int mem, hb_mem_model copy, const entries& start,
                   const std::vector<uint64_t>& history, size_t from, bool analysis,
                   bool repair_en, int alg, const std::vector<hb_fault>& late,
                   const char* label, int analyzed = -1) {
  mem_outcome out;
  out.tested = true;
  out.final_entries = start;
  out.records.assign(spare_count(env), hb_spare_record());
  entries current = start;
  uint64_t bits = bits_of(env, mem, current);
  size_t position = from;

  // Spare test
  if (analysis) {
    hb_spare_test test(env.mems[mem], env.build.spare_rows, env.build.spare_cols, start);
    uint64_t last = bits;
    for (int image = 1; image <= 2; image++) {
      if (!test.has_image(image)) continue;
      uint64_t image_bits = bits_of(env, mem, test.image(image));
      while (position < history.size() && history[position] == last) position++;
      if (!env.check(position < history.size() && history[position] == image_bits,
                     "%s: mem %d should get image %d %s, it got %s", label, mem, image,
                     describe(env, test.image(image)).c_str(),
                     position < history.size()
                         ? describe(env, entries_of(env, mem, history[position])).c_str()
                         : "no further broadcast"))
        return out;
      last = image_bits;
      position++;
      copy.set_repair_bits(image_bits);
      hb_mem_result result = march_one(env, mem, copy, alg);
      for (const hb_fail& fail : result.fails)
        if (!fail.pair_read) test.fail(image, fail.addr, fail.bits);
      out.test_passes++;
    }
    if (out.test_passes) {
      while (position < history.size() && history[position] == last) position++;
      if (!env.check(position < history.size() && history[position] == bits,
                     "%s: mem %d should get its table entries %s back after the spare test", label,
                     mem, describe(env, start).c_str()))
        return out;
      position++;
    }
    out.records = test.records();
    env.info("%s: mem %d spare test records %s", label, mem,
             hb_record_text(out.records, env.build.spare_rows).c_str());
  }
  for (const hb_fault& fault : late) copy.inject(fault);
  copy.set_repair_bits(bits);
  out.max_passes = repair_en ? spare_count(env) + 1 : 1;
  bool got_entry = false;
  for (int pass = 1; analyzed < 0 || pass <= analyzed; pass++) {
    hb_mem_result result = march_one(env, mem, copy, alg);
    out.passes = pass;
    out.count += result.count;
    out.fail |= result.fail;
    bool defer = repair_en && pass == 1;
    cell_set cells = fail_cells(env, mem, result, defer);
    if (defer && pair_read_failed(result)) {
      out.deferred = true;
      out.max_passes++;
    }
    if (cells.empty() && out.deferred && pass == 1) {
      env.info("%s: mem %d pass 1 failed only in pair reads, which wait for the retest", label, mem);
      continue;
    }
    if (cells.empty()) {
      out.repaired = pass > 1 && got_entry;
      break;
    }
    if (!analysis) break;
    bool possible = cover_allowed(env, current, cells, out.records);
    size_t next = position;
    while (next < history.size() && history[next] == bits) next++;
    if (pass == out.max_passes && repair_en) {
      out.unrep = true;
      break;
    }
    if (!possible) {
      env.check(next == history.size(),
                "%s: mem %d has no cover for %zu fail cells in pass %d but got new entries", label,
                mem, cells.size(), pass);
      env.info("%s: mem %d pass %d: %zu fail cells and no cover", label, mem, pass, cells.size());
      out.unrep = true;
      break;
    }
    if (next == history.size()) {
      env.error("%s: mem %d failed pass %d with %zu fail cells (first row %d bit %d), a cover "
                "exists, and no broadcast gave it new entries", label, mem, pass, cells.size(),
                cells.begin()->first, cells.begin()->second);
      out.unrep = true;
      break;
    }
    entries after = entries_of(env, mem, history[next]);
    for (int s = 0; s < spare_count(env); s++) {
      after[s].fused = current[s].fused;
      if (current[s].valid)
        env.check(after[s].valid && after[s].target == current[s].target,
                  "%s: mem %d spare %d changed from target %d in pass %d", label, mem, s,
                  current[s].target, pass);
      else if (after[s].valid)
        env.check(after[s].target < target_limit(env, mem, s),
                  "%s: mem %d spare %d got target %d, out of range", label, mem, s, after[s].target);
    }
    if (!env.check(covers(env, current, after, cells),
                   "%s: mem %d entries %s after pass %d do not cover its %zu fail cells", label, mem,
                   describe(env, after).c_str(), pass, cells.size()))
      env.info("%s: mem %d entries before the pass: %s", label, mem, describe(env, current).c_str());
    std::vector<bool> is_new(after.size());
    for (size_t s = 0; s < after.size(); s++) is_new[s] = after[s].valid && !current[s].valid;
    env.check(hb_cover_allowed(after, is_new, env.build.spare_rows, out.records),
              "%s: mem %d entries %s after pass %d use a spare whose records they do not hide "
              "(records %s)", label, mem, describe(env, after).c_str(), pass,
              hb_record_text(out.records, env.build.spare_rows).c_str());
    env.info("%s: mem %d pass %d: %zu fail cells, entries now %s", label, mem, pass, cells.size(),
             describe(env, after).c_str());
    current = after;
    bits = history[next];
    copy.set_repair_bits(bits);
    position = next + 1;
    out.final_entries = current;
    got_entry = true;
    if (!repair_en) break;
  }

  // Later broadcasts rewrite the memory with the value it already has
  for (size_t n = position; n < history.size(); n++)
    if (!env.check(history[n] == bits, "%s: mem %d repair register changed to 0x%llx after its "
                   "session, 0x%llx expected", label, mem,
                   static_cast<unsigned long long>(history[n]),
                   static_cast<unsigned long long>(bits)))
      break;
  return out;
}

// Faults placed by pin coordinates

hb_cell main_cell(const hb_mem_model& mem, uint32_t pin, int bit) {
  int row;
  int position;
  mem.physical(pin, row, position);
  return {row, mem.bitline(bit, position)};
}

hb_cell spare_row_cell(const hb_mem_model& mem, int spare, uint32_t pin, int bit) {
  int row;
  int position;
  mem.physical(pin, row, position);
  return {mem.cfg().rows + spare, mem.bitline(bit, position)};
}

hb_cell spare_col_cell(const hb_mem_model& mem, int spare, uint32_t pin) {
  int row;
  int position;
  mem.physical(pin, row, position);
  return {row, mem.cfg().width * mem.cfg().cmux + spare * mem.cfg().cmux + position};
}

hb_fault stuck(const hb_cell& cell, int value, const char* what) {
  hb_fault fault;
  fault.kind = hb_fault_kind::stuck_at;
  fault.victim = cell;
  fault.value = value;
  fault.label = what;
  return fault;
}

uint32_t pin_of(hb_tb_env& env, int mem, int row, int position) {
  return (static_cast<uint32_t>(row) << env.mems[mem].caw) | static_cast<uint32_t>(position);
}

// Faults that the memories get later, kept so that the copies used for prediction get
// them too. Each sits on a spare cell that no access could reach before.
struct late_faults {
  std::vector<std::vector<hb_fault>> per_mem;
};

void inject(hb_tb_env& env, int mem, const hb_fault& fault) { env.srams[mem]->mem.inject(fault); }

// Cells in one pin row on several bits, more than the fail store and the spare columns hold
void fault_row(hb_tb_env& env, int mem, int row, int cells) {
  const hb_mem_cfg& cfg = env.mems[mem];
  for (int n = 0; n < cells; n++) {
    int bit = (n * 5 + 1) % cfg.width;
    int position = n % cfg.cmux;
    inject(env, mem, stuck(main_cell(env.srams[mem]->mem, pin_of(env, mem, row, position), bit),
                           n & 1, "row cluster"));
  }
}

// Cells of one bit in several pin rows
void fault_column(hb_tb_env& env, int mem, int bit, int cells) {
  const hb_mem_cfg& cfg = env.mems[mem];
  for (int n = 0; n < cells; n++) {
    int row = (n * 7 + 2) % cfg.rows;
    int position = (n * 3) % cfg.cmux;
    inject(env, mem, stuck(main_cell(env.srams[mem]->mem, pin_of(env, mem, row, position), bit),
                           n & 1, "column cluster"));
  }
}

void fault_cell(hb_tb_env& env, int mem, int row, int bit, int value = 0) {
  inject(env, mem, stuck(main_cell(env.srams[mem]->mem, pin_of(env, mem, row, 0), bit), value,
                         "single cell"));
}

// A stuck bit in the first spare that the allocation gives the memory, of the kind asked
// for: the DR-10 case of a defective spare. The test images and the table broadcast that
// ends the spare test come first and are passed over.
void arm_defective_spare(hb_tb_env& env, std::shared_ptr<late_faults> late, int mem, bool column,
                         int bit) {
  const auto& updates = env.srams[mem]->update_values;
  auto seen = std::make_shared<size_t>(updates.size());
  auto done = std::make_shared<bool>(false);
  uint64_t table_bits = updates.empty() ? 0 : updates.back();
  hb_spare_test test(env.mems[mem], env.build.spare_rows, env.build.spare_cols,
                     entries_of(env, mem, table_bits));
  auto spare_test = std::make_shared<std::vector<uint64_t>>();
  for (int image = 1; image <= 2; image++)
    if (test.has_image(image)) spare_test->push_back(bits_of(env, mem, test.image(image)));
  if (!spare_test->empty()) spare_test->push_back(table_bits);
  env.after_clk.push_back([&env, late, mem, column, bit, seen, done, spare_test] {
    hb_tb_sram& sram = *env.srams[mem];
    if (*done || sram.update_values.size() == *seen) return;
    uint64_t before = *seen ? sram.update_values[*seen - 1] : 0;
    *seen = sram.update_values.size();
    if (!spare_test->empty()) {
      if (sram.update_values.back() == spare_test->front()) spare_test->erase(spare_test->begin());
      return;
    }
    entries old_list = entries_of(env, mem, before);
    entries new_list = entries_of(env, mem, sram.update_values.back());
    for (int s = 0; s < spare_count(env); s++) {
      if (old_list[s].valid || !new_list[s].valid || is_column(env, s) != column) continue;
      hb_fault fault;
      if (column) {
        int k = s - env.build.spare_rows;
        fault = stuck(spare_col_cell(sram.mem, k, pin_of(env, mem, env.mems[mem].rows - 1, 0)), 0,
                      "defective spare column");
      } else {
        fault = stuck(spare_row_cell(sram.mem, s, pin_of(env, mem, new_list[s].target, 0),
                                     bit % env.mems[mem].width),
                      0, "defective spare row");
      }
      sram.mem.inject(fault);
      late->per_mem[mem].push_back(fault);
      env.info("mem %d: spare %d (target %d) taken first, a stuck bit is placed in it", mem, s,
               new_list[s].target);
      *done = true;
      break;
    }
  });
}

std::shared_ptr<late_faults> new_late(hb_tb_env& env) {
  auto late = std::make_shared<late_faults>();
  late->per_mem.resize(env.nmem);
  return late;
}

// Run bookkeeping

struct marks {
  std::vector<size_t> updates;
  std::vector<uint64_t> reads;
  std::vector<uint64_t> writes;
};

marks mark(hb_tb_env& env) {
  marks m;
  for (auto& sram : env.srams) {
    m.updates.push_back(sram->update_values.size());
    m.reads.push_back(sram->test_reads);
    m.writes.push_back(sram->test_writes);
  }
  return m;
}

struct prediction {
  std::vector<mem_outcome> mems;
  uint32_t tested = 0;
  uint32_t fail = 0;
  uint32_t unrep = 0;
  uint32_t repaired = 0;
  table final_table;
  bool pass = true;
  int alg = HB_ALG_MARCHCM;
};

// Late faults go into the copies only after the spare test, which is before they appeared
std::vector<hb_mem_model> snapshot_copies(hb_tb_env& env) {
  std::vector<hb_mem_model> copies;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_model* snapshot = env.srams[i]->snapshot();
    copies.push_back(snapshot ? *snapshot : env.srams[i]->mem);
  }
  return copies;
}

prediction predict(hb_tb_env& env, const hb_run_cfg& run_cfg, const table& start, const marks& m,
                   const late_faults* late, bool analysis, const char* label, int analyzed = -1) {
  prediction p;
  p.final_table = start;
  p.alg = run_cfg.alg;
  p.mems.resize(env.nmem);
  std::vector<hb_mem_model> copies = snapshot_copies(env);
  hb_ref_model model(env.build, env.mems, env.nmem);
  uint32_t skip = 0;
  for (const auto& session : model.sessions(run_cfg, skip))
    for (int mem : session) p.tested |= 1u << mem;
  for (int i = 0; i < env.nmem; i++) {
    const auto& history = env.srams[i]->update_values;
    if (!(p.tested >> i & 1)) {
      uint64_t bits = bits_of(env, i, start[i]);
      for (size_t n = m.updates[i]; n < history.size(); n++)
        if (!env.check(history[n] == bits, "%s: mem %d outside the run was remapped to 0x%llx",
                       label, i, static_cast<unsigned long long>(history[n])))
          break;
      continue;
    }
    mem_outcome& out = p.mems[i];
    out = replay(env, i, copies[i], start[i], history, m.updates[i], analysis,
                 analysis && run_cfg.repair_en, run_cfg.alg,
                 late ? late->per_mem[i] : std::vector<hb_fault>(), label, analyzed);
    if (out.fail) p.fail |= 1u << i;
    if (out.unrep) p.unrep |= 1u << i;
    if (out.repaired) p.repaired |= 1u << i;
    if (out.fail && !out.repaired) p.pass = false;
    for (int s = 0; s < spare_count(env); s++) p.final_table[i][s] = out.final_entries[s];
  }
  return p;
}

// MEM_* registers, MEM_STAT, the table and every memory's repair register
int check_outcome(hb_tb_env& env, const prediction& p, const marks& m, const char* label) {
  int before = env.errors;
  uint32_t all = hb_reg::mem_mask(env.nmem);
  uint32_t fail = env.apb->read(hb_reg::mem_fail);
  uint32_t unrep = env.apb->read(hb_reg::mem_unrep);
  uint32_t repaired = env.apb->read(hb_reg::mem_repaired);
  uint32_t done = env.apb->read(hb_reg::mem_done);
  env.check(fail == (p.fail & all), "%s: MEM_FAIL 0x%08x, expected 0x%08x", label, fail, p.fail);
  env.check(unrep == (p.unrep & all), "%s: MEM_UNREP 0x%08x, expected 0x%08x", label, unrep, p.unrep);
  env.check(repaired == (p.repaired & all), "%s: MEM_REPAIRED 0x%08x, expected 0x%08x", label,
            repaired, p.repaired);
  env.check(done == (p.tested & all), "%s: MEM_DONE 0x%08x, expected 0x%08x", label, done, p.tested);
  for (int i = 0; i < env.nmem; i++) {
    if (!(p.tested >> i & 1)) continue;
    const mem_outcome& out = p.mems[i];
    uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * i);
    uint32_t count = std::min<uint32_t>(out.count, HB_FAIL_COUNT_MAX);
    env.check((stat & 0xFFFF) == count, "%s: mem %d MEM_STAT.COUNT %u, expected %u over %d passes",
              label, i, stat & 0xFFFF, count, out.passes);
    env.check(((stat >> ms_unrep) & 1) == out.unrep && ((stat >> ms_repaired) & 1) == out.repaired &&
                  ((stat >> hb_reg::ms_fail) & 1) == out.fail,
              "%s: mem %d MEM_STAT 0x%08x, UNREP %d REPAIRED %d FAIL %d expected", label, i, stat,
              out.unrep, out.repaired, out.fail);
    uint64_t reads = env.srams[i]->test_reads - m.reads[i];
    int runs = out.passes + out.test_passes;
    uint64_t expected = pass_reads(env, i, p.alg) * runs;
    env.check(reads == expected, "%s: mem %d saw %llu test reads, %d spare-test and %d analysis "
              "passes of ALG %d give %llu", label, i, static_cast<unsigned long long>(reads),
              out.test_passes, out.passes, p.alg, static_cast<unsigned long long>(expected));
  }
  check_table(env, p.final_table, label);
  return env.errors - before;
}

// ready never falls and ready_pass never changes while ready is high, until rst_n
void watch_ready(hb_tb_env& env) {
  auto ready_before = std::make_shared<bool>(false);
  auto pass_before = std::make_shared<bool>(false);
  env.after_clk.push_back([&env, ready_before, pass_before] {
    bool ready = env.top->ready;
    bool pass = env.top->ready_pass;
    if (env.rst_n() && *ready_before && !ready) env.error("ready fell while rst_n was high");
    if (env.rst_n() && *ready_before && ready && pass != *pass_before)
      env.error("ready_pass changed from %d to %d while ready was high", *pass_before, pass);
    *ready_before = ready && env.rst_n();
    *pass_before = pass;
  });
}

hb_run_cfg por_cfg(hb_tb_env& env, bool repair) {
  hb_run_cfg run_cfg =
      march_cfg(env, hb_reg::mem_mask(env.build.ngrp), hb_reg::mem_mask(env.nmem));
  run_cfg.bira_en = repair;
  run_cfg.repair_en = repair;
  return run_cfg;
}

hb_run_cfg bira_cfg(hb_tb_env& env, uint32_t mask, bool repair_en = true) {
  hb_run_cfg run_cfg = march_cfg(env, groups_of(env, mask), mask);
  run_cfg.bira_en = true;
  run_cfg.repair_en = repair_en;
  return run_cfg;
}

uint64_t repair_cycle_bound(hb_tb_env& env, const hb_run_cfg& run_cfg) {
  return run_cycle_bound(env, run_cfg) * (spare_count(env) + 1) +
         (spare_count(env) + 1) * 4ull * (chain_length(env) + 200);
}

struct por_outcome {
  bool up = false;
  fuse_load load;
  prediction p;
};

uint32_t expected_err(const fuse_load& load, const prediction& p, uint32_t extra) {
  return (load.bad ? err_fuse : 0) | (p.unrep ? err_unrep : 0) | extra;
}

// A power-on with por_en high, checked against the fuse load and the replayed passes
por_outcome repair_power_on(hb_tb_env& env, bool por_repair, std::shared_ptr<late_faults> late,
                            uint32_t extra_err, const char* label) {
  por_outcome out;
  out.load = expect_load(env, env.fuse->array);
  marks m = mark(env);
  uint64_t reads_before = env.fuse->reads;
  size_t read_log_before = env.fuse->read_log.size();
  for (auto& sram : env.srams) sram->first_test_op_cycle = 0;
  arm_snapshots(env);
  out.up = env.power_up(true, por_repair);
  if (!out.up) return out;
  uint64_t release = env.rst_release_cycle;
  env.info("%s: ready %llu cycles after the release of rst_n", label,
           static_cast<unsigned long long>(env.ready_rise_cycle - release));

  // Records are read once, up to the first blank one, before any test access
  uint64_t reads = env.fuse->reads - reads_before;
  env.check(reads == static_cast<uint64_t>(out.load.reads),
            "%s: the load read %llu fuse words, %d expected (%d records used)", label,
            static_cast<unsigned long long>(reads), out.load.reads, out.load.used);
  uint64_t first_op = ~0ull;
  uint64_t last_op = 0;
  for (auto& sram : env.srams) {
    if (sram->first_test_op_cycle) first_op = std::min(first_op, sram->first_test_op_cycle);
    last_op = std::max(last_op, sram->last_test_op_cycle);
  }
  const auto& read_log = env.fuse->read_log;
  if (read_log.size() > read_log_before)
    env.check(read_log.back().cycle < first_op, "%s: a fuse read at cycle %llu came after the first "
              "test access at %llu", label, static_cast<unsigned long long>(read_log.back().cycle),
              static_cast<unsigned long long>(first_op));
  env.check(last_op <= env.ready_rise_cycle, "%s: a test access at cycle %llu came after ready "
            "rose at %llu", label, static_cast<unsigned long long>(last_op),
            static_cast<unsigned long long>(env.ready_rise_cycle));
  for (int i = 0; i < env.nmem; i++) {
    const hb_tb_sram& sram = *env.srams[i];
    if (!env.check(sram.update_values.size() > m.updates[i],
                   "%s: the loaded table was never broadcast to mem %d", label, i))
      continue;
    uint64_t want = bits_of(env, i, out.load.entries[i]);
    env.check(sram.update_values[m.updates[i]] == want && sram.update_cycles[m.updates[i]] < first_op,
              "%s: mem %d got 0x%llx from the first broadcast at cycle %llu, the fuse load gives "
              "0x%llx before the first test access at %llu", label, i,
              static_cast<unsigned long long>(sram.update_values[m.updates[i]]),
              static_cast<unsigned long long>(sram.update_cycles[m.updates[i]]),
              static_cast<unsigned long long>(want), static_cast<unsigned long long>(first_op));
  }

  out.p = predict(env, por_cfg(env, por_repair), out.load.entries, m, late.get(), por_repair, label);
  uint32_t err = expected_err(out.load, out.p, extra_err);
  uint32_t blocking = err & ((1u << HB_ERR_PROG) | (1u << HB_ERR_WDOG) | err_repair | err_unrep);
  bool pass = out.p.pass && !blocking;
  env.check(!!env.top->ready_pass == pass, "%s: ready_pass %d, expected %d", label,
            env.top->ready_pass, pass);
  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t want_status = hb_reg::st_ready | hb_reg::st_por_ran | (pass ? hb_reg::st_ready_pass : 0);
  env.check((status & 0x3FF) == want_status, "%s: STATUS 0x%08x, 0x%03x expected in bits 9:0",
            label, status, want_status);
  uint32_t errors = env.apb->read(hb_reg::err);
  env.check(errors == err, "%s: ERR 0x%03x, expected 0x%03x", label, errors, err);
  uint32_t fuse_status = env.apb->read(hb_reg::fuse_status);
  env.check(fuse_status == fuse_status_of(out.load), "%s: FUSE_STATUS 0x%08x, expected 0x%08x",
            label, fuse_status, fuse_status_of(out.load));
  check_outcome(env, out.p, m, label);
  return out;
}

// CMD.FUSE_APPEND of every soft entry, checked word by word and pulse by pulse
bool append_and_check(hb_tb_env& env, table& current, const char* label) {
  std::vector<soft_entry> list = soft_entries(env, current);
  uint32_t before = env.apb->read(hb_reg::fuse_status);
  int first = (before >> 8) & 0xFF;
  hb_repair_table model = model_table(env, current);
  hb_fuse_append plan = model.plan_append(first);
  std::vector<uint32_t> array = hb_repair_table::append_image(env.fuse->array, plan);
  size_t pulse_from = env.fuse->program_log.size();
  size_t read_from = env.fuse->read_log.size();
  env.fuse->ignored_programs = 0;
  env.fuse->reads_while_busy = 0;
  env.apb->write(hb_reg::err, err_fuse);
  if (env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append)) {
    env.error("%s: CMD.FUSE_APPEND refused", label);
    return false;
  }
  uint32_t status = wait_fuse_idle(env, 2000 + list.size() * 24 * (env.fuse->busy_max + 40), label);
  check_append_trace(env, pulse_from, read_from, plan, label);
  model.apply_append(plan);
  for (int i = 0; i < env.nmem; i++) current[i] = model.entries(i);
  for (size_t w = 0; w < array.size(); w++)
    env.check(env.fuse->array[w] == array[w], "%s: fuse word %zu is 0x%08x, 0x%08x expected", label,
              w, env.fuse->array[w], array[w]);
  uint32_t want = (before & ~0xFF02u) | fs_loaded | (static_cast<uint32_t>(plan.used_after) << 8);
  env.check(status == want, "%s: FUSE_STATUS 0x%08x after the append, 0x%08x expected", label,
            status, want);
  env.check(!!(env.apb->read(hb_reg::err) & err_fuse) == plan.err, "%s: ERR.FUSE %s expected",
            label, plan.err ? "set" : "clear");
  check_table(env, current, label);
  env.info("%s: %zu records appended from record %d", label, list.size(), first);
  return true;
}

// A manufacturing run with analysis, predicted by replaying its passes
prediction bira_run(hb_tb_env& env, const hb_run_cfg& run_cfg, std::shared_ptr<late_faults> late,
                    const char* label) {
  table start = read_table(env);
  marks m = mark(env);
  prediction p;
  if (!start_run(env, run_cfg, false)) {
    env.error("%s: CMD.START refused", label);
    return p;
  }
  if (!wait_run_done(env, repair_cycle_bound(env, run_cfg))) return p;
  p = predict(env, run_cfg, start, m, late.get(), true, label);
  hb_run_result plain = predict_run(env, run_cfg);
  uint32_t err = (plain.err & (1u << HB_ERR_BUDGET)) | (p.unrep ? err_unrep : 0);
  uint32_t status = env.apb->read(hb_reg::status);
  bool pass = p.pass && !p.unrep && !err;
  env.check((status & 0xF) == (hb_reg::st_done | (pass ? hb_reg::st_pass : 0)),
            "%s: STATUS 0x%08x, DONE and PASS %d expected", label, status, pass);
  uint32_t errors = env.apb->read(hb_reg::err);
  env.check(errors == err, "%s: ERR 0x%03x, expected 0x%03x", label, errors, err);
  check_outcome(env, p, m, label);
  return p;
}

struct build_picks {
  bool large;
  int single;
  int row_mem;
  int other;
  int spare_row_mem;
  int spare_col_mem;
  int wide;
  int deep;
};

// The small build names its memories. With spare columns the picks come from the memories of
// up to 1,024 words in order of depth, so the same test runs on the large build and on large8.
build_picks picks(hb_tb_env& env) {
  build_picks b;
  b.large = env.build.spare_cols > 0;
  if (!b.large) {
    b.single = 1;
    b.row_mem = 5;
    b.other = 3;
    b.spare_row_mem = 1;
    b.spare_col_mem = -1;
    b.wide = -1;
    b.deep = 2;
    return b;
  }
  std::vector<int> order;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].depth <= 1024) order.push_back(i);
  std::stable_sort(order.begin(), order.end(),
                   [&](int x, int y) { return env.mems[x].depth < env.mems[y].depth; });
  std::vector<int> taken;

  // First free memory that fits, unless a later one beats it
  auto take = [&](const std::function<bool(int)>& fits, const std::function<bool(int, int)>& beats) {
    int pick = -1;
    for (int mem : order) {
      if (std::find(taken.begin(), taken.end(), mem) != taken.end() || !fits(mem)) continue;
      if (pick < 0 || beats(mem, pick)) pick = mem;
    }
    if (pick < 0) throw hb_tb_fatal("too few memories of up to 1,024 words for the repair tests");
    taken.push_back(pick);
    return pick;
  };
  auto any = [](int) { return true; };
  auto earlier = [](int, int) { return false; };
  b.single = take(any, earlier);
  b.row_mem = take([&](int mem) { return env.mems[mem].cmux == 2; }, earlier);

  // Fuse records aim a spare column at bit 20 of this one
  b.other = take([&](int mem) { return env.mems[mem].width > 20; }, earlier);
  b.spare_row_mem = take(any, [&](int x, int y) { return env.mems[x].rows < env.mems[y].rows; });
  b.spare_col_mem = take(any, earlier);
  b.wide = b.spare_col_mem;
  for (int mem : order)
    if (mem != b.single && mem != b.row_mem && mem != b.other &&
        env.mems[mem].width > env.mems[b.wide].width)
      b.wide = mem;
  b.deep = order.back();
  return b;
}

// A bit of the memory that no valid spare column serves
int free_bit(hb_tb_env& env, int mem, const entries& list, int from) {
  for (int n = 0; n < env.mems[mem].width; n++) {
    int bit = (from + n) % env.mems[mem].width;
    bool taken = false;
    for (int s = env.build.spare_rows; s < spare_count(env); s++)
      if (list[s].valid && list[s].target == bit) taken = true;
    if (!taken) return bit;
  }
  return from;
}

}  // namespace

// Power-on repair with blank fuses, the append of what it found, then a power-on that loads
// those records with bad ones after them
HB_TB_TEST(por_repair) {
  env.watchdog_cycles = 80000000;
  watch_ready(env);
  build_picks b = picks(env);
  auto late = new_late(env);
  env.fuse->blank();

  fault_cell(env, b.single, env.mems[b.single].rows / 2, env.mems[b.single].width - 1, 1);
  fault_row(env, b.row_mem, 3, b.large ? 12 : 6);
  if (b.large) {
    fault_row(env, b.spare_row_mem, 1, 4);
    arm_defective_spare(env, late, b.spare_row_mem, false, 5);
    fault_column(env, b.spare_col_mem, 2, 5);
    arm_defective_spare(env, late, b.spare_col_mem, true, 2);
  }
  por_outcome first = repair_power_on(env, true, late, 0, "power-on with blank fuses");
  if (!first.up) return;
  env.check(first.p.repaired & (1u << b.single), "mem %d was not repaired at power-on", b.single);
  env.check(first.p.repaired & (1u << b.row_mem), "mem %d was not repaired at power-on", b.row_mem);
  table current = first.p.final_table;
  append_and_check(env, current, "append after the first power-on");

  // Bad records after the good ones: a complement error on a record that held a repair,
  // a missing commit bit, targets out of range, a second record for a valid entry and
  // stray bits in the zero fields
  uint32_t status = env.apb->read(hb_reg::fuse_status);
  int next = (status >> 8) & 0xFF;
  int held_row = 5;
  int held_bit = 9 % env.mems[b.other].width;
  fault_cell(env, b.other, held_row, held_bit, 0);
  uint32_t held = hb_tb_fuse::payload(b.other, 0, held_row);
  env.fuse->preload_words(next++, held, ((~held & 0xFFFFF) ^ 0x8) | (3u << 30));
  uint32_t plain = hb_tb_fuse::payload(b.single, spare_count(env) - 1, 1);
  env.fuse->preload_words(next++, plain, (~plain & 0xFFFFF) | (1u << 30));
  env.fuse->preload_record(next++, 0, 0, 1 << env.mems[0].raw);
  if (b.large) {
    env.fuse->preload_record(next++, 0, env.build.spare_rows, env.mems[0].width);
  } else {
    env.fuse->preload_record(next++, env.nmem, 0, 1);
    env.fuse->preload_record(next++, 2, 1, 1);
  }
  for (int s = 0; s < spare_count(env); s++)
    if (current[b.row_mem][s].valid) {
      env.fuse->preload_record(next++, b.row_mem, s, (current[b.row_mem][s].target + 1) %
                                                         target_limit(env, b.row_mem, s));
      break;
    }
  uint32_t stray = hb_tb_fuse::payload(6, 0, 2);
  env.fuse->preload_words(next++, stray, (~stray & 0xFFFFF) | (1u << 24) | (3u << 30));
  env.fuse->preload_words(next++, stray | (1u << 23), (~stray & 0xFFFFF) | (3u << 30));

  // A fault inside the fused row stays hidden, and in the large build a fault in that
  // fused spare row itself needs a new spare
  int fused_row_spare = -1;
  for (int s = 0; s < env.build.spare_rows; s++)
    if (current[b.row_mem][s].valid && current[b.row_mem][s].target == 3) fused_row_spare = s;
  env.check(fused_row_spare >= 0, "mem %d row 3 was not repaired with a spare row", b.row_mem);
  if (fused_row_spare >= 0) {
    int bit = free_bit(env, b.row_mem, current[b.row_mem], 4);
    inject(env, b.row_mem,
           stuck(main_cell(env.srams[b.row_mem]->mem, pin_of(env, b.row_mem, 3, 0), bit), 1,
                 "inside the fused row"));
    if (b.large)
      inject(env, b.row_mem,
             stuck(spare_row_cell(env.srams[b.row_mem]->mem, fused_row_spare,
                                  pin_of(env, b.row_mem, 3, env.mems[b.row_mem].cmux - 1), bit),
                   0, "in the fused spare row"));
  }

  por_outcome second = repair_power_on(env, true, late, 0, "power-on with fused and bad records");
  if (!second.up) return;
  env.check(second.p.repaired & (1u << b.other),
            "mem %d, whose record was bad, was not repaired again by the self-test", b.other);
  if (fused_row_spare >= 0) {
    const entries& row_entries = second.p.final_table[b.row_mem];
    env.check(row_entries[fused_row_spare].valid && row_entries[fused_row_spare].fused,
              "mem %d lost its fused spare row", b.row_mem);
    int fresh = 0;
    for (int s = 0; s < spare_count(env); s++)
      if (row_entries[s].valid && !row_entries[s].fused) fresh++;
    env.check(b.large ? fresh >= 1 : fresh == 0, "mem %d got %d new entries at the second power-on",
              b.row_mem, fresh);
  }
  current = second.p.final_table;
  std::vector<soft_entry> fresh = soft_entries(env, current);
  append_and_check(env, current, "append after the second power-on");
  env.info("second power-on: %d bad records, %zu entries appended", second.load.bad, fresh.size());
}

// Power-on with a memory that cannot be repaired
HB_TB_TEST(por_unrep) {
  env.watchdog_cycles = 60000000;
  watch_ready(env);
  build_picks b = picks(env);
  auto late = new_late(env);
  env.fuse->blank();
  int victim = b.single;
  int cells = spare_count(env) + 1;
  for (int n = 0; n < cells; n++) fault_cell(env, victim, 2 + 3 * n, n, n & 1);
  if (!b.large) {
    // One spare row only: a defect in it leaves the memory unrepairable after the retest
    fault_row(env, b.row_mem, 6, 3);
    arm_defective_spare(env, late, b.row_mem, false, 1);
  }
  por_outcome out = repair_power_on(env, true, late, 0, "power-on with an unrepairable memory");
  if (!out.up) return;
  env.check(out.p.unrep & (1u << victim), "mem %d was not found unrepairable", victim);
  env.check(!env.top->ready_pass, "ready_pass high with an unrepairable memory");
  for (int s = 0; s < spare_count(env); s++)
    env.check(!out.p.final_table[victim][s].valid, "unrepairable mem %d got entry %d", victim, s);
  if (!b.large)
    env.check(out.p.unrep & (1u << b.row_mem),
              "mem %d with a defective spare row was not found unrepairable", b.row_mem);
}

// Without por_repair_en a fault that a fuse record covers still passes, and nothing is
// analyzed
HB_TB_TEST(por_fused_only) {
  env.watchdog_cycles = 30000000;
  watch_ready(env);
  build_picks b = picks(env);
  env.fuse->blank();
  env.fuse->preload_record(0, b.other, 0, 4);
  fault_cell(env, b.other, 4, 2, 1);
  por_outcome plain = repair_power_on(env, false, nullptr, 0, "power-on with a fused repair only");
  if (!plain.up) return;
  env.check(env.top->ready_pass, "ready_pass low although the fuse record covers the only fault");
}

namespace {

bool bring_up_loaded(hb_tb_env& env, const char* label) {
  if (!env.power_up(false)) return false;
  return repair_apply(env, label);
}

}  // namespace

// DR-10: the first spare given to a memory is itself defective
HB_TB_TEST(dr10_spare) {
  env.watchdog_cycles = 40000000;
  build_picks b = picks(env);
  auto late = new_late(env);
  env.fuse->blank();
  if (!bring_up_loaded(env, "load of blank fuses")) return;
  uint32_t mask;
  int row_mem = b.large ? b.single : b.spare_row_mem;
  fault_row(env, row_mem, 4, b.large ? 4 : 3);
  arm_defective_spare(env, late, row_mem, false, 3);
  if (b.large) {
    fault_column(env, b.other, 9, 5);
    arm_defective_spare(env, late, b.other, true, 9);
    mask = (1u << row_mem) | (1u << b.other);
  } else {
    fault_cell(env, b.row_mem, 7, 2);
    mask = (1u << row_mem) | (1u << b.row_mem);
  }
  prediction p = bira_run(env, bira_cfg(env, mask), late, "run with a defective spare");
  if (b.large)
    env.check(p.repaired & (1u << row_mem), "mem %d was not repaired around its defective spare row",
              row_mem);
  else
    env.check(p.unrep & (1u << row_mem),
              "mem %d with its only spare row defective was not found unrepairable", row_mem);

  // The repaired memories pass a plain March C- with their new entries
  if (p.repaired)
    march_and_compare(env, march_cfg(env, groups_of(env, p.repaired), p.repaired), false, false,
                      "March C- after repair");
}

// Fails on one row or one column far past the fail store while spares remain, with and
// without the retest
HB_TB_TEST(bira_many_fails) {
  env.watchdog_cycles = 40000000;
  build_picks b = picks(env);
  auto late = new_late(env);
  env.fuse->blank();
  if (!bring_up_loaded(env, "load of blank fuses")) return;
  uint32_t mask;
  if (b.large) {
    fault_row(env, b.row_mem, 3, 12);
    fault_column(env, b.other, 17, 12);
    fault_row(env, b.wide, 10, 12);
    fault_column(env, b.wide, env.mems[b.wide].width - 1, 12);
    mask = (1u << b.row_mem) | (1u << b.other) | (1u << b.wide);
  } else {
    fault_row(env, 5, 3, 8);
    fault_row(env, 7, 2, 12);
    mask = (1u << 5) | (1u << 7);
  }
  prediction p = bira_run(env, bira_cfg(env, mask), late, "run with clustered fails");
  env.check(p.repaired == mask, "MEM_REPAIRED expected for 0x%08x, replay gives 0x%08x", mask,
            p.repaired);
  for (int i = 0; i < env.nmem; i++)
    if (mask >> i & 1)
      env.info("mem %d: %u fails counted over %d passes", i, p.mems[i].count, p.mems[i].passes);

  // REPAIR_APPLY with soft entries in the table changes no memory and reads no fuse
  table soft = read_table(env);
  std::vector<uint64_t> registers;
  for (auto& sram : env.srams) registers.push_back(sram->mem.repair_bits());
  uint64_t reads = env.fuse->reads;
  repair_apply(env, "REPAIR_APPLY after the run");
  env.check(env.fuse->reads == reads, "REPAIR_APPLY after the load read the fuses");
  for (int i = 0; i < env.nmem; i++)
    env.check(env.srams[i]->mem.repair_bits() == registers[i],
              "mem %d repair register changed on REPAIR_APPLY after the run", i);
  check_table(env, soft, "after REPAIR_APPLY with soft entries");

  // Without REPAIR_EN the spares are given after one pass and nothing is retested
  int single = b.large ? b.spare_row_mem : b.single;
  fault_cell(env, single, 9, 1);
  prediction q = bira_run(env, bira_cfg(env, 1u << single, false), late, "run without REPAIR_EN");
  env.check(q.mems[single].passes == 1 && !q.repaired, "mem %d: %d passes, repaired 0x%08x", single,
            q.mems[single].passes, q.repaired);
  bool got = false;
  for (int s = 0; s < spare_count(env); s++) got |= q.final_table[single][s].valid;
  env.check(got, "mem %d got no spare in a run without REPAIR_EN", single);
}

namespace {

// The macro's answer to each pulse of the next append, from its weak cells and faults
hb_fuse_macro macro_of(hb_tb_env& env) {
  hb_tb_fuse& fuse = *env.fuse;
  uint64_t base = fuse.programs;
  return [&fuse, base](size_t pulse, int word, int bit) {
    uint64_t number = base + pulse + 1;
    hb_fuse_answer answer;
    int blown = bit;
    if (number == fuse.wrong_program) {
      answer.effect = hb_fuse_effect::wrong_bit;
      answer.bit = fuse.wrong_bit & 31;
      blown = answer.bit;
    }
    uint32_t cell = 1u << blown;
    if (fuse.blank_mask.at(word) & cell) answer.effect = hb_fuse_effect::stay_blank;
    if (fuse.late_mask.at(word) & cell)
      answer.effect = fuse.late_cycles >= 256 ? hb_fuse_effect::blow_late : hb_fuse_effect::blow;
    if (number == fuse.stuck_program) answer.effect = hb_fuse_effect::time_out;
    return answer;
  };
}

// Fuse array, USED and BAD as the model has them
struct fuse_books {
  std::vector<uint32_t> image;
  int used = 0;
  int bad = 0;
};

uint32_t fuse_status_of(const fuse_books& books) {
  return fs_loaded | (static_cast<uint32_t>(books.used & 0xFF) << 8) |
         (static_cast<uint32_t>(books.bad & 0xFF) << 16);
}

// CMD.FUSE_APPEND against the model's append over its own fuse array
hb_fuse_append append_against_model(hb_tb_env& env, table& current, fuse_books& books,
                                    const char* label) {
  hb_repair_table model = model_table(env, current);
  std::vector<uint32_t> after = books.image;
  hb_fuse_append run = model.append(after, books.used, macro_of(env));
  size_t pulse_from = env.fuse->program_log.size();
  env.fuse->ignored_programs = 0;
  env.apb->write(hb_reg::err, err_fuse);
  if (env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append)) {
    env.error("%s: CMD.FUSE_APPEND refused", label);
    return run;
  }
  uint64_t bound = 2000 + (run.records.size() + 1) * 24ull * (env.fuse->busy_max + 40) +
                   static_cast<uint64_t>(env.fuse->late_cycles);
  uint32_t status = wait_fuse_idle(env, bound, label);

  // Pulses exactly as the model gives them, none on a record in front of USED
  const auto& log = env.fuse->program_log;
  size_t seen = log.size() - pulse_from;
  env.check(seen == run.pulses.size(), "%s: %zu fuse_pgm pulses, the model gives %zu", label, seen,
            run.pulses.size());
  for (size_t n = 0; n < seen; n++) {
    const auto& pulse = log[pulse_from + n];
    if (!env.check(pulse.addr >= 2 * books.used, "%s: pulse %zu programs word %d of a used record "
                   "(USED %d)", label, n, pulse.addr, books.used))
      break;
    if (n < run.pulses.size() &&
        !env.check(pulse.addr == run.pulses[n].word && pulse.bit == run.pulses[n].bit,
                   "%s: pulse %zu programs word %d bit %d, the model gives word %d bit %d", label,
                   n, pulse.addr, pulse.bit, run.pulses[n].word, run.pulses[n].bit))
      break;
  }
  env.check(env.fuse->ignored_programs == 0, "%s: %llu pulses came while fuse_busy was high",
            label, static_cast<unsigned long long>(env.fuse->ignored_programs));

  // A late cell blows after the append has stopped
  if (env.fuse->busy()) env.wait_for([&] { return !env.fuse->busy(); }, env.fuse->late_cycles + 50);
  for (size_t w = 0; w < after.size(); w++)
    env.check(env.fuse->array[w] == after[w], "%s: fuse word %zu is 0x%08x, the model gives 0x%08x",
              label, w, env.fuse->array[w], after[w]);
  books.image = after;
  books.used = run.used_after;
  env.check(status == fuse_status_of(books), "%s: FUSE_STATUS 0x%08x after the append, the model "
            "gives 0x%08x", label, status, fuse_status_of(books));
  bool fuse_err = env.apb->read(hb_reg::err) & err_fuse;
  env.check(fuse_err == run.err, "%s: ERR.FUSE %d after the append, the model gives %d", label,
            fuse_err, run.err);
  for (int i = 0; i < env.nmem; i++) current[i] = model.entries(i);
  check_table(env, current, label);
  env.info("%s: %zu pulses, %d of %zu records fused, USED %d, ERR.FUSE %d", label, seen, run.fused,
           run.records.size(), books.used, run.err);
  return run;
}

// rst_n, a release with por_en low and CMD.REPAIR_APPLY, against the model's load of its array
table reload_against_model(hb_tb_env& env, const table& before, fuse_books& books,
                           const char* label) {
  if (!bring_up_loaded(env, label)) return empty_table(env);
  fuse_load load = expect_load(env, books.image);
  books.used = load.used;
  books.bad = load.bad;
  uint32_t status = env.apb->read(hb_reg::fuse_status);
  env.check(status == fuse_status_of(load), "%s: FUSE_STATUS 0x%08x, the model's load gives 0x%08x",
            label, status, fuse_status_of(load));
  check_table(env, load.entries, label);
  for (int i = 0; i < env.nmem; i++)
    for (int s = 0; s < spare_count(env); s++)
      if (before[i][s].fused)
        env.check(load.entries[i][s].valid && load.entries[i][s].fused &&
                      load.entries[i][s].target == before[i][s].target,
                  "%s: the fused entry of mem %d spare %d is not valid after the load", label, i,
                  s);
  return load.entries;
}

// A soft entry on spare row 0 of the memory, on the row asked for, from a run with analysis
bool soft_row_entry(hb_tb_env& env, std::shared_ptr<late_faults> late, table& current, int mem,
                    int row, const char* label) {
  if (env.build.spare_cols > 0)
    fault_row(env, mem, row, 3);
  else
    fault_cell(env, mem, row, env.mems[mem].width / 2);
  prediction p = bira_run(env, bira_cfg(env, 1u << mem), late, label);
  current = p.final_table;
  const entry& got = current[mem][0];
  return env.check(got.valid && !got.fused && got.target == row,
                   "%s: mem %d spare row 0 reads %s, a soft entry on row %d expected", label, mem,
                   describe(env, current[mem]).c_str(), row);
}

uint32_t payload_of(int mem, int spare, int target) {
  hb_fuse_record record;
  record.mem = mem;
  record.spare = spare;
  record.target = target;
  return hb_fuse_payload(record);
}

}  // namespace

// A record whose pulsed bits all stayed blank stays free, so the next append starts there
// and the reload finds every fused entry
HB_TB_TEST(fuse_blank_record) {
  env.watchdog_cycles = 40000000;
  bool large = env.build.spare_cols > 0;
  auto late = new_late(env);
  env.fuse->blank();
  env.fuse->clear_cells();
  if (!bring_up_loaded(env, "load of blank fuses")) return;
  fuse_books books;
  books.image.assign(env.fuse->words, 0);
  table current = empty_table(env);
  env.check(env.apb->read(hb_reg::fuse_status) == fuse_status_of(books),
            "FUSE_STATUS 0x%08x after the load of blank fuses, LOADED and USED 0 expected",
            env.apb->read(hb_reg::fuse_status));

  // The only 1 bit of word 0 does not blow
  int first = large ? 0 : 1;
  int first_row = large ? 1 : 0;
  if (!soft_row_entry(env, late, current, first, first_row, "run on the first memory")) return;
  uint32_t payload = payload_of(first, 0, first_row);
  env.check(__builtin_popcount(payload) == 1, "payload 0x%05x of the first record has more than "
            "one 1 bit", payload);
  env.fuse->blank_cell(0, __builtin_ctz(payload));
  hb_fuse_append weak = append_against_model(env, current, books, "append with a blank bit");
  env.check(weak.err && weak.used_after == 0 && weak.pulses.size() == 1,
            "the model's append with a blank bit does not stop at record 0 before use");
  env.fuse->clear_cells();

  // A second memory's entry, and both appended from record 0
  int second = large ? 5 : 7;
  if (!soft_row_entry(env, late, current, second, 2, "run on the second memory")) return;
  append_against_model(env, current, books, "append of both entries");
  table fused = current;
  table loaded = reload_against_model(env, fused, books, "reload after the appends");
  current = loaded;

  // A third entry goes behind the used records
  int third = large ? 3 : 5;
  if (!soft_row_entry(env, late, current, third, 4, "run after the reload")) return;
  append_against_model(env, current, books, "append after the reload");
  reload_against_model(env, current, books, "reload after the third append");

  // Zero payload on a new die: word 2k has no pulse, and every bit of word 2k+1 stays blank
  clear_faults(env);
  env.fuse->blank();
  books = fuse_books();
  books.image.assign(env.fuse->words, 0);
  if (!bring_up_loaded(env, "load of blank fuses for the zero payload")) return;
  current = empty_table(env);
  check_table(env, current, "table after the new die's load");
  if (!soft_row_entry(env, late, current, 0, 0, "run for the zero payload")) return;
  env.check(payload_of(0, 0, 0) == 0, "mem 0, spare 0, target 0 has a payload");
  for (int bit = 0; bit < 20; bit++) env.fuse->blank_cell(1, bit);
  hb_fuse_append zero = append_against_model(env, current, books, "zero payload, word 1 blank");
  env.check(zero.err && zero.used_after == 0 && zero.pulses.size() == 20,
            "the model's zero-payload append does not stop at word 1 before use");
  env.fuse->clear_cells();
  append_against_model(env, current, books, "zero payload appended");
  current = reload_against_model(env, current, books, "reload of the zero payload");

  // A bit that blows after its time-out leaves the free record non-blank. The next append
  // puts another entry there first, which reads back wrong and leaves the record used.
  int slow = large ? 5 : 7;
  int lower = 3;
  if (!soft_row_entry(env, late, current, slow, 3, "run for the late bit")) return;
  uint32_t slow_payload = payload_of(slow, 0, 3);
  int late_bit = 31 - __builtin_clz(slow_payload);
  env.check(!(payload_of(lower, 0, 5) >> late_bit & 1), "bit %d of the late cell is in the next "
            "record's payload", late_bit);
  env.fuse->late_cell(2 * books.used, late_bit);
  hb_fuse_append timed = append_against_model(env, current, books, "append with a late bit");
  env.check(timed.err && timed.reads.empty() && timed.used_after == 1,
            "the model's append with a late bit does not time out before any read-back");
  env.fuse->clear_cells();
  if (!soft_row_entry(env, late, current, lower, 5, "run for the entry in front")) return;
  hb_fuse_append over = append_against_model(env, current, books, "append over the late bit");
  env.check(over.err && over.used_after == 2, "the model's append over the late bit does not stop "
            "with the record used");
  append_against_model(env, current, books, "append after the spoiled record");
  reload_against_model(env, current, books, "reload with the spoiled record");
}

// Appended words, the busy time-out, the read-back mismatch and a full fuse array
HB_TB_TEST(fuse_append) {
  env.watchdog_cycles = 60000000;
  build_picks b = picks(env);
  auto late = new_late(env);
  env.fuse->blank();
  env.fuse->preload_record(0, 2, 0, 3);
  env.fuse->preload_record(1, b.other, spare_count(env) - 1, 1);
  fuse_load load = expect_load(env, env.fuse->array);
  if (!bring_up_loaded(env, "load of two records")) return;
  env.check(env.apb->read(hb_reg::fuse_status) == fuse_status_of(load), "FUSE_STATUS after the load");
  check_table(env, load.entries, "after the load");

  // Three soft entries, programmed in memory order
  uint32_t mask;
  if (b.large) {
    fault_cell(env, b.single, 11, 6);
    fault_row(env, b.spare_row_mem, 2, 4);
    fault_column(env, b.spare_col_mem, 5, 5);
    mask = (1u << b.single) | (1u << b.spare_row_mem) | (1u << b.spare_col_mem);
  } else {
    fault_cell(env, 1, 11, 6);
    fault_cell(env, 5, 20, 2);
    fault_cell(env, 7, 3, 10);
    mask = (1u << 1) | (1u << 5) | (1u << 7);
  }
  bira_run(env, bira_cfg(env, mask), late, "run before the append");
  table current = read_table(env);
  env.check(soft_entries(env, current).size() >= 3, "fewer than three soft entries to append");
  append_and_check(env, current, "append of three entries");

  // Two more soft entries for the faulty macro cases
  int first_mem = b.large ? b.row_mem : 4;
  int second_mem = b.large ? b.other : 6;
  fault_cell(env, first_mem, 6, 3);
  fault_cell(env, second_mem, 8, 4);
  bira_run(env, bira_cfg(env, (1u << first_mem) | (1u << second_mem)), late, "second run");
  current = read_table(env);

  // Busy time-out: the third pulse never finishes
  uint32_t status = env.apb->read(hb_reg::fuse_status);
  int used = (status >> 8) & 0xFF;
  size_t pulses_before = env.fuse->program_log.size();
  env.fuse->stuck_program = env.fuse->programs + 3;
  std::vector<uint32_t> stuck_image = env.fuse->array;
  hb_fuse_append stuck_walk = model_table(env, current).append(stuck_image, used, macro_of(env));
  env.apb->write(hb_reg::err, 0x7FF);
  env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append), "FUSE_APPEND refused");
  if (env.wait_for([&] { return env.fuse->programs == env.fuse->stuck_program; }, 20000)) {
    uint64_t pulse = env.fuse->program_log.back().cycle;
    env.run_cycles(pulse + 200 > env.clk_cycles ? pulse + 200 - env.clk_cycles : 0);
    uint32_t early = env.apb->read(hb_reg::err);
    uint32_t busy = env.apb->read(hb_reg::fuse_status);
    env.check(!(early & err_fuse) && (busy & fs_busy),
              "ERR 0x%03x FUSE_STATUS 0x%08x before 256 cycles of a stuck bit, FUSE clear and "
              "BUSY set expected", early, busy);
    env.run_cycles(pulse + 256 + 150 > env.clk_cycles ? pulse + 256 + 150 - env.clk_cycles : 0);
    uint32_t late_err = env.apb->read(hb_reg::err);
    status = env.apb->read(hb_reg::fuse_status);
    env.check(late_err & err_fuse, "ERR 0x%03x 150 cycles after the time-out, FUSE expected", late_err);
    env.check(!(status & fs_busy) &&
                  ((status >> 8) & 0xFF) == static_cast<uint32_t>(stuck_walk.used_after),
              "FUSE_STATUS 0x%08x after the time-out, BUSY clear and USED %d expected", status,
              stuck_walk.used_after);
    env.check(stuck_walk.err && stuck_walk.pulses.size() == 3 &&
                  env.fuse->program_log.size() == pulses_before + 3,
              "the append went on after the time-out (%zu pulses)",
              env.fuse->program_log.size() - pulses_before);
  } else {
    env.error("the append never reached its third pulse");
  }
  env.fuse->stuck_program = 0;
  env.fuse->finish_stuck(false);
  env.run_cycles(20);
  check_table(env, current, "entries stay soft after the time-out");

  // Read-back mismatch: the first pulse blows bit 31 of word 2k, which must stay blank
  status = env.apb->read(hb_reg::fuse_status);
  used = (status >> 8) & 0xFF;
  pulses_before = env.fuse->program_log.size();
  std::vector<soft_entry> list = soft_entries(env, current);
  hb_fuse_record first_record;
  if (!list.empty()) {
    first_record.mem = list[0].mem;
    first_record.spare = list[0].spare;
    first_record.target = list[0].target;
  }
  uint32_t payload = hb_fuse_payload(first_record);
  int word_pulses = __builtin_popcount(payload);
  env.fuse->wrong_program = env.fuse->programs + 1;
  env.fuse->wrong_bit = 31;
  std::vector<uint32_t> wrong_image = env.fuse->array;
  hb_fuse_append wrong_walk = model_table(env, current).append(wrong_image, used, macro_of(env));
  env.apb->write(hb_reg::err, 0x7FF);
  env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append), "FUSE_APPEND refused");
  status = wait_fuse_idle(env, 40 * (env.fuse->busy_max + 40), "append with a wrong bit");
  env.check(env.apb->read(hb_reg::err) & err_fuse, "no ERR.FUSE after a read-back mismatch");
  env.check(((status >> 8) & 0xFF) == static_cast<uint32_t>(wrong_walk.used_after),
            "FUSE_STATUS 0x%08x after the mismatch, USED %d expected", status,
            wrong_walk.used_after);
  env.check(wrong_walk.err && wrong_walk.pulses.size() == static_cast<size_t>(word_pulses) &&
                env.fuse->program_log.size() == pulses_before + word_pulses,
            "%zu pulses after a mismatch in word 2k, %d expected (the append must stop)",
            env.fuse->program_log.size() - pulses_before, word_pulses);
  env.fuse->wrong_program = 0;
  check_table(env, current, "entries stay soft after the mismatch");

  // A clean append then programs both after the spoiled records
  append_and_check(env, current, "append after the faults");

  // No record left: the append stops with ERR.FUSE and programs nothing
  status = env.apb->read(hb_reg::fuse_status);
  used = (status >> 8) & 0xFF;
  for (int k = used; k < env.fuse->words / 2; k++) env.fuse->preload_words(k, ~0u, ~0u);
  fuse_load full = expect_load(env, env.fuse->array);
  if (!bring_up_loaded(env, "load of a full array")) return;
  env.check(env.apb->read(hb_reg::fuse_status) == fuse_status_of(full),
            "FUSE_STATUS 0x%08x after loading a full array, 0x%08x expected",
            env.apb->read(hb_reg::fuse_status), fuse_status_of(full));
  int last_mem = b.large ? b.row_mem : 0;
  fault_cell(env, last_mem, 2, 2);
  bira_run(env, bira_cfg(env, 1u << last_mem), late, "run with a full array");
  current = read_table(env);
  pulses_before = env.fuse->program_log.size();
  env.apb->write(hb_reg::err, 0x7FF);
  env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append), "FUSE_APPEND refused");
  wait_fuse_idle(env, 5000, "append with no free record");
  env.check(env.apb->read(hb_reg::err) & err_fuse, "no ERR.FUSE from an append with no free record");
  env.check(env.fuse->program_log.size() == pulses_before, "an append into a full array programmed "
            "%zu bits", env.fuse->program_log.size() - pulses_before);
  check_table(env, current, "entry stays soft with a full array");
}

namespace {

struct chain_event {
  uint64_t cycle;
  char kind;
  bool sdi;
};

}  // namespace

// Broadcast bit stream, the repeated REPAIR_APPLY and a corrupted repair port
HB_TB_TEST(chain_readback) {
  env.watchdog_cycles = 40000000;
  build_picks b = picks(env);
  env.fuse->blank();
  env.fuse->preload_record(0, 0, 0, 5);
  env.fuse->preload_record(1, env.nmem - 1, spare_count(env) - 1, 1);
  env.fuse->preload_record(2, b.row_mem, 0, 7);
  if (b.large) env.fuse->preload_record(3, b.other, env.build.spare_rows, 20);
  fuse_load load = expect_load(env, env.fuse->array);
  if (!env.power_up(false)) return;
  env.check(env.apb->read(hb_reg::fuse_status) == 0 && env.fuse->reads == 0,
            "with por_en low the fuses were read or LOADED is set before REPAIR_APPLY");

  auto events = std::make_shared<std::vector<chain_event>>();
  env.before_clk.push_back([&env, events] {
    const Vhb_top& top = *env.top;
    if (top.rep_shift) events->push_back({env.clk_cycles, 's', get_bit(top.rep_sdi, 0)});
    if (top.rep_update) events->push_back({env.clk_cycles, 'u', false});
    if (top.rep_capture) events->push_back({env.clk_cycles, 'c', false});
  });

  // First REPAIR_APPLY: load, then one broadcast of the whole table
  uint64_t reads_before = env.fuse->reads;
  if (!repair_apply(env, "first REPAIR_APPLY")) return;
  env.check(env.fuse->reads - reads_before == static_cast<uint64_t>(load.reads),
            "REPAIR_APPLY read %llu fuse words, %d expected",
            static_cast<unsigned long long>(env.fuse->reads - reads_before), load.reads);
  env.check(env.apb->read(hb_reg::fuse_status) == fuse_status_of(load), "FUSE_STATUS after the load");
  check_table(env, load.entries, "after REPAIR_APPLY");
  std::vector<bool> stream;
  for (uint8_t bit : model_table(env, load.entries).chain_stream()) stream.push_back(bit);
  size_t length = stream.size();
  std::string order;
  std::vector<bool> first_pass;
  std::vector<bool> second_pass;
  for (const auto& event : *events) {
    if (order.empty() || order.back() != event.kind || event.kind != 's') order.push_back(event.kind);
    if (event.kind == 's') (order.size() == 1 ? first_pass : second_pass).push_back(event.sdi);
  }
  env.check(order == "suc" + std::string("s"), "the broadcast ran the steps '%s', 'sucs' expected",
            order.c_str());
  env.check(first_pass == stream && second_pass == stream,
            "the chain got %zu and %zu bits that differ from the %zu bits of the table",
            first_pass.size(), second_pass.size(), length);
  if (!events->empty()) {
    uint64_t span = events->back().cycle - events->front().cycle + 1;
    env.check(span <= 2 * length + 16, "the broadcast took %llu cycles, at most %zu allowed",
              static_cast<unsigned long long>(span), 2 * length + 16);
  }

  // A second REPAIR_APPLY reads nothing and changes no memory's register
  std::vector<uint64_t> before;
  for (auto& sram : env.srams) before.push_back(sram->mem.repair_bits());
  reads_before = env.fuse->reads;
  events->clear();
  repair_apply(env, "second REPAIR_APPLY");
  env.check(env.fuse->reads == reads_before, "the second REPAIR_APPLY read the fuses again");
  for (int i = 0; i < env.nmem; i++)
    env.check(env.srams[i]->mem.repair_bits() == before[i] && !env.srams[i]->update_values.empty() &&
                  env.srams[i]->update_values.back() == before[i],
              "mem %d repair register changed on the second REPAIR_APPLY", i);
  env.check(env.apb->read(hb_reg::err) == 0, "ERR set by a clean broadcast");

  // A port that spoils one bit of its own register: ERR.REPAIR names that memory. A bad
  // shift stage in the last memory spoils every bit passing through it, so the first
  // mismatch is that memory's own bit 0.
  int victim = env.nmem / 2;
  for (int pass = 0; pass < 2; pass++) {
    int named = pass ? env.nmem - 1 : victim;
    if (pass)
      env.srams[named]->corrupt_shift_bit = env.srams[named]->mem.repair_length() / 2;
    else
      env.srams[named]->corrupt_update_bit = env.srams[named]->mem.repair_length() / 2;
    const char* how = pass ? "a bad shift stage" : "a bad update bit";
    env.apb->write(hb_reg::err, 0x7FF);
    events->clear();
    repair_apply(env, how);
    uint32_t err = env.apb->read(hb_reg::err);
    uint32_t info = env.apb->read(hb_reg::err_info);
    env.check(err == err_repair, "%s: ERR 0x%03x after a readback mismatch, REPAIR alone expected",
              how, err);
    env.check(((info >> 8) & 0x1F) == static_cast<uint32_t>(named),
              "%s: ERR_INFO 0x%08x names mem %u, mem %d expected", how, info, (info >> 8) & 0x1F,
              named);
    int updates = 0;
    for (const auto& event : *events) updates += event.kind == 'u';
    env.check(updates == 1, "%s: rep_update pulsed %d times in a broadcast with a mismatch", how,
              updates);
    env.srams[named]->corrupt_shift_bit = -1;
    env.srams[named]->corrupt_update_bit = -1;
  }

  // Clean again
  env.apb->write(hb_reg::err, 0x7FF);
  repair_apply(env, "REPAIR_APPLY after the port is fixed");
  env.check(env.apb->read(hb_reg::err) == 0, "ERR set after the port is fixed");
  check_table(env, load.entries, "after the port is fixed");

  // The same mismatch at power-on clears ready_pass. Both repair commands are written while
  // the power-on sequence holds the engine, and both must be refused.
  env.srams[victim]->corrupt_update_bit = env.srams[victim]->mem.repair_length() - 1;
  auto during = std::make_shared<std::vector<std::shared_ptr<hb_apb_xfer>>>();
  env.after_clk.push_back([&env, during] {
    if (during->empty() && env.rst_n() && !env.top->ready &&
        env.clk_cycles == env.rst_release_cycle + 400) {
      during->push_back(env.apb->issue(true, hb_reg::cmd, hb_reg::cmd_repair_apply));
      during->push_back(env.apb->issue(true, hb_reg::cmd, hb_reg::cmd_fuse_append));
    }
  });
  uint64_t pulses = env.fuse->programs;
  if (!env.power_up(true, false)) return;
  env.check(during->size() == 2, "the commands during power-on were never written");
  for (const auto& xfer : *during)
    env.check(xfer->done && xfer->slverr, "a repair command written during power-on was not refused "
              "(done %d, PSLVERR %d)", xfer->done, xfer->slverr);
  env.check(env.fuse->programs == pulses, "a command written during power-on programmed a fuse");
  uint32_t err = env.apb->read(hb_reg::err);
  uint32_t info = env.apb->read(hb_reg::err_info);
  env.check(!env.top->ready_pass, "ready_pass high after a readback mismatch at power-on");
  env.check(err & err_repair, "ERR 0x%03x after a power-on mismatch, REPAIR expected", err);
  env.check(((info >> 8) & 0x1F) == static_cast<uint32_t>(victim),
            "ERR_INFO 0x%08x after the power-on mismatch, mem %d expected", info, victim);
  env.srams[victim]->corrupt_update_bit = -1;
}

namespace {

// Loads the fuses after a power-up and checks the load against the array as it is
fuse_load reload(hb_tb_env& env, bool por, const char* label) {
  fuse_load load = expect_load(env, env.fuse->array);
  if (por) {
    repair_power_on(env, true, nullptr, 0, label);
  } else {
    if (!bring_up_loaded(env, label)) return load;
    uint32_t status = env.apb->read(hb_reg::fuse_status);
    env.check(status == fuse_status_of(load), "%s: FUSE_STATUS 0x%08x, 0x%08x expected", label,
              status, fuse_status_of(load));
    uint32_t err = env.apb->read(hb_reg::err);
    env.check(err == (load.bad ? err_fuse : 0), "%s: ERR 0x%03x after the load, %d bad records",
              label, err, load.bad);
    check_table(env, load.entries, label);
  }
  return load;
}

}  // namespace

// DR-7: rst_n at every bit of an append. The cut record must read as bad, the earlier ones
// still load, and the next append goes after the cut record.
HB_TB_TEST(dr7_append_cut) {
  env.watchdog_cycles = 200000000;
  build_picks b = picks(env);
  int stride = static_cast<int>(env.plusarg_int("cut_stride", 1));
  int por_every = static_cast<int>(env.plusarg_int("por_every", 16));
  env.fuse->busy_min = 16;
  env.fuse->busy_max = 24;
  int mem_a = b.single;
  int mem_b = 5;
  fault_cell(env, mem_a, 3, 2, 1);
  fault_cell(env, mem_b, 1, 5, 0);
  uint32_t mask = (1u << mem_a) | (1u << mem_b);

  std::vector<int> cuts;
  for (int cut = 1; cut <= 44; cut += stride) cuts.push_back(cut);
  for (int extra : {22, 23, 44})
    if (std::find(cuts.begin(), cuts.end(), extra) == cuts.end()) cuts.push_back(extra);
  int iteration = 0;
  int bad_seen = 0;
  for (int cut : cuts) {
    // The case with a blank cut record comes from a reset in the cycle of the pulse itself
    for (int at_pulse = 0; at_pulse < ((cut == 1 || cut == 23) ? 2 : 1); at_pulse++) {
      char label[96];
      std::snprintf(label, sizeof label, "cut at pulse %d%s", cut, at_pulse ? " before the macro" : "");
      env.fuse->blank();
      env.fuse->preload_record(0, 2, 0, 3);
      if (!bring_up_loaded(env, label)) return;
      bira_run(env, bira_cfg(env, mask), nullptr, label);
      table current = read_table(env);
      std::vector<soft_entry> list = soft_entries(env, current);
      if (!env.check(list.size() == 2, "%s: %zu soft entries, two expected", label, list.size()))
        continue;

      uint64_t target = env.fuse->programs + cut;
      env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append), "%s: FUSE_APPEND refused",
                label);
      bool reached;
      if (at_pulse) {
        reached = env.wait_for([&] { return env.top->fuse_pgm && env.fuse->programs == target - 1; },
                               60 * 44);
      } else {
        reached = env.wait_for([&] { return env.fuse->programs == target; }, 60 * 44);
        env.run_cycles(1 + env.rng() % 8);
      }
      if (!env.check(reached, "%s: the append never reached that pulse", label)) continue;
      env.set_rst_n(false);
      env.run_cycles(3);

      // The array as the cut left it, once the macro has finished the bit it took
      env.wait_for([&] { return !env.fuse->busy(); }, 400);
      int blown = cut - at_pulse;
      for (int record = 1; record <= 2; record++) {
        hb_fuse_record fields;
        hb_fuse_form form = hb_fuse_decode(env.fuse->array[2 * record],
                                           env.fuse->array[2 * record + 1], fields);
        int bits = std::min(std::max(blown - 22 * (record - 1), 0), 22);
        hb_fuse_form want = bits == 22 ? hb_fuse_form::good : bits ? hb_fuse_form::bad : hb_fuse_form::blank;
        auto name = [](hb_fuse_form f) {
          return f == hb_fuse_form::good ? "good" : f == hb_fuse_form::bad ? "bad" : "blank";
        };
        env.check(form == want, "%s: record %d reads as %s with %d of its 22 bits, %s expected",
                  label, record, name(form), bits, name(want));
        bad_seen += form == hb_fuse_form::bad;
      }

      // The next power-on: the earlier records load, the cut one is bad
      bool por = por_every > 0 && iteration % por_every == 0;
      fuse_load load = reload(env, por, label);
      env.check(load.entries[2][0].valid && load.entries[2][0].fused,
                "%s: the earlier record did not load", label);
      iteration++;

      // The next append starts after the cut record
      if (!por) bira_run(env, bira_cfg(env, mask), nullptr, label);
      table after = read_table(env);
      if (soft_entries(env, after).empty()) continue;
      uint32_t status = env.apb->read(hb_reg::fuse_status);
      env.check(((status >> 8) & 0xFF) == static_cast<uint32_t>(load.used),
                "%s: USED %u, the array holds %d records", label, (status >> 8) & 0xFF, load.used);
      append_and_check(env, after, label);
    }
  }
  env.info("%zu cut points, %d cut records read as bad", cuts.size(), bad_seen);
  env.check(bad_seen > 0, "no cut left a partly programmed record");
}

// Ownership during repair: memory 0 holds its window through analysis, broadcast and retest,
// later broadcasts rewrite it with the same value, and memories outside the run see nothing
HB_TB_TEST(repair_ownership) {
  env.watchdog_cycles = 80000000;
  build_picks b = picks(env);
  env.fuse->blank();
  if (!bring_up_loaded(env, "load of blank fuses")) return;
  int later = b.row_mem;
  fault_cell(env, 0, env.mems[0].rows / 3, 1, 1);
  fault_cell(env, later, 5, 3, 0);
  uint32_t mask = (1u << 0) | (1u << 1) | (1u << later);
  hb_run_cfg run_cfg = bira_cfg(env, mask);
  run_cfg.budget = std::max(env.mems[0].weight, env.mems[1].weight);
  hb_ref_model model(env.build, env.mems, env.nmem);
  uint32_t skip = 0;
  auto sessions = model.sessions(run_cfg, skip);
  env.check(sessions.size() >= 2 && sessions[0] == std::vector<int>{0},
            "memory 0 is not alone in the first session");

  struct req_trace {
    std::vector<uint64_t> rises;
    std::vector<uint64_t> falls;
    bool last = false;
    bool intact_at_fall = false;
  };
  auto trace = std::make_shared<req_trace>();
  env.after_clk.push_back([&env, trace] {
    bool req = get_bit(env.top->own_req, 0);
    if (req && !trace->last) trace->rises.push_back(env.clk_cycles);
    if (!req && trace->last) {
      trace->falls.push_back(env.clk_cycles);
      trace->intact_at_fall = get_bit(env.top->own_intact, 0);
    }
    trace->last = req;
  });

  std::vector<uint64_t> fn_before;
  std::vector<uint64_t> violations_before;
  std::vector<uint64_t> data_errors_before;
  for (int i = 0; i < env.nmem; i++) {
    fn_before.push_back(env.srams[i]->fn_reads + env.srams[i]->fn_writes);
    violations_before.push_back(env.srams[i]->mode_violations);
    data_errors_before.push_back(env.masters[i]->data_errors);
  }
  size_t updates_before = env.srams[0]->update_values.size();
  uint64_t bits_before = env.srams[0]->mem.repair_bits();
  uint64_t windows_before = env.masters[0]->windows;
  env.srams[0]->first_test_op_cycle = 0;
  prediction p = bira_run(env, run_cfg, nullptr, "run with memory 0 alone in its session");
  env.check(p.repaired & 1, "memory 0 was not repaired");
  env.check(p.mems[0].passes == 2, "memory 0 ran %d passes, two expected", p.mems[0].passes);

  // One window for memory 0, from before its first access until after its retest
  if (env.check(trace->rises.size() == 1 && trace->falls.size() == 1,
                "own_req[0] rose %zu and fell %zu times during the run", trace->rises.size(),
                trace->falls.size())) {
    uint64_t rise = trace->rises[0];
    uint64_t fall = trace->falls[0];
    const hb_tb_sram& sram = *env.srams[0];
    env.check(sram.first_test_op_cycle > rise && sram.last_test_op_cycle <= fall,
              "memory 0 test accesses from %llu to %llu, its window from %llu to %llu",
              static_cast<unsigned long long>(sram.first_test_op_cycle),
              static_cast<unsigned long long>(sram.last_test_op_cycle),
              static_cast<unsigned long long>(rise), static_cast<unsigned long long>(fall));
    uint64_t change = 0;
    int after_return = 0;
    for (size_t n = updates_before; n < sram.update_values.size(); n++) {
      if (!change && sram.update_values[n] != bits_before) change = sram.update_cycles[n];
      if (sram.update_cycles[n] > fall) after_return++;
    }
    env.check(change > rise && change < fall && sram.last_test_op_cycle > change,
              "memory 0 got its new entry at cycle %llu, its window is %llu to %llu and its "
              "last access at %llu", static_cast<unsigned long long>(change),
              static_cast<unsigned long long>(rise), static_cast<unsigned long long>(fall),
              static_cast<unsigned long long>(sram.last_test_op_cycle));
    env.check(after_return > 0, "no broadcast came after memory 0 was returned");
    env.check(!trace->intact_at_fall && !env.masters[0]->last_intact,
              "own_intact high when memory 0 was returned after a repair run");
  }
  env.check(env.masters[0]->windows == windows_before + 1, "memory 0 had %llu windows in the run",
            static_cast<unsigned long long>(env.masters[0]->windows - windows_before));

  // Memories outside the run kept their functional traffic and saw no test access
  for (int i = 0; i < env.nmem; i++) {
    if (mask >> i & 1) continue;
    env.check(env.srams[i]->fn_reads + env.srams[i]->fn_writes > fn_before[i],
              "mem %d outside the run had no functional traffic", i);
    env.check(env.srams[i]->mode_violations == violations_before[i] &&
                  env.masters[i]->data_errors == data_errors_before[i],
              "mem %d outside the run saw a test access or lost data", i);
  }
}

// Commands refused around runs and appends
HB_TB_TEST(repair_cmds) {
  env.watchdog_cycles = 40000000;
  build_picks b = picks(env);
  env.fuse->blank();
  if (!env.power_up(false)) return;
  auto nothing_started = [&](const char* label) {
    uint32_t status = env.apb->read(hb_reg::status);
    env.check(!(status & hb_reg::st_busy) && get_bits(env.top->own_req, 0, env.nmem) == 0,
              "%s: STATUS 0x%08x or own_req shows a run", label, status);
  };
  auto refused = [&](uint32_t value, const char* label) {
    bool error = env.apb->write(hb_reg::cmd, value);
    env.check(error, "%s: CMD 0x%02x accepted, PSLVERR expected", label, value);
  };

  // Before the fuses are loaded
  uint64_t reads = env.fuse->reads;
  uint64_t updates = env.srams[0]->updates;
  refused(hb_reg::cmd_fuse_append, "FUSE_APPEND before the load");
  env.apb->write(hb_reg::run_cfg, HB_ALG_MARCHCM | (1u << 17));
  refused(hb_reg::cmd_start, "START with BIRA_EN before the load");
  refused(hb_reg::cmd_start | hb_reg::cmd_repair_apply, "START and REPAIR_APPLY");
  refused(hb_reg::cmd_start | hb_reg::cmd_fuse_append, "START and FUSE_APPEND");
  refused(hb_reg::cmd_fuse_append | hb_reg::cmd_repair_apply, "FUSE_APPEND and REPAIR_APPLY");
  refused(hb_reg::cmd_start | hb_reg::cmd_fuse_append | hb_reg::cmd_repair_apply, "three commands");
  env.check(env.tap->write(hb_reg::cmd, hb_reg::cmd_fuse_append),
            "FUSE_APPEND through the TAP before the load completed without ERROR");
  env.run_cycles(50);
  nothing_started("before the load");
  env.check(env.apb->read(hb_reg::fuse_status) == 0 && env.fuse->reads == reads &&
                env.srams[0]->updates == updates,
            "a refused command loaded the fuses or broadcast");
  for (auto& master : env.masters) master->traffic = false;
  env.run_cycles(8);
  env.check(!env.tap->write(hb_reg::cmd, hb_reg::cmd_repair_apply),
            "REPAIR_APPLY through the TAP ended with ERROR");
  wait_fuse_idle(env, 4000 + 3 * chain_length(env), "REPAIR_APPLY through the TAP");
  for (auto& master : env.masters) master->traffic = true;
  env.check(env.apb->read(hb_reg::fuse_status) == fs_loaded && env.srams[0]->updates == updates + 1,
            "REPAIR_APPLY through the TAP did not load and broadcast once");

  // During a run with analysis
  int deep = b.deep;
  fault_cell(env, deep, 7, 3, 1);
  hb_run_cfg run_cfg = bira_cfg(env, 1u << deep);
  table start = read_table(env);
  marks m = mark(env);
  if (!start_run(env, run_cfg, false)) {
    env.error("CMD.START refused");
    return;
  }
  uint64_t pulses = env.fuse->programs;
  reads = env.fuse->reads;
  env.check(env.apb->read(hb_reg::status) & hb_reg::st_busy, "the run is not busy");
  refused(hb_reg::cmd_fuse_append, "FUSE_APPEND during a run");
  refused(hb_reg::cmd_repair_apply, "REPAIR_APPLY during a run");
  refused(hb_reg::cmd_start, "START during a run");
  if (!wait_run_done(env, repair_cycle_bound(env, run_cfg))) return;
  env.check(env.fuse->programs == pulses && env.fuse->reads == reads,
            "a refused command reached the fuse macro during the run");
  prediction p = predict(env, run_cfg, start, m, nullptr, true, "run with refused commands");
  check_outcome(env, p, m, "run with refused commands");

  // During an append
  env.fuse->busy_min = 150;
  env.fuse->busy_max = 200;
  env.apb->write(hb_reg::run_cfg, HB_ALG_MARCHCM);
  table current = read_table(env);
  std::vector<soft_entry> list = soft_entries(env, current);
  hb_repair_table model = model_table(env, current);
  hb_fuse_append plan = model.plan_append(0);
  size_t pulse_from = env.fuse->program_log.size();
  size_t read_from = env.fuse->read_log.size();
  if (!env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append), "FUSE_APPEND refused"))
    return;
  env.check(env.apb->read(hb_reg::fuse_status) & fs_busy, "FUSE_STATUS.BUSY clear during an append");
  uint64_t windows = 0;
  for (auto& sram : env.srams) windows += sram->windows;
  refused(hb_reg::cmd_start, "START during an append");
  refused(hb_reg::cmd_repair_apply, "REPAIR_APPLY during an append");
  refused(hb_reg::cmd_fuse_append, "FUSE_APPEND during an append");
  nothing_started("during an append");
  wait_fuse_idle(env, 2000 + list.size() * 24 * 260, "append");
  uint64_t windows_after = 0;
  for (auto& sram : env.srams) windows_after += sram->windows;
  env.check(windows_after == windows, "a window opened during the append");
  check_append_trace(env, pulse_from, read_from, plan, "append with refused commands");
  model.apply_append(plan);
  for (int i = 0; i < env.nmem; i++) current[i] = model.entries(i);
  check_table(env, current, "after the append");
}

// The watchdog does not count a broadcast, and an abort or early release during one lets it
// finish and ends the run without a retest
HB_TB_TEST(repair_abort) {
  env.watchdog_cycles = 40000000;
  build_picks b = picks(env);
  env.fuse->blank();
  if (!bring_up_loaded(env, "load of blank fuses")) return;

  // A short watchdog limit, below the length of one broadcast
  uint32_t limit = static_cast<uint32_t>(env.plusarg_int("wdog", 100));
  env.check(2u * chain_length(env) > limit, "the chain is too short for a watchdog limit of %u",
            limit);
  env.apb->write(hb_reg::wdog, limit);
  fault_cell(env, b.single, 5, 1, 1);
  auto busy_read = std::make_shared<std::shared_ptr<hb_apb_xfer>>();
  env.before_clk.push_back([&env, busy_read] {
    if (env.top->rep_shift && !*busy_read && get_bits(env.top->own_req, 0, env.nmem) != 0)
      *busy_read = env.apb->issue(false, hb_reg::fuse_status);
  });
  bira_run(env, bira_cfg(env, 1u << b.single), nullptr, "run with a short watchdog");
  env.apb->write(hb_reg::wdog, 0x10000);
  env.check(*busy_read && (*busy_read)->done && ((*busy_read)->rdata & fs_busy),
            "FUSE_STATUS read during the broadcast of a run: BUSY clear or no read (0x%08x)",
            *busy_read ? (*busy_read)->rdata : 0);

  // Abort, or an early release by the owner, as soon as the broadcast of the first analysis
  // pass starts. Both let the broadcast finish and end the run without a retest. The spare
  // test comes before it, so the first shift that counts is the one after pass 1 has begun
  // to read.
  for (int release = 0; release < 2; release++) {
    const char* label = release ? "early release during the broadcast" : "abort during the broadcast";
    int mem = release ? b.other : b.row_mem;
    fault_cell(env, mem, 9, 2, 0);
    hb_run_cfg run_cfg = bira_cfg(env, 1u << mem);
    table start = read_table(env);
    marks m = mark(env);
    hb_spare_test spare_test(env.mems[mem], env.build.spare_rows, env.build.spare_cols,
                             start[mem]);
    int test_passes = spare_test.has_image(1) + spare_test.has_image(2);
    uint64_t pass_one = m.reads[mem] + 5ull * env.mems[mem].depth * test_passes;
    auto abort_write = std::make_shared<std::shared_ptr<hb_apb_xfer>>();
    auto last_chain = std::make_shared<uint64_t>(0);
    auto armed = std::make_shared<bool>(false);
    auto acted = std::make_shared<bool>(false);
    env.before_clk.push_back([&env, abort_write, last_chain, armed, acted, release, mem, pass_one] {
      const Vhb_top& top = *env.top;
      if (!*armed) return;
      if (top.rep_shift || top.rep_update || top.rep_capture) *last_chain = env.clk_cycles;
      if (top.rep_shift && !*acted && env.srams[mem]->test_reads > pass_one) {
        *acted = true;
        if (release)
          env.masters[mem]->release_after = 1;
        else
          *abort_write = env.apb->issue(true, hb_reg::cmd, hb_reg::cmd_abort);
      }
    });
    uint64_t windows = env.masters[mem]->windows;
    *armed = true;
    if (!start_run(env, run_cfg, false)) {
      env.error("%s: CMD.START refused", label);
      return;
    }
    if (!wait_run_done(env, repair_cycle_bound(env, run_cfg))) return;
    *armed = false;
    env.masters[mem]->release_after = 0;
    env.check(*acted, "%s: no broadcast started", label);
    if (!release)
      env.check(*abort_write && (*abort_write)->done && !(*abort_write)->slverr,
                "%s: the abort was not written or was refused", label);

    // One pass and its broadcast, then the end of the run
    hb_run_cfg one_pass = run_cfg;
    one_pass.repair_en = false;
    prediction p = predict(env, one_pass, start, m, nullptr, true, label);
    uint32_t status = env.apb->read(hb_reg::status);
    env.check((status & 0xF) == (hb_reg::st_done | hb_reg::st_aborted),
              "%s: STATUS 0x%08x, DONE and ABORTED expected", label, status);
    uint32_t done = env.apb->read(hb_reg::mem_done);
    uint32_t repaired = env.apb->read(hb_reg::mem_repaired);
    uint32_t unrep = env.apb->read(hb_reg::mem_unrep);
    env.check(!(done >> mem & 1) && !(repaired >> mem & 1) && !(unrep >> mem & 1),
              "%s: mem %d MEM_DONE 0x%08x MEM_REPAIRED 0x%08x MEM_UNREP 0x%08x", label, mem, done,
              repaired, unrep);
    uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * mem);
    env.check((stat & 0xFFFF) == std::min<uint32_t>(p.mems[mem].count, HB_FAIL_COUNT_MAX),
              "%s: mem %d COUNT %u, the first pass gives %u", label, mem, stat & 0xFFFF,
              p.mems[mem].count);
    uint64_t reads = env.srams[mem]->test_reads - m.reads[mem];
    env.check(reads == 5ull * env.mems[mem].depth * (test_passes + 1),
              "%s: mem %d saw %llu test reads, %d spare-test passes and one analysis pass "
              "expected", label, mem, static_cast<unsigned long long>(reads), test_passes);
    check_table(env, p.final_table, label);
    bool got = false;
    for (int s = 0; s < spare_count(env); s++) got |= p.final_table[mem][s].valid;
    env.check(got, "%s: the broadcast under way carried no new entry for mem %d", label, mem);
    env.check(env.masters[mem]->windows == windows + 1 && !env.masters[mem]->last_intact &&
                  env.masters[mem]->last_intact_cycle > *last_chain,
              "%s: mem %d was returned at cycle %llu, the broadcast ended at %llu", label, mem,
              static_cast<unsigned long long>(env.masters[mem]->last_intact_cycle),
              static_cast<unsigned long long>(*last_chain));
    uint32_t err = env.apb->read(hb_reg::err);
    uint32_t want = release ? 1u << HB_ERR_RELEASE : 0;
    env.check(err == want, "%s: ERR 0x%03x, 0x%03x expected", label, err, want);
  }
}

// Port-interaction faults of the two-port register files through the spare test, analysis,
// repair, fuses and retest under the two-port March

namespace {

struct port_case {
  std::string name;
  int mem = -1;
  std::vector<hb_fault> faults;
  // Physical row that the only new entry must take as a spare row, -1 when the cover is free
  int one_row = -1;
  // Pair reads of the fault reach the test target of a free spare row
  bool near_targets = false;
};

hb_fault wordline_short(int write_row, int read_row) {
  hb_fault fault;
  fault.kind = hb_fault_kind::wordline_short;
  fault.aggressor.row = write_row;
  fault.victim.row = read_row;
  fault.label = "wordline short w" + std::to_string(write_row) + " r" + std::to_string(read_row);
  return fault;
}

hb_fault bitline_short(int write_col, int read_col) {
  hb_fault fault;
  fault.kind = hb_fault_kind::bitline_short;
  fault.aggressor.col = write_col;
  fault.victim.col = read_col;
  fault.label = "bitline short w" + std::to_string(write_col) + " r" + std::to_string(read_col);
  return fault;
}

// A decoder fault of one port on a whole wordline
hb_fault port_decoder(hb_fault_kind kind, hb_port port, int row, int other_row) {
  hb_fault fault;
  fault.kind = kind;
  fault.port = port;
  fault.victim = {row, -1};
  fault.aggressor = {other_row, -1};
  fault.label = std::string(hb_fault_kind_name(kind)) + (port == hb_port::read ? " read" : " write") +
                " decoder r" + std::to_string(row) + " to r" + std::to_string(other_row);
  return fault;
}

hb_fault read_disturb(const hb_cell& victim, const hb_cell& aggressor) {
  hb_fault fault;
  fault.kind = hb_fault_kind::read_disturb;
  fault.victim = victim;
  fault.aggressor = aggressor;
  fault.label = "read disturb v(" + std::to_string(victim.row) + "," + std::to_string(victim.col) +
                ") a(" + std::to_string(aggressor.row) + "," + std::to_string(aggressor.col) + ")";
  return fault;
}

// Two-port memories, column mux 1 first
std::vector<int> two_port_memories(hb_tb_env& env) {
  std::vector<int> list;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].ports == 2) list.push_back(i);
  std::stable_sort(list.begin(), list.end(),
                   [&](int a, int b) { return env.mems[a].cmux < env.mems[b].cmux; });
  return list;
}

// Each class on the build's two-port memories. Rows 1 and 2 lie next to the spare test's
// targets (rows 0 and 1), so the pair reads of a short there reach the free spare rows.
std::vector<port_case> port_cases(hb_tb_env& env) {
  std::vector<int> list = two_port_memories(env);
  std::vector<port_case> cases;
  if (list.empty()) return cases;
  int narrow = list.front();
  int wide = list.back();
  const hb_mem_cfg& wide_cfg = env.mems[wide];
  hb_mem_model model(wide_cfg, env.build.spare_rows, env.build.spare_cols);
  int near = env.build.spare_rows;

  port_case itself;
  itself.name = "wordline short of row 5 with itself";
  itself.mem = narrow;
  itself.faults = {wordline_short(5, 5)};
  itself.one_row = 5;
  cases.push_back(itself);

  port_case spare_test;
  spare_test.name = "wordline short of row " + std::to_string(near) + " next to the test targets";
  spare_test.mem = narrow == wide ? narrow : wide;
  spare_test.faults = {wordline_short(near, near)};
  spare_test.one_row = near;
  spare_test.near_targets = true;
  cases.push_back(spare_test);

  port_case neighbor;
  neighbor.name = "wordline short of row 20 with row 21";
  neighbor.mem = wide;
  neighbor.faults = {wordline_short(20, 21)};
  cases.push_back(neighbor);

  // Positions 1 and 2 of bit 3 are neighbor bitlines under either layout
  port_case bitline;
  bitline.name = "bitline short inside bit 3";
  bitline.mem = wide;
  int first = model.bitline(3, 1);
  int second = model.bitline(3, 2);
  bitline.faults = {bitline_short(first, second)};
  cases.push_back(bitline);

  port_case disturb;
  disturb.name = "read disturb between rows 40 and 41";
  disturb.mem = wide;
  int col = model.bitline(2, 1);
  disturb.faults = {read_disturb({41, col}, {40, col})};
  cases.push_back(disturb);

  if (narrow != wide) {
    port_case narrow_disturb;
    narrow_disturb.name = "read disturb between rows 12 and 13";
    narrow_disturb.mem = narrow;
    hb_mem_model narrow_model(env.mems[narrow], env.build.spare_rows, env.build.spare_cols);
    int narrow_col = narrow_model.bitline(1, 0);
    narrow_disturb.faults = {read_disturb({12, narrow_col}, {13, narrow_col})};
    cases.push_back(narrow_disturb);
  }

  // One decoder of the two is faulty
  port_case write_decoder;
  write_decoder.name = "write decoder that opens no wordline for row 30";
  write_decoder.mem = wide;
  write_decoder.faults = {port_decoder(hb_fault_kind::decoder_no_access, hb_port::write, 30, 30)};
  cases.push_back(write_decoder);

  port_case read_decoder;
  read_decoder.name = "read decoder that opens row 34 for row 33";
  read_decoder.mem = narrow;
  read_decoder.faults = {port_decoder(hb_fault_kind::decoder_many_to_one, hb_port::read, 33, 34)};
  cases.push_back(read_decoder);

  // Pair reads of a stuck cell count at their partners' rows
  port_case cell;
  cell.name = "stuck cell on row 33 that pairs also read";
  cell.mem = narrow;
  hb_mem_model narrow_cells(env.mems[narrow], env.build.spare_rows, env.build.spare_cols);
  cell.faults = {stuck({33, narrow_cells.bitline(0, 0)}, 1, "stuck cell read by pairs")};
  cases.push_back(cell);
  return cases;
}

hb_run_cfg two_port_cfg(hb_tb_env& env, int mem, bool analysis) {
  hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
  run_cfg.alg = HB_ALG_TWOPORT;
  run_cfg.bira_en = analysis;
  run_cfg.repair_en = analysis;
  return run_cfg;
}

int spares_used(const entries& list) {
  int used = 0;
  for (const entry& e : list) used += e.valid;
  return used;
}

// Image 1 fails on each free spare row's test target
void image_fails(hb_tb_env& env, int mem, const entries& start, std::vector<int>& pair_fails,
                 std::vector<int>& other_fails) {
  pair_fails.assign(env.build.spare_rows, 0);
  other_fails.assign(env.build.spare_rows, 0);
  const hb_mem_model* snapshot = env.srams[mem]->snapshot();
  hb_spare_test test(env.mems[mem], env.build.spare_rows, env.build.spare_cols, start);
  if (!snapshot || !test.has_image(1)) return;
  hb_mem_model copy(*snapshot);
  copy.set_repair_bits(bits_of(env, mem, test.image(1)));
  hb_mem_result result = march_one(env, mem, copy, HB_ALG_TWOPORT);
  for (const hb_fail& fail : result.fails)
    for (int k = 0; k < env.build.spare_rows; k++) {
      if (start[k].valid || static_cast<int>(fail.addr >> env.mems[mem].caw) != test.test_target(k))
        continue;
      (fail.pair_read ? pair_fails : other_fails)[k]++;
    }
}

}  // namespace

HB_TB_TEST(repair_port_faults) {
  env.watchdog_cycles = 60000000;
  std::vector<port_case> cases = port_cases(env);
  if (!env.check(!cases.empty(), "the build has no two-port memory")) return;
  // +only=0,1,5 runs those cases alone
  std::set<size_t> chosen;
  std::string list = env.plusarg("only", "");
  for (size_t at = 0; at < list.size();) {
    size_t comma = list.find(',', at);
    if (comma == std::string::npos) comma = list.size();
    chosen.insert(std::strtoul(list.substr(at, comma - at).c_str(), nullptr, 10));
    at = comma + 1;
  }
  bool near_case = false;
  hb_ref_model model(env.build, env.mems, env.nmem);
  int judged = 0;
  int repaired_cases = 0;
  int unrepairable_cases = 0;
  int spare_test_checks = 0;
  for (size_t c = 0; c < cases.size(); c++) {
    const port_case& item = cases[c];
    if (!chosen.empty() && !chosen.count(c)) continue;
    near_case |= item.near_targets;
    int mem = item.mem;
    const hb_mem_cfg& cfg = env.mems[mem];
    char label[160];
    std::snprintf(label, sizeof label, "case %zu, mem %d (column mux %d), %s", c, mem, cfg.cmux,
                  item.name.c_str());

    // New die
    clear_faults(env);
    env.fuse->blank();
    if (!bring_up_loaded(env, label)) return;
    for (const hb_fault& fault : item.faults) env.srams[mem]->mem.inject(fault);
    entries start = read_table(env)[mem];
    hb_run_cfg run_cfg = two_port_cfg(env, mem, true);
    uint64_t conflicts = env.srams[mem]->port_conflicts;
    prediction p = bira_run(env, run_cfg, nullptr, label);
    if (!p.tested) continue;
    const mem_outcome& out = p.mems[mem];

    // Spare records
    std::vector<int> pair_fails;
    std::vector<int> other_fails;
    image_fails(env, mem, start, pair_fails, other_fails);
    for (int s = 0; s < spare_count(env); s++) {
      hb_spare_record seen = hb_spare_record::from_reg(env.apb->read(hb_reg::spare + 16 * mem + 4 * s));
      env.check(seen == out.records[s], "%s: SPARE[%d][%d] 0x%08x, the replay gives 0x%08x", label,
                mem, s, seen.reg(), out.records[s].reg());
      if (s < env.build.spare_rows && pair_fails[s] && !other_fails[s]) {
        spare_test_checks++;
        env.check(seen.tested && seen.clean(),
                  "%s: spare row %d failed %d pair reads on its test target and nothing else, "
                  "but SPARE reads 0x%08x", label, s, pair_fails[s], seen.reg());
        env.info("%s: spare row %d saw %d failing pair reads on its test target and stays clean",
                 label, s, pair_fails[s]);
      }
    }

    // Exhaustive allocator verdict
    hb_mem_model faulty(cfg, env.build.spare_rows, env.build.spare_cols);
    for (const hb_fault& fault : item.faults) faulty.inject(fault);
    hb_repair_alloc alloc(model, mem, HB_ALG_TWOPORT);
    hb_alloc_result verdict = alloc.solve(faulty, start, out.records);
    entries held = p.final_table[mem];
    bool repaired = p.repaired >> mem & 1;
    env.check(out.fail, "%s: the two-port March found no fail", label);
    env.check(verdict.failing, "%s: the exhaustive allocator sees no fail", label);
    env.check(repaired == verdict.repairable,
              "%s: MEM_REPAIRED %d, the exhaustive allocator says %s (it gives %s)", label, repaired,
              verdict.repairable ? "repairable" : "unrepairable",
              hb_spare_text(verdict.entries, env.build.spare_rows).c_str());
    env.check(!!(p.unrep >> mem & 1) == !verdict.repairable, "%s: MEM_UNREP %d, model says %s",
              label, p.unrep >> mem & 1, verdict.repairable ? "repairable" : "unrepairable");
    if (repaired) {
      hb_repair_check retest = alloc.check(faulty, held);
      env.check(retest.pass, "%s: repaired with %s, which leaves %u fails in the model", label,
                describe(env, held).c_str(), retest.count);
      repaired_cases++;
    } else {
      unrepairable_cases++;
    }
    if (item.one_row >= 0) {
      int target = static_cast<int>(faulty.pin_address(item.one_row, 0) >> cfg.caw);
      bool one = spares_used(held) == 1;
      bool on_row = false;
      for (int s = 0; s < env.build.spare_rows; s++)
        on_row |= held[s].valid && held[s].target == target;
      env.check(repaired && one && on_row, "%s: one spare row on row %d expected, the block gives %s",
                label, target, describe(env, held).c_str());
      bool model_on_row = false;
      for (int s = 0; s < env.build.spare_rows; s++)
        model_on_row |= verdict.entries[s].valid && verdict.entries[s].target == target;
      env.check(spares_used(verdict.entries) == 1 && model_on_row,
                "%s: the model repairs with %s, one spare row on row %d expected", label,
                hb_spare_text(verdict.entries, env.build.spare_rows).c_str(), target);
    }
    env.info("%s: %s after %d passes, block %s, model %s", label,
             repaired ? "repaired" : "unrepairable", out.passes, describe(env, held).c_str(),
             hb_spare_text(verdict.entries, env.build.spare_rows).c_str());
    judged++;

    // Retest without analysis
    hb_run_cfg plain = two_port_cfg(env, mem, false);
    march_and_compare(env, plain, false, false, "two-port March after the repair run");
    env.check(!!(env.apb->read(hb_reg::status) & hb_reg::st_pass) == repaired,
              "%s: the two-port March after the run gives PASS %d, repaired %d", label,
              !!(env.apb->read(hb_reg::status) & hb_reg::st_pass), repaired);

    // Fuses, reload and retest
    if (repaired) {
      table current = p.final_table;
      if (!append_and_check(env, current, label)) continue;
      fuse_load load = reload(env, false, label);
      env.check(hb_same_entries(load.entries[mem], current[mem]),
                "%s: the fuse load gives %s, the append wrote %s", label,
                describe(env, load.entries[mem]).c_str(), describe(env, current[mem]).c_str());
      march_and_compare(env, plain, false, false, "two-port March on the fused repair");
      env.check(!!(env.apb->read(hb_reg::status) & hb_reg::st_pass),
                "%s: the two-port March fails on the fused repair", label);
    }
    env.check(env.srams[mem]->port_conflicts == conflicts,
              "%s: both ports of mem %d met on one word", label, mem);
  }
  env.info("port faults: %d cases judged, %d repaired, %d unrepairable, %d spare rows with pair-read "
           "fails on their test target", judged, repaired_cases, unrepairable_cases,
           spare_test_checks);
  size_t wanted = chosen.empty() ? cases.size() : chosen.size();
  env.check(static_cast<size_t>(judged) == wanted, "%d of %zu cases were judged", judged, wanted);
  if (near_case)
    env.check(spare_test_checks > 0, "no case had a pair read fail on a spare row's test target");
}

// Pair-read fails deferred to the retest passes, under the two-port March on one register
// file per line

namespace {

hb_fault row33_cell(hb_tb_env& env, int mem) {
  return stuck(main_cell(env.srams[mem]->mem, pin_of(env, mem, 33, 0), 0), 1, "stuck cell in row 33");
}

bool new_die(hb_tb_env& env, int mem, const std::vector<hb_fault>& faults, const char* label) {
  clear_faults(env);
  env.fuse->blank();
  if (!bring_up_loaded(env, label)) return false;
  for (const hb_fault& fault : faults) env.srams[mem]->mem.inject(fault);
  return true;
}

int pin_row(hb_tb_env& env, int mem, int physical_row) {
  return static_cast<int>(env.srams[mem]->mem.pin_address(physical_row, 0) >> env.mems[mem].caw);
}

struct defer_run {
  bool done = false;
  prediction p;
  entries start;
  hb_alloc_result verdict;
  std::vector<hb_fail_cell> single_pass;
  size_t broadcasts = 0;
  int test_passes = 0;
};

// One run with analysis on a new die, replayed pass by pass and then judged by the
// exhaustive allocator on a fresh model of the same faults. The late faults appear after the
// spare test, so the allocator takes the block's spare records.
defer_run defer_session(hb_tb_env& env, int mem, const std::vector<hb_fault>& faults, bool repair_en,
                        std::shared_ptr<late_faults> late, const char* label) {
  defer_run run;
  if (!new_die(env, mem, faults, label)) return run;
  run.start = read_table(env)[mem];
  hb_run_cfg run_cfg = two_port_cfg(env, mem, true);
  run_cfg.repair_en = repair_en;
  uint64_t conflicts = env.srams[mem]->port_conflicts;
  size_t updates = env.srams[mem]->update_values.size();
  run.p = bira_run(env, run_cfg, late, label);
  if (!(run.p.tested >> mem & 1)) return run;
  run.done = true;
  run.broadcasts = env.srams[mem]->update_values.size() - updates;
  const mem_outcome& out = run.p.mems[mem];
  run.test_passes = out.test_passes;

  hb_ref_model model(env.build, env.mems, env.nmem);
  hb_repair_alloc alloc(model, mem, HB_ALG_TWOPORT);
  hb_mem_model faulty(env.mems[mem], env.build.spare_rows, env.build.spare_cols);
  for (const hb_fault& fault : faults) faulty.inject(fault);
  if (late)
    for (const hb_fault& fault : late->per_mem[mem]) faulty.inject(fault);
  run.verdict = alloc.solve(faulty, run.start, out.records);
  run.single_pass = alloc.fail_cells(faulty, run.start);
  bool repaired = run.p.repaired >> mem & 1;
  bool unrep = run.p.unrep >> mem & 1;
  const entries& held = run.p.final_table[mem];
  env.check(out.fail && run.verdict.failing, "%s: MEM_FAIL %d, the exhaustive allocator sees %s",
            label, out.fail, run.verdict.failing ? "fails" : "no fail");
  if (repair_en) {
    env.check(out.deferred == run.verdict.deferred,
              "%s: the replay %s pair reads in pass 1, the exhaustive allocator %s", label,
              out.deferred ? "defers" : "has no failing", run.verdict.deferred ? "defers" : "has none");
    env.check(repaired == run.verdict.repairable,
              "%s: MEM_REPAIRED %d, the exhaustive allocator says %s (it gives %s)", label, repaired,
              run.verdict.repairable ? "repairable" : "unrepairable",
              hb_spare_text(run.verdict.entries, env.build.spare_rows).c_str());
    env.check(unrep == (!run.verdict.repairable && !run.verdict.clean_without_entry),
              "%s: MEM_UNREP %d, the exhaustive allocator says %s", label, unrep,
              run.verdict.repairable ? "repairable" : "unrepairable");
    if (repaired)
      env.check(out.passes == run.verdict.passes, "%s: repaired in %d passes, the allocator needs %d",
                label, out.passes, run.verdict.passes);
  } else {
    // The one pass takes every fail, pair reads at the written row
    entries trial = run.start;
    std::vector<bool> fresh(trial.size(), false);
    bool cover = hb_each_cover(trial, fresh, env.build.spare_rows, run.single_pass, out.records, -1,
                               [](const entries&, const std::vector<bool>&) { return true; });
    cell_set cells;
    for (const hb_fail_cell& cell : run.single_pass) cells.insert({cell.row, cell.bit});
    env.check(unrep == !cover, "%s: MEM_UNREP %d, the model %s a cover of its %zu fail cells", label,
              unrep, cover ? "finds" : "finds no", cells.size());
    env.check(unrep || covers(env, run.start, held, cells),
              "%s: the entries %s leave some of the model's %zu fail cells uncovered", label,
              describe(env, held).c_str(), cells.size());
    env.check(!repaired && out.passes == 1, "%s: MEM_REPAIRED %d after %d passes without REPAIR_EN",
              label, repaired, out.passes);
  }
  if (repaired) {
    hb_repair_check retest = alloc.check(faulty, held);
    env.check(retest.pass, "%s: repaired with %s, which leaves %u fails in the model", label,
              describe(env, held).c_str(), retest.count);
  }
  env.info("%s: %s after %d passes (deferred %d), block %s, model %s in %d passes", label,
           repaired ? "repaired" : unrep ? "unrepairable" : "not repaired", out.passes, out.deferred,
           describe(env, held).c_str(), hb_spare_text(run.verdict.entries, env.build.spare_rows).c_str(),
           run.verdict.passes);

  // The two-port March without analysis passes exactly when the memory was repaired
  if (repair_en) {
    march_and_compare(env, two_port_cfg(env, mem, false), false, false, "two-port March after the run");
    bool pass = env.apb->read(hb_reg::status) & hb_reg::st_pass;
    env.check(pass == repaired, "%s: the two-port March after the run gives PASS %d, repaired %d",
              label, pass, repaired);
  }
  env.check(env.srams[mem]->port_conflicts == conflicts, "%s: both ports of mem %d met on one word",
            label, mem);
  return run;
}

int new_entries(const entries& before, const entries& after) {
  int added = 0;
  for (size_t s = 0; s < after.size(); s++) added += after[s].valid && !before[s].valid;
  return added;
}

bool spare_row_on(hb_tb_env& env, const entries& list, int row) {
  for (int s = 0; s < env.build.spare_rows; s++)
    if (list[s].valid && list[s].target == row) return true;
  return false;
}

// Stuck cell in row 33: pass 1 repairs it from the ordinary reads and the retest is clean
void defer_stuck_cell(hb_tb_env& env, int mem) {
  const char* label = "stuck cell in row 33";
  defer_run run = defer_session(env, mem, {row33_cell(env, mem)}, true, nullptr, label);
  if (!run.done) return;
  const entries& held = run.p.final_table[mem];
  const mem_outcome& out = run.p.mems[mem];
  env.check(run.p.repaired >> mem & 1, "%s: mem %d was not repaired", label, mem);
  env.check(out.deferred && out.passes == 2, "%s: %d passes, deferred %d, two passes with pair "
            "reads deferred expected", label, out.passes, out.deferred);
  env.check(new_entries(run.start, held) == 1 && covers(env, run.start, held, {{33, 0}}),
            "%s: one new entry on row 33 bit 0 expected, the block gives %s", label,
            describe(env, held).c_str());
  if (env.build.spare_cols == 0)
    env.check(spare_row_on(env, held, 33), "%s: the spare row is not on row 33", label);
  env.check(run.verdict.repairable && run.verdict.added == 1, "%s: the model repairs with %s",
            label, hb_spare_text(run.verdict.entries, env.build.spare_rows).c_str());
}

// Wordline short of row 5 with itself on a column-mux-1 register file: nothing in pass 1, a
// spare row on row 5 in pass 2, a clean pass 3
void defer_wordline_short(hb_tb_env& env, int mem) {
  const char* label = "wordline short of row 5";
  defer_run run = defer_session(env, mem, {wordline_short(5, 5)}, true, nullptr, label);
  if (!run.done) return;
  const entries& held = run.p.final_table[mem];
  const mem_outcome& out = run.p.mems[mem];
  int row = pin_row(env, mem, 5);
  env.check((run.p.repaired >> mem & 1) && out.passes == 3 && out.deferred,
            "%s: repaired %d after %d passes, three passes expected", label,
            run.p.repaired >> mem & 1, out.passes);
  env.check(new_entries(run.start, held) == 1 && spare_row_on(env, held, row),
            "%s: one spare row on row %d expected, the block gives %s", label, row,
            describe(env, held).c_str());

  // Pass 1 gives no entry, so the retest starts without a broadcast
  size_t expected = run.test_passes + (run.test_passes ? 1 : 0) + 1;
  env.check(run.broadcasts == expected, "%s: %zu broadcasts in the run, %zu expected (%d images, "
            "the table after the spare test and the entry of pass 2)", label, run.broadcasts,
            expected, run.test_passes);
}

// Only pair reads fail in pass 1, pass 2 gives the memory's last spare, and that spare row
// then breaks, so the memory is still failing in pass R+C+2
void defer_pass_limit(hb_tb_env& env, int mem) {
  const char* label = "pass limit after a deferred pass 1";
  if (env.build.spare_rows + env.build.spare_cols != 1) {
    env.error("%s: this case is built for one spare per memory", label);
    return;
  }
  auto late = new_late(env);
  clear_faults(env);
  env.fuse->blank();
  if (!bring_up_loaded(env, label)) return;
  arm_defective_spare(env, late, mem, false, 3);
  entries start = read_table(env)[mem];
  env.srams[mem]->mem.inject(wordline_short(5, 5));
  prediction p = bira_run(env, two_port_cfg(env, mem, true), late, label);
  if (!(p.tested >> mem & 1)) return;
  const mem_outcome& out = p.mems[mem];
  int last = spare_count(env) + 2;
  env.check(out.deferred && out.passes == last && out.max_passes == last,
            "%s: %d passes (deferred %d), pass %d is the last one allowed", label, out.passes,
            out.deferred, last);
  env.check((p.unrep >> mem & 1) && !(p.repaired >> mem & 1),
            "%s: MEM_UNREP %d MEM_REPAIRED %d, unrepairable expected", label, p.unrep >> mem & 1,
            p.repaired >> mem & 1);
  env.check(late->per_mem[mem].size() == 1, "%s: the spare row given in pass 2 did not break", label);

  hb_ref_model model(env.build, env.mems, env.nmem);
  hb_repair_alloc alloc(model, mem, HB_ALG_TWOPORT);
  hb_mem_model faulty(env.mems[mem], env.build.spare_rows, env.build.spare_cols);
  faulty.inject(wordline_short(5, 5));
  for (const hb_fault& fault : late->per_mem[mem]) faulty.inject(fault);
  hb_alloc_result verdict = alloc.solve(faulty, start, out.records);
  env.check(!verdict.repairable && !verdict.clean_without_entry && verdict.deferred &&
                verdict.deepest == last,
            "%s: the exhaustive allocator says %s, deepest pass %d", label,
            verdict.repairable ? "repairable" : "unrepairable", verdict.deepest);
}

// A cell fault and a port-interaction fault that need every spare between them
void defer_mixed(hb_tb_env& env, int mem) {
  const char* label = "cell fault and port-interaction fault";
  std::vector<hb_fault> faults;
  hb_mem_model& coords = env.srams[mem]->mem;
  if (env.build.spare_cols == 0) {
    // One spare row on row 5 takes the stuck cell and stops the shorted write wordline
    int row = pin_row(env, mem, 5);
    faults.push_back(stuck(main_cell(coords, pin_of(env, mem, row, 0), 2), 1, "stuck cell in row 5"));
    faults.push_back(wordline_short(5, 5));
  } else {
    // Three cells on each of two rows take both spare rows, and the bitline shorts of two bits
    // both spare columns in the retest
    const int rows[2] = {33, 40};
    const int bits[2][3] = {{0, 5, 12}, {1, 6, 13}};
    for (int k = 0; k < 2; k++)
      for (int bit : bits[k])
        faults.push_back(stuck(main_cell(coords, pin_of(env, mem, rows[k], 0), bit), 1, "row cells"));
    for (int bit : {3, 9}) faults.push_back(bitline_short(coords.bitline(bit, 1), coords.bitline(bit, 2)));
  }
  defer_run run = defer_session(env, mem, faults, true, nullptr, label);
  if (!run.done) return;
  const entries& held = run.p.final_table[mem];
  int spares = spare_count(env);
  env.check((run.p.repaired >> mem & 1) && spares_used(held) == spares,
            "%s: repaired %d with %s, every spare expected", label, run.p.repaired >> mem & 1,
            describe(env, held).c_str());
  env.check(run.verdict.repairable && spares_used(run.verdict.entries) == spares,
            "%s: the model repairs with %s, every spare expected", label,
            hb_spare_text(run.verdict.entries, env.build.spare_rows).c_str());
}

// BIRA_EN without REPAIR_EN: the single pass takes every fail, pair reads included
void defer_single_pass(hb_tb_env& env, int mem) {
  const char* label = "stuck cell in row 33 without REPAIR_EN";
  defer_run run = defer_session(env, mem, {row33_cell(env, mem)}, false, nullptr, label);
  if (!run.done) return;
  std::set<int> rows;
  for (const hb_fail_cell& cell : run.single_pass) rows.insert(cell.row);
  env.check(rows.size() > 1, "%s: the model's single pass has fail cells on %zu rows only", label,
            rows.size());
  if (env.build.spare_cols == 0) {
    env.check(rows == std::set<int>({31, 33, 35}), "%s: the single pass should take rows 31, 33 "
              "and 35", label);
    env.check(run.p.unrep >> mem & 1, "%s: one spare row cannot cover three rows, MEM_UNREP "
              "expected", label);
  }
}

// One run of the wordline short of row 5 that an abort or the watchdog may stop. The abort is
// written in the middle of pass abort_pass, and the watchdog has limit wdog from the start.
// Returns the analysis pass in which the run stopped, 0 before pass 1, run_complete when it
// was not stopped and -1 on an error.
constexpr int run_complete = 100;

int stopped_run(hb_tb_env& env, int mem, int abort_pass, uint32_t wdog, const char* label) {
  if (!new_die(env, mem, {wordline_short(5, 5)}, label)) return -1;
  hb_run_cfg run_cfg = two_port_cfg(env, mem, true);
  table start = read_table(env);
  marks m = mark(env);
  hb_spare_test spare_test(env.mems[mem], env.build.spare_rows, env.build.spare_cols, start[mem]);
  int test_passes = spare_test.has_image(1) + spare_test.has_image(2);
  uint64_t per_pass = pass_reads(env, mem, HB_ALG_TWOPORT);
  uint64_t trigger = m.reads[mem] + per_pass * (test_passes + abort_pass - 1) + per_pass / 2;

  auto acted = std::make_shared<bool>(false);
  auto write = std::make_shared<std::shared_ptr<hb_apb_xfer>>();
  size_t before_hook = env.before_clk.size();
  env.before_clk.push_back([&env, acted, write, mem, trigger, abort_pass] {
    if (!abort_pass || *acted || env.srams[mem]->test_reads < trigger) return;
    *acted = true;
    *write = env.apb->issue(true, hb_reg::cmd, hb_reg::cmd_abort);
  });
  auto requested = std::make_shared<bool>(false);
  auto rose = std::make_shared<bool>(false);
  auto released = std::make_shared<bool>(false);
  auto released_bits = std::make_shared<uint64_t>(0);
  size_t after_hook = env.after_clk.size();
  env.after_clk.push_back([&env, mem, requested, rose, released, released_bits] {
    bool req = get_bit(env.top->own_req, mem);
    *rose = *rose || req;
    if (*requested && !req && !*released) {
      *released_bits = env.srams[mem]->mem.repair_bits();
      *released = true;
    }
    *requested = req;
  });
  // The wait for a grant counts for the watchdog, so the grant comes at once
  hb_tb_master& master = *env.masters[mem];
  int delay_min = master.grant_delay_min;
  int delay_max = master.grant_delay_max;
  if (wdog) {
    master.grant_delay_min = 0;
    master.grant_delay_max = 0;
    env.apb->write(hb_reg::wdog, wdog);
  }
  bool started = start_run(env, run_cfg, false);
  bool ended = started && wait_run_done(env, repair_cycle_bound(env, run_cfg));
  env.before_clk[before_hook] = [] {};
  env.after_clk[after_hook] = [] {};
  env.apb->write(hb_reg::wdog, 0x10000);
  master.grant_delay_min = delay_min;
  master.grant_delay_max = delay_max;
  if (!started) env.error("%s: CMD.START refused", label);
  if (!ended) return -1;
  if (abort_pass)
    env.check(*acted && *write && (*write)->done && !(*write)->slverr,
              "%s: the abort was not written or was refused", label);

  // A limit that the run never meets leaves it as a run without the watchdog
  uint32_t status = env.apb->read(hb_reg::status);
  if (!abort_pass && !(status & hb_reg::st_aborted)) {
    prediction p = predict(env, run_cfg, start, m, nullptr, true, label);
    bool pass = p.pass && !p.unrep;
    env.check((status & 0xF) == (hb_reg::st_done | (pass ? hb_reg::st_pass : 0)),
              "%s: STATUS 0x%08x, DONE and PASS %d expected", label, status, pass);
    uint32_t err = env.apb->read(hb_reg::err);
    env.check(err == (p.unrep ? err_unrep : 0), "%s: ERR 0x%03x without a stop", label, err);
    check_outcome(env, p, m, label);
    env.info("%s: the run was not stopped and took %d passes", label, p.mems[mem].passes);
    return run_complete;
  }

  // The pass under way is not analyzed, one whose reads have all been done is
  uint64_t reads = env.srams[mem]->test_reads - m.reads[mem];
  int complete = static_cast<int>(reads / per_pass) - test_passes;
  bool inside = reads % per_pass != 0;
  int stopped = inside || complete < 0 ? complete + 1 : complete;
  uint32_t err = env.apb->read(hb_reg::err);
  env.info("%s: stopped %s pass %d after %llu test reads, STATUS 0x%08x ERR 0x%03x", label,
           inside ? "inside" : "after", stopped, static_cast<unsigned long long>(reads), status, err);
  env.check((status & 0xF) == (hb_reg::st_done | hb_reg::st_aborted),
            "%s: STATUS 0x%08x, DONE and ABORTED expected", label, status);
  uint32_t want = wdog ? 1u << HB_ERR_WDOG : 0;
  env.check(err == want, "%s: ERR 0x%03x, 0x%03x expected", label, err, want);
  uint32_t done = env.apb->read(hb_reg::mem_done);
  uint32_t repaired = env.apb->read(hb_reg::mem_repaired);
  uint32_t unrep = env.apb->read(hb_reg::mem_unrep);
  env.check(!(done >> mem & 1) && !(repaired >> mem & 1) && !(unrep >> mem & 1),
            "%s: mem %d MEM_DONE 0x%08x MEM_REPAIRED 0x%08x MEM_UNREP 0x%08x", label, mem, done,
            repaired, unrep);
  table expected = start;
  if (complete > 0) expected = predict(env, run_cfg, start, m, nullptr, true, label, complete).final_table;
  check_table(env, expected, label);
  env.check(!*rose || (*released && *released_bits == bits_of(env, mem, expected[mem])),
            "%s: mem %d held %s when its request fell, the table gives %s", label, mem,
            describe(env, entries_of(env, mem, *released_bits)).c_str(),
            describe(env, expected[mem]).c_str());
  return stopped;
}

// An abort in the deferred pass 1 and in the pass after it. The watchdog limit cannot be
// written during a run, and the wait for the window before the session is longer than any
// idle time that the watchdog counts inside it, so the limits from 1 up are tried, each stop
// or complete run is judged, and both kinds of outcome must occur.
void defer_stops(hb_tb_env& env, int mem) {
  for (int pass = 1; pass <= 2; pass++) {
    char label[64];
    std::snprintf(label, sizeof label, "abort in pass %d", pass);
    int stopped = stopped_run(env, mem, pass, 0, label);
    env.check(stopped < 0 || stopped == pass, "%s: the abort stopped pass %d", label, stopped);
  }
  int stops = 0;
  int in_session = 0;
  uint32_t limit = 1;
  for (; limit <= 32; limit++) {
    char label[64];
    std::snprintf(label, sizeof label, "watchdog limit %u", limit);
    int stopped = stopped_run(env, mem, 0, limit, label);
    if (stopped < 0) return;
    if (stopped == run_complete) break;
    stops++;
    if (stopped > 0) in_session++;
  }
  env.info("watchdog: limits 1 to %d stopped the run, %d of them inside the session, limit %u "
           "let it finish", stops, in_session, limit);
  env.check(stops > 0 && limit <= 32, "watchdog: %d limits stopped the run and none up to 32 let it "
            "finish", stops);
}

// A watchdog stop at the end of the deferred pass 1 and of pass 2. The user program is the
// two-port March followed by an idle tail, a loop of one-wordline reads whose count goes past
// the rows of memory mem, so mem issues nothing for the last iterations and no other idle
// stretch of the run comes near the limit. The loop count comes from PARAM. For pass 1 the
// memory's spares are fused, so the session has no spare test. For pass 2 a memory with more
// rows shares the session and the count is its rows, so the tail is idle only when mem runs
// alone, in its retest. A count of 14 (the memory's rows) would not do, because the block
// ends such a loop at the bound of the memories of the pass.
constexpr int idle_inner = 8;
constexpr int inner_entry = 1;
constexpr int outer_entry = 2;

struct idle_tail {
  std::vector<uint64_t> program;
  uint32_t outer = 0;
  int idle_steps = 0;
};

idle_tail idle_tail_program(hb_tb_env& env, int mem, int longer) {
  idle_tail tail;
  const std::vector<uint64_t>& march = hb_ref_model::builtin(HB_ALG_TWOPORT);
  tail.program = march;
  hb_element last = hb_element::decode(tail.program.back());
  last.end = 0;
  tail.program.back() = last.encode();

  hb_element read = hb_element::decode(tail.program.back());
  read.amode = 1;
  read.isel = 0;
  int start = static_cast<int>(tail.program.size());
  tail.program.push_back(read.encode());
  hb_element inner = read;
  inner.loop = 1;
  inner.lvl = 1;
  inner.lstart = start + 1;
  inner.lcount = inner_entry;
  tail.program.push_back(inner.encode());
  hb_element outer = read;
  outer.loop = 1;
  outer.lvl = 0;
  outer.lstart = start;
  outer.lcount = outer_entry;
  outer.end = 1;
  tail.program.push_back(outer.encode());

  int rows = env.mems[mem].rows;
  tail.outer = longer < 0 ? rows + 40 : env.mems[longer].rows;
  tail.idle_steps = static_cast<int>(tail.outer - rows) * (idle_inner + 2);
  return tail;
}

void write_program(hb_tb_env& env, hb_ref_model& model, const idle_tail& tail) {
  bool refused = false;
  for (size_t e = 0; e < tail.program.size(); e++) {
    uint64_t value = tail.program[e];
    refused |= env.apb->write(hb_reg::prog + 8 * e, static_cast<uint32_t>(value));
    refused |= env.apb->write(hb_reg::prog + 8 * e + 4, static_cast<uint32_t>(value >> 32));
    model.prog_write(static_cast<int>(e), value);
  }
  refused |= env.apb->write(hb_reg::param + 4 * inner_entry, idle_inner);
  refused |= env.apb->write(hb_reg::param + 4 * outer_entry, tail.outer);
  model.param_write(inner_entry, idle_inner);
  model.param_write(outer_entry, tail.outer);
  env.check(!refused, "a PROG or PARAM write was refused");
}

// Stops the run by the watchdog in analysis pass stop_pass (1 or 2) of mem's session and
// judges the stopped run, or with stop false leaves the watchdog off and lets it finish.
void watchdog_tail_run(hb_tb_env& env, int mem, int stop_pass, bool stop) {
  char label[96];
  std::snprintf(label, sizeof label, "%s, pass %d", stop ? "watchdog in the idle tail" :
                "the idle tail without the watchdog", stop_pass);
  int longer = -1;
  if (stop_pass == 2)
    for (int i = 0; i < env.nmem; i++)
      if (i != mem && env.mems[i].group == env.mems[mem].group &&
          env.mems[i].rows > env.mems[mem].rows && env.mems[i].depth <= 2048 &&
          (longer < 0 || env.mems[i].rows < env.mems[longer].rows))
        longer = i;
  if (stop_pass == 2 && longer < 0) {
    env.error("%s: no memory with more rows shares mem %d's group", label, mem);
    return;
  }

  clear_faults(env);
  env.fuse->blank();
  int fused_row = pin_row(env, mem, env.mems[mem].rows - 10);
  if (stop_pass == 1)
    for (int s = 0; s < spare_count(env); s++)
      env.fuse->preload_record(s, mem, s, s < env.build.spare_rows ? fused_row - s : s);
  if (!bring_up_loaded(env, label)) return;
  env.srams[mem]->mem.inject(wordline_short(5, 5));

  hb_ref_model model(env.build, env.mems, env.nmem);
  idle_tail tail = idle_tail_program(env, mem, longer);
  write_program(env, model, tail);
  hb_run_cfg run_cfg = two_port_cfg(env, mem, true);
  run_cfg.alg = HB_ALG_USER;
  run_cfg.ustart = 0;
  uint32_t session_mask = 1u << mem | (longer >= 0 ? 1u << longer : 0);
  run_cfg.mem_en = session_mask;
  uint32_t skip = 0;
  std::vector<std::vector<int>> sessions = model.sessions(run_cfg, skip);
  if (!env.check(sessions.size() == 1 && sessions[0].size() == (longer >= 0 ? 2u : 1u),
                 "%s: the model packs %zu sessions", label, sessions.size()))
    return;

  // One pass of the program on a copy of each memory, with the repairs of the table
  table start = read_table(env);
  std::vector<hb_mem_model> copies;
  for (int i = 0; i < env.nmem; i++) copies.push_back(env.srams[i]->mem);
  std::vector<hb_mem_model*> pointers(env.nmem, nullptr);
  for (int i : sessions[0]) pointers[i] = &copies[i];
  hb_run_cfg plain = run_cfg;
  plain.bira_en = false;
  plain.repair_en = false;
  plain.max_fails = 1u << 22;
  hb_run_result one = model.run(plain, pointers);
  const hb_mem_result& pass = one.mems[mem];
  bool only_pairs = !pass.fails.empty();
  for (const hb_fail& fail : pass.fails) only_pairs = only_pairs && fail.pair_read;
  env.check(only_pairs && pass.count > 0, "%s: the model gives %u fails in one pass, pair reads "
            "only expected", label, pass.count);
  if (longer >= 0)
    env.check(one.mems[longer].count == 0, "%s: the model fails mem %d", label, longer);
  uint64_t per_pass = 0;
  for (const hb_op& op : model.op_stream(mem, HB_ALG_USER, 0, model.bounds(sessions[0])))
    if (op.reads()) per_pass++;

  // The idle tail is the longest stretch without a lane operation by far
  std::vector<hb_step> steps;
  int error_element = 0;
  model.schedule(HB_ALG_USER, 0, model.bounds(sessions[0]), steps, error_element);
  int tail_steps = 0;
  for (size_t n = steps.size(); n > 0 && model.step_slots(mem, steps[n - 1]) == 0; n--)
    tail_steps++;
  if (longer >= 0)
    for (const hb_step& step : steps)
      if (!env.check(model.step_slots(longer, step) > 0, "%s: mem %d idles in element %d",
                     label, longer, step.element))
        return;
  uint32_t wdog = stop ? static_cast<uint32_t>(tail_steps / 2) : 0;
  if (!env.check(tail_steps == tail.idle_steps && tail_steps >= 200,
                 "%s: %d idle steps at the end of the program, %d planned", label, tail_steps,
                 tail.idle_steps))
    return;
  uint64_t slots = 0;
  for (const hb_step& step : steps) {
    uint64_t longest = 0;
    for (int i : sessions[0]) longest = std::max(longest, model.step_slots(i, step));
    slots += longest + 64;
  }
  uint64_t bound = 4 * slots + 4ull * (2 * chain_length(env) + 200) + 20000;

  marks m = mark(env);
  auto requested = std::make_shared<uint32_t>(0);
  auto fell = std::make_shared<std::vector<uint64_t>>(env.nmem, ~0ull);
  auto last_read = std::make_shared<std::vector<uint64_t>>(env.nmem, 0);
  auto seen_reads = std::make_shared<std::vector<uint64_t>>(env.nmem, 0);
  auto fell_cycle = std::make_shared<std::vector<uint64_t>>(env.nmem, 0);
  size_t after_hook = env.after_clk.size();
  env.after_clk.push_back([&env, session_mask, requested, fell, last_read, seen_reads, fell_cycle] {
    for (int i = 0; i < env.nmem; i++) {
      if (!(session_mask >> i & 1)) continue;
      if (env.srams[i]->test_reads != (*seen_reads)[i]) {
        (*seen_reads)[i] = env.srams[i]->test_reads;
        (*last_read)[i] = env.clk_cycles;
      }
      bool req = get_bit(env.top->own_req, i);
      if ((*requested >> i & 1) && !req && (*fell)[i] == ~0ull) {
        (*fell)[i] = env.srams[i]->mem.repair_bits();
        (*fell_cycle)[i] = env.clk_cycles;
      }
      *requested = (*requested & ~(1u << i)) | (req ? 1u << i : 0);
    }
  });
  std::vector<std::pair<int, int>> delays;
  for (auto& master : env.masters) {
    delays.push_back({master->grant_delay_min, master->grant_delay_max});
    master->grant_delay_min = 0;
    master->grant_delay_max = 0;
  }
  env.apb->write(hb_reg::wdog, wdog);
  bool started = start_run(env, run_cfg, false);
  bool ended = started && wait_run_done(env, bound);
  env.after_clk[after_hook] = [] {};
  env.apb->write(hb_reg::wdog, 0x10000);
  for (size_t i = 0; i < delays.size(); i++) {
    env.masters[i]->grant_delay_min = delays[i].first;
    env.masters[i]->grant_delay_max = delays[i].second;
  }
  if (!started) env.error("%s: CMD.START refused", label);
  if (!ended) return;

  hb_spare_test spare_test(env.mems[mem], env.build.spare_rows, env.build.spare_cols, start[mem]);
  int test_passes = spare_test.has_image(1) + spare_test.has_image(2);
  env.check(test_passes == (stop_pass == 1 ? 0 : 1), "%s: %d spare-test passes on mem %d", label,
            test_passes, mem);
  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t err = env.apb->read(hb_reg::err);
  uint32_t done = env.apb->read(hb_reg::mem_done);
  uint32_t fail = env.apb->read(hb_reg::mem_fail);
  uint32_t repaired = env.apb->read(hb_reg::mem_repaired);
  uint32_t unrep = env.apb->read(hb_reg::mem_unrep);
  uint64_t reads = env.srams[mem]->test_reads - m.reads[mem];
  uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * mem);
  env.info("%s: limit %u, STATUS 0x%08x ERR 0x%03x after %llu test reads of mem %d (%llu per pass), "
           "MEM_STAT 0x%08x", label, wdog, status, err, static_cast<unsigned long long>(reads), mem,
           static_cast<unsigned long long>(per_pass), stat);

  for (int i : sessions[0])
    env.info("%s: mem %d %llu test reads, last read in cycle %llu, request fell in cycle %llu",
             label, i, static_cast<unsigned long long>(env.srams[i]->test_reads - m.reads[i]),
             static_cast<unsigned long long>((*last_read)[i]),
             static_cast<unsigned long long>((*fell_cycle)[i]));
  if (!wdog) {
    // Without the stop pass 2 takes a spare row on row 5 and pass 3 is clean
    int row = pin_row(env, mem, 5);
    table held = read_table(env);
    env.check((status & 0xF) == (hb_reg::st_done | hb_reg::st_pass) && err == 0 &&
                  (repaired >> mem & 1) &&
                  !(unrep >> mem & 1) && done == session_mask,
              "%s: STATUS 0x%08x ERR 0x%03x MEM_DONE 0x%08x MEM_REPAIRED 0x%08x, mem %d "
              "repaired and PASS expected", label, status, err, done, repaired, mem);
    env.check(new_entries(start[mem], held[mem]) == 1 && spare_row_on(env, held[mem], row),
              "%s: one spare row on row %d expected, the table gives %s", label, row,
              describe(env, held[mem]).c_str());
    env.check(reads == per_pass * (test_passes + 3) && (stat & 0xFFFF) == 2 * pass.count,
              "%s: %llu test reads and %u fails, three passes with %u fails in each of the "
              "first two expected", label, static_cast<unsigned long long>(reads), stat & 0xFFFF,
              pass.count);
    check_table(env, held, label);
    return;
  }

  // The stopped pass has done all its reads and is not analyzed
  env.check((status & 0xF) == (hb_reg::st_done | hb_reg::st_aborted),
            "%s: STATUS 0x%08x, DONE and ABORTED expected", label, status);
  env.check(err == 1u << HB_ERR_WDOG, "%s: ERR 0x%03x, ERR.WDOG alone expected", label, err);
  env.check(reads == per_pass * (test_passes + stop_pass),
            "%s: %llu test reads of mem %d, %d spare-test passes and %d analysis passes give %llu",
            label, static_cast<unsigned long long>(reads), mem, test_passes, stop_pass,
            static_cast<unsigned long long>(per_pass * (test_passes + stop_pass)));
  env.check(!(done & session_mask) && !(repaired & session_mask) && !(unrep & session_mask),
            "%s: MEM_DONE 0x%08x MEM_REPAIRED 0x%08x MEM_UNREP 0x%08x, all clear expected", label,
            done, repaired, unrep);
  env.check((fail & session_mask) == 1u << mem && (stat & 0xFFFF) == stop_pass * pass.count,
            "%s: MEM_FAIL 0x%08x and %u fails, mem %d alone with %u fails expected", label, fail,
            stat & 0xFFFF, mem, stop_pass * pass.count);
  check_table(env, start, label);
  for (int i : sessions[0]) {
    uint64_t want = bits_of(env, i, start[i]);
    env.check((*fell)[i] == want, "%s: mem %d held 0x%llx when its request fell, the table gives "
              "0x%llx", label, i, static_cast<unsigned long long>((*fell)[i]),
              static_cast<unsigned long long>(want));
    const auto& history = env.srams[i]->update_values;
    size_t broadcasts = history.size() - m.updates[i];
    env.check(broadcasts == (stop_pass == 1 ? 0u : 2u) &&
                  (!broadcasts || history.back() == want),
              "%s: mem %d saw %zu broadcasts, %s expected", label, i, broadcasts,
              stop_pass == 1 ? "none" : "the image and then the table");
  }
}

void defer_watchdog(hb_tb_env& env, int mem) {
  watchdog_tail_run(env, mem, 2, false);
  watchdog_tail_run(env, mem, 1, true);
  watchdog_tail_run(env, mem, 2, true);
}

// Power-on repair of a stuck cell in a register file
void defer_power_on(hb_tb_env& env, int mem) {
  const char* label = "power-on with a stuck cell in a register file";
  watch_ready(env);
  clear_faults(env);
  env.fuse->blank();
  inject(env, mem, row33_cell(env, mem));
  por_outcome out = repair_power_on(env, true, new_late(env), 0, label);
  if (!out.up) return;
  env.check(out.p.repaired >> mem & 1, "%s: mem %d was not repaired", label, mem);
  env.check(env.top->ready_pass, "%s: ready_pass low", label);
}

}  // namespace

HB_TB_TEST(defer_pairs) {
  env.watchdog_cycles = 40000000;
  int mem = static_cast<int>(env.plusarg_int("mem", ~0ull));
  std::string part = env.plusarg("part", "");
  if (!env.check(mem >= 0 && mem < env.nmem && env.mems[mem].ports == 2,
                 "+mem=%d does not name a register file", mem))
    return;
  if (part == "stuck_cell")
    defer_stuck_cell(env, mem);
  else if (part == "wordline_short")
    defer_wordline_short(env, mem);
  else if (part == "pass_limit")
    defer_pass_limit(env, mem);
  else if (part == "mixed")
    defer_mixed(env, mem);
  else if (part == "single_pass")
    defer_single_pass(env, mem);
  else if (part == "stops")
    defer_stops(env, mem);
  else if (part == "watchdog")
    defer_watchdog(env, mem);
  else if (part == "power_on")
    defer_power_on(env, mem);
  else
    env.error("+part=%s is not a part of defer_pairs", part.c_str());
}

