// =============================================================================
// lx_tb_links.h : message formats, PCS model and grant deframer
// =============================================================================

#ifndef LX_TB_LINKS_H
#define LX_TB_LINKS_H

#include <array>
#include <cstdint>
#include <deque>

#include "lx_tb_util.h"

namespace lxtb {

// ---- Wire constants ------------------------------------------------------------

constexpr uint32_t kIdleWord        = 0x07070707u;
constexpr uint32_t kRequestStart    = 0xFB5Au;
constexpr uint32_t kGrantStart      = 0xFB5Cu;
constexpr int      kRequestWords    = 6;
constexpr int      kGrantWords      = 8;
constexpr int      kLaunchLatency   = 2;
constexpr int      kSyncLatency     = 2;
constexpr int      kMcQueueDepth    = 4;
constexpr int      kHistorySlots    = 16;

// ---- Request message -------------------------------------------------------------

struct RequestMessage {
  uint8_t seq     = 0;
  uint8_t ack_tag = 0;
  struct Increment {
    uint8_t port  = 0;
    uint8_t cls   = 0;
    uint8_t count = 0;
  } inc[2];
  uint8_t credit_free = 0;
  bool refresh_valid  = false;
  uint8_t refresh_port  = 0;
  uint8_t refresh_class = 0;
  uint16_t refresh_count = 0;
  uint8_t credit_tag  = 0;
  bool restart_ack    = false;
  uint64_t announce_bitmap = 0;
  bool announce_valid      = false;
  uint8_t announce_seq     = 0;
  uint8_t announce_class   = 0;
  uint8_t reserved_word2   = 0;  // bits 1:0 of word 2
  uint16_t reserved_word5  = 0;  // bits 24:16 of word 5
};

std::array<uint32_t, kRequestWords> encode_request(const RequestMessage& message);

// ---- Grant message -----------------------------------------------------------------

struct GrantMessage {
  int64_t start_cycle = 0;  // cycle of word 0
  uint8_t slot_tag    = 0;
  uint8_t data_tag    = 0;
  uint8_t echo_seq    = 0;
  bool restart        = false;
  bool uc_valid       = false;
  uint8_t uc_port     = 0;
  uint8_t uc_class    = 0;
  uint8_t offset      = 0;
  int8_t ds_delay     = 0;
  bool mc_grant       = false;
  bool mc_retire      = false;
  bool mc_hol         = false;
  uint8_t mc_class    = 0;
  uint8_t mc_hol_seq  = 0;
  uint8_t mc_expected_seq = 0;
  uint64_t mc_served  = 0;
  uint64_t mc_residue = 0;

  // Speedup-two mode, word 2 bits 18:8, all 0 in normal mode
  bool uc_second_valid    = false;
  uint8_t uc_second_port  = 0;
  uint8_t uc_second_class = 0;
  uint8_t mc_subslot      = 0;  // bit k: the HOL cell is sent in sub-slot k

  // Plane of matching 0, word 2 bits 1:0, 0 with one plane
  uint8_t plane = 0;

  bool crc_good       = false;
  bool reserved_clear = false;

  bool speedup_fields() const { return uc_second_valid || uc_second_port || uc_second_class || mc_subslot; }
};

GrantMessage decode_grant(const std::array<uint32_t, kGrantWords>& words, int64_t start_cycle);

// Collects grant messages from one link: a start word outside a message opens one, and the next
// seven words belong to it.
class GrantDeframer {
 public:
  // Returns true when 'word' completes a message, which is then in 'message'.
  bool push(uint32_t word, int64_t cycle, GrantMessage& message);
  void reset() { count_ = 0; }

 private:
  std::array<uint32_t, kGrantWords> words_{};
  int count_ = 0;
  int64_t start_ = 0;
};

// ---- Control-channel PCS -----------------------------------------------------------

// Serializes request messages on one control link and injects errors on their way.
struct PcsErrors {
  double crc_rate  = 0.0;  // probability that a message gets one flipped bit
  double loss_rate = 0.0;  // probability that a whole message is replaced by idle words
};

class PcsLink {
 public:
  void send(const std::array<uint32_t, kRequestWords>& words, Rng& rng, const PcsErrors& errors);
  // Next word in the order of cycles; idle when nothing is queued.
  uint32_t next_word();
  bool busy() const { return !words_.empty(); }
  void clear() { words_.clear(); }

  uint64_t messages = 0;
  uint64_t corrupted = 0;
  uint64_t lost = 0;
  bool force_crc_error  = false;  // next message only
  bool force_loss       = false;  // next message only
  Rng* idle_rng         = nullptr;  // idle words other than 0x07070707 when set

 private:
  std::deque<uint32_t> words_;
};

}  // namespace lxtb

#endif  // LX_TB_LINKS_H
