// Neighborhood pattern recording on a memory model.
#include "hb_npsf_observer.h"

#include <algorithm>
#include <cstdio>

hb_npsf_observer::hb_npsf_observer(const hb_mem_model& memory)
    : memory_(memory),
      rows_(memory.cfg().rows),
      cols_(memory.cfg().width * memory.cfg().cmux),
      seen_(static_cast<size_t>(rows_) * cols_, 0) {}

void hb_npsf_observer::clear() {
  std::fill(seen_.begin(), seen_.end(), 0);
  reads_ = 0;
}

bool hb_npsf_observer::interior(int row, int col) const {
  return row >= 1 && row + 1 < rows_ && col >= 1 && col + 1 < cols_;
}

void hb_npsf_observer::read(uint32_t addr) {
  const hb_mem_cfg& cfg = memory_.cfg();
  if (addr >= static_cast<uint32_t>(cfg.depth)) return;
  ++reads_;
  for (int b = 0; b < cfg.width; ++b) {
    // Spare selection decides the cell, so a repaired bit records on its spare and
    // drops out of the main array
    hb_cell cell = memory_.cell_of(addr, b);
    if (cell.row >= rows_ || cell.col >= cols_) continue;
    int pattern = 0;
    if (cell.row > 0) pattern |= memory_.stored({cell.row - 1, cell.col});
    if (cell.col + 1 < cols_) pattern |= memory_.stored({cell.row, cell.col + 1}) << 1;
    if (cell.row + 1 < rows_) pattern |= memory_.stored({cell.row + 1, cell.col}) << 2;
    if (cell.col > 0) pattern |= memory_.stored({cell.row, cell.col - 1}) << 3;
    int combination = memory_.stored(cell) * 16 + pattern;
    seen_[cell.row * cols_ + cell.col] |= 1u << combination;
  }
}

int hb_npsf_observer::interior_cells() const {
  int count = 0;
  for (int r = 0; r < rows_; ++r)
    for (int c = 0; c < cols_; ++c) count += interior(r, c);
  return count;
}

int hb_npsf_observer::complete_cells() const {
  int count = 0;
  for (int r = 0; r < rows_; ++r)
    for (int c = 0; c < cols_; ++c)
      if (interior(r, c) && seen(r, c) == 0xFFFFFFFFu) ++count;
  return count;
}

uint32_t hb_npsf_observer::missing_everywhere() const {
  uint32_t any = 0;
  for (int r = 0; r < rows_; ++r)
    for (int c = 0; c < cols_; ++c)
      if (interior(r, c)) any |= seen(r, c);
  return ~any;
}

std::vector<std::string> hb_npsf_observer::incomplete(size_t limit) const {
  std::vector<std::string> list;
  for (int r = 0; r < rows_ && list.size() < limit; ++r) {
    for (int c = 0; c < cols_ && list.size() < limit; ++c) {
      if (!interior(r, c) || seen(r, c) == 0xFFFFFFFFu) continue;
      char text[96];
      std::snprintf(text, sizeof text, "row %d col %d saw 0x%08x (%d of 32)", r, c, seen(r, c),
                    __builtin_popcount(seen(r, c)));
      list.push_back(text);
    }
  }
  return list;
}
