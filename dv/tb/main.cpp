#include <unistd.h>

#include <chrono>
#include <csignal>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "harness.h"
#include "tests.h"
#include "verilated.h"

#ifndef IDL_TB_SLICES
#define IDL_TB_SLICES 16
#endif
#ifndef IDL_TB_SETS
#define IDL_TB_SETS 1024
#endif

namespace idl {
std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> tests;
  return tests;
}
}  // namespace idl

using namespace idl;

// cycle count of the running test, for the line written when the CPU-time or wall-clock limit ends it
static const volatile uint64_t* running_cycles = nullptr;

static void on_terminate(int signal) {
  char text[64];
  char digits[24];
  int length = 0;
  uint64_t value = running_cycles ? *running_cycles : 0;
  do {
    digits[length++] = static_cast<char>('0' + value % 10);
    value /= 10;
  } while (value);
  const char prefix[] = "cycles ";
  const char suffix[] = " when stopped by a signal\n";
  size_t used = 0;
  for (size_t i = 0; i + 1 < sizeof prefix; i++) text[used++] = prefix[i];
  while (length) text[used++] = digits[--length];
  for (size_t i = 0; i + 1 < sizeof suffix; i++) text[used++] = suffix[i];
  ssize_t written = write(STDOUT_FILENO, text, used);
  (void)written;
  _exit(128 + signal);
}

static const char* build_name(TestBuild build) {
  switch (build) {
    case TestBuild::full_size: return "full";
    case TestBuild::sixteen_slices: return "sixteen";
    default: return "any";
  }
}

static int usage() {
  fprintf(stderr, "usage: tb TEST [--seed N] [--max-cycles N] [--progress N] [--verbose] | --list\n");
  return 2;
}

int main(int argc, char** argv) {
  if (argc < 2) return usage();
  setvbuf(stdout, nullptr, _IOLBF, 0);
  const bool full_build = IDL_TB_SLICES == 16 && IDL_TB_SETS == 1024;
  if (!strcmp(argv[1], "--list")) {
    for (const TestCase& t : test_registry()) printf("%s %s\n", t.name.c_str(), build_name(t.build));
    return 0;
  }
  const TestCase* test = nullptr;
  for (const TestCase& t : test_registry()) {
    if (t.name == argv[1]) test = &t;
  }
  if (!test) {
    fprintf(stderr, "unknown test %s\n", argv[1]);
    return usage();
  }
  Options opt;
  opt.test = test->name;
  opt.seed = test->seed;
  opt.num_slices = IDL_TB_SLICES;
  opt.sets = IDL_TB_SETS;
  for (int i = 2; i < argc; i++) {
    if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      opt.seed = static_cast<uint32_t>(strtoul(argv[++i], nullptr, 0));
    } else if (!strcmp(argv[i], "--verbose")) {
      opt.verbose = true;
    } else if (!strcmp(argv[i], "--zero-init")) {
      opt.zero_init = true;
    } else if (!strcmp(argv[i], "--no-bound")) {
      opt.no_bound = true;
    } else if (!strcmp(argv[i], "--progress") && i + 1 < argc) {
      opt.progress = strtoull(argv[++i], nullptr, 0);
    } else if (!strcmp(argv[i], "--max-cycles") && i + 1 < argc) {
      opt.max_cycles = strtoull(argv[++i], nullptr, 0);
    }
  }
  if ((test->build == TestBuild::full_size && !full_build) || (test->build == TestBuild::sixteen_slices && IDL_TB_SLICES != 16)) {
    printf("FAIL %s: needs the %s build, this one has %d slices of %d sets\n", test->name.c_str(), build_name(test->build),
           IDL_TB_SLICES, IDL_TB_SETS);
    return 1;
  }

  // random initial state of every flop and memory, from the test's seed
  const std::string seed_arg = "+verilator+seed+" + std::to_string(opt.seed);
  std::vector<const char*> vargs = {argv[0], "+verilator+rand+reset+2", seed_arg.c_str()};
  if (opt.zero_init) vargs.resize(1);
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(static_cast<int>(vargs.size()), vargs.data());
  ctx->fatalOnError(false);
  Verilated::threadContextp(ctx.get());

  int rc = 0;
  uint64_t cycles = 0;
  const auto start = std::chrono::steady_clock::now();
  try {
    Sim sim(opt, ctx.get());
    if (opt.no_bound) sim.bound_check = false;
    running_cycles = &sim.now;
    signal(SIGTERM, on_terminate);
    signal(SIGXCPU, on_terminate);
    try {
      test->body(sim);
    } catch (const TestFailure&) {
      cycles = sim.now;
      running_cycles = nullptr;
      throw;
    }
    cycles = sim.now;
    running_cycles = nullptr;
    if (sim.misses.empty()) {
      printf("PASS %s\n", test->name.c_str());
    } else {
      // every check passed, and the result line lists the figures missed
      std::string names;
      for (const Miss& miss : sim.misses) {
        if (miss.name == "completion_bound") {
          printf("MISS %s completion_bound: %llu transactions completed past it, the worst by %llu cycles, %s\n",
                 test->name.c_str(), (unsigned long long)miss.count, (unsigned long long)miss.excess, miss.text.c_str());
        }
        names += " " + miss.name;
      }
      printf("MISSED %s:%s\n", test->name.c_str(), names.c_str());
      rc = kMissedStatus;
    }
  } catch (const TestFailure& e) {
    printf("FAIL %s: %s\n", test->name.c_str(), e.what());
    rc = 1;
  }

  // simulated cycles and their rate, for the run's timing
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  printf("cycles %llu in %.1f s, %.0f per second\n", static_cast<unsigned long long>(cycles), seconds,
         seconds > 0 ? cycles / seconds : 0.0);
  fflush(stdout);
  return rc;
}
