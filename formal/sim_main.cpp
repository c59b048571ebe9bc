#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <type_traits>

#include "verilated.h"
#include "Vformal.h"

namespace {

constexpr uint64_t kResetCycles = 4;
constexpr uint32_t kResetOdds = 4096;

// a run that never swaps or retires has checked nothing, so it fails
constexpr uint64_t kMinSwaps = 50;
constexpr uint64_t kMinRetires = 50;
constexpr uint64_t kMinReads = 50;

// the route, lane and write proofs count their own events in the same four fields
#if defined(ILM_FORMAL_PROOF_route)
constexpr const char* kNames[4] = {"jobs", "slots", "uplink jobs", "downlink jobs"};
#elif defined(ILM_FORMAL_PROOF_lanes)
constexpr const char* kNames[4] = {"jobs", "lane 0 jobs", "lane 1 jobs", "walks"};
#elif defined(ILM_FORMAL_PROOF_write)
constexpr const char* kNames[4] = {"headers", "jobs written", "detection jobs written",
                                   "jobs written with four behind"};
#else
constexpr const char* kNames[4] = {"commits", "swaps", "retires", "reads"};
#endif

struct Activity {
  uint64_t commits = 0;
  uint64_t swaps = 0;
  uint64_t retires = 0;
  uint64_t reads = 0;

  // the counters restart at every reset, so they are added up before each one
  void add(uint64_t packed) {
    commits += (packed >> 48) & 0xffff;
    swaps += (packed >> 32) & 0xffff;
    retires += (packed >> 16) & 0xffff;
    reads += packed & 0xffff;
  }
};

// a stimulus of one word is a plain integer, a longer one an array of words
template <typename Bits>
void fill_stimulus(Bits& bits, std::mt19937_64& random) {
  if constexpr (std::is_integral_v<Bits>) {
    bits = static_cast<uint32_t>(random());
  } else {
    for (size_t word = 0; word < sizeof(bits) / sizeof(uint32_t); ++word) {
      bits[word] = static_cast<uint32_t>(random());
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "--seed=", 7) == 0) {
      seed = std::strtoull(argv[i] + 7, nullptr, 10);
    } else if (std::strncmp(argv[i], "--cycles=", 9) == 0) {
      cycles = std::strtoull(argv[i] + 9, nullptr, 10);
    }
  }

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vformal>(context.get());
  std::mt19937_64 random(seed);

  Activity total;
  uint64_t resets = 0;
  uint32_t reset_left = kResetCycles;
  // a falling edge, so the asynchronous reset acts before the first clock samples any assertion
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->eval();

  for (uint64_t cycle = 0; cycle < cycles && !context->gotFinish(); ++cycle) {
    if (reset_left == 0 && random() % kResetOdds == 0) {
      total.add(top->activity);
      reset_left = 1 + random() % 3;
      ++resets;
    }
    top->rst_n = reset_left == 0;
    if (reset_left > 0) {
      --reset_left;
    }
    fill_stimulus(top->stim_bits, random);
    top->eval();
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    context->timeInc(1);
  }

  top->final();
  if (context->gotError() || context->gotFinish()) {
    std::printf("FAIL seed %llu: assertion failed\n", static_cast<unsigned long long>(seed));
    return 1;
  }

  total.add(top->activity);
  std::printf("seed %llu: %llu cycles, %llu resets, %llu %s, %llu %s, %llu %s, %llu %s\n",
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(resets), static_cast<unsigned long long>(total.commits),
              kNames[0], static_cast<unsigned long long>(total.swaps), kNames[1],
              static_cast<unsigned long long>(total.retires), kNames[2],
              static_cast<unsigned long long>(total.reads), kNames[3]);
  if (total.swaps < kMinSwaps || total.retires < kMinRetires || total.reads < kMinReads) {
    std::printf("FAIL seed %llu: too little activity to check\n", static_cast<unsigned long long>(seed));
    return 1;
  }
  std::printf("PASS seed %llu\n", static_cast<unsigned long long>(seed));
  return 0;
}
