// Top-level testbench of dct_top
#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "dct_model.h"
#include "dct_regs.h"
#include "lane_driver.h"
#include "ports.h"

namespace tb {

// 16 hex digits, for messages
std::string hex(uint64_t value);

struct Options {
  std::string test;
  uint64_t seed = 1;
  int crossings = 0;  // 0 picks the test's own count
  std::string dump;
  std::string coverage;  // coverage data file, in a build with coverage
  std::string trace;  // port values of every cycle, for the netlist test
  uint64_t max_cycles = 400000;
  bool verbose = false;
};

// Options from +name=value arguments
Options parse_options(int argc, char** argv);

// Tables and parameters as the testbench wrote them
struct Config {
  std::vector<dct::Row> cal;  // data rows, 222 bits
  std::vector<dct::Row> jet;
  dct::Params params;
};

struct ApbSeen {
  bool slverr = false;
  uint32_t rdata = 0;
  uint64_t cycles = 0;  // setup to completion
};

class Bench {
 public:
  // chip is the dct_top of the hardware that this bench drives and checks
  Bench(const Options& options, Hardware& hardware, int chip = 0);
  ~Bench();

  // clock and time. A model with several chips steps them all together: its
  // clock hook runs drive() of every bench, eval_low, sample(), eval_high and
  // advance(), and step() of any bench calls the hook.
  void step();
  void set_clock(std::function<void()> clock) { clock_ = std::move(clock); }
  void drive();
  void sample();
  void advance();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void run_crossings(uint64_t crossings) { run(9 * crossings); }
  uint64_t cycle() const { return cycle_; }
  uint64_t model_base() const { return model_base_; }
  // irq as sampled in the last cycle
  bool irq() const { return irq_seen_; }

  // reset, with an APB transfer issued in the first cycle after it ends
  void reset(uint64_t low_cycles = 5);
  void assert_reset();
  // rst_n high from the next edge on, which is cycle 0 of the reset timing
  void release_reset();
  ApbSeen release_reset_with_access(uint16_t addr, bool write, uint32_t data);
  // A transfer set up before_reset cycles before rst_n falls and held through
  // low_cycles of reset and the release. Returns with ready set to its pready
  // cycle counted from cycle 0 of the release.
  ApbSeen apb_through_reset(uint16_t addr, bool write, uint32_t data, uint64_t before_reset, uint64_t low_cycles,
                            uint64_t& ready);
  // cycle D of the last release, in which the post-reset clear is done
  uint64_t clear_end() const { return clear_end_; }
  // wait states of a register, monitor or spy window access
  uint64_t apb_wait_states(uint16_t addr) const;

  // APB, every response compared with the model
  ApbSeen apb(uint16_t addr, bool write, uint32_t data = 0, uint8_t strb = 0xF);
  bool write(uint16_t addr, uint32_t data, uint8_t strb = 0xF) { return !apb(addr, true, data, strb).slverr; }
  uint32_t read(uint16_t addr) { return apb(addr, false).rdata; }
  // the model's expectation of the last completed transfer
  const dct::ApbResult& last_expected() const { return last_expected_; }
  // write and expect the response, counted as an error otherwise
  void expect_write(uint16_t addr, uint32_t data, bool slverr, const std::string& what);

  // lanes, driven from the lane driver unless a source replaces it
  LaneDriver& lanes() { return lanes_; }
  void set_lane_source(std::function<dct::LaneInputs(uint64_t cycle)> source) { lane_source_ = std::move(source); }
  // Earliest deskew input of the lock window, in lane driver skew, and S of the
  // lock: word 0 of crossing k is at the alignment point in base + 9k + both
  int earliest_skew() const { return earliest_skew_; }
  int lock_span() const { return lock_span_; }
  // port values of the last cycle stepped
  const PortsIn& ports_in() const { return in_; }
  const PortsOut& ports_out() const { return out_; }
  int chip() const { return chip_; }
  void start_traffic(uint32_t orbit_len, uint64_t delay = 20);
  bool wait_lock(uint64_t crossings = 200);
  // phase 0 of the design against the specification, from BCN reads
  void check_phase0();
  // Off while a test drives a unit the model does not cover: APB responses and
  // output frames are then checked for format only
  void compare_model(bool on) { compare_model_ = on; }
  // crossing k of the lane driver: the cycle of its phase 0, and the crossing now being sent
  uint64_t crossing_phase0(uint64_t crossing) const;
  uint64_t current_crossing() const { return cycle_ > lanes_.base() ? (cycle_ - lanes_.base()) / 9 : 0; }
  // start an APB transfer so that its access cycle is the given cycle
  ApbSeen apb_at(uint64_t access, uint16_t addr, bool write, uint32_t data = 0, uint8_t strb = 0xF);
  // register accesses must then complete in their first access cycle
  void check_register_timing(bool on) { check_register_timing_ = on; }
  bool phase0_checked() const { return phase0_checked_; }

  // configuration
  int shadow_bank() const { return 1 - model_.active_bank(); }
  void load_shadow(const Config& config, int apb_rows);
  uint32_t commit(int orbits_ahead = 0, bool expect_ok = true);
  // COMMIT_CRC, COMMIT_ORBIT and the COMMIT write, true when accepted
  bool commit_start(uint32_t orbit);
  uint32_t status() { return read(DCT_REG_CFG_STATUS); }
  uint32_t wait_commit_result(uint64_t limit_crossings);

  // upsets, applied to the design and to the model
  void flip(int sram, int row, int bit);
  // called after every edge, so that a test can place upsets inside a transfer
  void set_edge_hook(std::function<void()> hook) { edge_hook_ = std::move(hook); }
  int sram_bit(int sram, int row, int bit);

  // checking
  void error(const std::string& message);
  // put in front of every message, to tell the chips of a board apart
  void set_name(const std::string& name) { name_ = name; }
  bool in_reset() const { return in_reset_; }
  // exchange output words compared with the model, all and those with valid high
  uint64_t hx_compared() const { return hx_compared_; }
  uint64_t hx_valid_compared() const { return hx_valid_compared_; }
  // exchange outputs as sampled in the last cycle
  const dct::HxOutputs& hx_seen() const { return hx_seen_; }
  bool has_hx_ports() const;
  void note(const std::string& message);
  int errors() const { return errors_; }
  uint64_t frames_compared() const { return compared_; }
  uint64_t last_lane_bad() const { return last_lane_bad_; }
  // frames seen with CONFIGURED set, and with any jet or sum, since the last clear
  uint64_t seen_configured() const { return seen_configured_; }
  uint64_t seen_energy() const { return seen_energy_; }
  uint64_t seen_mem_ue() const { return seen_mem_ue_; }
  void clear_seen() { seen_configured_ = seen_energy_ = seen_mem_ue_ = 0; }

  // recent lane inputs as driven, and output frames as seen, by testbench cycle
  struct SeenFrame {
    uint64_t cycle = 0;
    dct::FrameWords words;
  };
  const dct::LaneInputs* driven(uint64_t cycle) const;
  const std::deque<SeenFrame>& seen_frames() const { return seen_frames_; }
  int finish();

  dct::DctModel& model() { return model_; }
  std::mt19937_64& rng() { return rng_; }
  int core() const { return core_; }
  int grid() const { return core_ + 8; }
  bool egm() const { return egm_; }
  bool tau() const { return tau_; }
  const Options& options() const { return options_; }
  FILE* dump() { return dump_; }
  void dump_config(const Config& config);

 private:
  void sample_outputs();
  void check_irq();
  void check_exchange();
  void watch_repairs();
  int table_write_bank() const;
  void write_trace();
  void check_frame();
  void latency_check(uint64_t start, uint64_t header);
  void track_lock();
  void check_lane_driver();

  void select_srams() const;
  bool out_valid_now() const;

  Options options_;
  Hardware& hw_;
  int chip_;
  PortsIn in_;
  PortsOut out_;
  std::function<void()> clock_;
  std::function<dct::LaneInputs(uint64_t)> lane_source_;
  std::string name_;
  int core_;
  bool egm_;
  bool tau_;
  dct::DctModel model_;
  LaneDriver lanes_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t model_base_ = 0;  // cycle at which the model was reset
  bool in_reset_ = false;
  int errors_ = 0;
  std::map<std::string, int> error_kinds_;
  FILE* dump_ = nullptr;
  FILE* trace_ = nullptr;

  // APB state
  enum class ApbState { kIdle, kSetup, kAccess, kDone };
  ApbState apb_state_ = ApbState::kIdle;
  uint16_t apb_addr_ = 0;
  bool apb_write_ = false;
  uint32_t apb_data_ = 0;
  uint8_t apb_strb_ = 0xF;
  uint64_t apb_start_ = 0;
  uint64_t first_access_at_ = 0;  // cycle D of a transfer waiting for the post-reset clear
  uint64_t clear_end_ = 0;
  ApbSeen apb_seen_{};
  dct::ApbResult last_expected_{};
  bool irq_seen_ = false;
  int irq_expected_last_ = 0;

  // output monitor
  dct::FrameWords collecting_{};
  int collect_words_ = 0;
  uint64_t collect_start_ = 0;
  uint64_t compared_ = 0;
  uint64_t mismatched_ = 0;
  uint64_t hx_compared_ = 0;
  uint64_t hx_valid_compared_ = 0;
  uint64_t hx_mismatched_ = 0;
  uint64_t reads_timed_ = 0;  // table reads whose pready the model timed
  dct::HxOutputs hx_seen_{};
  uint64_t last_lane_bad_ = 0;
  uint64_t seen_configured_ = 0;
  uint64_t seen_energy_ = 0;
  uint64_t seen_mem_ue_ = 0;
  uint64_t latency_frames_ = 0;
  int latency_min_ = 1 << 30;
  int latency_max_ = -1;
  std::deque<std::pair<uint64_t, dct::LaneInputs>> driven_;
  std::deque<SeenFrame> seen_frames_;

  // lock reference for the latency measurement
  bool was_locked_ = false;
  bool phase0_checked_ = false;
  bool compare_model_ = true;
  bool first_access_ = false;
  bool check_register_timing_ = false;
  // earliest deskew input of the lock window, in lane driver skew, and S of the lock
  int earliest_skew_ = 0;
  int lock_span_ = 4;
  std::function<void()> edge_hook_;
  // watched rows that held their clean codeword after the last edge
  std::set<std::pair<int, int>> watched_clean_;
};

}  // namespace tb
