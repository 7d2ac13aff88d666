// Bit-field access to Verilator ports of any width
#pragma once
#include <cstddef>
#include <cstdint>

#include "verilated.h"

template <class T>
inline void setf(T& sig, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    T bit = T(1) << (lsb + i);
    sig = ((value >> i) & 1) ? T(sig | bit) : T(sig & ~bit);
  }
}

template <std::size_t N>
inline void setf(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t mask = 1u << (b % 32);
    if ((value >> i) & 1) {
      sig[b / 32] |= mask;
    } else {
      sig[b / 32] &= ~mask;
    }
  }
}

template <class T>
inline uint64_t getf(const T& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) value |= uint64_t((sig >> (lsb + i)) & 1) << i;
  return value;
}

template <std::size_t N>
inline uint64_t getf(const VlWide<N>& sig, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    value |= uint64_t((sig[b / 32] >> (b % 32)) & 1) << i;
  }
  return value;
}
