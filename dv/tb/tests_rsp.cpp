#include <algorithm>
#include <cstdio>
#include <vector>

#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kCongestLines = 0x600000000ull / kLineBytes;  // lines read by the stalled port
constexpr uint64_t kProbeLines = 0x680000000ull / kLineBytes;    // lines read by the other ports

// the k-th line at or after from that the reset bucket table puts in the given slice and set
uint64_t line_in(const Sim& sim, int slice, int set, int k, uint64_t from) {
  const uint64_t sets = static_cast<uint64_t>(sim.opt.sets);
  uint64_t line = (from / sets) * sets + static_cast<uint64_t>(set);
  if (line < from) line += sets;
  for (;; line += sets) {
    if (bucket_of(line) % sim.opt.num_slices == slice && k-- == 0) return line;
  }
}

// Ports 1 to 7 each read their own lines, one slice after another, one read at a time, for the given number
// of cycles. Returns the longest time from address handshake to last R beat.
uint64_t probe_reads(Sim& sim, const std::vector<std::vector<uint64_t>>& lines, uint64_t cycles, int* count) {
  std::vector<TxnP> live(kPorts);
  std::vector<size_t> next(kPorts, 0);
  uint64_t worst = 0;
  const uint64_t stop = sim.now + cycles;
  while (sim.now < stop) {
    for (int p = 1; p < kPorts; p++) {
      if (live[p] && !live[p]->done) continue;
      if (live[p]) {
        worst = std::max(worst, live[p]->t_done - live[p]->t_accept);
        (*count)++;
      }
      const std::vector<uint64_t>& mine = lines[p];
      live[p] = sim.read(p, 2, mine[next[p]++ % mine.size()] * kLineBytes, 1, 5);
      sim.submit(live[p]);
    }
    sim.step();
  }
  for (int p = 1; p < kPorts; p++) {
    if (!live[p]) continue;
    sim.wait_until([&] { return live[p]->done; }, 20000, "probe read");
    worst = std::max(worst, live[p]->t_done - live[p]->t_accept);
    (*count)++;
  }
  return worst;
}

}  // namespace

// Port 0 holds rready low while lines for it arrive from every slice at once: four reads of one uncached line
// per slice join one miss entry, so each fill answers four targets together, 64 lines in all. Ports 1 to 7
// meanwhile read hits in the same slices, one at a time. Their reads must complete within the specification's
// port isolation bound, which holds only if no slice holds their lines behind port 0's. The same probes run
// first with port 0 idle, for comparison.
IDL_TEST(rsp_port_isolation, 401, any) {
  sim.reset(8);
  sim.wait_tags_ready();
  constexpr int kLatency = 150;
  constexpr uint64_t kBound = 36;  // port isolation bound of the specification
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = kLatency;
    m.ready_percent = 100;
  }
  const int slices = sim.opt.num_slices;

  // one uncached line per slice for port 0, one cached line per slice for each other port
  std::vector<uint64_t> cold;
  std::vector<std::vector<uint64_t>> probe(kPorts);
  for (int s = 0; s < slices; s++) cold.push_back(line_in(sim, s, 3, 0, kCongestLines));
  for (int p = 1; p < kPorts; p++) {
    for (int s = 0; s < slices; s++) probe[p].push_back(line_in(sim, s, 8 + p, 0, kProbeLines));
  }
  for (int p = 1; p < kPorts; p++) {
    for (uint64_t line : probe[p]) sim.submit(sim.read(p, 0, line * kLineBytes, 1, 5));
  }
  sim.drain();
  sim.run(100);

  int quiet_count = 0;
  const uint64_t quiet = probe_reads(sim, probe, 400, &quiet_count);
  sim.run(100);

  // port 0: four reads of each cold line, so that every fill answers four targets at once
  sim.masters[0].rready_percent = 0;
  const uint64_t start = sim.now;
  std::vector<TxnP> congest;
  for (int round = 0; round < 4; round++) {
    for (int s = 0; s < slices; s++) {
      congest.push_back(sim.read(0, (round * slices + s) % 64, cold[s] * kLineBytes, 1, 5));
      sim.submit(congest.back());
    }
  }
  sim.wait_until([&] { return sim.now >= start + kLatency - 10; }, kLatency + 10, "probe start");
  int loaded_count = 0;
  const uint64_t loaded = probe_reads(sim, probe, 200, &loaded_count);

  // port 0's lines all reached its read buffer while its R channel stayed stalled
  sim.masters[0].rready_percent = 100;
  sim.drain();
  for (const TxnP& x : congest) {
    if (!x->done) fail("port 0 read %#llx did not complete", (unsigned long long)x->addr);
  }
  printf("rsp_port_isolation: other ports' worst hit latency %llu cycles over %d reads with port 0 idle, %llu "
         "cycles over %d reads with port 0 stalled and loaded (bound %llu)\n",
         (unsigned long long)quiet, quiet_count, (unsigned long long)loaded, loaded_count,
         (unsigned long long)kBound);
  if (loaded > kBound) {
    fail("a read hit on a port without stalls took %llu cycles while port 0 was stalled (bound %llu)",
         (unsigned long long)loaded, (unsigned long long)kBound);
  }
}

}  // namespace idl
