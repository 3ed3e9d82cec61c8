// Reference model of the in-field test of one memory.
#ifndef HB_SAFE_MODEL_H
#define HB_SAFE_MODEL_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "hb_cfg_types.h"
#include "hb_mem_model.h"

// 72-bit signature, bits 63:0 in lo and bits 71:64 in the low byte of hi
struct hb_sig {
  uint64_t lo = 0;
  uint64_t hi = 0;

  bool operator==(const hb_sig& other) const { return lo == other.lo && hi == other.hi; }
  bool operator!=(const hb_sig& other) const { return !(*this == other); }
  bool zero() const { return lo == 0 && hi == 0; }
  std::string hex() const;
};

hb_sig hb_sig_forward(const hb_sig& sig, const hb_word& word);
hb_sig hb_sig_inverse(const hb_sig& next, const hb_word& word);

constexpr int HB_SAFE_ELEMENTS = 6;
constexpr int HB_SAFE_SELFCHECK = -1;
constexpr int HB_SAFE_RESTORE = HB_SAFE_ELEMENTS;

enum hb_safe_code {
  HB_SAFE_CODE_NONE = 0,
  HB_SAFE_CODE_SIGNATURE = 1,
  HB_SAFE_CODE_COMPARATOR = 2,
  HB_SAFE_CODE_SIG_SELFCHECK = 3,
};

// Memory of the next in-field test, -1 when the mask is empty
int hb_safe_next_memory(uint32_t mask, int last, bool first_after_reset, int memories);

// One operation at the memory pins. index is the address's position in its element's
// sequence (or in the restore), and a write is the complement-write of an RWC.
struct hb_safe_op {
  int element = 0;
  uint32_t index = 0;
  uint32_t addr = 0;
  bool write = false;
};

// Early release: the manager stops after `done` addresses of `element` (0 to N). Element
// HB_SAFE_SELFCHECK stops in the self-check, and element -2 means no release.
struct hb_safe_stop {
  int element = -2;
  uint32_t done = 0;

  bool active() const { return element >= HB_SAFE_SELFCHECK; }
};

struct hb_safe_hooks {
  // Before every operation, with the memory about to take it, for faults that appear
  // in the window
  std::function<void(const hb_safe_op&, hb_mem_model&)> before;
  // On every read word as the manager receives it, for read data the testbench corrupts
  std::function<void(const hb_safe_op&, hb_word&)> read;
};

struct hb_safe_result {
  bool selfcheck_ran = false;
  bool selfcheck_pass = true;
  int selfcheck_code = HB_SAFE_CODE_NONE;
  hb_word d1;
  hb_word d2;

  hb_sig prediction;
  hb_sig end[HB_SAFE_ELEMENTS];
  bool finished[HB_SAFE_ELEMENTS] = {};
  bool compared[HB_SAFE_ELEMENTS] = {};
  bool matched[HB_SAFE_ELEMENTS] = {};
  int mismatches = 0;

  bool released = false;
  std::vector<uint32_t> restored;

  // Outcome at the falling request, and the ERR, SAFE_FAILED and SAFE_SKIPPED bits of
  // the memory that it sets
  bool intact = false;
  bool alarm = false;
  int code = HB_SAFE_CODE_NONE;
  bool skipped = false;
  bool failed = false;
  uint32_t err = 0;

  uint64_t reads = 0;
  uint64_t writes = 0;
  std::vector<hb_safe_op> ops;
};

class hb_safe_model {
 public:
  explicit hb_safe_model(const hb_mem_cfg& cfg);

  const hb_mem_cfg& cfg() const { return cfg_; }
  uint32_t words() const { return static_cast<uint32_t>(order_.size()); }

  // Row-fast up order of pin addresses, shared by every element
  const std::vector<uint32_t>& order() const { return order_; }
  uint32_t address(int element, uint32_t index) const;
  static bool down(int element) { return element == 3 || element == 4; }
  static bool inverted(int element) { return element == 2 || element == 4; }
  static bool writes_back(int element) { return element >= 1 && element <= 4; }

  // Self-check word and bit
  uint32_t selfcheck_address() const;
  int selfcheck_bit(int safe_ctrl_bit) const;

  // Issue slots of an undisturbed window: W and R one slot, RWC L+1
  uint64_t window_slots(bool selfcheck) const;

  // Operations of an undisturbed test up to the stop, without data
  std::vector<hb_safe_op> stream(bool selfcheck, const hb_safe_stop& stop = hb_safe_stop()) const;

  // Addresses whose contents are complemented at the stop, in up order
  std::vector<uint32_t> restore_set(const hb_safe_stop& stop) const;

  // A test whose grant did not come within SAFE_GNT_TO
  static hb_safe_result skip();

  // Runs the test on the memory, with the early release at the stop
  hb_safe_result run(hb_mem_model& mem, bool selfcheck, int safe_ctrl_bit,
                     const hb_safe_stop& stop = hb_safe_stop(),
                     const hb_safe_hooks& hooks = hb_safe_hooks()) const;

 private:
  hb_mem_cfg cfg_;
  std::vector<uint32_t> order_;
};

#endif
