// =============================================================================
// wba_study.cpp : multicast cell delay of j = 8 against pure WBA
// =============================================================================

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <utility>
#include <vector>

#include "lx_model.h"

namespace {

// Reset values of WEIGHT_A and WEIGHT_F chosen by the grid
constexpr uint32_t kDefaultWeightA = 15;
constexpr uint32_t kDefaultWeightF = 1;

struct Options {
  int ports            = 64;
  int slots            = 20000;
  int warmup           = 2000;
  int seeds            = 4;
  int ratio_slots      = 40000;
  int ratio_seeds      = 8;
  uint64_t seed        = 1;
  uint32_t weight_a    = kDefaultWeightA;
  uint32_t weight_f    = kDefaultWeightF;
  uint32_t compare_j   = 8;
  double target        = 10.0;
  double load_low      = 0.55;
  double load_high     = 0.95;
  int bisections       = 9;
  bool grid            = false;
  bool speedup         = false;  // also compare speedup mode at the reference load
  int jobs             = 1;
  // Scaling a and f together scales every weight, which leaves the matchings unchanged, so the
  // grid holds one pair for each ratio a / f.
  std::vector<std::pair<uint32_t, uint32_t>> pairs = {{1, 4}, {1, 2}, {1, 1}, {2, 1}, {4, 1},
                                                     {15, 2}, {8, 1}, {12, 1}, {15, 1}};
};

struct Result {
  double delay_sum   = 0;  // arrival to retire
  double hol_sum     = 0;  // first matching at HOL to retire, inclusive
  uint64_t cells     = 0;
  double mean_delay() const { return cells ? delay_sum / cells : 0.0; }
  double mean_hol() const { return cells ? hol_sum / cells : 0.0; }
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

// ---- One run ----------------------------------------------------------------
// The arrivals depend on the seed and the load only, so runs at two values of j or in two modes
// see the same cells and their ratio has little noise. In speedup mode every output has two
// places per slot, because the credit never limits.
Result run_load(const Options& options, uint32_t j, uint32_t weight_a, uint32_t weight_f,
                double load, uint64_t seed, int slots, bool speedup = false) {
  const int ports = options.ports;
  lx::Params params;
  params.ports       = ports;
  params.classes     = 1;
  params.slot_cycles = 12;
  lx::SlotConfig config;
  config.mc_j      = j;
  config.weight_a  = weight_a;
  config.weight_f  = weight_f;
  config.mc_slots  = 16;
  config.cfg_delay = 1;
  config.speedup   = speedup;
  lx::SlotCore core(params, config);

  std::mt19937_64 random(seed * 1000003ull + static_cast<uint64_t>(load * 100000.0 + 0.5));
  std::bernoulli_distribution arrival(load / 4.0);

  std::vector<std::deque<Cell>> unannounced(ports), queued(ports);
  std::vector<int64_t> hol_start(ports, -1);
  std::vector<lx::SlotUpdate> updates(ports);
  std::vector<uint8_t> expected_before(ports);
  uint32_t data_tag = 0;

  Result result;
  int total = options.warmup + slots;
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
      expected_before[port] = core.mc_expected_seq(port);
    }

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

    // retires
    for (int input = 0; input < ports; ++input) {
      const lx::McStatus& status = record.mc[input];
      if (!status.hol) continue;
      if (hol_start[input] < 0) hol_start[input] = slot;
      if (status.retire) {
        if (hol_start[input] >= options.warmup) {
          result.hol_sum += static_cast<double>(slot - hol_start[input] + 1);
          result.delay_sum += static_cast<double>(slot - queued[input].front().arrival);
          ++result.cells;
        }
        hol_start[input] = -1;
        queued[input].pop_front();
      }
    }
  }
  return result;
}

// Cells of every seed pooled into one mean
Result run_seeds(const Options& options, uint32_t j, uint32_t weight_a, uint32_t weight_f,
                 double load, int seeds, int slots) {
  Result pooled;
  for (int index = 0; index < seeds; ++index) {
    Result one = run_load(options, j, weight_a, weight_f, load, options.seed + index, slots);
    pooled.delay_sum += one.delay_sum;
    pooled.hol_sum += one.hol_sum;
    pooled.cells += one.cells;
  }
  return pooled;
}

// ---- One weight point -------------------------------------------------------
struct Point {
  uint32_t weight_a  = 0;
  uint32_t weight_f  = 0;
  bool bracketed     = false;
  double load        = 0;
  double pure_delay  = 0;
  double compare     = 0;
  double ratio       = 0;
  double ratio_error = 0;  // standard error over the seeds
};

// Highest load at which pure WBA keeps a mean under the target, by bisection. Returns a negative
// load when the target is not crossed inside the load range.
double crossing(const Options& options, uint32_t weight_a, uint32_t weight_f, bool delay) {
  auto below = [&](double load) {
    Result result = run_seeds(options, static_cast<uint32_t>(options.ports), weight_a, weight_f,
                              load, options.seeds, options.slots);
    return (delay ? result.mean_delay() : result.mean_hol()) < options.target;
  };
  double low = options.load_low, high = options.load_high;
  if (!below(low) || below(high)) return -1.0;
  for (int round = 0; round < options.bisections; ++round) {
    double middle = 0.5 * (low + high);
    if (below(middle)) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return low;
}

// Both j at the crossing of the cell delay, over longer runs and more seeds
Point measure(const Options& options, uint32_t weight_a, uint32_t weight_f) {
  const uint32_t pure_j = static_cast<uint32_t>(options.ports);
  Point point;
  point.weight_a = weight_a;
  point.weight_f = weight_f;
  double low     = crossing(options, weight_a, weight_f, true);
  if (low < 0) return point;
  point.bracketed = true;
  point.load      = low;

  std::vector<double> ratios;
  Result pure_pooled, compare_pooled;
  for (int index = 0; index < options.ratio_seeds; ++index) {
    uint64_t seed  = options.seed + 100 + index;
    Result pure    = run_load(options, pure_j, weight_a, weight_f, low, seed, options.ratio_slots);
    Result compare = run_load(options, options.compare_j, weight_a, weight_f, low, seed,
                              options.ratio_slots);
    ratios.push_back(compare.mean_delay() / pure.mean_delay());
    pure_pooled.delay_sum += pure.delay_sum;
    pure_pooled.cells += pure.cells;
    compare_pooled.delay_sum += compare.delay_sum;
    compare_pooled.cells += compare.cells;
  }
  point.pure_delay = pure_pooled.mean_delay();
  point.compare    = compare_pooled.mean_delay();
  point.ratio      = point.compare / point.pure_delay;
  double mean = 0, spread = 0;
  for (double ratio : ratios) mean += ratio / ratios.size();
  for (double ratio : ratios) spread += (ratio - mean) * (ratio - mean);
  if (ratios.size() > 1) {
    point.ratio_error = std::sqrt(spread / (ratios.size() - 1) / ratios.size());
  }
  return point;
}

void print_point(const Point& point) {
  if (!point.bracketed) {
    std::printf("%3u %3u   %s\n", point.weight_a, point.weight_f, "crossing outside the load range");
    return;
  }
  std::printf("%3u %3u   %6.3f  %8.3f  %8.3f   %6.3f  %6.3f\n", point.weight_a, point.weight_f,
              point.load, point.pure_delay, point.compare, point.ratio, point.ratio_error);
}

void usage() {
  std::printf(
      "usage: wba_study [--grid 0|1] [--weight-a A] [--weight-f F] [--ports N] [--slots N]\n"
      "                 [--warmup N] [--seeds N] [--ratio-slots N] [--ratio-seeds N] [--seed N]\n"
      "                 [--low L] [--high L] [--bisections N] [--compare-j J] [--jobs N]\n"
      "                 [--pairs A:F,A:F,...] [--speedup 0|1]\n");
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
    if (name == "--grid") {
      options.grid = std::atoi(value) != 0;
    } else if (name == "--weight-a") {
      options.weight_a = static_cast<uint32_t>(std::atoi(value));
    } else if (name == "--weight-f") {
      options.weight_f = static_cast<uint32_t>(std::atoi(value));
    } else if (name == "--ports") {
      options.ports = std::atoi(value);
    } else if (name == "--slots") {
      options.slots = std::atoi(value);
    } else if (name == "--warmup") {
      options.warmup = std::atoi(value);
    } else if (name == "--seeds") {
      options.seeds = std::atoi(value);
    } else if (name == "--ratio-slots") {
      options.ratio_slots = std::atoi(value);
    } else if (name == "--ratio-seeds") {
      options.ratio_seeds = std::atoi(value);
    } else if (name == "--seed") {
      options.seed = std::strtoull(value, nullptr, 0);
    } else if (name == "--low") {
      options.load_low = std::atof(value);
    } else if (name == "--high") {
      options.load_high = std::atof(value);
    } else if (name == "--bisections") {
      options.bisections = std::atoi(value);
    } else if (name == "--compare-j") {
      options.compare_j = static_cast<uint32_t>(std::atoi(value));
    } else if (name == "--pairs") {
      options.pairs.clear();
      for (const char* text = value; *text;) {
        char* end;
        uint32_t weight_a = static_cast<uint32_t>(std::strtoul(text, &end, 10));
        if (*end != ':') {
          usage();
          return 2;
        }
        uint32_t weight_f = static_cast<uint32_t>(std::strtoul(end + 1, &end, 10));
        options.pairs.emplace_back(weight_a, weight_f);
        text = *end == ',' ? end + 1 : end;
      }
    } else if (name == "--speedup") {
      options.speedup = std::atoi(value) != 0;
    } else if (name == "--jobs") {
      options.jobs = std::max(1, std::atoi(value));
    } else {
      usage();
      return 2;
    }
  }
  if (options.ports < 8 || options.ports > 64 || options.slots <= 0 || options.seeds <= 0 ||
      options.ratio_slots <= 0 || options.ratio_seeds <= 0 || options.weight_a > 15 ||
      options.weight_f > 15 || !(options.load_low < options.load_high)) {
    usage();
    return 2;
  }

  std::printf(
      "WBA study: %d ports, multicast only, mean fanout 4, j = %u against j = %d\n"
      "crossing: %d seeds of %d slots after %d warm-up, %d bisections in %.3f to %.3f\n"
      "ratio: %d seeds of %d slots at the crossing\n"
      "cell delay counts the slots from arrival at the line card to the retiring matching\n\n",
      options.ports, options.compare_j, options.ports, options.seeds, options.slots,
      options.warmup, options.bisections, options.load_low, options.load_high,
      options.ratio_seeds, options.ratio_slots);
  std::printf("  a   f     load  pure WBA     j = %-2u   ratio   error\n", options.compare_j);

  // ---- Grid -----------------------------------------------------------------
  if (options.grid) {
    const std::vector<std::pair<uint32_t, uint32_t>>& pairs = options.pairs;
    std::vector<Point> points(pairs.size());
    std::vector<bool> done(pairs.size(), false);
    size_t next = 0, printed = 0;
    std::mutex lock;
    auto worker = [&]() {
      for (;;) {
        size_t index;
        {
          std::lock_guard<std::mutex> guard(lock);
          if (next >= pairs.size()) return;
          index = next++;
        }
        Point point = measure(options, pairs[index].first, pairs[index].second);
        std::lock_guard<std::mutex> guard(lock);
        points[index] = point;
        done[index]   = true;
        while (printed < points.size() && done[printed]) {
          print_point(points[printed++]);
          std::fflush(stdout);
        }
      }
    };
    std::vector<std::thread> threads;
    for (int job = 0; job < options.jobs; ++job) threads.emplace_back(worker);
    for (std::thread& thread : threads) thread.join();
    return 0;
  }

  // ---- Reference point for the target tests ---------------------------------
  Point point = measure(options, options.weight_a, options.weight_f);
  print_point(point);
  std::printf("\n");
  if (point.bracketed) {
    std::printf("wba_reference_delay load=%.4f mean=%.3f j%u_mean=%.3f ratio=%.3f a=%u f=%u\n",
                point.load, point.pure_delay, options.compare_j, point.compare, point.ratio,
                point.weight_a, point.weight_f);
  } else {
    std::printf("wba_reference_delay load=none a=%u f=%u\n", point.weight_a, point.weight_f);
  }

  // ---- Speedup mode at the reference load ------------------------------------
  // The seeds are those of the ratio above, so the normal-mode mean at j is point.compare.
  if (options.speedup && point.bracketed) {
    const uint32_t pure_j = static_cast<uint32_t>(options.ports);
    Result compare, pure;
    for (int index = 0; index < options.ratio_seeds; ++index) {
      uint64_t seed = options.seed + 100 + index;
      Result one    = run_load(options, options.compare_j, point.weight_a, point.weight_f,
                               point.load, seed, options.ratio_slots, true);
      Result all    = run_load(options, pure_j, point.weight_a, point.weight_f, point.load, seed,
                               options.ratio_slots, true);
      compare.delay_sum += one.delay_sum;
      compare.cells += one.cells;
      pure.delay_sum += all.delay_sum;
      pure.cells += all.cells;
    }
    std::printf("wba_speedup_delay load=%.4f j%u_mean=%.3f speedup_j%u_mean=%.3f "
                "speedup_pure_mean=%.3f ratio=%.3f a=%u f=%u\n",
                point.load, options.compare_j, point.compare, options.compare_j,
                compare.mean_delay(), pure.mean_delay(), compare.mean_delay() / point.compare,
                point.weight_a, point.weight_f);
  }

  // The mean HOL time of pure WBA levels off near five slots, so it names no load as a rule
  double hol_load = crossing(options, options.weight_a, options.weight_f, false);
  if (hol_load < 0) {
    Result top = run_seeds(options, static_cast<uint32_t>(options.ports), options.weight_a,
                           options.weight_f, options.load_high, options.seeds, options.slots);
    std::printf("wba_reference_hol load=none mean_at_%.3f=%.3f a=%u f=%u\n", options.load_high,
                top.mean_hol(), options.weight_a, options.weight_f);
  } else {
    Result pure = run_seeds(options, static_cast<uint32_t>(options.ports), options.weight_a,
                            options.weight_f, hol_load, options.ratio_seeds, options.ratio_slots);
    std::printf("wba_reference_hol load=%.4f mean=%.3f a=%u f=%u\n", hol_load, pure.mean_hol(),
                options.weight_a, options.weight_f);
  }
  return 0;
}
