// =============================================================================
// lx_tests.cpp : top-level test scenarios
// =============================================================================

#include "lx_tests.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <initializer_list>
#include <set>
#include <sstream>

namespace lxtb {

namespace {

// ---- Event groups ------------------------------------------------------------------

constexpr uint32_t bit(int event) { return 1u << event; }

// Events that a clean run must never raise
constexpr uint32_t kCleanEvents = bit(lx::kCrcError) | bit(lx::kSeqGap) | bit(lx::kLaneDrop) | bit(lx::kLaneSlip) |
                                  bit(lx::kFieldError) | bit(lx::kRefreshDrop) | bit(lx::kVoqClamp) |
                                  bit(lx::kCreditDrop) | bit(lx::kCreditClip) | bit(lx::kAnnounceDrop) |
                                  bit(lx::kLaunchLate);

// Every interrupt bit of INT_ENABLE and INT_STATUS
constexpr uint32_t kAllEvents = (1u << lx::kEvents) - 1;

// Events that injected link and grant errors must still never raise
constexpr uint32_t kNeverEvents = bit(lx::kLaneDrop) | bit(lx::kLaneSlip) | bit(lx::kFieldError) |
                                  bit(lx::kVoqClamp) | bit(lx::kCreditClip);

// ---- Argument helpers ------------------------------------------------------------------

Setup setup_from(const Args& args) {
  Setup setup;
  setup.cfg_delay         = static_cast<int>(args.integer("delay", setup.cfg_delay));
  setup.cfg_lead          = static_cast<int>(args.integer("lead", setup.cfg_lead));
  setup.mc_j              = static_cast<int>(args.integer("mc-j", setup.mc_j));
  setup.weight_a          = static_cast<int>(args.integer("weight-a", setup.weight_a));
  setup.weight_f          = static_cast<int>(args.integer("weight-f", setup.weight_f));
  setup.mc_slots          = static_cast<int>(args.integer("mc-slots", setup.mc_slots));
  setup.egress_capacity   = static_cast<int>(args.integer("egress-capacity", setup.egress_capacity));
  setup.egress_drain      = args.real("egress-drain", setup.egress_drain);
  setup.sync_period_slots = static_cast<int>(args.integer("sync-period", setup.sync_period_slots));
  setup.reset_cycles      = static_cast<int>(args.integer("reset-cycles", setup.reset_cycles));
  setup.sync_tolerance    = static_cast<int>(args.integer("sync-tolerance", setup.sync_tolerance));
  setup.sync_confirm      = static_cast<int>(args.integer("sync-confirm", setup.sync_confirm));
  setup.sync_loss         = static_cast<int>(args.integer("sync-loss", setup.sync_loss));
  setup.sync_width        = static_cast<int>(args.integer("sync-width", setup.sync_width));
  if (args.has("offset")) setup.launch_offset.assign(lx::kMaxPorts, static_cast<int>(args.integer("offset", 0)));
  setup.speedup           = args.integer("speedup", 0) != 0;
  setup.mode_write        = args.has("speedup");
  return setup;
}

void traffic_from(Bench& bench, const Args& args) {
  Traffic& traffic     = bench.context.traffic;
  traffic.uc_load      = args.real("uc-load", 0.0);
  traffic.mc_rate      = args.real("mc-rate", 0.0);
  traffic.mc_fanout    = args.real("mc-fanout", 4.0);
  traffic.mc_broadcast = args.integer("broadcast", 0) != 0;
  traffic.hot_fraction = args.real("hot-fraction", 0.0);
  traffic.hot_output   = static_cast<int>(args.integer("hot-output", 0)) % bench.params.ports;
  traffic.mc_class     = static_cast<int>(args.integer("mc-class", -1));
  traffic.broadcast_inputs = (1ull << std::min<int64_t>(63, args.integer("broadcast-inputs", 0))) - 1;
  traffic.own_output   = args.real("own-output", 0.0);
  traffic.active       = true;
}

// Bring-up, then traffic for some slots before the first step of a test
bool start_traffic(Bench& bench, const Args& args, const Setup& setup, int64_t hold_slots) {
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);
  return bench.run_slots(hold_slots);
}

int64_t drain_limit(const Bench& bench, const Args& args) {
  const int64_t rotation = int64_t(bench.params.ports) * bench.params.classes;
  return args.integer("drain-slots", 2000 + 2 * rotation);
}

// ---- Option groups ----------------------------------------------------------------------

constexpr unsigned kSetup   = 1u << 0;  // setup_from
constexpr unsigned kTraffic = 1u << 1;  // traffic_from
constexpr unsigned kDrain   = 1u << 2;  // drain_limit

std::set<std::string> options(unsigned groups, std::initializer_list<const char*> own) {
  std::set<std::string> result(own.begin(), own.end());
  if (groups & kSetup) {
    result.insert({"delay", "lead", "mc-j", "weight-a", "weight-f", "mc-slots", "egress-capacity", "egress-drain",
                   "sync-period", "reset-cycles", "sync-tolerance", "sync-confirm", "sync-loss", "sync-width",
                   "offset", "speedup"});
  }
  if (groups & kTraffic) {
    result.insert({"uc-load", "mc-rate", "mc-fanout", "broadcast", "hot-fraction", "hot-output", "mc-class",
                   "broadcast-inputs", "own-output"});
  }
  if (groups & kDrain) result.insert("drain-slots");
  return result;
}

bool check_latency(Bench& bench, bool exact) {
  const Figures& figures = bench.context.figures;
  if (figures.latency_count == 0) {
    bench.context.fail("no unicast cell was granted, so the request-to-grant latency was not measured");
    return false;
  }
  if (figures.latency_min != 2) {
    bench.context.fail(strf("request-to-earliest-grant latency is %lld matchings (launch %lld slots), expected 2 (3)",
                            static_cast<long long>(figures.latency_min),
                            static_cast<long long>(figures.latency_min + 1)));
    return false;
  }
  if (exact && figures.latency_max != 2) {
    bench.context.fail(strf("an uncontended cell waited %lld matchings, expected exactly 2",
                            static_cast<long long>(figures.latency_max)));
    return false;
  }
  return true;
}

bool wait_status(Bench& bench, uint32_t mask, bool set, int64_t max_slots, const std::string& what);

// TIMING reads back the lead that ends up active. A rise pends for at most eight boundaries
// after the boundary that takes it, so every word from ten data slots after the last word
// launched before the read uses that lead.
bool check_lead(Bench& bench, const std::string& when) {
  if (!wait_status(bench, kStatusCommitPending, false, 64, "the commit before the lead check")) return false;
  if (!(bench.read(kRegStatus) & kStatusRunning)) return true;
  const uint32_t timing = bench.read(kRegTiming);
  const int expected    = std::min<int>((timing >> 8) & 0xF, bench.context.lead_limit());
  const int64_t from    = bench.scoreboard.words_launched() + 10;
  if (!bench.run_slots(20)) return false;
  if (bench.read(kRegStatus) & kStatusCommitPending) {
    bench.context.fail("a commit was written during the lead check " + when);
    return false;
  }
  int checked = 0;
  for (const auto& word : bench.scoreboard.word_leads()) {
    if (word.first <= from) continue;
    ++checked;
    if (word.second != expected) {
      bench.context.fail(strf("TIMING reads CFG_LEAD %u, which acts as %d, but the word of data slot %lld is launched "
                              "%d cycles ahead %s", (timing >> 8) & 0xF, expected, static_cast<long long>(word.first),
                              word.second, when.c_str()));
      return false;
    }
  }
  if (checked == 0) {
    bench.context.fail("no configuration word was checked against the CFG_LEAD read back " + when);
    return false;
  }
  return true;
}

// Common end of a test: drain every queue, then the counters that must stay zero and the lead.
bool finish(Bench& bench, const Args& args, uint32_t zero_events) {
  if (!bench.ok()) return false;
  if (!bench.drain(drain_limit(bench, args))) return false;
  if (!bench.expect_zero_counters(zero_events, "at the end of the test")) return false;
  return check_lead(bench, "at the end of the test");
}

uint64_t mask_argument(const Args& args, const std::string& key, uint64_t fallback) {
  return static_cast<uint64_t>(std::stoull(args.text(key, strf("0x%llx", static_cast<unsigned long long>(fallback))),
                                           nullptr, 0));
}

std::vector<int> list_argument(const Args& args, const std::string& key, const std::string& fallback) {
  std::vector<int> values;
  std::stringstream stream(args.text(key, fallback));
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (!item.empty()) values.push_back(std::stoi(item));
  }
  return values;
}

bool wait_status(Bench& bench, uint32_t mask, bool set, int64_t max_slots, const std::string& what) {
  for (int64_t slot = 0; slot < max_slots && bench.ok(); ++slot) {
    const uint32_t status = bench.read(kRegStatus);
    if (((status & mask) != 0) == set) return true;
    bench.run_slots(1);
  }
  if (bench.ok()) bench.context.fail("timed out waiting for " + what);
  return false;
}

// ---- Unicast Bernoulli and throughput ---------------------------------------------------

bool unicast(Bench& bench, const Args& args) {
  const int64_t slots   = args.integer("slots", 2000);
  const int64_t warmup  = args.integer("warmup", 200);
  const double min_ratio = args.real("min-accept", 0.0);
  const double backlog_bound = args.real("backlog-bound", 0.0);
  if (!bench.bring_up(setup_from(args))) return false;
  traffic_from(bench, args);
  if (!bench.run_slots(warmup)) return false;

  // Two halves of the window show whether the backlog grows
  Figures& figures = bench.context.figures;
  bench.open_window();
  if (!bench.run_slots(slots / 2)) return false;
  const double first_half = figures.occupancy_samples ? figures.occupancy_sum / figures.occupancy_samples : 0.0;
  const double offered_half  = bench.window_offered();
  const double accepted_half = bench.window_accepted();
  figures.occupancy_sum     = 0.0;
  figures.occupancy_samples = 0;
  figures.egress_sum        = 0.0;
  if (!bench.run_slots(slots - slots / 2)) return false;
  const double second_half = figures.occupancy_samples ? figures.occupancy_sum / figures.occupancy_samples : 0.0;

  const double ratio = bench.window_offered() > 0 ? bench.window_accepted() / bench.window_offered() : 0.0;
  printf("figure accepted_over_offered  %.4f (first half %.4f)\n", ratio,
         offered_half > 0 ? accepted_half / offered_half : 0.0);
  printf("figure voq_mean_first_half    %.3f cells per input\n", first_half);
  printf("figure voq_mean_second_half   %.3f cells per input\n", second_half);
  bench.print_figures();

  if (ratio < min_ratio) {
    bench.context.fail(strf("accepted throughput %.4f of offered, below %.4f", ratio, min_ratio));
    return false;
  }
  if (backlog_bound > 0.0) {
    if (second_half > 1.5 * first_half + 1.0 || static_cast<double>(figures.input_max) > backlog_bound) {
      bench.context.fail(strf("VOQ occupancy not bounded: mean %.3f then %.3f cells per input, largest input %llu",
                              first_half, second_half, static_cast<unsigned long long>(figures.input_max)));
      return false;
    }
  }
  if (!check_latency(bench, false)) return false;
  return finish(bench, args, kCleanEvents);
}

// ---- Fixed request-to-grant latency -------------------------------------------------------

bool latency(Bench& bench, const Args& args) {
  const int64_t cells = args.integer("cells", 200);
  const double load   = args.real("uc-load", 0.2);
  if (!bench.bring_up(setup_from(args))) return false;

  // Isolated cells: nothing competes, so every one is granted by the earliest matching.
  Rng& rng = bench.context.traffic_rng;
  for (int64_t cell = 0; cell < cells && bench.ok(); ++cell) {
    bench.cards[rng.below(bench.params.ports)].add_unicast(rng.below(bench.params.ports),
                                                          rng.below(bench.params.classes));
    bench.run_slots(2 + rng.below(3));
  }
  bench.run_slots(8);
  if (!bench.ok() || !check_latency(bench, true)) return false;
  printf("figure isolated_cells         %lld, every one granted 2 matchings after its request (launch 3 slots)\n",
         static_cast<long long>(cells));

  // Bernoulli load: the minimum stays at the earliest matching
  bench.context.traffic.uc_load = load;
  bench.context.traffic.active  = true;
  if (!bench.run_slots(args.integer("slots", 1000))) return false;
  bench.print_figures();
  if (!check_latency(bench, false)) return false;
  return finish(bench, args, kCleanEvents);
}

// ---- Credits exhausted by a slow egress ---------------------------------------------------

bool credits(Bench& bench, const Args& args) {
  const int ports = bench.params.ports;
  const uint64_t slow = mask_argument(args, "slow-outputs", 0x0F) & bench.context.all_ports();
  const double slow_drain = args.real("slow-drain", 0.2);
  const int64_t slots = args.integer("slots", 1500);
  Setup setup = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  for (int output = 0; output < ports; ++output) {
    if ((slow >> output) & 1) bench.fabric.egress[output].drain_rate = slow_drain;
  }
  traffic_from(bench, args);

  // Watch the credits of the slow outputs reach zero
  uint64_t exhausted = 0;
  for (int64_t slot = 0; slot < slots && bench.ok(); ++slot) {
    bench.run_slots(1);
    for (int output = 0; output < ports; ++output) {
      if (((slow >> output) & 1) && bench.model.credit(output) == 0) exhausted |= 1ull << output;
    }
  }
  if (!bench.ok()) return false;
  bench.print_figures();
  printf("figure credits_exhausted      %d of %d slow outputs\n", popcount64(exhausted), popcount64(slow));
  if (exhausted != slow) {
    bench.context.fail(strf("slow outputs %016llx never ran out of credit (saw %016llx)",
                            static_cast<unsigned long long>(slow), static_cast<unsigned long long>(exhausted)));
    return false;
  }
  if (bench.context.figures.egress_max > static_cast<uint64_t>(setup.egress_capacity)) return false;
  for (auto& buffer : bench.fabric.egress) buffer.drain_rate = 1.0;
  return finish(bench, args, kCleanEvents);
}

// ---- Control-link errors healed by refresh ------------------------------------------------

bool link_errors(Bench& bench, const Args& args) {
  const int ports = bench.params.ports;
  const int64_t error_slots = args.integer("error-slots", 1000);
  const int64_t heal_slots  = args.integer("heal-slots", 300);
  LineCardErrors errors;
  errors.pcs.crc_rate   = args.real("crc-rate", 0.02);
  errors.pcs.loss_rate  = args.real("loss-rate", 0.02);
  errors.seq_gap_rate   = args.real("seq-gap-rate", 0.005);
  const bool multicast  = args.real("mc-rate", 0.0) > 0.0;
  const int64_t clear_period = args.integer("clear-period", 0);
  if (!bench.bring_up(setup_from(args))) return false;
  traffic_from(bench, args);

  for (auto& card : bench.cards) card.errors = errors;
  if (clear_period > 0) {
    // Counters and INT_STATUS cleared at random cycles, so that clears meet counts
    if (!bench.write(kRegIntEnable, kAllEvents)) return false;
    Rng& rng = bench.context.error_rng;
    const int64_t end = bench.slot() + error_slots;
    while (bench.ok() && bench.slot() < end) {
      bench.run_cycles(1 + rng.below(static_cast<int>(clear_period)));
      const int event = rng.below(4) == 0 ? -1 : (rng.below(2) == 0 ? lx::kCrcError : lx::kSeqGap);
      if (event < 0) {
        bench.write(kRegIntStatus, kAllEvents);
      } else {
        bench.clear_counter(event);
      }
    }
    if (!bench.ok()) return false;
  } else if (!bench.run_slots(error_slots)) {
    return false;
  }
  for (auto& card : bench.cards) card.errors = LineCardErrors();
  if (!bench.run_slots(heal_slots)) return false;
  if (!bench.drain(drain_limit(bench, args))) return false;
  bench.print_figures();

  // One lost increment, healed only by the refresh rotation
  const int input  = 3 % ports;
  const int output = 5 % ports;
  const int64_t rotation = int64_t(ports) * bench.params.classes;
  bench.context.figures.latency_max   = 0;
  bench.context.figures.latency_count = 0;
  bench.context.figures.latency_sum   = 0.0;
  bench.context.figures.latency_min   = INT64_MAX;
  bench.cards[input].add_unicast(output, 0);
  bench.links[input].force_loss = true;
  const uint64_t delivered      = bench.context.figures.uc_delivered;
  if (!bench.run_until([&] { return bench.context.figures.uc_delivered > delivered; },
                       (rotation + 16) * (bench.params.slot_cycles + 1), "the lost increment to heal")) {
    return false;
  }
  printf("figure lost_increment_healed  after %lld matchings\n", static_cast<long long>(bench.context.figures.latency_max));
  if (bench.context.figures.latency_max <= 2) {
    bench.context.fail("the cell of a lost request message was granted as if the message had arrived");
    return false;
  }

  const uint32_t crc_errors = bench.read_counter(lx::kCrcError);
  const uint32_t seq_gaps   = bench.read_counter(lx::kSeqGap);
  printf("figure crc_errors             %u\n", crc_errors);
  printf("figure seq_gaps               %u\n", seq_gaps);
  if (clear_period > 0) {
    printf("figure irq_rises              %llu\n", static_cast<unsigned long long>(bench.irq_rises));
    if (bench.irq_rises < 2) {
      bench.context.fail("irq_o did not rise again after the clears");
      return false;
    }
  } else if ((errors.pcs.crc_rate > 0 && crc_errors == 0) ||
             (errors.pcs.loss_rate + errors.seq_gap_rate > 0 && seq_gaps == 0)) {
    bench.context.fail("the injected errors were not counted");
    return false;
  }
  uint32_t zero = kNeverEvents | bit(lx::kRefreshDrop) | bit(lx::kCreditDrop);
  if (!multicast) zero |= bit(lx::kAnnounceDrop);
  return finish(bench, args, zero);
}

// ---- Lost grant messages -------------------------------------------------------------------

bool grant_loss(Bench& bench, const Args& args) {
  const int64_t error_slots = args.integer("error-slots", 1000);
  const double rate         = args.real("grant-error-rate", 0.02);
  const bool multicast      = args.real("mc-rate", 0.0) > 0.0;
  if (!bench.bring_up(setup_from(args))) return false;
  traffic_from(bench, args);
  for (auto& card : bench.cards) card.errors.grant_crc_rate = rate;
  if (!bench.run_slots(error_slots)) return false;
  for (auto& card : bench.cards) card.errors.grant_crc_rate = 0.0;
  if (!bench.drain(drain_limit(bench, args))) return false;
  bench.print_figures();
  if (bench.context.figures.grant_messages_lost == 0) {
    bench.context.fail("no grant message was lost");
    return false;
  }
  if (multicast && bench.context.figures.mc_reannounced == 0) {
    bench.context.fail("no multicast copy was announced again after a lost grant message");
    return false;
  }
  return finish(bench, args, kNeverEvents | bit(lx::kCreditDrop) | bit(lx::kCrcError));
}

// ---- Reset in mid-traffic -------------------------------------------------------------------

bool configure(Bench& bench, const Setup& setup) {
  if (setup.mode_write) bench.write(kRegMode, setup.speedup ? kModeSpeedup : 0u);
  bench.context.speedup = setup.mode_write && setup.speedup && bench.speedup_available();
  bench.write(kRegTiming, timing_value(setup.cfg_delay, setup.cfg_lead));
  bench.write(kRegMcCtrl, mc_ctrl_value(setup.mc_j, setup.weight_a, setup.weight_f, setup.mc_slots));
  bench.write(kRegCtrl, 1);
  bench.commit();
  return bench.ok();
}

bool reset_mid_traffic(Bench& bench, const Args& args) {
  const int64_t slots = args.integer("slots", 400);
  const int full_output = static_cast<int>(args.integer("full-output", 7)) % bench.params.ports;
  Setup setup = setup_from(args);
  LineCardErrors errors;
  errors.pcs.crc_rate   = args.real("crc-rate", 0.0);
  errors.pcs.loss_rate  = args.real("loss-rate", 0.0);
  errors.seq_gap_rate   = args.real("seq-gap-rate", 0.0);
  errors.grant_crc_rate = args.real("grant-error-rate", 0.0);
  const bool with_errors =
      errors.pcs.crc_rate + errors.pcs.loss_rate + errors.seq_gap_rate + errors.grant_crc_rate > 0.0;
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);

  // Link and grant errors, if given, run through both resets and their restarts
  for (auto& card : bench.cards) card.errors = errors;
  if (!bench.run_slots(slots)) return false;

  // Reset 1: egress buffer of one output full, and a staged write held across the reset
  bench.fabric.egress[full_output].drain_rate = 0.0;
  if (!bench.run_slots(60)) return false;

  // Commit just after a boundary, so the staged write behind it waits most of a slot
  if (!bench.run_until([&] { return bench.model.cycle_in_slot() == 0; }, 2 * bench.params.slot_cycles, "a boundary")) {
    return false;
  }
  if (!bench.commit()) return false;
  ApbTransfer held;
  held.write = true;
  held.addr  = kRegTiming;
  held.wdata = timing_value(setup.cfg_delay, setup.cfg_lead);
  bench.apb.issue(held);
  const uint64_t before = bench.apb.completed_count();
  bench.run_cycles(2);
  if (bench.apb.completed_count() != before || !bench.apb.in_access()) {
    bench.context.fail("the staged write after COMMIT was not held");
    return false;
  }
  bench.assert_reset(static_cast<int>(args.integer("reset-cycles", 5)));
  if (!bench.run_until([&] { return bench.apb.completed_count() > before; }, 4 * bench.params.ports + 64,
                       "the held write to complete after reset")) {
    return false;
  }
  if (bench.model.init_busy() || bench.model.in_reset()) {
    bench.context.fail("an APB transfer completed while the block was in reset or clearing its RAM");
    return false;
  }
  printf("figure held_write_completed   cycle %lld\n", static_cast<long long>(bench.context.cycle));
  if (!configure(bench, setup)) return false;
  bench.start_sync(setup.sync_period_slots, 3);
  if (!bench.run_until([&] { return bench.model.running(); }, 20 * bench.params.slot_cycles, "the restart")) return false;
  if (!bench.wait_live(40)) return false;
  if (!bench.run_slots(200)) return false;
  bench.fabric.egress[full_output].drain_rate = 1.0;
  if (!bench.run_slots(slots)) return false;

  // Reset 2: a write and a read issued in the first cycle after rst_n rises, which complete in
  // T + 1 at the earliest, T being the first cycle after the RAM clear
  bench.rst_n = false;
  bench.fabric.reset();
  bench.scoreboard.reset();
  bench.run_cycles(static_cast<int>(args.integer("reset-cycles", 5)));
  bench.rst_n = true;
  const int64_t clear_end = bench.context.cycle + 2 + 2 * bench.params.ports;
  ApbTransfer first;
  first.write = true;
  first.addr  = kRegIntEnable;
  first.wdata = 0x5A5;
  bench.apb.issue(first);
  const uint64_t first_done = bench.apb.completed_count() + 1;
  if (!bench.run_until([&] { return bench.apb.completed_count() >= first_done; }, 4 * bench.params.ports + 64,
                       "the first write after reset")) {
    return false;
  }
  printf("figure write_after_release    completed in cycle T + %lld\n",
         static_cast<long long>(bench.last_transfer().completed - clear_end));
  if (bench.last_transfer().completed != clear_end + 1) {
    bench.context.fail("the write issued as rst_n rose did not complete in the cycle after the RAM clear");
    return false;
  }
  if (bench.read(kRegIntEnable) != 0x5A5 || !bench.write(kRegIntEnable, 0)) return false;

  // A read after the clear has its one wait state
  ApbTransfer after_clear;
  after_clear.addr = kRegId;
  bench.apb.issue(after_clear);
  const uint64_t second_done = bench.apb.completed_count() + 1;
  int64_t issued_at = bench.context.cycle;
  if (!bench.run_until([&] { return bench.apb.completed_count() >= second_done; }, 16, "the read after the clear")) {
    return false;
  }
  printf("figure read_after_clear       %lld cycles from setup to completion\n",
         static_cast<long long>(bench.context.cycle - issued_at));
  if (bench.context.cycle - issued_at != 3) {
    bench.context.fail("a read after the RAM clear did not complete after exactly one wait state");
    return false;
  }
  if (!configure(bench, setup)) return false;
  if (!bench.run_until([&] { return bench.model.running(); }, 20 * bench.params.slot_cycles, "the restart")) return false;
  if (!bench.wait_live(40)) return false;
  if (!bench.run_slots(slots)) return false;

  // Errors off, and the refresh rotation heals what they lost
  if (with_errors) {
    for (auto& card : bench.cards) card.errors = LineCardErrors();
    if (!bench.run_slots(args.integer("heal-slots", 300))) return false;
  }
  bench.print_figures();
  if (errors.grant_crc_rate > 0.0 && bench.context.figures.grant_messages_lost == 0) {
    bench.context.fail("no grant message was lost");
    return false;
  }
  return finish(bench, args, kNeverEvents);
}

// ---- Re-sync under traffic --------------------------------------------------------------------

bool check_sync_count(Bench& bench, size_t from, size_t to, int period_slots, const std::string& segment) {
  const auto& boundaries = bench.pulse_boundaries;
  if (to <= from + 1) {
    bench.context.fail("no sync pulse was seen in segment " + segment);
    return false;
  }
  for (size_t index = from + 1; index < to; ++index) {
    const int64_t slots = boundaries[index] - boundaries[from];
    const int64_t pulses = static_cast<int64_t>(index - from);
    if (slots != pulses * period_slots) {
      bench.context.fail(strf("%s: %lld sync periods span %lld slots, expected %lld", segment.c_str(),
                              static_cast<long long>(pulses), static_cast<long long>(slots),
                              static_cast<long long>(pulses * period_slots)));
      return false;
    }
  }
  printf("figure sync_count_%-12s %zu pulses, %lld slots\n", segment.c_str(), to - from - 1,
         static_cast<long long>(boundaries[to - 1] - boundaries[from]));
  return true;
}

bool resync(Bench& bench, const Args& args) {
  const int slot_cycles = bench.params.slot_cycles;
  Setup setup           = setup_from(args);
  const int period      = setup.sync_period_slots;
  const int drift_period = static_cast<int>(args.integer("drift-period", 16));
  if (!args.has("sync-loss")) setup.sync_loss = std::min(255, 2 * std::max(period, drift_period) + 4);
  const int64_t hold    = args.integer("hold-slots", 120);
  if (!start_traffic(bench, args, setup, hold)) return false;

  // Late and early phase steps
  size_t segment = bench.pulse_boundaries.size();
  const std::vector<int> steps = list_argument(args, "steps", "3,-4,2,-1");
  for (int step : steps) {
    bench.timing.step_phase(step);
    if (!bench.run_slots(hold)) return false;
  }
  if (!check_sync_count(bench, segment, bench.pulse_boundaries.size(), period, "steps")) return false;

  // Drift both ways: a pulse every S * K + 1 cycles, then S * K - 1
  const int64_t next_rise = bench.timing.rises.back() + int64_t(period) * slot_cycles;
  bench.timing.start(next_rise, int64_t(drift_period) * slot_cycles);
  bench.run_slots(period + 1);
  segment = bench.pulse_boundaries.size();
  for (int sign : {1, -1}) {
    bench.timing.set_drift(sign);
    if (!bench.run_slots(int64_t(drift_period) * args.integer("drift-pulses", 12))) return false;
  }
  bench.timing.set_drift(0);
  if (!bench.run_slots(int64_t(drift_period) * 6)) return false;
  if (!check_sync_count(bench, segment, bench.pulse_boundaries.size(), drift_period, "drift")) return false;

  // Stray pulses between regular ones
  bench.timing.start(bench.timing.rises.back() + int64_t(drift_period) * slot_cycles, int64_t(period) * slot_cycles);
  bench.run_slots(drift_period + 1);
  segment = bench.pulse_boundaries.size();
  for (int glitch = 0; glitch < 3; ++glitch) {
    bench.timing.glitch(bench.context.cycle + 5 + glitch * 3 * slot_cycles);
    if (!bench.run_slots(period + 8)) return false;
  }
  if (!bench.run_slots(hold)) return false;
  if (!check_sync_count(bench, segment, bench.pulse_boundaries.size(), period, "glitches")) return false;

  // Sync loss, then pulses again at another phase
  bench.timing.stop();
  if (!wait_status(bench, kStatusSyncLost, true, 64 + period, "SYNC_LOST")) return false;
  bench.start_sync(period, slot_cycles / 2);
  if (!wait_status(bench, kStatusSyncLost, false, 64 + period, "SYNC_LOST to clear")) return false;
  if (!bench.run_slots(hold)) return false;
  segment = bench.pulse_boundaries.size();
  if (!bench.run_slots(hold)) return false;
  if (!check_sync_count(bench, segment, bench.pulse_boundaries.size(), period, "after_loss")) return false;

  bench.print_figures();
  const uint32_t resyncs = bench.read_counter(lx::kResync);
  const uint32_t losses  = bench.read_counter(lx::kSyncLoss);
  printf("figure resync_events          %u\n", resyncs);
  printf("figure sync_loss_events       %u\n", losses);
  if (resyncs < steps.size() || losses != 1) {
    bench.context.fail("the phase steps and the one sync loss were not counted as such");
    return false;
  }
  if (!check_latency(bench, false)) return false;
  return finish(bench, args, kCleanEvents);
}

// ---- Port enables and pause under traffic ------------------------------------------------------

bool enables(Bench& bench, const Args& args) {
  const uint64_t all  = bench.context.all_ports();
  const int64_t hold  = args.integer("hold-slots", 150);
  const uint64_t in_off  = mask_argument(args, "inputs-off", 0x0Cull) & all;
  const uint64_t out_off = mask_argument(args, "outputs-off", 0x30ull) & all;
  if (!bench.bring_up(setup_from(args))) return false;
  traffic_from(bench, args);
  if (!bench.run_slots(hold)) return false;

  // Inputs and outputs disabled: their multicast copies are pruned
  bench.context.out_enable = all & ~out_off;
  bench.write_enables(kRegInEnableLo, all & ~in_off);
  bench.write_enables(kRegOutEnableLo, all & ~out_off);
  bench.commit();
  if (!bench.run_slots(hold)) return false;

  // Pause with ENABLE low, then run again
  bench.write(kRegCtrl, 0);
  bench.commit();
  if (!bench.run_slots(hold / 3)) return false;
  bench.write(kRegCtrl, 1);
  bench.write_enables(kRegInEnableLo, all);
  bench.write_enables(kRegOutEnableLo, all);
  bench.commit();
  bench.context.out_enable = all;
  if (!bench.run_slots(hold)) return false;

  bench.print_figures();
  if (bench.context.traffic.mc_rate > 0.0 && bench.context.figures.mc_copies_pruned == 0) {
    bench.context.fail("no multicast copy was pruned by OUT_ENABLE");
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Register map sweep ----------------------------------------------------------------------

// Every read and write is checked against the model by the bench, so the sweep only drives them.
bool register_map(Bench& bench, const Args& args) {
  const int passes = static_cast<int>(args.integer("passes", 2));
  Setup setup      = setup_from(args);
  bench.apb.rotate_prot = args.integer("prot", 0) != 0;
  bench.rst_n = false;
  bench.run_cycles(setup.reset_cycles);
  bench.rst_n = true;

  Rng& rng = bench.context.traffic_rng;
  for (int pass = 0; pass < passes && bench.ok(); ++pass) {
    for (uint32_t addr = 0; addr < 0x1000 && bench.ok(); addr += 4) bench.read(static_cast<uint16_t>(addr));

    // Writes with all strobes, then random data and strobes, to every address but COMMIT and CTRL
    for (uint32_t addr = 0; addr < 0x1000 && bench.ok(); addr += 4) {
      if (addr == kRegCommit || addr == kRegCtrl) continue;
      const uint32_t data = pass == 0 ? 0xFFFFFFFFu : static_cast<uint32_t>(rng.next());
      const uint8_t strb  = pass == 0 ? 0xF : static_cast<uint8_t>(rng.below(16));
      bench.write(static_cast<uint16_t>(addr), data, strb);
      bench.read(static_cast<uint16_t>(addr));
    }
    bench.commit();
    for (uint32_t addr = 0; addr < 0x300 && bench.ok(); addr += 4) bench.read(static_cast<uint16_t>(addr));
    // PADDR 1:0 are ignored
    bench.read(static_cast<uint16_t>(kRegSyncCtrl | 3));
    bench.write(static_cast<uint16_t>(kRegIntEnable | 2), 0x5A5, 0xF);
    bench.read(kRegIntEnable);
  }
  printf("figure apb_transfers          %llu\n", static_cast<unsigned long long>(bench.apb_transfers));
  return bench.ok();
}

// ---- Lane completing at the cut-off --------------------------------------------------------

bool lane_phase(Bench& bench, const Args& args) {
  const int port     = static_cast<int>(args.integer("lane-port", 5)) % bench.params.ports;
  const int64_t hold = args.integer("hold-slots", 100);
  Setup setup = setup_from(args);
  // The lane keeps its own slot clock, so slews move its messages against the boundaries.
  bench.cards[port].phase = static_cast<int>(args.integer("lane-phase", bench.params.slot_cycles - 3));
  bench.cards[port].follow_timing = false;
  if (!start_traffic(bench, args, setup, hold)) return false;

  // Slews in both directions move the lane's messages across the cut-off
  for (int step : list_argument(args, "steps", "-3,3")) {
    bench.timing.step_phase(step);
    if (!bench.run_slots(hold)) return false;
  }
  bench.print_figures();
  const uint32_t slips = bench.read_counter(lx::kLaneSlip);
  const uint32_t drops = bench.read_counter(lx::kLaneDrop);
  printf("figure lane_slips             %u\n", slips);
  printf("figure lane_drops             %u\n", drops);
  printf("figure lane_phase_register    %u\n", bench.read(uint16_t(kRegPhaseBase + 4 * port)));
  if (slips == 0) {
    bench.context.fail("no message of the lane crossed the cut-off");
    return false;
  }
  return finish(bench, args, kCleanEvents & ~(bit(lx::kLaneSlip) | bit(lx::kLaneDrop) | bit(lx::kSeqGap)) &
                                 ~(bit(lx::kRefreshDrop) | bit(lx::kAnnounceDrop)));
}

// ---- Register changes under traffic ---------------------------------------------------------

bool registers(Bench& bench, const Args& args) {
  const int ports       = bench.params.ports;
  const int slot_cycles = bench.params.slot_cycles;
  const int64_t hold    = args.integer("hold-slots", 60);
  Setup setup           = setup_from(args);
  if (!start_traffic(bench, args, setup, hold)) return false;

  auto set_offsets = [&](const std::function<int(int)>& value) {
    for (int port = 0; port < ports; ++port) bench.write(uint16_t(kRegOffsetBase + 4 * port), value(port));
    bench.commit();
    return bench.run_slots(hold);
  };
  auto set_timing = [&](int delay, int lead) {
    bench.write(kRegTiming, timing_value(delay, lead));
    bench.commit();
    return bench.run_slots(hold);
  };

  // Launch offsets up, to the limit and down
  if (!set_offsets([&](int port) { return (port * 7) % (2 * slot_cycles + 1); })) return false;
  if (!set_offsets([&](int) { return 2 * slot_cycles; })) return false;
  if (!set_offsets([&](int port) { return port % 3; })) return false;
  if (!set_offsets([&](int) { return 63; })) return false;
  if (!set_offsets([&](int) { return 0; })) return false;

  // CFG_LEAD and CFG_DELAY up and down
  if (!set_timing(2, slot_cycles - 2)) return false;
  if (!set_timing(2, 15)) return false;
  if (!set_timing(2, 1)) return false;
  if (!set_timing(6, 1)) return false;
  if (!set_timing(1, 1)) return false;
  if (!set_timing(7, 0)) return false;
  if (!set_timing(0, 3)) return false;
  if (!set_timing(3, 0)) return false;

  // Commit during a slew, of values staged before it
  bench.write(kRegTiming, timing_value(4, 2));
  for (int port = 0; port < ports; ++port) bench.write(uint16_t(kRegOffsetBase + 4 * port), (port * 5) % 20);
  bench.timing.step_phase(slot_cycles / 2 - 1);
  if (!bench.run_until([&] { return bench.read(kRegStatus) & kStatusSlewing; }, 64 * (slot_cycles + 1), "a slew")) {
    return false;
  }
  bench.commit();
  const uint32_t status = bench.read(kRegStatus);
  printf("figure commit_in_slew         status %02x after the commit\n", status);
  if (!(status & kStatusSlewing)) {
    bench.context.fail("the commit did not land inside the slew; shorten the test's register writes");
    return false;
  }
  if (!wait_status(bench, kStatusSlewing, false, 64, "the slew to end")) return false;
  if (!set_offsets([&](int) { return 0; })) return false;
  if (!set_timing(2, 0)) return false;

  bench.print_figures();
  return finish(bench, args, kCleanEvents);
}

// ---- Slews under test ----------------------------------------------------------------------

// TOLERANCE 0 and CONFIRM 1 unless the options set them, so that a phase step slews after one pulse
Setup slew_setup_from(const Args& args, bool slew, int loss = 32) {
  Setup setup = setup_from(args);
  if (slew) {
    setup.sync_tolerance = static_cast<int>(args.integer("sync-tolerance", 0));
    setup.sync_confirm   = static_cast<int>(args.integer("sync-confirm", 1));
    setup.sync_loss      = static_cast<int>(args.integer("sync-loss", loss));
  }
  return setup;
}

// Largest phase step in cycles
int max_phase_step(int slot_cycles) { return std::max(1, (slot_cycles - 1) / 2 - 1); }

// Pulses from one phase step to the next, enough for the slew of the step before to end
int phase_step_pulses(int slot_cycles) { return 12 + max_phase_step(slot_cycles); }

// Phase steps late and early in turn, growing to max_step and back to 1
void step_phase_in_turn(Bench& bench, int step_pulses) {
  const int max_step = max_phase_step(bench.params.slot_cycles);
  bench.on_sync_seen = [&bench, max_step, step_pulses, pulses = int64_t(0), step_index = 0](int64_t) mutable {
    if (++pulses % step_pulses != 0) return;
    const int magnitude = 1 + (step_index / 2) % max_step;
    bench.timing.step_phase(step_index % 2 == 0 ? magnitude : -magnitude);
    ++step_index;
  };
}

// ---- Commits at every cycle of the slot -----------------------------------------------------

// Staged values as the test last wrote them
struct StagedValues {
  bool enable         = true;
  int mc_j            = 8;
  int weight_a        = 15;
  int weight_f        = 1;
  int mc_slots        = 8;
  int cfg_delay       = 2;
  int cfg_lead        = 0;
  int tolerance       = 1;
  int confirm         = 3;
  int loss            = 16;
  int quiet_slots     = 16;
  uint64_t in_enable  = ~0ull;
  uint64_t out_enable = ~0ull;
  std::vector<int> offset;
};

StagedValues staged_from(const Bench& bench, const Setup& setup) {
  StagedValues values;
  values.mc_j       = setup.mc_j;
  values.weight_a   = setup.weight_a;
  values.weight_f   = setup.weight_f;
  values.mc_slots   = setup.mc_slots;
  values.cfg_delay  = setup.cfg_delay;
  values.cfg_lead   = setup.cfg_lead;
  values.tolerance  = setup.sync_tolerance;
  values.confirm    = setup.sync_confirm;
  values.loss       = setup.sync_loss;
  values.in_enable  = setup.in_enable & bench.context.all_ports();
  values.out_enable = setup.out_enable & bench.context.all_ports();
  values.offset.assign(bench.params.ports, 0);
  for (size_t port = 0; port < setup.launch_offset.size() && port < values.offset.size(); ++port) {
    values.offset[port] = setup.launch_offset[port];
  }
  return values;
}

int pick_other(Rng& rng, const std::vector<int>& choices, int current) {
  int value = current;
  for (int attempt = 0; attempt < 16 && value == current; ++attempt) value = choices[rng.below(int(choices.size()))];
  return value;
}

// A few ports off, or every port on again
uint64_t pick_enables(Rng& rng, uint64_t all, int ports, uint64_t current) {
  if (current != all && rng.below(2) == 0) return all;
  uint64_t value = all;
  const int off  = 1 + rng.below(3);
  for (int index = 0; index < off; ++index) value &= ~(1ull << rng.below(ports));
  return value;
}

const std::vector<std::string>& change_names() {
  static const std::vector<std::string> names = {"weight_a", "weight_f", "mc_j",  "mc_slots", "in_enable", "out_enable",
                                                 "offsets",  "delay",    "lead",  "enable",   "all",       "sync_ctrl"};
  return names;
}

// New values for one change, written to the staging registers. The lead change alternates
// between 0 and S - 2, so that its rises are as large as the limit allows.
bool stage_change(Bench& bench, StagedValues& values, const std::string& change, bool sync_ctrl) {
  const int ports       = bench.params.ports;
  const int slot_cycles = bench.params.slot_cycles;
  const uint64_t all    = bench.context.all_ports();
  Rng& rng              = bench.context.error_rng;
  const bool every      = change == "all";

  if (change == "weight_a" || every) values.weight_a = values.weight_a >= 8 ? rng.below(4) : 12 + rng.below(4);
  if (change == "weight_f" || every) values.weight_f = values.weight_f >= 8 ? rng.below(4) : 12 + rng.below(4);
  if (change == "mc_j" || every) values.mc_j = pick_other(rng, {0, 1, 2, 3, ports / 2, ports, 64, 127}, values.mc_j);
  if (change == "mc_slots" || every) {
    values.mc_slots = values.mc_slots >= 8 ? pick_other(rng, {0, 1, 4}, -1) : pick_other(rng, {12, 15, 16, 31}, -1);
  }
  if (change == "in_enable" || every) values.in_enable = pick_enables(rng, all, ports, values.in_enable);
  if (change == "out_enable" || every) values.out_enable = pick_enables(rng, all, ports, values.out_enable);
  if (change == "delay" || every) values.cfg_delay = pick_other(rng, {0, 1, 2, 3, 4, 5, 6, 7}, values.cfg_delay);
  if (change == "lead") values.cfg_lead = values.cfg_lead == 0 ? slot_cycles - 2 : 0;
  if (every) values.cfg_lead = pick_other(rng, {0, 1, slot_cycles / 2, slot_cycles - 3, slot_cycles - 2, 15}, values.cfg_lead);
  if (change == "enable") values.enable = !values.enable;
  if (every) values.enable = true;
  if (change == "sync_ctrl" || (every && sync_ctrl)) {
    values.tolerance = 1 - values.tolerance;
    values.confirm   = values.confirm == 1 ? 2 : 1;
  }

  if (change == "weight_a" || change == "weight_f" || change == "mc_j" || change == "mc_slots" || every) {
    bench.write(kRegMcCtrl, mc_ctrl_value(values.mc_j, values.weight_a, values.weight_f, values.mc_slots));
  }
  if (change == "in_enable" || every) bench.write_enables(kRegInEnableLo, values.in_enable);
  if (change == "out_enable" || every) bench.write_enables(kRegOutEnableLo, values.out_enable);
  if (change == "offsets" || every) {
    for (int port = 0; port < ports; ++port) {
      if (rng.below(2) == 0) continue;
      const int value = rng.below(8) == 0 ? 63 : rng.below(2 * slot_cycles + 1);
      if (value == values.offset[port]) continue;
      values.offset[port] = value;
      bench.write(uint16_t(kRegOffsetBase + 4 * port), static_cast<uint32_t>(value));
    }
  }
  if (change == "delay" || change == "lead" || every) bench.write(kRegTiming, timing_value(values.cfg_delay, values.cfg_lead));
  if (change == "enable" || every) bench.write(kRegCtrl, values.enable ? 1 : 0);
  if (change == "sync_ctrl" || (every && sync_ctrl)) {
    bench.write(kRegSyncCtrl, sync_ctrl_value(values.tolerance, values.confirm, values.loss));
  }
  return bench.ok();
}

// Where a cycle falls in the slot timebase, from the model's length plan
struct SlotPosition {
  uint32_t length      = 0;
  uint32_t cycle       = 0;
  uint32_t next_length = 0;  // length of the slot after it
  int slots_ahead      = 0;  // slots after the current one
};

// Position of the cycle 'ahead' cycles after the upcoming one; false past the length plan.
bool position_ahead(const lx::Model& model, int64_t ahead, SlotPosition& position) {
  int slots        = 0;
  uint32_t cycle   = model.cycle_in_slot();
  uint32_t length  = model.slot_length();
  for (int64_t step = 0; step < ahead; ++step) {
    if (++cycle == length) {
      cycle  = 0;
      length = model.planned_length(++slots);
    }
  }
  if (slots + 1 > 8) return false;
  position.length      = length;
  position.cycle       = cycle;
  position.next_length = model.planned_length(slots + 1);
  position.slots_ahead = slots;
  return true;
}

// Values that a matching record shows: effective j and D(m)
struct Expected {
  uint32_t slot  = 0;
  uint32_t mc_j  = 0;
  uint32_t delay = 0;
};

uint32_t effective_j(int value) { return static_cast<uint32_t>(std::min(value, 64)); }
uint32_t effective_delay(int value) { return static_cast<uint32_t>(std::max(value, 1)); }

// One commit write that completes 'ahead' cycles after the upcoming one. The values become active
// at the first boundary b with b >= t + 2; M(m) of that boundary must carry them and M(m - 1) the
// values before, which the records check against the model.
bool commit_ahead(Bench& bench, int64_t ahead, const SlotPosition& target, const StagedValues& before,
                  const StagedValues& after, std::deque<Expected>& checks) {
  if (bench.model.commit_pending() || bench.model.lead_rise_pending()) {
    bench.context.fail("a commit or a CFG_LEAD rise is still pending where the test places the next commit");
    return false;
  }
  if (ahead > 1 && !bench.run_cycles(ahead - 1)) return false;
  SlotPosition position;
  if (!position_ahead(bench.model, 1, position) || position.length != target.length ||
      position.cycle != target.cycle) {
    bench.context.fail(strf("the length plan did not hold: the commit was aimed at cycle %u of a slot of %u",
                            target.cycle, target.length));
    return false;
  }
  const int64_t landing = bench.context.cycle + 1;
  const uint32_t slot   = bench.model.slot();
  if (!bench.commit()) return false;
  if (bench.last_transfer().completed != landing) {
    bench.context.fail(strf("the commit completed in cycle %lld, not in its target cycle %lld",
                            static_cast<long long>(bench.last_transfer().completed), static_cast<long long>(landing)));
    return false;
  }

  // Slot whose boundary takes the commit
  const bool in_reach        = position.length - position.cycle >= 2;
  const uint32_t effect_slot = (slot + 1 + position.slots_ahead + (in_reach ? 0 : 1)) & 0xFFFFu;
  Expected previous;
  previous.slot  = (effect_slot - 1) & 0xFFFFu;
  previous.mc_j  = effective_j(before.mc_j);
  previous.delay = effective_delay(before.cfg_delay);
  Expected next;
  next.slot  = effect_slot;
  next.mc_j  = effective_j(after.mc_j);
  next.delay = effective_delay(after.cfg_delay);
  checks.push_back(previous);
  checks.push_back(next);
  return true;
}

bool check_record(Bench& bench, std::deque<Expected>& checks, const lx::MatchRecord& record) {
  const uint32_t slot = record.slot & 0xFFFFu;
  if (!checks.empty() && static_cast<int16_t>(slot - checks.front().slot) > 0) {
    bench.context.fail(strf("no record of M(%u) was seen to check the commit", checks.front().slot));
    return false;
  }
  while (!checks.empty() && checks.front().slot == slot) {
    const Expected& expected = checks.front();
    if (record.mc_j != expected.mc_j || record.delay != expected.delay) {
      bench.context.fail(strf("M(%u) runs with j %u and D %u, the commits give j %u and D %u", slot, record.mc_j,
                              record.delay, expected.mc_j, expected.delay));
      return false;
    }
    checks.pop_front();
  }
  return true;
}

// Commits landed by slot length (S - 1, S, S + 1) and cycle
struct LandingCount {
  std::vector<std::vector<uint64_t>> count;  // [length - (S - 1)][cycle]
  explicit LandingCount(int slot_cycles) : count(3, std::vector<uint64_t>(slot_cycles + 1, 0)) {}
  uint64_t& at(int slot_cycles, const SlotPosition& position) {
    return count[position.length + 1 - slot_cycles][position.cycle];
  }
};

bool restore_defaults(Bench& bench, StagedValues& values, const Setup& setup, std::deque<Expected>& checks) {
  StagedValues defaults = staged_from(bench, setup);
  defaults.enable = true;
  const StagedValues before = values;
  bench.write(kRegMcCtrl, mc_ctrl_value(defaults.mc_j, defaults.weight_a, defaults.weight_f, defaults.mc_slots));
  bench.write(kRegTiming, timing_value(defaults.cfg_delay, defaults.cfg_lead));
  bench.write(kRegSyncCtrl, sync_ctrl_value(defaults.tolerance, defaults.confirm, defaults.loss));
  bench.write_enables(kRegInEnableLo, bench.context.all_ports());
  bench.write_enables(kRegOutEnableLo, bench.context.all_ports());
  for (int port = 0; port < bench.params.ports; ++port) {
    if (values.offset[port] != defaults.offset[port]) {
      bench.write(uint16_t(kRegOffsetBase + 4 * port), static_cast<uint32_t>(defaults.offset[port]));
    }
  }
  bench.write(kRegCtrl, 1);
  if (!bench.run_until([&] { return !bench.model.lead_rise_pending(); }, 10 * (bench.params.slot_cycles + 1),
                       "the CFG_LEAD rise before")) {
    return false;
  }
  SlotPosition position;
  if (!bench.ok() || !position_ahead(bench.model, 1, position)) return false;
  values = defaults;
  if (!commit_ahead(bench, 1, position, before, values, checks)) return false;
  bench.context.out_enable = bench.context.all_ports();
  return true;
}

// Commits land at every cycle of the slot, one kind of change after another and all together.
// With --slew, the timing card steps its phase every few pulses, and commits are aimed at every
// cycle of the shortened and lengthened slots, the first and last two of each for every kind of
// change, and a CFG_LEAD rise to S - 2 whose reserved data slot is a shortened slot. Each commit
// waits until no CFG_LEAD rise is pending, so that it lands where it is aimed.
bool commit_positions(Bench& bench, const Args& args) {
  const int slot_cycles     = bench.params.slot_cycles;
  const bool slew           = args.integer("slew", 0) != 0;
  const int rounds          = static_cast<int>(args.integer("rounds", 1));
  const int64_t max_commits = args.integer("max-commits", 4000);
  const Setup setup         = slew_setup_from(args, slew);
  std::vector<std::string> changes;
  std::stringstream chosen_changes(args.text("changes", ""));
  for (std::string name; std::getline(chosen_changes, name, ',');) {
    if (std::find(change_names().begin(), change_names().end(), name) == change_names().end()) {
      bench.context.fail("unknown change '" + name + "'");
      return false;
    }
    changes.push_back(name);
  }
  if (changes.empty()) {
    for (const std::string& name : change_names()) {
      if (name != "sync_ctrl" || slew) changes.push_back(name);
    }
  }
  if (!start_traffic(bench, args, setup, args.integer("hold-slots", 30))) return false;

  std::deque<Expected> checks;

  // Phase steps, each after the slew before it
  const int step_pulses = static_cast<int>(args.integer("step-pulses", phase_step_pulses(slot_cycles)));
  if (slew) step_phase_in_turn(bench, step_pulses);

  // Slot lengths as they start
  std::array<uint64_t, 3> slots_of_length{};
  auto count_lengths = [&](const lx::MatchRecord& record) {
    check_record(bench, checks, record);
    const int index = static_cast<int>(bench.model.slot_length()) + 1 - slot_cycles;
    if (index >= 0 && index < 3) ++slots_of_length[index];
  };
  bench.on_record = count_lengths;

  // Targets: [change][length index][cycle] still to be hit, and every cycle of a slewed slot
  const int change_count = static_cast<int>(changes.size());
  auto boundary_cycle = [&](uint32_t length, uint32_t cycle) {
    return cycle <= 1 || cycle + 2 >= length;
  };
  std::vector<LandingCount> per_change(change_count, LandingCount(slot_cycles));
  LandingCount landed(slot_cycles);
  uint64_t lead_rise_short = 0;
  std::vector<int> sweep(change_count, 0);

  auto slewed_done = [&]() {
    if (!slew) return true;
    for (uint32_t length : {uint32_t(slot_cycles - 1), uint32_t(slot_cycles + 1)}) {
      for (uint32_t cycle = 0; cycle < length; ++cycle) {
        SlotPosition position;
        position.length = length;
        position.cycle  = cycle;
        if (landed.at(slot_cycles, position) == 0) return false;
        for (int change = 0; change < change_count; ++change) {
          if (boundary_cycle(length, cycle) && per_change[change].at(slot_cycles, position) == 0) return false;
        }
      }
    }
    return lead_rise_short > 0 || std::find(changes.begin(), changes.end(), "lead") == changes.end();
  };

  StagedValues values = staged_from(bench, setup);
  int rotation = 0;
  const int64_t nominal_commits = int64_t(rounds) * change_count * slot_cycles;
  int64_t commits = 0;
  for (; bench.ok() && commits < max_commits && (commits < nominal_commits || !slewed_done()); ++commits) {
    // Without slews every change runs through the S cycles in turn. With them the change rotates,
    // and a fall of CFG_LEAD to 0 is followed by a rise to S - 2, because the all-at-once change
    // between two turns of the lead leaves it at some other value.
    const int change = slew ? rotation % change_count : static_cast<int>((commits / slot_cycles) % change_count);
    const std::string& name = changes[change];
    const StagedValues before = values;
    if (!stage_change(bench, values, name, slew)) return false;
    if (!bench.run_until([&] { return !bench.model.commit_pending() && !bench.model.lead_rise_pending(); },
                         10 * (slot_cycles + 1), "the commit and the CFG_LEAD rise before")) {
      return false;
    }
    const bool lead_rise = name == "lead" && before.cfg_lead == 0 && values.cfg_lead == slot_cycles - 2;

    // The rise reserves data slot c + 1 + D(c) unless a CFG_DELAY fall left a higher one owned
    auto reserved_short = [&](const SlotPosition& position) {
      const int ahead = position.slots_ahead + 2 + static_cast<int>(effective_delay(values.cfg_delay));
      return ahead <= 8 && bench.model.planned_length(ahead) + 1 == uint32_t(slot_cycles);
    };

    // The first landing cycle that serves the most wanted target
    int64_t chosen = -1;
    SlotPosition target;
    const int64_t horizon = int64_t(4) * (slot_cycles + 1);
    for (int pass = 0; pass < 4 && chosen < 0; ++pass) {
      if (!slew && pass < 3) continue;
      for (int64_t ahead = 1; ahead <= (pass < 3 ? horizon : 2 * slot_cycles + 2) && chosen < 0; ++ahead) {
        SlotPosition position;
        if (!position_ahead(bench.model, ahead, position)) break;
        const bool slewed = position.length != uint32_t(slot_cycles);
        bool wanted       = false;
        if (pass == 0) {
          wanted = lead_rise && position.cycle + 2 == position.length && reserved_short(position);
        } else if (pass == 1) {
          wanted = slewed && boundary_cycle(position.length, position.cycle) &&
                   per_change[change].at(slot_cycles, position) == 0;
        } else if (pass == 2) {
          wanted = slewed && landed.at(slot_cycles, position) == 0;
        } else {
          wanted = position.cycle == uint32_t(sweep[change] % int(position.length));
        }
        if (wanted) {
          chosen = ahead;
          target = position;
        }
      }
    }
    if (chosen < 0) {
      bench.context.fail("no landing cycle found for the next commit");
      return false;
    }
    if (target.cycle == uint32_t(sweep[change] % int(target.length))) ++sweep[change];
    if (name == "out_enable" || name == "all") bench.context.out_enable = values.out_enable;
    if (!commit_ahead(bench, chosen, target, before, values, checks)) return false;
    ++landed.at(slot_cycles, target);
    ++per_change[change].at(slot_cycles, target);
    if (lead_rise && target.cycle + 2 == target.length && reserved_short(target)) ++lead_rise_short;
    if (!(name == "lead" && values.cfg_lead == 0)) ++rotation;

    // STATUS right after the commit, and a pause now and then
    if (commits % 3 == 0) bench.read(kRegStatus);
    if (commits % 7 == 0) bench.run_slots(1 + (commits / 7) % 3);
  }
  if (!bench.ok()) return false;
  bench.on_sync_seen = nullptr;
  if (!restore_defaults(bench, values, setup, checks) || !bench.run_slots(20)) return false;
  bench.on_record = nullptr;

  bench.print_figures();
  printf("figure commits                %lld\n", static_cast<long long>(commits));
  printf("figure slots_by_length        %llu of S - 1, %llu of S, %llu of S + 1\n",
         static_cast<unsigned long long>(slots_of_length[0]), static_cast<unsigned long long>(slots_of_length[1]),
         static_cast<unsigned long long>(slots_of_length[2]));
  for (int index = 0; index < 3; ++index) {
    const int length = slot_cycles - 1 + index;
    std::string line;
    for (int cycle = 0; cycle < length; ++cycle) {
      line += strf(" %llu", static_cast<unsigned long long>(landed.count[index][cycle]));
    }
    printf("figure commits_in_slot_of_%-2d  by cycle:%s\n", length, line.c_str());
  }
  if (slew) {
    printf("figure lead_rise_one_cycle    %llu commits, %llu configuration words held one cycle\n",
           static_cast<unsigned long long>(lead_rise_short), static_cast<unsigned long long>(bench.config_back_to_back));
    if (lead_rise_short > 0 && bench.config_back_to_back == 0) {
      bench.context.fail("no configuration word was held for one cycle after a CFG_LEAD rise in a shortened slot");
      return false;
    }
  }
  if (!slewed_done()) {
    bench.context.fail(strf("after %lld commits some landing cycles of slewed slots are still not hit",
                            static_cast<long long>(commits)));
    return false;
  }
  if (slew && (slots_of_length[0] == 0 || slots_of_length[2] == 0)) {
    bench.context.fail("the timebase did not slew both ways");
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Start with a commit near the first sync pulse ---------------------------------------------

// Every port enabled again, so that the queues can drain
bool enable_all_ports(Bench& bench) {
  const uint64_t all = bench.context.all_ports();
  bench.write_enables(kRegInEnableLo, all);
  bench.write_enables(kRegOutEnableLo, all);
  bench.write(kRegCtrl, 1);
  bench.commit();
  bench.context.out_enable = all;
  return bench.ok();
}

// Resets the block with its queues drained and waits out the RAM clear.
bool reset_drained(Bench& bench, const Args& args) {
  if (!enable_all_ports(bench) || !bench.drain(drain_limit(bench, args))) return false;
  bench.timing.stop();
  bench.assert_reset(4);
  bench.read(kRegId);
  return bench.ok();
}

// Every staged value but ENABLE at random, RESTART_CTRL included
bool stage_start_values(Bench& bench, StagedValues& values) {
  if (!stage_change(bench, values, "all", false)) return false;
  values.quiet_slots = pick_other(bench.context.error_rng, {0, 1, 3, 16}, values.quiet_slots);
  return bench.write(kRegRestartCtrl, static_cast<uint32_t>(values.quiet_slots));
}

// Runs to the scheduler start and checks that b(0) is the cycle after 'seen', then lets every port
// restart and carries traffic for a while.
bool expect_start(Bench& bench, const Args& args, int64_t seen, const std::string& round) {
  const int slot_cycles = bench.params.slot_cycles;
  if (!bench.run_until([&] { return bench.model.running(); }, 4 * slot_cycles, "the scheduler to start (" + round + ")")) {
    return false;
  }
  const int64_t start = bench.context.cycle - bench.model.cycle_in_slot();
  if (bench.model.slot() != 0 || start != seen + 1) {
    bench.context.fail(strf("%s: b(0) in cycle %lld, expected %lld, the cycle after the pulse seen in %lld", round.c_str(),
                            static_cast<long long>(start), static_cast<long long>(seen + 1), static_cast<long long>(seen)));
    return false;
  }
  if (!bench.wait_live(60)) return false;
  traffic_from(bench, args);
  return bench.run_slots(args.integer("slots", 40));
}

// The scheduler starts on the first pulse seen while ENABLE is active, and a commit around that
// pulse takes effect at the first boundary b >= t + 2, the shortened slot's end b(0) included.
// Each round resets the drained block. In the ENABLE rounds the pulse is seen delta cycles after
// the boundary at which the commit of ENABLE and every other value takes effect, so a pulse
// before it is ignored and the next one starts the scheduler. In the value rounds ENABLE is
// already active, the pulse is seen in a given cycle of a stopped slot, and the commit of every
// other value lands at a given offset from it.
bool start_near_sync(Bench& bench, const Args& args) {
  const int slot_cycles = bench.params.slot_cycles;
  Setup setup           = setup_from(args);
  const std::string all_deltas = strf("-2,-1,0,1,2,%d,%d", slot_cycles - 1, slot_cycles);
  const std::vector<int> deltas = list_argument(args, "enable-offsets", all_deltas);
  const std::vector<int> commit_offsets = list_argument(args, "commit-offsets", "-3,-2,-1,0,1");
  const std::string all_cycles = strf("0,1,%d,%d", slot_cycles / 2, slot_cycles - 1);
  const std::vector<int> pulse_cycles = list_argument(args, "pulse-cycles", all_cycles);
  if (!start_traffic(bench, args, setup, args.integer("slots", 40))) return false;

  std::deque<Expected> checks;
  bench.on_record = [&](const lx::MatchRecord& record) { check_record(bench, checks, record); };
  auto to_boundary = [&]() {
    return bench.run_until([&] { return bench.model.cycle_in_slot() == 0; }, 2 * slot_cycles, "a boundary");
  };
  auto push_check = [&](uint32_t slot, const StagedValues& values) {
    Expected expected;
    expected.slot  = slot;
    expected.mc_j  = effective_j(values.mc_j);
    expected.delay = effective_delay(values.cfg_delay);
    checks.push_back(expected);
  };

  // ENABLE and every other value in one commit, and the pulse delta cycles after it takes effect
  int rounds = 0;
  for (int delta : deltas) {
    if (delta < 2 - slot_cycles) {
      bench.context.fail(strf("enable offset %d is too early to schedule", delta));
      return false;
    }
    const std::string round = strf("ENABLE round, pulse %+d cycles from the commit", delta);
    if (!reset_drained(bench, args)) return false;
    StagedValues values = staged_from(bench, Setup());
    if (!stage_start_values(bench, values) || !to_boundary()) return false;

    // The commit lands in b - 2, so ENABLE is active from the stopped boundary b.
    const int64_t boundary = bench.context.cycle + slot_cycles;
    const int64_t seen     = boundary + delta;
    bench.timing.start(seen - kSyncLatency, slot_cycles);
    if (!bench.run_cycles(slot_cycles - 3)) return false;
    if (!bench.commit()) return false;
    if (bench.last_transfer().completed != boundary - 2) {
      bench.context.fail(round + ": the commit missed its cycle");
      return false;
    }
    bench.context.out_enable = values.out_enable;
    push_check(0, values);
    if (!expect_start(bench, args, delta >= 0 ? seen : seen + slot_cycles, round)) return false;
    ++rounds;
  }

  // ENABLE first, then every other value in a commit around the pulse
  for (int pulse_cycle : pulse_cycles) {
    for (int offset : commit_offsets) {
      const std::string round = strf("value round, pulse in cycle %d, commit %+d cycles from it", pulse_cycle, offset);
      if (!reset_drained(bench, args)) return false;
      StagedValues values = staged_from(bench, Setup());
      if (!bench.write(kRegCtrl, 1) || !bench.commit() || !bench.run_slots(2)) return false;
      const StagedValues before = values;
      if (!stage_start_values(bench, values) || !to_boundary()) return false;

      // Stopped boundaries at x + S·k; the pulse is seen in cycle pulse_cycle of the second slot.
      const int64_t start   = bench.context.cycle;
      const int64_t seen    = start + slot_cycles + pulse_cycle;
      const int64_t landing = seen + offset;
      if (landing < start + 1 || pulse_cycle < 0 || pulse_cycle >= slot_cycles) {
        bench.context.fail(round + ": cannot be scheduled");
        return false;
      }
      bench.timing.start(seen - kSyncLatency, slot_cycles);
      if (!bench.run_cycles(landing - start - 1) || !bench.commit()) return false;
      if (bench.last_transfer().completed != landing) {
        bench.context.fail(round + ": the commit missed its cycle");
        return false;
      }
      bench.context.out_enable = values.out_enable;

      // A stopped boundary up to the pulse, or b(0) = seen + 1, takes the commit if it is late enough.
      const bool by_start = landing + 2 <= seen + 1;
      push_check(0, by_start ? values : before);
      push_check(1, values);
      if (!expect_start(bench, args, seen, round)) return false;
      ++rounds;
    }
  }
  if (!checks.empty()) {
    bench.context.fail("a matching that a commit had to reach was never checked");
    return false;
  }
  bench.on_record = nullptr;
  if (!enable_all_ports(bench)) return false;
  bench.print_figures();
  printf("figure start_rounds           %d\n", rounds);
  return finish(bench, args, kCleanEvents);
}

// ---- Multicast --------------------------------------------------------------------------------

bool multicast(Bench& bench, const Args& args) {
  const int ports    = bench.params.ports;
  const int64_t slots = args.integer("slots", 2000);
  const std::string pattern = args.text("pattern", "bernoulli");
  Setup setup = setup_from(args);
  const bool bound = args.integer("hol-bound", 0) != 0;
  const bool r1    = args.integer("r1", 0) != 0;
  const std::vector<int> j_steps = list_argument(args, "j-steps", "");
  if (!bench.bring_up(setup)) return false;
  if (bound) {
    const int effective_j = std::min(setup.mc_j, 64);
    if (effective_j < ports || setup.weight_a == 0) {
      bench.context.fail("the HOL bound holds only at j = PORTS with a nonzero WEIGHT_A");
      return false;
    }
    bench.scoreboard.hol_bound = ports + (int64_t(setup.weight_f) * ports) / setup.weight_a - 1;
    printf("figure hol_bound              %lld matchings\n", static_cast<long long>(bench.scoreboard.hol_bound));
  }
  traffic_from(bench, args);

  // Design review R1: class 3 stream from input 1 against a class 0 cell of input 0, both to output 1
  if (r1) {
    bench.context.traffic.input_mask = ~3ull;
    bench.context.traffic.mc_dest_mask = ~2ull;
  }

  // Collide: the first inputs keep single-output cells to one shared output, so they rank on top
  // and all but one win nothing. The records count the matchings that pass over such an input
  // before the j-th effective one, and those with fewer effective inputs than j.
  const bool collide = pattern == "collide";
  const int collide_inputs = std::min(ports - 1, static_cast<int>(args.integer("collide-inputs", 4)));
  int64_t skip_slots = 0;
  int64_t above_slots = 0;
  if (collide) {
    bench.context.traffic.input_mask &= ~((1ull << collide_inputs) - 1);
    bench.on_record = [&](const lx::MatchRecord& record) {
      if (record.mc_j == 0 || record.mc_request.size() < size_t(ports)) return;
      std::vector<int> by_rank(ports, -1);
      std::vector<int> root(ports, -1);
      for (int input = 0; input < ports; ++input) {
        if (record.mc_request[input] == 0) continue;
        by_rank[record.mc_rank[input]] = input;
        for (int output = 0; output < ports; ++output) {
          if (((record.mc_request[input] >> output) & 1) &&
              (root[output] < 0 || record.mc_rank[input] < record.mc_rank[root[output]])) {
            root[output] = input;
          }
        }
      }
      std::vector<bool> effective(ports, false);
      for (int output = 0; output < ports; ++output) {
        if (root[output] >= 0) effective[root[output]] = true;
      }
      uint32_t counted = 0;
      bool passed = false;
      bool ineffective_seen = false;
      for (int rank = 0; rank < ports && by_rank[rank] >= 0 && counted < record.mc_j; ++rank) {
        if (effective[by_rank[rank]]) {
          ++counted;
          passed = passed || ineffective_seen;
        } else {
          ineffective_seen = true;
        }
      }
      if (passed) ++skip_slots;
      if (counted > 0 && counted < record.mc_j) ++above_slots;
    };
  }

  const int64_t step_length = j_steps.empty() ? slots : std::max<int64_t>(1, slots / int64_t(j_steps.size()));
  size_t next_step = 0;
  for (int64_t slot = 0; slot < slots && bench.ok(); ++slot) {
    if (!j_steps.empty() && slot % step_length == 0 && next_step < j_steps.size()) {
      bench.write(kRegMcCtrl, mc_ctrl_value(j_steps[next_step], setup.weight_a, setup.weight_f, setup.mc_slots));
      bench.commit();
      ++next_step;
    }
    if (pattern == "equal_weights" && slot % (2 * ports) == 0 && slot + 2 * ports <= slots) {
      for (auto& card : bench.cards) card.add_multicast(bench.context.all_ports(), 0);
    }
    if (r1) {
      bench.cards[1].add_multicast(1ull << 1, std::min(3, bench.params.classes - 1));
      if (slot % 200 == 10) bench.cards[0].add_multicast(0x3Eull & bench.context.all_ports(), 0);
    }
    if (collide) {
      const int output = static_cast<int>((slot / 256) % ports);
      for (int input = 0; input < collide_inputs; ++input) {
        if (bench.cards[input].multicast_cells() < 2) bench.cards[input].add_multicast(1ull << output, 0);
      }
    }
    bench.run_slots(1);
  }
  bench.on_record = nullptr;
  if (!bench.ok()) return false;
  bench.print_figures();
  if (collide) {
    printf("figure collide_skip_matchings %lld\n", static_cast<long long>(skip_slots));
    printf("figure collide_above_j        %lld\n", static_cast<long long>(above_slots));
    if (skip_slots < args.integer("min-skip", 1) || above_slots < args.integer("min-above", 0)) {
      bench.context.fail("the collide pattern did not reach its matchings with a passed-over or missing effective input");
      return false;
    }
  }
  if (r1) {
    printf("figure r1_input0_wait_max     %lld matchings\n", static_cast<long long>(bench.scoreboard.hol.port_max[0]));
  }
  if (bench.scoreboard.mc_swapped < static_cast<uint64_t>(args.integer("min-swapped", 0))) {
    bench.context.fail("too few unicast-first matchings moved a multicast grant to sub-slot 1");
    return false;
  }
  if (bench.context.figures.mc_offered == 0 || bench.scoreboard.hol.cells == 0) {
    bench.context.fail("no multicast cell retired");
    return false;
  }
  if (bench.context.mc_order_checked == 0) {
    bench.context.fail("no multicast copy was checked for per-output order");
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Multicast age saturation ----------------------------------------------------------------

bool mc_age_saturation(Bench& bench, const Args& args) {
  const int ports    = bench.params.ports;
  const int blocked  = static_cast<int>(args.integer("blocked-output", 1)) % ports;
  const int64_t slots = args.integer("slots", 1300);
  Setup setup = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);
  bench.context.traffic.input_mask   = ~1ull;
  bench.context.traffic.mc_dest_mask = ~(1ull << blocked);
  bench.context.traffic.uc_dest_mask = ~(1ull << blocked);

  // Output 'blocked' never drains, so its credit runs out and input 0 waits at the HOL
  bench.fabric.egress[blocked].drain_rate = 0.0;
  bench.cards[0].add_multicast((1ull << blocked) | (1ull << ((blocked + 1) % ports)), 0);
  for (int cell = 0; cell < bench.fabric.egress[blocked].capacity + 4; ++cell) {
    bench.cards[(cell % (ports - 1)) + 1].add_multicast(1ull << blocked, 0);
  }
  if (!bench.run_slots(slots)) return false;
  printf("figure max_age                %lld\n", static_cast<long long>(bench.scoreboard.max_age));
  printf("figure saturated_records      %llu\n", static_cast<unsigned long long>(bench.scoreboard.age_saturated_records));
  if (bench.scoreboard.max_age != 1023 || bench.scoreboard.age_saturated_records == 0) {
    bench.context.fail("the HOL age never saturated at 1023");
    return false;
  }
  bench.fabric.egress[blocked].drain_rate = 1.0;
  bench.print_figures();
  return finish(bench, args, kCleanEvents);
}

// ---- Multicast credits exhausted mid-residue -------------------------------------------------

bool mc_credit_residue(Bench& bench, const Args& args) {
  const int ports = bench.params.ports;
  const uint64_t blocked = mask_argument(args, "blocked-outputs", 0x6) & bench.context.all_ports();
  const int64_t slots = args.integer("slots", 600);
  Setup setup = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);

  bool split = false;
  bench.on_record = [&](const lx::MatchRecord& record) {
    for (int input = 0; input < ports; ++input) {
      if (record.mc.size() > size_t(input) && record.mc[input].grant && (record.mc[input].residue & blocked)) split = true;
    }
  };
  for (int round = 0; round < 3 && bench.ok(); ++round) {
    for (int output = 0; output < ports; ++output) {
      if ((blocked >> output) & 1) bench.fabric.egress[output].drain_rate = 0.0;
    }
    bench.run_slots(slots / 6);
    for (auto& buffer : bench.fabric.egress) buffer.drain_rate = 1.0;
    bench.run_slots(slots / 6);
  }
  bench.on_record = nullptr;
  if (!bench.ok()) return false;
  bench.print_figures();
  if (!split) {
    bench.context.fail("no multicast cell was served while its residue waited on an output without credit");
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Multicast target against the pure WBA study ---------------------------------------------

bool read_study(const std::string& path, const std::string& metric, double& load, double& mean, std::string& error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open the WBA study output " + path;
    return false;
  }
  const std::string key = "wba_reference_" + metric + " ";
  std::string line;
  while (std::getline(file, line)) {
    if (line.rfind(key, 0) != 0) continue;
    if (line.find("load=none") != std::string::npos) {
      error = "the WBA study names no load at which pure WBA reaches the 10-slot mean (" + line + ")";
      return false;
    }
    if (sscanf(line.c_str() + key.size(), "load=%lf mean=%lf", &load, &mean) == 2) return true;
    error = "cannot read '" + line + "'";
    return false;
  }
  error = "no " + key + "line in " + path;
  return false;
}

// WEIGHT_A and WEIGHT_F of the study's cell-delay line, as "a=A f=F"
std::string study_weights(const std::string& path) {
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.rfind("wba_reference_delay ", 0) != 0) continue;
    const size_t at = line.find(" a=");
    return at == std::string::npos ? std::string("unknown weights") : line.substr(at + 1);
  }
  return "unknown weights";
}

// Mean cell delay over the slots after the warm-up. The arrivals of each slot, as cell number and
// bitmap, are folded into a digest so that two runs can show that they saw the same cells.
double measure_cell_delay(Bench& bench, double load, int64_t warmup, int64_t slots, uint64_t& arrivals) {
  bench.context.traffic.active    = true;
  bench.context.traffic.mc_rate   = load / 4.0;
  bench.context.traffic.mc_fanout = 4.0;
  arrivals = 0;
  for (int64_t slot = 0; slot < warmup + slots; ++slot) {
    if (slot == warmup) {
      bench.scoreboard.hol = HolFigures();
      bench.scoreboard.hol.port_max.assign(bench.params.ports, 0);
      bench.context.figures.mc_delay_sum   = 0.0;
      bench.context.figures.mc_delay_count = 0;
    }
    const uint64_t first = bench.context.next_cell_id;
    if (!bench.run_slots(1)) return -1.0;
    for (uint64_t cell = first; cell < bench.context.next_cell_id; ++cell) {
      const auto found     = bench.context.mc_origins.find(cell);
      const uint64_t want  = found == bench.context.mc_origins.end() ? 0 : found->second.want;
      arrivals = (arrivals ^ want ^ (static_cast<uint64_t>(slot) << 32) ^ cell) * 0x100000001B3ull;
    }
  }
  const Figures& figures = bench.context.figures;
  return figures.mc_delay_count ? figures.mc_delay_sum / figures.mc_delay_count : 0.0;
}

// j = 8 delay of the study's cell-delay line, 0 when absent
double study_j8_delay(const std::string& path) {
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.rfind("wba_reference_delay ", 0) != 0) continue;
    const size_t at = line.find(" j8_mean=");
    return at == std::string::npos ? 0.0 : std::atof(line.c_str() + at + 9);
  }
  return 0.0;
}

bool mc_target(Bench& bench, const Args& args) {
  const std::string study  = args.text("study", "");
  const std::string metric = args.text("metric", "hol");
  double load = 0.0;
  double reference = 0.0;
  std::string error;
  if (metric != "hol" && metric != "delay") {
    bench.context.fail("--metric is hol or delay");
    return false;
  }
  if (!read_study(study, metric, load, reference, error)) {
    bench.context.fail(error);
    return false;
  }
  const std::string weights = study_weights(study);
  const Setup requested = setup_from(args);
  if (weights != strf("a=%d f=%d", requested.weight_a, requested.weight_f)) {
    bench.context.fail(strf("the WBA study ran at %s, the test at a=%d f=%d", weights.c_str(), requested.weight_a,
                            requested.weight_f));
    return false;
  }
  const int64_t warmup = args.integer("warmup", 1000);
  const int64_t slots  = args.integer("slots", 6000);
  const double margin  = args.real("margin", 0.15);
  const int ports      = bench.params.ports;
  Setup setup = setup_from(args);
  if (!bench.bring_up(setup)) return false;

  uint64_t arrivals   = 0;
  const double delay  = measure_cell_delay(bench, load, warmup, slots, arrivals);
  if (delay < 0.0) return false;
  bench.print_figures();
  const HolFigures& hol    = bench.scoreboard.hol;
  const double hol_latency = hol.cells ? hol.wait_sum / hol.cells + 1.0 : 0.0;

  // HOL latency counts the retiring matching too; cell delay starts at the slot of the announce.
  printf("figure study_load             %.4f\n", load);
  printf("figure study_%-5s_pure_wba    %.3f slots\n", metric.c_str(), reference);
  printf("figure rtl_hol_latency        %.3f slots\n", hol_latency);
  printf("figure rtl_cell_delay         %.3f slots\n", delay);
  if (metric == "hol") {
    printf("figure rtl_over_study         %.3f (j = %d, hol)\n", hol_latency / reference, std::min(setup.mc_j, 64));
    if (std::fabs(hol_latency - reference) > margin * reference) {
      bench.context.fail(strf("mean HOL latency %.3f slots at j = %d is not within %.0f%% of pure WBA %.3f at load %.4f",
                              hol_latency, setup.mc_j, 100.0 * margin, reference, load));
      return false;
    }
    return finish(bench, args, kCleanEvents);
  }

  // Pure WBA in the model on the same seed and arrivals
  Bench pure_bench(bench.params, make_model_dut(bench.params), static_cast<uint64_t>(args.integer("seed", 1)));
  Setup pure_setup = setup;
  pure_setup.mc_j  = ports;
  if (!pure_bench.bring_up(pure_setup)) {
    bench.context.fail("pure WBA run of the model: " + pure_bench.context.failure);
    return false;
  }
  // Line cards draw arrivals from their own seeded stream as their request messages start, so
  // the same seed gives the same cells when the grant links keep the same timing.
  uint64_t pure_arrivals = 0;
  const double pure      = measure_cell_delay(pure_bench, load, warmup, slots, pure_arrivals);
  if (pure < 0.0 || !pure_bench.ok()) {
    bench.context.fail("pure WBA run of the model: " + pure_bench.context.failure);
    return false;
  }
  if (pure_arrivals != arrivals) {
    bench.context.fail(strf("the pure WBA run of the model saw other arrivals than the run at j = %d", setup.mc_j));
    return false;
  }
  const double study_j8 = study_j8_delay(study);
  const double ratio    = pure > 0.0 ? delay / pure : 0.0;
  printf("figure study_j8_delay         %.3f slots\n", study_j8);
  printf("figure study_ratio            %.3f\n", study_j8 / reference);
  printf("figure model_pure_wba_delay   %.3f slots (same arrivals)\n", pure);
  printf("figure rtl_over_pure_wba      %.3f (j = %d, target %.2f)\n", ratio, std::min(setup.mc_j, 64), 1.0 + margin);
  if (delay <= 0.0 || pure <= 0.0) {
    bench.context.fail("no multicast cell retired after the warm-up");
    return false;
  }
  if (ratio > 1.0 + margin) {
    bench.context.fail(strf("mean cell delay %.3f slots at j = %d is %.3f times pure WBA %.3f on the same arrivals at "
                            "load %.4f, above %.2f",
                            delay, setup.mc_j, ratio, pure, load, 1.0 + margin));
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Error events raised on purpose ------------------------------------------------------------

// After a drain, the model's VOQ counts and credits equal the line cards' queues and free counts.
bool check_healed(Bench& bench) {
  const int ports = bench.params.ports;
  if (!bench.run_slots(24)) return false;
  for (int input = 0; input < ports; ++input) {
    for (int output = 0; output < ports; ++output) {
      for (int cls = 0; cls < bench.params.classes; ++cls) {
        const uint64_t held = bench.cards[input].voq_cells(output, cls);
        if (bench.model.voq_count(input, output, cls) != held) {
          bench.context.fail(strf("VOQ %d->%d class %d holds %u in the model, the line card has %llu", input, output,
                                  cls, bench.model.voq_count(input, output, cls), static_cast<unsigned long long>(held)));
          return false;
        }
      }
    }
  }
  for (int output = 0; output < ports; ++output) {
    if (bench.model.credit(output) != static_cast<uint32_t>(bench.fabric.credit_free(output))) {
      bench.context.fail(strf("credit of output %d is %u in the model, its egress buffer has %d free", output,
                              bench.model.credit(output), bench.fabric.credit_free(output)));
      return false;
    }
  }
  printf("figure state_healed           every VOQ count and credit equals the line cards\n");
  return true;
}

bool error_events(Bench& bench, const Args& args) {
  const int ports    = bench.params.ports;
  const int classes  = bench.params.classes;
  const int64_t hold = args.integer("hold-slots", 40);
  const int faults   = static_cast<int>(args.integer("faults", 3));
  if (!bench.bring_up(setup_from(args))) return false;
  traffic_from(bench, args);
  for (auto& card : bench.cards) card.faults.high_bits = ~bench.context.all_ports();
  if (!bench.write(kRegIntEnable, kAllEvents) || !bench.run_slots(hold)) return false;

  // Each phase clears INT_STATUS, injects one kind of fault and checks what it raised. Counts
  // are read once the fault has ended and a hold without events has passed.
  int phases = 0;
  auto phase = [&](int event, int exact, const std::function<void()>& inject, const std::function<bool()>& done,
                   int64_t max_slots, const std::function<void()>& end = nullptr) {
    const uint32_t before = bench.read_counter(event);
    bench.write(kRegIntStatus, kAllEvents);
    const uint64_t rises = bench.irq_rises;
    inject();
    if (!bench.run_until(done, max_slots * (bench.params.slot_cycles + 1), strf("the %s fault", event_name(event)))) {
      return false;
    }
    if (end) end();
    if (!bench.run_slots(hold)) return false;
    const uint32_t count  = bench.read_counter(event) - before;
    const uint32_t status = bench.read(kRegIntStatus);
    if (!bench.ok()) return false;
    printf("figure %-22s %u\n", event_name(event), count);
    if (count == 0 || (exact > 0 && count != static_cast<uint32_t>(exact))) {
      bench.context.fail(strf("%s counted %u, expected %s%d", event_name(event), count, exact > 0 ? "" : "at least ",
                              exact > 0 ? exact : 1));
      return false;
    }
    if (!((status >> event) & 1) || bench.irq_rises == rises || !bench.irq) {
      bench.context.fail(strf("%s did not set INT_STATUS and raise irq_o", event_name(event)));
      return false;
    }
    ++phases;
    return true;
  };

  // Bad fields, stale ack tags and stale credit tags, each counted once per message
  LineCard& field_card = bench.cards[1 % ports];
  if (!phase(lx::kFieldError, faults, [&] { field_card.faults.bad_fields = faults; },
             [&] { return field_card.faults.bad_fields == 0; }, 64)) {
    return false;
  }
  LineCard& ack_card = bench.cards[2 % ports];
  if (!phase(lx::kRefreshDrop, faults, [&] { ack_card.faults.stale_acks = faults; },
             [&] { return ack_card.faults.stale_acks == 0; }, 16)) {
    return false;
  }
  LineCard& tag_card = bench.cards[3 % ports];
  if (!phase(lx::kCreditDrop, faults, [&] { tag_card.faults.stale_credits = faults; },
             [&] { return tag_card.faults.stale_credits == 0; }, 16)) {
    return false;
  }

  // A free count of 0 and a refresh of 0 while grants of that output and VOQ are in flight
  const int clip_output = 4 % ports;
  LineCard& clip_card   = bench.cards[clip_output];
  for (int cell = 0; cell < 12; ++cell) bench.cards[0].add_unicast(clip_output, classes - 1);
  if (!bench.run_slots(6) || !phase(lx::kCreditClip, 0, [&] { clip_card.faults.zero_credits = 1; },
                                    [&] { return clip_card.faults.zero_credits == 0; }, 16)) {
    return false;
  }
  const int clamp_output = 5 % ports;
  for (int cell = 0; cell < 12; ++cell) bench.cards[0].add_unicast(clamp_output, classes - 1);
  if (!bench.run_slots(6) ||
      !phase(lx::kVoqClamp, 0, [&] { bench.cards[0].faults.zero_refresh = clamp_output * classes + classes - 1; },
             [&] { return bench.cards[0].faults.zero_refresh < 0; }, 16)) {
    return false;
  }

  // A fifth announce into a queue of four cells whose HOL waits on an output without credit
  const int blocked  = 7 % ports;
  LineCard& mc_card  = bench.cards[6 % ports];
  const uint32_t drops = bench.model.counter(lx::kAnnounceDrop);
  auto block = [&] {
    bench.fabric.egress[blocked].drain_rate = 0.0;
    mc_card.announce_window = kMcQueueDepth + 1;
    for (int cell = 0; cell < 3 * bench.fabric.egress[blocked].capacity; ++cell) {
      mc_card.add_multicast(1ull << blocked, 0);
    }
  };
  auto unblock = [&] {
    bench.fabric.egress[blocked].drain_rate = 1.0;
    mc_card.announce_window = kMcQueueDepth;
  };
  if (!phase(lx::kAnnounceDrop, 0, block, [&] { return bench.model.counter(lx::kAnnounceDrop) > drops; }, 400,
             unblock)) {
    return false;
  }

  // Five messages back to back fill the lane buffer, and three empty slots drain it
  LineCard& burst_card = bench.cards[2 % ports];
  auto burst = [&] {
    burst_card.faults.burst = 4;
    burst_card.faults.skip  = 3;
  };
  if (!phase(lx::kLaneDrop, 0, burst, [&] { return burst_card.faults.burst == 0 && burst_card.faults.skip == 0; },
             16)) {
    return false;
  }

  // The interrupt falls once INT_STATUS is cleared
  bench.write(kRegIntStatus, kAllEvents);
  if (!bench.run_slots(2)) return false;
  printf("figure irq_rises              %llu over %d phases, each in the model's cycle\n",
         static_cast<unsigned long long>(bench.irq_rises), phases);
  if (bench.irq) {
    bench.context.fail("irq_o stays high after INT_STATUS was cleared");
    return false;
  }
  bench.print_figures();
  if (!finish(bench, args, bit(lx::kCrcError) | bit(lx::kSeqGap) | bit(lx::kResync) | bit(lx::kSyncLoss))) return false;
  return check_healed(bench);
}

// ---- Interrupt of each event alone -----------------------------------------------------------

// Each event in turn is the only one enabled in INT_ENABLE, so that irq_o rises with its first
// count, in the cycle the model gives. irq_o must then fall when INT_ENABLE masks the bit, rise
// again when it is unmasked and fall when the bit is cleared.
bool irq_each_event(Bench& bench, const Args& args) {
  const int ports   = bench.params.ports;
  const int classes = bench.params.classes;
  const int64_t hold = args.integer("hold-slots", 40);
  Setup setup        = setup_from(args);
  if (!start_traffic(bench, args, setup, hold)) return false;

  struct Fault {
    int event;
    std::function<void()> inject;
    std::function<bool()> done;
    int64_t max_slots;
    std::function<void()> end;
  };
  LineCard& card   = bench.cards[1 % ports];
  PcsLink& link    = bench.links[1 % ports];
  uint64_t corrupted = 0;
  int64_t sent_slot  = 0;
  uint32_t counted   = 0;
  const int clamp_output = 5 % ports;
  const int clip_output  = 4 % ports;
  const int blocked      = 7 % ports;
  LineCard& mc_card      = bench.cards[6 % ports];
  const std::vector<Fault> faults = {
      {lx::kCrcError, [&] { corrupted = link.corrupted; link.force_crc_error = true; },
       [&] { return link.corrupted > corrupted; }, 4, nullptr},
      {lx::kSeqGap, [&] { sent_slot = card.current_slot(); card.errors.seq_gap_rate = 1.0; },
       [&] { return card.current_slot() > sent_slot; }, 4, [&] { card.errors.seq_gap_rate = 0.0; }},
      {lx::kLaneDrop, [&] { card.faults.burst = 4; card.faults.skip = 3; },
       [&] { return card.faults.burst == 0 && card.faults.skip == 0; }, 16, nullptr},
      {lx::kLaneSlip, [&] { card.faults.burst = 2; card.faults.skip = 2; },
       [&] { return card.faults.burst == 0 && card.faults.skip == 0; }, 16, nullptr},
      {lx::kFieldError, [&] { card.faults.bad_fields = 1; }, [&] { return card.faults.bad_fields == 0; }, 16,
       nullptr},
      {lx::kRefreshDrop, [&] { card.faults.stale_acks = 1; }, [&] { return card.faults.stale_acks == 0; }, 16,
       nullptr},
      {lx::kVoqClamp,
       [&] {
         for (int cell = 0; cell < 12; ++cell) bench.cards[0].add_unicast(clamp_output, classes - 1);
         bench.run_slots(6);
         bench.cards[0].faults.zero_refresh = clamp_output * classes + classes - 1;
       },
       [&] { return bench.cards[0].faults.zero_refresh < 0; }, 16, nullptr},
      {lx::kCreditDrop, [&] { card.faults.stale_credits = 1; }, [&] { return card.faults.stale_credits == 0; },
       16, nullptr},
      {lx::kCreditClip,
       [&] {
         for (int cell = 0; cell < 12; ++cell) bench.cards[0].add_unicast(clip_output, classes - 1);
         bench.run_slots(6);
         bench.cards[clip_output].faults.zero_credits = 1;
       },
       [&] { return bench.cards[clip_output].faults.zero_credits == 0; }, 16, nullptr},
      {lx::kAnnounceDrop,
       [&] {
         counted = bench.model.counter(lx::kAnnounceDrop);
         bench.fabric.egress[blocked].drain_rate = 0.0;
         mc_card.announce_window = kMcQueueDepth + 1;
         for (int cell = 0; cell < 3 * bench.fabric.egress[blocked].capacity; ++cell) {
           mc_card.add_multicast(1ull << blocked, 0);
         }
       },
       [&] { return bench.model.counter(lx::kAnnounceDrop) > counted; }, 400,
       [&] {
         bench.fabric.egress[blocked].drain_rate = 1.0;
         mc_card.announce_window = kMcQueueDepth;
       }},
      {lx::kResync, [&] { counted = bench.model.counter(lx::kResync); bench.timing.step_phase(3); },
       [&] { return bench.model.counter(lx::kResync) > counted; }, 16, nullptr},
      {lx::kSyncLoss, [&] { counted = bench.model.counter(lx::kSyncLoss); bench.timing.stop(); },
       [&] { return bench.model.counter(lx::kSyncLoss) > counted; }, 4 * setup.sync_loss + 8,
       [&] { bench.start_sync(setup.sync_period_slots, 3); }},
  };

  for (const Fault& fault : faults) {
    const uint32_t mask = bit(fault.event);
    const char* name    = event_name(fault.event);
    if (!bench.write(kRegIntEnable, mask) || !bench.write(kRegIntStatus, kAllEvents)) return false;
    const uint64_t rises = bench.irq_rises;
    fault.inject();
    if (!bench.run_until(fault.done, fault.max_slots * (bench.params.slot_cycles + 1), strf("the %s fault", name))) {
      return false;
    }
    if (fault.end) fault.end();
    if (!bench.run_slots(hold)) return false;
    const uint32_t status = bench.read(kRegIntStatus);
    if (!bench.ok()) return false;
    if (!(status & mask) || bench.irq_rises == rises || !bench.irq) {
      bench.context.fail(strf("%s did not set INT_STATUS and raise irq_o", name));
      return false;
    }

    // Masked, unmasked and cleared
    if (!bench.write(kRegIntEnable, 0) || !bench.run_cycles(1) || !bench.irq || !bench.run_cycles(1) || bench.irq) {
      if (bench.ok()) bench.context.fail(strf("irq_o did not fall in W + 2 when INT_ENABLE masked %s", name));
      return false;
    }
    if (!bench.write(kRegIntEnable, mask) || !bench.run_cycles(1) || bench.irq || !bench.run_cycles(1) || !bench.irq) {
      if (bench.ok()) bench.context.fail(strf("irq_o did not rise in W + 2 when INT_ENABLE unmasked %s", name));
      return false;
    }
    if (!bench.write(kRegIntStatus, mask) || !bench.run_cycles(2) || bench.irq) {
      if (bench.ok()) bench.context.fail(strf("irq_o did not fall in W + 2 when %s was cleared", name));
      return false;
    }
    printf("figure irq_%-19s rose with its first count, fell, rose and fell with its writes\n", name);
  }
  bench.print_figures();
  if (!finish(bench, args, 0)) return false;
  return check_healed(bench);
}

// ---- Stale restart acknowledgement across a reset (design review M1) ---------------------------

// Resets the block and issues 'transfer' so that its first access cycle is 'start' cycles after
// the first cycle with rst_n high. 'each_cycle', if given, runs before every cycle from the
// assertion of rst_n on, with that cycle counted from the same origin. Returns false unless the
// transfer completes in T + 1, T being the first cycle after the RAM clear.
bool reset_with_access(Bench& bench, const ApbTransfer& transfer, int reset_cycles, int64_t start,
                       const std::function<void(int64_t)>& each_cycle = nullptr) {
  const int64_t release   = bench.context.cycle + reset_cycles;
  const int64_t clear_end = release + 2 + 2 * bench.params.ports;
  const int64_t setup     = release + start - 1;
  const uint64_t done     = bench.apb.completed_count() + 1;
  bench.rst_n = false;
  bench.fabric.reset();
  bench.scoreboard.reset();
  while (bench.ok() && (bench.context.cycle <= setup || bench.apb.completed_count() < done)) {
    if (bench.context.cycle > clear_end + 16) {
      bench.context.fail("timed out waiting for the access after reset");
      return false;
    }
    const int64_t cycle = bench.context.cycle;
    bench.rst_n         = cycle >= release;
    if (cycle == setup) bench.apb.issue(transfer);
    if (cycle == clear_end - 1 && !bench.model.init_busy()) {
      bench.context.fail("the RAM clear ended before the cycle the specification gives");
      return false;
    }
    if (each_cycle) each_cycle(cycle - release);
    bench.cycle();
  }
  if (!bench.ok()) return false;
  const char* kind = transfer.write ? "write" : "read";
  printf("figure %-5s from r + %-3lld   completed in T + %lld, T = r + %lld\n", kind, static_cast<long long>(start),
         static_cast<long long>(bench.last_transfer().completed - clear_end),
         static_cast<long long>(clear_end - release));
  if (bench.last_transfer().completed != clear_end + 1) {
    bench.context.fail(strf("an APB %s whose access started %lld cycles after rst_n rose completed in T + %lld, "
                            "expected T + 1", kind, static_cast<long long>(start),
                            static_cast<long long>(bench.last_transfer().completed - clear_end)));
    return false;
  }
  return true;
}

// RESTART_CTRL.QUIET_SLOTS after reset, and the data slots of the credit history
constexpr int64_t kQuietSlotsReset = 16;
constexpr int64_t kCreditHistory   = 16;

bool reset_with_access_at_clear_end(Bench& bench, const ApbTransfer& transfer, int reset_cycles) {
  return reset_with_access(bench, transfer, reset_cycles, 2 + 2 * bench.params.ports);
}

bool reset_stale_restart_ack(Bench& bench, const Args& args) {
  const int ports        = bench.params.ports;
  const int slot_cycles  = bench.params.slot_cycles;
  const int port         = static_cast<int>(args.integer("stale-port", 2)) % ports;
  const int output       = static_cast<int>(args.integer("stale-output", port)) % ports;
  const int voq          = output * bench.params.classes;
  const int reset_cycles = static_cast<int>(args.integer("reset-cycles", 2));
  Setup setup            = setup_from(args);

  // The longest grant fiber of whole slots within two limits of the specification. QUIET_SLOTS at
  // its reset value must cover R, which runs from b(m + 1) through the launch latency and offset,
  // the grant message, the fiber, up to one slot of waiting and the request message. The credit
  // tag of a report applied in slot m must stay within 15 data slots of m + 1 + D, and it lags by
  // the fiber and the crossbar's resolve time from the configuration launch to the request message.
  int64_t offset = 0;
  for (int port_offset : setup.launch_offset) offset = std::max<int64_t>(offset, port_offset);
  offset                     = std::min<int64_t>(offset, 2 * slot_cycles);
  const int64_t delay        = std::max(setup.cfg_delay, 1);
  const int64_t lead         = std::min(setup.cfg_lead, slot_cycles - 2);
  const int64_t quiet        = kQuietSlotsReset * (slot_cycles - 1);
  const int64_t overhead     = kLaunchLatency + offset + kGrantWords + slot_cycles + kRequestWords;
  const int64_t tag_cycles   = bench.fabric.resolve_delay() + kRequestWords - 1 - bench.cards[port].phase - lead;
  const int64_t tag_lag      = delay + 2 + (tag_cycles + slot_cycles - 1) / slot_cycles;
  const int64_t quiet_slots  = (quiet - overhead) / slot_cycles;
  const int64_t credit_slots = kCreditHistory - 1 - tag_lag;
  const int64_t fiber_slots  = std::min(quiet_slots, credit_slots);
  const int64_t fiber        = fiber_slots * slot_cycles;
  const int64_t silent       = args.integer("silent-slots", 245 + fiber_slots);
  printf("figure grant_fiber            %lld slots, of %lld under QUIET_SLOTS x (S - 1) = %lld cycles and %lld "
         "under the credit history\n", static_cast<long long>(fiber_slots), static_cast<long long>(quiet_slots),
         static_cast<long long>(quiet), static_cast<long long>(credit_slots));
  if (fiber_slots <= 0) {
    bench.context.fail("no grant fiber fits the quiet slots and the credit history at this build and setup");
    return false;
  }
  bench.set_grant_delay(fiber);
  if (!start_traffic(bench, args, setup, 100)) return false;
  if (!bench.drain(drain_limit(bench, args))) return false;

  // Reset 1, with a write in the first cycle after the clear. The port holds one cell and stays
  // silent until late in the run, so that the ack tags of its acknowledgements lie just below the
  // next run's first slot numbers modulo 256 and fall inside its grant history. Its line card
  // refreshes the VOQ of that cell in every message.
  ApbTransfer enable;
  enable.write = true;
  enable.addr  = kRegIntEnable;
  enable.wdata = kAllEvents;
  if (!reset_with_access_at_clear_end(bench, enable, reset_cycles)) return false;
  LineCard& card = bench.cards[port];
  card.send_requests        = false;
  card.faults.pinned_refresh = voq;
  card.add_unicast(output, 0);
  if (!configure(bench, setup)) return false;
  bench.start_sync(setup.sync_period_slots, 3);
  if (!bench.run_until([&] { return bench.model.running() && bench.model.slot() >= silent; },
                       (silent + 20) * (slot_cycles + 1), "the end of the silent slots")) {
    return false;
  }
  card.send_requests = true;

  // The first matching in which the port is live grants the cell
  int64_t granted_in   = -1;
  int64_t record_cycle = -1;
  bool first_live      = false;
  bench.on_record = [&](const lx::MatchRecord& record) {
    if (granted_in >= 0 || !((record.live_mask >> port) & 1)) return;
    granted_in   = record.slot;
    record_cycle = bench.context.cycle;
    first_live   = record.uc_port.size() > size_t(port) && record.uc_port[port] == output;
  };
  if (!bench.run_until([&] { return granted_in >= 0; }, 32 * (slot_cycles + 1), "the restart of the port")) return false;
  bench.on_record = nullptr;
  if (!first_live) {
    bench.context.fail(strf("M(%lld), the first matching with port %d live, does not grant its cell",
                            static_cast<long long>(granted_in), port));
    return false;
  }

  // Reset 2 once that grant message has left the block and before it reaches the line card
  if (!bench.run_until([&] { return bench.context.cycle > record_cycle + kLaunchLatency + kGrantWords + 1; }, 64,
                       "the grant message to leave")) {
    return false;
  }
  printf("figure stale_grant            M(%lld) grants %d->%d, reset while the message is on the fiber\n",
         static_cast<long long>(granted_in), port, output);
  if (!card.acking()) {
    bench.context.fail("the line card stopped acknowledging before the reset, so no acknowledgement can be stale");
    return false;
  }
  ApbTransfer status;
  status.addr = kRegStatus;
  if (!reset_with_access_at_clear_end(bench, status, reset_cycles)) return false;

  // b(0) at once: acknowledgements that the line card sends before the old grant arrives reach
  // the new run in its quiet slots
  const uint64_t lost      = bench.context.figures.uc_lost_in_reset;
  const int64_t clear_end  = bench.context.cycle;
  if (!bench.write(kRegCtrl, 1) || !bench.commit()) return false;
  bench.start_sync(setup.sync_period_slots, 3);
  if (!bench.run_until([&] { return bench.model.running(); }, 20 * slot_cycles, "the restart")) return false;
  printf("figure new_run_start          b(0) %lld cycles after the RAM clear\n",
         static_cast<long long>(bench.context.cycle - clear_end));
  const bool stale = card.acking() && bench.context.figures.uc_lost_in_reset == lost;
  if (!stale) {
    bench.context.fail("the line card applied the old grant before b(0), so no acknowledgement is stale");
    return false;
  }
  if (!bench.run_until([&] { return bench.context.figures.uc_lost_in_reset > lost; }, 32 * (slot_cycles + 1),
                       "the line card to apply the old grant")) {
    return false;
  }
  printf("figure old_grant_applied      slot %u of the new run, the cell is lost with its data slot\n",
         bench.model.slot());

  // The port restarts with the state the line card has after the old grant
  if (!bench.wait_live(40)) return false;
  if (bench.model.voq_count(port, output, 0) != 0) {
    bench.context.fail(strf("VOQ %d->%d counts %u after the restart, for a cell already sent", port, output,
                            bench.model.voq_count(port, output, 0)));
    return false;
  }
  card.faults.pinned_refresh = -1;

  // Traffic again, then every cell accounted for and the state healed
  bench.context.traffic.active = true;
  if (!bench.run_slots(args.integer("slots", 300))) return false;
  bench.print_figures();
  if (!finish(bench, args, kNeverEvents | bit(lx::kCrcError) | bit(lx::kSeqGap))) return false;
  return check_healed(bench);
}

// ---- First cycle after reset -------------------------------------------------------------------

// Restarts the scheduler after a reset and waits until every port is live again.
bool start_after_reset(Bench& bench, const Setup& setup) {
  if (!configure(bench, setup)) return false;
  bench.start_sync(setup.sync_period_slots, 3);
  return bench.run_until([&] { return bench.model.running(); }, 20 * bench.params.slot_cycles, "the restart");
}

bool restart(Bench& bench, const Setup& setup) {
  return start_after_reset(bench, setup) && bench.wait_live(40);
}

// Brings the block to a reset, either idle after a drain or with traffic and grants in flight.
bool before_reset(Bench& bench, const Args& args, bool traffic) {
  traffic_from(bench, args);
  if (!bench.run_slots(args.integer("slots", 150))) return false;
  return traffic || bench.drain(drain_limit(bench, args));
}

// An APB write or read whose access phase starts in the cycle in which rst_n rises, in the first
// cycle after the internal reset, in the last cycle of the RAM clear and in T. Each completes in
// T + 1, a write takes effect, and a read of STATUS returns the contents of T.
bool reset_access(Bench& bench, const Args& args) {
  const bool write        = args.text("access", "write") == "write";
  const bool traffic      = args.integer("traffic", 0) != 0;
  const int reset_cycles  = static_cast<int>(args.integer("reset-cycles", 3));
  const int64_t clear_end = 2 + 2 * bench.params.ports;
  const int64_t starts[]  = {0, 2, clear_end - 1, clear_end};
  Setup setup             = setup_from(args);
  if (!bench.bring_up(setup)) return false;

  for (int index = 0; index < 4; ++index) {
    if (!before_reset(bench, args, traffic)) return false;
    ApbTransfer transfer;
    transfer.write = write;
    transfer.addr  = write ? kRegIntEnable : kRegStatus;
    transfer.wdata = write ? 0x5A5u ^ (0x111u * static_cast<uint32_t>(index + 1)) : 0;
    if (!reset_with_access(bench, transfer, reset_cycles, starts[index])) return false;
    if (write) {
      const uint32_t value = bench.read(kRegIntEnable);
      if (bench.ok() && value != (transfer.wdata & 0xFFF)) {
        bench.context.fail(strf("INT_ENABLE reads %03x after the write of %03x that completed in T + 1", value,
                                transfer.wdata & 0xFFF));
      }
      if (!bench.write(kRegIntEnable, 0)) return false;
    } else if (bench.last_transfer().rdata != 0) {
      bench.context.fail(strf("STATUS read in T + 1 returned %08x, expected 0 (INIT_BUSY clear in T)",
                              bench.last_transfer().rdata));
    }
    if (!bench.ok() || !restart(bench, setup)) return false;
  }
  traffic_from(bench, args);
  if (!bench.run_slots(args.integer("slots", 150))) return false;
  bench.print_figures();
  return finish(bench, args, traffic ? kNeverEvents : kCleanEvents);
}

// A sync pulse, control link messages and APB writes of INT_STATUS and INT_ENABLE in the first
// cycles after reset. ENABLE is 0 after reset and the lanes decode only from b(0), so none of them
// may start the scheduler, count an event, set a lane phase or raise irq_o. In the traffic variant
// irq_o is high when the reset asserts and must fall with it.
bool reset_events(Bench& bench, const Args& args) {
  const int ports         = bench.params.ports;
  const bool traffic      = args.integer("traffic", 0) != 0;
  const int reset_cycles  = static_cast<int>(args.integer("reset-cycles", 3));
  const int64_t clear_end = 2 + 2 * ports;
  Setup setup             = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  if (!bench.write(kRegIntEnable, kAllEvents) || !before_reset(bench, args, traffic)) return false;

  // irq_o high at the reset in the traffic variant
  if (traffic) {
    LineCard& card = bench.cards[1 % ports];
    card.faults.bad_fields = 1;
    if (!bench.run_until([&] { return bench.irq; }, 8 * (bench.params.slot_cycles + 1), "irq_o after a bad field")) {
      return false;
    }
  }

  // Messages on lanes 0 to 3: one that straddles the release of rst_n, one with a bad CRC from
  // the first cycle after the internal reset, and a restart message from the last clear cycle and
  // from T. Sync pulses rise in the first cycle after the internal reset and in T.
  auto message = [&](int lane, bool good) {
    RequestMessage request;
    request.seq         = 0x40;
    request.restart_ack = true;
    request.credit_free = 8;
    request.inc[0].port  = 0;
    request.inc[0].count = 1;
    std::array<uint32_t, kRequestWords> words = encode_request(request);
    if (!good) words[2] ^= 1u << 7;
    bench.links[lane % ports].clear();
    bench.links[lane % ports].send(words, bench.context.error_rng, PcsErrors());
  };
  bench.timing.stop();
  bool irq_at_reset = false;
  auto each_cycle = [&](int64_t offset) {
    if (offset == -reset_cycles + 1) irq_at_reset = bench.irq;
    if (offset == -3) message(0, true);
    if (offset == 2) {
      message(1, false);
      bench.timing.glitch(bench.context.cycle);
    }
    if (offset == clear_end - 1) message(2, true);
    if (offset == clear_end) {
      message(3, true);
      bench.timing.glitch(bench.context.cycle);
    }
  };
  ApbTransfer clear;
  clear.write = true;
  clear.addr  = kRegIntStatus;
  clear.wdata = kAllEvents;
  if (!reset_with_access(bench, clear, reset_cycles, clear_end, each_cycle)) return false;
  if (traffic && irq_at_reset) {
    bench.context.fail("irq_o stayed high in the first cycle of reset");
    return false;
  }
  if (!bench.write(kRegIntEnable, kAllEvents) || !bench.run_slots(3)) return false;

  // Nothing started, counted or latched
  const uint32_t status = bench.read(kRegStatus);
  const uint32_t raised = bench.read(kRegIntStatus);
  if (!bench.ok()) return false;
  if (status != 0 || raised != 0 || bench.irq) {
    bench.context.fail(strf("after the first cycles of reset STATUS is %08x, INT_STATUS %03x and irq_o %d, "
                            "expected all 0", status, raised, bench.irq));
    return false;
  }
  if (!bench.expect_zero_counters(kAllEvents, "after messages and pulses before b(0)")) return false;
  for (int lane = 0; lane < 4; ++lane) {
    const uint32_t phase = bench.read(uint16_t(kRegPhaseBase + 4 * (lane % ports)));
    if (bench.ok() && phase != 0) {
      bench.context.fail(strf("LANE_PHASE[%d] reads %03x from a message before b(0)", lane % ports, phase));
      return false;
    }
  }

  // ENABLE waits for a new pulse: the pulses of the first cycles are not kept
  if (!configure(bench, setup) || !bench.run_slots(4)) return false;
  if (bench.read(kRegStatus) != kStatusWaitSync) {
    if (bench.ok()) bench.context.fail("STATUS does not show WAIT_SYNC alone with ENABLE set and no pulse since reset");
    return false;
  }
  bench.start_sync(setup.sync_period_slots, 3);
  if (!bench.run_until([&] { return bench.model.running(); }, 20 * bench.params.slot_cycles, "the restart") ||
      !bench.wait_live(40)) {
    return false;
  }
  traffic_from(bench, args);
  if (!bench.run_slots(args.integer("slots", 150))) return false;
  bench.print_figures();
  return finish(bench, args, traffic ? kNeverEvents : kCleanEvents);
}

// ---- VOQ counter at its limit ------------------------------------------------------------------

// One VOQ is given more cells than its 12-bit counter holds while its output has no credit. Every
// message of that line card then carries two increments of 15 to the same VOQ, its refresh of that
// VOQ reports 4095, and the egress buffer reports a free count of up to 255. INT_STATUS is cleared every slot,
// so irq_o checks the cycle of every VOQ_CLAMP against the model.
bool voq_limit(Bench& bench, const Args& args) {
  const int ports    = bench.params.ports;
  const int classes  = bench.params.classes;
  const int input    = static_cast<int>(args.integer("limit-input", 1)) % ports;
  const int output   = static_cast<int>(args.integer("limit-output", 2)) % ports;
  const int cls      = classes - 1;
  const int64_t hold = args.integer("hold-slots", 40);
  Setup setup        = setup_from(args);
  const bool exact   = args.integer("exact", 0) != 0;
  const int cells    = static_cast<int>(args.integer("cells", 4095 + setup.egress_capacity + (exact ? 0 : 300)));
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);
  bench.context.traffic.uc_dest_mask = ~(1ull << output);
  bench.context.traffic.mc_dest_mask = ~(1ull << output);
  if (!bench.write(kRegIntEnable, bit(lx::kVoqClamp)) || !bench.run_slots(hold)) return false;

  // Fill while the output keeps every cell it gets
  bench.fabric.egress[output].drain_rate = 0.0;
  for (int cell = 0; cell < cells; ++cell) bench.cards[input].add_unicast(output, cls);
  uint32_t largest = 0;
  int64_t full_slots = 0;
  const int64_t fill_slots = cells / 30 + 2 * int64_t(ports) * classes + hold;
  for (int64_t slot = 0; slot < fill_slots && bench.ok(); ++slot) {
    bench.write(kRegIntStatus, bit(lx::kVoqClamp));
    bench.run_slots(1);
    const uint32_t count = bench.model.voq_count(input, output, cls);
    largest = std::max(largest, count);
    if (count == 4095) ++full_slots;
  }
  const uint32_t clamps = bench.read_counter(lx::kVoqClamp);
  if (!bench.ok()) return false;
  printf("figure voq_count_largest      %u\n", largest);
  printf("figure slots_at_4095          %lld\n", static_cast<long long>(full_slots));
  printf("figure voq_clamps             %u\n", clamps);
  printf("figure irq_rises              %llu\n", static_cast<unsigned long long>(bench.irq_rises));
  if (exact) {
    if (bench.model.voq_count(input, output, cls) != 4095 || clamps != 0 || bench.irq_rises != 0) {
      bench.context.fail(strf("the VOQ counter ends at %u with VOQ_CLAMP counted %u, expected exactly 4095 and 0",
                              bench.model.voq_count(input, output, cls), clamps));
      return false;
    }

    // One cell more is clamped once
    bench.cards[input].add_unicast(output, cls);
    for (int64_t slot = 0; slot < hold && bench.ok(); ++slot) {
      bench.write(kRegIntStatus, bit(lx::kVoqClamp));
      bench.run_slots(1);
    }
    const uint32_t above = bench.read_counter(lx::kVoqClamp) - clamps;
    if (!bench.ok()) return false;
    printf("figure voq_clamps_one_above   %u\n", above);
    if (above != 1 || bench.irq_rises == 0) {
      bench.context.fail(strf("one cell above 4095 counted VOQ_CLAMP %u times, expected once with irq_o raised", above));
      return false;
    }
  } else if (largest != 4095 || clamps == 0 || bench.irq_rises == 0) {
    bench.context.fail("the VOQ counter did not reach 4095 with VOQ_CLAMP counted and irq_o raised");
    return false;
  }

  // Drain, then every count must equal the line cards again
  bench.write(kRegIntEnable, 0);
  bench.write(kRegIntStatus, kAllEvents);
  bench.fabric.egress[output].drain_rate = 1.0;
  if (!bench.drain(cells + drain_limit(bench, args))) return false;
  if (!bench.run_until([&] { return bench.fabric.egress[output].occupancy == 0; },
                       int64_t(setup.egress_capacity + 8) * (bench.params.slot_cycles + 1), "the egress buffer to empty")) {
    return false;
  }
  bench.print_figures();
  if (!bench.expect_zero_counters(kCleanEvents & ~bit(lx::kVoqClamp), "at the end of the test")) return false;
  return check_healed(bench);
}

// ---- SYNC_CTRL at its limits --------------------------------------------------------------------

// LOSS 255 with the timing card silent for more than three wraps of an 8-bit count: SYNC_LOSS is
// raised once. Then TOLERANCE 3, CONFIRM 0 and LOSS 0, which act as 3, 1 and 1: a step of 3 cycles
// is in tolerance, a larger one slews after one pulse, and every slot without a pulse is a loss.
bool sync_limits(Bench& bench, const Args& args) {
  const int slot_cycles = bench.params.slot_cycles;
  const int64_t hold    = args.integer("hold-slots", 60);
  const int64_t silent  = args.integer("silent-slots", 600);
  Setup setup           = setup_from(args);
  setup.sync_loss       = 255;
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);
  if (!bench.write(kRegIntEnable, bit(lx::kResync) | bit(lx::kSyncLoss)) || !bench.run_slots(hold)) return false;

  // Silent past 255 slots, then pulses again at another phase
  bench.timing.stop();
  const int64_t stopped = bench.slot();
  if (!wait_status(bench, kStatusSyncLost, true, 300, "SYNC_LOST at LOSS 255")) return false;
  printf("figure sync_lost_after        %lld slots\n", static_cast<long long>(bench.slot() - stopped));
  if (!bench.run_slots(silent)) return false;
  const uint32_t losses = bench.read_counter(lx::kSyncLoss);
  printf("figure sync_loss_events_255   %u over %lld silent slots\n", losses,
         static_cast<long long>(bench.slot() - stopped));
  if (!bench.ok()) return false;
  if (losses != 1) {
    bench.context.fail(strf("SYNC_LOSS counted %u times in one silence at LOSS 255, expected once", losses));
    return false;
  }
  bench.start_sync(1, slot_cycles / 2);
  if (!wait_status(bench, kStatusSyncLost, false, 8, "SYNC_LOST to clear")) return false;

  // TOLERANCE 0 first, so that the steps below start from a pulse on phase
  bench.write(kRegSyncCtrl, sync_ctrl_value(0, 1, 255));
  bench.commit();
  if (!bench.run_slots(hold)) return false;
  if (!wait_status(bench, kStatusSlewing, false, 2 * slot_cycles, "the slew after the silence")) return false;

  // The fields at their limits
  bench.write(kRegSyncCtrl, sync_ctrl_value(3, 0, 0));
  bench.commit();
  if (!bench.run_slots(hold)) return false;
  const int largest = (slot_cycles - 1) / 2;
  const uint32_t resyncs = bench.read_counter(lx::kResync);
  for (int step : {3, -3}) {
    bench.timing.step_phase(step);
    if (!bench.run_slots(hold)) return false;
  }
  const uint32_t after_small = bench.read_counter(lx::kResync);
  printf("figure resyncs_steps_of_3     %u\n", after_small - resyncs);
  if (bench.ok() && after_small != resyncs) {
    bench.context.fail("a phase step of 3 cycles slewed with TOLERANCE 3");
    return false;
  }
  for (int step : {largest, -largest}) {
    const uint32_t before = bench.read_counter(lx::kResync);
    bench.timing.step_phase(step);
    if (!bench.run_slots(hold)) return false;
    const uint32_t count = bench.read_counter(lx::kResync) - before;
    printf("figure resyncs_step_%-+3d      %u\n", step, count);
    if (bench.ok() && count != 1) {
      bench.context.fail(strf("a phase step of %d cycles gave %u slews with CONFIRM 0, expected one", step, count));
      return false;
    }
  }

  // Pulses every other slot: each slot without one is a loss at LOSS 0
  const uint32_t losses_before = bench.read_counter(lx::kSyncLoss);
  bench.timing.start(bench.timing.rises.back() + 2 * int64_t(slot_cycles), 2 * int64_t(slot_cycles));
  if (!bench.run_slots(hold)) return false;
  const uint32_t losses_every_other = bench.read_counter(lx::kSyncLoss) - losses_before;
  printf("figure sync_loss_events_0     %u over %lld slots of pulses every other slot\n", losses_every_other,
         static_cast<long long>(hold));
  if (bench.ok() && losses_every_other + 2 < hold / 2) {
    bench.context.fail("LOSS 0 did not act as 1 with a pulse every other slot");
    return false;
  }

  // Defaults again, and traffic to the end
  bench.write(kRegSyncCtrl, sync_ctrl_value(1, 3, 16));
  bench.commit();
  bench.start_sync(1, slot_cycles / 2);
  if (!bench.run_slots(hold)) return false;
  if (!wait_status(bench, kStatusSlewing, false, 2 * slot_cycles, "the last slew to end")) return false;
  if (!bench.run_slots(hold)) return false;
  bench.write(kRegIntEnable, 0);
  bench.print_figures();
  if (!check_latency(bench, false)) return false;
  return finish(bench, args, kCleanEvents);
}

// ---- Commits back to back ----------------------------------------------------------------------

// A commit lands in each cycle of the slot in turn and a second one follows at once. Either a
// staged write comes first, held until the boundary at which the first commit takes effect, or the
// second COMMIT itself is held until that boundary, and a staged write behind it until the
// boundary after. Held transfers must complete in the boundary cycle, and the records show the
// MC_J and CFG_DELAY of each commit from its own boundary on.
bool commit_pairs(Bench& bench, const Args& args) {
  const int ports       = bench.params.ports;
  const int slot_cycles = bench.params.slot_cycles;
  const bool slew       = args.integer("slew", 0) != 0;
  const int rounds      = static_cast<int>(args.integer("rounds", 2));
  const Setup setup     = slew_setup_from(args, slew);
  if (!start_traffic(bench, args, setup, args.integer("hold-slots", 30))) return false;

  if (slew) step_phase_in_turn(bench, phase_step_pulses(slot_cycles));
  std::deque<Expected> checks;
  bench.on_record = [&](const lx::MatchRecord& record) { check_record(bench, checks, record); };

  Rng& rng = bench.context.error_rng;
  const std::vector<int> j_values     = {0, 1, 2, 3, ports / 2, ports, 64, 127};
  const std::vector<int> delay_values = {0, 1, 2, 3, 4, 5, 6, 7};
  StagedValues values = staged_from(bench, setup);
  auto stage = [&](StagedValues& next) {
    next.mc_j      = pick_other(rng, j_values, next.mc_j);
    next.cfg_delay = pick_other(rng, delay_values, next.cfg_delay);
    return bench.write(kRegMcCtrl, mc_ctrl_value(next.mc_j, next.weight_a, next.weight_f, next.mc_slots));
  };
  auto expect = [&](uint32_t slot, const StagedValues& from) {
    Expected expected;
    expected.slot  = slot & 0xFFFFu;
    expected.mc_j  = effective_j(from.mc_j);
    expected.delay = effective_delay(from.cfg_delay);
    checks.push_back(expected);
  };
  // The transfer just completed was held to the boundary of 'slot', so the next cycle is its c1.
  auto held_to = [&](uint32_t slot, const std::string& what) {
    if (bench.model.slot() != (slot & 0xFFFFu) || bench.model.cycle_in_slot() != 1) {
      bench.context.fail(strf("%s completed in cycle %u of slot %u, expected the boundary of slot %u", what.c_str(),
                              (bench.model.cycle_in_slot() + bench.model.slot_length() - 1) % bench.model.slot_length(),
                              bench.model.slot(), slot & 0xFFFFu));
      return false;
    }
    return true;
  };

  int64_t pairs = 0;
  for (int round = 0; round < rounds && bench.ok(); ++round) {
    for (int cycle = 0; cycle <= slot_cycles && bench.ok(); ++cycle) {
      for (int kind = 0; kind < 2 && bench.ok(); ++kind) {
        if (!bench.run_until([&] { return !bench.model.commit_pending(); }, 3 * (slot_cycles + 1), "the commit before")) {
          return false;
        }
        // First commit, landing in the chosen cycle of the slot
        const StagedValues before = values;
        StagedValues first        = values;
        if (!stage(first) || !bench.write(kRegTiming, timing_value(first.cfg_delay, first.cfg_lead))) return false;
        int64_t chosen = -1;
        SlotPosition target;
        for (int64_t ahead = 1; ahead <= 2 * slot_cycles + 2 && chosen < 0; ++ahead) {
          SlotPosition position;
          if (!position_ahead(bench.model, ahead, position)) break;
          if (position.cycle == uint32_t(cycle % int(position.length))) {
            chosen = ahead;
            target = position;
          }
        }
        if (chosen < 0) {
          bench.context.fail("no landing cycle found for the first commit");
          return false;
        }
        if (!commit_ahead(bench, chosen, target, before, first, checks)) return false;
        const uint32_t first_slot = checks.back().slot;

        // Second commit behind it
        StagedValues second = first;
        uint32_t held_slot  = first_slot;
        if (kind == 1) {
          if (!bench.commit() || !held_to(first_slot, "a COMMIT held by a pending commit")) return false;
          held_slot = first_slot + 1;
        }
        if (!stage(second) || !held_to(held_slot, "a staged write held by a pending commit")) return false;
        if (!bench.write(kRegTiming, timing_value(second.cfg_delay, second.cfg_lead)) || !bench.commit()) return false;
        const uint32_t second_slot = bench.model.slot() + 1;
        if (int16_t(second_slot - 1 - first_slot) > 0) expect(second_slot - 1, first);
        expect(second_slot, second);
        values = second;
        ++pairs;
        if (pairs % 5 == 0) bench.run_slots(1 + pairs % 3);
      }
    }
  }
  if (!bench.ok()) return false;
  bench.on_sync_seen = nullptr;
  if (!bench.run_until([&] { return !bench.model.commit_pending(); }, 3 * (slot_cycles + 1), "the last commit")) {
    return false;
  }
  bench.write(kRegMcCtrl, mc_ctrl_value(setup.mc_j, setup.weight_a, setup.weight_f, setup.mc_slots));
  bench.write(kRegTiming, timing_value(setup.cfg_delay, setup.cfg_lead));
  bench.write(kRegSyncCtrl, sync_ctrl_value(1, 3, 16));
  bench.commit();
  if (!bench.run_slots(20)) return false;
  bench.on_record = nullptr;
  if (!checks.empty()) {
    bench.context.fail("a matching that a commit had to reach was never checked");
    return false;
  }
  bench.print_figures();
  printf("figure commit_pairs           %lld\n", static_cast<long long>(pairs));
  return finish(bench, args, kCleanEvents);
}

// ---- Sync loss at the boundary of a LOSS commit ------------------------------------------------

struct LossCase {
  int before = 0;  // LOSS active when the pulses stop
  int after  = 0;  // LOSS of the commit
  int count  = 0;  // slots without a pulse at the boundary that takes the commit
};

bool parse_loss_cases(const std::string& text, std::vector<LossCase>& cases) {
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    LossCase entry;
    if (sscanf(item.c_str(), "%d:%d:%d", &entry.before, &entry.after, &entry.count) != 3) return false;
    if (entry.before < 0 || entry.before > 255 || entry.after < 0 || entry.after > 255 || entry.count < 1 ||
        entry.count > std::max(entry.before, 1)) {
      return false;
    }
    cases.push_back(entry);
  }
  return !cases.empty();
}

// Four transfers back to back around the boundary b of 'slot': a read of STATUS whose wait state
// is b - 5, a write that completes in b - 2 (COMMIT, or else INT_ENABLE unchanged), a read of
// STATUS in b and one of COUNTER[SYNC_LOSS] in b + 3. SYNC_LOST must be 0 before b and 'lost'
// from b on, and a count raised at b must be in the counter from b + 3 and on irq_o from b + 4.
bool probe_loss(Bench& bench, int64_t slot, bool commit, bool lost, uint32_t losses) {
  const int slot_cycles = bench.params.slot_cycles;
  auto left             = [&] { return int64_t(bench.model.slot_length()) - bench.model.cycle_in_slot(); };
  const int64_t upcoming = bench.slot() + (bench.model.cycle_in_slot() == 0 ? 1 : 0);
  if (upcoming > slot - 1 || (upcoming == slot - 1 && left() < 6)) {
    bench.context.fail(strf("the boundary of slot %lld came before the test could aim at it",
                            static_cast<long long>(slot)));
    return false;
  }
  if (!bench.run_until([&] { return bench.slot() == slot - 1 && left() == 6 && bench.apb.idle(); },
                       (slot - upcoming + 2) * (slot_cycles + 2),
                       strf("cycle b - 6 of the boundary of slot %lld", static_cast<long long>(slot)))) {
    return false;
  }
  const int64_t boundary = bench.context.cycle + 6;
  std::array<int64_t, 4> completed{};

  const uint32_t early = bench.read(kRegStatus);
  completed[0]         = bench.last_transfer().completed;
  const bool written   = commit ? bench.commit() : bench.write(kRegIntEnable, bit(lx::kSyncLoss));
  completed[1]         = bench.last_transfer().completed;
  const uint32_t status = bench.read(kRegStatus);
  completed[2]          = bench.last_transfer().completed;
  const uint32_t count  = bench.read(uint16_t(kRegCounterBase + 4 * lx::kSyncLoss));
  completed[3]          = bench.last_transfer().completed;
  if (!bench.ok() || !written) return false;

  const std::array<int64_t, 4> expected = {boundary - 4, boundary - 2, boundary + 1, boundary + 4};
  if (completed != expected) {
    bench.context.fail(strf("the transfers around the boundary of slot %lld completed %+lld, %+lld, %+lld and %+lld "
                            "cycles from it, not -4, -2, +1 and +4", static_cast<long long>(slot),
                            static_cast<long long>(completed[0] - boundary),
                            static_cast<long long>(completed[1] - boundary),
                            static_cast<long long>(completed[2] - boundary),
                            static_cast<long long>(completed[3] - boundary)));
    return false;
  }
  const std::string where = strf("at the boundary of slot %lld", static_cast<long long>(slot));
  if (early & kStatusSyncLost) {
    bench.context.fail("STATUS.SYNC_LOST is set five cycles before the boundary of slot " + std::to_string(slot));
    return false;
  }
  if (commit && (status & kStatusCommitPending)) {
    bench.context.fail("COMMIT_PENDING is still set " + where);
    return false;
  }
  if (((status & kStatusSyncLost) != 0) != lost) {
    bench.context.fail(strf("STATUS.SYNC_LOST reads %d %s, expected %d", (status & kStatusSyncLost) != 0,
                            where.c_str(), lost));
    return false;
  }
  if (count != losses + (lost ? 1 : 0)) {
    bench.context.fail(strf("COUNTER[SYNC_LOSS] reads %u three cycles after the boundary of slot %lld, expected %u",
                            count, static_cast<long long>(slot), losses + (lost ? 1 : 0)));
    return false;
  }
  if (bench.irq != lost) {
    bench.context.fail(strf("irq_o is %d four cycles after the boundary of slot %lld, expected %d", bench.irq,
                            static_cast<long long>(slot), lost));
    return false;
  }
  return true;
}

// LOSS is changed by a commit that takes effect at the boundary at which the count of slots
// without a pulse becomes --cases count, given as before:after:count. The count is compared with
// the LOSS active at that boundary, the new one, so SYNC_LOSS is raised there exactly when the
// count is at or above the new LOSS, and otherwise when the count reaches it. The timing card
// stops right after a seen pulse, from which the boundary is taken in the harness's slot count,
// and starts again on phase after each case, so that no pulse of the test slews.
bool sync_loss_commit(Bench& bench, const Args& args) {
  const int slot_cycles = bench.params.slot_cycles;
  const int64_t hold    = args.integer("hold-slots", 20);
  std::vector<LossCase> cases;
  if (!parse_loss_cases(args.text("cases", "6:1:1,1:6:1,16:1:7,6:2:3"), cases)) {
    bench.context.fail("--cases takes before:after:count triples, LOSS 0 to 255, count 1 to the LOSS before");
    return false;
  }
  Setup setup             = setup_from(args);
  setup.sync_period_slots = 1;
  if (!start_traffic(bench, args, setup, hold)) return false;
  if (!bench.write(kRegIntEnable, bit(lx::kSyncLoss))) return false;

  uint32_t losses = 0;
  for (const LossCase& entry : cases) {
    // LOSS before, then LOSS after staged
    bench.write(kRegSyncCtrl, sync_ctrl_value(setup.sync_tolerance, setup.sync_confirm, entry.before));
    bench.commit();
    if (!wait_status(bench, kStatusCommitPending, false, 4, "the commit of the LOSS before")) return false;
    if (!bench.run_slots(hold)) return false;
    bench.write(kRegSyncCtrl, sync_ctrl_value(setup.sync_tolerance, setup.sync_confirm, entry.after));

    // Pulses stop after the next seen one, so the count is k at the boundary of slot seen + 1 + k
    int64_t seen = -1;
    bench.on_sync_seen = [&](int64_t) {
      if (seen >= 0) return;
      seen = bench.slot();
      bench.timing.stop();
    };
    if (!bench.run_until([&] { return seen >= 0; }, 2 * (slot_cycles + 1), "a sync pulse")) return false;
    bench.on_sync_seen = nullptr;

    // No count before the commit reaches the LOSS before, so the loss comes at the commit's
    // boundary or when the count reaches the LOSS after (0 acting as 1)
    const int lost = std::max(entry.count, std::max(entry.after, 1));
    printf("case LOSS %d to %d at count %d: pulse seen in slot %lld, commit at the boundary of slot %lld, loss "
           "expected at that of slot %lld\n", entry.before, entry.after, entry.count, static_cast<long long>(seen),
           static_cast<long long>(seen + 1 + entry.count), static_cast<long long>(seen + 1 + lost));
    if (!probe_loss(bench, seen + 1 + entry.count, true, lost == entry.count, losses)) return false;
    if (lost != entry.count && !probe_loss(bench, seen + 1 + lost, false, true, losses)) return false;
    ++losses;

    // Pulses again, seen in the last cycle of a slot
    if (!bench.write(kRegIntStatus, bit(lx::kSyncLoss))) return false;
    const int64_t left = int64_t(bench.model.slot_length()) - bench.model.cycle_in_slot();
    bench.timing.start(bench.context.cycle + left + slot_cycles - 1 - kSyncLatency, slot_cycles);
    if (!wait_status(bench, kStatusSyncLost, false, 4, "SYNC_LOST to clear")) return false;
  }

  bench.write(kRegSyncCtrl, sync_ctrl_value(setup.sync_tolerance, setup.sync_confirm, setup.sync_loss));
  bench.commit();
  if (!bench.run_slots(hold)) return false;
  const uint32_t counted = bench.read_counter(lx::kSyncLoss);
  printf("figure sync_loss_cases        %zu\n", cases.size());
  printf("figure sync_loss_events       %u\n", counted);
  if (bench.ok() && counted != losses) {
    bench.context.fail(strf("SYNC_LOSS counted %u times over %u losses", counted, losses));
    return false;
  }
  if (!bench.expect_zero_counters(bit(lx::kResync), "with every pulse on phase")) return false;
  bench.write(kRegIntEnable, 0);
  bench.print_figures();
  return finish(bench, args, kCleanEvents);
}

}  // namespace

// ---- Slot number wrap --------------------------------------------------------------------------

// The slot number wraps at 65536, every 1.3 ms at S = 12. CFG_DELAY falls across the wrap, so the
// matchings that own no data slot straddle it, and SLOT is read around it.
bool slot_wrap(Bench& bench, const Args& args) {
  const int64_t wrap   = 65536;
  const int fall       = static_cast<int>(args.integer("delay-fall", 4));
  const int64_t after  = args.integer("after-slots", 400);
  Setup setup          = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);

  int64_t unowned = 0;
  bench.on_record = [&](const lx::MatchRecord& record) {
    if (!record.owns_slot) ++unowned;
  };

  // SLOT must hold a slot number of the read's own cycles
  uint32_t highest_read = 0;
  uint32_t wrapped_read = 0xFFFF;
  auto read_slot = [&] {
    const int64_t first = bench.slot();
    const uint32_t value = bench.read(kRegSlot);
    const int64_t last  = bench.slot();
    if (!bench.ok()) return false;
    if (((value - static_cast<uint32_t>(first)) & 0xFFFFu) > static_cast<uint32_t>(last - first)) {
      bench.context.fail(strf("SLOT reads %u while slots %lld to %lld run", value, static_cast<long long>(first),
                              static_cast<long long>(last)));
      return false;
    }
    if (last < wrap) highest_read = std::max(highest_read, value);
    if (first >= wrap) wrapped_read = std::min(wrapped_read, value);
    return true;
  };

  // Run up to the wrap, reading SLOT every 4,096 slots
  while (bench.ok() && bench.slot() + 4096 < wrap - 40) {
    if (!bench.run_slots(4096) || !read_slot()) return false;
  }
  if (!bench.run_slots(wrap - 40 - bench.slot())) return false;

  // CFG_DELAY up by 'fall' 40 slots before the wrap, down again three slots before it
  const int delay = std::max(setup.cfg_delay, 1);
  bench.write(kRegTiming, timing_value(delay + fall, setup.cfg_lead));
  bench.commit();
  if (!bench.run_slots(wrap - 3 - bench.slot())) return false;
  bench.write(kRegTiming, timing_value(delay, setup.cfg_lead));
  bench.commit();
  while (bench.ok() && bench.slot() < wrap + 8) {
    if (!read_slot()) return false;
  }
  if (!bench.run_slots(after)) return false;
  bench.on_record = nullptr;
  if (!read_slot()) return false;

  bench.print_figures();
  printf("figure slot_read_before_wrap  %u\n", highest_read);
  printf("figure slot_read_after_wrap   %u\n", wrapped_read);
  printf("figure matchings_unowned      %lld\n", static_cast<long long>(unowned));
  if (highest_read < wrap - 8 || wrapped_read > 8) {
    bench.context.fail("SLOT was not read on both sides of the wrap");
    return false;
  }
  if (unowned != fall) {
    bench.context.fail(strf("%lld matchings owned no data slot, expected %d after the CFG_DELAY fall",
                            static_cast<long long>(unowned), fall));
    return false;
  }
  if (!check_latency(bench, false)) return false;
  return finish(bench, args, kCleanEvents);
}

// ---- Refresh and credit history at their edges -------------------------------------------------

// A refresh is used up to d = 16 slots after its ack tag and a credit report up to d = 15 data
// slots after its tag. The line cards send tags on both sides of each edge while the VOQ and the
// output are granted in every slot, so the oldest entry of each history counts.
bool history_edges(Bench& bench, const Args& args) {
  const int ports   = bench.params.ports;
  const int classes = bench.params.classes;
  Setup setup       = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);
  if (!bench.write(kRegIntEnable, kAllEvents) || !bench.run_slots(40)) return false;

  auto expect_drops = [&](int event, uint32_t before, int expected) {
    const uint32_t count = bench.read_counter(event) - before;
    if (!bench.ok()) return false;
    printf("figure %-22s %u\n", event_name(event), count);
    if (count != static_cast<uint32_t>(expected)) {
      bench.context.fail(strf("%s counted %u, expected %d", event_name(event), count, expected));
      return false;
    }
    return true;
  };

  // One arrival per slot keeps a VOQ and an output granted in every slot on a small backlog, so
  // that the oldest entry of each history holds a grant and R - G or F - G lands near 0.
  auto feed = [&](int slots, const std::function<void(int)>& arrival, const std::function<bool()>& done) {
    for (int slot = 0; bench.ok() && (slot < slots || (done && !done())); ++slot) {
      if (slot > 256) {
        bench.context.fail("the line card did not send its tags");
        return false;
      }
      arrival(slot);
      bench.run_slots(1);
    }
    return bench.ok();
  };

  // Refresh of one VOQ in every message of its input
  LineCard& refresh_card   = bench.cards[1 % ports];
  const int refresh_output = 2 % ports;
  auto refresh_arrival     = [&](int) { refresh_card.add_unicast(refresh_output, classes - 1); };
  const int refresh_backlog = static_cast<int>(args.integer("refresh-backlog", 8));
  for (int cell = 0; cell < refresh_backlog; ++cell) refresh_arrival(0);
  refresh_card.faults.pinned_refresh = refresh_output * classes + classes - 1;
  if (!feed(24, refresh_arrival, nullptr)) return false;
  const uint32_t refresh_before = bench.read_counter(lx::kRefreshDrop);
  int refresh_expected          = 0;
  for (int distance : list_argument(args, "ack-distances", "14,15,16,17,18,16,17,15,16,16,15")) {
    refresh_card.faults.ack_distances.push_back(distance);
    if (distance > kHistorySlots) ++refresh_expected;
  }
  if (!feed(0, refresh_arrival, [&] { return refresh_card.faults.ack_distances.empty(); }) || !bench.run_slots(8)) {
    return false;
  }
  refresh_card.faults.pinned_refresh = -1;
  if (!expect_drops(lx::kRefreshDrop, refresh_before, refresh_expected)) return false;

  // Credit reports of one output fed from four inputs
  const int credit_output = 3 % ports;
  LineCard& credit_card   = bench.cards[credit_output];
  auto credit_arrival     = [&](int slot) { bench.cards[4 + slot % 4].add_unicast(credit_output, slot % classes); };
  const int credit_backlog = static_cast<int>(args.integer("credit-backlog", 8));
  for (int cell = 0; cell < credit_backlog; ++cell) credit_arrival(cell);
  if (!feed(24, credit_arrival, nullptr)) return false;
  const uint32_t credit_before = bench.read_counter(lx::kCreditDrop);
  int credit_expected          = 0;
  for (int distance : list_argument(args, "credit-distances", "13,14,15,16,17,15,16,14,15,15,14")) {
    credit_card.faults.credit_distances.push_back(distance);
    if (distance > kHistorySlots - 1) ++credit_expected;
  }
  if (!feed(0, credit_arrival, [&] { return credit_card.faults.credit_distances.empty(); }) || !bench.run_slots(8)) {
    return false;
  }
  if (!expect_drops(lx::kCreditDrop, credit_before, credit_expected)) return false;
  printf("figure CREDIT_CLIP            %u\n", bench.read_counter(lx::kCreditClip));
  printf("figure VOQ_CLAMP              %u\n", bench.read_counter(lx::kVoqClamp));

  bench.print_figures();
  const uint32_t allowed = bit(lx::kRefreshDrop) | bit(lx::kCreditDrop) | bit(lx::kCreditClip) | bit(lx::kVoqClamp);
  if (!finish(bench, args, kCleanEvents & ~allowed)) return false;
  return check_healed(bench);
}

// ---- Multicast weights at the top of their range -----------------------------------------------

// Cells to two outputs without credit reach HOL one after another and age, up to saturation. When
// the outputs drain again the inputs compete with weights on both sides of 2^13 at WEIGHT_A 15,
// so every bit of the weight decides some rank.
bool mc_aged_release(Bench& bench, const Args& args) {
  const int ports         = bench.params.ports;
  const int64_t spacing   = args.integer("spacing", 60);
  const int64_t age_slots = args.integer("age-slots", 1100);
  Setup setup             = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);

  const int first_output  = 1 % ports;
  const int second_output = 2 % ports;
  const uint64_t blocked  = (1ull << first_output) | (1ull << second_output);
  bench.context.traffic.uc_dest_mask &= ~blocked;
  bench.context.traffic.mc_rate = 0.0;

  // Both egress buffers fill and stop draining, so both credits stay at 0
  for (int output : {first_output, second_output}) {
    bench.fabric.egress[output].drain_rate = 0.0;
    for (int cell = 0; cell < setup.egress_capacity; ++cell) bench.cards[0].add_unicast(output, 0);
  }
  if (!bench.run_slots(40)) return false;
  if (bench.model.credit(first_output) != 0 || bench.model.credit(second_output) != 0) {
    bench.context.fail("the blocked outputs still have credit");
    return false;
  }

  // One cell per input, each a spacing after the one before
  const int aged = std::min(ports - 2, 14);
  for (int index = 0; index < aged && bench.ok(); ++index) {
    const uint64_t bitmap = index % 2 == 0 ? (1ull << first_output) : blocked;
    bench.cards[2 + index].add_multicast(bitmap, index % bench.params.classes);
    bench.run_slots(spacing);
  }
  if (!bench.ok() || !bench.run_slots(std::max<int64_t>(0, age_slots - aged * spacing))) return false;

  // Release: the heaviest valid requester of each output takes it
  const uint32_t top_bit = 1u << 13;
  int64_t crossing = 0;
  uint32_t heaviest = 0;
  bench.on_record = [&](const lx::MatchRecord& record) {
    int above = 0;
    int below = 0;
    for (int input = 0; input < ports; ++input) {
      if (record.mc_request[input] == 0) continue;
      heaviest = std::max(heaviest, record.mc_weight[input]);
      ++(record.mc_weight[input] >= top_bit ? above : below);
    }
    if (above > 0 && above + below >= 2 && (below > 0 || above >= 2)) ++crossing;
    for (int output : {first_output, second_output}) {
      if (!record.out_mc[output]) continue;
      const int source = record.out_source[output];
      for (int input = 0; input < ports; ++input) {
        if (((record.mc_request[input] >> output) & 1) && record.mc_weight[input] > record.mc_weight[source]) {
          bench.context.fail(strf("M(%u): output %d goes to input %d of weight %u, input %d weighs %u", record.slot,
                                  output, source, record.mc_weight[source], input, record.mc_weight[input]));
          return;
        }
      }
    }
  };
  for (int output : {first_output, second_output}) bench.fabric.egress[output].drain_rate = 1.0;
  if (!bench.run_slots(4 * aged + 60)) return false;
  bench.on_record = nullptr;

  bench.print_figures();
  printf("figure max_age                %lld\n", static_cast<long long>(bench.scoreboard.max_age));
  printf("figure heaviest_valid_weight  %u\n", heaviest);
  printf("figure matchings_top_bit      %lld\n", static_cast<long long>(crossing));
  if (bench.scoreboard.age_saturated_records == 0 || heaviest < 15000 || crossing < aged / 2) {
    bench.context.fail("the aged inputs did not compete with weights across the top of the range");
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Request message fields --------------------------------------------------------------------

// Line cards set reserved bits, fill the fields of absent increments, refreshes and announces, put
// the request start code inside their messages and send idle words other than 0x07070707. None of
// it may change a decision or raise an event. With --bad-kinds, three line cards then send that
// many messages with every kind of bad field, each counted once as FIELD_ERROR.
bool request_fields(Bench& bench, const Args& args) {
  const int ports         = bench.params.ports;
  const bool filler       = args.integer("filler", 0) != 0;
  const bool odd_idle     = args.integer("odd-idle", 0) != 0;
  const int bad_kinds     = static_cast<int>(args.integer("bad-kinds", 0));
  const int high_announce = static_cast<int>(args.integer("high-announce", 0));
  const int64_t slots     = args.integer("slots", 600);
  Setup setup             = setup_from(args);
  if (bad_kinds > 0 && ports == 64 && bench.params.classes == 4) {
    bench.context.fail("a 64-port, four-class build has no out-of-range port or class to send");
    return false;
  }
  if (high_announce > 0 && ports > 40) {
    bench.context.fail("announces to output 40 alone need a build of 40 ports or fewer");
    return false;
  }
  for (int port = 0; port < ports; ++port) {
    bench.cards[port].faults.filler = filler;
    if (odd_idle) bench.links[port].idle_rng = &bench.context.error_rng;
  }
  if (!bench.bring_up(setup)) return false;
  traffic_from(bench, args);
  if (!bench.write(kRegIntEnable, kAllEvents) || !bench.run_slots(slots / 2)) return false;

  uint64_t bad_sent = 0;
  if (bad_kinds > 0 || high_announce > 0) {
    const uint32_t before = bench.read_counter(lx::kFieldError);
    uint64_t sent_before  = 0;
    for (int index = 0; index < 3; ++index) {
      LineCard& card = bench.cards[(1 + 2 * index) % ports];
      sent_before += card.bad_fields_sent;
      card.faults.bad_kinds += bad_kinds;
      card.faults.high_announce += high_announce;
    }
    if (!bench.run_until(
            [&] {
              for (int index = 0; index < 3; ++index) {
                const MessageFaults& faults = bench.cards[(1 + 2 * index) % ports].faults;
                if (faults.bad_kinds > 0 || faults.high_announce > 0) return false;
              }
              return true;
            },
            (4 * (bad_kinds + high_announce) + 64) * (bench.params.slot_cycles + 1), "the bad fields to be sent") ||
        !bench.run_slots(8)) {
      return false;
    }
    for (int index = 0; index < 3; ++index) bad_sent += bench.cards[(1 + 2 * index) % ports].bad_fields_sent;
    bad_sent -= sent_before;
    const uint32_t counted = bench.read_counter(lx::kFieldError) - before;
    printf("figure bad_messages_sent      %llu\n", static_cast<unsigned long long>(bad_sent));
    printf("figure FIELD_ERROR            %u\n", counted);
    if (!bench.ok()) return false;
    if (counted != bad_sent) {
      bench.context.fail(strf("FIELD_ERROR counted %u for %llu messages with bad fields", counted,
                              static_cast<unsigned long long>(bad_sent)));
      return false;
    }
  }
  if (!bench.run_slots(slots - slots / 2)) return false;
  bench.print_figures();
  const uint32_t zero = bad_kinds + high_announce > 0 ? kCleanEvents & ~bit(lx::kFieldError) : kCleanEvents;
  if (!finish(bench, args, zero)) return false;
  return check_healed(bench);
}

// ---- COMMIT written 0 ------------------------------------------------------------------

// An output is disabled in the staging copy and COMMIT is written 0, once with every strobe and
// once with every bit but bit 0 set. Neither write may start a commit, so the output keeps its
// grants until a write of 1 commits the change.
bool commit_zero(Bench& bench, const Args& args) {
  const int ports    = bench.params.ports;
  const int output   = static_cast<int>(args.integer("disable-output", 3)) % ports;
  const int64_t hold = args.integer("hold-slots", 40);
  Setup setup        = setup_from(args);
  if (!start_traffic(bench, args, setup, hold)) return false;

  int64_t granted = 0;
  bench.on_record = [&](const lx::MatchRecord& record) {
    if (record.out_source[output] >= 0) ++granted;
  };
  const uint64_t all     = bench.context.all_ports();
  const uint64_t reduced = all & ~(1ull << output);
  if (!bench.write_enables(kRegOutEnableLo, reduced)) return false;
  for (uint32_t value : {0x00000000u, 0xFFFFFFFEu}) {
    const int64_t granted_before = granted;
    if (!bench.write(kRegCommit, value)) return false;
    const uint32_t status = bench.read(kRegStatus);
    if (!bench.ok()) return false;
    if (status & kStatusCommitPending) {
      bench.context.fail(strf("STATUS reads %08x after COMMIT was written %08x", status, value));
      return false;
    }
    if (!bench.run_slots(hold)) return false;
    printf("figure grants_after_commit_%08x  %lld\n", value, static_cast<long long>(granted - granted_before));
    if (granted == granted_before) {
      bench.context.fail(strf("output %d got no grant after COMMIT was written %08x", output, value));
      return false;
    }
  }

  // A write of 1 commits the staged change
  if (!bench.commit() || !wait_status(bench, kStatusCommitPending, false, 4, "the commit")) return false;
  bench.context.out_enable = reduced;
  if (!bench.run_slots(8)) return false;
  const int64_t granted_before = granted;
  if (!bench.run_slots(hold)) return false;
  bench.on_record = nullptr;
  printf("figure grants_after_commit_1  %lld\n", static_cast<long long>(granted - granted_before));
  if (granted != granted_before) {
    bench.context.fail(strf("disabled output %d was granted after the commit", output));
    return false;
  }

  if (!bench.write_enables(kRegOutEnableLo, all) || !bench.commit() ||
      !wait_status(bench, kStatusCommitPending, false, 4, "the commit")) {
    return false;
  }
  bench.context.out_enable = all;
  bench.print_figures();
  return finish(bench, args, kCleanEvents);
}

// ---- Counter clear against a count ---------------------------------------------------------

// One message with a bad CRC, then a clear of CRC_ERROR written one cycle later in every round.
// The sweep runs from clears that the count follows, through the clear that the count meets and
// is lost to, to clears that find the count already in the counter.
bool counter_clear_edge(Bench& bench, const Args& args) {
  const int ports    = bench.params.ports;
  const int port     = static_cast<int>(args.integer("error-port", 1)) % ports;
  const int rounds   = static_cast<int>(args.integer("rounds", kRequestWords + 12));
  const int64_t hold = args.integer("hold-slots", 40);
  LineCard& card     = bench.cards[port];
  PcsLink& link      = bench.links[port];
  Setup setup        = setup_from(args);
  if (!start_traffic(bench, args, setup, hold)) return false;

  int followed = 0;
  int cleared  = 0;
  for (int delay = 0; delay < rounds && bench.ok(); ++delay) {
    const uint64_t before = link.corrupted;
    card.errors.pcs.crc_rate = 1.0;
    if (!bench.run_until([&] { return link.corrupted != before; }, 4 * (bench.params.slot_cycles + 1),
                         "a message with a bad CRC")) {
      return false;
    }
    card.errors.pcs.crc_rate = 0.0;
    if (!bench.run_cycles(delay) || !bench.clear_counter(lx::kCrcError) ||
        !bench.run_slots(2)) {
      return false;
    }
    const uint32_t count = bench.read_counter(lx::kCrcError);
    if (!bench.ok()) return false;
    printf("figure crc_error_after_clear_%02d  %u\n", delay, count);
    if (count > 1) {
      bench.context.fail(strf("CRC_ERROR reads %u after one bad message and a clear", count));
      return false;
    }
    ++(count == 1 ? followed : cleared);
    if (!bench.clear_counter(lx::kCrcError) || !bench.run_slots(4)) return false;
  }
  if (followed == 0 || cleared == 0) {
    bench.context.fail("the clears did not cross the count of the bad message");
    return false;
  }
  bench.print_figures();
  if (!finish(bench, args, kNeverEvents)) return false;
  return check_healed(bench);
}

// ---- Bad field in a dropped message --------------------------------------------------------

// A line card sends a burst of messages that overflows its lane buffer. The last one, which
// is discarded with LANE_DROP, also carries a refresh of a port above PORTS. It is never placed
// in the lane buffer, so it must not raise FIELD_ERROR.
bool dropped_field(Bench& bench, const Args& args) {
  const int ports    = bench.params.ports;
  const int rounds   = static_cast<int>(args.integer("rounds", 3));
  const int64_t hold = args.integer("hold-slots", 40);
  LineCard& card     = bench.cards[2 % ports];
  if (ports == 64) {
    bench.context.fail("a 64-port build has no port above PORTS to send");
    return false;
  }
  if (!bench.bring_up(setup_from(args))) return false;
  traffic_from(bench, args);
  if (!bench.write(kRegIntEnable, bit(lx::kFieldError)) || !bench.run_slots(hold)) return false;

  const uint32_t drops_before  = bench.read_counter(lx::kLaneDrop);
  const uint32_t fields_before = bench.read_counter(lx::kFieldError);
  const uint64_t sent_before   = card.bad_fields_sent;
  for (int round = 0; round < rounds && bench.ok(); ++round) {
    card.faults.dropped_field = 1;
    card.faults.burst         = 4;
    card.faults.skip          = 3;
    if (!bench.run_until([&] { return card.faults.burst == 0 && card.faults.skip == 0; },
                         16 * (bench.params.slot_cycles + 1), "the burst") ||
        !bench.run_slots(hold)) {
      return false;
    }
  }
  const uint32_t drops  = bench.read_counter(lx::kLaneDrop) - drops_before;
  const uint32_t fields = bench.read_counter(lx::kFieldError) - fields_before;
  const uint64_t sent   = card.bad_fields_sent - sent_before;
  if (!bench.ok()) return false;
  printf("figure bad_fields_sent        %llu\n", static_cast<unsigned long long>(sent));
  printf("figure LANE_DROP              %u\n", drops);
  printf("figure FIELD_ERROR            %u\n", fields);
  if (sent != static_cast<uint64_t>(rounds) || drops < static_cast<uint32_t>(rounds) || fields != 0 || bench.irq) {
    bench.context.fail(strf("%llu dropped messages with a bad field raised LANE_DROP %u times and FIELD_ERROR %u "
                            "times, expected at least %d and 0",
                            static_cast<unsigned long long>(sent), drops, fields, rounds));
    return false;
  }
  bench.print_figures();
  const uint32_t allowed = bit(lx::kLaneDrop) | bit(lx::kLaneSlip) | bit(lx::kSeqGap);
  if (!finish(bench, args, kCleanEvents & ~allowed)) return false;
  return check_healed(bench);
}

// ---- Lane phase of ignored messages ------------------------------------------------------------

// After a reset the restart acknowledgements of the line cards fall in the quiet slots and are
// ignored. LANE_PHASE must still show their phase while no port is live. With --late-ack, one
// line card then leaves restart_ack out past the quiet slots and moves its phase, and LANE_PHASE
// must follow it while the port still awaits restart.
bool quiet_lane_phase(Bench& bench, const Args& args) {
  const int ports       = bench.params.ports;
  const int slot_cycles = bench.params.slot_cycles;
  const int late        = args.integer("late-ack", 0) != 0 ? 1 % ports : -1;
  Setup setup           = setup_from(args);
  if (!bench.bring_up(setup) || !before_reset(bench, args, false)) return false;

  bench.timing.stop();
  bench.assert_reset(setup.reset_cycles);
  if (late >= 0) bench.cards[late].faults.withhold_ack = true;
  if (bench.read(kRegId) != kIdValue || !start_after_reset(bench, setup)) return false;

  uint64_t valid_before_live = 0;
  std::vector<uint32_t> quiet_phase(ports, 0);
  while (bench.ok() && bench.model.live_mask() == 0) {
    for (int port = 0; port < ports && bench.model.live_mask() == 0; ++port) {
      const uint32_t phase = bench.read(uint16_t(kRegPhaseBase + 4 * port));
      if (!bench.ok()) return false;
      if (!(phase & 0x100)) continue;
      quiet_phase[port] = phase;
      valid_before_live |= 1ull << port;
    }
  }
  printf("figure lanes_valid_before_live  %d\n", __builtin_popcountll(valid_before_live));
  if (valid_before_live != bench.context.all_ports()) {
    bench.context.fail("LANE_PHASE did not show the messages of the quiet slots before any port was live");
    return false;
  }
  // Messages without restart_ack at a new phase after the quiet slots
  if (late >= 0) {
    LineCard& card     = bench.cards[late];
    const uint64_t bit = 1ull << late;
    const uint64_t others = bench.context.all_ports() & ~bit;
    if (!bench.run_until([&] { return (bench.model.live_mask() & others) == others; },
                         40 * (slot_cycles + 1), "the other ports to restart")) {
      return false;
    }
    const int step = card.phase >= (slot_cycles - 4) / 2 ? -2 : 2;
    card.phase += step;
    if (!bench.run_slots(4)) return false;
    const uint32_t phase    = bench.read(uint16_t(kRegPhaseBase + 4 * late));
    const uint32_t expected = 0x100 | static_cast<uint32_t>(static_cast<int>(quiet_phase[late] & 0x1F) + step);
    if (!bench.ok()) return false;
    printf("figure late_lane_phase        %03x\n", phase);
    if ((bench.model.live_mask() & bit) || phase != expected) {
      bench.context.fail(strf("LANE_PHASE[%d] reads %03x after its line card moved by %d cycles without restart_ack, "
                              "expected %03x with the port awaiting restart",
                              late, phase, step, expected));
      return false;
    }
    quiet_phase[late] = phase;
    card.faults.withhold_ack = false;
  }

  // The line cards keep their timing, so the accepted messages show the same phase
  if (!bench.wait_live(40)) return false;
  traffic_from(bench, args);
  if (!bench.run_slots(args.integer("slots", 150))) return false;
  for (int port = 0; port < ports; ++port) {
    const uint32_t phase = bench.read(uint16_t(kRegPhaseBase + 4 * port));
    if (bench.ok() && phase != quiet_phase[port]) {
      bench.context.fail(strf("LANE_PHASE[%d] reads %03x while live and read %03x in the quiet slots", port, phase,
                              quiet_phase[port]));
      return false;
    }
  }
  bench.print_figures();
  return finish(bench, args, kCleanEvents);
}

// ---- CFG_DELAY alternating ---------------------------------------------------------------------

// Traffic first owns every data slot at a fixed CFG_DELAY. Then CFG_DELAY is committed 1 and 7
// in turn at every boundary, so the data slots of one parity are never owned again. Each of
// them must launch the empty configuration word, also once its number modulo 256 comes round.
bool delay_alternate(Bench& bench, const Args& args) {
  const int64_t commits         = args.integer("commits", 300);
  const int64_t hold            = args.integer("hold-slots", 300);
  const std::vector<int> delays = list_argument(args, "delays", "1,7");
  Setup setup                   = setup_from(args);
  if (!start_traffic(bench, args, setup, hold)) return false;

  int64_t unowned = 0;
  bench.on_record = [&](const lx::MatchRecord& record) {
    if (!record.owns_slot) ++unowned;
  };
  const int64_t first = bench.slot();
  for (int64_t index = 0; index < commits && bench.ok(); ++index) {
    const int delay = delays[static_cast<size_t>(index) % delays.size()];
    bench.write(kRegTiming, timing_value(delay, setup.cfg_lead));
    bench.commit();
  }
  const int64_t spent = bench.slot() - first;
  if (!bench.ok()) return false;
  bench.write(kRegTiming, timing_value(setup.cfg_delay, setup.cfg_lead));
  bench.commit();
  if (!bench.run_slots(40)) return false;
  bench.on_record = nullptr;

  bench.print_figures();
  printf("figure commit_slots           %lld\n", static_cast<long long>(spent));
  printf("figure matchings_unowned      %lld\n", static_cast<long long>(unowned));
  if (spent > commits + 2 || unowned < commits / 2 - 2) {
    bench.context.fail(strf("%lld commits took %lld slots and left %lld matchings without a data slot",
                            static_cast<long long>(commits), static_cast<long long>(spent),
                            static_cast<long long>(unowned)));
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Restart message and a second message in one slot -----------------------------------------

// The line cards of every other port send their first acknowledgement from slot Q on as two
// messages back to back, so that the restart message and a later message of the same lane end in
// one slot, and leave the next slot empty. Both enter the lane buffer in order: the port turns live
// in the matching after the restart message, which that matching's predecessor echoes, and the
// second message is applied one slot later without SEQ_GAP. The first start runs at the reset value
// of Q and each reset of the quiet list with the other half of the ports, all under traffic.
bool restart_burst(Bench& bench, const Args& args) {
  const int ports       = bench.params.ports;
  const uint64_t all    = bench.context.all_ports();
  const uint64_t chosen = mask_argument(args, "burst-ports", 0x5555555555555555ull) & all;
  const int64_t slots   = args.integer("slots", 150);
  std::vector<int64_t> quiet_of_run = {kQuietSlotsReset};
  for (int quiet : list_argument(args, "quiet", "0,2")) quiet_of_run.push_back(quiet);
  Setup setup = setup_from(args);

  // A burst port that turns live in M(x) must echo the first message of its burst in M(x - 1) and
  // the second in M(x), its burst having ended in slot x - 2
  uint64_t armed         = 0;
  uint64_t previous_live = 0;
  std::vector<uint8_t> previous_echo(ports, 0);
  int64_t corners = 0;
  bench.on_record = [&](const lx::MatchRecord& record) {
    if (record.slot == 0) previous_live = 0;
    for (int port = 0; port < ports && port < int(record.echo_seq.size()); ++port) {
      const bool turned_live = ((record.live_mask & ~previous_live) >> port) & 1;
      if (turned_live && ((armed >> port) & 1)) {
        const LineCard& card = bench.cards[port];
        const uint8_t first  = card.restart_burst_seq;
        if (card.restart_burst_slot + 2 == int64_t(record.slot) && previous_echo[port] == first &&
            record.echo_seq[port] == uint8_t(first + 1)) {
          ++corners;
        } else {
          bench.context.fail(strf("port %d is live from M(%u) after a burst in slot %lld of seq %u and %u, but "
                                  "M(%u) echoes %u and M(%u) echoes %u", port, record.slot,
                                  static_cast<long long>(card.restart_burst_slot), first, uint8_t(first + 1),
                                  record.slot - 1, previous_echo[port], record.slot, record.echo_seq[port]));
        }
        armed &= ~(1ull << port);
      }
      previous_echo[port] = record.echo_seq[port];
    }
    previous_live = record.live_mask;
  };

  // The second message ends after the cut-off at the usual phase, so that it enters the emptied
  // buffer, and by the cut-off at the early phase, so that it waits behind the restart message
  const int slot_cycles   = bench.params.slot_cycles;
  const int usual_phase   = (slot_cycles - 4) / 2;
  const int early_phase   = slot_cycles - 3 - kRequestWords;
  int64_t bursts = 0;
  for (size_t run = 0; run < quiet_of_run.size() && bench.ok(); ++run) {
    const uint64_t burst_ports = run % 2 == 0 ? chosen : all & ~chosen;
    const int64_t quiet        = quiet_of_run[run];
    const int phase            = run % 2 == 0 ? early_phase : usual_phase;
    const bool slip            = phase + kRequestWords <= slot_cycles - 3;
    for (int port = 0; port < ports; ++port) {
      const bool burst = (burst_ports >> port) & 1;
      bench.cards[port].faults.restart_burst_from = burst ? quiet : -1;
      bench.cards[port].restart_burst_slot        = -1;
      bench.cards[port].phase                     = burst ? phase : usual_phase;
    }
    armed = burst_ports;

    // First start from bring-up with arrivals from the first acknowledgement on, then resets in
    // mid-traffic
    if (run == 0) {
      traffic_from(bench, args);
      if (!bench.bring_up(setup)) return false;
    } else {
      bench.assert_reset(setup.reset_cycles);
      if (!bench.write(kRegRestartCtrl, static_cast<uint32_t>(quiet))) return false;
      if (!start_after_reset(bench, setup) || !bench.wait_live(40)) return false;
    }
    if (!bench.run_slots(4)) return false;
    if (armed != 0) {
      bench.context.fail(strf("burst ports %016llx never turned live", static_cast<unsigned long long>(armed)));
      return false;
    }

    // The second message of every burst slips exactly when it ends by the cut-off
    const uint32_t slips    = bench.read_counter(lx::kLaneSlip);
    const uint32_t expected = slip ? uint32_t(popcount64(burst_ports)) : 0;
    if (!bench.ok()) return false;
    printf("figure restart_burst          start %zu, QUIET_SLOTS %lld, ports %016llx, phase %d, LANE_SLIP %u\n",
           run, static_cast<long long>(quiet), static_cast<unsigned long long>(burst_ports), phase, slips);
    if (slips != expected) {
      bench.context.fail(strf("LANE_SLIP counts %u after %d restart bursts at phase %d, expected %u", slips,
                              popcount64(burst_ports), phase, expected));
      return false;
    }
    bursts += popcount64(burst_ports);
    if (!bench.clear_counter(lx::kLaneSlip)) return false;
    if (!bench.expect_zero_counters(bit(lx::kCrcError) | bit(lx::kSeqGap) | bit(lx::kLaneDrop) | bit(lx::kFieldError),
                                    strf("after start %zu", run))) {
      return false;
    }
    if (!bench.run_slots(slots)) return false;
  }
  bench.on_record = nullptr;
  if (!bench.ok()) return false;
  bench.print_figures();
  printf("figure restart_burst_slots    %lld of %lld restarts had the restart message and a second message "
         "in one slot\n", static_cast<long long>(corners), static_cast<long long>(bursts));
  if (corners == 0 || corners != bursts) {
    bench.context.fail("a restart message never shared its slot with a second message of its lane");
    return false;
  }
  return finish(bench, args, kNeverEvents | bit(lx::kCrcError) | bit(lx::kSeqGap));
}

// ---- Announce into a full queue as its HOL cell retires ---------------------------------------

// Multicast queue depth of an input (MC_QUEUE_DEPTH)
constexpr int kQueueDepth = 4;

// One input queues five single-output cells for one output whose line card reports no free cell,
// so four are taken and the HOL cell waits. The line card then announces the fifth cell in its
// message of slot X and reports its free cells again in the message of slot X - 1, so that the
// output is eligible in M(X + 1) and the HOL cell retires with it. The announce is applied in that
// same slot X + 1 against the full queue, and because the retire is made first it must be taken:
// the grant message of M(X + 1) shows the retire and E five past the HOL cell. Every round checks
// its own matching, and the figure also counts the corners that the other inputs meet by chance.
bool announce_at_retire(Bench& bench, const Args& args) {
  const int ports       = bench.params.ports;
  const int slot_cycles = bench.params.slot_cycles;
  const int input       = static_cast<int>(args.integer("corner-input", 1)) % ports;
  const int output      = static_cast<int>(args.integer("corner-output", ports - 2)) % ports;
  const int rounds      = static_cast<int>(args.integer("rounds", 12));
  Setup setup           = setup_from(args);
  if (!bench.bring_up(setup)) return false;

  // The corner pair carries only the directed cells
  traffic_from(bench, args);
  Traffic& traffic = bench.context.traffic;
  traffic.input_mask &= ~(1ull << input);
  traffic.uc_dest_mask &= ~(1ull << output);
  traffic.mc_dest_mask &= ~(1ull << output);
  LineCard& card   = bench.cards[input];
  LineCard& egress = bench.cards[output];

  int64_t corners     = 0;
  int64_t directed    = 0;
  int64_t last_record = -1;
  int64_t target      = -1;
  lx::McStatus at_target;
  bench.on_record = [&](const lx::MatchRecord& record) {
    last_record = record.slot;
    for (int port = 0; port < ports && port < int(record.mc.size()); ++port) {
      const lx::McStatus& status = record.mc[port];
      if (!status.hol || !status.retire || ((status.expected_seq - status.hol_seq) & 15) != kQueueDepth + 1) continue;
      ++corners;
      if (port == input && int64_t(record.slot) == target) ++directed;
    }
    if (int64_t(record.slot) == target && record.mc.size() > size_t(input)) at_target = record.mc[input];
  };

  for (int round = 0; round < rounds && bench.ok(); ++round) {
    // Previous cells gone and their grants past the credit reports
    if (!bench.run_until([&] { return card.multicast_cells() == 0 && bench.model.mc_queue_size(input) == 0; },
                         400 * (slot_cycles + 1), "the corner input's queue to empty") ||
        !bench.run_slots(12)) {
      return false;
    }

    // Queue full behind a HOL cell that waits on the output's credit
    egress.faults.zero_credit_until = INT64_MAX;
    if (!bench.run_slots(4)) return false;
    for (int cell = 0; cell <= kQueueDepth; ++cell) card.add_multicast(1ull << output, cell % bench.params.classes);
    if (!bench.run_until(
            [&] {
              return bench.model.mc_queue_size(input) == uint32_t(kQueueDepth) &&
                     card.next_announce() == kQueueDepth && bench.model.credit(output) == 0;
            },
            40 * (slot_cycles + 1), "a full queue at the corner input") ||
        !bench.run_slots(round % 5)) {
      return false;
    }

    // Credit back for M(X + 1), fifth announce applied in slot X + 1
    const int64_t slot              = card.current_slot() + 4;
    card.faults.extra_announce_slot = slot;
    egress.faults.zero_credit_until = slot - 1;
    target                          = slot + 1;
    if (!bench.run_until([&] { return last_record >= target; }, 10 * (slot_cycles + 1), "the matching of the retire")) {
      return false;
    }
    if (directed != round + 1) {
      bench.context.fail(strf("round %d: M(%lld) shows input %d with hol %d, retire %d, HOL cell %u and E %u; the "
                              "announce of its fifth cell did not meet the retire", round,
                              static_cast<long long>(target), input, at_target.hol, at_target.retire,
                              at_target.hol_seq, at_target.expected_seq));
      return false;
    }
  }
  bench.on_record = nullptr;
  if (!bench.ok()) return false;
  bench.print_figures();
  printf("figure announce_at_retire     %lld directed of %d rounds, %lld retires met by such an announce at any input\n",
         static_cast<long long>(directed), rounds, static_cast<long long>(corners));
  if (directed == 0) {
    bench.context.fail("no announce into a full queue met the retire of its HOL cell");
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Fibers of any length ---------------------------------------------------------------------

// Every port gets a grant fiber and a control fiber of its own length in cycles, drawn from the
// given ranges, and its LAUNCH_OFFSET is the difference between the longest grant fiber and its
// own. The grant messages of one matching then reach every line card in one cycle, whatever the
// fibers are. Isolated cells come first, so that the request-to-grant latency is exact.
bool fibers(Bench& bench, const Args& args) {
  const int ports           = bench.params.ports;
  const int slot_cycles     = bench.params.slot_cycles;
  const int64_t hold        = args.integer("hold-slots", 300);
  const int64_t cells       = args.integer("cells", 60);
  const int64_t grant_min   = args.integer("fiber-min", 1);
  const int64_t grant_max   = std::max<int64_t>(grant_min, args.integer("fiber-max", 2 * slot_cycles + 1));
  const int64_t control_min = args.integer("control-min", grant_min);
  const int64_t control_max = std::max<int64_t>(control_min, args.integer("control-max", grant_max));
  const bool with_reset     = args.integer("reset", 0) != 0;
  Setup setup               = setup_from(args);

  // Fibers, with the shortest and longest grant fiber on the first and last port
  Rng& rng = bench.context.error_rng;
  std::vector<int64_t> grant(ports), control(ports);
  for (int port = 0; port < ports; ++port) {
    grant[port]   = grant_min + rng.below(static_cast<int>(grant_max - grant_min + 1));
    control[port] = control_min + rng.below(static_cast<int>(control_max - control_min + 1));
  }
  grant.front() = grant_min;
  grant.back()  = grant_max;
  int fractional = 0;
  for (int port = 0; port < ports; ++port) fractional += (grant[port] % slot_cycles != 0) ? 1 : 0;

  // Offsets that cancel the skew, which must stay within 2·S
  setup.launch_offset.assign(ports, 0);
  for (int port = 0; port < ports; ++port) setup.launch_offset[port] = static_cast<int>(grant_max - grant[port]);
  if (grant_max - grant_min > 2 * slot_cycles) {
    bench.context.fail(strf("a grant fiber skew of %lld cycles is beyond the offset range of %d",
                            static_cast<long long>(grant_max - grant_min), 2 * slot_cycles));
    return false;
  }

  // R of section 5.7 at these fibers, against the quiet slots at their reset value
  const int64_t round_trip = kLaunchLatency + grant_max + kGrantWords + slot_cycles + control_max + kRequestWords;
  const int64_t quiet      = kQuietSlotsReset * (slot_cycles - 1);
  printf("figure grant_fibers           %lld to %lld cycles, %d of %d ports not whole slots\n",
         static_cast<long long>(grant_min), static_cast<long long>(grant_max), fractional, ports);
  printf("figure control_fibers         %lld to %lld cycles\n", static_cast<long long>(control_min),
         static_cast<long long>(control_max));
  printf("figure launch_offsets         0 to %lld cycles\n", static_cast<long long>(grant_max - grant_min));
  printf("figure round_trip_r           at most %lld cycles, QUIET_SLOTS x (S - 1) = %lld\n",
         static_cast<long long>(round_trip), static_cast<long long>(quiet));
  if (round_trip > quiet) {
    bench.context.fail("the fibers are too long for the quiet slots at their reset value");
    return false;
  }
  for (int port = 0; port < ports && bench.context.verbose; ++port) {
    printf("port %d: grant fiber %lld, control fiber %lld, offset %d\n", port, static_cast<long long>(grant[port]),
           static_cast<long long>(control[port]), setup.launch_offset[port]);
  }
  bench.set_fibers(grant, control);

  // Arrival of every grant message against the first of its matching. An arrival more than
  // 2·S after the one kept for its slot tag starts the next use of that tag.
  std::array<int64_t, 256> arrival;
  arrival.fill(-1);
  uint64_t aligned = 0;
  struct Unhook {
    Bench& bench;
    ~Unhook() {
      for (LineCard& card : bench.cards) card.on_message = nullptr;
    }
  } unhook{bench};
  for (int port = 0; port < ports; ++port) {
    bench.cards[port].on_message = [&, port](const GrantMessage& message) {
      int64_t& first = arrival[message.slot_tag];
      if (first < 0 || message.start_cycle - first > 2 * slot_cycles) {
        first = message.start_cycle;
      } else if (message.start_cycle != first) {
        bench.context.fail(strf("grant message of slot tag %u reaches line card %d in cycle %lld, another in %lld",
                                message.slot_tag, port, static_cast<long long>(message.start_cycle),
                                static_cast<long long>(first)));
      }
      ++aligned;
    };
  }
  if (!bench.bring_up(setup)) return false;

  // Isolated cells, each granted by the earliest matching
  Rng& traffic_rng = bench.context.traffic_rng;
  for (int64_t cell = 0; cell < cells && bench.ok(); ++cell) {
    bench.cards[traffic_rng.below(ports)].add_unicast(traffic_rng.below(ports), traffic_rng.below(bench.params.classes));
    bench.run_slots(2 + traffic_rng.below(3));
  }
  bench.run_slots(8);
  if (!bench.ok() || !check_latency(bench, true)) return false;

  // Traffic, phase steps and a reset
  traffic_from(bench, args);
  if (!bench.run_slots(hold)) return false;
  for (int step : list_argument(args, "steps", "")) {
    bench.timing.step_phase(step);
    if (!bench.run_slots(hold)) return false;
  }
  if (with_reset) {
    bench.assert_reset(setup.reset_cycles);
    for (int port = 0; port < ports; ++port) {
      bench.write(uint16_t(kRegOffsetBase + 4 * port), static_cast<uint32_t>(setup.launch_offset[port]));
    }
    if (!configure(bench, setup)) return false;
    bench.start_sync(setup.sync_period_slots, 3);
    if (!bench.run_until([&] { return bench.model.running(); }, 20 * slot_cycles, "the restart")) return false;
    if (!bench.wait_live(40) || !bench.run_slots(hold)) return false;
  }

  // Every lane completes its messages at the phase its line card aims at
  for (int port = 0; port < ports && bench.ok(); ++port) {
    const uint32_t phase    = bench.read(uint16_t(kRegPhaseBase + 4 * port));
    const uint32_t expected = 0x100 | static_cast<uint32_t>(bench.cards[port].phase);
    if (bench.ok() && phase != expected) {
      bench.context.fail(strf("LANE_PHASE[%d] reads %03x with fibers of %lld and %lld cycles, expected %03x", port,
                              phase, static_cast<long long>(grant[port]), static_cast<long long>(control[port]),
                              expected));
    }
  }
  if (!bench.ok()) return false;
  printf("figure lane_phase             %d in every lane\n", bench.cards[0].phase);
  printf("figure grant_arrivals         %llu, those of each matching in one cycle\n",
         static_cast<unsigned long long>(aligned));
  bench.print_figures();
  if (!check_latency(bench, false)) return false;
  return finish(bench, args, with_reset ? kNeverEvents : kCleanEvents);
}

// ---- CFG_LEAD rises and their reserved data slots -----------------------------------------------

namespace {

struct TimingStep {
  int delay = 2;
  int lead  = 0;
};

// "delay:lead,delay:lead,..."
bool parse_steps(const std::string& text, std::vector<TimingStep>& steps) {
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    TimingStep step;
    if (sscanf(item.c_str(), "%d:%d", &step.delay, &step.lead) != 2) return false;
    steps.push_back(step);
  }
  return true;
}

}  // namespace

// TIMING changes are committed back to back under traffic, each written as soon as the commit
// before it has taken effect, so a commit behind a rise waits until the rise has applied. The
// steps run --repeat times, with the starting values committed again after each run. With --slew
// every rise is aimed so that its reserved data slot is a shortened slot, and --churn adds that
// many random leads and delays. Every rise must reserve a data slot, and TIMING must read back
// the lead that ends up active after each run. A rise at the boundary at which the slot number
// wraps to 0 reserves a data slot like any other, because only b(0) of the run is exempt.
bool lead_changes(Bench& bench, const Args& args) {
  const int slot_cycles = bench.params.slot_cycles;
  const int repeat      = static_cast<int>(args.integer("repeat", 3));
  const int64_t hold    = args.integer("hold-slots", 30);
  const int64_t churn   = args.integer("churn", 0);
  const bool slew       = args.integer("slew", 0) != 0;
  std::vector<TimingStep> steps;
  if (!parse_steps(args.text("steps", ""), steps)) {
    bench.context.fail("--steps takes delay:lead pairs separated by commas");
    return false;
  }
  const Setup setup = slew_setup_from(args, slew);
  if (!start_traffic(bench, args, setup, hold)) return false;

  // With --start-slot N the first step is written at the start of slot N - 1, so that it takes
  // effect at b(N), b(65536) being the boundary at which the slot number wraps to 0
  const int64_t start_slot = args.integer("start-slot", 0);
  if (start_slot > 0) {
    const uint32_t before = static_cast<uint32_t>(start_slot - 1) & 0xFFFFu;
    if (start_slot - 2 <= bench.slot() || !bench.run_slots(start_slot - 2 - bench.slot()) ||
        !bench.run_until([&] { return bench.model.cycle_in_slot() == 0 && bench.model.slot() == before; },
                         3 * (slot_cycles + 1), "the boundary of the slot before the start slot")) {
      return false;
    }
  }

  // Reservations as the model makes them, by distance from the rise
  int64_t reservations = 0;
  int64_t first_rise   = -1;
  std::map<int, int64_t> distances;
  bench.on_record = [&](const lx::MatchRecord& record) {
    if (!record.reserves_slot) return;
    if (++reservations == 1) first_rise = record.slot;
    ++distances[static_cast<int>((record.reserved_slot - record.slot) & 0xFFFFu)];
  };

  auto acting = [&](int lead) { return std::min(lead, bench.context.lead_limit()); };
  int lead_now        = acting(setup.cfg_lead);
  int64_t rises       = 0;
  int64_t short_rises = 0;
  auto commit_step = [&](const TimingStep& step) {
    const bool rise = acting(step.lead) > lead_now;
    if (rise && slew) {
      // A late pulse shortens the next slots. The commit lands at the next boundary b(c), so
      // its reserved slot c + 1 + D is 2 + D slots ahead of the current one.
      bench.timing.step_phase(-(slot_cycles / 2 - 1));
      const uint32_t ahead = 2 + effective_delay(step.delay);
      const bool found     = bench.run_until(
          [&] {
            return bench.model.running() && bench.model.cycle_in_slot() == 0 && !bench.model.commit_pending() &&
                   bench.model.planned_length(static_cast<int>(ahead)) + 1 == uint32_t(slot_cycles);
          },
          24 * (slot_cycles + 1), "a shortened slot two slots and CFG_DELAY ahead");
      if (!found) return false;
      ++short_rises;
    }
    if (!bench.write(kRegTiming, timing_value(step.delay, step.lead)) || !bench.commit()) return false;
    if (rise) ++rises;
    lead_now = acting(step.lead);
    return true;
  };

  const TimingStep start{setup.cfg_delay, setup.cfg_lead};
  for (int round = 0; round < repeat && bench.ok(); ++round) {
    for (const TimingStep& step : steps) {
      if (!commit_step(step)) return false;
    }
    if (!bench.run_slots(hold) || !check_lead(bench, strf("after run %d of the steps", round + 1))) return false;
    if (!commit_step(start) || !bench.run_slots(hold)) return false;
  }
  Rng& rng = bench.context.error_rng;
  for (int64_t index = 0; index < churn && bench.ok(); ++index) {
    TimingStep step;
    step.delay = 1 + rng.below(7);
    step.lead  = rng.below(16);
    if (!commit_step(step)) return false;
  }
  if (churn > 0 && (!bench.run_slots(hold) || !check_lead(bench, "after the random changes"))) return false;
  if (!commit_step(start) || !bench.run_slots(hold)) return false;
  bench.on_record = nullptr;

  bench.print_figures();
  std::string spread;
  for (const auto& entry : distances) {
    spread += strf(" %lld at c + %d", static_cast<long long>(entry.second), entry.first);
  }
  printf("figure lead_rises             %lld committed, %lld aimed at a shortened slot\n",
         static_cast<long long>(rises), static_cast<long long>(short_rises));
  printf("figure reserved_data_slots    %lld:%s\n", static_cast<long long>(reservations), spread.c_str());
  printf("figure config_held_one_cycle  %llu\n", static_cast<unsigned long long>(bench.config_back_to_back));
  if (rises == 0 || reservations != rises) {
    bench.context.fail(strf("%lld CFG_LEAD rises reserved %lld data slots", static_cast<long long>(rises),
                            static_cast<long long>(reservations)));
    return false;
  }
  if (start_slot > 0 && first_rise != (start_slot & 0xFFFF)) {
    bench.context.fail(strf("the first rise took effect at b(%lld), not at the boundary of slot %lld modulo 65536",
                            static_cast<long long>(first_rise), static_cast<long long>(start_slot)));
    return false;
  }
  if (short_rises > 0 && bench.config_back_to_back == 0) {
    bench.context.fail("no configuration word was held for one cycle after a rise into a shortened slot");
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- CFG_LEAD rises meeting other operations ---------------------------------------------------

namespace {

// LAUNCH_LATE, which no top-level run may raise (section 13.1)
constexpr uint32_t kLaunchLateBit = 1u << lx::kLaunchLate;

// The latest CFG_LEAD rise as the model's records give it
struct RiseTrack {
  int64_t rises     = 0;
  uint32_t slot     = 0;  // c
  uint32_t reserved = 0;  // x0
};

// Values of the recent matchings that the tests below check against the commits
struct RecordView {
  uint32_t mc_j     = 0;
  uint32_t delay    = 0;
  uint64_t in_mask  = 0;
  uint64_t out_mask = 0;
  bool granted      = false;
};

void watch_rises(Bench& bench, RiseTrack& track, std::map<uint32_t, RecordView>* views = nullptr) {
  bench.on_record = [&track, views](const lx::MatchRecord& record) {
    if (record.reserves_slot) {
      ++track.rises;
      track.slot     = record.slot;
      track.reserved = record.reserved_slot;
    }
    if (views == nullptr) return;
    RecordView view;
    view.mc_j     = record.mc_j;
    view.delay    = record.delay;
    view.in_mask  = record.in_mask;
    view.out_mask = record.out_mask;
    for (int source : record.out_source) view.granted = view.granted || source >= 0;
    (*views)[record.slot] = view;
    while (views->size() > 64) views->erase(views->begin());
  };
}

// Commits the staged values with TIMING set to 'delay' and 'lead', which must be a rise, and
// returns once the model has merged M(c) of the boundary that takes it.
bool commit_rise(Bench& bench, RiseTrack& track, int delay, int lead) {
  const int64_t before = track.rises;
  if (!bench.write(kRegTiming, timing_value(delay, lead)) || !bench.commit()) return false;
  return bench.run_until([&] { return track.rises > before; }, 16 * (bench.params.slot_cycles + 1),
                         "the data slot reserved by the CFG_LEAD rise");
}

bool expect_reserved(Bench& bench, const RiseTrack& track, uint32_t expected, const std::string& what) {
  if (track.reserved == (expected & 0xFFFFu)) return true;
  bench.context.fail(strf("%s: the rise at b(%u) reserves data slot %u, expected %u", what.c_str(), track.slot,
                          track.reserved, expected & 0xFFFFu));
  return false;
}

// The word of x0 keeps the old lead and the word of x0 + 1 takes the new one. The scoreboard
// numbers words from data slot 1 of the run, so this holds for runs of fewer than 65536 slots.
bool check_rise_words(Bench& bench, uint32_t x0, int old_lead, int new_lead) {
  const int64_t next = int64_t(x0) + 1;
  auto checked = [&] {
    const auto& words = bench.scoreboard.word_leads();
    return !words.empty() && words.back().first >= next;
  };
  if (!bench.run_until(checked, 20 * (bench.params.slot_cycles + 1), "the words of x0 and x0 + 1")) return false;
  int found = 0;
  for (const auto& word : bench.scoreboard.word_leads()) {
    if (word.first != int64_t(x0) && word.first != next) continue;
    const int expected = word.first == next ? new_lead : old_lead;
    ++found;
    if (word.second != expected) {
      bench.context.fail(strf("the word of data slot %lld is launched %d cycles ahead, expected %d (x0 = %u)",
                              static_cast<long long>(word.first), word.second, expected, x0));
      return false;
    }
  }
  if (found != 2) {
    bench.context.fail(strf("the words of x0 = %u and x0 + 1 were not both measured", x0));
    return false;
  }
  return true;
}

// Bring-up with INT_ENABLE set, then traffic for some slots with the rises watched
bool start_watching_rises(Bench& bench, const Args& args, const Setup& setup, uint32_t irq_events,
                          int64_t hold_slots, RiseTrack& track, std::map<uint32_t, RecordView>* views = nullptr) {
  if (!bench.bring_up(setup) || !bench.write(kRegIntEnable, irq_events)) return false;
  traffic_from(bench, args);
  watch_rises(bench, track, views);
  return bench.run_slots(hold_slots);
}

bool run_to_boundary(Bench& bench, uint32_t slot, const std::string& what) {
  return bench.run_until([&] { return bench.model.slot() == (slot & 0xFFFFu) && bench.model.cycle_in_slot() == 0; },
                         24 * (bench.params.slot_cycles + 1), what);
}

std::vector<std::string> name_list(const Args& args, const std::string& key, const std::string& fallback) {
  std::vector<std::string> names;
  std::stringstream stream(args.text(key, fallback));
  for (std::string name; std::getline(stream, name, ',');) {
    if (!name.empty()) names.push_back(name);
  }
  return names;
}

}  // namespace

// A reset asserts while a CFG_LEAD rise is pending and the offsets of a few ports fall from 2·S,
// at each point of --points in turn: first, the first boundary at which the rise is pending;
// launch, the launch cycle of the word of x0; x0, the boundary b(x0); release, b(x0 + 1). In the
// x0 and release rounds a commit waits behind the rise and a staged write is held behind that
// commit, so release asserts the reset in the cycle in which the held write is due to complete.
// The first access after each reset has its access phase in T, the first cycle after the RAM
// clear, and must complete in T + 1: the held write, or else a COMMIT or a read of TIMING, which
// must return its reset value. A commit right after the reset must not wait for the old rise, and
// a rise at b(1) of the next run must reserve a data slot, because only b(0) is exempt.
bool lead_reset(Bench& bench, const Args& args) {
  const int ports        = bench.params.ports;
  const int slot_cycles  = bench.params.slot_cycles;
  const int64_t hold     = args.integer("hold-slots", 60);
  const int reset_cycles = static_cast<int>(args.integer("reset-cycles", 3));
  Setup setup            = setup_from(args);
  auto acting            = [&](int lead) { return std::min(lead, slot_cycles - 2); };
  const int old_lead     = acting(setup.cfg_lead);
  const int new_lead     = acting(static_cast<int>(args.integer("rise", slot_cycles - 2)));
  const uint32_t delay   = effective_delay(setup.cfg_delay);
  const std::vector<std::string> points = name_list(args, "points", "first,launch,x0,release");
  if (new_lead <= old_lead) {
    bench.context.fail("--rise must act above --lead");
    return false;
  }
  RiseTrack track;
  if (!start_watching_rises(bench, args, setup, kLaunchLateBit, hold, track)) return false;

  const std::vector<int> offset_ports = {0, 1, ports / 2, ports - 1};
  for (const std::string& point : points) {
    // Offsets of a few ports at 2·S, falling one OFFSET_STEP per slot from the rise on
    for (int port : offset_ports) bench.write(uint16_t(kRegOffsetBase + 4 * port), 2 * slot_cycles);
    if (!bench.commit() || !bench.run_slots(3)) return false;
    for (int port : offset_ports) bench.write(uint16_t(kRegOffsetBase + 4 * port), 0);
    if (!commit_rise(bench, track, setup.cfg_delay, new_lead)) return false;
    const uint32_t rise_slot = track.slot;
    const uint32_t x0        = track.reserved;
    if (!expect_reserved(bench, track, rise_slot + 1 + delay, "before the reset at " + point)) return false;

    // A commit behind the rise, and a staged write held behind that commit
    const bool behind = point == "x0" || point == "release";
    uint64_t held_done = 0;
    if (behind) {
      if (!bench.write(kRegMcCtrl, mc_ctrl_value(1, setup.weight_a, setup.weight_f, setup.mc_slots)) ||
          !bench.commit()) {
        return false;
      }
      ApbTransfer held;
      held.write = true;
      held.addr  = kRegTiming;
      held.wdata = timing_value(setup.cfg_delay, setup.cfg_lead);
      held_done  = bench.apb.completed_count() + 1;
      bench.apb.issue(held);
    }

    // Reset point
    uint32_t at_slot  = rise_slot + 1;
    uint32_t at_cycle = 0;
    bool from_end     = false;
    if (point == "launch" && old_lead > 0) {
      at_slot  = x0 - 1;
      at_cycle = static_cast<uint32_t>(old_lead);
      from_end = true;
    } else if (point == "launch" || point == "x0") {
      at_slot = x0;
    } else if (point == "release") {
      at_slot = x0 + 1;
    } else if (point != "first") {
      bench.context.fail("unknown reset point '" + point + "'");
      return false;
    }
    const bool reached = bench.run_until(
        [&] {
          const uint32_t cycle = bench.model.cycle_in_slot();
          return bench.model.slot() == (at_slot & 0xFFFFu) &&
                 (from_end ? cycle + at_cycle == bench.model.slot_length() : cycle == at_cycle);
        },
        24 * (slot_cycles + 1), "the reset point " + point);
    if (!reached) return false;
    if (!bench.model.lead_rise_pending() && (point == "first" || point == "launch")) {
      bench.context.fail("no CFG_LEAD rise is pending at the reset point " + point);
      return false;
    }
    if (behind && (bench.apb.completed_count() >= held_done || (point == "x0" && !bench.model.commit_pending()))) {
      bench.context.fail("the commit behind the rise took effect before the reset point " + point);
      return false;
    }
    printf("figure reset_in_rise          %-8s rise at b(%u), x0 = %u, reset in slot %u cycle %u\n", point.c_str(),
           rise_slot, x0, bench.model.slot(), bench.model.cycle_in_slot());

    // First access after the reset, its access phase in T
    const int64_t clear_cycles = 2 + 2 * ports;
    if (behind) {
      bench.assert_reset(reset_cycles);
      const int64_t clear_end = bench.context.cycle + clear_cycles;
      if (!bench.run_until([&] { return bench.apb.completed_count() >= held_done; }, clear_cycles + 16,
                           "the held write after the reset")) {
        return false;
      }
      if (bench.last_transfer().completed != clear_end + 1) {
        bench.context.fail(strf("the write held behind the commit completed in T + %lld, expected T + 1",
                                static_cast<long long>(bench.last_transfer().completed - clear_end)));
        return false;
      }
    } else {
      ApbTransfer first;
      first.write = point == "first";
      first.addr  = first.write ? kRegCommit : kRegTiming;
      first.wdata = first.write ? 1 : 0;
      if (!reset_with_access(bench, first, reset_cycles, clear_cycles)) return false;
      if (!first.write && bench.last_transfer().rdata != timing_value(2, 0)) {
        bench.context.fail(strf("TIMING reads %08x in T + 1, expected its reset value %08x",
                                bench.last_transfer().rdata, timing_value(2, 0)));
        return false;
      }
    }

    // Nothing of the old rise survives: a commit lands at the first boundary of the stopped block
    if (!bench.commit() || !bench.run_cycles(slot_cycles + 2)) return false;
    const uint32_t status = bench.read(kRegStatus);
    if (status & kStatusCommitPending) {
      bench.context.fail(strf("STATUS reads %08x a slot after a commit following the reset at %s", status,
                              point.c_str()));
      return false;
    }

    // A rise at b(1) of the new run reserves a data slot, because only b(0) is exempt
    if (!start_after_reset(bench, setup) || !commit_rise(bench, track, setup.cfg_delay, new_lead)) return false;
    if (track.slot != 1 || !expect_reserved(bench, track, 2 + delay, "at b(1) after the reset at " + point)) {
      if (bench.ok()) bench.context.fail(strf("the rise after the reset took effect at b(%u), not b(1)", track.slot));
      return false;
    }
    if (!check_rise_words(bench, track.reserved, old_lead, new_lead)) return false;
    if (!bench.write(kRegTiming, timing_value(setup.cfg_delay, setup.cfg_lead)) || !bench.commit()) return false;
    if (!bench.wait_live(40) || !bench.write(kRegIntEnable, kLaunchLateBit) || !bench.run_slots(hold)) return false;
  }

  // The run after the last reset takes a rise like any other
  if (!commit_rise(bench, track, setup.cfg_delay, new_lead)) return false;
  const uint32_t x0 = track.reserved;
  if (!expect_reserved(bench, track, track.slot + 1 + delay, "after the last reset")) return false;
  if (!check_rise_words(bench, x0, old_lead, new_lead)) return false;
  if (!bench.write(kRegTiming, timing_value(setup.cfg_delay, setup.cfg_lead)) || !bench.commit()) return false;
  if (!bench.run_slots(hold)) return false;
  bench.on_record = nullptr;

  bench.print_figures();
  printf("figure lead_rises             %lld, %zu of them cut by a reset\n", static_cast<long long>(track.rises),
         points.size());
  return finish(bench, args, kNeverEvents | kLaunchLateBit);
}

// Each change of --changes is committed together with a CFG_LEAD rise, and undone by a commit
// written at once, which must wait until b(x0 + 1). M(c) must own no data slot and carry the new
// values, M(x0) the marker MC_J of the commit before and M(x0 + 1) that of the undoing commit.
// The offset changes raise every LAUNCH_OFFSET of a few ports to 2·S or let them fall from there,
// one OFFSET_STEP per slot, through the pending window.
bool lead_with_changes(Bench& bench, const Args& args) {
  const int ports        = bench.params.ports;
  const int slot_cycles  = bench.params.slot_cycles;
  const uint64_t all     = bench.context.all_ports();
  const int64_t hold     = args.integer("hold-slots", 40);
  Setup setup            = setup_from(args);
  auto acting            = [&](int lead) { return std::min(lead, slot_cycles - 2); };
  const int low_lead     = acting(setup.cfg_lead);
  const int high_lead    = acting(static_cast<int>(args.integer("rise", slot_cycles - 2)));
  const uint32_t delay   = effective_delay(setup.cfg_delay);
  const std::vector<std::string> changes = name_list(
      args, "changes", "offsets_up,offsets_down,out_enable,in_enable,pause,mc_ctrl,sync_ctrl,delay_rise,delay_fall,all");
  if (high_lead <= low_lead || delay < 2 || delay > 6) {
    bench.context.fail("--rise must act above --lead, and --delay must lie from 2 to 6");
    return false;
  }
  const std::vector<int> offset_ports = {0, 1, ports / 2, ports - 1};
  const uint64_t disabled = (1ull << 1) | (1ull << (ports - 2));

  RiseTrack track;
  std::map<uint32_t, RecordView> views;
  if (!start_watching_rises(bench, args, setup, kLaunchLateBit, hold, track, &views)) return false;

  uint32_t marker = effective_j(setup.mc_j);
  bool pruning    = false;
  for (size_t round = 0; round < changes.size(); ++round) {
    const std::string& change = changes[round];
    const bool every          = change == "all";
    uint32_t rise_delay       = delay;
    uint64_t in_enable = all, out_enable = all;
    bool enable = true;
    int mc_j    = static_cast<int>(marker);

    // The change, staged beside the rise
    if (change == "offsets_up" || (every && round % 2 == 0)) {
      for (int port : offset_ports) bench.write(uint16_t(kRegOffsetBase + 4 * port), port == 1 ? 63 : 2 * slot_cycles);
    } else if (change == "offsets_down" || every) {
      for (int port : offset_ports) bench.write(uint16_t(kRegOffsetBase + 4 * port), 0);
    }
    if (change == "out_enable" || every) out_enable = all & ~disabled;
    if (change == "in_enable" || every) in_enable = all & ~disabled;
    if (change == "pause") enable = false;
    if (change == "mc_ctrl" || every) {
      mc_j = marker == 1 ? 64 : 1;
      bench.write(kRegMcCtrl, mc_ctrl_value(mc_j, 3, 12, 16));
    }
    if (change == "sync_ctrl" || every) bench.write(kRegSyncCtrl, sync_ctrl_value(3, 2, 200));
    if (change == "delay_rise" || every) rise_delay = 7;
    if (change == "delay_fall") rise_delay = 1;
    if (in_enable != all) bench.write_enables(kRegInEnableLo, in_enable);
    if (out_enable != all) bench.write_enables(kRegOutEnableLo, out_enable);
    if (!enable) bench.write(kRegCtrl, 0);
    bench.context.out_enable = out_enable;
    pruning = pruning || out_enable != all;
    if (!commit_rise(bench, track, static_cast<int>(rise_delay), high_lead)) return false;

    // x0 lies above every data slot owned before M(c), which is c + D at most
    const uint32_t rise_slot = track.slot;
    const uint32_t x0        = track.reserved;
    const uint32_t expected  = std::max(rise_slot + 1 + rise_delay, rise_slot + delay + 1);
    if (!expect_reserved(bench, track, expected, change)) return false;

    // Undone at once, with a new marker, and held until b(x0 + 1)
    const uint32_t before = marker;
    marker = marker == effective_j(setup.mc_j) ? 3 : effective_j(setup.mc_j);
    bench.write(kRegMcCtrl, mc_ctrl_value(static_cast<int>(marker), setup.weight_a, setup.weight_f, setup.mc_slots));
    if (change == "sync_ctrl" || every) {
      bench.write(kRegSyncCtrl, sync_ctrl_value(setup.sync_tolerance, setup.sync_confirm, setup.sync_loss));
    }
    if (in_enable != all) bench.write_enables(kRegInEnableLo, all);
    if (out_enable != all) bench.write_enables(kRegOutEnableLo, all);
    if (!enable) bench.write(kRegCtrl, 1);
    bench.write(kRegTiming, timing_value(setup.cfg_delay, setup.cfg_lead));
    if (!bench.commit()) return false;
    if (static_cast<int16_t>(bench.model.slot() + 1 - x0) > 0) {
      bench.context.fail(strf("%s: the undoing commit was written in slot %u, too late to wait for x0 = %u",
                              change.c_str(), bench.model.slot(), x0));
      return false;
    }
    if (!run_to_boundary(bench, x0 + 2, "the matching after x0")) return false;

    // Line cards count the copies pruned up to M(x0) once its grant messages have arrived
    if (!bench.run_cycles(2 * slot_cycles + kLaunchLatency + kGrantWords + 1)) return false;
    bench.context.out_enable = all;

    // The records of M(c), M(x0) and M(x0 + 1)
    const auto rise_view  = views.find(rise_slot);
    const auto last_view  = views.find(x0);
    const auto after_view = views.find((x0 + 1) & 0xFFFFu);
    if (rise_view == views.end() || last_view == views.end() || after_view == views.end()) {
      bench.context.fail(change + ": the records of M(c), M(x0) and M(x0 + 1) were not all seen");
      return false;
    }
    const RecordView& at_rise = rise_view->second;
    std::string wrong;
    if (at_rise.granted) wrong = "M(c) grants";
    if (at_rise.delay != rise_delay) wrong = strf("M(c) runs with D %u", at_rise.delay);
    if (at_rise.mc_j != effective_j(mc_j)) wrong = strf("M(c) runs with j %u", at_rise.mc_j);
    if ((at_rise.in_mask & ~in_enable) != 0 || (at_rise.out_mask & ~out_enable) != 0) {
      wrong = "M(c) ignores the enables";
    }
    if (!enable && (at_rise.in_mask | at_rise.out_mask) != 0) wrong = "M(c) is not paused";
    if (last_view->second.mc_j != (change == "mc_ctrl" || every ? effective_j(mc_j) : before)) {
      wrong = strf("M(x0) runs with j %u", last_view->second.mc_j);
    }
    if (after_view->second.mc_j != marker) {
      wrong = strf("M(x0 + 1) runs with j %u, expected %u", after_view->second.mc_j, marker);
    }
    if (!wrong.empty()) {
      bench.context.fail(strf("%s with a rise at b(%u), x0 = %u: %s", change.c_str(), rise_slot, x0, wrong.c_str()));
      return false;
    }
    printf("figure rise_with_change       %-12s rise at b(%u), x0 = c + %u\n", change.c_str(), rise_slot,
           (x0 - rise_slot) & 0xFFFFu);
    if (!check_rise_words(bench, x0, low_lead, high_lead) || !bench.run_slots(hold)) return false;
  }
  for (int port : offset_ports) bench.write(uint16_t(kRegOffsetBase + 4 * port), 0);
  if (!bench.commit() || !bench.run_slots(hold)) return false;
  bench.on_record = nullptr;

  bench.print_figures();
  if (track.rises != static_cast<int64_t>(changes.size())) {
    bench.context.fail(strf("%zu rises reserved %lld data slots", changes.size(), static_cast<long long>(track.rises)));
    return false;
  }
  if (pruning && bench.context.traffic.mc_rate > 0.0 && bench.context.figures.mc_copies_pruned == 0) {
    bench.context.fail("no multicast copy was pruned by the OUT_ENABLE changes");
    return false;
  }
  return finish(bench, args, kCleanEvents | kLaunchLateBit);
}

// CFG_LEAD rises under re-sync, one case of --cases per round: long and short put x0 in a slot
// slewed to S + 1 or S - 1 cycles, late and early step the sync phase as M(c) is merged so that
// the pulse that confirms the slew is seen while the rise is pending, and loss stops the timing
// card before the commit, so that SYNC_LOSS is raised while the rise is pending, and starts it
// again at another phase after x0. TOLERANCE is 0 and CONFIRM 1. INT_ENABLE holds RESYNC,
// SYNC_LOSS and LAUNCH_LATE and INT_STATUS is cleared before each round, so irq_o checks the cycle
// of the first event of each round.
bool lead_resync(Bench& bench, const Args& args) {
  const int ports       = bench.params.ports;
  const int slot_cycles = bench.params.slot_cycles;
  const int64_t hold    = args.integer("hold-slots", 40);
  const Setup setup     = slew_setup_from(args, true, 3);
  auto acting           = [&](int lead) { return std::min(lead, slot_cycles - 2); };
  const int low_lead    = acting(setup.cfg_lead);
  const int high_lead   = acting(static_cast<int>(args.integer("rise", slot_cycles - 2)));
  const uint32_t delay  = effective_delay(setup.cfg_delay);
  const int magnitude   = std::max(1, slot_cycles / 2 - 1);
  const std::vector<std::string> cases = name_list(args, "cases", "long,short,late,early,offsets,loss");
  const uint32_t irq_events = bit(lx::kResync) | bit(lx::kSyncLoss) | kLaunchLateBit;
  if (high_lead <= low_lead || delay < 2 || delay > 6) {
    bench.context.fail("--rise must act above --lead, and --delay must lie from 2 to 6");
    return false;
  }
  RiseTrack track;
  if (!start_watching_rises(bench, args, setup, irq_events, hold, track)) return false;

  const std::vector<int> offset_ports = {0, 1, ports / 2, ports - 1};
  const int offset_step = slot_cycles - 1 - kGrantWords;
  int64_t tight_falls   = 0;
  std::map<std::string, int64_t> done;
  for (const std::string& name : cases) {
    if (!wait_status(bench, kStatusSlewing, false, 64, "the slew before the round") ||
        !bench.write(kRegIntStatus, 0x1FFF)) {
      return false;
    }
    const uint32_t resyncs = bench.model.counter(lx::kResync);
    const uint32_t losses  = bench.model.counter(lx::kSyncLoss);

    // Rise, aimed or placed by the case
    if (name == "long" || name == "short") {
      const uint32_t wanted = uint32_t(name == "long" ? slot_cycles + 1 : slot_cycles - 1);
      if (!bench.write(kRegTiming, timing_value(setup.cfg_delay, high_lead))) return false;
      bench.timing.step_phase(name == "long" ? magnitude : -magnitude);
      const bool found = bench.run_until(
          [&] {
            return bench.model.running() && bench.model.cycle_in_slot() == 0 && !bench.model.commit_pending() &&
                   !bench.model.lead_rise_pending() &&
                   bench.model.planned_length(2 + static_cast<int>(delay)) == wanted;
          },
          24 * (slot_cycles + 1), "a slewed slot two slots and CFG_DELAY ahead");
      if (!found || !commit_rise(bench, track, setup.cfg_delay, high_lead)) return false;
      if (!run_to_boundary(bench, track.reserved, "b(x0)")) return false;
      if (bench.model.slot_length() != wanted) {
        bench.context.fail(strf("%s: data slot x0 = %u lasts %u cycles, the rise was aimed at a slot of %u", name.c_str(),
                                track.reserved, bench.model.slot_length(), wanted));
        return false;
      }
    } else if (name == "late" || name == "early") {
      if (!commit_rise(bench, track, setup.cfg_delay, high_lead)) return false;
      bench.timing.step_phase(name == "late" ? magnitude : -magnitude);
      if (!run_to_boundary(bench, track.reserved, "b(x0)")) return false;
      if (bench.model.counter(lx::kResync) == resyncs) {
        bench.context.fail(
            strf("%s: no slew was confirmed while the rise at b(%u) was pending", name.c_str(), track.slot));
        return false;
      }
    } else if (name == "offsets") {
      // LAUNCH_OFFSET falls from 2·S in steps of OFFSET_STEP through slots of S - 1 cycles, in which
      // two grant messages of a port follow each other without a gap
      for (int port : offset_ports) bench.write(uint16_t(kRegOffsetBase + 4 * port), 2 * slot_cycles);
      if (!bench.commit() || !bench.run_slots(2)) return false;
      for (int port : offset_ports) bench.write(uint16_t(kRegOffsetBase + 4 * port), 0);
      bench.timing.step_phase(-magnitude);
      const bool found = bench.run_until(
          [&] {
            return bench.model.running() && bench.model.cycle_in_slot() == 0 && !bench.model.commit_pending() &&
                   bench.model.planned_length(1) + 1 == uint32_t(slot_cycles);
          },
          24 * (slot_cycles + 1), "a slewed slot after the next boundary");
      if (!found || !commit_rise(bench, track, setup.cfg_delay, high_lead)) return false;
      const int full_falls = 2 * slot_cycles / offset_step;
      for (int index = 0; index + 1 < full_falls; ++index) {
        if (index > 0 && !run_to_boundary(bench, track.slot + index, "a slot of the offset fall")) return false;
        if (bench.model.slot_length() + 1 == uint32_t(slot_cycles)) ++tight_falls;
      }
      if (tight_falls == 0) {
        bench.context.fail("offsets: no slot of S - 1 cycles lay inside the offset fall");
        return false;
      }
    } else if (name == "loss") {
      bench.timing.stop();
      if (!commit_rise(bench, track, setup.cfg_delay, high_lead) || !run_to_boundary(bench, track.reserved, "b(x0)")) {
        return false;
      }
      if (bench.model.counter(lx::kSyncLoss) == losses) {
        bench.context.fail(strf("loss: sync was not lost while the rise at b(%u) was pending", track.slot));
        return false;
      }
      bench.start_sync(setup.sync_period_slots, slot_cycles / 2);
    } else {
      bench.context.fail("unknown case '" + name + "'");
      return false;
    }
    if (!expect_reserved(bench, track, track.slot + 1 + delay, name)) return false;
    ++done[name];
    printf("figure rise_in_resync         %-6s rise at b(%u), x0 = %u\n", name.c_str(), track.slot, track.reserved);

    // Back to the low lead, a fall that waits for b(x0 + 1)
    const uint32_t x0 = track.reserved;
    if (!bench.write(kRegTiming, timing_value(setup.cfg_delay, setup.cfg_lead)) || !bench.commit()) return false;
    if (!check_rise_words(bench, x0, low_lead, high_lead) || !bench.run_slots(hold)) return false;
  }
  if (!wait_status(bench, kStatusSlewing, false, 64, "the last slew") || !bench.run_slots(hold)) return false;
  bench.on_record = nullptr;

  bench.print_figures();
  printf("figure resync_events          %u\n", bench.read_counter(lx::kResync));
  printf("figure sync_loss_events       %u\n", bench.read_counter(lx::kSyncLoss));
  printf("figure offset_falls_in_slew   %lld slots of S - 1 cycles\n", static_cast<long long>(tight_falls));
  if (track.rises != static_cast<int64_t>(cases.size())) {
    bench.context.fail(strf("%zu rises reserved %lld data slots", cases.size(), static_cast<long long>(track.rises)));
    return false;
  }
  if (!check_latency(bench, false)) return false;
  return finish(bench, args, kCleanEvents | kLaunchLateBit);
}

// ---- Directed spots of the specification ---------------------------------------------------------

namespace {

// Grant messages of chosen ports as the DUT sends them, by slot, and the boundaries that they give.
// No test of this group slews the timebase, so a boundary not yet seen is S cycles per slot on from
// the latest one.
class GrantLog {
 public:
  GrantLog(Bench& bench, std::initializer_list<int> ports) : bench_(bench) {
    for (int port : ports) watch(port);
  }
  ~GrantLog() {
    for (auto& entry : messages_) bench_.cards[entry.first].on_message = nullptr;
  }
  GrantLog(const GrantLog&) = delete;
  GrantLog& operator=(const GrantLog&) = delete;

  void watch(int port) {
    messages_[port];
    bench_.cards[port].on_message = [this, port](const GrantMessage& message) {
      if (!message.crc_good) return;
      const int64_t now  = bench_.slot();
      const int64_t slot = now - ((now - message.slot_tag) & 0xFF);
      messages_[port][slot]  = message;
      boundaries_[slot + 1] = message.start_cycle - kLaunchLatency - message.offset;
    };
  }

  // A reset numbers the slots anew
  void clear() {
    for (auto& entry : messages_) entry.second.clear();
    boundaries_.clear();
  }

  const GrantMessage* find(int port, int64_t slot) const {
    auto messages = messages_.find(port);
    if (messages == messages_.end()) return nullptr;
    auto found = messages->second.find(slot);
    return found == messages->second.end() ? nullptr : &found->second;
  }
  const std::map<int64_t, GrantMessage>& messages(int port) const { return messages_.at(port); }

  bool wait(int port, int64_t slot, const std::string& what) {
    return bench_.run_until([&] { return find(port, slot) != nullptr; },
                            (slot - bench_.slot() + 8) * (bench_.params.slot_cycles + 1), what);
  }

  int64_t boundary(int64_t slot) const {
    if (boundaries_.empty()) return -1;
    auto found = boundaries_.find(slot);
    if (found != boundaries_.end()) return found->second;
    const auto& latest = *boundaries_.rbegin();
    return latest.second + (slot - latest.first) * bench_.params.slot_cycles;
  }
  bool seen_boundary(int64_t slot) const { return boundaries_.count(slot) != 0; }

  // Slot whose boundary is the first at or after 'cycle'
  int64_t slot_from(int64_t cycle) const {
    if (boundaries_.empty()) return -1;
    int64_t slot = boundaries_.begin()->first;
    while (boundary(slot) < cycle) ++slot;
    return slot;
  }

 private:
  Bench& bench_;
  std::map<int, std::map<int64_t, GrantMessage>> messages_;
  std::map<int64_t, int64_t> boundaries_;
};

// Data slot of the matching that a grant message belongs to
int64_t data_slot_of(int64_t slot, const GrantMessage& message) {
  return slot + 1 + ((message.data_tag - message.slot_tag - 1) & 0xFF);
}

uint64_t output_bit(int output) { return 1ull << output; }

std::string matching_name(int64_t slot) {
  return slot < 0 ? std::string("none") : strf("M(%lld)", static_cast<long long>(slot));
}

// irq_o of each cycle that a timed access runs through
using IrqTrace = std::map<int64_t, bool>;

void step_traced(Bench& bench, IrqTrace* trace) {
  const int64_t cycle = bench.context.cycle;
  bench.run_cycles(1);
  if (trace != nullptr) (*trace)[cycle] = bench.irq;
}

// Places one APB transfer so that a write completes in 'cycle' or a read returns the contents of
// 'cycle', its wait state. A transfer that does not complete in its cycle fails the test.
bool access_at(Bench& bench, const ApbTransfer& transfer, int64_t cycle, ApbTransfer& done,
               IrqTrace* trace = nullptr) {
  const int64_t setup = cycle - 1;
  if (!bench.apb.idle() || bench.context.cycle > setup) {
    bench.context.fail(strf("an APB transfer of 0x%03x cannot be placed in cycle %lld", transfer.addr,
                            static_cast<long long>(cycle)));
    return false;
  }
  while (bench.ok() && bench.context.cycle < setup) step_traced(bench, trace);
  const uint64_t handle = bench.apb.issue(transfer);
  while (bench.ok() && bench.apb.completed_count() <= handle && bench.context.cycle < setup + 8) {
    step_traced(bench, trace);
  }
  if (!bench.ok()) return false;
  done = bench.last_transfer();
  const int64_t expected = transfer.write ? cycle : cycle + 1;
  if (bench.apb.completed_count() <= handle || done.completed != expected) {
    bench.context.fail(strf("APB %s of 0x%03x completed in cycle %lld, placed to complete in %lld",
                            transfer.write ? "write" : "read", transfer.addr, static_cast<long long>(done.completed),
                            static_cast<long long>(expected)));
    return false;
  }
  return true;
}

ApbTransfer transfer_of(bool write, uint16_t addr, uint32_t data = 0) {
  ApbTransfer transfer;
  transfer.write = write;
  transfer.addr  = addr;
  transfer.wdata = data;
  return transfer;
}

// Unicast grants of one VOQ in M(first) to M(last), from the DUT's grant messages of its input
bool count_grants(Bench& bench, GrantLog& log, int input, int output, int cls, int64_t first, int64_t last,
                  int& count, int64_t& earliest) {
  if (!log.wait(input, last, strf("the grant message of M(%lld)", static_cast<long long>(last)))) return false;
  count    = 0;
  earliest = -1;
  for (int64_t slot = first; slot <= last; ++slot) {
    const GrantMessage* message = log.find(input, slot);
    if (message == nullptr) {
      bench.context.fail(strf("input %d has no grant message of M(%lld)", input, static_cast<long long>(slot)));
      return false;
    }
    if (message->uc_valid && message->uc_port == output && message->uc_class == cls) {
      ++count;
      if (earliest < 0) earliest = slot;
    }
  }
  return true;
}

// Slot of the next unicast grant of one VOQ from 'from' on
bool next_grant(Bench& bench, GrantLog& log, int input, int output, int cls, int64_t from, int64_t& slot) {
  slot = -1;
  auto found = [&] {
    for (auto it = log.messages(input).lower_bound(from); it != log.messages(input).end(); ++it) {
      const GrantMessage& message = it->second;
      if (message.uc_valid && message.uc_port == output && message.uc_class == cls) {
        slot = it->first;
        return true;
      }
    }
    return false;
  };
  return bench.run_until(found, 40 * (bench.params.slot_cycles + 1),
                         strf("a grant of VOQ %d->%d class %d", input, output, cls));
}

bool stage_enables(Bench& bench, uint16_t low, uint64_t mask) {
  return bench.write_enables(low, mask & bench.context.all_ports());
}

bool wait_commit(Bench& bench) {
  return wait_status(bench, kStatusCommitPending, false, 16, "the commit to take effect");
}

}  // namespace

// ---- Refresh history edge ---------------------------------------------------------------------

// Section 6.2: a refresh applied in slot m with ack tag A is used when d = (m - 1 - A) mod 256 is
// at most 16 and sets the counter to R - G, G counting the grants of M(A + 1) to M(m - 1).
// One cell is granted in M(g), then the line card holds cells whose increment is lost, so only the
// refresh tells the block of them. The refresh carries what the line card knew at A. Expected:
// d = 16 with the grant in M(A + 1) is used and counts it, d = 16 with the grant in M(A) is used
// and does not count it, d = 17 is dropped with REFRESH_DROP. A used refresh gives exactly the
// hidden cells, granted in M(m + 1) onwards, and a dropped one gives none.
bool refresh_window(Bench& bench, const Args& args) {
  const int ports   = bench.params.ports;
  const int classes = bench.params.classes;
  const int input   = 1;
  const int output  = 2;
  const int cls     = classes - 1;
  const int hidden  = static_cast<int>(args.integer("hidden-cells", 3));
  Setup setup       = setup_from(args);
  if (!bench.bring_up(setup)) return false;

  // Rotation refreshes pinned to a VOQ that never holds a cell
  LineCard& card    = bench.cards[input];
  const int voq     = output * classes + cls;
  const int spare   = ((output + 3) % ports) * classes;
  card.faults.pinned_refresh = spare;
  GrantLog log(bench, {input});
  if (!bench.run_slots(20)) return false;

  struct Case {
    int distance;
    bool oldest;  // the grant sits in M(A + 1), otherwise in M(A)
  };
  const std::vector<Case> cases = {{16, true}, {16, false}, {17, true}, {15, true}, {17, false}};
  int drops_expected = 0;
  for (const Case& item : cases) {
    // One reported cell and its grant
    const int64_t start = bench.slot();
    card.add_unicast(output, cls);
    int64_t granted = -1;
    if (!next_grant(bench, log, input, output, cls, start, granted)) return false;
    if (!bench.run_until([&] { return card.voq_cells(output, cls) == 0; }, 8 * (bench.params.slot_cycles + 1),
                         "the line card to apply the grant")) {
      return false;
    }
    for (int cell = 0; cell < hidden; ++cell) card.add_unicast_lost(output, cls);

    // Refresh of slot m - 1, applied in slot m
    const int64_t ack     = item.oldest ? granted - 1 : granted;
    const int64_t applied = ack + 1 + item.distance;
    if (card.current_slot() >= applied - 1) {
      bench.context.fail("the line card has passed the slot of the directed refresh");
      return false;
    }
    MessageOverride fields;
    fields.refresh       = voq;
    fields.refresh_count = hidden + (ack < granted ? 1 : 0);
    fields.ack_tag       = static_cast<int>(ack & 0xFF);
    card.faults.overrides[applied - 1] = fields;
    const bool used = item.distance <= kHistorySlots;
    if (!used) ++drops_expected;

    int count       = 0;
    int64_t earliest = -1;
    if (!count_grants(bench, log, input, output, cls, applied, applied + hidden + 6, count, earliest)) return false;
    printf("figure refresh_d%-2d_%-8s grant in M(%lld), refresh in slot %lld, %d grants, first %s\n",
           item.distance, item.oldest ? "oldest" : "outside", static_cast<long long>(granted),
           static_cast<long long>(applied), count, matching_name(earliest).c_str());
    const int expected = used ? hidden : 0;
    if (count != expected || (used && earliest != applied + 1)) {
      bench.context.fail(strf("refresh at d = %d with the grant in M(A%s): %d grants of the hidden cells, first %s, "
                              "expected %d from M(%lld)", item.distance, item.oldest ? " + 1" : "", count,
                              matching_name(earliest).c_str(), expected, static_cast<long long>(applied + 1)));
      return false;
    }

    // Honest refreshes heal a dropped one
    card.faults.pinned_refresh = voq;
    if (!bench.run_until([&] { return card.voq_cells(output, cls) == 0; }, 60 * (bench.params.slot_cycles + 1),
                         "the hidden cells to drain")) {
      return false;
    }
    card.faults.pinned_refresh = spare;
    if (!bench.run_slots(4)) return false;
  }

  const uint32_t drops = bench.read_counter(lx::kRefreshDrop);
  if (!bench.ok()) return false;
  printf("figure REFRESH_DROP           %u\n", drops);
  if (drops != static_cast<uint32_t>(drops_expected)) {
    bench.context.fail(strf("REFRESH_DROP counted %u, expected %d", drops, drops_expected));
    return false;
  }
  card.faults.pinned_refresh = -1;
  if (!finish(bench, args, kCleanEvents & ~bit(lx::kRefreshDrop))) return false;
  return check_healed(bench);
}

// ---- Credit history edge ----------------------------------------------------------------------

// Section 7.1: a credit report applied in slot m with free count F and tag T is used when
// d = (H - T) mod 256 is at most 15, H being the highest data slot owned by M(m), and sets the
// credit to F less the grants in data slots T + 1 to H. Every other report of the output's line
// card is 40 data slots old and dropped, so the credit only falls by grants. A report with d = 0
// and F = 1 lets exactly one cell through, into data slot g. Expected, with F = 3: d = 15 and
// T = g - 1 gives a credit of 2, d = 15 and T = g gives 3, d = 16 is dropped and leaves 0. The
// credit after M(m) is spent by M(m + 1) onwards, one grant per matching.
bool credit_window(Bench& bench, const Args& args) {
  const int classes = bench.params.classes;
  const int output  = 3;
  const int input   = 4;
  const int cls     = classes - 1;
  const int free    = static_cast<int>(args.integer("report-free", 3));
  Setup setup       = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  const int delay   = std::max(1, setup.cfg_delay);
  LineCard& egress  = bench.cards[output];
  LineCard& card    = bench.cards[input];
  GrantLog log(bench, {input});

  // No free cell, then reports that are always dropped
  egress.faults.zero_credit_until = INT64_MAX;
  if (!bench.run_slots(12)) return false;
  for (int cell = 0; cell < 8; ++cell) card.add_unicast(output, cls);
  if (!bench.run_slots(6)) return false;
  egress.faults.zero_credit_until = 0;
  egress.faults.credit_lag        = 40;
  if (!bench.run_slots(4)) return false;

  struct Case {
    int distance;
    bool oldest;  // the grant sits in data slot T + 1, otherwise in T
  };
  const std::vector<Case> cases = {{15, true}, {15, false}, {16, true}, {14, true}, {16, false}};
  for (const Case& item : cases) {
    while (card.voq_cells(output, cls) < static_cast<uint64_t>(free + 2)) card.add_unicast(output, cls);
    if (!bench.run_slots(4)) return false;

    // One credit, granted in M(m1 + 1)
    const int64_t first = egress.current_slot() + 2;
    MessageOverride one;
    one.credit_free = 1;
    one.credit_tag  = static_cast<int>((first + 2 + delay) & 0xFF);
    egress.faults.overrides[first] = one;
    const int64_t expected_grant = first + 2;
    int64_t granted = -1;
    if (!next_grant(bench, log, input, output, cls, first - 2, granted)) return false;
    if (granted != expected_grant) {
      bench.context.fail(strf("a credit of 1 after M(%lld) was granted in M(%lld), expected M(%lld)",
                              static_cast<long long>(first + 1), static_cast<long long>(granted),
                              static_cast<long long>(expected_grant)));
      return false;
    }
    const int64_t data_slot = data_slot_of(granted, *log.find(input, granted));

    // Report of slot m - 1 at distance d from H = m + 1 + D
    const int64_t tag     = item.oldest ? data_slot - 1 : data_slot;
    const int64_t highest = tag + item.distance;
    const int64_t applied = highest - 1 - delay;
    if (egress.current_slot() >= applied - 1) {
      bench.context.fail("the line card has passed the slot of the directed credit report");
      return false;
    }
    MessageOverride report;
    report.credit_free = free;
    report.credit_tag  = static_cast<int>(tag & 0xFF);
    egress.faults.overrides[applied - 1] = report;

    int between      = 0;
    int count        = 0;
    int64_t earliest = -1;
    int64_t ignored  = -1;
    if (!count_grants(bench, log, input, output, cls, granted + 1, applied, between, ignored) ||
        !count_grants(bench, log, input, output, cls, applied + 1, applied + free + 6, count, earliest)) {
      return false;
    }
    const bool used    = item.distance <= kHistorySlots - 1;
    const int expected = used ? free - (item.oldest ? 1 : 0) : 0;
    printf("figure credit_d%-2d_%-8s grant in data slot %lld, report in slot %lld, %d grants, first %s\n",
           item.distance, item.oldest ? "oldest" : "outside", static_cast<long long>(data_slot),
           static_cast<long long>(applied), count, matching_name(earliest).c_str());
    if (between != 0 || count != expected || (expected > 0 && earliest != applied + 1)) {
      bench.context.fail(strf("credit report at d = %d with the grant in data slot T%s: %d grants before M(%lld) "
                              "and %d after, first %s, expected 0 and %d from M(%lld)", item.distance,
                              item.oldest ? " + 1" : "", between, static_cast<long long>(applied + 1), count,
                              matching_name(earliest).c_str(), expected, static_cast<long long>(applied + 1)));
      return false;
    }
  }

  egress.faults.credit_lag = -1;
  const uint32_t drops = bench.read_counter(lx::kCreditDrop);
  if (!bench.ok()) return false;
  printf("figure CREDIT_DROP            %u\n", drops);
  if (!finish(bench, args, kCleanEvents & ~bit(lx::kCreditDrop))) return false;
  return check_healed(bench);
}

// ---- Multicast threshold against the effective inputs -------------------------------------------

// Section 9.2: T is the rank of the j-th effective input, and unlimited when fewer than j inputs
// are effective. Five inputs are held by IN_ENABLE while their cells reach HOL six slots apart,
// so with WEIGHT_A 15 the oldest ranks first. Ranks 0 to 4 are inputs 1 {0, 1}, 2 {1}, 3 {0},
// 6 {2} and 4 {0, 2}, of which only 1 and 6 are effective. One commit enables them and sets MC_J.
// Expected in that matching: with j of 2 or more, pure WBA, so input 1 takes outputs 0 and 1 and
// input 6 output 2. With j = 1, T is rank 0 and output 2 goes round-robin from input 2 to input 4.
// A threshold taken from the j-th valid input instead gives output 2 to input 4 at j = 2 and 3.
bool mc_threshold(Bench& bench, const Args& args) {
  const int64_t spacing = args.integer("spacing", 6);
  Setup setup           = setup_from(args);
  if (setup.weight_a * spacing <= setup.weight_f * bench.params.ports) {
    bench.context.fail("WEIGHT_A times the spacing must exceed WEIGHT_F times PORTS so that age decides every rank");
    return false;
  }
  if (!bench.bring_up(setup)) return false;

  const std::vector<std::pair<int, uint64_t>> cells = {
      {1, output_bit(0) | output_bit(1)}, {2, output_bit(1)}, {3, output_bit(0)},
      {6, output_bit(2)}, {4, output_bit(0) | output_bit(2)},
  };
  uint64_t held = 0;
  for (const auto& cell : cells) held |= 1ull << cell.first;
  GrantLog log(bench, {1, 2, 3, 4, 6});

  for (int j : list_argument(args, "j-values", "2,3,8,1,64")) {
    if (!stage_enables(bench, kRegInEnableLo, ~held) || !bench.commit() || !wait_commit(bench)) return false;
    for (const auto& cell : cells) {
      bench.cards[cell.first].add_multicast(cell.second, 0);
      if (!bench.run_slots(spacing)) return false;
    }
    if (!bench.run_slots(2)) return false;

    // One commit releases the inputs at MC_J = j
    if (!bench.write(kRegMcCtrl, mc_ctrl_value(j, setup.weight_a, setup.weight_f, setup.mc_slots)) ||
        !stage_enables(bench, kRegInEnableLo, ~0ull) || !bench.commit()) {
      return false;
    }
    const int64_t committed = bench.last_transfer().completed;
    if (!wait_commit(bench) || !bench.run_slots(4)) return false;
    const int64_t first = log.slot_from(committed + 2);
    if (!log.wait(4, first, "the grant messages of the released matching")) return false;

    std::map<int, uint64_t> expected = {{1, output_bit(0) | output_bit(1)}};
    expected[j >= 2 ? 6 : 4] = output_bit(2);
    std::string seen;
    bool match = true;
    for (const auto& cell : cells) {
      const GrantMessage* before  = log.find(cell.first, first - 1);
      const GrantMessage* message = log.find(cell.first, first);
      if (before == nullptr || message == nullptr) {
        bench.context.fail(strf("input %d has no grant message of M(%lld) or M(%lld)", cell.first,
                                static_cast<long long>(first - 1), static_cast<long long>(first)));
        return false;
      }
      if (!before->mc_hol || before->mc_served != 0 || !message->mc_hol) {
        bench.context.fail(strf("input %d: its cell is not HOL and held in M(%lld) and HOL in M(%lld)", cell.first,
                                static_cast<long long>(first - 1), static_cast<long long>(first)));
        return false;
      }
      const uint64_t want = expected.count(cell.first) ? expected[cell.first] : 0;
      match = match && message->mc_served == want;
      seen += strf(" %d:%llx", cell.first, static_cast<unsigned long long>(message->mc_served));
    }
    printf("figure mc_threshold_j%-2d       M(%lld) served%s\n", j, static_cast<long long>(first), seen.c_str());
    if (!match) {
      bench.context.fail(strf("MC_J %d: M(%lld) serves%s (input:outputs), expected input 1 outputs 0 and 1 and input "
                              "%d output 2", j, static_cast<long long>(first), seen.c_str(), j >= 2 ? 6 : 4));
      return false;
    }
    if (!bench.run_until(
            [&] {
              for (const auto& cell : cells) {
                if (bench.cards[cell.first].multicast_cells() != 0) return false;
              }
              return true;
            },
            40 * (bench.params.slot_cycles + 1), "the held cells to drain")) {
      return false;
    }
  }
  if (!bench.write(kRegMcCtrl, mc_ctrl_value(setup.mc_j, setup.weight_a, setup.weight_f, setup.mc_slots)) ||
      !bench.commit()) {
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

// ---- Pruning by OUT_ENABLE under a held HOL cell ----------------------------------------------

// Section 8.2: the residue left after M(m) is residue & ~served & OUT_ENABLE, with OUT_ENABLE
// latched at b(m). Input 1 holds cell X {2, 3} at HOL, served on output 2 and waiting on output 3,
// which has no credit, with cell Y {3} queued behind it. Output 3 is disabled by a commit that
// takes effect at b(e) and enabled again by the next one, at b(e2). Expected: M(e - 1) shows X
// with residue {3}, M(e) retires X with nothing served, and in M(e + 1) Y keeps residue {3} when
// e2 = e + 1 and is retired by pruning when e2 > e + 1. Y is served once output 3 has credit.
bool mc_prune(Bench& bench, const Args& args) {
  const int input   = 1;
  const int served  = 2;
  const int waiting = 3;
  Setup setup       = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  LineCard& card   = bench.cards[input];
  LineCard& egress = bench.cards[waiting];
  const uint64_t all = bench.context.all_ports();
  GrantLog log(bench, {input});

  for (int late : list_argument(args, "late-slots", "0,2,0,1")) {
    egress.faults.zero_credit_until = INT64_MAX;
    if (!bench.run_slots(10)) return false;
    const int64_t start = bench.slot();
    card.add_multicast(output_bit(served) | output_bit(waiting), 0);
    card.add_multicast(output_bit(waiting), 0);
    uint8_t held_seq = 0;
    auto held = [&] {
      auto& messages = log.messages(input);
      if (messages.empty() || messages.rbegin()->first < start) return false;
      const GrantMessage& message = messages.rbegin()->second;
      held_seq = message.mc_hol_seq;
      return message.mc_hol && message.mc_residue == output_bit(waiting) &&
             ((message.mc_expected_seq - message.mc_hol_seq) & 15) == 2;
    };
    if (!bench.run_until(held, 20 * (bench.params.slot_cycles + 1), "the HOL cell to wait on its output")) {
      return false;
    }

    // Disable, then enable after 'late' slots
    bench.context.out_enable = all & ~output_bit(waiting);
    if (!stage_enables(bench, kRegOutEnableLo, all & ~output_bit(waiting)) || !bench.commit()) return false;
    const int64_t disabled = bench.last_transfer().completed;
    if (!bench.run_slots(late) || !stage_enables(bench, kRegOutEnableLo, all) || !bench.commit()) return false;
    const int64_t enabled = bench.last_transfer().completed;
    if (!wait_commit(bench) || !bench.run_slots(2)) return false;
    const int64_t first  = log.slot_from(disabled + 2);
    const int64_t second = log.slot_from(enabled + 2);
    if (!log.wait(input, first + 1, "the grant messages after the commits")) return false;
    bench.context.out_enable = all;

    const GrantMessage* before = log.find(input, first - 1);
    const GrantMessage* pruned = log.find(input, first);
    const GrantMessage* next   = log.find(input, first + 1);
    if (before == nullptr || pruned == nullptr || next == nullptr) {
      bench.context.fail("input 1 is missing a grant message around the commit");
      return false;
    }
    const bool kept = second == first + 1;
    printf("figure mc_prune_late_%d        disabled at b(%lld), enabled at b(%lld): retire %d, %d, %d residue %llx\n",
           late, static_cast<long long>(first), static_cast<long long>(second), before->mc_retire, pruned->mc_retire,
           next->mc_retire, static_cast<unsigned long long>(next->mc_residue));
    const uint8_t next_seq = static_cast<uint8_t>((held_seq + 1) & 15);
    bool good = before->mc_hol && before->mc_hol_seq == held_seq && before->mc_residue == output_bit(waiting) &&
                !before->mc_retire;
    good = good && pruned->mc_hol && pruned->mc_hol_seq == held_seq && pruned->mc_served == 0 &&
           pruned->mc_residue == 0 && pruned->mc_retire;
    good = good && next->mc_hol && next->mc_hol_seq == next_seq && next->mc_served == 0 &&
           next->mc_residue == (kept ? output_bit(waiting) : 0) && next->mc_retire == !kept;
    if (!good) {
      bench.context.fail(strf("output %d disabled for M(%lld) to M(%lld): M(%lld) cell %u residue %llx retire %d, "
                              "M(%lld) cell %u residue %llx retire %d, M(%lld) cell %u residue %llx retire %d; "
                              "expected cell %u pruned and retired in M(%lld) and cell %u %s in M(%lld)",
                              waiting, static_cast<long long>(first), static_cast<long long>(second - 1),
                              static_cast<long long>(first - 1), before->mc_hol_seq,
                              static_cast<unsigned long long>(before->mc_residue), before->mc_retire,
                              static_cast<long long>(first), pruned->mc_hol_seq,
                              static_cast<unsigned long long>(pruned->mc_residue), pruned->mc_retire,
                              static_cast<long long>(first + 1), next->mc_hol_seq,
                              static_cast<unsigned long long>(next->mc_residue), next->mc_retire, held_seq,
                              static_cast<long long>(first), next_seq, kept ? "kept" : "pruned",
                              static_cast<long long>(first + 1)));
      return false;
    }

    // Credit back, Y served when kept
    egress.faults.zero_credit_until = 0;
    if (!bench.run_until([&] { return card.multicast_cells() == 0; }, 40 * (bench.params.slot_cycles + 1),
                         "the queued cell to drain")) {
      return false;
    }
    if (!bench.run_slots(8)) return false;
  }
  egress.faults.zero_credit_until = 0;
  return finish(bench, args, kCleanEvents);
}

// ---- Cycle of VOQ_CLAMP -------------------------------------------------------------------------

// Section 15.1: VOQ_CLAMP of input i is raised in E = b(m) + 2 + 2k + (i mod 2), k being the last
// operation of slot m on the clamped pair, and section 15.2 makes it seen in the counter and
// INT_STATUS from E + 3 and on irq_o from E + 4. Clamps are made by a refresh below zero (k = 3),
// and by increment 0 or 1 (k = 1 or 2) onto a counter refreshed to 4095 while its output has no
// credit. Each clamp is read back twice, with the read's wait state in E + 2, which must return 0,
// and in E + 3, which must return 1, and irq_o must be low in E + 3 and high in E + 4. In speedup
// mode the sub-slot 1 grant to another output than sub-slot 0's is operation k = 4: an input
// holds one class-3 cell for output 5 and one class-0 cell for output 6, so that M(g) grants the
// first in sub-slot 0 and the second in sub-slot 1, and a refresh of no cell applied in slot g
// leaves the second grant to clamp in slot g + 1.
bool voq_clamp_cycle(Bench& bench, const Args& args) {
  const int ports   = bench.params.ports;
  const int classes = bench.params.classes;
  const int output  = 5;
  const int other   = 6;
  const int cls     = classes - 1;
  Setup setup       = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  bench.readback_every = 0;
  const int spare = (7 % ports) * classes;
  const int voq   = output * classes + cls;
  for (int input : {1, 2}) bench.cards[input].faults.pinned_refresh = spare;
  LineCard& egress = bench.cards[output];
  GrantLog log(bench, {1, 2});
  if (!bench.write(kRegIntEnable, bit(lx::kVoqClamp)) || !bench.run_slots(8)) return false;

  struct Case {
    int input;
    int operation;  // k
  };
  std::vector<Case> cases = {{1, 3}, {2, 3}, {1, 1}, {2, 1}, {1, 2}, {2, 2}};
  if (bench.context.speedup) cases.insert(cases.end(), {{1, 4}, {2, 4}});
  for (const Case& item : cases) {
    for (int offset : {2, 3}) {
      LineCard& card = bench.cards[item.input];
      if (!bench.write(kRegIntStatus, kAllEvents) || !bench.clear_counter(lx::kVoqClamp)) return false;

      int64_t applied = -1;
      int clamped     = voq;
      if (item.operation == 4) {
        // Cells reported by the next message, s, and matched in M(s + 2)
        clamped              = other * classes;
        const int64_t report = card.current_slot() + 1;
        card.add_unicast(output, cls);
        card.add_unicast(other, 0);
        MessageOverride fields;
        fields.refresh       = clamped;
        fields.refresh_count = 0;
        fields.ack_tag       = static_cast<int>((report + 1) & 0xFF);
        card.faults.overrides[report + 1] = fields;
        applied = report + 3;
      } else if (item.operation == 3) {
        // A refresh of no cell against an ack tag before the grant of the VOQ's only cell
        const int64_t start = bench.slot();
        card.add_unicast(output, cls);
        int64_t granted = -1;
        if (!next_grant(bench, log, item.input, output, cls, start, granted)) return false;
        const int64_t request = std::max(card.current_slot(), granted) + 2;
        MessageOverride fields;
        fields.refresh       = voq;
        fields.refresh_count = 0;
        fields.ack_tag       = static_cast<int>((granted - 1) & 0xFF);
        card.faults.overrides[request] = fields;
        applied = request + 1;
      } else {
        // Counter at 4095 with no credit, then one cell in the next message
        egress.faults.zero_credit_until = INT64_MAX;
        if (!bench.run_slots(8)) return false;
        const int64_t request = card.current_slot() + 2;
        MessageOverride fields;
        fields.refresh       = voq;
        fields.refresh_count = 4095;
        card.faults.overrides[request] = fields;
        if (!bench.run_until([&] { return card.current_slot() >= request; }, 4 * (bench.params.slot_cycles + 1),
                             "the message of the refresh to 4095")) {
          return false;
        }
        if (item.operation == 2) card.add_unicast(other, cls);
        card.add_unicast(output, cls);
        applied = request + 2;
      }

      // Read placed against the predicted boundary
      const int64_t boundary = log.boundary(applied);
      const int64_t event    = boundary + 2 + 2 * item.operation + (item.input % 2);
      IrqTrace trace;
      ApbTransfer done;
      if (!access_at(bench, transfer_of(false, uint16_t(kRegCounterBase + 4 * lx::kVoqClamp)), event + offset, done,
                     &trace)) {
        return false;
      }
      while (bench.ok() && bench.context.cycle <= event + 4) step_traced(bench, &trace);
      if (!log.wait(item.input, applied, "the grant message of the clamp's slot")) return false;
      const GrantMessage* both = log.find(item.input, applied - 1);
      if (item.operation == 4 && (both == nullptr || !both->uc_valid || both->uc_port != output ||
                                  !both->uc_second_valid || both->uc_second_port != other)) {
        bench.context.fail(strf("M(%lld) does not grant input %d output %d in sub-slot 0 and output %d in sub-slot 1",
                                static_cast<long long>(applied - 1), item.input, output, other));
        return false;
      }
      if (!log.seen_boundary(applied) || log.boundary(applied) != boundary) {
        bench.context.fail(strf("b(%lld) was predicted in cycle %lld and seen in %lld", static_cast<long long>(applied),
                                static_cast<long long>(boundary), static_cast<long long>(log.boundary(applied))));
        return false;
      }
      const uint32_t status = bench.read(kRegIntStatus);
      const uint32_t count  = bench.read_counter(lx::kVoqClamp);
      if (!bench.ok()) return false;
      const uint32_t expected = offset >= 3 ? 1 : 0;
      printf("figure voq_clamp_k%d_input%d_%d  E = b(%lld) + %lld, read %u, irq %d %d, counter %u\n", item.operation,
             item.input, offset, static_cast<long long>(applied), static_cast<long long>(event - boundary), done.rdata,
             trace[event + 3], trace[event + 4], count);
      if (done.rdata != expected || trace[event + 3] || !trace[event + 4] || count != 1 ||
          !(status & bit(lx::kVoqClamp))) {
        bench.context.fail(strf("VOQ_CLAMP of input %d, k = %d, in E = b(%lld) + %lld: read with its wait state in "
                                "E + %d returned %u (expected %u), irq_o %d in E + 3 and %d in E + 4 (expected 0 and "
                                "1), counter %u and INT_STATUS %08x after (expected 1 and the bit set)",
                                item.input, item.operation, static_cast<long long>(applied),
                                static_cast<long long>(event - boundary), offset, done.rdata, expected,
                                trace[event + 3], trace[event + 4], count, status));
        return false;
      }

      // Honest refreshes heal the counter, then the output takes the cells
      card.faults.pinned_refresh = clamped;
      if (!bench.run_slots(4)) return false;
      egress.faults.zero_credit_until = 0;
      if (!bench.run_until([&] { return card.unicast_cells() == 0; }, 40 * (bench.params.slot_cycles + 1),
                           "the clamped VOQ to drain")) {
        return false;
      }
      card.faults.pinned_refresh = spare;
      if (!bench.run_slots(8)) return false;
    }
  }
  for (int input : {1, 2}) bench.cards[input].faults.pinned_refresh = -1;
  bench.readback_every = 16;
  if (!bench.write(kRegIntEnable, 0) || !bench.write(kRegIntStatus, kAllEvents)) return false;
  if (!bench.clear_counter(lx::kVoqClamp)) return false;
  if (!finish(bench, args, kCleanEvents)) return false;
  return check_healed(bench);
}

// ---- An event against the write that clears it -------------------------------------------------

// Section 15.2: a count first seen in W + 1 meets the write that completes in W. It is lost when
// the write clears its counter, and it sets its INT_STATUS bit whatever a W1C write of that bit
// does. A message with a bad CRC raises CRC_ERROR in E = t + 2 (section 15.1), t being the cycle of
// its last word. The clear is placed to complete in W = E + delta. Expected: the counter keeps the
// count for delta 0 and 1 and loses it from delta 2 on, and the INT_STATUS bit stays set up to
// delta 2 and is cleared from delta 3 on. The register not written keeps the count.
bool clear_meets_event(Bench& bench, const Args& args) {
  const int port = 1;
  Setup setup    = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  bench.readback_every = 0;
  PcsLink& link = bench.links[port];
  if (!bench.run_slots(8)) return false;

  const uint16_t counter = uint16_t(kRegCounterBase + 4 * lx::kCrcError);
  for (bool status_write : {false, true}) {
    for (int delta : list_argument(args, "deltas", "0,1,2,3,4")) {
      if (!bench.write(kRegIntStatus, kAllEvents) || !bench.clear_counter(lx::kCrcError) || !bench.run_slots(3)) {
        return false;
      }

      // Cycle in which the corrupted message starts on the link
      const uint64_t before = link.corrupted;
      link.force_crc_error  = true;
      int64_t start = -1;
      for (int64_t cycle = 0; cycle < 4 * (bench.params.slot_cycles + 1) && start < 0 && bench.ok(); ++cycle) {
        const int64_t now = bench.context.cycle;
        bench.run_cycles(1);
        if (link.corrupted != before) start = now;
      }
      if (start < 0) {
        if (bench.ok()) bench.context.fail("no message with a bad CRC was sent");
        return false;
      }
      const int64_t event = start + kRequestWords - 1 + 2;

      ApbTransfer done;
      const ApbTransfer clear = status_write ? transfer_of(true, kRegIntStatus, bit(lx::kCrcError))
                                             : transfer_of(true, counter, 0);
      if (!access_at(bench, clear, event + delta, done) || !bench.run_slots(2)) return false;
      const uint32_t count  = bench.read_counter(lx::kCrcError);
      const uint32_t status = bench.read(kRegIntStatus) & bit(lx::kCrcError) ? 1 : 0;
      if (!bench.ok()) return false;
      const uint32_t count_expected  = status_write || delta <= 1 ? 1 : 0;
      const uint32_t status_expected = !status_write || delta <= 2 ? 1 : 0;
      const std::string label = strf("clear_%s_w_e%+d", status_write ? "status" : "counter", delta);
      printf("figure %-22s counter %u, INT_STATUS bit %u\n", label.c_str(), count, status);
      if (count != count_expected || status != status_expected) {
        bench.context.fail(strf("%s write completing in E + %d: CRC_ERROR counter %u and INT_STATUS bit %u, "
                                "expected %u and %u", status_write ? "INT_STATUS" : "counter", delta, count, status,
                                count_expected, status_expected));
        return false;
      }
    }
  }
  bench.readback_every = 16;
  if (!bench.write(kRegIntStatus, kAllEvents) || !bench.clear_counter(lx::kCrcError) ||
      !bench.clear_counter(lx::kSeqGap)) {
    return false;
  }
  if (!finish(bench, args, kCleanEvents)) return false;
  return check_healed(bench);
}

// ---- Reset with a full multicast queue, and the restart -----------------------------------------

// Sections 5.7 and 8.1: the block is reset while input 1 holds MC_QUEUE_DEPTH = 4 cells, numbered
// 3 to 6, behind a HOL cell that waits on an output without credit, and its line card holds two
// more. A fifth announce to the full queue is dropped before the reset. After it, the restart
// message applied in slot s empties the queue and sets E to 0 before its own announce. Expected:
// M(s) still shows restart with no HOL cell and E of 0 or 1, M(s + 1) is live, the first HOL cell
// is number 0, E runs 4 ahead of it and no further, a fifth announce is dropped again, and once
// the output has credit the six cells retire one by one with numbers 0 to 5.
bool restart_full_queue(Bench& bench, const Args& args) {
  const int input  = 1;
  const int output = 3;
  const int cells  = kMcQueueDepth + 2;
  Setup setup      = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  LineCard& card   = bench.cards[input];
  LineCard& egress = bench.cards[output];
  GrantLog log(bench, {input});

  auto queue_depth = [&](const GrantMessage& message) { return (message.mc_expected_seq - message.mc_hol_seq) & 15; };
  auto full_queue = [&](int64_t after) {
    return [&, after] {
      const auto& messages = log.messages(input);
      if (messages.empty() || messages.rbegin()->first < after) return false;
      const GrantMessage& message = messages.rbegin()->second;
      return !message.restart && message.mc_hol && queue_depth(message) == kMcQueueDepth;
    };
  };
  auto extra_announce = [&](const std::string& when) {
    const uint32_t before = bench.read_counter(lx::kAnnounceDrop);
    const int64_t slot    = card.current_slot() + 2;
    card.faults.extra_announce_slot = slot;
    if (!bench.run_slots(6)) return false;
    const uint32_t drops = bench.read_counter(lx::kAnnounceDrop) - before;
    const GrantMessage& last = log.messages(input).rbegin()->second;
    if (!bench.ok()) return false;
    if (drops != 1 || queue_depth(last) != kMcQueueDepth) {
      bench.context.fail(strf("a fifth announce %s counted ANNOUNCE_DROP %u times and left %d cells, expected once "
                              "and 4", when.c_str(), drops, queue_depth(last)));
      return false;
    }
    return true;
  };

  // Numbers moved past 0, then a full queue behind a HOL cell that waits
  for (int cell = 0; cell < 3; ++cell) card.add_multicast(output_bit(output - 1), 0);
  if (!bench.run_until([&] { return card.multicast_cells() == 0; }, 20 * (bench.params.slot_cycles + 1),
                       "the first cells to retire")) {
    return false;
  }
  egress.faults.zero_credit_until = INT64_MAX;
  if (!bench.run_slots(8)) return false;
  for (int cell = 0; cell < cells; ++cell) card.add_multicast(output_bit(output), cell % bench.params.classes);
  if (!bench.run_until(full_queue(bench.slot()), 20 * (bench.params.slot_cycles + 1), "a full multicast queue") ||
      !extra_announce("before the reset")) {
    return false;
  }

  // Reset and restart
  log.clear();
  bench.assert_reset(static_cast<int>(args.integer("reset-cycles", 5)));
  if (!restart(bench, setup)) return false;
  if (!bench.run_until(full_queue(0), 30 * (bench.params.slot_cycles + 1), "the queue to fill after the restart")) {
    return false;
  }

  int64_t restarted = -1;
  int64_t first_hol = -1;
  for (const auto& entry : log.messages(input)) {
    if (entry.second.restart) restarted = entry.first;
    if (!entry.second.restart && entry.second.mc_hol && first_hol < 0) first_hol = entry.first;
  }
  const GrantMessage* last_restart = log.find(input, restarted);
  const GrantMessage* first_live   = log.find(input, restarted + 1);
  const GrantMessage* hol          = log.find(input, first_hol);
  if (last_restart == nullptr || first_live == nullptr || hol == nullptr) {
    bench.context.fail("input 1 has no grant message with restart, none after it or no HOL cell");
    return false;
  }
  printf("figure restart_m%-3lld           E %u, live in M(%lld), first HOL cell %u in M(%lld)\n",
         static_cast<long long>(restarted), last_restart->mc_expected_seq, static_cast<long long>(restarted + 1),
         hol->mc_hol_seq, static_cast<long long>(first_hol));
  if (last_restart->mc_hol || last_restart->mc_expected_seq > 1 || first_live->restart || hol->mc_hol_seq != 0) {
    bench.context.fail(strf("restart in slot %lld: M(s) shows hol %d and E %u, expected 0 and 0 or 1, M(s + 1) "
                            "restart %d, expected 0, and the first HOL cell is %u, expected 0",
                            static_cast<long long>(restarted), last_restart->mc_hol, last_restart->mc_expected_seq,
                            first_live->restart, hol->mc_hol_seq));
    return false;
  }
  for (const auto& entry : log.messages(input)) {
    if (entry.second.mc_hol && queue_depth(entry.second) > kMcQueueDepth) {
      bench.context.fail(strf("M(%lld) shows %d queued cells", static_cast<long long>(entry.first),
                              queue_depth(entry.second)));
      return false;
    }
  }
  if (!extra_announce("after the restart")) return false;

  // Credit back, cells retire in order
  const int64_t released = bench.slot();
  egress.faults.zero_credit_until = 0;
  if (!bench.run_until([&] { return card.multicast_cells() == 0; }, 60 * (bench.params.slot_cycles + 1),
                       "the queue to drain") ||
      !bench.run_slots(4)) {
    return false;
  }
  std::vector<int> retired;
  for (auto it = log.messages(input).lower_bound(released); it != log.messages(input).end(); ++it) {
    if (it->second.mc_hol && it->second.mc_retire) retired.push_back(it->second.mc_hol_seq);
  }
  std::string order;
  for (int seq : retired) order += strf(" %d", seq);
  printf("figure restart_retires        %s\n", order.c_str());
  bool in_order = retired.size() == size_t(cells);
  for (size_t index = 0; in_order && index < retired.size(); ++index) in_order = retired[index] == int(index);
  if (!in_order) {
    bench.context.fail("after the restart the cells retired as" + order + ", expected 0 to 5 in order");
    return false;
  }
  if (!finish(bench, args, kCleanEvents & ~bit(lx::kAnnounceDrop))) return false;
  return check_healed(bench);
}

// ---- Speedup-two mode -------------------------------------------------------------------------

namespace {

// Unicast grants of one VOQ in a grant message, sub-slot 0 and sub-slot 1
int voq_grants(const GrantMessage& message, int output, int cls) {
  int count = 0;
  if (message.uc_valid && message.uc_port == output && message.uc_class == cls) ++count;
  if (message.uc_second_valid && message.uc_second_port == output && message.uc_second_class == cls) ++count;
  return count;
}

std::string grant_text(const GrantMessage& message) {
  std::string text;
  text += message.uc_valid ? strf("uc0 %d/%d", message.uc_port, message.uc_class) : std::string("uc0 -");
  text += message.uc_second_valid ? strf(", uc1 %d/%d", message.uc_second_port, message.uc_second_class)
                                  : std::string(", uc1 -");
  text += strf(", mc served %llx flags %d residue %llx", static_cast<unsigned long long>(message.mc_served),
               message.mc_subslot, static_cast<unsigned long long>(message.mc_residue));
  return text;
}

// Grants of sub-slot 1 seen so far, which exist only in speedup mode
uint64_t second_subslot_grants(const Bench& bench) {
  return bench.scoreboard.subslot_uc_pairs[1] + bench.scoreboard.mc_second_subslot;
}

// MODE read back against the mode the bench expects
bool expect_mode(Bench& bench, const std::string& when) {
  const uint32_t mode = bench.read(kRegMode);
  if (!bench.ok()) return false;
  const uint32_t expected = bench.context.speedup ? kModeSpeedup : 0u;
  if (mode != expected) {
    bench.context.fail(strf("MODE reads %u %s, expected %u", mode, when.c_str(), expected));
    return false;
  }
  return true;
}

// Credit of one output pinned by its line card's reports: none at first, then every report is
// 40 data slots old and dropped, so the credit only falls by grants until a report is given.
bool hold_credit(Bench& bench, int output) {
  LineCard& egress = bench.cards[output];
  egress.faults.zero_credit_until = INT64_MAX;
  if (!bench.run_slots(12)) return false;
  egress.faults.zero_credit_until = 0;
  egress.faults.credit_lag        = 40;
  return bench.run_slots(4);
}

// One report of 'credit' free cells tagged with the highest data slot owned when it is applied,
// so the credit after that matching is exactly 'credit'. Returns the first matching that sees it.
int64_t give_credit(Bench& bench, int output, int credit, int delay) {
  LineCard& egress    = bench.cards[output];
  const int64_t first = egress.current_slot() + 2;
  MessageOverride report;
  report.credit_free = credit;
  report.credit_tag  = static_cast<int>((first + 2 + delay) & 0xFF);
  egress.faults.overrides[first] = report;
  return first + 2;
}

void release_credit(Bench& bench, int output) { bench.cards[output].faults.credit_lag = -1; }

bool wait_matching(GrantLog& log, std::initializer_list<int> ports, int64_t slot) {
  for (int port : ports) {
    if (!log.wait(port, slot, strf("the grant message of %s", matching_name(slot).c_str()))) return false;
  }
  return true;
}

const GrantMessage& logged(GrantLog& log, int port, int64_t slot) {
  static const GrantMessage none;
  const GrantMessage* message = log.find(port, slot);
  return message == nullptr ? none : *message;
}

}  // namespace

// MODE.SPEEDUP is sampled in b(0) and a write while running is ignored (design review R22). Each
// round resets the drained block and writes MODE at one point: before the commit of ENABLE
// (before), set and cleared again before it (changed), while that commit is pending (pending), completing in the cycle before b(0) (last) or
// in b(0) (first), or once running, set (running) or cleared (cleared). A write of MODE is never
// held, so the one behind a pending commit completes without a wait state. The acting mode is read
// back from MODE and must show in the matchings, which the bench checks in the mode it expects:
// sub-slot 1 grants and two configuration words per data slot in speedup mode, none in normal
// mode. A build with S below 12 has no mode, so MODE reads 0 after every write.
bool speedup_mode_writes(Bench& bench, const Args& args) {
  const int slot_cycles = bench.params.slot_cycles;
  const int64_t slots   = args.integer("slots", 120);
  const bool available  = bench.speedup_available();
  Setup setup           = setup_from(args);
  if (!bench.bring_up(setup)) return false;
  const uint32_t build = bench.read(kRegBuild);
  printf("figure build_speedup          %u\n", (build & kBuildSpeedupAvailable) ? 1u : 0u);
  if (((build & kBuildSpeedupAvailable) != 0) != available) {
    bench.context.fail(strf("BUILD reads %08x, SPEEDUP_AVAILABLE must be %d at S = %d", build, available, slot_cycles));
    return false;
  }

  auto start = [&](const std::string& round) {
    if (!bench.run_until([&] { return bench.model.running(); }, 8 * (slot_cycles + 1), "the start (" + round + ")")) {
      return false;
    }
    return bench.wait_live(60);
  };
  auto write_mode = [&](uint32_t value, const std::string& round) {
    if (!bench.write(kRegMode, value)) return false;
    if (bench.last_transfer().wait_states != 0 || bench.last_transfer().slverr) {
      bench.context.fail(strf("%s: the MODE write took %d wait states, error %d", round.c_str(),
                              bench.last_transfer().wait_states, bench.last_transfer().slverr));
      return false;
    }
    return true;
  };

  int rounds = 0;
  for (const std::string& round : name_list(args, "rounds", "before,changed,pending,last,first,running,cleared")) {
    if (!reset_drained(bench, args)) return false;
    bench.context.speedup = false;
    const uint64_t second_before = second_subslot_grants(bench);

    if (round == "before" || round == "cleared") {
      if (!write_mode(kModeSpeedup, round)) return false;
      bench.context.speedup = available;
      if (!expect_mode(bench, "before the start") || !bench.write(kRegCtrl, 1) || !bench.commit()) return false;
      bench.start_sync(1, 7);
      if (!start(round)) return false;
    } else if (round == "changed") {
      if (!write_mode(kModeSpeedup, round) || !write_mode(0, round)) return false;
      if (!expect_mode(bench, "after the mode was set and cleared") || !bench.write(kRegCtrl, 1) || !bench.commit()) {
        return false;
      }
      bench.start_sync(1, 7);
      if (!start(round)) return false;
    } else if (round == "pending") {
      const bool aligned = bench.run_until([&] { return bench.model.cycle_in_slot() == 0; }, 2 * slot_cycles,
                                           "a boundary");
      if (!aligned || !bench.write(kRegCtrl, 1) || !bench.commit() || !write_mode(kModeSpeedup, round)) return false;
      const uint32_t status = bench.read(kRegStatus);
      if (!(status & kStatusCommitPending)) {
        bench.context.fail("pending: the MODE write did not land behind the pending commit");
        return false;
      }
      bench.context.speedup = available;
      bench.start_sync(1, 7);
      if (!start(round)) return false;
    } else if (round == "last" || round == "first") {
      if (!bench.write(kRegCtrl, 1) || !bench.commit() || !bench.run_slots(2)) return false;
      if (!bench.run_until([&] { return bench.model.cycle_in_slot() == 0; }, 2 * slot_cycles, "a boundary")) {
        return false;
      }

      // The pulse is seen mid-slot, so b(0) is the cycle after it
      const int64_t seen = bench.context.cycle + slot_cycles + slot_cycles / 2;
      bench.timing.start(seen - kSyncLatency, slot_cycles);
      const int64_t landing = round == "last" ? seen : seen + 1;
      ApbTransfer done;
      if (!access_at(bench, transfer_of(true, kRegMode, kModeSpeedup), landing, done)) return false;
      bench.context.speedup = available && round == "last";
      if (!bench.run_until([&] { return bench.model.running(); }, 4 * slot_cycles, "the start (" + round + ")")) {
        return false;
      }
      const int64_t begin = bench.context.cycle - bench.model.cycle_in_slot();
      if (begin != seen + 1) {
        bench.context.fail(strf("%s: b(0) in cycle %lld, expected %lld", round.c_str(), static_cast<long long>(begin),
                                static_cast<long long>(seen + 1)));
        return false;
      }
      if (!bench.wait_live(60)) return false;
    } else if (round == "running") {
      if (!bench.write(kRegCtrl, 1) || !bench.commit()) return false;
      bench.start_sync(1, 7);
      if (!start(round) || !write_mode(kModeSpeedup, round)) return false;
    } else {
      bench.context.fail("unknown round " + round);
      return false;
    }
    if (round == "cleared" && !write_mode(0, round)) return false;

    if (!expect_mode(bench, "while running (" + round + ")")) return false;
    traffic_from(bench, args);
    if (!bench.run_slots(slots)) return false;
    const uint64_t second = second_subslot_grants(bench) - second_before;
    printf("figure mode_round_%-10s %s mode, %llu sub-slot 1 grants\n", round.c_str(),
           bench.context.speedup ? "speedup" : "normal", static_cast<unsigned long long>(second));
    if (bench.context.speedup && second == 0) {
      bench.context.fail(round + ": speedup mode granted nothing in sub-slot 1");
      return false;
    }
    if (!expect_mode(bench, "after the traffic (" + round + ")")) return false;
    ++rounds;
  }
  bench.print_figures();
  printf("figure mode_rounds            %d\n", rounds);
  return finish(bench, args, kCleanEvents);
}

// A reset in mid-traffic, and the next run started in the other mode, --rounds times. Line cards
// keep their queues across each reset, the crossbar loses the cells in flight, and every cell
// left is delivered in the mode of the last run.
bool speedup_mode_reset(Bench& bench, const Args& args) {
  const int64_t slots = args.integer("slots", 200);
  const int rounds    = static_cast<int>(args.integer("rounds", 3));
  Setup setup         = setup_from(args);
  setup.mode_write    = true;
  if (!start_traffic(bench, args, setup, slots)) return false;

  bool speedup = setup.speedup;
  for (int round = 0; round < rounds && bench.ok(); ++round) {
    speedup = !speedup;
    const uint64_t second_before = second_subslot_grants(bench);
    bench.assert_reset(static_cast<int>(args.integer("reset-cycles", 5)));
    bench.context.speedup = false;
    Setup next   = setup;
    next.speedup = speedup;
    if (!restart(bench, next) || !expect_mode(bench, strf("after reset %d", round + 1))) return false;
    if (!bench.run_slots(slots)) return false;
    const uint64_t second = second_subslot_grants(bench) - second_before;
    printf("figure reset_%d_restart        %s mode, %llu sub-slot 1 grants\n", round + 1,
           bench.context.speedup ? "speedup" : "normal", static_cast<unsigned long long>(second));
    if (bench.context.speedup == (second == 0)) {
      bench.context.fail(strf("run %d after a reset in %s mode has %llu sub-slot 1 grants", round + 1,
                              bench.context.speedup ? "speedup" : "normal", static_cast<unsigned long long>(second)));
      return false;
    }
  }
  bench.print_figures();
  if (bench.context.figures.uc_lost_in_reset + bench.context.figures.mc_copies_lost_in_reset == 0) {
    bench.context.fail("no cell was in flight at a reset");
    return false;
  }
  return finish(bench, args, kNeverEvents);
}

// Directed speedup cases, each from idle queues, one after the other:
//   r23         output 5 with a credit of 2, input 0 with two class-3 cells and input 1 with one
//               class-1 cell for it. Input 0 is granted class 3 in both sub-slots and input 1
//               nothing. A credit of 1 then gives input 1 its cell in sub-slot 0.
//   r23_class0  as r23, input 0 also holding a class-0 cell. The second credit of 2 gives input 1
//               class 1 in sub-slot 0 and input 0 class 0 in sub-slot 1.
//   single      a VOQ of one cell, its output with credit to spare, is granted once.
//   dropped     a VOQ of one cell whose input takes a multicast cell in a multicast-first slot:
//               the merge drops its sub-slot 0 grant, sub-slot 1 no longer requests it, and the
//               next matching grants it once.
//   r24         output 7 with a credit of 2 and multicast requesters 1 (rank 0) and 2 (rank 1) in
//               a unicast-first slot whose sub-slot 0 matches input 1 to output 9. Both multicast
//               grants stay, input 1 in sub-slot 1 and input 2 in sub-slot 0.
//   r24_tie     as r24 without the unicast cell. Input 1 keeps sub-slot 0.
//   credit1     output 5 with a credit of 1, inputs 1 (rank 0) and 2 both with a cell for outputs
//               5 and 6. Input 1 takes both, input 2 output 6 in sub-slot 1 and keeps residue {5},
//               which the next credit of 1 serves.
//   credit2     as credit1 with a credit of 2: both inputs are served whole, input 2 in sub-slot 1.
bool speedup_directed(Bench& bench, const Args& args) {
  const int classes = bench.params.classes;
  const uint64_t all = bench.context.all_ports();
  Setup setup        = setup_from(args);
  setup.speedup      = true;
  setup.mode_write   = true;
  if (!bench.speedup_available()) {
    bench.context.fail("the directed speedup cases need a build with SLOT_CYCLES of 12 or more");
    return false;
  }
  if (bench.params.ports < 10 || classes < 4) {
    bench.context.fail("the directed speedup cases need 10 ports and 4 classes");
    return false;
  }
  if (!bench.bring_up(setup)) return false;
  const int delay     = std::max(1, setup.cfg_delay);
  const int64_t space = args.integer("spacing", 6);
  GrantLog log(bench, {0, 1, 2});

  auto set_mc_slots = [&](int mc_slots) {
    return bench.write(kRegMcCtrl, mc_ctrl_value(setup.mc_j, setup.weight_a, setup.weight_f, mc_slots)) &&
           bench.commit() && wait_commit(bench);
  };
  auto idle = [&] {
    return bench.run_until(
        [&] {
          for (const LineCard& card : bench.cards) {
            if (!card.empty()) return false;
          }
          return bench.fabric.idle();
        },
        200 * (bench.params.slot_cycles + 1), "the directed cells to drain");
  };
  auto expect = [&](bool good, int64_t slot, const std::string& what, std::initializer_list<int> ports) {
    std::string seen;
    for (int port : ports) seen += strf("; input %d: %s", port, grant_text(logged(log, port, slot)).c_str());
    printf("figure %-24s %s%s\n", what.c_str(), matching_name(slot).c_str(), seen.c_str());
    if (!good) bench.context.fail(strf("%s: %s grants", what.c_str(), matching_name(slot).c_str()) + seen);
    return good;
  };

  // Inputs held by IN_ENABLE while their multicast cells reach HOL 'space' slots apart, oldest
  // first, and released by one commit. Returns the first matching with the inputs enabled.
  auto hold_inputs = [&](uint64_t held) {
    return stage_enables(bench, kRegInEnableLo, all & ~held) && bench.commit() && wait_commit(bench);
  };
  auto release_inputs = [&](int64_t& first) {
    if (!stage_enables(bench, kRegInEnableLo, all) || !bench.commit()) return false;
    const int64_t committed = bench.last_transfer().completed;
    if (!wait_commit(bench) || !bench.run_slots(2)) return false;
    first = log.slot_from(committed + 2);
    return true;
  };

  int cases = 0;
  const std::string all_cases = "r23,r23_class0,single,dropped,r24,r24_tie,credit1,credit2";
  for (const std::string& name : name_list(args, "cases", all_cases)) {
    if (!idle()) return false;
    if (name == "r23" || name == "r23_class0") {
      const bool class0 = name == "r23_class0";
      if (!hold_credit(bench, 5)) return false;
      bench.cards[0].add_unicast(5, 3);
      bench.cards[0].add_unicast(5, 3);
      if (class0) bench.cards[0].add_unicast(5, 0);
      bench.cards[1].add_unicast(5, 1);
      if (!bench.run_slots(8)) return false;

      const int64_t first = give_credit(bench, 5, 2, delay);
      if (!wait_matching(log, {0, 1}, first)) return false;
      const GrantMessage& before = logged(log, 0, first - 1);
      const GrantMessage& zero   = logged(log, 0, first);
      const GrantMessage& one    = logged(log, 1, first);
      bool good = voq_grants(before, 5, 3) == 0 && voq_grants(logged(log, 1, first - 1), 5, 1) == 0;
      good = good && zero.uc_valid && zero.uc_port == 5 && zero.uc_class == 3 && zero.uc_second_valid &&
             zero.uc_second_port == 5 && zero.uc_second_class == 3;
      good = good && !one.uc_valid && !one.uc_second_valid;
      if (!expect(good, first, name + "_credit_2", {0, 1})) return false;

      const int64_t second = give_credit(bench, 5, class0 ? 2 : 1, delay);
      if (!wait_matching(log, {0, 1}, second)) return false;
      const GrantMessage& later_zero = logged(log, 0, second);
      const GrantMessage& later_one  = logged(log, 1, second);
      good = later_one.uc_valid && later_one.uc_port == 5 && later_one.uc_class == 1 && !later_one.uc_second_valid;
      if (class0) {
        good = good && !later_zero.uc_valid && later_zero.uc_second_valid && later_zero.uc_second_port == 5 &&
               later_zero.uc_second_class == 0;
      } else {
        good = good && !later_zero.uc_valid && !later_zero.uc_second_valid;
      }
      if (!expect(good, second, name + (class0 ? "_credit_2b" : "_credit_1"), {0, 1})) return false;
      release_credit(bench, 5);
    } else if (name == "single") {
      bench.cards[2].add_unicast(5, 2);
      int64_t slot = -1;
      if (!next_grant(bench, log, 2, 5, 2, bench.slot(), slot) || !wait_matching(log, {2}, slot + 6)) {
        return false;
      }
      int count = 0;
      for (int64_t index = slot; index <= slot + 6; ++index) count += voq_grants(logged(log, 2, index), 5, 2);
      const GrantMessage& message = logged(log, 2, slot);
      if (!expect(count == 1 && !message.uc_second_valid, slot, "single_cell_voq", {2})) return false;
    } else if (name == "dropped") {
      if (!set_mc_slots(16)) return false;
      const int64_t from = bench.slot();
      bench.cards[2].add_unicast(5, 0);
      bench.cards[2].add_multicast(output_bit(6), 0);
      int64_t served = -1;
      auto found = [&] {
        for (auto it = log.messages(2).lower_bound(from); it != log.messages(2).end(); ++it) {
          if (it->second.mc_grant) {
            served = it->first;
            return true;
          }
        }
        return false;
      };
      if (!bench.run_until(found, 40 * (bench.params.slot_cycles + 1), "the multicast grant of input 2") ||
          !wait_matching(log, {2}, served + 6)) {
        return false;
      }
      int count = 0;
      for (int64_t index = from; index <= served + 6; ++index) count += voq_grants(logged(log, 2, index), 5, 0);
      const GrantMessage& taken = logged(log, 2, served);
      const GrantMessage& next  = logged(log, 2, served + 1);
      const bool good = !taken.uc_valid && !taken.uc_second_valid && taken.mc_subslot == 1 && count == 1 &&
                        voq_grants(next, 5, 0) == 1 && next.uc_valid;
      if (!expect(good, served, "merge_dropped_grant", {2})) return false;
      printf("figure merge_dropped_next     %s: input 2: %s\n", matching_name(served + 1).c_str(),
             grant_text(next).c_str());
      if (!set_mc_slots(setup.mc_slots)) return false;
    } else if (name == "r24" || name == "r24_tie") {
      const bool unicast = name == "r24";
      if (!set_mc_slots(0) || !hold_credit(bench, 7)) return false;
      const int64_t credited = give_credit(bench, 7, 2, delay);
      if (!hold_inputs(output_bit(1) | output_bit(2))) return false;
      bench.cards[1].add_multicast(output_bit(7), 0);
      if (!bench.run_slots(space)) return false;
      bench.cards[2].add_multicast(output_bit(7), 0);
      if (unicast) bench.cards[1].add_unicast(9, 2);
      if (!bench.run_slots(space)) return false;
      int64_t first = -1;
      if (bench.slot() <= credited || !release_inputs(first) || !wait_matching(log, {1, 2}, first)) {
        if (bench.ok()) bench.context.fail(name + ": the inputs were released before output 7 had its credit");
        return false;
      }
      const GrantMessage& heavy = logged(log, 1, first);
      const GrantMessage& light = logged(log, 2, first);
      bool good = heavy.mc_served == output_bit(7) && light.mc_served == output_bit(7);
      if (unicast) {
        good = good && heavy.uc_valid && heavy.uc_port == 9 && heavy.mc_subslot == 2 && light.mc_subslot == 1;
      } else {
        good = good && !heavy.uc_valid && heavy.mc_subslot == 1 && light.mc_subslot == 2;
      }
      if (!expect(good, first, name + "_placement", {1, 2})) return false;
      release_credit(bench, 7);
      if (!set_mc_slots(setup.mc_slots)) return false;
    } else if (name == "credit1" || name == "credit2") {
      const int credit = name == "credit1" ? 1 : 2;
      if (!set_mc_slots(16) || !hold_credit(bench, 5)) return false;
      const int64_t credited = give_credit(bench, 5, credit, delay);
      if (!hold_inputs(output_bit(1) | output_bit(2))) return false;
      bench.cards[1].add_multicast(output_bit(5) | output_bit(6), 0);
      if (!bench.run_slots(space)) return false;
      bench.cards[2].add_multicast(output_bit(5) | output_bit(6), 0);
      if (!bench.run_slots(space)) return false;
      int64_t first = -1;
      if (bench.slot() <= credited || !release_inputs(first) || !wait_matching(log, {1, 2}, first)) {
        if (bench.ok()) bench.context.fail(name + ": the inputs were released before output 5 had its credit");
        return false;
      }
      const GrantMessage& heavy = logged(log, 1, first);
      const GrantMessage& light = logged(log, 2, first);
      const uint64_t both = output_bit(5) | output_bit(6);
      bool good = heavy.mc_served == both && heavy.mc_subslot == 1 && heavy.mc_retire;
      if (credit == 1) {
        good = good && light.mc_served == output_bit(6) && light.mc_subslot == 2 && light.mc_residue == output_bit(5) &&
               !light.mc_retire;
      } else {
        good = good && light.mc_served == both && light.mc_subslot == 2 && light.mc_retire;
      }
      if (!expect(good, first, name + "_residue", {1, 2})) return false;
      if (credit == 1) {
        const int64_t again = give_credit(bench, 5, 1, delay);
        if (!wait_matching(log, {1, 2}, again)) return false;
        const GrantMessage& rest = logged(log, 2, again);
        good = rest.mc_served == output_bit(5) && rest.mc_subslot == 1 && rest.mc_retire;
        if (!expect(good, again, "credit1_rest", {2})) return false;
      }
      release_credit(bench, 5);
      if (!set_mc_slots(setup.mc_slots)) return false;
    } else {
      bench.context.fail("unknown case " + name);
      return false;
    }
    ++cases;
  }
  bench.print_figures();
  printf("figure directed_cases         %d\n", cases);
  if (!finish(bench, args, kCleanEvents & ~bit(lx::kCreditDrop))) return false;
  return check_healed(bench);
}

// ---- Second requests of speedup mode ---------------------------------------------------------------

namespace {

// Cells placed in one VOQ
struct VoqCells {
  int input;
  int output;
  int cls;
  int cells;
};

// One unicast grant, by matching offset, sub-slot and output. An input of -1 stands for any input
// of the group that holds cells of that class for the output.
struct ExpectedGrant {
  int matching;
  int subslot;
  int output;
  int input;
  int cls;
};

struct SeenGrant {
  int input;
  int cls;
};

using GrantKey = std::array<int, 3>;  // matching offset, sub-slot, output

bool pair_of(const GrantMessage& message, int subslot, int& output, int& cls) {
  if (subslot == 0 && message.uc_valid) {
    output = message.uc_port;
    cls    = message.uc_class;
    return true;
  }
  if (subslot == 1 && message.uc_second_valid) {
    output = message.uc_second_port;
    cls    = message.uc_second_class;
    return true;
  }
  return false;
}

// Credits of several outputs pinned as hold_credit does for one
bool hold_credits(Bench& bench, const std::vector<int>& outputs) {
  for (int output : outputs) bench.cards[output].faults.zero_credit_until = INT64_MAX;
  if (!bench.run_slots(12)) return false;
  for (int output : outputs) {
    bench.cards[output].faults.zero_credit_until = 0;
    bench.cards[output].faults.credit_lag        = 40;
  }
  return bench.run_slots(4);
}

// One report to each output, all of them first seen by the returned matching
int64_t give_credits(Bench& bench, const std::vector<int>& outputs, int credit, int delay) {
  int64_t first = -1;
  for (int output : outputs) {
    const int64_t seen = give_credit(bench, output, credit, delay);
    if (first >= 0 && seen != first) {
      bench.context.fail(strf("output %d takes its credit in M(%lld), output %d in M(%lld)", outputs.front(),
                              static_cast<long long>(first), output, static_cast<long long>(seen)));
      return -1;
    }
    first = seen;
  }
  return first;
}

bool wait_drained(Bench& bench) {
  return bench.run_until(
      [&] {
        for (const LineCard& card : bench.cards) {
          if (!card.empty()) return false;
        }
        return bench.fabric.idle();
      },
      200 * (bench.params.slot_cycles + 1), "the directed cells to drain");
}

std::string key_text(const GrantKey& key) {
  return strf("M(f + %d) sub-slot %d output %d", key[0], key[1], key[2]);
}

// Unicast grants of 'inputs' in M(first) to M(first + matchings - 1) against the expected ones
bool check_grants(Bench& bench, GrantLog& log, const std::vector<int>& inputs, int64_t first, int matchings,
                  const std::vector<ExpectedGrant>& expected, const std::vector<VoqCells>& cells,
                  const std::string& what) {
  std::map<GrantKey, SeenGrant> seen;
  for (int input : inputs) {
    for (int matching = 0; matching < matchings; ++matching) {
      const GrantMessage* message = log.find(input, first + matching);
      if (message == nullptr) {
        bench.context.fail(strf("%s: input %d has no grant message of %s", what.c_str(), input,
                                matching_name(first + matching).c_str()));
        return false;
      }
      for (int subslot = 0; subslot < 2; ++subslot) {
        int output = -1, cls = -1;
        if (pair_of(*message, subslot, output, cls)) seen[{matching, subslot, output}] = {input, cls};
      }
    }
  }

  std::string errors;
  std::set<GrantKey> wanted;
  for (const ExpectedGrant& grant : expected) {
    const GrantKey key = {grant.matching, grant.subslot, grant.output};
    wanted.insert(key);
    auto found = seen.find(key);
    if (found == seen.end()) {
      errors += strf("; %s: no grant, expected class %d", key_text(key).c_str(), grant.cls);
    } else if (found->second.cls != grant.cls || (grant.input >= 0 && found->second.input != grant.input)) {
      errors += strf("; %s: input %d class %d, expected ", key_text(key).c_str(), found->second.input,
                     found->second.cls);
      errors += grant.input >= 0 ? strf("input %d class %d", grant.input, grant.cls) : strf("class %d", grant.cls);
    }
  }
  for (const auto& entry : seen) {
    if (!wanted.count(entry.first)) {
      errors += strf("; %s: input %d class %d, expected none", key_text(entry.first).c_str(), entry.second.input,
                     entry.second.cls);
    }
  }
  for (const VoqCells& voq : cells) {
    int granted = 0;
    for (const auto& entry : seen) {
      granted += entry.first[2] == voq.output && entry.second.input == voq.input && entry.second.cls == voq.cls;
    }
    if (granted != voq.cells) {
      errors += strf("; VOQ %d->%d class %d granted %d times, holding %d cells", voq.input, voq.output, voq.cls,
                     granted, voq.cells);
    }
  }
  printf("figure %-24s %s to %s, %zu grants\n", what.c_str(), matching_name(first).c_str(),
         matching_name(first + matchings - 1).c_str(), seen.size());
  if (!errors.empty()) {
    bench.context.fail(what + errors);
    return false;
  }
  return true;
}

std::vector<int> shifted_ports(const std::set<int>& ports, int shift, int count) {
  std::vector<int> result;
  for (int port : ports) result.push_back((port + shift) % count);
  return result;
}

}  // namespace

// Groups of VOQs holding one or two cells each, released together by a credit of 6 to every
// output of the groups, so every output is eligible in both sub-slots of M(f) to M(f + 2). The
// grants follow from the counts and strict class priority alone, except where the grant pointers
// choose among inputs of one class, and there only the class and the cells granted per VOQ are
// checked.
//   classes    output 5: input 0 with one class-3 and one class-0 cell, input 1 with one class-2
//              cell, input 2 with two class-1 cells. M(f) grants input 0 class 3 and then input 1
//              class 2, M(f + 1) input 2 in both sub-slots, M(f + 2) input 0 class 0.
//   outputs    input 3 with one class-3 cell for output 6 and two class-1 cells for output 7.
//              M(f) grants output 6 and then output 7, M(f + 1) output 7 once.
//   twice      input 4 with two class-3 cells for output 8 and one class-0 cell for output 9, input 5
//              with one class-1 cell for output 9. M(f) grants 4 -> 8 in both sub-slots and 5 -> 9,
//              and M(f + 1) grants 4 -> 9.
//   single     output 10: inputs 6, 7 and 8 with one class-2 cell each. M(f) grants two of them, and
//              M(f + 1) the third one.
//   mixed      output 11: input 9 with two class-1 cells, input 10 with one, input 11 with one
//              class-0 cell. M(f) grants class 1 twice, M(f + 1) the last class-1 cell and then input
//              11.
//   lower      input 12 with one class-2 and one class-1 cell for output 12, granted in that order.
//   under      input 13 with one class-3 and two class-0 cells for output 13: class 3 and class 0 in
//              M(f), class 0 in M(f + 1).
//   late       input 14 with two class-3 cells for output 14 and one class-2 cell for output 15,
//              input 15 with one class-0 cell for output 15. Output 15 grants input 14 first, which
//              accepts output 14, so M(f) matches 15 -> 15 in its second iteration. That cell is
//              the last of its VOQ, so output 15 stays unmatched in sub-slot 1, and M(f + 1) grants
//              14 -> 15.
// Each value of --shifts is one round with every port of the groups moved up by that value.
bool speedup_second_cell_groups(Bench& bench, const Args& args) {
  const int ports  = bench.params.ports;
  Setup setup      = setup_from(args);
  setup.speedup    = true;
  setup.mode_write = true;
  if (!bench.speedup_available()) {
    bench.context.fail("the second-cell groups need a build with SLOT_CYCLES of 12 or more");
    return false;
  }
  if (ports < 16 || bench.params.classes < 4) {
    bench.context.fail("the second-cell groups need 16 ports and 4 classes");
    return false;
  }
  if (!bench.bring_up(setup)) return false;
  const int delay = std::max(1, setup.cfg_delay);
  GrantLog log(bench, {});
  for (int port = 0; port < ports; ++port) log.watch(port);

  const std::vector<VoqCells> cells = {
      {0, 5, 3, 1},   {0, 5, 0, 1},   {1, 5, 2, 1},   {2, 5, 1, 2},                   // classes
      {3, 6, 3, 1},   {3, 7, 1, 2},                                                   // outputs
      {4, 8, 3, 2},   {4, 9, 0, 1},   {5, 9, 1, 1},                                   // twice
      {6, 10, 2, 1},  {7, 10, 2, 1},  {8, 10, 2, 1},                                  // single
      {9, 11, 1, 2},  {10, 11, 1, 1}, {11, 11, 0, 1},                                 // mixed
      {12, 12, 2, 1}, {12, 12, 1, 1},                                                 // lower
      {13, 13, 3, 1}, {13, 13, 0, 2},                                                 // under
      {14, 14, 3, 2}, {14, 15, 2, 1}, {15, 15, 0, 1},                                 // late
  };
  const std::vector<ExpectedGrant> expected = {
      {0, 0, 5, 0, 3},    {0, 1, 5, 1, 2},    {1, 0, 5, 2, 1},   {1, 1, 5, 2, 1},   {2, 0, 5, 0, 0},
      {0, 0, 6, 3, 3},    {0, 1, 7, 3, 1},    {1, 0, 7, 3, 1},
      {0, 0, 8, 4, 3},    {0, 1, 8, 4, 3},    {0, 0, 9, 5, 1},   {1, 0, 9, 4, 0},
      {0, 0, 10, -1, 2},  {0, 1, 10, -1, 2},  {1, 0, 10, -1, 2},
      {0, 0, 11, -1, 1},  {0, 1, 11, -1, 1},  {1, 0, 11, -1, 1}, {1, 1, 11, 11, 0},
      {0, 0, 12, 12, 2},  {0, 1, 12, 12, 1},
      {0, 0, 13, 13, 3},  {0, 1, 13, 13, 0},  {1, 0, 13, 13, 0},
      {0, 0, 14, 14, 3},  {0, 1, 14, 14, 3},  {0, 0, 15, 15, 0}, {1, 0, 15, 14, 2},
  };
  std::set<int> inputs, outputs;
  for (const VoqCells& voq : cells) {
    inputs.insert(voq.input);
    outputs.insert(voq.output);
  }

  int rounds = 0;
  for (int shift : list_argument(args, "shifts", "0,7,3,12")) {
    if (!wait_drained(bench)) return false;
    auto shifted = [&](int port) { return (port + shift) % ports; };
    const std::vector<int> held = shifted_ports(outputs, shift, ports);
    if (!hold_credits(bench, held)) return false;

    std::vector<VoqCells> placed;
    for (const VoqCells& voq : cells) {
      placed.push_back({shifted(voq.input), shifted(voq.output), voq.cls, voq.cells});
      LineCard& card = bench.cards[shifted(voq.input)];
      for (int cell = 0; cell < voq.cells; ++cell) card.add_unicast(shifted(voq.output), voq.cls);
    }
    std::vector<ExpectedGrant> wanted;
    for (const ExpectedGrant& grant : expected) {
      const int input = grant.input < 0 ? -1 : shifted(grant.input);
      wanted.push_back({grant.matching, grant.subslot, shifted(grant.output), input, grant.cls});
    }
    if (!bench.run_slots(8)) return false;

    const int64_t first = give_credits(bench, held, 6, delay);
    if (first < 0) return false;
    const std::vector<int> watched = shifted_ports(inputs, shift, ports);
    for (int input : watched) {
      if (!log.wait(input, first + 2, strf("the grant message of %s", matching_name(first + 2).c_str()))) {
        return false;
      }
    }
    for (int input : watched) {
      const GrantMessage& before = logged(log, input, first - 1);
      if (before.uc_valid || before.uc_second_valid) {
        bench.context.fail(strf("shift %d: input %d is granted in %s, before its outputs have credit", shift, input,
                                matching_name(first - 1).c_str()));
        return false;
      }
    }
    if (!check_grants(bench, log, watched, first, 3, wanted, placed, strf("second_cell_groups_shift_%d", shift))) {
      return false;
    }
    for (int output : held) release_credit(bench, output);
    ++rounds;
  }
  bench.print_figures();
  printf("figure second_cell_rounds     %d\n", rounds);
  if (!finish(bench, args, kCleanEvents & ~bit(lx::kCreditDrop))) return false;
  return check_healed(bench);
}

// Arrivals into VOQs that one input sends to one output alone, so no pointer decides a grant.
// Every output of the script gets a credit of 40 first, which keeps it eligible in both sub-slots.
// The script gives the cells of each request message from message t0 on, per VOQ, so that counts
// go from two to one and back to two in consecutive matchings, three cells give two grants and
// then one, and a class of one cell sits above a lower class that must take sub-slot 1. The cells
// of message t are first counted by M(t + 2). The expected grants follow section 20.4: n is the
// count less the grants of the previous matching, sub-slot 0 grants the highest class with n of at
// least 1 and sub-slot 1 the highest class with n - g of at least 1. Each value of --shifts is one
// round with the ports moved up by that value.
bool speedup_second_cell_arrivals(Bench& bench, const Args& args) {
  const int ports   = bench.params.ports;
  const int classes = bench.params.classes;
  Setup setup       = setup_from(args);
  setup.speedup     = true;
  setup.mode_write  = true;
  if (!bench.speedup_available()) {
    bench.context.fail("the second-cell arrivals need a build with SLOT_CYCLES of 12 or more");
    return false;
  }
  if (ports < 10 || classes < 4) {
    bench.context.fail("the second-cell arrivals need 10 ports and 4 classes");
    return false;
  }
  if (!bench.bring_up(setup)) return false;
  const int delay = std::max(1, setup.cfg_delay);
  GrantLog log(bench, {});
  for (int port = 0; port < ports; ++port) log.watch(port);

  // Cells per request message of one VOQ
  struct Script {
    int input;
    int output;
    int cls;
    std::vector<int> cells;
  };
  const std::vector<Script> scripts = {
      {0, 5, 2, {2, 1, 2, 0, 3, 0, 1, 0}},
      {1, 6, 3, {1, 0, 1, 2, 0, 1, 0, 0}},
      {1, 6, 1, {1, 2, 0, 1, 0, 0, 2, 0}},
      {2, 7, 2, {2, 1, 0, 0, 2, 1, 0, 0}},
      {2, 7, 0, {1, 1, 1, 1, 1, 0, 0, 0}},
      {3, 8, 3, {1, 1, 1, 1, 0, 0, 1, 0}},
      {3, 8, 2, {2, 0, 2, 0, 1, 1, 0, 0}},
      {4, 9, 1, {3, 0, 0, 1, 0, 2, 0, 0}},
      {4, 9, 0, {0, 2, 1, 0, 1, 0, 0, 0}},
  };

  const int messages  = 8;
  const int matchings = messages + 8;

  // Expected grants, from the counts alone
  std::vector<ExpectedGrant> expected;
  std::vector<VoqCells> totals;
  std::map<std::pair<int, int>, std::vector<const Script*>> pairs;
  std::set<int> inputs, outputs;
  for (const Script& script : scripts) {
    pairs[{script.input, script.output}].push_back(&script);
    inputs.insert(script.input);
    outputs.insert(script.output);
    int sum = 0;
    for (int cells : script.cells) sum += cells;
    totals.push_back({script.input, script.output, script.cls, sum});
  }
  for (const auto& pair : pairs) {
    std::vector<int> count(classes, 0), granted(classes, 0);
    for (int matching = 0; matching < matchings; ++matching) {
      for (const Script* script : pair.second) {
        count[script->cls] += matching < messages ? script->cells[matching] : 0;
      }
      for (int level = 0; level < classes; ++level) {
        count[level] -= granted[level];
        granted[level] = 0;
      }
      for (int subslot = 0; subslot < 2; ++subslot) {
        for (int level = classes - 1; level >= 0; --level) {
          if (count[level] - granted[level] < 1) continue;
          ++granted[level];
          expected.push_back({matching, subslot, pair.first.second, pair.first.first, level});
          break;
        }
      }
    }
    for (int level = 0; level < classes; ++level) {
      if (count[level] != granted[level]) {
        bench.context.fail(strf("the script of VOQ %d->%d class %d does not drain in %d matchings", pair.first.first,
                                pair.first.second, level, matchings));
        return false;
      }
    }
  }

  int rounds = 0;
  for (int shift : list_argument(args, "shifts", "0,5,11")) {
    if (!wait_drained(bench)) return false;
    auto shifted = [&](int port) { return (port + shift) % ports; };
    const std::vector<int> held = shifted_ports(outputs, shift, ports);
    if (!hold_credits(bench, held)) return false;
    const int64_t credited = give_credits(bench, held, 40, delay);
    if (credited < 0 || !bench.run_slots(6)) return false;

    // Cells of message t0 + k placed right after message t0 + k - 1 is sent
    const int anchor = shifted(scripts.front().input);
    auto sent_next   = [&] {
      const int64_t sent = bench.cards[anchor].current_slot();
      return bench.run_until([&] { return bench.cards[anchor].current_slot() != sent; },
                             4 * (bench.params.slot_cycles + 1), "the next request message");
    };
    if (!sent_next()) return false;
    const int64_t t0 = bench.cards[anchor].current_slot() + 1;
    if (credited > t0 + 2) {
      bench.context.fail(strf("shift %d: the credit reaches M(%lld), after the first scripted matching", shift,
                              static_cast<long long>(credited)));
      return false;
    }
    for (int message = 0; message < messages; ++message) {
      for (const Script& script : scripts) {
        LineCard& card = bench.cards[shifted(script.input)];
        if (card.current_slot() != t0 + message - 1) {
          bench.context.fail(strf("line card %d has sent message %lld, line card %d message %lld",
                                  shifted(script.input), static_cast<long long>(card.current_slot()), anchor,
                                  static_cast<long long>(t0 + message - 1)));
          return false;
        }
        for (int cell = 0; cell < script.cells[message]; ++cell) card.add_unicast(shifted(script.output), script.cls);
      }
      if (!sent_next()) return false;
    }

    std::vector<VoqCells> placed;
    for (const VoqCells& voq : totals) placed.push_back({shifted(voq.input), shifted(voq.output), voq.cls, voq.cells});
    std::vector<ExpectedGrant> wanted;
    for (const ExpectedGrant& grant : expected) {
      wanted.push_back({grant.matching, grant.subslot, shifted(grant.output), shifted(grant.input), grant.cls});
    }
    const int64_t first            = t0 + 2;
    const std::vector<int> watched = shifted_ports(inputs, shift, ports);
    for (int input : watched) {
      if (!log.wait(input, first + matchings - 1,
                    strf("the grant message of %s", matching_name(first + matchings - 1).c_str()))) {
        return false;
      }
      const GrantMessage& before = logged(log, input, first - 1);
      if (before.uc_valid || before.uc_second_valid) {
        bench.context.fail(strf("shift %d: input %d is granted in %s, before its first cell is counted", shift, input,
                                matching_name(first - 1).c_str()));
        return false;
      }
    }
    if (!check_grants(bench, log, watched, first, matchings, wanted, placed,
                      strf("second_cell_arrivals_shift_%d", shift))) {
      return false;
    }
    for (int output : held) release_credit(bench, output);
    ++rounds;
  }
  bench.print_figures();
  printf("figure second_cell_rounds     %d\n", rounds);
  if (!finish(bench, args, kCleanEvents & ~bit(lx::kCreditDrop))) return false;
  return check_healed(bench);
}

// ---- Speedup targets ------------------------------------------------------------------------------

namespace {

struct TargetRun {
  double offered     = 0.0;
  double accepted    = 0.0;
  double voq_first   = 0.0;  // mean cells per input, first and second half of the window
  double voq_second  = 0.0;
  double egress_mean = 0.0;
  uint64_t input_max  = 0;
  uint64_t egress_max = 0;
  double mc_delay     = 0.0;
  uint64_t arrivals   = 0;
};

// One run of a target load, traffic from the end of the bring-up on
bool run_target(Bench& bench, const Setup& setup, const Args& args, const std::string& pattern, double load,
                int64_t warmup, int64_t slots, TargetRun& run) {
  if (!bench.bring_up(setup)) return false;
  if (pattern == "multicast") {
    run.mc_delay = measure_cell_delay(bench, load, warmup, slots, run.arrivals);
    if (run.mc_delay < 0.0) return false;
  } else {
    Traffic& traffic   = bench.context.traffic;
    traffic.uc_load    = load;
    traffic.own_output = pattern == "own" ? args.real("own-share", 2.0 / 3.0) : 0.0;
    traffic.active     = true;
    if (!bench.run_slots(warmup)) return false;
    Figures& figures = bench.context.figures;
    bench.open_window();
    if (!bench.run_slots(slots / 2)) return false;
    run.voq_first             = figures.occupancy_sum / std::max<uint64_t>(1, figures.occupancy_samples);
    figures.occupancy_sum     = 0.0;
    figures.occupancy_samples = 0;
    figures.egress_sum        = 0.0;
    if (!bench.run_slots(slots - slots / 2)) return false;
    run.voq_second  = figures.occupancy_sum / std::max<uint64_t>(1, figures.occupancy_samples);
    run.egress_mean = figures.egress_sum / std::max<uint64_t>(1, figures.occupancy_samples);
    run.offered     = bench.window_offered();
    run.accepted    = bench.window_accepted();
    run.arrivals    = figures.arrival_digest;
  }
  run.input_max  = bench.context.figures.input_max;
  run.egress_max = bench.context.figures.egress_max;
  return bench.ok();
}

}  // namespace

// Targets of speedup mode at one load, against normal mode on the same arrivals. The block runs
// in speedup mode and the model runs normal mode beside it, on the same seed, so that every line
// card draws the same cells in the same slots. --pattern uniform is Bernoulli unicast over every
// output, own sends --own-share of input i's cells to output i and the rest to output i + 1, and
// multicast is Bernoulli multicast of mean fanout four at the load of the multicast target from
// the WBA study. Unicast must reach --min-accept of offered with a VOQ backlog that does not grow,
// and multicast a mean cell delay of at most --max-ratio times that of normal mode.
bool speedup_target(Bench& bench, const Args& args) {
  const std::string pattern = args.text("pattern", "uniform");
  const int64_t warmup      = args.integer("warmup", 500);
  const int64_t slots       = args.integer("slots", 4000);
  const double min_accept   = args.real("min-accept", 0.98);
  const double max_ratio    = args.real("max-ratio", 0.5);
  const double backlog      = args.real("backlog-bound", 1000.0);
  if (pattern != "uniform" && pattern != "own" && pattern != "multicast") {
    bench.context.fail("--pattern is uniform, own or multicast");
    return false;
  }
  if (!bench.speedup_available()) {
    bench.context.fail("the speedup targets need a build with SLOT_CYCLES of 12 or more");
    return false;
  }
  double load = args.real("load", 0.99);
  if (pattern == "multicast") {
    double reference = 0.0;
    std::string error;
    if (!read_study(args.text("study", ""), "delay", load, reference, error)) {
      bench.context.fail(error);
      return false;
    }
    printf("figure study_load             %.4f (pure WBA mean cell delay %.3f slots)\n", load, reference);
  }

  Setup setup      = setup_from(args);
  setup.mode_write = true;
  setup.speedup    = true;
  TargetRun fast;
  if (!run_target(bench, setup, args, pattern, load, warmup, slots, fast)) return false;
  bench.print_figures();

  Bench normal_bench(bench.params, make_model_dut(bench.params), static_cast<uint64_t>(args.integer("seed", 1)));
  Setup normal_setup   = setup;
  normal_setup.speedup = false;
  TargetRun normal;
  if (!run_target(normal_bench, normal_setup, args, pattern, load, warmup, slots, normal) || !normal_bench.ok()) {
    bench.context.fail("normal-mode run of the model: " + normal_bench.context.failure);
    return false;
  }
  if (normal.arrivals != fast.arrivals) {
    bench.context.fail("the normal-mode run saw other arrivals than the speedup run");
    return false;
  }

  if (pattern == "multicast") {
    const double ratio = normal.mc_delay > 0.0 ? fast.mc_delay / normal.mc_delay : 0.0;
    printf("figure speedup_cell_delay     %.3f slots (j = %d)\n", fast.mc_delay, std::min(setup.mc_j, 64));
    printf("figure normal_cell_delay      %.3f slots (model, same arrivals)\n", normal.mc_delay);
    printf("figure speedup_over_normal    %.3f (target at most %.2f)\n", ratio, max_ratio);
    if (fast.mc_delay <= 0.0 || normal.mc_delay <= 0.0) {
      bench.context.fail("no multicast cell retired after the warm-up");
      return false;
    }
    if (ratio > max_ratio) {
      bench.context.fail(strf("mean cell delay %.3f slots in speedup mode is %.3f times normal mode's %.3f at load "
                              "%.4f, above %.2f", fast.mc_delay, ratio, normal.mc_delay, load, max_ratio));
      return false;
    }
    return finish(bench, args, kCleanEvents);
  }

  const double ratio        = fast.offered > 0.0 ? fast.accepted / fast.offered : 0.0;
  const double normal_ratio = normal.offered > 0.0 ? normal.accepted / normal.offered : 0.0;
  printf("figure speedup_accepted       %.4f of offered %.4f (ratio %.4f, target %.2f)\n", fast.accepted, fast.offered,
         ratio, min_accept);
  printf("figure normal_accepted        %.4f of offered %.4f (ratio %.4f, model, same arrivals)\n", normal.accepted,
         normal.offered, normal_ratio);
  printf("figure speedup_voq_mean       %.3f then %.3f cells per input, largest input %llu\n", fast.voq_first,
         fast.voq_second, static_cast<unsigned long long>(fast.input_max));
  printf("figure normal_voq_mean        %.3f then %.3f cells per input, largest input %llu\n", normal.voq_first,
         normal.voq_second, static_cast<unsigned long long>(normal.input_max));
  printf("figure speedup_egress         mean %.3f, largest %llu of %d\n", fast.egress_mean,
         static_cast<unsigned long long>(fast.egress_max), setup.egress_capacity);
  printf("figure normal_egress          mean %.3f, largest %llu of %d\n", normal.egress_mean,
         static_cast<unsigned long long>(normal.egress_max), setup.egress_capacity);
  if (ratio < min_accept) {
    bench.context.fail(strf("speedup mode accepted %.4f of offered at load %.2f, below %.2f (normal mode %.4f)", ratio,
                            load, min_accept, normal_ratio));
    return false;
  }
  if (fast.voq_second > 1.5 * fast.voq_first + 1.0 || static_cast<double>(fast.input_max) > backlog) {
    bench.context.fail(strf("VOQ occupancy not bounded in speedup mode: mean %.3f then %.3f cells per input, largest "
                            "input %llu", fast.voq_first, fast.voq_second,
                            static_cast<unsigned long long>(fast.input_max)));
    return false;
  }
  return finish(bench, args, kCleanEvents);
}

Setup test_setup(const Args& args) { return setup_from(args); }
void test_traffic(Bench& bench, const Args& args) { traffic_from(bench, args); }
std::set<std::string> test_options(unsigned groups, std::initializer_list<const char*> own) {
  return options(groups, own);
}
bool test_finish(Bench& bench, const Args& args, uint32_t zero_events) { return finish(bench, args, zero_events); }
bool test_wait_status(Bench& bench, uint32_t mask, bool set, int64_t max_slots, const std::string& what) {
  return wait_status(bench, mask, set, max_slots, what);
}
uint32_t test_clean_events() { return kCleanEvents; }
uint32_t test_never_events() { return kNeverEvents; }
bool test_reset_with_access(Bench& bench, const ApbTransfer& transfer, int reset_cycles, int64_t start) {
  return reset_with_access(bench, transfer, reset_cycles, start);
}
bool test_restart(Bench& bench, const Setup& setup) { return restart(bench, setup); }

const std::map<std::string, ScenarioEntry>& scenarios() {
  static const std::map<std::string, ScenarioEntry> table = [] {
  std::map<std::string, ScenarioEntry> entries = {
      {"unicast", {unicast, options(kSetup | kTraffic | kDrain, {"backlog-bound", "min-accept", "slots", "warmup"})}},
      {"latency", {latency, options(kSetup | kDrain, {"cells", "slots", "uc-load"})}},
      {"credits", {credits, options(kSetup | kTraffic | kDrain, {"slots", "slow-drain", "slow-outputs"})}},
      {"link_errors", {link_errors, options(kSetup | kTraffic | kDrain, {
                "clear-period", "crc-rate", "error-slots", "heal-slots", "loss-rate", "seq-gap-rate"})}},
      {"grant_loss", {grant_loss, options(kSetup | kTraffic | kDrain, {"error-slots", "grant-error-rate"})}},
      {"reset", {reset_mid_traffic, options(kSetup | kTraffic | kDrain, {
                "crc-rate", "full-output", "grant-error-rate", "heal-slots", "loss-rate", "seq-gap-rate", "slots"})}},
      {"resync", {resync, options(kSetup | kTraffic | kDrain, {
                "drift-period", "drift-pulses", "hold-slots", "steps"})}},
      {"registers", {registers, options(kSetup | kTraffic | kDrain, {"hold-slots"})}},
      {"commit_positions", {commit_positions, options(kSetup | kTraffic | kDrain, {
                "changes", "hold-slots", "max-commits", "rounds", "slew", "step-pulses"})}},
      {"start_near_sync", {start_near_sync, options(kSetup | kTraffic | kDrain, {
                "commit-offsets", "enable-offsets", "pulse-cycles", "slots"})}},
      {"lane_phase", {lane_phase, options(kSetup | kTraffic | kDrain, {
                "hold-slots", "lane-phase", "lane-port", "steps"})}},
      {"register_map", {register_map, options(kSetup, {"passes", "prot"})}},
      {"enables", {enables, options(kSetup | kTraffic | kDrain, {"hold-slots", "inputs-off", "outputs-off"})}},
      {"multicast", {multicast, options(kSetup | kTraffic | kDrain, {
                "collide-inputs", "hol-bound", "j-steps", "min-above", "min-skip", "min-swapped", "pattern", "r1",
                "slots"})}},
      {"mc_age_saturation", {mc_age_saturation, options(kSetup | kTraffic | kDrain, {"blocked-output", "slots"})}},
      {"mc_credit_residue", {mc_credit_residue, options(kSetup | kTraffic | kDrain, {"blocked-outputs", "slots"})}},
      {"mc_target", {mc_target, options(kSetup | kDrain, {"margin", "metric", "seed", "slots", "study", "warmup"})}},
      {"error_events", {error_events, options(kSetup | kTraffic | kDrain, {"faults", "hold-slots"})}},
      {"reset_stale_restart_ack", {reset_stale_restart_ack, options(kSetup | kTraffic | kDrain, {
                "silent-slots", "slots", "stale-output", "stale-port"})}},
      {"reset_access", {reset_access, options(kSetup | kTraffic | kDrain, {"access", "slots", "traffic"})}},
      {"reset_events", {reset_events, options(kSetup | kTraffic | kDrain, {"slots", "traffic"})}},
      {"irq_each_event", {irq_each_event, options(kSetup | kTraffic | kDrain, {"hold-slots"})}},
      {"voq_limit", {voq_limit, options(kSetup | kTraffic | kDrain, {
                "cells", "exact", "hold-slots", "limit-input", "limit-output"})}},
      {"sync_limits", {sync_limits, options(kSetup | kTraffic | kDrain, {"hold-slots", "silent-slots"})}},
      {"commit_pairs", {commit_pairs, options(kSetup | kTraffic | kDrain, {"hold-slots", "rounds", "slew"})}},
      {"sync_loss_commit", {sync_loss_commit, options(kSetup | kTraffic | kDrain, {"cases", "hold-slots"})}},
      {"slot_wrap", {slot_wrap, options(kSetup | kTraffic | kDrain, {"after-slots", "delay-fall"})}},
      {"history_edges", {history_edges, options(kSetup | kTraffic | kDrain, {
                "ack-distances", "credit-backlog", "credit-distances", "refresh-backlog"})}},
      {"mc_aged_release", {mc_aged_release, options(kSetup | kTraffic | kDrain, {"age-slots", "spacing"})}},
      {"request_fields", {request_fields, options(kSetup | kTraffic | kDrain, {
                "bad-kinds", "filler", "high-announce", "odd-idle", "slots"})}},
      {"commit_zero", {commit_zero, options(kSetup | kTraffic | kDrain, {"disable-output", "hold-slots"})}},
      {"counter_clear_edge", {counter_clear_edge, options(kSetup | kTraffic | kDrain, {
                "error-port", "hold-slots", "rounds"})}},
      {"dropped_field", {dropped_field, options(kSetup | kTraffic | kDrain, {"hold-slots", "rounds"})}},
      {"quiet_lane_phase", {quiet_lane_phase, options(kSetup | kTraffic | kDrain, {"late-ack", "slots"})}},
      {"lead_changes", {lead_changes, options(kSetup | kTraffic | kDrain, {
                "churn", "hold-slots", "repeat", "slew", "start-slot", "steps"})}},
      {"delay_alternate", {delay_alternate, options(kSetup | kTraffic | kDrain, {"commits", "delays", "hold-slots"})}},
      {"restart_burst", {restart_burst, options(kSetup | kTraffic | kDrain, {"burst-ports", "quiet", "slots"})}},
      {"announce_at_retire", {announce_at_retire, options(kSetup | kTraffic | kDrain, {
                "corner-input", "corner-output", "rounds"})}},
      {"fibers", {fibers, options(kSetup | kTraffic | kDrain, {
                "cells", "control-max", "control-min", "fiber-max", "fiber-min", "hold-slots", "reset", "steps"})}},
      {"lead_reset", {lead_reset, options(kSetup | kTraffic | kDrain, {"hold-slots", "points", "rise"})}},
      {"lead_with_changes", {lead_with_changes, options(kSetup | kTraffic | kDrain, {
                "changes", "hold-slots", "rise"})}},
      {"lead_resync", {lead_resync, options(kSetup | kTraffic | kDrain, {"cases", "hold-slots", "rise"})}},
      {"refresh_window", {refresh_window, options(kSetup | kDrain, {"hidden-cells"})}},
      {"credit_window", {credit_window, options(kSetup | kDrain, {"report-free"})}},
      {"mc_threshold", {mc_threshold, options(kSetup | kDrain, {"j-values", "spacing"})}},
      {"mc_prune", {mc_prune, options(kSetup | kDrain, {"late-slots"})}},
      {"voq_clamp_cycle", {voq_clamp_cycle, options(kSetup | kDrain, {})}},
      {"clear_meets_event", {clear_meets_event, options(kSetup | kDrain, {"deltas"})}},
      {"restart_full_queue", {restart_full_queue, options(kSetup | kDrain, {})}},
      {"speedup_mode_writes", {speedup_mode_writes, options(kSetup | kTraffic | kDrain, {"rounds", "slots"})}},
      {"speedup_mode_reset", {speedup_mode_reset, options(kSetup | kTraffic | kDrain, {"rounds", "slots"})}},
      {"speedup_directed", {speedup_directed, options(kSetup | kDrain, {"cases", "spacing"})}},
      {"speedup_second_cell_groups", {speedup_second_cell_groups, options(kSetup | kDrain, {"shifts"})}},
      {"speedup_second_cell_arrivals", {speedup_second_cell_arrivals, options(kSetup | kDrain, {"shifts"})}},
      {"speedup_target", {speedup_target, options(kSetup | kDrain, {
                "backlog-bound", "load", "max-ratio", "min-accept", "own-share", "pattern", "seed", "slots", "study",
                "warmup"})}},
  };
  add_plane_scenarios(entries);
  return entries;
  }();
  return table;
}

}  // namespace lxtb
