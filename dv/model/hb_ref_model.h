// Transaction-level reference model of the Hillsboro-MBIST engine for one build.
#ifndef HB_REF_MODEL_H
#define HB_REF_MODEL_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "hb_cfg_types.h"
#include "hb_mem_model.h"

// Codes of the element format and registers
enum class hb_op_kind { write = 0, read = 1, rwc = 2, pair = 3 };

enum hb_alg {
  HB_ALG_MATS = 0,
  HB_ALG_MATSP = 1,
  HB_ALG_MATSPP = 2,
  HB_ALG_MARCHX = 3,
  HB_ALG_MARCHCM = 4,
  HB_ALG_MARCHC = 5,
  HB_ALG_MARCHA = 6,
  HB_ALG_MARCHB = 7,
  HB_ALG_PROC1 = 8,
  HB_ALG_PROC2 = 9,
  HB_ALG_DISTURB = 10,
  HB_ALG_TMARCHCM = 11,
  HB_ALG_TWOPORT = 12,
  HB_ALG_USER = 31,
};

enum hb_err_bit {
  HB_ERR_PROG = 0,
  HB_ERR_WDOG = 1,
  HB_ERR_BUDGET = 2,
  HB_ERR_GNT = 3,
  HB_ERR_PORT = 4,
  HB_ERR_RELEASE = 5,
  HB_ERR_FUSE = 6,
  HB_ERR_REPAIR = 7,
  HB_ERR_UNREP = 8,
  HB_ERR_SAFE = 9,
  HB_ERR_LOG = 10,
};

enum class hb_element_error {
  none,
  parity,
  amode,
  background,
  pair_row,
  reserved_bits,
  pair_background,
  loop_start,
  past_end,
};

enum hb_bound_kind { HB_BOUND_NONE = 0, HB_BOUND_ROWS = 1, HB_BOUND_WBG = 2 };

constexpr int HB_PROG_DEPTH = 64;
constexpr int HB_PARAM_DEPTH = 16;
constexpr uint32_t HB_FAIL_COUNT_MAX = 65535;

// Decoded 64-bit element
struct hb_element {
  int op_kind[8] = {};
  int op_inv[8] = {};
  int nops = 1;
  int dir = 0;
  int order = 0;
  int amode = 0;
  int end = 0;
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
  int parity = 0;

  static hb_element decode(uint64_t value);

  // Packs the fields and sets P so that the XOR of all 64 bits is zero
  uint64_t encode() const;
};

// One executed element: an element of the program at one loop iteration
struct hb_step {
  int element = 0;
  uint64_t value = 0;
  uint32_t iteration = 0;
  uint32_t loop_iter[2] = {0, 0};
  int loop_bound[2] = {HB_BOUND_NONE, HB_BOUND_NONE};
  uint32_t pause = 0;
  uint32_t hammer = 1;
};

// One operation at the memory pins. data is the write data of a W and the expected data
// of an R or RWC, after the twist rule. row and position are physical.
//
// A pair (kind pair) has its form, the inv bit of its code: form 0 reads the current word
// (addr, expecting data) and writes the partner, form 1 writes data to the current word and
// reads the partner. partner is set when the secondary access happens, which needs a
// two-port memory and a partner row below rows that is not the current word, and
// partner_data is then the secondary access's write data or expected data. Without it the
// pair is its primary access alone.
struct hb_op {
  hb_op_kind kind = hb_op_kind::write;
  uint32_t addr = 0;
  hb_word data;
  int row = 0;
  int position = 0;
  int step = 0;
  int element = 0;
  int op_index = 0;
  uint32_t iteration = 0;
  uint32_t pass = 0;
  int form = 0;
  bool partner = false;
  uint32_t partner_addr = 0;
  int partner_row = 0;
  int partner_position = 0;
  hb_word partner_data;

  // Accesses of the operation at the two ports. An RWC's complement-write depends on the
  // word read and is not listed.
  bool reads() const;
  uint32_t read_addr() const;
  hb_word expected() const;
  bool writes() const;
  uint32_t write_addr() const;
  hb_word write_data() const;
};

struct hb_bounds {
  int rows = 0;
  int wbg = 0;
};

// RUN_CFG, GROUP_EN, MEM_EN and BUDGET
struct hb_run_cfg {
  int alg = HB_ALG_MARCHCM;
  int ustart = 0;
  bool log_en = false;
  bool bira_en = false;
  bool repair_en = false;
  uint32_t group_en = 0xFFFFFFFFu;
  uint32_t mem_en = 0xFFFFFFFFu;
  uint32_t budget = 0xFFFF;
  size_t max_fails = 4096;

  // Idle cycles added after every element on every memory of the session, to bound the
  // barrier and pipeline cycles that the model leaves out
  uint64_t element_gap = 0;
};

// addr is the pin address read. pair_read marks the read of a pair on a two-port memory,
// which the spare test ignores, and row is the row part of the pin address that the
// analysis takes: the row that the write port wrote in the same cycle for a pair read, the
// row part of addr for every other read.
struct hb_fail {
  uint64_t sequence = 0;
  int mem = 0;
  int element = 0;
  uint32_t iteration = 0;
  int op_index = 0;
  uint32_t addr = 0;
  hb_word expected;
  hb_word actual;
  hb_word bits;
  bool pair_read = false;
  int row = 0;
};

struct hb_mem_result {
  bool tested = false;
  bool done = false;
  bool fail = false;
  bool skip = false;
  uint32_t count = 0;
  int session = -1;
  uint64_t ops = 0;
  uint64_t slots = 0;
  std::vector<hb_fail> fails;
};

struct hb_run_result {
  bool refused = false;
  bool done = false;
  bool pass = false;
  uint32_t err = 0;
  int elem = 0;
  hb_element_error prog_error = hb_element_error::none;
  uint32_t mem_done = 0;
  uint32_t mem_fail = 0;
  uint32_t mem_skip = 0;
  bool unmodeled = false;
  std::string note;
  std::vector<std::vector<int>> sessions;
  std::vector<hb_mem_result> mems;
};

class hb_ref_model {
 public:
  hb_ref_model(const hb_build_cfg& build, const hb_mem_cfg* mems, int count);
  hb_ref_model(const hb_build_cfg& build, const std::vector<hb_mem_cfg>& mems);

  const hb_build_cfg& build() const { return build_; }
  const hb_mem_cfg& mem(int index) const { return mems_[index]; }
  int memories() const { return static_cast<int>(mems_.size()); }

  // Program store and parameter table, as PROG and PARAM
  void reset();
  void prog_write(int element, uint64_t value);
  void prog_write_word(int element, int word, uint32_t value);
  uint64_t prog_read(int element) const;
  bool param_write(int entry, uint32_t value);
  uint32_t param_read(int entry) const;

  // Built-in ROM, empty for an algorithm that has no program
  static const std::vector<uint64_t>& builtin(int alg);
  // Procedure II with the four-operation base element (r0, w1, r1, w0), as a user program.
  // Only the checks use it, to show which blocked falls need the last r0.
  static std::vector<uint64_t> procedure_2_four_op();
  static bool runnable(int alg);
  static bool parity_ok(uint64_t value);
  static hb_element_error check(uint64_t value, int index);

  // Sequencing, the element steps of one session
  hb_bounds bounds(const std::vector<int>& mems) const;
  hb_bounds bounds(int mem) const;
  hb_element_error schedule(int alg, int ustart, const hb_bounds& session,
                            std::vector<hb_step>& steps, int& error_element) const;

  // Op streams
  hb_word data_word(int mem, int bg, int row, int position, uint32_t iteration,
                    bool inverted) const;
  bool excluded(int mem, const hb_step& step) const;
  void expand(int mem, const hb_step& step, int step_index,
              const std::function<void(const hb_op&)>& visit) const;
  hb_element_error for_each_op(int mem, int alg, int ustart, const hb_bounds& session,
                               const std::function<void(const hb_op&)>& visit) const;
  std::vector<hb_op> op_stream(int mem, int alg, int ustart = 0) const;
  std::vector<hb_op> op_stream(int mem, int alg, int ustart, const hb_bounds& session) const;

  // Partner of physical (row, position) under an element's PROW and PCOL, false when the
  // secondary access does not happen (on a single-port memory too)
  bool partner(int mem, const hb_element& element, int row, int position, int& partner_row,
               int& partner_position) const;

  // One operation on a memory model, ticking its clock by the operation's slots. Returns
  // true and fills fail (all but sequence) when the operation's read fails.
  bool execute(int mem, const hb_op& op, hb_mem_model& memory, hb_fail& fail) const;

  // Issue slots, W, R and P one slot, RWC L+1
  int op_slots(int mem, hb_op_kind kind) const;
  uint64_t step_slots(int mem, const hb_step& step) const;
  std::vector<uint64_t> element_slots(int mem, int alg, int ustart,
                                      const hb_bounds& session) const;

  // Manufacturing run. memories[i] is memory i's model and may be null for a memory that
  // the run does not test.
  hb_run_cfg default_run_cfg() const;
  std::vector<std::vector<int>> sessions(const hb_run_cfg& run_cfg, uint32_t& skip) const;
  hb_run_result run(const hb_run_cfg& run_cfg, const std::vector<hb_mem_model*>& memories) const;

 private:
  uint64_t fetch(int alg, int index) const;
  void build_tables();

  hb_build_cfg build_;
  std::vector<hb_mem_cfg> mems_;
  uint64_t prog_[HB_PROG_DEPTH];
  uint32_t param_[HB_PARAM_DEPTH];
  std::vector<std::vector<hb_word>> twist_words_;
  std::vector<std::vector<hb_word>> odd_words_;
};

const char* hb_element_error_name(hb_element_error error);

// Neighborhood pattern backgrounds (BG 5 set A, BG 6 set B) on physical cells. The code of
// a cell is (pc - 3r - set) mod 8: odd codes are base cells and an even code x is neighbor
// subgroup x / 2 (T, B, L, R). Patterns step in Gray code order with T in bit 3.
enum hb_npsf_role { HB_NPSF_BASE = -1, HB_NPSF_T = 0, HB_NPSF_B = 1, HB_NPSF_L = 2, HB_NPSF_R = 3 };

int hb_npsf_code(int row, int col, int set);
int hb_npsf_role_of(int row, int col, int set);
int hb_npsf_pattern(uint32_t iteration);
int hb_npsf_value(int row, int col, int set, uint32_t iteration, int base_value);

#endif
