// =============================================================================
// tb_lx_ucm.cpp : lx_ucm unit testbench with a reference matcher
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlx_ucm.h"
#include "verilated.h"
#include "../lx_signal_bits.h"

// ---- Build parameters ---------------------------------------------------------
#ifndef LX_PORTS
#define LX_PORTS 64
#endif
#ifndef LX_CLASSES
#define LX_CLASSES 4
#endif
#ifndef LX_SLOT_CYCLES
#define LX_SLOT_CYCLES 12
#endif

namespace {

constexpr int kPorts = LX_PORTS;
constexpr int kClasses = LX_CLASSES;
constexpr int kSlotCycles = LX_SLOT_CYCLES;
constexpr int kIterations = (kSlotCycles - 3) / 2;
constexpr int kMergeCycle = kSlotCycles - 2;

constexpr int bits_for(int count) {
  int width = 0;
  while ((1 << width) < count) width++;
  return width < 1 ? 1 : width;
}

constexpr int kPortW = bits_for(kPorts);
constexpr int kClassW = bits_for(kClasses);
constexpr int kMatchW = 1 + kPortW + kClassW + 1;
constexpr int kInGrantW = kPorts + kMatchW;
constexpr int kOutGrantW = 1 + 1 + kPortW;

// ---- Reference matcher -----------------------------------------------------------
struct Pair {
  bool valid = false;
  int port = 0;
  int cls = 0;
  bool first = false;
};

struct Reference {
  std::vector<std::vector<int>> grant_pointer;   // [output][class]
  std::vector<std::vector<int>> accept_pointer;  // [input][class]

  Reference() { reset(); }

  void reset() {
    grant_pointer.assign(kPorts, std::vector<int>(kClasses, 0));
    accept_pointer.assign(kPorts, std::vector<int>(kClasses, 0));
  }

  // request[i][o] holds one bit per class
  std::vector<Pair> match(const std::vector<std::vector<uint8_t>>& request,
                          const std::vector<bool>& in_eligible,
                          const std::vector<bool>& out_eligible) const {
    std::vector<Pair> result(kPorts);
    std::vector<bool> out_matched(kPorts, false);

    // Highest requested class of each pair, -1 for none
    std::vector<std::vector<int>> top(kPorts, std::vector<int>(kPorts, -1));
    for (int i = 0; i < kPorts; i++) {
      for (int o = 0; o < kPorts; o++) {
        if (!in_eligible[i] || !out_eligible[o]) continue;
        for (int c = kClasses - 1; c >= 0; c--) {
          if ((request[i][o] >> c) & 1) {
            top[i][o] = c;
            break;
          }
        }
      }
    }

    for (int iteration = 1; iteration <= kIterations; iteration++) {
      // Grant: per output, the highest class, then round robin from g[o][c]
      std::vector<int> granted_input(kPorts, -1);
      for (int o = 0; o < kPorts; o++) {
        if (out_matched[o]) continue;
        int best = -1;
        for (int i = 0; i < kPorts; i++) {
          if (!result[i].valid && top[i][o] > best) best = top[i][o];
        }
        if (best < 0) continue;
        for (int step = 0; step < kPorts; step++) {
          const int i = (grant_pointer[o][best] + step) % kPorts;
          if (!result[i].valid && top[i][o] == best) {
            granted_input[o] = i;
            break;
          }
        }
      }

      // Accept: per input, the highest granted class, then round robin from a[i][c]
      for (int i = 0; i < kPorts; i++) {
        if (result[i].valid) continue;
        int best = -1;
        for (int o = 0; o < kPorts; o++) {
          if (granted_input[o] == i && top[i][o] > best) best = top[i][o];
        }
        if (best < 0) continue;
        for (int step = 0; step < kPorts; step++) {
          const int o = (accept_pointer[i][best] + step) % kPorts;
          if (granted_input[o] == i && top[i][o] == best) {
            result[i] = Pair{true, o, best, iteration == 1};
            out_matched[o] = true;
            break;
          }
        }
      }
    }
    return result;
  }

  // Only first-iteration pairs of the final matching move pointers
  void update(const std::vector<Pair>& final_pairs) {
    for (int i = 0; i < kPorts; i++) {
      const Pair& pair = final_pairs[i];
      if (!pair.valid || !pair.first) continue;
      grant_pointer[pair.port][pair.cls] = (i + 1) % kPorts;
      accept_pointer[i][pair.cls] = (pair.port + 1) % kPorts;
    }
  }
};

// ---- Final matching as lx_merge would present it ---------------------------------
struct FinalMatching {
  bool valid = false;
  bool owns_slot = false;
  std::vector<Pair> uc = std::vector<Pair>(kPorts);
  std::vector<uint64_t> mc_served = std::vector<uint64_t>(kPorts, 0);
  std::vector<int> out_source = std::vector<int>(kPorts, -1);
  std::vector<bool> out_mc = std::vector<bool>(kPorts, false);
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : random_(seed), dut_(new Vlx_ucm) {}

  int errors() const { return errors_; }
  int checks() const { return checks_; }

  void run(int slots) {
    reset(3);
    for (int slot = 0; slot < 4; slot++) idle_slot(slot == 3);
    running_ = true;
    slot_number_ = 0;
    for (int slot = 0; slot < slots && errors_ < 10; slot++) {
      if (slot > 0 && random_() % 400 == 0) {
        reset(1 + random_() % 4);
        for (int idle = 0; idle < 2; idle++) idle_slot(idle == 1);
        running_ = true;
        slot_number_ = 0;
      }
      running_slot();
    }
  }

 private:
  std::mt19937 random_;
  std::unique_ptr<Vlx_ucm> dut_;
  Reference reference_;
  FinalMatching final_;
  bool running_ = false;
  uint32_t slot_number_ = 0;
  int errors_ = 0;
  int checks_ = 0;

  bool chance(int percent) { return static_cast<int>(random_() % 100) < percent; }

  // The ahead view is the timebase of the next cycle. The slot after this one
  // runs when next_running is set and then carries next_slot.
  void drive_ahead(int cycle, int length, bool next_running, uint32_t next_slot) {
    const bool ends = cycle == length - 1;
    const bool running = ends ? next_running : running_;
    const int next_cycle = ends ? 0 : cycle + 1;
    const uint32_t slot = ends ? next_slot : slot_number_;
    uint32_t ahead = 0;
    put_bits(ahead, 23, 1, running);
    put_bits(ahead, 22, 1, ends);
    put_bits(ahead, 21, 1, !ends && next_cycle == length - 1);
    put_bits(ahead, 16, 5, next_cycle);
    put_bits(ahead, 0, 16, running ? slot : 0);
    dut_->slot_all_ahead = ahead;
  }

  void clock() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }

  void reset(int cycles) {
    running_ = false;
    reference_.reset();
    final_ = FinalMatching();
    dut_->rst_n = 0;
    dut_->clk = 0;
    drive_final(true);
    dut_->eval();
    for (int cycle = 0; cycle < cycles; cycle++) clock();
    dut_->rst_n = 1;
    dut_->eval();
  }

  // ---- Stimulus ----------------------------------------------------------------
  void drive_request(const std::vector<std::vector<uint8_t>>& request) {
    for (int i = 0; i < kPorts; i++) {
      for (int o = 0; o < kPorts; o++) {
        put_bits(dut_->voq_ucm_request, (i * kPorts + o) * kClasses, kClasses, request[i][o]);
      }
    }
  }

  // lx_ucm loads the input mask at the end of c0, so it is driven in c0 only
  void drive_in_mask(const std::vector<bool>& in_mask) {
    for (int port = 0; port < kPorts; port++) {
      put_bits(dut_->cred_ucm_in_mask_next, port, 1, in_mask[port]);
    }
  }

  void drive_out_mask(const std::vector<bool>& out_mask) {
    for (int port = 0; port < kPorts; port++) {
      put_bits(dut_->cred_all_out_mask, port, 1, out_mask[port]);
    }
  }

  void drive_noise() {
    for (int i = 0; i < kPorts; i++) {
      for (int o = 0; o < kPorts; o++) {
        put_bits(dut_->voq_ucm_request, (i * kPorts + o) * kClasses, kClasses, random_());
      }
      put_bits(dut_->cred_ucm_in_mask_next, i, 1, random_() & 1);
      put_bits(dut_->cred_all_out_mask, i, 1, random_() & 1);
    }
  }

  template <typename T>
  void put_noise(T& signal, int lsb, int width) {
    for (int offset = 0; offset < width; offset += 32) {
      put_bits(signal, lsb + offset, std::min(32, width - offset), random_());
    }
  }

  // The final matching is only sampled in c0, so other cycles carry noise.
  void drive_final(bool real) {
    const uint64_t info_valid = real ? final_.valid : (random_() & 1);
    const uint64_t info_owns = real ? final_.owns_slot : (random_() & 1);
    put_bits(dut_->merge_all_info, 34, 1, info_valid);
    put_bits(dut_->merge_all_info, 33, 1, info_owns);
    for (int i = 0; i < kPorts; i++) {
      const int base = i * kInGrantW;
      const Pair& pair = final_.uc[i];
      if (real) {
        put_bits(dut_->merge_all_in_grant, base + kMatchW, kPorts, final_.mc_served[i]);
        put_bits(dut_->merge_all_in_grant, base + 1 + kClassW + kPortW, 1, pair.valid);
        put_bits(dut_->merge_all_in_grant, base + 1 + kClassW, kPortW, pair.valid ? pair.port : 0);
        put_bits(dut_->merge_all_in_grant, base + 1, kClassW, pair.valid ? pair.cls : 0);
        put_bits(dut_->merge_all_in_grant, base, 1, pair.valid && pair.first);
      } else {
        put_noise(dut_->merge_all_in_grant, base, kInGrantW);
      }
    }
    for (int o = 0; o < kPorts; o++) {
      const int base = o * kOutGrantW;
      if (real) {
        const bool valid = final_.out_source[o] >= 0;
        put_bits(dut_->merge_all_out_grant, base + 1 + kPortW, 1, valid);
        put_bits(dut_->merge_all_out_grant, base + kPortW, 1, valid && final_.out_mc[o]);
        put_bits(dut_->merge_all_out_grant, base, kPortW, valid ? final_.out_source[o] : 0);
      } else {
        put_noise(dut_->merge_all_out_grant, base, kOutGrantW);
      }
    }
  }

  // ---- Checks --------------------------------------------------------------------
  void check_idle(const char* where) {
    for (int i = 0; i < kPorts; i++) {
      checks_++;
      if (get_bits(dut_->ucm_merge_match, i * kMatchW + kMatchW - 1, 1)) {
        report(where, i, "match valid while stopped");
      }
    }
  }

  void check_match(const std::vector<Pair>& expected, int cycle) {
    for (int i = 0; i < kPorts; i++) {
      const int base = i * kMatchW;
      Pair actual;
      actual.valid = get_bits(dut_->ucm_merge_match, base + kMatchW - 1, 1);
      actual.port = static_cast<int>(get_bits(dut_->ucm_merge_match, base + 1 + kClassW, kPortW));
      actual.cls = static_cast<int>(get_bits(dut_->ucm_merge_match, base + 1, kClassW));
      actual.first = get_bits(dut_->ucm_merge_match, base, 1);
      const Pair& want = expected[i];
      checks_++;
      const bool same = (actual.valid == want.valid) &&
                        (!want.valid || (actual.port == want.port && actual.cls == want.cls &&
                                         actual.first == want.first));
      if (!same) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "cycle %d: got valid %d port %d class %d first %d, expected %d %d %d %d",
                      cycle, actual.valid, actual.port, actual.cls, actual.first, want.valid,
                      want.port, want.cls, want.first);
        report("match", i, text);
      }
    }
  }

  void report(const char* where, int port, const std::string& text) {
    errors_++;
    if (errors_ <= 10) {
      std::printf("ERROR slot %u %s input %d: %s\n", slot_number_, where, port, text.c_str());
    }
  }

  // ---- Slot sequences ------------------------------------------------------------
  int slot_length() {
    const int roll = static_cast<int>(random_() % 10);
    if (roll == 0) return kSlotCycles - 1;
    if (roll == 1) return kSlotCycles + 1;
    return kSlotCycles;
  }

  // The sync pulse that starts the scheduler may cut the stopped slot short
  void idle_slot(bool next_running) {
    const int length = next_running ? 1 + static_cast<int>(random_() % kSlotCycles) : kSlotCycles;
    for (int cycle = 0; cycle < length; cycle++) {
      drive_ahead(cycle, length, next_running, 0);
      drive_noise();
      drive_final(false);
      dut_->eval();
      check_idle("stopped");
      clock();
    }
  }

  void make_load(std::vector<std::vector<uint8_t>>& request, std::vector<bool>& in_mask,
                 std::vector<bool>& out_mask) {
    static const int kDensity[] = {3, 10, 30, 60, 95};
    const int density = kDensity[random_() % 5];
    const int hole = chance(30) ? 10 : 0;
    const uint8_t class_mask = static_cast<uint8_t>((1u << kClasses) - 1);
    const bool single_class = chance(25);
    const int fixed_class = static_cast<int>(random_() % kClasses);
    for (int i = 0; i < kPorts; i++) {
      for (int o = 0; o < kPorts; o++) {
        uint8_t bits = 0;
        if (chance(density)) {
          bits = single_class ? static_cast<uint8_t>(1u << fixed_class)
                              : static_cast<uint8_t>(random_() & class_mask);
          if (bits == 0) bits = 1;
        }
        request[i][o] = bits;
      }
      in_mask[i] = !chance(hole);
      out_mask[i] = !chance(hole);
    }
  }

  void running_slot() {
    const int length = slot_length();
    std::vector<std::vector<uint8_t>> request(kPorts, std::vector<uint8_t>(kPorts, 0));
    std::vector<bool> in_mask(kPorts, true);
    std::vector<bool> out_mask(kPorts, true);
    make_load(request, in_mask, out_mask);

    // Pointers move at b(m) from the final matching of M(m - 1)
    if (final_.valid) reference_.update(final_.uc);
    const std::vector<Pair> expected = reference_.match(request, in_mask, out_mask);

    for (int cycle = 0; cycle < length; cycle++) {
      drive_ahead(cycle, length, true, (slot_number_ + 1) & 0xFFFF);
      drive_noise();
      if (cycle == 0) {
        drive_in_mask(in_mask);
        drive_final(true);
      } else {
        drive_request(request);
        drive_out_mask(out_mask);
        drive_final(false);
      }
      dut_->eval();
      if (cycle >= kMergeCycle) check_match(expected, cycle);
      clock();
    }

    build_final(expected);
    slot_number_ = (slot_number_ + 1) & 0xFFFF;
  }

  // Drop some pairs and add multicast grants as a merge would
  void build_final(const std::vector<Pair>& matched) {
    final_ = FinalMatching();
    final_.valid = true;
    final_.owns_slot = !chance(5);
    if (!final_.owns_slot) return;
    const int drop = chance(50) ? 0 : 30;
    std::vector<bool> out_used(kPorts, false);
    std::vector<bool> in_used(kPorts, false);
    for (int i = 0; i < kPorts; i++) {
      if (matched[i].valid && !chance(drop)) {
        final_.uc[i] = matched[i];
        final_.out_source[matched[i].port] = i;
        out_used[matched[i].port] = true;
        in_used[i] = true;
      }
    }
    for (int o = 0; o < kPorts; o++) {
      if (out_used[o] || !chance(20)) continue;
      const int i = static_cast<int>(random_() % kPorts);
      if (in_used[i]) continue;
      final_.mc_served[i] |= 1ull << o;
      final_.out_source[o] = i;
      final_.out_mc[o] = true;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  int slots = 3000;
  for (int index = 1; index < argc; index++) {
    const std::string argument = argv[index];
    if (argument.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(argument.substr(6)));
    if (argument.rfind("+slots=", 0) == 0) slots = std::stoi(argument.substr(7));
  }

  Bench bench(seed);
  bench.run(slots);

  std::printf("lx_ucm PORTS %d CLASSES %d SLOT_CYCLES %d seed %u: %d checks, %d errors\n", kPorts,
              kClasses, kSlotCycles, seed, bench.checks(), bench.errors());
  const bool pass = bench.errors() == 0 && bench.checks() > 0;
  std::printf("%d passed, %d failed\n", pass ? 1 : 0, pass ? 0 : 1);
  return pass ? 0 : 1;
}
