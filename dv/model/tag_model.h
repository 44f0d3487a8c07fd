#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace idl {

constexpr int kWays = 12;
constexpr int kRsvEntries = 16;
constexpr int kGroupSets = 4;

enum HitClass { kDirectHit, kIndirectHit, kMiss };
enum Event {
  kEvAccess,
  kEvDirectHit,
  kEvIndirectHit,
  kEvMiss,
  kEvEvict,
  kEvWriteback,
  kEvEccCorr,
  kEvEccUncorr,
  kEvSwap,
  kEvMove
};
constexpr int kEvents = 10;

uint16_t plru_touch(uint16_t bits, int way);
int plru_victim(uint16_t bits, uint16_t allowed);

// Tags of every slice as the specification's replacement rules leave them, for traffic in which each
// transaction starts after the previous one completed.
class TagModel {
 public:
  TagModel(int num_slices, int sets, bool reserve_enabled);

  // one line request passing its ordering point
  HitClass access(uint64_t line, bool write, int part);

  // the line sits in a reserve row
  bool in_reserve(uint64_t line) const;
  // RSV_ENABLE: while a slice's bit is off, no line moves into its reserve storage
  void set_reserve_enabled(bool enabled) { reserve_enabled_.assign(num_slices_, enabled); }
  void set_reserve_enabled(int slice, bool enabled) { reserve_enabled_[slice] = enabled; }
  // a reserve disable walk of one slice: every reserve line is written back if dirty and invalidated
  void reserve_walk(int slice);
  void set_mask(int part, uint16_t mask) { masks_[part] = mask & 0xfff; }
  uint16_t mask(int part) const { return masks_[part]; }
  int slice_of(uint64_t line) const;
  uint32_t count(int slice, int event) const { return counts_[slice][event]; }
  bool reserve_lru_used() const { return reserve_evictions_ != 0; }
  // lines that left a full reserve row for its LRU entry
  uint32_t reserve_evictions() const { return reserve_evictions_; }
  // dirty lines sent to memory since the last call, in the order the model evicted them
  std::vector<uint64_t> take_writebacks();
  void reset();

 private:
  struct Way {
    bool valid = false;
    bool dirty = false;
    uint64_t line = 0;
  };
  struct Set {
    std::array<Way, kWays> ways;
    uint16_t plru = 0;
  };
  struct Row {
    std::array<Way, kRsvEntries> entries;
    uint16_t plru = 0;
  };
  struct Slice {
    std::vector<Set> sets;
    std::vector<Row> rows;
  };

  int choose_victim(const Set& set, uint16_t allowed) const;
  void move_to_reserve(int slice, Row& row, const Way& victim);
  void write_back(int slice, const Way& way);

  int num_slices_;
  int sets_;
  std::vector<bool> reserve_enabled_;
  uint32_t reserve_evictions_ = 0;
  std::vector<uint64_t> writebacks_;
  std::vector<Slice> slices_;
  std::array<uint16_t, 16> masks_;
  std::vector<std::array<uint32_t, kEvents>> counts_;
};

}  // namespace idl
