// =============================================================================
// lx_tests_planes.cpp : top-level scenarios of the crossbar planes
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <sstream>
#include <vector>

#include "lx_tests.h"

namespace lxtb {

namespace {

// ---- Helpers -----------------------------------------------------------------------

std::vector<std::string> split_list(const std::string& text) {
  std::vector<std::string> items;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (!item.empty()) items.push_back(item);
  }
  return items;
}

bool need_planes(Bench& bench) {
  if (bench.params.planes > 1) return true;
  bench.context.fail("this scenario needs a build with two or four planes");
  return false;
}

LaneEnables all_lanes() {
  LaneEnables lanes;
  lanes.plane = 0xF;
  lanes.tx.fill(~0ull);
  lanes.rx.fill(~0ull);
  return lanes;
}

// HOL bound of the requirements for j = PORTS, stretched by the turn: an output that only one
// plane reaches takes one matching in T.
int64_t hol_bound(const Bench& bench, const Setup& setup) {
  const int64_t ports = bench.params.ports;
  return bench.context.turn_slots() * (ports + (int64_t(setup.weight_f) * ports) / setup.weight_a - 1);
}

bool write_timing(Bench& bench, int delay, int lead) {
  return bench.write(kRegTiming, timing_value(delay, lead)) && bench.commit();
}

// ---- Traffic with every lane up ----------------------------------------------------------

// Accepted throughput and the share of cells that each plane carries
bool planes_traffic(Bench& bench, const Args& args) {
  const int64_t slots        = args.integer("slots", 2000);
  const int64_t warmup       = args.integer("warmup", 300);
  const double min_ratio     = args.real("min-accept", 0.0);
  const double balance       = args.real("balance", 0.0);
  const double backlog_bound = args.real("backlog-bound", 0.0);
  if (!need_planes(bench) || !bench.bring_up(test_setup(args))) return false;
  test_traffic(bench, args);
  if (!bench.run_slots(warmup)) return false;

  Figures& figures = bench.context.figures;
  const auto cells_before = figures.plane_cells;
  bench.open_window();
  if (!bench.run_slots(slots)) return false;
  const double ratio = bench.window_offered() > 0 ? bench.window_accepted() / bench.window_offered() : 0.0;
  printf("figure accepted_over_offered  %.4f\n", ratio);
  bench.print_figures();

  if (ratio < min_ratio) {
    bench.context.fail(strf("accepted throughput %.4f of offered, below %.4f", ratio, min_ratio));
    return false;
  }
  if (backlog_bound > 0.0 && static_cast<double>(figures.input_max) > backlog_bound) {
    bench.context.fail(strf("VOQ occupancy not bounded: largest input %llu cells",
                            static_cast<unsigned long long>(figures.input_max)));
    return false;
  }

  // Plane balance over the window
  const int planes = bench.params.planes;
  uint64_t total   = 0;
  for (int plane = 0; plane < planes; ++plane) total += figures.plane_cells[plane] - cells_before[plane];
  for (int plane = 0; plane < planes && balance > 0.0; ++plane) {
    const double share = total ? static_cast<double>(figures.plane_cells[plane] - cells_before[plane]) / total : 0.0;
    printf("figure plane_%d_share          %.4f (target %.4f to %.4f)\n", plane, share, (1.0 - balance) / planes,
           (1.0 + balance) / planes);
    if (share < (1.0 - balance) / planes || share > (1.0 + balance) / planes) {
      bench.context.fail(strf("plane %d carries %.4f of the %llu cells, outside %.4f to %.4f", plane, share,
                              static_cast<unsigned long long>(total), (1.0 - balance) / planes,
                              (1.0 + balance) / planes));
      return false;
    }
  }
  return test_finish(bench, args, test_clean_events());
}

// ---- Commits of timing, plane and lane enables under traffic ---------------------------------

struct StepState {
  int delay = 2;
  int lead  = 0;
  LaneEnables lanes;
};

bool parse_lane(const std::string& text, int planes, int ports, int& plane, int& port) {
  if (sscanf(text.c_str(), "%d.%d", &plane, &port) != 2) return false;
  return plane >= 0 && plane < planes && port >= 0 && port < ports;
}

// One step: d<N> CFG_DELAY, l<N> CFG_LEAD, p<hex> PLANE_ENABLE, -tx<p.i> / +tx<p.i> and
// -rx<p.o> / +rx<p.o> one lane, -in<i> / -out<o> every lane of a port, split<i.o> input i on
// plane 0 only and output o on the last plane only, up every plane and lane, w<N> N more slots.
bool apply_step(Bench& bench, StepState& state, const std::string& step, bool& lanes_changed, int64_t& extra) {
  const int planes = bench.params.planes;
  const int ports  = bench.params.ports;
  int plane = 0, port = 0, other = 0;
  unsigned mask = 0;
  lanes_changed = false;
  extra         = 0;
  auto bad = [&] {
    bench.context.fail("bad step '" + step + "'");
    return false;
  };
  if (step == "up") {
    state.lanes   = all_lanes();
    lanes_changed = true;
  } else if (step[0] == 'w') {
    extra = std::atoll(step.c_str() + 1);
    return true;
  } else if (step[0] == 'd' || step[0] == 'l') {
    const int value = std::atoi(step.c_str() + 1);
    (step[0] == 'd' ? state.delay : state.lead) = value;
    return write_timing(bench, state.delay, state.lead);
  } else if (step[0] == 'p') {
    if (sscanf(step.c_str() + 1, "%x", &mask) != 1) return bad();
    state.lanes.plane = mask;
    lanes_changed     = true;
  } else if (step.size() > 3 && (step.compare(0, 3, "-tx") == 0 || step.compare(0, 3, "+tx") == 0 ||
                                 step.compare(0, 3, "-rx") == 0 || step.compare(0, 3, "+rx") == 0)) {
    if (!parse_lane(step.substr(3), planes, ports, plane, port)) return bad();
    uint64_t& lane = step[1] == 't' ? state.lanes.tx[plane] : state.lanes.rx[plane];
    lane           = step[0] == '-' ? lane & ~(1ull << port) : lane | (1ull << port);
    lanes_changed  = true;
  } else if (step.compare(0, 3, "-in") == 0 || step.compare(0, 4, "-out") == 0) {
    const bool input = step[1] == 'i';
    port             = std::atoi(step.c_str() + (input ? 3 : 4));
    if (port < 0 || port >= ports) return bad();
    for (int index = 0; index < planes; ++index) {
      uint64_t& lane = input ? state.lanes.tx[index] : state.lanes.rx[index];
      lane &= ~(1ull << port);
    }
    lanes_changed = true;
  } else if (step.compare(0, 5, "split") == 0) {
    if (sscanf(step.c_str() + 5, "%d.%d", &port, &other) != 2 || port >= ports || other >= ports) return bad();
    for (int index = 0; index < planes; ++index) {
      if (index != 0) state.lanes.tx[index] &= ~(1ull << port);
      if (index != planes - 1) state.lanes.rx[index] &= ~(1ull << other);
    }
    lanes_changed = true;
  } else {
    return bad();
  }
  return bench.set_lanes(state.lanes);
}

bool planes_steps(Bench& bench, const Args& args) {
  const int64_t gap     = args.integer("gap", 200);
  const bool hol_check  = args.integer("hol-check", 0) != 0;
  const double min_ratio = args.real("min-accept", 0.0);
  const bool expect_kept = args.integer("expect-kept", 0) != 0;
  const std::vector<std::string> steps = split_list(args.text("steps", ""));
  const std::vector<std::string> delays = split_list(args.text("sweep-delays", ""));
  const Setup setup = test_setup(args);
  if (!need_planes(bench) || !bench.bring_up(setup)) return false;
  test_traffic(bench, args);
  if (!bench.run_slots(args.integer("warmup", 200))) return false;

  StepState state;
  state.delay = setup.cfg_delay;
  state.lead  = setup.cfg_lead;
  state.lanes = all_lanes();

  // Each delay of the sweep, then every step at it
  std::vector<std::string> plan;
  if (delays.empty()) plan = steps;
  for (const std::string& delay : delays) {
    plan.push_back("d" + delay);
    plan.insert(plan.end(), steps.begin(), steps.end());
  }
  if (plan.empty()) {
    bench.context.fail("no steps given");
    return false;
  }

  int64_t lane_commits = 0;
  bench.open_window();
  for (const std::string& step : plan) {
    bool lanes_changed = false;
    int64_t extra      = 0;
    bench.scoreboard.hol_bound = 0;
    if (!apply_step(bench, state, step, lanes_changed, extra)) return false;
    lane_commits += lanes_changed ? 1 : 0;

    // The bound holds for cells that reach HOL once the commit applies
    if (hol_check && lanes_changed) {
      const int64_t bound = hol_bound(bench, setup);
      if (!bench.run_slots(bound + 8)) return false;
      bench.scoreboard.hol_bound = bound;
    }
    if (!bench.run_slots(gap + extra)) return false;
    if (bench.context.verbose) printf("step %s done at slot %lld\n", step.c_str(), static_cast<long long>(bench.slot()));
  }
  bench.scoreboard.hol_bound = 0;
  printf("figure steps                  %zu steps, %lld lane commits\n", plan.size(),
         static_cast<long long>(lane_commits));
  const double ratio = bench.window_offered() > 0 ? bench.window_accepted() / bench.window_offered() : 0.0;
  printf("figure accepted_over_offered  %.4f over the steps\n", ratio);
  const uint64_t kept = bench.context.figures.cells_kept_after_disable;
  printf("figure cells_kept_on_disabled %llu cells of words computed before the disabling commit\n",
         static_cast<unsigned long long>(kept));
  if (expect_kept && kept == 0) {
    bench.context.fail("no cell of a word computed before a disabling commit was carried on the disabled plane or lane");
    return false;
  }
  if (ratio < min_ratio) {
    bench.context.fail(strf("accepted throughput %.4f of offered over the steps, below %.4f", ratio, min_ratio));
    return false;
  }

  // Every lane up again, so that every VOQ drains
  if (!bench.set_lanes(all_lanes()) || !bench.run_slots(20)) return false;
  bench.print_figures();
  return test_finish(bench, args, test_clean_events());
}

// ---- Transmit lane target ------------------------------------------------------------------

// One input's transmit lane on one plane disabled at 95 % load in normal mode: that input takes
// the lesser of its offered rate and (P - 1) / P, the others as with every lane up.
bool planes_lane_target(Bench& bench, const Args& args) {
  const int64_t slots   = args.integer("slots", 3000);
  const int64_t warmup  = args.integer("warmup", 300);
  const int input       = static_cast<int>(args.integer("input", 5));
  const int plane       = static_cast<int>(args.integer("plane", 1));
  const double min_ratio = args.real("min-accept", 0.94);
  if (!need_planes(bench) || !bench.bring_up(test_setup(args))) return false;
  if (input >= bench.params.ports || plane >= bench.params.planes) {
    bench.context.fail("input or plane out of range");
    return false;
  }
  test_traffic(bench, args);
  if (!bench.run_slots(warmup)) return false;

  LaneEnables lanes = all_lanes();
  lanes.tx[plane] &= ~(1ull << input);
  if (!bench.set_lanes(lanes) || !bench.run_slots(warmup)) return false;

  Figures& figures = bench.context.figures;
  const auto offered_before   = figures.input_offered;
  const auto delivered_before = figures.input_delivered;
  bench.open_window();
  if (!bench.run_slots(slots)) return false;
  const double window = bench.window_slots();

  const double offered   = (figures.input_offered[input] - offered_before[input]) / window;
  const double accepted  = (figures.input_delivered[input] - delivered_before[input]) / window;
  const double limit     = double(bench.params.planes - 1) / bench.params.planes;
  const double expected  = std::min(offered, limit);
  uint64_t others_offered = 0, others_delivered = 0;
  for (int port = 0; port < bench.params.ports; ++port) {
    if (port == input) continue;
    others_offered += figures.input_offered[port] - offered_before[port];
    others_delivered += figures.input_delivered[port] - delivered_before[port];
  }
  const double others = others_offered ? double(others_delivered) / others_offered : 0.0;
  printf("figure lane_input_rate        %.4f cells per slot, offered %.4f, expected %.4f\n", accepted, offered, expected);
  printf("figure other_inputs_accepted  %.4f of offered\n", others);
  bench.print_figures();

  if (std::fabs(accepted - expected) > 0.01 * expected) {
    bench.context.fail(strf("input %d with its lane on plane %d down takes %.4f cells per slot, expected %.4f within 1 %%",
                            input, plane, accepted, expected));
    return false;
  }
  if (others < min_ratio) {
    bench.context.fail(strf("the other inputs accept %.4f of offered, below %.4f", others, min_ratio));
    return false;
  }
  if (!bench.set_lanes(all_lanes()) || !bench.run_slots(20)) return false;
  return test_finish(bench, args, test_clean_events());
}

// ---- Slot ratio over the planes --------------------------------------------------------------

// Multicast-first turns of each plane for every MC_SLOTS of the list, then again with one plane
// disabled: every working plane takes MC_SLOTS in 16 of its own turns.
bool planes_mc_first(Bench& bench, const Args& args) {
  const int64_t slots  = args.integer("slots", 640);
  const int disabled   = static_cast<int>(args.integer("disable-plane", 0));
  const std::vector<std::string> ratios = split_list(args.text("mc-slots-list", "1,2,4,8"));
  Setup setup = test_setup(args);
  if (!need_planes(bench) || !bench.bring_up(setup)) return false;
  test_traffic(bench, args);
  if (!bench.run_slots(100)) return false;

  const int planes = bench.params.planes;
  std::array<int64_t, lx::kMaxPlanes> turns{}, first{};
  bool counting = false;
  bench.on_record = [&](const lx::MatchRecord& record) {
    if (!counting || !record.owns_slot) return;
    for (int matching = 0; matching < bench.context.matchings(); ++matching) {
      if (!record.working[matching]) continue;
      ++turns[record.plane[matching]];
      first[record.plane[matching]] += record.mc_first ? 1 : 0;
    }
  };

  for (int round = 0; round < 2; ++round) {
    if (round == 1) {
      LaneEnables lanes = all_lanes();
      lanes.plane &= ~(1u << disabled);
      if (!bench.set_lanes(lanes) || !bench.run_slots(20)) return false;
    }
    for (const std::string& ratio : ratios) {
      const int mc_slots = std::atoi(ratio.c_str());
      if (!bench.write(kRegMcCtrl, mc_ctrl_value(setup.mc_j, setup.weight_a, setup.weight_f, mc_slots)) ||
          !bench.commit() || !bench.run_slots(20)) {
        return false;
      }
      turns.fill(0);
      first.fill(0);
      counting = true;
      if (!bench.run_slots(slots)) return false;
      counting = false;
      for (int plane = 0; plane < planes; ++plane) {
        const bool working = round == 0 || plane != disabled;
        const double share = turns[plane] ? double(first[plane]) / turns[plane] : 0.0;
        printf("figure mc_first_plane_%d       MC_SLOTS %d%s: %lld of %lld turns (%.4f, rule %.4f)\n", plane, mc_slots,
               round ? " one plane off" : "", static_cast<long long>(first[plane]),
               static_cast<long long>(turns[plane]), share, mc_slots / 16.0);
        if (!working) {
          if (turns[plane] != 0) {
            bench.context.fail(strf("disabled plane %d carries %lld matchings", plane,
                                    static_cast<long long>(turns[plane])));
            return false;
          }
          continue;
        }
        // One turn of slack at each end of the window
        const double expected = turns[plane] * mc_slots / 16.0;
        if (turns[plane] == 0 || std::fabs(first[plane] - expected) > 2.0) {
          bench.context.fail(strf("plane %d takes %lld multicast-first turns of %lld at MC_SLOTS %d, expected %.1f",
                                  plane, static_cast<long long>(first[plane]), static_cast<long long>(turns[plane]),
                                  mc_slots, expected));
          return false;
        }
      }
    }
  }
  bench.on_record = nullptr;
  if (!bench.set_lanes(all_lanes()) || !bench.run_slots(20)) return false;
  return test_finish(bench, args, test_clean_events());
}

// ---- New registers ---------------------------------------------------------------------------

bool expect_read(Bench& bench, uint16_t addr, uint32_t expected, const std::string& what) {
  const uint32_t value = bench.read(addr);
  if (!bench.ok()) return false;
  if (value == expected) return true;
  bench.context.fail(strf("%s: 0x%03x reads %08x, expected %08x", what.c_str(), addr, value, expected));
  return false;
}

// Reset values, staging read-back and the bits of absent planes and ports, then PLANE_GRANTS
// against the cells that each plane carried. With one plane every address reads 0.
bool planes_registers(Bench& bench, const Args& args) {
  const int64_t slots = args.integer("slots", 600);
  if (!bench.bring_up(test_setup(args))) return false;
  const int planes      = bench.params.planes;
  const int ports       = bench.params.ports;
  const uint64_t all    = bench.context.all_ports();
  const uint32_t low    = static_cast<uint32_t>(all);
  const uint32_t high   = static_cast<uint32_t>(all >> 32);
  const bool present    = planes > 1;
  const uint32_t plane_mask = present ? (1u << planes) - 1 : 0;

  // Reset values
  if (!expect_read(bench, kRegPlaneEnable, plane_mask, "PLANE_ENABLE after reset")) return false;
  for (int plane = 0; plane < lx::kMaxPlanes; ++plane) {
    const bool exists = present && plane < planes;
    for (uint16_t base : {uint16_t(kRegTxLaneBase), uint16_t(kRegRxLaneBase)}) {
      const std::string name = strf("%s_LANE_ENABLE plane %d after reset", base == kRegTxLaneBase ? "TX" : "RX", plane);
      if (!expect_read(bench, uint16_t(base + 8 * plane), exists ? low : 0, name)) return false;
      if (!expect_read(bench, uint16_t(base + 8 * plane + 4), exists ? high : 0, name)) return false;
    }
    if (!expect_read(bench, uint16_t(kRegPlaneGrants + 4 * plane), 0, strf("PLANE_GRANTS[%d] after reset", plane))) {
      return false;
    }
  }

  // Staging read-back with every bit written, and none of absent planes or ports kept
  const uint32_t patterns[] = {0xFFFFFFFFu, 0xA5A5A5A5u, 0x5A5A5A5Au, 0u};
  for (uint32_t pattern : patterns) {
    bench.write(kRegPlaneEnable, pattern);
    if (!expect_read(bench, kRegPlaneEnable, pattern & plane_mask, "PLANE_ENABLE read-back")) return false;
    for (int plane = 0; plane < planes; ++plane) {
      for (uint16_t base : {uint16_t(kRegTxLaneBase), uint16_t(kRegRxLaneBase)}) {
        const uint16_t addr = uint16_t(base + 8 * plane);
        bench.write(addr, pattern);
        bench.write(uint16_t(addr + 4), ~pattern);
        const std::string name = strf("lane enables 0x%03x read-back", addr);
        if (!expect_read(bench, addr, present ? pattern & low : 0, name)) return false;
        if (!expect_read(bench, uint16_t(addr + 4), present ? ~pattern & high : 0, name)) return false;
      }
    }
  }
  if (!bench.set_lanes(all_lanes())) return false;
  if (!test_wait_status(bench, kStatusCommitPending, false, 16, "the commit of every lane")) return false;

  // Counters against the cells of each plane
  test_traffic(bench, args);
  if (!bench.run_slots(slots) || !bench.drain(2000 + 2 * ports * bench.params.classes)) return false;
  for (int plane = 0; plane < lx::kMaxPlanes; ++plane) {
    const uint32_t expected = present && plane < planes ? static_cast<uint32_t>(bench.context.figures.plane_cells[plane]) : 0;
    if (!expect_read(bench, uint16_t(kRegPlaneGrants + 4 * plane), expected, strf("PLANE_GRANTS[%d]", plane))) {
      return false;
    }
  }
  bench.print_figures();
  return test_finish(bench, args, test_clean_events());
}

// ---- Reset under traffic with lanes down ----------------------------------------------------

// A reset in mid-traffic with a plane and two lanes down, and an access to PLANE_ENABLE whose
// access phase starts in the cycle rst_n rises, in the first cycle after the internal reset, in
// the last cycle of the RAM clear and in T. A write is staged, a read returns the reset value,
// and the lane enables are back at their reset values.
bool planes_reset_access(Bench& bench, const Args& args) {
  const bool write       = args.text("access", "write") == "write";
  const int reset_cycles = static_cast<int>(args.integer("reset-cycles", 3));
  const int64_t slots    = args.integer("slots", 150);
  const int64_t clear_end = 2 + 2 * bench.params.ports;
  const int64_t starts[] = {0, 2, clear_end - 1, clear_end};
  const Setup setup      = test_setup(args);
  if (!need_planes(bench) || !bench.bring_up(setup)) return false;
  const int planes           = bench.params.planes;
  const uint32_t plane_mask  = (1u << planes) - 1;
  const uint64_t all         = bench.context.all_ports();
  LaneEnables down = all_lanes();
  down.plane &= ~(1u << (planes - 1));
  down.tx[0] &= ~(1ull << 2);
  down.rx[0] &= ~(1ull << 3);

  for (int64_t start : starts) {
    test_traffic(bench, args);
    if (!bench.set_lanes(down) || !bench.run_slots(slots)) return false;
    ApbTransfer transfer;
    transfer.write = write;
    transfer.addr  = kRegPlaneEnable;
    transfer.wdata = write ? 1u : 0u;
    if (!test_reset_with_access(bench, transfer, reset_cycles, start)) return false;
    if (write) {
      if (!expect_read(bench, kRegPlaneEnable, 1u, "PLANE_ENABLE written in T + 1")) return false;
      if (!bench.write(kRegPlaneEnable, plane_mask)) return false;
    } else if (bench.last_transfer().rdata != plane_mask) {
      bench.context.fail(strf("PLANE_ENABLE read in T + 1 returned %08x, expected its reset value %08x",
                              bench.last_transfer().rdata, plane_mask));
      return false;
    }
    for (int plane = 0; plane < planes; ++plane) {
      if (!expect_read(bench, uint16_t(kRegTxLaneBase + 8 * plane), static_cast<uint32_t>(all), "TX_LANE_ENABLE after reset") ||
          !expect_read(bench, uint16_t(kRegRxLaneBase + 8 * plane), static_cast<uint32_t>(all), "RX_LANE_ENABLE after reset")) {
        return false;
      }
    }
    if (!test_restart(bench, setup)) return false;
  }
  test_traffic(bench, args);
  if (!bench.run_slots(slots)) return false;
  return test_finish(bench, args, test_never_events());
}

}  // namespace

void add_plane_scenarios(std::map<std::string, ScenarioEntry>& table) {
  const unsigned all = kOptionSetup | kOptionTraffic | kOptionDrain;
  table["planes_traffic"] = {planes_traffic, test_options(all, {"slots", "warmup", "min-accept", "balance",
                                                                "backlog-bound"})};
  table["planes_steps"] = {planes_steps, test_options(all, {"expect-kept", "gap", "hol-check", "min-accept", "steps", "sweep-delays",
                                                              "warmup"})};
  table["planes_lane_target"] = {planes_lane_target, test_options(all, {"slots", "warmup", "input", "plane",
                                                                        "min-accept"})};
  table["planes_mc_first"] = {planes_mc_first, test_options(all, {"slots", "disable-plane", "mc-slots-list"})};
  table["planes_reset_access"] = {planes_reset_access, test_options(all, {"access", "reset-cycles", "slots"})};
  table["planes_registers"] = {planes_registers, test_options(all, {"slots"})};
}

}  // namespace lxtb
