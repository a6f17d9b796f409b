// =============================================================================
// lx_regs.cpp : register file, staging and APB responses
// =============================================================================

#include "lx_model_impl.h"

namespace lx {

// ---- Addresses --------------------------------------------------------------
namespace {

constexpr uint32_t kRegId          = 0x000;
constexpr uint32_t kRegBuild       = 0x004;
constexpr uint32_t kRegCtrl        = 0x008;
constexpr uint32_t kRegCommit      = 0x00C;
constexpr uint32_t kRegStatus      = 0x010;
constexpr uint32_t kRegSlot        = 0x014;
constexpr uint32_t kRegSyncCtrl    = 0x018;
constexpr uint32_t kRegTiming      = 0x01C;
constexpr uint32_t kRegMcCtrl      = 0x020;
constexpr uint32_t kRegRestartCtrl = 0x024;
constexpr uint32_t kRegMode        = 0x028;
constexpr uint32_t kRegPlaneEnable = 0x02C;
constexpr uint32_t kRegInEnableLo  = 0x030;
constexpr uint32_t kRegInEnableHi  = 0x034;
constexpr uint32_t kRegOutEnableLo = 0x038;
constexpr uint32_t kRegOutEnableHi = 0x03C;
constexpr uint32_t kRegIntStatus   = 0x040;
constexpr uint32_t kRegIntEnable   = 0x044;
constexpr uint32_t kRegCounter     = 0x080;
constexpr uint32_t kRegPlaneGrants = 0x0C0;
constexpr uint32_t kRegOffset      = 0x100;
constexpr uint32_t kRegPhase       = 0x200;
constexpr uint32_t kRegTxLane      = 0x300;
constexpr uint32_t kRegRxLane      = 0x340;

constexpr uint32_t kIdValue      = 0x4C580100;
constexpr uint32_t kSyncCtrlMask = 0x00FF0F03;
constexpr uint32_t kTimingMask   = 0x00000F07;
constexpr uint32_t kMcCtrlMask   = 0x001FFF7F;
constexpr uint32_t kRestartMask  = 0x000000FF;
constexpr uint32_t kEventMask    = (1u << kEvents) - 1u;
constexpr uint32_t kOffsetMask   = 0x0000003F;
constexpr uint32_t kModeMask     = 0x00000001;
constexpr int kBuildSpeedupBit   = 24;
constexpr int kBuildPlanesLsb    = 25;

inline uint32_t word_address(uint32_t address) {
  return address & 0xFFC;
}

// Lane enable word of plane p: 0x300 + 8·p for ports 31:0, + 4 for ports 63:32
inline bool lane_address(uint32_t word, uint32_t base, int planes) {
  return planes >= 2 && word >= base && word < base + 8u * static_cast<uint32_t>(planes);
}

inline uint32_t plane_log2(int planes) {
  return planes >= 4 ? 2 : (planes >= 2 ? 1 : 0);
}

inline uint32_t strobe_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte) {
    if ((strobe >> byte) & 1) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

}  // namespace

// ---- Decode -----------------------------------------------------------------
bool Model::Impl::staged_address(uint32_t address, int ports, int planes) {
  uint32_t word = word_address(address);
  if (planes >= 2 && word == kRegPlaneEnable) return true;
  if (lane_address(word, kRegTxLane, planes) || lane_address(word, kRegRxLane, planes)) return true;
  switch (word) {
    case kRegCtrl:
    case kRegSyncCtrl:
    case kRegTiming:
    case kRegMcCtrl:
    case kRegRestartCtrl:
    case kRegInEnableLo:
    case kRegInEnableHi:
    case kRegOutEnableLo:
    case kRegOutEnableHi:
      return true;
    default:
      break;
  }
  return word >= kRegOffset && word < kRegOffset + 4u * static_cast<uint32_t>(ports);
}

bool Model::Impl::mapped(uint32_t address) const {
  uint32_t word = word_address(address);
  if (word <= kRegMode) return true;
  const int planes = params.planes;
  if (planes >= 2 && word == kRegPlaneEnable) return true;
  if (planes >= 2 && word >= kRegPlaneGrants && word < kRegPlaneGrants + 4u * planes) return true;
  if (lane_address(word, kRegTxLane, planes) || lane_address(word, kRegRxLane, planes)) return true;
  if (word >= kRegInEnableLo && word <= kRegIntEnable) return true;
  if (word >= kRegCounter && word < kRegCounter + 4u * kEvents) return true;
  if (word >= kRegOffset && word < kRegOffset + 4u * static_cast<uint32_t>(ports)) return true;
  if (word >= kRegPhase && word < kRegPhase + 4u * static_cast<uint32_t>(ports)) return true;
  return false;
}

RegisterSet Model::Impl::reset_registers() const {
  RegisterSet registers;
  registers.ctrl         = 0;
  registers.sync_ctrl    = 1u | (3u << 8) | (16u << 16);
  registers.timing       = 2u | (0u << 8);
  registers.mc_ctrl      = 8u | (15u << 8) | (1u << 12) | (8u << 16);
  registers.restart_ctrl = 16u;
  registers.in_enable    = port_mask(ports);
  registers.out_enable   = port_mask(ports);
  registers.launch_offset.fill(0);
  registers.plane_enable = (1u << params.planes) - 1;
  for (int plane = 0; plane < params.planes; ++plane) {
    registers.tx_lane_enable[plane] = port_mask(ports);
    registers.rx_lane_enable[plane] = port_mask(ports);
  }
  return registers;
}

// ---- Read -------------------------------------------------------------------
uint32_t Model::Impl::read(uint32_t address) const {
  uint32_t word = word_address(address);
  if (!mapped(word)) return 0;
  switch (word) {
    case kRegId:
      return kIdValue;
    case kRegBuild:
      return static_cast<uint32_t>(ports) | (static_cast<uint32_t>(params.classes) << 8) |
             (static_cast<uint32_t>(slot_cycles) << 16) |
             (static_cast<uint32_t>(slot_cycles >= kSpeedupCycles) << kBuildSpeedupBit) |
             (plane_log2(params.planes) << kBuildPlanesLsb);
    case kRegCtrl:
      return staging.ctrl;
    case kRegCommit:
      return 0;
    case kRegStatus:
      return (commit_pending ? 1u : 0u) | (running ? 2u : 0u) |
             ((active.enable() && !running) ? 4u : 0u) | (sync_lost ? 8u : 0u) |
             (slewing ? 16u : 0u) | (init_busy_cycles > 0 ? 32u : 0u);
    case kRegSlot:
      return running ? slot : 0;
    case kRegSyncCtrl:
      return staging.sync_ctrl;
    case kRegTiming:
      return staging.timing;
    case kRegMcCtrl:
      return staging.mc_ctrl;
    case kRegRestartCtrl:
      return staging.restart_ctrl;
    case kRegMode:
      return mode;
    case kRegPlaneEnable:
      return staging.plane_enable;
    case kRegInEnableLo:
      return static_cast<uint32_t>(staging.in_enable);
    case kRegInEnableHi:
      return static_cast<uint32_t>(staging.in_enable >> 32);
    case kRegOutEnableLo:
      return static_cast<uint32_t>(staging.out_enable);
    case kRegOutEnableHi:
      return static_cast<uint32_t>(staging.out_enable >> 32);
    case kRegIntStatus:
      return int_status;
    case kRegIntEnable:
      return int_enable;
    default:
      break;
  }
  if (word >= kRegCounter && word < kRegCounter + 4u * kEvents) {
    return counters[(word - kRegCounter) / 4];
  }
  if (word >= kRegPlaneGrants && word < kRegOffset) {
    return plane_counters[(word - kRegPlaneGrants) / 4];
  }
  if (word >= kRegTxLane) {
    const bool transmit = word < kRegRxLane;
    const uint32_t step = word - (transmit ? kRegTxLane : kRegRxLane);
    const uint64_t lane = (transmit ? staging.tx_lane_enable : staging.rx_lane_enable)[step / 8];
    return static_cast<uint32_t>(lane >> (step & 4 ? 32 : 0));
  }
  if (word >= kRegOffset && word < kRegPhase) return staging.launch_offset[(word - kRegOffset) / 4];
  const Lane& lane = lanes[(word - kRegPhase) / 4];
  return lane.phase | (lane.phase_valid ? 0x100u : 0u);
}

// ---- Write ------------------------------------------------------------------
void Model::Impl::write(uint32_t address, uint32_t data, uint8_t strobe) {
  uint32_t word  = word_address(address);
  uint32_t bytes = strobe_mask(strobe);
  if (!mapped(word)) return;
  auto merge     = [&](uint32_t old, uint32_t mask) {
    return (old & ~(bytes & mask)) | (data & bytes & mask);
  };
  auto merge_half = [&](uint64_t old, bool high) {
    int shift      = high ? 32 : 0;
    uint32_t mask  = static_cast<uint32_t>(port_mask(ports) >> shift);
    uint32_t value = merge(static_cast<uint32_t>(old >> shift), mask);
    uint64_t keep  = high ? 0x00000000FFFFFFFFull : 0xFFFFFFFF00000000ull;
    return (old & keep) | (static_cast<uint64_t>(value) << shift);
  };

  switch (word) {
    case kRegCtrl:
      staging.ctrl = merge(staging.ctrl, 1);
      return;
    case kRegCommit:
      if (bytes & data & 1) commit_pending = true;
      return;
    case kRegSyncCtrl:
      staging.sync_ctrl = merge(staging.sync_ctrl, kSyncCtrlMask);
      return;
    case kRegTiming:
      staging.timing = merge(staging.timing, kTimingMask);
      return;
    case kRegMcCtrl:
      staging.mc_ctrl = merge(staging.mc_ctrl, kMcCtrlMask);
      return;
    case kRegRestartCtrl:
      staging.restart_ctrl = merge(staging.restart_ctrl, kRestartMask);
      return;
    case kRegPlaneEnable:
      staging.plane_enable = merge(staging.plane_enable, (1u << params.planes) - 1);
      return;
    case kRegMode:
      // A write while running is ignored, so MODE always reads back the acting mode.
      if (!running && slot_cycles >= kSpeedupCycles) mode = merge(mode, kModeMask);
      return;
    case kRegInEnableLo:
      staging.in_enable = merge_half(staging.in_enable, false);
      return;
    case kRegInEnableHi:
      staging.in_enable = merge_half(staging.in_enable, true);
      return;
    case kRegOutEnableLo:
      staging.out_enable = merge_half(staging.out_enable, false);
      return;
    case kRegOutEnableHi:
      staging.out_enable = merge_half(staging.out_enable, true);
      return;
    case kRegIntStatus:
      int_status &= ~(data & bytes & kEventMask);
      return;
    case kRegIntEnable:
      int_enable = merge(int_enable, kEventMask);
      return;
    default:
      break;
  }
  if (word >= kRegCounter && word < kRegCounter + 4u * kEvents) {
    if (strobe & 0xF) counters_cleared |= 1u << ((word - kRegCounter) / 4);
    return;
  }
  if (word >= kRegPlaneGrants && word < kRegOffset) {
    if (strobe & 0xF) plane_counters_cleared |= 1u << ((word - kRegPlaneGrants) / 4);
    return;
  }
  if (word >= kRegTxLane) {
    const bool transmit = word < kRegRxLane;
    const uint32_t step = word - (transmit ? kRegTxLane : kRegRxLane);
    uint64_t& lane      = (transmit ? staging.tx_lane_enable : staging.rx_lane_enable)[step / 8];
    lane                = merge_half(lane, (step & 4) != 0);
    return;
  }
  if (word >= kRegOffset && word < kRegOffset + 4u * static_cast<uint32_t>(ports)) {
    uint32_t port = (word - kRegOffset) / 4;
    staging.launch_offset[port] =
        static_cast<uint8_t>(merge(staging.launch_offset[port], kOffsetMask));
  }
}

}  // namespace lx
