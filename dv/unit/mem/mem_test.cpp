// Self-checking unit test of dct_mem against a model of the table contents
#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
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
};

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
    if (data_phase && datapath_enable_ && (jet_read_always_ || rng_() % 8 != 0)) {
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
      RowCode::Damage hit = damage(ref);
      inline_expect_.push_back(InlineExpect{cycle_ + kMemReadLatency, s, hit.uncorrectable(),
                                            !hit.clean() && !hit.uncorrectable(),
                                            model_[0][tag_][ref.row]});
    }
    for (int p = 0; p < 2; p++) {
      if (jet_rows_read_[p] < 0) continue;
      RowRef ref{1, tag_, p * jet_sram_rows_ + jet_rows_read_[p]};
      RowCode::Damage hit = damage(ref);
      inline_expect_.push_back(InlineExpect{cycle_ + kMemReadLatency, pos_ + p, hit.uncorrectable(),
                                            !hit.clean() && !hit.uncorrectable(),
                                            model_[1][tag_][ref.row]});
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
    if (!e.ue) {
      check(corrected == e.corrected, cycle_, "%s port %d: corrected %d, expected %d", jet ? "JET" : "CAL",
            index, corrected, e.corrected);
      bool same = true;
      for (int b = 0; b < mem_model::kDataBits; b++) {
        int base = index * mem_model::kDataBits + b;
        int bit = jet ? (top_->jet_data[base / 32] >> (base % 32)) & 1
                      : (top_->cal_data[base / 32] >> (base % 32)) & 1;
        if (bit != mem_model::get_bit(e.data, b)) same = false;
      }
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
  if (phase8_start) {
    phase8_starts_.push_back(cycle_);
    if (phase8_starts_.size() > 8) phase8_starts_.erase(phase8_starts_.begin());
  }

  // Monitor counts
  uint64_t counts = top_->mon_counts;
  auto field = [&](int index) { return static_cast<long>((counts >> (kCountWidth * index)) & 0x1f); };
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
