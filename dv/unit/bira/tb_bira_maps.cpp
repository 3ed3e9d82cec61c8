// Seeded fault maps through every analysis lane and the allocator of one build
#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vtb_bira_maps.h"
#include "hb_repair_model.h"
#include "hb_tb_bits.h"
#include "hb_tb_build.h"
#include "verilated.h"

namespace {

const char* const test_name = "tb_bira_maps";

std::string plusarg(int argc, char** argv, const std::string& name, const std::string& fallback) {
  std::string prefix = "+" + name + "=";
  for (int k = 1; k < argc; k++)
    if (std::strncmp(argv[k], prefix.c_str(), prefix.size()) == 0) return argv[k] + prefix.size();
  return fallback;
}

// One compare record per operation slot, writes leave the slot empty
struct slot {
  bool read = false;
  bool fail = false;
  uint32_t addr = 0;
  hb_word bits;
};

struct pass_note {
  int pass = 0;
  size_t cells = 0;
  bool lane_unrep = false;
  bool got_new = false;
  bool unrep = false;
  bool cover_existed = false;
  int fewest = -1;
  int taken = 0;
  std::string must_repair;
};

struct map_outcome {
  bool failing = false;
  bool repaired = false;
  bool unrepairable = false;
  std::vector<pass_note> passes;
};

hb_fault stuck_cell(int row, int col, int value) {
  hb_fault fault;
  fault.kind = hb_fault_kind::stuck_at;
  fault.victim = {row, col};
  fault.value = value;
  fault.label = "cell sa" + std::to_string(value) + " r" + std::to_string(row) + " c" + std::to_string(col);
  return fault;
}

// Two single cells on different rows and bits, and a spare row whose wordline never
// fires (spare row 1 on even memories, spare row 0 on odd ones)
hb_fault_map dead_spare_row(const hb_mem_cfg& cfg, int mem, int spare_rows, const std::string& name) {
  hb_fault_map map;
  map.name = name;
  map.recipe = "cells+deadsparerow";
  if (cfg.rows < 3 || cfg.width < 2 || spare_rows < 2) return map;
  map.faults.push_back(stuck_cell(1, hb_bitline(cfg, 0, 0), 1));
  map.faults.push_back(stuck_cell(2, hb_bitline(cfg, 1, 0), 0));
  int wordline = cfg.rows + (mem % 2 == 0 ? 1 : 0);
  hb_fault dead;
  dead.kind = hb_fault_kind::decoder_no_access;
  dead.victim = {wordline, -1};
  dead.aggressor = {wordline, -1};
  dead.label = "spare_row decoder_no_access r" + std::to_string(wordline);
  map.faults.push_back(dead);
  return map;
}

struct totals {
  int maps = 0;
  int failing = 0;
  int repairable = 0;
  int repaired = 0;
  int hits = 0;
  int misses = 0;
  int failures = 0;
  int recorded_maps = 0;
  int recorded_spares = 0;
  int more_spares = 0;
};

class harness {
 public:
  harness(int argc, char** argv);
  void run(int index);
  void summary(const char* label, const totals& total) const;

  std::string seed;
  std::string directed;
  totals sum;
  int errors = 0;
  uint64_t cycles = 0;
  uint64_t held_cycles = 0;

  // Errors of the current run per memory, so a map with a failure in any pass is no hit
  std::vector<int> map_errors;
  int error_mem = -1;

 private:
  void tick();
  void reset();
  void drive_table();
  void drive_records(const std::vector<hb_spare_records>& records);
  hb_spare_set entries(int mem) const;
  int fewest_spares(const hb_spare_set& start, const std::vector<hb_fail_cell>& cells,
                    const hb_spare_records& records) const;
  std::string check_must_repair(int mem, const hb_spare_records& records, const std::string& name, int pass);
  std::vector<slot> stream(int mem, const hb_mem_model& faulty, std::vector<hb_fail_cell>& cells) const;
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_bira_maps> top;
  hb_build_cfg build;
  std::vector<hb_mem_cfg> mems;
  hb_ref_model model;
  std::vector<std::unique_ptr<hb_repair_alloc>> allocators;
  std::vector<std::vector<hb_op>> march;
  int nmem;
  int spare_rows;
  int spare_cols;
  int spares;
  std::vector<hb_repair_entry> table;
};

harness::harness(int argc, char** argv)
    : context(new VerilatedContext),
      build(hb_cfg_build::build),
      mems(hb_cfg_build::mems, hb_cfg_build::mems + hb_cfg_build::build.nmem),
      model(build, mems),
      nmem(build.nmem),
      spare_rows(build.spare_rows),
      spare_cols(build.spare_cols),
      spares(build.spare_rows + build.spare_cols) {
  context->commandArgs(argc, argv);
  top.reset(new Vtb_bira_maps(context.get(), "tb_bira_maps"));
  seed = plusarg(argc, argv, "seed", "bira");
  directed = plusarg(argc, argv, "directed", "");
  if (!directed.empty() && directed != "dead_spare_row") error("unknown directed map %s", directed.c_str());
  for (int i = 0; i < nmem; i++) {
    allocators.emplace_back(new hb_repair_alloc(model, i));
    march.push_back(model.op_stream(i, HB_ALG_MARCHCM));
  }
  table.assign(nmem * spares, hb_repair_entry());
}

void harness::error(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("ERROR %s\n", text);
  errors++;
  if (error_mem >= 0 && error_mem < static_cast<int>(map_errors.size())) map_errors[error_mem]++;
}

// Inputs change with the falling edge, so the checkers sample them in the time step before
// the rising edge that takes them
void harness::tick() {
  top->clk = 0;
  top->eval();
  context->timeInc(5);
  top->clk = 1;
  top->eval();
  context->timeInc(5);
  cycles++;
}

void harness::drive_table() {
  for (int k = 0; k < nmem * spares; k++) {
    set_bit(top->fuse_tab_valid, k, table[k].valid);
    set_bits(top->fuse_tab_target, k * HB_REP_TARGET_W, HB_REP_TARGET_W,
             table[k].valid ? static_cast<uint64_t>(table[k].target) : 0);
  }
}

// Spare-test records as the record store holds them for the session
void harness::drive_records(const std::vector<hb_spare_records>& records) {
  for (int i = 0; i < nmem; i++)
    for (int s = 0; s < spares; s++) {
      int k = i * spares + s;
      hb_spare_record record = i < static_cast<int>(records.size()) ? records[i].at(s) : hb_spare_record();
      set_bit(top->lane_spare_tested, k, record.tested);
      set_bits(top->lane_spare_count, 2 * k, 2, static_cast<uint64_t>(record.count));
      set_bit(top->lane_spare_more, k, record.more);
      for (int n = 0; n < 2; n++)
        set_bits(top->lane_spare_pos, (2 * k + n) * HB_REP_TARGET_W, HB_REP_TARGET_W,
                 n < record.count ? static_cast<uint64_t>(record.pos[n]) : 0);
    }
}

void harness::reset() {
  table.assign(nmem * spares, hb_repair_entry());
  drive_records({});
  top->rst_n = 0;
  top->sched_bira_clr_p = 0;
  top->sched_alloc_start_p = 0;
  top->sched_alloc_mask = 0;
  top->bira_en = 1;
  top->lane_read_p = 0;
  top->lane_cmp_fail_s1 = 0;
  for (int i = 0; i < nmem; i++) {
    set_bits(top->lane_cmp_addr_s1, mems[i].aoff, mems[i].aw, 0);
    for (int b = 0; b < mems[i].width; b += 64)
      set_bits(top->lane_cmp_bits_s1, mems[i].doff + b, std::min(64, mems[i].width - b), 0);
  }
  drive_table();
  top->clk = 0;
  top->eval();
  for (int k = 0; k < 4; k++) tick();
  top->rst_n = 1;
  for (int k = 0; k < 2; k++) tick();
}

hb_spare_set harness::entries(int mem) const {
  return hb_spare_set(table.begin() + mem * spares, table.begin() + (mem + 1) * spares);
}

// March C- of one memory with its current spares, from the same start contents as the
// exhaustive allocator
std::vector<slot> harness::stream(int mem, const hb_mem_model& faulty,
                                  std::vector<hb_fail_cell>& cells) const {
  const hb_mem_cfg& cfg = mems[mem];
  hb_mem_model work(faulty);
  work.fill(0);
  hb_apply_spares(entries(mem), spare_rows, work);
  hb_word ones = hb_word::ones(cfg.width);
  std::set<hb_fail_cell> seen;
  std::vector<slot> slots(march[mem].size());
  for (size_t k = 0; k < march[mem].size(); k++) {
    const hb_op& op = march[mem][k];
    if (op.kind == hb_op_kind::write) {
      work.write(op.addr, op.data);
      continue;
    }
    hb_word actual = work.read(op.addr);
    slot& record = slots[k];
    record.read = true;
    record.addr = op.addr;
    record.bits = (actual ^ op.data) & ones;
    record.fail = record.bits.any();
    if (record.fail)
      for (int b = 0; b < cfg.width; b++)
        if (record.bits.bit(b)) seen.insert({static_cast<int>(op.addr >> cfg.caw), b});
    if (op.kind == hb_op_kind::rwc) work.write(op.addr, ~actual & ones);
  }
  cells.assign(seen.begin(), seen.end());
  return slots;
}

// Fewest free spares that cover one pass's cells under the spare rules, or -1 when none do
int harness::fewest_spares(const hb_spare_set& start, const std::vector<hb_fail_cell>& cells,
                           const hb_spare_records& records) const {
  for (int budget = 0; budget <= spares; budget++) {
    hb_spare_set work = start;
    std::vector<bool> fresh(spares, false);
    if (hb_each_cover(work, fresh, spare_rows, cells, records, budget,
                      [](const hb_spare_set&, const std::vector<bool>&) { return true; }))
      return budget;
  }
  return -1;
}

// The lane's must-repair picks of a pass, before the allocator adds to them: for each kind,
// the first picks in the order the pick rule gives
std::string harness::check_must_repair(int mem, const hb_spare_records& records, const std::string& name,
                                       int pass) {
  std::string picks;
  hb_spare_set held = entries(mem);
  for (int kind = 0; kind < 2; kind++) {
    bool row = kind == 0;
    int first = row ? 0 : spare_rows;
    int last = row ? spare_rows : spares;
    std::vector<int> taken;
    for (int s = first; s < last; s++)
      if (get_bit(top->lane_bira_new_valid, mem * spares + s)) taken.push_back(s);
    hb_spare_set work = held;
    std::vector<int> order;
    for (size_t n = 0; n < taken.size(); n++) {
      int pick = hb_must_repair_pick(work, records, spare_rows, row);
      if (pick < 0) break;
      order.push_back(pick);
      work[pick].valid = true;
    }
    std::vector<int> sorted = order;
    std::sort(sorted.begin(), sorted.end());
    std::string kind_picks;
    for (int s : taken) {
      if (held[s].valid) error("map %s pass %d: the lane took spare %d, which is already valid", name.c_str(), pass, s);
      kind_picks += (kind_picks.empty() ? "" : " ") + std::string(row ? "R" : "C") + std::to_string(row ? s : s - spare_rows);
    }
    if (!kind_picks.empty()) picks += (picks.empty() ? "" : " ") + kind_picks;
    if (sorted != taken) {
      std::string expected;
      for (int s : order)
        expected += (expected.empty() ? "" : " ") + std::string(row ? "R" : "C") + std::to_string(row ? s : s - spare_rows);
      error("map %s pass %d: must-repair took %s, the pick rule allows %s", name.c_str(), pass, kind_picks.c_str(),
            expected.empty() ? "none of that kind" : expected.c_str());
    }
  }
  return picks;
}

void harness::run(int index) {
  reset();
  int errors_before = errors;
  map_errors.assign(nmem, 0);
  error_mem = -1;

  // A new die
  std::vector<hb_fault_map> maps;
  std::vector<std::unique_ptr<hb_mem_model>> faulty;
  for (int i = 0; i < nmem; i++) {
    std::string name = seed + ".r" + std::to_string(index) + ".m" + std::to_string(i);
    maps.push_back(directed == "dead_spare_row" ? dead_spare_row(mems[i], i, spare_rows, name)
                                                : hb_repair_map(mems[i], spare_rows, spare_cols, name));
    faulty.emplace_back(new hb_mem_model(mems[i], spare_rows, spare_cols));
    for (const hb_fault& fault : maps.back().faults) faulty.back()->inject(fault);
  }
  // Spare test of every memory, which the model runs from the table at the session start
  std::vector<hb_spare_records> records(nmem);
  for (int i = 0; i < nmem; i++) records[i] = allocators[i]->spare_test(*faulty[i], entries(i));
  drive_records(records);
  for (int i = 0; i < nmem; i++) {
    bool any = false;
    for (const hb_spare_record& record : records[i]) {
      any = any || !record.clean();
      sum.recorded_spares += !record.clean();
      sum.more_spares += record.more;
    }
    sum.recorded_maps += any;
  }

  std::vector<map_outcome> outcome(nmem);
  std::vector<std::vector<hb_fail_cell>> first_cells(nmem);
  std::vector<bool> written(nmem * spares, false);
  std::vector<bool> active(nmem, true);
  int last_pass = spares + 1;

  for (int pass = 1; pass <= last_pass; pass++) {
    bool any = false;
    for (int i = 0; i < nmem; i++) any = any || active[i];
    if (!any) break;

    // Compare streams with the spares in use
    std::vector<std::vector<slot>> streams(nmem);
    std::vector<std::vector<hb_fail_cell>> cells(nmem);
    size_t length = 0;
    uint32_t mask = 0;
    for (int i = 0; i < nmem; i++) {
      if (!active[i]) continue;
      error_mem = i;
      mask |= 1u << i;
      streams[i] = stream(i, *faulty[i], cells[i]);
      length = std::max(length, streams[i].size());
      std::vector<hb_fail_cell> reference = allocators[i]->fail_cells(*faulty[i], entries(i));
      if (reference != cells[i])
        error("map %s pass %d: the harness stream gives %zu fail cells, the model's pass %zu",
              maps[i].name.c_str(), pass, cells[i].size(), reference.size());
      if (pass == 1) first_cells[i] = cells[i];
    }

    // Pass start, then every lane's records together
    top->sched_bira_clr_p = 1;
    tick();
    top->sched_bira_clr_p = 0;
    tick();
    tick();
    // A lane that holds keeps its next read, as the address generator does, and the other
    // lanes go on
    std::vector<size_t> position(nmem, 0);
    std::vector<bool> last_fail(nmem, false);
    for (bool going = true; going;) {
      going = false;
      uint32_t fail = 0;
      uint32_t read = 0;
      top->eval();
      for (int i = 0; i < nmem; i++) {
        if (position[i] >= streams[i].size()) continue;
        const slot& record = streams[i][position[i]];
        if (record.read && get_bit(top->lane_bira_hold, i)) {
          held_cycles++;
          going = true;
          continue;
        }
        position[i]++;
        going = true;
        if (!record.read) continue;
        const hb_mem_cfg& cfg = mems[i];
        set_bits(top->lane_cmp_addr_s1, cfg.aoff, cfg.aw, record.addr);
        if (record.fail || last_fail[i]) {
          set_bits(top->lane_cmp_bits_s1, cfg.doff, std::min(64, cfg.width), record.bits.lo);
          if (cfg.width > 64) set_bits(top->lane_cmp_bits_s1, cfg.doff + 64, cfg.width - 64, record.bits.hi);
        }
        last_fail[i] = record.fail;
        read |= 1u << i;
        if (record.fail) fail |= 1u << i;
      }
      if (!going) break;
      top->lane_read_p = read;
      top->lane_cmp_fail_s1 = fail;
      tick();
    }
    top->lane_read_p = 0;
    top->lane_cmp_fail_s1 = 0;
    for (int i = 0; i < nmem; i++)
      for (int b = 0; b < mems[i].width; b += 64)
        set_bits(top->lane_cmp_bits_s1, mems[i].doff + b, std::min(64, mems[i].width - b), 0);

    // Allocation starts once every lane is idle, as the scheduler starts it
    int settle = 0;
    for (int wait = 0; wait < 100000 && (top->lane_bira_busy != 0 || settle < 4); wait++) {
      tick();
      settle = top->lane_bira_busy != 0 ? 0 : settle + 1;
    }
    if (top->lane_bira_busy != 0) {
      error("run %d pass %d: bira_busy 0x%llx still high 100000 cycles after the last record", index,
            pass, static_cast<unsigned long long>(top->lane_bira_busy));
      return;
    }
    std::vector<bool> lane_unrep(nmem);
    std::vector<std::string> lane_picks(nmem);
    for (int i = 0; i < nmem; i++) {
      if (!active[i]) continue;
      error_mem = i;
      lane_picks[i] = check_must_repair(i, records[i], maps[i].name, pass);
      bool lane_fail = get_bit(top->lane_bira_fail, i);
      lane_unrep[i] = get_bit(top->lane_bira_unrep, i);
      if (lane_fail != !cells[i].empty())
        error("map %s pass %d: bira_fail %d with %zu fail cells", maps[i].name.c_str(), pass, lane_fail,
              cells[i].size());
    }

    top->sched_alloc_mask = mask;
    top->sched_alloc_start_p = 1;
    tick();
    top->sched_alloc_start_p = 0;
    top->sched_alloc_mask = 0;
    top->eval();

    // Writes reach the table flops one cycle after the pulse, as in the fuse controller
    std::vector<bool> fresh(nmem * spares, false);
    std::vector<int> pending;
    bool done = false;
    for (int wait = 0; wait < 100000 && !done; wait++) {
      for (int entry : pending) {
        table[entry].valid = true;
        drive_table();
      }
      pending.clear();
      top->eval();
      if (top->alloc_wr_p) {
        int mem = top->alloc_wr_mem;
        error_mem = mem;
        int spare = top->alloc_wr_spare;
        int target = top->alloc_wr_target;
        if (mem >= nmem || spare >= spares || !(mask >> mem & 1)) {
          error("run %d pass %d: write to memory %d spare %d outside the mask 0x%08x", index, pass, mem,
                spare, mask);
        } else {
          int entry = mem * spares + spare;
          int limit = spare < spare_rows ? 1 << mems[mem].raw : mems[mem].width;
          if (table[entry].valid || written[entry])
            error("map %s pass %d: spare %d written again (target %d), it already holds %d",
                  maps[mem].name.c_str(), pass, spare, target, table[entry].target);
          else if (target >= limit)
            error("map %s pass %d: spare %d target %d, below %d expected", maps[mem].name.c_str(), pass,
                  spare, target, limit);
          else {
            table[entry].target = target;
            written[entry] = true;
            fresh[entry] = true;
            pending.push_back(entry);
          }
        }
      }
      done = top->alloc_done_p;
      tick();
    }
    if (!done) {
      error("run %d pass %d: alloc_done_p missing 100000 cycles after the start", index, pass);
      return;
    }
    for (int entry : pending) table[entry].valid = true;
    drive_table();
    top->eval();

    // Outcome of the pass, retest of exactly the memories with new entries
    std::vector<bool> next(nmem, false);
    for (int i = 0; i < nmem; i++) {
      if (!active[i]) continue;
      error_mem = i;
      bool got_new = get_bit(top->alloc_new, i);
      bool unrep = get_bit(top->alloc_unrep, i);
      bool wrote = false;
      for (int s = 0; s < spares; s++) wrote = wrote || fresh[i * spares + s];
      pass_note note;
      note.pass = pass;
      note.cells = cells[i].size();
      note.lane_unrep = lane_unrep[i];
      note.got_new = got_new;
      note.unrep = unrep;
      note.must_repair = lane_picks[i];
      if (got_new != wrote)
        error("map %s pass %d: alloc_new %d but %s written", maps[i].name.c_str(), pass, got_new,
              wrote ? "entries were" : "nothing was");
      if (cells[i].empty()) {
        if (got_new || unrep)
          error("map %s pass %d: clean pass with alloc_new %d alloc_unrep %d", maps[i].name.c_str(), pass,
                got_new, unrep);
        if (pass > 1) outcome[i].repaired = true;
        outcome[i].passes.push_back(note);
        continue;
      }
      outcome[i].failing = true;
      hb_spare_set before = entries(i);
      std::vector<bool> is_new(spares, false);
      for (int s = 0; s < spares; s++) {
        is_new[s] = fresh[i * spares + s];
        if (is_new[s]) before[s] = hb_repair_entry();
      }
      note.fewest = fewest_spares(before, cells[i], records[i]);
      note.cover_existed = note.fewest >= 0;
      for (int s = 0; s < spares; s++) note.taken += is_new[s];
      outcome[i].passes.push_back(note);
      if (unrep && got_new) {
        error("map %s pass %d: alloc_unrep and alloc_new both set", maps[i].name.c_str(), pass);
        continue;
      }
      if (got_new) {
        hb_spare_set after = entries(i);
        for (const hb_fail_cell& cell : cells[i])
          if (!hb_covered(after, is_new, spare_rows, cell)) {
            error("map %s pass %d: new entries %s leave fail cell (row %d, bit %d) uncovered",
                  maps[i].name.c_str(), pass, hb_spare_text(after, spare_rows).c_str(), cell.row, cell.bit);
            break;
          }
        if (!hb_cover_allowed(after, is_new, spare_rows, records[i]))
          error("map %s pass %d: new entries %s break the spare rules, records %s", maps[i].name.c_str(), pass,
                hb_spare_text(after, spare_rows).c_str(), hb_record_text(records[i], spare_rows).c_str());
        if (pass < last_pass)
          next[i] = true;
        else
          outcome[i].unrepairable = true;
      } else if (unrep) {
        outcome[i].unrepairable = true;
      } else {
        error("map %s pass %d: failing memory got neither new entries nor alloc_unrep", maps[i].name.c_str(),
              pass);
      }
    }
    active = next;
  }

  // Verdicts against the exhaustive allocator and the cover checker
  error_mem = -1;
  for (int i = 0; i < nmem; i++) {
    const hb_fault_map& map = maps[i];
    int before = errors;
    hb_alloc_result verdict = allocators[i]->solve(*faulty[i], hb_spare_set(spares), records[i]);
    hb_spare_set held = entries(i);
    sum.maps++;
    if (verdict.failing != outcome[i].failing || verdict.first_cells != first_cells[i])
      error("map %s: the first pass gives %zu fail cells, the exhaustive allocator %zu", map.name.c_str(),
            first_cells[i].size(), verdict.first_cells.size());
    if (outcome[i].failing && outcome[i].repaired == outcome[i].unrepairable)
      error("map %s: a failing memory must end repaired or unrepairable, repaired %d unrepairable %d",
            map.name.c_str(), outcome[i].repaired, outcome[i].unrepairable);
    if (outcome[i].repaired) {
      hb_repair_check retest = allocators[i]->check(*faulty[i], held);
      if (!retest.pass)
        error("map %s (%s): claimed repaired with %s, which leaves %u fails in %zu cells", map.name.c_str(),
              map.recipe.c_str(), hb_spare_text(held, spare_rows).c_str(), retest.count, retest.cells.size());
      else if (!verdict.repairable)
        error("map %s (%s): repaired with %s, which the exhaustive allocator did not find",
              map.name.c_str(), map.recipe.c_str(), hb_spare_text(held, spare_rows).c_str());
    }
    if (!verdict.failing) continue;
    sum.failing++;
    sum.repaired += outcome[i].repaired;
    if (!verdict.repairable) continue;
    sum.repairable++;
    if (outcome[i].repaired && errors == before && map_errors[i] == 0) {
      sum.hits++;
      continue;
    }
    if (outcome[i].repaired) continue;
    sum.misses++;
    std::string history;
    for (const pass_note& note : outcome[i].passes) {
      char text[200];
      std::snprintf(text, sizeof text, "%spass %d %zu cells", history.empty() ? "" : ", ", note.pass, note.cells);
      history += text;
      if (note.got_new) {
        std::snprintf(text, sizeof text, " new (%d spares, fewest %d)", note.taken, note.fewest);
        history += text;
      }
      if (!note.must_repair.empty()) history += " must-repair " + note.must_repair;
      if (note.unrep) history += " unrep";
      if (note.lane_unrep) history += " lane_unrep";
      if (note.cells && !note.cover_existed) history += " no cover";
      if (note.cells && note.cover_existed && note.unrep) history += " cover missed";
    }
    std::string faults;
    for (const hb_fault& fault : map.faults) {
      if (!faults.empty()) faults += "; ";
      faults += fault.label;
      if (faults.size() > 400) {
        faults += " ...";
        break;
      }
    }
    std::printf("miss: map %s (%s) %s, ends with %s, the model repairs it with %s in %d passes; records: %s; "
                "faults: %s\n",
                map.name.c_str(), map.recipe.c_str(), history.c_str(), hb_spare_text(held, spare_rows).c_str(),
                hb_spare_text(verdict.entries, spare_rows).c_str(), verdict.passes,
                hb_record_text(records[i], spare_rows).c_str(), faults.c_str());
  }
  if (errors != errors_before) sum.failures += errors - errors_before;
}

void harness::summary(const char* label, const totals& total) const {
  double percent = total.repairable ? 100.0 * total.hits / total.repairable : 100.0;
  std::printf("repair target: %d of %d repairable maps repaired (%.1f%%)\n", total.hits,
              total.repairable, percent);
  std::printf("%s: %d maps, %d failing, %d repairable, %d repaired, %d misses, %d failures, %llu cycles, %llu held\n",
              label, total.maps, total.failing, total.repairable, total.repaired, total.misses, total.failures,
              static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(held_cycles));
  std::printf("spare test: %d maps with recorded spare fails, %d spares recorded, %d of them with MORE\n",
              total.recorded_maps, total.recorded_spares, total.more_spares);
}

}  // namespace

int main(int argc, char** argv) {
  harness bench(argc, argv);
  int runs = std::atoi(plusarg(argc, argv, "runs", "1").c_str());
  int first = std::atoi(plusarg(argc, argv, "first", "0").c_str());
  for (int index = first; index < first + runs; index++) bench.run(index);
  bench.summary(HB_TB_BUILD_NAME, bench.sum);

  // Below 99% of the repairable maps, or any failure, fails the run
  const totals& sum = bench.sum;
  bool target = sum.repairable == 0 || 100 * sum.hits >= 99 * sum.repairable;
  int failed = bench.errors + (target ? 0 : 1);
  if (!target)
    std::printf("ERROR repair target missed: %d of %d repairable maps repaired\n", sum.hits, sum.repairable);
  std::printf("%s: %d passed, %d failed\n", test_name, failed ? 0 : sum.maps, failed);
  return failed ? 1 : 0;
}
