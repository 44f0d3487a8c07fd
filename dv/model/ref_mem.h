#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <limits>
#include <string>
#include <unordered_map>
#include <vector>

namespace idl {

constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

// initial memory contents, shared with the downstream memory models
uint8_t init_byte(uint64_t addr, uint32_t seed);

// One write as the model sees it: its bytes, when its address was accepted and when its B arrived.
struct ModelWrite {
  uint64_t uid = 0;
  int port = 0;
  int id = 0;
  uint64_t seq = 0;  // acceptance order
  uint64_t aw_time = 0;
  uint64_t b_time = kNever;
};

// Byte-addressed reference image. A read may return, per byte, the value of the latest write ordered before
// it. Two writes to one byte are ordered when they share a port and ID (address order) or when the B of the
// first arrived before the address handshake of the second; otherwise their order is free, so the model keeps
// per byte the set of values still allowed. A read accepted at time t may return a value of that set as it
// stood before t, or the value of any write whose address was accepted before the beat and whose B had not
// arrived before t. A read whose address handshake follows the last R beat of an earlier read of the line, or
// that follows an earlier read of the same port and ID, is ordered after it, so every write that the earlier
// read was seen to return is visible to it as well, whole or behind a write that may follow it.
class RefMemory {
 public:
  explicit RefMemory(uint32_t seed) : seed_(seed) {}

  uint64_t write_accepted(int port, int id, uint64_t now, const std::vector<std::pair<uint64_t, uint8_t>>& bytes);
  void write_completed(uint64_t write_uid, uint64_t now);
  // a write that the ordering point dropped (error or not performed): forget it
  void write_cancelled(uint64_t write_uid);

  // values a read accepted at ar_time may return for one byte at time now
  bool byte_allowed(uint64_t addr, uint8_t value, uint64_t ar_time, uint64_t now) const;
  // the bytes of one line that one read returned must show each in-flight write whole or not at all,
  // except where a write that may follow it covers them
  bool line_consistent(const std::vector<std::pair<uint64_t, uint8_t>>& observed, uint64_t ar_time, uint64_t now,
                       std::string* why, int port = -1, int id = -1) const;
  std::string describe_byte(uint64_t addr, uint64_t ar_time, uint64_t now) const;
  // in-flight writes that the bytes of one line certainly show: a byte holds the write's value and no other
  // allowed source explains it
  std::vector<uint64_t> visible_writes(const std::vector<std::pair<uint64_t, uint8_t>>& observed, uint64_t ar_time,
                                       uint64_t now) const;
  // the last R beat of a read of the line arrived at time now, showing these writes; a later read of the
  // same port and ID is ordered after it as well
  void read_completed(uint64_t line, const std::vector<uint64_t>& seen, uint64_t now, int port = -1, int id = -1,
                      uint64_t ar_time = 0);

  // the byte held the value at some time, or a write carried it; true as well once the byte's older history
  // has been collected, because nothing can be told then
  bool value_known(uint64_t addr, uint8_t value) const;
  // the value with no write in flight; false if the ordering left it ambiguous
  bool settled_value(uint64_t addr, uint8_t* value) const;
  // the byte has been written since the last rebase
  bool byte_written(uint64_t addr) const { return bytes_.count(addr) != 0; }
  // every byte the model has seen written
  std::vector<uint64_t> touched_lines() const;

  // values a byte may hold once every write to it has completed; empty when never written
  std::vector<uint8_t> committed_values(uint64_t addr) const;
  // a write to the line was in flight at time t or was accepted at or after it
  bool line_written_since(uint64_t line, uint64_t t) const;

  // forget all writes and take a new base image (after a global reset loses cached data)
  void rebase(std::function<uint8_t(uint64_t)> base);
  uint8_t base_value(uint64_t addr) const;

  void collect_garbage(uint64_t oldest_live_time);
  size_t tracked_bytes() const { return bytes_.size(); }
  uint32_t seed() const { return seed_; }

 private:
  struct Entry {
    uint64_t write_uid;
    uint8_t value;
  };
  struct Snapshot {
    uint64_t time;
    std::vector<uint8_t> values;
  };
  struct LineActivity {
    uint64_t last_aw = 0;
    uint64_t last_b = 0;
    int pending = 0;
  };
  // writes that a completed read of a line showed, from the cycle of its last R beat
  struct ReadFloor {
    uint64_t time;
    std::vector<uint64_t> writes;
    int port;
    int id;
    uint64_t ar_time;
  };
  struct ByteState {
    std::vector<Entry> writes;  // writes not yet garbage collected
    std::vector<Snapshot> history;  // committed value sets, oldest first
  };

  ByteState& state(uint64_t addr);
  const std::vector<uint8_t>& committed_at(const ByteState& byte, uint64_t time, uint64_t addr,
                                           std::vector<uint8_t>* scratch) const;
  bool ordered_before(const ModelWrite& first, const ModelWrite& second) const;

  uint32_t seed_;
  uint64_t next_uid_ = 1;
  uint64_t next_seq_ = 1;
  std::unordered_map<uint64_t, ModelWrite> writes_;
  std::unordered_map<uint64_t, std::vector<uint64_t>> write_bytes_;
  std::unordered_map<uint64_t, ByteState> bytes_;
  std::unordered_map<uint64_t, LineActivity> lines_;
  std::unordered_map<uint64_t, std::vector<ReadFloor>> floors_;
  std::function<uint8_t(uint64_t)> base_;
};

}  // namespace idl
