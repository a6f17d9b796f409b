// =============================================================================
// lx_links.cpp : link framing, CRC, lane buffers and launches
// =============================================================================

#include "lx_model_impl.h"

namespace lx {

// ---- CRC-16 -----------------------------------------------------------------
namespace {

struct CrcTable {
  std::array<uint16_t, 256> entry{};
  CrcTable() {
    for (int value = 0; value < 256; ++value) {
      uint16_t crc = static_cast<uint16_t>(value << 8);
      for (int bit = 0; bit < 8; ++bit) {
        crc = (crc & 0x8000) ? static_cast<uint16_t>((crc << 1) ^ 0x1021)
                             : static_cast<uint16_t>(crc << 1);
      }
      entry[value] = crc;
    }
  }
};

const CrcTable kCrcTable;

inline uint16_t crc16_byte(uint16_t crc, uint8_t byte) {
  return static_cast<uint16_t>((crc << 8) ^ kCrcTable.entry[((crc >> 8) ^ byte) & 0xFF]);
}

}  // namespace

uint16_t crc16_half(uint16_t crc, uint16_t half) {
  crc = crc16_byte(crc, static_cast<uint8_t>(half >> 8));
  return crc16_byte(crc, static_cast<uint8_t>(half));
}

uint16_t crc16_word(uint16_t crc, uint32_t word) {
  crc = crc16_half(crc, static_cast<uint16_t>(word >> 16));
  return crc16_half(crc, static_cast<uint16_t>(word));
}

uint16_t crc16_bytes(const uint8_t* data, int length) {
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < length; ++index) crc = crc16_byte(crc, data[index]);
  return crc;
}

// ---- Control lanes ----------------------------------------------------------
void Model::Impl::lane_cycle(int port, uint32_t word, bool last,
                             std::array<uint32_t, kEvents>& events) {
  Lane& lane = lanes[port];

  // release at the end of the slot, before the placement of this edge
  if (last) {
    if (lane.occupancy > 0) {
      next_updates[port] = lane.buffer[0];
      for (int index = 1; index < lane.occupancy; ++index)
        lane.buffer[index - 1] = lane.buffer[index];
      --lane.occupancy;
    } else {
      next_updates[port] = SlotUpdate{};
    }
  }

  // placement of the message completed in the previous cycle
  if (lane.pending) {
    lane_place(lane, events);
    lane.pending = false;
  }

  // deframing
  if (lane.position == 0) {
    if ((word >> 16) == kReqStart) {
      lane.words[0] = word;
      lane.crc      = crc16_word(0xFFFF, word);
      lane.position = 1;
    }
  } else if (lane.position < kReqWords - 1) {
    lane.words[lane.position++] = word;
    lane.crc                    = crc16_word(lane.crc, word);
  } else {
    lane.words[kReqWords - 1] = word;
    uint16_t crc              = crc16_half(lane.crc, static_cast<uint16_t>(word >> 16));
    lane.pending              = true;
    lane.pending_words        = lane.words;
    lane.pending_crc_good     = crc == static_cast<uint16_t>(word & 0xFFFF);
    lane.pending_quiet        = quiet_left > 0;
    lane.pending_phase        = static_cast<uint8_t>(cycle_in_slot);
    lane.position             = 0;
  }
}

void Model::Impl::lane_place(Lane& lane, std::array<uint32_t, kEvents>& events) {
  if (!lane.pending_crc_good) {
    ++events[kCrcError];
    return;
  }
  lane.phase       = lane.pending_phase;
  lane.phase_valid = true;

  // Drop a message that ends in a quiet slot, because it may be a stale acknowledgement of the
  // previous run.
  if (lane.pending_quiet) return;

  const auto& word = lane.pending_words;
  uint8_t seq      = static_cast<uint8_t>(word[0] >> 8);
  bool restart_ack = (word[2] >> 2) & 1;

  // restart handshake and sequence check
  bool restart = false;
  if (lane.awaiting_restart) {
    if (!restart_ack) return;
    restart               = true;
    lane.awaiting_restart = false;
  } else if (seq != lane.expected_seq) {
    ++events[kSeqGap];
  }
  lane.expected_seq = static_cast<uint8_t>(seq + 1);

  // lane buffer, after the release of this edge
  if (lane.occupancy == 2) {
    ++events[kLaneDrop];
    return;
  }
  if (lane.occupancy == 1) ++events[kLaneSlip];

  // decode and field checks
  const uint64_t all_ports = port_mask(ports);
  SlotUpdate update;
  bool bad       = false;
  update.valid   = true;
  update.restart = restart;
  update.seq     = seq;
  update.ack_tag = static_cast<uint8_t>(word[0]);

  const int increment_lsb[2] = {20, 8};
  for (int index = 0; index < 2; ++index) {
    uint32_t field                   = word[1] >> increment_lsb[index];
    SlotUpdate::Increment& increment = update.inc[index];
    increment.port                   = static_cast<uint8_t>((field >> 6) & 0x3F);
    increment.cls                    = static_cast<uint8_t>((field >> 4) & 0x3);
    increment.count                  = static_cast<uint8_t>(field & 0xF);
    if (increment.count == 0) continue;
    if (increment.port >= ports || increment.cls >= params.classes) {
      bad = true;
    } else {
      increment.valid = true;
    }
  }
  update.credit_free = static_cast<uint8_t>(word[1]);

  update.refresh.port  = static_cast<uint8_t>((word[2] >> 25) & 0x3F);
  update.refresh.cls   = static_cast<uint8_t>((word[2] >> 23) & 0x3);
  update.refresh.count = static_cast<uint16_t>((word[2] >> 11) & 0xFFF);
  if ((word[2] >> 31) & 1) {
    if (update.refresh.port >= ports || update.refresh.cls >= params.classes) {
      bad = true;
    } else {
      update.refresh.valid = true;
    }
  }
  update.credit_tag = static_cast<uint8_t>(word[2] >> 3);

  update.announce.bitmap = (static_cast<uint64_t>(word[3]) << 32) | word[4];
  update.announce.seq    = static_cast<uint8_t>((word[5] >> 27) & 0xF);
  update.announce.cls    = static_cast<uint8_t>((word[5] >> 25) & 0x3);
  if ((word[5] >> 31) & 1) {
    if (update.announce.cls >= params.classes || !(update.announce.bitmap & all_ports)) {
      bad = true;
    } else {
      update.announce.valid = true;
      update.announce.bitmap &= all_ports;
    }
  }
  if (bad) ++events[kFieldError];

  lane.buffer[lane.occupancy++] = update;
}

// ---- Grant messages ---------------------------------------------------------
void Model::Impl::send_grants(const MatchRecord& record, uint64_t boundary_cycle) {
  uint32_t data_cycles = 0;
  for (uint32_t index = 0; index < record.delay; ++index) data_cycles += plan[index];

  for (int port = 0; port < ports; ++port) {
    uint32_t offset = active_offset[port];
    int32_t ds_delay =
        static_cast<int32_t>(data_cycles) - kLaunchLatency - static_cast<int32_t>(offset);
    bool restart           = !((record.live_mask >> port) & 1);
    const McStatus& status = record.mc[port];

    GrantMessage message;
    message.start = boundary_cycle + kLaunchLatency + offset;
    auto& word    = message.words;
    word[0]       = (kGntStart << 16) | ((record.slot & 0xFF) << 8) | (record.data_slot & 0xFF);
    word[1]       = (static_cast<uint32_t>(record.echo_seq[port]) << 24) |
              (static_cast<uint32_t>(restart) << 23) | ((offset & 0x3F) << 8) |
              (static_cast<uint32_t>(ds_delay) & 0xFF);
    if (record.uc_port[port] >= 0) {
      word[1] |= (1u << 22) | (static_cast<uint32_t>(record.uc_port[port]) << 16) |
                 (static_cast<uint32_t>(record.uc_class[port]) << 14);
    }
    word[2] = static_cast<uint32_t>(status.expected_seq & 0xF) << 19;
    if (params.planes >= 2) word[2] |= static_cast<uint32_t>(record.plane[0]) & 0x3;
    if (record.speedup) {
      const SubSlotRecord& second = record.sub[1];
      if (second.uc_port[port] >= 0) {
        word[2] |= (1u << 18) | (static_cast<uint32_t>(second.uc_port[port]) << 12) |
                   (static_cast<uint32_t>(second.uc_class[port]) << 10);
      }
      for (int sub_slot = 0; sub_slot < kSubSlots; ++sub_slot) {
        if (record.sub[sub_slot].mc_served[port]) word[2] |= 1u << (8 + sub_slot);
      }
    }
    if (status.hol) {
      word[2] |= (static_cast<uint32_t>(status.grant) << 31) |
                 (static_cast<uint32_t>(status.retire) << 30) | (1u << 29) |
                 (static_cast<uint32_t>(status.cls & 0x3) << 27) |
                 (static_cast<uint32_t>(status.hol_seq & 0xF) << 23);
      word[3] = static_cast<uint32_t>(status.served >> 32);
      word[4] = static_cast<uint32_t>(status.served);
      word[5] = static_cast<uint32_t>(status.residue >> 32);
      word[6] = static_cast<uint32_t>(status.residue);
    }
    uint16_t crc = 0xFFFF;
    for (int index = 0; index < kGntWords - 1; ++index) crc = crc16_word(crc, word[index]);
    word[7] = crc16_half(crc, 0);

    grant_queue[port].push_back(message);
  }
}

void Model::Impl::drive_grant_words() {
  for (int port = 0; port < kMaxPorts; ++port) {
    if (port >= ports) {
      outputs.gnt[port] = 0;
      continue;
    }
    auto& queue = grant_queue[port];
    while (!queue.empty() && queue.front().start + kGntWords <= cycle) queue.pop_front();
    if (!queue.empty() && queue.front().start <= cycle) {
      outputs.gnt[port] = queue.front().words[cycle - queue.front().start];
    } else {
      outputs.gnt[port] = kIdleWord;
    }
  }
}

// ---- Configuration words ----------------------------------------------------
void Model::Impl::store_config(const MatchRecord& record) {
  if (!record.owns_slot) return;
  ConfigEntry& entry = config_ring[record.data_slot % config_ring.size()];
  entry.valid        = true;
  entry.data_slot    = record.data_slot;
  entry.plane        = record.plane;
  for (int word = 0; word < kSubSlots; ++word) {
    entry.source[word].fill(-1);
    for (int output = 0; output < ports; ++output) {
      entry.source[word][output] = static_cast<int8_t>(record.sub[word].out_source[output]);
    }
  }
}

// Selects of one plane's new word, from the sources of its matching or empty without one
void Model::Impl::write_word(int plane, const std::array<int8_t, kMaxPorts>* source) {
  auto& selects = outputs.plane_select[plane];
  auto& parity  = outputs.plane_parity[plane];

  // idle inputs of the new word
  uint64_t busy = 0;
  if (source) {
    for (int output = 0; output < ports; ++output) {
      if ((*source)[output] >= 0) busy |= 1ull << (*source)[output];
    }
  }
  uint64_t idle = port_mask(ports) & ~busy;

  for (int output = 0; output < ports; ++output) {
    int select = source ? (*source)[output] : -1;
    if (select < 0) {
      int previous = selects[output];
      select = (previous < ports && ((idle >> previous) & 1)) ? previous : first_from(idle, 0);
      if (select < 0) select = previous;
    }
    selects[output] = static_cast<uint8_t>(select);
    parity[output]  = static_cast<uint8_t>(popcount64(static_cast<uint64_t>(select)) & 1);
  }
  outputs.plane_valid[plane] = true;
}

// Word 1 exists in speedup mode only, and the previous word of each word is the one launched
// before it, word 0 of the same data slot for word 1.
void Model::Impl::launch_config(uint32_t data_slot, int word) {
  ConfigEntry& entry = config_ring[data_slot % config_ring.size()];
  bool owned         = entry.valid && entry.data_slot == data_slot;
  write_word(0, owned ? &entry.source[word] : nullptr);
  if (owned && (word == 1 || !speedup())) entry.valid = false;
}

// Every word of data slot x goes to its plane at once. A data slot that no matching owns gives
// empty words to the planes of its turn group, K·g to K·g + K - 1.
void Model::Impl::launch_plane_words(uint32_t data_slot) {
  ConfigEntry& entry  = config_ring[data_slot % config_ring.size()];
  const bool owned    = entry.valid && entry.data_slot == data_slot;
  const int matchings = speedup() ? 2 : 1;
  const int group     = static_cast<int>(data_slot % static_cast<uint32_t>(turn_slots()));
  for (int match = 0; match < matchings; ++match) {
    if (owned) {
      write_word(entry.plane[match], &entry.source[match]);
    } else {
      write_word(matchings * group + match, nullptr);
    }
  }
  if (owned) entry.valid = false;
}

}  // namespace lx
