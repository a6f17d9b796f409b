// =============================================================================
// lx_model_test.cpp : self-test of the reference model
// =============================================================================

#include "lx_model.h"

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>

namespace {

// ---- Test bookkeeping -------------------------------------------------------
int passed_count = 0;
int failed_count = 0;
std::string failure;
std::string only;  // run only the tests whose names start with this

#define EXPECT(condition)                                                                \
  do {                                                                                   \
    if (!(condition) && failure.empty()) {                                               \
      failure = std::string(__FILE__) + ":" + std::to_string(__LINE__) + " " #condition; \
    }                                                                                    \
  } while (0)

void run(const char* name, const std::function<void()>& body) {
  if (std::strncmp(name, only.c_str(), only.size()) != 0) return;
  failure.clear();
  body();
  if (failure.empty()) {
    ++passed_count;
    std::printf("PASS %s\n", name);
  } else {
    ++failed_count;
    std::printf("FAIL %s: %s\n", name, failure.c_str());
  }
}

// ---- Request message encoder ------------------------------------------------
struct Request {
  uint8_t seq         = 0;
  uint8_t ack_tag     = 0;
  int inc_port[2]     = {0, 0};
  int inc_class[2]    = {0, 0};
  int inc_count[2]    = {0, 0};
  uint8_t credit_free = 0;
  bool refresh        = false;
  int refresh_port    = 0;
  int refresh_class   = 0;
  int refresh_count   = 0;
  uint8_t credit_tag  = 0;
  bool restart_ack    = false;
  bool announce       = false;
  uint64_t bitmap     = 0;
  int mc_seq          = 0;
  int mc_class        = 0;
};

std::vector<uint32_t> encode(const Request& request, bool corrupt = false) {
  std::vector<uint32_t> word(6, 0);
  word[0] = (0xFB5Au << 16) | (static_cast<uint32_t>(request.seq) << 8) | request.ack_tag;
  word[1] = (static_cast<uint32_t>(request.inc_port[0] & 0x3F) << 26) |
            (static_cast<uint32_t>(request.inc_class[0] & 3) << 24) |
            (static_cast<uint32_t>(request.inc_count[0] & 0xF) << 20) |
            (static_cast<uint32_t>(request.inc_port[1] & 0x3F) << 14) |
            (static_cast<uint32_t>(request.inc_class[1] & 3) << 12) |
            (static_cast<uint32_t>(request.inc_count[1] & 0xF) << 8) | request.credit_free;
  word[2] = (static_cast<uint32_t>(request.refresh) << 31) |
            (static_cast<uint32_t>(request.refresh_port & 0x3F) << 25) |
            (static_cast<uint32_t>(request.refresh_class & 3) << 23) |
            (static_cast<uint32_t>(request.refresh_count & 0xFFF) << 11) |
            (static_cast<uint32_t>(request.credit_tag) << 3) |
            (static_cast<uint32_t>(request.restart_ack) << 2);
  word[3] = static_cast<uint32_t>(request.bitmap >> 32);
  word[4] = static_cast<uint32_t>(request.bitmap);
  word[5] = (static_cast<uint32_t>(request.announce) << 31) |
            (static_cast<uint32_t>(request.mc_seq & 0xF) << 27) |
            (static_cast<uint32_t>(request.mc_class & 3) << 25);
  uint16_t crc = 0xFFFF;
  for (int index = 0; index < 5; ++index) crc = lx::crc16_word(crc, word[index]);
  crc = lx::crc16_half(crc, static_cast<uint16_t>(word[5] >> 16));
  word[5] |= corrupt ? static_cast<uint16_t>(crc ^ 1) : crc;
  return word;
}

// ---- Grant message decoder --------------------------------------------------
struct Grant {
  uint64_t start_cycle = 0;
  std::array<uint32_t, 8> word{};
  bool crc_good() const {
    uint16_t crc = 0xFFFF;
    for (int index = 0; index < 7; ++index) crc = lx::crc16_word(crc, word[index]);
    crc = lx::crc16_half(crc, static_cast<uint16_t>(word[7] >> 16));
    return crc == (word[7] & 0xFFFF);
  }
  int slot_tag() const { return (word[0] >> 8) & 0xFF; }
  int data_tag() const { return word[0] & 0xFF; }
  int echo_seq() const { return word[1] >> 24; }
  bool restart() const { return (word[1] >> 23) & 1; }
  bool uc_valid() const { return (word[1] >> 22) & 1; }
  int uc_port() const { return (word[1] >> 16) & 0x3F; }
  int uc_class() const { return (word[1] >> 14) & 3; }
  int offset() const { return (word[1] >> 8) & 0x3F; }
  int ds_delay() const { return static_cast<int8_t>(word[1] & 0xFF); }
  int expected_seq() const { return (word[2] >> 19) & 0xF; }
  uint64_t served() const { return (static_cast<uint64_t>(word[3]) << 32) | word[4]; }
  uint64_t residue() const { return (static_cast<uint64_t>(word[5]) << 32) | word[6]; }
};

// ---- Cycle bench ------------------------------------------------------------
const std::array<uint8_t, 64> kNoSelects{};

struct Bench {
  lx::Params params;
  lx::Model model;
  lx::CycleIn in;
  lx::CycleOut out;
  uint64_t cycle = 0;
  std::vector<std::deque<uint32_t>> lane_words;
  std::vector<int> receive_position;
  std::vector<Grant> receiving;
  std::vector<std::vector<Grant>> grants;
  std::vector<uint64_t> config_cycles;
  std::vector<std::array<uint8_t, 64>> config_selects;
  struct PlaneWord {
    uint64_t cycle = 0;
    int plane      = 0;
    std::array<uint8_t, 64> select{}, parity{};
  };
  std::vector<PlaneWord> plane_words;
  std::function<void(Bench&)> before_cycle;

  explicit Bench(const lx::Params& p)
      : params(p),
        model(p),
        lane_words(p.ports),
        receive_position(p.ports, 0),
        receiving(p.ports),
        grants(p.ports) {}

  int slot_cycles() const { return params.slot_cycles; }

  void step() {
    if (before_cycle) before_cycle(*this);
    for (int port = 0; port < params.ports; ++port) {
      if (lane_words[port].empty()) {
        in.ctl[port] = 0x07070707;
      } else {
        in.ctl[port] = lane_words[port].front();
        lane_words[port].pop_front();
      }
    }
    model.step(in, out);
    for (int port = 0; port < params.ports; ++port) {
      uint32_t word = out.gnt[port];
      int& position = receive_position[port];
      if (position == 0) {
        if ((word >> 16) == 0xFB5C) {
          receiving[port].start_cycle = cycle;
          receiving[port].word[0]     = word;
          position                    = 1;
        }
      } else {
        receiving[port].word[position++] = word;
        if (position == 8) {
          grants[port].push_back(receiving[port]);
          position = 0;
        }
      }
    }
    if (out.xcfg_valid) {
      config_cycles.push_back(cycle);
      config_selects.push_back(out.select);
    }
    EXPECT(out.plane_select[0] == out.select && out.plane_parity[0] == out.parity &&
           out.plane_valid[0] == out.xcfg_valid);
    for (int plane = 0; plane < lx::kMaxPlanes; ++plane) {
      if (plane >= params.planes) {
        EXPECT(!out.plane_valid[plane] && out.plane_select[plane] == kNoSelects);
        continue;
      }
      if (!out.plane_valid[plane]) continue;
      plane_words.push_back({cycle, plane, out.plane_select[plane], out.plane_parity[plane]});
    }
    in.apb_write = false;
    in.apb_read  = false;
    ++cycle;
  }

  void steps(int count) {
    for (int index = 0; index < count; ++index) step();
  }

  void reset() {
    in.rst_n = false;
    steps(3);
    in.rst_n = true;
  }

  void write(uint16_t address, uint32_t data, uint8_t strobe = 0xF) {
    while (!model.pready(address, true)) step();
    in.apb_write = true;
    in.apb_addr  = address;
    in.apb_wdata = data;
    in.apb_strb  = strobe;
    step();
  }

  uint32_t read(uint16_t address) {
    while (!model.pready(address, false)) step();
    uint32_t value = model.read(address);
    in.apb_read    = true;
    in.apb_addr    = address;
    step();
    return value;
  }

  // Steps until the next cycle is the boundary of a running slot.
  void to_boundary() {
    do {
      step();
    } while (!(model.running() && model.cycle_in_slot() == 0));
  }

  // Enables, commits and starts the timebase with a sync pulse. Returns the cycle of b(0).
  uint64_t start(uint32_t timing = 2, uint32_t mc_ctrl = 0x00081108, uint32_t quiet = 0,
                 uint32_t mode = 0) {
    while (model.init_busy() || model.in_reset()) step();
    if (mode) write(0x028, mode);
    write(0x01C, timing);
    write(0x020, mc_ctrl);
    write(0x024, quiet);
    write(0x008, 1);
    write(0x00C, 1);
    while (model.read(0x010) & 1) step();
    in.sync_pin   = true;
    uint64_t rise = cycle;
    steps(2);
    in.sync_pin = false;
    while (!model.running()) step();
    return rise + 3;
  }

  void send(int port, const std::vector<uint32_t>& words) {
    for (uint32_t word : words) lane_words[port].push_back(word);
  }
};

// ---- CRC --------------------------------------------------------------------
void test_crc() {
  const char* text = "123456789";
  EXPECT(lx::crc16_bytes(reinterpret_cast<const uint8_t*>(text), 9) == 0x29B1);
  uint32_t first = 0x31323334, second = 0x35363738;
  uint16_t crc      = lx::crc16_word(lx::crc16_word(0xFFFF, first), second);
  uint8_t last      = '9';
  crc               = lx::crc16_half(crc, static_cast<uint16_t>(last << 8));
  uint8_t bytes[10] = {'1', '2', '3', '4', '5', '6', '7', '8', '9', 0};
  EXPECT(crc == lx::crc16_bytes(bytes, 10));
}

// ---- Hand-worked multicast selection ----------------------------------------
void test_wrrm_hand() {
  std::vector<uint64_t> request = {0b0011, 0b0110, 0b1000, 0b0001};
  std::vector<uint32_t> weight  = {5, 7, 5, 1};
  auto check                    = [&](uint32_t j, std::vector<int> expected) {
    EXPECT(lx::SlotCore::rank_wrrm(4, request, weight, 1, j) == expected);
    EXPECT(lx::SlotCore::sequential_wrrm(4, request, weight, 1, j) == expected);
  };
  check(0, {3, 0, 1, 2});
  check(1, {3, 1, 1, 2});
  check(2, {3, 1, 1, 2});
  check(3, {0, 1, 1, 2});
  check(64, {0, 1, 1, 2});
  check(100, {0, 1, 1, 2});

  // input 4 ranks second but loses its only output to input 5, so it uses up no iteration
  request = {0b001100, 0b010000, 0b110000, 0b000100, 0b000001, 0b000011};
  weight  = {1, 2, 3, 7, 8, 9};
  auto six = [&](uint32_t j, std::vector<int> expected) {
    EXPECT(lx::SlotCore::rank_wrrm(6, request, weight, 0, j) == expected);
    EXPECT(lx::SlotCore::sequential_wrrm(6, request, weight, 0, j) == expected);
  };
  six(0, {4, 5, 3, 0, 1, 2});
  six(1, {5, 5, 0, 0, 1, 2});
  six(2, {5, 5, 3, 0, 1, 2});
  six(3, {5, 5, 3, 0, 2, 2});
  six(4, {5, 5, 3, 0, 2, 2});
  six(5, {5, 5, 3, 0, 2, 2});
}

// ---- Sequential and rank forms agree ----------------------------------------
void test_wrrm_random() {
  std::mt19937_64 random(7);
  for (int trial = 0; trial < 20000; ++trial) {
    int ports    = 8 + static_cast<int>(random() % 57);
    uint64_t all = ports == 64 ? ~0ull : ((1ull << ports) - 1);
    std::vector<uint64_t> request(ports, 0);
    std::vector<uint32_t> weight(ports, 0);
    int style = trial % 4;
    for (int input = 0; input < ports; ++input) {
      if (random() % 4 == 0) continue;
      uint64_t row = 0;
      int fanout   = 1 + static_cast<int>(random() % 6);
      for (int index = 0; index < fanout; ++index) row |= 1ull << (random() % ports);
      if (style == 1) row = all;
      request[input] = row & all;
      weight[input]  = style == 2 ? 40 : static_cast<uint32_t>(random() % 24);
    }
    uint32_t rp = static_cast<uint32_t>(random() % ports);
    uint32_t j  = static_cast<uint32_t>(random() % 70);
    auto rank   = lx::SlotCore::rank_wrrm(ports, request, weight, rp, j);
    auto serial = lx::SlotCore::sequential_wrrm(ports, request, weight, rp, j);
    EXPECT(rank == serial);
    for (int output = 0; output < ports; ++output) {
      bool requested = false;
      for (int input = 0; input < ports; ++input) requested |= (request[input] >> output) & 1;
      EXPECT(requested == (rank[output] >= 0));
      if (rank[output] >= 0) EXPECT((request[rank[output]] >> output) & 1);
    }
    if (!failure.empty()) return;
  }
}

// ---- Slot-level helpers -----------------------------------------------------
lx::SlotUpdate restart_update(uint8_t free, uint8_t tag) {
  lx::SlotUpdate update;
  update.valid       = true;
  update.restart     = true;
  update.credit_free = free;
  update.credit_tag  = tag;
  return update;
}

// ---- Hand-worked unicast matching -------------------------------------------
void test_unicast_hand() {
  lx::Params params{4, 2, 12};
  lx::SlotCore core(params, lx::SlotConfig{});
  std::vector<lx::SlotUpdate> updates(4);
  for (auto& update : updates) update = restart_update(20, 0);
  core.step(updates);  // M(0)

  // inputs 0 and 1 each request outputs 0 and 1 at class 1, input 2 requests output 0 at class 0
  for (auto& update : updates) update = lx::SlotUpdate{};
  for (int input = 0; input < 2; ++input) {
    updates[input].valid       = true;
    updates[input].credit_tag  = 0;
    updates[input].credit_free = 20;
    updates[input].inc[0]      = {true, 0, 1, 5};
    updates[input].inc[1]      = {true, 1, 1, 5};
  }
  updates[2].valid       = true;
  updates[2].credit_free = 20;
  updates[2].inc[0]      = {true, 0, 0, 3};
  updates[3].valid       = true;
  updates[3].credit_free = 20;
  auto first             = core.step(updates);  // M(1), requests not yet visible
  EXPECT(first.out_source == std::vector<int>({-1, -1, -1, -1}));
  EXPECT(core.voq_count(0, 0, 1) == 5 && core.voq_count(2, 0, 0) == 3);

  for (auto& update : updates) update = lx::SlotUpdate{};
  // M(2): output 0 grants input 0 (class 1 over class 0), output 1 grants input 0, input 0 takes
  // output 0; second iteration gives output 1 to input 1.
  auto second = core.step(updates);
  EXPECT(second.uc_port == std::vector<int>({0, 1, -1, -1}));
  EXPECT(second.uc_class == std::vector<int>({1, 1, -1, -1}));
  EXPECT(second.uc_first == std::vector<bool>({true, false, false, false}));
  EXPECT(second.uc_request[2][0] == 1 && second.uc_request[0][1] == 2);

  // M(3): g[0][1] = 1 and a[0][1] = 1 now, so the pairs swap, both in iteration 1.
  auto third = core.step(updates);
  EXPECT(third.uc_port == std::vector<int>({1, 0, -1, -1}));
  EXPECT(third.uc_first == std::vector<bool>({true, true, false, false}));
  EXPECT(core.voq_count(0, 0, 1) == 4 && core.voq_count(1, 1, 1) == 4 &&
         core.voq_count(0, 1, 1) == 5);

  // credits: 20 at the report of slot 1, less one grant per slot since
  EXPECT(core.credit(0) == 18 && core.credit(1) == 18 && core.credit(2) == 20);
}

// ---- Multicast through the slot core ----------------------------------------
void test_multicast_core() {
  lx::Params params{8, 1, 12};
  lx::SlotConfig config;
  config.mc_j     = 8;
  config.mc_slots = 16;
  lx::SlotCore core(params, config);
  std::vector<lx::SlotUpdate> updates(8);
  for (int port = 0; port < 8; ++port) {
    updates[port]                 = restart_update(50, 0);
    updates[port].announce.valid  = port < 2;
    updates[port].announce.seq    = 0;
    updates[port].announce.bitmap = port == 0 ? 0xFF : 0x03;
  }
  auto record = core.step(updates);  // M(0): restart and announce
  EXPECT(core.mc_queue_size(0) == 1 && core.mc_expected_seq(0) == 1);
  for (auto& update : updates) update = lx::SlotUpdate{};

  // M(1): input 1 (fanout 2) outweighs input 0 (fanout 8) and takes outputs 0 and 1.
  record = core.step(updates);
  EXPECT(record.mc_weight[0] == 0 && record.mc_weight[1] == 6);
  EXPECT(record.mc_served[1] == 0x03 && record.mc_served[0] == 0xFC);
  EXPECT(record.mc[1].retire && !record.mc[0].retire && record.mc[0].residue == 0x03);

  // M(2): input 0 finishes the residue and retires.
  record = core.step(updates);
  EXPECT(record.mc_served[0] == 0x03 && record.mc[0].retire && record.mc_age[0] == 1);
  EXPECT(core.mc_queue_size(0) == 0);

  // out-of-order announce is dropped, in-order one accepted
  updates[3].valid           = true;
  updates[3].credit_free     = 50;
  updates[3].credit_tag      = static_cast<uint8_t>(record.data_slot);
  updates[3].announce.valid  = true;
  updates[3].announce.seq    = 4;
  updates[3].announce.bitmap = 0x10;
  core.step(updates);
  EXPECT(core.events().announce_drop == 1 && core.mc_queue_size(3) == 0);
}

// ---- Refresh with grants in flight ------------------------------------------
void test_refresh() {
  lx::Params params{4, 1, 12};
  lx::SlotCore core(params, lx::SlotConfig{});
  std::vector<lx::SlotUpdate> updates(4);
  for (auto& update : updates) update = restart_update(100, 0);
  updates[0].inc[0] = {true, 2, 0, 10};
  core.step(updates);  // M(0), counter 10
  for (auto& update : updates) update = lx::SlotUpdate{};
  core.step(updates);  // M(1) grants (0, 2)
  core.step(updates);  // M(2) grants again, counter 9
  EXPECT(core.voq_count(0, 2, 0) == 9);

  // refresh acknowledging M(0): the grants of M(1) and M(2) are in flight
  updates[0].valid       = true;
  updates[0].credit_free = 100;
  updates[0].credit_tag  = 3;
  updates[0].ack_tag     = 0;
  updates[0].refresh     = {true, 2, 0, 7};
  core.step(updates);  // slot 3
  EXPECT(core.voq_count(0, 2, 0) == 5);

  // ack tag older than the history
  updates[0].ack_tag = 200;
  core.step(updates);
  EXPECT(core.events().refresh_drop == 1 && core.voq_count(0, 2, 0) == 4);

  // refresh below the grants in flight clamps
  updates[0].ack_tag       = 0;
  updates[0].refresh.count = 1;
  core.step(updates);
  EXPECT(core.voq_count(0, 2, 0) == 0 && core.events().voq_clamp == 1);

  // the refresh is the last operation of input 0 on output 2, so the clamp is raised in
  // b(m) + 2 + 2·3 + 0
  EXPECT(core.events().voq_clamp_at[6] == 1);
}

// ---- Reset, init busy and commit
// -----------------------------------------------------------------
void test_reset_and_commit() {
  lx::Params params{8, 2, 10};
  Bench bench(params);
  bench.in.rst_n = false;
  bench.steps(4);
  EXPECT(!bench.model.pready(0, false));
  bench.in.rst_n   = true;
  uint64_t release = bench.cycle;
  // PREADY is registered, so it stays low in the first cycle after the clear too
  while (!bench.model.pready(0, false)) bench.step();
  EXPECT(bench.cycle == release + 3 + 2 * 8);
  EXPECT(bench.model.read(0x000) == 0x4C580100);
  EXPECT(bench.model.read(0x004) == (8u | (2u << 8) | (10u << 16)));
  EXPECT(bench.model.read(0x018) == 0x00100301);
  EXPECT(bench.model.read(0x024) == 16);
  EXPECT(bench.model.pslverr(0x02C, false) && !bench.model.pslverr(0x024, false));
  EXPECT(!bench.model.pslverr(0x11C, false));
  EXPECT(bench.model.pslverr(0x120, false));

  // a commit waits for the first boundary at least two cycles after it
  bench.write(0x01C, 0x0305);
  bench.write(0x00C, 1);
  EXPECT(!bench.model.pready(0x01C, true) && !bench.model.pready(0x00C, true));
  EXPECT(bench.model.pready(0x044, true) && bench.model.pready(0x01C, false));
  EXPECT(bench.model.read(0x010) & 1);
  while (bench.model.read(0x010) & 1) bench.step();
  EXPECT(bench.model.cycle_in_slot() == 0);
  EXPECT(bench.model.read(0x01C) == 0x0305);
  bench.write(0x020, 0xFFFFFFFF, 0x1);
  EXPECT(bench.model.read(0x020) == 0x00081F7F);
}

// ---- Start, grant launch, configuration launch and restart
// ----------------------------------------
void test_start_and_launch() {
  lx::Params params{8, 2, 12};
  Bench bench(params);
  bench.reset();
  uint64_t b0 = bench.start(0x0302);  // CFG_DELAY 2, CFG_LEAD 3
  EXPECT(bench.cycle == b0 && bench.model.slot() == 0 && bench.model.cycle_in_slot() == 0);
  EXPECT(bench.model.read(0x010) & 2);

  // restart handshake of every port, last word at cycle 5 of slot 0
  for (int port = 0; port < 8; ++port) {
    Request request;
    request.seq          = 40;
    request.restart_ack  = true;
    request.credit_free  = 30;
    request.credit_tag   = 0;
    request.inc_port[0]  = (port + 1) % 8;
    request.inc_class[0] = 1;
    request.inc_count[0] = 3;
    bench.send(port, encode(request));
  }
  bench.steps(12 * 6);

  for (int port = 0; port < 8; ++port) {
    auto& list = bench.grants[port];
    EXPECT(list.size() >= 5);
    for (size_t index = 0; index < list.size() && index < 5; ++index) {
      const Grant& grant = list[index];
      EXPECT(grant.crc_good());
      EXPECT(grant.start_cycle == b0 + 12 * (index + 1) + 2);
      EXPECT(grant.slot_tag() == static_cast<int>(index));
      EXPECT(grant.data_tag() == static_cast<int>(index + 3));
      EXPECT(grant.ds_delay() == 2 * 12 - 2);
      EXPECT(grant.restart() == (index < 2));
      EXPECT(grant.echo_seq() == (index == 0 ? 0 : 40));
      EXPECT(grant.expected_seq() == 0);
      // the increments of the restart message are first seen by M(2), the first live matching
      EXPECT(grant.uc_valid() == (index >= 2 && index <= 4));
      if (grant.uc_valid()) EXPECT(grant.uc_port() == (port + 1) % 8 && grant.uc_class() == 1);
    }
  }
  EXPECT(bench.model.voq_count(5, 6, 1) == 0);

  // one configuration word per data slot from 1 on, CFG_LEAD cycles before the boundary
  EXPECT(bench.config_cycles.size() >= 6);
  for (size_t index = 0; index < bench.config_cycles.size(); ++index) {
    EXPECT(bench.config_cycles[index] == b0 + 12 * (index + 1) - 3);
  }
  // data slot 5 carries M(2): output o selects input o - 1
  EXPECT(bench.config_selects.size() >= 5);
  for (int output = 0; output < 8 && bench.config_selects.size() >= 5; ++output) {
    EXPECT(bench.config_selects[4][output] == (output + 7) % 8);
    EXPECT(bench.config_selects[3][output] == 0);
  }
  EXPECT(bench.model.credit(3) == 27);
  EXPECT(bench.model.live_mask() == 0xFF);
}

// ---- Quiet slots after b(0)
// ----------------------------------------------------------------------------
void test_quiet_slots() {
  lx::Params params{8, 1, 10};
  Bench bench(params);
  bench.reset();
  bench.start(2, 0x00081108, 2);

  // Acknowledgements ending in slots 0 and 1 are ignored but set LANE_PHASE
  auto acknowledge = [&](uint8_t seq) {
    for (int port = 0; port < 8; ++port) {
      Request request;
      request.seq          = seq;
      request.restart_ack  = true;
      request.credit_free  = 30;
      request.inc_port[0]  = (port + 1) % 8;
      request.inc_count[0] = 1;
      bench.send(port, encode(request));
    }
  };
  acknowledge(40);
  bench.to_boundary();
  acknowledge(41);
  bench.to_boundary();
  EXPECT(bench.model.slot() == 2 && bench.model.live_mask() == 0);
  EXPECT(bench.model.lane_phase(3) == (0x100u | 5));

  // The first acknowledgement ending in slot Q restarts the port, so M(Q + 2) is the first live
  acknowledge(42);
  bench.steps(10 * 6);
  for (int port = 0; port < 8; ++port) {
    auto& list = bench.grants[port];
    EXPECT(list.size() >= 6);
    for (size_t index = 0; index < list.size() && index < 6; ++index) {
      EXPECT(list[index].restart() == (index < 4));
      EXPECT(list[index].echo_seq() == (index < 3 ? 0 : 42));
      EXPECT(list[index].uc_valid() == (index == 4));
    }
  }
  for (int event = 0; event < lx::kEvents; ++event) EXPECT(bench.model.counter(event) == 0);
}

// ---- Multicast fields of the grant message ----------------------------------
void test_multicast_grant() {
  lx::Params params{8, 4, 10};
  Bench bench(params);
  bench.reset();
  bench.start();
  for (int port = 0; port < 8; ++port) {
    Request request;
    request.restart_ack = true;
    request.credit_free = 5;
    if (port == 0) {
      request.announce = true;
      request.bitmap   = 0x0000000100000106ull;  // bits 8 and 32 lie above PORTS and are cleared
      request.mc_class = 3;
    }
    bench.send(port, encode(request));
  }
  bench.steps(10 * 5);
  auto& list = bench.grants[0];
  EXPECT(list.size() >= 4);
  if (list.size() < 4) return;
  EXPECT(list[1].expected_seq() == 1 && !((list[1].word[2] >> 29) & 1));
  const Grant& grant = list[2];
  EXPECT((grant.word[2] >> 29) == 7);  // grant, retire, hol
  EXPECT(((grant.word[2] >> 27) & 3) == 3 && ((grant.word[2] >> 23) & 0xF) == 0);
  EXPECT(grant.expected_seq() == 1);
  EXPECT(grant.served() == 0x6 && grant.residue() == 0);
  EXPECT(list[3].word[2] == (1u << 19) && list[3].served() == 0);
  EXPECT(bench.model.counter(lx::kFieldError) == 0);
}

// ---- Lane cut-off, slip, drop, CRC and sequence gap
// -----------------------------------------------
void test_lane_buffer() {
  lx::Params params{8, 1, 12};
  Bench bench(params);
  bench.reset();
  uint64_t b0 = bench.start();

  Request request;
  request.restart_ack = true;
  request.seq         = 0;
  request.credit_free = 10;
  bench.send(0, encode(request));
  bench.to_boundary();  // b(1)

  // last word at b(2) - 3 is applied in slot 2, one at b(3) - 2 in slot 4
  request.restart_ack = false;
  uint64_t b1         = bench.cycle;
  bench.steps(12 - 3 - 5);
  request.seq = 1;
  bench.send(0, encode(request));
  bench.steps(6);
  EXPECT(bench.cycle == b1 + 10);
  bench.steps(7);
  request.seq = 2;
  bench.send(0, encode(request));
  bench.steps(12 * 6);

  auto& list = bench.grants[0];
  EXPECT(list.size() >= 5);
  // echo of M(m) is the latest seq applied in slot m or earlier
  EXPECT(list[0].echo_seq() == 0 && list[1].echo_seq() == 0 && list[2].echo_seq() == 1);
  EXPECT(list[3].echo_seq() == 1 && list[4].echo_seq() == 2);
  EXPECT(bench.model.counter(lx::kLaneSlip) == 0 && bench.model.counter(lx::kSeqGap) == 0);
  EXPECT(bench.model.read(0x200) == (0x100u | 10u));

  // three messages in one slot of 12 cycles: not possible, so shorten by bursts over two slots
  bench.to_boundary();
  for (int index = 0; index < 4; ++index) {
    request.seq = static_cast<uint8_t>(3 + index);
    bench.send(0, encode(request));
  }
  bench.steps(24);
  EXPECT(bench.model.counter(lx::kLaneSlip) >= 1);

  // bad CRC and a gap
  request.seq = 20;
  bench.send(0, encode(request, true));
  bench.send(0, encode(request));
  bench.steps(30);
  EXPECT(bench.model.counter(lx::kCrcError) == 1);
  EXPECT(bench.model.counter(lx::kSeqGap) == 1);
  EXPECT(bench.model.read(0x040) & ((1u << lx::kCrcError) | (1u << lx::kSeqGap)));
  (void)b0;
}

// ---- Launch offset steps and CFG_DELAY changes
// ---------------------------------------------------
void test_offset_and_delay() {
  lx::Params params{8, 1, 12};
  Bench bench(params);
  bench.reset();
  uint64_t b0 = bench.start();
  bench.model.take_matchings();

  bench.write(0x100, 20);
  bench.write(0x00C, 1);
  bench.steps(12 * 3);
  bench.write(0x100, 0);
  bench.write(0x01C, 5);
  bench.write(0x00C, 1);
  bench.steps(12 * 4);
  bench.write(0x01C, 1);
  bench.write(0x00C, 1);
  bench.steps(12 * 12);

  // offsets rise at once and fall by S - 1 - 8 = 3 per slot, messages never overlap
  auto& list        = bench.grants[0];
  uint64_t previous = 0;
  std::vector<int> offsets;
  for (const Grant& grant : list) {
    uint64_t base = b0 + 12 * static_cast<uint64_t>(grant.slot_tag() + 1);
    EXPECT(grant.start_cycle == base + 2 + grant.offset());
    EXPECT(previous == 0 || grant.start_cycle >= previous + 8);
    previous = grant.start_cycle;
    if (offsets.empty() || offsets.back() != grant.offset()) offsets.push_back(grant.offset());
  }
  EXPECT(offsets == std::vector<int>({20, 17, 14, 11, 8, 5, 2, 0}));

  // a rise of CFG_DELAY by 3 leaves 3 empty words, a fall by 4 gives 4 matchings no data slot
  int not_owned = 0;
  for (const auto& record : bench.model.take_matchings()) not_owned += record.owns_slot ? 0 : 1;
  EXPECT(not_owned == 4);
  for (size_t index = 1; index < bench.config_cycles.size(); ++index) {
    EXPECT(bench.config_cycles[index] == bench.config_cycles[index - 1] + 12);
  }
  EXPECT(bench.config_cycles.size() >= 15);
}

// ---- CFG_LEAD rise and its reserved data slot ---------------------------------
// Every port sends one message per slot with one cell to the next port, so that every owned
// data slot carries cells.
void feed_permutation(Bench& bench) {
  auto seq           = std::make_shared<std::vector<uint8_t>>(bench.params.ports, 0);
  bench.before_cycle = [seq](Bench& b) {
    if (!b.model.running() || b.model.cycle_in_slot() != 3) return;
    for (int port = 0; port < b.params.ports; ++port) {
      const auto& list = b.grants[port];
      Request request;
      request.seq          = (*seq)[port]++;
      request.restart_ack  = b.model.slot() < 2;
      request.credit_free  = 40;
      request.credit_tag   = list.empty() ? 0 : static_cast<uint8_t>(list.back().data_tag());
      request.inc_port[0]  = (port + 1) % b.params.ports;
      request.inc_count[0] = 1;
      b.send(port, encode(request));
    }
  };
}

// Writes TIMING and COMMIT at the start of a slot, the next one unless 'now', and returns the
// slot at whose boundary the commit takes effect.
uint32_t commit_timing(Bench& bench, uint32_t timing, bool now = false) {
  if (!now) bench.to_boundary();
  bench.write(0x01C, timing);
  bench.write(0x00C, 1);
  while (bench.model.commit_pending()) bench.step();
  return bench.model.slot();
}

struct LeadRun {
  std::map<uint32_t, lx::MatchRecord> records;
  uint64_t b0 = 0;

  void collect(Bench& bench) {
    for (auto& record : bench.model.take_matchings()) records[record.slot] = record;
  }
  // Lead of the word of data slot x, at 12-cycle slots
  int lead(const Bench& bench, uint32_t x) const {
    return static_cast<int>(b0 + 12 * static_cast<uint64_t>(x) - bench.config_cycles[x - 1]);
  }
  bool carries(uint32_t x) const {
    for (const auto& entry : records) {
      const lx::MatchRecord& record = entry.second;
      if (!record.owns_slot || record.data_slot != x) continue;
      for (int source : record.out_source) {
        if (source >= 0) return true;
      }
    }
    return false;
  }
  // Every word that carries cells is held for at least its slot
  bool holds(const Bench& bench) const {
    for (size_t index = 1; index < bench.config_cycles.size(); ++index) {
      const uint32_t x = static_cast<uint32_t>(index);
      if (carries(x) && bench.config_cycles[index] - bench.config_cycles[index - 1] < 12) return false;
    }
    return true;
  }
};

void test_lead_rise() {
  lx::Params params{8, 1, 12};

  // Rise at CFG_DELAY 2: x0 = c + 3, and a commit written after it waits until b(x0 + 1)
  {
    Bench bench(params);
    LeadRun run;
    bench.reset();
    feed_permutation(bench);
    run.b0 = bench.start(0x0002);
    bench.steps(12 * 8);
    const uint32_t c = commit_timing(bench, 0x0402);
    bench.write(0x01C, 0x0F02);
    bench.write(0x00C, 1);
    while (bench.model.commit_pending()) bench.step();
    const uint32_t next = bench.model.slot();
    EXPECT(bench.model.lead_rise_pending());
    bench.steps(12 * 8);
    run.collect(bench);
    EXPECT(run.records[c].reserves_slot && run.records[c].reserved_slot == c + 3);
    EXPECT(!run.records[c].owns_slot && run.records[c + 1].owns_slot);
    EXPECT(run.carries(c + 2) && !run.carries(c + 3) && run.carries(c + 4));
    EXPECT(next == c + 4);
    EXPECT(run.lead(bench, c + 3) == 0 && run.lead(bench, c + 4) == 4);
    EXPECT(run.records[next].reserves_slot && run.records[next].reserved_slot == next + 3);
    EXPECT(run.lead(bench, next + 3) == 4 && run.lead(bench, next + 4) == 10);
    EXPECT(run.holds(bench));
    EXPECT(bench.model.read(0x01C) == 0x0F02 && bench.model.active_lead() == 10);
    EXPECT(!bench.model.lead_rise_pending());
  }

  // Rise with a CFG_DELAY fall 2 to 1 in one commit: M(c) and M(c + 1) are empty, x0 = c + 3
  {
    Bench bench(params);
    LeadRun run;
    bench.reset();
    feed_permutation(bench);
    run.b0 = bench.start(0x0002);
    bench.steps(12 * 8);
    const uint32_t c = commit_timing(bench, 0x0401);
    bench.steps(12 * 8);
    run.collect(bench);
    EXPECT(run.records[c].reserved_slot == c + 3);
    EXPECT(!run.records[c].owns_slot && !run.records[c + 1].owns_slot && run.records[c + 2].owns_slot);
    EXPECT(run.records[c + 2].data_slot == c + 4);
    EXPECT(run.carries(c + 2) && !run.carries(c + 3) && run.carries(c + 4));
    EXPECT(run.lead(bench, c + 2) == 0 && run.lead(bench, c + 3) == 0 && run.lead(bench, c + 4) == 4);
    EXPECT(run.holds(bench));
  }

  // Rise one commit after a CFG_DELAY fall 7 to 1: x0 lies above the slots of the earlier
  // matchings at c + 7
  {
    Bench bench(params);
    LeadRun run;
    bench.reset();
    feed_permutation(bench);
    run.b0 = bench.start(0x0007);
    bench.steps(12 * 10);
    const uint32_t fall = commit_timing(bench, 0x0001);
    const uint32_t c    = commit_timing(bench, 0x0601, true);
    bench.steps(12 * 10);
    run.collect(bench);
    EXPECT(c == fall + 1);
    EXPECT(run.records[c].reserved_slot == c + 7);
    for (uint32_t slot = fall; slot <= c + 5; ++slot) EXPECT(!run.records[slot].owns_slot);
    EXPECT(run.records[c + 6].owns_slot && run.records[c + 6].data_slot == c + 8);
    EXPECT(run.carries(c + 6) && !run.carries(c + 7) && run.carries(c + 8));
    EXPECT(run.lead(bench, c + 7) == 0 && run.lead(bench, c + 8) == 6);
    EXPECT(run.holds(bench));
  }

  // Rise, then a CFG_DELAY fall 2 to 1 at the next commit: x0 stays owned by no matching
  {
    Bench bench(params);
    LeadRun run;
    bench.reset();
    feed_permutation(bench);
    run.b0 = bench.start(0x0002);
    bench.steps(12 * 8);
    const uint32_t c    = commit_timing(bench, 0x0A02);
    const uint32_t fall = commit_timing(bench, 0x0A01, true);
    bench.steps(12 * 8);
    run.collect(bench);
    EXPECT(fall == c + 4);
    EXPECT(!run.records[c].owns_slot && !run.records[fall].owns_slot);
    EXPECT(!run.carries(c + 3) && run.carries(c + 4));
    EXPECT(run.lead(bench, c + 3) == 0 && run.lead(bench, c + 4) == 10);
    EXPECT(run.holds(bench));
  }

  // Rise then fall at CFG_DELAY 1: the fall waits for b(x0 + 1) and lengthens the word before
  {
    Bench bench(params);
    LeadRun run;
    bench.reset();
    feed_permutation(bench);
    run.b0 = bench.start(0x0001);
    bench.steps(12 * 8);
    const uint32_t c    = commit_timing(bench, 0x0801);
    const uint32_t fall = commit_timing(bench, 0x0401, true);
    bench.steps(12 * 6);
    run.collect(bench);
    EXPECT(run.records[c].reserved_slot == c + 2 && fall == c + 3);
    EXPECT(!run.records[fall].reserves_slot);
    EXPECT(run.lead(bench, c + 2) == 0 && run.lead(bench, c + 3) == 8 && run.lead(bench, c + 4) == 4);
    EXPECT(run.holds(bench));
    EXPECT(bench.model.active_lead() == 4);
  }

  // A lead committed at b(0) reserves nothing
  {
    Bench bench(params);
    LeadRun run;
    bench.reset();
    run.b0 = bench.start(0x0A02);
    bench.steps(12 * 4);
    run.collect(bench);
    EXPECT(!run.records[0].reserves_slot && run.records[0].owns_slot);
    EXPECT(run.lead(bench, 1) == 10 && !bench.model.lead_rise_pending());
  }
}

// ---- Slew by phase step -----------------------------------------------------
void test_slew() {
  lx::Params params{8, 1, 12};
  Bench bench(params);
  bench.reset();
  bench.write(0x018, 0x00100100);  // tolerance 0, confirm 1, loss 16
  bench.start();
  // pulse seen at cycle 2 of a slot: p = 3, e = +3, three slots of 13 cycles
  bench.to_boundary();
  uint32_t confirmed_slot = bench.model.slot();
  bench.in.sync_pin       = true;  // first sampled high in cycle 0, seen in cycle 2
  bench.steps(2);
  bench.in.sync_pin = false;
  bench.step();
  EXPECT(bench.model.read(0x010) & 16);
  std::vector<uint32_t> lengths;
  for (int index = 0; index < 14; ++index) {
    bench.to_boundary();
    lengths.push_back(bench.model.slot_length());
  }
  // lengths of slots confirmed + 1 ... confirmed + 14
  for (int index = 0; index < 14; ++index) {
    uint32_t slot     = confirmed_slot + 1 + index;
    uint32_t expected = (slot >= confirmed_slot + 9 && slot <= confirmed_slot + 11) ? 13 : 12;
    EXPECT(lengths[index] == expected);
  }
  EXPECT(bench.model.counter(lx::kResync) == 1);
  EXPECT(!(bench.model.read(0x010) & 16));

  // sync is lost at the end of the sixteenth slot without a pulse
  bench.to_boundary();
  bench.step();
  EXPECT(!(bench.model.read(0x010) & 8) && bench.model.counter(lx::kSyncLoss) == 0);
  bench.to_boundary();
  bench.step();
  EXPECT(!(bench.model.read(0x010) & 8) && bench.model.counter(lx::kSyncLoss) == 0);
  bench.to_boundary();
  bench.step();
  EXPECT((bench.model.read(0x010) & 8) && bench.model.counter(lx::kSyncLoss) == 0);

  // the count raised at that boundary is seen three cycles after it
  bench.steps(2);
  EXPECT(bench.model.counter(lx::kSyncLoss) == 1 && ((bench.model.int_status() >> lx::kSyncLoss) & 1));
}

// ---- Sync loss at a boundary that takes a commit of LOSS ----------------------
// One pulse starts the scheduler and none follows, so the count of slots without a pulse is k at
// b(k) = b(0) + 12·k. LOSS 'before' is active from b(0). A commit of LOSS 'after', written in
// cycle b(0) + commit_at, must take effect at b(effect), and SYNC_LOST must be set from b(lost)
// on with a single count from b(lost) + 3. With 'lead_rise', a CFG_LEAD rise from 0 to 3 takes
// effect at b(1) first and reserves data slot 4, so the LOSS commit is held to b(5).
struct SyncLossCase {
  int before;
  int after;
  bool lead_rise;
  uint64_t commit_at;
  int effect;
  int lost;
};

uint32_t sync_ctrl_loss(int loss) { return 0x00000301u | (static_cast<uint32_t>(loss) << 16); }

void sync_loss_case(const SyncLossCase& test) {
  lx::Params params{8, 1, 12};
  Bench bench(params);
  bench.reset();
  bench.write(0x018, sync_ctrl_loss(test.before));
  const uint64_t b0 = bench.start();
  auto boundary     = [&](int slot) { return b0 + 12 * static_cast<uint64_t>(slot); };

  if (test.lead_rise) {
    bench.write(0x01C, 0x0302);
    bench.write(0x00C, 1);
  }
  bench.write(0x018, sync_ctrl_loss(test.after));
  EXPECT(bench.cycle <= b0 + test.commit_at);
  while (bench.cycle < b0 + test.commit_at) bench.step();
  bench.write(0x00C, 1);
  EXPECT(bench.model.read(0x018) == sync_ctrl_loss(test.after));

  const uint64_t end = boundary(std::max(test.effect, test.lost) + 3);
  while (bench.cycle < end) {
    const uint32_t status = bench.model.read(0x010);
    EXPECT((status & 1) == (bench.cycle < boundary(test.effect) ? 1u : 0u));
    EXPECT(((status >> 3) & 1) == (bench.cycle >= boundary(test.lost) ? 1u : 0u));
    EXPECT(bench.model.counter(lx::kSyncLoss) == (bench.cycle >= boundary(test.lost) + 3 ? 1u : 0u));
    if (test.lead_rise && bench.cycle == boundary(4) - 1) EXPECT(bench.model.lead_rise_pending());
    bench.step();
  }
}

void test_sync_loss_commit() {
  const SyncLossCase cases[] = {
      // LOSS 6 to 1 at b(1), where the count becomes 1
      {6, 1, false, 10, 1, 1},
      // the same commit a cycle later takes effect at b(2), so b(1) still compares with 6
      {6, 1, false, 11, 2, 2},
      // LOSS 1 to 6 at b(1): no loss until the count reaches 6
      {1, 6, false, 10, 1, 6},
      // the same commit a cycle later: LOSS 1 is still active at b(1)
      {1, 6, false, 11, 2, 1},
      // LOSS 16 to 1 at b(7), count 7
      {16, 1, false, 82, 7, 7},
      // LOSS 6 to 2 at b(3), count 3
      {6, 2, false, 29, 3, 3},
      // LOSS 0 acts as 1
      {6, 0, false, 1, 1, 1},
      // LOSS 16 to 1 held by a CFG_LEAD rise until b(5), count 5
      {16, 1, true, 14, 5, 5},
  };
  for (const SyncLossCase& test : cases) sync_loss_case(test);
}

// ---- Event, counter and interrupt cycles ------------------------------------
void test_event_timing() {
  lx::Params params{8, 1, 12};
  Bench bench(params);
  bench.reset();
  bench.start();
  bench.write(0x044, 0xFFF);
  bench.to_boundary();

  // CRC error raised in t + 2, counted and in INT_STATUS from t + 5, irq_o from t + 6. The
  // outputs of cycle c are in 'out' after the step of c.
  Request request;
  bench.send(3, encode(request, true));
  const uint64_t last_word = bench.cycle + 5;
  while (bench.cycle < last_word + 5) {
    EXPECT(bench.model.counter(lx::kCrcError) == 0 && bench.model.int_status() == 0);
    bench.step();
    EXPECT(!bench.out.irq);
  }
  EXPECT(bench.model.counter(lx::kCrcError) == 1 && bench.model.int_status() == (1u << lx::kCrcError));
  bench.step();
  EXPECT(!bench.out.irq);
  bench.step();
  EXPECT(bench.out.irq);

  // a write of INT_STATUS that completes in W clears it from W + 1 and irq_o from W + 2
  bench.steps(3);
  const uint64_t completion = bench.cycle;
  bench.write(0x040, 0xFFF);
  EXPECT(bench.cycle == completion + 1 && bench.model.int_status() == 0 && bench.out.irq);
  bench.step();
  EXPECT(bench.out.irq);
  bench.step();
  EXPECT(!bench.out.irq);
}

// ---- Traffic run with invariants and speed
// ----------------------------------------------------------
// Checks the second sub-slot and the sub-slot rules of a speedup matching
bool speedup_record_holds(const lx::MatchRecord& record, int ports) {
  const lx::SubSlotRecord& zero = record.sub[0];
  const lx::SubSlotRecord& one  = record.sub[1];
  // With planes a lane can make an output eligible in matching 1 only
  if ((one.out_mask & ~zero.out_mask) != 0 && record.plane[0] == record.plane[1]) return false;
  for (int sub_slot = 0; sub_slot < 2; ++sub_slot) {
    const lx::SubSlotRecord& view = record.sub[sub_slot];
    std::vector<uint64_t> served(ports, 0);
    for (int output = 0; output < ports; ++output) {
      const int input = view.out_source[output];
      if (input < 0) continue;
      if (!((view.out_mask >> output) & 1) || !((record.in_mask >> input) & 1)) return false;
      if (view.out_mc[output]) {
        if (!((record.mc_request[input] >> output) & 1)) return false;
        served[input] |= 1ull << output;
      } else if (view.uc_port[input] != output) {
        return false;
      }
    }
    for (int input = 0; input < ports; ++input) {
      if (served[input] != view.mc_served[input]) return false;
      const int output = view.uc_port[input];
      if (output < 0) continue;
      if (served[input]) return false;

      // strict class priority inside the sub-slot
      const uint8_t classes = view.uc_request[input][output];
      if (!classes || 31 - __builtin_clz(classes) != view.uc_class[input]) return false;
    }
  }
  for (int input = 0; input < ports; ++input) {
    if (zero.mc_served[input] & one.mc_served[input]) return false;
    if ((zero.mc_served[input] | one.mc_served[input]) != record.mc[input].served) return false;
  }
  return true;
}

void test_traffic(const lx::Params& params, int slots, double load, bool report_speed,
                  uint32_t mode = 0) {
  Bench bench(params);
  std::mt19937_64 random(11 + params.ports);
  std::vector<uint8_t> seq(params.ports, 0);
  std::vector<int> data_tag(params.ports, 0);
  std::vector<size_t> seen_grants(params.ports, 0);
  std::vector<int> mc_next(params.ports, 0);
  bool violation = false;

  bench.reset();
  bench.start(2, 0x00081108, 0, mode);
  int message_cycle  = 0;
  bench.before_cycle = [&](Bench& b) {
    if (!b.model.running() || b.model.cycle_in_slot() != static_cast<uint32_t>(message_cycle))
      return;
    for (int port = 0; port < params.ports; ++port) {
      auto& list = b.grants[port];
      if (!list.empty()) {
        data_tag[port] = list.back().data_tag();
        mc_next[port]  = list.back().expected_seq();
      }
      Request request;
      request.seq         = seq[port]++;
      request.restart_ack = b.model.slot() < 2;
      request.credit_free = 40;
      request.credit_tag  = static_cast<uint8_t>(data_tag[port]);
      for (int index = 0; index < 2; ++index) {
        if (std::uniform_real_distribution<double>(0, 1)(random) < load / 2) {
          request.inc_port[index]  = static_cast<int>(random() % params.ports);
          request.inc_class[index] = static_cast<int>(random() % params.classes);
          request.inc_count[index] = 2;
        }
      }
      if (random() % 8 == 0) {
        request.announce = true;
        request.mc_seq   = mc_next[port];
        request.bitmap   = random() & ((params.ports == 64) ? ~0ull : ((1ull << params.ports) - 1));
      }
      b.send(port, encode(request));
    }
  };

  auto begin       = std::chrono::steady_clock::now();
  uint64_t matched = 0;
  for (int slot = 0; slot < slots; ++slot) {
    bench.steps(params.slot_cycles);
    for (const auto& record : bench.model.take_matchings()) {
      std::vector<uint64_t> served(params.ports, 0);
      for (int output = 0; output < params.ports; ++output) {
        int input = record.out_source[output];
        if (input < 0) continue;
        ++matched;
        if (!((record.out_mask >> output) & 1) || !((record.in_mask >> input) & 1))
          violation = true;
        if (record.out_mc[output]) {
          if (!((record.mc_request[input] >> output) & 1)) violation = true;
          served[input] |= 1ull << output;
        } else if (record.uc_port[input] != output ||
                   !((record.uc_request[input][output] >> record.uc_class[input]) & 1)) {
          violation = true;
        }
      }
      for (int input = 0; input < params.ports; ++input) {
        if (served[input] != record.mc_served[input]) violation = true;
        if (record.uc_port[input] >= 0 && served[input]) violation = true;
      }
      if (record.speedup != (mode != 0)) violation = true;
      if (record.speedup) {
        if (!speedup_record_holds(record, params.ports)) violation = true;
        for (int output = 0; output < params.ports; ++output) {
          if (record.sub[1].out_source[output] >= 0) ++matched;
        }
      }
    }
    for (int port = 0; port < params.ports; ++port) {
      for (size_t index = seen_grants[port]; index < bench.grants[port].size(); ++index) {
        if (!bench.grants[port][index].crc_good()) violation = true;
      }
      seen_grants[port] = bench.grants[port].size();
    }
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  EXPECT(!violation);
  EXPECT(matched > 0);
  EXPECT(bench.model.counter(lx::kCrcError) == 0 && bench.model.counter(lx::kSeqGap) == 0);
  if (report_speed) {
    std::printf("     %d ports, %d slots of %d cycles%s: %.2f s, %llu grants\n", params.ports,
                slots, params.slot_cycles, mode ? " in speedup mode" : "", seconds,
                static_cast<unsigned long long>(matched));
    EXPECT(seconds < 30.0);
  }
}

// ---- Multicast selection with output capacity --------------------------------
void test_wrrm_capacity_hand() {
  // Output 0 has two places. Input 2 wins only its second place, which uses up an iteration.
  std::vector<uint64_t> request = {0b011, 0b110, 0b001, 0b100};
  std::vector<uint32_t> weight  = {9, 7, 8, 6};
  const uint64_t second         = 0b001;
  using SubSlotGrant            = lx::SlotCore::SubSlotGrant;
  auto check = [&](uint32_t j, const SubSlotGrant& expected) {
    EXPECT(lx::SlotCore::rank_wrrm(4, request, weight, 0, j, second) == expected);
    EXPECT(lx::SlotCore::sequential_wrrm(4, request, weight, 0, j, second) == expected);
  };
  check(0, {{{2, 1, 1, -1}, {0, -1, -1, -1}}});
  check(1, {{{0, 0, 1, -1}, {2, -1, -1, -1}}});
  check(2, {{{0, 0, 3, -1}, {2, -1, -1, -1}}});
  check(3, {{{0, 0, 1, -1}, {2, -1, -1, -1}}});
  check(64, {{{0, 0, 1, -1}, {2, -1, -1, -1}}});

  // one place per output gives the single-capacity result
  SubSlotGrant single = lx::SlotCore::rank_wrrm(4, request, weight, 0, 2, 0);
  EXPECT(single[0] == lx::SlotCore::rank_wrrm(4, request, weight, 0, 2));
  EXPECT(single[0] == std::vector<int>({0, 0, 1, -1}));
  EXPECT(single[1] == std::vector<int>({-1, -1, -1, -1}));
}

void test_wrrm_capacity_random() {
  for (uint64_t seed = 1; seed <= 40; ++seed) {
    std::mt19937_64 random(seed);
    for (int trial = 0; trial < 1000; ++trial) {
      int ports    = 8 + static_cast<int>(random() % 57);
      uint64_t all = ports == 64 ? ~0ull : ((1ull << ports) - 1);
      std::vector<uint64_t> request(ports, 0);
      std::vector<uint32_t> weight(ports, 0);
      int style = trial % 4;
      for (int input = 0; input < ports; ++input) {
        if (random() % 4 == 0) continue;
        uint64_t row = 0;
        int fanout   = 1 + static_cast<int>(random() % 6);
        for (int index = 0; index < fanout; ++index) row |= 1ull << (random() % ports);
        if (style == 1) row = all;
        request[input] = row & all;
        weight[input]  = style == 2 ? 40 : static_cast<uint32_t>(random() % 24);
      }
      uint64_t second = 0;
      switch ((trial / 4) % 3) {
        case 0:
          second = all;
          break;
        case 1:
          second = random() & all;
          break;
        default:
          break;
      }
      uint32_t rp = static_cast<uint32_t>(random() % ports);
      uint32_t j  = static_cast<uint32_t>(random() % 70);
      auto rank   = lx::SlotCore::rank_wrrm(ports, request, weight, rp, j, second);
      auto serial = lx::SlotCore::sequential_wrrm(ports, request, weight, rp, j, second);
      EXPECT(rank == serial);
      if (second == 0) EXPECT(rank[0] == lx::SlotCore::rank_wrrm(ports, request, weight, rp, j));

      // every output fills min(capacity, requesters) places, sub-slot 0 first
      for (int output = 0; output < ports; ++output) {
        int requesters = 0;
        for (int input = 0; input < ports; ++input) requesters += (request[input] >> output) & 1;
        const int capacity = 1 + static_cast<int>((second >> output) & 1);
        const int places   = (rank[0][output] >= 0) + (rank[1][output] >= 0);
        EXPECT(places == std::min(capacity, requesters));
        if (rank[1][output] >= 0) {
          EXPECT(rank[0][output] >= 0 && rank[0][output] != rank[1][output]);
        }
        for (int sub_slot = 0; sub_slot < 2; ++sub_slot) {
          const int input = rank[sub_slot][output];
          if (input >= 0) EXPECT((request[input] >> output) & 1);
        }
      }
      if (!failure.empty()) return;
    }
  }
}

// ---- Speedup slot core --------------------------------------------------------
lx::SlotConfig speedup_config(uint32_t mc_slots = 8) {
  lx::SlotConfig config;
  config.speedup  = true;
  config.mc_slots = mc_slots;
  return config;
}

lx::SlotUpdate credit_update(uint8_t free, uint8_t tag = 0) {
  lx::SlotUpdate update;
  update.valid       = true;
  update.credit_free = free;
  update.credit_tag  = tag;
  return update;
}

// Output 5 has credit 2. Input 0 holds two class-3 cells for it and input 1 one class-1 cell.
// Variant 1 adds a class-0 cell to input 0, variant 2 leaves input 0 one class-3 cell. In
// variant 3 output 5 has credit 1 and takes part in sub-slot 0 only.
void test_speedup_class_priority() {
  lx::Params params{8, 4, 12};
  for (int variant = 0; variant < 4; ++variant) {
    lx::SlotCore core(params, speedup_config());
    std::vector<lx::SlotUpdate> updates(8);
    for (int port = 0; port < 8; ++port) {
      updates[port] = restart_update(port == 5 ? (variant == 3 ? 1 : 2) : 20, 0);
    }
    core.step(updates);  // M(0)

    for (auto& update : updates) update = lx::SlotUpdate{};
    updates[0]        = credit_update(20);
    updates[0].inc[0] = {true, 5, 3, static_cast<uint8_t>(variant == 2 ? 1 : 2)};
    if (variant >= 1) updates[0].inc[1] = {true, 5, 0, 1};
    updates[1]        = credit_update(20);
    updates[1].inc[0] = {true, 5, 1, 1};
    core.step(updates);  // M(1), requests not yet visible
    EXPECT(core.credit(5) == (variant == 3 ? 1u : 2u));

    for (auto& update : updates) update = lx::SlotUpdate{};
    auto record                   = core.step(updates);  // M(2)
    const lx::SubSlotRecord& zero = record.sub[0];
    const lx::SubSlotRecord& one  = record.sub[1];
    EXPECT(record.speedup && ((zero.out_mask >> 5) & 1));
    if (variant == 3) {
      EXPECT(!((one.out_mask >> 5) & 1) && one.out_source[5] == -1);
      EXPECT(zero.uc_port[0] == 5 && zero.uc_class[0] == 3 && core.credit(5) == 0);
      continue;
    }
    EXPECT((one.out_mask >> 5) & 1);
    EXPECT(zero.uc_port[0] == 5 && zero.uc_class[0] == 3 && zero.out_source[5] == 0);
    EXPECT(record.uc_port[0] == 5 && record.uc_class[0] == 3);
    EXPECT(zero.uc_request[1][5] == 0x2 && one.uc_request[1][5] == 0x2);
    if (variant < 2) {
      EXPECT(one.uc_port[0] == 5 && one.uc_class[0] == 3 && one.out_source[5] == 0);
      EXPECT(one.uc_port[1] == -1);
      EXPECT(one.uc_request[0][5] == (variant == 1 ? 0x9 : 0x8));
    } else {
      // the class-3 cell is taken, so input 1's class-1 cell goes before input 0's class-0 cell
      EXPECT(one.uc_request[0][5] == 0x1);
      EXPECT(one.uc_port[0] == -1 && one.uc_port[1] == 5 && one.uc_class[1] == 1);
    }
    EXPECT(core.credit(5) == 0);

    // M(3): both grants leave the counters, and output 5 has no credit
    auto next = core.step(updates);
    EXPECT(next.sub[0].out_source[5] == -1 && next.sub[1].out_source[5] == -1);
    EXPECT(core.voq_count(0, 5, 3) == 0);
    EXPECT(core.voq_count(0, 5, 0) == (variant >= 1 ? 1u : 0u));
    EXPECT(core.voq_count(1, 5, 1) == (variant == 2 ? 0u : 1u));

    // a report with tag 4 counts both grants of data slot 5 in flight
    updates[5] = credit_update(5, 4);
    core.step(updates);  // M(4), data slot 7
    EXPECT(core.credit(5) == 3);
  }
}

// Output 7 has credit 2 and multicast requesters 1 (rank 0) and 2 (rank 1), and input 1 a unicast
// cell for output 9. Variant 0 is unicast-first, variant 1 the same with two unicast cells, and
// variant 2 multicast-first. Variant 3 has no unicast cell, and in variant 4 input 2 also has two
// cells for output 11.
void test_speedup_merge_placement() {
  lx::Params params{16, 1, 12};
  for (int variant = 0; variant < 5; ++variant) {
    lx::SlotCore core(params, speedup_config(variant == 2 ? 16 : 0));
    std::vector<lx::SlotUpdate> updates(16);
    for (int port = 0; port < 16; ++port) updates[port] = restart_update(port == 7 ? 2 : 20, 0);
    core.step(updates);  // M(0)

    for (auto& update : updates) update = lx::SlotUpdate{};
    updates[1]          = credit_update(20);
    updates[1].inc[0]   = {variant != 3, 9, 0, static_cast<uint8_t>(variant == 1 ? 2 : 1)};
    updates[1].announce = {true, 0, 0, 1ull << 7};
    updates[2]          = credit_update(20);
    updates[2].inc[0]   = {variant == 4, 11, 0, 2};
    updates[2].announce = {true, 0, 0, (1ull << 7) | (1ull << 10)};
    core.step(updates);  // M(1)

    for (auto& update : updates) update = lx::SlotUpdate{};
    auto record                   = core.step(updates);  // M(2)
    const lx::SubSlotRecord& zero = record.sub[0];
    const lx::SubSlotRecord& one  = record.sub[1];
    EXPECT(record.mc_rank[1] == 0 && record.mc_rank[2] == 1);
    EXPECT(zero.mc_grant[7] == 1 && one.mc_grant[7] == 2);
    EXPECT(zero.mc_grant[10] == 2 && one.mc_grant[10] == -1);
    EXPECT(zero.uc_match_port[1] == (variant == 3 ? -1 : 9));
    EXPECT(one.uc_match_port[1] == (variant == 1 ? 9 : -1));
    EXPECT(one.out_source[10] == -1);
    EXPECT(zero.out_source[10] == (variant == 4 ? -1 : 2));
    switch (variant) {
      case 0:
        // the heavier grant moves to sub-slot 1, so both are kept
        EXPECT(!record.mc_first);
        EXPECT(zero.out_source[9] == 1 && !zero.out_mc[9]);
        EXPECT(zero.out_source[7] == 2 && one.out_source[7] == 1 && one.out_mc[7]);
        EXPECT(zero.mc_served[2] == ((1ull << 7) | (1ull << 10)));
        EXPECT(one.mc_served[1] == (1ull << 7));
        EXPECT(record.mc[1].retire && record.mc[2].retire);
        EXPECT(core.credit(7) == 0);
        break;
      case 1:
        // input 1 sends unicast in both sub-slots, so only input 2 is placed, in sub-slot 0
        EXPECT(zero.out_source[7] == 2 && one.out_source[7] == -1);
        EXPECT(one.out_source[9] == 1 && one.uc_port[1] == 9);
        EXPECT(record.mc[1].served == 0 && record.mc[1].residue == (1ull << 7));
        EXPECT(!record.mc[1].retire);
        EXPECT(core.credit(7) == 1);
        break;
      case 2:
        // multicast keeps its sub-slots, the unicast pair is dropped and not granted again
        EXPECT(record.mc_first);
        EXPECT(zero.out_source[7] == 1 && one.out_source[7] == 2);
        EXPECT(zero.out_source[9] == -1 && one.out_source[9] == -1);
        EXPECT(zero.uc_port[1] == -1 && one.uc_request[1][9] == 0);
        EXPECT(zero.mc_served[2] == (1ull << 10) && one.mc_served[2] == (1ull << 7));
        EXPECT(record.mc[2].served == ((1ull << 7) | (1ull << 10)) && record.mc[2].retire);
        EXPECT(core.voq_count(1, 9, 0) == 1);
        break;
      case 3:
        // both orders fit, so the heavier grant keeps sub-slot 0
        EXPECT(zero.out_source[7] == 1 && one.out_source[7] == 2);
        EXPECT(zero.mc_served[1] == (1ull << 7) && one.mc_served[2] == (1ull << 7));
        EXPECT(zero.mc_served[2] == (1ull << 10));
        break;
      default:
        // input 2 sends unicast in both sub-slots, so input 1 alone is placed, in sub-slot 1
        EXPECT(zero.out_source[11] == 2 && one.out_source[11] == 2);
        EXPECT(zero.out_source[7] == -1 && one.out_source[7] == 1);
        EXPECT(record.mc[2].served == 0 && record.mc[2].residue == ((1ull << 7) | (1ull << 10)));
        break;
    }
  }
}

// Each sub-slot runs its own iterations with its own pointers. M(2, 0) needs both of its
// iterations, and the first-iteration accepts of M(2, 1) differ from those of M(2, 0).
void test_speedup_unicast_hand() {
  lx::Params params{4, 2, 12};
  lx::SlotCore core(params, speedup_config());
  std::vector<lx::SlotUpdate> updates(4);
  for (auto& update : updates) update = restart_update(20, 0);
  core.step(updates);  // M(0)

  for (auto& update : updates) update = lx::SlotUpdate{};
  updates[0]        = credit_update(20);
  updates[0].inc[0] = {true, 0, 1, 1};
  updates[0].inc[1] = {true, 1, 1, 5};
  updates[1]        = credit_update(20);
  updates[1].inc[0] = {true, 0, 1, 5};
  updates[1].inc[1] = {true, 1, 1, 5};
  core.step(updates);  // M(1)

  for (auto& update : updates) update = lx::SlotUpdate{};
  auto record = core.step(updates);  // M(2)
  EXPECT(record.sub[0].uc_port == std::vector<int>({0, 1, -1, -1}));
  EXPECT(record.sub[0].uc_first == std::vector<bool>({true, false, false, false}));
  EXPECT(record.sub[1].uc_port == std::vector<int>({1, 0, -1, -1}));
  EXPECT(record.sub[1].uc_first == std::vector<bool>({true, true, false, false}));
  EXPECT(record.sub[1].uc_request[0][0] == 0 && record.sub[1].uc_request[0][1] == 2);

  // M(3): set 0 has g[0] = 1, a[0] = 1 and set 1 has g[0] = 2, g[1] = 1, a[0] = 2, a[1] = 1
  record = core.step(updates);
  EXPECT(record.sub[0].uc_port == std::vector<int>({1, 0, -1, -1}));
  EXPECT(record.sub[1].uc_port == std::vector<int>({-1, 1, -1, -1}));
  EXPECT(core.credit(0) == 17 && core.credit(1) == 16);
}

// A VOQ of three cells is granted twice in M(2), so M(3) sees one cell and grants it once, and
// M(4) sees none.
void test_speedup_request_levels() {
  lx::Params params{4, 1, 12};
  lx::SlotCore core(params, speedup_config());
  std::vector<lx::SlotUpdate> updates(4);
  for (auto& update : updates) update = restart_update(20, 0);
  core.step(updates);  // M(0)

  for (auto& update : updates) update = lx::SlotUpdate{};
  updates[0]        = credit_update(20);
  updates[0].inc[0] = {true, 1, 0, 3};
  core.step(updates);  // M(1)

  for (auto& update : updates) update = lx::SlotUpdate{};
  auto record = core.step(updates);  // M(2)
  EXPECT(record.sub[0].uc_port[0] == 1 && record.sub[1].uc_port[0] == 1);
  record = core.step(updates);  // M(3)
  EXPECT(record.sub[0].uc_request[0][1] == 1 && record.sub[1].uc_request[0][1] == 0);
  EXPECT(record.sub[0].uc_port[0] == 1 && record.sub[1].uc_port[0] == -1);
  record = core.step(updates);  // M(4)
  EXPECT(record.sub[0].uc_request[0][1] == 0 && record.sub[0].uc_port[0] == -1);
  EXPECT(core.voq_count(0, 1, 0) == 0 && core.events().voq_clamp == 0);
}

// Input 0 is granted output 1 in sub-slot 0 and output 2 in sub-slot 1. A refresh of (0, 2) that
// clamps is raised with the second grant, operation 4.
void test_speedup_clamp_operation() {
  lx::Params params{4, 1, 12};
  lx::SlotCore core(params, speedup_config());
  std::vector<lx::SlotUpdate> updates(4);
  for (auto& update : updates) update = restart_update(20, 0);
  core.step(updates);  // M(0)

  for (auto& update : updates) update = lx::SlotUpdate{};
  updates[0]        = credit_update(20);
  updates[0].inc[0] = {true, 1, 0, 1};
  updates[0].inc[1] = {true, 2, 0, 1};
  core.step(updates);  // M(1)

  for (auto& update : updates) update = lx::SlotUpdate{};
  auto record = core.step(updates);  // M(2)
  EXPECT(record.sub[0].uc_port[0] == 1 && record.sub[1].uc_port[0] == 2);
  EXPECT(record.sub[0].uc_first[0] && record.sub[1].uc_first[0]);

  updates[0]          = credit_update(20);
  updates[0].ack_tag  = 1;
  updates[0].refresh  = {true, 2, 0, 0};
  core.step(updates);  // slot 3
  EXPECT(core.events().voq_clamp == 1 && core.events().voq_clamp_at[8] == 1);
  EXPECT(core.voq_count(0, 1, 0) == 0 && core.voq_count(0, 2, 0) == 0);
}

// ---- MODE register ------------------------------------------------------------
void test_mode_register() {
  auto wait_ready = [](Bench& bench) {
    while (bench.model.init_busy() || bench.model.in_reset()) bench.step();
  };

  // no speedup mode below twelve cycles
  {
    Bench bench(lx::Params{8, 1, 11});
    bench.reset();
    wait_ready(bench);
    EXPECT(bench.model.read(0x004) == (8u | (1u << 8) | (11u << 16)));
    EXPECT(!bench.model.pslverr(0x028, true) && bench.model.pslverr(0x02C, true));
    bench.write(0x028, 1);
    EXPECT(bench.model.read(0x028) == 0);
    bench.start();
    EXPECT(!bench.model.speedup());
  }

  // written while stopped, ignored while running
  {
    Bench bench(lx::Params{8, 1, 12});
    bench.reset();
    wait_ready(bench);
    EXPECT(bench.model.read(0x004) == (8u | (1u << 8) | (12u << 16) | (1u << 24)));
    EXPECT(bench.model.read(0x028) == 0);
    bench.write(0x028, 0xFFFFFFFF);
    EXPECT(bench.model.read(0x028) == 1);
    bench.write(0x028, 0, 0x0);
    EXPECT(bench.model.read(0x028) == 1);
    bench.write(0x028, 0);
    EXPECT(bench.model.read(0x028) == 0);
    // a pending commit holds staged writes but not MODE
    bench.write(0x008, 1);
    bench.write(0x00C, 1);
    EXPECT(bench.model.commit_pending() && !bench.model.pready(0x008, true));
    EXPECT(bench.model.pready(0x028, true));
    const uint64_t issued = bench.cycle;
    bench.write(0x028, 1);
    EXPECT(bench.cycle == issued + 1 && bench.model.read(0x028) == 1);
    bench.start();
    EXPECT(bench.model.speedup() && (bench.model.read(0x010) & 2));
    bench.write(0x028, 0);
    EXPECT(bench.model.read(0x028) == 1 && bench.model.speedup());
    bench.steps(12 * 3);
    auto records = bench.model.take_matchings();
    EXPECT(records.size() >= 3);
    for (const auto& record : records) EXPECT(record.speedup);
  }

  // A write that completes in the cycle before b(0) acts, one that completes in b(0) does not
  for (int late = 0; late < 2; ++late) {
    Bench bench(lx::Params{8, 1, 12});
    bench.reset();
    wait_ready(bench);
    bench.write(0x008, 1);
    bench.write(0x00C, 1);
    while (bench.model.read(0x010) & 1) bench.step();
    bench.in.sync_pin   = true;
    const uint64_t rise = bench.cycle;
    bench.steps(2);
    bench.in.sync_pin = false;
    if (late) bench.step();
    EXPECT(bench.model.running() == (late == 1));
    bench.write(0x028, 1);
    EXPECT(bench.model.running() && bench.cycle == rise + 3 + late);
    EXPECT(bench.model.speedup() == (late == 0));
    EXPECT(bench.model.read(0x028) == (late ? 0u : 1u));
    bench.steps(12 * 2);
    for (const auto& record : bench.model.take_matchings()) EXPECT(record.speedup == (late == 0));
  }
}

// ---- Speedup pins -------------------------------------------------------------
// Every port sends two cells per slot, to the next port and the one after, and port 0 announces a
// multicast cell to ports 4 to 7 every fourth slot.
void feed_pairs(Bench& bench) {
  auto seq           = std::make_shared<std::vector<uint8_t>>(bench.params.ports, 0);
  auto announces     = std::make_shared<int>(0);
  bench.before_cycle = [seq, announces](Bench& b) {
    if (!b.model.running() || b.model.cycle_in_slot() != 3) return;
    const int ports = b.params.ports;
    for (int port = 0; port < ports; ++port) {
      const auto& list = b.grants[port];
      Request request;
      request.seq          = (*seq)[port]++;
      request.restart_ack  = b.model.slot() < 2;
      request.credit_free  = 40;
      request.credit_tag   = list.empty() ? 0 : static_cast<uint8_t>(list.back().data_tag());
      request.inc_port[0]  = (port + 1) % ports;
      request.inc_count[0] = 1;
      request.inc_port[1]  = (port + 2) % ports;
      request.inc_class[1] = 1;
      request.inc_count[1] = 1;
      if (port == 0 && b.model.slot() >= 4 && b.model.slot() % 4 == 0) {
        request.announce = true;
        request.bitmap   = 0xF0;
        request.mc_seq   = (*announces)++ & 0xF;
      }
      b.send(port, encode(request));
    }
  };
}

// Selects of one word from its matching and the word before it
std::array<uint8_t, 64> expected_word(const std::vector<int>* source,
                                      const std::array<uint8_t, 64>& previous, int ports) {
  uint64_t busy = 0;
  for (int output = 0; source && output < ports; ++output) {
    if ((*source)[output] >= 0) busy |= 1ull << (*source)[output];
  }
  const uint64_t idle = (ports == 64 ? ~0ull : ((1ull << ports) - 1)) & ~busy;
  std::array<uint8_t, 64> word{};
  for (int output = 0; output < ports; ++output) {
    int select = source ? (*source)[output] : -1;
    if (select < 0) {
      select = ((idle >> previous[output]) & 1) ? previous[output] : __builtin_ctzll(idle);
    }
    word[output] = static_cast<uint8_t>(select);
  }
  return word;
}

void test_speedup_pins() {
  lx::Params params{8, 2, 12};
  for (uint32_t lead : {3u, 9u}) {
    Bench bench(params);
    bench.reset();
    feed_pairs(bench);
    const uint64_t b0 = bench.start(0x0002 | (lead << 8), 0x00081108, 0, 1);
    bench.steps(12 * 30);
    std::map<uint32_t, lx::MatchRecord> owner;
    for (auto& record : bench.model.take_matchings()) {
      if (record.owns_slot) owner[record.data_slot] = record;
    }

    // two words per data slot, H = 6 cycles apart, the lead clamped to 4
    const uint32_t acting = std::min(lead, 4u);
    EXPECT(bench.model.active_lead() == acting);
    EXPECT(bench.model.read(0x01C) == (0x0002 | (lead << 8)));
    EXPECT(bench.config_cycles.size() >= 2 * 28);
    std::array<uint8_t, 64> previous{};
    int second_words = 0;
    for (size_t index = 0; index < bench.config_cycles.size(); ++index) {
      const uint32_t x    = static_cast<uint32_t>(index / 2 + 1);
      const int word      = static_cast<int>(index % 2);
      const uint64_t base = b0 + 12 * static_cast<uint64_t>(x) - acting;
      EXPECT(bench.config_cycles[index] == base + 6 * word);
      auto found = owner.find(x);
      const std::vector<int>* words =
          found == owner.end() ? nullptr : &found->second.sub[word].out_source;
      if (words && word == 1) {
        for (int source : *words) second_words += source >= 0;
      }
      previous = expected_word(words, previous, params.ports);
      for (int output = 0; output < params.ports; ++output) {
        EXPECT(bench.config_selects[index][output] == previous[output]);
      }
    }
    EXPECT(second_words > 0);

    // grant word 2 carries the second unicast grant and the multicast sub-slots
    std::map<uint32_t, lx::MatchRecord> by_slot;
    for (const auto& entry : owner) by_slot[entry.second.slot & 0xFF] = entry.second;
    int second_grants = 0, multicast_bits = 0;
    for (int port = 0; port < params.ports; ++port) {
      for (const Grant& grant : bench.grants[port]) {
        EXPECT(grant.crc_good());
        auto found = by_slot.find(static_cast<uint32_t>(grant.slot_tag()));
        if (found == by_slot.end()) continue;
        const lx::MatchRecord& record = found->second;
        const lx::SubSlotRecord& one  = record.sub[1];
        uint32_t expected             = 0;
        if (one.uc_port[port] >= 0) {
          expected |= (1u << 18) | (static_cast<uint32_t>(one.uc_port[port]) << 12) |
                      (static_cast<uint32_t>(one.uc_class[port]) << 10);
          ++second_grants;
        }
        for (int sub_slot = 0; sub_slot < 2; ++sub_slot) {
          if (record.sub[sub_slot].mc_served[port]) expected |= 1u << (8 + sub_slot);
        }
        multicast_bits += (expected >> 8) & 3 ? 1 : 0;
        EXPECT((grant.word[2] & 0x7FFFF) == expected);
        EXPECT(grant.uc_valid() == (record.sub[0].uc_port[port] >= 0));
        EXPECT(grant.served() == record.mc[port].served);
      }
    }
    EXPECT(second_grants > 0 && multicast_bits > 0);
  }
}

// A CFG_LEAD rise in speedup mode reserves a data slot with two empty words, and a lead above
// H - 2 acts as H - 2 in its rise
void test_speedup_lead_rise() {
  lx::Params params{8, 2, 12};
  Bench bench(params);
  LeadRun run;
  bench.reset();
  feed_pairs(bench);
  run.b0 = bench.start(0x0002, 0x00081108, 0, 1);
  bench.steps(12 * 8);
  const uint32_t c = commit_timing(bench, 0x0302);
  bench.steps(12 * 6);
  const uint32_t c2 = commit_timing(bench, 0x0902);
  bench.steps(12 * 6);
  run.collect(bench);

  auto lead = [&](uint32_t x) {
    const uint64_t boundary = run.b0 + 12 * static_cast<uint64_t>(x);
    return static_cast<int>(boundary - bench.config_cycles[2 * (x - 1)]);
  };
  EXPECT(run.records[c].reserves_slot && run.records[c].reserved_slot == c + 3);
  EXPECT(run.records[c2].reserves_slot && run.records[c2].reserved_slot == c2 + 3);
  EXPECT(!run.carries(c + 3) && run.carries(c + 4) && !run.carries(c2 + 3));
  EXPECT(lead(c + 3) == 0 && lead(c + 4) == 3 && lead(c2 + 3) == 3 && lead(c2 + 4) == 4);
  EXPECT(bench.model.active_lead() == 4 && bench.model.read(0x01C) == 0x0902);

  std::map<uint32_t, const lx::MatchRecord*> owner;
  for (const auto& entry : run.records) {
    if (entry.second.owns_slot) owner[entry.second.data_slot] = &entry.second;
  }
  std::array<uint8_t, 64> previous{};
  for (size_t index = 0; index < bench.config_cycles.size(); ++index) {
    const uint32_t x = static_cast<uint32_t>(index / 2 + 1);
    const int word   = static_cast<int>(index % 2);
    if (word == 1) EXPECT(bench.config_cycles[index] == bench.config_cycles[index - 1] + 6);
    auto found = owner.find(x);
    const std::vector<int>* words =
        found == owner.end() ? nullptr : &found->second->sub[word].out_source;
    previous = expected_word(words, previous, params.ports);
    for (int output = 0; output < params.ports; ++output) {
      EXPECT(bench.config_selects[index][output] == previous[output]);
    }
  }
}


// ---- Crossbar planes ----------------------------------------------------------
bool same_turn(const lx::Turn& turn, int plane0, int plane1, bool working0, bool working1) {
  return turn.plane[0] == plane0 && turn.plane[1] == plane1 && turn.working[0] == working0 &&
         turn.working[1] == working1;
}

// Turn rule worked by hand: g = x mod T, n = floor(x / T), r = n[0] ^ n[4]
void test_turn_table() {
  // one plane
  EXPECT(same_turn(lx::turn_of(1, 7, false, 1), 0, 0, true, false));
  EXPECT(same_turn(lx::turn_of(1, 7, true, 1), 0, 0, true, true));

  // P = 2, K = 1, T = 2
  EXPECT(same_turn(lx::turn_of(2, 0, false, 3), 0, 0, true, false));
  EXPECT(same_turn(lx::turn_of(2, 1, false, 3), 1, 0, true, false));
  EXPECT(same_turn(lx::turn_of(2, 102, false, 3), 0, 0, true, false));
  EXPECT(same_turn(lx::turn_of(2, 103, false, 1), 1, 0, false, false));

  // P = 2, K = 2, T = 1: r of x = 0, 1, 16, 17, 31 is 0, 1, 1, 0, 0
  EXPECT(same_turn(lx::turn_of(2, 0, true, 3), 0, 1, true, true));
  EXPECT(same_turn(lx::turn_of(2, 1, true, 3), 1, 0, true, true));
  EXPECT(same_turn(lx::turn_of(2, 16, true, 3), 1, 0, true, true));
  EXPECT(same_turn(lx::turn_of(2, 17, true, 3), 0, 1, true, true));
  EXPECT(same_turn(lx::turn_of(2, 31, true, 3), 0, 1, true, true));
  // swap: plane 2g + r disabled and the other enabled
  EXPECT(same_turn(lx::turn_of(2, 0, true, 2), 1, 0, true, false));
  EXPECT(same_turn(lx::turn_of(2, 1, true, 1), 0, 1, true, false));
  // the plane of matching 1 disabled: no swap
  EXPECT(same_turn(lx::turn_of(2, 0, true, 1), 0, 1, true, false));
  EXPECT(same_turn(lx::turn_of(2, 1, true, 2), 1, 0, true, false));
  EXPECT(same_turn(lx::turn_of(2, 1, true, 0), 1, 0, false, false));

  // P = 4, K = 1, T = 4
  EXPECT(same_turn(lx::turn_of(4, 5, false, 0xF), 1, 0, true, false));
  EXPECT(same_turn(lx::turn_of(4, 7, false, 0xF), 3, 0, true, false));
  EXPECT(same_turn(lx::turn_of(4, 5, false, 0xD), 1, 0, false, false));
  EXPECT(same_turn(lx::turn_of(4, 65535, false, 0xF), 3, 0, true, false));

  // P = 4, K = 2, T = 2: x = 0, 1, 2, 3, 32, 34, 35
  EXPECT(same_turn(lx::turn_of(4, 0, true, 0xF), 0, 1, true, true));
  EXPECT(same_turn(lx::turn_of(4, 1, true, 0xF), 2, 3, true, true));
  EXPECT(same_turn(lx::turn_of(4, 2, true, 0xF), 1, 0, true, true));
  EXPECT(same_turn(lx::turn_of(4, 3, true, 0xF), 3, 2, true, true));
  EXPECT(same_turn(lx::turn_of(4, 32, true, 0xF), 1, 0, true, true));
  EXPECT(same_turn(lx::turn_of(4, 34, true, 0xF), 0, 1, true, true));
  EXPECT(same_turn(lx::turn_of(4, 35, true, 0xF), 2, 3, true, true));
  // swap with plane 2 disabled, and both planes of group 1 disabled
  EXPECT(same_turn(lx::turn_of(4, 1, true, 0xB), 3, 2, true, false));
  EXPECT(same_turn(lx::turn_of(4, 3, true, 0xB), 3, 2, true, false));
  EXPECT(same_turn(lx::turn_of(4, 1, true, 0x3), 2, 3, false, false));
  EXPECT(same_turn(lx::turn_of(4, 0, true, 0x3), 0, 1, true, true));

  // over 32 turns each plane of a pair takes matching 0 in 16
  for (int planes : {2, 4}) {
    const int turn_slots = planes / 2;
    int first[4]         = {};
    for (uint32_t x = 0; x < 32u * turn_slots; ++x) ++first[lx::turn_of(planes, x, true, 0xF).plane[0]];
    for (int plane = 0; plane < planes; ++plane) EXPECT(first[plane] == 16);
  }

  // the record carries the turn of its data slot m + 1 + D(m)
  lx::SlotConfig config;
  config.speedup   = true;
  config.cfg_delay = 3;
  lx::SlotCore core(lx::Params{8, 1, 12, 4}, config);
  std::vector<lx::SlotUpdate> updates(8);
  for (uint32_t m = 0; m < 40; ++m) {
    auto record = core.step(updates);
    const lx::Turn turn = lx::turn_of(4, m + 4, true, 0xF);
    EXPECT(record.data_slot == m + 4 && record.plane == turn.plane && record.working == turn.working);
  }
}

// R26: with P = 4 and K = 1 the accumulator steps at m mod 4 = 0 only, so MC_SLOTS 4 marks
// M(12) to M(15) of every 16 slots, whose data slots 16 to 19 cover the four planes.
void test_planes_slot_ratio() {
  for (uint32_t plane_enable : {0xFu, 0xEu}) {
    lx::SlotConfig config;
    config.mc_slots     = 4;
    config.cfg_delay    = 3;
    config.plane_enable = plane_enable;
    lx::SlotCore core(lx::Params{8, 1, 12, 4}, config);
    std::vector<lx::SlotUpdate> updates(8);
    int per_plane[4] = {};
    for (uint32_t m = 0; m < 64; ++m) {
      auto record = core.step(updates);
      EXPECT(record.mc_first == ((m / 4) % 4 == 3));
      EXPECT(record.plane[0] == static_cast<int>((m + 4) % 4));
      EXPECT(record.working[0] == (((plane_enable >> ((m + 4) % 4)) & 1) != 0));
      if (record.mc_first) ++per_plane[record.plane[0]];
    }
    for (int plane = 0; plane < 4; ++plane) EXPECT(per_plane[plane] == 4);
  }

  // K = 2 at P = 4: T = 2, so M(6) and M(7) of every 8 slots; P = 1 steps every slot
  {
    lx::SlotConfig config;
    config.mc_slots  = 4;
    config.speedup   = true;
    lx::SlotCore core(lx::Params{8, 1, 12, 4}, config);
    std::vector<lx::SlotUpdate> updates(8);
    for (uint32_t m = 0; m < 32; ++m) EXPECT(core.step(updates).mc_first == ((m / 2) % 4 == 3));
    lx::SlotCore single(lx::Params{8, 1, 12, 1}, config);
    for (uint32_t m = 0; m < 32; ++m) EXPECT(single.step(updates).mc_first == (m % 4 == 3));
  }
}

// R27 at P = 2, K = 1, CFG_DELAY 2: M(2) is meant for data slot 5 (plane 1), M(3) for 6 (plane 0)
void test_planes_residue_prune() {
  const lx::Params params{24, 1, 12, 2};
  const uint64_t bit9 = 1ull << 9, bit20 = 1ull << 20, bit21 = 1ull << 21;
  for (int variant = 0; variant < 4; ++variant) {
    lx::SlotConfig config;
    if (variant <= 1) config.rx_lane_enable[1] &= ~bit9;
    if (variant == 2) {
      config.tx_lane_enable[1] &= ~(1ull << 3);
      config.rx_lane_enable[0] &= ~bit20;
    }
    if (variant == 3) config.rx_lane_enable[0] &= ~bit9, config.rx_lane_enable[1] &= ~bit9;
    lx::SlotCore core(params, config);
    std::vector<lx::SlotUpdate> updates(24);
    for (auto& update : updates) update = restart_update(20, 0);
    core.step(updates);  // M(0)

    for (auto& update : updates) update = lx::SlotUpdate{};
    updates[3].valid    = true;
    updates[3].announce = {true, 0, 0, variant == 2 ? bit20 | bit21 : bit9 | bit20};
    core.step(updates);  // M(1)

    for (auto& update : updates) update = lx::SlotUpdate{};
    auto second = core.step(updates);  // M(2)
    EXPECT(second.plane[0] == 1 && second.working[0]);
    if (variant == 2) {
      // input 3 has no transmit lane on plane 1 and does not reach output 20
      EXPECT(!((second.in_match[0] >> 3) & 1) && second.mc_request[3] == 0);
      EXPECT(second.mc[3].served == 0 && second.mc[3].residue == bit21 && !second.mc[3].retire);
    } else if (variant == 3) {
      // no plane reaches output 9, so the copy to 9 is given up
      EXPECT(second.mc[3].served == bit20 && second.mc[3].residue == 0 && second.mc[3].retire);
    } else {
      EXPECT(!((second.out_match[0] >> 9) & 1) && ((second.out_match[0] >> 20) & 1));
      EXPECT(second.mc[3].served == bit20 && second.mc[3].residue == bit9 && !second.mc[3].retire);
    }

    // variant 1: plane 0 disabled by a commit that applies to M(3)
    if (variant == 1) {
      config.plane_enable = 0x2;
      core.configure(config);
    }
    auto third = core.step(updates);  // M(3)
    EXPECT(third.plane[0] == 0);
    switch (variant) {
      case 0:
        EXPECT(third.working[0] && third.mc[3].served == bit9 && third.mc[3].retire);
        break;
      case 1:
        EXPECT(!third.working[0] && third.out_match[0] == 0 && third.in_match[0] == 0);
        EXPECT(third.mc[3].hol && !third.mc[3].grant && third.mc[3].residue == 0);
        EXPECT(third.mc[3].retire);
        break;
      case 2:
        EXPECT(third.mc[3].served == bit21 && third.mc[3].retire);
        break;
      default:
        EXPECT(!third.mc[3].hol);
        break;
    }
    EXPECT(core.mc_queue_size(3) == 0);
  }
}

// Placement of a K = 2 planes build at P = 2, CFG_DELAY 2. M(2) is meant for data slot 5, so
// r = 1 and matching 0 goes to plane 1, matching 1 to plane 0. Output 7 has two credits and picks
// a = input 1, b = input 2; output 10 picks a = input 2 and has the unicast pair (3, 10) in
// matching 0.
void test_planes_merge_placement() {
  const lx::Params params{16, 1, 12, 2};
  for (int variant = 0; variant < 3; ++variant) {
    lx::SlotConfig config = speedup_config(variant == 2 ? 16 : 0);
    if (variant >= 1) config.tx_lane_enable[1] &= ~(1ull << 1);
    lx::SlotCore core(params, config);
    std::vector<lx::SlotUpdate> updates(16);
    for (int port = 0; port < 16; ++port) updates[port] = restart_update(port == 7 ? 2 : 20, 0);
    core.step(updates);  // M(0)

    for (auto& update : updates) update = lx::SlotUpdate{};
    updates[1]          = credit_update(20);
    updates[1].announce = {true, 0, 0, 1ull << 7};
    updates[2]          = credit_update(20);
    updates[2].announce = {true, 0, 0, (1ull << 7) | (1ull << 10)};
    updates[3]          = credit_update(20);
    updates[3].inc[0]   = {true, 10, 0, 1};
    core.step(updates);  // M(1)

    for (auto& update : updates) update = lx::SlotUpdate{};
    auto record                   = core.step(updates);  // M(2)
    const lx::SubSlotRecord& zero = record.sub[0];
    const lx::SubSlotRecord& one  = record.sub[1];
    EXPECT(record.plane[0] == 1 && record.plane[1] == 0);
    EXPECT(record.mc_first == (variant == 2));
    EXPECT(zero.mc_grant[7] == 1 && one.mc_grant[7] == 2 && zero.mc_grant[10] == 2);
    EXPECT(zero.uc_match_port[3] == 10);
    EXPECT(((record.in_match[0] >> 1) & 1) == (variant == 0));
    switch (variant) {
      case 0:
        EXPECT(zero.out_source[7] == 1 && one.out_source[7] == 2);
        EXPECT(zero.out_source[10] == 3 && !zero.out_mc[10] && one.out_source[10] == 2);
        EXPECT(one.mc_served[2] == ((1ull << 7) | (1ull << 10)) && zero.mc_served[1] == (1ull << 7));
        break;
      case 1:
        // input 1 has no lane on plane 1, so a takes matching 1
        EXPECT(one.out_source[7] == 1 && zero.out_source[7] == 2);
        EXPECT(zero.out_source[10] == 3 && one.out_source[10] == 2 && one.out_mc[10]);
        EXPECT(zero.mc_served[2] == (1ull << 7) && one.mc_served[2] == (1ull << 10));
        break;
      default:
        // multicast-first: no unicast pair takes a place, and (3, 10) yields to input 2
        EXPECT(one.out_source[7] == 1 && zero.out_source[7] == 2);
        EXPECT(zero.out_source[10] == 2 && zero.out_mc[10] && one.out_source[10] == -1);
        EXPECT(zero.uc_port[3] == -1 && core.voq_count(3, 10, 0) == 1);
        break;
    }
    EXPECT(record.mc[1].retire && record.mc[2].retire && core.credit(7) == 0);
  }
}

// Expected plane words of a run: data slot x writes its K words at b(x) - L on the planes of its
// turn, the owner's matchings or empty words, and no other word is written.
struct PlaneRun {
  std::map<uint32_t, lx::MatchRecord> records;  // by slot
  std::map<uint32_t, const lx::MatchRecord*> owner;
  uint64_t b0 = 0;

  void collect(Bench& bench) {
    for (auto& record : bench.model.take_matchings()) records[record.slot] = record;
    owner.clear();
    for (const auto& entry : records) {
      if (entry.second.owns_slot) owner[entry.second.data_slot] = &entry.second;
    }
  }

  bool carries(uint32_t x, int match) const {
    auto found = owner.find(x);
    if (found == owner.end()) return false;
    for (int source : found->second->sub[match].out_source) {
      if (source >= 0) return true;
    }
    return false;
  }

  // lead(x) gives L(x); checks every word up to data slot 'last'
  bool words_hold(const Bench& bench, uint32_t last, const std::function<int(uint32_t)>& lead,
                  bool speedup) const {
    const int planes     = bench.params.planes;
    const int matchings  = speedup ? 2 : 1;
    const int turn_slots = planes / matchings;
    std::array<std::array<uint8_t, 64>, 4> previous{};
    size_t index = 0;
    for (uint32_t x = 1; x <= last; ++x, index += matchings) {
      if (index + matchings > bench.plane_words.size()) return false;
      const uint64_t launch = b0 + 12 * static_cast<uint64_t>(x) - lead(x);
      auto found            = owner.find(x);
      const bool owned      = found != owner.end();
      const int group       = static_cast<int>(x % turn_slots);
      for (int match = 0; match < matchings; ++match) {
        const int plane = owned ? found->second->plane[match] : matchings * group + match;
        const std::vector<int>* source = owned ? &found->second->sub[match].out_source : nullptr;
        previous[plane] = expected_word(source, previous[plane], bench.params.ports);

        // the K words of x are written in one cycle, in the bench's plane order
        const Bench::PlaneWord* word = nullptr;
        for (int entry = 0; entry < matchings; ++entry) {
          if (bench.plane_words[index + entry].plane == plane) word = &bench.plane_words[index + entry];
        }
        if (!word || word->cycle != launch || word->select != previous[plane]) {
          std::printf("  plane word of data slot %u, matching %d: plane %d, launch %llu, seen %lld\n", x,
                      match, plane, static_cast<unsigned long long>(launch),
                      word ? static_cast<long long>(word->cycle) : -1ll);
          return false;
        }
        for (int output = 0; output < bench.params.ports; ++output) {
          if (word->parity[output] != (__builtin_popcount(word->select[output]) & 1)) return false;
        }
      }
    }
    return true;
  }
};

// R30 at P = 2, K = 1: CFG_DELAY falls 3 to 1 at b(c). M(c - 2) and M(c - 1) own c + 2 and c + 3,
// M(c) and M(c + 1) own nothing and write no word. A later rise back to 3 at b(c2) leaves data
// slots c2 + 2 and c2 + 3 with empty words on their planes.
void test_planes_delay_fall() {
  const lx::Params params{8, 2, 12, 2};
  Bench bench(params);
  PlaneRun run;
  bench.reset();
  feed_pairs(bench);
  run.b0 = bench.start(0x0003);
  bench.steps(12 * 10);
  const uint32_t c = commit_timing(bench, 0x0001);
  bench.steps(12 * 8);
  const uint32_t c2 = commit_timing(bench, 0x0003);
  bench.steps(12 * 8);
  run.collect(bench);

  EXPECT(run.records[c - 2].owns_slot && run.records[c - 2].data_slot == c + 2);
  EXPECT(run.records[c - 1].owns_slot && run.records[c - 1].data_slot == c + 3);
  EXPECT(!run.records[c].owns_slot && !run.records[c + 1].owns_slot);
  EXPECT(run.records[c + 2].owns_slot && run.records[c + 2].data_slot == c + 4);
  EXPECT(run.carries(c + 2, 0) && run.carries(c + 3, 0));
  EXPECT(run.records[c2].owns_slot && run.records[c2].data_slot == c2 + 4);
  EXPECT(run.owner.count(c2 + 2) == 0 && run.owner.count(c2 + 3) == 0);
  const uint32_t last = bench.model.slot() - 1;
  EXPECT(run.words_hold(bench, last, [](uint32_t) { return 0; }, false));
  // one word per slot, planes in turn
  for (size_t index = 0; index < bench.plane_words.size(); ++index) {
    EXPECT(bench.plane_words[index].plane == static_cast<int>((index + 1) % 2));
  }
}

// Falls and rises of CFG_DELAY by 1 to 6 at P = 4 with K = 2 and CFG_LEAD 2: every data slot
// writes its two words on the planes of its turn, and the fall's empty matchings write none.
void test_planes_delay_steps() {
  const lx::Params params{8, 2, 12, 4};
  Bench bench(params);
  PlaneRun run;
  bench.reset();
  feed_pairs(bench);
  run.b0 = bench.start(0x0207, 0x00081108, 0, 1);
  bench.steps(12 * 10);
  for (uint32_t delay : {1u, 7u, 2u, 5u, 4u, 6u, 3u}) {
    commit_timing(bench, 0x0200 | delay);
    bench.steps(12 * 9);
  }
  run.collect(bench);

  // falls of 6, 5, 1 and 3 leave 15 matchings without a data slot, rises of 6, 3 and 2 and the
  // first D(0) = 7 data slots leave 18 data slots without a matching
  const uint32_t last = bench.model.slot() - 1;
  uint32_t empty_matchings = 0, empty_slots = 0;
  for (const auto& entry : run.records) empty_matchings += !entry.second.owns_slot;
  for (uint32_t x = 1; x <= last; ++x) empty_slots += run.owner.count(x) == 0;
  EXPECT(empty_matchings == 15 && empty_slots == 18);
  EXPECT(run.words_hold(bench, last, [](uint32_t) { return 2; }, true));
}

// R29 at P = 4, K = 2, CFG_DELAY 3 and CFG_LEAD 7, which acts in full because planes have no
// sub-slots: PLANE_ENABLE[1] cleared by a commit at b(c), c even. M(c - 2)
// is meant for data slot c + 2 of turn group 0 (planes 0 and 1), whose words are launched after
// the commit, and M(c) for c + 4, the first data slot without plane 1.
void test_planes_disable_commit() {
  const lx::Params params{8, 2, 12, 4};
  Bench bench(params);
  PlaneRun run;
  bench.reset();
  feed_pairs(bench);
  run.b0 = bench.start(0x0703, 0x00081108, 0, 1);
  bench.steps(12 * 12);
  bench.to_boundary();
  if (bench.model.slot() % 2 == 0) bench.to_boundary();
  bench.write(0x02C, 0xD);
  bench.write(0x00C, 1);
  while (bench.model.commit_pending()) bench.step();
  const uint32_t c = bench.model.slot();
  EXPECT(c % 2 == 0);
  bench.steps(12 * 12);
  run.collect(bench);

  // the word of c + 2 on plane 1 carries M(c - 2) as computed, and no later word does
  const lx::MatchRecord& before = run.records[c - 2];
  const int plane1_match        = before.plane[0] == 1 ? 0 : 1;
  EXPECT(before.data_slot == c + 2 && before.plane[plane1_match] == 1 && before.working[plane1_match]);
  EXPECT(run.carries(c + 2, plane1_match));
  for (const auto& entry : run.records) {
    const lx::MatchRecord& record = entry.second;
    if (record.slot < c) continue;
    for (int match = 0; match < 2; ++match) {
      if (record.plane[match] != 1) continue;
      EXPECT(!record.working[match] && record.in_match[match] == 0 && record.out_match[match] == 0);
      for (int source : record.sub[match].out_source) EXPECT(source < 0);
    }
    // one working plane: matching 0 on plane 0, matching 1 empty
    if (record.data_slot % 2 == 0) {
      EXPECT(record.plane[0] == 0 && record.plane[1] == 1);
      EXPECT(record.working[0] && !record.working[1]);
    }
  }
  EXPECT(run.carries(c + 4, 0) && !run.carries(c + 4, 1));
  EXPECT(run.words_hold(bench, bench.model.slot() - 1, [](uint32_t) { return 7; }, true));

  // grant word 2: plane of matching 0 in bits 1:0, matching 1's unicast grant in bits 18:10
  std::map<uint32_t, const lx::MatchRecord*> by_tag;
  for (const auto& entry : run.records) by_tag[entry.first & 0xFF] = &entry.second;
  int checked = 0;
  for (int port = 0; port < params.ports; ++port) {
    for (const Grant& grant : bench.grants[port]) {
      auto found = by_tag.find(static_cast<uint32_t>(grant.slot_tag()));
      if (found == by_tag.end()) continue;
      const lx::MatchRecord& record = *found->second;
      EXPECT(grant.crc_good());
      EXPECT(static_cast<int>(grant.word[2] & 3) == record.plane[0]);
      const int second = record.sub[1].uc_port[port];
      EXPECT(((grant.word[2] >> 18) & 1) == (second >= 0 ? 1u : 0u));
      if (second >= 0) EXPECT(static_cast<int>((grant.word[2] >> 12) & 0x3F) == second);
      ++checked;
    }
  }
  EXPECT(checked > 8 * 20);
}

// CFG_LEAD rise at P = 4, K = 1, CFG_DELAY 2: x0 = c + 3 and the T = 4 data slots x0 to x0 + 3
// are reserved with empty words; the new lead first applies at x0 + 4.
void test_planes_lead_rise() {
  const lx::Params params{8, 2, 12, 4};
  Bench bench(params);
  PlaneRun run;
  bench.reset();
  feed_pairs(bench);
  run.b0 = bench.start(0x0002);
  bench.steps(12 * 10);
  const uint32_t c = commit_timing(bench, 0x0502);
  // a commit written now waits for b(x0 + 4)
  bench.write(0x020, 0x00081108);
  bench.write(0x00C, 1);
  while (bench.model.commit_pending()) bench.step();
  const uint32_t next_commit = bench.model.slot();
  bench.steps(12 * 10);
  run.collect(bench);

  const uint32_t x0 = c + 3;
  EXPECT(run.records[c].reserves_slot && run.records[c].reserved_slot == x0);
  EXPECT(run.records[c].reserved_last == x0 + 3);
  EXPECT(next_commit == x0 + 4);
  for (uint32_t x = x0; x < x0 + 4; ++x) EXPECT(run.owner.count(x) == 0);
  EXPECT(run.carries(x0 - 1, 0) && run.carries(x0 + 4, 0));
  EXPECT(run.records[c + 4].owns_slot && run.records[c + 4].data_slot == x0 + 4);
  EXPECT(run.words_hold(bench, bench.model.slot() - 1, [&](uint32_t x) { return x < x0 + 4 ? 0 : 5; },
                        false));
}

// Plane registers, their reset values and PLANE_GRANTS against the records
void test_plane_registers() {
  {
    Bench bench(lx::Params{8, 1, 12, 1});
    bench.reset();
    while (bench.model.init_busy() || bench.model.in_reset()) bench.step();
    EXPECT(((bench.model.read(0x004) >> 25) & 3) == 0);
    for (uint16_t address : {0x02C, 0x0C0, 0x300, 0x304, 0x340}) {
      EXPECT(bench.model.pslverr(address, false) && bench.model.read(address) == 0);
    }
  }
  for (int planes : {2, 4}) {
    const lx::Params params{24, 2, 12, planes};
    Bench bench(params);
    bench.reset();
    while (bench.model.init_busy() || bench.model.in_reset()) bench.step();
    EXPECT(((bench.model.read(0x004) >> 25) & 3) == (planes == 4 ? 2u : 1u));
    EXPECT(bench.model.read(0x02C) == (1u << planes) - 1);
    for (int plane = 0; plane < planes; ++plane) {
      EXPECT(bench.model.read(0x300 + 8 * plane) == 0x00FFFFFF);
      EXPECT(bench.model.read(0x304 + 8 * plane) == 0);
      EXPECT(bench.model.read(0x340 + 8 * plane) == 0x00FFFFFF);
      EXPECT(bench.model.read(0x344 + 8 * plane) == 0);
      EXPECT(!bench.model.pslverr(0x0C0 + 4 * plane, false));
    }
    EXPECT(bench.model.pslverr(0x300 + 8 * planes, false));
    EXPECT(bench.model.pslverr(0x340 + 8 * planes, false));
    EXPECT(bench.model.pslverr(0x0C0 + 4 * planes, false));
    bench.write(0x02C, 0xFFFFFFFF);
    EXPECT(bench.model.read(0x02C) == (1u << planes) - 1);
    bench.write(0x304, 0xFFFFFFFF);
    EXPECT(bench.model.read(0x304) == 0);
    bench.write(0x348, 0x0000F0F0);
    EXPECT(bench.model.read(0x348) == 0x0000F0F0);
    bench.write(0x348, 0xFFFFFFFF);

    // staged: held while a commit is pending
    bench.write(0x00C, 1);
    EXPECT(!bench.model.pready(0x02C, true) && !bench.model.pready(0x300, true));
    EXPECT(bench.model.pready(0x0C0, true));

    // PLANE_GRANTS counts the cells of matching k on plane[k]
    feed_pairs(bench);
    bench.start(0x0002, 0x00081108, 0, 1);
    bench.steps(12 * 40);
    while (bench.model.cycle_in_slot() != 6) bench.step();
    std::array<uint64_t, 4> expected{};
    for (const auto& record : bench.model.take_matchings()) {
      if (!record.owns_slot) continue;
      for (int match = 0; match < 2; ++match) {
        for (int source : record.sub[match].out_source) expected[record.plane[match]] += source >= 0;
      }
    }
    uint64_t total = 0;
    for (int plane = 0; plane < planes; ++plane) {
      EXPECT(bench.model.read(0x0C0 + 4 * plane) == expected[plane]);
      total += expected[plane];
    }
    EXPECT(total > 40 * 24);
    bench.write(0x0C4, 0, 0x1);
    EXPECT(bench.model.read(0x0C4) == 0);
  }
}


// Random traffic on a planes build with plane and lane enables changed under traffic. Each record
// keeps its grants inside the masks of its matchings, the masks inside the lanes that were active
// for it, every plane word is held for T slots, and PLANE_GRANTS adds up to the cells granted.
void test_planes_traffic(const lx::Params& params, int slots, double load, uint32_t mode) {
  Bench bench(params);
  std::mt19937_64 random(29 + params.ports + params.planes);
  std::vector<uint8_t> seq(params.ports, 0);
  std::vector<int> data_tag(params.ports, 0);
  std::vector<int> mc_next(params.ports, 0);
  const uint64_t all_ports = params.ports == 64 ? ~0ull : ((1ull << params.ports) - 1);
  const int matchings      = mode ? 2 : 1;
  const int turn_slots     = params.planes / matchings;
  bool violation           = false;

  bench.reset();
  bench.start(2, 0x00081108, 0, mode);
  bench.before_cycle = [&](Bench& b) {
    if (!b.model.running() || b.model.cycle_in_slot() != 0) return;
    for (int port = 0; port < params.ports; ++port) {
      auto& list = b.grants[port];
      if (!list.empty()) {
        data_tag[port] = list.back().data_tag();
        mc_next[port]  = list.back().expected_seq();
      }
      Request request;
      request.seq         = seq[port]++;
      request.restart_ack = b.model.slot() < 2;
      request.credit_free = 40;
      request.credit_tag  = static_cast<uint8_t>(data_tag[port]);
      for (int index = 0; index < 2; ++index) {
        if (std::uniform_real_distribution<double>(0, 1)(random) < load / 2) {
          request.inc_port[index]  = static_cast<int>(random() % params.ports);
          request.inc_class[index] = static_cast<int>(random() % params.classes);
          request.inc_count[index] = 2;
        }
      }
      if (random() % 8 == 0) {
        request.announce = true;
        request.mc_seq   = mc_next[port];
        request.bitmap   = random() & all_ports;
      }
      b.send(port, encode(request));
    }
  };

  // active enables from the slot of each commit on
  struct Enables {
    uint32_t plane = 0xF;
    std::array<uint64_t, 4> tx{~0ull, ~0ull, ~0ull, ~0ull}, rx{~0ull, ~0ull, ~0ull, ~0ull};
  };
  std::map<uint32_t, Enables> active;
  active[0] = Enables{};
  std::array<uint64_t, 4> granted{};
  uint64_t matched = 0;
  for (int slot = 0; slot < slots; ++slot) {
    bench.steps(params.slot_cycles);
    if (slot % 150 == 149) {
      Enables next;
      next.plane = slot % 300 == 149 ? (0xFu & ~(1u << (random() % params.planes))) : 0xF;
      for (int plane = 0; plane < params.planes; ++plane) {
        next.tx[plane] = all_ports & ~(random() % 4 == 0 ? 1ull << (random() % params.ports) : 0);
        next.rx[plane] = all_ports & ~(random() % 4 == 0 ? 1ull << (random() % params.ports) : 0);
        const uint16_t lanes = static_cast<uint16_t>(8 * plane);
        bench.write(0x300 + lanes, static_cast<uint32_t>(next.tx[plane]));
        bench.write(0x304 + lanes, static_cast<uint32_t>(next.tx[plane] >> 32));
        bench.write(0x340 + lanes, static_cast<uint32_t>(next.rx[plane]));
        bench.write(0x344 + lanes, static_cast<uint32_t>(next.rx[plane] >> 32));
      }
      bench.write(0x02C, next.plane);
      bench.write(0x00C, 1);
      while (bench.model.commit_pending()) bench.step();
      active[bench.model.slot()] = next;
    }
    for (const auto& record : bench.model.take_matchings()) {
      const Enables& enables = std::prev(active.upper_bound(record.slot))->second;
      const lx::Turn turn    = lx::turn_of(params.planes, record.data_slot, mode != 0, enables.plane);
      if (record.plane != turn.plane || record.working != turn.working) violation = true;
      if (!speedup_record_holds(record, params.ports)) violation = true;
      for (int match = 0; match < 2; ++match) {
        const lx::SubSlotRecord& view = record.sub[match];
        const int plane               = record.plane[match];
        const bool used               = match < matchings && record.working[match];
        if (!used && (record.in_match[match] || record.out_match[match])) violation = true;
        if ((record.in_match[match] & ~enables.tx[plane]) ||
            (record.out_match[match] & ~enables.rx[plane])) {
          violation = true;
        }
        for (int output = 0; output < params.ports; ++output) {
          const int input = view.out_source[output];
          if (input < 0) continue;
          ++matched;
          if (record.owns_slot) ++granted[plane];
          if (!((record.out_match[match] >> output) & 1) || !((record.in_match[match] >> input) & 1))
            violation = true;
        }
      }
    }
  }

  // every plane word is held for T slots at a constant lead
  std::array<uint64_t, 4> last{};
  for (const auto& word : bench.plane_words) {
    const uint64_t turn_cycles = static_cast<uint64_t>(params.slot_cycles) * turn_slots;
    if (last[word.plane] && word.cycle - last[word.plane] != turn_cycles) violation = true;
    last[word.plane] = word.cycle;
  }
  EXPECT(!violation);
  EXPECT(matched > static_cast<uint64_t>(slots));
  while (bench.model.cycle_in_slot() != 6) bench.step();
  for (const auto& record : bench.model.take_matchings()) {
    for (int match = 0; match < 2 && record.owns_slot; ++match) {
      for (int source : record.sub[match].out_source) granted[record.plane[match]] += source >= 0;
    }
  }
  for (int plane = 0; plane < params.planes; ++plane) {
    EXPECT(bench.model.read(static_cast<uint16_t>(0x0C0 + 4 * plane)) == granted[plane]);
  }
  EXPECT(bench.model.counter(lx::kCrcError) == 0 && bench.model.counter(lx::kSeqGap) == 0);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1) only = argv[1];
  run("crc_check_value", test_crc);
  run("wrrm_hand_worked", test_wrrm_hand);
  run("wrrm_rank_equals_sequential", test_wrrm_random);
  run("unicast_hand_worked", test_unicast_hand);
  run("multicast_core", test_multicast_core);
  run("refresh_in_flight", test_refresh);
  run("reset_init_commit", test_reset_and_commit);
  run("start_grant_and_config_launch", test_start_and_launch);
  run("quiet_slots_after_start", test_quiet_slots);
  run("multicast_grant_fields", test_multicast_grant);
  run("lane_cutoff_slip_crc_gap", test_lane_buffer);
  run("offset_and_delay_changes", test_offset_and_delay);
  run("lead_rise_reserved_slot", test_lead_rise);
  run("slew_phase_step", test_slew);
  run("sync_loss_at_commit_boundary", test_sync_loss_commit);
  run("event_counter_irq_cycles", test_event_timing);
  run("traffic_8_1_10", [] { test_traffic(lx::Params{8, 1, 10}, 2000, 0.8, false); });
  run("traffic_24_4_16", [] { test_traffic(lx::Params{24, 4, 16}, 2000, 0.8, false); });
  run("traffic_64_4_12_speed", [] { test_traffic(lx::Params{64, 4, 12}, 20000, 0.9, true); });
  run("wrrm_capacity_hand_worked", test_wrrm_capacity_hand);
  run("wrrm_capacity_rank_equals_sequential", test_wrrm_capacity_random);
  run("speedup_class_priority", test_speedup_class_priority);
  run("speedup_unicast_hand_worked", test_speedup_unicast_hand);
  run("speedup_request_levels", test_speedup_request_levels);
  run("speedup_merge_placement", test_speedup_merge_placement);
  run("speedup_clamp_operation", test_speedup_clamp_operation);
  run("mode_register", test_mode_register);
  run("speedup_config_and_grant_words", test_speedup_pins);
  run("speedup_lead_rise", test_speedup_lead_rise);
  run("traffic_16_4_12_speedup", [] { test_traffic(lx::Params{16, 4, 12}, 2000, 0.9, false, 1); });
  run("traffic_13_2_16_speedup", [] { test_traffic(lx::Params{13, 2, 16}, 2000, 0.9, false, 1); });
  run("traffic_64_4_12_speedup_speed",
      [] { test_traffic(lx::Params{64, 4, 12}, 20000, 0.95, true, 1); });
  run("planes_turn_table", test_turn_table);
  run("planes_slot_ratio_per_turn", test_planes_slot_ratio);
  run("planes_residue_prune_at_commit", test_planes_residue_prune);
  run("planes_merge_placement", test_planes_merge_placement);
  run("planes_delay_fall_writes_no_word", test_planes_delay_fall);
  run("planes_delay_steps_per_plane", test_planes_delay_steps);
  run("planes_disable_from_committed_slot", test_planes_disable_commit);
  run("planes_lead_rise_reserves_turn", test_planes_lead_rise);
  run("planes_registers_and_grant_counters", test_plane_registers);
  run("planes_traffic_16_4_12_2", [] { test_planes_traffic(lx::Params{16, 4, 12, 2}, 1500, 0.9, 0); });
  run("planes_traffic_16_4_12_2_speedup",
      [] { test_planes_traffic(lx::Params{16, 4, 12, 2}, 1500, 0.9, 1); });
  run("planes_traffic_24_4_16_4", [] { test_planes_traffic(lx::Params{24, 4, 16, 4}, 1500, 0.9, 0); });
  run("planes_traffic_64_4_12_4_speedup",
      [] { test_planes_traffic(lx::Params{64, 4, 12, 4}, 1500, 0.9, 1); });
  std::printf("%d passed, %d failed\n", passed_count, failed_count);
  return failed_count == 0 ? 0 : 1;
}
