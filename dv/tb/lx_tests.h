// =============================================================================
// lx_tests.h : top-level test scenarios
// =============================================================================

#ifndef LX_TESTS_H
#define LX_TESTS_H

#include <functional>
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

}  // namespace lxtb

#endif  // LX_TESTS_H
