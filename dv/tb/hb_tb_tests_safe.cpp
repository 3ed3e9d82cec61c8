// In-field tests against the in-field reference model
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "hb_safe_model.h"
#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_fuse.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tap.h"
#include "hb_tb_tests.h"

namespace {

constexpr uint32_t err_gnt = 1u << 3;
constexpr uint32_t err_safe = 1u << 9;
constexpr uint32_t irq_safe = 1u << 2;
constexpr uint32_t ctrl_en = 1u << 0;
constexpr uint32_t ctrl_selfcheck = 1u << 1;
constexpr int ctrl_bit_lsb = 8;
constexpr uint32_t status_active = 1u << 16;
constexpr int owner_infield = 3;

int owner_of(uint32_t status) { return (status >> hb_reg::st_owner_lsb) & 3; }
int last_of(uint32_t safe_status) { return safe_status & 0x1F; }
int code_of(uint32_t safe_status) { return (safe_status >> 8) & 0xF; }
int amem_of(uint32_t safe_status) { return (safe_status >> 24) & 0x1F; }

std::shared_ptr<hb_mem_model> copy_of(const hb_mem_model& mem) {
  return std::make_shared<hb_mem_model>(mem);
}

// One request of a memory as seen at its pins. Edges count clk rising edges: grant is the
// edge that sampled the fresh grant with the request high, release the first edge that
// sampled the grant low inside the window, and fall the edge after which the request is low.
struct window_record {
  int mem = -1;
  bool granted = false;
  uint64_t rise = 0;
  uint64_t grant = 0;
  uint64_t release = 0;
  uint64_t fall = 0;
  bool intact = false;
  bool reset_cut = false;
  size_t rise_op = 0;
  size_t first_op = 0;
  size_t end_op = 0;
  std::shared_ptr<hb_mem_model> before;
  std::shared_ptr<hb_mem_model> after;
};

// A fault that appears before operation `op` of the window, built from the memory as it is
// then, so the testbench and the model make the same fault
struct timed_fault {
  uint64_t op = 0;
  std::function<hb_fault(const hb_mem_model&)> make;
};

struct window_plan {
  bool selfcheck = true;
  int bit = 0;
  std::vector<timed_fault> faults;
  // Test read number of the window (1 is the first) whose data is corrupted, 0 none
  uint64_t corrupt_read = 0;
  hb_word corrupt_bits;
  // Release once this many operations of the window have reached the memory, -1 never
  int64_t release_op = -1;
};

class safe_watch {
 public:
  safe_watch(hb_tb_env& env, uint32_t safe_mask) : mask(safe_mask), env_(env), state_(env.nmem) {
    for (auto& sram : env.srams) sram->trace_ops = true;
    env.before_clk.push_back([this] { edge(); });
  }

  // Requests of a memory outside SAFE_MASK are errors unless a run may be under way
  uint32_t mask;
  bool run_allowed = false;
  std::vector<window_record> windows;
  std::vector<window_plan> plans;

  void plan(int mem, const window_plan& plan) {
    if (plans.empty()) plans.resize(env_.nmem);
    plans[mem] = plan;
    armed_[mem] = true;
  }
  void clear_plan(int mem) { armed_.erase(mem); }
  bool open(int mem) const { return state_[mem].req; }
  const window_record& current(int mem) const { return state_[mem].record; }
  uint64_t requests(int mem) const { return state_[mem].requests; }
  void forget_ops() {
    for (auto& sram : env_.srams)
      if (!sram->ops.empty() && !any_open()) sram->ops.clear();
  }
  bool any_open() const {
    for (const auto& state : state_)
      if (state.req) return true;
    return false;
  }

  // A BIST reset ends every window at once
  void cut_by_reset() {
    for (int m = 0; m < env_.nmem; m++) {
      per_mem& state = state_[m];
      if (!state.req) continue;
      state.record.reset_cut = true;
      state.record.fall = env_.clk_cycles;
      state.record.intact = get_bit(env_.top->own_intact, m);
      state.record.end_op = env_.srams[m]->ops.size();
      windows.push_back(state.record);
      state.req = false;
    }
  }

 private:
  struct per_mem {
    bool req = false;
    bool gnt = false;
    bool low_seen = false;
    uint64_t requests = 0;
    window_record record;
    bool corrupt_armed = false;
  };

  void edge() {
    const Vhb_top& top = *env_.top;
    uint64_t edge = env_.clk_cycles + 1;
    if (!env_.rst_n()) return;
    for (int m = 0; m < env_.nmem; m++) {
      per_mem& state = state_[m];
      hb_tb_sram& sram = *env_.srams[m];
      bool req = get_bit(top.own_req, m);
      bool gnt = get_bit(top.own_gnt, m);
      if (req && !state.req) {
        state.requests++;
        if (state.gnt)
          env_.error("mem %d own_req rose after an edge that sampled own_gnt high", m);
        if (!run_allowed && !((mask >> m) & 1) && env_.ready_seen)
          env_.error("mem %d own_req rose although the memory is not in SAFE_MASK 0x%08x", m,
                     mask);
        if (!run_allowed)
          for (int other = 0; other < env_.nmem; other++)
            if (other != m && state_[other].req)
              env_.error("mem %d own_req rose while mem %d is still requested by the in-field "
                         "manager", m, other);
        state.record = window_record();
        state.record.mem = m;
        state.record.rise = edge - 1;
        state.record.rise_op = sram.ops.size();
        state.low_seen = !gnt;
        state.corrupt_armed = false;
      }
      if (req) {
        window_record& record = state.record;
        if (!gnt) state.low_seen = true;
        if (gnt && state.low_seen && !record.granted) {
          record.granted = true;
          record.grant = edge;
          record.first_op = sram.ops.size();
          record.before = copy_of(sram.mem);
          if (armed_.count(m) && plans[m].corrupt_read) {
            sram.corrupt_read = sram.test_reads + plans[m].corrupt_read;
            sram.corrupt_count = 1;
            sram.corrupt_bits = plans[m].corrupt_bits;
            state.corrupt_armed = true;
          }
        } else if (record.granted && !gnt && !record.release) {
          record.release = edge;
        }

        // Faults that appear inside the window
        if (record.granted && armed_.count(m)) {
          uint64_t done = sram.ops.size() - record.first_op;
          for (const timed_fault& fault : plans[m].faults)
            if (fault.op == done && injected_.insert({m, fault.op}).second)
              sram.mem.inject(fault.make(sram.mem));
        }
      }
      if (!req && state.req) {
        window_record& record = state.record;
        record.fall = edge - 1;
        record.intact = get_bit(top.own_intact, m);
        record.end_op = sram.ops.size();
        if (record.granted) record.after = copy_of(sram.mem);
        windows.push_back(record);
        injected_.clear();
        if (state.corrupt_armed) sram.corrupt_read = 0;
      }
      state.req = req;
      state.gnt = gnt;
    }
  }

  hb_tb_env& env_;
  std::vector<per_mem> state_;
  std::map<int, bool> armed_;
  std::set<std::pair<int, uint64_t>> injected_;
};

// Release when the window has seen `ops` operations of the block
void release_at(hb_tb_env& env, safe_watch& watch, int mem, int64_t ops) {
  hb_tb_master& master = *env.masters[mem];
  if (ops < 0) {
    master.release_when = nullptr;
    return;
  }
  master.release_when = [&env, &watch, mem, ops] {
    const window_record& record = watch.current(mem);
    return watch.open(mem) && record.granted &&
           static_cast<int64_t>(env.srams[mem]->ops.size() - record.first_op) >= ops;
  };
}

// Compares two memories word by word, returns the number of differing words
int compare_contents(hb_tb_env& env, const hb_mem_model& seen, const hb_mem_model& expected,
                     const char* label, const char* what) {
  hb_mem_model left = seen;
  hb_mem_model right = expected;
  int depth = left.cfg().depth;
  int width = left.cfg().width;
  int bad = 0;
  for (int addr = 0; addr < depth; addr++) {
    hb_word a = left.read(addr);
    hb_word b = right.read(addr);
    if (a != b) {
      if (bad < 3)
        env.error("%s: address %d holds %s after the window, %s %s", label, addr,
                  a.hex(width).c_str(), what, b.hex(width).c_str());
      bad++;
    }
  }
  if (bad > 3) env.error("%s: %d words differ from %s in all", label, bad, what);
  return bad;
}

struct window_check {
  bool ran = false;
  hb_safe_result expected;
  hb_safe_stop stop;
  uint64_t window_cycles = 0;
  uint64_t release_cycles = 0;
  uint64_t restored = 0;
  bool released = false;
};

// Matches the operations of one window with the model's stream, finds where an early
// release stopped it, checks the restore and the contents, and predicts the outcome
window_check check_window(hb_tb_env& env, const window_record& record, const window_plan& plan,
                          const char* label) {
  window_check out;
  int m = record.mem;
  const hb_mem_cfg& cfg = env.mems[m];
  hb_safe_model model(cfg);
  const auto& ops = env.srams[m]->ops;
  hb_word ones = hb_word::ones(cfg.width);
  if (!record.granted) {
    env.check(record.end_op == record.rise_op, "%s: %zu test accesses without a grant", label,
              record.end_op - record.rise_op);
    return out;
  }
  if (record.end_op > ops.size() || record.first_op > record.end_op) {
    env.error("%s: the operation trace of the window is incomplete", label);
    return out;
  }
  out.ran = true;
  env.check(record.first_op == record.rise_op,
            "%s: %zu test accesses between the request and the grant", label,
            record.first_op - record.rise_op);
  for (size_t k = record.first_op; k < record.end_op; k++) {
    if (ops[k].edge < record.grant + 2 || ops[k].edge > record.fall) {
      env.error("%s: test access at edge %llu outside the window (grant sampled at %llu, "
                "request low after %llu)", label, static_cast<unsigned long long>(ops[k].edge),
                static_cast<unsigned long long>(record.grant),
                static_cast<unsigned long long>(record.fall));
      break;
    }
  }

  // Longest prefix that follows the undisturbed stream
  std::vector<hb_safe_op> stream = model.stream(plan.selfcheck);
  size_t seen = record.end_op - record.first_op;
  size_t matched = 0;
  int bad_writes = 0;
  while (matched < seen && matched < stream.size()) {
    const auto& op = ops[record.first_op + matched];
    const hb_safe_op& want = stream[matched];
    if (op.write != want.write || op.addr != want.addr) break;
    if (op.write) {
      const auto& read = ops[record.first_op + matched - 1];
      if ((op.mask & ones) != ones || (op.data & ones) != (~read.data & ones)) {
        if (bad_writes++ < 3)
          env.error("%s: complement-write of address %u in element %d wrote %s under mask %s "
                    "after reading %s", label, op.addr, want.element, op.data.hex(cfg.width).c_str(),
                    op.mask.hex(cfg.width).c_str(), read.data.hex(cfg.width).c_str());
      }
    }
    matched++;
  }

  out.released = record.release != 0;
  out.window_cycles = record.fall - record.grant;
  if (!out.released) {
    if (matched != stream.size() || seen != stream.size()) {
      const char* what = matched < seen ? "differs" : "ends";
      env.error("%s: operation %zu of %zu %s from the transparent March C- stream of %zu "
                "operations", label, matched, seen, what, stream.size());
      if (matched < seen && matched < stream.size())
        env.error("%s: expected %s of address %u (element %d, index %u), seen %s of address %u",
                  label, stream[matched].write ? "write" : "read", stream[matched].addr,
                  stream[matched].element, stream[matched].index,
                  ops[record.first_op + matched].write ? "write" : "read",
                  ops[record.first_op + matched].addr);
    }
  } else {
    // A read whose complement-write did not follow belongs to the restore
    if (matched > 0 && !stream[matched - 1].write &&
        hb_safe_model::writes_back(stream[matched - 1].element))
      matched--;
    if (matched == 0) {
      out.stop.element = plan.selfcheck ? HB_SAFE_SELFCHECK : 0;
      out.stop.done = 0;
    } else {
      const hb_safe_op& last = stream[matched - 1];
      out.stop.element = last.element;
      out.stop.done = last.index + 1;
    }

    // The rest restores exactly the complemented addresses
    std::vector<uint32_t> restore = model.restore_set(out.stop);
    std::map<uint32_t, std::pair<int, int>> counts;
    std::map<uint32_t, hb_word> last_read;
    for (uint32_t addr : restore) counts[addr] = {0, 0};
    int strays = 0;
    int bad = 0;
    for (size_t k = record.first_op + matched; k < record.end_op; k++) {
      const auto& op = ops[k];
      auto found = counts.find(op.addr);
      if (found == counts.end()) {
        if (strays++ < 3)
          env.error("%s: %s of address %u after the stop (element %d, %u done) is outside the "
                    "restore set of %zu addresses", label, op.write ? "write" : "read", op.addr,
                    out.stop.element, out.stop.done, restore.size());
        continue;
      }
      if (!op.write) {
        found->second.first++;
        last_read[op.addr] = op.data;
        continue;
      }
      found->second.second++;
      bool ok = found->second.first > 0 && found->second.second == 1 &&
                (op.mask & ones) == ones &&
                (op.data & ones) == (~last_read[op.addr] & ones);
      if (!ok && bad++ < 3)
        env.error("%s: restore write %d of address %u after %d reads wrote %s, complement of %s "
                  "expected", label, found->second.second, op.addr, found->second.first,
                  op.data.hex(cfg.width).c_str(), last_read[op.addr].hex(cfg.width).c_str());
    }
    int missing = 0;
    for (const auto& entry : counts)
      if (entry.second.second != 1) missing++;
    env.check(missing == 0, "%s: %d of %zu addresses of the restore set (stop in element %d after "
              "%u addresses) were not written back exactly once", label, missing, restore.size(),
              out.stop.element, out.stop.done);

    // Progress of elements 2 and 4 after the grant fell can be restore writes in the
    // element's own order, so those writes count as restored addresses for the time bound
    uint64_t absorbed = 0;
    for (size_t k = record.first_op; k < record.first_op + matched; k++)
      if (ops[k].write && ops[k].edge > record.release &&
          hb_safe_model::inverted(stream[k - record.first_op].element))
        absorbed++;
    out.restored = restore.size() + absorbed;
    out.release_cycles = record.fall - record.release;
  }

  // Outcome and contents from the model, run on the memory as the grant found it
  hb_mem_model replay = *record.before;
  hb_safe_hooks hooks;
  uint64_t position = 0;
  uint64_t reads = 0;
  hooks.before = [&](const hb_safe_op&, hb_mem_model& mem) {
    for (const timed_fault& fault : plan.faults)
      if (fault.op == position) mem.inject(fault.make(mem));
    position++;
  };
  hooks.read = [&](const hb_safe_op&, hb_word& word) {
    if (plan.corrupt_read && ++reads == plan.corrupt_read) word = word ^ plan.corrupt_bits;
  };
  out.expected = model.run(replay, plan.selfcheck, plan.bit, out.released ? out.stop : hb_safe_stop(),
                           hooks);
  env.check(record.intact == out.expected.intact,
            "%s: own_intact %d with the falling request, model says %d (%d mismatches, "
            "self-check %s)", label, record.intact, out.expected.intact, out.expected.mismatches,
            out.expected.selfcheck_pass ? "passed" : "failed");
  if (plan.faults.empty() && record.after) {
    compare_contents(env, *record.after, *record.before, label, "the owner's word");
  } else if (!out.released && record.after) {
    compare_contents(env, *record.after, replay, label, "the model's word");
  }
  return out;
}

// Expected SAFE registers, kept up to date from the model
struct safe_expect {
  uint32_t err = 0;
  uint32_t failed = 0;
  uint32_t skipped = 0;
  int code = 0;
  int amem = 0;

  void take(const hb_safe_result& result, int mem) {
    err |= result.err;
    if (result.failed) failed |= 1u << mem;
    if (result.skipped) skipped |= 1u << mem;
    if (result.alarm) {
      code = result.code;
      amem = mem;
    }
  }
  void take(const window_check& check, int mem) { take(check.expected, mem); }
};

void compare_safe(hb_tb_env& env, const safe_expect& expect, const char* label) {
  uint32_t err = env.apb->read(hb_reg::err);
  uint32_t failed = env.apb->read(hb_reg::safe_failed);
  uint32_t skipped = env.apb->read(hb_reg::safe_skipped);
  uint32_t status = env.apb->read(hb_reg::safe_status);
  env.check(err == expect.err, "%s: ERR 0x%03x, expected 0x%03x", label, err, expect.err);
  env.check(failed == expect.failed, "%s: SAFE_FAILED 0x%08x, expected 0x%08x", label, failed,
            expect.failed);
  env.check(skipped == expect.skipped, "%s: SAFE_SKIPPED 0x%08x, expected 0x%08x", label, skipped,
            expect.skipped);
  env.check(code_of(status) == expect.code, "%s: SAFE_STATUS.CODE %d, expected %d", label,
            code_of(status), expect.code);
  if (expect.code)
    env.check(amem_of(status) == expect.amem, "%s: SAFE_STATUS.AMEM %d, expected %d (SAFE_STATUS "
              "0x%08x)", label, amem_of(status), expect.amem, status);
  env.check(!!env.top->alarm == !!(expect.err & err_safe), "%s: alarm %d with ERR.SAFE expected %d",
            label, env.top->alarm, !!(expect.err & err_safe));
}

// Registers that an in-field test must leave alone
struct run_state {
  std::vector<uint32_t> words;
  uint32_t status_bits = 0;
};

run_state read_run_state(hb_tb_env& env) {
  run_state state;
  for (uint32_t addr : {hb_reg::mem_done, hb_reg::mem_fail, hb_reg::mem_skip, hb_reg::mem_unrep,
                        hb_reg::mem_repaired, hb_reg::log_status})
    state.words.push_back(env.apb->read(addr));
  for (int i = 0; i < env.nmem; i++) state.words.push_back(env.apb->read(hb_reg::mem_stat + 4 * i));
  int spares = env.build.spare_rows + env.build.spare_cols;
  for (int i = 0; i < env.nmem; i++)
    for (int s = 0; s < spares; s++)
      state.words.push_back(env.apb->read(hb_reg::repair + 16 * i + 4 * s));
  state.status_bits = env.apb->read(hb_reg::status) &
                      (hb_reg::st_done | hb_reg::st_pass | hb_reg::st_aborted);
  return state;
}

void compare_run_state(hb_tb_env& env, const run_state& before, const char* label) {
  run_state now = read_run_state(env);
  int changed = 0;
  for (size_t k = 0; k < now.words.size(); k++)
    if (now.words[k] != before.words[k]) changed++;
  env.check(changed == 0, "%s: %d of MEM_DONE, MEM_FAIL, MEM_SKIP, MEM_UNREP, MEM_REPAIRED, "
            "LOG_STATUS, MEM_STAT and REPAIR words changed", label, changed);
  env.check(now.status_bits == before.status_bits,
            "%s: STATUS DONE, PASS and ABORTED 0x%x, 0x%x before", label, now.status_bits,
            before.status_bits);
}

void setup_safe(hb_tb_env& env, safe_watch& watch, uint32_t mask, uint32_t period,
                uint32_t grant_timeout) {
  watch.mask = mask;
  bool refused = false;
  refused |= env.apb->write(hb_reg::safe_period, period);
  refused |= env.apb->write(hb_reg::safe_mask, mask);
  refused |= env.apb->write(hb_reg::safe_gnt_to, grant_timeout);
  env.check(!refused, "a write to SAFE_PERIOD, SAFE_MASK or SAFE_GNT_TO was refused");
}

uint32_t ctrl_value(const window_plan& plan) {
  return ctrl_en | (plan.selfcheck ? ctrl_selfcheck : 0) |
         (static_cast<uint32_t>(plan.bit & 0x7F) << ctrl_bit_lsb);
}

uint64_t window_bound(hb_tb_env& env, int mem) {
  return 16ull * env.mems[mem].depth + 256;
}

// Turns the period on until the next test has claimed `mem`, then off again, and waits for
// the end of its window. Returns the index of the window record, or -1.
int one_test(hb_tb_env& env, safe_watch& watch, int mem, const window_plan& plan,
             const char* label, uint32_t extra_ctrl = 0) {
  size_t before = watch.windows.size();
  watch.plan(mem, plan);
  release_at(env, watch, mem, plan.release_op);
  env.check(!env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan) | extra_ctrl),
            "%s: SAFE_CTRL write refused", label);
  uint32_t period = env.apb->read(hb_reg::safe_period);
  bool requested = env.wait_for([&] { return watch.open(mem); }, period + 2000);
  env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan) & ~ctrl_en);
  if (!requested) {
    env.error("%s: no in-field request of mem %d within %u cycles of SAFE_CTRL.EN", label, mem,
              period + 2000);
    release_at(env, watch, mem, -1);
    return -1;
  }
  uint64_t bound = window_bound(env, mem) + env.apb->read(hb_reg::safe_gnt_to) + 4000;
  bool ended = env.wait_for([&] { return watch.windows.size() > before; }, bound);
  release_at(env, watch, mem, -1);
  watch.clear_plan(mem);
  if (!ended) {
    env.error("%s: the in-field window of mem %d did not end within %llu cycles", label, mem,
              static_cast<unsigned long long>(bound));
    return -1;
  }
  const window_record& record = watch.windows[before];
  env.check(record.mem == mem, "%s: the in-field test took mem %d, mem %d expected", label,
            record.mem, mem);
  return static_cast<int>(before);
}

// Memories of one read latency and pipeline depth, deepest first
int deepest(hb_tb_env& env, int rlat, int stages, int max_depth = 1 << 30) {
  int best = -1;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_cfg& cfg = env.mems[i];
    if (cfg.rlat != rlat || cfg.stages != stages || cfg.depth > max_depth) continue;
    if (best < 0 || cfg.depth > env.mems[best].depth) best = i;
  }
  return best;
}

std::vector<int> small_memories(hb_tb_env& env, int max_depth) {
  std::vector<int> list;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].depth <= max_depth) list.push_back(i);
  return list;
}

hb_safe_stop stop_of(int element, uint32_t done) {
  hb_safe_stop stop;
  stop.element = element;
  stop.done = done;
  return stop;
}

uint64_t model_restores(const hb_mem_cfg& cfg, const hb_safe_stop& stop) {
  return hb_safe_model(cfg).restore_set(stop).size();
}

// Operations of the window before the stop, so a release can be aimed at it
int64_t ops_before(hb_tb_env& env, int mem, bool selfcheck, const hb_safe_stop& stop) {
  return static_cast<int64_t>(hb_safe_model(env.mems[mem]).stream(selfcheck, stop).size());
}

}  // namespace

// Every memory in turn while the masters run on every other memory

HB_TB_TEST(safe_periodic) {
  env.watchdog_cycles = 3000000;
  if (!env.power_up(false)) return;
  // The large build simulates slowly, so its line leaves out the deepest memories
  int max_depth = static_cast<int>(env.plusarg_int("max_depth", 1 << 30));
  uint32_t mask = 0;
  for (int mem : small_memories(env, max_depth)) mask |= 1u << mem;
  safe_watch watch(env, mask);
  run_state idle_state = read_run_state(env);
  setup_safe(env, watch, mask, static_cast<uint32_t>(env.plusarg_int("period", 1500)), 0x1000);
  window_plan plan;
  plan.selfcheck = true;
  plan.bit = static_cast<int>(env.rng() % 80);
  env.check(!env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan)), "SAFE_CTRL write refused");

  int members = __builtin_popcount(mask);
  int tests = members + 1;
  int last = 0;
  bool first = true;
  int intact = 0;
  bool sampled_owner = false;
  for (int t = 0; t < tests; t++) {
    int expect_mem = hb_safe_next_memory(mask, last, first, env.nmem);
    size_t index = watch.windows.size();
    uint64_t bound = 1500 + 2000 + window_bound(env, expect_mem) + 0x1000;
    if (!env.wait_for([&] { return watch.windows.size() > index || watch.open(expect_mem); },
                      bound)) {
      env.error("test %d: no in-field request of mem %d", t, expect_mem);
      return;
    }

    // Engine ownership while the window runs
    if (!sampled_owner && watch.open(expect_mem)) {
      env.run_cycles(20);
      uint32_t status = env.apb->read(hb_reg::status);
      uint32_t safe_status = env.apb->read(hb_reg::safe_status);
      if (watch.open(expect_mem)) {
        sampled_owner = true;
        env.check(owner_of(status) == owner_infield && !(status & hb_reg::st_busy),
                  "STATUS 0x%08x during an in-field window, OWNER 3 and BUSY clear expected",
                  status);
        env.check((safe_status & status_active) && last_of(safe_status) == expect_mem,
                  "SAFE_STATUS 0x%08x during the window of mem %d, ACTIVE and LAST expected",
                  safe_status, expect_mem);
      }
    }
    if (!env.wait_for([&] { return watch.windows.size() > index; }, bound)) {
      env.error("test %d: the window of mem %d did not end", t, expect_mem);
      return;
    }
    window_record record = watch.windows[index];
    char label[96];
    std::snprintf(label, sizeof label, "test %d, mem %d", t, record.mem);
    env.check(record.mem == expect_mem, "%s: mem %d expected in turn after mem %d", label,
              expect_mem, last);
    window_check result = check_window(env, record, plan, label);
    env.check(record.intact, "%s: own_intact low after an undisturbed window", label);
    if (record.intact) intact++;
    env.check(result.window_cycles <= window_bound(env, record.mem),
              "%s: window of %llu cycles, bound %llu", label,
              static_cast<unsigned long long>(result.window_cycles),
              static_cast<unsigned long long>(window_bound(env, record.mem)));
    last = record.mem;
    first = false;

    // LAST moves on only when the next test has been claimed
    uint32_t safe_status = env.apb->read(hb_reg::safe_status);
    int next = hb_safe_next_memory(mask, last, false, env.nmem);
    int seen_last = last_of(safe_status);
    env.check(seen_last == last || ((safe_status & status_active) && seen_last == next),
              "%s: SAFE_STATUS 0x%08x after the window, LAST %d or (ACTIVE and %d) expected",
              label, safe_status, last, next);
    watch.windows[index].before.reset();
    watch.windows[index].after.reset();
    if (!watch.any_open()) watch.forget_ops();
  }
  env.apb->write(hb_reg::safe_ctrl, 0);
  env.wait_for([&] { return !watch.any_open(); }, 200000);

  safe_expect expect;
  compare_safe(env, expect, "after the rotation");
  compare_run_state(env, idle_state, "after the rotation");
  uint64_t checked = 0;
  uint64_t data_errors = 0;
  for (auto& master : env.masters) {
    checked += master->checked_reads;
    data_errors += master->data_errors;
  }
  env.check(data_errors == 0, "%llu functional reads returned wrong data",
            static_cast<unsigned long long>(data_errors));
  env.check(checked > 0, "the functional masters checked no read");
  env.info("periodic: %d of %d windows intact, %llu functional reads checked", intact, tests,
           static_cast<unsigned long long>(checked));
}

// Window and release figures on the deepest memories at read latency 2 and 1 with two
// pipeline stages

HB_TB_TEST(safe_targets) {
  env.watchdog_cycles = 3000000;
  if (!env.power_up(false)) return;
  safe_watch watch(env, 0);

  // One read latency with +rlat, both without
  int latency = static_cast<int>(env.plusarg_int("rlat", 0));
  env.check(latency >= 0 && latency <= 2, "+rlat=%d, 1 or 2 expected", latency);
  std::vector<int> chosen;
  int at_two = latency == 1 ? -1 : deepest(env, 2, 2);
  int at_one = latency == 2 ? -1 : deepest(env, 1, 2);
  if (at_two >= 0) chosen.push_back(at_two);
  if (at_one >= 0) chosen.push_back(at_one);
  if (latency != 1)
    env.check(at_two >= 0 && env.mems[at_two].depth == 8192,
              "no 8,192-word memory at read latency 2 with two stages in this build");
  if (latency != 2)
    env.check(at_one >= 0, "no memory at read latency 1 with two stages in this build");
  if (at_one >= 0 && env.mems[at_one].depth != 8192)
    env.info("target at read latency 1: this build has no 8,192-word memory with two stages, "
             "so mem %d (%d words) is measured against 16N+256 and 2N+64 of its own N", at_one,
             env.mems[at_one].depth);
  safe_expect expect;
  std::string part = env.plusarg("part", "all");
  bool whole = part == "all" || part == "window";
  bool releases = part == "all" || part == "release";
  env.check(whole || releases, "+part=%s, window, release or all expected", part.c_str());
  for (int mem : chosen) {
    const hb_mem_cfg& cfg = env.mems[mem];
    uint64_t n = static_cast<uint64_t>(cfg.depth);
    setup_safe(env, watch, 1u << mem, 300, 0x1000);
    window_plan plan;
    plan.selfcheck = true;
    plan.bit = static_cast<int>(env.rng() % cfg.width);
    char label[96];

    // Whole window
    std::snprintf(label, sizeof label, "window target, mem %d (L %d)", mem, cfg.rlat);
    int index = whole ? one_test(env, watch, mem, plan, label) : -1;
    if (index >= 0) {
      window_check check = check_window(env, watch.windows[index], plan, label);
      expect.take(check, mem);
      uint64_t bound = 16 * n + 256;
      std::printf("TARGET window: mem %d, %llu words, read latency %d, %d stages: %llu cycles "
                  "from the window flag to the falling request, bound 16N+256 = %llu\n",
                  mem, static_cast<unsigned long long>(n), cfg.rlat, cfg.stages,
                  static_cast<unsigned long long>(check.window_cycles),
                  static_cast<unsigned long long>(bound));
      env.check(check.window_cycles <= bound, "%s: %llu cycles above the bound %llu", label,
                static_cast<unsigned long long>(check.window_cycles),
                static_cast<unsigned long long>(bound));
      env.check(watch.windows[index].intact, "%s: own_intact low", label);
    }

    // Worst release points: at the element 1 to 2 boundary and early in element 2
    struct point {
      const char* name;
      hb_safe_stop stop;
    };
    std::vector<point> points = {{"element 1 to 2 boundary", stop_of(1, cfg.depth)},
                                 {"early in element 2", stop_of(2, 2)}};
    if (cfg.depth > 3000) points.push_back({"element 2 at address 3,000", stop_of(2, 3000)});
    if (!releases) points.clear();
    for (const point& at : points) {
      window_plan release = plan;
      release.release_op = ops_before(env, mem, plan.selfcheck, at.stop);
      std::snprintf(label, sizeof label, "release target, mem %d (L %d), %s", mem, cfg.rlat,
                    at.name);
      index = one_test(env, watch, mem, release, label);
      if (index < 0) continue;
      const window_record& record = watch.windows[index];
      window_check check = check_window(env, record, release, label);
      expect.take(check, mem);
      if (!env.check(check.released, "%s: the grant never fell inside the window", label))
        continue;
      uint64_t bound = 2 * check.restored + 64;
      std::printf("TARGET release: mem %d, %llu words, read latency %d, %s: stop in element %d "
                  "after %u addresses, %llu restored, %llu cycles from the grant sampled low to "
                  "the falling request, bound 2R+64 = %llu (2N+64 = %llu)\n",
                  mem, static_cast<unsigned long long>(n), cfg.rlat, at.name, check.stop.element,
                  check.stop.done, static_cast<unsigned long long>(check.restored),
                  static_cast<unsigned long long>(check.release_cycles),
                  static_cast<unsigned long long>(bound),
                  static_cast<unsigned long long>(2 * n + 64));
      env.check(check.release_cycles <= bound && check.release_cycles <= 2 * n + 64,
                "%s: release of %llu cycles above the bound %llu", label,
                static_cast<unsigned long long>(check.release_cycles),
                static_cast<unsigned long long>(bound));
      uint64_t aimed = model_restores(cfg, at.stop);
      env.check(check.restored + 64 >= aimed && check.restored <= aimed + 64,
                "%s: %llu addresses restored, about %llu expected where the grant fell", label,
                static_cast<unsigned long long>(check.restored),
                static_cast<unsigned long long>(aimed));
      env.check(record.intact, "%s: own_intact low after a released fault-free window", label);
    }
  }
  compare_safe(env, expect, "after the targets");
}

// Early release at the start and end of every element and at random points

HB_TB_TEST(safe_release) {
  env.watchdog_cycles = 6000000;
  if (!env.power_up(false)) return;
  std::vector<int> pool = small_memories(env, static_cast<int>(env.plusarg_int("max_depth", 512)));
  if (pool.size() < 2) {
    env.error("fewer than two memories of at most 512 words");
    return;
  }
  std::shuffle(pool.begin(), pool.end(), env.rng);
  pool.resize(std::min<size_t>(pool.size(), 4));
  std::sort(pool.begin(), pool.end());
  uint32_t mask = 0;
  for (int mem : pool) mask |= 1u << mem;
  safe_watch watch(env, mask);
  setup_safe(env, watch, mask, 200, 0x1000);
  run_state idle_state = read_run_state(env);

  int randoms = static_cast<int>(env.plusarg_int("randoms", 12));
  struct aim {
    int element;
    int where;  // 0 start, 1 end, 2 random
  };
  std::vector<aim> aims;
  for (int element = HB_SAFE_SELFCHECK; element < HB_SAFE_ELEMENTS; element++) {
    aims.push_back({element, 0});
    aims.push_back({element, 1});
  }
  for (int k = 0; k < randoms; k++) aims.push_back({k % HB_SAFE_ELEMENTS, 2});

  int last = 0;
  bool first = true;
  safe_expect expect;
  std::map<int, int> stops_seen;
  for (size_t k = 0; k < aims.size(); k++) {
    int mem = hb_safe_next_memory(mask, last, first, env.nmem);
    const hb_mem_cfg& cfg = env.mems[mem];
    uint32_t n = static_cast<uint32_t>(cfg.depth);
    window_plan plan;
    plan.selfcheck = aims[k].element == HB_SAFE_SELFCHECK || (env.rng() % 4 != 0);
    plan.bit = static_cast<int>(env.rng() % 128);
    uint32_t done = 0;
    if (aims[k].element == HB_SAFE_SELFCHECK)
      done = aims[k].where == 0 ? 0 : 1;
    else if (aims[k].where == 1)
      done = n - 1;
    else if (aims[k].where == 2)
      done = static_cast<uint32_t>(env.rng() % n);
    else
      done = static_cast<uint32_t>(env.rng() % 2);
    plan.release_op = ops_before(env, mem, plan.selfcheck, stop_of(aims[k].element, done));
    char label[128];
    std::snprintf(label, sizeof label, "release %zu, mem %d, aimed at element %d after %u", k, mem,
                  aims[k].element, done);
    int index = one_test(env, watch, mem, plan, label);
    last = mem;
    first = false;
    if (index < 0) continue;
    const window_record& record = watch.windows[index];
    window_check check = check_window(env, record, plan, label);
    expect.take(check, mem);
    if (check.released) {
      stops_seen[check.stop.element]++;
      env.check(check.release_cycles <= 2 * check.restored + 64,
                "%s: release of %llu cycles for %llu restored addresses, bound %llu", label,
                static_cast<unsigned long long>(check.release_cycles),
                static_cast<unsigned long long>(check.restored),
                static_cast<unsigned long long>(2 * check.restored + 64));
      env.info("%s: stopped in element %d after %u, %llu restored, release %llu cycles, "
               "own_intact %d", label, check.stop.element, check.stop.done,
               static_cast<unsigned long long>(check.restored),
               static_cast<unsigned long long>(check.release_cycles), record.intact);
    } else {
      env.error("%s: the window ended before the grant fell", label);
    }
    watch.windows[index].before.reset();
    watch.windows[index].after.reset();
    watch.forget_ops();
  }
  compare_safe(env, expect, "after the releases");
  compare_run_state(env, idle_state, "after the releases");
  std::string spread;
  for (const auto& entry : stops_seen)
    spread += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
  env.info("stops per element:%s", spread.c_str());
  env.check(stops_seen.size() >= 6, "releases stopped in only %zu of the 7 states", stops_seen.size());
}

// Faults that appear while the owner's data is in the memory

HB_TB_TEST(safe_fault) {
  env.watchdog_cycles = 6000000;
  if (!env.power_up(false)) return;
  std::vector<int> pool = small_memories(env, 1024);
  std::shuffle(pool.begin(), pool.end(), env.rng);
  safe_watch watch(env, 0);
  safe_expect expect;

  struct fault_case {
    const char* name;
    hb_fault_kind kind;
    int element;
    bool corrupt_selfcheck;
    int release_element;
    int release_at;
  };
  const fault_case cases[] = {
      {"stuck-at in element 1", hb_fault_kind::stuck_at, 1, false, -2, 0},
      {"stuck-at in element 4", hb_fault_kind::stuck_at, 4, false, -2, 0},
      {"transition fault in element 2", hb_fault_kind::transition, 2, false, -2, 0},
      {"inversion coupling in element 1", hb_fault_kind::coupling_inversion, 1, false, -2, 0},
      {"idempotent coupling in element 3", hb_fault_kind::coupling_idempotent, 3, false, -2, 0},
      {"comparator self-check", hb_fault_kind::stuck_at, -1, true, -2, 0},
      {"stuck-at in element 1, release in element 3", hb_fault_kind::stuck_at, 1, false, 3, 0},
      {"stuck-at in element 2, release between elements 4 and 5", hb_fault_kind::stuck_at, 2,
       false, 4, -1},
  };
  run_state idle_state = read_run_state(env);
  int irq_enable = 0;
  for (size_t k = 0; k < sizeof cases / sizeof cases[0]; k++) {
    const fault_case& one = cases[k];
    int mem = pool[k % pool.size()];
    const hb_mem_cfg& cfg = env.mems[mem];
    hb_safe_model model(cfg);
    uint32_t n = model.words();
    setup_safe(env, watch, 1u << mem, 300, 0x1000);
    window_plan plan;
    plan.selfcheck = true;
    plan.bit = static_cast<int>(env.rng() % cfg.width);
    uint32_t addr = model.order()[env.rng() % n];
    uint32_t other = model.order()[env.rng() % n];
    int bit = static_cast<int>(env.rng() % cfg.width);
    int other_bit = static_cast<int>(env.rng() % cfg.width);
    if (other == addr) other = model.order()[(env.rng() % n + 1) % n];
    if (one.corrupt_selfcheck) {
      plan.corrupt_read = 2;
      plan.corrupt_bits.set_bit(static_cast<int>(env.rng() % cfg.width), true);
    } else {
      timed_fault fault;
      uint32_t at = static_cast<uint32_t>(env.rng() % (n / 2 + 1));
      // A coupling fault is one that the element catches only when its aggressor is swept
      // before its victim and the fault appears before the aggressor's step, so the pair is
      // ordered for the element's direction (elements 3 and 4 count down) and the fault
      // placed ahead of the aggressor
      if (one.kind == hb_fault_kind::coupling_inversion ||
          one.kind == hb_fault_kind::coupling_idempotent) {
        uint32_t first = static_cast<uint32_t>(env.rng() % n);
        uint32_t second = static_cast<uint32_t>(env.rng() % (n - 1));
        if (second >= first) second++;
        bool down = one.element == 3 || one.element == 4;
        uint32_t aggressor = down ? std::max(first, second) : std::min(first, second);
        uint32_t victim = down ? std::min(first, second) : std::max(first, second);
        uint32_t aggressor_step = down ? n - 1 - aggressor : aggressor;
        addr = model.order()[victim];
        other = model.order()[aggressor];
        at = static_cast<uint32_t>(env.rng() % (aggressor_step + 1));
      }
      fault.op = static_cast<uint64_t>(ops_before(env, mem, true, stop_of(one.element, at)));
      hb_fault_kind kind = one.kind;
      fault.make = [kind, addr, other, bit, other_bit](const hb_mem_model& mem_now) {
        hb_fault made;
        made.kind = kind;
        made.victim = mem_now.cell_of(addr, bit);
        made.value = !mem_now.stored(made.victim);
        if (kind == hb_fault_kind::coupling_inversion ||
            kind == hb_fault_kind::coupling_idempotent) {
          made.aggressor = mem_now.cell_of(other, other_bit);
          made.trigger = !mem_now.stored(made.aggressor);
        }
        if (kind == hb_fault_kind::transition) made.value = !mem_now.stored(made.victim);
        return made;
      };
      plan.faults.push_back(fault);
    }
    if (one.release_element >= 0)
      plan.release_op = ops_before(env, mem, true,
                                   stop_of(one.release_element, one.release_at < 0 ? n : n / 3));

    // irq follows ERR.SAFE only with IRQ_EN.SAFE, which alternate cases leave off
    irq_enable = (k & 1) ? 0 : 1;
    env.apb->write(hb_reg::irq_en, irq_enable ? irq_safe : 0);
    char label[128];
    std::snprintf(label, sizeof label, "fault case %zu, mem %d, %s", k, mem, one.name);
    int index = one_test(env, watch, mem, plan, label);
    if (index < 0) {
      clear_faults(env);
      continue;
    }
    const window_record& record = watch.windows[index];
    window_check check = check_window(env, record, plan, label);
    expect.take(check, mem);
    env.check(check.expected.alarm && !check.expected.intact,
              "%s: the model finds no alarm, the case does not test anything", label);
    env.check(!record.intact, "%s: own_intact high after a window with an alarm", label);
    if (one.release_element >= 0)
      env.check(check.released, "%s: the grant never fell inside the window", label);
    env.run_cycles(8);
    compare_safe(env, expect, label);
    env.check(!!env.top->irq == !!irq_enable, "%s: irq %d with ERR.SAFE set and IRQ_EN.SAFE %d",
              label, env.top->irq, irq_enable);
    if (!irq_enable) {
      env.apb->write(hb_reg::irq_en, irq_safe);
      env.run_cycles(4);
      env.check(env.top->irq, "%s: irq low after IRQ_EN.SAFE was set with ERR.SAFE high", label);
    }
    env.info("%s: code %d, %d signature mismatches, own_intact %d", label, check.expected.code,
             check.expected.mismatches, record.intact);

    // Clearing ERR.SAFE drops the alarm and irq, the other fields stay
    env.apb->write(hb_reg::err, err_safe);
    env.run_cycles(8);
    expect.err &= ~err_safe;
    env.check(!env.top->alarm && !env.top->irq, "%s: alarm %d or irq %d high after ERR.SAFE was "
              "cleared", label, env.top->alarm, env.top->irq);
    compare_safe(env, expect, label);
    env.apb->write(hb_reg::safe_failed, expect.failed);
    expect.failed = 0;
    clear_faults(env);
    watch.windows[index].before.reset();
    watch.windows[index].after.reset();
    watch.forget_ops();
  }
  compare_run_state(env, idle_state, "after the fault cases");
}

// An owner whose grant falls well after the request, followed at once by a manufacturing
// run and by the next in-field test on that memory

HB_TB_TEST(safe_stale_grant) {
  env.watchdog_cycles = 6000000;
  if (!env.power_up(false)) return;
  std::vector<int> pool = small_memories(env, 512);
  safe_watch watch(env, 0);
  int trials = static_cast<int>(env.plusarg_int("trials", 8));
  int early = 0;
  int compared = 0;
  int overlapped = 0;
  for (int trial = 0; trial < trials; trial++) {
    int mem = pool[env.rng() % pool.size()];
    bool then_run = trial % 2 == 0;
    int linger = (then_run ? 5 : 25) + static_cast<int>(env.rng() % 40);
    setup_safe(env, watch, 1u << mem, then_run ? 300 : 20, 0x1000);
    hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
    if (then_run) {
      env.apb->write(hb_reg::run_cfg, HB_ALG_MARCHCM);
      env.apb->write(hb_reg::group_en, run_cfg.group_en);
      env.apb->write(hb_reg::mem_en, run_cfg.mem_en);
      env.apb->write(hb_reg::irq_en, hb_reg::irq_done);
      env.apb->write(hb_reg::err, hb_reg::err_all);
    }
    env.masters[mem]->stale_grant = linger;
    window_plan plan;
    plan.selfcheck = env.rng() & 1;
    char label[128];
    std::snprintf(label, sizeof label, "trial %d, mem %d, grant held %d cycles, then %s", trial,
                  mem, linger, then_run ? "a run" : "the next in-field test");
    size_t before = watch.windows.size();
    uint64_t requests = watch.requests(mem);
    watch.plan(mem, plan);
    env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan));
    if (!env.wait_for([&] { return watch.requests(mem) > requests; }, 4000)) {
      env.error("%s: no in-field request", label);
      break;
    }
    if (then_run) env.apb->write(hb_reg::safe_ctrl, 0);
    if (!env.wait_for([&] { return watch.windows.size() > before; },
                      window_bound(env, mem) + 4000)) {
      env.error("%s: the in-field window did not end", label);
      break;
    }
    window_record first = watch.windows[before];
    if (then_run) {
      // The run takes the memory through a new request while the old grant may be up
      arm_snapshots(env);
      watch.run_allowed = true;
      auto xfer = env.apb->issue(true, hb_reg::cmd, hb_reg::cmd_start);
      env.apb->wait(xfer);
      bool lingering = env.masters[mem]->mode == hb_tb_master::state::lingering;
      if (xfer->slverr || xfer->dropped) {
        env.error("%s: CMD.START right after the in-field window was refused", label);
        watch.run_allowed = false;
        continue;
      }
      if (lingering) overlapped++;
      if (!wait_run_done(env, run_cycle_bound(env, run_cfg))) break;
      compare_results(env, predict_run(env, run_cfg), false, label);
      watch.run_allowed = false;
    } else {
      size_t next = watch.windows.size();
      uint64_t first_requests = watch.requests(mem);
      if (!env.wait_for([&] { return watch.requests(mem) > first_requests; }, 4000)) {
        env.error("%s: no second in-field request", label);
        break;
      }
      env.apb->write(hb_reg::safe_ctrl, 0);
      if (!env.wait_for([&] { return watch.windows.size() > next; },
                        window_bound(env, mem) + 4000)) {
        env.error("%s: the second in-field window did not end", label);
        break;
      }
      // The due test waited for the old grant when its request rose just after the grant fell
      if (watch.windows[next].rise <= first.fall + static_cast<uint64_t>(linger) + 4)
        overlapped++;
      check_window(env, watch.windows[next], plan, label);
    }
    check_window(env, first, plan, label);

    // The request after the in-field window rose only once the old grant had fallen, and
    // nothing reached the memory before the fresh grant
    const window_record& second = watch.windows.back();
    env.check(second.rise >= first.fall + static_cast<uint64_t>(linger),
              "%s: the next request rose at edge %llu, the old grant was up until edge %llu",
              label, static_cast<unsigned long long>(second.rise),
              static_cast<unsigned long long>(first.fall + linger));
    env.check(second.granted && second.first_op == second.rise_op,
              "%s: %zu accesses before the fresh grant", label, second.first_op - second.rise_op);
    if (second.first_op != second.rise_op) early++;
    const auto& ops = env.srams[mem]->ops;
    for (size_t k = second.rise_op; k < second.end_op && k < ops.size(); k++)
      if (ops[k].edge < second.grant + 2) {
        env.error("%s: test access at edge %llu, fresh grant sampled at edge %llu", label,
                  static_cast<unsigned long long>(ops[k].edge),
                  static_cast<unsigned long long>(second.grant));
        break;
      }
    compared++;
    env.masters[mem]->stale_grant = 0;
    env.wait_for([&] { return env.masters[mem]->mode == hb_tb_master::state::own; }, 200);
    for (auto& window : watch.windows) {
      window.before.reset();
      window.after.reset();
    }
    watch.forget_ops();
  }
  env.info("stale grant: %d of %d trials compared, %d followed while the old grant was up, "
           "%d with early accesses", compared, trials, overlapped, early);
  env.check(compared == trials, "only %d of %d trials compared", compared, trials);
  env.check(2 * overlapped >= compared, "only %d of %d trials met a stale grant", overlapped,
            compared);
}

// Grant time-out, and a memory outside SAFE_MASK never requested

HB_TB_TEST(safe_grant_timeout) {
  env.watchdog_cycles = 3000000;
  if (!env.power_up(false)) return;
  std::vector<int> pool = small_memories(env, 256);
  if (!env.check(pool.size() >= 2, "%zu memories of at most 256 words, two needed", pool.size())) return;
  std::shuffle(pool.begin(), pool.end(), env.rng);
  int stubborn = pool[0];
  int willing = pool[1];
  uint32_t mask = (1u << stubborn) | (1u << willing);
  safe_watch watch(env, mask);
  safe_expect expect;
  run_state idle_state = read_run_state(env);
  env.masters[stubborn]->grant_delay_min = 1 << 30;
  env.masters[stubborn]->grant_delay_max = 1 << 30;
  env.apb->write(hb_reg::irq_en, irq_safe);
  int last = 0;
  bool first = true;
  for (uint32_t timeout : {100u, 37u, 1000u}) {
    setup_safe(env, watch, mask, 400, timeout);
    for (int k = 0; k < 2; k++) {
      int mem = hb_safe_next_memory(mask, last, first, env.nmem);
      window_plan plan;
      plan.selfcheck = true;
      char label[96];
      std::snprintf(label, sizeof label, "time-out %u, mem %d", timeout, mem);
      uint64_t reads = env.srams[mem]->test_reads + env.srams[mem]->test_writes;
      int index = one_test(env, watch, mem, plan, label);
      last = mem;
      first = false;
      if (index < 0) continue;
      const window_record& record = watch.windows[index];
      if (mem == stubborn) {
        uint64_t held = record.fall - record.rise;
        std::printf("TARGET grant time-out: SAFE_GNT_TO %u, request high for %llu cycles, "
                    "bound %u to %u\n", timeout, static_cast<unsigned long long>(held), timeout,
                    timeout + 4);
        env.check(held >= timeout && held <= timeout + 4,
                  "%s: the request fell %llu cycles after it rose, %u to %u expected", label,
                  static_cast<unsigned long long>(held), timeout, timeout + 4);
        env.check(record.intact, "%s: own_intact low after a skipped test", label);
        env.check(!record.granted &&
                      env.srams[mem]->test_reads + env.srams[mem]->test_writes == reads,
                  "%s: the skipped memory was accessed", label);
        expect.take(hb_safe_model::skip(), mem);
        env.run_cycles(8);
        env.check(env.top->irq, "%s: irq low with ERR.GNT and IRQ_EN.SAFE", label);
        uint32_t status = env.apb->read(hb_reg::status);
        env.check(owner_of(status) == 0, "%s: STATUS.OWNER %d after the skip, engine free "
                  "expected", label, owner_of(status));
      } else {
        window_check check = check_window(env, record, plan, label);
        expect.take(check, mem);
        env.check(record.intact, "%s: own_intact low", label);
      }
      compare_safe(env, expect, label);
    }
  }

  // A grant left high after a window times out from the claim without a new request
  {
    const uint32_t timeout = 200;
    env.apb->write(hb_reg::err, err_gnt);
    env.apb->write(hb_reg::safe_skipped, expect.skipped);
    expect.err &= ~err_gnt;
    expect.skipped = 0;
    env.masters[stubborn]->grant_delay_min = 0;
    env.masters[stubborn]->grant_delay_max = 4;
    env.masters[stubborn]->stale_grant = 6 * timeout;
    setup_safe(env, watch, 1u << stubborn, 30, timeout);
    window_plan plan;
    plan.selfcheck = true;
    const char* label = "grant left high";
    int index = one_test(env, watch, stubborn, plan, label);
    if (index >= 0) {
      window_record record = watch.windows[index];
      window_check check = check_window(env, record, plan, label);
      expect.take(check, stubborn);
      uint64_t requests = watch.requests(stubborn);
      uint64_t accesses = env.srams[stubborn]->test_reads + env.srams[stubborn]->test_writes;
      env.check(!env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan)), "%s: SAFE_CTRL refused",
                label);
      uint64_t active_seen = 0;
      uint64_t skip_seen = 0;
      while (env.clk_cycles < record.fall + 5 * timeout && !skip_seen) {
        uint32_t safe_status = env.apb->read(hb_reg::safe_status);
        uint32_t skipped = env.apb->read(hb_reg::safe_skipped);
        if ((safe_status & status_active) && !active_seen) active_seen = env.clk_cycles;
        if ((skipped >> stubborn) & 1) skip_seen = env.clk_cycles;
        env.check(get_bit(env.top->own_intact, stubborn) == record.intact,
                  "%s: own_intact changed while the old grant was up", label);
      }
      env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan) & ~ctrl_en);
      std::printf("TARGET grant left high: SAFE_GNT_TO %u, claim seen %lld cycles and skip seen "
                  "%lld cycles after the request fell\n", timeout,
                  active_seen ? static_cast<long long>(active_seen - record.fall) : -1ll,
                  skip_seen ? static_cast<long long>(skip_seen - record.fall) : -1ll);
      if (env.check(skip_seen != 0, "%s: SAFE_SKIPPED never set while the grant stayed high",
                    label)) {
        env.check(skip_seen >= record.fall + timeout,
                  "%s: skipped %llu cycles after the window, before SAFE_GNT_TO %u", label,
                  static_cast<unsigned long long>(skip_seen - record.fall), timeout);
        env.check(active_seen && skip_seen <= active_seen + timeout + 64,
                  "%s: skipped %llu cycles after the claim was seen, SAFE_GNT_TO %u", label,
                  static_cast<unsigned long long>(active_seen ? skip_seen - active_seen : 0),
                  timeout);
      }
      env.check(watch.requests(stubborn) == requests,
                "%s: own_req rose while the old grant was still high", label);
      env.check(env.srams[stubborn]->test_reads + env.srams[stubborn]->test_writes == accesses,
                "%s: the memory was accessed without a new window", label);
      env.run_cycles(8);
      env.check(get_bit(env.top->own_intact, stubborn) == record.intact,
                "%s: own_intact %d after the skip, %d kept from the window expected", label,
                get_bit(env.top->own_intact, stubborn), record.intact);
      expect.take(hb_safe_model::skip(), stubborn);
      compare_safe(env, expect, label);
    }
    env.masters[stubborn]->stale_grant = 0;
    env.wait_for([&] { return env.masters[stubborn]->mode == hb_tb_master::state::own; },
                 8 * timeout);
    env.wait_for([&] { return !watch.any_open(); }, 20000);
  }

  // Clearing ERR.GNT and SAFE_SKIPPED
  env.apb->write(hb_reg::err, err_gnt);
  env.apb->write(hb_reg::safe_skipped, expect.skipped);
  expect.err = 0;
  expect.skipped = 0;
  env.run_cycles(8);
  compare_safe(env, expect, "after clearing ERR.GNT");
  env.check(!env.top->irq, "irq high after ERR.GNT was cleared");
  compare_run_state(env, idle_state, "after the time-outs");
  int outside = 0;
  for (int i = 0; i < env.nmem; i++)
    if (!((mask >> i) & 1) && watch.requests(i)) outside++;
  env.check(outside == 0, "%d memories outside SAFE_MASK were requested", outside);
  env.check(watch.requests(willing) > 0 && watch.requests(stubborn) > 0,
            "the memories of SAFE_MASK were not both requested");
}

// Reset of each clock domain alone inside a window

HB_TB_TEST(safe_resets) {
  env.watchdog_cycles = 3000000;
  if (!env.power_up(false)) return;
  std::vector<int> pool = small_memories(env, 1024);
  if (!env.check(!pool.empty(), "no memory of at most 1,024 words")) return;
  safe_watch watch(env, 0);
  for (const char* domain : {"APB", "TAP", "BIST"}) {
    int mem = pool[env.rng() % pool.size()];
    setup_safe(env, watch, 1u << mem, 300, 0x1000);
    window_plan plan;
    plan.selfcheck = true;
    plan.bit = static_cast<int>(env.rng() % env.mems[mem].width);
    watch.plan(mem, plan);
    size_t before = watch.windows.size();
    env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan));
    char label[96];
    std::snprintf(label, sizeof label, "%s reset inside the window of mem %d", domain, mem);
    if (!env.wait_for([&] { return watch.open(mem) && watch.current(mem).granted; }, 4000)) {
      env.error("%s: no window", label);
      return;
    }
    uint64_t total = hb_safe_model(env.mems[mem]).window_slots(true);
    env.wait_for([&] {
      return env.srams[mem]->ops.size() - watch.current(mem).first_op >= total / 3;
    }, total);
    std::string domain_name = domain;
    if (domain_name == "APB") {
      env.set_presetn(false);
      env.run_pclk(3);
      env.set_presetn(true);
    } else if (domain_name == "TAP") {
      env.set_trst_n(false);
      env.run_tck(2);
      env.set_trst_n(true);
    } else {
      env.set_rst_n(false);
      env.check(!get_bit(env.top->own_req, mem) && !get_bit(env.top->own_intact, mem),
                "%s: own_req %d and own_intact %d right after rst_n fell, both low expected",
                label, get_bit(env.top->own_req, mem), get_bit(env.top->own_intact, mem));
      watch.cut_by_reset();
      env.run_cycles(1);
      env.check(!get_bit(env.top->own_req, mem) && !get_bit(env.top->own_intact, mem),
                "%s: own_req or own_intact high while rst_n is low", label);
      env.run_cycles(3);
      env.set_rst_n(true);
      if (!env.wait_ready(40)) {
        env.error("%s: ready did not return", label);
        return;
      }
      env.run_cycles(20);
      env.check(!get_bit(env.top->own_req, mem) && !get_bit(env.top->own_intact, mem),
                "%s: own_req or own_intact high after the reset", label);
      uint32_t ctrl = env.apb->read(hb_reg::safe_ctrl);
      uint32_t safe_status = env.apb->read(hb_reg::safe_status);
      env.check(ctrl == 0 && (safe_status & status_active) == 0,
                "%s: SAFE_CTRL 0x%08x and SAFE_STATUS 0x%08x after rst_n, reset values expected",
                label, ctrl, safe_status);
      env.run_cycles(2000);
      env.check(!watch.any_open(), "%s: an in-field request after rst_n with SAFE_CTRL.EN clear",
                label);
      const window_record& cut = watch.windows[before];
      env.check(cut.reset_cut && !cut.intact, "%s: the cut window ended with own_intact high",
                label);
      continue;
    }
    env.run_cycles(20);
    env.check(env.apb->read(hb_reg::safe_ctrl) == ctrl_value(plan),
              "%s: SAFE_CTRL changed by a reset of another domain", label);
    env.apb->write(hb_reg::safe_ctrl, 0);
    env.check(watch.open(mem), "%s: the window ended at the reset", label);
    if (!env.wait_for([&] { return watch.windows.size() > before; }, total * 2)) {
      env.error("%s: the window did not end", label);
      return;
    }
    const window_record& record = watch.windows[before];
    check_window(env, record, plan, label);
    env.check(record.intact, "%s: own_intact low, the window must go on", label);
  }
}

// Engine claims: the run wins a tie, START is refused in a window, the in-field test waits
// for a run, and neither touches the other's results

HB_TB_TEST(safe_claim) {
  env.watchdog_cycles = 8000000;
  if (!env.power_up(false)) return;
  // Three memories are drawn, and large8 has only two of at most 128 words
  std::vector<int> pool = small_memories(env, 128);
  for (int limit = 256; pool.size() < 3 && limit <= 8192; limit *= 2)
    pool = small_memories(env, limit);
  std::shuffle(pool.begin(), pool.end(), env.rng);
  int infield = pool[0];
  int tested = pool[1];
  int other = pool[2];
  safe_watch watch(env, 1u << infield);
  hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[tested].group, 1u << tested);
  window_plan plan;
  plan.selfcheck = true;

  // Commands refused while the in-field client holds the engine
  {
    std::vector<int> mid = small_memories(env, 2048);
    int slow = mid[0];
    for (int mem : mid)
      if (env.mems[mem].depth > env.mems[slow].depth) slow = mem;
    watch.mask = 1u << slow;
    setup_safe(env, watch, 1u << slow, 300, 0x1000);
    size_t before = watch.windows.size();
    watch.plan(slow, plan);
    env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan));
    if (!env.wait_for([&] { return watch.open(slow) && watch.current(slow).granted; }, 4000)) {
      env.error("no in-field window on mem %d", slow);
      return;
    }
    env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan) & ~ctrl_en);
    uint32_t status = env.apb->read(hb_reg::status);
    env.check(owner_of(status) == owner_infield && !(status & hb_reg::st_busy),
              "STATUS 0x%08x in the window, OWNER 3 and BUSY clear expected", status);
    for (uint32_t command : {hb_reg::cmd_start, hb_reg::cmd_fuse_append, hb_reg::cmd_repair_apply}) {
      bool refused = env.apb->write(hb_reg::cmd, command);
      env.check(refused, "CMD 0x%02x accepted while the in-field client holds the engine",
                command);
    }
    status = env.apb->read(hb_reg::status);
    env.check(owner_of(status) == owner_infield && !(status & hb_reg::st_busy),
              "STATUS 0x%08x after the refused commands", status);
    env.wait_for([&] { return watch.windows.size() > before; }, window_bound(env, slow) + 1000);
    if (watch.windows.size() > before) {
      check_window(env, watch.windows[before], plan, "window with refused commands");
      env.check(watch.windows[before].intact, "own_intact low after refused commands");
    }
    watch.forget_ops();
  }

  // The in-field test waits while a run holds the engine, and leaves its results alone
  {
    watch.mask = 1u << infield;
    setup_safe(env, watch, 1u << infield, 50, 0x1000);
    watch.run_allowed = true;
    clear_faults(env);
    hb_fault fault;
    fault.kind = hb_fault_kind::stuck_at;
    fault.victim = env.srams[tested]->mem.cell_of(env.mems[tested].depth / 2, 0);
    fault.value = 1;
    env.srams[tested]->mem.inject(fault);
    run_cfg.log_en = true;
    if (!start_run(env, run_cfg, false)) {
      env.error("CMD.START refused on a free engine");
      return;
    }
    env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan));
    uint64_t requests = watch.requests(infield);

    // SAFE_MASK counts when the claim is granted, so a mask written while the due test
    // waits decides its memory
    env.run_cycles(100);
    watch.mask = (1u << infield) | (1u << other);
    env.apb->write(hb_reg::safe_mask, 1u << other);
    bool done = env.wait_for([&] { return env.top->irq != 0; }, run_cycle_bound(env, run_cfg));
    env.check(done, "the run did not end");
    env.check(watch.requests(infield) == requests && watch.requests(other) == 0,
              "the in-field manager requested a memory while a run held the engine");
    compare_results(env, predict_run(env, run_cfg), false, "run with an in-field test due");
    watch.run_allowed = false;
    run_state after_run = read_run_state(env);
    size_t before = watch.windows.size();
    if (!env.wait_for([&] { return watch.windows.size() > before; },
                      window_bound(env, other) + 2000)) {
      env.error("the due in-field test did not run after the run");
    } else {
      check_window(env, watch.windows[before], plan, "in-field test after a run");
      env.check(watch.windows[before].mem == other,
                "the due test took mem %d, mem %d of the SAFE_MASK written while it waited "
                "expected", watch.windows[before].mem, other);
    }
    env.apb->write(hb_reg::safe_ctrl, 0);
    env.wait_for([&] { return !watch.any_open(); }, window_bound(env, infield) + 2000);
    compare_run_state(env, after_run, "in-field tests after a logged run with a fail");
    clear_faults(env);
    env.apb->write(hb_reg::irq_en, 0);
    watch.forget_ops();
  }

  // Clearing EN drops a test that waits for the engine, and a period of zero never ends
  {
    watch.mask = 1u << infield;
    setup_safe(env, watch, 1u << infield, 50, 0x1000);
    watch.run_allowed = true;
    run_cfg.log_en = false;
    if (!start_run(env, run_cfg, false)) {
      env.error("CMD.START refused on a free engine");
      return;
    }
    env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan));
    env.run_cycles(200);
    env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan) & ~ctrl_en);
    uint64_t requests = watch.requests(infield);
    env.check(env.wait_for([&] { return env.top->irq != 0; }, run_cycle_bound(env, run_cfg)),
              "the run did not end");
    watch.run_allowed = false;
    env.run_cycles(3000);
    env.check(watch.requests(infield) == requests,
              "an in-field test ran after SAFE_CTRL.EN was cleared while it waited for the engine");
    env.apb->write(hb_reg::safe_period, 0);
    env.apb->write(hb_reg::safe_ctrl, ctrl_value(plan));
    env.run_cycles(3000);
    uint32_t safe_status = env.apb->read(hb_reg::safe_status);
    env.check(watch.requests(infield) == requests && !(safe_status & status_active),
              "an in-field test ran with SAFE_PERIOD zero");
    env.apb->write(hb_reg::safe_ctrl, 0);
    env.apb->write(hb_reg::irq_en, 0);
    watch.forget_ops();
  }

  // CMD.START around the cycle in which a due test claims the engine. Calibrate the claim
  // from SAFE_CTRL.EN to the in-field request first.
  run_cfg.log_en = false;
  const uint32_t period = 400;
  setup_safe(env, watch, 1u << infield, period, 0x1000);
  uint64_t calibration = 0;
  {
    size_t before = watch.windows.size();
    auto xfer = env.apb->issue(true, hb_reg::safe_ctrl, ctrl_value(plan));
    env.apb->wait(xfer);
    uint64_t written = env.clk_cycles;
    if (!env.wait_for([&] { return watch.open(infield); }, period + 200)) {
      env.error("no in-field request while calibrating the claim");
      return;
    }
    calibration = env.clk_cycles - written;
    env.apb->write(hb_reg::safe_ctrl, 0);
    env.wait_for([&] { return watch.windows.size() > before; }, window_bound(env, infield) + 2000);
    watch.forget_ops();
  }
  int run_first = 0;
  int claim_first = 0;
  std::string outcomes;
  for (int offset = -24; offset <= 12; offset++) {
    watch.run_allowed = true;
    env.apb->write(hb_reg::run_cfg, HB_ALG_MARCHCM);
    env.apb->write(hb_reg::group_en, run_cfg.group_en);
    env.apb->write(hb_reg::mem_en, run_cfg.mem_en);
    env.apb->write(hb_reg::irq_en, 0);
    env.apb->write(hb_reg::err, hb_reg::err_all);
    arm_snapshots(env);
    size_t before = watch.windows.size();
    uint64_t requests = watch.requests(infield);
    auto enable = env.apb->issue(true, hb_reg::safe_ctrl, ctrl_value(plan));
    env.apb->wait(enable);
    int64_t aim = static_cast<int64_t>(calibration) + offset;
    if (aim > 0) env.run_cycles(static_cast<uint64_t>(aim));
    auto start = env.apb->issue(true, hb_reg::cmd, hb_reg::cmd_start);
    env.apb->wait(start);
    bool accepted = !start->slverr && !start->dropped;
    outcomes += accepted ? 'R' : 'C';
    char label[96];
    std::snprintf(label, sizeof label, "START %d cycles from the expected claim, %s", offset,
                  accepted ? "accepted" : "refused");
    if (accepted) {
      run_first++;
      // The run owns the engine, so the in-field request waits for its end
      env.apb->write(hb_reg::irq_en, hb_reg::irq_done);
      bool done = env.wait_for([&] { return env.top->irq != 0; }, run_cycle_bound(env, run_cfg));
      env.check(done, "%s: the run did not end", label);
      env.check(watch.requests(infield) == requests,
                "%s: the in-field manager requested mem %d while the run held the engine", label,
                infield);
      compare_results(env, predict_run(env, run_cfg), false, label);
      if (!env.wait_for([&] { return watch.windows.size() > before; },
                        window_bound(env, infield) + 2000))
        env.error("%s: the in-field test did not follow the run", label);
    } else {
      claim_first++;
      uint32_t status = env.apb->read(hb_reg::status);
      env.check(watch.requests(infield) > requests || owner_of(status) == owner_infield,
                "%s: START refused but no in-field claim (STATUS 0x%08x)", label, status);
      env.check(!(status & hb_reg::st_busy), "%s: STATUS.BUSY set after a refused START", label);
      if (!env.wait_for([&] { return watch.windows.size() > before; },
                        window_bound(env, infield) + 2000))
        env.error("%s: the in-field window did not end", label);
    }
    env.apb->write(hb_reg::safe_ctrl, 0);
    env.wait_for([&] { return !watch.any_open(); }, window_bound(env, infield) + 2000);
    if (watch.windows.size() > before)
      for (size_t k = before; k < watch.windows.size(); k++)
        if (watch.windows[k].mem == infield) check_window(env, watch.windows[k], plan, label);
    watch.run_allowed = false;
    for (auto& window : watch.windows) {
      window.before.reset();
      window.after.reset();
    }
    watch.forget_ops();
  }
  env.info("claim tie: START accepted first %d times, the in-field claim first %d times (claim "
           "%llu cycles after SAFE_CTRL.EN), offsets -24 to 12: %s", run_first, claim_first,
           static_cast<unsigned long long>(calibration), outcomes.c_str());
  env.check(run_first > 0 && claim_first > 0,
            "the sweep did not reach both outcomes (run first %d, claim first %d)", run_first,
            claim_first);
}

// Transparent March C- on the two-port register files, with the masters on both ports
// between the windows

namespace {

struct port_tally {
  uint64_t fn_reads = 0;
  uint64_t fn_writes = 0;
  uint64_t fn_dual = 0;
  uint64_t test_dual = 0;
};

port_tally tally_of(const hb_tb_sram& sram) {
  return {sram.fn_reads, sram.fn_writes, sram.fn_dual, sram.test_dual};
}

}  // namespace

HB_TB_TEST(safe_two_port) {
  env.watchdog_cycles = 6000000;
  if (!env.power_up(false)) return;
  uint32_t two_port = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].ports == 2) two_port |= 1u << i;
  uint32_t ports_reg = env.apb->read(hb_reg::mem_ports);
  env.check(ports_reg == two_port, "MEM_PORTS reads 0x%08x, the memory table gives 0x%08x",
            ports_reg, two_port);
  std::vector<int> pool;
  int max_depth = static_cast<int>(env.plusarg_int("max_depth", 1024));
  for (int i = 0; i < env.nmem; i++)
    if ((two_port >> i & 1) && env.mems[i].depth <= max_depth) pool.push_back(i);
  if (!env.check(!pool.empty(), "no two-port memory of at most %d words", max_depth)) return;
  uint32_t mask = 0;
  for (int mem : pool) mask |= 1u << mem;
  safe_watch watch(env, mask);
  setup_safe(env, watch, mask, 300, 0x1000);
  run_state idle_state = read_run_state(env);
  for (int mem : pool) {
    env.masters[mem]->traffic = true;
    env.masters[mem]->access_percent = 80;
  }

  // Whole window, then releases
  struct aim {
    int element;
    int where;  // 0 start, 1 middle, 2 end
  };
  std::vector<aim> aims = {{-2, 0},
                           {HB_SAFE_SELFCHECK, 1},
                           {0, 1},
                           {1, 1},
                           {1, 2},
                           {2, 1},
                           {3, 1},
                           {3, 2},
                           {4, 1},
                           {5, 1}};
  safe_expect expect;
  int last = 0;
  bool first = true;
  int windows = 0;
  int intact = 0;
  int gaps_with_dual = 0;
  int gaps = 0;
  for (size_t k = 0; k < aims.size() * pool.size(); k++) {
    int mem = hb_safe_next_memory(mask, last, first, env.nmem);
    const hb_mem_cfg& cfg = env.mems[mem];
    const aim& at = aims[k / pool.size()];
    window_plan plan;
    plan.selfcheck = true;
    plan.bit = static_cast<int>(env.rng() % cfg.width);
    uint32_t n = static_cast<uint32_t>(cfg.depth);
    if (at.element >= HB_SAFE_SELFCHECK) {
      uint32_t done = at.element == HB_SAFE_SELFCHECK ? 1 : at.where == 2 ? n : n / 2 + 1;
      plan.release_op = ops_before(env, mem, plan.selfcheck, stop_of(at.element, done));
    }
    char label[128];
    if (at.element < HB_SAFE_SELFCHECK)
      std::snprintf(label, sizeof label, "two-port mem %d, whole window", mem);
    else if (at.element == HB_SAFE_SELFCHECK)
      std::snprintf(label, sizeof label, "two-port mem %d, release in the self-check", mem);
    else
      std::snprintf(label, sizeof label, "two-port mem %d, release in element %d (%s)", mem,
                    at.element, at.where == 2 ? "end" : "middle");

    // Owner traffic on both ports
    port_tally gap_start = tally_of(*env.srams[mem]);
    env.run_cycles(400);
    port_tally gap_end = tally_of(*env.srams[mem]);
    gaps++;
    if (gap_end.fn_dual > gap_start.fn_dual) gaps_with_dual++;

    int index = one_test(env, watch, mem, plan, label);
    last = mem;
    first = false;
    if (index < 0) continue;
    const window_record& record = watch.windows[index];
    window_check check = check_window(env, record, plan, label);
    expect.take(check, mem);
    windows++;
    if (record.intact) intact++;
    env.check(record.intact, "%s: own_intact low after a window without port faults", label);
    env.check(record.after != nullptr, "%s: no copy of the memory at the falling request", label);
    port_tally after = tally_of(*env.srams[mem]);
    env.check(after.test_dual == gap_end.test_dual,
              "%s: %llu cycles of the window had both ports active, transparent March C- has "
              "one operation per slot", label,
              static_cast<unsigned long long>(after.test_dual - gap_end.test_dual));
    if (at.element >= HB_SAFE_SELFCHECK) {
      if (env.check(check.released, "%s: the window ended before the grant fell", label))
        env.check(check.release_cycles <= 2 * check.restored + 64,
                  "%s: release of %llu cycles for %llu restored addresses, bound %llu", label,
                  static_cast<unsigned long long>(check.release_cycles),
                  static_cast<unsigned long long>(check.restored),
                  static_cast<unsigned long long>(2 * check.restored + 64));
    } else {
      env.check(check.window_cycles <= window_bound(env, mem),
                "%s: window of %llu cycles, bound %llu", label,
                static_cast<unsigned long long>(check.window_cycles),
                static_cast<unsigned long long>(window_bound(env, mem)));
    }
    env.info("%s: %s, %llu restored, own_intact %d", label,
             check.released ? "released" : "whole", static_cast<unsigned long long>(check.restored),
             record.intact);
    watch.windows[index].before.reset();
    watch.windows[index].after.reset();
    watch.forget_ops();
  }
  env.run_cycles(400);
  compare_safe(env, expect, "after the two-port windows");
  compare_run_state(env, idle_state, "after the two-port windows");

  uint64_t data_errors = 0;
  uint64_t checked = 0;
  for (int mem : pool) {
    const hb_tb_master& master = *env.masters[mem];
    data_errors += master.data_errors;
    checked += master.checked_reads;
    port_tally total = tally_of(*env.srams[mem]);
    env.info("two-port mem %d: %llu functional reads, %llu writes, %llu cycles with both ports",
             mem, static_cast<unsigned long long>(total.fn_reads),
             static_cast<unsigned long long>(total.fn_writes),
             static_cast<unsigned long long>(total.fn_dual));
    env.check(env.srams[mem]->port_conflicts == 0, "mem %d: both ports met on one word", mem);
  }
  env.check(data_errors == 0, "%llu functional reads of the two-port memories returned wrong data",
            static_cast<unsigned long long>(data_errors));
  env.check(checked > 0, "the functional masters of the two-port memories checked no read");
  env.check(gaps_with_dual == gaps, "the owner used both ports in one cycle in only %d of %d gaps "
            "between windows", gaps_with_dual, gaps);
  env.info("two-port in-field: %d of %d windows intact on memories 0x%08x", intact, windows, mask);
}

namespace {

// A run with BIRA_EN on one clean memory: the model's results and no repair
bool analysis_run(hb_tb_env& env, safe_watch& watch, int mem, int alg, bool repair_en,
                  const char* label) {
  hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
  run_cfg.alg = alg;
  run_cfg.bira_en = true;
  run_cfg.repair_en = repair_en;
  watch.run_allowed = true;
  bool started = start_run(env, run_cfg, false);
  bool done = started && wait_run_done(env, 4 * run_cycle_bound(env, run_cfg));
  watch.run_allowed = false;
  if (!started) env.error("%s: CMD.START with BIRA_EN refused", label);
  if (!done) return false;
  compare_results(env, predict_run(env, run_cfg), false, label);
  env.check(env.apb->read(hb_reg::mem_repaired) == 0 && env.apb->read(hb_reg::mem_unrep) == 0,
            "%s: MEM_REPAIRED or MEM_UNREP set after a clean run", label);
  int spares = env.build.spare_rows + env.build.spare_cols;
  for (int s = 0; s < spares; s++) {
    uint32_t entry = env.apb->read(hb_reg::repair + 16 * mem + 4 * s);
    env.check(entry == 0, "%s: REPAIR[%d][%d] 0x%08x after a clean run, invalid expected", label,
              mem, s, entry);
  }
  for (auto& window : watch.windows) {
    window.before.reset();
    window.after.reset();
  }
  watch.forget_ops();
  return true;
}

}  // namespace

// In-field tests right after a run with BIRA_EN on every memory without pipeline stages, a
// whole window and one cut by an early release, then a run with analysis and repair passes
HB_TB_TEST(safe_after_bira) {
  env.watchdog_cycles = 8000000;
  env.fuse->blank();
  if (!env.power_up(false)) return;
  if (env.apb->write(hb_reg::cmd, hb_reg::cmd_repair_apply)) {
    env.error("CMD.REPAIR_APPLY refused after ready");
    return;
  }
  if (!env.wait_for([&] { return !(env.apb->read(hb_reg::fuse_status) & 1u); }, 200000)) {
    env.error("FUSE_STATUS.BUSY still set after REPAIR_APPLY");
    return;
  }
  std::vector<int> bare;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].stages == 0) bare.push_back(i);
  if (!env.check(!bare.empty(), "no memory without pipeline stages in this build")) return;

  safe_watch watch(env, 0);
  safe_expect expect;
  for (int mem : bare) {
    const hb_mem_cfg& cfg = env.mems[mem];
    char label[128];
    window_plan plan;
    plan.selfcheck = true;
    plan.bit = static_cast<int>(env.rng() % cfg.width);

    // Whole window
    std::snprintf(label, sizeof label, "mem %d, MATS with BIRA_EN", mem);
    if (!analysis_run(env, watch, mem, HB_ALG_MATS, false, label)) return;
    run_state state = read_run_state(env);
    setup_safe(env, watch, 1u << mem, 300, 0x1000);
    std::snprintf(label, sizeof label, "mem %d, in-field test after BIRA_EN", mem);
    int index = one_test(env, watch, mem, plan, label);
    if (index < 0) return;
    window_check whole = check_window(env, watch.windows[index], plan, label);
    expect.take(whole, mem);
    env.check(whole.ran && !whole.released && watch.windows[index].intact,
              "%s: the window did not run whole with own_intact high", label);
    compare_safe(env, expect, label);
    compare_run_state(env, state, label);

    // Early release in element 1, so the restore runs
    std::snprintf(label, sizeof label, "mem %d, MATS with BIRA_EN and REPAIR_EN", mem);
    if (!analysis_run(env, watch, mem, HB_ALG_MATS, true, label)) return;
    state = read_run_state(env);
    window_plan release = plan;
    hb_safe_stop stop = stop_of(1, static_cast<uint32_t>(cfg.depth / 2));
    release.release_op = ops_before(env, mem, true, stop);
    std::snprintf(label, sizeof label, "mem %d, in-field test released after BIRA_EN", mem);
    index = one_test(env, watch, mem, release, label);
    if (index < 0) return;
    window_check cut = check_window(env, watch.windows[index], release, label);
    expect.take(cut, mem);
    env.check(cut.released && cut.stop.element == 1 && cut.restored > 0,
              "%s: the release did not stop element 1 with addresses to restore", label);
    env.check(watch.windows[index].intact, "%s: own_intact low after the release", label);
    compare_safe(env, expect, label);
    compare_run_state(env, state, label);
    env.info("mem %d: whole window of %llu cycles, release in element %d after %u addresses "
             "with %llu restored in %llu cycles", mem,
             static_cast<unsigned long long>(whole.window_cycles), cut.stop.element, cut.stop.done,
             static_cast<unsigned long long>(cut.restored),
             static_cast<unsigned long long>(cut.release_cycles));

    // Manufacturing run with analysis afterwards
    std::snprintf(label, sizeof label, "mem %d, March C- with BIRA_EN after the in-field tests",
                  mem);
    if (!analysis_run(env, watch, mem, HB_ALG_MARCHCM, true, label)) return;
  }
  compare_safe(env, expect, "after the in-field tests");
}
