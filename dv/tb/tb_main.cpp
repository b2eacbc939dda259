// Entry point of the dct_top testbench

#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "Vdct_top.h"
#include "bench.h"
#include "model_hardware.h"
#include "verilated.h"

namespace tb {
bool run_test(Bench& bench);

namespace {

// The exchange outputs, where the design has them
template <typename Top>
auto read_exchange(const Top& top, PortsOut& out, int) -> decltype(top.hx_valid, void()) {
  out.hx_valid = static_cast<uint32_t>(top.hx_valid);
  for (int j = 0; j < kMaxExchangeLanes && 2 * j + 1 < static_cast<int>(sizeof(top.hx_data) / 4); ++j)
    out.hx_data[j] = (uint64_t(top.hx_data[2 * j + 1]) << 32) | top.hx_data[2 * j];
}
template <typename Top>
void read_exchange(const Top&, PortsOut&, long) {}

template <typename Top>
constexpr auto exchange_ports(int) -> decltype(std::declval<Top>().hx_valid, bool()) {
  return true;
}
template <typename Top>
constexpr bool exchange_ports(long) {
  return false;
}

class TopHardware : public ModelHardware<Vdct_top> {
 public:
  TopHardware(const Options& options, int argc, char** argv) : ModelHardware(options, argc, argv) { power_up(); }

  int chips() const override { return 1; }
  void set_inputs(int, const PortsIn& in) override {
    top_->rst_n = in.rst_n;
    top_->lane_valid = in.lane_valid;
    for (int l = 0; l < kLanes; ++l) {
      top_->lane_data[2 * l] = static_cast<uint32_t>(in.lane_data[l]);
      top_->lane_data[2 * l + 1] = static_cast<uint32_t>(in.lane_data[l] >> 32);
    }
    top_->psel = in.psel;
    top_->penable = in.penable;
    top_->paddr = in.paddr;
    top_->pwrite = in.pwrite;
    top_->pwdata = in.pwdata;
    top_->pstrb = in.pstrb;
    top_->pprot = in.pprot;
  }
  void get_outputs(int, PortsOut& out) const override {
    out.out_valid = top_->out_valid;
    out.out_data[0] = (uint64_t(top_->out_data[1]) << 32) | top_->out_data[0];
    out.out_data[1] = (uint64_t(top_->out_data[3]) << 32) | top_->out_data[2];
    out.pready = top_->pready;
    out.prdata = top_->prdata;
    out.pslverr = top_->pslverr;
    out.irq = top_->irq;
    read_exchange(*top_, out, 0);
  }
  bool has_exchange() const override { return exchange_ports<Vdct_top>(0); }

 private:
  static constexpr int kLanes = (TB_CORE + 8) * (TB_CORE + 8) / 16;
};

}  // namespace
}  // namespace tb

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  tb::Options options = tb::parse_options(argc, argv);
  if (options.test.empty()) {
    std::printf("ERROR: no +test=NAME given\n");
    return 1;
  }
  std::printf("%s seed %llu, CORE %d, EGM_EN %d\n", options.test.c_str(),
              static_cast<unsigned long long>(options.seed), TB_CORE, TB_EGM_EN);

  tb::TopHardware hardware(options, argc, argv);
  tb::Bench bench(options, hardware);
  if (!tb::run_test(bench)) return 1;
  return bench.finish();
}
