// A Verilated model behind the Hardware interface
#pragma once

#include <memory>

#include "bench.h"
#include "ports.h"
#include "verilated.h"

namespace tb {

// The context, the clock and the power-up of a Verilated top. The class of a
// top adds its port mapping and calls power_up() from its constructor.
template <typename Top>
class ModelHardware : public Hardware {
 public:
  ModelHardware(const Options& options, int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(options.seed & 0x7FFFFFFF));
    top_.reset(new Top(context_.get()));

    // Assertions wake up after the first clock edges of the power-up reset. Before
    // that the synchronized reset inside the block still holds its random value.
    context_->assertOn(false);
  }
  ~ModelHardware() override { top_->final(); }

  void eval() override { top_->eval(); }
  void eval_low() override {
    top_->clk = 0;
    top_->eval();
  }
  void eval_high() override {
    top_->clk = 1;
    context_->timeInc(1);
    top_->eval();
    context_->timeInc(1);
  }
  VerilatedContext& context() override { return *context_; }

 protected:
  // every input low, and the SRAMs register and fill at the first eval
  void power_up() {
    top_->clk = 0;
    for (int chip = 0; chip < chips(); ++chip) set_inputs(chip, PortsIn{});
    top_->eval();
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Top> top_;
};

}  // namespace tb
