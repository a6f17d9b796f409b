// =============================================================================
// lx_dut_model.cpp : second model instance standing in for the RTL
// =============================================================================

#include "lx_dut.h"

namespace lxtb {

namespace {

class ModelDut : public Dut {
 public:
  explicit ModelDut(const lx::Params& params) : model_(params) { model_.set_record_matchings(false); }

  std::string name() const override { return "model"; }

  void eval(const DutInputs& inputs, DutOutputs& outputs) override {
    const bool access = inputs.psel && inputs.penable;
    outputs.pready    = access ? model_.pready(inputs.paddr, inputs.pwrite) : false;
    outputs.pslverr   = access && outputs.pready ? model_.pslverr(inputs.paddr, inputs.pwrite) : false;
    outputs.prdata    = access && outputs.pready && !inputs.pwrite ? model_.read(inputs.paddr) : 0;

    lx::CycleIn cycle;
    cycle.rst_n     = inputs.rst_n;
    cycle.sync_pin  = inputs.sync_pin;
    cycle.ctl       = inputs.ctl;
    cycle.apb_write = access && outputs.pready && inputs.pwrite;
    cycle.apb_read  = access && outputs.pready && !inputs.pwrite;
    cycle.apb_addr  = inputs.paddr;
    cycle.apb_wdata = inputs.pwdata;
    cycle.apb_strb  = inputs.pstrb;
    model_.step(cycle, outputs.link);
  }

  void clock() override {}

 private:
  lx::Model model_;
};

}  // namespace

std::unique_ptr<Dut> make_model_dut(const lx::Params& params) {
  return std::unique_ptr<Dut>(new ModelDut(params));
}

}  // namespace lxtb
