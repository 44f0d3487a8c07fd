#include "ref_mem.h"

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <set>

namespace idl {

uint8_t init_byte(uint64_t addr, uint32_t seed) {
  uint64_t x = addr * 0x9E3779B97F4A7C15ull ^ (static_cast<uint64_t>(seed) << 32);
  x ^= x >> 29;
  x *= 0xBF58476D1CE4E5B9ull;
  x ^= x >> 32;
  return static_cast<uint8_t>(x);
}

uint8_t RefMemory::base_value(uint64_t addr) const {
  if (base_) return base_(addr);
  return init_byte(addr, seed_);
}

RefMemory::ByteState& RefMemory::state(uint64_t addr) {
  auto it = bytes_.find(addr);
  if (it != bytes_.end()) return it->second;
  ByteState& byte = bytes_[addr];
  byte.history.push_back({0, {base_value(addr)}});
  return byte;
}

bool RefMemory::ordered_before(const ModelWrite& first, const ModelWrite& second) const {
  // same port and ID: address order
  if (first.port == second.port && first.id == second.id) return first.seq < second.seq;
  // B received before the other's address handshake
  return first.b_time != kNever && first.b_time < second.aw_time;
}

uint64_t RefMemory::write_accepted(int port, int id, uint64_t now,
                                   const std::vector<std::pair<uint64_t, uint8_t>>& bytes) {
  ModelWrite write;
  write.uid = next_uid_++;
  write.port = port;
  write.id = id;
  write.seq = next_seq_++;
  write.aw_time = now;
  writes_[write.uid] = write;
  std::vector<uint64_t>& list = write_bytes_[write.uid];
  std::set<uint64_t> touched;
  for (const auto& [addr, value] : bytes) touched.insert(addr / 64);
  for (uint64_t line : touched) {
    LineActivity& activity = lines_[line];
    activity.last_aw = now;
    activity.pending++;
  }
  for (const auto& [addr, value] : bytes) {
    ByteState& byte = state(addr);
    byte.writes.push_back({write.uid, value});
    list.push_back(addr);
  }
  return write.uid;
}

void RefMemory::write_cancelled(uint64_t write_uid) {
  std::set<uint64_t> touched;
  for (uint64_t addr : write_bytes_[write_uid]) touched.insert(addr / 64);
  for (uint64_t line : touched) lines_[line].pending--;
  for (uint64_t addr : write_bytes_[write_uid]) {
    ByteState& byte = state(addr);
    byte.writes.erase(std::remove_if(byte.writes.begin(), byte.writes.end(),
                                     [&](const Entry& e) { return e.write_uid == write_uid; }),
                      byte.writes.end());
  }
  write_bytes_.erase(write_uid);
  writes_.erase(write_uid);
}

void RefMemory::write_completed(uint64_t write_uid, uint64_t now) {
  ModelWrite& done = writes_.at(write_uid);
  done.b_time = now;
  std::set<uint64_t> touched;
  for (uint64_t addr : write_bytes_[write_uid]) touched.insert(addr / 64);
  for (uint64_t line : touched) {
    LineActivity& activity = lines_[line];
    activity.pending--;
    activity.last_b = now;
  }
  for (uint64_t addr : write_bytes_[write_uid]) {
    ByteState& byte = state(addr);
    uint8_t own = 0;
    for (const Entry& e : byte.writes) {
      if (e.write_uid == write_uid) own = e.value;
    }
    // The new committed set is this write's value, plus the value of every already completed write that
    // overlapped it in time and is not ordered before it: such a write may have taken effect after this one.
    std::set<uint8_t> values{own};
    bool ambiguous = false;
    for (const Entry& e : byte.writes) {
      if (e.write_uid == write_uid) continue;
      const ModelWrite& other = writes_.at(e.write_uid);
      if (other.b_time == kNever) continue;
      if (ordered_before(other, done)) continue;
      values.insert(e.value);
      ambiguous = true;
    }
    (void)ambiguous;
    byte.history.push_back({now, std::vector<uint8_t>(values.begin(), values.end())});
  }
}

const std::vector<uint8_t>& RefMemory::committed_at(const ByteState& byte, uint64_t time, uint64_t addr,
                                                    std::vector<uint8_t>* scratch) const {
  (void)addr;
  (void)scratch;
  // latest snapshot taken strictly before the read's address handshake
  const Snapshot* best = &byte.history.front();
  for (const Snapshot& snap : byte.history) {
    if (snap.time < time || snap.time == 0) best = &snap;
  }
  return best->values;
}

bool RefMemory::byte_allowed(uint64_t addr, uint8_t value, uint64_t ar_time, uint64_t now) const {
  auto it = bytes_.find(addr);
  if (it == bytes_.end()) return value == base_value(addr);
  const ByteState& byte = it->second;
  std::vector<uint8_t> scratch;
  for (uint8_t v : committed_at(byte, ar_time, addr, &scratch)) {
    if (v == value) return true;
  }
  // writes in flight: address accepted before now, B not received before the read's address handshake
  for (const Entry& e : byte.writes) {
    if (e.value != value) continue;
    const ModelWrite& w = writes_.at(e.write_uid);
    if (w.aw_time <= now && (w.b_time == kNever || w.b_time >= ar_time)) return true;
  }
  return false;
}

std::vector<uint64_t> RefMemory::visible_writes(const std::vector<std::pair<uint64_t, uint8_t>>& observed,
                                               uint64_t ar_time, uint64_t now) const {
  auto in_flight = [&](const ModelWrite& w) { return w.aw_time <= now && (w.b_time == kNever || w.b_time >= ar_time); };
  std::set<uint64_t> candidates;
  for (const auto& [addr, value] : observed) {
    auto it = bytes_.find(addr);
    if (it == bytes_.end()) continue;
    for (const Entry& e : it->second.writes) {
      if (in_flight(writes_.at(e.write_uid))) candidates.insert(e.write_uid);
    }
  }
  std::vector<uint64_t> visible;
  for (uint64_t uid : candidates) {
    for (const auto& [addr, value] : observed) {
      auto found = bytes_.find(addr);
      if (found == bytes_.end()) continue;
      const ByteState& byte = found->second;
      bool own = false, other = false;
      for (const Entry& e : byte.writes) {
        if (e.value != value) continue;
        if (e.write_uid == uid) {
          own = true;
        } else if (in_flight(writes_.at(e.write_uid))) {
          other = true;
        }
      }
      std::vector<uint8_t> scratch;
      for (uint8_t v : committed_at(byte, ar_time, addr, &scratch)) other |= v == value;
      if (own && !other) {
        visible.push_back(uid);
        break;
      }
    }
  }
  return visible;
}

void RefMemory::read_completed(uint64_t line, const std::vector<uint64_t>& seen, uint64_t now, int port, int id,
                               uint64_t ar_time) {
  if (seen.empty()) return;
  // a floor whose writes an older floor of the same port and ID already holds adds nothing, because the older
  // one applies to more reads
  std::vector<ReadFloor>& list = floors_[line];
  if (!list.empty() && list.back().port == port && list.back().id == id &&
      std::all_of(seen.begin(), seen.end(), [&](uint64_t uid) {
        return std::find(list.back().writes.begin(), list.back().writes.end(), uid) != list.back().writes.end();
      })) {
    return;
  }
  list.push_back({now, seen, port, id, ar_time});
}

bool RefMemory::line_consistent(const std::vector<std::pair<uint64_t, uint8_t>>& observed, uint64_t ar_time,
                                uint64_t now, std::string* why, int port, int id) const {
  std::vector<uint64_t> visible = visible_writes(observed, ar_time, now);
  std::set<uint64_t> from_floor;
  if (!observed.empty()) {
    // writes shown by reads of the line ordered before this one (last R beat before its address handshake, or
    // same port and ID with an earlier address handshake), whose B had not arrived by then (after their B the
    // committed image already holds them)
    auto it = floors_.find(observed.front().first / 64);
    if (it != floors_.end()) {
      for (const ReadFloor& floor : it->second) {
        const bool same_id = port >= 0 && floor.port == port && floor.id == id && floor.ar_time < ar_time;
        if (floor.time >= ar_time && !same_id) continue;
        for (uint64_t uid : floor.writes) {
          auto w = writes_.find(uid);
          if (w == writes_.end() || (w->second.b_time != kNever && w->second.b_time < ar_time)) continue;
          if (std::find(visible.begin(), visible.end(), uid) == visible.end()) {
            visible.push_back(uid);
            from_floor.insert(uid);
          }
        }
      }
    }
  }
  for (uint64_t uid : visible) {
    const ModelWrite& w = writes_.at(uid);
    // every byte of it in this read shows it, or a write that may come after it
    for (const auto& [addr, value] : observed) {
      auto found = bytes_.find(addr);
      if (found == bytes_.end()) continue;
      const ByteState& byte = found->second;
      bool covered = false;
      uint8_t own_value = 0;
      for (const Entry& e : byte.writes) {
        if (e.write_uid == uid) {
          covered = true;
          own_value = e.value;
        }
      }
      if (!covered || value == own_value) continue;
      bool later = false;
      for (const Entry& e : byte.writes) {
        if (e.value != value || e.write_uid == uid) continue;
        const ModelWrite& other = writes_.at(e.write_uid);
        if (other.aw_time <= now && !ordered_before(other, w)) later = true;
      }
      if (!later) {
        char buf[240];
        if (from_floor.count(uid)) {
          snprintf(buf, sizeof buf,
                   "older than an earlier read of the line: byte %#llx is %02x, but a read ordered before this one "
                   "returned %02x of the write of port %d id %d",
                   (unsigned long long)addr, value, own_value, w.port, w.id);
        } else {
          snprintf(buf, sizeof buf, "write of port %d id %d is seen in part: byte %#llx is %02x instead of its %02x",
                   w.port, w.id, (unsigned long long)addr, value, own_value);
        }
        *why = buf;
        return false;
      }
    }
  }
  return true;
}

std::string RefMemory::describe_byte(uint64_t addr, uint64_t ar_time, uint64_t now) const {
  char buf[128];
  std::string out;
  auto it = bytes_.find(addr);
  if (it == bytes_.end()) {
    snprintf(buf, sizeof buf, "expected %02x (never written)", base_value(addr));
    return buf;
  }
  std::vector<uint8_t> scratch;
  out = "committed {";
  for (uint8_t v : committed_at(it->second, ar_time, addr, &scratch)) {
    snprintf(buf, sizeof buf, " %02x", v);
    out += buf;
  }
  out += " } in flight {";
  for (const Entry& e : it->second.writes) {
    const ModelWrite& w = writes_.at(e.write_uid);
    if (w.aw_time <= now && (w.b_time == kNever || w.b_time >= ar_time)) {
      snprintf(buf, sizeof buf, " %02x(p%d id%d)", e.value, w.port, w.id);
      out += buf;
    }
  }
  out += " }";
  return out;
}

bool RefMemory::value_known(uint64_t addr, uint8_t value) const {
  auto it = bytes_.find(addr);
  if (it == bytes_.end()) return value == base_value(addr);
  const ByteState& byte = it->second;
  if (byte.history.front().time != 0) return true;
  for (const Snapshot& snap : byte.history) {
    if (std::find(snap.values.begin(), snap.values.end(), value) != snap.values.end()) return true;
  }
  for (const Entry& e : byte.writes) {
    if (e.value == value) return true;
  }
  return false;
}

bool RefMemory::settled_value(uint64_t addr, uint8_t* value) const {
  auto it = bytes_.find(addr);
  if (it == bytes_.end()) {
    *value = base_value(addr);
    return true;
  }
  const std::vector<uint8_t>& last = it->second.history.back().values;
  *value = last.front();
  return last.size() == 1;
}

std::vector<uint64_t> RefMemory::touched_lines() const {
  std::set<uint64_t> lines;
  for (const auto& [addr, byte] : bytes_) lines.insert(addr / 64);
  return std::vector<uint64_t>(lines.begin(), lines.end());
}

std::vector<uint8_t> RefMemory::committed_values(uint64_t addr) const {
  auto it = bytes_.find(addr);
  if (it == bytes_.end()) return {base_value(addr)};
  return it->second.history.back().values;
}

bool RefMemory::line_written_since(uint64_t line, uint64_t t) const {
  auto it = lines_.find(line);
  if (it == lines_.end()) return false;
  const LineActivity& activity = it->second;
  return activity.pending > 0 || activity.last_aw >= t || activity.last_b >= t;
}

void RefMemory::rebase(std::function<uint8_t(uint64_t)> base) {
  base_ = std::move(base);
  lines_.clear();
  floors_.clear();
  bytes_.clear();
  writes_.clear();
  write_bytes_.clear();
}

void RefMemory::collect_garbage(uint64_t oldest_live_time) {
  // a completed write no longer matters once nothing live started before its B
  std::vector<uint64_t> dead;
  for (const auto& [uid, w] : writes_) {
    if (w.b_time != kNever && w.b_time < oldest_live_time) dead.push_back(uid);
  }
  for (uint64_t uid : dead) {
    for (uint64_t addr : write_bytes_[uid]) {
      ByteState& byte = bytes_[addr];
      byte.writes.erase(std::remove_if(byte.writes.begin(), byte.writes.end(),
                                       [&](const Entry& e) { return e.write_uid == uid; }),
                        byte.writes.end());
    }
    write_bytes_.erase(uid);
    writes_.erase(uid);
  }
  // a read floor matters while one of its writes may still be in flight at a later address handshake
  for (auto it = floors_.begin(); it != floors_.end();) {
    auto& list = it->second;
    list.erase(std::remove_if(list.begin(), list.end(),
                              [&](const ReadFloor& floor) {
                                for (uint64_t uid : floor.writes) {
                                  auto w = writes_.find(uid);
                                  if (w != writes_.end() && (w->second.b_time == kNever || w->second.b_time >= oldest_live_time)) return false;
                                }
                                return true;
                              }),
               list.end());
    it = list.empty() ? floors_.erase(it) : std::next(it);
  }
  for (auto& [addr, byte] : bytes_) {
    size_t keep = 0;
    for (size_t i = 0; i < byte.history.size(); i++) {
      if (byte.history[i].time < oldest_live_time) keep = i;
    }
    if (keep > 0) byte.history.erase(byte.history.begin(), byte.history.begin() + keep);
  }
}

}  // namespace idl
