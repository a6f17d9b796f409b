// =============================================================================
// lx_model.h : transaction-level reference model of the scheduler
// =============================================================================

#ifndef LX_MODEL_H
#define LX_MODEL_H

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

namespace lx {

constexpr int kMaxPorts  = 64;
constexpr int kMaxPlanes = 4;
constexpr int kEvents    = 13;

struct Params {
  int ports       = 64;
  int classes     = 4;
  int slot_cycles = 12;
  int planes      = 1;  // 1, 2 or 4
};

// ---- Event numbers ----------------------------------------------------------
enum Event : int {
  kCrcError     = 0,
  kSeqGap       = 1,
  kLaneDrop     = 2,
  kLaneSlip     = 3,
  kFieldError   = 4,
  kRefreshDrop  = 5,
  kVoqClamp     = 6,
  kCreditDrop   = 7,
  kCreditClip   = 8,
  kAnnounceDrop = 9,
  kResync       = 10,
  kSyncLoss     = 11,
  kLaunchLate   = 12,
};

// ---- Pins of one cycle ------------------------------------------------------

// Inputs of one clock cycle, as the DUT sees them in that cycle (sampled at the edge ending it).
struct CycleIn {
  bool rst_n    = true;                   // top-level rst_n level in this cycle
  bool sync_pin = false;                  // slot_sync_i level in this cycle
  std::array<uint32_t, kMaxPorts> ctl{};  // ctl_word_i[p]
  bool apb_write     = false;             // an APB write completes in this cycle
  uint16_t apb_addr  = 0;                 // (PSEL & PENABLE & PREADY & PWRITE)
  uint32_t apb_wdata = 0;
  uint8_t apb_strb   = 0;
  bool apb_read      = false;  // an APB read completes in this cycle
};

// Outputs of one clock cycle, as the DUT drives them in that cycle. Entries at PORTS or above
// are 0, and so are planes at PLANES or above. select, parity and xcfg_valid repeat plane 0.
struct CycleOut {
  std::array<uint32_t, kMaxPorts> gnt{};    // gnt_word_o[p]
  std::array<uint8_t, kMaxPorts> select{};  // xcfg_select_o[o]
  std::array<uint8_t, kMaxPorts> parity{};  // xcfg_parity_o[o]
  bool xcfg_valid = false;
  bool irq        = false;
  std::array<std::array<uint8_t, kMaxPorts>, kMaxPlanes> plane_select{};  // [plane][output]
  std::array<std::array<uint8_t, kMaxPorts>, kMaxPlanes> plane_parity{};
  std::array<bool, kMaxPlanes> plane_valid{};
};

// ---- Turn of a data slot ----------------------------------------------------

// Planes of the matchings of one data slot. working[k] is 1 when matching k has an enabled plane.
struct Turn {
  std::array<int, 2> plane{};
  std::array<bool, 2> working{};
};

// Turn of data slot x (modulo 65536) with K = 2 when 'speedup', under the plane enables given.
// With one plane both matchings use plane 0 and matching 1 works in speedup mode only.
Turn turn_of(int planes, uint32_t data_slot, bool speedup, uint32_t plane_enable);

// ---- Matching record --------------------------------------------------------

// Multicast view of one input after a matching (grant message word 2 to 6).
struct McStatus {
  bool hol             = false;  // input had a HOL cell in the matching
  bool grant           = false;  // some output serves the HOL cell
  bool retire          = false;  // the HOL cell retires with the matching
  uint8_t cls          = 0;
  uint8_t hol_seq      = 0;
  uint8_t expected_seq = 0;  // E after the announce of the slot is taken
  uint64_t served      = 0;
  uint64_t residue     = 0;  // residue left after the matching
};

// One sub-slot of a matching. The lx_ucm and lx_mcsel results are those before the merge.
struct SubSlotRecord {
  uint64_t out_mask = 0;                                   // outputs eligible in the sub-slot
  std::vector<std::array<uint8_t, kMaxPorts>> uc_request;  // [input][output] class mask
  std::vector<int> uc_match_port, uc_match_class;          // [input] lx_ucm pair, -1 if none
  std::vector<bool> uc_match_first;                        // [input]
  std::vector<int> mc_grant;                               // [output] lx_mcsel grant, -1 if none
  std::vector<int> out_source;                             // [output] final, -1 if unmatched
  std::vector<bool> out_mc;                                // [output]
  std::vector<int> uc_port, uc_class;                      // [input] final, -1 if none
  std::vector<bool> uc_first;                              // [input]
  std::vector<uint64_t> mc_served;                         // [input] outputs of the HOL cell
};

// What one matching decided, for scoreboards, reports and invariant checks. In speedup mode the
// fields from uc_request to mc_served describe sub-slot 0, and mc[i].served is the union of both.
struct MatchRecord {
  uint32_t slot      = 0;  // m
  uint32_t data_slot     = 0;  // m + 1 + D(m), modulo 65536
  bool owns_slot         = false;
  bool reserves_slot     = false;  // a CFG_LEAD rise took effect at b(m)
  uint32_t reserved_slot = 0;      // x0 of that rise
  uint32_t reserved_last = 0;      // x0 + T - 1, the last data slot it reserves (x0 with P = 1)
  bool mc_first      = false;
  // requests seen by M(m): req[i][o] bit c set when input i requests output o in class c
  // (the counters of section 6.3, before the eligibility masks below are applied)
  std::vector<std::array<uint8_t, kMaxPorts>> uc_request;  // [input][output] class mask
  uint64_t in_mask  = 0;                                   // eligibility
  uint64_t out_mask = 0;
  std::vector<uint64_t> mc_request;         // [input] request row (0 if not valid)
  std::vector<uint32_t> mc_weight, mc_age;  // [input]
  std::vector<int> out_source;              // [output] -1 if unmatched
  std::vector<bool> out_mc;                 // [output]
  std::vector<int> uc_port, uc_class;       // [input] -1 if none
  std::vector<uint64_t> mc_served;          // [input]

  // Additions
  uint64_t live_mask = 0;         // ports live in M(m)
  uint32_t delay     = 0;         // D(m), 1 to 7
  uint32_t mc_j      = 0;         // effective j, 0 to 64
  uint32_t rp        = 0;         // rotating pointer of M(m)
  int opi            = 0;         // output pointer index of M(m)
  std::vector<bool> uc_first;     // [input] final unicast pair was matched in iteration 1
  std::vector<uint32_t> mc_rank;  // [input] rank among valid inputs (0 if not valid)
  std::vector<McStatus> mc;       // [input] multicast status after M(m)
  std::vector<uint8_t> echo_seq;  // [input] seq echoed in the grant message of M(m)

  // Speedup-two mode. In normal mode sub[0] repeats the fields above and sub[1] is empty.
  bool speedup = false;
  std::array<SubSlotRecord, 2> sub;

  // Planes. With P >= 2 sub[k] describes matching k, carried on plane[k]; in_mask and out_mask
  // above are the unions over the matchings.
  std::array<int, 2> plane{};                       // turn.plane[k], 0 with P = 1
  std::array<bool, 2> working{};                    // turn.working[k]
  std::array<uint64_t, 2> in_match{}, out_match{};  // eligibility of matching k
};

// ---- Cycle-level model ------------------------------------------------------

class Model {
 public:
  explicit Model(const Params& params);
  ~Model();
  Model(const Model& other);
  Model& operator=(const Model& other);

  // One clock cycle. 'out' receives the outputs the DUT must show in this same cycle. These are
  // flop outputs, so they depend only on inputs of earlier cycles.
  void step(const CycleIn& in, CycleOut& out);

  // Expected APB behaviour in the current cycle (before step() of this cycle is called).
  bool pready(uint16_t addr, bool write) const;
  bool pslverr(uint16_t addr, bool write) const;
  uint32_t read(uint16_t addr) const;  // expected PRDATA of a read completing now

  // Records of matchings completed since the last call (each M(m) once, in order).
  std::vector<MatchRecord> take_matchings();

  // Plain state for tests and reports.
  bool running() const;
  uint32_t slot() const;  // current slot number
  uint32_t counter(int event) const;
  uint32_t plane_grants(int plane) const;  // PLANE_GRANTS[p]
  uint32_t voq_count(int input, int output, int cls) const;
  uint32_t credit(int output) const;

  // Additions
  const Params& params() const;
  bool in_reset() const;           // internal reset asserted in the current cycle
  bool init_busy() const;          // RAM clear running (STATUS.INIT_BUSY)
  uint32_t cycle_in_slot() const;  // c of the current cycle
  uint32_t slot_length() const;    // length of the current slot
  uint32_t planned_length(int ahead) const;  // slot 'ahead' after the current one, up to 8; S while stopped
  bool commit_pending() const;     // STATUS.COMMIT_PENDING
  bool lead_rise_pending() const;  // a CFG_LEAD rise waits for its reserved data slot
  uint32_t active_lead() const;    // lead latched at the latest boundary, for the next word
  uint64_t cycle_count() const;    // cycles stepped since construction
  uint64_t live_mask() const;      // ports no longer awaiting restart (grant messages)
  uint32_t int_status() const;
  uint32_t mc_queue_size(int input) const;
  uint32_t lane_phase(int port) const;
  bool speedup() const;  // MODE.SPEEDUP, the acting mode while running

  // Keep every MatchRecord from the matchings (default on). Tests that never call
  // take_matchings() can switch it off to save memory.
  void set_record_matchings(bool record);

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

// ---- Slot-level core --------------------------------------------------------

// Register values latched at b(m) for M(m), as they act (limits already applied or not).
struct SlotConfig {
  bool enable         = true;
  uint64_t in_enable  = ~0ull;
  uint64_t out_enable = ~0ull;
  uint32_t mc_j       = 8;  // above 64 acts as 64
  uint32_t weight_a   = 1;
  uint32_t weight_f   = 1;
  uint32_t mc_slots   = 8;  // above 16 acts as 16
  uint32_t cfg_delay  = 2;  // 0 acts as 1
  bool speedup        = false;  // acts only where slot_cycles >= 12
  uint32_t plane_enable = 0xF;  // planes at P or above are ignored
  std::array<uint64_t, kMaxPlanes> tx_lane_enable{~0ull, ~0ull, ~0ull, ~0ull};  // [plane] inputs
  std::array<uint64_t, kMaxPlanes> rx_lane_enable{~0ull, ~0ull, ~0ull, ~0ull};  // [plane] outputs
};

// Decoded update of one lane for one slot, after the field checks of the lane.
struct SlotUpdate {
  struct Increment {
    bool valid    = false;
    uint8_t port  = 0;
    uint8_t cls   = 0;
    uint8_t count = 0;
  };
  struct Refresh {
    bool valid     = false;
    uint8_t port   = 0;
    uint8_t cls    = 0;
    uint16_t count = 0;
  };
  struct Announce {
    bool valid      = false;
    uint8_t seq     = 0;
    uint8_t cls     = 0;
    uint64_t bitmap = 0;
  };
  bool valid      = false;  // the lane has a message for this slot
  bool restart    = false;  // this message is the restart message of the port
  uint8_t seq     = 0;
  uint8_t ack_tag = 0;
  Increment inc[2];
  Refresh refresh;
  uint8_t credit_free = 0;
  uint8_t credit_tag  = 0;
  Announce announce;
};

// Per-slot event counts of the slot-level decisions, one count per source. A clamp of pair
// (i, o) is raised with the last operation k of input i that names o, in cycle
// b(m) + 2 + 2k + (i mod 2), and voq_clamp_at counts the clamps of each of those cycles. Operation
// 4, the second grant of a speedup slot, exists only in speedup mode.
struct SlotEvents {
  uint32_t refresh_drop  = 0;
  uint32_t voq_clamp     = 0;
  uint32_t credit_drop   = 0;
  uint32_t credit_clip   = 0;
  uint32_t announce_drop = 0;
  std::array<uint32_t, 10> voq_clamp_at{};
};

// Slot-level core: one step() applies the updates of slot m and returns M(m).
class SlotCore {
 public:
  SlotCore(const Params& params, const SlotConfig& config);
  ~SlotCore();
  SlotCore(const SlotCore& other);
  SlotCore& operator=(const SlotCore& other);

  // Values latched for the next matching.
  void configure(const SlotConfig& config);
  const SlotConfig& config() const;

  // The next step() reserves data slot x0 for a CFG_LEAD rise (section 11.2), and with P >= 2
  // the T data slots from x0, which it reports in its record.
  void reserve_data_slot();

  // Updates of slot m, one per port (missing entries are empty), then M(m) and the state after it.
  MatchRecord step(const std::vector<SlotUpdate>& updates);
  const SlotEvents& events() const;  // events of the last step()

  uint32_t next_slot() const;  // m of the next step()
  uint64_t live_mask() const;
  uint32_t voq_count(int input, int output, int cls) const;
  uint32_t credit(int output) const;
  uint32_t mc_queue_size(int input) const;
  uint32_t mc_expected_seq(int input) const;

  // Multicast selection written as j sequential iterations with granted outputs masked out,
  // for cross-checks of the rank form. Returns the grant of each output, -1 if none.
  static std::vector<int> sequential_wrrm(int ports, const std::vector<uint64_t>& request,
                                          const std::vector<uint32_t>& weight, uint32_t rp,
                                          uint32_t j);
  // The rank form used by the core, same arguments.
  static std::vector<int> rank_wrrm(int ports, const std::vector<uint64_t>& request,
                                    const std::vector<uint32_t>& weight, uint32_t rp, uint32_t j);

  // Both forms with output capacity: outputs in 'second' take up to two inputs, as in speedup
  // mode. Returns the grant of each output in sub-slot 0 and in sub-slot 1, -1 if none.
  using SubSlotGrant = std::array<std::vector<int>, 2>;
  static SubSlotGrant sequential_wrrm(int ports, const std::vector<uint64_t>& request,
                                      const std::vector<uint32_t>& weight, uint32_t rp, uint32_t j,
                                      uint64_t second);
  static SubSlotGrant rank_wrrm(int ports, const std::vector<uint64_t>& request,
                                const std::vector<uint32_t>& weight, uint32_t rp, uint32_t j,
                                uint64_t second);

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
  friend class Model;
};

// CRC-16 (0x1021, init 0xFFFF, no reflection) over 32-bit words, most significant bit first.
uint16_t crc16_word(uint16_t crc, uint32_t word);
uint16_t crc16_half(uint16_t crc, uint16_t half);
uint16_t crc16_bytes(const uint8_t* data, int length);

}  // namespace lx

#endif  // LX_MODEL_H
