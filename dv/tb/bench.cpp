// Top-level testbench of dct_top

#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdlib>

#include "dct_sram_dpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

constexpr uint64_t kApbLimit = 20000;
constexpr int kReportLimit = 6;
constexpr int kLatency = 72;
constexpr int kPhase0AfterWord8 = 2;  // phase 0 of crossing n is A_n + 2
constexpr size_t kDrivenHistory = 9 * 256;
constexpr size_t kSeenHistory = 256;

bool spy_window(uint16_t addr) { return addr >= DCT_REG_SPY_CTRL && addr < DCT_REG_SPY_CTRL + 0x200u; }

}  // namespace

Options parse_options(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&](const char* name) -> const char* {
      std::string prefix = std::string("+") + name + "=";
      return arg.rfind(prefix, 0) == 0 ? argv[i] + prefix.size() : nullptr;
    };
    if (const char* text = value("test")) options.test = text;
    else if (const char* text = value("seed")) options.seed = std::strtoull(text, nullptr, 0);
    else if (const char* text = value("crossings")) options.crossings = std::atoi(text);
    else if (const char* text = value("dump")) options.dump = text;
    else if (const char* text = value("coverage")) options.coverage = text;
    else if (const char* text = value("trace")) options.trace = text;
    else if (const char* text = value("max_cycles")) options.max_cycles = std::strtoull(text, nullptr, 0);
    else if (arg == "+verbose") options.verbose = true;
  }
  return options;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%016" PRIx64, value);
  return text;
}

Bench::Bench(const Options& options, Hardware& hardware, int chip)
    : options_(options),
      hw_(hardware),
      chip_(chip),
      core_(TB_CORE),
      egm_(TB_EGM_EN != 0),
      tau_(TB_TAU_EN != 0),
      model_(TB_CORE, TB_EGM_EN != 0, TB_SPY_EN != 0, TB_TAU_EN != 0),
      lanes_(TB_CORE),
      rng_(options.seed * 0x9E3779B97F4A7C15ull + 1 + static_cast<uint64_t>(chip) * 0xD1B54A32D192ED03ull) {
  // The model hears of a register access in its pready cycle, one cycle after
  // the access cycle, so its phase counter runs one cycle behind phase 0 of the
  // specification (A_n + 2) to show each register as of the access cycle.
  model_.set_phase0_offset(kPhase0AfterWord8 + 1);

  // power-up: the hardware has evaluated once with every input low
  hw_.set_inputs(chip_, in_);
  in_reset_ = true;
  model_.reset();
  model_base_ = cycle_;

  check_lane_driver();

  if (!options.dump.empty()) {
    dump_ = std::fopen(options.dump.c_str(), "w");
    if (!dump_) {
      error("cannot open the dump file " + options.dump);
    } else {
      std::fprintf(dump_, "core %d egm %d tau %d\n", core_, egm_ ? 1 : 0, tau_ ? 1 : 0);
      model_.keep_tau_windows(true);
    }
  }
  if (!options.trace.empty()) {
    trace_ = std::fopen(options.trace.c_str(), "w");
    if (!trace_) error("cannot open the trace file " + options.trace);
  }
}

// The lane frame example of the specification
void Bench::check_lane_driver() {
  uint32_t towers[16];
  for (int t = 0; t < 16; ++t) towers[t] = (10u * t + 1) | (uint32_t(t) << 10) | (uint32_t(t % 4) << 20);
  auto words = build_lane_frame(7, 0x123, false, towers);
  const uint64_t example[9] = {0xBC01230700000000ull, 0x0081540102C00001ull, 0x050CC01029C0307Eull,
                               0x2051C0711E0183D4ull, 0xB1BE0286540916C0ull, 0x88D40D20C03079C0ull,
                               0x00000000C0F25E03ull, 0x0000000000000000ull, 0x0000000000001F5Cull};
  for (int w = 0; w < 9; ++w) {
    if (words[w] != example[w]) error("lane driver frame differs from the example in word " + std::to_string(w));
  }
}

Bench::~Bench() {
  if (dump_) std::fclose(dump_);
  if (trace_) std::fclose(trace_);
}

// Each kind of error is printed a few times and counted
void Bench::error(const std::string& message) {
  ++errors_;
  std::string kind = message.substr(0, message.find_first_of("0123456789:"));
  if (error_kinds_[kind]++ < kReportLimit)
    std::printf("ERROR %scycle %" PRIu64 ": %s\n", name_.empty() ? "" : (name_ + " ").c_str(), cycle_, message.c_str());
}

void Bench::note(const std::string& message) {
  std::printf("%scycle %" PRIu64 ": %s\n", name_.empty() ? "" : (name_ + " ").c_str(), cycle_, message.c_str());
}

// Clock

void Bench::step() {
  if (clock_) {
    clock_();
    return;
  }
  drive();
  hw_.eval_low();
  sample();
  hw_.eval_high();
  advance();
}

void Bench::drive() {
  // lanes
  dct::LaneInputs inputs = lane_source_ ? lane_source_(cycle_) : lanes_.drive(cycle_);
  driven_.emplace_back(cycle_, inputs);
  while (driven_.size() > kDrivenHistory) driven_.pop_front();
  uint64_t all = lanes_.lanes() == 64 ? ~uint64_t{0} : (uint64_t{1} << lanes_.lanes()) - 1;
  in_.lane_valid = inputs.valid & all;
  for (int l = 0; l < lanes_.lanes(); ++l) in_.lane_data[l] = inputs.data[l];

  // APB
  in_.psel = apb_state_ == ApbState::kSetup || apb_state_ == ApbState::kAccess;
  in_.penable = apb_state_ == ApbState::kAccess;
  in_.paddr = apb_addr_;
  in_.pwrite = apb_write_;
  in_.pwdata = apb_data_;
  in_.pstrb = apb_write_ ? apb_strb_ : 0;
  in_.pprot = static_cast<uint8_t>(rng_() & 7);
  hw_.set_inputs(chip_, in_);
}

// After the clock has fallen: the values presented in this cycle
void Bench::sample() {
  hw_.get_outputs(chip_, out_);
  const dct::LaneInputs& inputs = driven_.back().second;

  // The spy acts on a transfer in its cycle A + 1, so the model hears of it then.
  // A transfer that waited for the post-reset clear has A in cycle D.
  uint64_t access = std::max(apb_start_ + 1, first_access_at_);
  if (apb_state_ == ApbState::kAccess && cycle_ == access + 1 && spy_window(apb_addr_) && model_.spy_built())
    model_.spy_request(apb_addr_, apb_write_, apb_data_, apb_write_ ? apb_strb_ : 0);

  // model first, then the APB completion of this edge
  model_.cycle(inputs);
  track_lock();
  check_exchange();
  if (apb_state_ == ApbState::kAccess && out_.pready) {
    if (in_reset_) error("pready high during reset");
    apb_seen_.slverr = out_.pslverr;
    apb_seen_.rdata = out_.prdata;
    apb_seen_.cycles = cycle_ - apb_start_;
    dct::ApbResult expected = apb_write_ ? model_.apb_write(apb_addr_, apb_data_, apb_strb_, apb_seen_.slverr)
                                         : model_.apb_read(apb_addr_);
    last_expected_ = expected;
    if (options_.verbose && apb_addr_ >= DCT_REG_MON_STATUS && apb_addr_ < 0x0400u)
      note(std::string("APB ") + (apb_write_ ? "write" : "read") + " 0x" + hex(apb_addr_).substr(12) + " data 0x" +
           hex(apb_write_ ? apb_data_ : apb_seen_.rdata).substr(8) + " access " +
           std::to_string(cycle_ - apb_seen_.cycles + 1) + (apb_seen_.slverr ? " SLVERR" : ""));
    if (compare_model_ && !expected.matches(apb_seen_.slverr, apb_seen_.rdata)) {
      char wanted[64];
      if (expected.ranged)
        std::snprintf(wanted, sizeof wanted, "rdata 0x%08x to 0x%08x", expected.rdata, expected.rdata_high);
      else
        std::snprintf(wanted, sizeof wanted, "rdata 0x%08x mask 0x%08x", expected.rdata, expected.rdata_mask);
      char text[240];
      std::snprintf(text, sizeof text, "APB %s 0x%04x data 0x%08x: expected slverr %d %s, seen slverr %d rdata 0x%08x",
                    apb_write_ ? "write" : "read", apb_addr_, apb_data_, expected.slverr, wanted, apb_seen_.slverr,
                    apb_seen_.rdata);
      error(text);
    }
    // table reads in the cycle of the shadow-side access rules
    if (compare_model_ && expected.ready_known && !apb_write_ && !first_access_) {
      ++reads_timed_;
      uint64_t ready = cycle_ - model_base_;
      bool timed = expected.ready_phase8 ? ready >= expected.ready_early && ready <= expected.ready_late &&
                                               (ready - expected.ready_early) % 9 == 0
                                         : ready == expected.ready_early;
      if (!timed) {
        std::string wanted = std::to_string(expected.ready_early + model_base_);
        if (expected.ready_late != expected.ready_early)
          wanted = "a phase 8 turn from " + wanted + " to " + std::to_string(expected.ready_late + model_base_);
        error("table read 0x" + hex(apb_addr_).substr(12) + " with access " +
              std::to_string(std::max(apb_start_ + 1, first_access_at_)) + ": pready in cycle " +
              std::to_string(cycle_) + ", the model expects " + wanted);
      }
    }
    // five wait states at a word address in the spy window, one where it is not mapped or misaligned
    bool spy_waits = model_.spy_built() && !(apb_addr_ & 3u);
    if (spy_window(apb_addr_) && !first_access_ && apb_seen_.cycles != (spy_waits ? 6u : 2u))
      error("spy window access at 0x" + hex(apb_addr_).substr(12) + " took " + std::to_string(apb_seen_.cycles - 1) +
            " wait states");
    // A register access takes exactly one wait state, the monitor window four
    bool monitor = !(apb_addr_ & 3u) && apb_addr_ >= DCT_REG_MON_STATUS && apb_addr_ < 0x0400u;
    uint64_t wanted = monitor ? 5 : 2;
    if ((check_register_timing_ || monitor) && apb_addr_ < DCT_WIN_CAL_A && !spy_window(apb_addr_) &&
        apb_seen_.cycles != wanted && !first_access_)
      error("register access at 0x" + hex(apb_addr_).substr(12) + " took " + std::to_string(apb_seen_.cycles - 1) +
            " wait states");
    first_access_ = false;
    apb_state_ = ApbState::kDone;
  }
  sample_outputs();
  check_irq();
  if (trace_) write_trace();
}

// After the rising edge
void Bench::advance() {
  bool access_next = apb_state_ == ApbState::kSetup;
  if (apb_state_ == ApbState::kSetup) apb_state_ = ApbState::kAccess;
  watch_repairs();

  ++cycle_;
  if (access_next) model_.apb_access(std::max(cycle_, first_access_at_) - model_base_);
  if (cycle_ == 3) hw_.context().assertOn(true);
  if (cycle_ % (9 * 64) == 0 && lanes_.running()) {
    uint64_t newest = cycle_ > lanes_.base() ? (cycle_ - lanes_.base()) / 9 : 0;
    if (newest > 64) lanes_.forget_before(newest - 64);
  }
  if (hw_.context().gotFinish() || hw_.context().gotError()) {
    std::printf("ERROR cycle %" PRIu64 ": simulation stopped by the design (assertion or $finish)\n", cycle_);
    std::fflush(stdout);
    std::exit(1);
  }
  if (cycle_ >= options_.max_cycles) {
    std::printf("ERROR cycle %" PRIu64 ": watchdog, the test ran past %" PRIu64 " cycles\n", cycle_,
                options_.max_cycles);
    std::fflush(stdout);
    std::exit(1);
  }
  if (edge_hook_) edge_hook_();
}

// One line a cycle, in hex, as the ports stand just before the rising edge:
// rst_n, lane_valid, lane_data, psel, penable, pwrite, paddr, pwdata, pstrb,
// pprot, then out_valid, out_data, pready, prdata, pslverr and irq
void Bench::write_trace() {
  int lanes = lanes_.lanes();
  std::fprintf(trace_, "%x %" PRIx64 " ", in_.rst_n, in_.lane_valid);
  for (int lane = lanes - 1; lane >= 0; --lane) std::fprintf(trace_, "%016" PRIx64, in_.lane_data[lane]);
  std::fprintf(trace_, " %x %x %x %x %x %x %x %x ", in_.psel, in_.penable, in_.pwrite, in_.paddr, in_.pwdata,
               in_.pstrb, in_.pprot, out_.out_valid);
  for (int lane = 1; lane >= 0; --lane) std::fprintf(trace_, "%016" PRIx64, out_.out_data[lane]);
  std::fprintf(trace_, " %x %x %x %x\n", out_.pready, out_.prdata, out_.pslverr, out_.irq);
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  error("timed out waiting for " + what);
  return false;
}

// Reset

void Bench::assert_reset() {
  in_.rst_n = false;
  hw_.set_inputs(chip_, in_);
  hw_.eval();
  in_reset_ = true;
  model_.reset();
  model_base_ = cycle_;
  watched_clean_.clear();
  apb_state_ = ApbState::kIdle;
  collect_words_ = 0;
  was_locked_ = false;
}

// The next edge is cycle 0 of the specification's reset timing, and the clear
// is done in cycle D, where a transfer that waited for it has its access cycle
void Bench::release_reset() {
  in_.rst_n = true;
  model_.release_reset();
  in_reset_ = false;
  clear_end_ = cycle_ + static_cast<uint64_t>(model_.clear_cycles());
}

ApbSeen Bench::release_reset_with_access(uint16_t addr, bool write, uint32_t data) {
  release_reset();
  uint64_t clear = static_cast<uint64_t>(model_.clear_cycles());
  ApbSeen seen = apb(addr, write, data);
  if (options_.verbose) note("first APB transfer after reset completed in cycle " + std::to_string(seen.cycles));

  // pready in D + 1 for a register, D + 4 in the monitor window, D + 5 in the spy window
  uint64_t waits = apb_wait_states(addr);
  bool table = !(addr & 3u) && addr >= DCT_WIN_CAL_A;
  if (table ? seen.cycles < clear + 1 : seen.cycles != clear + waits)
    error("first APB transfer after reset completed in cycle " + std::to_string(seen.cycles) +
          " after the release, expected " + (table ? "no earlier than " : "") + std::to_string(clear + waits));
  return seen;
}

ApbSeen Bench::apb_through_reset(uint16_t addr, bool write, uint32_t data, uint64_t before_reset, uint64_t low_cycles,
                                 uint64_t& ready) {
  apb_addr_ = addr;
  apb_write_ = write;
  apb_data_ = data;
  apb_strb_ = 0xF;
  first_access_at_ = 0;
  first_access_ = true;
  apb_state_ = ApbState::kSetup;
  apb_start_ = cycle_;
  for (uint64_t i = 0; i < before_reset && apb_state_ != ApbState::kDone; ++i) step();
  if (apb_state_ == ApbState::kDone) error("transfer completed before the reset it was meant to meet");

  // rst_n falls with psel and penable held, and the spy hears of nothing until A + 1 = D + 1
  ApbState held = apb_state_ == ApbState::kDone ? ApbState::kSetup : apb_state_;
  assert_reset();
  apb_state_ = held;
  first_access_at_ = UINT64_MAX;
  for (uint64_t i = 0; i < low_cycles; ++i) {
    step();
    if (out_valid_now()) error("out_valid high during reset");
  }
  uint64_t release = cycle_;
  release_reset();
  first_access_at_ = clear_end_;
  if (apb_state_ == ApbState::kAccess) model_.apb_access(clear_end_ - model_base_);
  if (!run_until([&] { return apb_state_ == ApbState::kDone; }, kApbLimit, "APB transfer held through reset")) {
    std::printf("ERROR: APB port hung, stopping\n");
    std::exit(1);
  }
  apb_state_ = ApbState::kIdle;
  first_access_at_ = 0;
  ready = apb_start_ + apb_seen_.cycles - release;
  return apb_seen_;
}

uint64_t Bench::apb_wait_states(uint16_t addr) const {
  if (!(addr & 3u) && addr >= DCT_REG_MON_STATUS && addr < 0x0400u) return 4;
  if (!(addr & 3u) && spy_window(addr) && model_.spy_built()) return 5;
  return 1;
}

void Bench::reset(uint64_t low_cycles) {
  assert_reset();
  for (uint64_t i = 0; i < low_cycles; ++i) {
    step();
    if (out_valid_now()) error("out_valid high during reset");
  }
  release_reset_with_access(DCT_REG_ID, false, 0);
}

// APB

ApbSeen Bench::apb(uint16_t addr, bool write, uint32_t data, uint8_t strb) {
  // a transfer whose access would come before cycle D waits for the clear
  first_access_at_ = cycle_ + 1 < clear_end_ ? clear_end_ : 0;
  first_access_ = first_access_at_ != 0;
  apb_addr_ = addr;
  apb_write_ = write;
  apb_data_ = data;
  apb_strb_ = strb;
  apb_state_ = ApbState::kSetup;
  apb_start_ = cycle_;
  char what[64];
  std::snprintf(what, sizeof what, "APB %s 0x%04x", write ? "write" : "read", addr);
  if (!run_until([&] { return apb_state_ == ApbState::kDone; }, kApbLimit, what)) {
    std::printf("ERROR: APB port hung, stopping\n");
    std::exit(1);
  }
  apb_state_ = ApbState::kIdle;
  first_access_at_ = 0;
  return apb_seen_;
}

ApbSeen Bench::apb_at(uint64_t access, uint16_t addr, bool write, uint32_t data, uint8_t strb) {
  if (cycle_ + 1 > access) error("APB transfer asked for a past access cycle");
  while (cycle_ + 1 < access) step();
  return apb(addr, write, data, strb);
}

uint64_t Bench::crossing_phase0(uint64_t crossing) const {
  return lanes_.base() + 9 * crossing + earliest_skew_ + lock_span_ + 8 + kPhase0AfterWord8;
}

void Bench::expect_write(uint16_t addr, uint32_t data, bool slverr, const std::string& what) {
  ApbSeen seen = apb(addr, true, data);
  if (seen.slverr != slverr) error(what + ": expected slverr " + std::to_string(slverr));
}

// Lanes

void Bench::start_traffic(uint32_t orbit_len, uint64_t delay) { lanes_.start(cycle_ + delay, orbit_len); }

bool Bench::wait_lock(uint64_t crossings) {
  return run_until([&] { return model_.locked() && (read(DCT_REG_LINK_STATUS) & DCT_LINK_STATUS_LOCKED); },
                   9 * crossings, "lock");
}

// Phase 0 of crossing n is A_n + 2 (Latency), and the BCN register shows the
// crossing in calibration, so a read with access cycle A_n + 2 is the first to
// return BCN(n). We read once per crossing with access cycles A_n to A_n + 8
// and fail when the first one that shows crossing n is not A_n + 2. Every
// read is also compared with the model.
void Bench::check_phase0() {
  phase0_checked_ = true;

  // R of the lock from the lanes, against the one the model decided
  uint64_t lanes_read_point = lanes_.base() + static_cast<uint64_t>(earliest_skew_ + lock_span_);
  uint64_t model_read_point = model_.lock_read_point() + model_base_;
  if (model_read_point < lanes_read_point || (model_read_point - lanes_read_point) % 9 != 0)
    error("lock read point of the model in cycle " + std::to_string(model_read_point) +
          ", the lanes put word 0 at the alignment point in cycle " + std::to_string(lanes_read_point) + " + 9k");

  int shown_from = -1;
  for (int distance = 0; distance <= 8; ++distance) {
    uint64_t crossing = current_crossing() + 2;
    uint64_t a_cycle = lanes_.base() + 9 * crossing + static_cast<uint64_t>(earliest_skew_ + lock_span_) + 8;
    ApbSeen seen = apb_at(a_cycle + static_cast<uint64_t>(distance), DCT_REG_BCN, false);
    if (options_.verbose)
      note("BCN read with access A_n + " + std::to_string(distance) + ": " + std::to_string(seen.rdata) +
           ", crossing n has BCN " + std::to_string(lanes_.bcn(crossing)));
    if (seen.rdata == lanes_.bcn(crossing) && shown_from < 0) shown_from = distance;
  }

  if (shown_from < 0) {
    error("BCN register never showed the crossing in calibration with access A_n to A_n + 8");
  } else if (shown_from != kPhase0AfterWord8) {
    error("phase 0 at A_n + " + std::to_string(shown_from) + " by the BCN register, the specification places it at A_n + " +
          std::to_string(kPhase0AfterWord8));
  } else {
    note("phase 0 at A_n + " + std::to_string(shown_from) + " by the BCN register, as specified");
  }
}

void Bench::track_lock() {
  bool locked = model_.locked();
  if (locked && !was_locked_) {
    uint64_t aligned = model_.lane_aligned();
    int earliest = 99;
    // the lane crossing of H + 8, the last cycle of the lock collection
    uint64_t last = model_.lock_cycle() - 3;
    uint64_t crossing = last > lanes_.base() ? (last - lanes_.base()) / 9 : 0;
    // in exchange mode a core lane reaches its deskew input K cycles after the port
    int delay = model_.lock_core_delay();
    for (int l = 0; l < lanes_.lanes(); ++l) {
      int skew = lanes_.skew_at(l, crossing) + (model_.core_lane(l) ? delay : 0);
      if ((aligned >> l) & 1u) earliest = std::min(earliest, skew);
    }
    earliest_skew_ = earliest == 99 ? 0 : earliest;
    lock_span_ = model_.lock_span();
  }
  was_locked_ = locked;
}

// Exchange outputs, every cycle

bool Bench::has_hx_ports() const { return hw_.has_exchange(); }

void Bench::check_exchange() {
  if (!hw_.has_exchange()) return;
  int outputs = model_.hx_lane_count();
  hx_seen_.valid = out_.hx_valid;
  for (int j = 0; j < dct::kMaxHxLanes; ++j) hx_seen_.data[j] = j < outputs ? out_.hx_data[j] : 0;
  // the flops hold their random initial values before the first edge
  if (cycle_ == 0) return;
  ++hx_compared_;
  const dct::HxOutputs& expected = model_.hx_outputs();
  hx_valid_compared_ += static_cast<uint64_t>(__builtin_popcount(expected.valid));
  uint32_t all = (1u << outputs) - 1;
  if ((hx_seen_.valid & ~all) != 0) error("hx_valid bits past the exchange outputs set");
  bool same = true;
  for (int j = 0; j < outputs; ++j) {
    bool valid = (hx_seen_.valid >> j) & 1u;
    bool want = (expected.valid >> j) & 1u;
    if (valid == want && hx_seen_.data[j] == expected.data[j]) continue;
    same = false;
    char text[200];
    std::snprintf(text, sizeof text, "exchange output %d in model cycle %" PRIu64 ": expected valid %d data %s, seen valid %d data %s",
                  j, cycle_ - model_base_, want, hex(expected.data[j]).c_str(), valid, hex(hx_seen_.data[j]).c_str());
    error(text);
  }
  if (!same) ++hx_mismatched_;
}

// The interrupt pin against the model, in every cycle the model can tell
void Bench::check_irq() {
  if (cycle_ == 0) return;
  int expected = in_reset_ ? 0 : model_.irq_expected();
  uint64_t access = apb_start_ + 1;
  bool monitor = !(apb_addr_ & 3u) && apb_addr_ >= DCT_REG_MON_STATUS && apb_addr_ < 0x0400u;
  if (!in_reset_ && apb_state_ == ApbState::kAccess && apb_write_ && monitor && cycle_ >= access + 3)
    expected = model_.irq_preview(apb_addr_, apb_data_, apb_strb_, access - model_base_);
  bool seen = out_.irq;
  if (options_.verbose && (seen != irq_seen_ || expected != irq_expected_last_))
    note("irq " + std::to_string(seen) + ", model " + std::to_string(expected));
  irq_seen_ = seen;
  irq_expected_last_ = expected;
  if (expected >= 0 && seen != (expected != 0))
    error(std::string("irq ") + (seen ? "high" : "low") + " where the model expects it " + (expected ? "high" : "low"));
}

// Bank written by the table write or TABLE_CLEAR in flight, or -1
int Bench::table_write_bank() const {
  if (apb_state_ != ApbState::kAccess || !apb_write_) return -1;
  if (apb_addr_ == DCT_REG_TABLE_CLEAR) return (apb_data_ & DCT_TABLE_CLEAR_BANK_B) ? 1 : 0;
  if ((apb_addr_ & 3u) || apb_addr_ < DCT_WIN_CAL_A || apb_addr_ >= 0xC000u) return -1;
  return ((apb_addr_ - DCT_WIN_CAL_A) / 0x2000) >> 1;
}

// Correctable rows are rewritten by a write-back in some phase 8. We watch
// them in the SRAMs and tell the model in the cycle it happens. A table write
// of equal data or a clear of a zero row also leaves the clean codeword, but
// in a data cycle, so a row that turns clean in a data cycle while a write to
// its bank is in flight is left to the model, which books the write at pready.
void Bench::watch_repairs() {
  if (in_reset_) return;
  select_srams();
  int writing = table_write_bank();
  bool write_back = model_.write_back_cycle();
  std::set<std::pair<int, int>> clean_now;
  for (const auto& [sram, row] : model_.rows_awaiting_repair()) {
    std::vector<uint32_t> words;
    if (!dct_sram_read_row(sram, row, words) || words.size() < 8) continue;
    dct::Row clean = model_.clean_codeword(sram, row);
    bool same = true;
    for (int w = 0; w < 8 && same; ++w) same = words[w] == static_cast<uint32_t>(clean[w / 2] >> (32 * (w % 2)));
    if (!same) continue;
    clean_now.insert({sram, row});
    if (watched_clean_.count({sram, row})) continue;
    int bank = (sram % 64) >= 32 ? 1 : 0;
    if (bank == writing && !write_back) {
      if (options_.verbose)
        note("SRAM " + std::to_string(sram) + " row " + std::to_string(row) +
             " rewritten clean by the table write in flight, not a write-back");
      continue;
    }
    if (options_.verbose)
      note("write-back seen in SRAM " + std::to_string(sram) + " row " + std::to_string(row) + ", last phase 8 at " +
           std::to_string(model_.last_phase8() + model_base_));
    model_.repair_seen(sram, row);
  }
  watched_clean_.swap(clean_now);
}

// Output monitor

void Bench::sample_outputs() {
  uint64_t now = cycle_ - model_base_;
  auto& frames = model_.frames();
  while (!frames.empty() && frames.front().cycle + 8 < now) {
    error("missing output frame BCN " + std::to_string(frames.front().bcn) + " due at model cycle " +
          std::to_string(frames.front().cycle));
    frames.pop_front();
  }
  bool expect_valid = !frames.empty() && frames.front().cycle <= now;

  bool valid0 = out_.out_valid & 1u;
  bool valid1 = (out_.out_valid >> 1) & 1u;
  uint64_t word0 = out_.out_data[0];
  uint64_t word1 = out_.out_data[1];

  // Before the first clock edge the flops still hold their random initial values,
  // because reset is low from time zero and no falling edge triggers it.
  if (cycle_ == 0) return;

  if (valid0 != valid1) error("out_valid differs between the output lanes");
  if (!valid0 && word0) error("out_data lane 0 not zero while out_valid is low: " + hex(word0));
  if (!valid1 && word1) error("out_data lane 1 not zero while out_valid is low: " + hex(word1));
  bool valid = valid0 || valid1;
  if (valid != expect_valid && (collect_words_ == 0 || !valid)) {
    error(std::string("out_valid ") + (valid ? "high" : "low") + " where the model expects " +
          (expect_valid ? "a frame" : "none"));
  }

  if (!valid) {
    if (collect_words_) error("output frame cut short after " + std::to_string(collect_words_) + " words");
    collect_words_ = 0;
    return;
  }
  if (collect_words_ == 0) collect_start_ = cycle_;
  collecting_.lane0[collect_words_] = word0;
  collecting_.lane1[collect_words_] = word1;
  if (++collect_words_ == dct::kFrameWords) {
    check_frame();
    collect_words_ = 0;
  }
}

void Bench::check_frame() {
  const dct::FrameWords& seen = collecting_;

  // format, from the specification alone
  for (int lane = 0; lane < 2; ++lane) {
    const auto& words = lane ? seen.lane1 : seen.lane0;
    std::string name = "output lane " + std::to_string(lane) + ": ";
    uint64_t header = words[0];
    if ((header >> 56) != 0xBC) error(name + "marker not 0xBC in " + hex(header));
    if ((header >> 52) & 7u) error(name + "header bits 54:52 not zero");
    if ((header >> 7) & 1u) error(name + "header bit 7 not zero");
    if (((header >> 6) & 1u) != tau_) error(name + "TAU bit does not match the build");
    uint32_t bcn = (header >> 40) & 0xFFF;
    if (((header >> 55) & 1u) != (bcn == 0)) error(name + "BC0 does not match BCN");
    if (((header >> 5) & 1u) != egm_) error(name + "EGM bit does not match the build");
    if (words[7] >> 48) error(name + "word 7 bits 63:48 not zero");
    if (!tau_ && words[7]) error(name + "word 7 not zero in the build without taus");
    if (words[8] >> 16) error(name + "word 8 bits 63:16 not zero");
    if ((words[8] & 0xFFFF) != crc16_words(words.data(), 8)) error(name + "bad CRC");
  }
  if (seen.lane0[0] != seen.lane1[0]) error("the two output lanes carry different headers");
  if (!egm_) {
    for (int k = 0; k < 6; ++k) {
      uint64_t mask = k == 0 ? ~uint64_t{0xFFFFFFFFFull} : ~uint64_t{0};
      if (seen.lane1[1 + k] & mask) error("e/gamma payload not zero in the build without e/gamma");
    }
  }

  // the model
  auto& frames = model_.frames();
  uint64_t start = collect_start_ - model_base_;
  if (frames.empty() || frames.front().cycle != start) {
    error("output frame at model cycle " + std::to_string(start) + " header " + hex(seen.lane0[0]) +
          " where the model expects " +
          (frames.empty() ? std::string("none") : "one at cycle " + std::to_string(frames.front().cycle)));
    ++mismatched_;
  } else {
    const dct::ExpectedFrame& expected = frames.front();
    if (compare_model_ && !expected.matches(seen)) {
      ++mismatched_;
      // sort the differences so that one faulty unit does not hide the others
      bool egm_only = false;
      bool tau_only = false;
      for (const auto& option : expected.options) {
        bool same = option.lane0 == seen.lane0 && option.lane1[0] == seen.lane1[0] &&
                    ((option.lane1[1] ^ seen.lane1[1]) & 0xFFFFFFFFFull) == 0;
        egm_only |= same;
        // word 7, header bit 6 and the CRC that covers them
        bool taus = true;
        for (int w = 0; w < 7; ++w) {
          uint64_t mask = w == 0 ? ~uint64_t{0x40} : ~uint64_t{0};
          taus = taus && ((option.lane0[w] ^ seen.lane0[w]) & mask) == 0 &&
                 ((option.lane1[w] ^ seen.lane1[w]) & mask) == 0;
        }
        tau_only |= taus;
      }
      const char* kind = tau_only ? "tau word 7" : egm_only ? "e/gamma payload" : "output frame";
      error(std::string(kind) + " of BCN " + std::to_string(expected.bcn) +
            " orbit " + std::to_string(expected.orbit) + " differs from the model:\n" +
            dct::DctModel::describe_diff(expected, seen));
    }
    ++compared_;
    frames.pop_front();
  }
  latency_check(collect_start_, seen.lane0[0]);
  seen_frames_.push_back({collect_start_, seen});
  while (seen_frames_.size() > kSeenHistory) seen_frames_.pop_front();
  last_lane_bad_ = seen.lane1[1] & 0xFFFFFFFFFull;
  if (seen.lane0[0] & 1u) ++seen_configured_;
  if (seen.lane0[0] & 2u) ++seen_mem_ue_;
  for (int k = 1; k <= 6; ++k) {
    if (seen.lane0[k]) {
      ++seen_energy_;
      break;
    }
  }

  if (dump_) {
    uint32_t bcn = (seen.lane0[0] >> 40) & 0xFFF;
    std::fprintf(dump_, "frame %u\n", bcn);
    int64_t crossing = -1;
    uint64_t first_frame = lanes_.base() + earliest_skew_ + lock_span_ + 8 + kLatency;
    if (lanes_.running() && collect_start_ >= first_frame) {
      int64_t estimate = static_cast<int64_t>((collect_start_ - first_frame + 4) / 9);
      for (int64_t k = std::max<int64_t>(0, estimate - 3); k <= estimate + 3; ++k) {
        if (first_frame + 9 * uint64_t(k) == collect_start_) crossing = k;
      }
    }
    const LaneDriver::Grid* grid = crossing >= 0 ? lanes_.grid_of(static_cast<uint64_t>(crossing)) : nullptr;
    if (grid) {
      std::fprintf(dump_, "raw");
      for (uint32_t tower : *grid) std::fprintf(dump_, " %x", tower);
      std::fprintf(dump_, "\n");
    }
    for (int lane = 0; lane < 2; ++lane) {
      std::fprintf(dump_, "out%d", lane);
      for (uint64_t word : lane ? seen.lane1 : seen.lane0) std::fprintf(dump_, " %016" PRIx64, word);
      std::fprintf(dump_, "\n");
    }

    // the model's sums of every tau seed of this frame
    std::vector<dct::TauWindow> windows;
    int bank = static_cast<int>((seen.lane0[0] >> 4) & 1u);
    if (model_.take_tau_windows(collect_start_ - model_base_, bank, windows)) {
      std::fprintf(dump_, "taus %zu\n", windows.size());
      for (const dct::TauWindow& sums : windows) {
        std::fprintf(dump_, "tau %u %u %u %u %u %u %u %u\n", sums.eta, sums.phi, sums.c3, sums.north, sums.south,
                     sums.cluster, sums.window, sums.isolation);
      }
    }
  }
}

// Latency is measured from the lanes' own schedule: the earliest deskew input of
// the lock window has word 8 of crossing k in cycle base + 9k + skew + 8, and the
// alignment point is S cycles later.
void Bench::latency_check(uint64_t start, uint64_t header) {
  if (!lanes_.running()) return;
  uint32_t bcn = (header >> 40) & 0xFFF;
  uint64_t reference = lanes_.base() + earliest_skew_ + 8 + lock_span_;
  if (start < reference + kLatency) {
    error("output frame before its input could have arrived");
    return;
  }
  int64_t estimate = static_cast<int64_t>((start - reference - kLatency) / 9);
  int best = 1 << 30;
  for (int64_t k = std::max<int64_t>(0, estimate - 4); k <= estimate + 4; ++k) {
    if (lanes_.bcn(static_cast<uint64_t>(k)) != bcn) continue;
    int latency = static_cast<int>(static_cast<int64_t>(start) - static_cast<int64_t>(reference + 9 * k));
    if (std::abs(latency - kLatency) < std::abs(best - kLatency)) best = latency;
  }
  if (best == 1 << 30) {
    error("output frame BCN " + std::to_string(bcn) + " matches no nearby input crossing");
    return;
  }
  ++latency_frames_;
  latency_min_ = std::min(latency_min_, best);
  latency_max_ = std::max(latency_max_, best);
  if (best != kLatency) error("latency " + std::to_string(best) + " cycles for BCN " + std::to_string(bcn));
}

const dct::LaneInputs* Bench::driven(uint64_t cycle) const {
  if (driven_.empty() || cycle < driven_.front().first || cycle > driven_.back().first) return nullptr;
  return &driven_[cycle - driven_.front().first].second;
}

// Configuration

void Bench::dump_config(const Config& config) {
  if (!dump_) return;
  auto row_words = [&](const char* name, size_t index, const dct::Row& row) {
    std::fprintf(dump_, "%s %zu", name, index);
    for (int w = 0; w < 7; ++w) {
      int lsb = 32 * w;
      uint64_t value = row[lsb / 64] >> (lsb % 64);
      std::fprintf(dump_, " %08x", static_cast<uint32_t>(value & (w == 6 ? 0x3FFFFFFFu : 0xFFFFFFFFu)));
    }
    std::fprintf(dump_, "\n");
  };
  for (size_t r = 0; r < config.cal.size(); ++r) row_words("cal", r, config.cal[r]);
  for (size_t r = 0; r < config.jet.size(); ++r) row_words("jet", r, config.jet[r]);
  std::fprintf(dump_, "param");
  for (uint32_t w = 0; w < DCT_PARAM_WORDS; ++w) std::fprintf(dump_, " %x", config.params.word(w));
  std::fprintf(dump_, "\n");
}

void Bench::load_shadow(const Config& config, int apb_rows) {
  run_until([&] { return !(status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the shadow bank to drain");
  int bank = shadow_bank();
  const std::vector<dct::Row>* tables[2] = {&config.cal, &config.jet};
  for (int table = 0; table < 2; ++table) {
    const auto& rows = *tables[table];
    std::vector<int> order(rows.size());
    for (size_t r = 0; r < rows.size(); ++r) order[r] = static_cast<int>(r);
    std::shuffle(order.begin(), order.end(), rng_);
    for (size_t i = 0; i < order.size(); ++i) {
      int row = order[i];
      if (static_cast<int>(i) < apb_rows) {
        uint16_t window = table ? DCT_WIN_JET(bank) : DCT_WIN_CAL(bank);
        for (int w = 0; w < 7; ++w) {
          uint64_t value = rows[row][(32 * w) / 64] >> ((32 * w) % 64);
          uint32_t word = static_cast<uint32_t>(value) & (w == 6 ? 0x3FFFFFFFu : 0xFFFFFFFFu);
          if (!write(static_cast<uint16_t>(window + DCT_ROW_STRIDE * row + 4 * w), word))
            error("table write refused, table " + std::to_string(table) + " row " + std::to_string(row));
        }
      } else {
        // bulk rows go in through the test access port, encoded by the model
        model_.table_row_write(table, bank, row, rows[row]);
        int sram, index;
        model_.table_location(table, bank, row, sram, index);
        dct::Row codeword = model_.physical_row(sram, index);
        select_srams();
        std::vector<uint32_t> words(8);
        for (int w = 0; w < 8; ++w) words[w] = static_cast<uint32_t>(codeword[w / 2] >> (32 * (w % 2)));
        if (!dct_sram_write_row(sram, index, words)) error("backdoor write refused by SRAM " + std::to_string(sram));
      }
    }
  }
  for (uint32_t w = 0; w < DCT_PARAM_WORDS; ++w) {
    if (!write(static_cast<uint16_t>(DCT_REG_PARAM(bank) + 4 * w), config.params.word(w)))
      error("parameter write refused, word " + std::to_string(w));
  }
}

uint32_t Bench::wait_commit_result(uint64_t limit_crossings) {
  bool walked = false;
  uint32_t value = 0;
  uint64_t deadline = cycle_ + 9 * limit_crossings;
  while (cycle_ < deadline) {
    value = status();
    if (!walked && (!(value & DCT_CFG_STATUS_BUSY) || (value & DCT_CFG_STATUS_ARMED))) {
      model_.walk_done();
      walked = true;
    }
    if (!(value & DCT_CFG_STATUS_BUSY)) return DCT_CFG_STATUS_RESULT(value);
    run(20);
  }
  char text[96];
  std::snprintf(text, sizeof text, "timed out waiting for the commit to finish, CFG_STATUS 0x%08x", value);
  error(text);
  return 0xFF;
}

bool Bench::commit_start(uint32_t orbit) {
  bool ue = false;
  write(DCT_REG_COMMIT_CRC, model_.walk_crc(shadow_bank(), ue));
  write(DCT_REG_COMMIT_ORBIT, orbit & 0xFFFFFF);
  return write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_COMMIT);
}

uint32_t Bench::commit(int orbits_ahead, bool expect_ok) {
  int shadow = shadow_bank();
  bool ue = false;
  uint32_t crc = model_.walk_crc(shadow, ue);
  uint32_t orbit_len = lanes_.orbit_len();
  if (orbits_ahead <= 0) orbits_ahead = 2 + static_cast<int>(120 / orbit_len);
  write(DCT_REG_COMMIT_CRC, crc);
  uint32_t orbit = read(DCT_REG_ORBIT);
  write(DCT_REG_COMMIT_ORBIT, (orbit + orbits_ahead) & 0xFFFFFF);
  if (!write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_COMMIT)) {
    if (expect_ok) error("COMMIT refused");
    return 0xFF;
  }
  uint32_t result = wait_commit_result(static_cast<uint64_t>(orbits_ahead + 4) * orbit_len + 100);
  if (expect_ok && result != DCT_RESULT_OK) error("commit result " + std::to_string(result) + ", expected OK");
  return result;
}

// Upsets

void Bench::flip(int sram, int row, int bit) {
  if (options_.verbose)
    note("flip SRAM " + std::to_string(sram) + " row " + std::to_string(row) + " bit " + std::to_string(bit) +
         ", last phase 8 at " + std::to_string(model_.last_phase8() + model_base_));
  select_srams();
  if (!dct_sram_flip_bit(sram, row, bit)) error("cannot flip SRAM " + std::to_string(sram));
  model_.flip(sram, row, bit);
}

int Bench::sram_bit(int sram, int row, int bit) {
  select_srams();
  return dct_sram_peek_bit(sram, row, bit);
}

void Bench::select_srams() const { dct_sram_select_owner(chip_); }

// out_valid as it stands after the last rising edge, which is what the next cycle presents
bool Bench::out_valid_now() const {
  PortsOut now;
  hw_.get_outputs(chip_, now);
  return now.out_valid != 0;
}

int Bench::finish() {
  std::printf("frames compared %" PRIu64 ", mismatched %" PRIu64 "\n", compared_, mismatched_);
  std::printf("exchange cycles compared %" PRIu64 " of %" PRIu64 " (%" PRIu64 " words with valid high), mismatched %" PRIu64 "\n",
              hx_compared_, cycle_, hx_valid_compared_, hx_mismatched_);
  std::printf("table reads timed %" PRIu64 "\n", reads_timed_);
  if (latency_frames_)
    std::printf("latency measured on %" PRIu64 " frames: min %d max %d cycles\n", latency_frames_, latency_min_,
                latency_max_);
  if (compared_ == 0) error("no output frame was compared");
  if (!has_hx_ports()) error("dct_top has no exchange outputs, so none was compared");
  else if (hx_valid_compared_ == 0) error("no exchange output word with valid high was compared");
  if (!model_.spy_problem().empty()) error("model: " + model_.spy_problem());
  if (!model_.model_problem().empty()) error("model: " + model_.model_problem());
  if (!model_.frames().empty()) {
    uint64_t now = cycle_ - model_base_;
    for (const auto& frame : model_.frames()) {
      if (frame.cycle + 9 <= now) error("expected frame never seen, BCN " + std::to_string(frame.bcn));
    }
  }
  for (const auto& [kind, count] : error_kinds_) std::printf("error count %6d  %s\n", count, kind.c_str());
#if VM_COVERAGE
  if (!options_.coverage.empty()) hw_.context().coveragep()->write(options_.coverage.c_str());
#else
  if (!options_.coverage.empty()) error("+coverage given, but this testbench was built without coverage");
#endif
  std::printf("%s: %s with %d errors\n", options_.test.c_str(), errors_ ? "FAILED" : "PASSED", errors_);
  std::fflush(stdout);
  return errors_ ? 1 : 0;
}

}  // namespace tb
