// =============================================================================
// lx_dut.h : pin-level view of lx_top for the harness
// =============================================================================

#ifndef LX_DUT_H
#define LX_DUT_H

#include <cstdint>
#include <memory>
#include <string>

#include "lx_model.h"

namespace lxtb {

// ---- Pins --------------------------------------------------------------------

struct DutInputs {
  bool rst_n    = false;
  bool sync_pin = false;
  std::array<uint32_t, lx::kMaxPorts> ctl{};
  bool psel      = false;
  bool penable   = false;
  bool pwrite    = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb  = 0;
  uint8_t pprot  = 0;
};

struct DutOutputs {
  lx::CycleOut link;
  uint32_t prdata = 0;
  bool pready     = false;
  bool pslverr    = false;
};

// ---- Device under test -------------------------------------------------------

// eval() settles the outputs of the current cycle from its inputs, clock() applies the rising edge
// that ends the cycle.
class Dut {
 public:
  virtual ~Dut() = default;
  virtual std::string name() const = 0;
  virtual void eval(const DutInputs& inputs, DutOutputs& outputs) = 0;
  virtual void clock() = 0;
  // Non-empty once the design reported an assertion failure or a $finish.
  virtual std::string error() const { return std::string(); }
};

std::unique_ptr<Dut> make_model_dut(const lx::Params& params);
std::unique_ptr<Dut> make_verilated_dut(const lx::Params& params, int argc, char** argv);
bool verilated_dut_available();
lx::Params verilated_params();

}  // namespace lxtb

#endif  // LX_DUT_H
