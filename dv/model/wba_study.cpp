// =============================================================================
// wba_study.cpp : multicast HOL latency of pure WBA against load
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "lx_model.h"

namespace {

struct Options {
  int ports          = 64;
  int slots          = 20000;
  int warmup         = 2000;
  uint64_t seed      = 1;
  double load_first  = 0.50;
  double load_last   = 1.00;
  double load_step   = 0.02;
  double target      = 10.0;
  uint32_t compare_j = 8;
  int bisections     = 4;
};

struct Result {
  double mean_latency  = 0;  // HOL latency
  uint32_t max_latency = 0;
  double mean_delay    = 0;  // arrival to retire
  uint64_t cells       = 0;
  double carried       = 0;  // copies delivered per output per slot
};

struct Cell {
  uint64_t bitmap = 0;
  int64_t arrival = 0;
};

// ---- Traffic ----------------------------------------------------------------
// Fanout is 1 + Binomial(ports - 1, 3 / (ports - 1)), so its mean is exactly four, and the
// destinations are drawn uniformly without repeats.
uint64_t draw_bitmap(std::mt19937_64& random, int ports) {
  std::binomial_distribution<int> extra(ports - 1, 3.0 / (ports - 1));
  int fanout = 1 + extra(random);
  std::vector<int> order(ports);
  for (int index = 0; index < ports; ++index) order[index] = index;
  uint64_t bitmap = 0;
  for (int index = 0; index < fanout; ++index) {
    int pick = index + static_cast<int>(random() % static_cast<uint64_t>(ports - index));
    std::swap(order[index], order[pick]);
    bitmap |= 1ull << order[index];
  }
  return bitmap;
}

// ---- One load point ---------------------------------------------------------
Result run_load(const Options& options, uint32_t j, double load) {
  const int ports = options.ports;
  lx::Params params;
  params.ports       = ports;
  params.classes     = 1;
  params.slot_cycles = 12;
  lx::SlotConfig config;
  config.mc_j      = j;
  config.weight_a  = 1;
  config.weight_f  = 1;
  config.mc_slots  = 16;
  config.cfg_delay = 1;
  lx::SlotCore core(params, config);

  std::mt19937_64 random(options.seed * 1000003ull + static_cast<uint64_t>(load * 1000.0 + 0.5));
  std::bernoulli_distribution arrival(load / 4.0);

  std::vector<std::deque<Cell>> unannounced(ports), queued(ports);
  std::vector<int64_t> hol_start(ports, -1);
  std::vector<lx::SlotUpdate> updates(ports);
  uint32_t data_tag = 0;

  Result result;
  uint64_t latency_sum = 0;
  uint64_t delay_sum   = 0;
  uint64_t copies      = 0;
  int total            = options.warmup + options.slots;
  for (int slot = 0; slot < total; ++slot) {
    // arrivals into the line-card FIFOs
    for (int input = 0; input < ports; ++input) {
      if (arrival(random)) unannounced[input].push_back(Cell{draw_bitmap(random, ports), slot});
    }

    // one request message per port: credit never limiting, next announce in sequence
    for (int port = 0; port < ports; ++port) {
      lx::SlotUpdate& update = updates[port];
      update                 = lx::SlotUpdate{};
      update.valid           = true;
      update.restart         = slot == 0;
      update.credit_free     = 255;
      update.credit_tag      = static_cast<uint8_t>(data_tag);
      if (!unannounced[port].empty()) {
        update.announce.valid  = true;
        update.announce.seq    = static_cast<uint8_t>(slot == 0 ? 0 : core.mc_expected_seq(port));
        update.announce.bitmap = unannounced[port].front().bitmap;
      }
    }

    std::vector<uint8_t> expected_before(ports);
    for (int port = 0; port < ports; ++port) expected_before[port] = core.mc_expected_seq(port);
    lx::MatchRecord record = core.step(updates);
    data_tag               = record.data_slot;

    for (int port = 0; port < ports; ++port) {
      bool accepted = updates[port].announce.valid &&
                      (slot == 0 ? core.mc_queue_size(port) > 0
                                 : core.mc_expected_seq(port) != expected_before[port]);
      if (accepted) {
        queued[port].push_back(unannounced[port].front());
        unannounced[port].pop_front();
      }
    }

    // HOL latency, from the first matching that sees the cell at HOL to its retire
    for (int input = 0; input < ports; ++input) {
      const lx::McStatus& status = record.mc[input];
      if (!status.hol) continue;
      if (hol_start[input] < 0) hol_start[input] = slot;
      if (slot >= options.warmup) copies += __builtin_popcountll(status.served);
      if (status.retire) {
        if (hol_start[input] >= options.warmup) {
          uint64_t latency = static_cast<uint64_t>(slot - hol_start[input] + 1);
          latency_sum += latency;
          delay_sum += static_cast<uint64_t>(slot - queued[input].front().arrival);
          result.max_latency =
              std::max<uint32_t>(result.max_latency, static_cast<uint32_t>(latency));
          ++result.cells;
        }
        hol_start[input] = -1;
        queued[input].pop_front();
      }
    }
  }
  result.mean_latency = result.cells ? static_cast<double>(latency_sum) / result.cells : 0.0;
  result.mean_delay   = result.cells ? static_cast<double>(delay_sum) / result.cells : 0.0;
  result.carried      = static_cast<double>(copies) / (static_cast<double>(options.slots) * ports);
  return result;
}

void usage() {
  std::printf(
      "usage: wba_study [--ports N] [--slots N] [--warmup N] [--seed N] [--first L] [--last L]\n"
      "                 [--step L] [--compare-j J] [--bisections N]\n");
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int index = 1; index < argc; ++index) {
    std::string name = argv[index];
    if (index + 1 >= argc) {
      usage();
      return 2;
    }
    const char* value = argv[++index];
    if (name == "--ports") {
      options.ports = std::atoi(value);
    } else if (name == "--slots") {
      options.slots = std::atoi(value);
    } else if (name == "--warmup") {
      options.warmup = std::atoi(value);
    } else if (name == "--seed") {
      options.seed = std::strtoull(value, nullptr, 0);
    } else if (name == "--first") {
      options.load_first = std::atof(value);
    } else if (name == "--last") {
      options.load_last = std::atof(value);
    } else if (name == "--step") {
      options.load_step = std::atof(value);
    } else if (name == "--bisections") {
      options.bisections = std::atoi(value);
    } else if (name == "--compare-j") {
      options.compare_j = static_cast<uint32_t>(std::atoi(value));
    } else {
      usage();
      return 2;
    }
  }
  if (options.ports < 8 || options.ports > 64 || options.slots <= 0 || options.load_step <= 0) {
    usage();
    return 2;
  }

  const uint32_t pure_j = static_cast<uint32_t>(options.ports);
  std::printf(
      "WBA study: %d ports, multicast only, mean fanout 4, a = f = 1, %d slots after %d "
      "warm-up, seed %llu\n",
      options.ports, options.slots, options.warmup, static_cast<unsigned long long>(options.seed));
  std::printf(
      "HOL latency counts the slots from the first matching with the cell at HOL to its "
      "retire, inclusive.\nCell delay counts the slots from arrival at the line card to "
      "the retire.\n\n");
  std::printf("%6s | %8s %5s %8s %8s | %8s %5s %8s %8s\n", "", "j = P", "", "", "", "j = 8", "", "",
              "");
  std::printf("%6s | %8s %5s %8s %8s | %8s %5s %8s %8s\n", "load", "HOL", "max", "delay", "carried",
              "HOL", "max", "delay", "carried");

  // ---- Sweep ----------------------------------------------------------------
  int points = static_cast<int>((options.load_last - options.load_first) / options.load_step + 1.5);
  std::vector<double> loads;
  std::vector<Result> pure_results, compare_results;
  for (int point = 0; point < points; ++point) {
    double load    = options.load_first + point * options.load_step;
    Result pure    = run_load(options, pure_j, load);
    Result compare = run_load(options, options.compare_j, load);
    std::printf("%6.3f | %8.3f %5u %8.3f %8.4f | %8.3f %5u %8.3f %8.4f\n", load, pure.mean_latency,
                pure.max_latency, pure.mean_delay, pure.carried, compare.mean_latency,
                compare.max_latency, compare.mean_delay, compare.carried);
    std::fflush(stdout);
    loads.push_back(load);
    pure_results.push_back(pure);
    compare_results.push_back(compare);
  }

  // ---- Crossing of the target, refined by bisection -------------------------
  auto crossing = [&](uint32_t j, const std::vector<Result>& results, bool delay, double& mean) {
    auto value = [&](const Result& result) {
      return delay ? result.mean_delay : result.mean_latency;
    };
    size_t above = 0;
    while (above < results.size() && value(results[above]) < options.target) ++above;
    if (above == 0) return -1.0;
    if (above == results.size()) {
      mean = value(results.back());
      return 2.0;
    }
    double low = loads[above - 1], high = loads[above];
    mean = value(results[above - 1]);
    for (int round = 0; round < options.bisections; ++round) {
      double middle = 0.5 * (low + high);
      Result result = run_load(options, j, middle);
      if (value(result) < options.target) {
        low  = middle;
        mean = value(result);
      } else {
        high = middle;
      }
    }
    return low;
  };
  auto show = [&](const char* name, uint32_t j, double load, double mean) {
    if (load < 0) {
      std::printf("  j = %-3u %-12s none: already %.0f slots at %.3f\n", j, name, options.target,
                  options.load_first);
    } else if (load > 1.5) {
      std::printf("  j = %-3u %-12s not reached up to load %.3f (mean %.3f)\n", j, name,
                  options.load_last, mean);
    } else {
      std::printf("  j = %-3u %-12s %.4f (mean %.3f)\n", j, name, load, mean);
    }
  };

  double pure_hol_mean = 0, pure_delay_mean = 0, compare_hol_mean = 0, compare_delay_mean = 0;
  double pure_hol      = crossing(pure_j, pure_results, false, pure_hol_mean);
  double pure_delay    = crossing(pure_j, pure_results, true, pure_delay_mean);
  double compare_hol   = crossing(options.compare_j, compare_results, false, compare_hol_mean);
  double compare_delay = crossing(options.compare_j, compare_results, true, compare_delay_mean);

  std::printf("\nhighest load with the mean under %.0f slots:\n", options.target);
  show("HOL latency", pure_j, pure_hol, pure_hol_mean);
  show("cell delay", pure_j, pure_delay, pure_delay_mean);
  show("HOL latency", options.compare_j, compare_hol, compare_hol_mean);
  show("cell delay", options.compare_j, compare_delay, compare_delay_mean);

  // ---- Reference point: both j at the pure WBA crossing ---------------------
  auto reference = [&](const char* name, double load, bool delay) {
    if (load < 0 || load > 1.5) {
      std::printf("wba_reference_%s load=none\n", name);
      return;
    }
    Result pure          = run_load(options, pure_j, load);
    Result compare       = run_load(options, options.compare_j, load);
    double pure_value    = delay ? pure.mean_delay : pure.mean_latency;
    double compare_value = delay ? compare.mean_delay : compare.mean_latency;
    std::printf("wba_reference_%s load=%.4f mean=%.3f j%u_mean=%.3f ratio=%.3f\n", name, load,
                pure_value, options.compare_j, compare_value, compare_value / pure_value);
  };
  std::printf("\n");
  reference("hol", pure_hol, false);
  reference("delay", pure_delay, true);
  return 0;
}
