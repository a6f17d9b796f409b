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
  std::vector<int> grant;      // [output] input, -1 if none
  std::vector<uint32_t> rank;  // [input]
  int opi = 0;
};

inline bool beats(int first, int second, const std::vector<uint32_t>& weight, uint32_t rp,
                  int ports) {
  if (weight[first] != weight[second]) return weight[first] > weight[second];
  uint32_t first_distance  = (first - static_cast<int>(rp) + ports) % ports;
  uint32_t second_distance = (second - static_cast<int>(rp) + ports) % ports;
  return first_distance < second_distance;
}

WrrmResult wrrm_by_rank(int ports, const std::vector<uint64_t>& request,
                        const std::vector<uint32_t>& weight, uint32_t rp, uint32_t j) {
  WrrmResult result;
  result.grant.assign(ports, -1);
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

  // least-rank valid requester of every output
  std::vector<uint64_t> column(ports, 0);
  for (int input = 0; input < ports; ++input) {
    for (uint64_t bits = request[input]; bits; bits &= bits - 1) {
      column[__builtin_ctzll(bits)] |= 1ull << input;
    }
  }
  std::vector<int> root(ports, -1);
  std::vector<bool> effective(ports, false);
  for (int output = 0; output < ports; ++output) {
    for (uint64_t bits = column[output]; bits; bits &= bits - 1) {
      int input = __builtin_ctzll(bits);
      if (root[output] < 0 || result.rank[input] < result.rank[root[output]]) root[output] = input;
    }
    if (root[output] >= 0) effective[root[output]] = true;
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
  for (int output = 0; output < ports; ++output) {
    if (root[output] < 0) continue;
    if (unlimited || static_cast<int>(result.rank[root[output]]) <= threshold) {
      result.grant[output] = root[output];
    }
  }

  // output pointer index
  result.opi = threshold >= 0 ? by_rank[threshold] : static_cast<int>(rp);

  // round-robin completion
  int start = (result.opi + 1) % ports;
  for (int output = 0; output < ports; ++output) {
    if (result.grant[output] >= 0 || !column[output]) continue;
    result.grant[output] = first_from(column[output], start);
  }
  return result;
}

}  // namespace

// ---- Static selection entry points ------------------------------------------
std::vector<int> SlotCore::rank_wrrm(int ports, const std::vector<uint64_t>& request,
                                     const std::vector<uint32_t>& weight, uint32_t rp, uint32_t j) {
  return wrrm_by_rank(ports, request, weight, rp, j).grant;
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

// ---- State ------------------------------------------------------------------
void SlotCore::Impl::reset() {
  ports         = params.ports;
  classes       = params.classes;
  uc_iterations = (params.slot_cycles - 3) / 2;
  slot          = 0;
  voq.assign(static_cast<size_t>(kMaxPorts) * kMaxPorts * kMaxClasses, 0);
  nonzero.assign(ports, {});
  last_uc_port.assign(ports, -1);
  last_uc_class.assign(ports, -1);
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
  rp          = 0;
  accumulator = 0;
  grant_pointer.assign(ports, {});
  accept_pointer.assign(ports, {});
  events = SlotEvents{};
}

void SlotCore::Impl::set_count(int input, int output, int cls, uint32_t value) {
  voq[(static_cast<size_t>(input) * kMaxPorts + output) * kMaxClasses + cls] =
      static_cast<uint16_t>(value);
  if (value) {
    nonzero[input][cls] |= 1ull << output;
  } else {
    nonzero[input][cls] &= ~(1ull << output);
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
    Touch touched[4];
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
            if (entry.valid && entry.slot == past && entry.port[input] == update.refresh.port &&
                entry.cls[input] == update.refresh.cls) {
              ++in_flight;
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

    // grant of the previous matching
    if (last_uc_port[input] >= 0) {
      find(last_uc_port[input], last_uc_class[input]).delta -= 1;
      last_operation[last_uc_port[input]] = std::max(last_operation[last_uc_port[input]], 0);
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
                                   uint64_t in_mask, uint64_t out_mask, std::vector<int>& port,
                                   std::vector<int>& cls, std::vector<bool>& first) const {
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
  for (int iteration = 0; iteration < uc_iterations; ++iteration) {
    // grant
    for (auto& entry : granted) entry.fill(0);
    uint64_t granted_inputs = 0;
    for (uint64_t outputs = free_outputs; outputs; outputs &= outputs - 1) {
      int output = __builtin_ctzll(outputs);
      for (int level = classes - 1; level >= 0; --level) {
        uint64_t candidates = column[output][level] & free_inputs;
        if (!candidates) continue;
        int input = first_from(candidates, grant_pointer[output][level]);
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
        int output   = first_from(granted[input][level], accept_pointer[input][level]);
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

// ---- One slot ---------------------------------------------------------------
MatchRecord SlotCore::Impl::step(const std::vector<SlotUpdate>& updates) {
  const uint64_t all_ports = port_mask(ports);
  auto update_of           = [&](int port) -> const SlotUpdate& {
    return port < static_cast<int>(updates.size()) ? updates[port] : kEmptyUpdate;
  };
  events = SlotEvents{};

  MatchRecord record;
  uint32_t delay   = std::clamp<uint32_t>(config.cfg_delay, 1, 7);
  uint32_t mc_j    = std::min(config.mc_j, kMcJMax);
  record.slot      = slot;
  record.delay     = delay;
  record.data_slot = (slot + 1 + delay) & 0xFFFFu;
  record.mc_j      = mc_j;
  record.rp        = rp;
  record.live_mask = live;

  // echo of the latest applied request
  for (int port = 0; port < ports; ++port) {
    if (update_of(port).valid) echo_seq[port] = update_of(port).seq;
  }

  // eligibility
  uint64_t credit_ok = 0;
  for (int output = 0; output < ports; ++output) {
    if (credit[output] >= 1) credit_ok |= 1ull << output;
  }
  uint64_t in_mask  = config.enable ? (config.in_enable & live & all_ports) : 0;
  uint64_t out_mask = config.enable ? (config.out_enable & live & credit_ok & all_ports) : 0;
  record.in_mask    = in_mask;
  record.out_mask   = out_mask;

  // unicast requests, less the last grant where the counter was 1
  record.uc_request.assign(ports, {});
  std::vector<std::array<uint64_t, kMaxClasses>> rows(ports);
  for (int input = 0; input < ports; ++input) {
    rows[input].fill(0);
    for (int level = 0; level < classes; ++level) {
      uint64_t row = nonzero[input][level];
      if (last_uc_port[input] >= 0 && last_uc_class[input] == level &&
          count(input, last_uc_port[input], level) <= 1) {
        row &= ~(1ull << last_uc_port[input]);
      }
      rows[input][level] = row;
      for (uint64_t bits = row; bits; bits &= bits - 1) {
        record.uc_request[input][__builtin_ctzll(bits)] |= static_cast<uint8_t>(1u << level);
      }
    }
  }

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
  WrrmResult selection = wrrm_by_rank(ports, record.mc_request, record.mc_weight, rp, mc_j);
  record.mc_rank       = selection.rank;
  record.opi           = selection.opi;

  // unicast matching
  std::vector<int> uc_port, uc_class;
  std::vector<bool> uc_first;
  unicast_match(rows, in_mask, out_mask, uc_port, uc_class, uc_first);

  // merge by slot ratio
  uint32_t sum    = accumulator + std::min(config.mc_slots, kMcPeriod);
  record.mc_first = sum >= kMcPeriod;
  accumulator     = record.mc_first ? sum - kMcPeriod : sum;

  uint64_t mc_inputs = 0, mc_outputs = 0, uc_inputs = 0, uc_outputs = 0;
  for (int output = 0; output < ports; ++output) {
    if (selection.grant[output] >= 0) {
      mc_outputs |= 1ull << output;
      mc_inputs |= 1ull << selection.grant[output];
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
    highest_claimed      = reserved;
    have_claimed         = true;
    reserve_next         = false;
    record.reserves_slot = true;
    record.reserved_slot = reserved;
  }
  record.owns_slot = !have_claimed || above(data_slot, highest_claimed);

  record.out_source.assign(ports, -1);
  record.out_mc.assign(ports, false);
  record.uc_port.assign(ports, -1);
  record.uc_class.assign(ports, -1);
  record.uc_first.assign(ports, false);
  record.mc_served.assign(ports, 0);
  if (record.owns_slot) {
    for (int output = 0; output < ports; ++output) {
      int input = selection.grant[output];
      if (input < 0) continue;
      if (!record.mc_first && (((uc_inputs >> input) & 1) || ((uc_outputs >> output) & 1))) {
        continue;
      }
      record.out_source[output] = input;
      record.out_mc[output]     = true;
      record.mc_served[input] |= 1ull << output;
    }
    for (int input = 0; input < ports; ++input) {
      int output = uc_port[input];
      if (output < 0) continue;
      if (record.mc_first && (((mc_inputs >> input) & 1) || ((mc_outputs >> output) & 1))) {
        continue;
      }
      record.out_source[output] = input;
      record.out_mc[output]     = false;
      record.uc_port[input]     = output;
      record.uc_class[input]    = uc_class[input];
      record.uc_first[input]    = uc_first[input];
    }
  }

  // VOQ counters of slot m with the grants of M(m - 1)
  apply_voq_updates(updates);

  // unicast history
  UcHistory& history = uc_history[slot % kHistorySlots];
  history.valid      = true;
  history.slot       = slot;
  history.port.assign(ports, -1);
  history.cls.assign(ports, -1);
  for (int input = 0; input < ports; ++input) {
    history.port[input]  = static_cast<int8_t>(record.uc_port[input]);
    history.cls[input]   = static_cast<int8_t>(record.uc_class[input]);
    last_uc_port[input]  = record.uc_port[input];
    last_uc_class[input] = record.uc_class[input];
  }

  // pointers
  for (int input = 0; input < ports; ++input) {
    if (record.uc_port[input] < 0 || !record.uc_first[input]) continue;
    int output                   = record.uc_port[input];
    int level                    = record.uc_class[input];
    grant_pointer[output][level] = static_cast<uint8_t>((input + 1) % ports);
    accept_pointer[input][level] = static_cast<uint8_t>((output + 1) % ports);
  }

  // credits
  uint64_t granted_outputs = 0;
  for (int output = 0; output < ports; ++output) {
    if (record.out_source[output] >= 0) granted_outputs |= 1ull << output;
  }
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
    uint32_t granted_now     = (granted_outputs >> output) & 1;
    bool reported            = false;
    if (update.valid) {
      uint32_t distance = (highest_data - update.credit_tag) & 0xFFu;
      if (distance <= kHistorySlots - 1) {
        int64_t in_flight = 0;
        for (uint32_t back = 0; back < distance; ++back) {
          uint32_t past                = (highest_data - back) & 0xFFFFu;
          const DataSlotHistory& entry = ds_history[past % kHistorySlots];
          if (entry.valid && entry.slot == past && ((entry.granted >> output) & 1)) ++in_flight;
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

  // multicast residue, retire, restart and announce
  record.mc.assign(ports, McStatus{});
  for (int input = 0; input < ports; ++input) {
    McInput& block           = mc[input];
    McStatus& status         = record.mc[input];
    const SlotUpdate& update = update_of(input);
    if (!block.queue.empty()) {
      const McCell& cell = block.queue.front();
      uint64_t served    = record.mc_served[input];
      uint64_t left      = block.residue & ~served & config.out_enable & all_ports;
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
