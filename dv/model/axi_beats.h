#pragma once

#include <cstdint>
#include <vector>

namespace idl {

constexpr int kLineBytes = 64;
constexpr int kBusBytes = 32;

enum Burst : uint8_t { kFixed = 0, kIncr = 1, kWrap = 2, kReserved = 3 };
enum Resp : uint8_t { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };

// byte address and covered lanes of one beat
struct BeatLanes {
  uint64_t addr;      // address of the beat
  uint64_t bus_base;  // address of lane 0 of the 32-byte bus word
  int first_lane;
  int last_lane;  // inclusive
};

inline bool burst_legal(uint8_t burst, uint8_t len, uint8_t size, uint64_t addr) {
  if (size > 5) return false;
  if (burst == kIncr) return true;
  if (burst == kWrap) {
    const int beats = len + 1;
    if (beats != 2 && beats != 4 && beats != 8 && beats != 16) return false;
    return (addr & ((1ull << size) - 1)) == 0;
  }
  return false;
}

inline BeatLanes beat_lanes(uint64_t start, uint8_t len, uint8_t size, uint8_t burst, int beat) {
  const uint64_t bytes = 1ull << size;
  const uint64_t aligned = start & ~(bytes - 1);
  uint64_t addr;
  if (burst == kFixed) {
    addr = start;
  } else if (burst == kWrap) {
    const uint64_t total = bytes * (len + 1ull);
    const uint64_t boundary = (start / total) * total;
    addr = aligned + beat * bytes;
    if (addr >= boundary + total) addr -= total;
  } else {
    addr = beat == 0 ? start : aligned + beat * bytes;
  }
  BeatLanes lanes;
  lanes.addr = addr;
  lanes.bus_base = addr & ~uint64_t(kBusBytes - 1);
  lanes.first_lane = static_cast<int>(addr - lanes.bus_base);
  const uint64_t container = addr & ~(bytes - 1);
  lanes.last_lane = static_cast<int>(container + bytes - 1 - lanes.bus_base);
  if (lanes.last_lane > kBusBytes - 1) lanes.last_lane = kBusBytes - 1;
  return lanes;
}

// distinct lines touched by a burst, in beat order
inline std::vector<uint64_t> burst_lines(uint64_t start, uint8_t len, uint8_t size, uint8_t burst) {
  std::vector<uint64_t> lines;
  for (int beat = 0; beat <= len; beat++) {
    const uint64_t line = beat_lanes(start, len, size, burst, beat).addr / kLineBytes;
    bool seen = false;
    for (uint64_t l : lines) seen |= (l == line);
    if (!seen) lines.push_back(line);
  }
  return lines;
}

// line address helpers of the specification
inline uint8_t bucket_of(uint64_t line) {
  uint64_t padded = line & ((1ull << 42) - 1);
  uint8_t folded = 0;
  for (int chunk = 0; chunk < 6; chunk++) folded ^= static_cast<uint8_t>(padded >> (8 * chunk));
  return folded;
}

inline int mem_port_of(uint64_t line) { return static_cast<int>((line ^ (line >> 12)) & 3); }

}  // namespace idl
