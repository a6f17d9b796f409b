// =============================================================================
// lx_line_card.h : line card with true VOQs and a multicast FIFO
// =============================================================================

#ifndef LX_LINE_CARD_H
#define LX_LINE_CARD_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "lx_context.h"
#include "lx_fabric.h"
#include "lx_tb_links.h"

namespace lxtb {

struct UnicastCell {
  uint64_t id          = 0;
  int64_t report_slot  = -1;  // slot of the request message that reported it
};

struct MulticastCell {
  uint64_t origin     = 0;
  uint64_t pending    = 0;  // outputs the line card still has to send
  uint8_t cls         = 0;
  int64_t sent_slot   = -1;  // slot of its latest announce
  int64_t arrival     = -1;  // slot of the request message built at its arrival
};

// Fields that a directed test sets in the request message of one slot. A field left at -1 keeps
// the value that the line card would send.
struct MessageOverride {
  int refresh       = -1;  // VOQ (output * CLASSES + class) refreshed instead of the rotation
  int refresh_count = 0;
  int ack_tag       = -1;
  int credit_free   = -1;
  int credit_tag    = -1;
};

// Faults put into the next request messages by directed tests. Each count is used up one
// message at a time.
struct MessageFaults {
  int burst          = 0;   // messages sent back to back after the next one
  int skip           = 0;   // slots without a message after a burst
  int bad_fields     = 0;   // messages with fields out of range
  int stale_acks     = 0;   // ack tags 20 slots old, so the refresh is dropped
  int stale_credits  = 0;   // credit tags 40 data slots old, so the report is dropped
  int zero_credits   = 0;   // credit reports of no free cell
  int zero_refresh   = -1;  // VOQ whose next refresh reports no cell against a 4-slot-old ack tag
  int pinned_refresh = -1;  // VOQ refreshed in every message instead of the rotation
  uint64_t high_bits = 0;   // bits at PORTS or above added to every announce
  std::deque<int> ack_distances;     // refresh ack tag this many slots before the slot it is applied in
  std::deque<int> credit_distances;  // credit tag this many data slots below the highest owned one
  bool filler        = false;  // reserved bits and absent fields set, start codes inside messages
  int bad_kinds      = 0;      // messages with every kind of bad field in turn
  int dropped_field  = 0;      // bursts whose last message carries a refresh of port 63
  int high_announce  = 0;      // announces of the next sequence number with only bitmap bit 40 set
  bool withhold_ack  = false;  // restart_ack left 0 while acknowledging a restart
  int64_t restart_burst_from  = -1;  // first acknowledging message from this slot on gets a second one and a gap
  int64_t zero_credit_until   = 0;   // messages of earlier slots report no free cell
  int64_t extra_announce_slot = -1;  // the message of this slot announces one cell past the window
  int credit_lag     = -1;     // credit tags this many data slots below the highest owned one, while 0 or more
  std::map<int64_t, MessageOverride> overrides;  // by the slot of the request message
};

// Line-card faults injected by a test.
struct LineCardErrors {
  double grant_crc_rate = 0.0;  // grant messages seen with a bad CRC, so lost
  double seq_gap_rate   = 0.0;  // sequence numbers skipped
  PcsErrors pcs;
};

class LineCard {
 public:
  LineCard(Context& context, Fabric& fabric, int port);

  // Starts a request message when one is due.
  void step(PcsLink& link);
  // One word of the grant link, as the line card receives it.
  void on_grant_word(uint32_t word);

  // Arrivals placed by directed tests.
  void add_unicast(int output, int cls);
  void add_multicast(uint64_t bitmap, int cls);
  // A cell whose increment never reaches the block, as if its message were lost. Only a refresh
  // of its VOQ tells the block of it.
  void add_unicast_lost(int output, int cls);
  int64_t current_slot() const { return last_sent_; }

  bool empty() const { return unicast_cells_ == 0 && multicast_.empty(); }
  uint64_t unicast_cells() const { return unicast_cells_; }
  uint64_t voq_cells(int output, int cls) const { return voq_[voq_index(output, cls)].size(); }
  size_t multicast_cells() const { return multicast_.size(); }
  uint64_t largest_voq() const;
  bool acking() const { return state_ == State::kAcking; }
  int next_announce() const { return next_announce_; }
  uint64_t reported_cells(int output, int cls) const { return reported_[voq_index(output, cls)]; }
  const std::deque<MulticastCell>& multicast() const { return multicast_; }
  bool timed() const { return anchored_; }

  LineCardErrors errors;
  MessageFaults faults;
  uint64_t bad_fields_sent = 0;
  int64_t restart_burst_slot = -1;  // slot of the burst that restart_burst_from asked for
  uint8_t restart_burst_seq  = 0;   // seq of the first message of that burst
  int phase = 0;  // cycle in slot at which request messages complete
  int announce_window = 4;  // cells announced ahead of the oldest one not known retired
  bool send_requests = true;
  bool follow_timing = true;  // false keeps the first boundary seen and counts S-cycle slots from it

  // Fiber delays in cycles, known to the line card as after link calibration, so that it sees the
  // block's boundaries and aims its request messages at the block's phase
  int64_t grant_fiber   = 0;
  int64_t control_fiber = 0;
  std::function<void(const GrantMessage&)> on_message;  // every grant message as it arrives

 private:
  enum class State { kNormal, kAcking };

  int voq_index(int output, int cls) const { return output * context_.params.classes + cls; }
  int64_t boundary(int64_t slot) const;  // cycle of b(slot) at the block
  int64_t unwrap_slot(uint8_t tag) const;
  void arrivals();
  void note_arrival(uint64_t cell);
  void build_message(PcsLink& link, int64_t slot, bool with_arrivals, bool bad_refresh = false);
  void apply_faults(RequestMessage& message, int64_t slot);
  void apply_filler(RequestMessage& message);
  bool apply_bad_kind(RequestMessage& message);
  void apply_grant(const GrantMessage& message);
  int plane_of(const GrantMessage& message, int matching) const;
  bool send_unicast(const GrantMessage& message, int64_t slot, int64_t data_slot, int output, int cls, int subslot);
  void apply_multicast(const GrantMessage& message, int64_t slot, int64_t data_slot);
  void enter_acking();
  void retire_front(bool lost_copies);
  void reannounce(uint64_t outputs, uint8_t cls, uint64_t origin);
  void mark_unreported(int index);

  Context& context_;
  Fabric& fabric_;
  int port_;

  // Unicast state
  std::vector<std::deque<UnicastCell>> voq_;
  std::vector<int> reported_;      // cells the scheduler was told of and not granted as seen here
  std::vector<bool> listed_;
  std::deque<int> unreported_;     // VOQs with cells not yet sent as increments
  uint64_t unicast_cells_ = 0;
  int refresh_index_      = 0;

  // Multicast state
  std::deque<MulticastCell> multicast_;
  uint8_t base_seq_     = 0;  // number of the front cell
  int next_announce_    = 0;  // index of the next cell to announce
  int announced_        = 0;  // cells announced at least once, counted from the front
  bool previous_valid_  = false;
  int64_t previous_slot_ = 0;
  uint8_t previous_expected_ = 0;

  // Link and timing
  GrantDeframer deframer_;
  State state_          = State::kNormal;
  bool anchored_        = false;
  int64_t anchor_slot_  = 0;
  int64_t anchor_cycle_ = 0;
  int64_t last_grant_   = 0;
  int64_t last_slot_    = 0;  // slot of the latest applied grant message
  int64_t last_sent_    = 0;  // slot of the latest request message
  uint8_t request_seq_  = 0;
  uint8_t ack_tag_      = 0;
  int field_rotation_   = 0;
  int kind_rotation_    = 0;
  int filler_rotation_  = 0;
  int last_delay_       = 2;  // D of the latest applied grant message
};

}  // namespace lxtb

#endif  // LX_LINE_CARD_H
