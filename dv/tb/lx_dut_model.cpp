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
    // A read completes after one wait state with the contents of that wait state
    const bool access = inputs.psel && inputs.penable;
    const bool waited = inputs.pwrite || read_waited_;
    outputs.pready    = inputs.rst_n && access && waited && model_.pready(inputs.paddr, inputs.pwrite);
    outputs.pslverr   = outputs.pready && model_.pslverr(inputs.paddr, inputs.pwrite);
    outputs.prdata    = outputs.pready && !inputs.pwrite ? read_data_ : 0;
    read_waited_      = access && !inputs.pwrite && !outputs.pready;
    read_data_        = model_.read(inputs.paddr);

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
  bool read_waited_   = false;
  uint32_t read_data_ = 0;
};

}  // namespace

std::unique_ptr<Dut> make_model_dut(const lx::Params& params) {
  return std::unique_ptr<Dut>(new ModelDut(params));
}

}  // namespace lxtb
