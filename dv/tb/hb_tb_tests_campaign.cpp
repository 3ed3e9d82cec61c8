// Fault campaigns per algorithm and the disturb test across memory sizes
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

constexpr int W0 = 0;
constexpr int W1 = 1;
constexpr int R0 = 2;
constexpr int R1 = 3;

constexpr int pause_entry = 3;
constexpr int hammer_entry = 2;

// Cycles per executed element that the model does not count (barrier and pipelines)
constexpr uint64_t element_overhead = 64;

uint32_t bit(hb_fault_class fault_class) { return 1u << static_cast<int>(fault_class); }

const uint32_t saf = bit(hb_fault_class::stuck_at);
const uint32_t tf = bit(hb_fault_class::transition);
const uint32_t adf = bit(hb_fault_class::decoder);
const uint32_t cfin = bit(hb_fault_class::coupling_inversion);
const uint32_t cfid = bit(hb_fault_class::coupling_idempotent);
const uint32_t read_decoder = bit(hb_fault_class::decoder_read);
const uint32_t write_decoder = bit(hb_fault_class::decoder_write);

// Classes that only a two-port memory can hold
const uint32_t port_classes = bit(hb_fault_class::wordline_short) |
                              bit(hb_fault_class::bitline_short) |
                              bit(hb_fault_class::read_disturb) | read_decoder | write_decoder;

bool port_class(int fault_class) { return hb_port_class(static_cast<hb_fault_class>(fault_class)); }

// Classes that only the rows claiming them inject, so the other rows keep their runs
const uint32_t claimed_only = bit(hb_fault_class::npsf_blocked);

// One row of the campaign: a built-in algorithm or a user program, and the classes that
// the reference documents assign it
struct campaign_row {
  const char* name;
  int alg;
  uint32_t claimed;
  int program;
};

enum { no_program, column_march, pause_row, pause_column };

const campaign_row rows[] = {
    {"mats", HB_ALG_MATS, saf, no_program},
    {"mats_plus", HB_ALG_MATSP, saf | adf, no_program},
    {"mats_plus_plus", HB_ALG_MATSPP, saf | tf | adf, no_program},
    {"march_x", HB_ALG_MARCHX, saf | tf | adf | cfin, no_program},
    {"march_c_minus", HB_ALG_MARCHCM, saf | tf | adf | cfin | cfid | read_decoder | write_decoder,
     no_program},
    {"march_c", HB_ALG_MARCHC, saf | tf | adf, no_program},
    {"march_a", HB_ALG_MARCHA, saf | adf | cfin | cfid, no_program},
    {"march_b", HB_ALG_MARCHB, saf | tf | adf | cfin | cfid, no_program},
    {"procedure_1", HB_ALG_PROC1, saf | tf | adf | cfin | cfid, no_program},
    {"procedure_2", HB_ALG_PROC2,
     bit(hb_fault_class::npsf_static) | bit(hb_fault_class::npsf_blocked), no_program},
    {"disturb", HB_ALG_DISTURB, bit(hb_fault_class::disturb), no_program},
    {"march_c_minus_column", HB_ALG_USER,
     saf | tf | adf | cfin | cfid | read_decoder | write_decoder, column_march},
    {"pause", HB_ALG_USER, saf | bit(hb_fault_class::retention), pause_row},
    {"pause_column", HB_ALG_USER, saf | bit(hb_fault_class::retention), pause_column},
    {"two_port", HB_ALG_TWOPORT, saf | tf | adf | cfin | cfid | port_classes, no_program},
};

uint64_t element(std::initializer_list<int> ops, int dir, int order, int pause, bool end) {
  hb_element value;
  int k = 0;
  for (int code : ops) {
    value.op_kind[k] = code >> 1;
    value.op_inv[k] = code & 1;
    ++k;
  }
  value.nops = k;
  value.dir = dir;
  value.order = order;
  value.pause = pause;
  value.end = end;
  return value.encode();
}

std::vector<uint64_t> user_program(int program) {
  if (program == column_march)
    return {element({W0}, 0, 1, 0, false),     element({R0, W1}, 0, 1, 0, false),
            element({R1, W0}, 0, 1, 0, false), element({R0, W1}, 1, 1, 0, false),
            element({R1, W0}, 1, 1, 0, false), element({R0}, 0, 1, 0, true)};
  int order = program == pause_column ? 1 : 0;
  return {element({W0}, 0, order, 0, false), element({R0, W1}, 0, order, pause_entry, false),
          element({R1}, 0, order, pause_entry, true)};
}

// Kinds of memory configuration that every row must meet
struct kind_set {
  std::vector<std::string> names;
  void add(const std::string& name) {
    if (std::find(names.begin(), names.end(), name) == names.end()) names.push_back(name);
  }
  bool has(const std::string& name) const {
    return std::find(names.begin(), names.end(), name) != names.end();
  }
};

kind_set kinds_of(const hb_mem_cfg& cfg) {
  kind_set kinds;
  kinds.add("cmux" + std::to_string(cfg.cmux));
  kinds.add("twist" + std::to_string(cfg.twist));
  kinds.add("layout" + std::to_string(cfg.layout));
  kinds.add("latency" + std::to_string(cfg.rlat));
  kinds.add("stages" + std::to_string(cfg.stages));
  kinds.add((cfg.depth & (cfg.depth - 1)) ? "depth_not_power_of_two" : "depth_power_of_two");
  bool scrambled = false;
  for (int k = 0; k < cfg.aw; k++) scrambled |= cfg.perm[k] != k || cfg.inv[k] != 0;
  kinds.add(scrambled ? "scrambled" : "unscrambled");
  return kinds;
}

const char* required_kinds[] = {"cmux1",    "cmux2",   "cmux4",   "cmux8",
                                "cmux16",   "twist0",  "twist1",  "twist2",
                                "layout0",  "layout1", "latency1", "latency2",
                                "stages0",  "stages1", "stages2", "depth_not_power_of_two",
                                "depth_power_of_two", "scrambled", "unscrambled"};

struct tally {
  int injections = 0;
  int detected = 0;
  int missed = 0;
  int disagreements = 0;
  int timing = 0;
};

// The model holds the same program store and parameters as the block
class campaign {
 public:
  explicit campaign(hb_tb_env& environment)
      : env(environment), model(env.build, env.mems, env.nmem) {}

  bool write_param(int entry, uint32_t value) {
    bool refused = env.apb->write(hb_reg::param + 4 * entry, value);
    model.param_write(entry, value);
    return env.check(!refused, "PARAM[%d] write refused", entry);
  }

  bool load(const std::vector<uint64_t>& program) {
    bool refused = false;
    for (size_t k = 0; k < program.size(); k++) {
      refused |= env.apb->write(hb_reg::prog + 8 * static_cast<uint32_t>(k),
                                static_cast<uint32_t>(program[k]));
      refused |= env.apb->write(hb_reg::prog + 8 * static_cast<uint32_t>(k) + 4,
                                static_cast<uint32_t>(program[k] >> 32));
      model.prog_write(static_cast<int>(k), program[k]);
    }
    return env.check(!refused, "program store write refused");
  }

  hb_run_cfg run_cfg(int alg, uint32_t mem_en) const {
    hb_run_cfg cfg;
    cfg.alg = alg;
    cfg.mem_en = mem_en & hb_reg::mem_mask(env.nmem);
    cfg.group_en = groups_of(env, cfg.mem_en);
    cfg.budget = 0xFFFF;
    return cfg;
  }

  // Issue slots of the slowest lane per element, pauses and the element overhead
  uint64_t estimate(const hb_run_cfg& cfg, uint64_t* executed) const {
    uint32_t skip = 0;
    uint64_t cycles = 0;
    uint64_t steps_seen = 0;
    for (const auto& session : model.sessions(cfg, skip)) {
      std::vector<hb_step> steps;
      int error_element = 0;
      model.schedule(cfg.alg, cfg.ustart, model.bounds(session), steps, error_element);
      for (const hb_step& step : steps) {
        uint64_t longest = 0;
        for (int mem : session) longest = std::max(longest, model.step_slots(mem, step));
        cycles += longest + step.pause + element_overhead;
      }
      steps_seen += steps.size();
    }
    if (executed) *executed = steps_seen;
    return cycles;
  }

  // With element_gap set, every element takes that many cycles more than its slots, which
  // bounds the block's barrier and pipeline cycles from above for retention faults
  hb_run_result predict(const hb_run_cfg& cfg, uint64_t element_gap) {
    std::vector<hb_mem_model> copies;
    copies.reserve(env.nmem);
    for (int i = 0; i < env.nmem; i++) {
      const hb_mem_model* snapshot = env.srams[i]->snapshot();
      copies.push_back(snapshot ? *snapshot : env.srams[i]->mem);
      if (!snapshot && (cfg.mem_en >> i & 1))
        env.error("mem %d is tested but its window never opened", i);
    }
    std::vector<hb_mem_model*> pointers;
    for (auto& copy : copies) pointers.push_back(&copy);
    hb_run_cfg timed = cfg;
    timed.element_gap = element_gap;
    hb_run_result result = model.run(timed, pointers);
    if (result.unmodeled)
      env.error("the reference model cannot predict this run: %s", result.note.c_str());
    return result;
  }

  // Runs cfg and reads MEM_FAIL and every tested MEM_STAT. Returns false when the run
  // did not complete.
  bool run(const hb_run_cfg& cfg, uint32_t& fail, std::vector<uint32_t>& counts,
           hb_run_result& fast, hb_run_result& slow) {
    if (!start_run(env, cfg, false)) {
      env.error("ALG %d: CMD.START refused", cfg.alg);
      return false;
    }
    uint64_t executed = 0;
    uint64_t bound = estimate(cfg, &executed) * 5 / 4 + 4000;
    if (!wait_run_done(env, bound)) return false;
    uint32_t status = env.apb->read(hb_reg::status);
    uint32_t err = env.apb->read(hb_reg::err);
    env.check(!(status & hb_reg::st_aborted), "ALG %d: STATUS.ABORTED set", cfg.alg);
    env.check(err == 0, "ALG %d: ERR 0x%03x after the run", cfg.alg, err);
    uint32_t done = env.apb->read(hb_reg::mem_done);
    env.check(done == cfg.mem_en, "ALG %d: MEM_DONE 0x%08x, 0x%08x expected", cfg.alg, done,
              cfg.mem_en);
    fail = env.apb->read(hb_reg::mem_fail);
    counts.assign(env.nmem, 0);
    for (int i = 0; i < env.nmem; i++)
      if (cfg.mem_en >> i & 1) counts[i] = env.apb->read(hb_reg::mem_stat + 4 * i) & 0xFFFF;
    fast = predict(cfg, 0);
    slow = predict(cfg, element_overhead);
    bool pass = (status & hb_reg::st_pass) != 0;
    env.check(pass == (fail == 0), "ALG %d: STATUS.PASS %d with MEM_FAIL 0x%08x", cfg.alg, pass,
              fail);
    return true;
  }

  hb_tb_env& env;
  hb_ref_model model;
};

// Memories of the mask, or every memory up to max_depth words when the mask is zero
std::vector<int> chosen_memories(hb_tb_env& env, uint32_t mask, int max_depth) {
  std::vector<int> chosen;
  for (int i = 0; i < env.nmem; i++)
    if (mask ? (mask >> i & 1) : env.mems[i].depth <= max_depth) chosen.push_back(i);
  return chosen;
}

std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> parts;
  size_t start = 0;
  while (start <= text.size()) {
    size_t comma = text.find(',', start);
    if (comma == std::string::npos) comma = text.size();
    if (comma > start) parts.push_back(text.substr(start, comma - start));
    start = comma + 1;
  }
  return parts;
}

}  // namespace

// One algorithm (+row=name) against every fault class, one fault per memory and run
HB_TB_TEST(alg_campaign) {
  env.watchdog_cycles = 400000000;
  std::string row_name = env.plusarg("row", "");
  const campaign_row* row = nullptr;
  for (const auto& candidate : rows)
    if (row_name == candidate.name) row = &candidate;
  if (!row) {
    env.error("+row=%s names no campaign row", row_name.c_str());
    return;
  }
  int rounds = static_cast<int>(env.plusarg_int("rounds", 1));
  uint32_t mem_mask = static_cast<uint32_t>(env.plusarg_int("mems", 0));
  int max_depth = static_cast<int>(env.plusarg_int("max_depth", 1024));
  uint32_t hammer = static_cast<uint32_t>(env.plusarg_int("hammer", 8));
  std::vector<std::string> waived = split(env.plusarg("waive", ""));
  if (!env.power_up(false)) return;
  for (auto& master : env.masters) master->access_percent = 10;

  // Memories, and the configuration kinds that the memories of the claimed classes cover
  std::vector<int> chosen = chosen_memories(env, mem_mask, max_depth);
  uint32_t mask = 0;
  for (int i : chosen) mask |= 1u << i;
  uint32_t cover = static_cast<uint32_t>(env.plusarg_int("cover", mask)) & mask;
  kind_set covered;
  for (int i : chosen)
    if (cover >> i & 1)
      for (const auto& name : kinds_of(env.mems[i]).names) covered.add(name);
  for (const char* name : required_kinds) {
    bool waive = std::find(waived.begin(), waived.end(), name) != waived.end();
    if (waive) {
      env.info("kind %s waived on this build", name);
      continue;
    }
    env.check(covered.has(name), "no cover memory has kind %s", name);
  }
  int deepest = 0;
  for (int i : chosen) deepest = std::max(deepest, env.mems[i].depth);

  // Retention time and pause, four times the deepest memory. Built-ins with long elements
  // and the disturb test have longer gaps between a write and a read of a cell, so some
  // of their retention faults fail and some of those depend on the block's extra cycles.
  uint64_t retention = 4ull * static_cast<uint64_t>(deepest);
  hb_class_limits limits;
  limits.disturb_limit = hammer;
  limits.retention_time = retention;

  campaign run(env);
  if (!run.write_param(hammer_entry, hammer)) return;
  if (!run.write_param(pause_entry, static_cast<uint32_t>(retention))) return;
  if (row->alg == HB_ALG_USER && !run.load(user_program(row->program))) return;
  if (!hb_ref_model::runnable(row->alg)) {
    env.error("%s: ALG %d has no program in the reference model, so nothing can run",
              row->name, row->alg);
    return;
  }
  env.info("%s: ALG %d on %zu memories (mask 0x%08x, claimed classes on 0x%08x, up to %d "
           "words), %d rounds per class, hammer %u, retention time and pause %llu cycles",
           row->name, row->alg, chosen.size(), mask, cover, deepest, rounds, hammer,
           static_cast<unsigned long long>(retention));

  // Plan of runs. A claimed class takes rounds runs with a fault in every cover memory, and
  // a class of the two-port memories port_rounds runs with a fault in each of them. The
  // unclaimed classes, each on spread memories per round, fill the other memories of those
  // runs and then runs of their own, the port classes on port_spread memories. A memory
  // takes the first open slot that it can hold.
  int n = static_cast<int>(chosen.size());
  int spread = std::min(n, static_cast<int>(env.plusarg_int("spread", n)));
  int port_rounds = static_cast<int>(env.plusarg_int("port_rounds", rounds));
  int port_spread = std::min(n, static_cast<int>(env.plusarg_int("port_spread", spread)));
  uint32_t two_port = 0;
  for (int i : chosen)
    if (env.mems[i].ports == 2) two_port |= 1u << i;
  std::vector<int> slots;
  for (int c = 0; c < HB_FAULT_CLASSES; c++)
    if (!(row->claimed >> c & 1) && !(claimed_only >> c & 1) && (!port_class(c) || two_port))
      for (int k = 0; k < (port_class(c) ? port_spread : spread) * rounds; k++) slots.push_back(c);
  std::vector<bool> placed(slots.size(), false);
  size_t open_slots = slots.size();
  auto take_slot = [&](int mem) {
    for (size_t k = 0; k < slots.size(); k++) {
      if (placed[k] || (port_class(slots[k]) && env.mems[mem].ports != 2)) continue;
      placed[k] = true;
      open_slots--;
      return slots[k];
    }
    return -1;
  };
  std::vector<std::vector<int>> plan;
  for (int c = 0; c < HB_FAULT_CLASSES; c++) {
    if (!(row->claimed >> c & 1)) continue;
    uint32_t holders = port_class(c) ? two_port : cover;
    if (!env.check(holders != 0, "%s claims %s, which no campaign memory can hold", row->name,
                   hb_fault_class_name(static_cast<hb_fault_class>(c))))
      continue;
    for (int round = 0; round < (port_class(c) ? port_rounds : rounds); round++) {
      std::vector<int> classes(n, c);
      for (int k = 0; k < n; k++)
        if (!(holders >> chosen[k] & 1)) classes[k] = take_slot(chosen[k]);
      plan.push_back(classes);
    }
  }
  while (open_slots > 0) {
    std::vector<int> classes(n, -1);
    for (int k = 0; k < n; k++) classes[k] = take_slot(chosen[k]);
    plan.push_back(classes);
  }
  env.info("%s: %zu runs, unclaimed classes on %d memories per round, two-port memories 0x%08x",
           row->name, plan.size(), spread, two_port);

  // Memory k of n takes entries k, n+k, 2n+k ... of its own list of a class, so the
  // memories of one run start on different corners and variants
  std::vector<std::vector<std::vector<hb_fault>>> lists(
      HB_FAULT_CLASSES, std::vector<std::vector<hb_fault>>(env.nmem));
  std::vector<std::vector<int>> used(HB_FAULT_CLASSES, std::vector<int>(env.nmem, 0));
  for (int c = 0; c < HB_FAULT_CLASSES; c++)
    for (int i : chosen)
      if (!port_class(c) || env.mems[i].ports == 2)
        lists[c][i] = hb_class_faults(env.mems[i], static_cast<hb_fault_class>(c), env.seed_name,
                                      (port_class(c) ? std::max(rounds, port_rounds) : rounds) * n,
                                      limits);

  std::vector<tally> totals(HB_FAULT_CLASSES);
  for (size_t r = 0; r < plan.size(); r++) {
    clear_faults(env);
    uint32_t injected = 0;
    std::vector<hb_fault> current(env.nmem);
    std::vector<int> class_of(env.nmem, -1);
    for (int k = 0; k < n; k++) {
      int c = plan[r][k];
      int i = chosen[k];
      if (c < 0 || lists[c][i].empty()) continue;
      size_t entry = static_cast<size_t>(used[c][i]++ * n + k) % lists[c][i].size();
      current[i] = lists[c][i][entry];
      class_of[i] = c;
      env.srams[i]->mem.inject(current[i]);
      injected |= 1u << i;
    }
    if (!injected) continue;
    hb_run_cfg cfg = run.run_cfg(row->alg, injected);
    uint32_t fail = 0;
    std::vector<uint32_t> counts;
    hb_run_result fast;
    hb_run_result slow;
    if (!run.run(cfg, fail, counts, fast, slow)) {
      env.error("%s run %zu: the run did not complete", row->name, r);
      clear_faults(env);
      return;
    }

    for (int i : chosen) {
      if (!(injected >> i & 1)) continue;
      const hb_fault& fault = current[i];
      int c = class_of[i];
      bool claimed = row->claimed >> c & 1;
      tally& sum = totals[c];
      sum.injections++;
      bool seen = fail >> i & 1;
      uint32_t count = counts[i];
      uint32_t fast_count = std::min(fast.mems[i].count, HB_FAIL_COUNT_MAX);
      uint32_t slow_count = std::min(slow.mems[i].count, HB_FAIL_COUNT_MAX);
      bool timing = fast_count != slow_count || fast.mems[i].fail != slow.mems[i].fail;
      bool agree;
      if (timing) {
        sum.timing++;
        agree = count >= std::min(fast_count, slow_count) &&
                count <= std::max(fast_count, slow_count) &&
                (seen == fast.mems[i].fail || seen == slow.mems[i].fail);
      } else {
        agree = seen == fast.mems[i].fail && count == fast_count;
      }
      if (seen) sum.detected++;
      if (!agree) {
        sum.disagreements++;
        env.error("%s: mem %d with %s: FAIL %d COUNT %u, model FAIL %d COUNT %u%s", row->name, i,
                  fault.label.c_str(), seen, count, fast.mems[i].fail, fast_count,
                  timing ? " (timing dependent)" : "");
      }
      if (claimed && !seen) {
        sum.missed++;
        env.error("%s: mem %d missed %s, a fault of a claimed class", row->name, i,
                  fault.label.c_str());
      }
      if (claimed && !fast.mems[i].fail)
        env.error("%s: the model misses %s on mem %d, a fault of a claimed class", row->name,
                  fault.label.c_str(), i);
    }
  }
  clear_faults(env);

  int injections = 0;
  for (int c = 0; c < HB_FAULT_CLASSES; c++) {
    const tally& sum = totals[c];
    injections += sum.injections;
    if ((claimed_only >> c & 1) && !(row->claimed >> c & 1)) continue;
    std::printf("INFO  campaign %s ALG %d class %-24s %-9s %4d injections ran, %4d detected, "
                "%d claimed missed, %d disagreements, %d timing dependent\n",
                row->name, row->alg, hb_fault_class_name(static_cast<hb_fault_class>(c)),
                (row->claimed >> c & 1) ? "claimed" : "unclaimed", sum.injections, sum.detected,
                sum.missed, sum.disagreements, sum.timing);
  }
  env.check(injections > 0, "the campaign ran no injection");
}

// The disturb test on each group's memory with the fewest and the one with the most rows
HB_TB_TEST(dr4_disturb) {
  env.watchdog_cycles = 100000000;
  uint32_t hammer = static_cast<uint32_t>(env.plusarg_int("hammer", 16));
  int max_depth = static_cast<int>(env.plusarg_int("max_depth", 2048));
  uint32_t groups = static_cast<uint32_t>(env.plusarg_int("groups", 0xFFFFFFFFu));
  if (!env.power_up(false)) return;
  for (auto& master : env.masters) master->access_percent = 10;

  // Pairs per group, fewest and most rows among memories up to max_depth words
  uint32_t mask = 0;
  for (int group = 0; group < env.build.ngrp; group++) {
    if (!(groups >> group & 1)) continue;
    int fewest = -1;
    int most = -1;
    for (int i = 0; i < env.nmem; i++) {
      if (env.mems[i].group != group || env.mems[i].depth > max_depth) continue;
      if (fewest < 0 || env.mems[i].rows < env.mems[fewest].rows) fewest = i;
      if (most < 0 || env.mems[i].rows > env.mems[most].rows) most = i;
    }
    if (fewest < 0 || most == fewest) continue;
    mask |= 1u << fewest | 1u << most;
    env.info("group %d: mem %d with %d rows and mem %d with %d rows", group, fewest,
             env.mems[fewest].rows, most, env.mems[most].rows);
  }
  if (!env.check(mask != 0, "no group holds two memories of different row counts")) return;

  campaign run(env);
  if (!run.write_param(hammer_entry, hammer)) return;

  // Disturb faults on the last rows, hammered from the row above and from the last row
  const uint64_t counts[3] = {1, hammer, hammer + 2};
  clear_faults(env);
  int injected = 0;
  for (int i = 0; i < env.nmem; i++) {
    if (!(mask >> i & 1)) continue;
    const hb_mem_cfg& cfg = env.mems[i];
    int last = cfg.rows - 1;
    int cols = cfg.width * cfg.cmux;
    for (int k = 0; k < 3; k++) {
      hb_fault fault;
      fault.kind = hb_fault_kind::disturb;
      fault.victim = {k == 1 ? last - 1 : last, (k * cols) / 3};
      fault.aggressor = {k == 1 ? last : last - 1, 0};
      fault.count = counts[k];
      char text[80];
      std::snprintf(text, sizeof text, "disturb k%llu r%d c%d by r%d",
                    static_cast<unsigned long long>(fault.count), fault.victim.row,
                    fault.victim.col, fault.aggressor.row);
      fault.label = text;
      env.srams[i]->mem.inject(fault);
      env.info("mem %d: %s", i, text);
      injected++;
    }
  }

  std::vector<uint64_t> reads;
  std::vector<uint64_t> writes;
  for (auto& sram : env.srams) {
    reads.push_back(sram->test_reads);
    writes.push_back(sram->test_writes);
  }
  hb_run_cfg cfg = run.run_cfg(HB_ALG_DISTURB, mask);
  uint32_t fail = 0;
  std::vector<uint32_t> fail_counts;
  hb_run_result fast;
  hb_run_result slow;
  if (!run.run(cfg, fail, fail_counts, fast, slow)) {
    clear_faults(env);
    return;
  }
  env.check(fast.sessions.size() == static_cast<size_t>(__builtin_popcount(groups_of(env, mask))),
            "the model packs %zu sessions, one per group expected", fast.sessions.size());

  // Every fault of the last rows is found, with the model's count and the model's accesses
  for (int i = 0; i < env.nmem; i++) {
    if (!(mask >> i & 1)) continue;
    uint32_t count = std::min(fast.mems[i].count, HB_FAIL_COUNT_MAX);
    env.check((fail >> i & 1) && fast.mems[i].fail, "mem %d: MEM_FAIL %d, model %d, both set "
              "expected", i, fail >> i & 1, fast.mems[i].fail);
    env.check(fail_counts[i] == count, "mem %d: MEM_STAT.COUNT %u, model %u", i, fail_counts[i],
              count);
    uint64_t model_reads = 0;
    uint64_t model_writes = 0;
    hb_bounds session = run.model.bounds(fast.sessions[fast.mems[i].session]);
    for (const hb_op& op : run.model.op_stream(i, HB_ALG_DISTURB, 0, session)) {
      if (op.kind == hb_op_kind::write)
        model_writes++;
      else
        model_reads++;
      if (op.kind == hb_op_kind::rwc) model_writes++;
    }
    uint64_t seen_reads = env.srams[i]->test_reads - reads[i];
    uint64_t seen_writes = env.srams[i]->test_writes - writes[i];
    env.check(seen_reads == model_reads && seen_writes == model_writes,
              "mem %d (%d rows): %llu reads and %llu writes, the model issues %llu and %llu", i,
              env.mems[i].rows, static_cast<unsigned long long>(seen_reads),
              static_cast<unsigned long long>(seen_writes),
              static_cast<unsigned long long>(model_reads),
              static_cast<unsigned long long>(model_writes));
    env.info("mem %d (%d rows): COUNT %u, model %u, %llu reads and %llu writes", i,
             env.mems[i].rows, fail_counts[i], count, static_cast<unsigned long long>(seen_reads),
             static_cast<unsigned long long>(seen_writes));
  }
  for (int i = 0; i < env.nmem; i++)
    if (!(mask >> i & 1))
      env.check(env.srams[i]->test_reads == reads[i] && env.srams[i]->test_writes == writes[i],
                "mem %d is outside the run but saw test accesses", i);
  clear_faults(env);
  std::printf("INFO  dr4 disturb: %d faults on %d memories, hammer %u\n", injected,
              __builtin_popcount(mask), hammer);
}
