// Self-checking unit test of dct_mem against a model of the table contents
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "dct_sram_dpi.h"
#include "mem_model.h"
#include "verilated.h"

using mem_model::Bits;
using mem_model::RowCode;

namespace {

constexpr int kMemReadLatency = 4;
constexpr int kPhases = 9;
constexpr int kOpRead = 0;
constexpr int kOpWrite = 1;
constexpr int kOpRowClear = 2;
constexpr int kOpBankClear = 3;
constexpr int kOpWalk = 4;
constexpr int kCountWidth = 5;
constexpr int kDrainCrossings = 9;

long failures = 0;
long checks = 0;

void check(bool condition, long cycle, const char* format, ...) __attribute__((format(printf, 3, 4)));
void check(bool condition, long cycle, const char* format, ...) {
  checks++;
  if (condition) return;
  failures++;
  if (failures <= 30) {
    va_list args;
    va_start(args, format);
    std::printf("FAIL cycle %ld: ", cycle);
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
}

// One row of a table in one bank, as the APB sees it
struct RowRef {
  int jet;
  int bank;
  int row;
};

// Expected result of a datapath read, taken when the read was issued
struct InlineExpect {
  long due;
  int port;  // CAL position, or POS + JET position
  bool ue;
  bool corrected;
  Bits data;
  int campaign;  // upset campaign row read while it held its upset, or -1
};

// Bits of a packed output port, whether Verilator made it an integer or a wide array
uint32_t port_bits(uint64_t value, int low, int width) {
  return static_cast<uint32_t>((value >> low) & ((1ull << width) - 1));
}
template <std::size_t N>
uint32_t port_bits(const VlWide<N>& value, int low, int width) {
  uint32_t result = 0;
  for (int b = 0; b < width; b++) result |= ((value[(low + b) / 32] >> ((low + b) % 32)) & 1u) << b;
  return result;
}

// Data of port index in a packed array of 222-bit rows against the model
template <std::size_t N>
bool row_data_equal(const VlWide<N>& value, int index, const Bits& data) {
  for (int w = 0; w * 32 < mem_model::kDataBits; w++) {
    int width = std::min(32, mem_model::kDataBits - 32 * w);
    int low = index * mem_model::kDataBits + 32 * w;
    uint64_t pair = value[low / 32];
    if (low / 32 + 1 < static_cast<int>(N)) pair |= static_cast<uint64_t>(value[low / 32 + 1]) << 32;
    uint32_t mask = width == 32 ? 0xffffffffu : (1u << width) - 1;
    if ((static_cast<uint32_t>(pair >> (low % 32)) & mask) != (data[w] & mask)) return false;
  }
  return true;
}

// 3-bit clustered upsets: cells as (SRAM row offset, physical bit offset)
struct Shape {
  const char* name;
  int cells[3][2];
};
constexpr int kShapes = 6;
constexpr int kSlotOffsets = 9;
constexpr Shape kShape[kShapes] = {
    {"row of three", {{0, 0}, {0, 1}, {0, 2}}},
    {"column of three", {{0, 0}, {1, 0}, {2, 0}}},
    {"L without lower right", {{0, 0}, {0, 1}, {1, 0}}},
    {"L without lower left", {{0, 0}, {0, 1}, {1, 1}}},
    {"L without upper right", {{0, 0}, {1, 0}, {1, 1}}},
    {"L without upper left", {{0, 1}, {1, 0}, {1, 1}}},
};

enum Path { kPathDatapath, kPathScrub, kPathApbShadow, kPathApbInUse, kPaths };
constexpr const char* kPathName[kPaths] = {"datapath", "scrubber", "APB, shadow bank", "APB, bank in use"};
enum Outcome { kCorrected, kDetected, kSilent, kOutcomes };
constexpr const char* kOutcomeName[kOutcomes] = {"corrected", "detected", "silent"};

// Upsets per read path, each a multiple of the 54 shape and offset pairs. A
// table read returns one word, so an upset costs about 100 cycles there against
// one on the datapath, and the split keeps the run near two minutes on one core.
constexpr long kCampaignDatapath = 54L * 1650;
constexpr long kCampaignScrub = 54L * 200;
constexpr long kCampaignApbShadow = 54L * 10;
constexpr long kCampaignApbInUse = 54L * 3;

struct Request {
  int op = kOpRead;
  RowRef ref{0, 0, 0};
  int word = 0;
  uint32_t wdata = 0;
  int strb = 0;
  bool force_in_use = false;
  // expectations
  bool expect_error = false;
  uint32_t expect_rdata = 0;
  uint32_t expect_crc = 0;
  long start = 0;
  long done_cycle = -1;
  bool error = false;
  uint32_t rdata = 0;
  uint32_t crc = 0;
  bool walk_ue = false;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& selected)
      : context_(context), top_(new Vtb(context)), selected_(selected) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void run_all();

 private:
  // Geometry
  int core_ = 0, pos_ = 0, cal_rows_ = 0, jet_rows_ = 0, jet_sram_rows_ = 0;

  VerilatedContext* context_;
  Vtb* top_;
  std::string selected_;
  RowCode code_;
  std::mt19937 rng_{12345};
  long cycle_ = 0;

  // Model of the table contents: [table][bank][row]
  std::vector<Bits> model_[2][2];
  std::vector<Bits> clean_[2][2];

  // Timing and datapath
  bool in_reset_ = true;
  bool running_ = false;
  int phase_ = 0;
  int hold_left_ = 0;
  bool hold_enable_ = false;
  bool datapath_enable_ = true;
  bool jet_read_always_ = false;
  bool swap_pending_ = false;
  int pointer_ = 0;
  int tag_ = 0;
  int drain_left_ = 0;
  int jet_rows_read_[2] = {0, 0};
  std::deque<InlineExpect> inline_expect_;
  long inline_checked_ = 0;
  long inline_corrected_ = 0;
  long inline_ue_ = 0;
  bool previous_phase8_ = false;
  std::vector<long> phase8_starts_;

  // Upsets re-applied every crossing
  struct Stuck {
    int sram_id;
    int row;
    int bit;
    int value;
  };
  std::vector<Stuck> stuck_;

  // Request port
  bool req_active_ = false;
  Request req_;
  long max_read_wait_in_use_ = 0;

  // Monitor totals
  long mon_wb_dropped_ = 0;
  long mon_wb_done_ = 0;
  long mon_corrected_ = 0;
  long mon_ue_ = 0;
  long mon_scrub_ue_ = 0;
  long scrub_ue_pulses_[2] = {0, 0};

  long scrub_ue_read_cycle_[2] = {-1, -1};

  // ---- geometry helpers
  int sram_id(const RowRef& ref) const {
    if (!ref.jet) return (ref.bank ? 32 : 0) + ref.row % pos_;
    return (ref.bank ? 96 : 64) + ref.row / jet_sram_rows_;
  }
  int sram_row(const RowRef& ref) const {
    return ref.jet ? ref.row % jet_sram_rows_ : ref.row / pos_;
  }
  int rows(int jet) const { return jet ? jet_rows_ : cal_rows_; }
  bool in_use(int bank) const { return bank == pointer_ || drain_left_ > 0; }
  int shadow() const { return 1 - pointer_; }

  Bits raw(const RowRef& ref) {
    std::vector<uint32_t> words;
    if (!dct_sram_read_row(sram_id(ref), sram_row(ref), words)) {
      check(false, cycle_, "backdoor read of SRAM %d failed", sram_id(ref));
      return Bits{};
    }
    Bits bits{};
    for (int i = 0; i < mem_model::kRowWords; i++) bits[i] = words[i];
    return bits;
  }
  void write_raw(const RowRef& ref, const Bits& bits) {
    std::vector<uint32_t> words(bits.begin(), bits.end());
    dct_sram_write_row(sram_id(ref), sram_row(ref), words);
  }
  RowCode::Damage damage(const RowRef& ref) {
    return RowCode::damage(raw(ref), clean_[ref.jet][ref.bank][ref.row]);
  }
  void set_model(const RowRef& ref, const Bits& data) {
    model_[ref.jet][ref.bank][ref.row] = data;
    clean_[ref.jet][ref.bank][ref.row] = code_.encode(data);
  }
  Bits random_data() {
    Bits data{};
    for (int i = 0; i < mem_model::kApbWords; i++) data[i] = rng_();
    data[6] &= 0x3fffffff;
    return data;
  }
  RowRef random_ref(int jet, int bank) {
    return RowRef{jet, bank, static_cast<int>(rng_() % rows(jet))};
  }

  // ---- upsets
  void inject_correctable(const RowRef& ref) {
    int id = sram_id(ref), row = sram_row(ref);
    int slot = rng_() % 28;
    int kind = rng_() % 4;
    if (kind == 0) {
      dct_sram_flip_bit(id, row, 9 * slot + 8);
    } else {
      int first = rng_() % 8;
      int count = 1 + rng_() % 3;
      for (int b = first; b < first + count && b < 8; b++) dct_sram_flip_bit(id, row, 9 * slot + b);
      // a horizontal double across the slot boundary hits a symbol and a single bit
      if (kind == 3 && slot > 0) dct_sram_flip_bit(id, row, 9 * slot - 1);
    }
  }
  void inject_uncorrectable(const RowRef& ref) {
    int id = sram_id(ref), row = sram_row(ref);
    int first = rng_() % 28;
    int second = (first + 1 + rng_() % 27) % 28;
    dct_sram_flip_bit(id, row, 9 * first + rng_() % 8);
    dct_sram_flip_bit(id, row, 9 * second + rng_() % 8);
  }
  bool request_targets(const RowRef& ref) const {
    return req_active_ && req_.op != kOpWalk && req_.op != kOpBankClear && req_.ref.jet == ref.jet &&
           req_.ref.bank == ref.bank && req_.ref.row == ref.row;
  }

  // ---- simulation
  void drive();
  void sample();
  void step();
  void crossing_start();
  void run_cycles(long count) {
    for (long i = 0; i < count; i++) step();
  }
  void run_crossings(long count) { run_cycles(count * kPhases); }
  void reset(int cycles);

  // ---- requests
  void start_request(const Request& request);
  bool request_busy() const { return req_active_; }
  Request finish(const Request& request, long limit, const char* what);
  Request apb_read(const RowRef& ref, int word, long limit = 2000);
  Request apb_write(const RowRef& ref, int word, uint32_t data, int strb, long limit = 2000);
  Request row_clear(const RowRef& ref);
  Request bank_clear(int bank);
  Request walk(int bank, long limit);
  uint32_t model_word(const RowRef& ref, int word) const {
    uint32_t value = model_[ref.jet][ref.bank][ref.row][word];
    return word == 6 ? value & 0x3fffffff : value;
  }
  uint32_t model_crc(int bank) const;
  void check_raw(const RowRef& ref, const char* what);
  void check_all_clean(const char* what);
  void swap_banks();
  void fill_backdoor(int bank);

  // ---- tests
  void test_reset_and_first_request();
  void test_apb_rmw();
  void test_inline_upsets();
  void test_scrub_bound(int jet, int rounds);
  void test_ue_handling();
  void test_bank_clear();
  void test_walk();
  void test_stale_drop();
  void test_stuck_cell(int jet);
  void test_in_use_reads_with_upsets();
  void test_reset_mid_traffic();
  void test_random(long crossings);

  // ---- protocol model counterexamples
  void wait_phase(int phase) {
    while (!(running_ && phase_ == phase)) step();
  }
  void wait_drain() {
    while (drain_left_ > 0 || swap_pending_) step();
  }
  long await_scrub_read(const RowRef& ref);
  void test_read_across_swap();
  void test_walk_back_to_back();
  void test_writeback_after_write(int jet, int op);
  void test_writeback_after_rmw();

  // ---- 3-bit upset campaign
  struct CampaignRow {
    RowRef ref;
    int sram_row;
    std::vector<int> bits;
    Bits injected;
    int outcome;
    long read_cycle;
  };
  struct Upset {
    int shape;
    int offset;
    int sram_id;
    int first_row;
    int rows_begin;
    int rows_end;
  };
  int campaign_path_ = -1;
  int jet_window_[2] = {0, 0};
  std::vector<Upset> upsets_;
  std::vector<CampaignRow> campaign_rows_;
  std::map<int, int> campaign_index_;
  long campaign_serial_[kPaths] = {};
  long tally_[kPaths][kShapes][kSlotOffsets][kOutcomes] = {};
  long reinjected_ = 0;

  static int row_key(const RowRef& ref) { return (ref.jet * 2 + ref.bank) * 256 + ref.row; }
  RowRef sram_ref(int jet, int bank, int position, int row) const {
    return jet ? RowRef{1, bank, position * jet_sram_rows_ + row} : RowRef{0, bank, row * pos_ + position};
  }
  bool campaign_running_ = false;
  bool holds_upset(const CampaignRow& row) const {
    for (int bit : row.bits) {
      if (dct_sram_peek_bit(sram_id(row.ref), row.sram_row, bit) != mem_model::get_bit(row.injected, bit))
        return false;
    }
    return true;
  }
  Bits issue_raw(const RowRef& ref);
  int campaign_match(int path, const RowRef& ref, const Bits& now);
  void campaign_record(int index, bool ue, bool data_ok);
  void sample_scrub_probe();
  bool campaign_place(int path, int bank, std::vector<std::vector<char>>& used, int slice = -1);
  void campaign_close(int path, const Upset& upset);
  void campaign_inject(int path, int bank, int limit);
  bool campaign_all_read() const;
  void campaign_reinject();
  void campaign_finish(int path);
  void campaign_datapath_batch(long limit);
  void campaign_scrub(long planned);
  void campaign_apb_upset(int path);
  int campaign_apb_row(CampaignRow& row, bool in_use_path);
  void test_upset_campaign();
  bool run_selected();
};

void Bench::drive() {
  top_->rst_n = in_reset_ ? 0 : 1;
  top_->tb_phase = phase_;
  bool data_phase = running_ && phase_ < 8;
  top_->cal_rd_en = data_phase && datapath_enable_;
  top_->cal_rd_bank = tag_;
  top_->jet_rd_en = 0;
  top_->jet_rd_bank = tag_ ? 3 : 0;
  top_->jet_rd_row = 0;
  for (int p = 0; p < 2; p++) {
    if (data_phase && datapath_enable_ && campaign_path_ == kPathDatapath) {
      top_->jet_rd_en |= 1 << p;
      jet_rows_read_[p] = jet_window_[p] + phase_;
    } else if (data_phase && datapath_enable_ && (jet_read_always_ || rng_() % 8 != 0)) {
      top_->jet_rd_en |= 1 << p;
      jet_rows_read_[p] = rng_() % jet_sram_rows_;
    } else {
      jet_rows_read_[p] = -1;
    }
  }
  top_->jet_rd_row = (jet_rows_read_[0] < 0 ? 0 : jet_rows_read_[0]) |
                     ((jet_rows_read_[1] < 0 ? 0 : jet_rows_read_[1]) << 6);

  top_->req_valid = req_active_ && !in_reset_;
  top_->req_op = req_.op;
  top_->req_table_jet = req_.ref.jet;
  top_->req_bank = req_.ref.bank;
  top_->req_in_use = req_.force_in_use || in_use(req_.ref.bank);
  top_->req_row = req_.ref.row;
  top_->req_word = req_.word;
  top_->req_wdata = req_.wdata;
  top_->req_strb = req_.strb;
}

// Outputs of the current cycle, before the rising edge
void Bench::sample() {
  top_->clk = 0;
  top_->eval();

  bool phase8_start = running_ && phase_ == 8 && !previous_phase8_;

  // Expected results of datapath reads issued now
  if (running_ && phase_ < 8 && datapath_enable_) {
    for (int s = 0; s < pos_; s++) {
      RowRef ref{0, tag_, phase_ * pos_ + s};
      Bits now = issue_raw(ref);
      RowCode::Damage hit = RowCode::damage(now, clean_[0][tag_][ref.row]);
      inline_expect_.push_back(InlineExpect{cycle_ + kMemReadLatency, s, hit.uncorrectable(),
                                            !hit.clean() && !hit.uncorrectable(), model_[0][tag_][ref.row],
                                            campaign_match(kPathDatapath, ref, now)});
    }
    for (int p = 0; p < 2; p++) {
      if (jet_rows_read_[p] < 0) continue;
      RowRef ref{1, tag_, p * jet_sram_rows_ + jet_rows_read_[p]};
      Bits now = issue_raw(ref);
      RowCode::Damage hit = RowCode::damage(now, clean_[1][tag_][ref.row]);
      inline_expect_.push_back(InlineExpect{cycle_ + kMemReadLatency, pos_ + p, hit.uncorrectable(),
                                            !hit.clean() && !hit.uncorrectable(), model_[1][tag_][ref.row],
                                            campaign_match(kPathDatapath, ref, now)});
    }
  }

  // Datapath results due now
  std::vector<bool> expected_valid(pos_ + 2, false);
  while (!inline_expect_.empty() && inline_expect_.front().due == cycle_) {
    const InlineExpect& e = inline_expect_.front();
    expected_valid[e.port] = true;
    bool jet = e.port >= pos_;
    int index = jet ? e.port - pos_ : e.port;
    bool valid = jet ? (top_->jet_valid >> index) & 1 : (top_->cal_valid >> index) & 1;
    bool ue = jet ? (top_->jet_ue >> index) & 1 : (top_->cal_ue >> index) & 1;
    bool corrected = jet ? (top_->jet_corrected >> index) & 1 : (top_->cal_corrected >> index) & 1;
    check(valid, cycle_, "%s port %d: no data %d cycles after the read", jet ? "JET" : "CAL", index,
          kMemReadLatency);
    check(ue == e.ue, cycle_, "%s port %d: ue %d, expected %d", jet ? "JET" : "CAL", index, ue, e.ue);
    bool same = ue || (jet ? row_data_equal(top_->jet_data, index, e.data)
                           : row_data_equal(top_->cal_data, index, e.data));
    if (e.campaign >= 0) campaign_record(e.campaign, ue, same);
    if (!e.ue) {
      check(corrected == e.corrected, cycle_, "%s port %d: corrected %d, expected %d", jet ? "JET" : "CAL",
            index, corrected, e.corrected);
      check(same, cycle_, "%s port %d: data differs from the model", jet ? "JET" : "CAL", index);
    }
    inline_checked_++;
    if (e.corrected) inline_corrected_++;
    if (e.ue) inline_ue_++;
    inline_expect_.pop_front();
  }
  for (int s = 0; s < pos_; s++) {
    if (!expected_valid[s]) {
      check(!((top_->cal_valid >> s) & 1), cycle_, "CAL port %d: data without a read", s);
    }
  }
  for (int p = 0; p < 2; p++) {
    if (!expected_valid[pos_ + p]) {
      check(!((top_->jet_valid >> p) & 1), cycle_, "JET port %d: data without a read", p);
    }
  }

  // Scrub UE: exactly MEM_RD_LATENCY after the first cycle of a phase 8
  if (top_->scrub_ue) {
    bool timed = false;
    for (long start : phase8_starts_) {
      if (start == cycle_ - kMemReadLatency) timed = true;
    }
    check(timed, cycle_, "scrub UE not %d cycles after a phase 8 start", kMemReadLatency);
    scrub_ue_pulses_[top_->scrub_ue_bank & 1]++;
    scrub_ue_read_cycle_[top_->scrub_ue_bank & 1] = cycle_ - kMemReadLatency;
  }
  sample_scrub_probe();

  if (phase8_start) {
    phase8_starts_.push_back(cycle_);
    if (phase8_starts_.size() > 8) phase8_starts_.erase(phase8_starts_.begin());
  }

  // Monitor counts
  uint64_t counts = top_->mon_counts;
  auto field = [&](int index) {
    return static_cast<long>((counts >> (kCountWidth * index)) & ((1u << kCountWidth) - 1));
  };
  mon_wb_dropped_ += field(0);
  mon_wb_done_ += field(1);
  mon_scrub_ue_ += field(2);
  mon_ue_ += field(3) + field(4) + field(7) + field(8);
  mon_corrected_ += field(5) + field(6) + field(9) + field(10);

  // Request port
  if (in_reset_) {
    check(!top_->rsp_done, cycle_, "response during reset");
  }
  if (!top_->clear_done) {
    check(!top_->rsp_done, cycle_, "response before the bank clear is done");
  }
  if (top_->walk_done) {
    check(req_active_ && req_.op == kOpWalk && top_->rsp_done, cycle_, "walk done without a walk request");
  }
  if (top_->rsp_done) {
    check(req_active_, cycle_, "response without a request");
    if (req_active_) {
      req_.done_cycle = cycle_;
      req_.error = top_->rsp_error;
      req_.rdata = top_->rsp_rdata;
      req_.crc = top_->walk_crc;
      req_.walk_ue = top_->walk_ue;
      if (req_.op == kOpWalk) check(top_->walk_done, cycle_, "walk response without walk done");
      req_active_ = false;
    }
  }
}

void Bench::crossing_start() {
  if (drain_left_ > 0) drain_left_--;
  if (swap_pending_) {
    pointer_ = 1 - pointer_;
    drain_left_ = kDrainCrossings;
    swap_pending_ = false;
  }
  tag_ = pointer_;
  // re-apply permanent upsets
  for (const Stuck& s : stuck_) dct_sram_poke_bit(s.sram_id, s.row, s.bit, s.value);
}

void Bench::step() {
  // phase for this cycle
  drive();
  sample();
  top_->clk = 1;
  top_->eval();
  cycle_++;
  previous_phase8_ = running_ && phase_ == 8;
  if (in_reset_) return;
  if (!running_) {
    if (top_->clear_done) {
      running_ = true;
      phase_ = 0;
      crossing_start();
    }
    return;
  }
  if (phase_ == 8 && hold_left_ > 0) {
    hold_left_--;
    return;
  }
  phase_ = (phase_ + 1) % kPhases;
  if (phase_ == 8 && hold_enable_ && rng_() % 16 == 0) hold_left_ = 1 + rng_() % 3;
  if (phase_ == 0) crossing_start();
}

void Bench::reset(int cycles) {
  in_reset_ = true;
  running_ = false;
  hold_left_ = 0;
  swap_pending_ = false;
  req_active_ = false;
  inline_expect_.clear();
  phase8_starts_.clear();
  top_->rst_n = 0;
  top_->clk = 0;
  top_->eval();
  for (int i = 0; i < cycles; i++) step();
  in_reset_ = false;
  pointer_ = 0;
  tag_ = 0;
  drain_left_ = 0;
  stuck_.clear();
  for (int t = 0; t < 2; t++) {
    for (int b = 0; b < 2; b++) {
      model_[t][b].assign(rows(t), Bits{});
      clean_[t][b].assign(rows(t), code_.encode(Bits{}));
    }
  }
}

void Bench::start_request(const Request& request) {
  check(!req_active_, cycle_, "request started while one is active");
  req_ = request;
  req_.start = cycle_;
  req_.done_cycle = -1;
  req_active_ = true;
}

Request Bench::finish(const Request& request, long limit, const char* what) {
  start_request(request);
  long start = cycle_;
  while (req_active_ && cycle_ - start < limit) step();
  check(!req_active_, cycle_, "%s: no response within %ld cycles", what, limit);
  if (req_active_) {
    req_active_ = false;
    step();
  }
  return req_;
}

Request Bench::apb_read(const RowRef& ref, int word, long limit) {
  Request r;
  r.op = kOpRead;
  r.ref = ref;
  r.word = word;
  bool ue = damage(ref).uncorrectable();
  bool busy = in_use(ref.bank);
  Request done = finish(r, limit, "table read");
  check(done.error == ue, cycle_, "read %s bank %d row %d: error %d, expected %d", ref.jet ? "JET" : "CAL",
        ref.bank, ref.row, done.error, ue);
  uint32_t expected = ue ? 0 : model_word(ref, word);
  check(done.rdata == expected, cycle_, "read %s bank %d row %d word %d: 0x%08x, expected 0x%08x",
        ref.jet ? "JET" : "CAL", ref.bank, ref.row, word, done.rdata, expected);
  if (busy) max_read_wait_in_use_ = std::max(max_read_wait_in_use_, done.done_cycle - done.start);
  return done;
}

Request Bench::apb_write(const RowRef& ref, int word, uint32_t data, int strb, long limit) {
  Request r;
  r.op = kOpWrite;
  r.ref = ref;
  r.word = word;
  r.wdata = data;
  r.strb = strb;
  Bits before = raw(ref);
  bool ue = damage(ref).uncorrectable();
  Request done = finish(r, limit, "table write");
  check(done.error == ue, cycle_, "write %s bank %d row %d: error %d, expected %d", ref.jet ? "JET" : "CAL",
        ref.bank, ref.row, done.error, ue);
  if (ue) {
    check(raw(ref) == before, cycle_, "refused write changed the row");
    return done;
  }
  Bits updated = model_[ref.jet][ref.bank][ref.row];
  for (int byte = 0; byte < 4; byte++) {
    if (!((strb >> byte) & 1)) continue;
    for (int b = 0; b < 8; b++) {
      int index = 32 * word + 8 * byte + b;
      if (index < mem_model::kDataBits) mem_model::set_bit(updated, index, (data >> (8 * byte + b)) & 1);
    }
  }
  set_model(ref, updated);
  check_raw(ref, "after a table write");
  return done;
}

Request Bench::row_clear(const RowRef& ref) {
  Request r;
  r.op = kOpRowClear;
  r.ref = ref;
  Request done = finish(r, 2000, "row clear");
  check(!done.error, cycle_, "row clear returned an error");
  set_model(ref, Bits{});
  check_raw(ref, "after a row clear");
  return done;
}

Request Bench::bank_clear(int bank) {
  Request r;
  r.op = kOpBankClear;
  r.ref = RowRef{0, bank, 0};
  Request done = finish(r, 5000, "bank clear");
  check(!done.error, cycle_, "bank clear returned an error");
  for (int t = 0; t < 2; t++) {
    for (int row = 0; row < rows(t); row++) {
      RowRef ref{t, bank, row};
      set_model(ref, Bits{});
      check_raw(ref, "after a bank clear");
    }
  }
  return done;
}

uint32_t Bench::model_crc(int bank) const {
  uint32_t crc = 0xffffffffu;
  for (int t = 0; t < 2; t++) {
    for (int row = 0; row < rows(t); row++) {
      for (int w = 0; w < mem_model::kApbWords; w++) crc = mem_model::crc32_update(crc, model_word({t, bank, row}, w));
    }
  }
  return crc;
}

Request Bench::walk(int bank, long limit) {
  Request r;
  r.op = kOpWalk;
  r.ref = RowRef{0, bank, 0};
  return finish(r, limit, "walk");
}

void Bench::check_raw(const RowRef& ref, const char* what) {
  Bits row = raw(ref);
  for (int b = 252; b < 256; b++) mem_model::set_bit(row, b, 0);
  check(row == clean_[ref.jet][ref.bank][ref.row], cycle_, "%s: raw %s bank %d row %d is not the full encode",
        what, ref.jet ? "JET" : "CAL", ref.bank, ref.row);
}

void Bench::check_all_clean(const char* what) {
  for (int t = 0; t < 2; t++)
    for (int b = 0; b < 2; b++)
      for (int row = 0; row < rows(t); row++) check_raw({t, b, row}, what);
}

void Bench::swap_banks() {
  // A swap happens at phase 0, and the old bank drains for two crossings here.
  while (!(running_ && phase_ == 8)) step();
  pointer_ = 1 - pointer_;
  drain_left_ = 2;
  while (phase_ != 0) step();
  run_crossings(3);
}

// The design cannot see a backdoor write, so a correction read before it may
// still be written back over it. We write the bank twice, with enough phase 8
// slots in between for every such write-back to land.
void Bench::fill_backdoor(int bank) {
  for (int t = 0; t < 2; t++) {
    for (int row = 0; row < rows(t); row++) {
      RowRef ref{t, bank, row};
      set_model(ref, random_data());
      write_raw(ref, clean_[t][bank][row]);
    }
  }
  run_crossings(4);
  for (int t = 0; t < 2; t++) {
    for (int row = 0; row < rows(t); row++) write_raw({t, bank, row}, clean_[t][bank][row]);
  }
}

// ---------------------------------------------------------------- tests

void Bench::test_reset_and_first_request() {
  // The SRAMs start with random contents. A write to the shadow bank is
  // presented in the first cycle after reset and completes after the clear.
  reset(5);
  Request r;
  r.op = kOpWrite;
  r.ref = RowRef{0, 1, 5};
  r.word = 2;
  r.wdata = 0xa5c3e781u;
  r.strb = 0xf;
  start_request(r);
  long start = cycle_;
  long clear_seen = -1;
  while (req_active_ && cycle_ - start < 400) {
    step();
    if (clear_seen < 0 && top_->clear_done) clear_seen = cycle_;
  }
  check(!req_active_, cycle_, "first request after reset did not complete");
  check(clear_seen > 0 && clear_seen - start <= jet_sram_rows_ + 2, cycle_, "clear took %ld cycles",
        clear_seen - start);
  check(!req_.error, cycle_, "first request after reset returned an error");
  Bits data{};
  data[2] = 0xa5c3e781u;
  set_model(r.ref, data);
  check_all_clean("after the post-reset clear");
  run_crossings(2);
  apb_read(r.ref, 2);
  std::printf("reset: clear done %ld cycles after reset, first request done after %ld cycles\n",
              clear_seen - start, req_.done_cycle - start);
}

void Bench::test_apb_rmw() {
  for (int i = 0; i < 150; i++) {
    int jet = rng_() % 2;
    RowRef ref = random_ref(jet, shadow());
    int word = rng_() % 7;
    int strb = rng_() % 16;
    apb_write(ref, word, rng_(), strb);
    apb_read(ref, rng_() % 7);
    if (i % 5 == 0) apb_read(ref, word);
  }
  // reads of the active bank go to phase 8
  for (int i = 0; i < 20; i++) apb_read(random_ref(rng_() % 2, pointer_), rng_() % 7);
}

void Bench::test_inline_upsets() {
  // both tables from both banks, with upsets in the active bank
  for (int round = 0; round < 4; round++) {
    fill_backdoor(shadow());
    swap_banks();
    for (int c = 0; c < 40; c++) {
      for (int n = 0; n < 3; n++) {
        RowRef ref = random_ref(rng_() % 2, pointer_);
        if (damage(ref).clean()) inject_correctable(ref);
      }
      run_crossings(1);
    }
    run_crossings(4 * 2 * jet_sram_rows_ + 4);
    check_all_clean("after in-line upsets");
  }
}

void Bench::test_scrub_bound(int jet, int rounds) {
  // One correctable upset per SRAM position, either bank, repaired within the
  // scrub bound of the specification.
  int sram_rows = jet ? jet_sram_rows_ : 8;
  long bound = 4L * 2 * sram_rows;
  int positions = jet ? 2 : pos_;
  for (int round = 0; round < rounds; round++) {
    std::vector<RowRef> hit;
    for (int p = 0; p < positions; p++) {
      int bank = rng_() % 2;
      int sram_row = rng_() % sram_rows;
      RowRef ref = jet ? RowRef{1, bank, p * jet_sram_rows_ + sram_row} : RowRef{0, bank, sram_row * pos_ + p};
      inject_correctable(ref);
      hit.push_back(ref);
    }
    run_crossings(bound + 2);
    for (const RowRef& ref : hit) check_raw(ref, jet ? "JET scrub bound" : "CAL scrub bound");
  }
}

void Bench::test_ue_handling() {
  // RMW of an uncorrectable row is refused, ROW_CLEAR repairs it.
  for (int i = 0; i < 6; i++) {
    RowRef ref = random_ref(i % 2, shadow());
    inject_uncorrectable(ref);
    apb_write(ref, rng_() % 7, rng_(), 0xf);
    apb_read(ref, 0);
    row_clear(ref);
    apb_write(ref, 3, rng_(), 0x5);
    apb_read(ref, 3);
  }
  // An uncorrectable shadow row is reported by the scrubber.
  long before = scrub_ue_pulses_[shadow()];
  RowRef ref = random_ref(0, shadow());
  inject_uncorrectable(ref);
  run_crossings(4 * 2 * 8 + 2);
  check(scrub_ue_pulses_[shadow()] > before, cycle_, "scrubber did not report the uncorrectable shadow row");
  row_clear(ref);
  // An uncorrectable active row reads as UE in line until software clears it.
  RowRef active = random_ref(0, pointer_);
  inject_uncorrectable(active);
  run_crossings(3);
  apb_read(active, 1);
  swap_banks();
  row_clear(active);
}

void Bench::test_bank_clear() {
  fill_backdoor(shadow());
  bank_clear(shadow());
  for (int i = 0; i < 10; i++) apb_read(random_ref(rng_() % 2, shadow()), rng_() % 7);
}

void Bench::test_walk() {
  for (int i = 0; i < 3; i++) {
    fill_backdoor(shadow());
    for (int n = 0; n < 10; n++) {
      RowRef ref = random_ref(rng_() % 2, shadow());
      if (damage(ref).clean()) inject_correctable(ref);
    }
    Request done = walk(shadow(), 20000);
    uint32_t expected = model_crc(shadow());
    check(done.crc == expected, cycle_, "walk CRC 0x%08x, expected 0x%08x", done.crc, expected);
    check(!done.walk_ue, cycle_, "walk reported UE on a correctable bank");
    if (i == 0)
      std::printf("walk: %d rows in %ld cycles, CRC register 0x%08x\n", cal_rows_ + jet_rows_,
                  done.done_cycle - done.start, done.crc);
  }
  // an uncorrectable row is reported and the walk still ends
  RowRef ref = random_ref(1, shadow());
  inject_uncorrectable(ref);
  Request done = walk(shadow(), 20000);
  check(done.walk_ue && done.error, cycle_, "walk missed the uncorrectable row");
  row_clear(ref);
  // a walk of a bank that is still draining waits for the drain to end
  fill_backdoor(shadow());
  while (!(running_ && phase_ == 8)) step();
  pointer_ = 1 - pointer_;
  drain_left_ = 3;
  while (phase_ != 0) step();
  Request r;
  r.op = kOpWalk;
  r.ref = RowRef{0, 1 - pointer_, 0};
  done = finish(r, 20000, "walk during drain");
  check(done.crc == model_crc(1 - pointer_), cycle_, "walk during drain: wrong CRC");
  check(done.done_cycle - done.start > 2 * kPhases, cycle_, "walk did not wait for the drain");
}

void Bench::test_stale_drop() {
  // A correctable upset in a shadow row, and a write to that row that reads
  // before phase 8 and writes after it, so a scrub correction read in that
  // phase 8 would restore the old data.
  long dropped_before = mon_wb_dropped_;
  int sram_row = rng_() % 8;
  int position = rng_() % pos_;
  RowRef ref{0, shadow(), sram_row * pos_ + position};
  for (int i = 0; i < 240; i++) {
    inject_correctable(ref);
    while (phase_ != 4 + i % 4) step();
    apb_write(ref, rng_() % 7, rng_(), 0xf);
    run_crossings(3);
    check_raw(ref, "stale correction");
    apb_read(ref, rng_() % 7);
  }
  check(mon_wb_dropped_ > dropped_before, cycle_, "no correction was dropped in the straddle test");
  std::printf("stale drop: %ld dropped corrections counted\n", mon_wb_dropped_ - dropped_before);
}

void Bench::test_stuck_cell(int jet) {
  // A permanent flip in one active row, corrected on every read, with
  // continuous reads of the active bank and upsets in other rows.
  RowRef stuck_ref = jet ? RowRef{1, pointer_, static_cast<int>(rng_() % jet_sram_rows_)}
                         : RowRef{0, pointer_, static_cast<int>(rng_() % cal_rows_)};
  int bit = 9 * (rng_() % 28) + rng_() % 9;
  int value = !mem_model::get_bit(clean_[stuck_ref.jet][stuck_ref.bank][stuck_ref.row], bit);
  stuck_.push_back(Stuck{sram_id(stuck_ref), sram_row(stuck_ref), bit, value});
  dct_sram_poke_bit(sram_id(stuck_ref), sram_row(stuck_ref), bit, value);

  int sram_rows = jet ? jet_sram_rows_ : 8;
  long bound = 4L * 2 * sram_rows + 3;
  long reads = 0;
  long worst = 0;
  for (int round = 0; round < 3; round++) {
    // an upset in another row of the same position, either bank
    RowRef other = stuck_ref;
    while (other.row == stuck_ref.row || sram_id(other) % 32 != sram_id(stuck_ref) % 32) {
      other = random_ref(jet, rng_() % 2);
    }
    inject_correctable(other);
    long start = cycle_;
    while (cycle_ - start < bound * kPhases) {
      RowRef target = random_ref(jet, pointer_);
      if (rng_() % 2) {
        int position_row = jet ? stuck_ref.row - sram_row(stuck_ref) + static_cast<int>(rng_() % jet_sram_rows_)
                               : static_cast<int>(rng_() % 8) * pos_ + stuck_ref.row % pos_;
        target = RowRef{jet, pointer_, position_row};
      }
      Request done = apb_read(target, rng_() % 7, 200);
      worst = std::max(worst, done.done_cycle - done.start);
      reads++;
    }
    check_raw(other, jet ? "JET row beside a stuck cell" : "CAL row beside a stuck cell");
  }
  check(worst <= 6 * kPhases, cycle_, "read of the active bank took %ld cycles next to a stuck cell", worst);
  std::printf("stuck %s cell: %ld reads of the active bank, longest %ld cycles\n", jet ? "JET" : "CAL", reads,
              worst);
  stuck_.clear();
  run_crossings(bound);
  check_raw(stuck_ref, "stuck row after release");
}

void Bench::test_in_use_reads_with_upsets() {
  // Continuous reads of the active JET table take phase 8 turns, and every
  // row of both banks is still scrubbed within the bound.
  long bound = 4L * 2 * jet_sram_rows_ + 3;
  long worst = 0;
  for (int round = 0; round < 2; round++) {
    std::vector<RowRef> hit;
    for (int p = 0; p < 2; p++) {
      RowRef ref{1, shadow(), p * jet_sram_rows_ + static_cast<int>(rng_() % jet_sram_rows_)};
      inject_correctable(ref);
      hit.push_back(ref);
    }
    long start = cycle_;
    while (cycle_ - start < bound * kPhases) {
      Request done = apb_read(random_ref(1, pointer_), rng_() % 7, 200);
      worst = std::max(worst, done.done_cycle - done.start);
    }
    for (const RowRef& ref : hit) check_raw(ref, "shadow JET row under continuous active reads");
  }
  std::printf("continuous active JET reads: longest %ld cycles\n", worst);
}

void Bench::test_reset_mid_traffic() {
  for (int i = 0; i < 3; i++) {
    fill_backdoor(shadow());
    // a write in flight when reset arrives
    Request r;
    r.op = kOpWrite;
    r.ref = random_ref(i % 2, shadow());
    r.word = 1;
    r.wdata = rng_();
    r.strb = 0xf;
    start_request(r);
    run_cycles(3 + rng_() % 20);
    reset(2 + rng_() % 4);
    // a read of the active bank in the first cycle after reset
    Request first;
    first.op = kOpRead;
    first.ref = random_ref(i % 2, 0);
    first.word = rng_() % 7;
    Request done = finish(first, 500, "read in the first cycle after reset");
    check(!done.error && done.rdata == 0, cycle_, "first read after reset: error %d data 0x%08x", done.error,
          done.rdata);
    check_all_clean("after a reset in mid-traffic");
    run_crossings(3);
  }
}

void Bench::test_random(long crossings) {
  long end = cycle_ + crossings * kPhases;
  while (cycle_ < end) {
    int choice = rng_() % 20;
    if (choice < 6) {
      RowRef ref = random_ref(rng_() % 2, shadow());
      if (!damage(ref).uncorrectable()) apb_write(ref, rng_() % 7, rng_(), rng_() % 16);
    } else if (choice < 12) {
      apb_read(random_ref(rng_() % 2, rng_() % 2), rng_() % 7);
    } else if (choice < 16) {
      RowRef ref = random_ref(rng_() % 2, rng_() % 2);
      if (damage(ref).clean()) inject_correctable(ref);
      run_cycles(rng_() % 12);
    } else if (choice < 17) {
      RowRef ref = random_ref(rng_() % 2, shadow());
      row_clear(ref);
    } else if (choice < 18) {
      swap_banks();
    } else {
      run_cycles(rng_() % 30);
    }
  }
  run_crossings(4 * 2 * jet_sram_rows_ * 2);
  check_all_clean("after random traffic");
}

// ---------------------------------------------------------------- protocol model counterexamples

void Bench::test_read_across_swap() {
  // The read is presented up to 8 cycles before the decision phase 8, while
  // its bank is still the shadow. At the swap its in_use bit rises and both
  // datapath ports read that bank from phase 0, so a read that is still
  // waiting must move to phase 8.
  bool hold = hold_enable_;
  hold_enable_ = false;
  jet_read_always_ = true;
  long longest = 0;
  int reads = 0;
  for (int jet = 0; jet < 2; jet++) {
    for (int offset = 0; offset <= 8; offset++) {
      for (int rollback = 0; rollback < 2; rollback++) {
        wait_drain();
        RowRef ref = random_ref(jet, shadow());
        int word = rng_() % 7;

        // commit: the shadow was edited, rollback: it was not
        if (!rollback) apb_write(ref, word, rng_(), 0xf);

        wait_phase(8 - offset);
        swap_pending_ = true;
        Request done = apb_read(ref, word);
        check(done.done_cycle - done.start <= 6 * kPhases, cycle_,
              "read across swap: %s row %d, offset %d took %ld cycles", jet ? "JET" : "CAL", ref.row, offset,
              done.done_cycle - done.start);
        longest = std::max(longest, done.done_cycle - done.start);
        reads++;

        // the row again, once the bank is active
        while (swap_pending_) step();
        apb_read(ref, word);
      }
    }
  }
  wait_drain();
  jet_read_always_ = false;
  hold_enable_ = hold;
  std::printf("read across swap: %d reads, longest %ld cycles\n", reads, longest);
}

void Bench::test_walk_back_to_back() {
  // A second walk starts 0 to 8 cycles after the first one's done, from every
  // phase. One row changes in between, so a read of the first walk that ends
  // up in the second one changes its CRC.
  bool hold = hold_enable_;
  hold_enable_ = false;
  int walks = 0;
  for (int round = 0; round < 2; round++) {
    wait_drain();
    int bank = shadow();
    fill_backdoor(bank);
    for (int gap = 0; gap <= 8; gap++) {
      wait_phase((5 * gap + round) % kPhases);
      uint32_t expected = model_crc(bank);
      Request first = walk(bank, 20000);
      check(!first.error && !first.walk_ue, cycle_, "first walk: error %d ue %d", first.error, first.walk_ue);
      check(first.crc == expected, cycle_, "first walk, gap %d: CRC 0x%08x, expected 0x%08x", gap, first.crc,
            expected);

      RowRef changed = random_ref(rng_() % 2, bank);
      set_model(changed, random_data());
      write_raw(changed, clean_[changed.jet][bank][changed.row]);
      run_cycles(gap);

      expected = model_crc(bank);
      int phase = phase_;
      Request second = walk(bank, 20000);
      check(!second.error && !second.walk_ue, cycle_, "second walk: error %d ue %d", second.error,
            second.walk_ue);
      check(second.crc == expected, cycle_, "second walk, gap %d from phase %d: CRC 0x%08x, expected 0x%08x", gap,
            phase, second.crc, expected);
      walks += 2;
    }
    swap_banks();
  }
  hold_enable_ = hold;
  std::printf("walks back to back: %d walks\n", walks);
}

// Waits for the next scrub read of an uncorrectable row and returns the
// cycle in which it was issued. No other row of the bank may be uncorrectable.
long Bench::await_scrub_read(const RowRef& ref) {
  int sram_rows = ref.jet ? jet_sram_rows_ : 8;
  long seen = scrub_ue_read_cycle_[ref.bank];
  long limit = cycle_ + kPhases * (4L * 2 * sram_rows + 4);
  while (scrub_ue_read_cycle_[ref.bank] == seen && cycle_ < limit) step();
  check(scrub_ue_read_cycle_[ref.bank] != seen, cycle_, "%s bank %d row %d: the scrubber never read the row",
        ref.jet ? "JET" : "CAL", ref.bank, ref.row);
  return scrub_ue_read_cycle_[ref.bank];
}

void Bench::test_writeback_after_write(int jet, int op) {
  // Two scrub reads of the row, made visible by an uncorrectable upset, give
  // the period of the scrub walk. At the third one the row holds a soft upset
  // instead, and the write lands in phases 4 to 7 of the next crossing, while
  // the correction waits in the write-back register.
  const char* name = op == kOpWrite ? "write" : op == kOpRowClear ? "row clear" : "bank clear";
  int bank = shadow();
  int hits = 0;
  for (int variant = 0; variant < 3; variant++) {
    bool hit = false;
    for (int attempt = 0; attempt < 3 && !hit; attempt++) {
      RowRef ref = random_ref(jet, bank);
      // a bank clear reaches the first SRAM rows before phase 8
      if (op == kOpBankClear) {
        ref.row = jet ? static_cast<int>(rng_() % 2) * jet_sram_rows_ : static_cast<int>(rng_() % pos_);
      }

      // old data that differs from the cleared row
      int word = rng_() % 6;
      apb_write(ref, word, rng_() | 1, 0xf);

      // scrub period of the row
      inject_uncorrectable(ref);
      long first = await_scrub_read(ref);
      long second = await_scrub_read(ref);
      long period = second - first;
      long target = second + period;
      write_raw(ref, clean_[jet][bank][ref.row]);
      inject_correctable(ref);

      // The write of a read-modify-write follows its read by at least 4
      // cycles, so it is presented before the scrub read's result exists.
      Request r;
      r.op = op;
      r.ref = ref;
      r.word = word;
      r.strb = 0xf;
      Bits expected{};
      long present;
      if (op == kOpWrite) {
        uint32_t mask = word == 6 ? 0x3fffffffu : 0xffffffffu;
        r.wdata = model_word(ref, word) ^ ((rng_() | 1) & mask);
        expected = model_[jet][bank][ref.row];
        expected[word] = r.wdata;
        present = target + variant;
      } else {
        present = target + kMemReadLatency + (variant == 2 ? 3 : variant);
      }
      check(cycle_ < present, cycle_, "%s: scrub period of %ld cycles too short to aim the write", name, period);
      while (cycle_ < present) step();

      // watch the row for the cycle in which the write lands
      Bits clean = code_.encode(expected);
      start_request(r);
      long landed = -1;
      long limit = cycle_ + 2000;
      while (req_active_ && cycle_ < limit) {
        long issue = cycle_;
        step();
        Bits now = raw(ref);
        for (int b = 252; b < 256; b++) mem_model::set_bit(now, b, 0);
        if (landed < 0 && now == clean) landed = issue;
      }
      check(!req_active_, cycle_, "%s: no response", name);
      check(!req_.error, cycle_, "%s of %s row %d returned an error", name, jet ? "JET" : "CAL", ref.row);
      req_active_ = false;

      if (op == kOpBankClear) {
        for (int t = 0; t < 2; t++)
          for (int row = 0; row < rows(t); row++) set_model({t, bank, row}, Bits{});
      } else {
        set_model(ref, expected);
      }

      // past the phase 8 in which a kept correction would be written back
      run_crossings(3);
      check_raw(ref, name);
      apb_read(ref, word);
      if (op == kOpBankClear) check_all_clean("bank clear after a scrub correction");

      // The next scrub read of the row keeps the period, so the target phase 8
      // did read it and no write-back took a slot since.
      inject_uncorrectable(ref);
      long next = await_scrub_read(ref);
      write_raw(ref, clean_[jet][bank][ref.row]);
      hit = landed > target + kMemReadLatency && landed < target + kPhases && next == target + period;
    }
    check(hit, cycle_, "%s %s, variant %d: the write never landed between a scrub correction and phase 8", name,
          jet ? "JET" : "CAL", variant);
    if (hit) hits++;
  }

  uint32_t expected_crc = model_crc(bank);
  Request done = walk(bank, 20000);
  check(!done.error && done.crc == expected_crc, cycle_, "walk after %s: CRC 0x%08x, expected 0x%08x", name,
        done.crc, expected_crc);
  std::printf("write-back after %s, %s: %d of 3 timings hit the window\n", name, jet ? "JET" : "CAL", hits);
}

void Bench::test_writeback_after_rmw() {
  bool hold = hold_enable_;
  hold_enable_ = false;
  wait_drain();
  fill_backdoor(shadow());
  for (int jet = 0; jet < 2; jet++) {
    for (int op : {kOpWrite, kOpRowClear, kOpBankClear}) test_writeback_after_write(jet, op);
  }
  hold_enable_ = hold;
}

// ---------------------------------------------------------------- 3-bit upset campaign

// Row contents at a read. A whole-row backdoor read takes 256 DPI calls, so
// during the campaign a row is taken to be its clean encode unless it holds an
// upset of the batch, and the campaign checks every row in full now and then.
Bits Bench::issue_raw(const RowRef& ref) {
  if (!campaign_running_) return raw(ref);
  auto it = campaign_index_.find(row_key(ref));
  if (it == campaign_index_.end()) return clean_[ref.jet][ref.bank][ref.row];
  const CampaignRow& row = campaign_rows_[it->second];
  return holds_upset(row) ? row.injected : clean_[ref.jet][ref.bank][ref.row];
}

// A row read by the campaign's path while it still holds its upset
int Bench::campaign_match(int path, const RowRef& ref, const Bits& now) {
  if (path != campaign_path_) return -1;
  auto it = campaign_index_.find(row_key(ref));
  if (it == campaign_index_.end()) return -1;
  const CampaignRow& row = campaign_rows_[it->second];
  if (row.outcome >= 0 || now != row.injected) return -1;
  return it->second;
}

void Bench::campaign_record(int index, bool ue, bool data_ok) {
  CampaignRow& row = campaign_rows_[index];
  if (row.outcome >= 0) return;
  row.outcome = ue ? kDetected : data_ok ? kCorrected : kSilent;
  row.read_cycle = cycle_;
}

// Scrub results from the slice decoders. The scrub UE port must agree with
// them in every cycle.
void Bench::sample_scrub_probe() {
  int ue_count = 0;
  for (int s = 0; s < pos_ + 2; s++) {
    if (!port_bits(top_->probe_valid, s, 1)) continue;
    bool ue = port_bits(top_->probe_ue, s, 1);
    if (ue) ue_count++;
    if (campaign_path_ != kPathScrub) continue;

    bool jet = s >= pos_;
    int bank = port_bits(top_->probe_bank, s, 1);
    int sram_row = port_bits(top_->probe_row, 6 * s, 6);
    RowRef ref = sram_ref(jet, bank, jet ? s - pos_ : s, sram_row);
    if (campaign_index_.count(row_key(ref)) == 0) continue;

    // No write reaches a shadow SRAM between a scrub read and its result.
    Bits now = issue_raw(ref);
    int index = campaign_match(kPathScrub, ref, now);
    if (index < 0) continue;
    RowCode::Damage hit = RowCode::damage(now, clean_[ref.jet][ref.bank][ref.row]);
    bool corrected = port_bits(top_->probe_corrected, s, 1);
    check(ue == hit.uncorrectable(), cycle_, "scrub of %s bank %d row %d: ue %d, expected %d", jet ? "JET" : "CAL",
          bank, ref.row, ue, hit.uncorrectable());
    if (!ue) {
      check(corrected == !hit.clean(), cycle_, "scrub of %s bank %d row %d: corrected %d, expected %d",
            jet ? "JET" : "CAL", bank, ref.row, corrected, !hit.clean());
    }
    bool same = ue || row_data_equal(top_->probe_data, s, model_[ref.jet][ref.bank][ref.row]);
    campaign_record(index, ue, same);
  }
  check((ue_count > 0) == (top_->scrub_ue != 0), cycle_, "scrub UE port %d, %d slice decoders found a UE",
        top_->scrub_ue, ue_count);
}

// Places the path's next shape and slot offset on free rows of one SRAM and
// flips its three bits. Upsets of one batch never share a row.
bool Bench::campaign_place(int path, int bank, std::vector<std::vector<char>>& used, int slice) {
  long serial = campaign_serial_[path];
  int shape = serial % kShapes;
  int offset = (serial / kShapes) % kSlotOffsets;
  int height = 1;
  for (const auto& cell : kShape[shape].cells) height = std::max(height, cell[0] + 1);

  int jet_span = path == kPathDatapath ? kPhases - 1 : jet_sram_rows_;
  int cal_cells = pos_ * 8;
  for (int attempt = 0; attempt < 32; attempt++) {
    int pick = rng_() % (cal_cells + 2 * jet_span);
    int jet = pick >= cal_cells;
    int position = jet ? (pick - cal_cells) % 2 : pick % pos_;
    if (slice >= 0) {
      jet = slice >= pos_;
      position = jet ? slice - pos_ : slice;
    }
    int low = jet && path == kPathDatapath ? jet_window_[position] : 0;
    int span = jet ? jet_span : 8;
    int first = low + static_cast<int>(rng_() % (span - height + 1));
    std::vector<char>& rows_used = used[jet ? pos_ + position : position];
    bool free = true;
    for (int r = first; r < first + height; r++) free = free && !rows_used[r];
    if (!free) continue;

    int slot = rng_() % 28;
    int column = 9 * slot + offset;
    Upset upset{shape, offset, sram_id(sram_ref(jet, bank, position, first)), first,
                static_cast<int>(campaign_rows_.size()), 0};
    for (int r = first; r < first + height; r++) {
      rows_used[r] = 1;
      CampaignRow row{sram_ref(jet, bank, position, r), r, {}, Bits{}, -1, -1};
      for (const auto& cell : kShape[shape].cells) {
        if (first + cell[0] == r) row.bits.push_back(column + cell[1]);
      }
      for (int bit : row.bits) dct_sram_flip_bit(upset.sram_id, r, bit);
      row.injected = raw(row.ref);
      campaign_index_[row_key(row.ref)] = static_cast<int>(campaign_rows_.size());
      campaign_rows_.push_back(row);
    }
    upset.rows_end = static_cast<int>(campaign_rows_.size());
    upsets_.push_back(upset);
    campaign_serial_[path]++;
    return true;
  }
  return false;
}

void Bench::campaign_inject(int path, int bank, int limit) {
  upsets_.clear();
  campaign_rows_.clear();
  campaign_index_.clear();
  std::vector<std::vector<char>> used(pos_ + 2, std::vector<char>(jet_sram_rows_, 0));
  campaign_path_ = path;
  for (int n = 0; n < limit; n++) {
    if (!campaign_place(path, bank, used)) break;
  }
}

bool Bench::campaign_all_read() const {
  for (const CampaignRow& row : campaign_rows_) {
    if (row.outcome < 0) return false;
  }
  return true;
}

// A row repaired before its path read it gets its upset again.
void Bench::campaign_reinject() {
  for (const CampaignRow& row : campaign_rows_) {
    if (row.outcome < 0 && !holds_upset(row)) {
      write_raw(row.ref, row.injected);
      reinjected_++;
    }
  }
}

// Tallies one upset, prints it if it passed silently and rewrites its rows
void Bench::campaign_close(int path, const Upset& upset) {
  int outcome = kCorrected;
  bool read = true;
  for (int i = upset.rows_begin; i < upset.rows_end; i++) {
    read = read && campaign_rows_[i].outcome >= 0;
    outcome = std::max(outcome, campaign_rows_[i].outcome);
  }
  check(read, cycle_, "%s: SRAM %d row %d, %s at offset %d was never read with its upset", kPathName[path],
        upset.sram_id, upset.first_row, kShape[upset.shape].name, upset.offset);
  if (read) tally_[path][upset.shape][upset.offset][outcome]++;
  if (read && outcome == kSilent) {
    std::printf("silent upset (%s, %s at offset %d):", kPathName[path], kShape[upset.shape].name, upset.offset);
    for (int i = upset.rows_begin; i < upset.rows_end; i++) {
      const CampaignRow& row = campaign_rows_[i];
      std::printf(" SRAM %d row %d bits", upset.sram_id, row.sram_row);
      for (int bit : row.bits) std::printf(" %d", bit);
      std::printf(" (%s)%s", kOutcomeName[row.outcome], i + 1 < upset.rows_end ? "," : "");
    }
    std::printf("\n");
  }
  for (int i = upset.rows_begin; i < upset.rows_end; i++) {
    const RowRef& ref = campaign_rows_[i].ref;
    write_raw(ref, clean_[ref.jet][ref.bank][ref.row]);
    auto it = campaign_index_.find(row_key(ref));
    if (it != campaign_index_.end() && it->second == i) campaign_index_.erase(it);
  }
}

void Bench::campaign_finish(int path) {
  for (const Upset& upset : upsets_) campaign_close(path, upset);
  upsets_.clear();
  campaign_rows_.clear();
  campaign_index_.clear();
  campaign_path_ = -1;
}

// Upsets in the bank the datapath reads, injected in the first cycle of a
// phase 8. Every CAL row is read in each crossing, and the JET ports read an
// 8-row window of each position that holds the batch's JET upsets.
void Bench::campaign_datapath_batch(long limit) {
  while (!(running_ && phase_ == 8 && !previous_phase8_)) step();
  for (int p = 0; p < 2; p++) jet_window_[p] = rng_() % (jet_sram_rows_ - (kPhases - 1) + 1);
  campaign_inject(kPathDatapath, pointer_, limit);
  for (int attempt = 0; attempt < 3 && !campaign_all_read(); attempt++) {
    if (attempt > 0) {
      campaign_reinject();
      while (!(running_ && phase_ == 8 && !previous_phase8_)) step();
    }
    run_cycles(kPhases + kMemReadLatency);
  }
  campaign_finish(kPathDatapath);
  // corrections of this batch are written back before the next one
  run_crossings(2);
}

// Upsets in the shadow bank, which only the scrubber reads here. Each slice
// walks its own rows, so each slice takes a new set of upsets as soon as its
// last set was read and written back. Upsets go in during phase 4, when no
// scrub read is in flight.
void Bench::campaign_scrub(long planned) {
  int bank = shadow();
  int slices = pos_ + 2;
  upsets_.clear();
  campaign_rows_.clear();
  campaign_index_.clear();
  campaign_path_ = kPathScrub;
  std::vector<std::vector<char>> used(slices, std::vector<char>(jet_sram_rows_, 0));
  std::vector<std::vector<int>> active(slices);
  std::vector<long> placed(slices, 0);
  long bound = (4L * 2 * jet_sram_rows_ + 4) * kPhases;
  while (true) {
    wait_phase(4);
    bool any = false;
    for (int s = 0; s < slices; s++) {
      bool read = true;
      long last = 0;
      for (int u : active[s]) {
        for (int i = upsets_[u].rows_begin; i < upsets_[u].rows_end; i++) {
          read = read && campaign_rows_[i].outcome >= 0;
          last = std::max(last, campaign_rows_[i].read_cycle);
        }
      }
      bool overdue = cycle_ - placed[s] > bound;
      if (!active[s].empty() && ((read && cycle_ - last >= 2 * kPhases) || overdue)) {
        // a correction is written back in the next phase 8, a UE row is left alone
        for (int u : active[s]) {
          for (int i = upsets_[u].rows_begin; i < upsets_[u].rows_end; i++) {
            const CampaignRow& row = campaign_rows_[i];
            if (row.outcome == kCorrected) {
              check_raw(row.ref, "scrub correction");
            } else if (row.outcome == kDetected) {
              check(raw(row.ref) == row.injected, cycle_, "scrub of an uncorrectable %s row %d changed it",
                    row.ref.jet ? "JET" : "CAL", row.ref.row);
            }
          }
          campaign_close(kPathScrub, upsets_[u]);
        }
        active[s].clear();
        std::fill(used[s].begin(), used[s].end(), 0);
      }
      while (active[s].empty() && campaign_serial_[kPathScrub] < planned) {
        if (!campaign_place(kPathScrub, bank, used, s)) break;
        active[s].push_back(static_cast<int>(upsets_.size()) - 1);
        placed[s] = cycle_;
        // fill the rest of the slice's rows
        while (campaign_serial_[kPathScrub] < planned && campaign_place(kPathScrub, bank, used, s))
          active[s].push_back(static_cast<int>(upsets_.size()) - 1);
      }
      any = any || !active[s].empty();
    }
    if (!any) break;
    run_crossings(1);
  }
  upsets_.clear();
  campaign_rows_.clear();
  campaign_index_.clear();
  campaign_path_ = -1;
}

// All seven words of one row over APB. A shadow-bank read goes through the
// maintenance decoder, and with in_use set it is served by the slice decoder in
// phase 8. A read counts only if the row held its upset before and after it.
int Bench::campaign_apb_row(CampaignRow& row, bool in_use_path) {
  const RowRef& ref = row.ref;
  RowCode::Damage hit = RowCode::damage(row.injected, clean_[ref.jet][ref.bank][ref.row]);
  for (int word = 0; word < mem_model::kApbWords; word++) {
    Request done;
    bool counted = false;
    for (int attempt = 0; attempt < 4 && !counted; attempt++) {
      if (!holds_upset(row)) {
        write_raw(ref, row.injected);
        reinjected_++;
      }
      Request r;
      r.op = kOpRead;
      r.ref = ref;
      r.word = word;
      r.force_in_use = in_use_path;
      done = finish(r, 2000, "campaign table read");
      counted = holds_upset(row);
    }
    check(counted, cycle_, "APB read of %s row %d word %d never found the row with its upset",
          ref.jet ? "JET" : "CAL", ref.row, word);
    if (!counted) return -1;
    check(done.error == hit.uncorrectable(), cycle_, "APB read of %s bank %d row %d: error %d, expected %d",
          ref.jet ? "JET" : "CAL", ref.bank, ref.row, done.error, hit.uncorrectable());
    if (done.error) {
      check(done.rdata == 0, cycle_, "APB read with SLVERR returned data 0x%08x", done.rdata);
      return kDetected;
    }
    if (done.rdata != model_word(ref, word)) return kSilent;
  }
  return kCorrected;
}

void Bench::campaign_apb_upset(int path) {
  campaign_inject(path, shadow(), 1);
  for (CampaignRow& row : campaign_rows_) row.outcome = campaign_apb_row(row, path == kPathApbInUse);
  campaign_finish(path);
}

void Bench::test_upset_campaign() {
  bool hold = hold_enable_;
  hold_enable_ = false;
  fill_backdoor(shadow());
  swap_banks();
  fill_backdoor(shadow());

  long planned[kPaths] = {kCampaignDatapath, kCampaignScrub, kCampaignApbShadow, kCampaignApbInUse};
  const char* divide_arg = context_->commandArgsPlusMatch("campaign_divide=");
  long divide = divide_arg[0] ? std::atol(divide_arg + std::strlen("+campaign_divide=")) : 1;
  for (long& count : planned) count /= std::max(1L, divide);
  campaign_running_ = true;
  long batches = 0;
  auto started = std::chrono::steady_clock::now();
  for (int path = 0; path < kPaths; path++) {
    while (campaign_serial_[path] < planned[path]) {
      long left = planned[path] - campaign_serial_[path];
      if (path == kPathDatapath) {
        campaign_datapath_batch(left);
      } else if (path == kPathScrub) {
        campaign_scrub(planned[path]);
      } else {
        campaign_apb_upset(path);
      }
      if (++batches % 256 == 0) check_all_clean("between campaign batches");
    }
    std::printf("%s: %ld upsets by cycle %ld, %.1f s\n", kPathName[path], campaign_serial_[path], cycle_,
                std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count());
  }
  campaign_running_ = false;
  run_crossings(2);
  check_all_clean("after the upset campaign");
  hold_enable_ = hold;

  // results by path
  long total = 0, silent = 0;
  bool every_path = true;
  std::printf("%-18s %8s %10s %9s %7s\n", "read path", "upsets", "corrected", "detected", "silent");
  for (int path = 0; path < kPaths; path++) {
    long count[kOutcomes] = {};
    for (int shape = 0; shape < kShapes; shape++)
      for (int offset = 0; offset < kSlotOffsets; offset++)
        for (int outcome = 0; outcome < kOutcomes; outcome++) count[outcome] += tally_[path][shape][offset][outcome];
    long upsets = count[kCorrected] + count[kDetected] + count[kSilent];
    std::printf("%-18s %8ld %10ld %9ld %7ld\n", kPathName[path], upsets, count[kCorrected], count[kDetected],
                count[kSilent]);
    check(upsets == planned[path] && upsets > 0, cycle_, "%s: %ld upsets classified, %ld planned", kPathName[path],
          upsets, planned[path]);
    every_path = every_path && upsets == planned[path] && upsets > 0;
    total += upsets;
    silent += count[kSilent];
  }

  // results by shape and offset within the 9-bit slot, all paths
  std::printf("%-24s %6s %8s %10s %9s %7s\n", "shape", "offset", "upsets", "corrected", "detected", "silent");
  for (int shape = 0; shape < kShapes; shape++) {
    for (int offset = 0; offset < kSlotOffsets; offset++) {
      long count[kOutcomes] = {};
      for (int path = 0; path < kPaths; path++)
        for (int outcome = 0; outcome < kOutcomes; outcome++) count[outcome] += tally_[path][shape][offset][outcome];
      std::printf("%-24s %6d %8ld %10ld %9ld %7ld\n", kShape[shape].name, offset,
                  count[kCorrected] + count[kDetected] + count[kSilent], count[kCorrected], count[kDetected],
                  count[kSilent]);
    }
  }
  std::printf("rows given their upset again after a repair by another reader: %ld\n", reinjected_);

  double rate = total ? 100.0 * silent / total : 100.0;
  bool under = total > 0 && silent * 1000 < total;
  std::printf("3-bit clustered upsets passing silently through dct_mem: %ld of %ld (%.4f%%), limit under 0.1%%\n",
              silent, total, rate);
  check(under, cycle_, "silent upsets at or over 0.1%%");
  check(every_path, cycle_, "every read path classified its planned upsets");
}

bool Bench::run_selected() {
  reset(5);
  while (!running_) step();
  run_crossings(2);
  if (selected_ == "mem_read_across_swap") {
    fill_backdoor(shadow());
    test_read_across_swap();
  } else if (selected_ == "mem_cancel_recommit") {
    test_walk_back_to_back();
  } else if (selected_ == "mem_writeback_after_rmw") {
    test_writeback_after_rmw();
  } else if (selected_ == "mem_upset_campaign") {
    test_upset_campaign();
  } else {
    std::printf("unknown test %s\n", selected_.c_str());
    return false;
  }
  run_crossings(4);
  check_all_clean(selected_.c_str());
  return true;
}

void Bench::run_all() {
  // rst_n falls after time 0, so the asynchronous reset acts at once.
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  core_ = top_->tb_core;
  pos_ = (core_ + 8) * (core_ + 8) / 32;
  cal_rows_ = (core_ + 8) * (core_ + 8) / 4;
  jet_rows_ = core_ * 8;
  jet_sram_rows_ = core_ * 4;

  // CRC reference: check value, and the word step against a byte step
  uint32_t byte_crc = 0xffffffffu;
  for (char c : std::string("12345678")) {
    byte_crc ^= static_cast<uint8_t>(c);
    for (int k = 0; k < 8; k++) byte_crc = (byte_crc & 1) ? 0xEDB88320u ^ (byte_crc >> 1) : byte_crc >> 1;
  }
  uint32_t word_crc = 0xffffffffu;
  for (uint32_t w : {0x34333231u, 0x38373635u}) word_crc = mem_model::crc32_update(word_crc, w);
  check(word_crc == byte_crc, 0, "CRC-32 word step against the byte step");
  uint32_t check_value = 0xffffffffu;
  for (char c : std::string("123456789")) {
    check_value ^= static_cast<uint8_t>(c);
    for (int k = 0; k < 8; k++) check_value = (check_value & 1) ? 0xEDB88320u ^ (check_value >> 1) : check_value >> 1;
  }
  check((check_value ^ 0xffffffffu) == 0xCBF43926u, 0, "CRC-32 check value");

  hold_enable_ = true;
  if (!selected_.empty()) {
    if (!run_selected()) check(false, cycle_, "no test named %s", selected_.c_str());
    std::printf("in-line reads checked: %ld (%ld corrected, %ld uncorrectable)\n", inline_checked_,
                inline_corrected_, inline_ue_);
    return;
  }
  test_reset_and_first_request();
  test_apb_rmw();
  test_inline_upsets();
  test_scrub_bound(0, 4);
  test_scrub_bound(1, 2);
  test_ue_handling();
  test_bank_clear();
  test_walk();
  test_stale_drop();
  test_stuck_cell(0);
  test_stuck_cell(1);
  test_in_use_reads_with_upsets();
  test_reset_mid_traffic();
  test_random(1500);

  std::printf("in-line reads checked: %ld (%ld corrected, %ld uncorrectable)\n", inline_checked_,
              inline_corrected_, inline_ue_);
  std::printf("monitor: %ld corrected, %ld uncorrectable, %ld write-backs, %ld dropped, %ld scrub UE\n",
              mon_corrected_, mon_ue_, mon_wb_done_, mon_wb_dropped_, mon_scrub_ue_);
  std::printf("longest read of a bank in use: %ld cycles\n", max_read_wait_in_use_);
  check(inline_corrected_ > 0 && inline_ue_ > 0, cycle_, "in-line corrected and UE reads were exercised");
  check(mon_wb_done_ > 0, cycle_, "write-backs were counted");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  {
    const char* plusarg = context->commandArgsPlusMatch("test=");
    std::string selected = plusarg[0] ? std::string(plusarg).substr(std::strlen("+test=")) : "";
    Bench bench(context.get(), selected);
    bench.run_all();
  }
  bool pass = failures == 0 && checks > 0;
  std::printf("%s mem: %ld checks, %ld failures\n", pass ? "PASS" : "FAIL", checks, failures);
  return pass ? 0 : 1;
}
