// =============================================================================
// lx_timing_card.h : slot sync pulse source with steps, drift and glitches
// =============================================================================

#ifndef LX_TIMING_CARD_H
#define LX_TIMING_CARD_H

#include <cstdint>
#include <set>
#include <vector>

namespace lxtb {

class TimingCard {
 public:
  // Pulses every 'period' cycles from 'first', each 'width' cycles high (pulse_width when not given).
  void start(int64_t first, int64_t period, int width = 0) {
    running_    = true;
    next_rise_  = first;
    period_     = period;
    width_      = width > 0 ? width : pulse_width;
    last_rise_  = -1000;
  }
  void stop() { running_ = false; }

  // Moves every later pulse by 'cycles' (positive is late).
  void step_phase(int64_t cycles) { next_rise_ += cycles; }
  // Adds 'cycles' to the period, a drift of that many cycles per pulse.
  void set_drift(int64_t cycles) { drift_ = cycles; }
  // A single stray pulse of two cycles at 'cycle'.
  void glitch(int64_t cycle) { glitches_.insert(cycle); }

  // Pin level in 'cycle'; called once per cycle in order.
  bool level(int64_t cycle) {
    if (running_ && cycle >= next_rise_) {
      last_rise_ = next_rise_;
      rises.push_back(last_rise_);
      next_rise_ += period_ + drift_;
    }
    bool high = cycle < last_rise_ + width_;
    for (int64_t start : glitches_) {
      if (cycle >= start && cycle < start + 2) high = true;
    }
    while (!glitches_.empty() && *glitches_.begin() + 2 <= cycle) glitches_.erase(glitches_.begin());
    return high;
  }

  int64_t period() const { return period_ + drift_; }
  std::vector<int64_t> rises;  // rising edges of regular pulses
  int pulse_width = 2;

 private:
  bool running_     = false;
  int64_t next_rise_ = 0;
  int64_t last_rise_ = -1000;
  int64_t period_   = 12;
  int64_t drift_    = 0;
  int width_        = 2;
  std::set<int64_t> glitches_;
};

}  // namespace lxtb

#endif  // LX_TIMING_CARD_H
