// =============================================================================
// kcf_ctl_bits.h
// Bit-field access to packed Verilator ports
// =============================================================================

#ifndef KCF_CTL_BITS_H
#define KCF_CTL_BITS_H

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace ctlbits {

template <class T>
inline typename std::enable_if<std::is_integral<T>::value>::type put(T& port, int lsb, int width,
                                                                       uint64_t value) {
  for (int b = 0; b < width; b++) {
    const T bit = static_cast<T>(T(1) << (lsb + b));
    if ((value >> b) & 1) {
      port |= bit;
    } else {
      port &= static_cast<T>(~bit);
    }
  }
}

template <std::size_t N>
inline void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    const int pos = lsb + b;
    const uint32_t bit = 1u << (pos % 32);
    if ((value >> b) & 1) {
      port[pos / 32] |= bit;
    } else {
      port[pos / 32] &= ~bit;
    }
  }
}

template <class T>
inline typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get(const T& port,
                                                                              int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    value |= static_cast<uint64_t>((static_cast<uint64_t>(port) >> (lsb + b)) & 1) << b;
  }
  return value;
}

template <std::size_t N>
inline uint64_t get(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    const int pos = lsb + b;
    value |= static_cast<uint64_t>((port[pos / 32] >> (pos % 32)) & 1) << b;
  }
  return value;
}

inline int64_t sext(uint64_t value, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

}  // namespace ctlbits

#endif
