// =============================================================================
// lx_bench.h : cycle loop tying DUT, model, line cards and checks
// =============================================================================

#ifndef LX_BENCH_H
#define LX_BENCH_H

#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "lx_apb.h"
#include "lx_context.h"
#include "lx_dut.h"
#include "lx_fabric.h"
#include "lx_line_card.h"
#include "lx_tb_links.h"
#include "lx_model.h"
#include "lx_scoreboard.h"
#include "lx_timing_card.h"

namespace lxtb {

// ---- Register map ------------------------------------------------------------------

enum Register : uint16_t {
  kRegId           = 0x000,
  kRegBuild        = 0x004,
  kRegCtrl         = 0x008,
  kRegCommit       = 0x00C,
  kRegStatus       = 0x010,
  kRegSlot         = 0x014,
  kRegSyncCtrl     = 0x018,
  kRegTiming       = 0x01C,
  kRegMcCtrl       = 0x020,
  kRegRestartCtrl  = 0x024,
  kRegMode         = 0x028,
  kRegInEnableLo   = 0x030,
  kRegInEnableHi   = 0x034,
  kRegOutEnableLo  = 0x038,
  kRegOutEnableHi  = 0x03C,
  kRegPlaneEnable  = 0x02C,
  kRegIntStatus    = 0x040,
  kRegIntEnable    = 0x044,
  kRegCounterBase  = 0x080,
  kRegOffsetBase   = 0x100,
  kRegPhaseBase    = 0x200,
  kRegPlaneGrants  = 0x0C0,
  kRegTxLaneBase   = 0x300,
  kRegRxLaneBase   = 0x340,
};

constexpr int kBuildPlanesShift = 25;

enum StatusBit : uint32_t {
  kStatusCommitPending = 1u << 0,
  kStatusRunning       = 1u << 1,
  kStatusWaitSync      = 1u << 2,
  kStatusSyncLost      = 1u << 3,
  kStatusSlewing       = 1u << 4,
  kStatusInitBusy      = 1u << 5,
};

constexpr uint32_t kIdValue = 0x4C580100u;

constexpr uint32_t kModeSpeedup           = 1u << 0;
constexpr uint32_t kBuildSpeedupAvailable = 1u << 24;

inline uint32_t timing_value(int delay, int lead) { return uint32_t(delay & 7) | (uint32_t(lead & 0xF) << 8); }
inline uint32_t mc_ctrl_value(int j, int weight_a, int weight_f, int mc_slots) {
  return uint32_t(j & 0x7F) | (uint32_t(weight_a & 0xF) << 8) | (uint32_t(weight_f & 0xF) << 12) |
         (uint32_t(mc_slots & 0x1F) << 16);
}
inline uint32_t sync_ctrl_value(int tolerance, int confirm, int loss) {
  return uint32_t(tolerance & 3) | (uint32_t(confirm & 0xF) << 8) | (uint32_t(loss & 0xFF) << 16);
}

const char* event_name(int event);

// ---- Bring-up settings ---------------------------------------------------------------

struct Setup {
  int reset_cycles     = 4;
  int cfg_delay        = 2;
  int cfg_lead         = 0;
  int mc_j             = 8;
  int weight_a         = 15;
  int weight_f         = 1;
  int mc_slots         = 8;
  int sync_tolerance   = 1;
  int sync_confirm     = 3;
  int sync_loss        = 16;
  uint64_t in_enable   = ~0ull;
  uint64_t out_enable  = ~0ull;
  std::vector<int> launch_offset;  // per port, empty for all 0
  int sync_period_slots = 1;
  int sync_width       = 2;        // cycles high of every regular pulse
  int64_t sync_first   = 7;        // cycles after programming of the first pulse
  int egress_capacity  = 32;
  double egress_drain  = 1.0;
  bool speedup         = false;    // MODE.SPEEDUP written before the start
  bool mode_write      = false;    // MODE written with 'speedup' and read back once running
};

// ---- Bench ---------------------------------------------------------------------------------

class Bench {
 public:
  Bench(const lx::Params& params, std::unique_ptr<Dut> dut, uint64_t seed);

  // Cycle loop
  void cycle();
  bool run_cycles(int64_t cycles);
  bool run_slots(int64_t slots);
  bool run_until(const std::function<bool()>& done, int64_t max_cycles, const std::string& what);
  bool ok() const { return !context.failed; }

  // Registers
  uint32_t read(uint16_t addr);
  bool write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  bool commit();
  uint32_t read_counter(int event) { return read(uint16_t(kRegCounterBase + 4 * event)); }
  bool clear_counter(int event) { return write(uint16_t(kRegCounterBase + 4 * event), 0); }
  bool write_enables(uint16_t low, uint64_t mask);
  // Plane and lane enables written and committed; the bench notes the boundary b(c) at which
  // they take effect, from which the checks apply them to M(c) on.
  bool set_lanes(const LaneEnables& lanes);
  bool lanes_pending() const { return lanes_pending_; }
  bool speedup_available() const { return params.slot_cycles >= 12; }
  uint32_t build_value() const;
  const ApbTransfer& last_transfer() const { return last_transfer_; }

  // Phases of a test
  bool bring_up(const Setup& setup);
  void assert_reset(int cycles);
  bool wait_live(int64_t max_slots);
  bool drain(int64_t max_slots);
  bool expect_zero_counters(uint32_t events, const std::string& when);
  void start_sync(int period_slots, int64_t first_delay);

  // Measurement window
  void open_window();
  double window_slots() const;
  double window_offered() const;
  double window_accepted() const;
  int64_t slot() const { return full_slot_; }
  void print_figures();
  void print_output_load();

  lx::Params params;
  Context context;
  std::unique_ptr<Dut> dut;
  lx::Model model;
  Fabric fabric;
  Scoreboard scoreboard;
  TimingCard timing;
  ApbMaster apb;
  std::vector<PcsLink> links;
  std::vector<LineCard> cards;

  std::function<void(const lx::MatchRecord&)> on_record;
  std::function<void(int64_t)> on_sync_seen;  // cycle in which a regular pulse is seen
  std::vector<int64_t> pulse_boundaries;      // nearest boundary of each seen regular pulse

  bool rst_n = false;
  uint64_t digest = 1469598103934665603ull;
  uint64_t apb_transfers = 0;
  bool irq = false;  // irq_o in the latest cycle
  uint64_t irq_rises = 0;
  uint64_t config_back_to_back = 0;  // configuration words launched in consecutive cycles
  int64_t readback_every = 16;       // slots between reads of TIMING under traffic, 0 for none
  uint64_t timing_readbacks = 0;
  uint64_t readback_words = 0;       // configuration words compared with a TIMING read

  // Fibers of each port in cycles, grant link and control link, or one grant fiber for every
  // port. The fabric waits for the longest grant fiber before it resolves a data slot.
  void set_fibers(const std::vector<int64_t>& grant, const std::vector<int64_t>& control);
  void set_grant_delay(int64_t cycles) { set_fibers(std::vector<int64_t>(params.ports, cycles), {}); }

 private:
  void account_slot();
  void report_outstanding();
  void reset_readback();
  void readback_tick();
  void note_timing(const ApbTransfer& transfer);
  void check_word_leads(bool all);

  bool lanes_pending_          = false;
  LaneEnables pending_lanes_;
  int64_t lanes_commit_cycle_  = 0;

  int64_t full_slot_          = 0;   // slot number without wrap while running
  uint32_t last_slot16_       = 0;
  bool window_open_           = false;
  int64_t window_start_slot_  = 0;
  uint64_t window_offered_    = 0;
  uint64_t window_delivered_  = 0;
  size_t rises_seen_          = 0;
  int64_t last_config_cycle_  = -2;
  std::vector<std::deque<uint32_t>> grant_fiber_;    // grant words on their way to each line card
  std::vector<std::deque<uint32_t>> control_fiber_;  // request words on their way to the block
  uint32_t read_data_         = 0;   // register contents in the latest read access cycle
  ApbTransfer last_transfer_;

  // Staged TIMING as written, and the lead that the words must use from data slot lead_first_
  // to lead_last_
  uint32_t staged_timing_     = 0;
  int64_t timing_commit_slot_ = 0;   // slot of the commit write that took it, -1 until one
  int64_t next_readback_      = 0;
  int lead_expected_          = -1;
  int64_t lead_first_         = 0;
  int64_t lead_last_          = 0;
  int64_t lead_read_slot_     = 0;
  int64_t lead_checked_       = 0;   // data slot of the last word looked at
  int64_t lead_counted_       = 0;   // data slot of the last word counted in readback_words
};

}  // namespace lxtb

#endif  // LX_BENCH_H
