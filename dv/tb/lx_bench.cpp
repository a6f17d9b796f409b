// =============================================================================
// lx_bench.cpp : cycle loop tying DUT, model, line cards and checks
// =============================================================================

#include "lx_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace lxtb {

namespace {

const char* const kEventNames[lx::kEvents] = {
    "CRC_ERROR",   "SEQ_GAP",     "LANE_DROP",     "LANE_SLIP", "FIELD_ERROR", "REFRESH_DROP",
    "VOQ_CLAMP",   "CREDIT_DROP", "CREDIT_CLIP",   "ANNOUNCE_DROP", "RESYNC",  "SYNC_LOSS",
    "LAUNCH_LATE",
};

Context make_context(const lx::Params& params, uint64_t seed) {
  Context context;
  context.params = params;
  context.traffic_rng.reseed(seed * 3 + 1);
  context.error_rng.reseed(seed * 3 + 2);
  context.drain_rng.reseed(seed * 3 + 3);
  return context;
}

// TIMING fields and reset value. A commit written in slot s waits until b(s + 9) at the latest
// for an earlier rise to end, and its own rise reserves at most c + 8, so the word of data slot
// s + 18 is the first that must use the committed lead.
constexpr uint32_t kTimingFields   = 0x00000F07u;
constexpr uint32_t kTimingReset    = 0x00000002u;
constexpr int64_t kLeadSettleSlots = 18;

void mix(uint64_t& digest, uint64_t value) {
  digest ^= value;
  digest *= 1099511628211ull;
}

// A fiber of no length passes the word in the same cycle
uint32_t carry(std::deque<uint32_t>& fiber, uint32_t word) {
  if (fiber.empty()) return word;
  fiber.push_back(word);
  const uint32_t out = fiber.front();
  fiber.pop_front();
  return out;
}

}  // namespace

const char* event_name(int event) { return event >= 0 && event < lx::kEvents ? kEventNames[event] : "?"; }

Bench::Bench(const lx::Params& parameters, std::unique_ptr<Dut> device, uint64_t seed)
    : params(parameters),
      context(make_context(parameters, seed)),
      dut(std::move(device)),
      model(parameters),
      fabric(context),
      scoreboard(context) {
  links.resize(params.ports);
  grant_fiber_.resize(params.ports);
  control_fiber_.resize(params.ports);
  cards.reserve(params.ports);
  for (int port = 0; port < params.ports; ++port) cards.emplace_back(context, fabric, port);
  reset_readback();
}

// ---- Cycle loop ------------------------------------------------------------------------

void Bench::cycle() {
  const int ports = params.ports;
  DutInputs inputs;
  inputs.rst_n    = rst_n;
  inputs.sync_pin = timing.level(context.cycle);
  for (int port = 0; port < ports; ++port) {
    cards[port].step(links[port]);
    inputs.ctl[port] = carry(control_fiber_[port], links[port].next_word());
  }
  for (int port = ports; port < lx::kMaxPorts; ++port) inputs.ctl[port] = kIdleWord;
  apb.drive(inputs);

  // State of the current cycle, before the model steps
  const bool running      = model.running();
  const uint32_t slot16   = model.slot();
  const uint32_t in_slot  = model.cycle_in_slot();
  const uint32_t length   = model.slot_length();
  if (running) {
    full_slot_ += static_cast<uint16_t>(slot16 - last_slot16_);
    if (in_slot == 0) account_slot();
    if (in_slot == 0 && lanes_pending_ && context.cycle >= lanes_commit_cycle_ + 2) {
      pending_lanes_.slot = full_slot_;
      context.lane_history.push_back(pending_lanes_);
      lanes_pending_ = false;
    }
  } else {
    full_slot_ = 0;
  }
  last_slot16_ = slot16;

  DutOutputs outputs;
  dut->eval(inputs, outputs);

  // APB handshake and data against the model. The outputs are registered, so a read returns
  // the contents of its last wait state, and PRDATA and PSLVERR are 0 outside a completion.
  // No transfer completes while rst_n is low.
  const ApbTransfer* transfer = apb.in_access() ? apb.current() : nullptr;
  bool ready = false;
  if (transfer != nullptr) {
    const bool waited = transfer->write || transfer->wait_states > 0;
    ready             = rst_n && waited && model.pready(transfer->addr, transfer->write);
  }
  const bool error    = ready && model.pslverr(transfer->addr, transfer->write);
  const uint32_t data = ready && !transfer->write ? read_data_ : 0;
  const char* kind    = transfer == nullptr ? "idle" : transfer->write ? "write" : "read";
  const uint16_t addr = transfer == nullptr ? 0 : transfer->addr;
  if (ready != outputs.pready) {
    context.fail(strf("APB %s 0x%03x: PREADY expected %d seen %d", kind, addr, ready, outputs.pready));
  } else if (error != outputs.pslverr) {
    context.fail(strf("APB %s 0x%03x: PSLVERR expected %d seen %d", kind, addr, error, outputs.pslverr));
  } else if (data != outputs.prdata) {
    context.fail(strf("APB %s 0x%03x: PRDATA expected %08x seen %08x", kind, addr, data, outputs.prdata));
  }
  if (transfer != nullptr && !transfer->write) read_data_ = model.read(transfer->addr);
  ApbTransfer finished;
  const bool completed = apb.sample(outputs, context.cycle, finished);
  if (completed) {
    note_timing(finished);
    if (!finished.background) {
      last_transfer_ = finished;
      ++apb_transfers;
    }
  }

  // Reference model
  lx::CycleIn cycle_in;
  cycle_in.rst_n     = inputs.rst_n;
  cycle_in.sync_pin  = inputs.sync_pin;
  cycle_in.ctl       = inputs.ctl;
  cycle_in.apb_write = completed && finished.write;
  cycle_in.apb_read  = completed && !finished.write;
  cycle_in.apb_addr  = completed ? finished.addr : 0;
  cycle_in.apb_wdata = completed && finished.write ? finished.wdata : 0;
  cycle_in.apb_strb  = completed && finished.write ? finished.strb : 0;
  lx::CycleOut expected;
  model.step(cycle_in, expected);

  const std::string difference = compare_outputs(params, expected, outputs.link);
  if (!difference.empty()) {
    context.fail(strf("slot %u cycle-in-slot %u: %s (%s against model)", slot16, in_slot, difference.c_str(),
                      dut->name().c_str()));
  }
  if (expected.irq != outputs.link.irq) {
    context.fail(strf("slot %u cycle-in-slot %u: irq_o expected %d seen %d", slot16, in_slot, expected.irq,
                      outputs.link.irq));
  }
  const std::string design_error = dut->error();
  if (!design_error.empty()) context.fail(design_error);

  // Monitors on the DUT outputs
  if (outputs.link.irq && !irq) ++irq_rises;
  irq = outputs.link.irq;
  for (int port = 0; port < ports; ++port) {
    scoreboard.on_grant_word(port, outputs.link.gnt[port]);
    cards[port].on_grant_word(carry(grant_fiber_[port], outputs.link.gnt[port]));
    mix(digest, outputs.link.gnt[port]);
    mix(digest, outputs.link.select[port]);
  }
  mix(digest, (outputs.link.xcfg_valid ? 1 : 0) | (outputs.link.irq ? 2 : 0) | (outputs.pready ? 4 : 0));
  bool plane_launch = false;
  for (int plane = 1; plane < context.planes(); ++plane) {
    plane_launch = plane_launch || outputs.link.plane_valid[plane];
    for (int port = 0; port < ports; ++port) mix(digest, outputs.link.plane_select[plane][port]);
    mix(digest, outputs.link.plane_valid[plane]);
  }
  if (context.planes() > 1) {
    if (inputs.rst_n) fabric.on_plane_buses(outputs.link);
    if (plane_launch || outputs.link.plane_valid[0]) {
      if (context.cycle == last_config_cycle_ + 1) ++config_back_to_back;
      last_config_cycle_ = context.cycle;
      scoreboard.on_config_launch();
    }
  } else if (outputs.link.xcfg_valid) {
    if (context.cycle == last_config_cycle_ + 1) ++config_back_to_back;
    last_config_cycle_ = context.cycle;
    fabric.on_config(outputs.link.select);
    scoreboard.on_config_launch();
  }
  if (!inputs.rst_n) {
    scoreboard.reset_words();
    reset_readback();
    context.lane_history.clear();
    lanes_pending_ = false;
  }
  for (const lx::MatchRecord& record : model.take_matchings()) {
    scoreboard.on_record(record);
    fabric.on_matching(record);
    if (on_record) on_record(record);
  }

  // Sync pulses seen in this cycle, and the boundary each one points at
  while (rises_seen_ < timing.rises.size() && timing.rises[rises_seen_] + kSyncLatency <= context.cycle) {
    if (timing.rises[rises_seen_] + kSyncLatency == context.cycle && running) {
      const int64_t nearest = full_slot_ + (2 * (int64_t(in_slot) + 1) < int64_t(length) ? 0 : 1);
      pulse_boundaries.push_back(nearest);
      if (context.verbose) {
        printf("sync seen cycle %lld slot %lld in_slot %u length %u nearest %lld\n", static_cast<long long>(context.cycle),
               static_cast<long long>(full_slot_), in_slot, length, static_cast<long long>(nearest));
      }
      if (on_sync_seen) on_sync_seen(context.cycle);
    }
    ++rises_seen_;
  }

  dut->clock();
  fabric.tick();
  scoreboard.tick(running && rst_n);
  check_word_leads(false);
  ++context.cycle;
}

void Bench::account_slot() {
  Figures& figures = context.figures;
  uint64_t total   = 0;
  for (const LineCard& card : cards) {
    total += card.unicast_cells();
    figures.input_max = std::max<uint64_t>(figures.input_max, card.unicast_cells());
  }
  figures.occupancy_sum += static_cast<double>(total) / params.ports;
  ++figures.occupancy_samples;
  uint64_t egress_total = 0;
  for (const EgressBuffer& buffer : fabric.egress) egress_total += static_cast<uint64_t>(buffer.occupancy);
  figures.egress_sum += static_cast<double>(egress_total) / params.ports;
  if (context.traffic.active) ++figures.traffic_slots;
}

bool Bench::run_cycles(int64_t cycles) {
  for (int64_t index = 0; index < cycles && !context.failed; ++index) cycle();
  return !context.failed;
}

bool Bench::run_slots(int64_t slots) {
  if (!model.running()) return run_cycles(slots * params.slot_cycles);
  const int64_t target = full_slot_ + slots;
  auto done = [&] {
    if (full_slot_ >= target) return true;

    // A read takes three cycles. It is placed only where it ends by the boundary that ends the
    // run, so it never delays a transfer that the test issues on return.
    const uint32_t in_slot = model.cycle_in_slot();
    if (full_slot_ + 1 < target || (in_slot != 0 && model.slot_length() >= in_slot + 4)) readback_tick();
    return false;
  };
  return run_until(done, (slots + 2) * (params.slot_cycles + 1), strf("%lld slots", static_cast<long long>(slots)));
}

bool Bench::run_until(const std::function<bool()>& done, int64_t max_cycles, const std::string& what) {
  for (int64_t index = 0; index < max_cycles; ++index) {
    if (context.failed) return false;
    if (done()) return true;
    cycle();
  }
  if (context.failed) return false;
  if (done()) return true;
  context.fail("timed out waiting for " + what);
  return false;
}

void Bench::set_fibers(const std::vector<int64_t>& grant, const std::vector<int64_t>& control) {
  fabric.link_delay = 0;
  for (int port = 0; port < params.ports; ++port) {
    const int64_t grant_cycles   = port < int(grant.size()) ? grant[port] : 0;
    const int64_t control_cycles = port < int(control.size()) ? control[port] : 0;
    grant_fiber_[port].assign(static_cast<size_t>(grant_cycles), kIdleWord);
    control_fiber_[port].assign(static_cast<size_t>(control_cycles), kIdleWord);
    cards[port].grant_fiber   = grant_cycles;
    cards[port].control_fiber = control_cycles;
    fabric.link_delay         = std::max(fabric.link_delay, grant_cycles);
  }
}

// ---- Registers -------------------------------------------------------------------------

uint32_t Bench::read(uint16_t addr) {
  ApbTransfer transfer;
  transfer.write = false;
  transfer.addr  = addr;
  const uint64_t handle = apb.issue(transfer);
  run_until([&] { return apb.completed_count() > handle; }, 4 * params.ports + 64 * params.slot_cycles,
            strf("APB read of 0x%03x", addr));
  return last_transfer_.rdata;
}

bool Bench::write(uint16_t addr, uint32_t data, uint8_t strb) {
  ApbTransfer transfer;
  transfer.write = true;
  transfer.addr  = addr;
  transfer.wdata = data;
  transfer.strb  = strb;
  const uint64_t handle = apb.issue(transfer);
  return run_until([&] { return apb.completed_count() > handle; }, 4 * params.ports + 64 * params.slot_cycles,
                   strf("APB write of 0x%03x", addr));
}

bool Bench::commit() { return write(kRegCommit, 1); }

uint32_t Bench::build_value() const {
  return uint32_t(params.ports) | (uint32_t(params.classes) << 8) | (uint32_t(params.slot_cycles) << 16) |
         (speedup_available() ? kBuildSpeedupAvailable : 0u) |
         (uint32_t(params.planes == 4 ? 2 : params.planes == 2 ? 1 : 0) << kBuildPlanesShift);
}

bool Bench::set_lanes(const LaneEnables& lanes) {
  const uint64_t all = context.all_ports();
  write(kRegPlaneEnable, lanes.plane & ((1u << params.planes) - 1));
  for (int plane = 0; plane < params.planes; ++plane) {
    write_enables(uint16_t(kRegTxLaneBase + 8 * plane), lanes.tx[plane] & all);
    write_enables(uint16_t(kRegRxLaneBase + 8 * plane), lanes.rx[plane] & all);
  }
  if (!commit()) return false;
  pending_lanes_      = lanes;
  lanes_pending_      = true;
  lanes_commit_cycle_ = last_transfer_.completed;
  return ok();
}

bool Bench::write_enables(uint16_t low, uint64_t mask) {
  return write(low, static_cast<uint32_t>(mask)) && write(uint16_t(low + 4), static_cast<uint32_t>(mask >> 32));
}

// ---- TIMING read back -------------------------------------------------------------------

void Bench::reset_readback() {
  staged_timing_      = kTimingReset;
  timing_commit_slot_ = 0;
  next_readback_      = readback_every;
  lead_expected_      = -1;
  lead_checked_       = 0;
  lead_counted_       = 0;
}

void Bench::readback_tick() {
  if (readback_every <= 0 || !rst_n || !model.running() || !apb.idle() || full_slot_ < next_readback_) return;
  ApbTransfer transfer;
  transfer.addr       = kRegTiming;
  transfer.background = true;
  apb.issue(transfer);
  next_readback_ = full_slot_ + readback_every;
}

// Every read of TIMING returns the staging copy. Once that copy is committed, the lead read
// back holds for every word from the settle bound on, until TIMING is written again.
void Bench::note_timing(const ApbTransfer& transfer) {
  const uint16_t word = transfer.addr & 0xFFC;
  if (word == kRegCommit && transfer.write && (transfer.wdata & transfer.strb & 1) && timing_commit_slot_ < 0) {
    timing_commit_slot_ = full_slot_;
    next_readback_      = std::min(next_readback_, full_slot_ + kLeadSettleSlots);
  }
  if (word != kRegTiming) return;

  if (transfer.write) {
    uint32_t bytes = 0;
    for (int byte = 0; byte < 4; ++byte) {
      if ((transfer.strb >> byte) & 1) bytes |= 0xFFu << (8 * byte);
    }
    bytes &= kTimingFields;
    staged_timing_      = (staged_timing_ & ~bytes) | (transfer.wdata & bytes);
    timing_commit_slot_ = -1;
    lead_last_          = std::min(lead_last_, full_slot_);
    return;
  }

  if (transfer.background) ++timing_readbacks;
  if (transfer.rdata != staged_timing_) {
    context.fail(strf("slot %lld: TIMING reads %08x, the staging copy holds %08x", static_cast<long long>(full_slot_),
                      transfer.rdata, staged_timing_));
    return;
  }
  if (timing_commit_slot_ < 0) return;
  lead_expected_  = std::min<int>((transfer.rdata >> 8) & 0xF, context.lead_limit());
  lead_first_     = timing_commit_slot_ + kLeadSettleSlots;
  lead_last_      = INT64_MAX;
  lead_read_slot_ = full_slot_;
  check_word_leads(true);
}

void Bench::check_word_leads(bool all) {
  const auto& leads = scoreboard.word_leads();
  if (leads.empty() || (!all && leads.back().first <= lead_checked_)) return;
  for (const auto& word : leads) {
    if (lead_expected_ < 0 || (!all && word.first <= lead_checked_)) continue;
    if (word.first < lead_first_ || word.first > lead_last_) continue;
    if (word.first > lead_counted_) {
      ++readback_words;
      lead_counted_ = word.first;
    }
    if (word.second == lead_expected_) continue;
    context.fail(strf("TIMING read back in slot %lld gives a lead of %d from data slot %lld on, but the word of data "
                      "slot %lld is launched %d cycles ahead", static_cast<long long>(lead_read_slot_), lead_expected_,
                      static_cast<long long>(lead_first_), static_cast<long long>(word.first), word.second));
    return;
  }
  lead_checked_ = std::max(lead_checked_, leads.back().first);
}

// ---- Phases ----------------------------------------------------------------------------

void Bench::assert_reset(int cycles) {
  rst_n = false;
  context.lane_history.clear();
  lanes_pending_ = false;
  fabric.reset();
  scoreboard.reset();
  run_cycles(cycles);
  rst_n = true;
}

void Bench::start_sync(int period_slots, int64_t first_delay) {
  timing.start(context.cycle + first_delay, int64_t(period_slots) * params.slot_cycles);
}

bool Bench::bring_up(const Setup& setup) {
  context.out_enable = setup.out_enable & context.all_ports();
  for (EgressBuffer& buffer : fabric.egress) {
    buffer.capacity   = setup.egress_capacity;
    buffer.drain_rate = setup.egress_drain;
  }

  // Reset, then the first access waits out the RAM clear
  context.lane_history.clear();
  lanes_pending_ = false;
  rst_n = false;
  run_cycles(setup.reset_cycles);
  rst_n = true;
  const uint32_t id = read(kRegId);
  if (!ok()) return false;
  if (id != kIdValue) {
    context.fail(strf("ID reads %08x", id));
    return false;
  }
  const uint32_t build = read(kRegBuild);
  if (ok() && build != build_value()) {
    context.fail(strf("BUILD reads %08x, the bench runs %d/%d/%d", build, params.ports, params.classes,
                      params.slot_cycles));
    return false;
  }

  // Staged registers, then one commit
  write(kRegTiming, timing_value(setup.cfg_delay, setup.cfg_lead));
  write(kRegMcCtrl, mc_ctrl_value(setup.mc_j, setup.weight_a, setup.weight_f, setup.mc_slots));
  write(kRegSyncCtrl, sync_ctrl_value(setup.sync_tolerance, setup.sync_confirm, setup.sync_loss));
  if ((setup.in_enable & context.all_ports()) != context.all_ports()) write_enables(kRegInEnableLo, setup.in_enable);
  if ((setup.out_enable & context.all_ports()) != context.all_ports()) write_enables(kRegOutEnableLo, setup.out_enable);
  for (size_t port = 0; port < setup.launch_offset.size() && port < size_t(params.ports); ++port) {
    if (setup.launch_offset[port] != 0) write(uint16_t(kRegOffsetBase + 4 * port), setup.launch_offset[port]);
  }
  if (setup.mode_write) write(kRegMode, setup.speedup ? kModeSpeedup : 0u);
  context.speedup = setup.mode_write && setup.speedup && speedup_available();
  write(kRegCtrl, 1);
  commit();
  if (!ok()) return false;

  timing.pulse_width = setup.sync_width;
  start_sync(setup.sync_period_slots, setup.sync_first);
  if (!run_until([&] { return model.running(); }, (setup.sync_period_slots + 4) * params.slot_cycles + 64,
                 "the scheduler to start")) {
    return false;
  }
  if (!wait_live(40)) return false;
  if (!setup.mode_write) return true;

  // The acting mode reads back once running
  const uint32_t mode = read(kRegMode);
  if (ok() && mode != (context.speedup ? kModeSpeedup : 0u)) {
    context.fail(strf("MODE reads %08x while running, the bench expects %s mode", mode,
                      context.speedup ? "speedup" : "normal"));
  }
  return ok();
}

bool Bench::wait_live(int64_t max_slots) {
  const uint64_t all = context.all_ports();
  return run_until([&] { return (model.live_mask() & all) == all; }, max_slots * (params.slot_cycles + 1) + 64,
                   "every port to finish the restart handshake");
}

bool Bench::drain(int64_t max_slots) {
  context.traffic.active = false;
  const bool finished = run_until(
      [&] {
        for (const LineCard& card : cards) {
          if (!card.empty()) return false;
        }
        return fabric.idle() && context.mc_origins.empty();
      },
      max_slots * (params.slot_cycles + 1), "the queues to drain");
  if (!finished) {
    if (context.failure.find("timed out") == std::string::npos) return false;
    std::string detail;
    for (int port = 0; port < params.ports && detail.size() < 400; ++port) {
      if (!cards[port].empty()) {
        detail += strf(" port %d (%llu unicast, %zu multicast);", port,
                       static_cast<unsigned long long>(cards[port].unicast_cells()), cards[port].multicast_cells());
      }
    }
    context.failure += ": cells stuck at" + detail + strf(" %zu multicast cells undelivered", context.mc_origins.size());
    report_outstanding();
    context.failure += " (outstanding state in the drain lines of the log)";
    return false;
  }
  const Figures& figures = context.figures;
  if (figures.uc_offered != figures.uc_delivered + figures.uc_lost_in_reset) {
    context.fail(strf("unicast ledger: %llu offered, %llu delivered, %llu lost in reset",
                      static_cast<unsigned long long>(figures.uc_offered),
                      static_cast<unsigned long long>(figures.uc_delivered),
                      static_cast<unsigned long long>(figures.uc_lost_in_reset)));
    return false;
  }
  return true;
}

bool Bench::expect_zero_counters(uint32_t events, const std::string& when) {
  for (int event = 0; event < lx::kEvents; ++event) {
    if (!((events >> event) & 1)) continue;
    const uint32_t value = read_counter(event);
    if (!ok()) return false;
    if (value != 0) {
      context.fail(strf("counter %s is %u %s", event_name(event), value, when.c_str()));
      return false;
    }
  }
  return true;
}

// What a drain that timed out still waits for, one line each, so that the log names the VOQs,
// HOL cells, credits, messages and data slots behind the time-out.
void Bench::report_outstanding() {
  const int ports   = params.ports;
  const int classes = params.classes;
  const int limit   = 80;
  int lines         = 0;
  auto line = [&](const std::string& text) {
    if (lines++ < limit) printf("drain: %s\n", text.c_str());
  };

  // Block state first, then what each line card still holds
  line(strf("slot %lld, scheduler %s, ports live %016llx of %016llx", static_cast<long long>(full_slot_),
            model.running() ? "running" : "stopped", static_cast<unsigned long long>(model.live_mask()),
            static_cast<unsigned long long>(context.all_ports())));
  for (int event = 0; event < lx::kEvents; ++event) {
    if (model.counter(event) != 0) line(strf("counter %s %u", event_name(event), model.counter(event)));
  }
  for (int output = 0; output < ports; ++output) {
    const EgressBuffer& buffer = fabric.egress[output];
    if (buffer.occupancy == 0 && buffer.drain_rate > 0.0 && model.credit(output) > 0) continue;
    line(strf("output %d: credit %u, egress buffer %d of %d, drain rate %.2f", output, model.credit(output),
              buffer.occupancy, buffer.capacity, buffer.drain_rate));
  }
  if (!fabric.idle()) {
    line(strf("crossbar: cells sent for %zu data slots not yet resolved, oldest data slot %lld",
              fabric.pending_data_slots(), static_cast<long long>(fabric.oldest_pending())));
  }
  for (int port = 0; port < ports; ++port) {
    const LineCard& card = cards[port];
    if (card.acking() || !card.timed() || !card.send_requests) {
      line(strf("line card %d: %s%s%s", port, card.acking() ? "acknowledging a restart " : "",
                card.timed() ? "" : "without grant-link timing ", card.send_requests ? "" : "sending no requests"));
    }
    for (int output = 0; output < ports; ++output) {
      for (int cls = 0; cls < classes; ++cls) {
        const uint64_t cells = card.voq_cells(output, cls);
        const uint32_t count = model.voq_count(port, output, cls);
        if (cells == 0 && count == 0) continue;
        line(strf("VOQ %d->%d class %d: %llu cells at the line card, %llu reported, block counter %u", port, output,
                  cls, static_cast<unsigned long long>(cells),
                  static_cast<unsigned long long>(card.reported_cells(output, cls)), count));
      }
    }
    const auto& queue = card.multicast();
    for (size_t index = 0; index < queue.size(); ++index) {
      const MulticastCell& cell = queue[index];
      line(strf("multicast %d cell %zu (%s): waits for %016llx, class %d, announced in slot %lld, block queue %u, "
                "announced %d", port, index, index == 0 ? "front" : "queued",
                static_cast<unsigned long long>(cell.pending), cell.cls, static_cast<long long>(cell.sent_slot),
                model.mc_queue_size(port), card.next_announce()));
    }
  }
  for (const auto& entry : context.mc_origins) {
    const McOrigin& origin = entry.second;
    line(strf("multicast cell %llu: wants %016llx, delivered %016llx, pruned %016llx, lost %016llx",
              static_cast<unsigned long long>(entry.first), static_cast<unsigned long long>(origin.want),
              static_cast<unsigned long long>(origin.delivered), static_cast<unsigned long long>(origin.pruned),
              static_cast<unsigned long long>(origin.lost)));
  }
  if (lines > limit) printf("drain: %d more lines left out\n", lines - limit);
}

// ---- Figures ---------------------------------------------------------------------------

void Bench::open_window() {
  window_open_       = true;
  window_start_slot_ = full_slot_;
  window_offered_    = context.figures.uc_offered;
  window_delivered_  = context.figures.uc_delivered;
  context.figures.occupancy_sum     = 0.0;
  context.figures.occupancy_samples = 0;
  context.figures.egress_sum        = 0.0;
}

double Bench::window_slots() const { return static_cast<double>(full_slot_ - window_start_slot_); }

double Bench::window_offered() const {
  return static_cast<double>(context.figures.uc_offered - window_offered_) / (window_slots() * params.ports);
}

double Bench::window_accepted() const {
  return static_cast<double>(context.figures.uc_delivered - window_delivered_) / (window_slots() * params.ports);
}

// Random arrivals per output against the one cell that an output takes per data slot
void Bench::print_output_load() {
  const Figures& figures = context.figures;
  if (figures.traffic_slots == 0) return;
  const double slots = static_cast<double>(figures.traffic_slots);
  int busiest        = 0;
  for (int output = 0; output < params.ports; ++output) {
    const double load = figures.output_offered[output] / slots;
    if (load > 1.0) {
      printf("overload output %d offered %.3f cells per data slot, more than it can take\n", output, load);
    }
    if (figures.output_offered[output] > figures.output_offered[busiest]) busiest = output;
  }
  printf("figure output_load_max        %.3f cells per data slot (output %d, %llu slots of traffic)\n",
         figures.output_offered[busiest] / slots, busiest, static_cast<unsigned long long>(figures.traffic_slots));
}

void Bench::print_figures() {
  const Figures& figures = context.figures;
  printf("figure cycles                 %lld\n", static_cast<long long>(context.cycle));
  printf("figure slots_running          %lld\n", static_cast<long long>(full_slot_));
  printf("figure unicast_offered        %llu\n", static_cast<unsigned long long>(figures.uc_offered));
  printf("figure unicast_delivered      %llu\n", static_cast<unsigned long long>(figures.uc_delivered));
  if (figures.mc_delay_count) {
    printf("figure mc_cell_delay_mean     %.3f slots\n", figures.mc_delay_sum / figures.mc_delay_count);
  }
  if (figures.uc_lost_in_reset) {
    printf("figure unicast_lost_in_reset  %llu\n", static_cast<unsigned long long>(figures.uc_lost_in_reset));
  }
  if (window_open_ && window_slots() > 0) {
    printf("figure offered_load           %.4f\n", window_offered());
    printf("figure accepted_load          %.4f\n", window_accepted());
  }
  if (figures.occupancy_samples) {
    printf("figure voq_mean_per_input     %.3f\n", figures.occupancy_sum / figures.occupancy_samples);
  }
  printf("figure voq_max                %llu\n", static_cast<unsigned long long>(figures.voq_max));
  printf("figure input_backlog_max      %llu\n", static_cast<unsigned long long>(figures.input_max));
  if (figures.latency_count) {
    printf("figure request_grant_min      %lld matchings (launch %lld slots after the request)\n",
           static_cast<long long>(figures.latency_min), static_cast<long long>(figures.latency_min + 1));
    printf("figure request_grant_mean     %.3f matchings\n", figures.latency_sum / figures.latency_count);
    printf("figure request_grant_max      %lld matchings\n", static_cast<long long>(figures.latency_max));
  }
  if (figures.mc_offered) {
    printf("figure multicast_offered      %llu\n", static_cast<unsigned long long>(figures.mc_offered));
    printf("figure multicast_copies       %llu\n", static_cast<unsigned long long>(figures.mc_copies_delivered));
    printf("figure multicast_reannounced  %llu\n", static_cast<unsigned long long>(figures.mc_reannounced));
    printf("figure multicast_pruned       %llu\n", static_cast<unsigned long long>(figures.mc_copies_pruned));
    printf("figure multicast_in_order     %llu copies, %d inputs exempt\n",
           static_cast<unsigned long long>(context.mc_order_checked), popcount64(context.mc_order_exempt));
  }
  if (scoreboard.hol.cells) {
    printf("figure hol_cells              %llu\n", static_cast<unsigned long long>(scoreboard.hol.cells));
    printf("figure hol_latency_mean       %.3f slots, first HOL matching to the retiring one\n",
           scoreboard.hol.wait_sum / scoreboard.hol.cells + 1.0);
    printf("figure hol_wait_max           %lld matchings before the retiring one (input %d)\n",
           static_cast<long long>(scoreboard.hol.wait_max), scoreboard.hol.wait_max_port);
  }
  if (figures.grant_messages_lost) {
    printf("figure grant_messages_lost    %llu\n", static_cast<unsigned long long>(figures.grant_messages_lost));
  }
  printf("figure egress_max             %llu\n", static_cast<unsigned long long>(figures.egress_max));
  if (figures.occupancy_samples) {
    printf("figure egress_mean            %.3f cells per output\n", figures.egress_sum / figures.occupancy_samples);
  }
  if (context.speedup) {
    printf("figure speedup_matchings      %llu records\n", static_cast<unsigned long long>(scoreboard.speedup_records));
    printf("figure unicast_by_subslot     %llu in sub-slot 0, %llu in sub-slot 1\n",
           static_cast<unsigned long long>(scoreboard.subslot_uc_pairs[0]),
           static_cast<unsigned long long>(scoreboard.subslot_uc_pairs[1]));
    printf("figure voq_granted_twice      %llu\n", static_cast<unsigned long long>(scoreboard.double_voq_grants));
    printf("figure mc_in_subslot_1        %llu inputs, %llu outputs serving two, %llu moved by the merge\n",
           static_cast<unsigned long long>(scoreboard.mc_second_subslot),
           static_cast<unsigned long long>(scoreboard.outputs_with_two_mc),
           static_cast<unsigned long long>(scoreboard.mc_swapped));
  }
  if (context.planes() > 1) {
    uint64_t total = 0;
    for (int plane = 0; plane < context.planes(); ++plane) total += figures.plane_cells[plane];
    for (int plane = 0; plane < context.planes(); ++plane) {
      printf("figure plane_%d_cells          %llu (%.4f of all), %llu messages name it for matching 0\n", plane,
             static_cast<unsigned long long>(figures.plane_cells[plane]),
             total ? static_cast<double>(figures.plane_cells[plane]) / total : 0.0,
             static_cast<unsigned long long>(scoreboard.plane_messages[plane]));
    }
  }
  printf("figure matchings_checked      %llu\n", static_cast<unsigned long long>(scoreboard.matchings_checked));
  printf("figure apb_transfers          %llu\n", static_cast<unsigned long long>(apb_transfers));
  printf("figure timing_readbacks       %llu reads, %llu configuration words compared\n",
         static_cast<unsigned long long>(timing_readbacks), static_cast<unsigned long long>(readback_words));
  printf("digest %016llx\n", static_cast<unsigned long long>(digest));
}

}  // namespace lxtb
