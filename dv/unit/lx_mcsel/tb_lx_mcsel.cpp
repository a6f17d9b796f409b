// =============================================================================
// tb_lx_mcsel.cpp : lx_mcsel unit testbench with a sequential WRRM
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vlx_mcsel.h"
#include "verilated.h"
#include "../lx_signal_bits.h"
#include "../lx_unit_bench.h"

// ---- Build parameters ---------------------------------------------------------
#ifndef LX_PORTS
#define LX_PORTS 64
#endif
#ifndef LX_SLOT_CYCLES
#define LX_SLOT_CYCLES 12
#endif

namespace {

constexpr int kPorts = LX_PORTS;
constexpr int kSlotCycles = LX_SLOT_CYCLES;
constexpr int kRequestCycle = 2;
constexpr int kMergeCycle = kSlotCycles - 2;
constexpr int kSlotNumbers = 1 << 16;
constexpr int kSubslots = 2;

// Builds of 12 cycles and more have speedup mode and read the sub-slot 1
// eligibility. Other builds must ignore it.
constexpr bool kSpeedup = kSlotCycles >= 12;

// ---- Wire formats from lx_pkg ------------------------------------------------------
constexpr int kWeightW = 14;
constexpr int kRequestW = 1 + kPorts + kWeightW;
constexpr int kRequestValid = kRequestW - 1;
constexpr int kRequestRow = kWeightW;

// lx_cfg_t from the least significant end: the lane and plane enables of one
// plane, launch_offset, out_enable, in_enable, quiet_slots, mc_slots, weight_f,
// weight_a, mc_j and 22 bits above it
constexpr int kMcJW = 7;
constexpr int kCfgPlanesW = 1 + 2 * kPorts;
constexpr int kCfgMcJ = kCfgPlanesW + 8 * kPorts + 21;
constexpr int kCfgW = kCfgMcJ + kMcJW + 22;
constexpr int kMcJMax = 64;

// Largest weight that lx_mcib can form: a and f of 15, age 1023, fanout 1
constexpr int kWeightMax = 15 * 1023 + 15 * (kPorts - 1);

using Row = uint64_t;
constexpr Row kAllOutputs = (kPorts == 64) ? ~Row(0) : ((Row(1) << kPorts) - 1);

// ---- Reference WRRM ----------------------------------------------------------------
struct Request {
  bool valid = false;
  Row row = 0;
  int weight = 0;
};

using Places = std::array<int, kSubslots>;

struct Selection {
  std::vector<Places> grant = std::vector<Places>(kPorts, Places{-1, -1});
  int valid_count = 0;
  int iterations = 0;
  int skipped = 0;
  int opi = 0;
  int rp = 0;
  int weighted_pairs = 0;
  int round_robin_pairs = 0;
  Row round_robin_outputs = 0;
  std::vector<int> round_robin_inputs;
};

// Sequential comparator: each iteration gives the heaviest input one place at
// every requested output that still has one, and an input with no such output
// is passed over and spends no iteration. An output has two places where its
// sub-slot 1 eligibility is set in a speedup build, and one otherwise. Round
// robin from the input after the OPI then fills the places left, never with an
// input the output already took. Places fill sub-slot 0 first.
Selection select_wrrm(const std::vector<Request>& request, Row second_mask, int mc_j, int rp) {
  Selection result;
  result.rp = rp;
  const int j = std::min(mc_j, kMcJMax);

  std::vector<int> places(kPorts, 1);
  std::vector<int> filled(kPorts, 0);
  Row open = kAllOutputs;
  for (int o = 0; o < kPorts; o++) {
    if (kSpeedup && ((second_mask >> o) & 1)) places[o] = 2;
  }
  for (int i = 0; i < kPorts; i++) {
    if (request[i].valid) result.valid_count++;
  }

  auto ahead = [&](int first, int second) {
    if (request[first].weight != request[second].weight) {
      return request[first].weight > request[second].weight;
    }
    return (first - rp + kPorts) % kPorts < (second - rp + kPorts) % kPorts;
  };

  std::vector<bool> chosen(kPorts, false);
  std::vector<bool> passed_over(kPorts, false);
  auto wants = [&](int i) { return request[i].valid && !chosen[i] && (request[i].row & open) != 0; };
  int last = -1;
  while (result.iterations < j) {
    int heaviest = -1;
    for (int step = 0; step < kPorts; step++) {
      const int i = (rp + step) % kPorts;
      if (wants(i) && (heaviest < 0 || request[i].weight > request[heaviest].weight)) {
        heaviest = i;
      }
    }
    if (heaviest < 0) break;

    // valid inputs ahead of this one that have nothing left to take
    for (int i = 0; i < kPorts; i++) {
      if (request[i].valid && !chosen[i] && i != heaviest && ahead(i, heaviest)) {
        passed_over[i] = true;
      }
    }

    const Row won = request[heaviest].row & open;
    for (int o = 0; o < kPorts; o++) {
      if (!((won >> o) & 1)) continue;
      result.grant[o][filled[o]++] = heaviest;
      if (filled[o] == places[o]) open &= ~(Row(1) << o);
    }
    chosen[heaviest] = true;
    last = heaviest;
    result.iterations++;
  }
  result.skipped = static_cast<int>(std::count(passed_over.begin(), passed_over.end(), true));

  // The pointer stays at rp when the inputs ran out before j iterations
  result.opi = (j > 0 && result.iterations == j) ? last : rp;
  for (int o = 0; o < kPorts; o++) {
    if (filled[o] == 2) result.weighted_pairs++;
    for (int step = 1; step <= kPorts && filled[o] < places[o]; step++) {
      const int i = (result.opi + step) % kPorts;
      if (request[i].valid && ((request[i].row >> o) & 1) && result.grant[o][0] != i) {
        result.grant[o][filled[o]++] = i;
        result.round_robin_outputs |= Row(1) << o;
        result.round_robin_inputs.push_back(i);
        if (filled[o] == 2) result.round_robin_pairs++;
      }
    }
  }
  return result;
}

// ---- Worked cases ------------------------------------------------------------------
// Grants of outputs 0 to 7 worked by hand from the ranks, T and OPI, with -1
// for no grant. The weights differ, so the grants hold at every rp unless the
// case names one. No other output is requested.
constexpr int kWorkedOutputs = 8;
constexpr int kEveryRp = -1;

struct WorkedInput {
  int input;
  int weight;
  std::vector<int> outputs;
};

struct WorkedCase {
  const char* name;
  int mc_j;
  int rp;
  std::vector<WorkedInput> inputs;
  std::array<int, kWorkedOutputs> grant;
};

std::vector<WorkedCase> worked_cases() {
  constexpr int last = kPorts - 1;
  constexpr int half = kPorts / 2;

  // Inputs 0, 1, PORTS - 1, 3 and PORTS - 2 in rank order. The first four are
  // effective.
  const std::vector<WorkedInput> rp_inputs = {{0, 900, {0, 1}},
                                              {1, 800, {1, 2}},
                                              {last, 700, {0, 2, 3}},
                                              {3, 500, {4}},
                                              {last - 1, 10, {3, 4}}};

  return {
      // T = 0 at input PORTS/2. Below it only input PORTS/2 - 1 is valid.
      {"worked_rank0_invalid_below", 1, kEveryRp,
       {{half - 1, 200, {1, 2, 4}}, {half, 900, {0}}, {half + 1, 100, {1}}, {last, 50, {2, 3}}},
       {half, half + 1, last, last, half - 1, -1, -1, -1}},

      // T = 1 at the last input, so the search starts at input 0
      {"worked_opi_last", 2, kEveryRp,
       {{2, 900, {0}}, {last, 800, {1}}, {5, 700, {0, 2, 4}}, {3, 300, {3, 4}}, {0, 100, {2, 3}}},
       {2, last, 0, 0, 3, -1, -1, -1}},

      // T = 2 at input 0. Input 4 of rank 1 is not effective.
      {"worked_opi_zero", 2, kEveryRp,
       {{6, 900, {0, 1}},
        {4, 850, {1}},
        {0, 800, {2}},
        {last, 700, {3, 4}},
        {1, 100, {3}},
        {2, 50, {4}}},
       {6, 6, 0, 1, 2, -1, -1, -1}},

      // no T: round robin from rp, or pure weight-based arbitration
      {"worked_j0_rp_zero", 0, 0, rp_inputs, {last, 1, 1, last - 1, 3, -1, -1, -1}},
      {"worked_j0_rp_last", 0, last, rp_inputs, {0, 0, 1, last - 1, 3, -1, -1, -1}},
      {"worked_j5_rp_zero", 5, 0, rp_inputs, {0, 0, 1, last, 3, -1, -1, -1}},
      {"worked_j5_rp_last", 5, last, rp_inputs, {0, 0, 1, last, 3, -1, -1, -1}},
      {"worked_j127_rp_zero", 127, 0, rp_inputs, {0, 0, 1, last, 3, -1, -1, -1}},
      {"worked_j127_rp_last", 127, last, rp_inputs, {0, 0, 1, last, 3, -1, -1, -1}},

      // T at input PORTS - 2, which requests one output. Every output left
      // free is requested only below it.
      {"worked_wrap_below_j1", 1, kEveryRp,
       {{last - 1, 900, {1}},
        {1, 600, {2, 3}},
        {3, 500, {3, 4}},
        {0, 400, {4, 5}},
        {last - 2, 300, {5, 6}}},
       {-1, last - 1, 1, 1, 0, 0, last - 2, -1}},
      {"worked_wrap_below_j2", 2, kEveryRp,
       {{last, 950, {0}},
        {last - 1, 900, {1}},
        {1, 600, {2, 3}},
        {3, 500, {3, 4}},
        {0, 400, {4, 5}},
        {last - 2, 300, {5, 6}}},
       {last, last - 1, 1, 1, 0, 0, last - 2, -1}},
  };
}

// ---- Slot stimulus -----------------------------------------------------------------
struct SlotPlan {
  std::vector<Request> request = std::vector<Request>(kPorts);
  Row second_mask = 0;
  int mc_j = 0;
};

using Planner = std::function<SlotPlan(int slot_index)>;
using Exercised = std::function<bool(const SlotPlan&, const Selection&)>;

class Bench {
 public:
  Bench(VerilatedContext* context, uint32_t seed)
      : context_(context), random_(seed), dut_(new Vlx_mcsel(context)) {
    static_assert(words_of<decltype(Vlx_mcsel::csr_all_cfg_ahead)>() == (kCfgW + 31) / 32,
                  "lx_cfg_t width differs from the bench layout");
    static_assert(words_of<decltype(Vlx_mcsel::mcib_mcsel_request)>() ==
                      (kPorts * kRequestW + 31) / 32,
                  "lx_mc_request_t width differs from the bench layout");
    static_assert(words_of<decltype(Vlx_mcsel::mcsel_merge_grant)>() ==
                      (kSubslots * kPorts * kPorts + 31) / 32,
                  "grant width differs from the bench layout");
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  void run(int slots) {
    reset(3);
    stopped_slots(3);

    scenario("random", slots, [&](int) { return random_plan(); });
    scenario("j_sweep", 256, [&](int index) {
      SlotPlan plan = random_plan();
      plan.mc_j = index % 128;
      return plan;
    });
    scenario("equal_weights", slots / 2, [&](int) { return equal_weight_plan(); });
    scenario("few_weights", slots / 2, [&](int) { return few_weight_plan(); });
    scenario("broadcast", slots / 4, [&](int index) { return broadcast_plan(index); });
    scenario("single_valid", slots / 4, [&](int) { return single_valid_plan(); });
    scenario("no_valid", 64, [&](int) {
      SlotPlan plan;
      plan.mc_j = random_int(0, 127);
      return plan;
    });
    scenario("j_change", slots / 2, [&](int index) { return j_change_plan(index); });

    // directed cases of the effective-iteration rule
    const int directed = std::max(64, slots / 4);
    scenario("top_collide", directed, [&](int) { return collide_plan(false); },
             [](const SlotPlan&, const Selection& expected) { return expected.skipped > 0; });
    scenario("tied_collide", directed, [&](int) { return collide_plan(true); },
             [](const SlotPlan&, const Selection& expected) { return expected.skipped > 0; });
    scenario("j2_shadowed", directed, [&](int) { return shadow_plan(); },
             [](const SlotPlan&, const Selection& expected) {
               return expected.skipped > 0 && expected.iterations == 2;
             });
    scenario("j_above_effective", directed, [&](int) { return above_effective_plan(); },
             [](const SlotPlan& plan, const Selection& expected) {
               return expected.valid_count > expected.iterations && plan.mc_j > expected.iterations;
             });
    scenario("j_zero_one", directed, [&](int index) {
      SlotPlan plan = (index % 4 < 2) ? collide_plan(index % 4 == 1) : random_plan();
      plan.mc_j = index % 2;
      return plan;
    });

    // Outputs with sub-slot 1 eligibility have two places. Builds without
    // speedup mode see the same masks and must ignore them, so the directed
    // cases are required only where the mode is built.
    const auto required = [](std::function<bool(const Selection&)> test) -> Exercised {
      return [test](const SlotPlan&, const Selection& expected) {
        return !kSpeedup || test(expected);
      };
    };
    scenario("second_random", slots, [&](int) { return with_second_mask(random_plan()); });
    scenario("second_all", slots / 2, [&](int) {
      SlotPlan plan = random_plan();
      plan.second_mask = kAllOutputs;
      return plan;
    });
    scenario("second_equal", slots / 2, [&](int) { return with_second_mask(equal_weight_plan()); });
    scenario("second_few_weights", slots / 4,
             [&](int) { return with_second_mask(few_weight_plan()); });
    scenario("second_broadcast", slots / 4,
             [&](int index) { return with_second_mask(broadcast_plan(index)); });
    scenario("second_single_valid", slots / 8,
             [&](int) { return with_second_mask(single_valid_plan()); });
    scenario("second_j_sweep", 256, [&](int index) {
      SlotPlan plan = with_second_mask(random_plan());
      plan.mc_j = index % 128;
      return plan;
    });
    scenario("second_j_zero", directed, [&](int) { return dense_second_plan(0); },
             required([](const Selection& expected) { return expected.round_robin_pairs > 0; }));
    scenario("second_j_one", directed, [&](int) { return dense_second_plan(1); },
             required([](const Selection& expected) { return expected.round_robin_pairs > 0; }));
    scenario("second_j_max", directed, [&](int) { return dense_second_plan(kMcJMax); },
             required([](const Selection& expected) { return expected.weighted_pairs > 0; }));
    scenario("second_equal_broadcast", directed, [&](int index) {
      SlotPlan plan = equal_weight_plan();
      for (Request& request : plan.request) request.row = kAllOutputs;
      plan.second_mask = (index % 2) ? kAllOutputs : random_row();
      plan.mc_j = (index % 3 == 0) ? kMcJMax : random_j();
      return plan;
    });
    scenario("second_collide", directed, [&](int index) {
      SlotPlan plan = collide_plan(index % 2 == 1);
      plan.second_mask = random_row();
      return plan;
    });
    reset_scenario(slots / 4);
    // At 64 ports rp equals the slot number modulo PORTS, and the 786,000
    // cycles to the wrap take a quarter of an hour, so the wrap runs only
    // at smaller builds.
    if (kPorts < 64) wrap_scenario();

    // OPI window, worked by hand and then drawn
    for (const WorkedCase& worked : worked_cases()) worked_scenario(worked, 4);

    const Exercised top_over_invalid = [](const SlotPlan& plan, const Selection& expected) {
      int invalid_below = 0;
      for (int i = 0; i < expected.opi; i++) invalid_below += !plan.request[i].valid;
      const auto& inputs = expected.round_robin_inputs;
      const bool served_below = std::any_of(inputs.begin(), inputs.end(),
                                            [&](int input) { return input < expected.opi; });
      return plan.mc_j == 1 && expected.iterations == 1 && invalid_below >= 2 && served_below;
    };
    scenario("rank0_invalid_below", directed,
             [&](int) { return drawn([&] { return top_over_invalid_plan(); }, top_over_invalid); },
             top_over_invalid);

    const auto opi_at = [](int input) -> Exercised {
      return [input](const SlotPlan& plan, const Selection& expected) {
        return plan.mc_j > 0 && expected.iterations == plan.mc_j && expected.opi == input &&
               !expected.round_robin_inputs.empty();
      };
    };
    for (int input : {kPorts - 1, 0}) {
      scenario(input == 0 ? "opi_zero" : "opi_last", directed,
               [&](int) { return drawn([&] { return opi_at_plan(input); }, opi_at(input)); },
               opi_at(input));
    }

    const auto at_rp_edge = [](const Selection& expected) {
      return expected.rp == 0 || expected.rp == kPorts - 1;
    };
    const Exercised j0_rp_edge = [&](const SlotPlan& plan, const Selection& expected) {
      const int rp = expected.rp;
      bool taken = false;
      for (int o = 0; o < kPorts; o++) {
        const int input = expected.grant[o][0];
        if (((plan.request[rp].row >> o) & 1) && input >= 0 && input != rp) taken = true;
      }
      return at_rp_edge(expected) && plan.mc_j == 0 && plan.request[rp].valid && taken;
    };
    rp_edge_scenario("j0_rp_edges", directed / 2, [&] {
      SlotPlan plan = random_plan();
      plan.request[rp_].valid = true;
      plan.mc_j = 0;
      return plan;
    }, j0_rp_edge);

    const Exercised above_rp_edge = [&](const SlotPlan& plan, const Selection& expected) {
      return at_rp_edge(expected) && expected.iterations > 0 && plan.mc_j > expected.iterations;
    };
    rp_edge_scenario("j_above_rp_edges", directed / 2, [&] {
      SlotPlan plan = random_plan();
      const int effective = select_wrrm(plan.request, 0, kMcJMax, rp_).iterations;
      plan.mc_j = chance(25) ? 127 : effective + random_int(1, 4);
      return plan;
    }, above_rp_edge);

    const Exercised wrap_below = [](const SlotPlan& plan, const Selection& expected) {
      if (plan.mc_j == 0 || expected.iterations != plan.mc_j) return false;
      if (__builtin_popcountll(plan.request[expected.opi].row) > 2) return false;
      for (int i = expected.opi + 1; i < kPorts; i++) {
        const Request& request = plan.request[i];
        if (request.valid && (request.row & expected.round_robin_outputs)) return false;
      }
      return !expected.round_robin_inputs.empty();
    };
    scenario("wrap_below_opi", directed,
             [&](int) { return drawn([&] { return wrap_below_plan(); }, wrap_below); }, wrap_below);
  }

 private:
  VerilatedContext* context_;
  std::mt19937 random_;
  std::unique_ptr<Vlx_mcsel> dut_;
  bool running_ = false;
  bool edge_pending_ = false;
  std::remove_reference_t<decltype(Vlx_mcsel::csr_all_cfg_ahead)> config_{};
  uint32_t slot_number_ = 0;
  int rp_ = 0;
  int mismatches_ = 0;
  int passed_ = 0;
  int failed_ = 0;

  int random_int(int low, int high) {
    return low + static_cast<int>(random_() % static_cast<uint32_t>(high - low + 1));
  }
  bool chance(int percent) { return random_int(0, 99) < percent; }
  Row random_row() { return ((static_cast<Row>(random_()) << 32) | random_()) & kAllOutputs; }

  // ---- Clock, reset and timebase ------------------------------------------------
  void clock() { clock_cycle(*dut_); }

  // The edge that ends a cycle is deferred until the next cycle is known,
  // because lx_mcsel samples the timebase and the configuration of the next
  // cycle at that edge. A reset drops a pending edge.
  void reset(int cycles) {
    running_ = false;
    edge_pending_ = false;
    slot_number_ = 0;
    rp_ = 0;
    dut_->clk = 0;
    dut_->rst_n = 0;
    drive_noise();
    dut_->eval();
    for (int cycle = 0; cycle < cycles; cycle++) clock();
    dut_->rst_n = 1;
    dut_->eval();
  }

  // Starts a cycle: the pending edge takes this cycle's timebase and
  // configuration as its ahead view.
  void drive_timebase(int cycle, int length) {
    if (edge_pending_) {
      dut_->slot_all_ahead =
          timebase_word(running_, cycle == 0, cycle == length - 1, cycle, slot_number_);
      dut_->csr_all_cfg_ahead = config_;
      clock();
      edge_pending_ = false;
    }
  }

  void end_cycle() { edge_pending_ = true; }

  // Only MC_J is read, so every other field carries noise. The active
  // registers change only at a boundary, so the whole word is held through
  // the slot.
  void drive_config(int mc_j) {
    fill_bits(config_, kCfgW, random_);
    put_bits(config_, kCfgMcJ, kMcJW, static_cast<uint64_t>(mc_j));
  }

  void drive_request(const std::vector<Request>& request) {
    for (int i = 0; i < kPorts; i++) {
      const int base = i * kRequestW;
      put_bits(dut_->mcib_mcsel_request, base + kRequestValid, 1, request[i].valid);
      if (request[i].valid) {
        put_bits(dut_->mcib_mcsel_request, base + kRequestRow, kPorts, request[i].row);
        put_bits(dut_->mcib_mcsel_request, base, kWeightW, static_cast<uint64_t>(request[i].weight));
      } else {
        // Rows and weights of invalid inputs take no part
        put_bits(dut_->mcib_mcsel_request, base + kRequestRow, kPorts, random_row());
        put_bits(dut_->mcib_mcsel_request, base, kWeightW, random_());
      }
    }
  }

  // Requests are defined only from c2 to c(S - 2)
  void drive_noise() {
    fill_bits(dut_->mcib_mcsel_request, kPorts * kRequestW, random_);
  }

  int slot_length() { return random_slot_length(random_, kSlotCycles); }

  // ---- Slot sequences ------------------------------------------------------------
  // The last stopped slot is cut short, as a sync pulse that starts the
  // scheduler would do.
  void stopped_slots(int count) {
    for (int slot = 0; slot < count; slot++) {
      const int length = (slot == count - 1) ? random_int(1, kSlotCycles) : kSlotCycles;
      drive_config(random_int(0, 127));
      for (int cycle = 0; cycle < length; cycle++) {
        drive_timebase(cycle, length);
        drive_noise();
        dut_->eval();
        end_cycle();
      }
    }
    running_ = true;
    slot_number_ = 0;
    rp_ = 0;
  }

  Selection running_slot(const SlotPlan& plan, bool check, const Selection* worked = nullptr) {
    const int length = slot_length();
    const Selection expected =
        worked ? *worked : select_wrrm(plan.request, plan.second_mask, plan.mc_j, rp_);

    drive_config(plan.mc_j);
    for (int cycle = 0; cycle < length; cycle++) {
      drive_timebase(cycle, length);
      if (cycle >= kRequestCycle && cycle <= kMergeCycle) {
        drive_request(plan.request);
      } else {
        drive_noise();
      }
      // The eligibility masks hold from c1 to the end of the slot
      put_bits(dut_->cred_all_out_mask_second, 0, kPorts,
               (cycle == 0) ? random_row() : plan.second_mask);
      dut_->eval();
      if (check && cycle == kMergeCycle) compare(plan, expected);
      end_cycle();
    }

    slot_number_ = (slot_number_ + 1) % kSlotNumbers;
    rp_ = (rp_ + 1) % kPorts;
    return expected;
  }

  // ---- Checks --------------------------------------------------------------------
  void compare(const SlotPlan& plan, const Selection& expected) {
    bool slot_reported = false;
    for (int subslot = 0; subslot < kSubslots; subslot++) {
      for (int o = 0; o < kPorts; o++) {
        const Row seen = get_bits(dut_->mcsel_merge_grant, (subslot * kPorts + o) * kPorts, kPorts);
        const int want = expected.grant[o][subslot];
        const Row want_row = (want < 0) ? 0 : (Row(1) << want);
        if (seen == want_row) continue;
        mismatches_++;
        if (mismatches_ > 20) continue;
        if (!slot_reported) {
          std::printf(
              "ERROR slot %u rp %d MC_J %d second mask %016llx: %d valid inputs, %d weighted "
              "iterations, OPI %d\n",
              slot_number_, rp_, plan.mc_j, static_cast<unsigned long long>(plan.second_mask),
              expected.valid_count, expected.iterations, expected.opi);
          for (int i = 0; i < kPorts; i++) {
            if (!plan.request[i].valid) continue;
            std::printf("      input %2d weight %5d row %016llx\n", i, plan.request[i].weight,
                        static_cast<unsigned long long>(plan.request[i].row));
          }
          slot_reported = true;
        }
        std::printf("ERROR slot %u output %d sub-slot %d: expected input %d, seen grant %016llx\n",
                    slot_number_, o, subslot, want, static_cast<unsigned long long>(seen));
      }
    }
  }

  // A directed scenario also fails on every slot whose plan misses its case.
  void scenario(const char* name, int slots, const Planner& planner,
                const Exercised& exercised = nullptr) {
    const int mismatches_before = mismatches_;
    const uint64_t assertions_before = context_->errorCount();
    int missed = 0;
    for (int index = 0; index < slots; index++) {
      const SlotPlan plan = planner(index);
      const Selection expected = running_slot(plan, true);
      if (exercised && !exercised(plan, expected)) missed++;
    }
    finish(name, slots, mismatches_ - mismatches_before,
           context_->errorCount() - assertions_before, missed);
  }

  void finish(const char* name, int slots, int mismatches, uint64_t assertions, int missed = 0) {
    const bool pass = mismatches == 0 && assertions == 0 && missed == 0 && slots > 0;
    std::printf("%s %-22s %6d slots, %d mismatches, %llu assertion failures", pass ? "PASS" : "FAIL",
                name, slots, mismatches, static_cast<unsigned long long>(assertions));
    if (missed > 0) std::printf(", %d slots miss the case", missed);
    std::printf("\n");
    if (pass) {
      passed_++;
    } else {
      failed_++;
    }
  }

  // Reset lands at a random cycle of a running slot, then rp restarts at 0
  void reset_scenario(int slots) {
    const int mismatches_before = mismatches_;
    const uint64_t assertions_before = context_->errorCount();
    int checked = 0;
    for (int round = 0; round < 8; round++) {
      const int length = kSlotCycles;
      const int stop_cycle = random_int(0, length - 1);
      const SlotPlan plan = random_plan();
      drive_config(plan.mc_j);
      for (int cycle = 0; cycle < stop_cycle; cycle++) {
        drive_timebase(cycle, length);
        drive_request(plan.request);
        dut_->eval();
        end_cycle();
      }
      reset(random_int(1, 4));
      stopped_slots(random_int(1, 3));
      for (int index = 0; index < slots / 8; index++) {
        running_slot(random_plan(), true);
        checked++;
      }
    }
    finish("reset", checked, mismatches_ - mismatches_before,
           context_->errorCount() - assertions_before);
  }

  // rp runs modulo PORTS while the slot number wraps at 65536, which differ
  // unless PORTS is a power of two. Slots before the wrap carry no request.
  void wrap_scenario() {
    const int mismatches_before = mismatches_;
    const uint64_t assertions_before = context_->errorCount();
    SlotPlan empty;
    int checked = 0;
    while (slot_number_ != kSlotNumbers - 32) {
      empty.mc_j = random_int(0, 127);
      running_slot(empty, (slot_number_ % 4096) == 0);
    }
    for (int index = 0; index < 96; index++) {
      running_slot(chance(50) ? equal_weight_plan() : random_plan(), true);
      checked++;
    }
    finish("slot_wrap", checked, mismatches_ - mismatches_before,
           context_->errorCount() - assertions_before);
  }

  // Slots without a valid input up to the given rp
  void idle_until(int rp) {
    SlotPlan idle;
    while (rp_ != rp) {
      idle.mc_j = random_int(0, 127);
      running_slot(idle, true);
    }
  }

  // The model must agree with the worked grants. A case without its own rp
  // runs at every rp.
  void worked_scenario(const WorkedCase& worked, int rounds) {
    SlotPlan plan;
    plan.mc_j = worked.mc_j;
    for (const WorkedInput& entry : worked.inputs) {
      Request& request = plan.request[entry.input];
      request.valid = true;
      request.weight = entry.weight;
      for (int output : entry.outputs) request.row |= Row(1) << output;
    }

    const int mismatches_before = mismatches_;
    const uint64_t assertions_before = context_->errorCount();
    int checked = 0;
    int model_differs = 0;
    for (int round = 0; round < rounds; round++) {
      if (worked.rp != kEveryRp) idle_until(worked.rp);
      const int count = (worked.rp == kEveryRp) ? kPorts : 1;
      for (int index = 0; index < count; index++) {
        Selection expected = select_wrrm(plan.request, 0, plan.mc_j, rp_);
        for (int o = 0; o < kPorts; o++) {
          const Places want{(o < kWorkedOutputs) ? worked.grant[o] : -1, -1};
          if (expected.grant[o] != want) model_differs++;
          expected.grant[o] = want;
        }
        running_slot(plan, true, &expected);
        checked++;
      }
    }

    if (model_differs > 0) {
      std::printf("ERROR %s: the model differs from the worked grants %d times\n", worked.name,
                  model_differs);
    }
    finish(worked.name, checked, mismatches_ - mismatches_before + model_differs,
           context_->errorCount() - assertions_before);
  }

  // A draw that shows no case after many tries is returned anyway and then
  // fails its scenario.
  SlotPlan drawn(const std::function<SlotPlan()>& draw, const Exercised& wanted) {
    SlotPlan plan;
    for (int attempt = 0; attempt < 10000; attempt++) {
      plan = draw();
      if (wanted(plan, select_wrrm(plan.request, plan.second_mask, plan.mc_j, rp_))) break;
    }
    return plan;
  }

  // Each round draws at rp = 0 and at rp = PORTS - 1
  void rp_edge_scenario(const char* name, int rounds, const std::function<SlotPlan()>& draw,
                        const Exercised& wanted) {
    const int mismatches_before = mismatches_;
    const uint64_t assertions_before = context_->errorCount();
    int checked = 0;
    int missed = 0;
    for (int round = 0; round < rounds; round++) {
      for (int rp : {0, kPorts - 1}) {
        idle_until(rp);
        const SlotPlan plan = drawn(draw, wanted);
        if (!wanted(plan, running_slot(plan, true))) missed++;
        checked++;
      }
    }
    finish(name, checked, mismatches_ - mismatches_before,
           context_->errorCount() - assertions_before, missed);
  }

  // ---- Request sets -------------------------------------------------------------
  int random_j() {
    const int roll = random_int(0, 9);
    if (roll < 6) return random_int(0, std::min(kPorts, 12));
    if (roll < 9) return random_int(0, kMcJMax);
    return random_int(kMcJMax + 1, 127);
  }

  Row random_row_with(int density) {
    Row row = 0;
    for (int o = 0; o < kPorts; o++) {
      if (chance(density)) row |= Row(1) << o;
    }
    if (row == 0) row = Row(1) << random_int(0, kPorts - 1);
    return row;
  }

  int random_weight() {
    const int roll = random_int(0, 9);
    if (roll == 0) return 0;
    if (roll == 1) return kWeightMax;
    if (roll < 5) return random_int(0, 31);
    return random_int(0, kWeightMax);
  }

  SlotPlan random_plan() {
    static const int kValidShare[] = {5, 25, 50, 90, 100};
    static const int kDensity[] = {2, 6, 15, 40, 80};
    SlotPlan plan;
    const int valid_share = kValidShare[random_int(0, 4)];
    const int density = kDensity[random_int(0, 4)];
    for (Request& request : plan.request) {
      request.valid = chance(valid_share);
      request.row = random_row_with(density);
      request.weight = random_weight();
    }
    plan.mc_j = random_j();
    return plan;
  }

  SlotPlan with_second_mask(SlotPlan plan) {
    static const int kShare[] = {0, 10, 50, 90, 100};
    const int share = kShare[random_int(0, 4)];
    plan.second_mask = 0;
    for (int o = 0; o < kPorts; o++) {
      if (chance(share)) plan.second_mask |= Row(1) << o;
    }
    return plan;
  }

  // Many valid inputs on dense rows, and at least one output with two places
  // and two requesters
  SlotPlan dense_second_plan(int mc_j) {
    SlotPlan plan;
    const int density = random_int(20, 80);
    for (Request& request : plan.request) {
      request.valid = chance(75);
      request.row = random_row_with(density);
      request.weight = chance(25) ? random_int(0, 3) : random_weight();
    }
    const int output = random_int(0, kPorts - 1);
    for (int input : distinct_inputs(2)) {
      plan.request[input].valid = true;
      plan.request[input].row |= Row(1) << output;
    }
    plan.second_mask = (chance(50) ? kAllOutputs : random_row()) | (Row(1) << output);
    plan.mc_j = mc_j;
    return plan;
  }

  SlotPlan equal_weight_plan() {
    SlotPlan plan = random_plan();
    const int weight = random_weight();
    for (Request& request : plan.request) request.weight = weight;
    return plan;
  }

  SlotPlan few_weight_plan() {
    SlotPlan plan = random_plan();
    const int base = random_int(0, kWeightMax - 2);
    for (Request& request : plan.request) request.weight = base + random_int(0, 2);
    return plan;
  }

  // Odd slots: every valid input broadcasts. Even slots: one input broadcasts
  // among inputs with ordinary rows.
  SlotPlan broadcast_plan(int index) {
    SlotPlan plan = (index % 3 == 0) ? equal_weight_plan() : random_plan();
    if (index % 2) {
      for (Request& request : plan.request) request.row = kAllOutputs;
    } else {
      Request& chosen = plan.request[random_int(0, kPorts - 1)];
      chosen.valid = true;
      chosen.row = kAllOutputs;
    }
    return plan;
  }

  SlotPlan single_valid_plan() {
    SlotPlan plan;
    Request& chosen = plan.request[random_int(0, kPorts - 1)];
    chosen.valid = true;
    chosen.row = chance(20) ? kAllOutputs : random_row_with(random_int(1, 60));
    chosen.weight = random_weight();
    plan.mc_j = random_j();
    return plan;
  }

  std::vector<int> distinct_inputs(int count) {
    std::vector<int> order(kPorts);
    for (int i = 0; i < kPorts; i++) order[i] = i;
    for (int index = 0; index < count; index++) {
      std::swap(order[index], order[random_int(index, kPorts - 1)]);
    }
    order.resize(count);
    return order;
  }

  SlotPlan background_plan(int weight_ceiling) {
    SlotPlan plan = random_plan();
    for (Request& request : plan.request) request.weight = random_int(0, weight_ceiling);
    return plan;
  }

  // The top inputs all request one output only. The input after them wins
  // other outputs, so the next iteration passes over every top input but one.
  SlotPlan collide_plan(bool tied) {
    const int count = random_int(2, std::min(8, kPorts / 2));
    const int output = random_int(0, kPorts - 1);
    const int top = kWeightMax - 16;
    SlotPlan plan = background_plan(top - 2);
    const std::vector<int> inputs = distinct_inputs(count + 1);
    for (int index = 0; index < count; index++) {
      Request& request = plan.request[inputs[index]];
      request.valid = true;
      request.row = Row(1) << output;
      request.weight = tied ? top : top + random_int(0, 16);
    }
    Request& next = plan.request[inputs[count]];
    next.valid = true;
    next.row = random_row_with(random_int(2, 40)) & ~(Row(1) << output);
    if (next.row == 0) next.row = Row(1) << ((output + 1) % kPorts);
    next.weight = top - 1;
    plan.mc_j = random_int(2, count + 3);
    return plan;
  }

  // j = 2 and every output of the second input is taken by the first, which
  // also wins ties against it, so the second iteration goes to a third input.
  SlotPlan shadow_plan() {
    const int top = kWeightMax - 16;
    SlotPlan plan = background_plan(top - 4);
    const int first_offset = random_int(0, kPorts - 3);
    const int second_offset = random_int(first_offset + 1, kPorts - 2);
    const int third_offset = random_int(second_offset + 1, kPorts - 1);

    Row row = random_row_with(random_int(5, 50));
    const int spare = random_int(0, kPorts - 1);
    row &= ~(Row(1) << spare);
    if (row == 0) row = Row(1) << ((spare + 1) % kPorts);

    Request& first = plan.request[(rp_ + first_offset) % kPorts];
    first.valid = true;
    first.row = row;
    first.weight = top + random_int(0, 16);

    Request& second = plan.request[(rp_ + second_offset) % kPorts];
    second.valid = true;
    second.row = row & random_row();
    if (second.row == 0) second.row = row & (~row + 1);
    second.weight = chance(30) ? first.weight : first.weight - random_int(1, 2);

    Request& third = plan.request[(rp_ + third_offset) % kPorts];
    third.valid = true;
    third.row = (random_row_with(random_int(2, 40)) & ~row) | (Row(1) << spare);
    third.weight = top - 3;

    plan.mc_j = 2;
    return plan;
  }

  // Dense rows leave few effective inputs among many valid ones
  SlotPlan above_effective_plan() {
    SlotPlan plan;
    Selection full;
    do {
      const int density = random_int(30, 90);
      for (Request& request : plan.request) {
        request.valid = chance(80);
        request.row = random_row_with(density);
        request.weight = chance(30) ? random_int(0, 3) : random_weight();
      }
      full = select_wrrm(plan.request, 0, kMcJMax, rp_);
    } while (full.iterations == full.valid_count);
    plan.mc_j = std::min(127, full.iterations + random_int(1, 4));
    return plan;
  }

  // The top input at j = 1 sits above two or more invalid inputs and one
  // valid input
  SlotPlan top_over_invalid_plan() {
    SlotPlan plan = random_plan();
    const int top = random_int(3, kPorts - 1);
    std::vector<int> below(top);
    for (int i = 0; i < top; i++) below[i] = i;
    std::shuffle(below.begin(), below.end(), random_);
    for (int i = 0; i < top; i++) {
      if (chance(60)) plan.request[i].valid = false;
    }
    plan.request[below[0]].valid = false;
    plan.request[below[1]].valid = false;

    Request& holder = plan.request[top];
    holder.valid = true;
    holder.weight = kWeightMax;
    holder.row = random_row_with(random_int(2, 25));
    Request& lower = plan.request[below[2]];
    lower.valid = true;
    lower.weight = random_int(0, kWeightMax - 1);
    plan.mc_j = 1;
    return plan;
  }

  // MC_J is set to the place of the input among the effective inputs
  SlotPlan opi_at_plan(int input) {
    for (;;) {
      SlotPlan plan = random_plan();
      Request& holder = plan.request[input];
      holder.valid = true;
      if (chance(50)) holder.row = random_row_with(random_int(2, 20));
      if (chance(30)) holder.weight = kWeightMax;
      for (int j = 1; j <= kMcJMax; j++) {
        const Selection trial = select_wrrm(plan.request, 0, j, rp_);
        if (trial.iterations < j) break;
        if (trial.opi == input) {
          plan.mc_j = j;
          return plan;
        }
      }
    }
  }

  // The OPI holder requests one or two outputs. Above it only a heavier
  // input at j = 2 is valid, so every other requester is below it.
  SlotPlan wrap_below_plan() {
    SlotPlan plan;
    const int position = random_int(kPorts / 2, kPorts - 1);
    const int weight = random_int(kWeightMax / 2, kWeightMax - 1);
    Request& holder = plan.request[position];
    holder.valid = true;
    holder.weight = weight;
    holder.row = (Row(1) << random_int(0, kPorts - 1)) | (Row(1) << random_int(0, kPorts - 1));
    plan.mc_j = 1;

    if (position < kPorts - 1 && chance(50)) {
      Request& heavier = plan.request[random_int(position + 1, kPorts - 1)];
      heavier.valid = true;
      heavier.weight = weight + random_int(1, kWeightMax - weight);
      heavier.row = random_row_with(random_int(2, 20)) & ~holder.row;
      if (heavier.row == 0) heavier.row = kAllOutputs & ~holder.row;
      plan.mc_j = 2;
    }

    const int density = random_int(5, 60);
    for (int i = 0; i < position; i++) {
      if (!chance(70)) continue;
      plan.request[i].valid = true;
      plan.request[i].row = random_row_with(density);
      plan.request[i].weight = random_int(0, weight - 1);
    }
    return plan;
  }

  // j moves between extremes and the values around V from slot to slot
  SlotPlan j_change_plan(int index) {
    SlotPlan plan = random_plan();
    int valid_count = 0;
    for (const Request& request : plan.request) valid_count += request.valid;
    const int choices[] = {0, 1, valid_count - 1, valid_count, valid_count + 1, kMcJMax, 127};
    plan.mc_j = std::max(0, choices[(index * 5 + random_int(0, 1)) % 7]);
    return plan;
  }
};

}  // namespace

int main(int argc, char** argv) {
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  // Checker failures are counted per scenario. The run stops at the 200th,
  // which leaves no closing count and so fails.
  context->errorLimit(200);

  uint32_t seed = 1;
  int slots = 2000;
  read_run_options(argc, argv, seed, slots);

  std::printf("lx_mcsel PORTS %d SLOT_CYCLES %d seed %u\n", kPorts, kSlotCycles, seed);
  Bench bench(context.get(), seed);
  bench.run(slots);

  std::printf("%d passed, %d failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 && bench.passed() > 0 ? 0 : 1;
}
