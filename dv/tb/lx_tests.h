// =============================================================================
// lx_tests.h : top-level test scenarios
// =============================================================================

#ifndef LX_TESTS_H
#define LX_TESTS_H

#include <functional>
#include <initializer_list>
#include <map>
#include <set>
#include <string>

#include "lx_bench.h"
#include "lx_tb_util.h"

namespace lxtb {

using Scenario = std::function<bool(Bench&, const Args&)>;

// A scenario and every option that it reads. Options outside this set are rejected before the
// run starts.
struct ScenarioEntry {
  Scenario run;
  std::set<std::string> options;
};

const std::map<std::string, ScenarioEntry>& scenarios();

// ---- Shared by the scenario files ---------------------------------------------------

constexpr unsigned kOptionSetup   = 1u << 0;
constexpr unsigned kOptionTraffic = 1u << 1;
constexpr unsigned kOptionDrain   = 1u << 2;

Setup test_setup(const Args& args);
void test_traffic(Bench& bench, const Args& args);
std::set<std::string> test_options(unsigned groups, std::initializer_list<const char*> own);
bool test_finish(Bench& bench, const Args& args, uint32_t zero_events);
bool test_wait_status(Bench& bench, uint32_t mask, bool set, int64_t max_slots, const std::string& what);
uint32_t test_clean_events();
// Events that a reset under traffic or injected errors must still never raise
uint32_t test_never_events();
// Reset with an APB access whose access phase starts 'start' cycles after rst_n rises, then the
// start of the scheduler again
bool test_reset_with_access(Bench& bench, const ApbTransfer& transfer, int reset_cycles, int64_t start);
bool test_restart(Bench& bench, const Setup& setup);

// Scenarios of the crossbar planes
void add_plane_scenarios(std::map<std::string, ScenarioEntry>& table);

}  // namespace lxtb

#endif  // LX_TESTS_H
