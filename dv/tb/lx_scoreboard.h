// =============================================================================
// lx_scoreboard.h : output comparison and matching invariants
// =============================================================================

#ifndef LX_SCOREBOARD_H
#define LX_SCOREBOARD_H

#include <cstdint>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "lx_context.h"
#include "lx_dut.h"
#include "lx_tb_links.h"

namespace lxtb {

// Compares the outputs of one cycle but irq_o; returns an empty string when they agree.
std::string compare_outputs(const lx::Params& params, const lx::CycleOut& expected, const lx::CycleOut& seen);

struct HolFigures {
  uint64_t cells   = 0;
  double wait_sum  = 0.0;  // matchings from reaching HOL to the retiring one
  int64_t wait_max = 0;
  int wait_max_port = -1;
  std::vector<int64_t> port_max;
};

class Scoreboard {
 public:
  explicit Scoreboard(Context& context);
  ~Scoreboard();

  // One word of DUT grant link 'port'.
  void on_grant_word(int port, uint32_t word);
  // A matching of the reference model.
  void on_record(const lx::MatchRecord& record);
  // Called once per cycle with the model's run state.
  void tick(bool running);
  void reset();

  // Configuration words: a launch seen on the bus, and a reset that numbers them anew
  void on_config_launch();
  void reset_words();

  // Lead of each word from its launch to the boundary of its data slot, for the latest words
  // checked (data slot and lead, oldest first)
  const std::deque<std::pair<int64_t, int>>& word_leads() const { return word_leads_; }
  int64_t words_launched() const {
    return static_cast<int64_t>(launches_.size()) / context_.subslots() + words_checked_;
  }

  bool open_dump(const std::string& path);

  HolFigures hol;
  int64_t hol_bound = 0;           // checked when above 0
  uint64_t messages = 0;
  uint64_t matchings_checked = 0;
  uint64_t records  = 0;
  int64_t max_age   = 0;           // largest mc_age in the records
  uint64_t age_saturated_records = 0;
  uint64_t uc_pairs = 0;
  uint64_t mc_copies = 0;
  uint64_t subslot_uc_pairs[2] = {0, 0};
  uint64_t outputs_with_two_mc = 0;  // an output serving two multicast inputs in one matching
  uint64_t speedup_records     = 0;
  uint64_t double_voq_grants   = 0;  // one VOQ granted in both sub-slots
  uint64_t mc_second_subslot   = 0;  // inputs sending their HOL cell in sub-slot 1
  uint64_t mc_swapped          = 0;  // unicast-first placements that moved lx_mcsel's sub-slot 0 grant to 1
  std::array<uint64_t, lx::kMaxPlanes> plane_messages{};  // grant messages naming each plane for matching 0

 private:
  struct PortTrack {
    int64_t last_slot = -1;
    bool hol_valid   = false;
    uint8_t hol_seq  = 0;
    int64_t hol_first = 0;
    bool previous_valid = false;
    int64_t previous_slot = 0;
    GrantMessage previous;
  };
  struct DumpRow {
    uint64_t in_mask  = 0;
    uint64_t out_mask = 0;
    std::vector<uint64_t> requests;
  };
  struct Group {
    int count = 0;
    std::vector<GrantMessage> messages;
  };

  void check_matching(int64_t slot, const Group& group);
  void check_subslot_claims(int64_t slot, const Group& group);
  void check_message(int port, int64_t slot, const GrantMessage& message);
  bool check_speedup_fields(int port, int64_t slot, const GrantMessage& message);
  bool check_plane_field(int port, int64_t slot, const GrantMessage& message);
  bool check_subslots(const lx::MatchRecord& record);
  void note_boundaries(int port, int64_t slot, const GrantMessage& message);
  void check_words();

  Context& context_;
  std::vector<GrantDeframer> deframers_;
  std::vector<PortTrack> ports_;
  std::map<int64_t, Group> groups_;
  std::vector<uint32_t> last_age_;
  int64_t last_message_ = 0;
  int64_t running_since_ = -1;
  std::map<uint32_t, DumpRow> dump_rows_;
  FILE* dump_ = nullptr;

  // Configuration words by data slot, from 1 on, with the boundaries and cells that the grant
  // messages give for them
  std::deque<int64_t> launches_;   // launch cycles of the words not yet checked
  int64_t words_checked_ = 0;      // data slot of the last word checked
  std::map<int64_t, int64_t> boundaries_;
  std::set<int64_t> carrying_;
  std::deque<std::pair<int64_t, int>> word_leads_;
};

}  // namespace lxtb

#endif  // LX_SCOREBOARD_H
