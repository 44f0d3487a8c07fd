#pragma once

#include <functional>
#include <string>
#include <vector>

#include "harness.h"

namespace idl {

struct TestCase {
  std::string name;
  uint32_t seed;
  bool full_size;  // needs the full-size build
  std::function<void(Sim&)> body;
};

std::vector<TestCase>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, uint32_t seed, bool full_size, std::function<void(Sim&)> body) {
    test_registry().push_back({name, seed, full_size, std::move(body)});
  }
};

#define IDL_TEST(name, seed, full) \
  static void test_##name(Sim& sim); \
  static TestRegistrar registrar_##name(#name, seed, full, test_##name); \
  static void test_##name(Sim& sim)

}  // namespace idl
