// Repair table, fuse records, repair chain, exhaustive spare allocation and fault maps.
#include "hb_repair_model.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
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

constexpr uint32_t PAYLOAD_MASK = (1u << 20) - 1;

}  // namespace

// Entries

uint32_t hb_repair_entry::reg() const {
  if (!valid) return 0;
  return (static_cast<uint32_t>(target) & ((1u << HB_REP_TARGET_W) - 1)) |
         (1u << HB_REP_VALID_BIT) | (fused ? 1u << HB_REP_FUSED_BIT : 0);
}

hb_repair_entry hb_repair_entry::from_reg(uint32_t value) {
  hb_repair_entry entry;
  entry.valid = (value >> HB_REP_VALID_BIT) & 1;
  entry.target = static_cast<int>(value & ((1u << HB_REP_TARGET_W) - 1));
  entry.fused = (value >> HB_REP_FUSED_BIT) & 1;
  return entry;
}

bool hb_repair_entry::operator==(const hb_repair_entry& other) const {
  if (valid != other.valid) return false;
  return !valid || (target == other.target && fused == other.fused);
}

// Fuse records

uint32_t hb_fuse_payload(const hb_fuse_record& record) {
  return (static_cast<uint32_t>(record.mem) & 0x1F) | ((static_cast<uint32_t>(record.spare) & 3) << 5) |
         ((static_cast<uint32_t>(record.target) & 0x1FFF) << 7);
}

void hb_fuse_encode(const hb_fuse_record& record, uint32_t& word0, uint32_t& word1) {
  uint32_t payload = hb_fuse_payload(record);
  word0 = payload;
  word1 = (~payload & PAYLOAD_MASK) | (3u << 30);
}

hb_fuse_form hb_fuse_decode(uint32_t word0, uint32_t word1, hb_fuse_record& record) {
  if (word0 == 0 && word1 == 0) return hb_fuse_form::blank;
  bool form = (word0 >> 20) == 0 && ((word1 >> 20) & 0x3FF) == 0 && (word1 >> 30) == 3 &&
              (word1 & PAYLOAD_MASK) == (~word0 & PAYLOAD_MASK);
  if (!form) return hb_fuse_form::bad;
  record.mem = static_cast<int>(word0 & 0x1F);
  record.spare = static_cast<int>((word0 >> 5) & 3);
  record.target = static_cast<int>((word0 >> 7) & 0x1FFF);
  return hb_fuse_form::good;
}

// Repair table

hb_repair_table::hb_repair_table(const hb_build_cfg& build, const hb_mem_cfg* mems, int count)
    : build_(build), mems_(mems, mems + count) {
  clear();
}

hb_repair_table::hb_repair_table(const hb_build_cfg& build, const std::vector<hb_mem_cfg>& mems)
    : build_(build), mems_(mems) {
  clear();
}

void hb_repair_table::clear() { table_.assign(mems_.size() * spares(), hb_repair_entry()); }

const hb_repair_entry& hb_repair_table::entry(int mem, int spare) const {
  return table_.at(static_cast<size_t>(mem) * spares() + spare);
}

hb_repair_entry& hb_repair_table::entry(int mem, int spare) {
  return table_.at(static_cast<size_t>(mem) * spares() + spare);
}

std::vector<hb_repair_entry> hb_repair_table::entries(int mem) const {
  std::vector<hb_repair_entry> list;
  for (int s = 0; s < spares(); ++s) list.push_back(entry(mem, s));
  return list;
}

void hb_repair_table::set_entries(int mem, const std::vector<hb_repair_entry>& list) {
  for (int s = 0; s < spares() && s < static_cast<int>(list.size()); ++s) entry(mem, s) = list[s];
}

bool hb_repair_table::target_ok(int mem, int spare, int target) const {
  if (mem < 0 || mem >= memories() || spare < 0 || spare >= spares() || target < 0) return false;
  const hb_mem_cfg& cfg = mems_[mem];
  return is_row(spare) ? target < (1 << cfg.raw) : target < cfg.width;
}

int hb_repair_table::soft_count() const {
  int count = 0;
  for (const hb_repair_entry& e : table_) count += e.valid && !e.fused;
  return count;
}

hb_fuse_load hb_repair_table::load(const std::vector<uint32_t>& fuse) {
  hb_fuse_load result;
  int count = static_cast<int>(fuse.size()) / 2;
  for (int k = 0; k < count; ++k) {
    hb_fuse_record record;
    hb_fuse_form form = hb_fuse_decode(fuse[2 * k], fuse[2 * k + 1], record);
    if (form == hb_fuse_form::blank) break;
    result.used = k + 1;
    bool usable = form == hb_fuse_form::good && target_ok(record.mem, record.spare, record.target) &&
                  !entry(record.mem, record.spare).valid;
    if (usable) {
      hb_repair_entry& e = entry(record.mem, record.spare);
      e.valid = true;
      e.target = record.target;
      e.fused = true;
      result.loaded++;
    } else {
      result.bad++;
      result.bad_records.push_back(k);
      result.err = true;
    }
  }
  return result;
}

hb_fuse_append hb_repair_table::plan_append(int used) const {
  hb_fuse_append plan;
  plan.first_record = used;
  plan.used_after = used;
  for (int m = 0; m < memories(); ++m) {
    for (int s = 0; s < spares(); ++s) {
      const hb_repair_entry& e = entry(m, s);
      if (!e.valid || e.fused) continue;
      int record = plan.used_after;
      if (record >= records()) {
        plan.err = true;
        return plan;
      }
      hb_fuse_record fields;
      fields.mem = m;
      fields.spare = s;
      fields.target = e.target;
      uint32_t word0;
      uint32_t word1;
      hb_fuse_encode(fields, word0, word1);
      auto pulse = [&](int word, int bit) {
        hb_fuse_pulse step;
        step.record = record;
        step.word = word;
        step.bit = bit;
        step.mem = m;
        step.spare = s;
        plan.pulses.push_back(step);
      };
      for (int bit = 0; bit < 32; ++bit)
        if ((word0 >> bit) & 1) pulse(2 * record, bit);
      for (int bit = 0; bit < 30; ++bit)
        if ((word1 >> bit) & 1) pulse(2 * record + 1, bit);
      pulse(2 * record + 1, 30);
      pulse(2 * record + 1, 31);
      plan.records.push_back(fields);
      plan.used_after++;
    }
  }
  return plan;
}

std::vector<uint32_t> hb_repair_table::append_image(const std::vector<uint32_t>& fuse,
                                                    const hb_fuse_append& plan, long pulses_done) {
  std::vector<uint32_t> image = fuse;
  size_t limit = pulses_done < 0 ? plan.pulses.size()
                                 : std::min(plan.pulses.size(), static_cast<size_t>(pulses_done));
  for (size_t k = 0; k < limit; ++k) image.at(plan.pulses[k].word) |= 1u << plan.pulses[k].bit;
  return image;
}

void hb_repair_table::apply_append(const hb_fuse_append& plan, long pulses_done) {
  size_t limit = pulses_done < 0 ? plan.pulses.size()
                                 : std::min(plan.pulses.size(), static_cast<size_t>(pulses_done));
  for (size_t k = 0; k < limit; ++k) {
    bool last_of_record = k + 1 == plan.pulses.size() || plan.pulses[k + 1].record != plan.pulses[k].record;
    if (last_of_record) entry(plan.pulses[k].mem, plan.pulses[k].spare).fused = true;
  }
}

hb_fuse_append hb_repair_table::append(std::vector<uint32_t>& fuse, int used,
                                       const hb_fuse_macro& macro) {
  hb_fuse_append run;
  run.first_record = used;
  run.used_after = used;
  std::vector<std::pair<int, int>> soft;
  for (int m = 0; m < memories(); ++m)
    for (int s = 0; s < spares(); ++s)
      if (entry(m, s).valid && !entry(m, s).fused) soft.push_back({m, s});

  for (const auto& item : soft) {
    int record = run.used_after;
    if (record >= records()) {
      run.err = true;
      return run;
    }
    hb_fuse_record fields;
    fields.mem = item.first;
    fields.spare = item.second;
    fields.target = entry(item.first, item.second).target;
    run.records.push_back(fields);
    uint32_t word0;
    uint32_t word1;
    hb_fuse_encode(fields, word0, word1);

    // A pulse that times out ends the append before its word is read back
    auto pulse = [&](int word, int bit) {
      hb_fuse_pulse step;
      step.record = record;
      step.word = word;
      step.bit = bit;
      step.mem = fields.mem;
      step.spare = fields.spare;
      hb_fuse_answer answer = macro(run.pulses.size(), word, bit);
      run.pulses.push_back(step);
      switch (answer.effect) {
        case hb_fuse_effect::blow: fuse.at(word) |= 1u << bit; return true;
        case hb_fuse_effect::stay_blank: return true;
        case hb_fuse_effect::wrong_bit: fuse.at(word) |= 1u << (answer.bit & 31); return true;
        case hb_fuse_effect::blow_late: fuse.at(word) |= 1u << bit; return false;
        case hb_fuse_effect::time_out: return false;
      }
      return false;
    };

    // The record is used from the first read-back that shows a 1 bit
    auto read_back = [&](int word, uint32_t want) {
      run.reads.push_back(word);
      if (fuse.at(word) != 0) run.used_after = record + 1;
      return fuse.at(word) == want;
    };
    auto stop = [&] {
      run.err = true;
      return run;
    };

    for (int bit = 0; bit < 32; ++bit)
      if (((word0 >> bit) & 1) && !pulse(2 * record, bit)) return stop();
    if (!read_back(2 * record, word0)) return stop();
    for (int bit = 0; bit < 30; ++bit)
      if (((word1 >> bit) & 1) && !pulse(2 * record + 1, bit)) return stop();
    if (!read_back(2 * record + 1, word1 & 0x3FFFFFFFu)) return stop();
    if (!pulse(2 * record + 1, 30) || !pulse(2 * record + 1, 31)) return stop();
    bool whole = read_back(2 * record, word0);
    whole = read_back(2 * record + 1, word1) && whole;
    if (!whole) return stop();
    entry(fields.mem, fields.spare).fused = true;
    run.fused++;
  }
  return run;
}

int hb_repair_table::repair_length(int mem) const {
  const hb_mem_cfg& cfg = mems_.at(mem);
  return spare_rows() * (1 + cfg.raw) + spare_cols() * (1 + cfg.bw);
}

uint64_t hb_repair_table::repair_bits(int mem) const {
  const hb_mem_cfg& cfg = mems_.at(mem);
  uint64_t bits = 0;
  int offset = 0;
  for (int s = 0; s < spares(); ++s) {
    int width = is_row(s) ? cfg.raw : cfg.bw;
    const hb_repair_entry& e = entry(mem, s);
    if (e.valid) {
      bits |= (static_cast<uint64_t>(e.target) & ((1ull << width) - 1)) << offset;
      bits |= 1ull << (offset + width);
    }
    offset += width + 1;
  }
  return bits;
}

int hb_repair_table::chain_length() const {
  int total = 0;
  for (int m = 0; m < memories(); ++m) total += repair_length(m);
  return total;
}

// The first bit shifted in travels through every memory and ends in bit 0 of the last one
std::vector<uint8_t> hb_repair_table::chain_stream() const {
  std::vector<uint8_t> stream;
  for (int m = memories() - 1; m >= 0; --m) {
    uint64_t bits = repair_bits(m);
    for (int k = 0; k < repair_length(m); ++k) stream.push_back((bits >> k) & 1);
  }
  return stream;
}

void hb_repair_table::apply(int mem, hb_mem_model& memory) const {
  hb_apply_spares(entries(mem), spare_rows(), memory);
}

void hb_apply_spares(const hb_spare_set& entries, int spare_rows, hb_mem_model& memory) {
  for (int s = 0; s < static_cast<int>(entries.size()); ++s) {
    const hb_repair_entry& e = entries[s];
    if (s < spare_rows)
      memory.set_spare_row(s, e.valid, e.valid ? e.target : 0);
    else
      memory.set_spare_col(s - spare_rows, e.valid, e.valid ? e.target : 0);
  }
}

bool hb_same_entries(const hb_spare_set& a, const hb_spare_set& b) {
  if (a.size() != b.size()) return false;
  for (size_t s = 0; s < a.size(); ++s) {
    if (a[s].valid != b[s].valid || a[s].fused != b[s].fused) return false;
    if (a[s].valid && a[s].target != b[s].target) return false;
  }
  return true;
}

std::string hb_spare_text(const hb_spare_set& entries, int spare_rows) {
  std::string text;
  for (int s = 0; s < static_cast<int>(entries.size()); ++s) {
    const hb_repair_entry& e = entries[s];
    char item[48];
    if (!e.valid)
      std::snprintf(item, sizeof item, "%s%d -", s < spare_rows ? "R" : "C",
                    s < spare_rows ? s : s - spare_rows);
    else
      std::snprintf(item, sizeof item, "%s%d %s%d%s", s < spare_rows ? "R" : "C",
                    s < spare_rows ? s : s - spare_rows, s < spare_rows ? "row " : "bit ", e.target,
                    e.fused ? " fused" : "");
    text += (s ? ", " : "") + std::string(item);
  }
  return text;
}

// Cover rule

bool hb_covered(const hb_spare_set& entries, const std::vector<bool>& is_new, int spare_rows,
                const hb_fail_cell& cell) {
  int top_col = -1;
  int top_row = -1;
  for (int s = 0; s < static_cast<int>(entries.size()); ++s) {
    const hb_repair_entry& e = entries[s];
    if (!e.valid) continue;
    if (s >= spare_rows && e.target == cell.bit) top_col = s;
    if (s < spare_rows && e.target == cell.row) top_row = s;
  }
  if (top_col >= 0) return is_new[top_col];
  return top_row >= 0 && is_new[top_row];
}

// Spare test records

uint32_t hb_spare_record::reg() const {
  uint32_t mask = (1u << HB_SPARE_POS_W) - 1;
  return (static_cast<uint32_t>(pos[0]) & mask) | (tested ? 1u << HB_SPARE_TESTED_BIT : 0) |
         ((static_cast<uint32_t>(pos[1]) & mask) << HB_SPARE_POS1_LSB) |
         ((static_cast<uint32_t>(count) & 3) << HB_SPARE_COUNT_LSB) | (more ? 1u << HB_SPARE_MORE_BIT : 0);
}

hb_spare_record hb_spare_record::from_reg(uint32_t value) {
  uint32_t mask = (1u << HB_SPARE_POS_W) - 1;
  hb_spare_record record;
  record.pos[0] = static_cast<int>(value & mask);
  record.tested = (value >> HB_SPARE_TESTED_BIT) & 1;
  record.pos[1] = static_cast<int>((value >> HB_SPARE_POS1_LSB) & mask);
  record.count = static_cast<int>((value >> HB_SPARE_COUNT_LSB) & 3);
  record.more = (value >> HB_SPARE_MORE_BIT) & 1;
  return record;
}

bool hb_spare_record::operator==(const hb_spare_record& other) const { return reg() == other.reg(); }

std::string hb_record_text(const hb_spare_records& records, int spare_rows) {
  std::string text;
  for (int s = 0; s < static_cast<int>(records.size()); ++s) {
    const hb_spare_record& record = records[s];
    bool row = s < spare_rows;
    std::string item = (row ? "R" : "C") + std::to_string(row ? s : s - spare_rows);
    if (!record.tested) {
      item += " untested";
    } else if (record.clean()) {
      item += " clean";
    } else {
      for (int k = 0; k < record.count; ++k) item += (row ? " b" : " r") + std::to_string(record.pos[k]);
      if (record.more) item += " more";
    }
    text += (s ? ", " : "") + item;
  }
  return text;
}

hb_spare_test::hb_spare_test(const hb_mem_cfg& cfg, int spare_rows, int spare_cols,
                             const hb_spare_set& table)
    : cfg_(cfg),
      spare_rows_(spare_rows),
      spare_cols_(spare_cols),
      table_(table),
      targets_(spare_rows + spare_cols, -1),
      records_(spare_rows + spare_cols) {
  table_.resize(spare_rows + spare_cols);
  for (int kind = 0; kind < 2; ++kind) {
    int first = kind == 0 ? 0 : spare_rows;
    int last = kind == 0 ? spare_rows : spare_rows + spare_cols;
    std::set<int> used;
    for (int s = first; s < last; ++s)
      if (table_[s].valid) used.insert(table_[s].target);
    int next = 0;
    for (int s = first; s < last; ++s) {
      if (table_[s].valid) continue;
      while (used.count(next)) ++next;
      targets_[s] = next++;
      records_[s].tested = true;
    }
  }
}

bool hb_spare_test::has_image(int image) const {
  int first = image == 1 ? 0 : spare_rows_;
  int last = image == 1 ? spare_rows_ : spare_rows_ + spare_cols_;
  for (int s = first; s < last; ++s)
    if (targets_[s] >= 0) return true;
  return false;
}

hb_spare_set hb_spare_test::image(int image) const {
  hb_spare_set entries = table_;
  int first = image == 1 ? 0 : spare_rows_;
  int last = image == 1 ? spare_rows_ : spare_rows_ + spare_cols_;
  for (int s = first; s < last; ++s) {
    if (targets_[s] < 0) continue;
    entries[s].valid = true;
    entries[s].target = targets_[s];
    entries[s].fused = false;
  }
  return entries;
}

void hb_spare_test::note(hb_spare_record& record, int position, int capacity) {
  for (int k = 0; k < record.count; ++k)
    if (record.pos[k] == position) return;
  if (record.count < capacity)
    record.pos[record.count++] = position;
  else
    record.more = true;
}

void hb_spare_test::fail(int image, uint32_t addr, const hb_word& bits) {
  int row = static_cast<int>(addr >> cfg_.caw);
  if (image == 1) {
    for (int k = 0; k < spare_rows_; ++k) {
      if (targets_[k] != row) continue;
      for (int b = 0; b < cfg_.width; ++b) {
        if (!bits.bit(b)) continue;
        bool under_column = false;
        for (int j = 0; j < spare_cols_; ++j)
          under_column = under_column || (table_[spare_rows_ + j].valid && table_[spare_rows_ + j].target == b);
        if (!under_column) note(records_[k], b, spare_cols_);
      }
    }
    return;
  }
  for (int j = 0; j < spare_cols_; ++j) {
    int s = spare_rows_ + j;
    if (targets_[s] >= 0 && bits.bit(targets_[s])) note(records_[s], row, spare_rows_);
  }
}

// Spare rules of the spare test

bool hb_position_hidden(const hb_spare_set& entries, int spare_rows, const hb_spare_records& records, int spare,
                        int position) {
  int spares = static_cast<int>(entries.size());
  if (spare < spare_rows) {
    for (int s = spare_rows; s < spares; ++s)
      if (entries[s].valid && entries[s].target == position) return true;
    return false;
  }
  int top = -1;
  for (int s = 0; s < spare_rows; ++s)
    if (entries[s].valid && entries[s].target == position) top = s;
  return top >= 0 && top < static_cast<int>(records.size()) && records[top].tested;
}

bool hb_spare_hidden(const hb_spare_set& entries, int spare_rows, const hb_spare_records& records, int spare) {
  if (spare >= static_cast<int>(records.size())) return true;
  const hb_spare_record& record = records[spare];
  if (record.more) return false;
  for (int k = 0; k < record.count; ++k)
    if (!hb_position_hidden(entries, spare_rows, records, spare, record.pos[k])) return false;
  return true;
}

bool hb_cover_allowed(const hb_spare_set& entries, const std::vector<bool>& is_new, int spare_rows,
                      const hb_spare_records& records) {
  for (int s = 0; s < static_cast<int>(entries.size()); ++s)
    if (is_new[s] && !hb_spare_hidden(entries, spare_rows, records, s)) return false;
  return true;
}

int hb_must_repair_pick(const hb_spare_set& entries, const hb_spare_records& records, int spare_rows,
                        bool row) {
  int first = row ? 0 : spare_rows;
  int last = row ? spare_rows : static_cast<int>(entries.size());
  hb_spare_record none;
  auto record_of = [&](int s) -> const hb_spare_record& {
    return s < static_cast<int>(records.size()) ? records[s] : none;
  };
  for (int s = first; s < last; ++s)
    if (!entries[s].valid && record_of(s).clean()) return s;
  for (int s = first; s < last; ++s)
    if (!entries[s].valid && !record_of(s).more) return s;
  return -1;
}

bool hb_each_cover(hb_spare_set& entries, std::vector<bool>& is_new, int spare_rows,
                   const std::vector<hb_fail_cell>& cells, const hb_spare_records& records, int budget,
                   const std::function<bool(const hb_spare_set&, const std::vector<bool>&)>& visit) {
  int spares = static_cast<int>(entries.size());
  hb_spare_record none;
  auto more = [&](int s) { return s < static_cast<int>(records.size()) && records[s].more; };
  auto place = [&](int s, int target, const std::function<bool()>& keeps) -> bool {
    entries[s].valid = true;
    entries[s].target = target;
    entries[s].fused = false;
    is_new[s] = true;
    if (keeps() && hb_each_cover(entries, is_new, spare_rows, cells, records, budget < 0 ? -1 : budget - 1, visit))
      return true;
    entries[s] = hb_repair_entry();
    is_new[s] = false;
    return false;
  };

  const hb_fail_cell* open = nullptr;
  for (const hb_fail_cell& cell : cells)
    if (!hb_covered(entries, is_new, spare_rows, cell)) {
      open = &cell;
      break;
    }
  if (open) {
    if (budget == 0) return false;
    hb_fail_cell cell = *open;
    for (int s = 0; s < spares; ++s) {
      if (entries[s].valid || more(s)) continue;
      if (place(s, s < spare_rows ? cell.row : cell.bit,
                [&] { return hb_covered(entries, is_new, spare_rows, cell); }))
        return true;
    }
    return false;
  }

  // A new spare with a recorded position that the cover does not hide yet needs a further
  // spare on exactly that position
  for (int s = 0; s < spares; ++s) {
    if (!is_new[s] || hb_spare_hidden(entries, spare_rows, records, s)) continue;
    const hb_spare_record& record = s < static_cast<int>(records.size()) ? records[s] : none;
    if (record.more || budget == 0) return false;
    int position = -1;
    for (int k = 0; k < record.count && position < 0; ++k)
      if (!hb_position_hidden(entries, spare_rows, records, s, record.pos[k])) position = record.pos[k];
    int first = s < spare_rows ? spare_rows : 0;
    int last = s < spare_rows ? spares : spare_rows;
    for (int other = first; other < last; ++other) {
      if (entries[other].valid || more(other)) continue;
      if (place(other, position, [&] { return hb_position_hidden(entries, spare_rows, records, s, position); }))
        return true;
    }
    return false;
  }
  return visit(entries, is_new);
}

// Allocator

hb_repair_alloc::hb_repair_alloc(const hb_ref_model& model, int mem, int alg)
    : model_(model),
      mem_(mem),
      alg_(alg),
      cfg_(model.mem(mem)),
      spare_rows_(model.build().spare_rows),
      spare_cols_(model.build().spare_cols),
      stream_(model.op_stream(mem, alg)) {}

namespace {

struct pass_runner {
  const hb_mem_cfg& cfg;
  const std::vector<hb_op>& stream;
  int spare_rows;
  std::vector<uint8_t> fault_rows;
  std::vector<std::vector<uint8_t>> spare_col_rows;
  bool every_row = false;

  // Rows that a fault can reach. A fault on a spare column's bitline only counts while
  // that spare is in use, so a broken spare does not turn every pass into a full one.
  pass_runner(const hb_mem_cfg& config, const std::vector<hb_op>& ops, int rows_of_spares,
              int cols_of_spares, const hb_mem_model& memory)
      : cfg(config),
        stream(ops),
        spare_rows(rows_of_spares),
        fault_rows(1u << config.raw, 0),
        spare_col_rows(cols_of_spares, std::vector<uint8_t>(1u << config.raw, 0)) {
    int main_cols = cfg.width * cfg.cmux;
    if (cfg.ports == 2)
      for (const hb_op& op : stream) every_row = every_row || op.kind == hb_op_kind::pair;
    for (const hb_fault& fault : memory.faults()) {
      std::vector<uint8_t>* rows = &fault_rows;
      if (fault.victim.col >= main_cols && fault.kind != hb_fault_kind::decoder_no_access &&
          fault.kind != hb_fault_kind::decoder_many_to_one &&
          fault.kind != hb_fault_kind::decoder_one_to_many) {
        int k = (fault.victim.col - main_cols) / cfg.cmux;
        if (k < cols_of_spares) rows = &spare_col_rows[k];
      }
      auto add_physical = [&](int row) {
        if (row < 0 || row >= cfg.rows) return;
        for (int c = 0; c < cfg.cmux; ++c) {
          uint32_t pin = hb_scramble(cfg, (static_cast<uint32_t>(row) << cfg.caw) | c);
          (*rows)[pin >> cfg.caw] = 1;
        }
      };
      add_physical(fault.victim.row);
      switch (fault.kind) {
        case hb_fault_kind::stuck_at:
        case hb_fault_kind::transition:
        case hb_fault_kind::retention:
          break;
        case hb_fault_kind::npsf_static:
        case hb_fault_kind::npsf_blocked:
          add_physical(fault.victim.row - 1);
          add_physical(fault.victim.row + 1);
          break;
        default:
          add_physical(fault.aggressor.row);
          break;
      }
    }
  }

  // With defer set, as in pass 1 of a session with REPAIR_EN, a failing pair read gives no
  // cell and only sets deferred
  std::vector<hb_fail_cell> run(hb_mem_model& work, const hb_spare_set& entries, bool defer = false,
                                bool* deferred = nullptr) const {
    std::set<hb_fail_cell> cells;
    bool held = false;
    sweep(work, entries, true, [&](const hb_op&, int row, bool pair_read, const hb_word& bits) {
      if (defer && pair_read) {
        held = true;
        return;
      }
      for (int b = 0; b < cfg.width; ++b)
        if (bits.bit(b)) cells.insert({row, b});
    });
    if (deferred) *deferred = held;
    return std::vector<hb_fail_cell>(cells.begin(), cells.end());
  }

  // Every failing read in operation order, with the row that the analysis takes and
  // whether it was a pair read
  void sweep(hb_mem_model& work, const hb_spare_set& entries, bool clear,
             const std::function<void(const hb_op&, int, bool, const hb_word&)>& failing) const {
    hb_apply_spares(entries, spare_rows, work);
    std::vector<uint8_t> rows = fault_rows;
    if (every_row) std::fill(rows.begin(), rows.end(), 1);
    for (int s = 0; s < static_cast<int>(entries.size()); ++s) {
      if (!entries[s].valid) continue;
      if (s < spare_rows) {
        if (entries[s].target < static_cast<int>(rows.size())) rows[entries[s].target] = 1;
      } else if (s - spare_rows < static_cast<int>(spare_col_rows.size())) {
        const std::vector<uint8_t>& extra = spare_col_rows[s - spare_rows];
        for (size_t row = 0; row < rows.size(); ++row) rows[row] |= extra[row];
      }
    }

    // Same start contents for every candidate, on every wordline the pass can reach
    std::set<int> wordlines;
    for (int k = 0; k < spare_rows; ++k) wordlines.insert(cfg.rows + k);
    for (uint32_t row = 0; row < rows.size(); ++row) {
      if (!rows[row]) continue;
      for (int c = 0; c < cfg.cmux; ++c) {
        uint32_t pin = (row << cfg.caw) | c;
        if (pin >= static_cast<uint32_t>(cfg.depth)) continue;
        wordlines.insert(static_cast<int>(hb_unscramble(cfg, pin) >> cfg.caw));
      }
    }
    if (clear)
      for (int wordline : wordlines)
        for (int col = 0; col < work.grid_cols(); ++col) work.poke({wordline, col}, 0);

    hb_word ones = hb_word::ones(cfg.width);
    bool two_port = cfg.ports == 2;
    for (const hb_op& op : stream) {
      if (!rows[op.addr >> cfg.caw]) continue;
      if (op.kind == hb_op_kind::write) {
        work.write(op.addr, op.data);
        continue;
      }
      if (op.kind == hb_op_kind::pair) {
        hb_word actual;
        if (op.form == 0) {
          work.cycle(true, op.addr, actual, op.partner, op.partner_addr, op.partner_data);
        } else {
          work.cycle(op.partner, op.partner_addr, actual, true, op.addr, op.data);
          if (!op.partner) continue;
        }
        hb_word bits = (actual ^ op.expected()) & ones;
        int row = static_cast<int>(op.write_addr() >> cfg.caw);
        if (op.form == 0 && !op.partner) row = static_cast<int>(op.addr >> cfg.caw);
        if (bits.any()) failing(op, row, two_port, bits);
        continue;
      }
      hb_word actual = work.read(op.addr);
      hb_word bits = (actual ^ op.data) & ones;
      if (bits.any()) failing(op, static_cast<int>(op.addr >> cfg.caw), false, bits);
      if (op.kind == hb_op_kind::rwc) work.write(op.addr, ~actual & ones);
    }
  }
};

std::string spare_key(const hb_spare_set& entries) {
  std::string key;
  for (const hb_repair_entry& e : entries) key += e.valid ? std::to_string(e.target) + "," : "-,";
  return key;
}

}  // namespace

std::vector<hb_fail_cell> hb_repair_alloc::fail_cells(const hb_mem_model& memory,
                                                      const hb_spare_set& entries) const {
  hb_mem_model work(memory);
  pass_runner runner(cfg_, stream_, spare_rows_, spare_cols_, memory);
  return runner.run(work, entries);
}

std::vector<hb_fail_cell> hb_repair_alloc::first_pass_cells(const hb_mem_model& memory,
                                                            const hb_spare_set& entries,
                                                            bool& deferred) const {
  hb_mem_model work(memory);
  pass_runner runner(cfg_, stream_, spare_rows_, spare_cols_, memory);
  return runner.run(work, entries, true, &deferred);
}

hb_spare_records hb_repair_alloc::spare_test(const hb_mem_model& memory, const hb_spare_set& old,
                                             bool keep_contents) const {
  hb_spare_test test(cfg_, spare_rows_, spare_cols_, old);
  hb_mem_model work(memory);
  pass_runner runner(cfg_, stream_, spare_rows_, spare_cols_, memory);
  for (int image = 1; image <= 2; ++image) {
    if (!test.has_image(image)) continue;
    runner.sweep(work, test.image(image), !keep_contents,
                 [&](const hb_op& op, int, bool pair_read, const hb_word& bits) {
                   if (!pair_read) test.fail(image, op.addr, bits);
                 });
  }
  return test.records();
}

hb_alloc_result hb_repair_alloc::solve(const hb_mem_model& memory, const hb_spare_set& old) const {
  return solve(memory, old, spare_test(memory, old));
}

hb_alloc_result hb_repair_alloc::solve(const hb_mem_model& memory, const hb_spare_set& old,
                                       const hb_spare_records& records) const {
  int spares = spare_rows_ + spare_cols_;
  hb_alloc_result result;
  result.records = records;
  result.records.resize(spares);
  hb_spare_set start(spares);
  for (int s = 0; s < spares && s < static_cast<int>(old.size()); ++s)
    if (old[s].valid) start[s] = old[s];

  hb_mem_model work(memory);
  pass_runner runner(cfg_, stream_, spare_rows_, spare_cols_, memory);
  std::map<std::string, std::vector<hb_fail_cell>> seen;
  auto cells_of = [&](const hb_spare_set& entries) -> const std::vector<hb_fail_cell>& {
    std::string key = spare_key(entries);
    auto found = seen.find(key);
    if (found != seen.end()) return found->second;
    result.evaluated++;
    return seen.emplace(key, runner.run(work, entries)).first->second;
  };

  // Pass 1 holds back the pair reads. A memory that failed only in them is retested with
  // the entries it had, and it may then run one pass more than R+C+1.
  result.first_cells = runner.run(work, start, true, &result.deferred);
  result.evaluated++;
  result.passes = 1;
  result.deepest = 1;
  if (result.first_cells.empty() && !result.deferred) {
    result.repairable = true;
    result.entries = start;
    return result;
  }
  result.failing = true;
  int first = 1;
  std::vector<hb_fail_cell> cells = result.first_cells;
  if (cells.empty()) {
    first = 2;
    cells = cells_of(start);
    result.passes = 2;
    result.deepest = 2;
    if (cells.empty()) {
      result.entries = start;
      result.clean_without_entry = true;
      return result;
    }
  }
  int last = spares + (result.deferred ? 1 : 0);

  // A pass's fail cells must all be covered by spares that were free at its start; the
  // retest of that cover gives the next pass's cells
  std::set<std::string> tried;
  std::function<bool(const hb_spare_set&, const std::vector<hb_fail_cell>&, int)> next_pass;
  next_pass = [&](const hb_spare_set& entries, const std::vector<hb_fail_cell>& cells,
                  int pass) -> bool {
    result.deepest = std::max(result.deepest, pass);
    if (pass > last) return false;
    hb_spare_set trial = entries;
    std::vector<bool> fresh(spares, false);
    return hb_each_cover(trial, fresh, spare_rows_, cells, result.records, -1,
                         [&](const hb_spare_set& cover, const std::vector<bool>&) {
                           if (!tried.insert(std::to_string(pass) + ":" + spare_key(cover)).second)
                             return false;
                           const std::vector<hb_fail_cell>& after = cells_of(cover);
                           if (after.empty()) {
                             result.entries = cover;
                             result.passes = pass + 1;
                             return true;
                           }
                           return next_pass(cover, after, pass + 1);
                         });
  };

  result.repairable = next_pass(start, cells, first);
  if (result.repairable) {
    for (int s = 0; s < spares; ++s) result.added += result.entries[s].valid && !start[s].valid;
  } else {
    result.entries = start;
  }
  return result;
}

hb_repair_check hb_repair_alloc::check(const hb_mem_model& memory, const hb_spare_set& entries) const {
  hb_mem_model copy(memory);
  hb_apply_spares(entries, spare_rows_, copy);
  hb_run_cfg run_cfg = model_.default_run_cfg();
  run_cfg.alg = alg_;
  run_cfg.mem_en = 1u << mem_;
  run_cfg.max_fails = 1u << 20;
  std::vector<hb_mem_model*> memories(model_.memories(), nullptr);
  memories[mem_] = &copy;
  hb_run_result run = model_.run(run_cfg, memories);
  hb_repair_check result;
  result.pass = !run.mems[mem_].fail;
  result.count = run.mems[mem_].count;
  std::set<hb_fail_cell> cells;
  for (const hb_fail& fail : run.mems[mem_].fails)
    for (int b = 0; b < cfg_.width; ++b)
      if (fail.bits.bit(b)) cells.insert({fail.row, b});
  result.cells.assign(cells.begin(), cells.end());
  return result;
}

// Fault maps

namespace {

struct map_builder {
  const hb_mem_cfg& cfg;
  int spare_rows;
  int spare_cols;
  uint64_t state;
  hb_fault_map& map;
  int main_cols;

  int pick(int limit) { return static_cast<int>(splitmix(state) % static_cast<uint64_t>(limit)); }
  bool chance(int percent) { return pick(100) < percent; }

  void note(const std::string& part) { map.recipe += (map.recipe.empty() ? "" : "+") + part; }

  void stuck(int row, int col, int value, const char* what) {
    hb_fault fault;
    fault.kind = hb_fault_kind::stuck_at;
    fault.victim = {row, col};
    fault.value = value;
    char text[64];
    std::snprintf(text, sizeof text, "%s sa%d r%d c%d", what, value, row, col);
    fault.label = text;
    map.faults.push_back(fault);
  }

  void cell_fault(int row, int col, const char* what) {
    for (const hb_fault& fault : map.faults)
      if (fault.victim.row == row && fault.victim.col == col &&
          (fault.kind == hb_fault_kind::stuck_at || fault.kind == hb_fault_kind::transition))
        return;
    if (chance(70)) {
      stuck(row, col, pick(2), what);
      return;
    }
    hb_fault fault;
    fault.kind = hb_fault_kind::transition;
    fault.victim = {row, col};
    fault.value = pick(2);
    char text[64];
    std::snprintf(text, sizeof text, "%s tf%s r%d c%d", what, fault.value ? "_up" : "_down", row, col);
    fault.label = text;
    map.faults.push_back(fault);
  }

  void decoder(hb_fault_kind kind, hb_cell victim, hb_cell other, const char* what) {
    hb_fault fault;
    fault.kind = kind;
    fault.victim = victim;
    fault.aggressor = other;
    char text[80];
    std::snprintf(text, sizeof text, "%s %s r%d p%d to r%d p%d", what, hb_fault_kind_name(kind),
                  victim.row, victim.col, other.row, other.col);
    fault.label = text;
    map.faults.push_back(fault);
  }

  int other_row(int row) {
    if (cfg.rows < 2) return row;
    int other = pick(cfg.rows - 1);
    return other >= row ? other + 1 : other;
  }

  // Main-array components

  void single_cells(int most) {
    int count = 1 + pick(most);
    for (int k = 0; k < count; ++k) cell_fault(pick(cfg.rows), pick(main_cols), "cell");
    note(count == 1 ? "cell" : "cells");
  }

  void whole_row() {
    int row = pick(cfg.rows);
    if (chance(50)) {
      decoder(hb_fault_kind::decoder_no_access, {row, -1}, {row, -1}, "row");
    } else {
      // A broken stretch of a wordline: several bits at every column position
      int bits = 3 + pick(4);
      int first = pick(cfg.width);
      for (int k = 0; k < bits; ++k) {
        int bit = (first + k) % cfg.width;
        for (int c = 0; c < cfg.cmux; ++c) stuck(row, hb_bitline(cfg, bit, c), (bit + c) & 1, "row");
      }
    }
    note("row");
  }

  void whole_column() {
    int col = pick(main_cols);
    int value = pick(2);
    for (int row = 0; row < cfg.rows; ++row) stuck(row, col, value, "column");
    note("column");
  }

  void cluster() {
    int height = 1 + pick(3);
    int span = 2 + pick(3);
    int row = pick(cfg.rows);
    int col = pick(main_cols);
    for (int dr = 0; dr < height; ++dr)
      for (int dc = 0; dc < span; ++dc) {
        int r = row + dr < cfg.rows ? row + dr : row - dr;
        int c = col + dc < main_cols ? col + dc : col - dc;
        if (r >= 0 && c >= 0) cell_fault(r, c, "cluster");
      }
    note("cluster");
  }

  void word_decoder() {
    int row = pick(cfg.rows);
    int position = pick(cfg.cmux);
    const hb_fault_kind kinds[3] = {hb_fault_kind::decoder_no_access,
                                    hb_fault_kind::decoder_many_to_one,
                                    hb_fault_kind::decoder_one_to_many};
    hb_fault_kind kind = kinds[pick(3)];
    decoder(kind, {row, position}, {other_row(row), position}, "word");
    note("word");
  }

  // Same wordline as an earlier fault, so one spare row can still take both
  void same_row_cells() {
    int row = map.faults.empty() ? pick(cfg.rows) : map.faults.back().victim.row;
    if (row < 0 || row >= cfg.rows) row = pick(cfg.rows);
    int count = 1 + pick(3);
    for (int k = 0; k < count; ++k) cell_fault(row, pick(main_cols), "samerow");
    note("samerow");
  }

  // Spare components

  void spare_row_fault() {
    int k = pick(spare_rows);
    int wordline = cfg.rows + k;
    int grid_cols = main_cols + spare_cols * cfg.cmux;
    int what = pick(10);
    if (what < 6) {
      int count = 1 + pick(2);
      for (int n = 0; n < count; ++n) stuck(wordline, pick(grid_cols), pick(2), "spare_row");
    } else if (what < 8) {
      decoder(hb_fault_kind::decoder_no_access, {wordline, -1}, {wordline, -1}, "spare_row");
    } else {
      decoder(hb_fault_kind::decoder_one_to_many, {wordline, -1}, {pick(cfg.rows), -1}, "spare_row");
    }
    note("sparerow");
  }

  void spare_col_fault() {
    int k = pick(spare_cols);
    int col = main_cols + k * cfg.cmux + pick(cfg.cmux);
    if (chance(25)) {
      for (int row = 0; row < cfg.rows; ++row) stuck(row, col, 1, "spare_col");
    } else {
      int count = 1 + pick(2);
      for (int n = 0; n < count; ++n) stuck(pick(cfg.rows + spare_rows), col, pick(2), "spare_col");
    }
    note("sparecol");
  }
};

}  // namespace

hb_fault_map hb_repair_map(const hb_mem_cfg& cfg, int spare_rows, int spare_cols,
                           const std::string& name) {
  hb_fault_map map;
  map.name = name;
  map_builder builder{cfg, spare_rows, spare_cols,
                      name_hash(name) ^ (static_cast<uint64_t>(cfg.depth) << 40) ^
                          (static_cast<uint64_t>(cfg.width) << 24) ^ static_cast<uint64_t>(cfg.aoff),
                      map, cfg.width * cfg.cmux};
  for (int warm = 0; warm < 3; ++warm) splitmix(builder.state);

  // One to five parts of the main array
  int spares = spare_rows + spare_cols;
  int parts;
  if (spares <= 1) {
    parts = builder.chance(62) ? 1 : 2;
  } else {
    const int weights[5] = {14, 30, 28, 18, 10};
    int roll = builder.pick(100);
    parts = 1;
    for (int k = 0; k < 5 && roll >= weights[k]; ++k) {
      roll -= weights[k];
      parts = k + 2;
    }
  }
  for (int k = 0; k < parts; ++k) {
    int roll = builder.pick(100);
    if (spare_cols == 0) {
      if (k > 0 && roll < 60)
        builder.same_row_cells();
      else if (roll < 60)
        builder.single_cells(1);
      else if (roll < 85)
        builder.whole_row();
      else
        builder.word_decoder();
      continue;
    }
    if (roll < 26)
      builder.single_cells(2);
    else if (roll < 44)
      builder.whole_row();
    else if (roll < 60)
      builder.whole_column();
    else if (roll < 78)
      builder.cluster();
    else if (roll < 88)
      builder.word_decoder();
    else
      builder.same_row_cells();
  }

  // Faults in the spares only matter once a spare is in use
  if (spare_rows > 0 && builder.chance(spare_cols ? 30 : 14)) builder.spare_row_fault();
  if (spare_cols > 0 && builder.chance(30)) builder.spare_col_fault();
  return map;
}
