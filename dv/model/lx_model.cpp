// =============================================================================
// lx_model.cpp : cycle loop, reset, timebase and sync
// =============================================================================

#include <cstdlib>
#include <stdexcept>

#include "lx_model_impl.h"

namespace lx {

namespace {

SlotConfig latched_config(const RegisterSet& registers, bool speedup) {
  SlotConfig config;
  config.enable     = registers.enable();
  config.in_enable  = registers.in_enable;
  config.out_enable = registers.out_enable;
  config.mc_j       = registers.mc_j();
  config.weight_a   = registers.weight_a();
  config.weight_f   = registers.weight_f();
  config.mc_slots   = registers.mc_slots();
  config.cfg_delay  = registers.cfg_delay();
  config.speedup    = speedup;
  config.plane_enable   = registers.plane_enable;
  config.tx_lane_enable = registers.tx_lane_enable;
  config.rx_lane_enable = registers.rx_lane_enable;
  return config;
}

const Params& checked(const Params& params) {
  if (params.ports < 2 || params.ports > kMaxPorts || params.classes < 1 ||
      params.classes > kMaxClasses || params.slot_cycles < 10 || params.slot_cycles > 16 ||
      (params.planes != 1 && params.planes != 2 && params.planes != 4)) {
    throw std::invalid_argument("lx::Model: parameters out of range");
  }
  return params;
}

}  // namespace

// ---- Reset ------------------------------------------------------------------
Model::Impl::Impl(const Params& p) : params(checked(p)), core(p, SlotConfig{}) {
  full_reset();
}

void Model::Impl::full_reset() {
  ports       = params.ports;
  slot_cycles = params.slot_cycles;

  reset_sync_first  = false;
  reset_sync_second = false;
  init_busy_cycles  = 0;
  apb_blocked       = true;
  sync_first = sync_second = sync_third = false;

  cycle_in_slot = 0;
  length        = slot_cycles;
  running       = false;
  first_slot    = false;
  slot          = 0;
  plan.clear();
  slew_remaining   = 0;
  slew_sign        = 0;
  slewing          = false;
  out_of_tolerance = 0;
  loss_count       = 0;
  pulse_in_slot    = false;
  sync_lost        = false;
  quiet_left       = 0;

  staging        = reset_registers();
  active         = staging;
  mode           = 0;
  commit_pending = false;
  int_status     = 0;
  int_enable     = 0;
  counters.fill(0);
  counters_cleared = 0;
  plane_counters.fill(0);
  plane_counters_cleared = 0;

  lanes.assign(ports, Lane{});
  current_updates.assign(ports, SlotUpdate{});
  next_updates.assign(ports, SlotUpdate{});

  for (auto& entry : raised) entry.fill(0);
  for (auto& entry : plane_raised) entry.fill(0);

  core        = SlotCore(params, latched_config(active, false));
  slot_record = MatchRecord{};
  active_offset.fill(0);
  lead_current  = 0;
  lead_previous = 0;
  rise_pending  = false;
  rise_slot     = 0;
  rise_lead     = 0;
  committed_now = false;

  grant_queue.assign(ports, {});
  for (auto& entry : config_ring) entry = ConfigEntry{};
  outputs = CycleOut{};
  for (int port = 0; port < ports; ++port) outputs.gnt[port] = kIdleWord;
}

void Model::Impl::leave_reset() {
  cycle_in_slot    = 0;
  length           = slot_cycles;
  init_busy_cycles = 2 * ports;
}

// ---- Event timing -------------------------------------------------------------
void Model::Impl::raise(int event, uint32_t count, uint64_t raised_in) {
  if (count) raised[(raised_in + 2) % kCountRing][event] += count;
}

// M(m) from the updates released at b(m) and the values latched there. Its slot-level events
// are raised in the cycles that the specification gives for each source.
void Model::Impl::evaluate_slot(uint64_t boundary) {
  slot_record             = core.step(current_updates);
  const SlotEvents& found = core.events();
  const uint64_t next     = boundary + length;
  raise(kRefreshDrop, found.refresh_drop, boundary + 1);
  for (size_t offset = 0; offset < found.voq_clamp_at.size(); ++offset) {
    raise(kVoqClamp, found.voq_clamp_at[offset], boundary + 2 + offset);
  }
  raise(kCreditDrop, found.credit_drop, next + 1);
  raise(kCreditClip, found.credit_clip, next + 1);
  raise(kAnnounceDrop, found.announce_drop, next + 1);

  // Cells carried per plane, raised in E = b(m) + S - 1, the first cycle in which the final
  // matching of M(m) is visible, whatever the length of slot m (section 21.7)
  const MatchRecord& record = slot_record;
  if (params.planes < 2 || !record.owns_slot) return;
  const uint64_t visible = boundary + slot_cycles - 1;
  for (int match = 0; match < (record.speedup ? 2 : 1); ++match) {
    if (!record.working[match]) continue;
    uint32_t cells = 0;
    for (int source : record.sub[match].out_source) cells += source >= 0;
    plane_raised[(visible + 2) % kCountRing][record.plane[match]] += cells;
  }
}

// ---- Configuration lead -------------------------------------------------------
// Lead of the word of data slot n + 1, latched at b(n). A rise committed at b(c), c >= 1, keeps
// the old lead through the word of its reserved data slot x0 and is latched at b(x0).
void Model::Impl::latch_lead(bool committed) {
  lead_previous  = lead_current;
  uint32_t value = active.cfg_lead(slot_cycles);

  // Speedup mode clamps the lead to H - 2 before the rise check, so rises compare acting leads.
  // Planes have no sub-slots, so the clamp applies with one plane only.
  if (speedup() && params.planes == 1) value = std::min<uint32_t>(value, slot_cycles / 2 - 2);
  if (rise_pending) {
    if (slot == rise_slot) {
      lead_current = rise_lead;
      rise_pending = false;
    }
    return;
  }
  if (committed && !first_slot && value > lead_current) {
    core.reserve_data_slot();
    rise_pending = true;
    rise_lead    = value;
    return;
  }
  lead_current = value;
}

// ---- One cycle --------------------------------------------------------------
void Model::Impl::step(const CycleIn& in, CycleOut& out) {
  // asynchronous reset and its synchronized release
  if (!in.rst_n) {
    full_reset();
    out = outputs;
    ++cycle;
    return;
  }
  if (!reset_sync_second) {
    out               = outputs;
    reset_sync_second = reset_sync_first;
    reset_sync_first  = true;
    if (reset_sync_second) leave_reset();
    ++cycle;
    return;
  }

  out           = outputs;
  bool irq_next = (int_status & int_enable) != 0;
  bool busy_now = init_busy_cycles > 0;

  // Lane and sync events of this cycle are raised in the next one
  std::array<uint32_t, kEvents> events{};

  // sync capture
  bool seen   = sync_second && !sync_third;
  sync_third  = sync_second;
  sync_second = sync_first;
  sync_first  = in.sync_pin;

  bool last  = cycle_in_slot + 1 == length;
  bool align = false;
  if (!running && active.enable() && seen) {
    align = true;
    last  = true;
  }

  // Decisions made here for the next boundary use the registers active at it, a commit that
  // takes effect there included.
  const bool commit_now          = commit_pending && last && !rise_pending;
  const RegisterSet& at_boundary = commit_now ? staging : active;

  if (running) {
    // sync loss: slots that end without a seen pulse
    if (seen) {
      sync_lost     = false;
      pulse_in_slot = true;
    }
    if (last) {
      if (pulse_in_slot) {
        loss_count = 0;
      } else {
        if (loss_count < 0xFFFF) ++loss_count;
        if (!sync_lost && loss_count >= at_boundary.loss()) {
          sync_lost = true;
          ++events[kSyncLoss];
        }
      }
      pulse_in_slot = false;
    }

    // phase measurement, with the values of the slot in which the pulse is seen
    if (seen && !slewing) {
      int phase = static_cast<int>((cycle_in_slot + 1) % length);
      int error = 2 * phase < static_cast<int>(length) ? phase : phase - static_cast<int>(length);
      if (static_cast<uint32_t>(std::abs(error)) <= active.tolerance()) {
        out_of_tolerance = 0;
      } else if (++out_of_tolerance >= active.confirm()) {
        slew_remaining   = static_cast<uint32_t>(std::abs(error));
        slew_sign        = error > 0 ? 1 : -1;
        out_of_tolerance = 0;
        slewing          = true;
        ++events[kResync];
      }
    }
  }

  // control lanes
  if (running) {
    for (int port = 0; port < ports; ++port) lane_cycle(port, in.ctl[port], last, events);
  }

  // commit at the boundary, unless a CFG_LEAD rise is pending there
  committed_now = false;
  if (commit_now) {
    active         = staging;
    commit_pending = false;
    committed_now  = true;
  }

  // register write
  if (in.apb_write) write(in.apb_addr & 0xFFFu, in.apb_wdata, in.apb_strb);

  // counters and interrupt status
  for (int event = 0; event < kEvents; ++event) raise(event, events[event], cycle + 1);
  std::array<uint32_t, kEvents>& counts = raised[cycle % kCountRing];
  for (int event = 0; event < kEvents; ++event) {
    if (!counts[event]) continue;
    uint64_t sum    = static_cast<uint64_t>(counters[event]) + counts[event];
    counters[event] = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(sum);
    int_status |= 1u << event;
  }
  counts.fill(0);
  for (int event = 0; event < kEvents; ++event) {
    if ((counters_cleared >> event) & 1) counters[event] = 0;
  }
  counters_cleared = 0;
  std::array<uint32_t, kMaxPlanes>& plane_counts = plane_raised[cycle % kCountRing];
  for (int plane = 0; plane < kMaxPlanes; ++plane) {
    uint64_t sum          = static_cast<uint64_t>(plane_counters[plane]) + plane_counts[plane];
    plane_counters[plane] = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(sum);
    if ((plane_counters_cleared >> plane) & 1) plane_counters[plane] = 0;
  }
  plane_counts.fill(0);
  plane_counters_cleared = 0;

  // slot boundary
  if (last) {
    bool was_running = running;
    if (align) {
      running    = true;
      first_slot = true;
      slot       = 0;
      plan.assign(kLengthPlan + 1, slot_cycles);
      out_of_tolerance = 0;
      loss_count       = 0;
      pulse_in_slot    = false;
      quiet_left       = active.quiet_slots();
    } else if (running) {
      first_slot = false;
      slot       = (slot + 1) & 0xFFFFu;
      if (quiet_left > 0) --quiet_left;
      plan.pop_front();
      uint32_t planned = slot_cycles;
      if (slew_remaining > 0) {
        planned = static_cast<uint32_t>(slot_cycles + slew_sign);
        --slew_remaining;
      }
      plan.push_back(planned);
      if (slewing && slew_remaining == 0) {
        bool nominal = true;
        for (uint32_t entry : plan)
          nominal = nominal && entry == static_cast<uint32_t>(slot_cycles);
        if (nominal) slewing = false;
      }
    }
    length        = running ? plan.front() : slot_cycles;
    cycle_in_slot = 0;

    // active launch offsets, at b(m + 1) only
    uint32_t offset_step = static_cast<uint32_t>(slot_cycles - 1 - kGntWords);
    for (int port = 0; was_running && port < ports; ++port) {
      uint32_t target = active.offset(port, slot_cycles);
      if (target >= active_offset[port]) {
        active_offset[port] = target;
      } else {
        active_offset[port] =
            std::max(target, active_offset[port] - std::min(offset_step, active_offset[port]));
      }
    }

    // matching of the slot that ends here
    if (was_running) {
      send_grants(slot_record, cycle + 1);
      store_config(slot_record);
      current_updates.swap(next_updates);
      if (record_matchings) matchings.push_back(std::move(slot_record));
    }

    // values latched at the new boundary, then the matching of its slot
    if (running) {
      core.configure(latched_config(active, speedup()));
      latch_lead(committed_now);
      evaluate_slot(cycle + 1);
      if (slot_record.reserves_slot) rise_slot = slot_record.reserved_last;
    }
  } else {
    ++cycle_in_slot;
  }

  // registered outputs of the next cycle
  ++cycle;
  outputs.irq = irq_next;
  outputs.plane_valid.fill(false);
  if (running && params.planes >= 2) {
    if (cycle_in_slot == 0 && !first_slot && lead_previous == 0) launch_plane_words(slot);
    if (cycle_in_slot > 0 && lead_current > 0 && cycle_in_slot == length - lead_current) {
      launch_plane_words((slot + 1) & 0xFFFFu);
    }
  } else if (running) {
    if (cycle_in_slot == 0 && !first_slot && lead_previous == 0) launch_config(slot, 0);
    if (speedup() && !first_slot &&
        cycle_in_slot == static_cast<uint32_t>(slot_cycles / 2) - lead_previous) {
      launch_config(slot, 1);
    }
    if (cycle_in_slot > 0 && lead_current > 0 && cycle_in_slot == length - lead_current) {
      launch_config((slot + 1) & 0xFFFFu, 0);
    }
  }
  outputs.select     = outputs.plane_select[0];
  outputs.parity     = outputs.plane_parity[0];
  outputs.xcfg_valid = outputs.plane_valid[0];
  drive_grant_words();
  if (init_busy_cycles > 0) --init_busy_cycles;
  apb_blocked = busy_now;
}

// ---- Public wrapper ---------------------------------------------------------
Model::Model(const Params& params) : impl_(new Impl(params)) {}

Model::~Model() = default;

Model::Model(const Model& other) : impl_(new Impl(*other.impl_)) {}

Model& Model::operator=(const Model& other) {
  if (this != &other) *impl_ = *other.impl_;
  return *this;
}

void Model::step(const CycleIn& in, CycleOut& out) {
  impl_->step(in, out);
}

bool Model::pready(uint16_t addr, bool write) const {
  const Impl& state = *impl_;
  if (!state.reset_sync_second || state.init_busy_cycles > 0 || state.apb_blocked) return false;
  uint32_t word = addr & 0xFFCu;
  const bool staged = Impl::staged_address(word, state.ports, state.params.planes);
  if (write && state.commit_pending && (staged || word == 0x00C)) {
    return false;
  }
  return true;
}

bool Model::pslverr(uint16_t addr, bool /*write*/) const {
  return !impl_->mapped(addr & 0xFFFu);
}

uint32_t Model::read(uint16_t addr) const {
  return impl_->read(addr & 0xFFFu);
}

std::vector<MatchRecord> Model::take_matchings() {
  std::vector<MatchRecord> taken;
  taken.swap(impl_->matchings);
  return taken;
}

bool Model::running() const {
  return impl_->running;
}

uint32_t Model::slot() const {
  return impl_->running ? impl_->slot : 0;
}

uint32_t Model::counter(int event) const {
  return event >= 0 && event < kEvents ? impl_->counters[event] : 0;
}

uint32_t Model::plane_grants(int plane) const {
  return plane >= 0 && plane < impl_->params.planes ? impl_->plane_counters[plane] : 0;
}

uint32_t Model::voq_count(int input, int output, int cls) const {
  return impl_->core.voq_count(input, output, cls);
}

uint32_t Model::credit(int output) const {
  return impl_->core.credit(output);
}

const Params& Model::params() const {
  return impl_->params;
}

bool Model::in_reset() const {
  return !impl_->reset_sync_second;
}

bool Model::init_busy() const {
  return impl_->init_busy_cycles > 0;
}

uint32_t Model::cycle_in_slot() const {
  return impl_->cycle_in_slot;
}

uint32_t Model::slot_length() const {
  return impl_->length;
}

uint32_t Model::planned_length(int ahead) const {
  const Impl& state = *impl_;
  if (!state.running || ahead < 0 || static_cast<size_t>(ahead) >= state.plan.size()) {
    return static_cast<uint32_t>(state.slot_cycles);
  }
  return state.plan[static_cast<size_t>(ahead)];
}

bool Model::commit_pending() const {
  return impl_->commit_pending;
}

bool Model::lead_rise_pending() const {
  return impl_->rise_pending;
}

uint32_t Model::active_lead() const {
  return impl_->lead_current;
}

uint64_t Model::cycle_count() const {
  return impl_->cycle;
}

uint64_t Model::live_mask() const {
  return impl_->core.live_mask();
}

uint32_t Model::int_status() const {
  return impl_->int_status;
}

uint32_t Model::mc_queue_size(int input) const {
  return impl_->core.mc_queue_size(input);
}

uint32_t Model::lane_phase(int port) const {
  return impl_->read(0x200 + 4 * port);
}

bool Model::speedup() const {
  return impl_->speedup();
}

void Model::set_record_matchings(bool record) {
  impl_->record_matchings = record;
}

}  // namespace lx
