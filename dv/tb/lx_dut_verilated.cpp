// =============================================================================
// lx_dut_verilated.cpp : Verilator model of lx_top behind the pin view
// =============================================================================

#include "lx_dut.h"

#ifdef LX_TB_VERILATED

#include <type_traits>

#include "Vlx_top.h"
#include "verilated.h"

namespace lxtb {

namespace {

// ---- Bit access on Verilator port types ---------------------------------------

template <typename T>
uint64_t read_bits(const T& value, int lsb, int width) {
  if constexpr (std::is_integral<T>::value) {
    const uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    return (static_cast<uint64_t>(value) >> lsb) & mask;
  } else {
    // Fields are at most 32 bits wide, so two words hold any of them.
    const int word  = lsb / 32;
    const int shift = lsb % 32;
    uint64_t pair   = value[word];
    if (shift + width > 32) pair |= static_cast<uint64_t>(value[word + 1]) << 32;
    return (pair >> shift) & ((1ull << width) - 1);
  }
}

class VerilatedDut : public Dut {
 public:
  VerilatedDut(const lx::Params& params, int argc, char** argv) : params_(params) {
    context_.reset(new VerilatedContext);
    context_->fatalOnError(false);
    context_->commandArgs(argc, argv);
    top_.reset(new Vlx_top(context_.get(), "top"));

    // Clock a few cycles with rst_n high before the first compared cycle. Verilator models an
    // asynchronous reset as an edge, so the reset synchronizer must hold 1 from its random start
    // for the first low cycle of rst_n to reach every flop at once, as it does in silicon.
    top_->clk         = 0;
    top_->rst_n       = 1;
    top_->slot_sync_i = 0;
    for (int port = 0; port < params_.ports; ++port) top_->ctl_word_i[port] = 0x07070707u;
    context_->assertOn(false);
    top_->eval();
    for (int cycle = 0; cycle < 3; ++cycle) {
      top_->clk = 1;
      top_->eval();
      top_->clk = 0;
      top_->eval();
    }
    context_->assertOn(true);
  }

  ~VerilatedDut() override { top_->final(); }

  std::string name() const override { return "rtl"; }

  void eval(const DutInputs& inputs, DutOutputs& outputs) override {
    top_->clk         = 0;
    top_->rst_n       = inputs.rst_n;
    top_->slot_sync_i = inputs.sync_pin;
    for (int port = 0; port < params_.ports; ++port) top_->ctl_word_i[port] = inputs.ctl[port];
    top_->apb_psel_i    = inputs.psel;
    top_->apb_penable_i = inputs.penable;
    top_->apb_pwrite_i  = inputs.pwrite;
    top_->apb_paddr_i   = inputs.paddr;
    top_->apb_pwdata_i  = inputs.pwdata;
    top_->apb_pstrb_i   = inputs.pstrb;
    top_->apb_pprot_i   = inputs.pprot;
    top_->eval();
    context_->timeInc(1);

    for (int port = 0; port < params_.ports; ++port) {
      outputs.link.gnt[port]    = static_cast<uint32_t>(read_bits(top_->gnt_word_o, 32 * port, 32));
      outputs.link.select[port] = static_cast<uint8_t>(read_bits(top_->xcfg_select_o, 6 * port, 6));
      outputs.link.parity[port] = static_cast<uint8_t>(read_bits(top_->xcfg_parity_o, port, 1));
    }
    outputs.link.xcfg_valid = top_->xcfg_valid_o & 1;
    for (int plane = 0; plane < params_.planes; ++plane) {
      for (int port = 0; port < params_.ports; ++port) {
        const int index = params_.ports * plane + port;
        outputs.link.plane_select[plane][port] = static_cast<uint8_t>(read_bits(top_->xcfg_select_o, 6 * index, 6));
        outputs.link.plane_parity[plane][port] = static_cast<uint8_t>(read_bits(top_->xcfg_parity_o, index, 1));
      }
      outputs.link.plane_valid[plane] = (top_->xcfg_valid_o >> plane) & 1;
    }
    outputs.link.irq        = top_->irq_o;
    outputs.prdata          = top_->apb_prdata_o;
    outputs.pready          = top_->apb_pready_o;
    outputs.pslverr         = top_->apb_pslverr_o;
  }

  void clock() override {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  std::string error() const override {
    if (context_->gotError()) return "design reported an error (assertion)";
    if (context_->gotFinish()) return "design called $finish";
    return std::string();
  }

 private:
  lx::Params params_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlx_top> top_;
};

}  // namespace

std::unique_ptr<Dut> make_verilated_dut(const lx::Params& params, int argc, char** argv) {
  return std::unique_ptr<Dut>(new VerilatedDut(params, argc, argv));
}

bool verilated_dut_available() { return true; }

lx::Params verilated_params() {
  lx::Params params;
  params.ports       = LX_TB_PORTS;
  params.classes     = LX_TB_CLASSES;
  params.slot_cycles = LX_TB_SLOT_CYCLES;
#ifdef LX_TB_PLANES
  params.planes = LX_TB_PLANES;
#endif
  return params;
}

}  // namespace lxtb

#else

namespace lxtb {

std::unique_ptr<Dut> make_verilated_dut(const lx::Params&, int, char**) { return nullptr; }
bool verilated_dut_available() { return false; }
lx::Params verilated_params() { return lx::Params(); }

}  // namespace lxtb

#endif
