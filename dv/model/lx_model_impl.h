// =============================================================================
// lx_model_impl.h : internal state of the reference model
// =============================================================================

#ifndef LX_MODEL_IMPL_H
#define LX_MODEL_IMPL_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "lx_model.h"

namespace lx {

// ---- Constants --------------------------------------------------------------
constexpr int kMaxClasses    = 4;
constexpr int kReqWords      = 6;
constexpr int kGntWords      = 8;
constexpr int kHistorySlots  = 16;
constexpr int kMcQueueDepth  = 4;
constexpr uint32_t kVoqMax   = 4095;
constexpr uint32_t kAgeMax   = 1023;
constexpr uint32_t kIdleWord = 0x07070707u;
constexpr uint32_t kReqStart = 0xFB5Au;
constexpr uint32_t kGntStart = 0xFB5Cu;
constexpr uint32_t kMcJMax   = 64;
constexpr uint32_t kMcPeriod = 16;
constexpr int kLengthPlan    = 8;
constexpr int kLaunchLatency = 2;
constexpr int kSyncLatency   = 2;
constexpr int kSubSlots      = 2;
constexpr int kSpeedupCycles = 12;  // shortest slot with speedup mode

inline uint64_t port_mask(int ports) {
  return ports >= 64 ? ~0ull : ((1ull << ports) - 1);
}

inline int popcount64(uint64_t value) {
  return __builtin_popcountll(value);
}

// First set bit of 'mask' in the order start, start + 1, ... (mask holds ports below 'ports').
inline int first_from(uint64_t mask, int start) {
  if (mask == 0) return -1;
  uint64_t upper = start >= 64 ? 0 : (mask >> start) << start;
  if (upper) return __builtin_ctzll(upper);
  return __builtin_ctzll(mask);
}

// ---- Slot-level core state --------------------------------------------------
struct McCell {
  uint64_t bitmap = 0;
  uint8_t cls     = 0;
  uint8_t seq     = 0;
};

struct SlotCore::Impl {
  Params params;
  SlotConfig config;
  int ports         = 64;
  int classes       = 4;
  int uc_iterations = 4;

  uint32_t slot = 0;  // m of the next matching

  // VOQ counters [input][output][class], nonzero and two-or-more rows [input][class]
  std::vector<uint16_t> voq;
  std::vector<std::array<uint64_t, kMaxClasses>> nonzero, two_or_more;

  // final unicast grants of M(m - 1) and of the last 16 matchings, per sub-slot
  std::array<std::vector<int>, kSubSlots> last_uc_port, last_uc_class;
  struct UcHistory {
    bool valid    = false;
    uint32_t slot = 0;
    std::array<std::vector<int8_t>, kSubSlots> port, cls;
  };
  std::array<UcHistory, kHistorySlots> uc_history;

  // credits and data-slot history
  std::vector<uint32_t> credit;
  struct DataSlotHistory {
    bool valid    = false;
    uint32_t slot = 0;
    std::array<uint64_t, kSubSlots> granted{};  // outputs granted in each sub-slot
  };
  std::array<DataSlotHistory, kHistorySlots> ds_history;
  bool have_owned       = false;
  uint32_t highest_data = 0;  // H of the credit rule, owned data slots only

  // data slots owned or reserved, for the ownership rule
  bool have_claimed        = false;
  uint32_t highest_claimed = 0;
  bool reserve_next        = false;
  uint32_t reserved        = 0;

  // ports and echo
  uint64_t live = 0;
  std::vector<uint8_t> echo_seq;

  // multicast input blocks
  struct McInput {
    std::deque<McCell> queue;
    uint64_t residue     = 0;
    uint32_t age         = 0;
    uint8_t expected_seq = 0;
  };
  std::vector<McInput> mc;

  // pointers, one grant and accept set per sub-slot
  uint32_t rp          = 0;
  uint32_t accumulator = 0;
  bool mc_first_held   = false;  // decision of the latest accumulator step, P >= 2
  using PointerSet = std::vector<std::array<uint8_t, kMaxClasses>>;
  std::array<PointerSet, kSubSlots> grant_pointer;   // [output][class]
  std::array<PointerSet, kSubSlots> accept_pointer;  // [input][class]

  SlotEvents events;

  void reset();
  void set_count(int input, int output, int cls, uint32_t value);
  uint32_t count(int input, int output, int cls) const {
    return voq[(static_cast<size_t>(input) * kMaxPorts + output) * kMaxClasses + cls];
  }
  MatchRecord step(const std::vector<SlotUpdate>& updates);

  void apply_voq_updates(const std::vector<SlotUpdate>& updates);
  void unicast_match(const std::vector<std::array<uint64_t, kMaxClasses>>& rows, uint64_t in_mask,
                     uint64_t out_mask, int iterations, int pointer_set, std::vector<int>& port,
                     std::vector<int>& cls, std::vector<bool>& first) const;
  void merge_speedup(MatchRecord& record, const SubSlotGrant& selection) const;
  void merge_planes(MatchRecord& record, const SubSlotGrant& selection) const;
};

// ---- Register file ----------------------------------------------------------
struct RegisterSet {
  uint32_t ctrl         = 0;
  uint32_t sync_ctrl    = 0;
  uint32_t timing       = 0;
  uint32_t mc_ctrl      = 0;
  uint32_t restart_ctrl = 0;
  uint64_t in_enable    = 0;
  uint64_t out_enable   = 0;
  std::array<uint8_t, kMaxPorts> launch_offset{};
  uint32_t plane_enable = 0;
  std::array<uint64_t, kMaxPlanes> tx_lane_enable{};
  std::array<uint64_t, kMaxPlanes> rx_lane_enable{};

  bool enable() const { return ctrl & 1; }
  uint32_t tolerance() const { return sync_ctrl & 0x3; }
  uint32_t confirm() const { return std::max<uint32_t>((sync_ctrl >> 8) & 0xF, 1); }
  uint32_t loss() const { return std::max<uint32_t>((sync_ctrl >> 16) & 0xFF, 1); }
  uint32_t cfg_delay() const { return std::max<uint32_t>(timing & 0x7, 1); }
  uint32_t cfg_lead(int slot_cycles) const {
    return std::min<uint32_t>((timing >> 8) & 0xF, slot_cycles - 2);
  }
  uint32_t mc_j() const { return std::min<uint32_t>(mc_ctrl & 0x7F, kMcJMax); }
  uint32_t weight_a() const { return (mc_ctrl >> 8) & 0xF; }
  uint32_t weight_f() const { return (mc_ctrl >> 12) & 0xF; }
  uint32_t mc_slots() const { return std::min<uint32_t>((mc_ctrl >> 16) & 0x1F, kMcPeriod); }
  uint32_t quiet_slots() const { return restart_ctrl & 0xFF; }
  uint32_t offset(int port, int slot_cycles) const {
    return std::min<uint32_t>(launch_offset[port], 2 * slot_cycles);
  }
};

// ---- Control lane -----------------------------------------------------------
struct Lane {
  int position = 0;  // words of the message received so far, 0 when idle
  std::array<uint32_t, kReqWords> words{};
  uint16_t crc = 0;

  bool pending = false;  // message completed in the previous cycle
  std::array<uint32_t, kReqWords> pending_words{};
  bool pending_crc_good = false;
  bool pending_quiet    = false;
  uint8_t pending_phase = 0;

  std::array<SlotUpdate, 2> buffer;
  int occupancy = 0;

  bool awaiting_restart = true;
  uint8_t expected_seq  = 0;
  uint8_t phase         = 0;
  bool phase_valid      = false;
};

struct GrantMessage {
  uint64_t start = 0;
  std::array<uint32_t, kGntWords> words{};
};

// With P >= 2 word k is the word of matching k, launched on plane[k].
struct ConfigEntry {
  bool valid         = false;
  uint32_t data_slot = 0;
  std::array<std::array<int8_t, kMaxPorts>, kSubSlots> source{};  // [word][output]
  std::array<int, kSubSlots> plane{};
};

// ---- Cycle-level model state ------------------------------------------------
struct Model::Impl {
  Params params;
  int ports       = 64;
  int slot_cycles = 12;

  // reset release
  bool reset_sync_first     = false;
  bool reset_sync_second    = false;
  uint32_t init_busy_cycles = 0;
  bool apb_blocked          = true;  // in reset or clearing in the previous cycle
  uint64_t cycle            = 0;

  // sync capture
  bool sync_first = false, sync_second = false, sync_third = false;

  // timebase
  uint32_t cycle_in_slot = 0;
  uint32_t length        = 12;
  bool running           = false;
  bool first_slot        = false;  // current slot is slot 0 of the run
  uint32_t slot          = 0;
  std::deque<uint32_t> plan;  // lengths of the current slot and the next eight
  uint32_t slew_remaining   = 0;
  int slew_sign             = 0;
  bool slewing              = false;
  uint32_t out_of_tolerance = 0;
  uint32_t loss_count       = 0;
  bool     pulse_in_slot    = false;
  bool sync_lost            = false;
  uint32_t quiet_left       = 0;  // quiet slots of the run from the current one on

  // registers; MODE is not staged
  RegisterSet staging, active;
  uint32_t mode = 0;
  bool commit_pending = false;
  uint32_t int_status = 0;
  uint32_t int_enable = 0;
  std::array<uint32_t, kEvents> counters{};
  uint32_t counters_cleared = 0;  // counters written in the current cycle
  std::array<uint32_t, kMaxPlanes> plane_counters{};
  uint32_t plane_counters_cleared = 0;

  // lanes and updates
  std::vector<Lane> lanes;
  std::vector<SlotUpdate> current_updates, next_updates;

  // Counts wait here from the cycle E in which they are raised until the step of E + 2, which
  // adds them, so that they are seen from E + 3.
  static constexpr int kCountRing = 32;
  std::array<std::array<uint32_t, kEvents>, kCountRing> raised{};
  std::array<std::array<uint32_t, kMaxPlanes>, kCountRing> plane_raised{};

  // slot core and values latched at boundaries; M(m) is evaluated at b(m) and sent at b(m + 1)
  SlotCore core;
  MatchRecord slot_record;
  std::array<uint32_t, kMaxPorts> active_offset{};
  uint32_t lead_current  = 0;
  uint32_t lead_previous = 0;

  // CFG_LEAD rise waiting for its reserved data slot
  bool rise_pending  = false;
  uint32_t rise_slot = 0;
  uint32_t rise_lead = 0;
  bool committed_now = false;  // a commit takes effect at the boundary that follows

  // output side
  std::vector<std::deque<GrantMessage>> grant_queue;
  std::array<ConfigEntry, 32> config_ring;
  CycleOut outputs;

  bool record_matchings = true;
  std::vector<MatchRecord> matchings;

  explicit Impl(const Params& p);
  void full_reset();
  void leave_reset();
  void step(const CycleIn& in, CycleOut& out);
  void raise(int event, uint32_t count, uint64_t raised_in);
  void evaluate_slot(uint64_t boundary);
  void latch_lead(bool committed);
  bool speedup() const { return (mode & 1) != 0; }
  int turn_slots() const { return params.planes / (speedup() ? 2 : 1); }  // T with P >= 2

  // lx_links.cpp
  void lane_cycle(int port, uint32_t word, bool last, std::array<uint32_t, kEvents>& events);
  void lane_place(Lane& lane, std::array<uint32_t, kEvents>& events);
  void send_grants(const MatchRecord& record, uint64_t boundary_cycle);
  void store_config(const MatchRecord& record);
  void launch_config(uint32_t data_slot, int word);
  void launch_plane_words(uint32_t data_slot);
  void write_word(int plane, const std::array<int8_t, kMaxPorts>* source);
  void drive_grant_words();

  // lx_regs.cpp
  static bool staged_address(uint32_t address, int ports, int planes);
  bool mapped(uint32_t address) const;
  uint32_t read(uint32_t address) const;
  void write(uint32_t address, uint32_t data, uint8_t strobe);
  RegisterSet reset_registers() const;
};

}  // namespace lx

#endif  // LX_MODEL_IMPL_H
