// =============================================================================
// lx_fabric.cpp : crossbar data plane and egress buffers
// =============================================================================

#include "lx_fabric.h"

#include <algorithm>

namespace lxtb {

namespace {

// Output sources and idle inputs of one sub-slot of a record. Normal mode reads the fields of
// the whole matching.
bool matching_subslot(const lx::Params& params, const lx::MatchRecord& record, int subslot, std::vector<int>& sources,
                      uint64_t& idle) {
  const int ports = params.ports;
  const bool whole = !record.speedup && subslot == 0;
  const std::vector<int>& out_source      = whole ? record.out_source : record.sub[subslot].out_source;
  const std::vector<int>& uc_port         = whole ? record.uc_port : record.sub[subslot].uc_port;
  const std::vector<uint64_t>& mc_served  = whole ? record.mc_served : record.sub[subslot].mc_served;
  if (out_source.size() < size_t(ports) || uc_port.size() < size_t(ports) || mc_served.size() < size_t(ports)) {
    return false;
  }
  sources.assign(out_source.begin(), out_source.begin() + ports);
  idle = 0;
  for (int input = 0; input < ports; ++input) {
    if (uc_port[input] < 0 && mc_served[input] == 0) idle |= 1ull << input;
  }
  return true;
}

}  // namespace

Fabric::Fabric(Context& context) : context_(context) {
  egress.resize(context.params.ports);
  lane_busy_.assign(context.params.ports, std::array<int64_t, lx::kMaxPlanes>{});
  plane_launch_slot_.fill(-1);
  // Every grant of data slot x has reached its line card by the launch of word x plus this.
  resolve_delay_ = 3 * context.params.slot_cycles + 12;
}

// ---- Inputs from the bench -------------------------------------------------------

void Fabric::on_config(const std::array<uint8_t, lx::kMaxPorts>& select) {
  const int subslots = context_.subslots();
  ConfigWord word;
  word.data_slot = config_count_ / subslots + 1;
  word.subslot   = static_cast<int>(config_count_ % subslots);
  word.launch    = context_.cycle;
  word.select    = select;
  words_.push_back(word);
  ++config_count_;
}

void Fabric::on_plane_buses(const lx::CycleOut& link) {
  const int planes = context_.planes();
  const int ports  = context_.params.ports;
  uint32_t valid   = 0;
  for (int plane = 0; plane < lx::kMaxPlanes; ++plane) {
    if (link.plane_valid[plane]) valid |= 1u << plane;
  }

  // Hold of every bus outside its launch
  for (int plane = 0; plane < planes; ++plane) {
    if (((valid >> plane) & 1) || plane_launch_slot_[plane] < 0) continue;
    for (int output = 0; output < ports; ++output) {
      if (link.plane_select[plane][output] == held_select_[plane][output] &&
          link.plane_parity[plane][output] == held_parity_[plane][output]) {
        continue;
      }
      context_.fail(strf("plane %d: output %d select changes from %d to %d without a valid, in the turn of data slot %lld",
                         plane, output, held_select_[plane][output], link.plane_select[plane][output],
                         static_cast<long long>(plane_launch_slot_[plane])));
      return;
    }
  }
  if (valid == 0) return;

  // Planes of the turn group of the next data slot
  PlaneWord word;
  word.data_slot       = ++config_count_;
  word.launch          = context_.cycle;
  word.planes          = valid;
  const int matchings  = context_.matchings();
  const int64_t hold   = context_.turn_slots();
  const int group      = static_cast<int>(word.data_slot % hold);
  const uint32_t group_planes = ((1u << matchings) - 1) << (matchings * group);
  if (valid != group_planes) {
    context_.fail(strf("data slot %lld: words launched on planes %x, its turn group %d takes planes %x",
                       static_cast<long long>(word.data_slot), valid, group, group_planes));
    return;
  }
  for (int plane = 0; plane < planes; ++plane) {
    if (!((valid >> plane) & 1)) continue;
    const int64_t previous = plane_launch_slot_[plane];
    if (previous >= 0 && word.data_slot - previous != hold) {
      context_.fail(strf("plane %d: word of data slot %lld held for %lld data slots, the turn is %lld", plane,
                         static_cast<long long>(previous), static_cast<long long>(word.data_slot - previous),
                         static_cast<long long>(hold)));
      return;
    }
    plane_launch_slot_[plane] = word.data_slot;
    held_select_[plane]       = link.plane_select[plane];
    held_parity_[plane]       = link.plane_parity[plane];
    word.select[plane]        = link.plane_select[plane];
  }
  plane_words_.push_back(word);
}

// Turn of a matching against the turn rule and its grants against the enables of its commit
bool Fabric::check_owner_lanes(const lx::MatchRecord& record, const Ownership& owner) {
  const int ports            = context_.params.ports;
  const int matchings        = context_.matchings();
  const uint32_t plane_mask  = (1u << context_.planes()) - 1;
  const LaneEnables& lanes   = context_.lanes_for(record.slot);
  const Turn turn = plane_turn(context_.planes(), context_.speedup, record.data_slot, lanes.plane & plane_mask);
  for (int matching = 0; matching < 2; ++matching) {
    const bool expected = matching < matchings && turn.working[matching];
    if (owner.working[matching] != expected || (expected && owner.plane[matching] != turn.plane[matching])) {
      context_.fail(strf("model M(%u) data slot %u: matching %d on plane %d working %d, the turn rule gives plane %d "
                         "working %d (PLANE_ENABLE %x)", record.slot, record.data_slot, matching,
                         owner.plane[matching], owner.working[matching], turn.plane[matching], expected,
                         lanes.plane & plane_mask));
      return false;
    }
  }
  for (int matching = 0; matching < matchings; ++matching) {
    const int plane = owner.plane[matching];
    for (int output = 0; output < ports; ++output) {
      const int input = owner.out_source[matching][output];
      if (input < 0) continue;
      const bool allowed = owner.working[matching] && ((lanes.plane >> plane) & 1) && ((lanes.tx[plane] >> input) & 1) &&
                           ((lanes.rx[plane] >> output) & 1);
      if (!allowed) {
        context_.fail(strf("model M(%u) data slot %u: matching %d grants %d->%d on plane %d, whose plane or lane is "
                           "disabled", record.slot, record.data_slot, matching, input, output, plane));
        return false;
      }
    }
  }
  return true;
}

void Fabric::on_matching(const lx::MatchRecord& record) {
  if (!record.owns_slot) return;
  Ownership owner;
  if (context_.planes() > 1) {
    owner.slot    = record.slot;
    owner.plane   = record.plane;
    owner.working = record.working;
    for (int matching = 0; matching < 2; ++matching) {
      if (matching < context_.matchings()) {
        if (!matching_subslot(context_.params, record, matching, owner.out_source[matching],
                              owner.idle_inputs[matching])) {
          context_.fail(strf("model record of M(%u) has no matching %d", record.slot, matching));
          return;
        }
      } else {
        owner.out_source[matching].assign(context_.params.ports, -1);
        owner.idle_inputs[matching] = context_.all_ports();
      }
    }
    if (!check_owner_lanes(record, owner)) return;
    owners_[record.data_slot & 0xFFFF] = owner;
    return;
  }
  for (int subslot = 0; subslot < context_.subslots(); ++subslot) {
    if (!matching_subslot(context_.params, record, subslot, owner.out_source[subslot], owner.idle_inputs[subslot])) {
      context_.fail(strf("model record of M(%u) has no matching of sub-slot %d", record.slot, subslot));
      return;
    }
  }
  owners_[record.data_slot & 0xFFFF] = owner;
}

void Fabric::send(int input, int64_t data_slot, const CellSend& cell) {
  // A grant of the previous run applied after a reset names a data slot that never comes
  if (cell.granted < reset_cycle_) {
    lose(cell);
    return;
  }
  if (data_slot <= last_resolved_) {
    context_.fail(strf("line card %d learned of its cell for data slot %lld after that slot was resolved", input,
                       static_cast<long long>(data_slot)));
    return;
  }
  sends_[data_slot].push_back(std::make_pair(input, cell));
}

// A data slot is resolved once every word of it is on the bus and its grants have had time to
// reach the line cards.
void Fabric::tick() {
  if (context_.planes() > 1) {
    while (!plane_words_.empty() && plane_words_.front().launch + resolve_delay_ + link_delay <= context_.cycle &&
           !context_.failed) {
      const PlaneWord word = plane_words_.front();
      plane_words_.pop_front();
      resolve_planes(word);
    }
    return;
  }
  const size_t subslots = static_cast<size_t>(context_.subslots());
  while (words_.size() >= subslots && words_.front().launch + resolve_delay_ + link_delay <= context_.cycle) {
    std::vector<ConfigWord> words(words_.begin(), words_.begin() + subslots);
    words_.erase(words_.begin(), words_.begin() + subslots);
    if (words.front().subslot != 0 || words.back().data_slot != words.front().data_slot) {
      context_.fail(strf("configuration words out of step at data slot %lld",
                         static_cast<long long>(words[0].data_slot)));
      return;
    }
    resolve(words);
  }
}

void Fabric::lose(const CellSend& cell) {
  if (!cell.multicast) {
    ++context_.figures.uc_lost_in_reset;
    return;
  }
  context_.figures.mc_copies_lost_in_reset += popcount64(cell.outputs);
  auto origin = context_.mc_origins.find(cell.cell_id);
  if (origin == context_.mc_origins.end()) return;
  origin->second.lost |= cell.outputs;
  if ((origin->second.delivered | origin->second.pruned | origin->second.lost) == origin->second.want) {
    context_.mc_origins.erase(origin);
  }
}

void Fabric::reset() {
  // A multicast cell sent in both sub-slots is one set of copies
  for (auto& entry : sends_) {
    uint64_t multicast_lost = 0;
    for (auto& item : entry.second) {
      const uint64_t input = 1ull << item.first;
      if (item.second.multicast && (multicast_lost & input)) continue;
      if (item.second.multicast) multicast_lost |= input;
      lose(item.second);
    }
  }
  reset_cycle_ = context_.cycle;
  sends_.clear();
  words_.clear();
  owners_.clear();
  plane_words_.clear();
  plane_launch_slot_.fill(-1);
  for (auto& lanes : lane_busy_) lanes.fill(0);
  config_count_  = 0;
  last_resolved_ = 0;
}

int Fabric::credit_free(int port) const {
  const int free = egress[port].capacity - egress[port].occupancy;
  return std::max(0, std::min(255, free));
}

// ---- Data slot resolution --------------------------------------------------------

void Fabric::resolve(const std::vector<ConfigWord>& words) {
  const int ports         = context_.params.ports;
  const int64_t data_slot = words.front().data_slot;
  const int subslots      = static_cast<int>(words.size());

  // Cells of each sub-slot, one per input at most
  std::vector<std::vector<const CellSend*>> cells(subslots, std::vector<const CellSend*>(ports, nullptr));
  auto found = sends_.find(data_slot);
  if (found != sends_.end()) {
    for (auto& item : found->second) {
      const int subslot = item.second.subslot;
      if (subslot < 0 || subslot >= subslots) {
        context_.fail(strf("input %d sends a cell in sub-slot %d of data slot %lld, which has %d", item.first, subslot,
                           static_cast<long long>(data_slot), subslots));
        return;
      }
      if (cells[subslot][item.first] != nullptr) {
        context_.fail(subslots == 1 ? strf("input %d sends two cells in data slot %lld", item.first,
                                           static_cast<long long>(data_slot))
                                    : strf("input %d sends two cells in sub-slot %d of data slot %lld", item.first,
                                           subslot, static_cast<long long>(data_slot)));
        return;
      }
      cells[subslot][item.first] = &item.second;
    }
  }

  auto owner = owners_.find(static_cast<uint32_t>(data_slot & 0xFFFF));
  const Ownership* ownership = owner == owners_.end() ? nullptr : &owner->second;
  std::vector<uint64_t> switched(ports, 0);
  for (const ConfigWord& word : words) {
    if (!switch_subslot(word, cells[word.subslot], ownership, switched)) return;
  }

  // Every output of a cell is switched, a multicast cell in one of its sub-slots
  for (int input = 0; input < ports; ++input) {
    uint64_t wanted = 0;
    int subslot     = 0;
    for (int index = 0; index < subslots; ++index) {
      if (cells[index][input] == nullptr) continue;
      wanted |= cells[index][input]->outputs;
      subslot = index;
    }
    const uint64_t missing = wanted & ~switched[input];
    if (missing == 0) continue;
    const int output = __builtin_ctzll(missing);
    context_.fail(strf("data slot %lld: cell of input %d for output %d is not switched (output selects %d)",
                       static_cast<long long>(data_slot), input, output, words[subslot].select[output]));
    return;
  }

  // Egress drain, one cell per data slot
  for (int output = 0; output < ports; ++output) {
    const bool drain = context_.drain_rng.bernoulli(egress[output].drain_rate);
    if (drain && egress[output].occupancy > 0) --egress[output].occupancy;
  }

  if (found != sends_.end()) sends_.erase(found);
  if (owner != owners_.end()) owners_.erase(owner);
  last_resolved_ = data_slot;
}

// One word against the matching of its sub-slot and the cells sent in it. 'switched' collects
// the outputs that each input reached in the data slot.
bool Fabric::switch_subslot(const ConfigWord& word, const std::vector<const CellSend*>& cells, const Ownership* owner,
                            std::vector<uint64_t>& switched) {
  const int ports         = context_.params.ports;
  const int64_t data_slot = word.data_slot;
  const std::string where = context_.speedup ? strf("data slot %lld sub-slot %d", static_cast<long long>(data_slot),
                                                    word.subslot)
                                             : strf("data slot %lld", static_cast<long long>(data_slot));

  // Selects against the matching that owns the slot
  if (owner != nullptr) {
    const std::vector<int>& sources = owner->out_source[word.subslot];
    const uint64_t idle             = owner->idle_inputs[word.subslot];
    for (int output = 0; output < ports; ++output) {
      const int select = word.select[output];
      const int source = sources[output];
      if (source >= 0 && select != source) {
        context_.fail(strf("%s: output %d selects input %d, matched to input %d", where.c_str(), output, select,
                           source));
        return false;
      }
      if (source < 0 && (select >= ports || !((idle >> select) & 1))) {
        context_.fail(strf("%s: unmatched output %d selects input %d, which is not idle", where.c_str(), output,
                           select));
        return false;
      }
    }
    for (int input = 0; input < ports; ++input) {
      if (cells[input] == nullptr) continue;
      for (int output = 0; output < ports; ++output) {
        if (!((cells[input]->outputs >> output) & 1) || sources[output] == input) continue;
        if (cells[input]->multicast && context_.speedup) continue;
        context_.fail(strf("%s: input %d sends to output %d, which the owning matching does not grant it",
                           where.c_str(), input, output));
        return false;
      }
    }
  } else {
    for (int input = 0; input < ports; ++input) {
      if (cells[input] == nullptr) continue;
      context_.fail(strf("%s: input %d sends a cell, but no matching owns the slot", where.c_str(), input));
      return false;
    }
  }

  // Crossbar
  for (int output = 0; output < ports; ++output) {
    const int select = word.select[output];
    if (select >= ports || cells[select] == nullptr) continue;
    if (!((cells[select]->outputs >> output) & 1)) {
      context_.fail(strf("%s: output %d receives a cell of input %d that was not granted to it", where.c_str(), output,
                         select));
      return false;
    }
    switched[select] |= 1ull << output;
    deliver(output, select, *cells[select], data_slot);
    if (context_.failed) return false;
  }
  return true;
}

void Fabric::deliver(int output, int input, const CellSend& cell, int64_t data_slot) {
  EgressBuffer& buffer = egress[output];
  if (++buffer.occupancy > buffer.capacity) {
    context_.fail(strf("egress buffer %d overflows in data slot %lld (capacity %d, cell from input %d)", output,
                       static_cast<long long>(data_slot), buffer.capacity, input));
    return;
  }
  context_.figures.egress_max = std::max<uint64_t>(context_.figures.egress_max, buffer.occupancy);
  if (!cell.multicast) {
    ++context_.figures.uc_delivered;
    ++context_.figures.input_delivered[input];
    return;
  }

  ++context_.figures.mc_copies_delivered;
  auto origin = context_.mc_origins.find(cell.cell_id);
  const uint64_t bit = 1ull << output;
  if (origin == context_.mc_origins.end() || !(origin->second.want & bit) ||
      (origin->second.delivered & bit) || (origin->second.pruned & bit) || (origin->second.lost & bit)) {
    context_.fail(strf("data slot %lld: output %d receives a duplicate or unwanted copy of multicast cell %llu from input %d",
                       static_cast<long long>(data_slot), output, static_cast<unsigned long long>(cell.cell_id), input));
    return;
  }
  origin->second.delivered |= bit;
  if ((origin->second.delivered | origin->second.pruned | origin->second.lost) == origin->second.want) {
    context_.mc_origins.erase(origin);
  }
  check_order(output, input, cell.cell_id, data_slot);
}

// Cells of one line card are numbered in arrival order, which is their announce order.
void Fabric::check_order(int output, int input, uint64_t origin, int64_t data_slot) {
  if ((context_.mc_order_exempt >> input) & 1) return;
  std::vector<uint64_t>& last = context_.mc_last_origin;
  if (last.empty()) last.assign(size_t(lx::kMaxPorts) * lx::kMaxPorts, 0);
  uint64_t& previous = last[size_t(input) * lx::kMaxPorts + output];
  if (origin < previous) {
    context_.fail(strf("data slot %lld: output %d receives multicast cell %llu of input %d after its later cell %llu",
                       static_cast<long long>(data_slot), output, static_cast<unsigned long long>(origin), input,
                       static_cast<unsigned long long>(previous)));
    return;
  }
  previous = origin;
  ++context_.mc_order_checked;
}

// ---- Planes ------------------------------------------------------------------------

// Data slot x on every plane of its turn group. A cell holds its input lane for T data slots.
void Fabric::resolve_planes(const PlaneWord& word) {
  const int ports         = context_.params.ports;
  const int planes        = context_.planes();
  const int64_t data_slot = word.data_slot;
  const int64_t hold      = context_.turn_slots();

  std::vector<std::vector<const CellSend*>> cells(planes, std::vector<const CellSend*>(ports, nullptr));
  auto found = sends_.find(data_slot);
  if (found != sends_.end()) {
    for (auto& item : found->second) {
      const int input = item.first;
      const int plane = item.second.plane;
      if (plane < 0 || plane >= planes || !((word.planes >> plane) & 1)) {
        context_.fail(strf("data slot %lld: input %d sends a cell on plane %d, which takes no word for it",
                           static_cast<long long>(data_slot), input, plane));
        return;
      }
      if (cells[plane][input] != nullptr || lane_busy_[input][plane] > data_slot) {
        context_.fail(strf("data slot %lld: lane of input %d into plane %d starts a second cell while busy up to data "
                           "slot %lld", static_cast<long long>(data_slot), input, plane,
                           static_cast<long long>(lane_busy_[input][plane] - 1)));
        return;
      }
      cells[plane][input]      = &item.second;
      lane_busy_[input][plane] = data_slot + hold;
    }
  }

  auto owner = owners_.find(static_cast<uint32_t>(data_slot & 0xFFFF));
  const Ownership* ownership = owner == owners_.end() ? nullptr : &owner->second;
  // The egress takes the cells of a data slot in the order of their matchings
  std::vector<int> order;
  for (int matching = 0; ownership != nullptr && matching < context_.matchings(); ++matching) {
    if (ownership->working[matching]) order.push_back(ownership->plane[matching]);
  }
  for (int plane = 0; plane < planes; ++plane) {
    if (std::find(order.begin(), order.end(), plane) == order.end()) order.push_back(plane);
  }
  std::vector<uint64_t> switched(ports, 0);
  for (int plane : order) {
    if (!((word.planes >> plane) & 1)) continue;
    if (!switch_plane(word, plane, cells[plane], ownership, switched)) return;
  }

  // Every output of a cell is switched, a multicast cell on one of its planes
  for (int plane = 0; plane < planes; ++plane) {
    for (int input = 0; input < ports; ++input) {
      if (cells[plane][input] == nullptr) continue;
      const uint64_t missing = cells[plane][input]->outputs & ~switched[input];
      if (missing == 0) continue;
      const int output = __builtin_ctzll(missing);
      context_.fail(strf("data slot %lld: cell of input %d on plane %d for output %d is not switched (output selects "
                         "%d)", static_cast<long long>(data_slot), input, plane, output, word.select[plane][output]));
      return;
    }
  }

  // Egress drain, one cell per data slot
  for (int output = 0; output < ports; ++output) {
    const bool drain = context_.drain_rng.bernoulli(egress[output].drain_rate);
    if (drain && egress[output].occupancy > 0) --egress[output].occupancy;
  }

  if (found != sends_.end()) sends_.erase(found);
  if (owner != owners_.end()) owners_.erase(owner);
  last_resolved_ = data_slot;
}

// One plane's word against the matching of the owner that goes to it and the cells on its lanes
bool Fabric::switch_plane(const PlaneWord& word, int plane, const std::vector<const CellSend*>& cells,
                          const Ownership* owner, std::vector<uint64_t>& switched) {
  const int ports         = context_.params.ports;
  const int64_t data_slot = word.data_slot;
  const std::string where = strf("data slot %lld plane %d", static_cast<long long>(data_slot), plane);
  const std::array<uint8_t, lx::kMaxPorts>& select = word.select[plane];

  int matching = -1;
  if (owner != nullptr) {
    for (int index = 0; index < context_.matchings(); ++index) {
      if (owner->working[index] && owner->plane[index] == plane) matching = index;
    }
  }
  static const std::vector<int> none(lx::kMaxPorts, -1);
  const std::vector<int>& sources = matching >= 0 ? owner->out_source[matching] : none;
  const uint64_t idle             = matching >= 0 ? owner->idle_inputs[matching] : context_.all_ports();

  // Selects against the matching of the plane
  for (int output = 0; output < ports; ++output) {
    const int source = sources[output];
    if (source >= 0 && select[output] != source) {
      context_.fail(strf("%s: output %d selects input %d, matched to input %d", where.c_str(), output, select[output],
                         source));
      return false;
    }
    if (source < 0 && (select[output] >= ports || !((idle >> select[output]) & 1))) {
      context_.fail(strf("%s: unmatched output %d selects input %d, which is not idle", where.c_str(), output,
                         select[output]));
      return false;
    }
  }

  // Cells on the lanes of the plane, within the plane and lane enables of the owner's commit
  const LaneEnables* lanes = owner != nullptr ? &context_.lanes_for(owner->slot) : nullptr;
  for (int input = 0; input < ports; ++input) {
    const CellSend* cell = cells[input];
    if (cell == nullptr) continue;
    if (matching < 0 || cell->subslot != matching) {
      context_.fail(strf("%s: input %d sends its cell of matching %d, the plane carries matching %d", where.c_str(),
                         input, cell->subslot, matching));
      return false;
    }
    if (!((lanes->plane >> plane) & 1) || !((lanes->tx[plane] >> input) & 1)) {
      context_.fail(strf("%s: input %d sends a cell on a disabled plane or transmit lane (M(%lld))", where.c_str(),
                         input, static_cast<long long>(owner->slot)));
      return false;
    }
    for (int output = 0; output < ports; ++output) {
      if (!((cell->outputs >> output) & 1) || sources[output] == input) continue;
      if (cell->multicast && context_.matchings() == 2) continue;
      context_.fail(strf("%s: input %d sends to output %d, which its matching does not grant it", where.c_str(), input,
                         output));
      return false;
    }
  }

  // Crossbar of the plane
  for (int output = 0; output < ports; ++output) {
    const int input = select[output];
    if (input >= ports || cells[input] == nullptr) continue;
    if (!((cells[input]->outputs >> output) & 1)) {
      context_.fail(strf("%s: output %d receives a cell of input %d that was not granted to it", where.c_str(), output,
                         input));
      return false;
    }
    if (!((lanes->rx[plane] >> output) & 1)) {
      context_.fail(strf("%s: output %d receives a cell of input %d on a disabled receive lane (M(%lld))",
                         where.c_str(), output, input, static_cast<long long>(owner->slot)));
      return false;
    }
    switched[input] |= 1ull << output;
    ++context_.figures.plane_cells[plane];
    if (!context_.lane_history.empty() && context_.lane_history.back().slot > owner->slot) {
      const LaneEnables& latest = context_.lane_history.back();
      const bool allowed = ((latest.plane >> plane) & 1) && ((latest.tx[plane] >> input) & 1) &&
                           ((latest.rx[plane] >> output) & 1);
      if (!allowed) ++context_.figures.cells_kept_after_disable;
    }
    deliver(output, input, *cells[input], data_slot);
    if (context_.failed) return false;
  }

  // Every grant of the matching arrives, exactly once by the crossbar above
  for (int output = 0; output < ports; ++output) {
    const int input = sources[output];
    if (input < 0) continue;
    if (cells[input] == nullptr || !((cells[input]->outputs >> output) & 1)) {
      context_.fail(strf("%s: matching %d grants %d->%d, but no cell arrives", where.c_str(), matching, input,
                         output));
      return false;
    }
  }
  return true;
}

}  // namespace lxtb
