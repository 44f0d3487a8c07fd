#include <cstdio>
#include <vector>

#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kAwidLines = 0xa00000000ull / kLineBytes;

}  // namespace

// Every write the memory ports send carries the AWID of its line. Dirty lines of a few sets are pushed out
// by writes to more lines of their sets than the normal ways and the reserve entries of their groups hold
// (12 and 16), from every port, and read back at the end.
IDL_TEST(memport_awid_of_line, 436, any) {
  sim.reset(8);
  sim.wait_tags_ready();
  for (auto& m : sim.mems) {
    m.check_awid = true;
    m.min_latency = 150;
  }
  const int slice = scaled_slice(sim, 5);
  std::vector<TxnP> writes;
  for (int round = 0; round < 3; round++) {
    for (int set = 0; set < 4; set++) {
      for (int k = 0; k < 40; k++) {
        const uint64_t line = slice_set_line(sim, slice, set, k, kAwidLines);
        const int port = (set + k) % kPorts;
        writes.push_back(sim.write(port, k % 8, line * kLineBytes + 8 * round, 0, 3, kIncr, 0, sim.rng, 100));
        sim.submit(writes.back());
      }
      sim.run(50);
    }
  }
  sim.drain();
  sim.wait_until([&] { for (auto& m : sim.mems) if (!m.idle()) return false; return true; }, 20000, "memory idle");
  size_t written = 0;
  for (const auto& m : sim.mems) written += m.write_log.size();
  if (written < 100) fail("only %zu lines were written to memory", written);
  sim.check_image_by_readback(0);
}

}  // namespace idl
