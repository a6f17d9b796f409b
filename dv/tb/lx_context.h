// =============================================================================
// lx_context.h : state shared by the harness components
// =============================================================================

#ifndef LX_CONTEXT_H
#define LX_CONTEXT_H

#include <array>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

#include "lx_model.h"
#include "lx_tb_util.h"

namespace lxtb {

// ---- Traffic -------------------------------------------------------------------

struct Traffic {
  bool active          = false;
  uint64_t input_mask  = ~0ull;  // inputs that receive arrivals
  double uc_load       = 0.0;    // unicast cells per input and slot
  uint64_t uc_dest_mask = ~0ull;
  double hot_fraction  = 0.0;    // share of unicast cells sent to hot_output
  int hot_output       = 0;
  double own_output    = 0.0;    // above 0, unicast of input i goes to output i with this share, else to i + 1
  std::vector<double> class_weights;  // unicast class mix, empty for uniform
  double mc_rate       = 0.0;    // multicast cells per input and slot
  double mc_fanout     = 4.0;    // mean fanout
  bool mc_broadcast    = false;  // every multicast cell goes to every output of mc_dest_mask
  uint64_t broadcast_inputs = 0;  // inputs whose multicast cells all go to every output of mc_dest_mask
  uint64_t mc_dest_mask = ~0ull;
  int mc_class         = -1;     // -1 for a uniform class
};

// ---- Delivery ledger -----------------------------------------------------------

struct McOrigin {
  uint64_t want      = 0;  // destinations of the cell as it arrived
  uint64_t delivered = 0;
  uint64_t pruned    = 0;  // given up by OUT_ENABLE
  uint64_t lost      = 0;  // in flight across a reset
};

// ---- Figures ---------------------------------------------------------------------

struct Figures {
  uint64_t uc_offered        = 0;
  uint64_t uc_delivered      = 0;
  uint64_t uc_lost_in_reset  = 0;
  uint64_t mc_offered        = 0;
  uint64_t mc_copies_delivered = 0;
  uint64_t mc_copies_lost_in_reset = 0;
  uint64_t mc_reannounced    = 0;
  uint64_t mc_copies_pruned  = 0;
  uint64_t grant_messages_lost = 0;
  double mc_delay_sum     = 0.0;  // multicast cell delay, arrival to retire
  uint64_t mc_delay_count = 0;

  // request to earliest grant, in matchings after the slot of the request message
  int64_t latency_min   = INT64_MAX;
  int64_t latency_max   = 0;
  double latency_sum    = 0.0;
  uint64_t latency_count = 0;

  // occupancy sampled once per slot
  double occupancy_sum        = 0.0;  // cells per input
  uint64_t occupancy_samples  = 0;
  uint64_t voq_max            = 0;    // largest single VOQ
  uint64_t input_max          = 0;    // largest input total

  uint64_t egress_max = 0;
  double egress_sum   = 0.0;  // cells per egress buffer, sampled with the VOQ occupancy

  // random arrivals per output while traffic is on, and a digest of every one of them
  std::array<uint64_t, lx::kMaxPorts> output_offered{};
  uint64_t arrival_digest = 0;
  uint64_t traffic_slots = 0;

  // Unicast cells by input, and cells (multicast copies each) by plane
  std::array<uint64_t, lx::kMaxPorts> input_offered{};
  std::array<uint64_t, lx::kMaxPorts> input_delivered{};
  std::array<uint64_t, lx::kMaxPlanes> plane_cells{};
  // Cells on a plane or lane that a later commit disabled, carried by words computed before it
  uint64_t cells_kept_after_disable = 0;
};

// ---- Planes ---------------------------------------------------------------------

// Plane and lane enables as a commit makes them act, from matching M(slot) on
struct LaneEnables {
  int64_t slot   = 0;
  uint32_t plane = 0xF;
  std::array<uint64_t, lx::kMaxPlanes> tx{{~0ull, ~0ull, ~0ull, ~0ull}};
  std::array<uint64_t, lx::kMaxPlanes> rx{{~0ull, ~0ull, ~0ull, ~0ull}};
};

// Planes of the matchings of data slot x
struct Turn {
  std::array<int, 2> plane{};
  std::array<bool, 2> working{};
};

inline Turn plane_turn(int planes, bool speedup, int64_t data_slot, uint32_t plane_enable) {
  Turn turn;
  if (planes <= 1) {
    turn.working[0] = true;
    turn.working[1] = speedup;
    return turn;
  }
  const int matchings = speedup ? 2 : 1;
  const int64_t hold  = planes / matchings;
  const int group     = static_cast<int>(data_slot % hold);
  const int64_t round = data_slot / hold;
  if (matchings == 1) {
    turn.plane[0]   = group;
    turn.working[0] = (plane_enable >> group) & 1;
    return turn;
  }
  const int rotate = static_cast<int>((round & 1) ^ ((round >> 4) & 1));
  const int first  = 2 * group + rotate;
  const int second = 2 * group + 1 - rotate;
  const bool first_on  = (plane_enable >> first) & 1;
  const bool second_on = (plane_enable >> second) & 1;
  turn.plane = {first, second};
  turn.working = {first_on, second_on};
  if (!first_on && second_on) {
    turn.plane   = {second, first};
    turn.working = {true, false};
  }
  return turn;
}

// ---- Context --------------------------------------------------------------------

struct Context {
  lx::Params params;
  int64_t cycle = 0;
  Rng traffic_rng{1};
  Rng error_rng{2};
  Rng drain_rng{3};
  Traffic traffic;
  Figures figures;
  uint64_t out_enable = ~0ull;  // OUT_ENABLE as line cards are told it
  // Mode that the run should act in, as the test expects it from its MODE writes, never as the
  // block reports it. Line cards and the crossbar work in this mode.
  bool speedup = false;
  uint64_t next_cell_id = 1;
  std::unordered_map<uint64_t, McOrigin> mc_origins;

  // Per-output multicast order holds for an input until one of its grant messages is lost or
  // one of its copies is pruned or announced again.
  uint64_t mc_order_exempt  = 0;
  uint64_t mc_order_checked = 0;
  std::vector<uint64_t> mc_last_origin;  // [input * kMaxPorts + output]

  bool failed = false;
  std::string failure;
  bool verbose = false;

  void fail(const std::string& text) {
    if (failed) return;
    failed  = true;
    failure = strf("cycle %lld: ", static_cast<long long>(cycle)) + text;
  }

  uint64_t all_ports() const { return port_mask(params.ports); }
  // Sub-slots exist only with one plane; with planes the K matchings of a slot go to K planes.
  int planes() const { return params.planes; }
  int matchings() const { return speedup ? 2 : 1; }
  int turn_slots() const { return planes() > 1 ? planes() / matchings() : 1; }
  int subslots() const { return speedup && planes() == 1 ? 2 : 1; }
  int half_slot() const { return params.slot_cycles / 2; }
  int lead_limit() const { return subslots() == 2 ? half_slot() - 2 : params.slot_cycles - 2; }

  // Enables of every commit since bring-up, oldest first, and those that apply to M(slot)
  std::vector<LaneEnables> lane_history;
  const LaneEnables& lanes_for(int64_t slot) const {
    static const LaneEnables all_up;
    const LaneEnables* found = &all_up;
    for (const LaneEnables& entry : lane_history) {
      if (entry.slot <= slot) found = &entry;
    }
    return *found;
  }
};

}  // namespace lxtb

#endif  // LX_CONTEXT_H
