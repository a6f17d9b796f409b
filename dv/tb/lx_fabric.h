// =============================================================================
// lx_fabric.h : crossbar data plane and egress buffers
// =============================================================================

#ifndef LX_FABRIC_H
#define LX_FABRIC_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "lx_context.h"

namespace lxtb {

// ---- Egress buffer -------------------------------------------------------------

struct EgressBuffer {
  int capacity       = 32;
  int occupancy      = 0;
  double drain_rate  = 1.0;  // probability of sending one cell per slot
};

// ---- Cells sent by one input in one data slot ----------------------------------

struct CellSend {
  bool multicast    = false;
  uint64_t outputs  = 0;   // every output served in the data slot, both sub-slots of a multicast cell
  uint64_t cell_id  = 0;   // unicast cell or multicast origin
  int64_t granted   = 0;   // cycle in which the block sent the grant message
  int subslot       = 0;   // matching k with planes
  int plane         = 0;   // lane of the input that carries it
};

class Fabric {
 public:
  explicit Fabric(Context& context);

  // A configuration word on the bus; it belongs to the next data slot, or to its next sub-slot.
  void on_config(const std::array<uint8_t, lx::kMaxPorts>& select);
  // Every cycle's plane buses of a planes build. A cycle with a valid starts the words of the
  // next data slot.
  void on_plane_buses(const lx::CycleOut& link);
  // A matching that owns data slot record.data_slot.
  void on_matching(const lx::MatchRecord& record);
  // Line card 'input' sends 'cell' in data slot 'data_slot'.
  void send(int input, int64_t data_slot, const CellSend& cell);
  // Resolves every data slot whose grants must all be known by now.
  void tick();
  // DUT reset: cells still in flight are lost and data slots are numbered anew.
  void reset();

  int credit_free(int port) const;
  uint8_t credit_tag() const { return static_cast<uint8_t>(last_resolved_); }
  int64_t last_resolved() const { return last_resolved_; }
  int64_t resolve_delay() const { return resolve_delay_; }
  bool idle() const { return sends_.empty(); }
  size_t pending_data_slots() const { return sends_.size(); }
  int64_t oldest_pending() const { return sends_.empty() ? -1 : sends_.begin()->first; }

  std::vector<EgressBuffer> egress;
  int64_t link_delay = 0;  // added to the resolve delay for fiber on the grant links

 private:
  struct ConfigWord {
    int64_t data_slot = 0;
    int subslot       = 0;
    int64_t launch    = 0;
    std::array<uint8_t, lx::kMaxPorts> select{};
  };
  struct Ownership {
    std::vector<int> out_source[2];  // by sub-slot, or by matching with planes
    uint64_t idle_inputs[2] = {0, 0};
    int64_t slot = 0;
    std::array<int, 2> plane{};
    std::array<bool, 2> working{};
  };
  struct PlaneWord {
    int64_t data_slot = 0;
    int64_t launch    = 0;
    uint32_t planes   = 0;
    std::array<std::array<uint8_t, lx::kMaxPorts>, lx::kMaxPlanes> select{};
  };

  void resolve(const std::vector<ConfigWord>& words);
  bool switch_subslot(const ConfigWord& word, const std::vector<const CellSend*>& cells, const Ownership* owner,
                      std::vector<uint64_t>& switched);
  void deliver(int output, int input, const CellSend& cell, int64_t data_slot);
  void check_order(int output, int input, uint64_t origin, int64_t data_slot);
  void lose(const CellSend& cell);
  bool check_owner_lanes(const lx::MatchRecord& record, const Ownership& owner);
  void resolve_planes(const PlaneWord& word);
  bool switch_plane(const PlaneWord& word, int plane, const std::vector<const CellSend*>& cells,
                    const Ownership* owner, std::vector<uint64_t>& switched);

  Context& context_;
  std::deque<ConfigWord> words_;
  std::map<int64_t, std::vector<std::pair<int, CellSend>>> sends_;
  std::map<uint32_t, Ownership> owners_;
  int64_t config_count_  = 0;  // words since the start of the run
  int64_t last_resolved_ = 0;
  int64_t resolve_delay_ = 0;
  int64_t reset_cycle_   = -1;

  // Plane buses: the words not yet resolved, the word each bus holds and the data slot of its
  // launch, and the data slot up to which each input lane is busy
  std::deque<PlaneWord> plane_words_;
  std::array<std::array<uint8_t, lx::kMaxPorts>, lx::kMaxPlanes> held_select_{};
  std::array<std::array<uint8_t, lx::kMaxPorts>, lx::kMaxPlanes> held_parity_{};
  std::array<int64_t, lx::kMaxPlanes> plane_launch_slot_{};
  std::vector<std::array<int64_t, lx::kMaxPlanes>> lane_busy_;
};

}  // namespace lxtb

#endif  // LX_FABRIC_H
