// =============================================================================
// lx_fabric.cpp : crossbar data plane and egress buffers
// =============================================================================

#include "lx_fabric.h"

#include <algorithm>

namespace lxtb {

Fabric::Fabric(Context& context) : context_(context) {
  egress.resize(context.params.ports);
  // Every grant of data slot x has reached its line card by the launch of word x plus this.
  resolve_delay_ = 3 * context.params.slot_cycles + 12;
}

// ---- Inputs from the bench -------------------------------------------------------

void Fabric::on_config(const std::array<uint8_t, lx::kMaxPorts>& select) {
  ConfigWord word;
  word.data_slot = ++config_count_;
  word.launch    = context_.cycle;
  word.select    = select;
  words_.push_back(word);
}

void Fabric::on_matching(const lx::MatchRecord& record) {
  if (!record.owns_slot) return;
  Ownership owner;
  owner.out_source.assign(record.out_source.begin(), record.out_source.end());
  for (int input = 0; input < context_.params.ports; ++input) {
    const bool unicast   = record.uc_port.size() > size_t(input) && record.uc_port[input] >= 0;
    const bool multicast = record.mc_served.size() > size_t(input) && record.mc_served[input] != 0;
    if (!unicast && !multicast) owner.idle_inputs |= 1ull << input;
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

void Fabric::tick() {
  while (!words_.empty() && words_.front().launch + resolve_delay_ + link_delay <= context_.cycle) {
    resolve(words_.front());
    words_.pop_front();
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
  for (auto& entry : sends_) {
    for (auto& item : entry.second) lose(item.second);
  }
  reset_cycle_ = context_.cycle;
  sends_.clear();
  words_.clear();
  owners_.clear();
  config_count_  = 0;
  last_resolved_ = 0;
}

int Fabric::credit_free(int port) const {
  const int free = egress[port].capacity - egress[port].occupancy;
  return std::max(0, std::min(255, free));
}

// ---- Data slot resolution --------------------------------------------------------

void Fabric::resolve(const ConfigWord& word) {
  const int ports        = context_.params.ports;
  const int64_t data_slot = word.data_slot;

  std::vector<const CellSend*> cells(ports, nullptr);
  auto found = sends_.find(data_slot);
  if (found != sends_.end()) {
    for (auto& item : found->second) {
      if (cells[item.first] != nullptr) {
        context_.fail(strf("input %d sends two cells in data slot %lld", item.first, static_cast<long long>(data_slot)));
        return;
      }
      cells[item.first] = &item.second;
    }
  }

  // Selects against the matching that owns the slot
  auto owner = owners_.find(static_cast<uint32_t>(data_slot & 0xFFFF));
  for (int output = 0; output < ports; ++output) {
    const int select = word.select[output];
    if (owner != owners_.end()) {
      const int source = owner->second.out_source[output];
      if (source >= 0 && select != source) {
        context_.fail(strf("data slot %lld: output %d selects input %d, matched to input %d",
                           static_cast<long long>(data_slot), output, select, source));
        return;
      }
      if (source < 0 && (select >= ports || !((owner->second.idle_inputs >> select) & 1))) {
        context_.fail(strf("data slot %lld: unmatched output %d selects input %d, which is not idle",
                           static_cast<long long>(data_slot), output, select));
        return;
      }
    }
  }
  for (int input = 0; input < ports; ++input) {
    if (cells[input] == nullptr) continue;
    for (int output = 0; output < ports; ++output) {
      if (!((cells[input]->outputs >> output) & 1)) continue;
      if (owner == owners_.end() || owner->second.out_source[output] != input) {
        context_.fail(strf("data slot %lld: input %d sends to output %d, which the owning matching does not grant it",
                           static_cast<long long>(data_slot), input, output));
        return;
      }
    }
  }

  // Crossbar
  for (int output = 0; output < ports; ++output) {
    const int select = word.select[output];
    if (select >= ports || cells[select] == nullptr) continue;
    if ((cells[select]->outputs >> output) & 1) {
      deliver(output, select, *cells[select], data_slot);
    } else {
      context_.fail(strf("data slot %lld: output %d receives a cell of input %d that was not granted to it",
                         static_cast<long long>(data_slot), output, select));
      return;
    }
  }
  for (int input = 0; input < ports; ++input) {
    if (cells[input] == nullptr) continue;
    for (int output = 0; output < ports; ++output) {
      if (((cells[input]->outputs >> output) & 1) && word.select[output] != input) {
        context_.fail(strf("data slot %lld: cell of input %d for output %d is not switched (output selects %d)",
                           static_cast<long long>(data_slot), input, output, word.select[output]));
        return;
      }
    }
  }

  // Egress drain
  for (int output = 0; output < ports; ++output) {
    const bool drain = context_.drain_rng.bernoulli(egress[output].drain_rate);
    if (drain && egress[output].occupancy > 0) --egress[output].occupancy;
  }

  if (found != sends_.end()) sends_.erase(found);
  if (owner != owners_.end()) owners_.erase(owner);
  last_resolved_ = data_slot;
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

}  // namespace lxtb
