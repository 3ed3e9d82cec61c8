// Reference model of the in-field test: memory in turn, transparent March C-, signatures,
// self-check and restore after an early release.
#include "hb_safe_model.h"

#include <algorithm>
#include <cstdio>

namespace {

// Polynomial x^72 + x^66 + x^25 + x^19 + 1 without its x^72 term
constexpr uint64_t poly_lo = (1ull << 0) | (1ull << 19) | (1ull << 25);
constexpr uint64_t poly_hi = 1ull << (66 - 64);
constexpr uint64_t top_byte = 0xFF;

hb_sig sig_of(const hb_word& word) {
  hb_sig sig;
  sig.lo = word.lo;
  sig.hi = word.hi & top_byte;
  return sig;
}

}  // namespace

std::string hb_sig::hex() const {
  char text[32];
  std::snprintf(text, sizeof text, "%02llx%016llx", static_cast<unsigned long long>(hi & top_byte),
                static_cast<unsigned long long>(lo));
  return text;
}

hb_sig hb_sig_forward(const hb_sig& sig, const hb_word& word) {
  bool feedback = (sig.hi >> 7) & 1;
  hb_sig next;
  next.hi = ((sig.hi << 1) | (sig.lo >> 63)) & top_byte;
  next.lo = sig.lo << 1;
  if (feedback) {
    next.lo ^= poly_lo;
    next.hi ^= poly_hi;
  }
  hb_sig x = sig_of(word);
  next.lo ^= x.lo;
  next.hi ^= x.hi;
  return next;
}

hb_sig hb_sig_inverse(const hb_sig& next, const hb_word& word) {
  hb_sig x = sig_of(word);
  hb_sig t;
  t.lo = next.lo ^ x.lo;
  t.hi = (next.hi ^ x.hi) & top_byte;
  bool feedback = t.lo & 1;
  if (feedback) {
    t.lo ^= poly_lo;
    t.hi ^= poly_hi;
  }
  hb_sig sig;
  sig.lo = (t.lo >> 1) | (t.hi << 63);
  sig.hi = ((t.hi >> 1) & 0x7F) | (feedback ? 0x80 : 0);
  return sig;
}

int hb_safe_next_memory(uint32_t mask, int last, bool first_after_reset, int memories) {
  if (memories < 32) mask &= (1u << memories) - 1;
  if (!mask) return -1;
  if (!first_after_reset)
    for (int i = last + 1; i < memories; ++i)
      if ((mask >> i) & 1) return i;
  for (int i = 0; i < memories; ++i)
    if ((mask >> i) & 1) return i;
  return -1;
}

hb_safe_model::hb_safe_model(const hb_mem_cfg& cfg) : cfg_(cfg) {
  for (int row = 0; row < cfg.rows; ++row)
    for (int position = 0; position < cfg.cmux; ++position)
      order_.push_back(hb_scramble(cfg, (static_cast<uint32_t>(row) << cfg.caw) |
                                            static_cast<uint32_t>(position)));
}

uint32_t hb_safe_model::address(int element, uint32_t index) const {
  return order_[down(element) ? order_.size() - 1 - index : index];
}

uint32_t hb_safe_model::selfcheck_address() const { return hb_scramble(cfg_, 0); }

int hb_safe_model::selfcheck_bit(int safe_ctrl_bit) const {
  return safe_ctrl_bit >= 0 && safe_ctrl_bit < cfg_.width ? safe_ctrl_bit : 0;
}

uint64_t hb_safe_model::window_slots(bool selfcheck) const {
  uint64_t n = words();
  uint64_t rwc = static_cast<uint64_t>(cfg_.rlat) + 1;
  return (selfcheck ? 2 : 0) + n + 4 * n * rwc + n;
}

std::vector<hb_safe_op> hb_safe_model::stream(bool selfcheck, const hb_safe_stop& stop) const {
  std::vector<hb_safe_op> list;
  uint32_t n = words();
  if (selfcheck) {
    uint32_t reads = stop.element == HB_SAFE_SELFCHECK ? std::min<uint32_t>(stop.done, 2) : 2;
    for (uint32_t k = 0; k < reads; ++k) list.push_back({HB_SAFE_SELFCHECK, k, selfcheck_address(), false});
  }
  if (stop.element == HB_SAFE_SELFCHECK) return list;
  for (int element = 0; element < HB_SAFE_ELEMENTS; ++element) {
    uint32_t count = stop.element == element ? std::min(stop.done, n) : n;
    for (uint32_t i = 0; i < count; ++i) {
      uint32_t addr = address(element, i);
      list.push_back({element, i, addr, false});
      if (writes_back(element)) list.push_back({element, i, addr, true});
    }
    if (stop.element == element) break;
  }
  return list;
}

std::vector<uint32_t> hb_safe_model::restore_set(const hb_safe_stop& stop) const {
  std::vector<uint32_t> list;
  if (!stop.active() || !writes_back(stop.element)) return list;
  uint32_t n = words();
  uint32_t done = std::min(stop.done, n);
  std::vector<uint32_t> up;
  // Elements 1 and 3 complement as they go, elements 2 and 4 write the original back
  bool complementing = stop.element == 1 || stop.element == 3;
  for (uint32_t i = complementing ? 0 : done; i < (complementing ? done : n); ++i)
    up.push_back(down(stop.element) ? n - 1 - i : i);
  std::sort(up.begin(), up.end());
  for (uint32_t index : up) list.push_back(order_[index]);
  return list;
}

hb_safe_result hb_safe_model::run(hb_mem_model& mem, bool selfcheck, int safe_ctrl_bit,
                                  const hb_safe_stop& stop, const hb_safe_hooks& hooks) const {
  hb_safe_result result;
  const hb_word ones = hb_word::ones(cfg_.width);
  uint32_t n = words();

  auto read = [&](const hb_safe_op& op) {
    if (hooks.before) hooks.before(op, mem);
    hb_word word = mem.read(op.addr) & ones;
    if (hooks.read) hooks.read(op, word);
    result.reads++;
    result.ops.push_back(op);
    return word;
  };
  auto write = [&](const hb_safe_op& op, const hb_word& data) {
    if (hooks.before) hooks.before(op, mem);
    mem.write(op.addr, data & ones, ones);
    result.writes++;
    result.ops.push_back(op);
  };
  auto alarm = [&](int code) {
    result.alarm = true;
    result.code = code;
  };

  // Self-check
  bool stopped = false;
  if (selfcheck) {
    result.selfcheck_ran = true;
    uint32_t reads = stop.element == HB_SAFE_SELFCHECK ? std::min<uint32_t>(stop.done, 2) : 2;
    uint32_t addr = selfcheck_address();
    if (reads >= 1) result.d1 = read({HB_SAFE_SELFCHECK, 0, addr, false});
    if (reads >= 2) result.d2 = read({HB_SAFE_SELFCHECK, 1, addr, false});
    if (reads == 2) {
      hb_word flip;
      flip.set_bit(selfcheck_bit(safe_ctrl_bit), true);
      hb_word reported = result.d2 ^ (result.d1 ^ flip);
      hb_sig plain = hb_sig_forward(hb_sig(), result.d1);
      hb_sig flipped = hb_sig_forward(hb_sig(), result.d1 ^ flip);
      if (reported != flip) {
        result.selfcheck_pass = false;
        result.selfcheck_code = HB_SAFE_CODE_COMPARATOR;
        alarm(HB_SAFE_CODE_COMPARATOR);
      } else if (plain == flipped) {
        result.selfcheck_pass = false;
        result.selfcheck_code = HB_SAFE_CODE_SIG_SELFCHECK;
        alarm(HB_SAFE_CODE_SIG_SELFCHECK);
      }
    }
  }
  if (stop.element == HB_SAFE_SELFCHECK) stopped = true;

  // Transparent March C-
  hb_sig sig;
  for (int element = 0; element < HB_SAFE_ELEMENTS && !stopped; ++element) {
    bool inverse = element == 3 || element == 4;
    sig = inverse ? result.prediction : hb_sig();
    uint32_t count = stop.element == element ? std::min(stop.done, n) : n;
    for (uint32_t i = 0; i < count; ++i) {
      uint32_t addr = address(element, i);
      hb_word word = read({element, i, addr, false});
      hb_word entered = inverted(element) ? (~word & ones) : word;
      sig = inverse ? hb_sig_inverse(sig, entered) : hb_sig_forward(sig, entered);
      if (writes_back(element)) write({element, i, addr, true}, ~word & ones);
    }
    if (count == n) {
      result.finished[element] = true;
      result.end[element] = sig;
      if (element == 0) {
        result.prediction = sig;
      } else {
        result.compared[element] = true;
        result.matched[element] = inverse ? sig.zero() : sig == result.prediction;
        if (!result.matched[element]) {
          result.mismatches++;
          alarm(HB_SAFE_CODE_SIGNATURE);
        }
      }
    }
    if (stop.element == element) stopped = true;
  }

  // Restore, one read and its complement-write per address
  if (stop.active()) {
    result.released = true;
    result.restored = restore_set(stop);
    uint32_t k = 0;
    for (uint32_t addr : result.restored) {
      hb_word word = read({HB_SAFE_RESTORE, k, addr, false});
      write({HB_SAFE_RESTORE, k, addr, true}, ~word & ones);
      k++;
    }
  }

  result.intact = result.selfcheck_pass && result.mismatches == 0;
  result.failed = result.alarm;
  result.err = result.alarm ? 1u << 9 : 0;
  return result;
}

// The memory was never accessed, so its contents are intact
hb_safe_result hb_safe_model::skip() {
  hb_safe_result result;
  result.intact = true;
  result.skipped = true;
  result.err = 1u << 3;
  return result;
}
