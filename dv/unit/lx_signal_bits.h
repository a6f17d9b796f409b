// =============================================================================
// lx_signal_bits.h : bit access on Verilator signals for unit testbenches
// =============================================================================

#ifndef LX_SIGNAL_BITS_H
#define LX_SIGNAL_BITS_H

#include <algorithm>
#include <cstddef>
#include <cstdint>
#include <random>

#include "verilated.h"

template <typename T>
void put_bits(T& signal, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const T mask = static_cast<T>(T(1) << (lsb + bit));
    signal = ((value >> bit) & 1) ? (signal | mask) : (signal & ~mask);
  }
}

template <std::size_t N>
void put_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int position = lsb + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      signal[position / 32] |= mask;
    } else {
      signal[position / 32] &= ~mask;
    }
  }
}

// Every bit above the signal width is kept clear, as Verilator expects
template <typename T>
void fill_bits(T& signal, int width, std::mt19937& random) {
  const uint64_t value = (static_cast<uint64_t>(random()) << 32) | random();
  signal = static_cast<T>((width >= 64) ? value : (value & ((1ull << width) - 1)));
}

template <std::size_t N>
void fill_bits(VlWide<N>& signal, int width, std::mt19937& random) {
  for (int word = 0; word < static_cast<int>(N); word++) {
    const int bits = std::min(32, width - 32 * word);
    signal[word] = (bits <= 0) ? 0 : (bits == 32 ? random() : (random() & ((1u << bits) - 1)));
  }
}

template <typename T>
uint64_t get_bits(const T& signal, int lsb, int width) {
  return (static_cast<uint64_t>(signal) >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    const int position = lsb + bit;
    value |= static_cast<uint64_t>((signal[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

#endif
