#include "tag_model.h"

#include "axi_beats.h"

namespace idl {

// node 0 splits 0-5 / 6-11, nodes 1 and 2 split each half in threes, node 3+2g takes the first way of
// three g against the other two and node 4+2g splits the remaining pair; a bit of 0 points left
uint16_t plru_touch(uint16_t bits, int way) {
  const int three = way / 3;
  const int member = way % 3;
  auto put = [&](int node, bool value) {
    bits = static_cast<uint16_t>((bits & ~(1u << node)) | (value ? 1u << node : 0));
  };
  put(0, way < 6);
  if (way < 6) {
    put(1, three == 0);
  } else {
    put(2, three == 2);
  }
  put(3 + 2 * three, member == 0);
  if (member != 0) put(4 + 2 * three, member == 1);
  return bits;
}

int plru_victim(uint16_t bits, uint16_t allowed) {
  auto bit = [&](int node) { return ((bits >> node) & 1) != 0; };
  auto any = [&](int lo, int hi) { return ((allowed >> lo) & ((1u << (hi - lo + 1)) - 1)) != 0; };
  bool left_ok = any(0, 5);
  bool right_ok = any(6, 11);
  const bool half = right_ok && (bit(0) || !left_ok);
  int three;
  if (!half) {
    left_ok = any(0, 2);
    right_ok = any(3, 5);
    three = (right_ok && (bit(1) || !left_ok)) ? 1 : 0;
  } else {
    left_ok = any(6, 8);
    right_ok = any(9, 11);
    three = 2 + ((right_ok && (bit(2) || !left_ok)) ? 1 : 0);
  }
  const int base = three * 3;
  const bool t0 = (allowed >> base) & 1;
  const bool t1 = (allowed >> (base + 1)) & 1;
  const bool t2 = (allowed >> (base + 2)) & 1;
  if (t0 && (!bit(3 + 2 * three) || !(t1 || t2))) return base;
  if (t1 && (!bit(4 + 2 * three) || !t2)) return base + 1;
  return base + 2;
}

// reserve row: binary tree over 16 entries in heap order (node n has children 2n+1 and 2n+2), a bit of 0
// pointing left; placing a line points every node on its path away from it
static uint16_t rsv_touch(uint16_t bits, int entry) {
  int node = 0;
  for (int level = 3; level >= 0; level--) {
    const bool right = (entry >> level) & 1;
    bits = static_cast<uint16_t>((bits & ~(1u << node)) | (right ? 0 : 1u << node));
    node = 2 * node + (right ? 2 : 1);
  }
  return bits;
}

static int rsv_victim(uint16_t bits) {
  int node = 0;
  int entry = 0;
  for (int level = 0; level < 4; level++) {
    const bool right = (bits >> node) & 1;
    entry = entry * 2 + (right ? 1 : 0);
    node = 2 * node + (right ? 2 : 1);
  }
  return entry;
}

TagModel::TagModel(int num_slices, int sets, bool reserve_enabled)
    : num_slices_(num_slices), sets_(sets), reserve_enabled_(num_slices, reserve_enabled) {
  reset();
}

void TagModel::reset() {
  slices_.assign(num_slices_, Slice{});
  for (Slice& slice : slices_) {
    slice.sets.assign(sets_, Set{});
    slice.rows.assign(sets_ / kGroupSets, Row{});
  }
  masks_.fill(0xfff);
  counts_.assign(num_slices_, {});
  reserve_evictions_ = 0;
  writebacks_.clear();
}

void TagModel::write_back(int slice, const Way& way) {
  counts_[slice][kEvWriteback]++;
  writebacks_.push_back(way.line);
}

std::vector<uint64_t> TagModel::take_writebacks() {
  std::vector<uint64_t> lines;
  lines.swap(writebacks_);
  return lines;
}

bool TagModel::in_reserve(uint64_t line) const {
  const Slice& slice = slices_[slice_of(line)];
  const Row& row = slice.rows[static_cast<int>(line % sets_) % (sets_ / kGroupSets)];
  for (const Way& e : row.entries) {
    if (e.valid && e.line == line) return true;
  }
  return false;
}

void TagModel::reserve_walk(int slice) {
  for (Row& row : slices_[slice].rows) {
    for (Way& e : row.entries) {
      if (e.valid && e.dirty) write_back(slice, e);
      e = Way{};
    }
  }
}

int TagModel::slice_of(uint64_t line) const { return bucket_of(line) % num_slices_; }

int TagModel::choose_victim(const Set& set, uint16_t allowed) const {
  for (int way = 0; way < kWays; way++) {
    if (((allowed >> way) & 1) && !set.ways[way].valid) return way;
  }
  return plru_victim(set.plru, allowed);
}

void TagModel::move_to_reserve(int slice, Row& row, const Way& victim) {
  counts_[slice][kEvMove]++;
  for (int entry = 0; entry < kRsvEntries; entry++) {
    if (!row.entries[entry].valid) {
      row.entries[entry] = victim;
      row.plru = rsv_touch(row.plru, entry);
      return;
    }
  }
  reserve_evictions_++;
  const int entry = rsv_victim(row.plru);
  if (row.entries[entry].dirty) write_back(slice, row.entries[entry]);
  row.entries[entry] = victim;
  row.plru = rsv_touch(row.plru, entry);
}

HitClass TagModel::access(uint64_t line, bool write, int part) {
  const int s = slice_of(line);
  Slice& slice = slices_[s];
  const int set_idx = static_cast<int>(line % sets_);
  const int groups = sets_ / kGroupSets;
  Set& set = slice.sets[set_idx];
  Row& row = slice.rows[set_idx % groups];
  const uint16_t allowed = masks_[part & 15];
  counts_[s][kEvAccess]++;

  // direct hit
  for (int way = 0; way < kWays; way++) {
    Way& w = set.ways[way];
    if (w.valid && w.line == line) {
      w.dirty |= write;
      set.plru = plru_touch(set.plru, way);
      counts_[s][kEvDirectHit]++;
      return kDirectHit;
    }
  }

  // indirect hit: served from the reserve entry, then moved into the normal set
  for (int entry = 0; entry < kRsvEntries; entry++) {
    Way& e = row.entries[entry];
    if (!(e.valid && e.line == line)) continue;
    counts_[s][kEvIndirectHit]++;
    e.dirty |= write;
    if (allowed == 0) return kIndirectHit;
    const int way = choose_victim(set, allowed);
    // with reserve storage off the line moves only into an invalid way
    if (!reserve_enabled_[s] && set.ways[way].valid) return kIndirectHit;
    counts_[s][kEvSwap]++;
    const Way incoming = e;
    if (set.ways[way].valid) {
      e = set.ways[way];
      row.plru = rsv_touch(row.plru, entry);
    } else {
      e = Way{};
    }
    set.ways[way] = incoming;
    set.plru = plru_touch(set.plru, way);
    return kIndirectHit;
  }

  // miss
  counts_[s][kEvMiss]++;
  if (allowed == 0) return kMiss;
  const int way = choose_victim(set, allowed);
  Way& victim = set.ways[way];
  if (victim.valid) {
    counts_[s][kEvEvict]++;
    if (reserve_enabled_[s]) {
      move_to_reserve(s, row, victim);
    } else if (victim.dirty) {
      write_back(s, victim);
    }
  }
  victim.valid = true;
  victim.dirty = write;
  victim.line = line;
  set.plru = plru_touch(set.plru, way);
  return kMiss;
}

}  // namespace idl
