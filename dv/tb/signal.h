#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace sbm {

// Bit-field access to Verilator port storage of any width. Packed arrays are flattened with
// element 0 in the least significant bits.

inline uint64_t field_mask(unsigned width) { return width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1; }

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
uint64_t get_field(const T& signal, unsigned lsb, unsigned width) {
  return (uint64_t(signal) >> lsb) & field_mask(width);
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void set_field(T& signal, unsigned lsb, unsigned width, uint64_t value) {
  uint64_t mask = field_mask(width) << lsb;
  signal = T((uint64_t(signal) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
uint64_t get_field(const VlWide<N>& signal, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    value |= uint64_t((signal[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

template <std::size_t N>
void set_field(VlWide<N>& signal, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; bit++) {
    unsigned position = lsb + bit;
    uint32_t mask = uint32_t(1) << (position % 32);
    if ((value >> bit) & 1) {
      signal[position / 32] |= mask;
    } else {
      signal[position / 32] &= ~mask;
    }
  }
}

// Byte access for data buses, lsb a multiple of 8
template <std::size_t N>
uint8_t get_byte(const VlWide<N>& signal, unsigned lsb) {
  return uint8_t(signal[lsb / 32] >> (lsb % 32));
}

template <std::size_t N>
void set_byte(VlWide<N>& signal, unsigned lsb, uint8_t value) {
  uint32_t shift = lsb % 32;
  signal[lsb / 32] = (signal[lsb / 32] & ~(uint32_t(0xff) << shift)) | (uint32_t(value) << shift);
}

}  // namespace sbm
