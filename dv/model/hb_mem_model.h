// Faulty SRAM model of one Hillsboro-MBIST memory, in physical coordinates.
#ifndef HB_MEM_MODEL_H
#define HB_MEM_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "hb_cfg_types.h"

// Data word of up to 128 bits, bit i of lo is data bit i
struct hb_word {
  uint64_t lo = 0;
  uint64_t hi = 0;

  bool bit(int index) const {
    return index < 64 ? (lo >> index) & 1 : (hi >> (index - 64)) & 1;
  }
  void set_bit(int index, bool value) {
    uint64_t& half = index < 64 ? lo : hi;
    uint64_t one = 1ull << (index & 63);
    half = value ? (half | one) : (half & ~one);
  }
  bool operator==(const hb_word& other) const;
  bool operator!=(const hb_word& other) const;
  hb_word operator^(const hb_word& other) const;
  hb_word operator&(const hb_word& other) const;
  hb_word operator|(const hb_word& other) const;
  hb_word operator~() const;
  bool any() const;
  int count() const;
  std::string hex(int width) const;

  static hb_word ones(int width);
};

// One cell of the physical grid. Rows 0 to rows-1 are the main wordlines and spare row k
// is row rows+k. Columns 0 to width*cmux-1 are the main bitlines, and spare column k owns
// bitlines width*cmux + k*cmux + c for column positions c.
struct hb_cell {
  int row = 0;
  int col = 0;
};

enum class hb_fault_kind {
  stuck_at,
  transition,
  coupling_inversion,
  coupling_idempotent,
  npsf_static,
  npsf_blocked,
  disturb,
  retention,
  decoder_no_access,
  decoder_many_to_one,
  decoder_one_to_many,
  wordline_short,
  bitline_short,
  read_disturb,
};

// Port of a two-port memory that a decoder fault sits on. A single-port memory takes read
// for its reads and write for its writes, so one-port faults act there too.
enum class hb_port { both = 0, read = 1, write = 2 };

// Fault descriptor
//
// Cell faults use victim, and coupling faults the aggressor cell too. Decoder faults act on
// word slots (a wordline and a column position): victim.row is the faulty wordline,
// victim.col its column position or -1 for every position of the wordline, and aggressor
// names the other slot in the same way. Stored values are the cell contents after the
// twist rule, so a stuck-at-1 cell always holds 1 whatever its twist.
//
// The port-interaction faults of a two-port memory act only in a cycle with both ports
// active (see cycle()), always with the aggressor on the write port and the victim on the
// read port, and only on main lines and cells:
//   wordline_short: aggressor.row is the write wordline r and victim.row the read wordline
//     r' (|r - r'| <= 1, columns unused). While main row r is written, a read of any row
//     other than r' returns in each main column the AND of its stored value and that of
//     row r' before the write.
//   bitline_short: aggressor.col is the write bitline c and victim.col the read bitline c'
//     (|c - c'| <= 1, rows unused). While a write drives main column c (mask bit set), a
//     read that senses c' returns the stored value driven on c.
//   read_disturb: a read of the victim cell in the cycle in which the aggressor cell, a
//     physical neighbor in another word, is written with the opposite of the victim's
//     stored value flips the victim. The read returns the flipped value and the cell keeps
//     it.
// Spares cure them through line selection, as the repair tests expect. A spare row on r
// moves the write off main wordline r and stops a wordline short. A spare column on the
// failing bit moves the read onto its own bitline, which cures a wordline short, a bitline
// short or a disturb victim in that bit. A spare row on the aggressor's row (or on the
// victim's) keeps the write (or the read) off the disturb cells. A spare row on the written
// row does not cure a bitline short, because the spare wordline's cells sit on the same
// bitlines, and a spare row on r' does not cure a wordline short.
struct hb_fault {
  hb_fault_kind kind = hb_fault_kind::stuck_at;
  hb_cell victim;
  hb_cell aggressor;

  // stuck_at: the stuck value. transition: the value the cell cannot reach by a write
  // (1 is a rising transition fault). npsf_blocked: the same, but only while the neighbors
  // hold pattern as the write begins. coupling_idempotent, npsf_static, retention: the
  // value forced into the victim. A disturb victim flips and ignores it.
  int value = 0;

  // Coupling faults: aggressor transition that triggers, 1 rising and 0 falling
  int trigger = 1;

  // npsf_static, npsf_blocked: required stored values of the neighbors, bit 0 north
  // (row-1), bit 1 east (col+1), bit 2 south (row+1), bit 3 west (col-1)
  int pattern = 0;

  // disturb: activations of the aggressor wordline (aggressor.row, next to the victim's
  // row) since the victim's last write, 1 to 65,535. retention: cycles without a write
  // before the victim decays, at least 1.
  uint64_t count = 0;

  // Decoder faults: the decoder that is faulty
  hb_port port = hb_port::both;

  std::string label;
};

struct hb_spare {
  bool valid = false;
  int target = 0;
};

class hb_mem_model {
 public:
  hb_mem_model(const hb_mem_cfg& cfg, int spare_rows, int spare_cols);

  const hb_mem_cfg& cfg() const { return cfg_; }
  int spare_rows() const { return spare_rows_; }
  int spare_cols() const { return spare_cols_; }
  int grid_rows() const { return grid_rows_; }
  int grid_cols() const { return grid_cols_; }

  // Contents
  void randomize(uint64_t seed);
  void fill(int value);
  int stored(const hb_cell& cell) const;
  void poke(const hb_cell& cell, int value);

  // Pin operations, mask bit set means the bit is written. read() and write() use one
  // port, the read port and the write port of a two-port memory.
  void write(uint32_t addr, const hb_word& data, const hb_word& mask);
  void write(uint32_t addr, const hb_word& data);
  hb_word read(uint32_t addr);
  void tick(uint64_t cycles = 1);
  uint64_t now() const { return now_; }
  int address_errors() const { return address_errors_; }

  // One cycle of both ports. The read returns the word as it was before the cycle's write,
  // and with both ports active the port-interaction faults act. A cycle with both ports on
  // one pin address still reads and writes, and it counts in same_word_cycles(), which the
  // testbench treats as an error. rdata is zero when read is false.
  void cycle(bool read, uint32_t raddr, hb_word& rdata, bool write, uint32_t waddr,
             const hb_word& data, const hb_word& mask);
  void cycle(bool read, uint32_t raddr, hb_word& rdata, bool write, uint32_t waddr,
             const hb_word& data);
  bool two_port() const { return cfg_.ports == 2; }
  uint64_t same_word_cycles() const { return same_word_cycles_; }

  // Address mapping
  uint32_t scramble(uint32_t physical) const;
  uint32_t unscramble(uint32_t pin) const;
  uint32_t pin_address(int row, int position) const;
  void physical(uint32_t pin, int& row, int& position) const;
  int bitline(int bit, int position) const;
  int twist(int row, int col) const;
  hb_cell cell_of(uint32_t pin, int bit) const;

  // Repair register, spare rows first, each field target then valid bit
  int repair_length() const;
  uint64_t repair_bits() const;
  void set_repair_bits(uint64_t bits);
  hb_spare spare_row(int index) const;
  hb_spare spare_col(int index) const;
  void set_spare_row(int index, bool valid, int target);
  void set_spare_col(int index, bool valid, int target);

  // Faults
  void inject(const hb_fault& fault);
  void clear_faults();
  const std::vector<hb_fault>& faults() const { return faults_; }

 private:
  struct slot {
    int row;
    int position;
  };

  int index(int row, int col) const { return row * grid_cols_ + col; }
  int selected_wordline(uint32_t pin) const;
  int selected_bitline(int bit, int position) const {
    return columns_[position * cfg_.width + bit];
  }
  int cell_twist(int row, int col) const {
    return cfg_.twist == 0 ? 0 : (col & 1) && (cfg_.twist == 1 || (row & 2));
  }
  void update_spares();
  void decode(int wordline, int position, hb_port port, std::vector<slot>& slots) const;
  void store_slots(const std::vector<slot>& slots, const hb_word& data, const hb_word& mask);
  hb_word sense_slots(const std::vector<slot>& slots);
  hb_word sense_concurrent(const std::vector<slot>& reads, const std::vector<slot>& writes,
                           const hb_word& data, const hb_word& mask);
  int driven(const std::vector<slot>& writes, const hb_word& data, const hb_word& mask, int row,
             int col) const;
  void activate(int wordline);
  void store(int row, int col, int value);
  void settle();
  void force(int row, int col, int value);
  int sense(int row, int col);
  bool in_main(int row, int col) const;
  bool neighbor_of(const hb_cell& base, int row, int col) const;
  bool pattern_holds(const hb_fault& fault) const;
  void check_npsf(int row, int col);
  void mark(int row, int col);

  hb_mem_cfg cfg_;
  int spare_rows_;
  int spare_cols_;
  int grid_rows_;
  int grid_cols_;
  int main_cols_;
  std::vector<uint8_t> cells_;
  std::vector<uint8_t> watched_;
  std::vector<uint64_t> written_at_;
  std::vector<uint8_t> row_has_decoder_;
  std::vector<uint8_t> row_is_aggressor_;
  std::vector<hb_spare> spare_row_;
  std::vector<hb_spare> spare_col_;
  std::vector<int> bit_spare_;
  std::vector<int> bitlines_;
  std::vector<int> columns_;
  std::vector<slot> slots_;
  std::vector<slot> touched_;
  std::vector<slot> transitions_;
  std::vector<slot> write_slots_;
  std::vector<hb_fault> faults_;
  std::vector<size_t> port_faults_;
  std::vector<uint64_t> activations_;
  std::vector<size_t> blocked_faults_;
  std::vector<uint8_t> blocked_now_;
  uint64_t now_ = 0;
  int address_errors_ = 0;
  uint64_t same_word_cycles_ = 0;
};

// Mapping rules of the memory table, shared with the reference model
uint32_t hb_scramble(const hb_mem_cfg& cfg, uint32_t physical);
uint32_t hb_unscramble(const hb_mem_cfg& cfg, uint32_t pin);
int hb_bitline(const hb_mem_cfg& cfg, int bit, int position);
int hb_twist(const hb_mem_cfg& cfg, int row, int col);

// Deterministic fault list for one memory, built from a named seed. Cells are picked on
// the corners first (first and last address, first and last bit, both ends of the row and
// column counters) and then at random. With spares set, faults on spare cells and spare
// wordlines are added, which only matter once the spare is in use.
std::vector<hb_fault> hb_fault_campaign(const hb_mem_cfg& cfg, int spare_rows,
                                        int spare_cols, const std::string& seed_name,
                                        bool include_spares = false);

const char* hb_fault_kind_name(hb_fault_kind kind);

// Fault classes of the per-algorithm campaigns. Coupling classes without a suffix place the
// aggressor in another word (same wordline, next wordline or far away), and the _word
// classes in another bit of the victim's own word.
enum class hb_fault_class {
  stuck_at,
  transition,
  decoder,
  coupling_inversion,
  coupling_idempotent,
  coupling_inversion_word,
  coupling_idempotent_word,
  npsf_static,
  disturb,
  retention,
  wordline_short,
  bitline_short,
  read_disturb,
  decoder_read,
  decoder_write,
  npsf_blocked,
};

constexpr int HB_FAULT_CLASSES = 16;

// The port-interaction classes and the one-port decoder classes, which only a two-port
// memory can show
bool hb_port_class(hb_fault_class fault_class);

const char* hb_fault_class_name(hb_fault_class fault_class);

// Limits of the drawn faults: disturb counts run from 1 to disturb_limit, and retention
// times are retention_time cycles.
struct hb_class_limits {
  uint64_t disturb_limit = 8;
  uint64_t retention_time = 1000;
};

// Deterministic list of count faults of one class in the main array of one memory, named
// by the seed. Victims start on the corner cells and then are drawn at random, and each
// victim takes every variant of its class in turn (values, triggers, aggressor places).
// The port classes give an empty list on a single-port memory. Wordline shorts start on
// the first and last rows, and bitline shorts and read disturb on the first and last
// columns of bit groups, which are the wrap and layout edges.
std::vector<hb_fault> hb_class_faults(const hb_mem_cfg& cfg, hb_fault_class fault_class,
                                      const std::string& seed_name, int count,
                                      const hb_class_limits& limits);

#endif
