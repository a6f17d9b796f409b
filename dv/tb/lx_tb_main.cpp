// =============================================================================
// lx_tb_main.cpp : test selection, DUT choice and verdict
// =============================================================================

#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "lx_bench.h"
#include "lx_dut.h"
#include "lx_tests.h"

using namespace lxtb;

namespace {

const std::set<std::string> kMainOptions = {"name", "scenario", "seed", "params", "model-only", "dump", "verbose"};

bool parse_params(const std::string& text, lx::Params& params) {
  int ports = 0, classes = 0, slot_cycles = 0, planes = 1;
  const int fields = sscanf(text.c_str(), "%d_%d_%d_%d", &ports, &classes, &slot_cycles, &planes);
  if (fields != 3 && fields != 4 &&
      sscanf(text.c_str(), "%d/%d/%d", &ports, &classes, &slot_cycles) != 3) {
    return false;
  }
  if (ports < 8 || ports > 64 || classes < 1 || classes > 4 || slot_cycles < 10 || slot_cycles > 16) return false;
  if (planes != 1 && planes != 2 && planes != 4) return false;
  params.ports       = ports;
  params.classes     = classes;
  params.slot_cycles = slot_cycles;
  params.planes      = planes;
  return true;
}

int verdict(const std::string& name, bool passed, const std::string& reason) {
  if (passed) {
    printf("PASS %s\n", name.c_str());
    return 0;
  }
  printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
  return 1;
}

}  // namespace

int main(int argc, char** argv) {
  Args args;
  std::string error;
  if (!args.parse(argc, argv, error)) return verdict("(arguments)", false, error);

  const std::string name     = args.text("name", args.text("scenario", "unnamed"));
  const std::string scenario = args.text("scenario", "");
  const uint64_t seed        = static_cast<uint64_t>(args.integer("seed", 1));
  const bool model_only      = args.has("model-only");
  const std::string dump     = args.text("dump", "");

  auto found = scenarios().find(scenario);
  if (found == scenarios().end()) {
    std::string known;
    for (const auto& entry : scenarios()) known += " " + entry.first;
    return verdict(name, false, "unknown scenario '" + scenario + "'; known:" + known);
  }

  // Options checked before anything runs
  for (const std::string& key : args.given()) {
    if (!kMainOptions.count(key) && !found->second.options.count(key)) {
      return verdict(name, false, "unknown option --" + key + " for scenario " + scenario);
    }
  }

  // Parameter set: the Verilator build fixes it, the model takes any
  lx::Params params = verilated_dut_available() && !model_only ? verilated_params() : lx::Params();
  const std::string requested = args.text("params", "");
  if (!requested.empty()) {
    lx::Params wanted;
    if (!parse_params(requested, wanted)) return verdict(name, false, "bad --params '" + requested + "'");
    if (verilated_dut_available() && !model_only &&
        (wanted.ports != params.ports || wanted.classes != params.classes ||
         wanted.slot_cycles != params.slot_cycles || wanted.planes != params.planes)) {
      return verdict(name, false, "this binary is built for " + std::to_string(params.ports) + "_" +
                                      std::to_string(params.classes) + "_" + std::to_string(params.slot_cycles) +
                                      (params.planes > 1 ? "_" + std::to_string(params.planes) : std::string()));
    }
    params = wanted;
  }

  std::unique_ptr<Dut> dut;
  if (model_only) {
    dut = make_model_dut(params);
  } else if (verilated_dut_available()) {
    // The HOL bound assertion of lx_mcib_chk holds only where the test checks the bound
    std::vector<char*> dut_argv(argv, argv + argc);
    static char hol_bound_plusarg[] = "+lx_hol_bound";
    if (args.integer("hol-bound", 0) != 0) dut_argv.push_back(hol_bound_plusarg);
    dut = make_verilated_dut(params, static_cast<int>(dut_argv.size()), dut_argv.data());
  } else {
    return verdict(name, false, "this binary has no RTL; run it with --model-only");
  }

  printf("test %s scenario %s params %d_%d_%d%s seed %llu against %s\n", name.c_str(), scenario.c_str(), params.ports,
         params.classes, params.slot_cycles, params.planes > 1 ? strf("_%d", params.planes).c_str() : "",
         static_cast<unsigned long long>(seed), dut->name().c_str());
  Bench bench(params, std::move(dut), seed);
  bench.context.verbose = args.has("verbose");
  if (!dump.empty() && !bench.scoreboard.open_dump(dump)) return verdict(name, false, "cannot write " + dump);

  const bool passed = found->second.run(bench, args) && bench.ok();
  bench.print_output_load();
  const std::vector<std::string> unused = args.unused();
  if (passed && !unused.empty()) return verdict(name, false, "option --" + unused.front() + " was never read");
  if (!passed && !bench.context.failed) bench.context.fail("scenario returned failure without a reason");
  printf("cycles %lld digest %016llx\n", static_cast<long long>(bench.context.cycle),
         static_cast<unsigned long long>(bench.digest));
  return verdict(name, passed, bench.context.failure);
}
