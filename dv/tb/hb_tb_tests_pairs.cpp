// Pairs and port-interaction faults of the two-port register files against the model
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_flow.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tests.h"

namespace {

// Operation codes {kind, inv}
constexpr int W0 = 0;
constexpr int W1 = 1;
constexpr int R0 = 2;
constexpr int R1 = 3;
constexpr int RWC0 = 4;
constexpr int P0 = 6;
constexpr int P1 = 7;

constexpr int hammer_entry = 2;
constexpr int count_entry = 4;
constexpr int lcount_rows = 14;
constexpr int lcount_wbg = 15;

constexpr uint32_t run_log_en = 1u << 16;

// Elements are packed here from the element format, apart from the model's encoder, so
// that a field the model misplaces shows up
struct element_fields {
  std::vector<int> ops;
  int nops = -1;
  int dir = 0;
  int order = 0;
  int amode = 0;
  int bg = 0;
  int isel = 0;
  int loop = 0;
  int lvl = 0;
  int lstart = 0;
  int lcount = 0;
  int pause = 0;
  int hammer = 0;
  int prow = 0;
  int pcol = 0;
  int ppol = 0;
  int spol = 0;
  int reserved = 0;
  bool end = false;

  uint64_t encode() const {
    uint64_t value = 0;
    for (size_t k = 0; k < ops.size() && k < 8; k++)
      value |= static_cast<uint64_t>(ops[k] & 7) << (3 * k);
    int count = nops >= 0 ? nops : static_cast<int>(ops.size()) - 1;
    value |= static_cast<uint64_t>(count & 7) << 24;
    value |= static_cast<uint64_t>(dir & 1) << 27;
    value |= static_cast<uint64_t>(order & 1) << 28;
    value |= static_cast<uint64_t>(amode & 3) << 29;
    value |= static_cast<uint64_t>(end ? 1 : 0) << 31;
    value |= static_cast<uint64_t>(bg & 15) << 32;
    value |= static_cast<uint64_t>(isel & 1) << 36;
    value |= static_cast<uint64_t>(loop & 1) << 37;
    value |= static_cast<uint64_t>(lvl & 1) << 38;
    value |= static_cast<uint64_t>(lstart & 63) << 39;
    value |= static_cast<uint64_t>(lcount & 15) << 45;
    value |= static_cast<uint64_t>(pause & 15) << 49;
    value |= static_cast<uint64_t>(hammer & 15) << 53;
    value |= static_cast<uint64_t>(prow & 3) << 57;
    value |= static_cast<uint64_t>(pcol & 1) << 59;
    value |= static_cast<uint64_t>(ppol & 1) << 60;
    value |= static_cast<uint64_t>(spol & 1) << 61;
    value |= static_cast<uint64_t>(reserved & 1) << 62;
    if (__builtin_popcountll(value) & 1) value |= 1ull << 63;
    return value;
  }
};

element_fields plain(std::vector<int> ops, int dir = 0, int bg = 0) {
  element_fields element;
  element.ops = std::move(ops);
  element.dir = dir;
  element.bg = bg;
  return element;
}

element_fields pair(std::vector<int> ops, int prow, int pcol, int dir = 0, int order = 0,
                    int bg = 0) {
  element_fields element = plain(std::move(ops), dir, bg);
  element.prow = prow;
  element.pcol = pcol;
  element.order = order;
  return element;
}

// Software side of the log
class log_drain {
 public:
  explicit log_drain(hb_tb_env& env) : env_(env) {}

  int scan() {
    int found = 0;
    for (int slot = 0; slot < env_.build.log_depth; slot++) {
      uint32_t base = hb_reg::log + hb_reg::log_slot_bytes * slot;
      uint32_t first = env_.apb->read(base);
      if (!(first & hb_reg::log_valid)) continue;
      std::vector<uint32_t> words = {first};
      for (int w = 1; w < 5; w++) words.push_back(env_.apb->read(base + 4 * w));
      uint64_t sequence = lowest_ + (((first & 0xFF) - lowest_) & 0xFF);
      if (entries_.count(sequence)) {
        repeated++;
        env_.error("log slot %d holds SEQ %u again", slot, first & 0xFF);
      }
      entries_[sequence] = words;
      while (entries_.count(lowest_)) lowest_++;
      env_.check(!env_.apb->write(hb_reg::log_free, first & 0xFF), "LOG_FREE write refused");
      found++;
    }
    return found;
  }

  // Run to DONE, freeing entries
  bool run(uint64_t max_cycles) {
    uint64_t end = env_.clk_cycles + max_cycles;
    while (true) {
      uint64_t left = env_.clk_cycles < end ? end - env_.clk_cycles : 0;
      if (!env_.wait_for([&] { return env_.top->irq != 0; }, left)) {
        env_.error("the logged run did not end within %llu cycles",
                   static_cast<unsigned long long>(max_cycles));
        return false;
      }
      uint32_t status = env_.apb->read(hb_reg::status);
      int found = scan();
      if (status & hb_reg::st_done) {
        if (found == 0 && (env_.apb->read(hb_reg::log_status) & hb_reg::log_count_mask) == 0)
          return true;
        continue;
      }
      if (found == 0 && (status & hb_reg::st_log_wait)) {
        env_.error("STATUS.LOG_WAIT with no valid log entry");
        return false;
      }
      // LOG_WAIT falls within 8 cycles of the free
      env_.run_cycles(16);
    }
  }

  int compare(const std::vector<hb_fail>& expected, const char* label) {
    int before = env_.errors;
    env_.check(entries_.size() == expected.size(), "%s: %zu log entries, the model has %zu fails",
               label, entries_.size(), expected.size());
    int shown = 0;
    for (size_t k = 0; k < expected.size(); k++) {
      const hb_fail& fail = expected[k];
      uint32_t want[5];
      want[0] = static_cast<uint32_t>(fail.sequence & 0xFF) |
                static_cast<uint32_t>(fail.mem & 0x1F) << hb_reg::log_mem_lsb |
                static_cast<uint32_t>(fail.element & 0x3F) << hb_reg::log_elem_lsb |
                static_cast<uint32_t>(fail.op_index & 7) << hb_reg::log_op_lsb |
                hb_reg::log_valid;
      want[1] = (fail.addr & 0x1FFF) | (fail.iteration & 0xFFFF) << hb_reg::log_iter_lsb;
      want[2] = static_cast<uint32_t>(fail.bits.lo);
      want[3] = static_cast<uint32_t>(fail.bits.lo >> 32);
      want[4] = static_cast<uint32_t>(fail.bits.hi & 0xFF);
      auto found = entries_.find(k);
      if (found == entries_.end()) {
        if (shown++ < 6)
          env_.error("%s: fail %zu (mem %d element %d op %d address 0x%x) was not logged", label,
                     k, fail.mem, fail.element, fail.op_index, fail.addr);
        continue;
      }
      for (int w = 0; w < 5; w++) {
        if (found->second[w] == want[w]) continue;
        if (shown++ < 6)
          env_.error("%s: entry %zu word %d reads 0x%08x, the model says 0x%08x (mem %d element "
                     "%d op %d address 0x%x)", label, k, w, found->second[w], want[w], fail.mem,
                     fail.element, fail.op_index, fail.addr);
        break;
      }
    }
    return env_.errors - before;
  }

  size_t size() const { return entries_.size(); }
  int repeated = 0;

 private:
  hb_tb_env& env_;
  std::map<uint64_t, std::vector<uint32_t>> entries_;
  uint64_t lowest_ = 0;
};

struct tally {
  int runs = 0;
  int memories = 0;
  uint64_t entries = 0;
  int detected = 0;
  int faults = 0;
};

// Block and model side by side
class pair_bench {
 public:
  explicit pair_bench(hb_tb_env& environment)
      : env(environment), model(env.build, env.mems, env.nmem) {}

  bool load(int ustart, const std::vector<element_fields>& program) {
    bool refused = false;
    for (size_t k = 0; k < program.size(); k++) {
      uint64_t value = program[k].encode();
      uint32_t addr = hb_reg::prog + 8 * static_cast<uint32_t>(ustart + k);
      refused |= env.apb->write(addr, static_cast<uint32_t>(value));
      refused |= env.apb->write(addr + 4, static_cast<uint32_t>(value >> 32));
      model.prog_write(ustart + static_cast<int>(k), value);
    }
    return env.check(!refused, "program store write refused");
  }

  bool write_param(int entry, uint32_t value) {
    bool refused = env.apb->write(hb_reg::param + 4 * entry, value);
    model.param_write(entry, value);
    return env.check(!refused, "PARAM[%d] write refused", entry);
  }

  hb_run_cfg cfg(int alg, int ustart, uint32_t mem_en, bool log_en) const {
    hb_run_cfg run_cfg = march_cfg(env, groups_of(env, mem_en), mem_en);
    run_cfg.alg = alg;
    run_cfg.ustart = ustart;
    run_cfg.log_en = log_en;
    run_cfg.max_fails = 1u << 24;
    return run_cfg;
  }

  hb_run_result predict(const hb_run_cfg& run_cfg) {
    // A memory whose session never ran after a program error has no snapshot, and the
    // model leaves it untested
    std::vector<hb_mem_model> copies;
    copies.reserve(env.nmem);
    for (int i = 0; i < env.nmem; i++) {
      const hb_mem_model* snapshot = env.srams[i]->snapshot();
      copies.push_back(snapshot ? *snapshot : env.srams[i]->mem);
    }
    std::vector<hb_mem_model*> pointers;
    for (auto& copy : copies) pointers.push_back(&copy);
    hb_run_result result = model.run(run_cfg, pointers);
    if (result.unmodeled)
      env.error("the reference model cannot predict this run: %s", result.note.c_str());
    for (int i = 0; i < env.nmem; i++)
      if (result.mems[i].tested && !env.srams[i]->snapshot())
        env.error("mem %d is tested by the run but its window never opened", i);
    return result;
  }

  // Cycle bound of a run
  uint64_t bound(const hb_run_cfg& run_cfg) {
    std::vector<hb_mem_model> copies;
    for (auto& sram : env.srams) copies.push_back(sram->mem);
    std::vector<hb_mem_model*> pointers;
    for (auto& copy : copies) pointers.push_back(&copy);
    hb_run_result guess = model.run(run_cfg, pointers);
    uint64_t cycles = 4000;
    for (const auto& session : guess.sessions) {
      std::vector<hb_step> steps;
      int error_element = 0;
      model.schedule(run_cfg.alg, run_cfg.ustart, model.bounds(session), steps, error_element);
      uint64_t longest = 0;
      for (int mem : session) longest = std::max(longest, guess.mems[mem].slots);
      cycles += longest * 5 / 4 + 64 * (steps.size() + 8) + 2000;
    }
    for (const auto& mem : guess.mems) cycles += 3000 * static_cast<uint64_t>(mem.count);
    return cycles;
  }

  // Model's test accesses per port
  hb_port_counts model_accesses(int mem, const hb_run_cfg& run_cfg,
                                const hb_run_result& result) const {
    hb_port_counts counts;
    if (!result.mems[mem].tested || result.mems[mem].session < 0) return counts;
    hb_bounds session = model.bounds(result.sessions[result.mems[mem].session]);
    model.for_each_op(mem, run_cfg.alg, run_cfg.ustart, session, [&](const hb_op& op) {
      if (op.reads()) counts.reads++;
      if (op.writes() || op.kind == hb_op_kind::rwc) counts.writes++;
      if (op.kind == hb_op_kind::pair && op.partner) counts.dual++;
    });
    return counts;
  }

  // Run checked entry by entry
  int logged_run(const hb_run_cfg& run_cfg, const char* label, tally& totals) {
    int before = env.errors;
    std::vector<hb_port_counts> start = port_counts(env);
    uint32_t cfg_value = (run_cfg.alg & 0x1F) | (run_cfg.ustart & 0x3F) << 8 |
                         (run_cfg.log_en ? run_log_en : 0);
    arm_snapshots(env);
    bool refused = env.apb->write(hb_reg::irq_en, hb_reg::irq_done | hb_reg::irq_log);
    refused |= env.apb->write(hb_reg::err, hb_reg::err_all);
    refused |= env.apb->write(hb_reg::run_cfg, cfg_value);
    refused |= env.apb->write(hb_reg::group_en, run_cfg.group_en);
    refused |= env.apb->write(hb_reg::mem_en, run_cfg.mem_en);
    refused |= env.apb->write(hb_reg::budget, run_cfg.budget);
    env.check(!refused, "%s: run registers refused while the engine was free", label);
    if (env.apb->write(hb_reg::cmd, hb_reg::cmd_start)) {
      env.error("%s: CMD.START refused", label);
      return env.errors - before;
    }
    log_drain drain(env);
    if (!drain.run(bound(run_cfg))) return env.errors - before;

    hb_run_result expected = predict(run_cfg);
    std::vector<hb_fail> list;
    for (const auto& mem : expected.mems)
      list.insert(list.end(), mem.fails.begin(), mem.fails.end());
    std::sort(list.begin(), list.end(),
              [](const hb_fail& a, const hb_fail& b) { return a.sequence < b.sequence; });
    if (run_cfg.log_en) drain.compare(list, label);
    compare_results(env, expected, false, label);
    std::vector<hb_port_counts> now = port_counts(env);
    for (int i = 0; i < env.nmem; i++) {
      hb_port_counts want = model_accesses(i, run_cfg, expected);
      uint64_t reads = now[i].reads - start[i].reads;
      uint64_t writes = now[i].writes - start[i].writes;
      uint64_t dual = now[i].dual - start[i].dual;
      env.check(reads == want.reads && writes == want.writes && dual == want.dual,
                "%s: mem %d took %llu test reads, %llu writes and %llu cycles with both, the "
                "model issues %llu, %llu and %llu", label, i,
                static_cast<unsigned long long>(reads), static_cast<unsigned long long>(writes),
                static_cast<unsigned long long>(dual), static_cast<unsigned long long>(want.reads),
                static_cast<unsigned long long>(want.writes),
                static_cast<unsigned long long>(want.dual));
    }
    totals.runs++;
    totals.entries += drain.size();
    for (int i = 0; i < env.nmem; i++) totals.memories += expected.mems[i].tested;
    uint32_t fail = env.apb->read(hb_reg::mem_fail);
    env.info("%s: %zu log entries, MEM_FAIL 0x%08x, ERR 0x%03x, model %zu fails", label,
             drain.size(), fail, expected.err, list.size());
    last = expected;
    return env.errors - before;
  }

  hb_tb_env& env;
  hb_ref_model model;
  hb_run_result last;
};

// Two-port memories of a line
std::vector<int> two_port_memories(hb_tb_env& env, uint32_t mask, int max_depth) {
  std::vector<int> list;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].ports == 2 && (mask ? (mask >> i & 1) : env.mems[i].depth <= max_depth))
      list.push_back(i);
  return list;
}

uint32_t mask_of(const std::vector<int>& list) {
  uint32_t mask = 0;
  for (int i : list) mask |= 1u << i;
  return mask;
}

// Port-interaction faults, write port as aggressor
hb_fault wordline_short(int write_row, int read_row) {
  hb_fault fault;
  fault.kind = hb_fault_kind::wordline_short;
  fault.aggressor = {write_row, -1};
  fault.victim = {read_row, -1};
  char text[64];
  std::snprintf(text, sizeof text, "wordline short write r%d read r%d", write_row, read_row);
  fault.label = text;
  return fault;
}

hb_fault bitline_short(int write_col, int read_col) {
  hb_fault fault;
  fault.kind = hb_fault_kind::bitline_short;
  fault.aggressor = {-1, write_col};
  fault.victim = {-1, read_col};
  char text[64];
  std::snprintf(text, sizeof text, "bitline short write c%d read c%d", write_col, read_col);
  fault.label = text;
  return fault;
}

hb_fault read_disturb(const hb_cell& victim, const hb_cell& aggressor) {
  hb_fault fault;
  fault.kind = hb_fault_kind::read_disturb;
  fault.victim = victim;
  fault.aggressor = aggressor;
  char text[80];
  std::snprintf(text, sizeof text, "read disturb r%d c%d by r%d c%d", victim.row, victim.col,
                aggressor.row, aggressor.col);
  fault.label = text;
  return fault;
}

// Port class faults in turn
hb_fault port_fault(hb_tb_env& env, const hb_mem_cfg& cfg, int run) {
  const hb_fault_class classes[5] = {hb_fault_class::wordline_short, hb_fault_class::bitline_short,
                                     hb_fault_class::read_disturb, hb_fault_class::decoder_read,
                                     hb_fault_class::decoder_write};
  hb_class_limits limits;
  std::vector<hb_fault> list =
      hb_class_faults(cfg, classes[run % 5], env.seed_name + ".programs", 12, limits);
  if (list.empty()) throw hb_tb_fatal("the model gives no port fault for a two-port memory");
  return list[env.rng() % list.size()];
}

}  // namespace

namespace {

// Columns across bit-group boundaries
struct boundary {
  int bit;
  int left;
  int right;
};

std::vector<boundary> boundaries(const hb_mem_cfg& cfg) {
  std::vector<int> bits = {0, cfg.width / 2 - 1, cfg.width - 2};
  std::sort(bits.begin(), bits.end());
  bits.erase(std::unique(bits.begin(), bits.end()), bits.end());
  std::vector<boundary> list;
  for (int b : bits) list.push_back({b, b * cfg.cmux + cfg.cmux - 1, (b + 1) * cfg.cmux});
  return list;
}

// Column position of a main column
int position_of(const hb_mem_cfg& cfg, int col) {
  int bit = col / cfg.cmux;
  for (int position = 0; position < cfg.cmux; position++)
    if (hb_bitline(cfg, bit, position) == col) return position;
  return 0;
}

// Named user program
struct program_case {
  std::string name;
  std::vector<element_fields> elements;
};

// Every partner offset, direction and order. Each pair writes the value its word holds, so
// a good memory passes.
program_case forms_program(int bg) {
  program_case program;
  program.name = "forms BG " + std::to_string(bg);
  program.elements.push_back(plain({W0}, 0, bg));
  const int offsets[6][2] = {{0, 0}, {0, 1}, {1, 0}, {1, 1}, {2, 0}, {2, 1}};
  for (const auto& offset : offsets)
    for (int dir = 0; dir < 2; dir++)
      for (int order = 0; order < 2; order++) {
        std::vector<int> ops = dir == order ? std::vector<int>{P0, P1}
                                            : std::vector<int>{P1, R0, P0};
        program.elements.push_back(pair(ops, offset[0], offset[1], dir, order, bg));
      }
  element_fields last = plain({R0}, 1, bg);
  last.end = true;
  program.elements.push_back(last);
  return program;
}

// PPOL and SPOL in all four combinations on one background. Each block fills the memory
// with D XOR SPOL, writes D XOR PPOL through form 1 going up and writes the partners with
// D XOR SPOL through form 0 going down, so only row 0 keeps D XOR PPOL at the last read.
program_case polarity_program(int bg, int ustart) {
  program_case program;
  program.name = "polarity BG " + std::to_string(bg);
  for (int combo = 0; combo < 4; combo++) {
    int ppol = combo & 1;
    int spol = combo >> 1;
    element_fields fill = plain({spol ? W1 : W0}, 0, bg);
    element_fields up = pair({P1}, 1, 1, 0, 0, bg);
    up.ppol = ppol;
    up.spol = spol;
    element_fields check = plain({ppol ? R1 : R0}, 0, bg);
    element_fields down = pair({P0}, 1, 0, 1, 0, bg);
    down.ppol = ppol;
    down.spol = spol;
    element_fields last = plain({spol ? R1 : R0}, 1, bg);
    for (element_fields* element : {&fill, &up, &check, &down, &last})
      program.elements.push_back(*element);
  }
  if (bg == 4) {
    for (auto& element : program.elements) element.isel = 0;
    program.elements.back().loop = 1;
    program.elements.back().lstart = ustart;
    program.elements.back().lcount = lcount_wbg;
  }
  program.elements.back().end = true;
  return program;
}

// Hammer, address modes and nested loops
program_case loops_program(int ustart) {
  program_case program;
  program.name = "hammer and address modes";
  program.elements.push_back(plain({W0}, 0, 1));
  element_fields hammered = pair({P0, P1}, 1, 1, 0, 0, 1);
  hammered.hammer = hammer_entry;
  program.elements.push_back(hammered);
  element_fields hammered_down = pair({P1, R0, P0}, 2, 0, 1, 1, 1);
  hammered_down.hammer = hammer_entry;
  program.elements.push_back(hammered_down);
  element_fields wordline = pair({P0, P1}, 1, 1, 0, 0, 1);
  wordline.amode = 1;
  wordline.loop = 1;
  wordline.lstart = ustart + 3;
  wordline.lcount = lcount_rows;
  program.elements.push_back(wordline);
  element_fields neighbors = pair({P1, P0}, 2, 0, 1, 0, 1);
  neighbors.amode = 2;
  neighbors.loop = 1;
  neighbors.lstart = ustart + 4;
  neighbors.lcount = lcount_rows;
  program.elements.push_back(neighbors);
  element_fields inner = pair({P0}, 0, 1, 1, 0, 1);
  inner.amode = 1;
  inner.isel = 1;
  inner.loop = 1;
  inner.lvl = 1;
  inner.lstart = ustart + 5;
  inner.lcount = count_entry;
  program.elements.push_back(inner);
  element_fields outer = pair({RWC0, P1}, 1, 0, 0, 0, 1);
  outer.amode = 1;
  outer.isel = 0;
  outer.loop = 1;
  outer.lvl = 0;
  outer.lstart = ustart + 5;
  outer.lcount = count_entry;
  program.elements.push_back(outer);
  element_fields last = plain({R0}, 0, 1);
  last.order = 1;
  last.end = true;
  program.elements.push_back(last);
  return program;
}

}  // namespace

namespace {

// Edge-row cells, a coupling and one port fault
std::vector<hb_fault> program_faults(hb_tb_env& env, int mem, int run) {
  const hb_mem_cfg& cfg = env.mems[mem];
  int cols = cfg.width * cfg.cmux;
  std::vector<hb_fault> list;
  hb_fault stuck;
  stuck.kind = hb_fault_kind::stuck_at;
  stuck.victim = {cfg.rows - 1, static_cast<int>(env.rng() % cols)};
  stuck.value = static_cast<int>(env.rng() & 1);
  stuck.label = "stuck last row";
  list.push_back(stuck);
  stuck.victim = {static_cast<int>(env.rng() % 2), static_cast<int>(env.rng() % cols)};
  stuck.value ^= 1;
  stuck.label = "stuck first rows";
  list.push_back(stuck);
  hb_fault coupling;
  coupling.kind = hb_fault_kind::coupling_inversion;
  coupling.victim = {static_cast<int>(env.rng() % cfg.rows), static_cast<int>(env.rng() % cols)};
  coupling.aggressor = {(coupling.victim.row + 1) % cfg.rows, coupling.victim.col};
  coupling.trigger = static_cast<int>(env.rng() & 1);
  coupling.label = "coupling next row";
  list.push_back(coupling);
  if (cfg.ports == 2) list.push_back(port_fault(env, cfg, run));
  return list;
}

void inject(hb_tb_env& env, int mem, const std::vector<hb_fault>& faults) {
  for (const hb_fault& fault : faults) {
    env.srams[mem]->mem.inject(fault);
    env.info("mem %d: %s", mem, fault.label.c_str());
  }
}

// Memories of a program line: the two-port memories and a single-port one of the same
// group, where every pair is a plain access of the current word
uint32_t program_memories(hb_tb_env& env) {
  uint32_t mask = static_cast<uint32_t>(env.plusarg_int("mems", 0));
  if (mask) return mask & hb_reg::mem_mask(env.nmem);
  int max_depth = static_cast<int>(env.plusarg_int("max_depth", 512));
  std::vector<int> list = two_port_memories(env, 0, max_depth);
  if (list.empty()) return 0;
  mask = mask_of(list);
  int single = -1;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].ports == 1 && env.mems[i].group == env.mems[list[0]].group &&
        (single < 0 || env.mems[i].depth < env.mems[single].depth))
      single = i;
  if (single >= 0) mask |= 1u << single;
  return mask;
}

// Programs with an illegal element after legal ones. The pair of a neighborhood pattern
// background, PROW 3 and bit 62 end the run with ERR.PROG at that element, and a pair code
// past NOPS on a pattern background is legal.
void pair_errors(hb_tb_env& env, pair_bench& bench, uint32_t mask, tally& totals) {
  struct error_case {
    const char* name;
    element_fields bad;
    bool legal;
  };
  element_fields pattern_a = plain({R0, P0}, 0, 5);
  pattern_a.prow = 1;
  element_fields pattern_b = plain({R0, W0, P1}, 1, 6);
  pattern_b.pcol = 1;
  element_fields unused = plain({W0, R0, P0}, 0, 5);
  unused.nops = 1;
  element_fields prow_pair = pair({P0}, 3, 0);
  element_fields prow_plain = plain({R0});
  prow_plain.prow = 3;
  element_fields bit62_pair = pair({R0, P1}, 1, 0);
  bit62_pair.reserved = 1;
  element_fields bit62_plain = plain({W0, R0}, 1);
  bit62_plain.reserved = 1;
  const error_case cases[] = {
      {"pair on BG 5", pattern_a, false},      {"pair on BG 6", pattern_b, false},
      {"pair code past NOPS on BG 5", unused, true}, {"PROW 3 with a pair", prow_pair, false},
      {"PROW 3 without a pair", prow_plain, false},  {"bit 62 with a pair", bit62_pair, false},
      {"bit 62 without a pair", bit62_plain, false},
  };
  int number = 0;
  for (const error_case& item : cases) {
    int ustart = static_cast<int>(env.rng() % 48);
    std::vector<element_fields> program = {plain({W0}), pair({P0, R0}, 1, 1)};
    program.push_back(item.bad);
    element_fields last = plain({R0}, 1);
    last.end = true;
    program.push_back(last);
    if (!bench.load(ustart, program)) return;

    std::vector<hb_step> steps;
    int error_element = -1;
    hb_element_error seen = bench.model.schedule(HB_ALG_USER, ustart, bench.model.bounds(0),
                                                 steps, error_element);
    bool error = seen != hb_element_error::none;
    if (error == item.legal || (error && error_element != ustart + 2))
      env.error("%s: the model stops at element %d with %s, the program is wrong", item.name,
                error_element, hb_element_error_name(seen));

    clear_faults(env);
    for (int i = 0; i < env.nmem; i++)
      if (mask >> i & 1) inject(env, i, program_faults(env, i, number));
    bool logged = number++ % 2 == 0;
    hb_run_cfg run_cfg = bench.cfg(HB_ALG_USER, ustart, mask, logged);
    char label[96];
    std::snprintf(label, sizeof label, "%s at USTART %d%s", item.name, ustart,
                  logged ? ", logged" : "");
    bench.logged_run(run_cfg, label, totals);
    for (int i = 0; i < env.nmem; i++) totals.detected += (bench.last.mem_fail >> i) & 1;
    uint32_t status = env.apb->read(hb_reg::status);
    int elem = static_cast<int>(status >> hb_reg::st_elem_lsb) & ((1 << hb_reg::st_elem_width) - 1);
    if (!item.legal)
      env.check(elem == bench.last.elem && elem == ustart + 2,
                "%s: STATUS.ELEM %d, model %d, element %d expected", label, elem, bench.last.elem,
                ustart + 2);
  }
  clear_faults(env);
}

}  // namespace

// Pair programs from the program store (+part=forms, polarity, loops or errors) on the
// two-port memories with faults, every fail compared with the model. The forms run on the
// backgrounds of +backgrounds.
HB_TB_TEST(pair_programs) {
  env.watchdog_cycles = 400000000;
  std::string part = env.plusarg("part", "forms");
  if (!env.power_up(false)) return;
  for (auto& master : env.masters) master->access_percent = 10;
  uint32_t mask = program_memories(env);
  if (!env.check(mask != 0, "no memory for the pair programs")) return;
  bool two_port = false;
  for (int i = 0; i < env.nmem; i++) two_port |= (mask >> i & 1) && env.mems[i].ports == 2;
  if (!env.check(two_port, "mask 0x%08x holds no two-port memory", mask)) return;

  pair_bench bench(env);
  if (!bench.write_param(hammer_entry, 3) || !bench.write_param(count_entry, 3)) return;
  tally totals;
  int ustart = static_cast<int>(env.plusarg_int("ustart", 5));

  std::vector<program_case> programs;
  if (part == "forms") {
    std::string list = env.plusarg("backgrounds", "1,3");
    size_t at = 0;
    while (at <= list.size()) {
      size_t comma = std::min(list.find(',', at), list.size());
      if (comma > at)
        programs.push_back(forms_program(std::atoi(list.substr(at, comma - at).c_str())));
      at = comma + 1;
    }
  } else if (part == "polarity") {
    // A single-port memory reads D XOR SPOL where every pair wrote D XOR PPOL, which fails
    // every word of the blocks whose polarities differ, so only the two-port memories run them
    for (int i = 0; i < env.nmem; i++)
      if (env.mems[i].ports != 2) mask &= ~(1u << i);
    for (int bg = 0; bg <= 4; bg++) programs.push_back(polarity_program(bg, ustart));
  } else if (part == "loops") {
    programs.push_back(loops_program(ustart));
  } else if (part != "errors") {
    env.error("+part=%s is not a part of this test", part.c_str());
    return;
  }

  for (size_t p = 0; p < programs.size(); p++) {
    const program_case& program = programs[p];
    if (!bench.load(ustart, program.elements)) return;
    clear_faults(env);
    for (int i = 0; i < env.nmem; i++)
      if (mask >> i & 1) inject(env, i, program_faults(env, i, static_cast<int>(p)));
    hb_run_cfg run_cfg = bench.cfg(HB_ALG_USER, ustart, mask, true);
    char label[96];
    std::snprintf(label, sizeof label, "%s, USTART %d", program.name.c_str(), ustart);
    env.info("%s: %zu elements on memories 0x%08x", label, program.elements.size(), mask);
    bench.logged_run(run_cfg, label, totals);
    for (int i = 0; i < env.nmem; i++) totals.detected += (bench.last.mem_fail >> i) & 1;
  }
  clear_faults(env);

  if (part == "errors") pair_errors(env, bench, mask, totals);
  std::printf("INFO  pair programs %s: %d runs, %d memory results, %llu log entries compared, "
              "%d memories failing\n", part.c_str(), totals.runs, totals.memories,
              static_cast<unsigned long long>(totals.entries), totals.detected);
  env.check(totals.runs > 0, "no pair program ran");
}

namespace {

// One fault per two-port March run
void port_fault_runs(hb_tb_env& env, int mem, const std::vector<hb_fault>& faults,
                     const char* name) {
  pair_bench bench(env);
  tally totals;
  int missed = 0;
  for (const hb_fault& fault : faults) {
    clear_faults(env);
    env.srams[mem]->mem.inject(fault);
    char label[128];
    std::snprintf(label, sizeof label, "mem %d %s", mem, fault.label.c_str());
    bench.logged_run(bench.cfg(HB_ALG_TWOPORT, 0, 1u << mem, true), label, totals);
    bool seen = env.apb->read(hb_reg::mem_fail) >> mem & 1;
    bool model_seen = bench.last.mems[mem].fail;
    if (!seen || !model_seen) {
      missed++;
      env.error("%s: MEM_FAIL %d, model %d, both set expected", label, seen, model_seen);
    }
    totals.faults++;
    env.info("%s: COUNT %u", label, bench.last.mems[mem].count);
  }
  clear_faults(env);
  std::printf("INFO  %s on mem %d: %d faults, %d missed, %llu log entries compared\n", name, mem,
              totals.faults, missed, static_cast<unsigned long long>(totals.entries));
  env.check(totals.faults > 0, "no fault ran");
}

int chosen_memory(hb_tb_env& env, const char* what,
                  const std::function<bool(const hb_mem_cfg&)>& fits) {
  int mem = static_cast<int>(env.plusarg_int("mem", 0xFFFF));
  if (mem < env.nmem) return mem;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].ports == 2 && fits(env.mems[i])) return i;
  env.error("this build has no two-port memory with %s", what);
  return -1;
}

}  // namespace

// TP-1: wordline shorts at the first and last rows of the column-mux-1 two-port memory whose
// rows are not a power of two
HB_TB_TEST(tp_wordline_short) {
  env.watchdog_cycles = 100000000;
  if (!env.power_up(false)) return;
  for (auto& master : env.masters) master->access_percent = 10;
  int mem = chosen_memory(env, "column mux 1 and rows not a power of two",
                          [](const hb_mem_cfg& cfg) {
                            return cfg.cmux == 1 && (cfg.rows & (cfg.rows - 1)) != 0;
                          });
  if (mem < 0) return;
  const hb_mem_cfg& cfg = env.mems[mem];
  int last = cfg.rows - 1;
  std::vector<hb_fault> faults = {wordline_short(0, 1), wordline_short(last, last - 1),
                                  wordline_short(0, 0), wordline_short(last, last),
                                  wordline_short(1, 0), wordline_short(last - 1, last)};
  port_fault_runs(env, mem, faults, "TP-1 wordline shorts");
}

// TP-2: bitline shorts and concurrent-read disturb on the bit-group boundaries of a
// column-mux-4 two-port memory (+mem, or the first of the build)
HB_TB_TEST(tp_bitline_short) {
  env.watchdog_cycles = 200000000;
  if (!env.power_up(false)) return;
  for (auto& master : env.masters) master->access_percent = 10;
  int mem = chosen_memory(env, "column mux 4", [](const hb_mem_cfg& cfg) { return cfg.cmux == 4; });
  if (mem < 0) return;
  const hb_mem_cfg& cfg = env.mems[mem];
  std::vector<hb_fault> faults;
  std::vector<boundary> list = boundaries(cfg);
  for (size_t k = 0; k < list.size(); k++) {
    const boundary& edge = list[k];
    int row = k == 0 ? 0 : k + 1 == list.size() ? cfg.rows - 1 : cfg.rows / 2;
    faults.push_back(bitline_short(edge.left, edge.right));
    faults.push_back(bitline_short(edge.right, edge.left));

    // Disturb across the boundary where the two cells are in different words, and from
    // the cell next to the boundary inside the group otherwise
    bool same_word = position_of(cfg, edge.left) == position_of(cfg, edge.right);
    hb_cell left = {row, edge.left};
    hb_cell right = {row, edge.right};
    faults.push_back(read_disturb(left, same_word ? hb_cell{row, edge.left - 1} : right));
    faults.push_back(read_disturb(right, same_word ? hb_cell{row, edge.right + 1} : left));
    int next = row == cfg.rows - 1 ? row - 1 : row + 1;
    faults.push_back(read_disturb(left, {next, edge.left}));
  }
  port_fault_runs(env, mem, faults, "TP-2 bitline shorts and disturb");
}
