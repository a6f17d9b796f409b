// =============================================================================
// lx_tb_links.cpp : message formats, PCS model and grant deframer
// =============================================================================

#include "lx_tb_links.h"

#include "lx_model.h"

namespace lxtb {

// ---- Request message -------------------------------------------------------------

std::array<uint32_t, kRequestWords> encode_request(const RequestMessage& message) {
  std::array<uint32_t, kRequestWords> words{};
  words[0] = (kRequestStart << 16) | (uint32_t(message.seq) << 8) | message.ack_tag;

  words[1] = (uint32_t(message.inc[0].port & 0x3F) << 26) | (uint32_t(message.inc[0].cls & 3) << 24) |
             (uint32_t(message.inc[0].count & 0xF) << 20) | (uint32_t(message.inc[1].port & 0x3F) << 14) |
             (uint32_t(message.inc[1].cls & 3) << 12) | (uint32_t(message.inc[1].count & 0xF) << 8) |
             message.credit_free;

  words[2] = (uint32_t(message.refresh_valid) << 31) | (uint32_t(message.refresh_port & 0x3F) << 25) |
             (uint32_t(message.refresh_class & 3) << 23) | (uint32_t(message.refresh_count & 0xFFF) << 11) |
             (uint32_t(message.credit_tag) << 3) | (uint32_t(message.restart_ack) << 2) |
             (message.reserved_word2 & 3u);

  words[3] = static_cast<uint32_t>(message.announce_bitmap >> 32);
  words[4] = static_cast<uint32_t>(message.announce_bitmap);
  words[5] = (uint32_t(message.announce_valid) << 31) | (uint32_t(message.announce_seq & 0xF) << 27) |
             (uint32_t(message.announce_class & 3) << 25) | (uint32_t(message.reserved_word5 & 0x1FF) << 16);

  uint16_t crc = 0xFFFF;
  for (int index = 0; index < kRequestWords - 1; ++index) crc = lx::crc16_word(crc, words[index]);
  crc = lx::crc16_half(crc, static_cast<uint16_t>(words[5] >> 16));
  words[5] |= crc;
  return words;
}

// ---- Grant message -----------------------------------------------------------------

GrantMessage decode_grant(const std::array<uint32_t, kGrantWords>& words, int64_t start_cycle) {
  GrantMessage message;
  message.start_cycle = start_cycle;
  message.slot_tag    = (words[0] >> 8) & 0xFF;
  message.data_tag    = words[0] & 0xFF;

  message.echo_seq = (words[1] >> 24) & 0xFF;
  message.restart  = (words[1] >> 23) & 1;
  message.uc_valid = (words[1] >> 22) & 1;
  message.uc_port  = (words[1] >> 16) & 0x3F;
  message.uc_class = (words[1] >> 14) & 3;
  message.offset   = (words[1] >> 8) & 0x3F;
  message.ds_delay = static_cast<int8_t>(words[1] & 0xFF);

  message.mc_grant        = (words[2] >> 31) & 1;
  message.mc_retire       = (words[2] >> 30) & 1;
  message.mc_hol          = (words[2] >> 29) & 1;
  message.mc_class        = (words[2] >> 27) & 3;
  message.mc_hol_seq      = (words[2] >> 23) & 0xF;
  message.mc_expected_seq = (words[2] >> 19) & 0xF;
  message.mc_served       = (uint64_t(words[3]) << 32) | words[4];
  message.mc_residue      = (uint64_t(words[5]) << 32) | words[6];

  message.uc_second_valid = (words[2] >> 18) & 1;
  message.uc_second_port  = (words[2] >> 12) & 0x3F;
  message.uc_second_class = (words[2] >> 10) & 3;
  message.mc_subslot      = (words[2] >> 8) & 3;

  uint16_t crc = 0xFFFF;
  for (int index = 0; index < kGrantWords - 1; ++index) crc = lx::crc16_word(crc, words[index]);
  crc = lx::crc16_half(crc, static_cast<uint16_t>(words[7] >> 16));
  message.crc_good       = crc == (words[7] & 0xFFFF);
  message.plane          = words[2] & 3;
  message.reserved_clear = (words[2] & 0xFC) == 0 && (words[7] >> 16) == 0;
  return message;
}

bool GrantDeframer::push(uint32_t word, int64_t cycle, GrantMessage& message) {
  if (count_ == 0) {
    if ((word >> 16) != kGrantStart) return false;
    start_ = cycle;
  }
  words_[count_++] = word;
  if (count_ < kGrantWords) return false;
  count_  = 0;
  message = decode_grant(words_, start_);
  return true;
}

// ---- Control-channel PCS -----------------------------------------------------------

void PcsLink::send(const std::array<uint32_t, kRequestWords>& words, Rng& rng, const PcsErrors& errors) {
  ++messages;
  const bool lose = force_loss || rng.bernoulli(errors.loss_rate);
  const bool flip = force_crc_error || rng.bernoulli(errors.crc_rate);
  force_loss      = false;
  force_crc_error = false;

  std::array<uint32_t, kRequestWords> sent = words;
  if (lose) {
    ++lost;
    sent.fill(kIdleWord);
  } else if (flip) {
    // Keep the start code intact so the lane still frames the message and fails its CRC.
    ++corrupted;
    const int word = 1 + rng.below(kRequestWords - 1);
    const int bit  = rng.below(32);
    sent[word] ^= 1u << bit;
  }
  for (uint32_t word : sent) words_.push_back(word);
}

uint32_t PcsLink::next_word() {
  if (words_.empty()) {
    if (idle_rng == nullptr) return kIdleWord;

    // Any word without the start code in bits 31:16 is idle, the start code in bits 15:0 included
    static const uint32_t kOddIdle[] = {0x00000000u, 0xFFFFFFFFu, 0xFB5B5A5Au, 0x7B5AFB5Au, 0xFB5CFB5Au, 0xFA5AFB5Au};
    const int pick = idle_rng->below(8);
    uint32_t word  = pick < 6 ? kOddIdle[pick] : static_cast<uint32_t>(idle_rng->next());
    if ((word >> 16) == kRequestStart) word ^= 0x00010000u;
    return word;
  }
  const uint32_t word = words_.front();
  words_.pop_front();
  return word;
}

}  // namespace lxtb
