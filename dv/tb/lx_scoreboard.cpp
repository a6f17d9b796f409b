// =============================================================================
// lx_scoreboard.cpp : output comparison and matching invariants
// =============================================================================

#include "lx_scoreboard.h"

#include <algorithm>
#include <climits>

namespace lxtb {

// ---- Cycle comparison ------------------------------------------------------------

std::string compare_outputs(const lx::Params& params, const lx::CycleOut& expected, const lx::CycleOut& seen) {
  for (int port = 0; port < params.ports; ++port) {
    if (expected.gnt[port] != seen.gnt[port]) {
      return strf("gnt_word_o[%d] expected %08x seen %08x", port, expected.gnt[port], seen.gnt[port]);
    }
  }
  if (expected.xcfg_valid != seen.xcfg_valid) {
    return strf("xcfg_valid_o expected %d seen %d", expected.xcfg_valid, seen.xcfg_valid);
  }
  for (int port = 0; port < params.ports; ++port) {
    if (expected.select[port] != seen.select[port]) {
      return strf("xcfg_select_o[%d] expected %d seen %d", port, expected.select[port], seen.select[port]);
    }
    if (expected.parity[port] != seen.parity[port]) {
      return strf("xcfg_parity_o[%d] expected %d seen %d", port, expected.parity[port], seen.parity[port]);
    }
  }
  return std::string();
}

// ---- Scoreboard --------------------------------------------------------------------

Scoreboard::Scoreboard(Context& context) : context_(context) {
  deframers_.resize(context.params.ports);
  ports_.resize(context.params.ports);
  last_age_.assign(context.params.ports, 0);
  hol.port_max.assign(context.params.ports, 0);
}

Scoreboard::~Scoreboard() {
  if (dump_ != nullptr) fclose(dump_);
}

bool Scoreboard::open_dump(const std::string& path) {
  dump_ = fopen(path.c_str(), "w");
  if (dump_ == nullptr) return false;
  fprintf(dump_, "# slot uc_size in_mask out_mask mc_inputs mc_outputs request_row[0..ports-1]\n");
  fprintf(dump_, "ports %d\n", context_.params.ports);
  return true;
}

void Scoreboard::reset() {
  for (auto& deframer : deframers_) deframer.reset();
  for (auto& port : ports_) port = PortTrack();
  groups_.clear();
  running_since_ = -1;
  reset_words();
}

void Scoreboard::reset_words() {
  launches_.clear();
  words_checked_ = 0;
  boundaries_.clear();
  carrying_.clear();
  word_leads_.clear();
}

void Scoreboard::tick(bool running) {
  const int slot_cycles = context_.params.slot_cycles;
  if (!running) {
    running_since_ = -1;
    return;
  }
  if (running_since_ < 0) {
    running_since_ = context_.cycle;
    last_message_  = context_.cycle;
  }
  // Four slots without a message, beyond the largest launch offset
  const int64_t limit = 4 * (slot_cycles + 1) + 2 * slot_cycles + kLaunchLatency + kGrantWords;
  check_words();
  if (context_.cycle - last_message_ > limit) {
    context_.fail(strf("watchdog: no grant message for %lld cycles while running",
                       static_cast<long long>(context_.cycle - last_message_)));
  }
}

// ---- Configuration word hold and lead ---------------------------------------------------
// Word 0 of the grant message of M(m) starts 2 + k cycles after b(m + 1), so the grant links
// give every boundary, and a grant in M(m) marks data slot m + 1 + D(m) as carrying cells.

void Scoreboard::on_config_launch() { launches_.push_back(context_.cycle); }

void Scoreboard::note_boundaries(int port, int64_t slot, const GrantMessage& message) {
  const int64_t boundary = message.start_cycle - kLaunchLatency - message.offset;
  auto known             = boundaries_.find(slot + 1);
  if (known == boundaries_.end()) {
    boundaries_[slot + 1] = boundary;
  } else if (known->second != boundary) {
    context_.fail(strf("grant link %d: M(%lld) puts b(%lld) at cycle %lld, other links at %lld", port,
                       static_cast<long long>(slot), static_cast<long long>(slot + 1),
                       static_cast<long long>(boundary), static_cast<long long>(known->second)));
    return;
  }
  if (message.uc_valid || message.mc_grant) {
    const int64_t delay = static_cast<uint8_t>(message.data_tag - static_cast<uint8_t>(slot + 1));
    carrying_.insert(slot + 1 + delay);
  }
}

// A word is checked once every link has sent the grant message of the matching of its own data
// slot, which gives the boundary after it, and every earlier message that can grant in it.
void Scoreboard::check_words() {
  if (launches_.size() < 2) return;
  int64_t ready = INT64_MAX;
  for (const PortTrack& track : ports_) ready = std::min(ready, track.last_slot);
  const int slot_cycles = context_.params.slot_cycles;
  while (launches_.size() >= 2 && words_checked_ + 1 <= ready) {
    const int64_t data_slot = words_checked_ + 1;
    auto start              = boundaries_.find(data_slot);
    auto end                = boundaries_.find(data_slot + 1);
    if (start == boundaries_.end() || end == boundaries_.end()) {
      context_.fail(strf("no grant message gave b(%lld) and b(%lld) to check the configuration word of that slot",
                         static_cast<long long>(data_slot), static_cast<long long>(data_slot + 1)));
      return;
    }
    const int64_t length = end->second - start->second;
    const int64_t lead   = start->second - launches_[0];
    const int64_t hold   = launches_[1] - launches_[0];
    if (length < slot_cycles - 1 || length > slot_cycles + 1) {
      context_.fail(strf("data slot %lld lasts %lld cycles", static_cast<long long>(data_slot),
                         static_cast<long long>(length)));
      return;
    }
    if (lead < 0 || lead > slot_cycles - 2) {
      context_.fail(strf("configuration word of data slot %lld launched %lld cycles before b(%lld)",
                         static_cast<long long>(data_slot), static_cast<long long>(lead),
                         static_cast<long long>(data_slot)));
      return;
    }
    if (carrying_.count(data_slot) && hold < length) {
      context_.fail(strf("configuration word of data slot %lld carries cells and is held %lld cycles, its slot "
                         "lasts %lld", static_cast<long long>(data_slot), static_cast<long long>(hold),
                         static_cast<long long>(length)));
      return;
    }
    word_leads_.emplace_back(data_slot, static_cast<int>(lead));
    if (word_leads_.size() > 64) word_leads_.pop_front();
    boundaries_.erase(start);
    carrying_.erase(carrying_.begin(), carrying_.upper_bound(data_slot));
    launches_.pop_front();
    words_checked_ = data_slot;
  }
}

void Scoreboard::on_grant_word(int port, uint32_t word) {
  GrantMessage message;
  if (!deframers_[port].push(word, context_.cycle, message)) return;
  last_message_ = message.start_cycle;
  ++messages;
  if (!message.crc_good || !message.reserved_clear) {
    context_.fail(strf("grant link %d: message starting in cycle %lld has a bad CRC or reserved bits set", port,
                       static_cast<long long>(message.start_cycle)));
    return;
  }

  PortTrack& track   = ports_[port];
  const int64_t slot = track.last_slot < 0
                           ? message.slot_tag
                           : track.last_slot + static_cast<int8_t>(message.slot_tag - uint8_t(track.last_slot));
  if (track.last_slot >= 0 && slot != track.last_slot + 1) {
    context_.fail(strf("grant link %d: M(%lld) follows M(%lld)", port, static_cast<long long>(slot),
                       static_cast<long long>(track.last_slot)));
    return;
  }
  track.last_slot = slot;
  note_boundaries(port, slot, message);
  check_message(port, slot, message);

  Group& group = groups_[slot];
  if (group.messages.empty()) group.messages.resize(context_.params.ports);
  group.messages[port] = message;
  if (++group.count == context_.params.ports) {
    check_matching(slot, group);
    groups_.erase(slot);
  }
}

// ---- Per-port message checks ----------------------------------------------------------

void Scoreboard::check_message(int port, int64_t slot, const GrantMessage& message) {
  PortTrack& track = ports_[port];
  const uint64_t all = context_.all_ports();

  if (message.restart && (message.uc_valid || message.mc_grant)) {
    context_.fail(strf("grant link %d: M(%lld) grants a port awaiting restart", port, static_cast<long long>(slot)));
    return;
  }
  if (message.uc_valid && message.mc_grant) {
    context_.fail(strf("grant link %d: M(%lld) sends a unicast and a multicast cell from one input", port,
                       static_cast<long long>(slot)));
    return;
  }
  if ((message.mc_served | message.mc_residue) & ~all) {
    context_.fail(strf("grant link %d: M(%lld) multicast bitmaps name outputs at or above PORTS", port,
                       static_cast<long long>(slot)));
    return;
  }

  // Multicast residue only shrinks, and a cell retires exactly when it is empty
  if (!message.mc_hol) {
    if (message.mc_grant || message.mc_retire || message.mc_served || message.mc_residue || message.mc_class ||
        message.mc_hol_seq) {
      context_.fail(strf("grant link %d: M(%lld) multicast fields set without a HOL cell", port,
                         static_cast<long long>(slot)));
      return;
    }
  } else {
    if (message.mc_served & message.mc_residue) {
      context_.fail(strf("grant link %d: M(%lld) residue keeps served outputs", port, static_cast<long long>(slot)));
      return;
    }
    if (message.mc_retire != (message.mc_residue == 0)) {
      context_.fail(strf("grant link %d: M(%lld) retire %d with residue %016llx", port, static_cast<long long>(slot),
                         message.mc_retire, static_cast<unsigned long long>(message.mc_residue)));
      return;
    }
    const GrantMessage& previous = track.previous;
    if (track.previous_valid && track.previous_slot == slot - 1 && previous.mc_hol && !previous.mc_retire &&
        !previous.restart && !message.restart && previous.mc_hol_seq == message.mc_hol_seq) {
      if ((message.mc_residue | message.mc_served) & ~previous.mc_residue) {
        context_.fail(strf("grant link %d: residue of HOL cell %d grows from %016llx to %016llx in M(%lld)", port,
                           message.mc_hol_seq, static_cast<unsigned long long>(previous.mc_residue),
                           static_cast<unsigned long long>(message.mc_residue | message.mc_served),
                           static_cast<long long>(slot)));
        return;
      }
    }
  }
  track.previous_valid = true;
  track.previous_slot  = slot;
  track.previous       = message;

  // HOL waiting time
  if (message.restart || !message.mc_hol) {
    track.hol_valid = false;
    return;
  }
  if (!track.hol_valid || track.hol_seq != message.mc_hol_seq) {
    track.hol_valid = true;
    track.hol_seq   = message.mc_hol_seq;
    track.hol_first = slot;
  }
  if (message.mc_retire) {
    const int64_t wait = slot - track.hol_first;
    ++hol.cells;
    hol.wait_sum += static_cast<double>(wait);
    if (wait > hol.wait_max) {
      hol.wait_max      = wait;
      hol.wait_max_port = port;
    }
    hol.port_max[port] = std::max(hol.port_max[port], wait);
    if (hol_bound > 0 && wait > hol_bound) {
      context_.fail(strf("HOL bound: cell %d of input %d waited %lld matchings before retiring in M(%lld), bound %lld",
                         message.mc_hol_seq, port, static_cast<long long>(wait), static_cast<long long>(slot),
                         static_cast<long long>(hol_bound)));
    }
    track.hol_valid = false;
  }
}

// ---- Whole-matching checks on the DUT grant messages ------------------------------------

void Scoreboard::check_matching(int64_t slot, const Group& group) {
  const int ports = context_.params.ports;
  std::vector<int> claimed(ports, -1);
  ++matchings_checked;
  for (int input = 0; input < ports; ++input) {
    const GrantMessage& message = group.messages[input];
    uint64_t outputs = message.mc_served;
    if (message.uc_valid) {
      if (message.uc_port >= ports) {
        context_.fail(strf("M(%lld): input %d granted output %d, which does not exist", static_cast<long long>(slot),
                           input, message.uc_port));
        return;
      }
      outputs |= 1ull << message.uc_port;
      ++uc_pairs;
    }
    mc_copies += popcount64(message.mc_served);
    for (int output = 0; output < ports; ++output) {
      if (!((outputs >> output) & 1)) continue;
      if (claimed[output] >= 0) {
        context_.fail(strf("M(%lld): output %d granted to inputs %d and %d", static_cast<long long>(slot), output,
                           claimed[output], input));
        return;
      }
      claimed[output] = input;
    }
  }

  // Request matrix of the model with the match the DUT granted
  if (dump_ == nullptr) return;
  auto row = dump_rows_.find(static_cast<uint32_t>(slot & 0xFFFF));
  if (row == dump_rows_.end()) return;
  int uc_size = 0;
  uint64_t mc_inputs = 0;
  uint64_t mc_outputs = 0;
  for (int input = 0; input < ports; ++input) {
    const GrantMessage& message = group.messages[input];
    if (message.uc_valid) ++uc_size;
    if (message.mc_grant) mc_inputs |= 1ull << input;
    mc_outputs |= message.mc_served;
  }
  fprintf(dump_, "%lld %d %016llx %016llx %016llx %016llx", static_cast<long long>(slot), uc_size,
          static_cast<unsigned long long>(row->second.in_mask), static_cast<unsigned long long>(row->second.out_mask),
          static_cast<unsigned long long>(mc_inputs), static_cast<unsigned long long>(mc_outputs));
  for (uint64_t request : row->second.requests) fprintf(dump_, " %llx", static_cast<unsigned long long>(request));
  fprintf(dump_, "\n");
  dump_rows_.erase(row);
}

// ---- Reference model records -----------------------------------------------------------

void Scoreboard::on_record(const lx::MatchRecord& record) {
  const int ports   = context_.params.ports;
  const int64_t slot = record.slot;
  ++records;

  if (record.out_source.size() < size_t(ports) || record.uc_port.size() < size_t(ports) ||
      record.mc_served.size() < size_t(ports) || record.uc_request.size() < size_t(ports)) {
    context_.fail(strf("model record of M(%lld) is incomplete", static_cast<long long>(slot)));
    return;
  }

  for (int input = 0; input < ports; ++input) {
    const int output = record.uc_port[input];
    if (output >= 0) {
      const int cls = record.uc_class[input];
      if (output >= ports || record.out_source[output] != input || record.out_mc[output]) {
        context_.fail(strf("model M(%lld): unicast pair %d->%d not in the output view", static_cast<long long>(slot),
                           input, output));
        return;
      }
      if (!((record.uc_request[input][output] >> cls) & 1)) {
        context_.fail(strf("model M(%lld): unicast grant %d->%d class %d without a request", static_cast<long long>(slot),
                           input, output, cls));
        return;
      }
      if (record.mc_served[input] != 0) {
        context_.fail(strf("model M(%lld): input %d granted unicast and multicast", static_cast<long long>(slot), input));
        return;
      }
    }
    if (record.mc_served[input] != 0) {
      if (record.mc_served[input] & ~record.mc_request[input]) {
        context_.fail(strf("model M(%lld): input %d served outside its multicast request", static_cast<long long>(slot),
                           input));
        return;
      }
    }
    if (!record.mc_age.empty()) {
      const int64_t age = record.mc_age[input];
      max_age = std::max(max_age, age);
      if (age > 1023) {
        context_.fail(strf("model M(%lld): age %lld of input %d above 1023", static_cast<long long>(slot),
                           static_cast<long long>(age), input));
        return;
      }
      if (age == 1023) ++age_saturated_records;
    }
  }
  for (int output = 0; output < ports; ++output) {
    const int source = record.out_source[output];
    if (source < 0) continue;
    if (!((record.in_mask >> source) & 1) || !((record.out_mask >> output) & 1) || !record.owns_slot) {
      context_.fail(strf("model M(%lld): grant %d->%d outside the eligible ports or owned slots",
                         static_cast<long long>(slot), source, output));
      return;
    }
    const bool consistent = record.out_mc[output] ? ((record.mc_served[source] >> output) & 1)
                                                  : record.uc_port[source] == output;
    if (!consistent) {
      context_.fail(strf("model M(%lld): output %d source %d disagrees with the input view", static_cast<long long>(slot),
                         output, source));
      return;
    }
  }
  for (int input = 0; input < ports; ++input) {
    for (int output = 0; output < ports; ++output) {
      if (((record.mc_served[input] >> output) & 1) && record.out_source[output] != input) {
        context_.fail(strf("model M(%lld): multicast copy %d->%d not in the output view", static_cast<long long>(slot),
                           input, output));
        return;
      }
    }
  }

  if (dump_ != nullptr) {
    DumpRow row;
    row.in_mask  = record.in_mask;
    row.out_mask = record.out_mask;
    row.requests.assign(ports, 0);
    for (int input = 0; input < ports; ++input) {
      for (int output = 0; output < ports; ++output) {
        if (record.uc_request[input][output] != 0) row.requests[input] |= 1ull << output;
      }
    }
    dump_rows_[record.slot & 0xFFFF] = row;
  }
}

}  // namespace lxtb
