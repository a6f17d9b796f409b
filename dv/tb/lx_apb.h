// =============================================================================
// lx_apb.h : APB4 master with the PREADY handshake
// =============================================================================

#ifndef LX_APB_H
#define LX_APB_H

#include <cstdint>
#include <deque>

#include "lx_dut.h"

namespace lxtb {

struct ApbTransfer {
  bool write      = false;
  uint16_t addr   = 0;
  uint32_t wdata  = 0;
  uint8_t strb    = 0xF;
  uint8_t prot    = 0;
  bool background = false;  // issued by the harness itself, not by the test
  // results
  bool done       = false;
  uint32_t rdata  = 0;
  bool slverr     = false;
  int wait_states = 0;
  int64_t completed = 0;
};

class ApbMaster {
 public:
  // Queues a transfer; returns its handle, valid until the transfer completes and is taken.
  uint64_t issue(const ApbTransfer& transfer) {
    queue_.push_back(transfer);
    if (rotate_prot) queue_.back().prot = static_cast<uint8_t>((issued_ * 3 + 1) & 7);
    return issued_++;
  }

  // Every PPROT value in turn, which the block must ignore
  bool rotate_prot = false;
  bool idle() const { return queue_.empty() && phase_ == Phase::kIdle; }
  bool in_access() const { return phase_ == Phase::kAccess; }
  const ApbTransfer* current() const { return queue_.empty() ? nullptr : &queue_.front(); }
  uint64_t completed_count() const { return completed_; }

  // Drives the pins of this cycle.
  void drive(DutInputs& inputs) {
    if (phase_ == Phase::kIdle && !queue_.empty()) phase_ = Phase::kSetup;
    inputs.psel    = phase_ != Phase::kIdle;
    inputs.penable = phase_ == Phase::kAccess;
    if (phase_ == Phase::kIdle) {
      inputs.pwrite = false;
      inputs.paddr  = 0;
      inputs.pwdata = 0;
      inputs.pstrb  = 0;
      return;
    }
    const ApbTransfer& transfer = queue_.front();
    inputs.pwrite = transfer.write;
    inputs.paddr  = transfer.addr;
    inputs.pwdata = transfer.write ? transfer.wdata : 0;
    inputs.pstrb  = transfer.write ? transfer.strb : 0;
    inputs.pprot  = transfer.prot;
  }

  // Samples the outputs; true when the transfer completes in this cycle.
  bool sample(const DutOutputs& outputs, int64_t cycle, ApbTransfer& finished) {
    if (phase_ == Phase::kSetup) {
      phase_ = Phase::kAccess;
      return false;
    }
    if (phase_ != Phase::kAccess) return false;
    ApbTransfer& transfer = queue_.front();
    if (!outputs.pready) {
      ++transfer.wait_states;
      return false;
    }
    transfer.done      = true;
    transfer.rdata     = outputs.prdata;
    transfer.slverr    = outputs.pslverr;
    transfer.completed = cycle;
    finished           = transfer;
    queue_.pop_front();
    phase_ = Phase::kIdle;
    ++completed_;
    return true;
  }

  // Drops a transfer that has not started (reset of the bench state).
  void clear() {
    queue_.clear();
    phase_ = Phase::kIdle;
  }

 private:
  enum class Phase { kIdle, kSetup, kAccess };
  std::deque<ApbTransfer> queue_;
  Phase phase_       = Phase::kIdle;
  uint64_t issued_   = 0;
  uint64_t completed_ = 0;
};

}  // namespace lxtb

#endif  // LX_APB_H
