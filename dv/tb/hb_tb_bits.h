// Field access on Verilated ports of any width
#ifndef HB_TB_BITS_H
#define HB_TB_BITS_H

#include <cstdint>
#include <type_traits>

#include "hb_mem_model.h"
#include "verilated.h"

template <typename T>
inline typename std::enable_if<std::is_integral<T>::value, uint32_t>::type port_word(const T& port,
                                                                                    int index) {
  if (index * 32 >= static_cast<int>(sizeof(T) * 8)) return 0;
  return static_cast<uint32_t>(static_cast<uint64_t>(port) >> (32 * index));
}

template <std::size_t N>
inline uint32_t port_word(const VlWide<N>& port, int index) {
  return index < static_cast<int>(N) ? port[index] : 0;
}

template <typename T>
inline typename std::enable_if<std::is_integral<T>::value>::type set_port_word(T& port, int index,
                                                                              uint32_t value) {
  if (index * 32 >= static_cast<int>(sizeof(T) * 8)) return;
  uint64_t mask = 0xFFFFFFFFull << (32 * index);
  uint64_t full = static_cast<uint64_t>(port);
  full = (full & ~mask) | ((static_cast<uint64_t>(value) << (32 * index)) & mask);
  port = static_cast<T>(full);
}

template <std::size_t N>
inline void set_port_word(VlWide<N>& port, int index, uint32_t value) {
  if (index < static_cast<int>(N)) port[index] = value;
}

inline uint64_t low_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

// Up to 64 bits starting at lsb
template <typename T>
uint64_t get_bits(const T& port, int lsb, int width) {
  uint64_t value = 0;
  int done = 0;
  while (done < width) {
    int bit = lsb + done;
    int offset = bit % 32;
    int take = 32 - offset;
    if (take > width - done) take = width - done;
    uint64_t chunk = (port_word(port, bit / 32) >> offset) & low_mask(take);
    value |= chunk << done;
    done += take;
  }
  return value;
}

template <typename T>
void set_bits(T& port, int lsb, int width, uint64_t value) {
  int done = 0;
  while (done < width) {
    int bit = lsb + done;
    int offset = bit % 32;
    int take = 32 - offset;
    if (take > width - done) take = width - done;
    uint32_t mask = static_cast<uint32_t>(low_mask(take) << offset);
    uint32_t chunk = static_cast<uint32_t>(((value >> done) & low_mask(take)) << offset);
    uint32_t word = port_word(port, bit / 32);
    set_port_word(port, bit / 32, (word & ~mask) | chunk);
    done += take;
  }
}

template <typename T>
inline bool get_bit(const T& port, int index) {
  return (port_word(port, index / 32) >> (index % 32)) & 1;
}

template <typename T>
inline void set_bit(T& port, int index, bool value) {
  set_bits(port, index, 1, value ? 1 : 0);
}

// Memory data words of up to 72 bits
template <typename T>
hb_word get_word(const T& port, int lsb, int width) {
  hb_word word;
  word.lo = get_bits(port, lsb, width < 64 ? width : 64);
  if (width > 64) word.hi = get_bits(port, lsb + 64, width - 64);
  return word;
}

template <typename T>
void set_word(T& port, int lsb, int width, const hb_word& word) {
  set_bits(port, lsb, width < 64 ? width : 64, word.lo);
  if (width > 64) set_bits(port, lsb + 64, width - 64, word.hi);
}

#endif
