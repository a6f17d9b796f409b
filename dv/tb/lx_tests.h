// =============================================================================
// lx_tests.h : top-level test scenarios
// =============================================================================

#ifndef LX_TESTS_H
#define LX_TESTS_H

#include <functional>
#include <map>
#include <string>

#include "lx_bench.h"
#include "lx_tb_util.h"

namespace lxtb {

using Scenario = std::function<bool(Bench&, const Args&)>;

const std::map<std::string, Scenario>& scenarios();

}  // namespace lxtb

#endif  // LX_TESTS_H
