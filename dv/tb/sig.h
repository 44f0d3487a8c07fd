#pragma once

#include <cstddef>
#include <cstdint>

#include "verilated.h"

// field access into flat packed ports, narrow or wide

inline uint64_t low_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T>
inline uint64_t get_field(const T& value, int lsb, int width) {
  return (static_cast<uint64_t>(value) >> lsb) & low_mask(width);
}

template <std::size_t N>
inline uint64_t get_field(const VlWide<N>& value, int lsb, int width) {
  uint64_t result = 0;
  for (int bit = 0; bit < width; bit++) {
    const int pos = lsb + bit;
    if ((value[pos / 32] >> (pos % 32)) & 1u) result |= 1ull << bit;
  }
  return result;
}

template <typename T>
inline void set_field(T& value, int lsb, int width, uint64_t field) {
  const uint64_t mask = low_mask(width) << lsb;
  uint64_t word = static_cast<uint64_t>(value);
  word = (word & ~mask) | ((field << lsb) & mask);
  value = static_cast<T>(word);
}

template <std::size_t N>
inline void set_field(VlWide<N>& value, int lsb, int width, uint64_t field) {
  for (int bit = 0; bit < width; bit++) {
    const int pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((field >> bit) & 1u) {
      value[pos / 32] |= mask;
    } else {
      value[pos / 32] &= ~mask;
    }
  }
}

template <typename T>
inline bool get_bit(const T& value, int pos) {
  return get_field(value, pos, 1) != 0;
}

template <typename T>
inline void set_bit(T& value, int pos, bool bit) {
  set_field(value, pos, 1, bit ? 1 : 0);
}

// byte-aligned runs of wide ports
template <std::size_t N>
inline void get_bytes(const VlWide<N>& value, int byte_lsb, uint8_t* out, int count) {
  for (int i = 0; i < count; i++) {
    const int byte = byte_lsb + i;
    out[i] = static_cast<uint8_t>(value[byte / 4] >> (8 * (byte % 4)));
  }
}

template <std::size_t N>
inline void set_bytes(VlWide<N>& value, int byte_lsb, const uint8_t* in, int count) {
  for (int i = 0; i < count; i++) {
    const int byte = byte_lsb + i;
    const int shift = 8 * (byte % 4);
    value[byte / 4] = (value[byte / 4] & ~(0xffu << shift)) | (static_cast<uint32_t>(in[i]) << shift);
  }
}
