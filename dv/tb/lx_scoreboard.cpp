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
  for (int plane = 0; plane < params.planes && params.planes > 1; ++plane) {
    if (expected.plane_valid[plane] != seen.plane_valid[plane]) {
      return strf("xcfg_valid_o[%d] expected %d seen %d", plane, expected.plane_valid[plane], seen.plane_valid[plane]);
    }
    for (int port = 0; port < params.ports; ++port) {
      if (expected.plane_select[plane][port] != seen.plane_select[plane][port]) {
        return strf("xcfg_select_o[%d][%d] expected %d seen %d", plane, port, expected.plane_select[plane][port],
                    seen.plane_select[plane][port]);
      }
      if (expected.plane_parity[plane][port] != seen.plane_parity[plane][port]) {
        return strf("xcfg_parity_o[%d][%d] expected %d seen %d", plane, port, expected.plane_parity[plane][port],
                    seen.plane_parity[plane][port]);
      }
    }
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
  if (message.uc_valid || message.uc_second_valid || message.mc_grant) {
    const int64_t delay = static_cast<uint8_t>(message.data_tag - static_cast<uint8_t>(slot + 1));
    carrying_.insert(slot + 1 + delay);
  }
}

// A word is checked once every link has sent the grant message of the matching of its own data
// slot, which gives the boundary after it, and every earlier message that can grant in it.
// In speedup mode each data slot has two words, the second launched exactly H cycles after the
// first, and the hold of both together stands for the hold of the word.
void Scoreboard::check_words() {
  const size_t words = static_cast<size_t>(context_.subslots());
  if (launches_.size() < words + 1) return;
  int64_t ready = INT64_MAX;
  for (const PortTrack& track : ports_) ready = std::min(ready, track.last_slot);
  const int slot_cycles = context_.params.slot_cycles;
  const int half        = context_.half_slot();
  while (launches_.size() >= words + 1 && words_checked_ + 1 <= ready) {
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
    const int64_t hold   = launches_[words] - launches_[0];
    if (length < slot_cycles - 1 || length > slot_cycles + 1) {
      context_.fail(strf("data slot %lld lasts %lld cycles", static_cast<long long>(data_slot),
                         static_cast<long long>(length)));
      return;
    }
    if (words == 2 && launches_[1] - launches_[0] != half) {
      context_.fail(strf("second configuration word of data slot %lld launched %lld cycles after the first, not %d",
                         static_cast<long long>(data_slot), static_cast<long long>(launches_[1] - launches_[0]),
                         half));
      return;
    }
    if (lead < 0 || lead > context_.lead_limit()) {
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
    launches_.erase(launches_.begin(), launches_.begin() + words);
    words_checked_ = data_slot;
  }
}

void Scoreboard::on_grant_word(int port, uint32_t word) {
  GrantMessage message;
  if (!deframers_[port].push(word, context_.cycle, message)) return;
  last_message_ = message.start_cycle;
  ++messages;
  if (!message.crc_good || !message.reserved_clear || message.plane >= context_.planes()) {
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

// Word 2 bits 18:8 are 0 in normal mode. In speedup mode an input sends one cell per sub-slot,
// its multicast HOL cell in the flagged sub-slots, which exist exactly when it is served.
bool Scoreboard::check_speedup_fields(int port, int64_t slot, const GrantMessage& message) {
  const bool first_busy  = message.uc_valid;
  const bool second_busy = message.uc_second_valid;
  auto fail = [&](const char* what) {
    context_.fail(strf("grant link %d: M(%lld) %s (unicast %d/%d, sub-slot flags %d, served %016llx)", port,
                       static_cast<long long>(slot), what, message.uc_valid, message.uc_second_valid,
                       message.mc_subslot, static_cast<unsigned long long>(message.mc_served)));
    return false;
  };
  if (!context_.speedup) {
    if (message.speedup_fields()) return fail("sets speedup fields in normal mode");
    if (message.uc_valid && message.mc_grant) return fail("sends a unicast and a multicast cell from one input");
    return true;
  }
  if (message.uc_second_valid) {
    if (message.uc_second_port >= context_.params.ports || message.uc_second_class >= context_.params.classes) {
      return fail("grants sub-slot 1 unicast to an output or class out of range");
    }
  } else if (message.uc_second_port != 0 || message.uc_second_class != 0) {
    return fail("sets the fields of an absent sub-slot 1 unicast grant");
  }
  if (message.restart && (message.uc_second_valid || message.mc_subslot != 0)) {
    return fail("grants a port awaiting restart");
  }
  if ((message.mc_subslot != 0) != message.mc_grant) return fail("flags sub-slots that disagree with mc.grant");
  if ((first_busy && (message.mc_subslot & 1)) || (second_busy && (message.mc_subslot & 2))) {
    return fail("sends two cells from one input in one sub-slot");
  }
  if (popcount64(message.mc_served) < popcount64(message.mc_subslot)) {
    return fail("flags more sub-slots than it serves outputs");
  }
  return true;
}

void Scoreboard::check_message(int port, int64_t slot, const GrantMessage& message) {
  PortTrack& track = ports_[port];
  const uint64_t all = context_.all_ports();

  if (message.restart && (message.uc_valid || message.mc_grant)) {
    context_.fail(strf("grant link %d: M(%lld) grants a port awaiting restart", port, static_cast<long long>(slot)));
    return;
  }
  if (!check_speedup_fields(port, slot, message)) return;
  if (!check_plane_field(port, slot, message)) return;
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

// Plane of matching 0 from the turn rule, with the plane enables that apply to M(m). The data
// tag gives the data slot modulo 256, which holds every bit that the rule reads.
bool Scoreboard::check_plane_field(int port, int64_t slot, const GrantMessage& message) {
  if (context_.planes() == 1) {
    if (message.plane == 0) return true;
    context_.fail(strf("grant link %d: M(%lld) sets the plane field with one plane", port, static_cast<long long>(slot)));
    return false;
  }
  const uint32_t plane_mask = (1u << context_.planes()) - 1;
  const uint32_t enables    = context_.lanes_for(slot).plane & plane_mask;
  const Turn turn           = plane_turn(context_.planes(), context_.speedup, message.data_tag, enables);
  if (message.plane == turn.plane[0]) {
    ++plane_messages[message.plane];
    return true;
  }
  context_.fail(strf("grant link %d: M(%lld) names plane %d for data tag %d, the turn rule gives plane %d "
                     "(PLANE_ENABLE %x)", port, static_cast<long long>(slot), message.plane, message.data_tag,
                     turn.plane[0], enables));
  return false;
}

// ---- Whole-matching checks on the DUT grant messages ------------------------------------

void Scoreboard::check_matching(int64_t slot, const Group& group) {
  const int ports = context_.params.ports;
  std::vector<int> claimed(ports, -1);
  ++matchings_checked;
  if (context_.speedup) {
    check_subslot_claims(slot, group);
    return;
  }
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

// Outputs of the grant messages of one speedup matching. Each output takes at most one unicast
// cell per sub-slot, and its multicast grants must fit the sub-slots that their inputs flag and
// its unicast grants leave free. Which output a multicast cell reaches in which sub-slot shows
// only on the configuration bus, where the crossbar model checks it.
void Scoreboard::check_subslot_claims(int64_t slot, const Group& group) {
  const int ports = context_.params.ports;
  std::vector<int> unicast[2];
  unicast[0].assign(ports, -1);
  unicast[1].assign(ports, -1);
  std::vector<std::vector<int>> multicast(ports);
  for (int input = 0; input < ports; ++input) {
    const GrantMessage& message = group.messages[input];
    for (int subslot = 0; subslot < 2; ++subslot) {
      const bool valid  = subslot == 0 ? message.uc_valid : message.uc_second_valid;
      const int output  = subslot == 0 ? message.uc_port : message.uc_second_port;
      if (!valid) continue;
      if (output >= ports) {
        context_.fail(strf("M(%lld): input %d granted output %d, which does not exist", static_cast<long long>(slot),
                           input, output));
        return;
      }
      if (unicast[subslot][output] >= 0) {
        context_.fail(strf("M(%lld) sub-slot %d: output %d granted to inputs %d and %d", static_cast<long long>(slot),
                           subslot, output, unicast[subslot][output], input));
        return;
      }
      unicast[subslot][output] = input;
      ++uc_pairs;
      ++subslot_uc_pairs[subslot];
    }
    mc_copies += popcount64(message.mc_served);
    for (int output = 0; output < ports; ++output) {
      if ((message.mc_served >> output) & 1) multicast[output].push_back(input);
    }
  }

  for (int output = 0; output < ports; ++output) {
    int free = 0;
    for (int subslot = 0; subslot < 2; ++subslot) {
      if (unicast[subslot][output] < 0) free |= 1 << subslot;
    }
    const std::vector<int>& inputs = multicast[output];
    bool fits = inputs.size() <= 2;
    if (inputs.size() == 1) fits = (group.messages[inputs[0]].mc_subslot & free) != 0;
    if (inputs.size() == 2) {
      const int first  = group.messages[inputs[0]].mc_subslot & free;
      const int second = group.messages[inputs[1]].mc_subslot & free;
      fits = ((first & 1) && (second & 2)) || ((first & 2) && (second & 1));
    }
    if (inputs.size() == 2) ++outputs_with_two_mc;
    if (!fits) {
      std::string list;
      for (int input : inputs) list += strf(" %d (flags %d)", input, group.messages[input].mc_subslot);
      context_.fail(strf("M(%lld): output %d serves multicast inputs%s beside unicast inputs %d and %d, more than "
                         "its sub-slots hold", static_cast<long long>(slot), output, list.c_str(), unicast[0][output],
                         unicast[1][output]));
      return;
    }
  }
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
    const bool planes  = context_.planes() > 1;
    const uint64_t in  = planes ? record.in_match[0] : record.in_mask;
    const uint64_t out = planes ? record.out_match[0] : record.out_mask;
    if (!((in >> source) & 1) || !((out >> output) & 1) || !record.owns_slot) {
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

  if (!check_subslots(record)) return;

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

// ---- Sub-slots of a speedup record ------------------------------------------------------

namespace {

int highest_class(uint8_t classes) { return classes == 0 ? -1 : 31 - __builtin_clz(classes); }

// The merge of one speedup matching from the lx_ucm and lx_mcsel results of its record. A
// multicast-first slot keeps every multicast grant in its sub-slot. A unicast-first slot keeps
// every unicast pair and places each output's two multicast grants a (sub-slot 0 of lx_mcsel)
// and b (sub-slot 1) by the first feasible of: a in 0 and b in 1, a in 1 and b in 0, then one
// alone, a in 0, a in 1, b in 0, b in 1.
void expected_merge(int ports, const lx::MatchRecord& record, std::array<std::vector<int>, 2>& source,
                    std::array<std::vector<bool>, 2>& multicast) {
  std::array<std::vector<int>, 2> unicast;  // [sub-slot][output] input of the lx_ucm pair
  std::array<uint64_t, 2> mc_inputs{};      // inputs with a multicast grant in the sub-slot
  std::array<uint64_t, 2> uc_inputs{};
  for (int subslot = 0; subslot < 2; ++subslot) {
    source[subslot].assign(ports, -1);
    multicast[subslot].assign(ports, false);
    unicast[subslot].assign(ports, -1);
  }
  if (!record.owns_slot) return;

  const uint64_t in_mask = record.in_mask;
  for (int subslot = 0; subslot < 2; ++subslot) {
    const lx::SubSlotRecord& sub = record.sub[subslot];
    for (int input = 0; input < ports; ++input) {
      const int output = sub.uc_match_port[input];
      if (output < 0 || !((in_mask >> input) & 1) || !((sub.out_mask >> output) & 1)) continue;
      unicast[subslot][output] = input;
      uc_inputs[subslot] |= 1ull << input;
    }
    for (int output = 0; output < ports; ++output) {
      const int input = sub.mc_grant[output];
      if (input >= 0) mc_inputs[subslot] |= 1ull << input;
    }
  }

  if (record.mc_first) {
    for (int subslot = 0; subslot < 2; ++subslot) {
      const lx::SubSlotRecord& sub = record.sub[subslot];
      for (int output = 0; output < ports; ++output) {
        const int input = sub.mc_grant[output];
        if (input >= 0 && ((in_mask >> input) & 1) && ((sub.out_mask >> output) & 1)) {
          source[subslot][output]    = input;
          multicast[subslot][output] = true;
        }
      }
      for (int output = 0; output < ports; ++output) {
        const int input = unicast[subslot][output];
        if (input < 0 || source[subslot][output] >= 0 || ((mc_inputs[subslot] >> input) & 1)) continue;
        source[subslot][output] = input;
      }
    }
    return;
  }

  for (int subslot = 0; subslot < 2; ++subslot) source[subslot] = unicast[subslot];
  for (int output = 0; output < ports; ++output) {
    const int grant[2] = {record.sub[0].mc_grant[output], record.sub[1].mc_grant[output]};
    auto fits = [&](int which, int subslot) {
      const int input = grant[which];
      return input >= 0 && ((in_mask >> input) & 1) && ((record.sub[subslot].out_mask >> output) & 1) &&
             unicast[subslot][output] < 0 && !((uc_inputs[subslot] >> input) & 1);
    };
    auto place = [&](int which, int subslot) {
      source[subslot][output]    = grant[which];
      multicast[subslot][output] = true;
    };
    if (fits(0, 0) && fits(1, 1)) {
      place(0, 0);
      place(1, 1);
    } else if (fits(0, 1) && fits(1, 0)) {
      place(0, 1);
      place(1, 0);
    } else {
      const int order[4][2] = {{0, 0}, {0, 1}, {1, 0}, {1, 1}};
      for (const auto& choice : order) {
        if (!fits(choice[0], choice[1])) continue;
        place(choice[0], choice[1]);
        break;
      }
    }
  }
}

}  // namespace

// Every invariant of the requirements per sub-slot, against the record of the model. A record of
// normal mode has an empty sub-slot 1.
bool Scoreboard::check_subslots(const lx::MatchRecord& record) {
  const int ports    = context_.params.ports;
  const int64_t slot = record.slot;
  auto fail = [&](const std::string& text) {
    context_.fail(strf("model M(%lld): ", static_cast<long long>(slot)) + text);
    return false;
  };
  if (record.speedup != context_.speedup) {
    return fail(strf("acts in %s mode, the bench expects %s mode", record.speedup ? "speedup" : "normal",
                     context_.speedup ? "speedup" : "normal"));
  }
  if (!record.speedup) {
    const lx::SubSlotRecord& second = record.sub[1];
    auto granted = [](const std::vector<int>& values) {
      return std::any_of(values.begin(), values.end(), [](int value) { return value >= 0; });
    };
    const bool serves = std::any_of(second.mc_served.begin(), second.mc_served.end(),
                                    [](uint64_t value) { return value != 0; });
    if (granted(second.out_source) || granted(second.uc_port) || granted(second.uc_match_port) ||
        granted(second.mc_grant) || serves || second.out_mask != 0) {
      return fail("normal mode has a sub-slot 1 matching");
    }
    return true;
  }
  for (int subslot = 0; subslot < 2; ++subslot) {
    const lx::SubSlotRecord& sub = record.sub[subslot];
    if (sub.out_source.size() < size_t(ports) || sub.uc_port.size() < size_t(ports) ||
        sub.uc_class.size() < size_t(ports) || sub.mc_served.size() < size_t(ports) ||
        sub.uc_request.size() < size_t(ports) || sub.out_mc.size() < size_t(ports) ||
        sub.uc_match_port.size() < size_t(ports) || sub.mc_grant.size() < size_t(ports)) {
      return fail(strf("sub-slot %d of the record is incomplete", subslot));
    }
  }
  ++speedup_records;

  // Eligibility: sub-slot 1 asks for a second credit. With planes each matching has its own
  // lanes, so an output can be eligible in matching 1 alone.
  const bool planes = context_.planes() > 1;
  if (!planes && (record.sub[1].out_mask & ~record.sub[0].out_mask)) {
    return fail("an output is eligible in sub-slot 1 only");
  }
  if (!planes && record.sub[0].out_mask != record.out_mask) return fail("sub-slot 0 eligibility differs from the matching's");

  for (int subslot = 0; subslot < 2; ++subslot) {
    const lx::SubSlotRecord& sub = record.sub[subslot];
    const uint64_t out_mask = sub.out_mask;
    std::vector<int> claimed(ports, -1);
    for (int input = 0; input < ports; ++input) {
      const int output = sub.uc_port[input];
      const uint64_t copies = sub.mc_served[input];

      // One cell per input and sub-slot, from its own requests
      if (output >= 0 && copies != 0) {
        return fail(strf("sub-slot %d: input %d sends a unicast and a multicast cell", subslot, input));
      }
      if (copies & ~record.mc_request[input]) {
        return fail(strf("sub-slot %d: input %d served outside its multicast request", subslot, input));
      }
      const uint64_t in_mask = planes ? record.in_match[subslot] : record.in_mask;
      if ((copies != 0 || output >= 0) && !((in_mask >> input) & 1)) {
        return fail(strf("sub-slot %d: input %d granted while not eligible", subslot, input));
      }
      if (output >= 0) {
        const int cls = sub.uc_class[input];
        const uint8_t requested = sub.uc_request[input][output];
        if (!((requested >> cls) & 1)) {
          return fail(strf("sub-slot %d: unicast grant %d->%d class %d without a request", subslot, input, output,
                           cls));
        }
        if (cls != highest_class(requested)) {
          return fail(strf("sub-slot %d: unicast grant %d->%d at class %d while the input requests class %d there",
                           subslot, input, output, cls, highest_class(requested)));
        }
      }

      // One input per output and sub-slot, within the outputs eligible in it
      const uint64_t outputs = copies | (output >= 0 ? 1ull << output : 0);
      for (int target = 0; target < ports; ++target) {
        if (!((outputs >> target) & 1)) continue;
        if (claimed[target] >= 0) {
          return fail(strf("sub-slot %d: output %d granted to inputs %d and %d", subslot, target, claimed[target],
                           input));
        }
        if (!((out_mask >> target) & 1)) {
          return fail(strf("sub-slot %d: output %d granted without the credit or eligibility of the sub-slot",
                           subslot, target));
        }
        if (sub.out_source[target] != input || sub.out_mc[target] != (copies != 0)) {
          return fail(strf("sub-slot %d: grant %d->%d not in the output view", subslot, input, target));
        }
        claimed[target] = input;
      }
    }
    for (int output = 0; output < ports; ++output) {
      if (sub.out_source[output] >= 0 && claimed[output] != sub.out_source[output]) {
        return fail(strf("sub-slot %d: output %d source %d disagrees with the input view", subslot, output,
                         sub.out_source[output]));
      }
    }
  }

  // A VOQ granted in both sub-slots holds two cells, so sub-slot 1 still requests it
  for (int input = 0; input < ports; ++input) {
    const int output = record.sub[0].uc_port[input];
    if (output < 0 || output != record.sub[1].uc_port[input]) continue;
    if (record.sub[0].uc_class[input] != record.sub[1].uc_class[input]) continue;
    ++double_voq_grants;
  }

  // Multicast: disjoint sub-slots whose union is the served set of the grant message
  for (int input = 0; input < ports; ++input) {
    const uint64_t first  = record.sub[0].mc_served[input];
    const uint64_t second = record.sub[1].mc_served[input];
    if (first & second) return fail(strf("input %d serves an output in both sub-slots", input));
    if (record.mc.size() > size_t(input) && (first | second) != record.mc[input].served) {
      return fail(strf("input %d serves %016llx and %016llx in its sub-slots, its message says %016llx", input,
                       static_cast<unsigned long long>(first), static_cast<unsigned long long>(second),
                       static_cast<unsigned long long>(record.mc[input].served)));
    }
    if (second != 0) ++mc_second_subslot;
  }

  // Merge of the unit results. The placement over planes is checked by the cycle comparison only.
  if (planes) return true;
  std::array<std::vector<int>, 2> source;
  std::array<std::vector<bool>, 2> multicast;
  expected_merge(ports, record, source, multicast);
  for (int subslot = 0; subslot < 2; ++subslot) {
    for (int output = 0; output < ports; ++output) {
      const int seen = record.sub[subslot].out_source[output];
      const bool seen_mc = seen >= 0 && record.sub[subslot].out_mc[output];
      if (seen == source[subslot][output] && seen_mc == multicast[subslot][output]) continue;
      return fail(strf("%s-first merge gives output %d in sub-slot %d to input %d (%s), expected input %d (%s)",
                       record.mc_first ? "multicast" : "unicast", output, subslot, seen,
                       seen_mc ? "multicast" : "unicast", source[subslot][output],
                       multicast[subslot][output] ? "multicast" : "unicast"));
    }
  }
  for (int output = 0; output < ports; ++output) {
    if (!record.mc_first && multicast[1][output] && record.sub[0].mc_grant[output] == source[1][output]) ++mc_swapped;
  }
  return true;
}

}  // namespace lxtb
