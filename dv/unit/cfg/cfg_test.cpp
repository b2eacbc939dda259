// Register file of dct_cfg at the rise and fall of LOCKED
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vtb.h"
#include "dct_regs.h"
#include "verilated.h"

namespace {

constexpr uint64_t PHASES = 9;
constexpr uint32_t ORBIT_LEN = 20;

// HX_CTRL: TX_EN in bits 7:0 (reset all ones), RX_EN in 15:8, HOP in 20:16, and
// LINK_STATUS.EXCHANGE in bit 2
constexpr uint16_t REG_HX_CTRL = 0x0038;
constexpr uint32_t HX_CTRL_RESET = 0x000000FFu;
constexpr uint32_t HX_CTRL_MASK = 0x001FFFFFu;
constexpr uint32_t LINK_STATUS_EXCHANGE = 1u << 2;

struct Response {
  bool slverr = false;
  uint32_t rdata = 0;
  uint64_t ready = 0;  // cycle of pready
};

// LOCKED is the link's lnk_cfg_locked, a step at cycle edge: 1 from edge on for a
// rise, 0 from edge on for a fall. The crossing timing runs as in dct_lnk_timing,
// with crossing j issued in cycle 9j while LOCKED is 1 and its phase 0 in 9j + 1.
class Bench {
 public:
  Bench(VerilatedContext* context, std::string name)
      : top_(std::make_unique<Vtb>(context)), context_(context), name_(std::move(name)) {
    errors_at_start_ = context->errorCount();
    reset();
  }

  bool locked(uint64_t t) const { return rises ? t >= edge : t < edge; }

  // one transfer with access cycle a
  Response apb(uint64_t access, uint16_t addr, bool write, uint32_t data = 0, uint8_t strb = 0xF) {
    if (cycle_ + 1 > access) check(false, "transfer asked for a past access cycle");
    while (cycle_ + 1 < access) step();
    top_->paddr = addr;
    top_->pwrite = write;
    top_->pwdata = data;
    top_->pstrb = write ? strb : 0;
    top_->psel = 1;
    top_->penable = 0;
    step();
    top_->penable = 1;
    Response response;
    for (int wait = 0; wait < 100; ++wait) {
      bool ready = drive_and_settle();
      if (ready) {
        response.slverr = top_->pslverr;
        response.rdata = top_->prdata;
        response.ready = cycle_;
        clock();
        top_->psel = 0;
        top_->penable = 0;
        return response;
      }
      clock();
    }
    check(false, "no pready");
    return response;
  }

  void run_to(uint64_t t) {
    while (cycle_ < t) step();
  }

  void check(bool ok, const std::string& what) {
    ++checks;
    if (!ok) {
      ++failures;
      std::printf("  %s: %s\n", name_.c_str(), what.c_str());
    }
  }

  bool passed() const { return failures == 0 && context_->errorCount() == errors_at_start_; }
  int assertion_errors() const { return context_->errorCount() - errors_at_start_; }
  uint64_t cycle() const { return cycle_; }
  const std::vector<bool>& resync_seen() const { return resync_seen_; }
  const std::vector<uint32_t>& hx_ctrl_seen() const { return hx_ctrl_seen_; }
  void set_exchange(bool exchange) { top_->lnk_cfg_exchange = exchange; }

  bool rises = false;
  uint64_t edge = ~uint64_t{0};
  int checks = 0;
  int failures = 0;

 private:
  void reset() {
    top_->rst_n = 0;
    top_->psel = 0;
    top_->penable = 0;
    top_->paddr = 0;
    top_->pwrite = 0;
    top_->pwdata = 0;
    top_->pstrb = 0;
    top_->pprot = 0;
    top_->lnk_cfg_issue_bc0 = 0;
    top_->lnk_cfg_issue_orbit = 0;
    top_->lnk_cfg_locked = 0;
    top_->lnk_cfg_seeking = 0;
    top_->lnk_cfg_force_pending = 0;
    top_->lnk_cfg_exchange = 0;
    top_->lnk_cfg_aligned = 0;
    top_->lnk_all_timing = uint64_t{8} << 36;
    top_->mem_cfg_rsp = 0;
    top_->mem_cfg_walk = 0;
    top_->mem_cfg_scrub_ue = 0;
    top_->mem_cfg_scrub_ue_bank = 0;
    top_->mem_all_clear_done = 0;
    top_->mon_cfg_rsp = 0;
    top_->spy_cfg_rsp = 0;
    for (int i = 0; i < 4; ++i) {
      top_->clk = 0;
      top_->eval();
      top_->clk = 1;
      top_->eval();
    }
    top_->rst_n = 1;
    cycle_ = 0;
  }

  // Inputs of the cycle, then pready as it stands before the edge
  bool drive_and_settle() {
    uint64_t t = cycle_;
    int phase = t % PHASES == 0 ? 8 : static_cast<int>(t % PHASES) - 1;
    uint64_t j = t / PHASES;
    bool issue = phase == 8 && locked(t);
    uint32_t bcn = static_cast<uint32_t>(j % ORBIT_LEN);
    uint32_t orbit = static_cast<uint32_t>(j / ORBIT_LEN) + 0x40;
    top_->lnk_all_timing = (uint64_t{running_} << 40) | (uint64_t(phase) << 36) | (uint64_t{bcn_} << 24) | orbit_;
    top_->lnk_cfg_issue_bc0 = issue && bcn == 0;
    top_->lnk_cfg_issue_orbit = orbit;
    top_->lnk_cfg_locked = locked(t);
    top_->mem_all_clear_done = t >= 2;
    top_->clk = 0;
    top_->eval();
    if (phase == 8) {
      next_running_ = issue;
      next_bcn_ = issue ? bcn : bcn_;
      next_orbit_ = issue ? orbit : orbit_;
    } else {
      next_running_ = running_;
      next_bcn_ = bcn_;
      next_orbit_ = orbit_;
    }
    return top_->pready;
  }

  void clock() {
    resync_seen_.push_back(top_->cfg_lnk_resync);
    hx_ctrl_seen_.push_back(top_->cfg_lnk_hx_tx_en | (uint32_t{top_->cfg_lnk_hx_rx_en} << 8) |
                            (uint32_t{top_->cfg_lnk_hx_hop} << 16));
    top_->clk = 1;
    top_->eval();
    running_ = next_running_;
    bcn_ = next_bcn_;
    orbit_ = next_orbit_;
    ++cycle_;
  }

  void step() {
    drive_and_settle();
    clock();
  }

  std::unique_ptr<Vtb> top_;
  VerilatedContext* context_;
  std::string name_;
  int errors_at_start_ = 0;
  uint64_t cycle_ = 0;
  bool running_ = false;
  uint32_t bcn_ = 0;
  uint32_t orbit_ = 0;
  bool next_running_ = false;
  uint32_t next_bcn_ = 0;
  uint32_t next_orbit_ = 0;
  std::vector<bool> resync_seen_;
  std::vector<uint32_t> hx_ctrl_seen_;
};

std::string offset_name(int d) { return d < 0 ? "t-" + std::to_string(-d) : "t+" + std::to_string(d); }

constexpr uint64_t kAccess = 100;

using Round = std::function<void(Bench&)>;

std::vector<std::pair<std::string, Round>> rounds() {
  std::vector<std::pair<std::string, Round>> list;

  // A read of LINK_STATUS with access cycle t returns LOCKED as it is in t
  for (bool rises : {false, true}) {
    for (int d : {-1, 0, 1, 2}) {
      std::string name = std::string(rises ? "link_status_rise_" : "link_status_fall_") + offset_name(d);
      list.emplace_back(name, [rises, d](Bench& bench) {
        bench.rises = rises;
        bench.edge = kAccess + d;
        Response read = bench.apb(kAccess, DCT_REG_LINK_STATUS, false);
        bool want = bench.locked(kAccess);
        bench.check(!read.slverr && ((read.rdata & DCT_LINK_STATUS_LOCKED) != 0) == want,
                    "LINK_STATUS 0x" + std::to_string(read.rdata) + " with LOCKED " + std::to_string(want) +
                        " in its access cycle");
        bench.check(read.ready == kAccess + 1, "pready in cycle " + std::to_string(read.ready));
      });
    }
  }

  // COMMIT sees LOCKED in the same way. An accepted commit is failed with RESYNC
  // in the first cycle f in which LOCKED reads 0 and shows it from f + 1, which a
  // CFG_STATUS read in t + 3 sees for f up to t + 2.
  for (bool rises : {false, true}) {
    for (int d : {-1, 0, 1, 2, 3}) {
      if (rises && d > 1) continue;
      std::string name = std::string(rises ? "commit_rise_" : "commit_fall_") + offset_name(d);
      list.emplace_back(name, [rises, d](Bench& bench) {
        bench.rises = rises;
        bench.edge = kAccess + d;
        Response command = bench.apb(kAccess, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_COMMIT);
        bool accepted = bench.locked(kAccess);
        bench.check(command.slverr != accepted, std::string("COMMIT ") + (command.slverr ? "refused" : "accepted") +
                                                    " with LOCKED " + std::to_string(accepted) + " in its access cycle");
        Response status = bench.apb(kAccess + 3, DCT_REG_CFG_STATUS, false);
        bool failed = accepted && !rises && bench.edge + 1 <= kAccess + 3;
        bool busy = accepted && !failed;
        uint32_t result = failed ? DCT_RESULT_RESYNC : DCT_RESULT_NONE;
        bench.check(((status.rdata & DCT_CFG_STATUS_BUSY) != 0) == busy &&
                        DCT_CFG_STATUS_RESULT(status.rdata) == result,
                    "CFG_STATUS in t + 3 reads BUSY " + std::to_string((status.rdata >> 1) & 1) + " RESULT " +
                        std::to_string(DCT_CFG_STATUS_RESULT(status.rdata)) + ", expected " + std::to_string(busy) +
                        " and " + std::to_string(result));
        if (accepted && !rises) {
          Response later = bench.apb(kAccess + 20, DCT_REG_CFG_STATUS, false);
          bench.check(!(later.rdata & DCT_CFG_STATUS_BUSY) && DCT_CFG_STATUS_RESULT(later.rdata) == DCT_RESULT_RESYNC,
                      "CFG_STATUS in t + 20 without RESULT RESYNC");
        }
      });
    }
  }

  // A shadow PARAM write with access w after the fall in f: refused while BUSY,
  // that is up to w = f, and taken from the unlock U = f + 1
  for (int d : {1, 0, -1, -2, -3}) {
    list.emplace_back("shadow_write_U" + offset_name(-d - 1).substr(1), [d](Bench& bench) {
      bench.edge = kAccess + d;
      Response command = bench.apb(40, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_COMMIT);
      bench.check(!command.slverr, "COMMIT refused");
      uint16_t address = static_cast<uint16_t>(DCT_REG_PARAM_B + DCT_PAR_EPOCH);
      Response write = bench.apb(kAccess, address, true, 0x5A);
      bool refused = kAccess <= bench.edge;
      bench.check(write.slverr == refused, std::string("EPOCH write ") + (write.slverr ? "refused" : "taken"));
      Response read = bench.apb(kAccess + 3, address, false);
      uint32_t want = refused ? 0u : 0x5Au;
      bench.check((read.rdata & 0xFFu) == want, "EPOCH reads 0x" + std::to_string(read.rdata));
    });
  }

  // RESYNC with access a reaches the link in a + 1, where it takes effect
  list.emplace_back("resync_strobe", [](Bench& bench) {
    bench.edge = kAccess + 2;
    Response write = bench.apb(kAccess, DCT_REG_LINK_CTRL, true, DCT_LINK_CTRL_RESYNC);
    bench.check(!write.slverr, "RESYNC refused");
    bench.run_to(kAccess + 10);
    const auto& seen = bench.resync_seen();
    for (uint64_t t = kAccess - 5; t < kAccess + 10; ++t)
      bench.check(seen[t] == (t == kAccess + 1), "cfg_lnk_resync " + std::to_string(seen[t]) + " in cycle a" +
                                                     (t < kAccess ? "-" : "+") +
                                                     std::to_string(t < kAccess ? kAccess - t : t - kAccess));
  });
  // HX_CTRL: reset value, strobed bytes only, the link outputs from a + 1, and
  // LINK_STATUS.EXCHANGE
  list.emplace_back("hx_ctrl", [](Bench& bench) {
    Response read = bench.apb(20, REG_HX_CTRL, false);
    bench.check(!read.slverr && read.rdata == HX_CTRL_RESET, "HX_CTRL after reset reads 0x" + std::to_string(read.rdata));
    struct Write {
      uint32_t data;
      uint8_t strb;
    };
    uint32_t value = HX_CTRL_RESET;
    uint64_t access = 40;
    for (Write write : {Write{0xFFFFFFFFu, 0x4}, Write{0x12345678u, 0xF}, Write{0x00000000u, 0x1},
                        Write{0xA5A5A5A5u, 0x2}, Write{0xFFFFFFFFu, 0x8}, Write{0x00E0FF00u, 0x6}}) {
      uint32_t before = value;
      for (int byte = 0; byte < 4; ++byte) {
        uint32_t mask = 0xFFu << (8 * byte);
        if (write.strb >> byte & 1) value = (value & ~mask) | (write.data & mask);
      }
      value &= HX_CTRL_MASK;
      Response response = bench.apb(access, REG_HX_CTRL, true, write.data, write.strb);
      bench.check(!response.slverr, "HX_CTRL write refused");
      Response back = bench.apb(access + 3, REG_HX_CTRL, false);
      bench.check(back.rdata == value, "HX_CTRL reads 0x" + std::to_string(back.rdata) + ", expected 0x" +
                                           std::to_string(value));
      const auto& seen = bench.hx_ctrl_seen();
      bench.check(seen[access] == before && seen[access + 1] == value,
                  "link outputs 0x" + std::to_string(seen[access]) + " in a and 0x" + std::to_string(seen[access + 1]) +
                      " in a + 1, expected 0x" + std::to_string(before) + " and 0x" + std::to_string(value));
      access += 10;
    }
    for (bool exchange : {true, false}) {
      bench.set_exchange(exchange);
      Response status = bench.apb(access, DCT_REG_LINK_STATUS, false);
      bench.check(((status.rdata & LINK_STATUS_EXCHANGE) != 0) == exchange,
                  "LINK_STATUS.EXCHANGE with lnk_cfg_exchange " + std::to_string(exchange));
      access += 10;
    }
  });
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);

  int passed = 0;
  int failed = 0;
  for (const auto& [name, round] : rounds()) {
    Bench bench(context.get(), name);
    round(bench);
    bool ok = bench.passed() && bench.checks > 0;
    std::printf("%s %s: %d checks, %d failed, %d assertion errors\n", ok ? "PASS" : "FAIL", name.c_str(),
                bench.checks, bench.failures, bench.assertion_errors());
    ok ? ++passed : ++failed;
  }
  std::printf("dct_cfg at LOCKED: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
