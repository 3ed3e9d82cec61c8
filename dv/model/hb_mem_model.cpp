// Faulty SRAM model of one Hillsboro-MBIST memory.
#include "hb_mem_model.h"

#include <algorithm>
#include <cstdlib>
#include <cstdio>
#include <set>
#include <stdexcept>

namespace {

uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t name_hash(const std::string& name) {
  uint64_t hash = 0xCBF29CE484222325ull;
  for (unsigned char ch : name) {
    hash ^= ch;
    hash *= 0x100000001B3ull;
  }
  return hash;
}

bool is_decoder(hb_fault_kind kind) {
  return kind == hb_fault_kind::decoder_no_access || kind == hb_fault_kind::decoder_many_to_one ||
         kind == hb_fault_kind::decoder_one_to_many;
}

bool same(const hb_cell& a, int row, int col) { return a.row == row && a.col == col; }

bool is_port_interaction(hb_fault_kind kind) {
  return kind == hb_fault_kind::wordline_short || kind == hb_fault_kind::bitline_short ||
         kind == hb_fault_kind::read_disturb;
}

// Word slot (row, column position) of a main cell, from the layout rule
void word_of(const hb_mem_cfg& cfg, const hb_cell& cell, int& row, int& position) {
  row = cell.row;
  int bit = cell.col / cfg.cmux;
  for (position = 0; position < cfg.cmux; ++position)
    if (hb_bitline(cfg, bit, position) == cell.col) return;
  position = 0;
}

}  // namespace

// hb_word

bool hb_word::operator==(const hb_word& other) const {
  return lo == other.lo && hi == other.hi;
}

bool hb_word::operator!=(const hb_word& other) const { return !(*this == other); }

hb_word hb_word::operator^(const hb_word& other) const {
  hb_word result;
  result.lo = lo ^ other.lo;
  result.hi = hi ^ other.hi;
  return result;
}

hb_word hb_word::operator&(const hb_word& other) const {
  hb_word result;
  result.lo = lo & other.lo;
  result.hi = hi & other.hi;
  return result;
}

hb_word hb_word::operator|(const hb_word& other) const {
  hb_word result;
  result.lo = lo | other.lo;
  result.hi = hi | other.hi;
  return result;
}

hb_word hb_word::operator~() const {
  hb_word result;
  result.lo = ~lo;
  result.hi = ~hi;
  return result;
}

bool hb_word::any() const { return lo != 0 || hi != 0; }

int hb_word::count() const { return __builtin_popcountll(lo) + __builtin_popcountll(hi); }

std::string hb_word::hex(int width) const {
  std::string text;
  for (int nibble = (width + 3) / 4 - 1; nibble >= 0; --nibble) {
    int value = 0;
    for (int k = 3; k >= 0; --k) {
      int index = nibble * 4 + k;
      value = value * 2 + (index < width && bit(index) ? 1 : 0);
    }
    text += "0123456789abcdef"[value];
  }
  return text;
}

hb_word hb_word::ones(int width) {
  hb_word result;
  result.lo = width >= 64 ? ~0ull : ((1ull << width) - 1);
  result.hi = width <= 64 ? 0 : (width >= 128 ? ~0ull : ((1ull << (width - 64)) - 1));
  return result;
}

// Mapping rules

uint32_t hb_scramble(const hb_mem_cfg& cfg, uint32_t physical) {
  uint32_t pin = 0;
  for (int k = 0; k < cfg.aw; ++k) {
    uint32_t value = ((physical >> cfg.perm[k]) & 1) ^ (cfg.inv[k] & 1);
    pin |= value << k;
  }
  return pin;
}

uint32_t hb_unscramble(const hb_mem_cfg& cfg, uint32_t pin) {
  uint32_t physical = 0;
  for (int k = 0; k < cfg.aw; ++k) {
    uint32_t value = ((pin >> k) & 1) ^ (cfg.inv[k] & 1);
    physical |= value << cfg.perm[k];
  }
  return physical;
}

int hb_bitline(const hb_mem_cfg& cfg, int bit, int position) {
  if (cfg.layout == 1 && (bit & 1)) return bit * cfg.cmux + (cfg.cmux - 1 - position);
  return bit * cfg.cmux + position;
}

int hb_twist(const hb_mem_cfg& cfg, int row, int col) {
  switch (cfg.twist) {
    case 1:
      return col & 1;
    case 2:
      return (col & 1) && (row & 2) ? 1 : 0;
    default:
      return 0;
  }
}

const char* hb_fault_kind_name(hb_fault_kind kind) {
  switch (kind) {
    case hb_fault_kind::stuck_at:
      return "stuck_at";
    case hb_fault_kind::transition:
      return "transition";
    case hb_fault_kind::coupling_inversion:
      return "coupling_inversion";
    case hb_fault_kind::coupling_idempotent:
      return "coupling_idempotent";
    case hb_fault_kind::npsf_static:
      return "npsf_static";
    case hb_fault_kind::npsf_blocked:
      return "npsf_blocked";
    case hb_fault_kind::disturb:
      return "disturb";
    case hb_fault_kind::retention:
      return "retention";
    case hb_fault_kind::decoder_no_access:
      return "decoder_no_access";
    case hb_fault_kind::decoder_many_to_one:
      return "decoder_many_to_one";
    case hb_fault_kind::decoder_one_to_many:
      return "decoder_one_to_many";
    case hb_fault_kind::wordline_short:
      return "wordline_short";
    case hb_fault_kind::bitline_short:
      return "bitline_short";
    case hb_fault_kind::read_disturb:
      return "read_disturb";
  }
  return "unknown";
}

// Construction and contents

hb_mem_model::hb_mem_model(const hb_mem_cfg& cfg, int spare_rows, int spare_cols)
    : cfg_(cfg), spare_rows_(spare_rows), spare_cols_(spare_cols) {
  if (cfg.rows * cfg.cmux != cfg.depth || (1 << cfg.caw) != cfg.cmux || cfg.width > 128)
    throw std::invalid_argument("hb_mem_model: inconsistent memory table entry");
  main_cols_ = cfg.width * cfg.cmux;
  grid_rows_ = cfg.rows + spare_rows;
  grid_cols_ = main_cols_ + spare_cols * cfg.cmux;
  size_t cells = static_cast<size_t>(grid_rows_) * grid_cols_;
  cells_.assign(cells, 0);
  watched_.assign(cells, 0);
  written_at_.assign(cells, 0);
  row_has_decoder_.assign(grid_rows_, 0);
  row_is_aggressor_.assign(grid_rows_, 0);
  spare_row_.assign(spare_rows, hb_spare());
  spare_col_.assign(spare_cols, hb_spare());
  bit_spare_.assign(cfg.width, -1);
  for (int c = 0; c < cfg.cmux; ++c)
    for (int b = 0; b < cfg.width; ++b) bitlines_.push_back(hb_bitline(cfg, b, c));
  update_spares();
}

void hb_mem_model::randomize(uint64_t seed) {
  uint64_t state = seed;
  uint64_t bits = 0;
  for (size_t i = 0; i < cells_.size(); ++i) {
    if ((i & 63) == 0) bits = splitmix(state);
    cells_[i] = (bits >> (i & 63)) & 1;
    written_at_[i] = now_;
  }
  std::fill(activations_.begin(), activations_.end(), 0);
  for (const hb_fault& fault : faults_)
    if (fault.kind == hb_fault_kind::stuck_at)
      cells_[index(fault.victim.row, fault.victim.col)] = fault.value & 1;
}

void hb_mem_model::fill(int value) {
  for (size_t i = 0; i < cells_.size(); ++i) {
    cells_[i] = value & 1;
    written_at_[i] = now_;
  }
  std::fill(activations_.begin(), activations_.end(), 0);
  for (const hb_fault& fault : faults_)
    if (fault.kind == hb_fault_kind::stuck_at)
      cells_[index(fault.victim.row, fault.victim.col)] = fault.value & 1;
}

int hb_mem_model::stored(const hb_cell& cell) const { return cells_[index(cell.row, cell.col)]; }

void hb_mem_model::poke(const hb_cell& cell, int value) { force(cell.row, cell.col, value); }

// Address mapping

uint32_t hb_mem_model::scramble(uint32_t physical) const { return hb_scramble(cfg_, physical); }

uint32_t hb_mem_model::unscramble(uint32_t pin) const { return hb_unscramble(cfg_, pin); }

uint32_t hb_mem_model::pin_address(int row, int position) const {
  return scramble((static_cast<uint32_t>(row) << cfg_.caw) | static_cast<uint32_t>(position));
}

void hb_mem_model::physical(uint32_t pin, int& row, int& position) const {
  uint32_t address = unscramble(pin);
  row = static_cast<int>(address >> cfg_.caw);
  position = static_cast<int>(address & (cfg_.cmux - 1));
}

int hb_mem_model::bitline(int bit, int position) const { return hb_bitline(cfg_, bit, position); }

int hb_mem_model::twist(int row, int col) const { return hb_twist(cfg_, row, col); }

int hb_mem_model::selected_wordline(uint32_t pin) const {
  int target = static_cast<int>(pin >> cfg_.caw);
  for (int k = spare_rows_ - 1; k >= 0; --k)
    if (spare_row_[k].valid && spare_row_[k].target == target) return cfg_.rows + k;
  int row;
  int position;
  physical(pin, row, position);
  return row;
}

void hb_mem_model::update_spares() {
  for (int b = 0; b < cfg_.width; ++b) {
    bit_spare_[b] = -1;
    for (int k = spare_cols_ - 1; k >= 0 && bit_spare_[b] < 0; --k)
      if (spare_col_[k].valid && spare_col_[k].target == b) bit_spare_[b] = k;
  }

  // Selected bitline of every bit at every column position
  columns_.resize(bitlines_.size());
  for (int c = 0; c < cfg_.cmux; ++c)
    for (int b = 0; b < cfg_.width; ++b) {
      int spare = bit_spare_[b];
      columns_[c * cfg_.width + b] =
          spare >= 0 ? main_cols_ + spare * cfg_.cmux + c : bitlines_[c * cfg_.width + b];
    }
}

hb_cell hb_mem_model::cell_of(uint32_t pin, int bit) const {
  int row;
  int position;
  physical(pin, row, position);
  hb_cell cell;
  cell.row = selected_wordline(pin);
  cell.col = selected_bitline(bit, position);
  return cell;
}

// Decoder

void hb_mem_model::decode(int wordline, int position, hb_port port,
                          std::vector<slot>& slots) const {
  slots.clear();
  slots.push_back({wordline, position});
  if (!row_has_decoder_[wordline]) return;

  for (const hb_fault& fault : faults_) {
    if (!is_decoder(fault.kind) || fault.victim.row != wordline) continue;
    if (fault.port != hb_port::both && fault.port != port) continue;
    if (fault.victim.col >= 0 && fault.victim.col != position) continue;
    slot other = {fault.aggressor.row, fault.aggressor.col >= 0 ? fault.aggressor.col : position};
    switch (fault.kind) {
      case hb_fault_kind::decoder_no_access:
        slots.clear();
        break;
      case hb_fault_kind::decoder_many_to_one:
        slots.clear();
        slots.push_back(other);
        break;
      case hb_fault_kind::decoder_one_to_many:
        slots.push_back(other);
        break;
      default:
        break;
    }
  }
}

// Cell access

void hb_mem_model::force(int row, int col, int value) {
  int i = index(row, col);
  if (watched_[i]) {
    for (const hb_fault& fault : faults_)
      if (fault.kind == hb_fault_kind::stuck_at && same(fault.victim, row, col)) return;
  }
  cells_[i] = value & 1;
}

// Victim faults of one written cell. A transition of the cell is kept for the coupling
// step, which runs once every cell of the write holds its new value.
void hb_mem_model::store(int row, int col, int value) {
  int i = index(row, col);
  int old_value = cells_[i];
  int new_value = value & 1;
  for (size_t f = 0; f < faults_.size(); ++f) {
    const hb_fault& fault = faults_[f];
    if (!same(fault.victim, row, col)) continue;
    if (fault.kind == hb_fault_kind::stuck_at) new_value = fault.value & 1;
    if (fault.kind == hb_fault_kind::transition && old_value != (fault.value & 1) &&
        new_value == (fault.value & 1))
      new_value = old_value;
    if (fault.kind == hb_fault_kind::npsf_blocked && blocked_now_[f] &&
        old_value != (fault.value & 1) && new_value == (fault.value & 1))
      new_value = old_value;
    if (fault.kind == hb_fault_kind::disturb) activations_[f] = 0;
  }
  cells_[i] = static_cast<uint8_t>(new_value);
  written_at_[i] = now_;
  touched_.push_back({row, col});
  if (old_value != new_value) transitions_.push_back({row, col});
}

// Couplings of the aggressor transitions of one write, then the pattern faults around
// every written cell
void hb_mem_model::settle() {
  for (const slot& aggressor : transitions_) {
    int value = cells_[index(aggressor.row, aggressor.position)];
    for (const hb_fault& fault : faults_) {
      if (!same(fault.aggressor, aggressor.row, aggressor.position) ||
          value != (fault.trigger & 1))
        continue;
      if (fault.kind == hb_fault_kind::coupling_inversion)
        force(fault.victim.row, fault.victim.col,
              !cells_[index(fault.victim.row, fault.victim.col)]);
      if (fault.kind == hb_fault_kind::coupling_idempotent)
        force(fault.victim.row, fault.victim.col, fault.value);
    }
  }
  for (const slot& cell : touched_) check_npsf(cell.row, cell.position);
  transitions_.clear();
  touched_.clear();
}

bool hb_mem_model::in_main(int row, int col) const {
  return row >= 0 && row < cfg_.rows && col >= 0 && col < main_cols_;
}

// Neighbors of a main cell are main cells, and those of a spare cell lie in the grid
bool hb_mem_model::neighbor_of(const hb_cell& base, int row, int col) const {
  if (row < 0 || row >= grid_rows_ || col < 0 || col >= grid_cols_) return false;
  return !in_main(base.row, base.col) || in_main(row, col);
}

bool hb_mem_model::pattern_holds(const hb_fault& fault) const {
  static const int offsets[4][2] = {{-1, 0}, {0, 1}, {1, 0}, {0, -1}};
  for (int n = 0; n < 4; ++n) {
    int nr = fault.victim.row + offsets[n][0];
    int nc = fault.victim.col + offsets[n][1];
    if (!neighbor_of(fault.victim, nr, nc)) continue;
    if (cells_[index(nr, nc)] != ((fault.pattern >> n) & 1)) return false;
  }
  return true;
}

void hb_mem_model::check_npsf(int row, int col) {
  for (const hb_fault& fault : faults_) {
    if (fault.kind != hb_fault_kind::npsf_static) continue;
    int dr = row - fault.victim.row;
    int dc = col - fault.victim.col;
    if ((dr < -1 || dr > 1 || dc < -1 || dc > 1) || (dr != 0 && dc != 0)) continue;
    if (pattern_holds(fault)) force(fault.victim.row, fault.victim.col, fault.value);
  }
}

int hb_mem_model::sense(int row, int col) {
  int i = index(row, col);
  for (const hb_fault& fault : faults_)
    if (fault.kind == hb_fault_kind::retention && same(fault.victim, row, col) &&
        now_ - written_at_[i] >= fault.count)
      force(row, col, fault.value);
  return cells_[i];
}

// The victim flips once, on exactly the count-th activation since its last write
void hb_mem_model::activate(int wordline) {
  if (!row_is_aggressor_[wordline]) return;
  for (size_t f = 0; f < faults_.size(); ++f) {
    const hb_fault& fault = faults_[f];
    if (fault.kind != hb_fault_kind::disturb || fault.aggressor.row != wordline) continue;
    if (activations_[f] >= fault.count) continue;
    if (++activations_[f] == fault.count)
      force(fault.victim.row, fault.victim.col,
            !cells_[index(fault.victim.row, fault.victim.col)]);
  }
}

// Pin operations

void hb_mem_model::store_slots(const std::vector<slot>& slots, const hb_word& data,
                               const hb_word& mask) {
  for (const slot& target : slots) activate(target.row);

  // Blocked transitions see the neighbors before the write, so a neighbor in the victim's
  // own word (column mux 1) counts with its old value whatever the bit order
  for (size_t f : blocked_faults_) blocked_now_[f] = pattern_holds(faults_[f]);
  for (const slot& target : slots) {
    const int* cols = &columns_[target.position * cfg_.width];
    int twisted = cfg_.twist == 1 || (cfg_.twist == 2 && (target.row & 2)) ? 1 : 0;
    size_t base = static_cast<size_t>(target.row) * grid_cols_;
    for (int b = 0; b < cfg_.width; ++b) {
      if (!mask.bit(b)) continue;
      int col = cols[b];
      int value = data.bit(b) ^ (twisted & col);
      if (watched_[base + col])
        store(target.row, col, value);
      else
        cells_[base + col] = static_cast<uint8_t>(value);
    }
  }
  settle();
}

// Several selected cells drive one data-out bit as a wired OR, and no cell reads 0
hb_word hb_mem_model::sense_slots(const std::vector<slot>& slots) {
  hb_word result;
  for (const slot& target : slots) activate(target.row);
  for (const slot& target : slots) {
    const int* cols = &columns_[target.position * cfg_.width];
    int twisted = cfg_.twist == 1 || (cfg_.twist == 2 && (target.row & 2)) ? 1 : 0;
    size_t base = static_cast<size_t>(target.row) * grid_cols_;
    uint64_t half[2] = {0, 0};
    for (int b = 0; b < cfg_.width; ++b) {
      int col = cols[b];
      int value = watched_[base + col] ? sense(target.row, col) : cells_[base + col];
      half[b >> 6] |= static_cast<uint64_t>((value ^ (twisted & col)) & 1) << (b & 63);
    }
    result.lo |= half[0];
    result.hi |= half[1];
  }
  return result;
}

// Stored value that the write drives onto cell (row, col), or onto column col of any row
// when row is negative; -1 when the write does not drive it
int hb_mem_model::driven(const std::vector<slot>& writes, const hb_word& data,
                         const hb_word& mask, int row, int col) const {
  int value = -1;
  for (const slot& target : writes) {
    if (row >= 0 && target.row != row) continue;
    for (int b = 0; b < cfg_.width; ++b) {
      if (!mask.bit(b) || selected_bitline(b, target.position) != col) continue;
      int bit = data.bit(b) ^ cell_twist(target.row, col);
      value = value < 0 ? bit : (value | bit);
    }
  }
  return value;
}

// Read of a cycle in which the write port is active too, before the write takes effect
hb_word hb_mem_model::sense_concurrent(const std::vector<slot>& reads,
                                       const std::vector<slot>& writes, const hb_word& data,
                                       const hb_word& mask) {
  for (const slot& target : reads) activate(target.row);

  // Disturb victims flip first, so the read below sees the flipped value
  for (size_t f : port_faults_) {
    const hb_fault& fault = faults_[f];
    if (fault.kind != hb_fault_kind::read_disturb) continue;
    bool sensed = false;
    for (const slot& target : reads)
      for (int b = 0; b < cfg_.width && !sensed; ++b)
        sensed = target.row == fault.victim.row &&
                 selected_bitline(b, target.position) == fault.victim.col;
    if (!sensed) continue;
    int victim = cells_[index(fault.victim.row, fault.victim.col)];
    if (driven(writes, data, mask, fault.aggressor.row, fault.aggressor.col) == (victim ^ 1))
      force(fault.victim.row, fault.victim.col, victim ^ 1);
  }

  hb_word result;
  for (const slot& target : reads) {
    for (int b = 0; b < cfg_.width; ++b) {
      int col = selected_bitline(b, target.position);
      int i = index(target.row, col);
      int value = watched_[i] ? sense(target.row, col) : cells_[i];
      for (size_t f : port_faults_) {
        const hb_fault& fault = faults_[f];
        if (fault.kind == hb_fault_kind::wordline_short && target.row != fault.victim.row &&
            col < main_cols_) {
          bool written = false;
          for (const slot& other : writes) written = written || other.row == fault.aggressor.row;
          if (written) value &= cells_[index(fault.victim.row, col)];
        }
        if (fault.kind == hb_fault_kind::bitline_short && col == fault.victim.col) {
          int forced = driven(writes, data, mask, -1, fault.aggressor.col);
          if (forced >= 0) value = forced;
        }
      }
      if (value ^ cell_twist(target.row, col)) result.set_bit(b, true);
    }
  }
  return result;
}

void hb_mem_model::write(uint32_t addr, const hb_word& data, const hb_word& mask) {
  if (addr >= static_cast<uint32_t>(cfg_.depth)) {
    ++address_errors_;
    return;
  }
  int row;
  int position;
  physical(addr, row, position);
  decode(selected_wordline(addr), position, hb_port::write, slots_);
  store_slots(slots_, data, mask);
}

void hb_mem_model::write(uint32_t addr, const hb_word& data) {
  write(addr, data, hb_word::ones(cfg_.width));
}

hb_word hb_mem_model::read(uint32_t addr) {
  if (addr >= static_cast<uint32_t>(cfg_.depth)) {
    ++address_errors_;
    return hb_word();
  }
  int row;
  int position;
  physical(addr, row, position);
  decode(selected_wordline(addr), position, hb_port::read, slots_);
  return sense_slots(slots_);
}

void hb_mem_model::cycle(bool read_enable, uint32_t raddr, hb_word& rdata, bool write_enable,
                         uint32_t waddr, const hb_word& data, const hb_word& mask) {
  rdata = hb_word();
  uint32_t depth = static_cast<uint32_t>(cfg_.depth);
  if (read_enable && raddr >= depth) {
    ++address_errors_;
    read_enable = false;
  }
  if (write_enable && waddr >= depth) {
    ++address_errors_;
    write_enable = false;
  }
  if (read_enable && write_enable && raddr == waddr) ++same_word_cycles_;
  if (!write_enable) {
    if (read_enable) rdata = read(raddr);
    return;
  }
  if (!read_enable) {
    write(waddr, data, mask);
    return;
  }

  int row;
  int position;
  physical(waddr, row, position);
  decode(selected_wordline(waddr), position, hb_port::write, write_slots_);
  physical(raddr, row, position);
  decode(selected_wordline(raddr), position, hb_port::read, slots_);
  rdata = port_faults_.empty() ? sense_slots(slots_)
                               : sense_concurrent(slots_, write_slots_, data, mask);
  store_slots(write_slots_, data, mask);
}

void hb_mem_model::cycle(bool read_enable, uint32_t raddr, hb_word& rdata, bool write_enable,
                         uint32_t waddr, const hb_word& data) {
  cycle(read_enable, raddr, rdata, write_enable, waddr, data, hb_word::ones(cfg_.width));
}

void hb_mem_model::tick(uint64_t cycles) { now_ += cycles; }

// Repair register

int hb_mem_model::repair_length() const {
  return spare_rows_ * (1 + cfg_.raw) + spare_cols_ * (1 + cfg_.bw);
}

uint64_t hb_mem_model::repair_bits() const {
  uint64_t bits = 0;
  int offset = 0;
  for (const hb_spare& spare : spare_row_) {
    bits |= static_cast<uint64_t>(spare.target & ((1 << cfg_.raw) - 1)) << offset;
    bits |= static_cast<uint64_t>(spare.valid) << (offset + cfg_.raw);
    offset += 1 + cfg_.raw;
  }
  for (const hb_spare& spare : spare_col_) {
    bits |= static_cast<uint64_t>(spare.target & ((1 << cfg_.bw) - 1)) << offset;
    bits |= static_cast<uint64_t>(spare.valid) << (offset + cfg_.bw);
    offset += 1 + cfg_.bw;
  }
  return bits;
}

void hb_mem_model::set_repair_bits(uint64_t bits) {
  int offset = 0;
  for (hb_spare& spare : spare_row_) {
    spare.target = static_cast<int>((bits >> offset) & ((1u << cfg_.raw) - 1));
    spare.valid = (bits >> (offset + cfg_.raw)) & 1;
    offset += 1 + cfg_.raw;
  }
  for (hb_spare& spare : spare_col_) {
    spare.target = static_cast<int>((bits >> offset) & ((1u << cfg_.bw) - 1));
    spare.valid = (bits >> (offset + cfg_.bw)) & 1;
    offset += 1 + cfg_.bw;
  }
  update_spares();
}

hb_spare hb_mem_model::spare_row(int index) const { return spare_row_.at(index); }

hb_spare hb_mem_model::spare_col(int index) const { return spare_col_.at(index); }

void hb_mem_model::set_spare_row(int index, bool valid, int target) {
  spare_row_.at(index).valid = valid;
  spare_row_.at(index).target = target & ((1 << cfg_.raw) - 1);
}

void hb_mem_model::set_spare_col(int index, bool valid, int target) {
  spare_col_.at(index).valid = valid;
  spare_col_.at(index).target = target & ((1 << cfg_.bw) - 1);
  update_spares();
}

// Fault injection

void hb_mem_model::mark(int row, int col) {
  if (row >= 0 && row < grid_rows_ && col >= 0 && col < grid_cols_) watched_[index(row, col)] = 1;
}

void hb_mem_model::inject(const hb_fault& fault) {
  auto cell_ok = [this](const hb_cell& cell) {
    return cell.row >= 0 && cell.row < grid_rows_ && cell.col >= 0 && cell.col < grid_cols_;
  };
  auto slot_ok = [this](const hb_cell& cell) {
    return cell.row >= 0 && cell.row < grid_rows_ && cell.col >= -1 && cell.col < cfg_.cmux;
  };

  auto main_cell = [this](const hb_cell& cell) { return in_main(cell.row, cell.col); };
  if (is_port_interaction(fault.kind)) {
    if (!two_port())
      throw std::invalid_argument("hb_mem_model: port-interaction fault on a single-port memory");
    bool ok = true;
    if (fault.kind == hb_fault_kind::wordline_short) {
      ok = fault.victim.row >= 0 && fault.victim.row < cfg_.rows && fault.aggressor.row >= 0 &&
           fault.aggressor.row < cfg_.rows && std::abs(fault.victim.row - fault.aggressor.row) <= 1;
    } else if (fault.kind == hb_fault_kind::bitline_short) {
      ok = fault.victim.col >= 0 && fault.victim.col < main_cols_ && fault.aggressor.col >= 0 &&
           fault.aggressor.col < main_cols_ && std::abs(fault.victim.col - fault.aggressor.col) <= 1;
    } else {
      int victim_row, victim_position, aggressor_row, aggressor_position;
      ok = main_cell(fault.victim) && main_cell(fault.aggressor) &&
           std::abs(fault.victim.row - fault.aggressor.row) +
                   std::abs(fault.victim.col - fault.aggressor.col) == 1;
      if (ok) {
        word_of(cfg_, fault.victim, victim_row, victim_position);
        word_of(cfg_, fault.aggressor, aggressor_row, aggressor_position);
        ok = victim_row != aggressor_row || victim_position != aggressor_position;
      }
    }
    if (!ok) throw std::invalid_argument("hb_mem_model: port-interaction fault outside its rule");
    port_faults_.push_back(faults_.size());
    faults_.push_back(fault);
    activations_.push_back(0);
    return;
  }

  if (is_decoder(fault.kind)) {
    if (!slot_ok(fault.victim) ||
        (fault.kind != hb_fault_kind::decoder_no_access && !slot_ok(fault.aggressor)))
      throw std::invalid_argument("hb_mem_model: decoder fault outside the array");
    row_has_decoder_[fault.victim.row] = 1;
    faults_.push_back(fault);
    activations_.push_back(0);
    return;
  }

  if (!cell_ok(fault.victim)) throw std::invalid_argument("hb_mem_model: victim outside the array");
  bool coupling = fault.kind == hb_fault_kind::coupling_inversion ||
                  fault.kind == hb_fault_kind::coupling_idempotent;
  if (coupling && !cell_ok(fault.aggressor))
    throw std::invalid_argument("hb_mem_model: aggressor outside the array");
  if (coupling && same(fault.aggressor, fault.victim.row, fault.victim.col))
    throw std::invalid_argument("hb_mem_model: a cell cannot couple to itself");
  if (fault.kind == hb_fault_kind::disturb &&
      (fault.aggressor.row < 0 || fault.aggressor.row >= grid_rows_))
    throw std::invalid_argument("hb_mem_model: aggressor wordline outside the array");
  if (fault.kind == hb_fault_kind::disturb &&
      (fault.aggressor.row - fault.victim.row != 1 && fault.victim.row - fault.aggressor.row != 1))
    throw std::invalid_argument("hb_mem_model: disturb victim not next to its aggressor wordline");
  if (fault.kind == hb_fault_kind::disturb && (fault.count < 1 || fault.count > 65535))
    throw std::invalid_argument("hb_mem_model: disturb count outside 1 to 65535");
  if (fault.kind == hb_fault_kind::retention && fault.count < 1)
    throw std::invalid_argument("hb_mem_model: retention time of zero cycles");
  bool pattern = fault.kind == hb_fault_kind::npsf_static ||
                 fault.kind == hb_fault_kind::npsf_blocked;
  if (pattern && (fault.pattern < 0 || fault.pattern > 15))
    throw std::invalid_argument("hb_mem_model: pattern outside 0 to 15");

  if (fault.kind == hb_fault_kind::npsf_blocked) blocked_faults_.push_back(faults_.size());
  faults_.push_back(fault);
  activations_.push_back(0);
  blocked_now_.resize(faults_.size(), 0);
  mark(fault.victim.row, fault.victim.col);
  if (coupling) mark(fault.aggressor.row, fault.aggressor.col);
  if (fault.kind == hb_fault_kind::npsf_static) {
    mark(fault.victim.row - 1, fault.victim.col);
    mark(fault.victim.row + 1, fault.victim.col);
    mark(fault.victim.row, fault.victim.col - 1);
    mark(fault.victim.row, fault.victim.col + 1);
  }
  if (fault.kind == hb_fault_kind::disturb) row_is_aggressor_[fault.aggressor.row] = 1;
  if (fault.kind == hb_fault_kind::retention) written_at_[index(fault.victim.row, fault.victim.col)] = now_;
  if (fault.kind == hb_fault_kind::stuck_at)
    cells_[index(fault.victim.row, fault.victim.col)] = fault.value & 1;
}

void hb_mem_model::clear_faults() {
  faults_.clear();
  port_faults_.clear();
  activations_.clear();
  blocked_faults_.clear();
  blocked_now_.clear();
  std::fill(watched_.begin(), watched_.end(), 0);
  std::fill(row_has_decoder_.begin(), row_has_decoder_.end(), 0);
  std::fill(row_is_aggressor_.begin(), row_is_aggressor_.end(), 0);
}

// Fault campaign

std::vector<hb_fault> hb_fault_campaign(const hb_mem_cfg& cfg, int spare_rows, int spare_cols,
                                        const std::string& seed_name, bool include_spares) {
  uint64_t state = name_hash(seed_name) ^ (static_cast<uint64_t>(cfg.depth) << 32) ^
                   (static_cast<uint64_t>(cfg.width) << 16) ^ static_cast<uint64_t>(cfg.aoff);
  auto pick = [&state](int limit) {
    return static_cast<int>(splitmix(state) % static_cast<uint64_t>(limit));
  };

  int rows = cfg.rows;
  int main_cols = cfg.width * cfg.cmux;
  std::vector<hb_fault> list;
  char text[96];

  // Corner cells, deduplicated in order
  std::vector<hb_cell> cells;
  std::set<std::pair<int, int>> seen;
  auto add_cell = [&](int row, int col) {
    if (seen.insert({row, col}).second) cells.push_back({row, col});
  };
  auto pin_cell = [&](uint32_t pin, int bit) {
    uint32_t address = hb_unscramble(cfg, pin);
    int row = static_cast<int>(address >> cfg.caw);
    int position = static_cast<int>(address & (cfg.cmux - 1));
    add_cell(row, hb_bitline(cfg, bit, position));
  };
  pin_cell(0, 0);
  pin_cell(cfg.depth - 1, cfg.width - 1);
  pin_cell(0, cfg.width - 1);
  pin_cell(cfg.depth - 1, 0);
  add_cell(0, 0);
  add_cell(rows - 1, main_cols - 1);
  add_cell(0, hb_bitline(cfg, cfg.width - 1, cfg.cmux - 1));
  add_cell(rows - 1, hb_bitline(cfg, 0, cfg.cmux - 1));
  add_cell(rows - 1, hb_bitline(cfg, cfg.width - 1, 0));
  for (int k = 0; k < 3; ++k) add_cell(pick(rows), pick(main_cols));

  auto name_cell = [&](const char* what, const hb_cell& cell) {
    std::snprintf(text, sizeof text, "%s r%d c%d", what, cell.row, cell.col);
    return std::string(text);
  };

  // Stuck-at and transition faults
  for (const hb_cell& cell : cells) {
    for (int value = 0; value < 2; ++value) {
      hb_fault fault;
      fault.kind = hb_fault_kind::stuck_at;
      fault.victim = cell;
      fault.value = value;
      fault.label = name_cell(value ? "sa1" : "sa0", cell);
      list.push_back(fault);
    }
  }
  for (const hb_cell& cell : cells) {
    for (int value = 0; value < 2; ++value) {
      hb_fault fault;
      fault.kind = hb_fault_kind::transition;
      fault.victim = cell;
      fault.value = value;
      fault.label = name_cell(value ? "tf_up" : "tf_down", cell);
      list.push_back(fault);
    }
  }

  // Coupling faults, aggressor on the wordline above or below
  for (size_t n = 0; n < cells.size(); ++n) {
    const hb_cell& victim = cells[n];
    hb_cell aggressor = {victim.row > 0 ? victim.row - 1 : victim.row + 1, victim.col};
    if (aggressor.row >= rows) continue;
    for (int trigger = 0; trigger < 2; ++trigger) {
      hb_fault fault;
      fault.kind = hb_fault_kind::coupling_inversion;
      fault.victim = victim;
      fault.aggressor = aggressor;
      fault.trigger = trigger;
      std::snprintf(text, sizeof text, "cfin%s r%d c%d by r%d", trigger ? "_up" : "_down",
                    victim.row, victim.col, aggressor.row);
      fault.label = text;
      list.push_back(fault);

      fault.kind = hb_fault_kind::coupling_idempotent;
      fault.value = static_cast<int>(n + trigger) & 1;
      std::snprintf(text, sizeof text, "cfid%s_%d r%d c%d by r%d", trigger ? "_up" : "_down",
                    fault.value, victim.row, victim.col, aggressor.row);
      fault.label = text;
      list.push_back(fault);
    }
  }

  // Static neighborhood pattern faults
  for (size_t n = 0; n < cells.size(); n += 2) {
    hb_fault fault;
    fault.kind = hb_fault_kind::npsf_static;
    fault.victim = cells[n];
    fault.pattern = pick(16);
    fault.value = pick(2);
    std::snprintf(text, sizeof text, "npsf p%x v%d r%d c%d", fault.pattern, fault.value,
                  fault.victim.row, fault.victim.col);
    fault.label = text;
    list.push_back(fault);
  }

  // Wordline disturb, victim one wordline away from the hammered one
  const uint64_t disturb_counts[2] = {static_cast<uint64_t>(3 * cfg.cmux + 1), 1000};
  for (size_t n = 0; n < cells.size(); n += 3) {
    for (uint64_t count : disturb_counts) {
      hb_fault fault;
      fault.kind = hb_fault_kind::disturb;
      fault.victim = cells[n];
      fault.aggressor = {cells[n].row > 0 ? cells[n].row - 1 : cells[n].row + 1, 0};
      if (fault.aggressor.row >= rows) continue;
      fault.count = count;
      fault.value = 0;
      std::snprintf(text, sizeof text, "disturb k%llu r%d c%d by r%d",
                    static_cast<unsigned long long>(count), fault.victim.row, fault.victim.col,
                    fault.aggressor.row);
      fault.label = text;
      list.push_back(fault);
    }
  }

  // Retention
  for (size_t n = 1; n < cells.size(); n += 3) {
    hb_fault fault;
    fault.kind = hb_fault_kind::retention;
    fault.victim = cells[n];
    fault.value = pick(2);
    fault.count = static_cast<uint64_t>(cfg.depth) * 2;
    std::snprintf(text, sizeof text, "retention t%llu v%d r%d c%d",
                  static_cast<unsigned long long>(fault.count), fault.value, fault.victim.row,
                  fault.victim.col);
    fault.label = text;
    list.push_back(fault);
  }

  // Decoder faults on words and on whole wordlines
  auto slot_of = [&](uint32_t pin) {
    uint32_t address = hb_unscramble(cfg, pin);
    return hb_cell{static_cast<int>(address >> cfg.caw), static_cast<int>(address & (cfg.cmux - 1))};
  };
  hb_cell first = slot_of(0);
  hb_cell last = slot_of(static_cast<uint32_t>(cfg.depth - 1));
  hb_cell middle = {pick(rows), pick(cfg.cmux)};
  std::vector<std::pair<hb_cell, hb_cell>> pairs = {
      {first, last},
      {last, first},
      {{0, 0}, {0, cfg.cmux - 1}},
      {{rows - 1, cfg.cmux - 1}, {rows - 1, 0}},
      {middle, {middle.row < rows - 1 ? middle.row + 1 : middle.row - 1, middle.col}},
      {{0, -1}, {rows - 1, -1}},
      {{rows - 1, -1}, {0, -1}},
      {{middle.row, -1}, {middle.row > 0 ? middle.row - 1 : middle.row + 1, -1}},
  };
  for (const auto& pair : pairs) {
    if (pair.first.row == pair.second.row && pair.first.col == pair.second.col) continue;
    const hb_fault_kind kinds[3] = {hb_fault_kind::decoder_no_access,
                                    hb_fault_kind::decoder_many_to_one,
                                    hb_fault_kind::decoder_one_to_many};
    for (hb_fault_kind kind : kinds) {
      hb_fault fault;
      fault.kind = kind;
      fault.victim = pair.first;
      fault.aggressor = pair.second;
      std::snprintf(text, sizeof text, "%s r%d p%d to r%d p%d", hb_fault_kind_name(kind),
                    pair.first.row, pair.first.col, pair.second.row, pair.second.col);
      fault.label = text;
      list.push_back(fault);
    }
  }

  // Spare cells and spare wordlines
  if (include_spares) {
    for (int k = 0; k < spare_rows; ++k) {
      hb_fault fault;
      fault.kind = hb_fault_kind::stuck_at;
      fault.victim = {rows + k, pick(main_cols)};
      fault.value = k & 1;
      fault.label = name_cell("spare_row sa", fault.victim);
      list.push_back(fault);

      fault.kind = hb_fault_kind::decoder_one_to_many;
      fault.victim = {rows + k, -1};
      fault.aggressor = {pick(rows), -1};
      std::snprintf(text, sizeof text, "spare_row decoder_one_to_many r%d to r%d", rows + k,
                    fault.aggressor.row);
      fault.label = text;
      list.push_back(fault);
    }
    for (int k = 0; k < spare_cols; ++k) {
      hb_fault fault;
      fault.kind = hb_fault_kind::stuck_at;
      fault.victim = {pick(rows), main_cols + k * cfg.cmux + pick(cfg.cmux)};
      fault.value = (k + 1) & 1;
      fault.label = name_cell("spare_col sa", fault.victim);
      list.push_back(fault);
    }
  }
  return list;
}

// Per-class campaign

const char* hb_fault_class_name(hb_fault_class fault_class) {
  switch (fault_class) {
    case hb_fault_class::stuck_at:
      return "stuck_at";
    case hb_fault_class::transition:
      return "transition";
    case hb_fault_class::decoder:
      return "decoder";
    case hb_fault_class::coupling_inversion:
      return "coupling_inversion";
    case hb_fault_class::coupling_idempotent:
      return "coupling_idempotent";
    case hb_fault_class::coupling_inversion_word:
      return "coupling_inversion_word";
    case hb_fault_class::coupling_idempotent_word:
      return "coupling_idempotent_word";
    case hb_fault_class::npsf_static:
      return "npsf_static";
    case hb_fault_class::disturb:
      return "disturb";
    case hb_fault_class::retention:
      return "retention";
    case hb_fault_class::wordline_short:
      return "wordline_short";
    case hb_fault_class::bitline_short:
      return "bitline_short";
    case hb_fault_class::read_disturb:
      return "read_disturb";
    case hb_fault_class::decoder_read:
      return "decoder_read";
    case hb_fault_class::decoder_write:
      return "decoder_write";
    case hb_fault_class::npsf_blocked:
      return "npsf_blocked";
  }
  return "unknown";
}

bool hb_port_class(hb_fault_class fault_class) {
  return fault_class == hb_fault_class::wordline_short ||
         fault_class == hb_fault_class::bitline_short ||
         fault_class == hb_fault_class::read_disturb ||
         fault_class == hb_fault_class::decoder_read ||
         fault_class == hb_fault_class::decoder_write;
}

namespace {

// Port-interaction faults of one memory: each line or cell takes its variants in turn,
// the edge lines first
std::vector<hb_fault> port_faults(const hb_mem_cfg& cfg, hb_fault_class fault_class,
                                  uint64_t& state, int count) {
  auto pick = [&state](int limit) {
    return static_cast<int>(splitmix(state) % static_cast<uint64_t>(limit));
  };
  const int rows = cfg.rows;
  const int main_cols = cfg.width * cfg.cmux;
  char text[112];

  // Edge rows, and the columns on both sides of the first and last bit-group boundary
  std::vector<int> edge_rows = {0, rows - 1, 1, rows - 2, rows / 2};
  std::vector<int> edge_cols = {0, main_cols - 1, cfg.cmux - 1, cfg.cmux,
                                main_cols - cfg.cmux - 1, main_cols - cfg.cmux, main_cols / 2};
  std::vector<hb_fault> list;
  std::set<std::string> labels;
  int guard = 0;
  for (int n = 0; static_cast<int>(list.size()) < count && guard < 64 * count + 64; ++n, ++guard) {
    hb_fault fault;
    if (fault_class == hb_fault_class::wordline_short) {
      int row = n / 3 < static_cast<int>(edge_rows.size()) ? edge_rows[n / 3] : pick(rows);
      int read_row = row + n % 3 - 1;
      if (row < 0 || row >= rows || read_row < 0 || read_row >= rows) continue;
      fault.kind = hb_fault_kind::wordline_short;
      fault.aggressor = {row, -1};
      fault.victim = {read_row, -1};
      std::snprintf(text, sizeof text, "wordline_short write r%d read r%d", row, read_row);
    } else if (fault_class == hb_fault_class::bitline_short) {
      int col = n / 3 < static_cast<int>(edge_cols.size()) ? edge_cols[n / 3] : pick(main_cols);
      int read_col = col + n % 3 - 1;
      if (col < 0 || col >= main_cols || read_col < 0 || read_col >= main_cols) continue;
      fault.kind = hb_fault_kind::bitline_short;
      fault.aggressor = {-1, col};
      fault.victim = {-1, read_col};
      std::snprintf(text, sizeof text, "bitline_short write c%d read c%d", col, read_col);
    } else {
      static const int offsets[4][2] = {{-1, 0}, {0, 1}, {1, 0}, {0, -1}};
      int k = n / 4;
      hb_cell victim = k < static_cast<int>(edge_cols.size())
                           ? hb_cell{edge_rows[k % edge_rows.size()], edge_cols[k]}
                           : hb_cell{pick(rows), pick(main_cols)};
      hb_cell aggressor = {victim.row + offsets[n % 4][0], victim.col + offsets[n % 4][1]};
      if (victim.row < 0 || victim.row >= rows || victim.col < 0 || victim.col >= main_cols ||
          aggressor.row < 0 || aggressor.row >= rows || aggressor.col < 0 ||
          aggressor.col >= main_cols)
        continue;
      int victim_row, victim_position, aggressor_row, aggressor_position;
      word_of(cfg, victim, victim_row, victim_position);
      word_of(cfg, aggressor, aggressor_row, aggressor_position);
      if (victim_row == aggressor_row && victim_position == aggressor_position) continue;
      fault.kind = hb_fault_kind::read_disturb;
      fault.victim = victim;
      fault.aggressor = aggressor;
      std::snprintf(text, sizeof text, "read_disturb r%d c%d by r%d c%d", victim.row, victim.col,
                    aggressor.row, aggressor.col);
    }
    if (!labels.insert(text).second) continue;
    fault.label = text;
    list.push_back(fault);
  }
  return list;
}

}  // namespace

std::vector<hb_fault> hb_class_faults(const hb_mem_cfg& cfg, hb_fault_class fault_class,
                                      const std::string& seed_name, int count,
                                      const hb_class_limits& limits) {
  uint64_t state = name_hash(seed_name + "." + hb_fault_class_name(fault_class)) ^
                   (static_cast<uint64_t>(cfg.depth) << 32) ^
                   (static_cast<uint64_t>(cfg.width) << 16) ^ static_cast<uint64_t>(cfg.aoff);
  auto pick = [&state](int limit) {
    return static_cast<int>(splitmix(state) % static_cast<uint64_t>(limit));
  };
  const int rows = cfg.rows;
  const int main_cols = cfg.width * cfg.cmux;
  char text[112];
  if (hb_port_class(fault_class) && cfg.ports != 2) return {};
  if (fault_class == hb_fault_class::wordline_short ||
      fault_class == hb_fault_class::bitline_short || fault_class == hb_fault_class::read_disturb)
    return port_faults(cfg, fault_class, state, count);
  hb_port port = fault_class == hb_fault_class::decoder_read    ? hb_port::read
                 : fault_class == hb_fault_class::decoder_write ? hb_port::write
                                                                : hb_port::both;

  // Victim cells, corners first
  const hb_cell corners[6] = {{0, 0},
                              {rows - 1, main_cols - 1},
                              {0, main_cols - 1},
                              {rows - 1, 0},
                              {rows / 2, main_cols / 2},
                              {rows > 1 ? 1 : 0, main_cols > 1 ? 1 : 0}};
  int drawn = 0;
  auto next_victim = [&]() {
    hb_cell cell = drawn < 6 ? corners[drawn] : hb_cell{pick(rows), pick(main_cols)};
    ++drawn;
    return cell;
  };

  // Column position and bit of a main cell, from the layout rule
  auto bit_of = [&cfg](const hb_cell& cell, int& bit, int& position) {
    bit = cell.col / cfg.cmux;
    for (position = 0; position < cfg.cmux; ++position)
      if (hb_bitline(cfg, bit, position) == cell.col) return;
    position = 0;
  };

  // Aggressor places of a coupling victim, in turn
  auto aggressor_for = [&](const hb_cell& victim, int place, bool word, hb_cell& aggressor,
                           const char*& where) {
    int bit;
    int position;
    bit_of(victim, bit, position);
    if (word) {
      int other = (bit + 1 + pick(cfg.width - 1)) % cfg.width;
      aggressor = {victim.row, hb_bitline(cfg, other, position)};
      where = "word";
      return true;
    }
    switch (place) {
      case 0: {
        if (cfg.cmux == 1) return false;
        int other = (position + 1 + pick(cfg.cmux - 1)) % cfg.cmux;
        aggressor = {victim.row, hb_bitline(cfg, pick(cfg.width), other)};
        where = "row";
        return true;
      }
      case 1:
        if (rows == 1) return false;
        aggressor = {victim.row > 0 && (victim.row == rows - 1 || pick(2)) ? victim.row - 1
                                                                           : victim.row + 1,
                     victim.col};
        where = "next";
        return true;
      default: {
        if (rows < 4) return false;
        int row = victim.row;
        while (row >= victim.row - 1 && row <= victim.row + 1) row = pick(rows);
        aggressor = {row, pick(main_cols)};
        where = "far";
        return true;
      }
    }
  };

  std::vector<hb_fault> list;
  int variant = 0;
  hb_cell victim = next_victim();
  int guard = 0;
  while (static_cast<int>(list.size()) < count && guard++ < 64 * count + 64) {
    hb_fault fault;
    fault.victim = victim;
    bool made = true;
    int variants = 2;
    switch (fault_class) {
      case hb_fault_class::stuck_at:
      case hb_fault_class::transition:
        fault.kind = fault_class == hb_fault_class::stuck_at ? hb_fault_kind::stuck_at
                                                             : hb_fault_kind::transition;
        fault.value = variant;
        std::snprintf(text, sizeof text, "%s%d r%d c%d",
                      fault_class == hb_fault_class::stuck_at ? "sa" : "tf_to", variant,
                      victim.row, victim.col);
        break;
      case hb_fault_class::decoder:
      case hb_fault_class::decoder_read:
      case hb_fault_class::decoder_write: {
        // Word slot pairs from the victim's slot, and whole wordlines every third pair
        variants = 6;
        fault.port = port;
        static const hb_fault_kind kinds[3] = {hb_fault_kind::decoder_no_access,
                                               hb_fault_kind::decoder_many_to_one,
                                               hb_fault_kind::decoder_one_to_many};
        fault.kind = kinds[variant % 3];
        int bit;
        int position;
        bit_of(victim, bit, position);
        bool wordline = variant >= 3;
        hb_cell other = {pick(rows), wordline ? -1 : pick(cfg.cmux)};
        fault.victim = {victim.row, wordline ? -1 : position};
        if (other.row == victim.row && (wordline || other.col == position)) {
          if (rows == 1 && (wordline || cfg.cmux == 1)) {
            made = false;
            break;
          }
          if (rows > 1)
            other.row = (victim.row + 1) % rows;
          else
            other.col = (position + 1) % cfg.cmux;
        }
        fault.aggressor = other;
        std::snprintf(text, sizeof text, "%s%s r%d p%d to r%d p%d", hb_fault_kind_name(fault.kind),
                      port == hb_port::read ? "_read" : port == hb_port::write ? "_write" : "",
                      fault.victim.row, fault.victim.col, other.row, other.col);
        break;
      }
      case hb_fault_class::coupling_inversion:
      case hb_fault_class::coupling_inversion_word:
      case hb_fault_class::coupling_idempotent:
      case hb_fault_class::coupling_idempotent_word: {
        bool word = fault_class == hb_fault_class::coupling_inversion_word ||
                    fault_class == hb_fault_class::coupling_idempotent_word;
        bool inversion = fault_class == hb_fault_class::coupling_inversion ||
                         fault_class == hb_fault_class::coupling_inversion_word;
        int places = word ? 1 : 3;
        int values = inversion ? 1 : 2;
        variants = places * 2 * values;
        fault.kind = inversion ? hb_fault_kind::coupling_inversion
                               : hb_fault_kind::coupling_idempotent;
        fault.trigger = variant % 2;
        fault.value = inversion ? 0 : (variant / 2) % 2;
        const char* where = "";
        made = aggressor_for(victim, variant / (2 * values), word, fault.aggressor, where);
        if (!made) break;
        if (inversion)
          std::snprintf(text, sizeof text, "cfin_%s %s r%d c%d by r%d c%d", where,
                        fault.trigger ? "up" : "down", victim.row, victim.col,
                        fault.aggressor.row, fault.aggressor.col);
        else
          std::snprintf(text, sizeof text, "cfid_%s %s_%d r%d c%d by r%d c%d", where,
                        fault.trigger ? "up" : "down", fault.value, victim.row, victim.col,
                        fault.aggressor.row, fault.aggressor.col);
        break;
      }
      case hb_fault_class::npsf_static:
        fault.kind = hb_fault_kind::npsf_static;
        fault.pattern = pick(16);
        fault.value = variant;
        std::snprintf(text, sizeof text, "npsf p%x v%d r%d c%d", fault.pattern, fault.value,
                      victim.row, victim.col);
        break;
      case hb_fault_class::npsf_blocked:
        fault.kind = hb_fault_kind::npsf_blocked;
        fault.pattern = pick(16);
        fault.value = variant;
        std::snprintf(text, sizeof text, "npsf_blocked p%x to%d r%d c%d", fault.pattern,
                      fault.value, victim.row, victim.col);
        break;
      case hb_fault_class::disturb: {
        if (rows == 1) {
          made = false;
          break;
        }
        fault.kind = hb_fault_kind::disturb;
        bool below = victim.row == 0 || (victim.row < rows - 1 && variant == 0);
        fault.aggressor = {below ? victim.row + 1 : victim.row - 1, 0};
        uint64_t limit = std::max<uint64_t>(1, std::min<uint64_t>(limits.disturb_limit, 65535));
        uint64_t choices[3] = {1, limit, 1 + splitmix(state) % limit};
        fault.count = choices[(drawn + variant) % 3];
        std::snprintf(text, sizeof text, "disturb k%llu r%d c%d by r%d",
                      static_cast<unsigned long long>(fault.count), victim.row, victim.col,
                      fault.aggressor.row);
        break;
      }
      case hb_fault_class::retention:
        fault.kind = hb_fault_kind::retention;
        fault.value = variant;
        fault.count = std::max<uint64_t>(1, limits.retention_time);
        std::snprintf(text, sizeof text, "retention t%llu v%d r%d c%d",
                      static_cast<unsigned long long>(fault.count), fault.value, victim.row,
                      victim.col);
        break;
      case hb_fault_class::wordline_short:
      case hb_fault_class::bitline_short:
      case hb_fault_class::read_disturb:
        made = false;
        break;
    }
    if (made) {
      fault.label = text;
      list.push_back(fault);
    }
    if (++variant >= variants) {
      variant = 0;
      victim = next_victim();
    }
  }
  return list;
}
