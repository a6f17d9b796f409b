// =============================================================================
// lx_unit_bench.h : clock, timebase and run options of C++ unit benches
// =============================================================================

#ifndef LX_UNIT_BENCH_H
#define LX_UNIT_BENCH_H

#include <cstdint>
#include <random>
#include <string>

#include "lx_signal_bits.h"

// ---- Signal sizes ------------------------------------------------------------
template <typename T>
constexpr int words_of() {
  return static_cast<int>((sizeof(T) + 3) / 4);
}

// ---- Clock -------------------------------------------------------------------
template <typename Dut>
void clock_cycle(Dut& dut) {
  dut.clk = 1;
  dut.eval();
  dut.clk = 0;
  dut.eval();
}

// ---- Timebase ----------------------------------------------------------------
// lx_timebase_t fields above the 16-bit slot number
constexpr int kTimebaseRunning = 23;
constexpr int kTimebaseStart   = 22;
constexpr int kTimebaseLast    = 21;
constexpr int kTimebaseCycle   = 16;

inline uint32_t timebase_word(bool running, bool start, bool last, int cycle, uint32_t slot) {
  uint32_t word = 0;
  put_bits(word, kTimebaseRunning, 1, running);
  put_bits(word, kTimebaseStart, 1, start);
  put_bits(word, kTimebaseLast, 1, last);
  put_bits(word, kTimebaseCycle, 5, cycle);
  put_bits(word, 0, 16, running ? slot : 0);
  return word;
}

// One slot in ten is shortened by re-sync and one in ten lengthened
inline int random_slot_length(std::mt19937& random, int slot_cycles) {
  const int roll = static_cast<int>(random() % 10);
  if (roll == 0) return slot_cycles - 1;
  if (roll == 1) return slot_cycles + 1;
  return slot_cycles;
}

// ---- Run options -------------------------------------------------------------
inline void read_run_options(int argc, char** argv, uint32_t& seed, int& slots) {
  for (int index = 1; index < argc; index++) {
    const std::string argument = argv[index];
    if (argument.rfind("+seed=", 0) == 0) {
      seed = static_cast<uint32_t>(std::stoul(argument.substr(6)));
    }
    if (argument.rfind("+slots=", 0) == 0) slots = std::stoi(argument.substr(7));
  }
}

#endif
