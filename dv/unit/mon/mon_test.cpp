// Self-checking test of dct_mon against a cycle model of the monitor registers
// written from the interface specification (Counters and interrupt)
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "verilated.h"

namespace {

constexpr int LANES = 36;
constexpr int CHECKS = 6;
constexpr int LANE_KINDS = 8;
constexpr int MEM_COUNTERS = 12;
constexpr int WIDE = 46;
constexpr int STATUS_BITS = 17;
constexpr uint32_t STATUS_MASK = (1u << STATUS_BITS) - 1;

// Counter numbers in register order from offset 0x240
constexpr int CNT_MEM_CORR = 8;
constexpr int CNT_MEM_UE = 20;
constexpr int CNT_WB_DONE = 32;
constexpr int CNT_WB_DROPPED = 33;
constexpr int CNT_SCRUB_PASS = 34;
constexpr int CNT_RESULT = 35;  // plus the result code 1..7
constexpr int CNT_SLVERR = 43;
constexpr int CNT_OUT_MEM_UE = 44;
constexpr int CNT_OUT_LANE_BAD = 45;

// Status bits
enum {
  ST_LANE_ERROR,
  ST_ALIGN_LOST,
  ST_CAL_UE_A,
  ST_CAL_UE_B,
  ST_JET_UE_A,
  ST_JET_UE_B,
  ST_CORRECTED,
  ST_WB_DROPPED,
  ST_COMMIT_DONE,
  ST_COMMIT_FAILED,
  ST_ROLLBACK_DONE,
  ST_SLVERR,
  ST_SPY_TRIGGERED,
  ST_SPY_FROZEN,
  ST_PLAYBACK_DONE,
  ST_PLAYBACK_ERROR,
  ST_SATURATED
};

// Window offsets
constexpr int OFF_STATUS = 0x000;
constexpr int OFF_ENABLE = 0x004;
constexpr int OFF_PENDING = 0x008;
constexpr int OFF_CLEAR = 0x00C;
constexpr int OFF_INFO = 0x010;
constexpr int OFF_COUNTERS = 0x040;
constexpr int OFF_LANES = 0x100;

// Check bit of each lane kind counter in the frame check struct of a lane
// ({word_invalid, marker, lane_id, bcn, bc0, crc} from bit 5 down)
constexpr int KIND_CHECK_BIT[CHECKS] = {0, 4, 3, 2, 1, 5};

int failures = 0;

void fail(long cycle, const std::string& what) {
  if (failures < 30) std::printf("FAIL cycle %ld: %s\n", cycle, what.c_str());
  failures++;
}

// Events presented to the monitor in one cycle
struct Events {
  std::array<uint8_t, LANES> check{};  // failed checks per lane, bit layout as the port
  std::array<bool, LANES> lost{};
  std::array<int, MEM_COUNTERS> corrected{};  // index 6*table + 3*bank + kind
  std::array<int, MEM_COUNTERS> ue{};
  int wb_done = 0;
  int wb_dropped = 0;
  std::array<bool, 2> scrub_pass{};
  int result = 0;  // 0 none, else the result code
  bool apb_done = false;
  bool slverr = false;
  bool out_mem_ue = false;
  bool out_lane_bad = false;
  std::array<bool, 4> spy{};  // triggered, frozen, playback done, playback error

  // Increment of every counter, in register order
  std::array<int, WIDE> increments() const {
    std::array<int, WIDE> inc{};
    for (int lane = 0; lane < LANES; lane++) {
      for (int kind = 0; kind < CHECKS; kind++) inc[kind] += (check[lane] >> KIND_CHECK_BIT[kind]) & 1;
      inc[6] += lost[lane];
      inc[7] += check[lane] != 0;
    }
    for (int i = 0; i < MEM_COUNTERS; i++) {
      inc[CNT_MEM_CORR + i] = corrected[i];
      inc[CNT_MEM_UE + i] = ue[i];
    }
    inc[CNT_WB_DONE] = wb_done;
    inc[CNT_WB_DROPPED] = wb_dropped;
    inc[CNT_SCRUB_PASS] = scrub_pass[0];
    inc[CNT_SCRUB_PASS + 1] = scrub_pass[1];
    if (result) inc[CNT_RESULT + result] = 1;
    inc[CNT_SLVERR] = slverr;
    inc[CNT_OUT_MEM_UE] = out_mem_ue;
    inc[CNT_OUT_LANE_BAD] = out_lane_bad;
    return inc;
  }

  // Status bits this cycle's events set (SATURATED comes from the counters)
  uint32_t status() const {
    uint32_t bits = 0;
    bool lane_bad = false, any_lost = false;
    for (int lane = 0; lane < LANES; lane++) {
      lane_bad |= check[lane] != 0;
      any_lost |= lost[lane];
    }
    auto any_ue = [&](int table, int bank) {
      int sum = 0;
      for (int kind = 0; kind < 3; kind++) sum += ue[6 * table + 3 * bank + kind];
      return sum > 0;
    };
    bool any_corrected = false;
    for (int value : corrected) any_corrected |= value > 0;
    if (lane_bad) bits |= 1u << ST_LANE_ERROR;
    if (any_lost) bits |= 1u << ST_ALIGN_LOST;
    if (any_ue(0, 0)) bits |= 1u << ST_CAL_UE_A;
    if (any_ue(0, 1)) bits |= 1u << ST_CAL_UE_B;
    if (any_ue(1, 0)) bits |= 1u << ST_JET_UE_A;
    if (any_ue(1, 1)) bits |= 1u << ST_JET_UE_B;
    if (any_corrected) bits |= 1u << ST_CORRECTED;
    if (wb_dropped) bits |= 1u << ST_WB_DROPPED;
    if (result == 1) bits |= 1u << ST_COMMIT_DONE;
    if (result >= 2 && result <= 6) bits |= 1u << ST_COMMIT_FAILED;
    if (result == 7) bits |= 1u << ST_ROLLBACK_DONE;
    if (slverr) bits |= 1u << ST_SLVERR;
    for (int i = 0; i < 4; i++)
      if (spy[i]) bits |= 1u << (ST_SPY_TRIGGERED + i);
    return bits;
  }
};

struct Request {
  bool valid = false;
  bool write = false;
  int addr = 0;
  uint32_t wdata = 0;
  int strb = 0;
};

// A request waiting for its response, with the answer of each model
struct Pending {
  long cycle;
  Request request;
  bool error[2];
  uint32_t value[2];
};

// Model of one monitor. Values are those of the current cycle. An event of
// cycle E is in the counters and status from E + 3, a request of cycle r reads
// the values of cycle r and acts on them from r + 1.
class MonModel {
 public:
  MonModel(int count_w, int lane_w) : count_max_((1ull << count_w) - 1), lane_max_((1ull << lane_w) - 1) {
    info_ = static_cast<uint32_t>(count_w) | (static_cast<uint32_t>(lane_w) << 8) | (LANES << 16);
    reset();
  }

  void reset() {
    wide_.fill(0);
    bad_.fill(0);
    lost_.fill(0);
    status_ = 0;
    enable_ = 0;
    irq_ = false;
    pending_prev_ = 0;
    history_.clear();
    saturated_at_.clear();
    last_request_ = Request{};
  }

  // Advance to cycle `cycle`, given the events and request of every earlier cycle
  void advance(long cycle) {
    irq_ = pending_prev_ != 0;
    // The request of the previous cycle acts first
    if (last_request_.valid && last_request_.write) {
      int word = last_request_.addr >> 2;
      uint32_t mask = 0;
      for (int b = 0; b < 4; b++)
        if (last_request_.strb & (1 << b)) mask |= 0xFFu << (8 * b);
      uint32_t bits = last_request_.wdata & mask;
      if (word == OFF_STATUS / 4) status_ &= ~(bits & STATUS_MASK);
      if (word == OFF_ENABLE / 4) enable_ = ((enable_ & ~mask) | bits) & STATUS_MASK;
      if (word == OFF_CLEAR / 4 && (bits & 1)) {
        wide_.fill(0);
        bad_.fill(0);
        lost_.fill(0);
      }
    }
    last_request_ = Request{};
    // Events of cycle - 3
    auto found = history_.find(cycle - 3);
    if (found != history_.end()) {
      const Events& events = found->second;
      auto inc = events.increments();
      bool saturated = false;
      for (int i = 0; i < WIDE; i++) saturated |= add(wide_[i], inc[i], count_max_);
      for (int lane = 0; lane < LANES; lane++) {
        saturated |= add(bad_[lane], events.check[lane] != 0, lane_max_);
        saturated |= add(lost_[lane], events.lost[lane], lane_max_);
      }
      status_ |= events.status();
      // SATURATED shows one cycle after the counter
      if (saturated) saturated_at_[cycle + 1] = true;
    }
    if (saturated_at_.count(cycle)) {
      status_ |= 1u << ST_SATURATED;
      saturated_hits_++;
    }
    history_.erase(history_.begin(), history_.lower_bound(cycle - 3));
    saturated_at_.erase(saturated_at_.begin(), saturated_at_.lower_bound(cycle));
    pending_prev_ = status_ & enable_;
  }

  void record(long cycle, const Events& events, const Request& request) {
    history_[cycle] = events;
    last_request_ = request;
  }

  // Response to a request in the current cycle: error and read data
  bool read(int addr, bool write, uint32_t& value) const {
    int word = addr >> 2;
    value = 0;
    if (write) return !(word == OFF_STATUS / 4 || word == OFF_ENABLE / 4 || word == OFF_CLEAR / 4);
    if (word == OFF_STATUS / 4) value = status_;
    else if (word == OFF_ENABLE / 4) value = enable_;
    else if (word == OFF_PENDING / 4) value = status_ & enable_;
    else if (word == OFF_CLEAR / 4) value = 0;
    else if (word == OFF_INFO / 4) value = info_;
    else if (word >= OFF_COUNTERS / 4 && word < OFF_COUNTERS / 4 + WIDE)
      value = static_cast<uint32_t>(wide_[word - OFF_COUNTERS / 4]);
    else if (word >= OFF_LANES / 4 && word < OFF_LANES / 4 + LANES) {
      int lane = word - OFF_LANES / 4;
      value = static_cast<uint32_t>(bad_[lane] | (lost_[lane] << 16));
    } else
      return true;
    return false;
  }

  bool irq() const { return irq_; }
  uint32_t status() const { return status_; }
  uint64_t wide(int i) const { return wide_[i]; }
  uint64_t count_max() const { return count_max_; }
  long saturated_hits() const { return saturated_hits_; }

 private:
  // Saturating add, true when a nonzero increment leaves the counter at its maximum
  static bool add(uint64_t& counter, int increment, uint64_t max) {
    if (increment == 0) return false;
    counter = std::min<uint64_t>(counter + static_cast<uint64_t>(increment), max);
    return counter == max;
  }

  uint64_t count_max_;
  uint64_t lane_max_;
  uint32_t info_;
  std::array<uint64_t, WIDE> wide_{};
  std::array<uint64_t, LANES> bad_{};
  std::array<uint64_t, LANES> lost_{};
  uint32_t status_ = 0;
  uint32_t enable_ = 0;
  bool irq_ = false;
  uint32_t pending_prev_ = 0;
  std::map<long, Events> history_;
  std::map<long, bool> saturated_at_;
  Request last_request_;
  long saturated_hits_ = 0;
};

// Scenario coverage, each must occur at least once
struct Coverage {
  long clear_meets_increment = 0;
  long clear_drops_earlier = 0;
  long w1c_meets_event = 0;
  long all_lanes_one_cycle = 0;
  long increment_over_narrow_max = 0;
  long wide_saturated = 0;
  long irq_rise = 0;
  long irq_fall = 0;
  long access_after_reset = 0;
  long spy_bits_read = 0;
};

class Test {
 public:
  Test(uint32_t seed) : rng_(seed), wide_(8, 3), narrow_(4, 2) {
    context_ = new VerilatedContext;
    top_ = new Vtb{context_};
  }

  ~Test() {
    top_->final();
    delete top_;
    delete context_;
  }

  int run();

 private:
  int pick(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  Events random_events(double density);
  Request random_request();
  void drive(const Events& events, const Request& request);
  void cycle(const Events& events, const Request& request, bool reset = false);
  void check_outputs();
  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) cycle(Events{}, Request{});
  }
  void request(const Request& request, const Events& events = Events{}) { cycle(events, request); }
  Request read_of(int addr) { return Request{true, false, addr, 0, 0}; }
  Request write_of(int addr, uint32_t data, int strb = 0xF) { return Request{true, true, addr, data, strb}; }
  void directed();
  void sweep();

  std::mt19937 rng_;
  VerilatedContext* context_;
  Vtb* top_;
  MonModel wide_;
  MonModel narrow_;
  long cycle_ = 0;
  long last_request_cycle_ = -10;
  long reset_end_ = -10;
  std::deque<Pending> outstanding_;
  std::map<long, Events> sent_;
  Coverage coverage_;
  bool last_irq_ = false;
};

Events Test::random_events(double density) {
  Events events;
  if (chance(density)) {
    bool every_lane = chance(0.05);
    for (int lane = 0; lane < LANES; lane++) {
      if (every_lane || chance(0.15)) {
        events.check[lane] = static_cast<uint8_t>(every_lane ? 0x3F : pick(1, 63));
        events.lost[lane] = chance(0.2);
      }
    }
  }
  if (chance(density)) {
    for (int i = 0; i < MEM_COUNTERS; i++) {
      if (chance(0.2)) events.corrected[i] = pick(1, chance(0.1) ? 63 : 3);
      if (chance(0.1)) events.ue[i] = pick(1, chance(0.1) ? 63 : 3);
    }
    if (chance(0.3)) events.wb_done = pick(1, 20);
    if (chance(0.2)) events.wb_dropped = pick(1, 40);
    events.scrub_pass[0] = chance(0.1);
    events.scrub_pass[1] = chance(0.1);
  }
  if (chance(density * 0.3)) events.result = pick(1, 7);
  events.apb_done = chance(0.2);
  events.slverr = events.apb_done && chance(density);
  events.out_mem_ue = chance(density * 0.3);
  events.out_lane_bad = chance(density * 0.3);
  for (auto& bit : events.spy) bit = chance(density * 0.1);
  return events;
}

Request Test::random_request() {
  Request request;
  request.valid = true;
  int choice = pick(0, 99);
  if (choice < 45) {
    // mapped read
    int which = pick(0, 2);
    request.addr = which == 0 ? 4 * pick(0, 4) : which == 1 ? OFF_COUNTERS + 4 * pick(0, WIDE - 1) : OFF_LANES + 4 * pick(0, LANES - 1);
  } else if (choice < 55) {
    // unmapped, read or write
    int which = pick(0, 2);
    request.addr = which == 0 ? 4 * pick(5, 15) : which == 1 ? 4 * pick(62, 63) : 4 * pick(100, 127);
    request.write = chance(0.5);
    request.wdata = rng_();
    request.strb = pick(0, 15);
  } else if (choice < 65) {
    // read-only write
    int which = pick(0, 3);
    request.addr = which == 0 ? OFF_PENDING : which == 1 ? OFF_INFO : which == 2 ? OFF_COUNTERS + 4 * pick(0, WIDE - 1) : OFF_LANES + 4 * pick(0, LANES - 1);
    request.write = true;
    request.wdata = rng_();
    request.strb = pick(0, 15);
  } else if (choice < 80) {
    request.addr = OFF_STATUS;
    request.write = true;
    request.wdata = chance(0.5) ? 0xFFFFFFFFu : static_cast<uint32_t>(rng_());
    request.strb = chance(0.7) ? 0xF : pick(0, 15);
  } else if (choice < 92) {
    request.addr = OFF_ENABLE;
    request.write = true;
    request.wdata = static_cast<uint32_t>(rng_());
    request.strb = chance(0.7) ? 0xF : pick(0, 15);
  } else {
    request.addr = OFF_CLEAR;
    request.write = true;
    request.wdata = chance(0.8) ? 1u : static_cast<uint32_t>(rng_());
    request.strb = chance(0.8) ? 0xF : pick(0, 15);
  }
  return request;
}

void Test::drive(const Events& events, const Request& request) {
  uint64_t error = 0, lost = 0;
  for (int word = 0; word < 7; word++) top_->lane_check[word] = 0;
  for (int lane = 0; lane < LANES; lane++) {
    if (events.check[lane]) error |= 1ull << lane;
    if (events.lost[lane]) lost |= 1ull << lane;
    for (int bit = 0; bit < CHECKS; bit++) {
      if ((events.check[lane] >> bit) & 1) {
        int position = CHECKS * lane + bit;
        top_->lane_check[position / 32] |= 1u << (position % 32);
      }
    }
  }
  top_->lane_error = error;
  top_->lane_lost = lost;

  // Memory counts: scrub_pass [1:0], wb_dropped [7:2], wb_done [13:8], ue from 14, corrected from 86
  for (int word = 0; word < 5; word++) top_->mem_counts[word] = 0;
  auto put = [&](int lsb, int width, uint32_t value) {
    for (int bit = 0; bit < width; bit++) {
      if ((value >> bit) & 1) top_->mem_counts[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
    }
  };
  put(0, 1, events.scrub_pass[0]);
  put(1, 1, events.scrub_pass[1]);
  put(2, 6, static_cast<uint32_t>(events.wb_dropped));
  put(8, 6, static_cast<uint32_t>(events.wb_done));
  for (int i = 0; i < MEM_COUNTERS; i++) {
    put(14 + 6 * i, 6, static_cast<uint32_t>(events.ue[i]));
    put(86 + 6 * i, 6, static_cast<uint32_t>(events.corrected[i]));
  }

  top_->cfg_event = static_cast<uint8_t>(((events.result != 0) << 6) | (events.result << 2) | (events.apb_done << 1) |
                                         events.slverr);
  top_->out_event = static_cast<uint8_t>((events.out_mem_ue << 1) | events.out_lane_bad);
  top_->spy_event =
      static_cast<uint8_t>((events.spy[0] << 3) | (events.spy[1] << 2) | (events.spy[2] << 1) | events.spy[3]);

  top_->req_valid = request.valid;
  top_->req_write = request.write;
  top_->req_addr = static_cast<uint16_t>(request.addr);
  top_->req_wdata = request.wdata;
  top_->req_strb = static_cast<uint8_t>(request.strb);
}

// Compare the outputs of the current cycle with both models
void Test::check_outputs() {
  bool expect_done = !outstanding_.empty() && outstanding_.front().cycle == cycle_ - 2;
  struct Side {
    const char* name;
    MonModel& model;
    bool done, error, irq;
    uint32_t rdata;
  };
  Side sides[2] = {{"wide", wide_, static_cast<bool>(top_->wide_done), static_cast<bool>(top_->wide_error),
                    static_cast<bool>(top_->wide_irq), top_->wide_rdata},
                   {"narrow", narrow_, static_cast<bool>(top_->narrow_done), static_cast<bool>(top_->narrow_error),
                    static_cast<bool>(top_->narrow_irq), top_->narrow_rdata}};
  for (auto& side : sides) {
    char text[200];
    if (side.irq != side.model.irq()) {
      std::snprintf(text, sizeof text, "%s irq %d, expected %d", side.name, side.irq, side.model.irq());
      fail(cycle_, text);
    }
    if (side.done != expect_done) {
      std::snprintf(text, sizeof text, "%s done %d, expected %d", side.name, side.done, expect_done);
      fail(cycle_, text);
    }
    if (expect_done && side.done) {
      const Pending& pending = outstanding_.front();
      int index = &side == &sides[0] ? 0 : 1;
      bool error = pending.error[index];
      uint32_t value = pending.value[index];
      if (side.error != error || (!error && !pending.request.write && side.rdata != value)) {
        std::snprintf(text, sizeof text, "%s %s of offset 0x%03x: error %d data 0x%08x, expected error %d data 0x%08x",
                      side.name, pending.request.write ? "write" : "read", pending.request.addr, side.error,
                      side.rdata, error, value);
        fail(cycle_, text);
      }
    }
  }
  if (expect_done) outstanding_.pop_front();
  if (top_->wide_irq && !last_irq_) coverage_.irq_rise++;
  if (!top_->wide_irq && last_irq_) coverage_.irq_fall++;
  last_irq_ = top_->wide_irq;
}

void Test::cycle(const Events& events, const Request& given, bool reset) {
  Request request = given;
  // The register file never sends two requests within three cycles
  if (request.valid && cycle_ - last_request_cycle_ < 3) request = Request{};
  if (reset) request = Request{};
  drive(events, request);
  top_->rst_n = !reset;
  top_->eval();

  if (reset) {
    wide_.reset();
    narrow_.reset();
    outstanding_.clear();
    reset_end_ = cycle_ + 1;
  } else {
    wide_.advance(cycle_);
    narrow_.advance(cycle_);
  }
  check_outputs();

  if (!reset) {
    if (request.valid) {
      // Expected responses come from the values of this cycle
      Pending pending{cycle_, request, {false, false}, {0, 0}};
      pending.error[0] = wide_.read(request.addr, request.write, pending.value[0]);
      pending.error[1] = narrow_.read(request.addr, request.write, pending.value[1]);
      outstanding_.push_back(pending);
      last_request_cycle_ = cycle_;
      if (cycle_ == reset_end_) coverage_.access_after_reset++;
    }
    // Coverage of the meeting cases
    if (request.valid && request.write && request.addr == OFF_CLEAR && (request.strb & 1) && (request.wdata & 1)) {
      if (sent_.count(cycle_ - 2) && sent_[cycle_ - 2].increments()[CNT_SLVERR] + sent_[cycle_ - 2].increments()[0])
        coverage_.clear_meets_increment++;
      if (sent_.count(cycle_ - 3) && sent_[cycle_ - 3].increments()[0]) coverage_.clear_drops_earlier++;
    }
    if (request.valid && request.write && request.addr == OFF_STATUS && sent_.count(cycle_ - 2)) {
      uint32_t mask = 0;
      for (int b = 0; b < 4; b++)
        if (request.strb & (1 << b)) mask |= 0xFFu << (8 * b);
      if (sent_[cycle_ - 2].status() & request.wdata & mask) coverage_.w1c_meets_event++;
    }
    bool all_lanes = true;
    for (int lane = 0; lane < LANES; lane++) all_lanes &= events.check[lane] != 0;
    if (all_lanes) coverage_.all_lanes_one_cycle++;
    for (int value : events.increments())
      if (value > 15) coverage_.increment_over_narrow_max++;
    wide_.record(cycle_, events, request);
    narrow_.record(cycle_, events, request);
    sent_[cycle_] = events;
    sent_.erase(sent_.begin(), sent_.lower_bound(cycle_ - 4));
  }

  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  cycle_++;
}

void Test::directed() {
  // Clear meeting an increment: CRC errors two cycles and three cycles before the clear
  for (int round = 0; round < 4; round++) {
    idle(6);
    Events early, late;
    early.check[3] = 1;
    early.slverr = true;
    late.check[5] = 1;
    late.check[6] = 1;
    late.slverr = true;
    cycle(early, Request{});
    cycle(late, Request{});
    idle(1);
    request(write_of(OFF_CLEAR, 1));
    idle(4);
    request(read_of(OFF_COUNTERS + 0));
    idle(3);
    request(read_of(OFF_COUNTERS + 4 * CNT_SLVERR));
    idle(3);
  }

  // W1C meeting a new event of its own bit, and the one just before it
  request(write_of(OFF_ENABLE, STATUS_MASK));
  idle(3);
  for (int round = 0; round < 4; round++) {
    Events event;
    event.slverr = true;
    cycle(event, Request{});
    idle(1);
    request(write_of(OFF_STATUS, 1u << ST_SLVERR));
    idle(3);
    request(read_of(OFF_STATUS));
    idle(3);
    request(write_of(OFF_STATUS, STATUS_MASK));
    idle(3);
    cycle(event, Request{});
    idle(2);
    request(write_of(OFF_STATUS, 1u << ST_SLVERR));
    idle(3);
    request(read_of(OFF_STATUS));
    idle(6);
  }

  // Every lane with every check in one cycle, read back in the wide monitor
  request(write_of(OFF_CLEAR, 1));
  idle(3);
  Events full;
  for (int lane = 0; lane < LANES; lane++) {
    full.check[lane] = 0x3F;
    full.lost[lane] = true;
  }
  cycle(full, Request{});
  idle(4);
  for (int kind = 0; kind < LANE_KINDS; kind++) {
    request(read_of(OFF_COUNTERS + 4 * kind));
    idle(3);
  }
  for (int lane = 0; lane < LANES; lane += 7) {
    request(read_of(OFF_LANES + 4 * lane));
    idle(3);
  }

  // Saturation of the wide counters and the lane fields, then irq by the mask
  request(write_of(OFF_STATUS, STATUS_MASK));
  idle(3);
  request(write_of(OFF_ENABLE, 1u << ST_SATURATED));
  idle(3);
  for (int i = 0; i < 10; i++) cycle(full, Request{});
  idle(5);
  request(read_of(OFF_COUNTERS));
  idle(3);
  request(read_of(OFF_LANES));
  idle(3);
  request(read_of(OFF_PENDING));
  idle(3);
  request(write_of(OFF_ENABLE, 0));
  idle(3);
  request(write_of(OFF_ENABLE, 1u << ST_SATURATED, 0x4));
  idle(3);
  request(write_of(OFF_STATUS, 1u << ST_SATURATED));
  idle(6);

  // Spy status bits
  for (int bit = 0; bit < 4; bit++) {
    Events spy;
    spy.spy[bit] = true;
    cycle(spy, Request{});
    idle(3);
    request(read_of(OFF_STATUS));
    idle(3);
    if (wide_.status() & (1u << (ST_SPY_TRIGGERED + bit))) coverage_.spy_bits_read++;
  }
  request(read_of(OFF_INFO));
  idle(3);
}

void Test::sweep() {
  for (int word = 0; word < 128; word++) {
    request(read_of(4 * word));
    idle(2);
  }
}

int Test::run() {
  // Reset, and an access in the first cycle after it
  top_->clk = 0;
  for (int i = 0; i < 3; i++) cycle(Events{}, Request{}, true);
  request(read_of(OFF_COUNTERS));
  idle(2);
  request(read_of(OFF_STATUS));
  idle(3);

  directed();

  // Random traffic with resets in the middle of it
  for (int block = 0; block < 40; block++) {
    double density = block % 4 == 0 ? 0.02 : block % 4 == 1 ? 0.3 : 0.8;
    for (int i = 0; i < 1500; i++) {
      Events events = random_events(density);
      Request request = chance(0.3) ? random_request() : Request{};
      cycle(events, request);
    }
    if (block % 10 == 9) {
      for (int i = 0; i < pick(1, 4); i++) cycle(random_events(0.5), Request{}, true);
      request(chance(0.5) ? read_of(OFF_COUNTERS + 4 * pick(0, WIDE - 1)) : read_of(OFF_STATUS));
      idle(3);
    }
    if (block % 8 == 7) {
      // Saturate something in the wide monitor
      for (int i = 0; i < 12; i++) {
        Events events = random_events(0.8);
        for (int lane = 0; lane < LANES; lane++) events.check[lane] |= 1;
        cycle(events, Request{});
      }
    }
  }
  sweep();
  idle(5);

  for (int i = 0; i < WIDE; i++)
    if (wide_.wide(i) == wide_.count_max()) coverage_.wide_saturated++;
  coverage_.wide_saturated += wide_.saturated_hits() > 0;

  struct Item {
    const char* name;
    long value;
  } items[] = {{"clear meets an increment", coverage_.clear_meets_increment},
               {"clear drops an earlier event", coverage_.clear_drops_earlier},
               {"W1C meets an event of its bit", coverage_.w1c_meets_event},
               {"all lanes bad in one cycle", coverage_.all_lanes_one_cycle},
               {"increment above the narrow maximum", coverage_.increment_over_narrow_max},
               {"wide counter saturated", coverage_.wide_saturated},
               {"SATURATED set (narrow)", narrow_.saturated_hits()},
               {"irq rises", coverage_.irq_rise},
               {"irq falls", coverage_.irq_fall},
               {"access in the first cycle after reset", coverage_.access_after_reset},
               {"spy status bits read set", coverage_.spy_bits_read}};
  for (auto& item : items) {
    std::printf("coverage %-40s %ld\n", item.name, item.value);
    if (item.value == 0) fail(cycle_, std::string("scenario never happened: ") + item.name);
  }
  std::printf("%ld cycles, %d failures\n", cycle_, failures);
  std::printf(failures ? "TEST FAILED\n" : "TEST PASSED\n");
  return failures ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "--seed=", 7) == 0) seed = static_cast<uint32_t>(std::strtoul(argv[i] + 7, nullptr, 0));
  }
  Verilated::commandArgs(argc, argv);
  Test test(seed);
  return test.run();
}
