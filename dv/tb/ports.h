// Port values of one dct_top and the simulated design that holds it
#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "dct_model.h"

class VerilatedContext;

namespace tb {

constexpr int kMaxExchangeLanes = 20;

struct PortsIn {
  bool rst_n = false;
  uint64_t lane_valid = 0;
  std::array<uint64_t, dct::kMaxLanes> lane_data{};
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

struct PortsOut {
  uint8_t out_valid = 0;
  std::array<uint64_t, 2> out_data{};
  bool pready = false;
  uint32_t prdata = 0;
  bool pslverr = false;
  bool irq = false;
  // exchange outputs, zero in a design without them
  uint32_t hx_valid = 0;
  std::array<uint64_t, kMaxExchangeLanes> hx_data{};
};

// One Verilated model with one or more dct_top instances on a common clock.
// Inputs take effect at the next eval.
class Hardware {
 public:
  virtual ~Hardware() = default;
  virtual int chips() const = 0;
  virtual void set_inputs(int chip, const PortsIn& in) = 0;
  virtual void get_outputs(int chip, PortsOut& out) const = 0;
  // Every edge ends with the clock high, so a lone eval applies an asynchronous
  // reset, eval_low computes the values presented in the coming cycle and
  // eval_high takes the rising edge.
  virtual void eval() = 0;
  virtual void eval_low() = 0;
  virtual void eval_high() = 0;
  virtual VerilatedContext& context() = 0;
  virtual bool has_exchange() const = 0;
};

}  // namespace tb
