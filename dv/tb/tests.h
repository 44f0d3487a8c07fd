#pragma once

#include <algorithm>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"

namespace idl {

// the build a test runs on
enum class TestBuild {
  full_size,       // 16 slices of 1,024 sets
  sixteen_slices,  // 16 slices, any number of sets
  any_slices       // any slice count and number of sets, run on the four-slice build
};

struct TestCase {
  std::string name;
  uint32_t seed;
  TestBuild build;
  std::function<void(Sim&)> body;
};

std::vector<TestCase>& test_registry();

// The slice that stands for slice s of the 16-slice build in a build of any slice count, in the same order.
inline int scaled_slice(const Sim& sim, int slice) { return slice * sim.opt.num_slices / 16; }

struct TestRegistrar {
  TestRegistrar(const char* name, uint32_t seed, TestBuild build, std::function<void(Sim&)> body) {
    test_registry().push_back({name, seed, build, std::move(body)});
  }
};

// The third argument names the build: true for the full size, false for 16 slices, any for any slice count.
// make reads it from the registration line to pick the build that runs the test.
#define IDL_TEST_BUILD_true TestBuild::full_size
#define IDL_TEST_BUILD_false TestBuild::sixteen_slices
#define IDL_TEST_BUILD_any TestBuild::any_slices

// an eight-byte little-endian AtomicLoad or AtomicStore ADD, registered in the model at its acceptance
TxnP atomic_add8(Sim& sim, Rng& r, int port, int id, uint64_t addr, bool load);

// whether every transaction of a list has completed
inline bool all_done(const std::vector<TxnP>& txns) {
  return std::all_of(txns.begin(), txns.end(), [](const TxnP& x) { return x->done; });
}

#define IDL_TEST(name, seed, build) \
  static void test_##name(Sim& sim); \
  static TestRegistrar registrar_##name(#name, seed, IDL_TEST_BUILD_##build, test_##name); \
  static void test_##name(Sim& sim)

}  // namespace idl
