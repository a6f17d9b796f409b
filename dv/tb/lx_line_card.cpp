// =============================================================================
// lx_line_card.cpp : line card with true VOQs and a multicast FIFO
// =============================================================================

#include "lx_line_card.h"

#include <algorithm>

namespace lxtb {

namespace {

int64_t floor_divide(int64_t numerator, int64_t denominator) {
  int64_t quotient = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) --quotient;
  return quotient;
}

}  // namespace

LineCard::LineCard(Context& context, Fabric& fabric, int port) : context_(context), fabric_(fabric), port_(port) {
  const int queues = context.params.ports * context.params.classes;
  voq_.resize(queues);
  reported_.assign(queues, 0);
  listed_.assign(queues, false);
  phase = (context.params.slot_cycles - 4) / 2;
}

// ---- Timing ------------------------------------------------------------------------

int64_t LineCard::boundary(int64_t slot) const {
  return anchor_cycle_ + (slot - anchor_slot_) * context_.params.slot_cycles;
}

int64_t LineCard::unwrap_slot(uint8_t tag) const {
  const int8_t delta = static_cast<int8_t>(tag - static_cast<uint8_t>(last_slot_));
  return last_slot_ + delta;
}

void LineCard::step(PcsLink& link) {
  const int slot_cycles = context_.params.slot_cycles;
  if (!anchored_) return;

  // The grant link went quiet (a reset of the block): forget the timing until it sends again.
  if (context_.cycle - last_grant_ > 4 * slot_cycles + 8) {
    anchored_ = false;
    deframer_.reset();
    return;
  }
  if (link.busy()) return;

  const int64_t slot  = last_sent_ + 1;
  const int64_t start = boundary(slot) + phase - (kRequestWords - 1) - control_fiber;
  if (context_.cycle < start) return;
  last_sent_ = slot;
  if (!send_requests) return;
  if (faults.skip > 0 && faults.burst == 0) {
    --faults.skip;
    return;
  }
  const bool restart_burst = state_ == State::kAcking && faults.restart_burst_from >= 0 &&
                             slot >= faults.restart_burst_from && faults.burst == 0;
  build_message(link, slot, true);
  // The slot after the burst stays empty, so that the lane buffer drains the second message
  if (restart_burst) {
    faults.burst              = 1;
    faults.skip               = 1;
    faults.restart_burst_from = -1;
    restart_burst_slot        = slot;
    restart_burst_seq         = static_cast<uint8_t>(request_seq_ - 1);
  }
  for (; faults.burst > 0; --faults.burst) {
    const bool bad_refresh = faults.burst == 1 && faults.dropped_field > 0 && context_.params.ports < 64;
    if (bad_refresh) --faults.dropped_field;
    build_message(link, slot, false, bad_refresh);
  }
}

// ---- Arrivals ------------------------------------------------------------------------

// Arrivals of a run by slot, port and cell, so that two runs can show that they saw the same cells
void LineCard::note_arrival(uint64_t cell) {
  uint64_t& digest = context_.figures.arrival_digest;
  digest = (digest ^ cell ^ (uint64_t(last_sent_ + 1) << 40) ^ (uint64_t(port_) << 32)) * 0x100000001B3ull;
}

void LineCard::mark_unreported(int index) {
  if (listed_[index]) return;
  listed_[index] = true;
  unreported_.push_back(index);
}

void LineCard::add_unicast(int output, int cls) {
  UnicastCell cell;
  cell.id    = context_.next_cell_id++;
  const int index = voq_index(output, cls);
  voq_[index].push_back(cell);
  ++unicast_cells_;
  ++context_.figures.uc_offered;
  ++context_.figures.input_offered[port_];
  context_.figures.voq_max = std::max<uint64_t>(context_.figures.voq_max, voq_[index].size());
  mark_unreported(index);
}

void LineCard::add_unicast_lost(int output, int cls) {
  add_unicast(output, cls);
  ++reported_[voq_index(output, cls)];
}

void LineCard::add_multicast(uint64_t bitmap, int cls) {
  MulticastCell cell;
  cell.origin  = context_.next_cell_id++;
  cell.pending = bitmap;
  cell.cls     = static_cast<uint8_t>(cls);
  cell.arrival = last_sent_ + 1;
  McOrigin origin;
  origin.want = bitmap;
  context_.mc_origins[cell.origin] = origin;
  multicast_.push_back(cell);
  ++context_.figures.mc_offered;
}

void LineCard::arrivals() {
  const Traffic& traffic = context_.traffic;
  const int ports        = context_.params.ports;
  const int classes      = context_.params.classes;
  Rng& rng               = context_.traffic_rng;
  if (!traffic.active || !((traffic.input_mask >> port_) & 1)) return;

  // Unicast
  if (rng.bernoulli(traffic.uc_load)) {
    int output = traffic.hot_output;
    if (traffic.own_output > 0.0) {
      output = rng.bernoulli(traffic.own_output) ? port_ : (port_ + 1) % ports;
    } else if (!rng.bernoulli(traffic.hot_fraction)) {
      std::vector<int> allowed;
      for (int index = 0; index < ports; ++index) {
        if ((traffic.uc_dest_mask >> index) & 1) allowed.push_back(index);
      }
      output = allowed.empty() ? 0 : allowed[rng.below(static_cast<int>(allowed.size()))];
    }
    int cls = rng.below(classes);
    if (!traffic.class_weights.empty()) {
      double total = 0.0;
      for (int index = 0; index < classes; ++index) total += traffic.class_weights[index];
      double pick = rng.uniform() * total;
      for (cls = 0; cls < classes - 1; ++cls) {
        pick -= traffic.class_weights[cls];
        if (pick < 0.0) break;
      }
    }
    add_unicast(output, cls);
    ++context_.figures.output_offered[output];
    note_arrival(uint64_t(output) << 8 | uint64_t(cls));
  }

  // Multicast
  if (rng.bernoulli(traffic.mc_rate)) {
    const uint64_t allowed_mask = traffic.mc_dest_mask & port_mask(ports);
    uint64_t bitmap = 0;
    if (traffic.mc_broadcast || ((traffic.broadcast_inputs >> port_) & 1)) {
      bitmap = allowed_mask;
    } else {
      // Fanout 1 + Binomial(n - 1, (mean - 1) / (n - 1)), destinations uniform without repeats
      std::vector<int> allowed;
      for (int index = 0; index < ports; ++index) {
        if ((allowed_mask >> index) & 1) allowed.push_back(index);
      }
      const int count = static_cast<int>(allowed.size());
      int fanout      = 1;
      const double probability = count > 1 ? (traffic.mc_fanout - 1.0) / (count - 1) : 0.0;
      for (int index = 1; index < count; ++index) fanout += rng.bernoulli(probability) ? 1 : 0;
      for (int index = 0; index < fanout; ++index) {
        const int pick = index + rng.below(count - index);
        std::swap(allowed[index], allowed[pick]);
        bitmap |= 1ull << allowed[index];
      }
    }
    const int cls = traffic.mc_class >= 0 ? traffic.mc_class : rng.below(classes);
    if (bitmap != 0) add_multicast(bitmap, cls);
    note_arrival(bitmap ^ (uint64_t(cls) << 62) ^ 1);
    for (int output = 0; output < ports; ++output) context_.figures.output_offered[output] += (bitmap >> output) & 1;
  }
}

// ---- Request messages ----------------------------------------------------------------

void LineCard::build_message(PcsLink& link, int64_t slot, bool with_arrivals, bool bad_refresh) {
  const int classes = context_.params.classes;
  const int queues  = context_.params.ports * classes;
  if (with_arrivals) arrivals();

  RequestMessage message;
  if (context_.error_rng.bernoulli(errors.seq_gap_rate)) ++request_seq_;
  message.seq     = request_seq_++;
  message.ack_tag = ack_tag_;

  // Increments
  for (int entry = 0; entry < 2 && !unreported_.empty();) {
    const int index   = unreported_.front();
    const int pending = static_cast<int>(voq_[index].size()) - reported_[index];
    if (pending <= 0) {
      unreported_.pop_front();
      listed_[index] = false;
      continue;
    }
    const int count = std::min(pending, 15);
    message.inc[entry].port  = static_cast<uint8_t>(index / classes);
    message.inc[entry].cls   = static_cast<uint8_t>(index % classes);
    message.inc[entry].count = static_cast<uint8_t>(count);
    for (int cell = reported_[index]; cell < reported_[index] + count; ++cell) voq_[index][cell].report_slot = slot;
    reported_[index] += count;
    if (reported_[index] == static_cast<int>(voq_[index].size())) {
      unreported_.pop_front();
      listed_[index] = false;
    }
    ++entry;
  }

  // Refresh in rotation
  const int refresh       = faults.pinned_refresh >= 0 ? faults.pinned_refresh : refresh_index_;
  refresh_index_          = (refresh_index_ + 1) % queues;
  message.refresh_valid   = true;
  message.refresh_port    = static_cast<uint8_t>(refresh / classes);
  message.refresh_class   = static_cast<uint8_t>(refresh % classes);
  message.refresh_count   = static_cast<uint16_t>(std::min(reported_[refresh], 4095));

  // Credit report of the egress buffer
  message.credit_free = static_cast<uint8_t>(fabric_.credit_free(port_));
  message.credit_tag  = fabric_.credit_tag();
  message.restart_ack = state_ == State::kAcking && !faults.withhold_ack;

  // Multicast announce
  const int ahead  = announce_window + (slot == faults.extra_announce_slot ? 1 : 0);
  const int window = std::min<int>(ahead, static_cast<int>(multicast_.size()));
  if (next_announce_ < window) {
    MulticastCell& cell     = multicast_[next_announce_];
    message.announce_valid  = true;
    message.announce_seq    = static_cast<uint8_t>((base_seq_ + next_announce_) & 15);
    message.announce_class  = cell.cls;
    message.announce_bitmap = cell.pending;
    cell.sent_slot          = slot;
    ++next_announce_;
    announced_ = std::max(announced_, next_announce_);
  }

  apply_faults(message, slot);
  if (bad_refresh) {
    message.refresh_valid = true;
    message.refresh_port  = 63;
    ++bad_fields_sent;
  }
  link.send(encode_request(message), context_.error_rng, errors.pcs);
}

void LineCard::apply_faults(RequestMessage& message, int64_t slot) {
  const int ports   = context_.params.ports;
  const int classes = context_.params.classes;

  // Tags at a chosen distance. The message completes in slot 'slot' and is applied in slot + 1,
  // whose matching owns data slot slot + 2 + D.
  if (!faults.ack_distances.empty()) {
    message.ack_tag = static_cast<uint8_t>(slot - faults.ack_distances.front());
    faults.ack_distances.pop_front();
  }
  if (!faults.credit_distances.empty()) {
    message.credit_tag = static_cast<uint8_t>(slot + 2 + last_delay_ - faults.credit_distances.front());
    faults.credit_distances.pop_front();
  }
  if (faults.credit_lag >= 0) {
    message.credit_tag = static_cast<uint8_t>(slot + 2 + last_delay_ - faults.credit_lag);
  }
  if (faults.filler) apply_filler(message);
  if (faults.bad_kinds > 0 && apply_bad_kind(message)) {
    --faults.bad_kinds;
    ++bad_fields_sent;
  }

  if (faults.stale_acks > 0) {
    --faults.stale_acks;
    message.ack_tag = static_cast<uint8_t>(ack_tag_ - 20);
  }
  if (faults.stale_credits > 0) {
    --faults.stale_credits;
    message.credit_tag = static_cast<uint8_t>(message.credit_tag - 40);
  }
  if (faults.zero_credits > 0) {
    --faults.zero_credits;
    message.credit_free = 0;
  }
  if (slot < faults.zero_credit_until) message.credit_free = 0;
  if (faults.zero_refresh >= 0) {
    message.refresh_port  = static_cast<uint8_t>(faults.zero_refresh / classes);
    message.refresh_class = static_cast<uint8_t>(faults.zero_refresh % classes);
    message.refresh_count = 0;
    message.ack_tag       = static_cast<uint8_t>(ack_tag_ - 4);
    faults.zero_refresh   = -1;
  }
  if (message.announce_valid) message.announce_bitmap |= faults.high_bits;

  // Fields set for this slot alone
  auto forced = faults.overrides.find(slot);
  if (forced != faults.overrides.end()) {
    const MessageOverride& fields = forced->second;
    if (fields.refresh >= 0) {
      message.refresh_valid = true;
      message.refresh_port  = static_cast<uint8_t>(fields.refresh / classes);
      message.refresh_class = static_cast<uint8_t>(fields.refresh % classes);
      message.refresh_count = static_cast<uint16_t>(fields.refresh_count);
    }
    if (fields.ack_tag >= 0) message.ack_tag = static_cast<uint8_t>(fields.ack_tag);
    if (fields.credit_free >= 0) message.credit_free = static_cast<uint8_t>(fields.credit_free);
    if (fields.credit_tag >= 0) message.credit_tag = static_cast<uint8_t>(fields.credit_tag);
    faults.overrides.erase(forced);
  }

  // An announce with no bit below PORTS, numbered as the next cell so that only the field check
  // can discard it
  if (faults.high_announce > 0 && ports <= 40 && multicast_.empty() && !message.announce_valid) {
    message.announce_valid  = true;
    message.announce_seq    = base_seq_;
    message.announce_class  = 0;
    message.announce_bitmap = 1ull << 40;
    --faults.high_announce;
    ++bad_fields_sent;
  }

  // Bad fields in rotation, and in a third of the messages every one this build can carry. A
  // field is made bad only where the message does not use it, so no increment or announce is lost.
  if (faults.bad_fields > 0) {
    const int kind = field_rotation_ % 3;
    const bool all = field_rotation_ % 9 >= 6;
    bool bad       = false;
    ++field_rotation_;
    if ((all || kind == 0) && ports < 64) {
      message.refresh_valid = true;
      message.refresh_port  = 63;
      bad                   = true;
    }
    if ((all || kind == 1) && message.inc[1].count == 0 && (ports < 64 || classes < 4)) {
      message.inc[1].port  = static_cast<uint8_t>(ports < 64 ? 63 : 0);
      message.inc[1].cls   = static_cast<uint8_t>(ports < 64 ? 0 : classes);
      message.inc[1].count = 5;
      bad                  = true;
    }
    if ((all || kind == 2) && !message.announce_valid) {
      message.announce_valid  = true;
      message.announce_bitmap = 0;
      bad                     = true;
    }
    if (bad) {
      --faults.bad_fields;
      ++bad_fields_sent;
    }
  }
}

// Reserved bits and the fields of absent parts set, and the request start code inside the
// message, in bitmap bits at PORTS or above and in the bitmap of a message without an announce.
void LineCard::apply_filler(RequestMessage& message) {
  const uint64_t above       = ~port_mask(context_.params.ports);
  const uint64_t start_codes = (uint64_t(kRequestStart) << 48) | (uint64_t(kRequestStart) << 16);
  const int turn             = filler_rotation_++;
  message.reserved_word2 = static_cast<uint8_t>(1 + turn % 3);
  message.reserved_word5 = 0x15A;
  for (auto& increment : message.inc) {
    if (increment.count != 0) continue;
    increment.port = 63;
    increment.cls  = 3;
  }
  if (turn % 3 == 2) {
    const bool in_range   = turn % 2 == 0;
    message.refresh_valid = false;
    message.refresh_port  = static_cast<uint8_t>(in_range ? (turn / 6) % context_.params.ports : 63);
    message.refresh_class = static_cast<uint8_t>(in_range ? 0 : 3);
    message.refresh_count = 0xFFF;
  }
  if (message.announce_valid) {
    message.announce_bitmap |= start_codes & above;
  } else {
    message.announce_bitmap = start_codes | static_cast<uint64_t>(turn & 0xFFFF);
    message.announce_seq    = static_cast<uint8_t>(turn & 15);
    message.announce_class  = 3;
  }
}

// One message with bad fields, of the kind next in turn that this build can carry: increment 0
// with a bad port, increment 0 with a bad class, a refresh with a bad class, an announce with a
// bad class, an announce with no bit below PORTS, or all of them. A real increment moves to
// increment 1 and a real announce is never replaced, so no cell is lost.
bool LineCard::apply_bad_kind(RequestMessage& message) {
  const int ports    = context_.params.ports;
  const int classes  = context_.params.classes;
  const int kind     = kind_rotation_++ % 6;
  const bool all     = kind == 5;
  const uint64_t above = ~port_mask(ports);
  bool bad = false;

  const bool bad_port  = (all || kind == 0) && ports < 64;
  const bool bad_class = (all || kind == 1) && classes < 4;
  if ((bad_port || bad_class) && message.inc[1].count == 0) {
    message.inc[1]       = message.inc[0];
    message.inc[0].port  = static_cast<uint8_t>(bad_port ? ports : 0);
    message.inc[0].cls   = static_cast<uint8_t>(bad_class ? classes : 0);
    message.inc[0].count = 9;
    bad                  = true;
  }
  if ((all || kind == 2) && classes < 4) {
    message.refresh_valid = true;
    message.refresh_port  = 0;
    message.refresh_class = static_cast<uint8_t>(classes);
    message.refresh_count = 1;
    bad                   = true;
  }
  const bool announce_class  = (all || kind == 3) && classes < 4;
  const bool announce_bitmap = (all || kind == 4) && ports < 64;
  if ((announce_class || announce_bitmap) && !message.announce_valid) {
    message.announce_valid  = true;
    message.announce_seq    = 0;
    message.announce_class  = static_cast<uint8_t>(announce_class ? classes : 0);
    message.announce_bitmap = announce_bitmap ? ((uint64_t(kRequestStart) << 48) & above) | (1ull << 63) : 1;
    bad                     = true;
  }
  return bad;
}

// ---- Grant messages --------------------------------------------------------------------

// Matching 1 goes to the other plane of the pair that holds matching 0's plane
int LineCard::plane_of(const GrantMessage& message, int matching) const {
  if (context_.planes() == 1) return 0;
  return matching == 0 ? message.plane : message.plane ^ 1;
}

void LineCard::on_grant_word(uint32_t word) {
  GrantMessage message;
  if (!deframer_.push(word, context_.cycle, message)) return;

  // A message lost to a bad CRC still shows that the link runs, so it keeps the timing.
  last_grant_ = context_.cycle;
  if (on_message) on_message(message);
  if (!message.crc_good) return;
  if (context_.error_rng.bernoulli(errors.grant_crc_rate)) {
    ++context_.figures.grant_messages_lost;
    context_.mc_order_exempt |= 1ull << port_;
    return;
  }
  apply_grant(message);
}

void LineCard::apply_grant(const GrantMessage& message) {
  const int slot_cycles = context_.params.slot_cycles;

  // The first restart request after running normally starts a new numbering of slots
  if (message.restart && state_ != State::kAcking) anchored_ = false;
  const int64_t slot = anchored_ ? unwrap_slot(message.slot_tag) : message.slot_tag;
  const int delay       = static_cast<uint8_t>(message.data_tag - message.slot_tag - 1);
  const int64_t data_slot = slot + 1 + delay;
  const int64_t data_boundary = message.start_cycle + message.ds_delay - grant_fiber;

  // Timing from the grant link
  if (!anchored_) {
    anchored_     = true;
    anchor_slot_  = data_slot;
    anchor_cycle_ = data_boundary;
    const int64_t lead = context_.cycle - anchor_cycle_ - phase + (kRequestWords - 1) + control_fiber;
    last_sent_ = anchor_slot_ + floor_divide(lead + slot_cycles - 1, slot_cycles) - 1;
  } else if (follow_timing && data_slot >= anchor_slot_) {
    anchor_slot_  = data_slot;
    anchor_cycle_ = data_boundary;
  }
  last_grant_ = context_.cycle;
  last_slot_  = slot;
  last_delay_ = delay;

  // Restart handshake
  if (message.restart) {
    if (message.uc_valid || message.uc_second_valid || message.mc_grant) {
      context_.fail(strf("port %d: grant message of M(%lld) carries restart and a grant", port_,
                         static_cast<long long>(slot)));
    }
    if (state_ != State::kAcking) enter_acking();
    ack_tag_ = message.slot_tag;
    return;
  }
  state_   = State::kNormal;
  ack_tag_ = message.slot_tag;

  // Unicast grants, the second one only in speedup mode
  if (message.speedup_fields() && !context_.speedup) {
    context_.fail(strf("port %d: grant message of M(%lld) carries speedup fields in normal mode", port_,
                       static_cast<long long>(slot)));
    return;
  }
  if (message.uc_valid && !send_unicast(message, slot, data_slot, message.uc_port, message.uc_class, 0)) return;
  if (message.uc_second_valid &&
      !send_unicast(message, slot, data_slot, message.uc_second_port, message.uc_second_class, 1)) {
    return;
  }

  apply_multicast(message, slot, data_slot);
}

bool LineCard::send_unicast(const GrantMessage& message, int64_t slot, int64_t data_slot, int output, int cls,
                            int subslot) {
  if (output >= context_.params.ports || cls >= context_.params.classes) {
    context_.fail(strf("port %d: unicast grant of M(%lld) sub-slot %d to output %d class %d out of range", port_,
                       static_cast<long long>(slot), subslot, output, cls));
    return false;
  }
  const int index = voq_index(output, cls);
  if (voq_[index].empty() || reported_[index] == 0) {
    context_.fail(strf("port %d: M(%lld) grants output %d class %d without a pending cell (queue %zu, reported %d)",
                       port_, static_cast<long long>(slot), output, cls, voq_[index].size(), reported_[index]));
    return false;
  }
  const UnicastCell cell = voq_[index].front();
  voq_[index].pop_front();
  --reported_[index];
  --unicast_cells_;
  if (cell.report_slot >= 0) {
    Figures& figures      = context_.figures;
    const int64_t latency = slot - cell.report_slot;
    figures.latency_min   = std::min(figures.latency_min, latency);
    figures.latency_max   = std::max(figures.latency_max, latency);
    figures.latency_sum  += static_cast<double>(latency);
    ++figures.latency_count;
  }
  CellSend send;
  send.outputs = 1ull << output;
  send.cell_id = cell.id;
  send.granted = message.start_cycle - grant_fiber;
  send.subslot = subslot;
  send.plane   = plane_of(message, subslot);
  fabric_.send(port_, data_slot, send);
  return true;
}

void LineCard::enter_acking() {
  state_ = State::kAcking;

  // Request state restarts: every queued cell is reported again.
  unreported_.clear();
  for (size_t index = 0; index < voq_.size(); ++index) {
    reported_[index] = 0;
    listed_[index]   = false;
    if (!voq_[index].empty()) mark_unreported(static_cast<int>(index));
  }

  // Multicast numbering restarts at the HOL cell.
  while (!multicast_.empty() && multicast_.front().pending == 0) multicast_.pop_front();
  for (auto& cell : multicast_) cell.sent_slot = -1;
  base_seq_       = 0;
  next_announce_  = 0;
  announced_      = 0;
  previous_valid_ = false;
}

void LineCard::reannounce(uint64_t outputs, uint8_t cls, uint64_t origin) {
  const uint64_t enabled = outputs & context_.out_enable;
  const uint64_t pruned  = outputs & ~context_.out_enable;
  context_.mc_order_exempt |= 1ull << port_;
  if (pruned != 0) {
    context_.figures.mc_copies_pruned += popcount64(pruned);
    auto found = context_.mc_origins.find(origin);
    if (found != context_.mc_origins.end()) {
      found->second.pruned |= pruned;
      const McOrigin& state = found->second;
      if ((state.delivered | state.pruned | state.lost) == state.want) context_.mc_origins.erase(found);
    }
  }
  if (enabled == 0) return;
  MulticastCell cell;
  cell.origin  = origin;
  cell.pending = enabled;
  cell.cls     = cls;
  multicast_.push_back(cell);
  ++context_.figures.mc_reannounced;
}

void LineCard::retire_front(bool lost_copies) {
  const MulticastCell cell = multicast_.front();
  multicast_.pop_front();
  base_seq_      = (base_seq_ + 1) & 15;
  announced_     = std::max(0, announced_ - 1);
  next_announce_ = std::max(0, next_announce_ - 1);
  if (lost_copies && cell.pending != 0) reannounce(cell.pending, cell.cls, cell.origin);
}

void LineCard::apply_multicast(const GrantMessage& message, int64_t slot, int64_t data_slot) {
  // Retires that lost grant messages hid
  if (message.mc_hol) {
    int index = (message.mc_hol_seq - base_seq_) & 15;
    if (index >= announced_ || multicast_.empty()) {
      context_.fail(strf("port %d: M(%lld) reports HOL cell %d, which the line card never announced (front %d, %d announced)",
                         port_, static_cast<long long>(slot), message.mc_hol_seq, base_seq_, announced_));
      return;
    }
    while (index-- > 0) retire_front(true);
  } else if (previous_valid_ && previous_slot_ == slot - 1) {
    int index = (previous_expected_ - base_seq_) & 15;
    if (index > announced_) {
      context_.fail(strf("port %d: expected sequence %d of M(%lld) is beyond the announced cells", port_,
                         previous_expected_, static_cast<long long>(slot - 1)));
      return;
    }
    while (index-- > 0) retire_front(true);
  }

  // HOL cell
  if (message.mc_hol) {
    MulticastCell& cell = multicast_.front();
    if (message.mc_served & ~cell.pending) {
      context_.fail(strf("port %d: M(%lld) serves outputs %016llx that the HOL cell does not wait for (%016llx)", port_,
                         static_cast<long long>(slot), static_cast<unsigned long long>(message.mc_served),
                         static_cast<unsigned long long>(cell.pending)));
      return;
    }
    if (message.mc_grant != (message.mc_served != 0)) {
      context_.fail(strf("port %d: M(%lld) mc.grant %d with served %016llx", port_, static_cast<long long>(slot),
                         message.mc_grant, static_cast<unsigned long long>(message.mc_served)));
      return;
    }
    // The HOL cell goes out in every flagged sub-slot, and the crossbar words pick its outputs
    const int subslots = context_.matchings();
    const int flags    = context_.speedup ? message.mc_subslot : (message.mc_served != 0 ? 1 : 0);
    if ((message.mc_served != 0) != (flags != 0)) {
      context_.fail(strf("port %d: M(%lld) serves %016llx with sub-slot flags %d", port_, static_cast<long long>(slot),
                         static_cast<unsigned long long>(message.mc_served), message.mc_subslot));
      return;
    }
    if (message.mc_served != 0) {
      cell.pending &= ~message.mc_served;
      for (int subslot = 0; subslot < subslots; ++subslot) {
        if (!((flags >> subslot) & 1)) continue;
        CellSend send;
        send.multicast = true;
        send.outputs   = message.mc_served;
        send.cell_id   = cell.origin;
        send.granted   = message.start_cycle - grant_fiber;
        send.subslot   = subslot;
        send.plane     = plane_of(message, subslot);
        fabric_.send(port_, data_slot, send);
      }
    }
    if (message.mc_residue & ~cell.pending) {
      context_.fail(strf("port %d: M(%lld) residue %016llx holds outputs already sent", port_,
                         static_cast<long long>(slot), static_cast<unsigned long long>(message.mc_residue)));
      return;
    }
    const uint64_t gone = cell.pending & ~message.mc_residue;
    if (gone != 0) {
      cell.pending = message.mc_residue;
      reannounce(gone, cell.cls, cell.origin);
    }
    if (message.mc_retire) {
      // Cell delay as the slot-level study counts it: an unqueued cell that is served whole by
      // its first HOL matching has a delay of one slot, the same as its HOL latency.
      if (cell.arrival >= 0) {
        context_.figures.mc_delay_sum += static_cast<double>(slot - cell.arrival);
        ++context_.figures.mc_delay_count;
      }
      retire_front(false);
    }
  } else if (message.mc_grant || message.mc_served != 0 || message.mc_subslot != 0) {
    context_.fail(strf("port %d: M(%lld) serves a multicast cell without a HOL cell", port_, static_cast<long long>(slot)));
    return;
  }

  // Go-back-N on the expected sequence number
  const int expected = (message.mc_expected_seq - base_seq_) & 15;
  if (expected > announced_) {
    context_.fail(strf("port %d: M(%lld) expects multicast sequence %d, beyond the announced cells", port_,
                       static_cast<long long>(slot), message.mc_expected_seq));
    return;
  }
  if (expected > next_announce_) {
    next_announce_ = expected;
  } else if (expected < next_announce_ && multicast_[expected].sent_slot <= slot - 2) {
    next_announce_ = expected;
  }
  previous_valid_    = true;
  previous_slot_     = slot;
  previous_expected_ = message.mc_expected_seq;
}

uint64_t LineCard::largest_voq() const {
  uint64_t largest = 0;
  for (const auto& queue : voq_) largest = std::max<uint64_t>(largest, queue.size());
  return largest;
}

}  // namespace lxtb
