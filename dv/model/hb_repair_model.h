// Repair table, fuse records, repair chain and spare allocation of the reference model.
#ifndef HB_REPAIR_MODEL_H
#define HB_REPAIR_MODEL_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "hb_cfg_types.h"
#include "hb_mem_model.h"
#include "hb_ref_model.h"

constexpr int HB_REP_TARGET_W = 13;
constexpr int HB_REP_VALID_BIT = 16;
constexpr int HB_REP_FUSED_BIT = 17;

// One entry of the repair table, as REPAIR[i][s] shows it
struct hb_repair_entry {
  bool valid = false;
  int target = 0;
  bool fused = false;

  uint32_t reg() const;
  static hb_repair_entry from_reg(uint32_t value);
  bool operator==(const hb_repair_entry& other) const;
  bool operator!=(const hb_repair_entry& other) const { return !(*this == other); }
};

// Fuse records

struct hb_fuse_record {
  int mem = 0;
  int spare = 0;
  int target = 0;
};

enum class hb_fuse_form { blank, good, bad };

uint32_t hb_fuse_payload(const hb_fuse_record& record);
void hb_fuse_encode(const hb_fuse_record& record, uint32_t& word0, uint32_t& word1);

// Form only: good when the two words are exactly a record, whatever its fields say
hb_fuse_form hb_fuse_decode(uint32_t word0, uint32_t word1, hb_fuse_record& record);

struct hb_fuse_load {
  int used = 0;
  int bad = 0;
  int loaded = 0;
  bool err = false;
  std::vector<int> bad_records;
};

// One fuse_pgm pulse of an append, in program order
struct hb_fuse_pulse {
  int record = 0;
  int word = 0;
  int bit = 0;
  int mem = 0;
  int spare = 0;
};

// reads lists the words read back, in order, and fused the records that read back whole
struct hb_fuse_append {
  int first_record = 0;
  int used_after = 0;
  bool err = false;
  std::vector<hb_fuse_record> records;
  std::vector<hb_fuse_pulse> pulses;
  std::vector<int> reads;
  int fused = 0;
};

// What the macro does with one pulse. A stay_blank bit drops fuse_busy in time without
// blowing, wrong_bit blows bit instead, and a time-out holds fuse_busy past the append's
// limit, with the bit blowing afterwards only for blow_late.
enum class hb_fuse_effect { blow, stay_blank, wrong_bit, time_out, blow_late };

struct hb_fuse_answer {
  hb_fuse_effect effect = hb_fuse_effect::blow;
  int bit = 0;
};

// Pulses are numbered from 0 within the append
using hb_fuse_macro = std::function<hb_fuse_answer(size_t pulse, int word, int bit)>;

// The table of one build, entry (mem, spare) with spare rows first
class hb_repair_table {
 public:
  hb_repair_table(const hb_build_cfg& build, const hb_mem_cfg* mems, int count);
  hb_repair_table(const hb_build_cfg& build, const std::vector<hb_mem_cfg>& mems);

  int memories() const { return static_cast<int>(mems_.size()); }
  int spare_rows() const { return build_.spare_rows; }
  int spare_cols() const { return build_.spare_cols; }
  int spares() const { return build_.spare_rows + build_.spare_cols; }
  int records() const { return build_.fuse_words / 2; }
  bool is_row(int spare) const { return spare < build_.spare_rows; }
  const hb_mem_cfg& mem(int index) const { return mems_.at(index); }

  void clear();
  const hb_repair_entry& entry(int mem, int spare) const;
  hb_repair_entry& entry(int mem, int spare);
  std::vector<hb_repair_entry> entries(int mem) const;
  void set_entries(int mem, const std::vector<hb_repair_entry>& list);
  bool target_ok(int mem, int spare, int target) const;
  int soft_count() const;

  // Fuse load of a whole fuse array into an empty or partly filled table
  hb_fuse_load load(const std::vector<uint32_t>& fuse);

  // Append of every soft entry from record used on. apply_append marks fused the
  // entries whose records received every pulse among the first pulses_done ones
  // (all when negative).
  hb_fuse_append plan_append(int used) const;
  static std::vector<uint32_t> append_image(const std::vector<uint32_t>& fuse,
                                            const hb_fuse_append& plan, long pulses_done = -1);
  void apply_append(const hb_fuse_append& plan, long pulses_done = -1);

  // Append of every soft entry from record used on over the fuse array as it is, with the
  // macro's answer to every pulse. The array is left as the macro leaves it, and the entries
  // whose records read back whole become fused.
  hb_fuse_append append(std::vector<uint32_t>& fuse, int used, const hb_fuse_macro& macro);

  // Repair register of one memory and the chain of every memory
  int repair_length(int mem) const;
  uint64_t repair_bits(int mem) const;
  int chain_length() const;
  std::vector<uint8_t> chain_stream() const;
  void apply(int mem, hb_mem_model& memory) const;

 private:
  hb_build_cfg build_;
  std::vector<hb_mem_cfg> mems_;
  std::vector<hb_repair_entry> table_;
};

// Entries of one memory, spare rows first
using hb_spare_set = std::vector<hb_repair_entry>;

void hb_apply_spares(const hb_spare_set& entries, int spare_rows, hb_mem_model& memory);

// Entries as the REPAIR window compares them: valid and fused must match on every spare, the
// target only where the entry is valid
bool hb_same_entries(const hb_spare_set& a, const hb_spare_set& b);

// Analysis and allocation

struct hb_fail_cell {
  int row = 0;
  int bit = 0;
  bool operator<(const hb_fail_cell& other) const {
    return row != other.row ? row < other.row : bit < other.bit;
  }
  bool operator==(const hb_fail_cell& other) const {
    return row == other.row && bit == other.bit;
  }
};

// The cover rule of the specification: is the fail cell covered by one of the new spares
// (is_new) among the entries
bool hb_covered(const hb_spare_set& entries, const std::vector<bool>& is_new, int spare_rows,
                const hb_fail_cell& cell);

// Spare test

constexpr int HB_SPARE_POS_W = 13;
constexpr int HB_SPARE_TESTED_BIT = 13;
constexpr int HB_SPARE_POS1_LSB = 16;
constexpr int HB_SPARE_COUNT_LSB = 29;
constexpr int HB_SPARE_MORE_BIT = 31;

// Record of one spare, as SPARE[i][s] shows it. Positions are bit indices for a spare row
// and row indices for a spare column, in the order first seen.
struct hb_spare_record {
  bool tested = false;
  int count = 0;
  int pos[2] = {0, 0};
  bool more = false;

  bool clean() const { return count == 0 && !more; }
  uint32_t reg() const;
  static hb_spare_record from_reg(uint32_t value);
  bool operator==(const hb_spare_record& other) const;
  bool operator!=(const hb_spare_record& other) const { return !(*this == other); }
};

// Records of one memory, spare rows first
using hb_spare_records = std::vector<hb_spare_record>;

std::string hb_record_text(const hb_spare_records& records, int spare_rows);

// Spare test of one memory of a session, given its table entries. Image 1 puts the free
// spare rows on test targets and image 2 the free spare columns, each on the lowest
// targets that no valid entry of that kind uses. Failing reads of each image's pass are
// fed to fail() in operation order.
class hb_spare_test {
 public:
  hb_spare_test(const hb_mem_cfg& cfg, int spare_rows, int spare_cols, const hb_spare_set& table);

  // Image 1 or 2 runs only when the memory has a free spare of that kind
  bool has_image(int image) const;
  hb_spare_set image(int image) const;
  int test_target(int spare) const { return targets_.at(spare); }

  void fail(int image, uint32_t addr, const hb_word& bits);
  const hb_spare_records& records() const { return records_; }

 private:
  void note(hb_spare_record& record, int position, int capacity);

  hb_mem_cfg cfg_;
  int spare_rows_;
  int spare_cols_;
  hb_spare_set table_;
  std::vector<int> targets_;
  hb_spare_records records_;
};

// Spare rules of the spare test. A recorded bit of a spare row is hidden by any spare column
// on that bit. A recorded row of a spare column is hidden when the winning spare row on that
// row has TESTED set, that is, it was free at the spare test and now moves the access to
// another wordline, whether it was given in this pass or an earlier one of the session.
bool hb_position_hidden(const hb_spare_set& entries, int spare_rows, const hb_spare_records& records, int spare,
                        int position);

// MORE clear and every recorded position of spare s hidden by the final entries
bool hb_spare_hidden(const hb_spare_set& entries, int spare_rows, const hb_spare_records& records, int spare);

// Every new spare has MORE clear and each recorded position hidden
bool hb_cover_allowed(const hb_spare_set& entries, const std::vector<bool>& is_new, int spare_rows,
                      const hb_spare_records& records);

// The spare of one kind that online must-repair takes next: the lowest free spare without
// recorded fails, else the lowest free one with MORE clear, else -1. A spare is free when
// its entry is not valid.
int hb_must_repair_pick(const hb_spare_set& entries, const hb_spare_records& records, int spare_rows,
                        bool row);

// Every cover of one pass's fail cells that the spare rules allow, found by giving free
// spares new entries in entries and is_new, at most budget of them (no limit when negative).
// visit sees each complete cover and ends the search by returning true.
bool hb_each_cover(hb_spare_set& entries, std::vector<bool>& is_new, int spare_rows,
                   const std::vector<hb_fail_cell>& cells, const hb_spare_records& records, int budget,
                   const std::function<bool(const hb_spare_set&, const std::vector<bool>&)>& visit);

// deferred: pass 1 had a failing pair read, which it did not analyze. clean_without_entry:
// such a memory passed its retest with no new entry, so it is neither repaired nor
// unrepairable. deepest is the highest pass that any tried cover reached.
struct hb_alloc_result {
  bool failing = false;
  bool repairable = false;
  bool deferred = false;
  bool clean_without_entry = false;
  int passes = 0;
  int deepest = 0;
  int added = 0;
  int evaluated = 0;
  std::vector<hb_fail_cell> first_cells;
  hb_spare_set entries;
  hb_spare_records records;
};

struct hb_repair_check {
  bool pass = false;
  uint32_t count = 0;
  std::vector<hb_fail_cell> cells;
};

// Exhaustive allocator and checker for one memory under one built-in algorithm, March C-
// unless named. A failing pair read gives its fail cells at the row that the write port
// wrote in that cycle, except in pass 1 of a session with REPAIR_EN, which defers it, and the
// spare test records no pair read.
class hb_repair_alloc {
 public:
  hb_repair_alloc(const hb_ref_model& model, int mem, int alg = HB_ALG_MARCHCM);

  int mem() const { return mem_; }
  int alg() const { return alg_; }
  int spare_rows() const { return spare_rows_; }
  int spare_cols() const { return spare_cols_; }

  // Fail cells of one pass with the entries in use. Only the rows that a fault or a spare
  // touches are run, which gives the same cells as the whole memory. A two-port memory
  // under a program with pairs runs every row, because a pair reaches rows above its own.
  std::vector<hb_fail_cell> fail_cells(const hb_mem_model& memory, const hb_spare_set& entries) const;

  // Fail cells of pass 1 of a session with REPAIR_EN, which takes no pair read. deferred
  // tells whether a pair read failed.
  std::vector<hb_fail_cell> first_pass_cells(const hb_mem_model& memory, const hb_spare_set& entries,
                                             bool& deferred) const;

  // Spare test of the memory with the table entries old, with the algorithm in both images.
  // By default every wordline that the passes reach starts at 0, as in fail_cells. With
  // keep_contents the memory's own contents are the start state, which gives the order of
  // first fails that a block run on the same memory sees.
  hb_spare_records spare_test(const hb_mem_model& memory, const hb_spare_set& old,
                              bool keep_contents = false) const;

  // Tries every cover of each pass's fail cells by the free spares under the spare rules,
  // retests, and repeats until a pass is clean or no spare is left, as a session with
  // REPAIR_EN does. old holds the entries valid before the run. The first form runs the
  // spare test itself.
  hb_alloc_result solve(const hb_mem_model& memory, const hb_spare_set& old) const;
  hb_alloc_result solve(const hb_mem_model& memory, const hb_spare_set& old,
                        const hb_spare_records& records) const;

  // Whole-memory run of the algorithm on a copy of memory with the entries applied
  hb_repair_check check(const hb_mem_model& memory, const hb_spare_set& entries) const;

 private:
  const hb_ref_model& model_;
  int mem_;
  int alg_;
  hb_mem_cfg cfg_;
  int spare_rows_;
  int spare_cols_;
  std::vector<hb_op> stream_;
};

// Seeded fault maps

struct hb_fault_map {
  std::string name;
  std::string recipe;
  std::vector<hb_fault> faults;
};

// One map for one memory: single cells, whole rows and columns, clusters, word decoder
// faults and faults in spare rows and columns, mixed by the seed name
hb_fault_map hb_repair_map(const hb_mem_cfg& cfg, int spare_rows, int spare_cols,
                           const std::string& name);

std::string hb_spare_text(const hb_spare_set& entries, int spare_rows);

#endif
