// Register file of dct_cfg at the rise and fall of LOCKED and across a bank swap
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

// Table port fields of dct_tbl_req_t, dct_tbl_rsp_t and dct_walk_rsp_t
constexpr int REQ_VALID_BIT = 53;
constexpr int REQ_OP_LSB = 50;
constexpr int REQ_BANK_BIT = 48;
constexpr int REQ_IN_USE_BIT = 47;
constexpr int DONE_BIT = 33;
constexpr uint32_t OP_READ = 0;
constexpr uint32_t OP_WALK = 4;
constexpr uint64_t WALK_CYCLES = 5;
constexpr uint64_t TABLE_CYCLES = 2;
constexpr uint32_t TABLE_WORD = 0x5EC0DA7Au;

struct Port {
  bool valid = false;
  uint32_t op = 0;
  bool bank = false;
  bool in_use = false;
};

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

  // assertion messages carry the bench cycle, and the next round starts at 0
  ~Bench() { context_->time(0); }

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
  const Port& port(uint64_t t) const { return port_seen_.at(t); }
  void set_exchange(bool exchange) { top_->lnk_cfg_exchange = exchange; }

  bool rises = false;
  uint64_t edge = ~uint64_t{0};
  int checks = 0;
  int failures = 0;

  // Table port, answered only when table_port is set. A walk ends WALK_CYCLES
  // after its request with walk_state, and a table transfer in the first cycle
  // from both TABLE_CYCLES after its request and table_hold.
  bool table_port = false;
  uint32_t walk_state = 0;
  uint64_t table_hold = 0;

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
    top_->mem_cfg_rsp = 0;
    top_->mem_cfg_walk = 0;
    top_->clk = 0;
    top_->eval();
    answer_table(t);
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

  void answer_table(uint64_t t) {
    uint64_t request = top_->cfg_mem_req;
    port_now_.valid = (request >> REQ_VALID_BIT) & 1;
    port_now_.op = static_cast<uint32_t>(request >> REQ_OP_LSB) & 7u;
    port_now_.bank = (request >> REQ_BANK_BIT) & 1;
    port_now_.in_use = (request >> REQ_IN_USE_BIT) & 1;
    if (port_now_.valid && !port_busy_) port_from_ = t;
    bool walk = port_now_.op == OP_WALK;
    port_done_ = table_port && port_now_.valid &&
                 (walk ? t >= port_from_ + WALK_CYCLES : t >= port_from_ + TABLE_CYCLES && t >= table_hold);
    if (!port_done_) return;
    top_->mem_cfg_rsp = (uint64_t{1} << DONE_BIT) | (walk ? 0u : TABLE_WORD);
    if (walk) top_->mem_cfg_walk = (uint64_t{1} << DONE_BIT) | walk_state;
    top_->eval();
  }

  void clock() {
    context_->time(cycle_);
    port_seen_.push_back(port_now_);
    port_busy_ = port_now_.valid && !port_done_;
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
  Port port_now_;
  bool port_busy_ = false;
  bool port_done_ = false;
  uint64_t port_from_ = 0;
  std::vector<Port> port_seen_;
};

std::string offset_name(int d) { return d < 0 ? "t-" + std::to_string(-d) : "t+" + std::to_string(d); }

constexpr uint64_t kAccess = 100;

// Swaps at the BC0 crossings 20 (orbit 0x41) and 40 (orbit 0x42)
constexpr uint64_t DRAIN_XINGS = 9;
constexpr uint64_t kFirstSwap = 20;
constexpr uint64_t kSecondSwap = 40;
constexpr uint32_t kFirstOrbit = 0x41;
constexpr uint32_t kSecondOrbit = 0x42;

uint64_t phase0(uint64_t j) { return PHASES * j + 1; }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08X", value);
  return text;
}

// COMMIT_CRC of a walk that ends in the given register state, followed by the
// shadow PARAM block at its reset values with a new EPOCH
uint32_t commit_crc(uint32_t state, uint32_t epoch) {
  const uint32_t words[] = {epoch, 4, 0x10, 0x20, 8, 0x60, 1, 16, 0, 8, 8, 0x20};
  uint32_t crc = state;
  for (uint32_t word : words) {
    for (int byte = 0; byte < 4; ++byte) {
      crc ^= (word >> (8 * byte)) & 0xFFu;
      for (int i = 0; i < 8; ++i) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    }
  }
  return ~crc;
}

// A commit of the shadow bank (1 = B) with access cycles from a to a + 9
void commit_shadow(Bench& bench, uint64_t access, bool bank, uint32_t orbit, uint32_t epoch) {
  uint16_t param = bank ? DCT_REG_PARAM_B : DCT_REG_PARAM_A;
  Response write = bench.apb(access, static_cast<uint16_t>(param + DCT_PAR_EPOCH), true, epoch);
  bench.check(!write.slverr, "shadow EPOCH write refused");
  bench.apb(access + 3, DCT_REG_COMMIT_CRC, true, commit_crc(bench.walk_state, epoch));
  bench.apb(access + 6, DCT_REG_COMMIT_ORBIT, true, orbit);
  Response command = bench.apb(access + 9, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_COMMIT);
  bench.check(!command.slverr, "COMMIT refused");
}

void expect_status(Bench& bench, uint64_t access, uint32_t mask, uint32_t want, const std::string& what) {
  Response status = bench.apb(access, DCT_REG_CFG_STATUS, false);
  bench.check((status.rdata & mask) == want, "CFG_STATUS " + hex(status.rdata) + " " + what);
}

// A read of JET_A or JET_B with access cycle P0_s + d, held at the table port
// until P0_s + 3, around the swap at crossing 40 that makes bank A active again.
// Bank A is in use from P0_s, and bank B all along, as active and then draining.
void read_across_swap(Bench& bench, bool rollback, bool read_new, int d) {
  bench.table_port = true;
  bench.walk_state = 0x1D0F5A3Cu;
  uint64_t first = phase0(kFirstSwap);
  uint64_t swap = phase0(kSecondSwap);

  // bank B active, drain over
  commit_shadow(bench, 10, true, kFirstOrbit, 0x21);
  expect_status(bench, 100, DCT_CFG_STATUS_ARMED, DCT_CFG_STATUS_ARMED, "without ARMED before the first swap");
  uint32_t idle = DCT_CFG_STATUS_ACTIVE | DCT_CFG_STATUS_SHADOW_IN_USE | DCT_CFG_STATUS_BUSY;
  expect_status(bench, phase0(kFirstSwap + DRAIN_XINGS) + 1, idle, DCT_CFG_STATUS_ACTIVE,
                "after the drain of the first swap");

  // second swap, back to bank A
  if (rollback) {
    Response command = bench.apb(first + 90, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_ROLLBACK);
    bench.check(!command.slverr, "ROLLBACK refused");
    expect_status(bench, swap - 20, DCT_CFG_STATUS_ROLLBACK_PENDING, DCT_CFG_STATUS_ROLLBACK_PENDING,
                  "without ROLLBACK_PENDING");
  } else {
    commit_shadow(bench, first + 90, false, kSecondOrbit, 0x42);
    expect_status(bench, swap - 20, DCT_CFG_STATUS_ARMED, DCT_CFG_STATUS_ARMED, "without ARMED");
  }

  bench.table_hold = swap + 3;
  bool bank = !read_new;
  uint16_t address = static_cast<uint16_t>((bank ? DCT_WIN_JET_B : DCT_WIN_JET_A) + 5 * DCT_ROW_STRIDE + 8);
  uint64_t access = swap + d;
  Response read = bench.apb(access, address, false);
  bench.check(!read.slverr && read.rdata == TABLE_WORD, "table read returns " + hex(read.rdata));
  bench.check(bench.port(swap).valid && bench.port(swap).op == OP_READ && bench.port(swap).bank == bank,
              "the read does not wait at the table port in P0_s");
  for (uint64_t t = access; t < read.ready; ++t) {
    const Port& port = bench.port(t);
    if (!port.valid) continue;
    bool want = read_new ? t >= swap : true;
    bench.check(port.in_use == want, "in_use " + std::to_string(port.in_use) + " in P0_s" +
                                         (t < swap ? "-" : "+") + std::to_string(t < swap ? swap - t : t - swap) +
                                         ", expected " + std::to_string(want));
  }

  uint32_t result = rollback ? DCT_RESULT_ROLLBACK : DCT_RESULT_OK;
  Response status = bench.apb(read.ready + 2, DCT_REG_CFG_STATUS, false);
  bench.check((status.rdata & (DCT_CFG_STATUS_ACTIVE | DCT_CFG_STATUS_SHADOW_IN_USE)) == DCT_CFG_STATUS_SHADOW_IN_USE &&
                  DCT_CFG_STATUS_RESULT(status.rdata) == result,
              "CFG_STATUS " + hex(status.rdata) + " after the second swap");
}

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

  // A table read waiting at the port across a commit swap and a rollback swap
  for (bool rollback : {false, true}) {
    for (bool read_new : {true, false}) {
      for (int d : {-4, -3, -2}) {
        std::string name = std::string("in_use_") + (rollback ? "rollback_" : "commit_") +
                           (read_new ? "new_" : "old_") + "P0s" + std::to_string(d);
        list.emplace_back(name, [rollback, read_new, d](Bench& bench) { read_across_swap(bench, rollback, read_new, d); });
      }
    }
  }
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
  std::printf("dct_cfg register file: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
