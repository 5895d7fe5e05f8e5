// Bit fields of Verilated ports, whatever width Verilator gave them
#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace rtrdv {

template <typename T>
uint64_t get_bits(const T& port, int lsb, int width) {
  static_assert(std::is_integral<T>::value, "integral port");
  const uint64_t v = static_cast<uint64_t>(port) >> lsb;
  return width >= 64 ? v : v & ((uint64_t{1} << width) - 1);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    if ((port[bit / 32] >> (bit % 32)) & 1) v |= uint64_t{1} << b;
  }
  return v;
}

template <typename T>
void set_bits(T& port, int lsb, int width, uint64_t value) {
  static_assert(std::is_integral<T>::value, "integral port");
  const uint64_t mask = (width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1)) << lsb;
  const uint64_t v = (static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask);
  port = static_cast<T>(v);
}

template <std::size_t N>
void set_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t m = 1u << (bit % 32);
    if ((value >> b) & 1)
      port[bit / 32] |= m;
    else
      port[bit / 32] &= ~m;
  }
}

}  // namespace rtrdv
