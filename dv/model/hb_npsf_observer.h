// Neighborhood patterns that the cells of one memory model see at their reads.
#ifndef HB_NPSF_OBSERVER_H
#define HB_NPSF_OBSERVER_H

#include <cstdint>
#include <string>
#include <vector>

#include "hb_mem_model.h"

// A combination is the stored value of a cell times the stored values of its four
// neighbors, numbered value * 16 + pattern with the pattern bits of hb_fault (bit 0 north,
// 1 east, 2 south, 3 west). A read of a word records one combination for every bit of it.
//
// Only cells of the main array whose four neighbors are main cells are judged, because a
// neighbor in a spare row or column is never written by a test of the main array.
class hb_npsf_observer {
 public:
  explicit hb_npsf_observer(const hb_mem_model& memory);

  // Call with the memory as the read finds it, before the read is applied
  void read(uint32_t addr);
  void clear();

  uint32_t seen(int row, int col) const { return seen_[row * cols_ + col]; }
  bool interior(int row, int col) const;
  uint64_t reads() const { return reads_; }

  // Interior cells and how many of them saw all 32 combinations
  int interior_cells() const;
  int complete_cells() const;
  // Combinations that no interior cell ever saw, and a few incomplete cells as text
  uint32_t missing_everywhere() const;
  std::vector<std::string> incomplete(size_t limit) const;

 private:
  const hb_mem_model& memory_;
  int rows_;
  int cols_;
  std::vector<uint32_t> seen_;
  uint64_t reads_ = 0;
};

#endif
