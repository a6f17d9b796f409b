// =============================================================================
// lx_core.cpp : slot-level matching, VOQ, credit and multicast state
// =============================================================================

#include <algorithm>

#include "lx_model_impl.h"

namespace lx {

namespace {

const SlotUpdate kEmptyUpdate{};

// ---- Multicast selection, rank form -----------------------------------------
struct WrrmResult {
  SlotCore::SubSlotGrant grant;  // [sub-slot][output] input, -1 if none
  std::vector<uint32_t> rank;    // [input]
  int opi = 0;
};

inline bool beats(int first, int second, const std::vector<uint32_t>& weight, uint32_t rp,
                  int ports) {
  if (weight[first] != weight[second]) return weight[first] > weight[second];
  uint32_t first_distance  = (first - static_cast<int>(rp) + ports) % ports;
  uint32_t second_distance = (second - static_cast<int>(rp) + ports) % ports;
  return first_distance < second_distance;
}

// Outputs in 'second' have two places, filled in sub-slot order: weighted least rank, weighted
// second-least rank, then round-robin order.
WrrmResult wrrm_by_rank(int ports, const std::vector<uint64_t>& request,
                        const std::vector<uint32_t>& weight, uint32_t rp, uint32_t j,
                        uint64_t second) {
  WrrmResult result;
  for (auto& grant : result.grant) grant.assign(ports, -1);
  result.rank.assign(ports, 0);
  j = std::min(j, kMcJMax);

  // ranks: r(i) counts the valid inputs that beat i
  std::vector<uint32_t> distance(ports);
  for (int input = 0; input < ports; ++input) {
    distance[input] = static_cast<uint32_t>((input - static_cast<int>(rp) + ports) % ports);
  }
  int valid_count = 0;
  for (int input = 0; input < ports; ++input) {
    if (!request[input]) continue;
    ++valid_count;
    uint32_t rank = 0;
    for (int other = 0; other < ports; ++other) {
      if (!request[other] || other == input) continue;
      if (weight[other] > weight[input] ||
          (weight[other] == weight[input] && distance[other] < distance[input])) {
        ++rank;
      }
    }
    result.rank[input] = rank;
  }

  // least and second-least rank valid requesters of every output
  std::vector<uint64_t> column(ports, 0);
  for (int input = 0; input < ports; ++input) {
    for (uint64_t bits = request[input]; bits; bits &= bits - 1) {
      column[__builtin_ctzll(bits)] |= 1ull << input;
    }
  }
  std::vector<int> root(ports, -1), runner(ports, -1);
  std::vector<bool> effective(ports, false);
  for (int output = 0; output < ports; ++output) {
    for (uint64_t bits = column[output]; bits; bits &= bits - 1) {
      int input = __builtin_ctzll(bits);
      if (root[output] < 0 || result.rank[input] < result.rank[root[output]]) {
        runner[output] = root[output];
        root[output]   = input;
      } else if (runner[output] < 0 || result.rank[input] < result.rank[runner[output]]) {
        runner[output] = input;
      }
    }
    if (!((second >> output) & 1)) runner[output] = -1;
    if (root[output] >= 0) effective[root[output]] = true;
    if (runner[output] >= 0) effective[runner[output]] = true;
  }

  // threshold: rank of the j-th effective input
  std::vector<int> by_rank(ports, -1);
  for (int input = 0; input < ports; ++input) {
    if (request[input]) by_rank[result.rank[input]] = input;
  }
  int threshold  = -1;
  bool unlimited = false;
  if (j > 0) {
    uint32_t counted = 0;
    for (int rank = 0; rank < valid_count; ++rank) {
      if (effective[by_rank[rank]] && ++counted == j) {
        threshold = rank;
        break;
      }
    }
    unlimited = counted < j;
  }

  // weighted stage
  auto within = [&](int input) {
    return input >= 0 && (unlimited || static_cast<int>(result.rank[input]) <= threshold);
  };
  for (int output = 0; output < ports; ++output) {
    if (within(root[output])) result.grant[0][output] = root[output];
    if (within(runner[output])) result.grant[1][output] = runner[output];
  }

  // output pointer index
  result.opi = threshold >= 0 ? by_rank[threshold] : static_cast<int>(rp);

  // round-robin completion of the places left
  int start = (result.opi + 1) % ports;
  for (int output = 0; output < ports; ++output) {
    uint64_t candidates = column[output];
    if (!candidates) continue;
    int& first_place = result.grant[0][output];
    if (first_place < 0) first_place = first_from(candidates, start);
    candidates &= ~(1ull << first_place);
    if (!((second >> output) & 1) || result.grant[1][output] >= 0 || !candidates) continue;
    result.grant[1][output] = first_from(candidates, start);
  }
  return result;
}

// The placement list of an output's two multicast picks: both kept in order, both kept swapped,
// then one alone, the heavier first, each in matching 0 before matching 1.
template <typename Fits, typename Place>
void place_by_list(int output, int heavier, int lighter, const Fits& fits, const Place& place) {
  if (fits(0, heavier) && fits(1, lighter)) {
    place(0, output, heavier);
    place(1, output, lighter);
  } else if (fits(1, heavier) && fits(0, lighter)) {
    place(1, output, heavier);
    place(0, output, lighter);
  } else if (fits(0, heavier)) {
    place(0, output, heavier);
  } else if (fits(1, heavier)) {
    place(1, output, heavier);
  } else if (fits(0, lighter)) {
    place(0, output, lighter);
  } else if (fits(1, lighter)) {
    place(1, output, lighter);
  }
}

}  // namespace

// ---- Turn -------------------------------------------------------------------
Turn turn_of(int planes, uint32_t data_slot, bool speedup, uint32_t plane_enable) {
  Turn turn;
  if (planes <= 1) {
    turn.working = {true, speedup};
    return turn;
  }
  const int shift       = (planes >= 4 ? 2 : 1) - (speedup ? 1 : 0);
  const uint32_t x      = data_slot & 0xFFFFu;
  const int group       = static_cast<int>(x & ((1u << shift) - 1));
  const uint32_t number = x >> shift;
  auto enabled          = [&](int plane) { return ((plane_enable >> plane) & 1) != 0; };
  if (!speedup) {
    turn.plane   = {group, 0};
    turn.working = {enabled(group), false};
    return turn;
  }

  // pair 2g, 2g + 1; matching 0 takes 2g + r unless only the other plane is enabled
  const int rotate = static_cast<int>((number ^ (number >> 4)) & 1);
  const int first  = 2 * group + rotate;
  const int second = 2 * group + 1 - rotate;
  if (!enabled(first) && enabled(second)) {
    turn.plane   = {second, first};
    turn.working = {true, false};
  } else {
    turn.plane   = {first, second};
    turn.working = {enabled(first), enabled(second)};
  }
  return turn;
}

// ---- Static selection entry points ------------------------------------------
std::vector<int> SlotCore::rank_wrrm(int ports, const std::vector<uint64_t>& request,
                                     const std::vector<uint32_t>& weight, uint32_t rp, uint32_t j) {
  return wrrm_by_rank(ports, request, weight, rp, j, 0).grant[0];
}

SlotCore::SubSlotGrant SlotCore::rank_wrrm(int ports, const std::vector<uint64_t>& request,
                                           const std::vector<uint32_t>& weight, uint32_t rp,
                                           uint32_t j, uint64_t second) {
  return wrrm_by_rank(ports, request, weight, rp, j, second).grant;
}

// Independent form: j iterations with the granted outputs masked out of the requests. An input
// left with no free requested output is skipped and does not use up an iteration.
std::vector<int> SlotCore::sequential_wrrm(int ports, const std::vector<uint64_t>& request,
                                           const std::vector<uint32_t>& weight, uint32_t rp,
                                           uint32_t j) {
  std::vector<int> grant(ports, -1);
  j = std::min(j, kMcJMax);

  uint64_t requested = 0;
  for (int input = 0; input < ports; ++input) requested |= request[input];
  uint64_t free_outputs = requested;

  int last      = -1;
  uint32_t used = 0;
  while (used < j) {
    int heaviest = -1;
    for (int input = 0; input < ports; ++input) {
      if (!(request[input] & free_outputs)) continue;
      if (heaviest < 0 || beats(input, heaviest, weight, rp, ports)) heaviest = input;
    }
    if (heaviest < 0) break;
    for (uint64_t bits = request[heaviest] & free_outputs; bits; bits &= bits - 1) {
      grant[__builtin_ctzll(bits)] = heaviest;
    }
    free_outputs &= ~request[heaviest];
    last = heaviest;
    ++used;
  }

  // The pointer falls back to rp when the iterations ran out of inputs before j.
  int opi = (used == j && last >= 0) ? last : static_cast<int>(rp);
  for (int output = 0; output < ports; ++output) {
    if (!((free_outputs >> output) & 1)) continue;
    for (int step = 1; step <= ports; ++step) {
      int input = (opi + step) % ports;
      if ((request[input] >> output) & 1) {
        grant[output] = input;
        break;
      }
    }
  }
  return grant;
}

// Independent form with capacity: each iteration gives the heaviest input not yet taken that has
// a requested output with a place left one place at every such output.
SlotCore::SubSlotGrant SlotCore::sequential_wrrm(int ports, const std::vector<uint64_t>& request,
                                                 const std::vector<uint32_t>& weight, uint32_t rp,
                                                 uint32_t j, uint64_t second) {
  SubSlotGrant grant;
  for (auto& places : grant) places.assign(ports, -1);
  j = std::min(j, kMcJMax);

  std::vector<int> places_left(ports, 0);
  for (int input = 0; input < ports; ++input) {
    for (uint64_t bits = request[input]; bits; bits &= bits - 1) {
      int output          = __builtin_ctzll(bits);
      places_left[output] = 1 + static_cast<int>((second >> output) & 1);
    }
  }
  auto open_outputs = [&]() {
    uint64_t open = 0;
    for (int output = 0; output < ports; ++output) {
      if (places_left[output] > 0) open |= 1ull << output;
    }
    return open;
  };
  auto take = [&](int output, int input) {
    grant[grant[0][output] < 0 ? 0 : 1][output] = input;
    --places_left[output];
  };

  uint64_t taken = 0;
  int last       = -1;
  uint32_t used  = 0;
  while (used < j) {
    uint64_t open = open_outputs();
    int heaviest  = -1;
    for (int input = 0; input < ports; ++input) {
      if (((taken >> input) & 1) || !(request[input] & open)) continue;
      if (heaviest < 0 || beats(input, heaviest, weight, rp, ports)) heaviest = input;
    }
    if (heaviest < 0) break;
    for (uint64_t bits = request[heaviest] & open; bits; bits &= bits - 1) {
      take(__builtin_ctzll(bits), heaviest);
    }
    taken |= 1ull << heaviest;
    last = heaviest;
    ++used;
  }

  int opi = (used == j && last >= 0) ? last : static_cast<int>(rp);
  for (int output = 0; output < ports; ++output) {
    for (int step = 1; step <= ports && places_left[output] > 0; ++step) {
      int input = (opi + step) % ports;
      if (!((request[input] >> output) & 1) || grant[0][output] == input) continue;
      take(output, input);
    }
  }
  return grant;
}

// ---- State ------------------------------------------------------------------
void SlotCore::Impl::reset() {
  ports         = params.ports;
  classes       = params.classes;
  uc_iterations = (params.slot_cycles - 3) / 2;
  slot          = 0;
  voq.assign(static_cast<size_t>(kMaxPorts) * kMaxPorts * kMaxClasses, 0);
  nonzero.assign(ports, {});
  two_or_more.assign(ports, {});
  for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
    last_uc_port[sub_slot].assign(ports, -1);
    last_uc_class[sub_slot].assign(ports, -1);
    grant_pointer[sub_slot].assign(ports, {});
    accept_pointer[sub_slot].assign(ports, {});
  }
  for (auto& entry : uc_history) entry = UcHistory{};
  credit.assign(ports, 0);
  for (auto& entry : ds_history) entry = DataSlotHistory{};
  have_owned      = false;
  highest_data    = 0;
  have_claimed    = false;
  highest_claimed = 0;
  reserve_next    = false;
  reserved        = 0;
  live            = 0;
  echo_seq.assign(ports, 0);
  mc.assign(ports, McInput{});
  rp            = 0;
  accumulator   = 0;
  mc_first_held = false;
  events        = SlotEvents{};
}

void SlotCore::Impl::set_count(int input, int output, int cls, uint32_t value) {
  voq[(static_cast<size_t>(input) * kMaxPorts + output) * kMaxClasses + cls] =
      static_cast<uint16_t>(value);
  if (value) {
    nonzero[input][cls] |= 1ull << output;
  } else {
    nonzero[input][cls] &= ~(1ull << output);
  }
  if (value >= 2) {
    two_or_more[input][cls] |= 1ull << output;
  } else {
    two_or_more[input][cls] &= ~(1ull << output);
  }
}

// ---- VOQ counters -----------------------------------------------------------
void SlotCore::Impl::apply_voq_updates(const std::vector<SlotUpdate>& updates) {
  struct Touch {
    int output      = 0;
    int cls         = 0;
    int64_t delta   = 0;
    bool refreshed  = false;
    int64_t refresh = 0;
  };

  for (int input = 0; input < ports; ++input) {
    const SlotUpdate& update =
        input < static_cast<int>(updates.size()) ? updates[input] : kEmptyUpdate;
    Touch touched[6];
    int touch_count = 0;
    int last_operation[kMaxPorts];
    std::fill(last_operation, last_operation + ports, -1);
    auto find       = [&](int output, int cls) -> Touch& {
      for (int index = 0; index < touch_count; ++index) {
        if (touched[index].output == output && touched[index].cls == cls) return touched[index];
      }
      touched[touch_count]        = Touch{};
      touched[touch_count].output = output;
      touched[touch_count].cls    = cls;
      return touched[touch_count++];
    };

    // increments and refresh
    if (update.valid) {
      for (int index = 0; index < 2; ++index) {
        const auto& increment = update.inc[index];
        if (!increment.valid) continue;
        find(increment.port, increment.cls).delta += increment.count;
        last_operation[increment.port] = 1 + index;
      }
      if (update.refresh.valid) {
        uint32_t distance = (slot - 1u - update.ack_tag) & 0xFFu;
        if (distance <= kHistorySlots) {
          int64_t in_flight = 0;
          for (uint32_t back = 1; back <= distance; ++back) {
            uint32_t past          = (slot - back) & 0xFFFFu;
            const UcHistory& entry = uc_history[past % kHistorySlots];
            if (!entry.valid || entry.slot != past) continue;
            for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
              if (entry.port[sub_slot][input] == update.refresh.port &&
                  entry.cls[sub_slot][input] == update.refresh.cls) {
                ++in_flight;
              }
            }
          }
          Touch& touch    = find(update.refresh.port, update.refresh.cls);
          touch.refreshed = true;
          touch.refresh   = static_cast<int64_t>(update.refresh.count) - in_flight;
          last_operation[update.refresh.port] = 3;
        } else {
          ++events.refresh_drop;
        }
      }
    }

    // grants of the previous matching; a second grant to another output is operation 4
    const int first_port = last_uc_port[0][input];
    for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
      const int output = last_uc_port[sub_slot][input];
      if (output < 0) continue;
      find(output, last_uc_class[sub_slot][input]).delta -= 1;
      const int operation = (sub_slot == 1 && first_port >= 0 && first_port != output) ? 4 : 0;
      last_operation[output] = std::max(last_operation[output], operation);
    }

    // write back with clamp, one event per (input, output) entry
    uint64_t clamped_outputs = 0;
    for (int index = 0; index < touch_count; ++index) {
      const Touch& touch = touched[index];
      int64_t value =
          touch.refreshed
              ? touch.refresh
              : static_cast<int64_t>(count(input, touch.output, touch.cls)) + touch.delta;
      if (value < 0 || value > kVoqMax) {
        value = value < 0 ? 0 : kVoqMax;
        clamped_outputs |= 1ull << touch.output;
      }
      set_count(input, touch.output, touch.cls, static_cast<uint32_t>(value));
    }
    events.voq_clamp += static_cast<uint32_t>(__builtin_popcountll(clamped_outputs));
    for (uint64_t outputs = clamped_outputs; outputs; outputs &= outputs - 1) {
      const int output = __builtin_ctzll(outputs);
      ++events.voq_clamp_at[2 * last_operation[output] + (input & 1)];
    }
  }
}

// ---- Unicast request-grant-accept -------------------------------------------
void SlotCore::Impl::unicast_match(const std::vector<std::array<uint64_t, kMaxClasses>>& rows,
                                   uint64_t in_mask, uint64_t out_mask, int iterations,
                                   int pointer_set, std::vector<int>& port, std::vector<int>& cls,
                                   std::vector<bool>& first) const {
  const PointerSet& grant_pointers  = grant_pointer[pointer_set];
  const PointerSet& accept_pointers = accept_pointer[pointer_set];
  port.assign(ports, -1);
  cls.assign(ports, -1);
  first.assign(ports, false);

  // requests at the highest class of each pair
  std::vector<std::array<uint64_t, kMaxClasses>> column(ports);
  for (auto& entry : column) entry.fill(0);
  for (uint64_t inputs = in_mask; inputs; inputs &= inputs - 1) {
    int input     = __builtin_ctzll(inputs);
    uint64_t seen = 0;
    for (int level = classes - 1; level >= 0; --level) {
      uint64_t row = rows[input][level] & out_mask & ~seen;
      seen |= row;
      for (uint64_t bits = row; bits; bits &= bits - 1) {
        column[__builtin_ctzll(bits)][level] |= 1ull << input;
      }
    }
  }

  uint64_t free_inputs  = in_mask;
  uint64_t free_outputs = out_mask;
  std::vector<std::array<uint64_t, kMaxClasses>> granted(ports);
  for (int iteration = 0; iteration < iterations; ++iteration) {
    // grant
    for (auto& entry : granted) entry.fill(0);
    uint64_t granted_inputs = 0;
    for (uint64_t outputs = free_outputs; outputs; outputs &= outputs - 1) {
      int output = __builtin_ctzll(outputs);
      for (int level = classes - 1; level >= 0; --level) {
        uint64_t candidates = column[output][level] & free_inputs;
        if (!candidates) continue;
        int input = first_from(candidates, grant_pointers[output][level]);
        granted[input][level] |= 1ull << output;
        granted_inputs |= 1ull << input;
        break;
      }
    }
    if (!granted_inputs) break;

    // accept
    for (uint64_t inputs = granted_inputs; inputs; inputs &= inputs - 1) {
      int input = __builtin_ctzll(inputs);
      for (int level = classes - 1; level >= 0; --level) {
        if (!granted[input][level]) continue;
        int output   = first_from(granted[input][level], accept_pointers[input][level]);
        port[input]  = output;
        cls[input]   = level;
        first[input] = iteration == 0;
        free_inputs &= ~(1ull << input);
        free_outputs &= ~(1ull << output);
        break;
      }
    }
  }
}

// ---- Speedup merge ----------------------------------------------------------
void SlotCore::Impl::merge_speedup(MatchRecord& record, const SubSlotGrant& selection) const {
  std::array<SubSlotRecord, kSubSlots>& sub = record.sub;
  uint64_t uc_inputs[kSubSlots] = {}, uc_outputs[kSubSlots] = {};
  uint64_t mc_inputs[kSubSlots] = {}, mc_outputs[kSubSlots] = {};
  for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
    for (int input = 0; input < ports; ++input) {
      const int output = sub[sub_slot].uc_match_port[input];
      if (output < 0) continue;
      uc_inputs[sub_slot] |= 1ull << input;
      uc_outputs[sub_slot] |= 1ull << output;
    }
    for (int output = 0; output < ports; ++output) {
      const int input = selection[sub_slot][output];
      if (input < 0) continue;
      mc_inputs[sub_slot] |= 1ull << input;
      mc_outputs[sub_slot] |= 1ull << output;
    }
  }
  auto place_mc = [&](int sub_slot, int output, int input) {
    SubSlotRecord& view     = sub[sub_slot];
    view.out_source[output] = input;
    view.out_mc[output]     = true;
    view.mc_served[input] |= 1ull << output;
  };
  auto place_uc = [&](int sub_slot, int input) {
    SubSlotRecord& view     = sub[sub_slot];
    const int output        = view.uc_match_port[input];
    view.out_source[output] = input;
    view.out_mc[output]     = false;
    view.uc_port[input]     = output;
    view.uc_class[input]    = view.uc_match_class[input];
    view.uc_first[input]    = view.uc_match_first[input];
  };

  // multicast-first: sub-slots as selected
  if (record.mc_first) {
    for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
      for (int output = 0; output < ports; ++output) {
        const int input = selection[sub_slot][output];
        if (input >= 0) place_mc(sub_slot, output, input);
      }
      for (int input = 0; input < ports; ++input) {
        const int output = sub[sub_slot].uc_match_port[input];
        if (output < 0) continue;
        const bool taken = ((mc_inputs[sub_slot] >> input) & 1) || ((mc_outputs[sub_slot] >> output) & 1);
        if (!taken) place_uc(sub_slot, input);
      }
    }
    return;
  }

  // unicast-first: multicast grants placed around the unicast pairs
  for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
    for (int input = 0; input < ports; ++input) {
      if (sub[sub_slot].uc_match_port[input] >= 0) place_uc(sub_slot, input);
    }
  }
  for (int output = 0; output < ports; ++output) {
    const int heavier = selection[0][output];
    const int lighter = selection[1][output];
    auto fits         = [&](int sub_slot, int input) {
      return input >= 0 && ((sub[sub_slot].out_mask >> output) & 1) &&
             !((uc_outputs[sub_slot] >> output) & 1) && !((uc_inputs[sub_slot] >> input) & 1);
    };
    place_by_list(output, heavier, lighter, fits, place_mc);
  }
}

// ---- Planes merge -----------------------------------------------------------
// Every slot of a K = 2 planes build places the multicast grants by the list of the speedup
// merge. A unicast pair takes a place only in a unicast-first slot, and the lanes of matching k
// are part of its masks.
void SlotCore::Impl::merge_planes(MatchRecord& record, const SubSlotGrant& selection) const {
  std::array<SubSlotRecord, kSubSlots>& sub = record.sub;
  uint64_t uc_inputs[kSubSlots] = {}, uc_outputs[kSubSlots] = {};
  for (int match = 0; match < kSubSlots; ++match) {
    for (int input = 0; input < ports; ++input) {
      const int output = sub[match].uc_match_port[input];
      if (output < 0) continue;
      uc_inputs[match] |= 1ull << input;
      uc_outputs[match] |= 1ull << output;
    }
  }

  // multicast placement
  uint64_t mc_inputs[kSubSlots] = {}, mc_outputs[kSubSlots] = {};
  auto place_mc = [&](int match, int output, int input) {
    SubSlotRecord& view     = sub[match];
    view.out_source[output] = input;
    view.out_mc[output]     = true;
    view.mc_served[input] |= 1ull << output;
    mc_inputs[match] |= 1ull << input;
    mc_outputs[match] |= 1ull << output;
  };
  for (int output = 0; output < ports; ++output) {
    const int heavier = selection[0][output];
    const int lighter = selection[1][output];
    auto fits         = [&](int match, int input) {
      if (input < 0 || !((record.out_match[match] >> output) & 1) ||
          !((record.in_match[match] >> input) & 1)) {
        return false;
      }
      return record.mc_first ||
             (!((uc_outputs[match] >> output) & 1) && !((uc_inputs[match] >> input) & 1));
    };
    place_by_list(output, heavier, lighter, fits, place_mc);
  }

  // unicast pairs
  for (int match = 0; match < kSubSlots; ++match) {
    SubSlotRecord& view = sub[match];
    for (int input = 0; input < ports; ++input) {
      const int output = view.uc_match_port[input];
      if (output < 0) continue;
      if (record.mc_first &&
          (((mc_inputs[match] >> input) & 1) || ((mc_outputs[match] >> output) & 1))) {
        continue;
      }
      view.out_source[output] = input;
      view.out_mc[output]     = false;
      view.uc_port[input]     = output;
      view.uc_class[input]    = view.uc_match_class[input];
      view.uc_first[input]    = view.uc_match_first[input];
    }
  }
}

// ---- One slot ---------------------------------------------------------------
MatchRecord SlotCore::Impl::step(const std::vector<SlotUpdate>& updates) {
  const uint64_t all_ports = port_mask(ports);
  auto update_of           = [&](int port) -> const SlotUpdate& {
    return port < static_cast<int>(updates.size()) ? updates[port] : kEmptyUpdate;
  };
  events = SlotEvents{};
  const bool speedup = config.speedup && params.slot_cycles >= kSpeedupCycles;

  MatchRecord record;
  uint32_t delay   = std::clamp<uint32_t>(config.cfg_delay, 1, 7);
  uint32_t mc_j    = std::min(config.mc_j, kMcJMax);
  record.slot      = slot;
  record.delay     = delay;
  record.data_slot = (slot + 1 + delay) & 0xFFFFu;
  record.mc_j      = mc_j;
  record.rp        = rp;
  record.live_mask = live;
  record.speedup   = speedup;

  // turn of the data slot
  const int planes     = params.planes;
  const bool planar    = planes >= 2;
  const int turn_slots = planar ? planes / (speedup ? 2 : 1) : 1;
  const Turn turn      = turn_of(planes, record.data_slot, speedup, config.plane_enable);
  record.plane         = turn.plane;
  record.working       = turn.working;

  SubSlotRecord& zero = record.sub[0];
  SubSlotRecord& one  = record.sub[1];

  // echo of the latest applied request
  for (int port = 0; port < ports; ++port) {
    if (update_of(port).valid) echo_seq[port] = update_of(port).seq;
  }

  // eligibility; sub-slot 1 needs a second credit
  uint64_t credit_ok = 0, credit_two = 0;
  for (int output = 0; output < ports; ++output) {
    if (credit[output] >= 1) credit_ok |= 1ull << output;
    if (credit[output] >= 2) credit_two |= 1ull << output;
  }
  uint64_t in_mask  = config.enable ? (config.in_enable & live & all_ports) : 0;
  uint64_t out_base = config.enable ? (config.out_enable & live & all_ports) : 0;
  uint64_t out_mask = out_base & credit_ok;
  std::array<uint64_t, 2>& in_match  = record.in_match;
  std::array<uint64_t, 2>& out_match = record.out_match;
  if (!planar) {
    in_match  = {in_mask, speedup ? in_mask : 0};
    out_match = {out_mask, speedup ? out_mask & credit_two : 0};
  } else {
    // Matching 1 needs one credit more at the outputs that matching 0 already has.
    for (int match = 0; match < (speedup ? 2 : 1); ++match) {
      if (!turn.working[match]) continue;
      const int plane       = turn.plane[match];
      const uint64_t second = (credit_ok & ~out_match[0]) | (credit_two & out_match[0]);
      in_match[match]       = in_mask & config.tx_lane_enable[plane];
      out_match[match] = out_base & config.rx_lane_enable[plane] & (match == 0 ? credit_ok : second);
    }
    in_mask  = in_match[0] | in_match[1];
    out_mask = out_match[0] | out_match[1];
  }
  record.in_mask  = in_mask;
  record.out_mask = out_mask;
  zero.out_mask   = out_match[0];
  one.out_mask    = out_match[1];

  // unicast requests, less the grants of M(m - 1)
  record.uc_request.assign(ports, {});
  std::vector<std::array<uint64_t, kMaxClasses>> rows(ports), rows_two(ports);
  for (int input = 0; input < ports; ++input) {
    rows[input].fill(0);
    rows_two[input].fill(0);
    for (int level = 0; level < classes; ++level) {
      rows[input][level]     = nonzero[input][level];
      rows_two[input][level] = two_or_more[input][level];
    }
    for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
      const int output = last_uc_port[sub_slot][input];
      if (output < 0) continue;
      const int level  = last_uc_class[sub_slot][input];
      uint32_t granted = 0;
      for (int other = 0; other < kSubSlots; ++other) {
        granted += last_uc_port[other][input] == output && last_uc_class[other][input] == level;
      }
      const uint32_t value = count(input, output, level);
      if (value < granted + 1) rows[input][level] &= ~(1ull << output);
      if (value < granted + 2) rows_two[input][level] &= ~(1ull << output);
    }
    for (int level = 0; level < classes; ++level) {
      for (uint64_t bits = rows[input][level]; bits; bits &= bits - 1) {
        record.uc_request[input][__builtin_ctzll(bits)] |= static_cast<uint8_t>(1u << level);
      }
    }
  }
  zero.uc_request = record.uc_request;

  // multicast requests and weights
  record.mc_request.assign(ports, 0);
  record.mc_weight.assign(ports, 0);
  record.mc_age.assign(ports, 0);
  for (int input = 0; input < ports; ++input) {
    const McInput& block = mc[input];
    if (block.queue.empty()) continue;
    uint32_t fanout         = popcount64(block.residue);
    record.mc_weight[input] = config.weight_a * block.age + config.weight_f * (ports - fanout);
    record.mc_age[input]    = block.age;
    if (((in_mask >> input) & 1) && (block.residue & out_mask)) {
      record.mc_request[input] = block.residue & out_mask;
    }
  }
  const uint64_t capacity_two = out_match[0] & out_match[1];
  WrrmResult selection =
      wrrm_by_rank(ports, record.mc_request, record.mc_weight, rp, mc_j, capacity_two);
  record.mc_rank = selection.rank;
  record.opi     = selection.opi;
  zero.mc_grant  = selection.grant[0];
  one.mc_grant   = selection.grant[1];

  // unicast matchings; M(m, 1) requests what M(m - 1) and M(m, 0) leave
  // With one working plane M(m, 0) takes every iteration, as in normal mode.
  const bool one_plane = planar && speedup && turn.working[0] && !turn.working[1];
  const int first_iterations = speedup && !one_plane ? (uc_iterations + 1) / 2 : uc_iterations;
  unicast_match(rows, in_match[0], out_match[0], first_iterations, 0, zero.uc_match_port,
                zero.uc_match_class, zero.uc_match_first);
  one.uc_request.assign(ports, {});
  if (speedup) {
    std::vector<std::array<uint64_t, kMaxClasses>> rows_second(rows_two);
    for (int input = 0; input < ports; ++input) {
      for (int level = 0; level < classes; ++level) {
        uint64_t row = rows[input][level];
        if (zero.uc_match_class[input] == level) row &= ~(1ull << zero.uc_match_port[input]);
        rows_second[input][level] |= row;
        for (uint64_t bits = rows_second[input][level]; bits; bits &= bits - 1) {
          one.uc_request[input][__builtin_ctzll(bits)] |= static_cast<uint8_t>(1u << level);
        }
      }
    }
    unicast_match(rows_second, in_match[1], out_match[1], uc_iterations - first_iterations, 1,
                  one.uc_match_port, one.uc_match_class, one.uc_match_first);
  } else {
    one.uc_match_port.assign(ports, -1);
    one.uc_match_class.assign(ports, -1);
    one.uc_match_first.assign(ports, false);
  }
  const std::vector<int>& uc_port   = zero.uc_match_port;
  const std::vector<int>& uc_class  = zero.uc_match_class;
  const std::vector<bool>& uc_first = zero.uc_match_first;

  // merge by slot ratio; with P >= 2 the accumulator steps once per turn of T slots
  if (slot % turn_slots == 0) {
    uint32_t sum  = accumulator + std::min(config.mc_slots, kMcPeriod);
    mc_first_held = sum >= kMcPeriod;
    accumulator   = mc_first_held ? sum - kMcPeriod : sum;
  }
  record.mc_first = mc_first_held;

  uint64_t mc_inputs = 0, mc_outputs = 0, uc_inputs = 0, uc_outputs = 0;
  for (int output = 0; output < ports; ++output) {
    if (selection.grant[0][output] >= 0) {
      mc_outputs |= 1ull << output;
      mc_inputs |= 1ull << selection.grant[0][output];
    }
  }
  for (int input = 0; input < ports; ++input) {
    if (uc_port[input] >= 0) {
      uc_inputs |= 1ull << input;
      uc_outputs |= 1ull << uc_port[input];
    }
  }

  // A rise at this boundary reserves its data slot before M(m) claims one
  auto above = [](uint32_t x, uint32_t y) {
    uint32_t distance = (x - y) & 0xFFFFu;
    return distance != 0 && distance < 0x8000u;
  };
  uint32_t data_slot = record.data_slot;
  if (reserve_next) {
    reserved = have_claimed && !above(data_slot, highest_claimed) ? (highest_claimed + 1) & 0xFFFFu
                                                                   : data_slot;
    highest_claimed      = (reserved + turn_slots - 1) & 0xFFFFu;
    record.reserved_last = highest_claimed;
    have_claimed         = true;
    reserve_next         = false;
    record.reserves_slot = true;
    record.reserved_slot = reserved;
  }
  record.owns_slot = !have_claimed || above(data_slot, highest_claimed);

  for (SubSlotRecord& view : record.sub) {
    view.out_source.assign(ports, -1);
    view.out_mc.assign(ports, false);
    view.uc_port.assign(ports, -1);
    view.uc_class.assign(ports, -1);
    view.uc_first.assign(ports, false);
    view.mc_served.assign(ports, 0);
  }
  if (record.owns_slot && speedup && planar) {
    merge_planes(record, selection.grant);
  } else if (record.owns_slot && speedup) {
    merge_speedup(record, selection.grant);
  } else if (record.owns_slot) {
    for (int output = 0; output < ports; ++output) {
      int input = selection.grant[0][output];
      if (input < 0) continue;
      if (!record.mc_first && (((uc_inputs >> input) & 1) || ((uc_outputs >> output) & 1))) {
        continue;
      }
      zero.out_source[output] = input;
      zero.out_mc[output]     = true;
      zero.mc_served[input] |= 1ull << output;
    }
    for (int input = 0; input < ports; ++input) {
      int output = uc_port[input];
      if (output < 0) continue;
      if (record.mc_first && (((mc_inputs >> input) & 1) || ((mc_outputs >> output) & 1))) {
        continue;
      }
      zero.out_source[output] = input;
      zero.out_mc[output]     = false;
      zero.uc_port[input]     = output;
      zero.uc_class[input]    = uc_class[input];
      zero.uc_first[input]    = uc_first[input];
    }
  }
  record.out_source = zero.out_source;
  record.out_mc     = zero.out_mc;
  record.uc_port    = zero.uc_port;
  record.uc_class   = zero.uc_class;
  record.uc_first   = zero.uc_first;
  record.mc_served  = zero.mc_served;

  // VOQ counters of slot m with the grants of M(m - 1)
  apply_voq_updates(updates);

  // unicast history
  UcHistory& history = uc_history[slot % kHistorySlots];
  history.valid      = true;
  history.slot       = slot;
  for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
    const SubSlotRecord& view = record.sub[sub_slot];
    history.port[sub_slot].assign(ports, -1);
    history.cls[sub_slot].assign(ports, -1);
    for (int input = 0; input < ports; ++input) {
      history.port[sub_slot][input]  = static_cast<int8_t>(view.uc_port[input]);
      history.cls[sub_slot][input]   = static_cast<int8_t>(view.uc_class[input]);
      last_uc_port[sub_slot][input]  = view.uc_port[input];
      last_uc_class[sub_slot][input] = view.uc_class[input];
    }
  }

  // pointers of each sub-slot
  for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
    const SubSlotRecord& view = record.sub[sub_slot];
    for (int input = 0; input < ports; ++input) {
      if (view.uc_port[input] < 0 || !view.uc_first[input]) continue;
      int output                             = view.uc_port[input];
      int level                              = view.uc_class[input];
      grant_pointer[sub_slot][output][level] = static_cast<uint8_t>((input + 1) % ports);
      accept_pointer[sub_slot][input][level] = static_cast<uint8_t>((output + 1) % ports);
    }
  }

  // credits; an output takes one credit per sub-slot granted
  std::array<uint64_t, kSubSlots> granted_outputs{};
  for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
    for (int output = 0; output < ports; ++output) {
      if (record.sub[sub_slot].out_source[output] >= 0) granted_outputs[sub_slot] |= 1ull << output;
    }
  }
  auto grants_to = [](const std::array<uint64_t, kSubSlots>& granted, int output) {
    return static_cast<uint32_t>(((granted[0] >> output) & 1) + ((granted[1] >> output) & 1));
  };
  if (record.owns_slot) {
    DataSlotHistory& entry = ds_history[data_slot % kHistorySlots];
    entry.valid            = true;
    entry.slot             = data_slot;
    entry.granted          = granted_outputs;
    highest_data           = data_slot;
    have_owned             = true;
    highest_claimed        = data_slot;
    have_claimed           = true;
  }
  for (int output = 0; output < ports; ++output) {
    const SlotUpdate& update = update_of(output);
    uint32_t granted_now     = grants_to(granted_outputs, output);
    bool reported            = false;
    if (update.valid) {
      uint32_t distance = (highest_data - update.credit_tag) & 0xFFu;
      if (distance <= kHistorySlots - 1) {
        int64_t in_flight = 0;
        for (uint32_t back = 0; back < distance; ++back) {
          uint32_t past                = (highest_data - back) & 0xFFFFu;
          const DataSlotHistory& entry = ds_history[past % kHistorySlots];
          if (entry.valid && entry.slot == past) in_flight += grants_to(entry.granted, output);
        }
        int64_t value = static_cast<int64_t>(update.credit_free) - in_flight;
        if (value < 0) {
          value = 0;
          ++events.credit_clip;
        }
        credit[output] = static_cast<uint32_t>(value);
        reported       = true;
      } else {
        ++events.credit_drop;
      }
    }
    if (!reported) credit[output] -= granted_now;
  }

  // Reach of each input over the enabled planes. Residue bits of outputs that an input does not
  // reach are pruned as those of a disabled output, or its cell would never retire.
  std::vector<uint64_t> reach(ports, all_ports);
  if (planar) {
    for (int input = 0; input < ports; ++input) {
      reach[input] = 0;
      for (int plane = 0; plane < planes; ++plane) {
        if (((config.plane_enable >> plane) & 1) && ((config.tx_lane_enable[plane] >> input) & 1)) {
          reach[input] |= config.rx_lane_enable[plane];
        }
      }
    }
  }

  // multicast residue, retire, restart and announce; served is the union of the sub-slots
  record.mc.assign(ports, McStatus{});
  for (int input = 0; input < ports; ++input) {
    McInput& block           = mc[input];
    McStatus& status         = record.mc[input];
    const SlotUpdate& update = update_of(input);
    if (!block.queue.empty()) {
      const McCell& cell = block.queue.front();
      uint64_t served    = zero.mc_served[input] | one.mc_served[input];
      uint64_t left      = block.residue & ~served & config.out_enable & reach[input] & all_ports;
      status.hol         = true;
      status.cls         = cell.cls;
      status.hol_seq     = cell.seq;
      status.grant       = served != 0;
      status.served      = served;
      status.residue     = left;
      status.retire      = left == 0;
      if (status.retire) {
        block.queue.pop_front();
        block.residue = block.queue.empty() ? 0 : block.queue.front().bitmap;
        block.age     = 0;
      } else {
        block.residue = left;
        block.age     = std::min(block.age + 1, kAgeMax);
      }
    }
    if (update.valid && update.restart) {
      block.queue.clear();
      block.residue      = 0;
      block.age          = 0;
      block.expected_seq = 0;
    }
    if (update.valid && update.announce.valid) {
      if (update.announce.seq == block.expected_seq && block.queue.size() < kMcQueueDepth) {
        McCell cell;
        cell.bitmap = update.announce.bitmap & all_ports;
        cell.cls    = update.announce.cls;
        cell.seq    = update.announce.seq;
        if (block.queue.empty()) {
          block.residue = cell.bitmap;
          block.age     = 0;
        }
        block.queue.push_back(cell);
        block.expected_seq = (update.announce.seq + 1) & 0xF;
      } else {
        ++events.announce_drop;
      }
    }
    status.expected_seq = block.expected_seq;
  }

  // liveness from the restart messages of this slot
  for (int port = 0; port < ports; ++port) {
    const SlotUpdate& update = update_of(port);
    if (update.valid && update.restart) live |= 1ull << port;
  }

  record.echo_seq = echo_seq;
  rp              = (rp + 1) % ports;
  slot            = (slot + 1) & 0xFFFFu;
  return record;
}

// ---- Public wrapper ---------------------------------------------------------
SlotCore::SlotCore(const Params& params, const SlotConfig& config) : impl_(new Impl) {
  impl_->params = params;
  impl_->config = config;
  impl_->reset();
}

SlotCore::~SlotCore() = default;

SlotCore::SlotCore(const SlotCore& other) : impl_(new Impl(*other.impl_)) {}

SlotCore& SlotCore::operator=(const SlotCore& other) {
  if (this != &other) *impl_ = *other.impl_;
  return *this;
}

void SlotCore::configure(const SlotConfig& config) {
  impl_->config = config;
}

const SlotConfig& SlotCore::config() const {
  return impl_->config;
}

void SlotCore::reserve_data_slot() {
  impl_->reserve_next = true;
}

MatchRecord SlotCore::step(const std::vector<SlotUpdate>& updates) {
  return impl_->step(updates);
}

const SlotEvents& SlotCore::events() const {
  return impl_->events;
}

uint32_t SlotCore::next_slot() const {
  return impl_->slot;
}

uint64_t SlotCore::live_mask() const {
  return impl_->live;
}

uint32_t SlotCore::voq_count(int input, int output, int cls) const {
  return impl_->count(input, output, cls);
}

uint32_t SlotCore::credit(int output) const {
  return impl_->credit[output];
}

uint32_t SlotCore::mc_queue_size(int input) const {
  return static_cast<uint32_t>(impl_->mc[input].queue.size());
}

uint32_t SlotCore::mc_expected_seq(int input) const {
  return impl_->mc[input].expected_seq;
}

}  // namespace lx
