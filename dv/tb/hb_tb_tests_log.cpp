// Top-level tests of the diagnosis log
#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_master.h"
#include "hb_repair_model.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tap.h"
#include "hb_tb_tests.h"

namespace {

constexpr uint32_t run_log_en = 1u << 16;

// One entry as software reads it from a slot
struct log_entry {
  uint32_t word[5] = {};
  uint64_t sequence = 0;
  int slot = -1;
};

uint32_t entry_seq(const log_entry& entry) { return entry.word[0] & 0xFF; }

// Expected log of a run: every fail of every memory, in sequence order
std::vector<hb_fail> expected_log(const hb_run_result& result) {
  std::vector<hb_fail> list;
  for (const auto& mem : result.mems) list.insert(list.end(), mem.fails.begin(), mem.fails.end());
  std::sort(list.begin(), list.end(),
            [](const hb_fail& a, const hb_fail& b) { return a.sequence < b.sequence; });
  return list;
}

void expected_words(const hb_fail& fail, uint32_t word[5]) {
  word[0] = static_cast<uint32_t>(fail.sequence & 0xFF) |
            static_cast<uint32_t>(fail.mem & 0x1F) << hb_reg::log_mem_lsb |
            static_cast<uint32_t>(fail.element & 0x3F) << hb_reg::log_elem_lsb |
            static_cast<uint32_t>(fail.op_index & 0x7) << hb_reg::log_op_lsb | hb_reg::log_valid;
  word[1] = (fail.addr & 0x1FFF) | (fail.iteration & 0xFFFF) << hb_reg::log_iter_lsb;
  word[2] = static_cast<uint32_t>(fail.bits.lo);
  word[3] = static_cast<uint32_t>(fail.bits.lo >> 32);
  word[4] = static_cast<uint32_t>(fail.bits.hi & 0xFF);
}

// Software side of the log: finds valid slots, reads them whole and frees by SEQ. Entries
// never change while valid, so only slots that were seen empty or were freed are scanned.
class log_reader {
 public:
  explicit log_reader(hb_tb_env& env)
      : env_(env), depth_(env.build.log_depth), slot_valid_(env.build.log_depth, false),
        slot_sequence_(env.build.log_depth, 0) {}

  bool via_tap = false;
  // Reads words 5 to 7 of every slot that is read, not only now and then
  bool full_words = false;

  uint32_t read(uint32_t addr) {
    bool error = false;
    uint32_t value = reg_read(env_, via_tap, addr, &error);
    env_.check(!error, "%s read of 0x%03x in the log window was refused", port(), addr);
    return value;
  }

  uint32_t status() { return read(hb_reg::log_status); }

  // Reads new entries, returns how many were found
  int scan() {
    uint32_t log_status = status();
    int count = static_cast<int>(log_status & hb_reg::log_count_mask);
    env_.check(count <= depth_ && count >= static_cast<int>(outstanding_.size()),
               "LOG_STATUS.COUNT %d with %zu entries read and not freed, depth %d", count,
               outstanding_.size(), depth_);
    int wanted = count - static_cast<int>(outstanding_.size());
    int found = 0;
    for (int slot = 0; slot < depth_ && found < wanted; slot++) {
      if (slot_valid_[slot]) continue;
      uint32_t base = hb_reg::log + hb_reg::log_slot_bytes * slot;
      uint32_t first = read(base);
      if (!(first & hb_reg::log_valid)) {
        env_.check(first == 0, "empty log slot %d reads 0x%08x in word 0", slot, first);
        continue;
      }
      log_entry entry;
      entry.slot = slot;
      entry.word[0] = first;
      for (int w = 1; w < 5; w++) entry.word[w] = read(base + 4 * w);
      if (full_words || env_.rng() % 8 == 0)
        for (int w = 5; w < hb_reg::log_words; w++) {
          uint32_t value = read(base + 4 * w);
          env_.check(value == 0, "log slot %d word %d reads 0x%08x, zero expected", slot, w, value);
        }
      accept(entry);
      found++;
    }
    return found;
  }

  // Full sequence number of an 8-bit SEQ. Every entry below lowest_unread_ has been read,
  // and an unread one lies less than 256 above it.
  uint64_t widen(uint32_t seq) const { return lowest_unread_ + ((seq - lowest_unread_) & 0xFF); }

  void accept(log_entry entry) {
    entry.sequence = widen(entry_seq(entry));
    if (outstanding_.count(entry.sequence) || freed_.count(entry.sequence)) {
      repeated++;
      env_.error("log slot %d holds SEQ %u again (entry %llu was already read)", entry.slot,
                 entry_seq(entry), static_cast<unsigned long long>(entry.sequence));
      return;
    }
    slot_valid_[entry.slot] = true;
    slot_sequence_[entry.slot] = entry.sequence;
    outstanding_[entry.sequence] = entry;
    next_unseen_ = std::max(next_unseen_, entry.sequence + 1);
    while (outstanding_.count(lowest_unread_) || freed_.count(lowest_unread_)) lowest_unread_++;
  }

  // Frees one entry, false when the write was refused
  bool free(uint64_t sequence) {
    auto found = outstanding_.find(sequence);
    if (found == outstanding_.end()) {
      env_.error("testbench frees entry %llu, which it never read",
                 static_cast<unsigned long long>(sequence));
      return false;
    }
    frees_started++;
    uint32_t seq = static_cast<uint32_t>(sequence & 0xFF);
    bool refused = reg_write(env_, via_tap, hb_reg::log_free, seq);
    env_.check(!refused, "%s write of LOG_FREE %llu was refused", port(),
               static_cast<unsigned long long>(sequence & 0xFF));
    frees_done++;
    free_done_cycle = env_.clk_cycles;
    if (!first_done_cycle) first_done_cycle = free_done_cycle;
    slot_valid_[found->second.slot] = false;
    freed_[sequence] = found->second;
    outstanding_.erase(found);
    return !refused;
  }

  void free_oldest() {
    if (!outstanding_.empty()) free(outstanding_.begin()->first);
  }

  void free_all() {
    while (!outstanding_.empty()) free_oldest();
  }

  // Frees a random subset in random order. An entry is never kept for 128 entries, so the
  // valid SEQs stay in order modulo 256.
  void free_some() {
    std::vector<uint64_t> list;
    for (const auto& item : outstanding_)
      if (env_.rng() % 2 || item.first + 128 < next_unseen_) list.push_back(item.first);
    std::shuffle(list.begin(), list.end(), env_.rng);
    for (uint64_t sequence : list) free(sequence);
  }

  size_t outstanding() const { return outstanding_.size(); }
  uint64_t seen() const { return next_unseen_; }

  // Re-reads every slot and checks that it still holds what was read before
  void verify_slots() {
    for (int slot = 0; slot < depth_; slot++) {
      uint32_t base = hb_reg::log + hb_reg::log_slot_bytes * slot;
      uint32_t first = read(base);
      if (!slot_valid_[slot]) {
        if (first & hb_reg::log_valid) {
          log_entry entry;
          entry.slot = slot;
          entry.word[0] = first;
          for (int w = 1; w < 5; w++) entry.word[w] = read(base + 4 * w);
          accept(entry);
        } else {
          env_.check(first == 0, "empty log slot %d reads 0x%08x", slot, first);
        }
        continue;
      }
      const log_entry& entry = outstanding_.at(slot_sequence_[slot]);
      bool same = first == entry.word[0];
      for (int w = 1; w < 5 && same; w++) same = read(base + 4 * w) == entry.word[w];
      env_.check(same, "log slot %d no longer holds entry %llu (word 0 now 0x%08x, was 0x%08x)",
                 slot, static_cast<unsigned long long>(entry.sequence), first, entry.word[0]);
    }
  }

  // Every slot reads zero in every word
  void expect_empty(const char* label) {
    for (int slot = 0; slot < depth_; slot++)
      for (int w = 0; w < hb_reg::log_words; w++) {
        uint32_t value = read(hb_reg::log + hb_reg::log_slot_bytes * slot + 4 * w);
        env_.check(value == 0, "%s: log slot %d word %d reads 0x%08x, zero expected", label, slot,
                   w, value);
      }
  }

  // Forgets everything, as software does after a new START or a BIST reset
  void restart() {
    outstanding_.clear();
    freed_.clear();
    std::fill(slot_valid_.begin(), slot_valid_.end(), false);
    next_unseen_ = 0;
    lowest_unread_ = 0;
    frees_started = 0;
    frees_done = 0;
  }

  // Compares every entry read with the expected list, none lost or repeated
  int compare(const std::vector<hb_fail>& expected, const char* label) {
    int before = env_.errors;
    std::map<uint64_t, log_entry> all = freed_;
    all.insert(outstanding_.begin(), outstanding_.end());
    env_.check(all.size() == expected.size() && repeated == 0,
               "%s: %zu log entries read, the model has %zu fails (%d repeated)", label, all.size(),
               expected.size(), repeated);
    int shown = 0;
    for (size_t k = 0; k < expected.size(); k++) {
      auto found = all.find(k);
      if (found == all.end()) {
        if (shown++ < 4)
          env_.error("%s: entry %zu (mem %d element %d op %d address 0x%x) never appeared", label,
                     k, expected[k].mem, expected[k].element, expected[k].op_index,
                     expected[k].addr);
        continue;
      }
      uint32_t want[5];
      expected_words(expected[k], want);
      for (int w = 0; w < 5; w++) {
        if (found->second.word[w] == want[w]) continue;
        if (shown++ < 6)
          env_.error("%s: entry %zu word %d reads 0x%08x, the model says 0x%08x", label, k, w,
                     found->second.word[w], want[w]);
        mismatched++;
        break;
      }
    }
    for (const auto& item : all)
      env_.check(item.first < expected.size(), "%s: entry %llu is beyond the model's %zu fails",
                 label, static_cast<unsigned long long>(item.first), expected.size());
    return env_.errors - before;
  }

  int repeated = 0;
  int mismatched = 0;
  uint64_t frees_started = 0;
  uint64_t frees_done = 0;
  uint64_t free_done_cycle = 0;
  // Completion of the first free since the caller cleared it
  uint64_t first_done_cycle = 0;

 private:
  const char* port() const { return via_tap ? "TAP" : "APB"; }

  hb_tb_env& env_;
  int depth_;
  std::vector<bool> slot_valid_;
  std::vector<uint64_t> slot_sequence_;
  std::map<uint64_t, log_entry> outstanding_;
  std::map<uint64_t, log_entry> freed_;
  uint64_t next_unseen_ = 0;
  uint64_t lowest_unread_ = 0;
};

// Test accesses of one memory at its pins, in order. During a window the master drives no
// access, so an active chip enable that the functional pins do not ask for is the block's.
// A two-port memory is traced while its request and grant are both high, and a cycle with
// both ports active gives its read and then its write.
struct pin_op {
  bool write;
  uint32_t addr;
  hb_word data;
  bool known = true;
};

// Model stream as pin accesses
std::vector<pin_op> expected_accesses(const std::vector<hb_op>& stream) {
  std::vector<pin_op> list;
  for (const hb_op& op : stream) {
    switch (op.kind) {
      case hb_op_kind::write:
        list.push_back({true, op.addr, op.data});
        break;
      case hb_op_kind::read:
        list.push_back({false, op.addr, hb_word()});
        break;
      case hb_op_kind::rwc:
        list.push_back({false, op.addr, hb_word()});
        list.push_back({true, op.addr, hb_word(), false});
        break;
      default:
        if (op.reads()) list.push_back({false, op.read_addr(), hb_word()});
        if (op.writes()) list.push_back({true, op.write_addr(), op.write_data()});
        break;
    }
  }
  return list;
}

class pin_trace {
 public:
  pin_trace(hb_tb_env& env, int mem) : env_(env), mem_(mem) {}

  void sample() {
    const Vhb_top& top = *env_.top;
    const hb_mem_cfg& cfg = env_.mems[mem_];
    if (!env_.rst_n() || !env_.ready_seen) return;
    if (cfg.ports == 2) {
      sample_two_port();
      return;
    }
    bool ce = get_bit(top.mem_ce, mem_) == (cfg.ce_pol != 0);
    bool fn_ce = get_bit(top.fn_ce, mem_) == (cfg.ce_pol != 0);
    if (!ce || fn_ce) return;
    pin_op op;
    op.write = get_bit(top.mem_we, mem_) == (cfg.we_pol != 0);
    op.addr = static_cast<uint32_t>(get_bits(top.mem_addr, cfg.aoff, cfg.aw));
    op.data = get_word(top.mem_wdata, cfg.doff, cfg.width);
    ops.push_back(op);
    if (!op.write) reads++;
  }

  void sample_two_port() {
    const Vhb_top& top = *env_.top;
    const hb_mem_cfg& cfg = env_.mems[mem_];
    if (!get_bit(top.own_req, mem_) || !get_bit(top.own_gnt, mem_)) return;
    if (get_bit(top.mem_ce, mem_) == (cfg.ce_pol != 0)) {
      ops.push_back({false, static_cast<uint32_t>(get_bits(top.mem_addr, cfg.aoff, cfg.aw)),
                     hb_word()});
      reads++;
    }
    if (get_bit(top.mem_we, mem_) == (cfg.we_pol != 0))
      ops.push_back({true, static_cast<uint32_t>(get_bits(top.mem_waddr, cfg.waoff, cfg.aw)),
                     get_word(top.mem_wdata, cfg.doff, cfg.width)});
  }

  // Compares the accesses with the model's operation stream of the memory
  int compare(const std::vector<hb_op>& stream, const char* label) {
    int before = env_.errors;
    std::vector<pin_op> wanted = expected_accesses(stream);
    env_.check(ops.size() == wanted.size(), "%s: mem %d got %zu test accesses, the program has %zu",
               label, mem_, ops.size(), wanted.size());
    size_t count = std::min(ops.size(), wanted.size());
    for (size_t k = 0; k < count; k++) {
      const pin_op& want = wanted[k];
      const pin_op& got = ops[k];
      bool same = got.write == want.write && got.addr == want.addr &&
                  (!want.write || !want.known || got.data == want.data);
      if (!same) {
        env_.error("%s: mem %d access %zu is a %s of 0x%x, the model has a %s of 0x%x", label, mem_,
                   k, got.write ? "write" : "read", got.addr, want.write ? "write" : "read",
                   want.addr);
        break;
      }
    }
    return env_.errors - before;
  }

  void clear() {
    ops.clear();
    reads = 0;
  }

  int mem() const { return mem_; }

  std::vector<pin_op> ops;
  uint64_t reads = 0;

 private:
  hb_tb_env& env_;
  int mem_;
};

// Traces of every memory of a run
class run_traces {
 public:
  run_traces(hb_tb_env& env, uint32_t mask) : env_(env) {
    for (int i = 0; i < env.nmem; i++)
      if (mask >> i & 1) traces_.emplace_back(new pin_trace(env, i));
  }

  void sample() {
    for (auto& trace : traces_) trace->sample();
  }

  uint64_t reads() const {
    uint64_t total = 0;
    for (const auto& trace : traces_) total += trace->reads;
    return total;
  }

  void clear() {
    for (auto& trace : traces_) trace->clear();
  }

  std::vector<std::unique_ptr<pin_trace>>& traces() { return traces_; }

  int compare(int alg, const char* label) {
    int before = env_.errors;
    hb_ref_model model(env_.build, env_.mems, env_.nmem);
    for (auto& trace : traces_) trace->compare(model.op_stream(trace->mem(), alg), label);
    return env_.errors - before;
  }

  // A memory that the run left out gets no access at all
  int compare(int alg, const hb_run_result& result, const char* label) {
    int before = env_.errors;
    hb_ref_model model(env_.build, env_.mems, env_.nmem);
    for (auto& trace : traces_) {
      bool tested = result.mems[trace->mem()].tested;
      trace->compare(tested ? model.op_stream(trace->mem(), alg) : std::vector<hb_op>(), label);
    }
    return env_.errors - before;
  }

 private:
  hb_tb_env& env_;
  std::vector<std::unique_ptr<pin_trace>> traces_;
};

// Watches the stops through irq, with IRQ_EN.LOG alone
class wait_monitor {
 public:
  wait_monitor(hb_tb_env& env, log_reader& reader, run_traces& traces)
      : env_(env), reader_(reader), traces_(traces) {}

  void after_edge() {
    if (!enabled) return;
    bool irq = env_.top->irq;
    uint64_t reads = logged_reads();
    if (irq && !irq_) {
      rises++;
      rise_cycle = env_.clk_cycles;
      frees_at_rise = reader_.frees_started;
      reads_at_rise = reads;
      free_in_flight = reader_.frees_started != reader_.frees_done;
      // With every read failing, each credit is one read: the lane stops when the reads
      // issued minus the entries freed equal the depth
      if (every_read_fails) {
        uint64_t depth = static_cast<uint64_t>(env_.build.log_depth);
        env_.check(reads - reader_.frees_started <= depth && reads - reader_.frees_done >= depth,
                   "LOG_WAIT rose after %llu reads and %llu to %llu frees, a full log of %llu "
                   "entries needs exactly that many outstanding",
                   static_cast<unsigned long long>(reads),
                   static_cast<unsigned long long>(reader_.frees_done),
                   static_cast<unsigned long long>(reader_.frees_started),
                   static_cast<unsigned long long>(depth));
      }
    }
    if (!irq && irq_ && !first_fall && env_.clk_cycles >= mark_cycle) first_fall = env_.clk_cycles;
    if (reads > mark_reads && !first_read && mark_cycle) first_read = env_.clk_cycles;
    irq_ = irq;

    // Nothing reads the memory between a stop and the first free after it. A stop that
    // began while a free was still crossing may end through that free.
    if (irq && !free_in_flight && reader_.frees_started == frees_at_rise &&
        reads != reads_at_rise) {
      early_reads++;
      env_.error("a read reached the memory while the log waited and nothing had been freed");
      reads_at_rise = reads;
    }
  }

  // Start of a round of frees
  void mark() {
    mark_cycle = env_.clk_cycles;
    mark_reads = logged_reads();
    first_fall = 0;
    first_read = 0;
    reader_.first_done_cycle = 0;
  }

  // Reads of spare-test passes, which never log
  uint64_t logged_reads() const {
    uint64_t reads = traces_.reads();
    return reads > unlogged_reads ? reads - unlogged_reads : 0;
  }

  bool enabled = true;
  bool every_read_fails = false;
  uint64_t unlogged_reads = 0;
  int rises = 0;
  int early_reads = 0;
  uint64_t rise_cycle = 0;
  uint64_t frees_at_rise = 0;
  uint64_t reads_at_rise = 0;
  bool free_in_flight = false;
  uint64_t mark_cycle = 0;
  uint64_t mark_reads = 0;
  uint64_t first_fall = 0;
  uint64_t first_read = 0;

 private:
  hb_tb_env& env_;
  log_reader& reader_;
  run_traces& traces_;
  bool irq_ = false;
};

uint32_t read_status(hb_tb_env& env, bool via_tap) {
  return reg_read(env, via_tap, hb_reg::status);
}

bool run_busy(hb_tb_env& env, bool via_tap) { return read_status(env, via_tap) & hb_reg::st_busy; }

// At a stop, STATUS, LOG_STATUS and irq agree that every entry is taken
void check_stopped(hb_tb_env& env, log_reader& reader, const char* label) {
  uint32_t status = read_status(env, reader.via_tap);
  uint32_t log_status = reader.status();
  env.check((status & hb_reg::st_log_wait) && (status & hb_reg::st_busy),
            "%s: irq high with IRQ_EN.LOG alone but STATUS 0x%08x", label, status);
  env.check((log_status & hb_reg::log_count_mask) == static_cast<uint32_t>(env.build.log_depth),
            "%s: LOG_STATUS 0x%08x while the run waits, COUNT %d expected", label, log_status,
            env.build.log_depth);
  env.check(env.top->irq, "%s: irq fell while nothing was freed", label);
}

// After the frees of a stop, irq falls within 8 cycles and the stopped read issues within 16
// of the first write. That write took effect before its access completed, so the bounds are
// counted from the completion, with the memory's pipeline stages added for the read.
void check_resumed(hb_tb_env& env, wait_monitor& monitor, log_reader& reader, int stages,
                   const char* label) {
  uint64_t done = reader.first_done_cycle;
  uint64_t fall_limit = reader.via_tap ? done + 1000 : done + 8;
  uint64_t read_limit = reader.via_tap ? done + 1000 : done + 16 + stages;
  uint64_t now = env.clk_cycles;
  env.wait_for([&] { return monitor.first_fall != 0; }, fall_limit > now ? fall_limit - now : 0);
  env.check(monitor.first_fall && monitor.first_fall <= fall_limit,
            "%s: irq fell %lld cycles after the first LOG_FREE write completed, at most 8 allowed",
            label, monitor.first_fall ? static_cast<long long>(monitor.first_fall - done) : -1ll);
  now = env.clk_cycles;
  env.wait_for([&] { return monitor.first_read != 0; }, read_limit > now ? read_limit - now : 0);
  env.check(monitor.first_read && monitor.first_read <= read_limit,
            "%s: the stopped read reached the memory %lld cycles after the first LOG_FREE write "
            "completed, at most %d allowed",
            label, monitor.first_read ? static_cast<long long>(monitor.first_read - done) : -1ll,
            16 + stages);
}

// How software frees entries
enum class style { early, late, one_at_a_time, burst, random };

const char* style_name(style which) {
  switch (which) {
    case style::early: return "early";
    case style::late: return "late";
    case style::one_at_a_time: return "one at a time";
    case style::burst: return "in bursts";
    default: return "at random";
  }
}

struct phase {
  style kind;
  bool tap;
  uint64_t entries;
};

// Phases in order by entries read, then the repeat list over and over
struct drain_plan {
  std::vector<phase> phases;
  std::vector<phase> repeat;
  uint64_t late_min = 50;
  uint64_t late_span = 600;

  const phase& at(uint64_t seen) const {
    for (const phase& step : phases) {
      if (seen < step.entries) return step;
      seen -= step.entries;
    }
    uint64_t cycle = 0;
    for (const phase& step : repeat) cycle += step.entries;
    seen %= cycle;
    for (const phase& step : repeat) {
      if (seen < step.entries) return step;
      seen -= step.entries;
    }
    return repeat.back();
  }
};

struct drain_stats {
  int stops = 0;
  uint64_t longest_wait = 0;
  int per_style[5] = {};
  int tap_stops = 0;
};

// Software against the log until the run has ended and every entry is read and freed
drain_stats drain(hb_tb_env& env, log_reader& reader, wait_monitor& monitor, const drain_plan& plan,
                  int stages, uint64_t max_cycles, const char* label) {
  drain_stats stats;
  uint64_t end = env.clk_cycles + max_cycles;
  bool busy = true;
  while (busy && env.clk_cycles < end) {
    const phase& now = plan.at(reader.seen());
    reader.via_tap = now.tap;
    bool polling = now.kind == style::early || now.kind == style::random;
    if (polling) {
      if (now.kind == style::random) env.run_cycles(env.rng() % 300);
      int found = reader.scan();
      bool stopped = env.top->irq;
      monitor.mark();
      if (now.kind == style::early)
        reader.free_all();
      else
        reader.free_some();
      if (stopped && reader.first_done_cycle) {
        stats.stops++;
        stats.per_style[static_cast<int>(now.kind)]++;
        if (now.tap) stats.tap_stops++;
        check_resumed(env, monitor, reader, stages, label);
      }
      if (!found && !reader.outstanding()) busy = run_busy(env, reader.via_tap);
      continue;
    }

    // Wait for a stop, or for the end of the run. LOG_WAIT may take 8 cycles to fall after
    // a free, so a stop counts only when irq is still high 10 cycles after the last one.
    if (!env.wait_for([&] { return env.top->irq != 0; }, 400)) {
      busy = run_busy(env, reader.via_tap);
      continue;
    }
    if (env.clk_cycles < reader.free_done_cycle + 10)
      env.run_cycles(reader.free_done_cycle + 10 - env.clk_cycles);
    if (!env.top->irq) continue;
    stats.stops++;
    stats.per_style[static_cast<int>(now.kind)]++;
    if (now.tap) stats.tap_stops++;
    if (now.kind == style::late) env.run_cycles(plan.late_min + env.rng() % plan.late_span);
    stats.longest_wait = std::max(stats.longest_wait, env.clk_cycles - monitor.rise_cycle);
    check_stopped(env, reader, label);
    reader.scan();
    monitor.mark();
    if (now.kind == style::one_at_a_time)
      reader.free_oldest();
    else
      reader.free_all();
    check_resumed(env, monitor, reader, stages, label);
  }
  if (busy)
    env.error("%s: the logged run did not end within %llu cycles", label,
              static_cast<unsigned long long>(max_cycles));

  // Whatever is left after the end
  reader.via_tap = false;
  reader.scan();
  reader.free_all();
  uint32_t log_status = reader.status();
  env.check((log_status & hb_reg::log_count_mask) == 0 &&
                (log_status >> hb_reg::log_next_lsb & 0xFF) == (reader.seen() & 0xFF),
            "%s: LOG_STATUS 0x%08x after every entry was freed, COUNT 0 and NEXT 0x%02llx expected",
            label, log_status, static_cast<unsigned long long>(reader.seen() & 0xFF));
  return stats;
}

void report(hb_tb_env& env, const char* label, const log_reader& reader,
            const wait_monitor& monitor, const drain_stats& stats) {
  std::string styles;
  for (int k = 0; k < 5; k++) {
    if (!stats.per_style[k]) continue;
    char part[48];
    std::snprintf(part, sizeof part, "%s%d %s", styles.empty() ? "" : ", ", stats.per_style[k],
                  style_name(static_cast<style>(k)));
    styles += part;
  }
  env.info("%s: %llu entries read, %d stops seen by irq, %d handled (%s; %d through the TAP), "
           "longest stop %llu cycles",
           label, static_cast<unsigned long long>(reader.seen()), monitor.rises, stats.stops,
           styles.c_str(), stats.tap_stops, static_cast<unsigned long long>(stats.longest_wait));
}

// Two stuck cells in every word, bit 0 at 0 and bit 1 at 1, so every read of a solid
// background fails
void fail_every_read(hb_tb_env& env, int mem) {
  hb_mem_model& model = env.srams[mem]->mem;
  for (uint32_t addr = 0; addr < static_cast<uint32_t>(env.mems[mem].depth); addr++) {
    for (int bit = 0; bit < 2; bit++) {
      hb_fault fault;
      fault.kind = hb_fault_kind::stuck_at;
      fault.victim = model.cell_of(addr, bit);
      fault.value = bit;
      fault.label = "every read";
      model.inject(fault);
    }
  }
}

uint64_t read_count(hb_tb_env& env, int mem, int alg) {
  uint64_t reads = 0;
  for (const hb_op& op : hb_ref_model(env.build, env.mems, env.nmem).op_stream(mem, alg))
    if (op.kind != hb_op_kind::write) reads++;
  return reads;
}

// Smallest memory with the longest pipeline, L = 2 and two stages
int longest_pipeline(hb_tb_env& env) {
  int pick = -1;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_cfg& cfg = env.mems[i];
    if (cfg.rlat != 2 || cfg.stages != 2) continue;
    if (pick < 0 || cfg.depth < env.mems[pick].depth) pick = i;
  }
  return pick;
}

int smallest_memory(hb_tb_env& env) {
  int pick = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].depth < env.mems[pick].depth) pick = i;
  return pick;
}

hb_run_cfg logged_cfg(hb_tb_env& env, int alg, uint32_t mem_mask) {
  hb_run_cfg run_cfg = march_cfg(env, groups_of(env, mem_mask), mem_mask);
  run_cfg.alg = alg;
  run_cfg.log_en = true;
  run_cfg.max_fails = 1u << 24;
  return run_cfg;
}

// As start_run, with the interrupt enables of the test, so irq never shows the DONE of the
// run before
bool start_logged(hb_tb_env& env, const hb_run_cfg& run_cfg, uint32_t irq_en) {
  uint32_t cfg_value = (run_cfg.alg & 0x1F) | (run_cfg.ustart & 0x3F) << 8 |
                       (run_cfg.log_en ? run_log_en : 0) | (run_cfg.bira_en ? 1u << 17 : 0) |
                       (run_cfg.repair_en ? 1u << 18 : 0);
  arm_snapshots(env);
  bool refused = env.apb->write(hb_reg::irq_en, irq_en);
  refused |= env.apb->write(hb_reg::err, hb_reg::err_all);
  refused |= env.apb->write(hb_reg::run_cfg, cfg_value);
  refused |= env.apb->write(hb_reg::group_en, run_cfg.group_en);
  refused |= env.apb->write(hb_reg::mem_en, run_cfg.mem_en);
  refused |= env.apb->write(hb_reg::budget, run_cfg.budget);
  env.check(!refused, "run registers were refused while the engine was free");
  return !env.apb->write(hb_reg::cmd, hb_reg::cmd_start);
}

uint64_t logged_bound(hb_tb_env& env, const hb_run_cfg& run_cfg, uint64_t fails) {
  return run_cycle_bound(env, run_cfg) + 3000 * fails + 200000;
}

// Test of one memory whose every read fails
struct fill_setup {
  int mem = -1;
  int alg = HB_ALG_MARCHCM;
  hb_run_cfg run_cfg;
  hb_run_result expected;
  std::vector<hb_fail> list;
};

bool prepare_fill(hb_tb_env& env, fill_setup& setup, int mem, int alg, const char* label) {
  setup.mem = mem;
  setup.alg = alg;
  fail_every_read(env, mem);
  env.masters[mem]->traffic = false;
  setup.run_cfg = logged_cfg(env, alg, 1u << mem);
  return env.check(mem >= 0, "%s: no memory", label);
}

bool predict_fill(hb_tb_env& env, fill_setup& setup, const char* label) {
  setup.expected = predict_run(env, setup.run_cfg);
  setup.list = expected_log(setup.expected);
  uint64_t reads = read_count(env, setup.mem, setup.alg);
  return env.check(setup.list.size() == reads,
                   "%s: the model fails %zu of %llu reads, every read must fail", label,
                   setup.list.size(), static_cast<unsigned long long>(reads));
}

}  // namespace

// DR-5: every read fails into the full log at the longest pipeline

HB_TB_TEST(log_fill) {
  env.watchdog_cycles = 80000000;
  if (!env.power_up(false)) return;
  fill_setup setup;
  int mem = longest_pipeline(env);
  if (mem < 0) {
    env.error("no memory with L = 2 and two stages in this build");
    return;
  }
  int alg = static_cast<int>(env.plusarg_int("alg", HB_ALG_MARCHCM));
  prepare_fill(env, setup, mem, alg, "log fill");
  log_reader reader(env);
  run_traces traces(env, 1u << mem);
  wait_monitor monitor(env, reader, traces);
  monitor.every_read_fails = true;
  env.before_clk.push_back([&] { traces.sample(); });
  env.after_clk.push_back([&] { monitor.after_edge(); });

  // Some stops last several times the watchdog limit, which must not count them
  env.apb->write(hb_reg::wdog, 256);
  if (!start_logged(env, setup.run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START with LOG_EN refused");
    return;
  }
  uint64_t fails = read_count(env, mem, setup.alg);
  env.info("log fill: mem %d (%d words, L 2, 2 stages), %llu fails into %d entries", mem,
           env.mems[mem].depth, static_cast<unsigned long long>(fails), env.build.log_depth);

  uint64_t depth = static_cast<uint64_t>(env.build.log_depth);
  drain_plan plan;
  plan.late_span = 1000;
  plan.phases = {{style::late, false, 2 * depth},   {style::early, false, 2 * depth},
                 {style::one_at_a_time, false, 2 * depth}, {style::burst, false, 2 * depth},
                 {style::late, true, depth + 2},    {style::one_at_a_time, true, 4},
                 {style::early, true, depth / 2},   {style::burst, true, depth + 2}};
  plan.repeat = {{style::late, false, 2 * depth},
                 {style::early, false, 2 * depth},
                 {style::one_at_a_time, false, 2 * depth},
                 {style::burst, false, 2 * depth}};
  drain_stats stats = drain(env, reader, monitor, plan, env.mems[mem].stages,
                            logged_bound(env, setup.run_cfg, fails), "log fill");

  if (!predict_fill(env, setup, "log fill")) return;
  reader.compare(setup.list, "log fill");
  traces.compare(setup.alg, "log fill");
  compare_results(env, setup.expected, false, "log fill");
  report(env, "log fill", reader, monitor, stats);
  env.check(stats.stops > 0 && monitor.rises > 0, "the log never made the run wait");
  for (int k = 0; k < 4; k++)
    env.check(stats.per_style[k] > 0, "no stop was handled %s", style_name(static_cast<style>(k)));
  env.check(stats.tap_stops > 0, "no stop was handled through the TAP");

  // DONE reaches irq only through IRQ_EN.DONE
  monitor.enabled = false;
  env.check(!env.top->irq, "irq high after the run with IRQ_EN.LOG alone");
  env.apb->write(hb_reg::irq_en, hb_reg::irq_done);
  env.run_cycles(4);
  env.check(env.top->irq, "irq low after the run with IRQ_EN.DONE");
  env.apb->write(hb_reg::irq_en, 0);
  env.run_cycles(4);
  env.check(!env.top->irq, "irq high with IRQ_EN clear");
}

HB_TB_TEST(log_watchdog) {
  env.watchdog_cycles = 30000000;
  if (!env.power_up(false)) return;
  fill_setup setup;
  int mem = smallest_memory(env);
  prepare_fill(env, setup, mem, HB_ALG_MARCHCM, "log watchdog");
  log_reader reader(env);
  run_traces traces(env, 1u << mem);
  wait_monitor monitor(env, reader, traces);
  monitor.every_read_fails = true;
  env.before_clk.push_back([&] { traces.sample(); });
  env.after_clk.push_back([&] { monitor.after_edge(); });

  const uint32_t limit = 100;
  env.apb->write(hb_reg::wdog, limit);
  if (!start_logged(env, setup.run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START with LOG_EN refused");
    return;
  }
  drain_plan plan;
  plan.late_min = 3 * limit;
  plan.late_span = 4 * limit;
  plan.repeat = {{style::late, false, 1}};
  drain_stats stats = drain(env, reader, monitor, plan, env.mems[mem].stages,
                            logged_bound(env, setup.run_cfg, read_count(env, mem, setup.alg)),
                            "log watchdog");
  if (!predict_fill(env, setup, "log watchdog")) return;
  reader.compare(setup.list, "log watchdog");
  compare_results(env, setup.expected, false, "log watchdog");
  report(env, "log watchdog", reader, monitor, stats);
  env.check(stats.longest_wait > 3 * limit, "the longest stop lasted %llu cycles, WDOG is %u",
            static_cast<unsigned long long>(stats.longest_wait), limit);
}

// A fail on the last read of the last element with the log full

HB_TB_TEST(log_last_read) {
  env.watchdog_cycles = 30000000;
  if (!env.power_up(false)) return;
  int mem = longest_pipeline(env);
  if (mem < 0) {
    env.error("no memory with L = 2 and two stages in this build");
    return;
  }
  const hb_mem_cfg& cfg = env.mems[mem];
  uint64_t depth = static_cast<uint64_t>(env.build.log_depth);
  hb_tb_sram& sram = *env.srams[mem];
  env.masters[mem]->traffic = false;

  // The last depth + 1 reads of March C- fail, all in its last element
  hb_ref_model model(env.build, env.mems, env.nmem);
  std::vector<hb_op> stream = model.op_stream(mem, HB_ALG_MARCHCM);
  std::vector<const hb_op*> reads;
  for (const hb_op& op : stream)
    if (op.kind != hb_op_kind::write) reads.push_back(&op);
  uint64_t first_bad = reads.size() - depth;
  sram.corrupt_read = sram.test_reads + first_bad;
  sram.corrupt_count = depth + 1;
  sram.corrupt_bits = hb_word();
  for (int k = 0; k < 3; k++)
    sram.corrupt_bits.set_bit(static_cast<int>(env.rng() % cfg.width), true);
  std::vector<hb_fail> list;
  for (uint64_t k = first_bad - 1; k < reads.size(); k++) {
    hb_fail fail;
    fail.sequence = list.size();
    fail.mem = mem;
    fail.element = reads[k]->element;
    fail.iteration = reads[k]->iteration;
    fail.op_index = reads[k]->op_index;
    fail.addr = reads[k]->addr;
    fail.bits = sram.corrupt_bits;
    list.push_back(fail);
  }
  env.check(reads.back()->element == 5, "the last read of March C- is in element %d",
            reads.back()->element);

  log_reader reader(env);
  reader.full_words = true;
  run_traces traces(env, 1u << mem);
  wait_monitor monitor(env, reader, traces);
  uint64_t reads_at_stop = 0;
  env.before_clk.push_back([&] { traces.sample(); });
  env.after_clk.push_back([&] {
    bool rose = env.top->irq && monitor.rises == 0;
    monitor.after_edge();
    if (rose && monitor.rises) reads_at_stop = traces.reads();
  });
  hb_run_cfg run_cfg = logged_cfg(env, HB_ALG_MARCHCM, 1u << mem);
  if (!start_logged(env, run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START with LOG_EN refused");
    return;
  }
  drain_plan plan;
  plan.repeat = {{style::one_at_a_time, false, 1}};
  drain_stats stats =
      drain(env, reader, monitor, plan, cfg.stages, logged_bound(env, run_cfg, depth), "last read");
  hb_run_result clean = predict_run(env, run_cfg);
  env.check(clean.mems[mem].fails.empty(), "the model fails %zu reads of a memory without faults",
            clean.mems[mem].fails.size());
  reader.compare(list, "last read");
  traces.compare(HB_ALG_MARCHCM, "last read");
  env.check(monitor.rises == 1 && reads_at_stop == reads.size() - 1,
            "the log stopped %d times, the first after %llu reads, once before read %zu expected",
            monitor.rises, static_cast<unsigned long long>(reads_at_stop), reads.size());

  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * mem);
  env.check((status & (hb_reg::st_done | hb_reg::st_pass | hb_reg::st_aborted)) == hb_reg::st_done,
            "STATUS 0x%08x after the run, DONE set, PASS and ABORTED clear expected", status);
  env.check((stat & 0xFFFF) == depth + 1 && (stat >> hb_reg::ms_done & 1) &&
                (stat >> hb_reg::ms_fail & 1),
            "MEM_STAT 0x%08x, %llu fails, DONE and FAIL expected", stat,
            static_cast<unsigned long long>(depth + 1));
  report(env, "last read", reader, monitor, stats);
  sram.corrupt_read = 0;
  sram.corrupt_count = 1;
}

// An abort through the TAP while the log waits, then a restart

HB_TB_TEST(log_abort) {
  env.watchdog_cycles = 40000000;
  if (!env.power_up(false)) return;
  fill_setup setup;
  int mem = longest_pipeline(env);
  if (mem < 0) mem = smallest_memory(env);
  prepare_fill(env, setup, mem, HB_ALG_MARCHCM, "log abort");
  uint64_t depth = static_cast<uint64_t>(env.build.log_depth);
  log_reader reader(env);
  run_traces traces(env, 1u << mem);
  wait_monitor monitor(env, reader, traces);
  monitor.every_read_fails = true;
  env.before_clk.push_back([&] { traces.sample(); });
  env.after_clk.push_back([&] { monitor.after_edge(); });

  if (!start_logged(env, setup.run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START with LOG_EN refused");
    return;
  }
  if (!env.wait_for([&] { return env.top->irq != 0; }, 20000)) {
    env.error("the log never made the run wait");
    return;
  }
  if (!predict_fill(env, setup, "log abort")) return;
  check_stopped(env, reader, "before the abort");
  reader.scan();
  uint64_t reads = traces.reads();

  // The abort ends the stopped run at once and keeps the entries
  env.run_cycles(env.rng() % 200);
  env.check(!env.tap->write(hb_reg::cmd, hb_reg::cmd_abort), "CMD.ABORT through the TAP refused");
  uint64_t abort_done = env.clk_cycles;
  env.wait_for([&] { return !get_bit(env.top->own_req, mem); }, 200);
  env.check(!get_bit(env.top->own_req, mem), "own_req still high %llu cycles after the abort",
            static_cast<unsigned long long>(env.clk_cycles - abort_done));
  uint32_t status = env.tap->read(hb_reg::status);
  uint32_t ended = hb_reg::st_done | hb_reg::st_aborted;
  env.check((status & (ended | hb_reg::st_busy | hb_reg::st_pass | hb_reg::st_log_wait)) == ended,
            "STATUS 0x%08x after the abort, DONE and ABORTED alone expected", status);
  env.check(!env.top->irq, "irq high after the abort with IRQ_EN.LOG alone");
  env.check(traces.reads() == reads, "%llu reads reached the memory after the stop and the abort",
            static_cast<unsigned long long>(traces.reads() - reads));
  env.check((env.tap->read(hb_reg::mem_done) >> mem & 1) == 0,
            "MEM_DONE set for the aborted memory");
  uint32_t log_status = reader.status();
  env.check(log_status == (depth | (depth & 0xFF) << hb_reg::log_next_lsb),
            "LOG_STATUS 0x%08x after the abort, COUNT and NEXT %llu expected", log_status,
            static_cast<unsigned long long>(depth));
  reader.via_tap = true;
  reader.verify_slots();
  reader.via_tap = false;
  size_t kept = std::min<size_t>(depth, setup.list.size());
  std::vector<hb_fail> head(setup.list.begin(), setup.list.begin() + kept);
  reader.compare(head, "aborted run");

  // The restart empties the log before its window can open
  hb_tb_master& master = *env.masters[mem];
  master.grant_delay_min = master.grant_delay_max = 60 * env.build.log_depth + 400;
  reader.restart();
  traces.clear();
  if (!start_logged(env, setup.run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START after the abort refused");
    return;
  }
  log_status = reader.status();
  env.check(log_status == 0, "LOG_STATUS 0x%08x right after the restart, the log must be empty",
            log_status);
  for (uint64_t slot = 0; slot < depth; slot++) {
    uint32_t first = reader.read(hb_reg::log + hb_reg::log_slot_bytes * slot);
    env.check(first == 0, "log slot %llu word 0 reads 0x%08x right after the restart",
              static_cast<unsigned long long>(slot), first);
  }
  env.check(traces.reads() == 0, "the restart read the memory before the grant");
  master.grant_delay_min = 0;
  master.grant_delay_max = 6;

  // Results of a run without the abort
  drain_plan plan;
  plan.repeat = {{style::burst, false, depth}, {style::early, false, depth}};
  drain_stats stats = drain(env, reader, monitor, plan, env.mems[mem].stages,
                            logged_bound(env, setup.run_cfg, setup.list.size()), "restart");
  if (!predict_fill(env, setup, "restart")) return;
  reader.compare(setup.list, "restart");
  traces.compare(setup.alg, "restart");
  compare_results(env, setup.expected, true, "restart after abort");
  report(env, "restart", reader, monitor, stats);
}

// A reset of each domain alone while the log waits

namespace {

bool wait_stop(hb_tb_env& env, uint64_t cycles, const char* label) {
  return env.check(env.wait_for([&] { return env.top->irq != 0; }, cycles),
                   "%s: the run did not stop on the full log", label);
}

}  // namespace

HB_TB_TEST(log_resets) {
  env.watchdog_cycles = 60000000;
  if (!env.power_up(false)) return;
  fill_setup setup;
  int mem = smallest_memory(env);
  prepare_fill(env, setup, mem, HB_ALG_MARCHCM, "log resets");
  log_reader reader(env);
  run_traces traces(env, 1u << mem);
  wait_monitor monitor(env, reader, traces);
  monitor.every_read_fails = true;
  env.before_clk.push_back([&] { traces.sample(); });
  env.after_clk.push_back([&] { monitor.after_edge(); });
  if (!start_logged(env, setup.run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START with LOG_EN refused");
    return;
  }

  // presetn, then trst_n, each alone in a stop: nothing lost, the stop goes on
  for (int which = 0; which < 2; which++) {
    const char* name = which == 0 ? "presetn" : "trst_n";
    if (!wait_stop(env, 20000, name)) return;
    reader.scan();
    uint64_t reads = traces.reads();
    if (which == 0) {
      env.set_presetn(false);
      env.run_pclk(2 + env.rng() % 4);
      env.set_presetn(true);
    } else {
      env.set_trst_n(false);
      env.run_tck(2 + env.rng() % 4);
      env.set_trst_n(true);
      env.tap->wait(env.tap->queue_reset());
    }
    env.run_cycles(20);
    reader.via_tap = which == 1;
    reader.verify_slots();
    check_stopped(env, reader, name);
    env.check(traces.reads() == reads, "%s: a read issued during the stop", name);
    reader.via_tap = false;
    monitor.mark();
    reader.free_all();
    check_resumed(env, monitor, reader, env.mems[mem].stages, name);
  }

  // DR-6: a reset just after or during a log read loses nothing
  int trials = 0;
  for (int which = 0; which < 2; which++) {
    for (int offset = 0; offset < 12; offset += 1 + which) {
      if (!wait_stop(env, 20000, "read reset")) return;
      reader.scan();
      int slot = static_cast<int>(env.rng() % env.build.log_depth);
      uint32_t addr = hb_reg::log + hb_reg::log_slot_bytes * slot + 4 * (env.rng() % 5);
      if (which == 0) {
        auto xfer = env.apb->issue(false, addr);
        env.run_pclk(offset);
        env.set_presetn(false);
        env.run_pclk(2);
        env.set_presetn(true);
        env.apb->wait(xfer);
      } else {
        if (env.tap->current_ir != hb_reg::ir_regacc) env.tap->ir_scan(hb_reg::ir_regacc);
        auto scan = env.tap->queue_dr(hb_tb_tap::regacc_bits(true, false, addr, 0));
        env.tap->queue_idle(hb_reg::ra_min_idle);
        // Offsets run from a few cycles before Update-DR to a few after it
        size_t length = scan->bits.size();
        env.wait_for([&] { return scan->position + 8 >= length; }, 20000);
        env.run_tck(offset);
        env.set_trst_n(false);
        env.run_tck(2);
        env.set_trst_n(true);
        env.tap->wait(env.tap->queue_reset());
      }
      trials++;
      env.run_cycles(40);
      reader.verify_slots();
      check_stopped(env, reader,
                    which == 0 ? "presetn after a log read" : "trst_n after a log read");
      monitor.mark();
      reader.free_oldest();
      check_resumed(env, monitor, reader, env.mems[mem].stages, "read reset");
    }
  }
  env.info("log resets: %d resets around log reads, %llu entries read so far", trials,
           static_cast<unsigned long long>(reader.seen()));

  // Everything read so far is the head of the model's list
  if (!wait_stop(env, 20000, "rst_n")) return;
  if (!predict_fill(env, setup, "log resets")) return;
  reader.scan();
  size_t seen = static_cast<size_t>(reader.seen());
  std::vector<hb_fail> head(setup.list.begin(),
                            setup.list.begin() + std::min(seen, setup.list.size()));
  reader.compare(head, "before rst_n");

  // rst_n alone in a stop resets everything
  env.set_rst_n(false);
  env.run_cycles(4);
  env.check(!env.top->irq && get_bits(env.top->own_req, 0, env.nmem) == 0,
            "irq or own_req high while rst_n is low");
  env.set_rst_n(true);
  if (!env.wait_ready(40)) {
    env.error("ready did not return after rst_n");
    return;
  }
  env.run_cycles(10);
  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t log_status = env.apb->read(hb_reg::log_status);
  env.check(status == (hb_reg::st_ready | hb_reg::st_ready_pass) && log_status == 0,
            "STATUS 0x%08x and LOG_STATUS 0x%08x after rst_n in a stop, reset values expected",
            status, log_status);
  env.check(env.apb->read(hb_reg::irq_en) == 0 && env.apb->read(hb_reg::run_cfg) == 4 &&
                env.apb->read(hb_reg::err) == 0,
            "IRQ_EN, RUN_CFG or ERR not at the reset value after rst_n");
  reader.restart();
  reader.expect_empty("after rst_n");
  env.check(!env.top->irq, "irq high after rst_n");

  // A logged run after the reset starts from an empty log
  traces.clear();
  monitor.every_read_fails = true;
  if (!start_logged(env, setup.run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START with LOG_EN refused after rst_n");
    return;
  }
  drain_plan plan;
  plan.repeat = {{style::burst, false, 1}};
  drain_stats stats = drain(env, reader, monitor, plan, env.mems[mem].stages,
                            logged_bound(env, setup.run_cfg, setup.list.size()), "after rst_n");
  if (!predict_fill(env, setup, "after rst_n")) return;
  reader.compare(setup.list, "after rst_n");
  traces.compare(setup.alg, "after rst_n");
  compare_results(env, setup.expected, false, "after rst_n");
  report(env, "after rst_n", reader, monitor, stats);
}

// Random faults on random memories with random free timing

HB_TB_TEST(log_random) {
  env.watchdog_cycles = 200000000;
  if (!env.power_up(false)) return;
  int runs = static_cast<int>(env.plusarg_int("runs", 6));
  const int algs[9] = {HB_ALG_MATS,   HB_ALG_MATSP,  HB_ALG_MATSPP, HB_ALG_MARCHX, HB_ALG_MARCHCM,
                       HB_ALG_MARCHC, HB_ALG_MARCHA, HB_ALG_MARCHB, HB_ALG_PROC1};
  std::vector<int> pool;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].depth <= 1024) pool.push_back(i);
  uint64_t total_entries = 0;

  for (int run = 0; run < runs; run++) {
    clear_faults(env);
    uint32_t mask = 0;
    int count = 1 + static_cast<int>(env.rng() % 3);
    for (int k = 0; k < count; k++) mask |= 1u << pool[env.rng() % pool.size()];
    for (int i = 0; i < env.nmem; i++) {
      if (!(mask >> i & 1)) continue;
      std::vector<hb_fault> faults = campaign_faults(env, i);
      int injected = static_cast<int>(env.rng() % 6);
      for (int k = 0; k < injected && !faults.empty(); k++)
        env.srams[i]->mem.inject(faults[env.rng() % faults.size()]);
    }
    int alg = algs[env.rng() % 9];
    hb_run_cfg run_cfg = logged_cfg(env, alg, mask);

    // Now and then a budget that leaves some memories out
    if (env.rng() % 3 == 0) run_cfg.budget = 1 + static_cast<uint32_t>(env.rng() % 6);
    char label[80];
    std::snprintf(label, sizeof label, "run %d, ALG %d, memories 0x%08x, budget %u", run, alg,
                  mask, run_cfg.budget);

    log_reader reader(env);
    run_traces traces(env, mask);
    wait_monitor monitor(env, reader, traces);
    size_t before_hooks = env.before_clk.size();
    size_t after_hooks = env.after_clk.size();
    env.before_clk.push_back([&] { traces.sample(); });
    env.after_clk.push_back([&] { monitor.after_edge(); });
    if (!start_logged(env, run_cfg, hb_reg::irq_log)) {
      env.error("%s: CMD.START refused", label);
      env.before_clk.resize(before_hooks);
      env.after_clk.resize(after_hooks);
      break;
    }

    // Random phases, a few of them through the TAP
    uint64_t depth = static_cast<uint64_t>(env.build.log_depth);
    drain_plan plan;
    for (int k = 0; k < 6; k++) {
      phase step;
      step.kind = static_cast<style>(env.rng() % 5);
      step.tap = env.rng() % 6 == 0;
      step.entries = 1 + env.rng() % (step.tap ? depth : 3 * depth);
      plan.repeat.push_back(step);
    }
    drain_stats stats =
        drain(env, reader, monitor, plan, 2, logged_bound(env, run_cfg, 20000), label);
    hb_run_result expected = predict_run(env, run_cfg);
    std::vector<hb_fail> list = expected_log(expected);
    reader.compare(list, label);
    traces.compare(alg, expected, label);
    compare_results(env, expected, false, label);
    report(env, label, reader, monitor, stats);
    total_entries += reader.seen();

    // The hooks refer to this run's objects
    env.before_clk.resize(before_hooks);
    env.after_clk.resize(after_hooks);
  }
  env.info("log random: %d runs, %llu entries compared", runs,
           static_cast<unsigned long long>(total_entries));
  env.check(total_entries > 0, "no run logged a fail");
}

// The 10N+64 bound of March C- with LOG_EN and no fail

HB_TB_TEST(log_cycles) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;
  int max_depth = static_cast<int>(env.plusarg_int("max_depth", 1 << 30));
  std::vector<int> candidates;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].rlat == 2 && env.mems[i].stages == 2 && env.mems[i].depth <= max_depth)
      candidates.push_back(i);
  if (candidates.empty()) {
    env.error("no memory of up to %d words with L = 2 and two stages in this build", max_depth);
    return;
  }
  std::sort(candidates.begin(), candidates.end(),
            [&](int a, int b) { return env.mems[a].depth < env.mems[b].depth; });
  std::vector<int> picks = {candidates.front()};
  for (int i : candidates)
    if (env.mems[i].depth & (env.mems[i].depth - 1)) {
      picks.push_back(i);
      break;
    }
  picks.push_back(candidates.back());
  picks.erase(std::unique(picks.begin(), picks.end()), picks.end());

  uint64_t start_edge = 0;
  uint64_t req_edge = 0;
  uint64_t irq_edge = 0;
  int watched = -1;
  bool armed = false;
  env.before_clk.push_back([&] {
    const Vhb_top& top = *env.top;
    if (armed && !start_edge && top.psel && top.penable && top.pwrite && top.paddr == hb_reg::cmd &&
        (top.pwdata & hb_reg::cmd_start))
      start_edge = env.clk_cycles + 1;
  });
  env.after_clk.push_back([&] {
    if (start_edge && !req_edge && watched >= 0 && get_bit(env.top->own_req, watched))
      req_edge = env.clk_cycles;
    if (start_edge && !irq_edge && env.irq_rise_cycle == env.clk_cycles) irq_edge = env.clk_cycles;
  });

  for (int mem : picks) {
    hb_tb_master& master = *env.masters[mem];
    master.traffic = false;
    master.grant_delay_max = 0;
    watched = mem;
    uint64_t depth = env.mems[mem].depth;
    uint64_t cycles[2] = {0, 0};
    uint64_t from_request[2] = {0, 0};
    for (int logged = 0; logged < 2; logged++) {
      env.run_cycles(20);
      hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
      run_cfg.log_en = logged;
      arm_snapshots(env);
      start_edge = req_edge = irq_edge = 0;
      env.apb->write(hb_reg::err, hb_reg::err_all);
      env.apb->write(hb_reg::run_cfg, HB_ALG_MARCHCM | (logged ? run_log_en : 0));
      env.apb->write(hb_reg::group_en, run_cfg.group_en);
      env.apb->write(hb_reg::mem_en, run_cfg.mem_en);
      env.apb->write(hb_reg::budget, run_cfg.budget);
      env.apb->write(hb_reg::irq_en, hb_reg::irq_done | hb_reg::irq_log);
      armed = true;
      if (env.apb->write(hb_reg::cmd, hb_reg::cmd_start)) {
        env.error("CMD.START refused");
        armed = false;
        continue;
      }
      env.wait_for([&] { return irq_edge != 0; }, 12 * depth + 2000);
      armed = false;
      if (!irq_edge || !start_edge || !req_edge) {
        env.error("mem %d: irq did not rise after the start", mem);
        continue;
      }
      cycles[logged] = irq_edge - start_edge;
      from_request[logged] = irq_edge - req_edge;
      compare_results(env, predict_run(env, run_cfg), false,
                      logged ? "logged cycle target" : "cycle target");
      uint32_t log_status = env.apb->read(hb_reg::log_status);
      env.check(log_status == 0, "LOG_STATUS 0x%08x after a run without fails", log_status);
    }
    uint64_t bound = 10 * depth + 64;
    std::printf("INFO  March C- cycle target with LOG_EN: mem %d, N = %llu, L = 2, 2 stages: %llu "
                "cycles, bound %llu (without LOG_EN %llu)\n",
                mem, static_cast<unsigned long long>(depth),
                static_cast<unsigned long long>(cycles[1]),
                static_cast<unsigned long long>(bound), static_cast<unsigned long long>(cycles[0]));
    env.check(cycles[1] && cycles[1] <= bound,
              "mem %d: March C- with LOG_EN took %llu cycles, bound 10N+64 = %llu", mem, static_cast<unsigned long long>(cycles[1]),
              static_cast<unsigned long long>(bound));
    env.check(from_request[0] == from_request[1],
              "mem %d: own_req to irq took %llu cycles with LOG_EN and %llu without",
              mem, static_cast<unsigned long long>(from_request[1]),
              static_cast<unsigned long long>(from_request[0]));
    master.traffic = true;
    master.grant_delay_max = 6;
  }
}

// A logged run that tests nothing, right after a run of several memories without LOG_EN

HB_TB_TEST(log_empty) {
  env.watchdog_cycles = 4000000;
  if (!env.power_up(false)) return;
  uint32_t mask = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].group == 0 && env.mems[i].depth <= 512) mask |= 1u << i;
  if (!env.check(mask != 0, "no memory of at most 512 words in group 0")) return;
  march_and_compare(env, march_cfg(env, 1, mask), false, false, "run before the empty one");

  int first = static_cast<int>(env.plusarg_int("first_variant", 0));
  for (int variant = first; variant < 2; variant++) {
    hb_run_cfg run_cfg = logged_cfg(env, HB_ALG_MARCHCM, mask);
    if (variant == 0)
      run_cfg.group_en = 0;
    else
      run_cfg.mem_en = 0;
    const char* label = variant == 0 ? "logged run with GROUP_EN 0" : "logged run with MEM_EN 0";
    if (!start_logged(env, run_cfg, hb_reg::irq_done | hb_reg::irq_log)) {
      env.error("%s: CMD.START refused", label);
      continue;
    }
    if (!wait_run_done(env, 2000)) continue;
    hb_run_result expected = predict_now(env, run_cfg);
    compare_results(env, expected, false, label);
    uint32_t log_status = env.apb->read(hb_reg::log_status);
    env.check(log_status == 0, "%s: LOG_STATUS 0x%08x", label, log_status);
    env.check(get_bits(env.top->own_req, 0, env.nmem) == 0, "%s raised own_req", label);
  }
}

// Every pass of a repair run is logged. Every read fails through two stuck bits in every
// word, so the only cover is the two spare columns, and their own cells are stuck at 1, so
// the retest fails on every r0 and the memory ends unrepairable. The small build has no
// spare column and ends unrepairable after the first pass.

HB_TB_TEST(log_repair) {
  env.watchdog_cycles = 60000000;
  if (!env.power_up(false)) return;
  bool retest = env.build.spare_cols >= 2;
  int mem = retest ? longest_pipeline(env) : smallest_memory(env);
  if (mem < 0) {
    env.error("no memory with L = 2 and two stages in this build");
    return;
  }
  const hb_mem_cfg& cfg = env.mems[mem];
  hb_tb_sram& sram = *env.srams[mem];

  // The fuses must be loaded before a run with BIRA_EN
  env.check(!env.apb->write(hb_reg::cmd, hb_reg::cmd_repair_apply), "CMD.REPAIR_APPLY refused");
  uint32_t fuse_status = 0;
  for (int poll = 0; poll < 400; poll++) {
    fuse_status = env.apb->read(hb_reg::fuse_status);
    if (!(fuse_status & hb_reg::fs_busy)) break;
    env.run_cycles(40);
  }
  if (!env.check(fuse_status == hb_reg::fs_loaded, "FUSE_STATUS 0x%08x after REPAIR_APPLY",
                 fuse_status))
    return;

  fill_setup setup;
  prepare_fill(env, setup, mem, HB_ALG_MARCHCM, "log repair");
  setup.run_cfg.bira_en = true;
  setup.run_cfg.repair_en = true;

  // Spare test of the session, from the table that the fuse load left
  int spares = env.build.spare_rows + env.build.spare_cols;
  hb_spare_set start(spares);
  for (int spare = 0; spare < spares; spare++)
    start[spare] = hb_repair_entry::from_reg(env.apb->read(hb_reg::repair + 16u * mem + 4u * spare));
  hb_spare_test spare_test(cfg, env.build.spare_rows, env.build.spare_cols, start);
  int test_passes = spare_test.has_image(1) + spare_test.has_image(2);
  size_t spare_test_end = sram.update_values.size() + test_passes + (test_passes ? 1 : 0);

  // The spare columns fail in every row, but only from the end of the spare test on, so
  // that they take the pass-1 cover and fail its retest. Placed earlier, image 2 would
  // record them with MORE and keep them out of every cover.
  auto columns_placed = std::make_shared<bool>(false);
  env.after_clk.push_back([&env, &sram, &cfg, columns_placed, spare_test_end] {
    if (*columns_placed || sram.update_values.size() < spare_test_end) return;
    *columns_placed = true;
    for (int column = 0; column < env.build.spare_cols; column++)
      for (int row = 0; row < cfg.rows; row++)
        for (int position = 0; position < cfg.cmux; position++) {
          hb_fault fault;
          fault.kind = hb_fault_kind::stuck_at;
          fault.victim.row = row;
          fault.victim.col = cfg.width * cfg.cmux + column * cfg.cmux + position;
          fault.value = 1;
          fault.label = "spare column";
          sram.mem.inject(fault);
        }
  });

  log_reader reader(env);
  run_traces traces(env, 1u << mem);
  wait_monitor monitor(env, reader, traces);
  monitor.every_read_fails = !retest;
  monitor.unlogged_reads = test_passes * read_count(env, mem, HB_ALG_MARCHCM);
  env.before_clk.push_back([&] { traces.sample(); });
  env.after_clk.push_back([&] { monitor.after_edge(); });
  if (!start_logged(env, setup.run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START with LOG_EN, BIRA_EN and REPAIR_EN refused");
    return;
  }
  drain_plan plan;
  plan.repeat = {{style::burst, false, 40}, {style::one_at_a_time, false, 6},
                 {style::early, false, 20}};
  uint64_t reads = read_count(env, mem, HB_ALG_MARCHCM);
  drain_stats stats = drain(env, reader, monitor, plan, cfg.stages,
                            logged_bound(env, setup.run_cfg, (2 + test_passes) * reads),
                            "log repair");
  env.check(*columns_placed, "log repair: mem %d never got its table back after the spare test",
            mem);

  // Pass 1 from the window's snapshot, pass 2 through the two spare columns
  if (!predict_fill(env, setup, "log repair")) return;
  std::vector<hb_fail> list = setup.list;
  if (retest) {
    hb_mem_model second(sram.mem);
    second.set_spare_col(0, true, 0);
    second.set_spare_col(1, true, 1);
    hb_ref_model model(env.build, env.mems, env.nmem);
    std::vector<hb_mem_model*> memories(env.nmem, nullptr);
    memories[mem] = &second;
    hb_run_cfg plain = setup.run_cfg;
    plain.bira_en = plain.repair_en = false;
    hb_run_result pass = model.run(plain, memories);
    for (hb_fail fail : pass.mems[mem].fails) {
      fail.sequence += setup.list.size();
      list.push_back(fail);
    }
  }
  reader.compare(list, "log repair");
  std::vector<hb_op> stream = hb_ref_model(env.build, env.mems, env.nmem).op_stream(mem, setup.alg);
  std::vector<hb_op> both;
  for (int pass = 0; pass < test_passes + 1 + (retest ? 1 : 0); pass++)
    both.insert(both.end(), stream.begin(), stream.end());
  traces.traces()[0]->compare(both, "log repair");

  // Results of the whole run
  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t err = env.apb->read(hb_reg::err);
  uint32_t stat = env.apb->read(hb_reg::mem_stat + 4 * mem);
  uint32_t unrep = env.apb->read(hb_reg::mem_unrep);
  uint32_t repaired = env.apb->read(hb_reg::mem_repaired);
  env.check((status & (hb_reg::st_done | hb_reg::st_pass | hb_reg::st_busy)) == hb_reg::st_done,
            "STATUS 0x%08x after the repair run, DONE alone expected", status);
  env.check(err == hb_reg::err_unrep, "ERR 0x%03x after the repair run, UNREP alone expected", err);
  env.check(unrep == 1u << mem && repaired == 0, "MEM_UNREP 0x%08x and MEM_REPAIRED 0x%08x", unrep,
            repaired);
  env.check((stat & 0xFFFF) == list.size() && (stat >> hb_reg::ms_unrep & 1) &&
                (stat >> hb_reg::ms_done & 1) && !(stat >> hb_reg::ms_repaired & 1),
            "MEM_STAT 0x%08x, %zu fails over every pass, DONE and UNREP expected", stat,
            list.size());

  // The table holds the two spare columns on bits 0 and 1, soft
  uint32_t targets = 0;
  for (int spare = 0; spare < spares; spare++) {
    uint32_t entry = env.apb->read(hb_reg::repair + 16u * mem + 4u * spare);
    bool column = spare >= env.build.spare_rows;
    if (column && retest) {
      env.check((entry & (hb_reg::rep_valid | hb_reg::rep_fused)) == hb_reg::rep_valid &&
                    (entry & 0x1FFF) < 2,
                "REPAIR[%d][%d] 0x%08x, a soft column on bit 0 or 1 expected", mem, spare, entry);
      targets |= 1u << (entry & 1);
    } else {
      env.check(entry == 0, "REPAIR[%d][%d] 0x%08x, unused expected", mem, spare, entry);
    }
  }
  if (retest) env.check(targets == 3, "the spare columns do not cover bits 0 and 1");
  report(env, "log repair", reader, monitor, stats);
}

// A logged user program of pairs on a column-mux-4 two-port memory, whose partners wrap at
// every row end and leave the array on the last rows

namespace {

constexpr int pair_ustart = 40;

// Operation codes {kind, inv}: W0, R0, P0 and P1 with the inv bit as the pair's form
constexpr int code_w0 = 0;
constexpr int code_w1 = 1;
constexpr int code_r0 = 2;
constexpr int code_r1 = 3;
constexpr int code_p0 = 6;
constexpr int code_p1 = 7;

struct pair_element {
  std::vector<int> ops;
  bool down = false;
  int prow = 0;
  int pcol = 0;
  int ppol = 0;
  int spol = 0;
  bool end = false;
};

// Element word on the checkerboard, with parity
uint64_t pack(const pair_element& element) {
  uint64_t value = 0;
  for (size_t k = 0; k < element.ops.size(); k++)
    value |= static_cast<uint64_t>(element.ops[k] & 7) << (3 * k);
  value |= static_cast<uint64_t>(element.ops.size() - 1) << 24;
  value |= static_cast<uint64_t>(element.down) << 27;
  value |= static_cast<uint64_t>(element.end) << 31;
  value |= 1ull << 32;
  value |= static_cast<uint64_t>(element.prow & 3) << 57;
  value |= static_cast<uint64_t>(element.pcol & 1) << 59;
  value |= static_cast<uint64_t>(element.ppol & 1) << 60;
  value |= static_cast<uint64_t>(element.spol & 1) << 61;
  if (__builtin_popcountll(value) & 1) value |= 1ull << 63;
  return value;
}

// Every pair writes the value that its word holds at that point and reads what its partner
// holds, so a good memory passes. Element 1 wraps the partner at the last position of every
// row, elements 2 to 4 have no partner on the last one or two rows.
std::vector<uint64_t> pair_program() {
  std::vector<pair_element> list = {
      {{code_w0}},
      {{code_r0, code_p1, code_p0}, false, 0, 1, 0, 0},
      {{code_p0, code_r0, code_w1}, false, 1, 0, 0, 0},
      {{code_p1, code_r1, code_p0}, true, 2, 1, 1, 1},
      {{code_r1, code_p0, code_p1, code_w0}, false, 1, 1, 1, 1},
      {{code_r0}, false, 0, 0, 0, 0, true},
  };
  std::vector<uint64_t> words;
  for (const auto& element : list) words.push_back(pack(element));
  return words;
}

hb_run_result predict_with(hb_tb_env& env, const hb_ref_model& model, const hb_run_cfg& run_cfg) {
  std::vector<hb_mem_model> copies;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_model* snapshot = env.srams[i]->snapshot();
    copies.push_back(snapshot ? *snapshot : env.srams[i]->mem);
  }
  std::vector<hb_mem_model*> pointers;
  for (auto& copy : copies) pointers.push_back(&copy);
  hb_run_result result = model.run(run_cfg, pointers);
  if (result.unmodeled) env.error("the reference model cannot predict this run: %s", result.note.c_str());
  return result;
}

// Port faults that give pair-read fails, stuck cells on words that are also read as a
// wrapped partner, and a stuck cell that fails the program's last read, so the run ends
// with entries still valid
std::vector<hb_fault> pair_faults(hb_tb_env& env, int mem, const hb_op& last) {
  const hb_mem_cfg& cfg = env.mems[mem];
  hb_mem_model& model = env.srams[mem]->mem;
  std::vector<hb_fault> list;
  hb_fault bitline;
  bitline.kind = hb_fault_kind::bitline_short;
  bitline.aggressor.col = model.bitline(5, 1);
  bitline.victim.col = model.bitline(5, 2);
  bitline.label = "bitline short";
  list.push_back(bitline);
  hb_fault wordline;
  wordline.kind = hb_fault_kind::wordline_short;
  wordline.aggressor.row = cfg.rows / 2;
  wordline.victim.row = cfg.rows / 2 + 1;
  wordline.label = "wordline short";
  list.push_back(wordline);
  hb_fault disturb;
  disturb.kind = hb_fault_kind::read_disturb;
  disturb.victim = {cfg.rows - 2, model.bitline(1, 0)};
  disturb.aggressor = {cfg.rows - 1, model.bitline(1, 0)};
  disturb.label = "read disturb on the last two rows";
  list.push_back(disturb);
  uint32_t wrap = model.pin_address(3, 0);
  uint32_t top = model.pin_address(cfg.rows - 1, cfg.cmux - 1);
  for (uint32_t addr : {wrap, top}) {
    hb_fault cell;
    cell.kind = hb_fault_kind::stuck_at;
    cell.victim = model.cell_of(addr, 0);
    cell.value = model.stored(cell.victim) ^ 1;
    cell.label = "stuck cell";
    list.push_back(cell);
  }
  hb_fault final_read;
  final_read.kind = hb_fault_kind::stuck_at;
  final_read.victim = model.cell_of(last.addr, 1);
  final_read.value = last.data.bit(1) ^ hb_twist(cfg, final_read.victim.row, final_read.victim.col) ^ 1;
  final_read.label = "stuck cell under the last read";
  list.push_back(final_read);
  return list;
}

// One run without faults, with the owner quiet and granting at once so that the cycles from
// the request to irq depend on the block alone
uint64_t clean_cycles(hb_tb_env& env, const hb_ref_model& model, int mem, bool logged,
                      uint64_t bound, const char* label) {
  uint64_t req_edge = 0;
  uint64_t irq_edge = 0;
  size_t hooks = env.after_clk.size();
  env.after_clk.push_back([&] {
    if (!req_edge && get_bit(env.top->own_req, mem)) req_edge = env.clk_cycles;
    if (req_edge && !irq_edge && env.irq_rise_cycle == env.clk_cycles) irq_edge = env.clk_cycles;
  });
  hb_run_cfg run_cfg = logged_cfg(env, HB_ALG_USER, 1u << mem);
  run_cfg.ustart = pair_ustart;
  run_cfg.log_en = logged;
  if (!start_logged(env, run_cfg, hb_reg::irq_done | hb_reg::irq_log)) env.error("%s: CMD.START refused", label);
  env.wait_for([&] { return irq_edge != 0; }, bound);
  env.after_clk.resize(hooks);
  env.check(irq_edge != 0 && req_edge != 0, "%s: irq did not rise", label);
  uint32_t status = env.apb->read(hb_reg::status);
  env.check((status & (hb_reg::st_done | hb_reg::st_pass)) == (hb_reg::st_done | hb_reg::st_pass),
            "%s: STATUS 0x%08x, DONE and PASS expected without faults", label, status);
  uint32_t log_status = env.apb->read(hb_reg::log_status);
  env.check(log_status == 0, "%s: LOG_STATUS 0x%08x after a run without fails", label, log_status);
  compare_results(env, predict_with(env, model, run_cfg), false, label);
  return irq_edge && req_edge ? irq_edge - req_edge : 0;
}

}  // namespace

HB_TB_TEST(log_pairs) {
  env.watchdog_cycles = 40000000;
  if (!env.power_up(false)) return;
  int mem = static_cast<int>(env.plusarg_int("mem", ~0ull));
  for (int i = 0; i < env.nmem && mem < 0; i++)
    if (env.mems[i].ports == 2 && env.mems[i].cmux == 4) mem = i;
  if (!env.check(mem >= 0 && mem < env.nmem && env.mems[mem].ports == 2 && env.mems[mem].cmux == 4,
                 "no two-port memory with column mux 4 in this build (+mem=%d)", mem))
    return;
  const hb_mem_cfg& cfg = env.mems[mem];

  hb_ref_model model(env.build, env.mems, env.nmem);
  std::vector<uint64_t> program = pair_program();
  for (size_t k = 0; k < program.size(); k++) {
    int index = pair_ustart + static_cast<int>(k);
    bool refused = env.apb->write(hb_reg::prog + 8 * index, static_cast<uint32_t>(program[k]));
    refused |= env.apb->write(hb_reg::prog + 8 * index + 4, static_cast<uint32_t>(program[k] >> 32));
    env.check(!refused, "PROG element %d write refused", index);
    model.prog_write(index, program[k]);
  }

  // Wrapped and lone pairs in the stream
  std::vector<hb_op> stream = model.op_stream(mem, HB_ALG_USER, pair_ustart);
  int wrapped = 0;
  int lone = 0;
  int dual = 0;
  for (const hb_op& op : stream) {
    if (op.kind != hb_op_kind::pair) continue;
    if (!op.partner) lone++;
    if (op.partner && op.partner_position < op.position) wrapped++;
    if (op.partner) dual++;
  }
  env.info("log pairs: mem %d (%d words, column mux %d, L %d, %d stages), %zu operations, %d "
           "pairs with both ports, %d wrapped, %d without partner", mem, cfg.depth, cfg.cmux,
           cfg.rlat, cfg.stages, stream.size(), dual, wrapped, lone);
  env.check(wrapped > 0 && lone > 0, "the program has %d wrapped pairs and %d without partner",
            wrapped, lone);

  // Clean runs, logged and not
  uint64_t bound = 40ull * cfg.depth + 4000;
  hb_tb_master& master = *env.masters[mem];
  master.traffic = false;
  master.grant_delay_max = 0;
  env.run_cycles(20);
  uint64_t plain = clean_cycles(env, model, mem, false, bound, "pair program without LOG_EN");
  env.run_cycles(20);
  uint64_t logged = clean_cycles(env, model, mem, true, bound, "pair program with LOG_EN");
  master.traffic = true;
  master.grant_delay_max = 6;
  env.info("log pairs: %llu cycles from own_req to irq with LOG_EN and %llu without, no fail",
           static_cast<unsigned long long>(logged), static_cast<unsigned long long>(plain));
  env.check(plain && logged == plain, "the logged run without fails took %llu cycles, %llu without "
            "LOG_EN", static_cast<unsigned long long>(logged), static_cast<unsigned long long>(plain));

  // Faulty run against the full log
  for (const hb_fault& fault : pair_faults(env, mem, stream.back()))
    env.srams[mem]->mem.inject(fault);
  hb_run_cfg run_cfg = logged_cfg(env, HB_ALG_USER, 1u << mem);
  run_cfg.ustart = pair_ustart;
  log_reader reader(env);
  run_traces traces(env, 1u << mem);
  wait_monitor monitor(env, reader, traces);
  // Frees done at the end of the only session
  bool requested = false;
  bool ended = false;
  uint64_t frees_at_end = 0;
  env.before_clk.push_back([&] { traces.sample(); });
  env.after_clk.push_back([&] {
    monitor.after_edge();
    bool req = get_bit(env.top->own_req, mem);
    if (req) requested = true;
    if (requested && !req && !ended) {
      ended = true;
      frees_at_end = reader.frees_done;
    }
  });
  env.apb->write(hb_reg::wdog, 256);
  if (!start_logged(env, run_cfg, hb_reg::irq_log)) {
    env.error("CMD.START of the logged pair program refused");
    return;
  }
  uint64_t depth = static_cast<uint64_t>(env.build.log_depth);
  drain_plan plan;
  plan.late_span = 800;
  plan.phases = {{style::late, false, depth + 2}, {style::late, true, depth + 2},
                 {style::one_at_a_time, false, 4}, {style::burst, true, depth + 2}};
  plan.repeat = {{style::late, false, depth + 2}, {style::early, false, depth},
                 {style::one_at_a_time, false, 4}, {style::burst, false, depth + 2}};
  drain_stats stats = drain(env, reader, monitor, plan, cfg.stages,
                            logged_bound(env, run_cfg, 4000) + 40ull * cfg.depth, "log pairs");

  hb_run_result expected = predict_with(env, model, run_cfg);
  std::vector<hb_fail> list = expected_log(expected);
  int pair_reads = 0;
  int partner_reads = 0;
  for (const hb_fail& fail : list) {
    pair_reads += fail.pair_read;
    if (fail.pair_read && fail.row != static_cast<int>(fail.addr >> cfg.caw)) partner_reads++;
  }
  env.info("log pairs: the model has %zu fails, %d of them pair reads, %d read at another row "
           "than the written one", list.size(), pair_reads, partner_reads);
  env.check(list.size() > 2 * depth && pair_reads > 0,
            "the faults give %zu fails and %d pair-read fails, more than two full logs with pair "
            "reads expected", list.size(), pair_reads);
  env.check(!list.empty() && list.back().addr == stream.back().addr &&
                list.back().element == stream.back().element,
            "the model's last fail is not the program's last read");
  reader.compare(list, "log pairs");
  env.before_clk.pop_back();
  env.after_clk.pop_back();

  // Credits short at the run end
  uint64_t valid_at_end = ended && list.size() > frees_at_end ? list.size() - frees_at_end : 0;
  env.info("log pairs: about %llu entries were still valid when the run ended",
           static_cast<unsigned long long>(valid_at_end));
  env.check(ended && valid_at_end > 0, "the run ended with every entry freed, so its credits were "
            "never short at the end");
  for (auto& trace : traces.traces()) trace->compare(model.op_stream(trace->mem(), HB_ALG_USER, pair_ustart), "log pairs");
  compare_results(env, expected, false, "log pairs");
  uint32_t err = env.apb->read(hb_reg::err);
  env.check(!(err & hb_reg::err_wdog), "ERR.WDOG set by the stops of the logged run");
  report(env, "log pairs", reader, monitor, stats);
  env.check(stats.stops > 0, "the log never made the run wait");
  env.check(stats.tap_stops > 0, "no stop was handled through the TAP");
  env.check(env.srams[mem]->port_conflicts == 0, "both ports of mem %d met on one word", mem);
}
