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
#include "../lx_unit_bench.h"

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
#ifndef LX_PLANES
#define LX_PLANES 1
#endif

namespace {

constexpr int kPorts = LX_PORTS;
constexpr int kClasses = LX_CLASSES;
constexpr int kSlotCycles = LX_SLOT_CYCLES;
constexpr int kPlanes = LX_PLANES;
constexpr int kIterations = (kSlotCycles - 3) / 2;
constexpr int kFirstIterations = (kIterations + 1) / 2;
constexpr int kMergeCycle = kSlotCycles - 2;
constexpr bool kSpeedupAvailable = kSlotCycles >= 12;
constexpr int kSubslots = 2;

constexpr int bits_for(int count) {
  int width = 0;
  while ((1 << width) < count) width++;
  return width < 1 ? 1 : width;
}

constexpr int kPortW = bits_for(kPorts);
constexpr int kClassW = bits_for(kClasses);
constexpr int kPlaneW = bits_for(kPlanes);
constexpr int kMatchW = 1 + kPortW + kClassW + 1;
constexpr int kOutGrantW = 1 + 1 + kPortW;

// lx_in_grant_t from the least significant end: uc[0], uc[1], mc_subslot, mc_served
constexpr int kInGrantMcSubslot = kSubslots * kMatchW;
constexpr int kInGrantMcServed = kInGrantMcSubslot + kSubslots;
constexpr int kInGrantW = kInGrantMcServed + kPorts;

// lx_cfg_t from the least significant end: rx and tx lane enables,
// plane_enable, launch_offset, out_enable, in_enable, 21 bits of slot ratio
// and weights, mc_j, 21 bits of lead, delay and sync fields, then speedup and
// enable
constexpr int kCfgSpeedup = 2 * kPlanes * kPorts + kPlanes + 8 * kPorts + 21 + 7 + 21;
constexpr int kCfgW = kCfgSpeedup + 2;

// lx_turn_t from the least significant end: working, then plane per matching.
// lx_match_info_t ends in the turn, below data_slot, slot and three flags.
constexpr int kTurnW = kSubslots + kSubslots * kPlaneW;
constexpr int kInfoOwns = kTurnW + 33;
constexpr int kInfoValid = kInfoOwns + 1;
constexpr int kInfoW = kInfoValid + 1;

// ---- Reference matcher -----------------------------------------------------------
struct Pair {
  bool valid = false;
  int port = 0;
  int cls = 0;
  bool first = false;
};

using Matrix = std::vector<std::vector<uint8_t>>;
using Pairs = std::vector<Pair>;

struct Reference {
  // One pointer set per sub-slot, [set][output or input][class]
  std::vector<std::vector<std::vector<int>>> grant_pointer;
  std::vector<std::vector<std::vector<int>>> accept_pointer;

  Reference() { reset(); }

  void reset() {
    const std::vector<std::vector<int>> zero(kPorts, std::vector<int>(kClasses, 0));
    grant_pointer.assign(kSubslots, zero);
    accept_pointer.assign(kSubslots, zero);
  }

  // request[i][o] holds one bit per class
  Pairs match(const Matrix& request, const std::vector<bool>& in_eligible,
              const std::vector<bool>& out_eligible, int set, int iterations) const {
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

    for (int iteration = 1; iteration <= iterations; iteration++) {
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
          const int i = (grant_pointer[set][o][best] + step) % kPorts;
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
          const int o = (accept_pointer[set][i][best] + step) % kPorts;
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

  // M(m,1) requests every VOQ with two cells and every other VOQ that M(m,0) left alone
  static Matrix second_request(const Matrix& request, const Matrix& second, const Pairs& first) {
    Matrix result(kPorts, std::vector<uint8_t>(kPorts, 0));
    for (int i = 0; i < kPorts; i++) {
      for (int o = 0; o < kPorts; o++) {
        uint8_t taken = 0;
        if (first[i].valid && first[i].port == o) taken = static_cast<uint8_t>(1u << first[i].cls);
        result[i][o] = static_cast<uint8_t>(second[i][o] | (request[i][o] & ~taken));
      }
    }
    return result;
  }

  // Normal mode, and a speedup turn with one working plane, run every
  // iteration as M(m,0) and leave M(m,1) empty
  std::vector<Pairs> slot(bool split, const Matrix& request, const Matrix& second,
                          const std::vector<std::vector<bool>>& in_eligible,
                          const std::vector<std::vector<bool>>& out_eligible) const {
    std::vector<Pairs> result(kSubslots, Pairs(kPorts));
    if (!split) {
      result[0] = match(request, in_eligible[0], out_eligible[0], 0, kIterations);
      return result;
    }
    result[0] = match(request, in_eligible[0], out_eligible[0], 0, kFirstIterations);
    result[1] = match(second_request(request, second, result[0]), in_eligible[1],
                      out_eligible[1], 1, kIterations - kFirstIterations);
    return result;
  }

  // Only first-iteration pairs of the final matching move the set of their sub-slot
  void update(const std::vector<Pairs>& final_pairs) {
    for (int set = 0; set < kSubslots; set++) {
      for (int i = 0; i < kPorts; i++) {
        const Pair& pair = final_pairs[set][i];
        if (!pair.valid || !pair.first) continue;
        grant_pointer[set][pair.port][pair.cls] = (i + 1) % kPorts;
        accept_pointer[set][i][pair.cls] = (pair.port + 1) % kPorts;
      }
    }
  }
};

// ---- Final matching as lx_merge would present it ---------------------------------
// Multicast grants are made in sub-slot 0 only.
struct FinalMatching {
  bool valid = false;
  bool owns_slot = false;
  std::vector<Pairs> uc = std::vector<Pairs>(kSubslots, Pairs(kPorts));
  std::vector<uint64_t> mc_served = std::vector<uint64_t>(kPorts, 0);
  std::vector<std::vector<int>> out_source =
      std::vector<std::vector<int>>(kSubslots, std::vector<int>(kPorts, -1));
  std::vector<bool> out_mc = std::vector<bool>(kPorts, false);
};

// ---- Stimulus of one slot ----------------------------------------------------------
// Masks per matching. One-plane builds have one input mask, and out_mask[1]
// is the mask of a second credit. In planes builds working holds the turn's
// working bits, and the masks of a matching without a plane are clear.
struct Load {
  Matrix request = Matrix(kPorts, std::vector<uint8_t>(kPorts, 0));
  Matrix second = Matrix(kPorts, std::vector<uint8_t>(kPorts, 0));
  std::vector<std::vector<bool>> in_mask =
      std::vector<std::vector<bool>>(kSubslots, std::vector<bool>(kPorts, true));
  std::vector<std::vector<bool>> out_mask =
      std::vector<std::vector<bool>>(kSubslots, std::vector<bool>(kPorts, true));
  int working = 3;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : random_(seed), dut_(new Vlx_ucm) {
    static_assert(words_of<decltype(Vlx_ucm::csr_all_cfg_ahead)>() == (kCfgW + 31) / 32,
                  "lx_cfg_t width differs from the bench layout");
    static_assert(words_of<decltype(Vlx_ucm::merge_all_in_grant)>() ==
                      (kPorts * kInGrantW + 31) / 32,
                  "lx_in_grant_t width differs from the bench layout");
    static_assert(words_of<decltype(Vlx_ucm::merge_all_info)>() == (kInfoW + 31) / 32,
                  "lx_match_info_t width differs from the bench layout");
    static_assert(words_of<decltype(Vlx_ucm::ucm_merge_match)>() ==
                      (kSubslots * kPorts * kMatchW + 31) / 32,
                  "unicast match width differs from the bench layout");
  }

  int errors() const { return errors_; }
  int checks() const { return checks_; }
  int speedup_slots() const { return speedup_slots_; }
  int one_plane_slots() const { return one_plane_slots_; }

  void run(int slots) {
    start_run(3, true);
    directed_cases();
    for (int slot = 0; slot < slots && errors_ < 10; slot++) {
      if (slot > 0 && random_() % 400 == 0) start_run(1 + random_() % 4, chance(60));
      running_slot(make_load());
    }
  }

 private:
  std::mt19937 random_;
  std::unique_ptr<Vlx_ucm> dut_;
  Reference reference_;
  FinalMatching final_;
  bool running_ = false;
  bool speedup_bit_ = false;
  uint32_t slot_number_ = 0;
  int errors_ = 0;
  int checks_ = 0;
  int speedup_slots_ = 0;
  int one_plane_slots_ = 0;

  bool chance(int percent) { return static_cast<int>(random_() % 100) < percent; }
  bool speedup() const { return kSpeedupAvailable && speedup_bit_; }

  // A speedup turn splits the iterations only where matching 1 has a plane
  bool split(const Load& load) const { return speedup() && (kPlanes == 1 || (load.working & 2)); }

  // The ahead view is the timebase of the next cycle. The slot after this one
  // runs when next_running is set and then carries next_slot.
  void drive_ahead(int cycle, int length, bool next_running, uint32_t next_slot) {
    const bool ends = cycle == length - 1;
    const bool running = ends ? next_running : running_;
    const int next_cycle = ends ? 0 : cycle + 1;
    const uint32_t slot = ends ? next_slot : slot_number_;
    const bool last = !ends && next_cycle == length - 1;
    dut_->slot_all_ahead = timebase_word(running, ends, last, next_cycle, slot);
  }

  // Every field but speedup carries noise, and builds without the mode see the bit too
  void drive_config(bool speedup_bit) {
    put_noise(dut_->csr_all_cfg_ahead, 0, kCfgW);
    put_bits(dut_->csr_all_cfg_ahead, kCfgSpeedup, 1, speedup_bit);
  }

  void clock() { clock_cycle(*dut_); }

  void reset(int cycles) {
    running_ = false;
    reference_.reset();
    final_ = FinalMatching();
    dut_->rst_n = 0;
    dut_->clk = 0;
    drive_final(true);
    drive_config(random_() & 1);
    dut_->eval();
    for (int cycle = 0; cycle < cycles; cycle++) clock();
    dut_->rst_n = 1;
    dut_->eval();
  }

  // The mode is written while stopped and holds from the last stopped slot on
  void start_run(int reset_cycles, bool speedup_bit) {
    reset(reset_cycles);
    speedup_bit_ = speedup_bit;
    const int idle_slots = 2 + static_cast<int>(random_() % 3);
    for (int idle = 0; idle < idle_slots; idle++) idle_slot(idle == idle_slots - 1);
    running_ = true;
    slot_number_ = 0;
  }

  // ---- Stimulus ----------------------------------------------------------------
  void drive_matrix(const Matrix& request, const Matrix& second) {
    for (int i = 0; i < kPorts; i++) {
      for (int o = 0; o < kPorts; o++) {
        const int lsb = (i * kPorts + o) * kClasses;
        put_bits(dut_->voq_ucm_request, lsb, kClasses, request[i][o]);
        put_bits(dut_->voq_ucm_request_second, lsb, kClasses, second[i][o]);
      }
    }
  }

  // lx_ucm loads the input mask at the end of c0, so its next view is driven
  // in c0 only and the registered masks of lx_cred from c1 on
  void drive_in_mask(const Load& load) {
    for (int port = 0; port < kPorts; port++) {
      const bool any = load.in_mask[0][port] || (kPlanes > 1 && load.in_mask[1][port]);
      put_bits(dut_->cred_ucm_in_mask_next, port, 1, any);
      if (kPlanes == 1) continue;
      for (int matching = 0; matching < kSubslots; matching++) {
        put_bits(dut_->cred_ucm_in_match_next, matching * kPorts + port, 1,
                 load.in_mask[matching][port]);
      }
    }
  }

  // Planes builds give the union and, with K = 2, the intersection of the
  // output masks as the common ones
  void drive_registered_masks(const Load& load) {
    for (int port = 0; port < kPorts; port++) {
      if (kPlanes == 1) {
        put_bits(dut_->cred_all_out_mask, port, 1, load.out_mask[0][port]);
        put_bits(dut_->cred_all_out_mask_second, port, 1, load.out_mask[1][port]);
        continue;
      }
      const bool first = load.out_mask[0][port];
      const bool second = load.out_mask[1][port];
      put_bits(dut_->cred_all_out_mask, port, 1, first || second);
      put_bits(dut_->cred_all_out_mask_second, port, 1, speedup() && first && second);
      for (int matching = 0; matching < kSubslots; matching++) {
        put_bits(dut_->cred_all_in_match, matching * kPorts + port, 1,
                 load.in_mask[matching][port]);
        put_bits(dut_->cred_all_out_match, matching * kPorts + port, 1,
                 load.out_mask[matching][port]);
      }
    }
  }

  // The turn holds through the slot. Its planes are not read.
  void drive_turn(int working) {
    put_noise(dut_->slot_all_turn, 0, kTurnW);
    put_bits(dut_->slot_all_turn, 0, kSubslots, static_cast<uint64_t>(working));
  }

  void drive_noise() {
    for (int i = 0; i < kPorts; i++) {
      for (int o = 0; o < kPorts; o++) {
        const int lsb = (i * kPorts + o) * kClasses;
        put_bits(dut_->voq_ucm_request, lsb, kClasses, random_());
        put_bits(dut_->voq_ucm_request_second, lsb, kClasses, random_());
      }
      put_bits(dut_->cred_ucm_in_mask_next, i, 1, random_() & 1);
      put_bits(dut_->cred_all_out_mask, i, 1, random_() & 1);
      put_bits(dut_->cred_all_out_mask_second, i, 1, random_() & 1);
    }
    put_noise(dut_->cred_ucm_in_match_next, 0, kSubslots * kPorts);
    put_noise(dut_->cred_all_in_match, 0, kSubslots * kPorts);
    put_noise(dut_->cred_all_out_match, 0, kSubslots * kPorts);
    put_noise(dut_->slot_all_turn, 0, kTurnW);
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
    put_bits(dut_->merge_all_info, kInfoValid, 1, info_valid);
    put_bits(dut_->merge_all_info, kInfoOwns, 1, info_owns);
    for (int i = 0; i < kPorts; i++) {
      const int base = i * kInGrantW;
      if (!real) {
        put_noise(dut_->merge_all_in_grant, base, kInGrantW);
        continue;
      }
      put_bits(dut_->merge_all_in_grant, base + kInGrantMcServed, kPorts, final_.mc_served[i]);
      put_bits(dut_->merge_all_in_grant, base + kInGrantMcSubslot, kSubslots,
               final_.mc_served[i] ? 1 : 0);
      for (int subslot = 0; subslot < kSubslots; subslot++) {
        const int lsb = base + subslot * kMatchW;
        const Pair& pair = final_.uc[subslot][i];
        put_bits(dut_->merge_all_in_grant, lsb + 1 + kClassW + kPortW, 1, pair.valid);
        put_bits(dut_->merge_all_in_grant, lsb + 1 + kClassW, kPortW, pair.valid ? pair.port : 0);
        put_bits(dut_->merge_all_in_grant, lsb + 1, kClassW, pair.valid ? pair.cls : 0);
        put_bits(dut_->merge_all_in_grant, lsb, 1, pair.valid && pair.first);
      }
    }
    for (int subslot = 0; subslot < kSubslots; subslot++) {
      for (int o = 0; o < kPorts; o++) {
        const int base = (subslot * kPorts + o) * kOutGrantW;
        if (real) {
          const int source = final_.out_source[subslot][o];
          const bool valid = source >= 0;
          const bool mc = valid && subslot == 0 && final_.out_mc[o];
          put_bits(dut_->merge_all_out_grant, base + 1 + kPortW, 1, valid);
          put_bits(dut_->merge_all_out_grant, base + kPortW, 1, mc);
          put_bits(dut_->merge_all_out_grant, base, kPortW, valid ? source : 0);
        } else {
          put_noise(dut_->merge_all_out_grant, base, kOutGrantW);
        }
      }
    }
  }

  // ---- Checks --------------------------------------------------------------------
  Pair read_match(int subslot, int i) {
    const int base = (subslot * kPorts + i) * kMatchW;
    Pair actual;
    actual.valid = get_bits(dut_->ucm_merge_match, base + kMatchW - 1, 1);
    actual.port = static_cast<int>(get_bits(dut_->ucm_merge_match, base + 1 + kClassW, kPortW));
    actual.cls = static_cast<int>(get_bits(dut_->ucm_merge_match, base + 1, kClassW));
    actual.first = get_bits(dut_->ucm_merge_match, base, 1);
    return actual;
  }

  void check_idle(const char* where) {
    for (int subslot = 0; subslot < kSubslots; subslot++) {
      for (int i = 0; i < kPorts; i++) {
        checks_++;
        if (read_match(subslot, i).valid) report(where, i, "match valid while stopped");
      }
    }
  }

  static bool same_pair(const Pair& actual, const Pair& want) {
    return (actual.valid == want.valid) &&
           (!want.valid ||
            (actual.port == want.port && actual.cls == want.cls && actual.first == want.first));
  }

  void check_match(const std::vector<Pairs>& expected, int cycle) {
    for (int subslot = 0; subslot < kSubslots; subslot++) {
      for (int i = 0; i < kPorts; i++) {
        const Pair actual = read_match(subslot, i);
        const Pair& want = expected[subslot][i];
        checks_++;
        if (!same_pair(actual, want)) {
          char text[192];
          std::snprintf(text, sizeof text,
                        "sub-slot %d cycle %d: got valid %d port %d class %d first %d, "
                        "expected %d %d %d %d",
                        subslot, cycle, actual.valid, actual.port, actual.cls, actual.first,
                        want.valid, want.port, want.cls, want.first);
          report("match", i, text);
        }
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
  int slot_length() { return random_slot_length(random_, kSlotCycles); }

  // The sync pulse that starts the scheduler may cut the stopped slot short.
  // The mode bit is noise until the last stopped slot.
  void idle_slot(bool next_running) {
    const int length = next_running ? 1 + static_cast<int>(random_() % kSlotCycles) : kSlotCycles;
    for (int cycle = 0; cycle < length; cycle++) {
      drive_ahead(cycle, length, next_running, 0);
      drive_config(next_running ? speedup_bit_ : (random_() & 1));
      drive_noise();
      drive_final(false);
      dut_->eval();
      check_idle("stopped");
      clock();
    }
  }

  Load make_load() {
    static const int kDensity[] = {3, 10, 30, 60, 95};
    static const int kSecondDensity[] = {0, 20, 50, 100};
    static const int kCreditTwo[] = {0, 50, 90, 100};
    Load load;
    const int density = kDensity[random_() % 5];
    const int second_density = kSecondDensity[random_() % 4];
    const int credit_two = kCreditTwo[random_() % 4];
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
        load.request[i][o] = bits;
        for (int c = 0; c < kClasses; c++) {
          if (((bits >> c) & 1) && chance(second_density)) load.second[i][o] |= 1u << c;
        }
      }
    }
    if (kPlanes == 1) {
      for (int port = 0; port < kPorts; port++) {
        load.in_mask[0][port] = !chance(hole);
        load.in_mask[1][port] = load.in_mask[0][port];
        load.out_mask[0][port] = !chance(hole);
        load.out_mask[1][port] = load.out_mask[0][port] && chance(credit_two);
      }
      return load;
    }
    plane_masks(load, hole, credit_two);
    return load;
  }

  // Turn and lanes of a planes build. Output o is eligible in matching 1 with
  // one more credit than the matchings before it where o is eligible.
  void plane_masks(Load& load, int hole, int credit_two) {
    const int pick = static_cast<int>(random_() % 100);
    if (speedup()) {
      load.working = pick < 75 ? 3 : (pick < 92 ? 1 : 0);
    } else {
      load.working = pick < 92 ? 1 : 0;
    }
    const int lane_hole = chance(40) ? 15 : 0;
    for (int port = 0; port < kPorts; port++) {
      const bool in_base = !chance(hole);
      const bool out_base = !chance(hole);
      const bool credit_one = !chance(hole);
      const bool credit_second = credit_one && chance(credit_two);
      for (int matching = 0; matching < kSubslots; matching++) {
        const bool working = (load.working >> matching) & 1;
        load.in_mask[matching][port] = working && in_base && !chance(lane_hole);
        const bool credit = (matching == 0 || !load.out_mask[0][port]) ? credit_one : credit_second;
        load.out_mask[matching][port] = working && out_base && credit && !chance(lane_hole);
      }
    }
  }

  std::vector<Pairs> running_slot(const Load& load) {
    const int length = slot_length();

    // Pointers move at b(m) from the final matching of M(m - 1)
    if (final_.valid) reference_.update(final_.uc);
    const std::vector<Pairs> expected =
        reference_.slot(split(load), load.request, load.second, load.in_mask, load.out_mask);
    if (speedup()) speedup_slots_++;
    if (speedup() && !split(load)) one_plane_slots_++;

    for (int cycle = 0; cycle < length; cycle++) {
      drive_ahead(cycle, length, true, (slot_number_ + 1) & 0xFFFF);
      drive_config(speedup_bit_);
      drive_noise();
      if (kPlanes > 1) drive_turn(load.working);
      if (cycle == 0) {
        drive_in_mask(load);
        drive_final(true);
      } else {
        drive_matrix(load.request, load.second);
        drive_registered_masks(load);
        drive_final(false);
      }
      dut_->eval();
      if (cycle >= kMergeCycle) check_match(expected, cycle);
      clock();
    }

    build_final(expected);
    slot_number_ = (slot_number_ + 1) & 0xFFFF;
    return expected;
  }

  // Drop some pairs and add multicast grants as a merge would
  void build_final(const std::vector<Pairs>& matched) {
    final_ = FinalMatching();
    final_.valid = true;
    final_.owns_slot = !chance(5);
    if (!final_.owns_slot) return;
    const int drop = chance(50) ? 0 : 30;
    std::vector<bool> out_used(kPorts, false);
    std::vector<bool> in_used(kPorts, false);
    for (int subslot = 0; subslot < kSubslots; subslot++) {
      for (int i = 0; i < kPorts; i++) {
        if (!matched[subslot][i].valid || chance(drop)) continue;
        final_.uc[subslot][i] = matched[subslot][i];
        final_.out_source[subslot][matched[subslot][i].port] = i;
        if (subslot != 0) continue;
        out_used[matched[subslot][i].port] = true;
        in_used[i] = true;
      }
    }
    for (int o = 0; o < kPorts; o++) {
      if (out_used[o] || !chance(20)) continue;
      const int i = static_cast<int>(random_() % kPorts);
      if (in_used[i]) continue;
      final_.mc_served[i] |= 1ull << o;
      final_.out_source[0][o] = i;
      final_.out_mc[o] = true;
    }
  }

  // ---- Directed cases --------------------------------------------------------------
  // Output 5 has credit 2. Input 0 holds class-high cells for it and input 1
  // one class-mid cell. With two cells input 0 must win both sub-slots, with
  // one cell input 1 takes sub-slot 1.
  void class_priority_case(int high_cells, bool own_low_cell) {
    const int high = kClasses - 1;
    const int mid = kClasses >= 3 ? 1 : 0;
    Load load;
    load.request[0][5] = static_cast<uint8_t>((1u << high) | (own_low_cell ? 1u : 0u));
    load.second[0][5] = static_cast<uint8_t>(high_cells >= 2 ? 1u << high : 0u);
    load.request[1][5] = static_cast<uint8_t>(1u << mid);
    const std::vector<Pairs> result = running_slot(load);

    const Pair& first = result[0][0];
    const Pair& second_zero = result[1][0];
    const Pair& second_one = result[1][1];
    checks_++;
    const bool first_ok = first.valid && first.port == 5 && first.cls == high;
    const bool second_ok = (high_cells >= 2)
                               ? (second_zero.valid && second_zero.port == 5 &&
                                  second_zero.cls == high && !second_one.valid)
                               : (!second_zero.valid && second_one.valid &&
                                  second_one.port == 5 && second_one.cls == mid);
    if (!first_ok || !second_ok || result[0][1].valid) {
      char text[96];
      std::snprintf(text, sizeof text, "class priority case, %d cells, low cell %d", high_cells,
                    own_low_cell);
      report("directed", 0, text);
    }
  }

  // With every VOQ of class 0 requested and every pointer at 0, iteration k
  // pairs input k - 1 with output k - 1.
  static Load full_load() {
    Load load;
    for (int i = 0; i < kPorts; i++) {
      for (int o = 0; o < kPorts; o++) load.request[i][o] = 1;
    }
    return load;
  }

  bool expect_pair(const Pair& pair, bool valid, int port, bool first) {
    return pair.valid == valid &&
           (!valid || (pair.port == port && pair.cls == 0 && pair.first == first));
  }

  // A turn with one working plane runs every iteration for M(m,0)
  void one_plane_case() {
    start_run(2, true);
    Load load = full_load();
    load.working = 1;
    load.in_mask[1].assign(kPorts, false);
    load.out_mask[1].assign(kPorts, false);
    const std::vector<Pairs> result = running_slot(load);
    bool ok = true;
    for (int i = 0; i < kPorts; i++) {
      ok = ok && expect_pair(result[0][i], i < kIterations, i, i == 0);
      ok = ok && !result[1][i].valid;
    }
    checks_++;
    if (!ok) report("directed", 0, "one working plane case");
  }

  // Input 0 has a lane only in matching 1 and output 0 only in matching 0
  void lane_case() {
    start_run(2, true);
    Load load = full_load();
    load.in_mask[0][0] = false;
    load.in_mask[1].assign(kPorts, false);
    load.in_mask[1][0] = true;
    load.out_mask[1][0] = false;
    const std::vector<Pairs> result = running_slot(load);
    bool ok = true;
    for (int i = 0; i < kPorts; i++) {
      const bool first_valid = i >= 1 && i <= kFirstIterations;
      ok = ok && expect_pair(result[0][i], first_valid, i - 1, i == 1);
      ok = ok && expect_pair(result[1][i], i == 0, 1, true);
    }
    checks_++;
    if (!ok) report("directed", 0, "lane masks of each matching case");
  }

  void directed_cases() {
    if (!speedup() || kPorts < 6 || kClasses < 2) {
      std::printf("directed class priority cases need speedup mode, 6 ports and 2 classes\n");
    } else {
      class_priority_case(2, false);
      class_priority_case(2, true);
      class_priority_case(1, false);
      if (kClasses >= 3) class_priority_case(1, true);
    }
    if (kPlanes == 1 || !kSpeedupAvailable) {
      std::printf("directed plane cases need a planes build with speedup mode\n");
      return;
    }
    one_plane_case();
    lane_case();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  int slots = 3000;
  read_run_options(argc, argv, seed, slots);

  Bench bench(seed);
  bench.run(slots);

  std::printf("lx_ucm PORTS %d CLASSES %d SLOT_CYCLES %d PLANES %d seed %u: %d checks, "
              "%d speedup slots, %d with one working plane, %d errors\n",
              kPorts, kClasses, kSlotCycles, kPlanes, seed, bench.checks(), bench.speedup_slots(),
              bench.one_plane_slots(), bench.errors());
  const bool pass = bench.errors() == 0 && bench.checks() > 0;
  std::printf("%d passed, %d failed\n", pass ? 1 : 0, pass ? 0 : 1);
  return pass ? 0 : 1;
}
