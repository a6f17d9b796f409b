// =============================================================================
// lx_tb_util.h : random numbers, arguments and bit helpers
// =============================================================================

#ifndef LX_TB_UTIL_H
#define LX_TB_UTIL_H

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace lxtb {

// ---- Formatting --------------------------------------------------------------

inline std::string strf(const char* format, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, format);
  vsnprintf(buffer, sizeof(buffer), format, args);
  va_end(args);
  return std::string(buffer);
}

inline int popcount64(uint64_t value) { return __builtin_popcountll(value); }

inline uint64_t port_mask(int ports) { return ports >= 64 ? ~0ull : ((1ull << ports) - 1); }

// ---- Random numbers ----------------------------------------------------------

// xoshiro256** seeded through splitmix64, so every run on one seed is repeatable
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) { reseed(seed); }

  void reseed(uint64_t seed) {
    for (auto& word : state_) {
      seed += 0x9E3779B97F4A7C15ull;
      uint64_t mixed = seed;
      mixed = (mixed ^ (mixed >> 30)) * 0xBF58476D1CE4E5B9ull;
      mixed = (mixed ^ (mixed >> 27)) * 0x94D049BB133111EBull;
      word = mixed ^ (mixed >> 31);
    }
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t shifted = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= shifted;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  double uniform() { return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0); }
  bool bernoulli(double probability) { return probability > 0.0 && uniform() < probability; }
  int below(int limit) { return limit <= 1 ? 0 : static_cast<int>(next() % static_cast<uint64_t>(limit)); }

 private:
  static uint64_t rotl(uint64_t value, int count) { return (value << count) | (value >> (64 - count)); }
  uint64_t state_[4];
};

// ---- Command-line arguments --------------------------------------------------

// Options are --key value or --key=value; a bare --key is "1". Every option given must be known
// to the scenario before it runs and read by it by the end, so a misspelt option fails the run
// instead of being ignored.
class Args {
 public:
  bool parse(int argc, char** argv, std::string& error) {
    for (int index = 1; index < argc; ++index) {
      std::string text = argv[index];
      if (text.rfind("+verilator", 0) == 0) continue;
      if (text.rfind("--", 0) != 0) {
        error = "unexpected argument '" + text + "'";
        return false;
      }
      text = text.substr(2);
      const size_t equal = text.find('=');
      if (equal != std::string::npos) {
        values_[text.substr(0, equal)] = text.substr(equal + 1);
      } else if (index + 1 < argc && std::string(argv[index + 1]).rfind("--", 0) != 0 &&
                 std::string(argv[index + 1]).rfind("+verilator", 0) != 0) {
        values_[text] = argv[++index];
      } else {
        values_[text] = "1";
      }
    }
    return true;
  }

  bool has(const std::string& key) const {
    used_.insert(key);
    return values_.count(key) != 0;
  }

  std::string text(const std::string& key, const std::string& fallback) const {
    used_.insert(key);
    auto found = values_.find(key);
    return found == values_.end() ? fallback : found->second;
  }

  long integer(const std::string& key, long fallback) const {
    used_.insert(key);
    auto found = values_.find(key);
    return found == values_.end() ? fallback : std::stol(found->second, nullptr, 0);
  }

  double real(const std::string& key, double fallback) const {
    used_.insert(key);
    auto found = values_.find(key);
    return found == values_.end() ? fallback : std::stod(found->second);
  }

  std::vector<std::string> given() const {
    std::vector<std::string> result;
    for (const auto& entry : values_) result.push_back(entry.first);
    return result;
  }

  std::vector<std::string> unused() const {
    std::vector<std::string> result;
    for (const auto& entry : values_) {
      if (!used_.count(entry.first)) result.push_back(entry.first);
    }
    return result;
  }

 private:
  std::map<std::string, std::string> values_;
  mutable std::set<std::string> used_;
};

}  // namespace lxtb

#endif  // LX_TB_UTIL_H
