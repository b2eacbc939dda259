// Combined random stress of dct_top: lanes, APB, upsets and resets in one run

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"
#include "model_codec.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

namespace {

constexpr size_t kLogDepth = 24;
constexpr int kLogDumps = 4;

// Stimulus history, printed when a round adds an error
class StimulusLog {
 public:
  explicit StimulusLog(Bench& bench) : bench_(bench) {}
  void add(const std::string& text) {
    entries_.emplace_back(bench_.cycle(), text);
    if (bench_.options().verbose) std::printf("cycle %" PRIu64 ": %s\n", bench_.cycle(), text.c_str());
    while (entries_.size() > kLogDepth) entries_.pop_front();
  }
  void check() {
    if (bench_.errors() == errors_) return;
    errors_ = bench_.errors();
    if (dumps_++ >= kLogDumps) return;
    std::printf("stimulus before the error above (cycle: action), seed %" PRIu64 ":\n", bench_.options().seed);
    for (const auto& [cycle, text] : entries_) std::printf("  %" PRIu64 ": %s\n", cycle, text.c_str());
  }

 private:
  Bench& bench_;
  std::deque<std::pair<uint64_t, std::string>> entries_;
  int errors_ = 0;
  int dumps_ = 0;
};

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// The shared parameter draw leaves the tau words at their reset values
void draw_tau_params(std::mt19937_64& rng, dct::Params& params) {
  params.tau_seed_thr = static_cast<uint32_t>(pick(rng, 0, 30));
  params.tau_iso_floor = static_cast<uint32_t>(pick(rng, 0, 60));
  params.tau_iso_ratio = static_cast<uint32_t>(pick(rng, 0, 255));
}

// The reset clear leaves the shadow bank all zero. It gets tables of its
// own, so that a swap changes them and few rows hold all-zero data.
void load_other_bank(Bench& bench) {
  Config config = random_config(bench.rng(), bench.core());
  config.params.epoch = static_cast<uint32_t>(bench.rng()() & 0xFF);
  draw_tau_params(bench.rng(), config.params);
  bench.load_shadow(config, 0);
}

class Stress {
 public:
  Stress(Bench& bench, bool wide)
      : bench_(bench),
        rng_(bench.rng()),
        log_(bench),
        core_(bench.core()),
        lanes_(bench.lanes().lanes()),
        wide_(wide) {}

  void run(int rounds, int resets);

 private:
  uint64_t crossing_now() const { return (bench_.cycle() - bench_.lanes().base()) / 9; }
  bool config_frozen() const { return bench_.model().commit_uncertain() || bench_.model().commit_result_open(); }
  int sram_of(int table, int bank, int position) const {
    return (table ? (bank ? dct::kSramJetB : dct::kSramJetA) : (bank ? dct::kSramCalB : dct::kSramCalA)) + position;
  }
  bool clean(int sram, int row) const;
  bool settled(int sram, int row) const;
  bool within_code(int sram, int row, const std::vector<int>& bits) const;
  bool any_uncorrectable() const;

  void lane_errors();
  void lane_slip();
  void lane_mask();
  void orbit_length();
  void upset();
  void table_write();
  void table_read();
  void commit();
  void rollback();
  void spy();
  void spy_play();
  void spy_write();
  void monitor();
  void poll();
  bool clear_row(int sram, int row);
  void clean_uncorrectable();
  void clean_restorable();
  void mid_traffic_reset();

  Bench& bench_;
  std::mt19937_64& rng_;
  StimulusLog log_;
  int core_;
  int lanes_;
  bool wide_;
  bool commit_pending_ = false;
  bool walk_seen_ = false;
  int commit_shadow_ = 0;
  bool rollback_pending_ = false;
  bool commit_retry_ = false;
  bool capture_played_ = true;
  int clean_commits_ = 0;
  int failed_in_row_ = 0;
  int far_commits_ = 0;
  uint32_t last_result_ = DCT_RESULT_OK;
  uint64_t mask_ = 0;
  std::set<std::pair<int, int>> uncorrectable_;
  int commits_ = 0, swaps_ = 0, upsets_ = 0, resets_ = 0, plays_ = 0, captures_ = 0;
  int orbit_writes_ = 0, near_targets_ = 0, walk_upsets_ = 0, ue_arms_ = 0, fail_arms_ = 0;
  int ring_writes_ = 0, older_plays_ = 0;
  int second_upsets_ = 0, restorable_ = 0, ue_commits_ = 0, late_walk_upsets_ = 0;
  std::array<int, 8> results_{};
};

bool Stress::clean(int sram, int row) const {
  if (!bench_.model().row_is_clean(sram, row)) return false;
  for (const auto& key : bench_.model().rows_awaiting_repair()) {
    if (key.first == sram && key.second == row) return false;
  }
  return true;
}

// A write-back drops every correction read before it, so a row may be upset
// again once its write-back has landed. The cycle in which the testbench saw
// it is skipped to keep the upset clear of that write's edge.
bool Stress::settled(int sram, int row) const {
  uint64_t repaired = bench_.model().repaired_at(sram, row);
  return repaired == 0 || bench_.model().now() > repaired;
}

// Flipping these bits keeps a row that waits for its write-back within what
// the code corrects or surely detects (two symbols and two single bits at
// most against its clean codeword), so every correction still restores that
// codeword. A bit is never flipped back.
bool Stress::within_code(int sram, int row, const std::vector<int>& bits) const {
  const dct::DctModel& model = bench_.model();
  if (model.row_is_clean(sram, row)) return true;
  bool waits = false;
  for (const auto& key : model.rows_awaiting_repair()) waits |= key.first == sram && key.second == row;
  if (!waits) return true;
  dct::Row physical = model.physical_row(sram, row);
  dct::Row reference = model.clean_codeword(sram, row);
  std::set<int> symbols, singles;
  for (int bit = 0; bit < 252; ++bit) {
    bool wrong = dct::codec::get_bit(physical, bit) != dct::codec::get_bit(reference, bit);
    if (std::find(bits.begin(), bits.end(), bit) != bits.end()) {
      if (wrong) return false;
      wrong = true;
    }
    if (!wrong) continue;
    if (bit % 9 == 8) {
      singles.insert(bit / 9);
    } else {
      symbols.insert(bit / 9);
    }
  }
  return symbols.size() <= 2 && singles.size() <= 2;
}

bool Stress::any_uncorrectable() const {
  return bench_.model().uncorrectable_rows(0, false) + bench_.model().uncorrectable_rows(1, false) > 0;
}

// Bad frames of every kind, and runs of garbage that unalign a lane until the
// next BC0 crossing relocks it
void Stress::lane_errors() {
  static const LaneError kinds[] = {LaneError::kCrc,      LaneError::kMarker,     LaneError::kBcn,
                                    LaneError::kLaneId,   LaneError::kValidDrop,  LaneError::kBc0Wrong,
                                    LaneError::kBc0Missing, LaneError::kGarbage};
  LaneDriver& driver = bench_.lanes();
  uint64_t first = crossing_now() + 3 + pick(rng_, 0, 8);
  if (rng_() % 4 == 0) {
    int lane = pick(rng_, 0, lanes_ - 1);
    int length = pick(rng_, 3, 6);
    for (int k = 0; k < length; ++k) driver.inject(lane, first + k, LaneError::kGarbage);
    log_.add("lane " + std::to_string(lane) + " garbage in crossings " + std::to_string(first) + " to " +
             std::to_string(first + length - 1));
    return;
  }
  int count = pick(rng_, 1, lanes_);
  std::string text = "lane errors in crossing " + std::to_string(first) + ":";
  for (int n = 0; n < count; ++n) {
    int lane = pick(rng_, 0, lanes_ - 1);
    int kind = static_cast<int>(rng_() % 8);
    driver.inject(lane, first, kinds[kind]);
    text += " " + std::to_string(lane) + "/" + std::to_string(kind);
  }
  log_.add(text);
}

// The lane arrives one or more words later from a future crossing on, within
// the deskew range, and follows at the next BC0 crossing
void Stress::lane_slip() {
  // lane 0 stays at skew 0, so that the lock window keeps its place
  LaneDriver& driver = bench_.lanes();
  int lane = pick(rng_, 1, lanes_ - 1);
  uint64_t at = crossing_now() + 3 + pick(rng_, 0, 20);
  int skew = driver.skew_at(lane, at + 40);
  if (skew >= 4) return;
  int to = pick(rng_, skew + 1, 4);
  driver.slip(lane, at, to);
  log_.add("lane " + std::to_string(lane) + " slips from skew " + std::to_string(skew) + " to " + std::to_string(to) +
           " at crossing " + std::to_string(at));
}

void Stress::lane_mask() {
  if (mask_ && rng_() % 2) {
    mask_ = 0;
  } else {
    mask_ = 0;
    for (int n = pick(rng_, 1, 3); n > 0; --n) mask_ |= uint64_t{1} << pick(rng_, 0, lanes_ - 1);
  }
  uint64_t access = bench_.cycle() + 2 + static_cast<uint64_t>(pick(rng_, 0, 17));
  bench_.apb_at(access, DCT_REG_LANE_MASK_LO, true, static_cast<uint32_t>(mask_));
  log_.add("LANE_MASK " + hex32(static_cast<uint32_t>(mask_)));
}

// A new orbit length in mid-traffic. It counts from the first crossing n whose
// R_n - 4 is the access cycle or later, and the lanes switch there as well.
// Lane 0 stays at skew 0, so R_n is base + 9n + 4.
void Stress::orbit_length() {
  LaneDriver& driver = bench_.lanes();
  auto length = static_cast<uint32_t>(pick(rng_, 16, 24));
  uint64_t access = bench_.cycle() + 4 + static_cast<uint64_t>(pick(rng_, 0, 17));
  uint64_t crossing = crossing_now();
  while (driver.base() + 9 * crossing < access) ++crossing;
  driver.change_orbit(crossing, length);
  bench_.apb_at(access, DCT_REG_ORBIT_LEN, true, length);
  ++orbit_writes_;
  log_.add("ORBIT_LEN " + std::to_string(length) + " from crossing " + std::to_string(crossing) + " (R_n " +
           std::to_string(static_cast<int64_t>(driver.base() + 9 * crossing + 4 - access)) + " cycles after A)");
}

// Upsets by physical bit: single, horizontally or vertically adjacent double,
// and 3-bit clusters (a line of three across or down, or an L). Bits 255:252
// are left alone because no code covers them. Every row touched must be clean.
void Stress::upset() {
  dct::DctModel& model = bench_.model();
  int table = rng_() % 3 == 0 ? 1 : 0;
  int bank = pick(rng_, 0, 1);
  int shape = pick(rng_, 0, 6);
  // the wide run aims a third of its upsets at rows still waiting for their write-back
  std::pair<int, int> target{-1, -1};
  if (wide_ && rng_() % 3 == 0) {
    auto waiting = model.rows_awaiting_repair();
    if (!waiting.empty()) {
      target = waiting[rng_() % waiting.size()];
      table = target.first >= dct::kSramJetA ? 1 : 0;
      bank = (target.first % 64) >= 32 ? 1 : 0;
    }
  }
  // while a walk runs, the shadow gets most upsets
  bool walking = commit_pending_ && model.commit_walking();
  if (walking && target.first < 0 && rng_() % 4) bank = bench_.shadow_bank();
  bool shadow = bank == bench_.shadow_bank();
  // The model times the walk and the datapath reads but not the scrubber. A
  // shape that may leave a row uncorrectable (3 bits) therefore goes only
  // where a timed read finds it first: into shadow rows the running walk has
  // still to read, or, while the MEM_UE trigger waits, into active CAL rows
  // 3 to 7 right after a phase 8, which the datapath reads in P0 + row.
  bool ue_watch = model.spy_source_open(DCT_SPY_CONFIG_TRIG_MEM_UE);
  bool fail_watch = model.spy_source_open(DCT_SPY_CONFIG_TRIG_COMMIT_FAIL);
  bool timed_active = false;
  if (shape >= 4 && shadow) {
    if (ue_watch) return;
    // an armed commit fails in the cycle a scrub read finds the row
    if (commit_pending_ && !model.commit_walking() && fail_watch) return;
  }
  if (shape >= 4 && !shadow && ue_watch) {
    if (table == 1 || config_frozen()) return;
    timed_active = true;
  }
  int position = table ? pick(rng_, 0, 1) : pick(rng_, 0, model.cal_positions() - 1);
  if (target.first >= 0) position = target.first % 32;
  int sram = sram_of(table, bank, position);
  int rows = table ? core_ * 4 : 8;
  // cells as (row offset, bit offset)
  std::vector<std::pair<int, int>> cells;
  switch (shape) {
    case 0:
    case 1:
      cells = {{0, 0}};
      break;
    case 2:
      cells = {{0, 0}, {0, 1}};
      break;
    case 3:
      cells = {{0, 0}, {1, 0}};
      break;
    case 4:
      cells = {{0, 0}, {0, 1}, {0, 2}};
      break;
    case 5:
      cells = {{0, 0}, {1, 0}, {2, 0}};
      break;
    default:
      cells = {{0, 0}, {0, 1}, {1, static_cast<int>(rng_() % 2)}};
      break;
  }
  int row = timed_active ? pick(rng_, 3, 5) : pick(rng_, 0, rows - 3);
  // a few tries for rows that the walk has still to read
  for (int tries = 0; walking && shadow && tries < 4 && !model.walk_will_read(sram, row); ++tries)
    row = pick(rng_, 0, rows - 3);
  int bit = pick(rng_, 0, 249);
  if (target.first >= 0) {
    // the cluster covers the target row and starts within a slot of one of its wrong bits
    int reach = 0;
    for (const auto& cell : cells) reach = std::max(reach, cell.first);
    row = -1;
    for (const auto& cell : cells) {
      int start = target.second - cell.first;
      if (start >= 0 && start + reach < rows) row = start;
    }
    if (row < 0) return;
    dct::Row physical = model.physical_row(sram, target.second);
    dct::Row reference = model.clean_codeword(sram, target.second);
    std::vector<int> wrong;
    for (int b = 0; b < 252; ++b) {
      if (dct::codec::get_bit(physical, b) != dct::codec::get_bit(reference, b)) wrong.push_back(b);
    }
    if (!wrong.empty()) bit = std::clamp(wrong[rng_() % wrong.size()] + pick(rng_, -9, 9), 0, 249);
  }
  std::set<int> touched;
  for (const auto& cell : cells) touched.insert(row + cell.first);
  for (int r : touched) {
    if (!settled(sram, r)) return;
    if ((!wide_ || timed_active) && !clean(sram, r)) return;
  }
  // what the flips leave in each row
  bool makes_ue = false, restorable = false, second = false;
  for (int r : touched) {
    std::vector<int> bits;
    for (const auto& cell : cells) {
      if (row + cell.first == r) bits.push_back(bit + cell.second);
    }
    if (!within_code(sram, r, bits)) return;
    second |= !model.row_is_clean(sram, r);
    dct::Row physical = model.physical_row(sram, r);
    for (int b : bits) dct::codec::flip_bit(physical, b);
    dct::Row data, fixed;
    if (dct::codec::decode(physical, data, fixed) != dct::codec::Status::kUncorrectable) continue;
    makes_ue = true;
    for (const auto& key : model.rows_awaiting_repair()) restorable |= key.first == sram && key.second == r;
  }
  bool walk_rows = walking && shadow;
  for (int r : touched) walk_rows = walk_rows && model.walk_will_read(sram, r);
  if (makes_ue && shadow && commit_pending_) {
    // A row that a queued write-back may restore could be found by a scrub
    // read before that and by the walk after it, and a scrub read may show a
    // UE result early while the commit-fail trigger waits.
    if (restorable && walking) return;
    if (fail_watch) return;
    // A row the walk has read already makes the result UE only when the walk
    // met another uncorrectable row, otherwise it depends on the scrubber.
    if (walking && !walk_rows && !(wide_ && model.commit_ue_certain())) return;
  }
  if (makes_ue && ue_watch && !timed_active) return;
  if (timed_active) {
    // phase 0 of crossing n is R_n + 10, and lane 0 sets R_n at base + 9n + 4
    uint64_t base = bench_.lanes().base() + 14;
    uint64_t at = bench_.cycle() + 1;
    at += (9 - (at - base) % 9) % 9;
    bench_.run(at + 1 - bench_.cycle());
    if (bank != model.active_bank() || !model.spy_source_open(DCT_SPY_CONFIG_TRIG_MEM_UE)) return;
    for (int r : touched) {
      if (!clean(sram, r)) return;
    }
  }
  // an uncorrectable row in the active bank stays until a swap makes it the
  // shadow, so they are kept rare
  if (shape >= 4 && bank == bench_.model().active_bank() && rng_() % (wide_ ? 2 : 4)) return;
  std::string text = "upset shape " + std::to_string(shape) + " SRAM " + std::to_string(sram) + ":";
  for (const auto& cell : cells) {
    bench_.flip(sram, row + cell.first, bit + cell.second);
    text += " " + std::to_string(row + cell.first) + "." + std::to_string(bit + cell.second);
  }
  for (int r : touched) {
    if (!bench_.model().row_is_clean(sram, r)) {
      bool waits = false;
      for (const auto& key : bench_.model().rows_awaiting_repair()) waits |= key.first == sram && key.second == r;
      if (!waits) {
        uncorrectable_.insert({sram, r});
        text += " (row " + std::to_string(r) + " uncorrectable)";
      }
    }
  }
  ++upsets_;
  if (second) {
    ++second_upsets_;
    text += " (on a row with an upset)";
  }
  if (makes_ue && restorable) {
    ++restorable_;
    text += " (a queued write-back may restore it)";
  }
  if (walking && shadow) {
    ++walk_upsets_;
    if (makes_ue && !walk_rows) ++late_walk_upsets_;
    text += walk_rows ? " (walk still to read it)" : " (walk has read it)";
  }
  if (timed_active) text += " (after phase 8)";
  log_.add(text);
}

void Stress::table_write() {
  if (config_frozen()) return;
  int table = pick(rng_, 0, 1);
  int bank = rng_() % 4 == 0 ? bench_.model().active_bank() : bench_.shadow_bank();
  int row = pick(rng_, 0, bench_.model().table_rows(table) - 1);
  int word = pick(rng_, 0, rng_() % 8 == 0 ? 7 : 6);
  uint16_t address = static_cast<uint16_t>((table ? DCT_WIN_JET(bank) : DCT_WIN_CAL(bank)) + 32 * row + 4 * word);
  uint32_t data = static_cast<uint32_t>(rng_());
  auto strobe = static_cast<uint8_t>(pick(rng_, 1, 15));
  ApbSeen seen = bench_.apb(address, true, data, strobe);
  log_.add("table write " + hex32(address) + " = " + hex32(data) + " strobe " + std::to_string(strobe) +
           (seen.slverr ? " SLVERR" : ""));
  int sram, index;
  bench_.model().table_location(table, bank, row, sram, index);
  if (!seen.slverr) uncorrectable_.erase({sram, index});
}

void Stress::table_read() {
  int table = pick(rng_, 0, 1);
  int bank = pick(rng_, 0, 1);
  int row = pick(rng_, 0, bench_.model().table_rows(table) - 1);
  int word = pick(rng_, 0, 6);
  uint16_t address = static_cast<uint16_t>((table ? DCT_WIN_JET(bank) : DCT_WIN_CAL(bank)) + 32 * row + 4 * word);
  ApbSeen seen = bench_.apb(address, false);
  log_.add("table read " + hex32(address) + " = " + hex32(seen.rdata) + (seen.slverr ? " SLVERR" : ""));
}

// A commit at a random future orbit, sometimes with a wrong checksum or a
// target already past, left running while the rest goes on
void Stress::commit() {
  bool retry = commit_retry_;
  commit_retry_ = false;
  if (commit_pending_ || rollback_pending_ || config_frozen()) return;
  // The wide run clears the rows of a UE result before the next commit, so
  // that swaps still come between the commits of an uncorrectable shadow.
  if (wide_ && last_result_ == DCT_RESULT_UE && !uncorrectable_.empty()) {
    clean_uncorrectable();
    last_result_ = DCT_RESULT_OK;
    commit_retry_ = !retry;
    return;
  }
  int shadow = bench_.shadow_bank();
  dct::Params params = random_params(rng_);
  draw_tau_params(rng_, params);
  for (int w = 0; w < static_cast<int>(DCT_PARAM_WORDS); ++w) {
    if (w == 0 || rng_() % 3 == 0) bench_.write(static_cast<uint16_t>(DCT_REG_PARAM(shadow) + 4 * w), params.word(w));
  }
  dct::DctModel& model = bench_.model();
  bool committable = model.shadow_free() && !model.spy_source_open(DCT_SPY_CONFIG_TRIG_COMMIT_FAIL) &&
                     !model.spy_source_open(DCT_SPY_CONFIG_TRIG_MEM_UE);
  // After two failed commits in a row the next one is meant to swap, with the
  // right checksum and a target far enough ahead.
  bool to_swap = failed_in_row_ >= 2;
  // every third commit of the wide run tries an uncorrectable shadow
  if (wide_ && committable && model.uncorrectable_rows(shadow, false) == 0 && clean_commits_ >= 2 && !to_swap) {
    // three bits across the single bit of a slot hit two symbols and that bit
    int table = pick(rng_, 0, 1);
    int row = pick(rng_, 0, model.table_rows(table) - 1);
    int sram, index;
    model.table_location(table, shadow, row, sram, index);
    int bit = 9 * pick(rng_, 0, 26) + 7;
    if (clean(sram, index) && settled(sram, index)) {
      for (int b = bit; b < bit + 3; ++b) bench_.flip(sram, index, b);
      uncorrectable_.insert({sram, index});
      log_.add("upset SRAM " + std::to_string(sram) + " row " + std::to_string(index) + " bits " +
               std::to_string(bit) + " to " + std::to_string(bit + 2) + " before a COMMIT");
      ++upsets_;
    }
  }
  bool ue = false;
  uint32_t crc = model.walk_crc(shadow, ue);
  // A scrub read may find an uncorrectable shadow row before the walk does, in
  // a cycle the model does not know, so such a shadow waits for its clear.
  // Rows made uncorrectable while the walk runs give the UE results. The wide
  // run commits such a shadow when the scrubber can only reach the commit
  // with the same UE result: the shadow is free, so W is C, C is away from
  // the u = X + 4 of every scrub read, and no queued write-back may restore
  // the row before the walk reads it.
  // A row that a write-back might still restore stays uncorrectable for good
  // when its correction was dropped, and it would hold back every later
  // commit of this shadow. The wide run clears such rows and tries again in
  // the next round.
  if (ue && wide_ && model.uncorrectable_rows(shadow, true) > 0) {
    clean_restorable();
    commit_retry_ = !retry;
    return;
  }
  if (ue && (!wide_ || !committable)) return;
  bool wrong = rng_() % 8 == 0 && !to_swap;
  if (wrong) crc ^= 1u << pick(rng_, 0, 31);
  uint32_t orbit = bench_.read(DCT_REG_ORBIT);
  // At CORE 8 the walk takes about 18 crossings, about one orbit, so a target
  // one or two orbits ahead may arm or end in PAST by the check cycle. After
  // three commits with other targets the next one takes such a target.
  int choice = pick(rng_, 0, 9);
  int ahead = choice == 0 ? 0 : choice <= 4 ? pick(rng_, 1, 2) : pick(rng_, 3, 12);
  if (far_commits_ >= 3) ahead = pick(rng_, 1, 2);
  if (to_swap) ahead = pick(rng_, 3, 12);
  bench_.write(DCT_REG_COMMIT_CRC, crc);
  bench_.write(DCT_REG_COMMIT_ORBIT, (orbit + static_cast<uint32_t>(ahead)) & 0xFFFFFF);
  ApbSeen seen;
  if (ue) {
    // C in the cycle before a phase 8, four cycles from every X + 4
    uint64_t access = bench_.model_base() + bench_.model().last_phase8() + 7;
    while (access < bench_.cycle() + 2) access += 9;
    seen = bench_.apb_at(access, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_COMMIT);
    if (!seen.slverr) {
      ++ue_commits_;
      clean_commits_ = 0;
    }
  } else {
    seen = bench_.apb(DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_COMMIT);
  }
  log_.add("COMMIT to orbit " + std::to_string(orbit) + " + " + std::to_string(ahead) + (wrong ? " wrong CRC" : "") +
           (ue ? " shadow uncorrectable" : "") + (seen.slverr ? " SLVERR" : ""));
  if (seen.slverr) return;
  commit_pending_ = true;
  walk_seen_ = false;
  commit_shadow_ = shadow;
  ++commits_;
  bool near = ahead == 1 || ahead == 2;
  if (near) ++near_targets_;
  far_commits_ = near ? 0 : far_commits_ + 1;
  if (!ue) ++clean_commits_;
}

void Stress::rollback() {
  if (commit_pending_ || rollback_pending_ || config_frozen()) return;
  ApbSeen seen = bench_.apb(DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_ROLLBACK);
  log_.add(std::string("ROLLBACK") + (seen.slverr ? " SLVERR" : ""));
  if (!seen.slverr) rollback_pending_ = true;
}

// Spy: arm with every trigger source, trigger, stop, play stored crossings,
// and read the ring window while idle. The MEM_UE source is armed only with no
// uncorrectable row left, so that its first event comes from a read the model
// times (see upset()). The commit-fail source is armed with no commit pending
// or while the walk runs, because an armed commit may already be bound to
// fail in a cycle the model does not know.
void Stress::spy() {
  uint32_t status = bench_.read(DCT_REG_SPY_STATUS);
  bool armed = status & DCT_SPY_STATUS_ARMED;
  bool playing = status & (DCT_SPY_STATUS_PLAYING | DCT_SPY_STATUS_WAITING);
  bool busy = status & DCT_SPY_STATUS_BUSY;
  if (armed) {
    uint32_t command = rng_() % 3 ? DCT_SPY_CTRL_TRIGGER : DCT_SPY_CTRL_STOP;
    bench_.write(DCT_REG_SPY_CTRL, command);
    log_.add(command == DCT_SPY_CTRL_TRIGGER ? "spy TRIGGER" : "spy STOP");
    return;
  }
  if (playing) {
    if (rng_() % 3 == 0) {
      bench_.write(DCT_REG_SPY_CTRL, DCT_SPY_CTRL_STOP);
      log_.add("spy STOP during playback");
    }
    return;
  }
  if (busy) {
    bench_.apb(DCT_REG_SPY_DATA_LO, false);
    log_.add("spy window read while busy");
    return;
  }
  int choice = static_cast<int>(rng_() % 8);
  // a capture is played back once before the next ARM
  if (choice < 2 && !capture_played_) choice = 2;
  // a ring that holds nothing defined since reset is mostly captured first
  if (choice >= 2 && choice <= 4 && capture_played_ && rng_() % 4 != 0) {
    const dct::SpyRing& ring = bench_.model().spy().ring;
    bool defined = false;
    for (int entry = 0; entry < 64 && !defined; ++entry) {
      for (int l = 0; l < lanes_ && !defined; ++l) defined = ring.lane_known(entry, l);
    }
    if (!defined) choice = 0;
  }
  switch (choice) {
    case 0:
    case 1: {
      uint32_t config = DCT_SPY_CONFIG_POST_COUNT(pick(rng_, 0, 63));
      if (rng_() % 2) config |= DCT_SPY_CONFIG_TRIG_LANE_ERROR;
      if (rng_() % 2) config |= DCT_SPY_CONFIG_TRIG_LANE_LOST;
      if (uncorrectable_.empty() && !(wide_ && any_uncorrectable()) && rng_() % 3 == 0) {
        config |= DCT_SPY_CONFIG_TRIG_MEM_UE;
        ++ue_arms_;
      }
      if ((!commit_pending_ || (!wide_ && bench_.model().commit_walking())) && rng_() % 3 == 0) {
        config |= DCT_SPY_CONFIG_TRIG_COMMIT_FAIL;
        ++fail_arms_;
      }
      bench_.write(DCT_REG_SPY_CONFIG, config);
      bench_.write(DCT_REG_SPY_CTRL, DCT_SPY_CTRL_ARM);
      log_.add("spy ARM, SPY_CONFIG " + hex32(config));
      ++captures_;
      capture_played_ = false;
      break;
    }
    case 2:
    case 3:
    case 4:
      spy_play();
      break;
    case 5:
      spy_write();
      break;
    default: {
      uint32_t ring = pick(rng_, 0, 1);
      uint32_t address = DCT_SPY_ADDR(ring, pick(rng_, 0, 63), pick(rng_, 0, 8), ring ? pick(rng_, 0, 1) : pick(rng_, 0, lanes_ - 1));
      bench_.write(DCT_REG_SPY_ADDR, address);
      static const uint16_t reads[] = {DCT_REG_SPY_DATA_LO, DCT_REG_SPY_DATA_HI, DCT_REG_SPY_DATA_VALID, DCT_REG_SPY_TAG,
                                       DCT_REG_SPY_POSITION};
      for (int n = pick(rng_, 1, 4); n > 0; --n) bench_.read(reads[rng_() % 5]);
      log_.add("spy window reads at SPY_ADDR " + hex32(address));
      break;
    }
  }
}

// Playback of a run of entries anywhere in the ring: the last capture, older
// captures, words written by software, and runs across entry 63. A lane is
// played only where every word of those entries was written since reset,
// because the specification leaves the outcome of undefined ring words open.
void Stress::spy_play() {
  const dct::SpyRing& ring = bench_.model().spy().ring;
  uint32_t position = bench_.read(DCT_REG_SPY_POSITION);
  int filled = static_cast<int>(DCT_SPY_POSITION_FILLED(position));
  int oldest = static_cast<int>(DCT_SPY_POSITION_OLDEST(position));

  auto known = [&](int start, int count, int lane) {
    for (int i = 0; i < count; ++i) {
      if (!ring.lane_known((start + i) % 64, lane)) return false;
    }
    return true;
  };

  // A run anywhere mostly starts where some lane is defined all along it, and
  // is cut to one entry when no run of the drawn length is.
  int first, length;
  bool older = filled == 0 || rng_() % 3 != 0;
  capture_played_ = true;
  if (older) {
    length = rng_() % 8 ? pick(rng_, 1, 16) : pick(rng_, 17, 64);
    std::vector<int> starts;
    for (int attempt = 0; attempt < 2 && starts.empty(); ++attempt) {
      if (attempt) length = 1;
      for (int entry = 0; entry < 64; ++entry) {
        for (int l = 0; l < lanes_; ++l) {
          if (known(entry, length, l)) {
            starts.push_back(entry);
            break;
          }
        }
      }
    }
    first = starts.empty() || rng_() % 4 == 0 ? pick(rng_, 0, 63) : starts[rng_() % starts.size()];
  } else {
    int offset = pick(rng_, 0, filled - 1);
    first = (oldest + offset) % 64;
    length = pick(rng_, 1, std::min(12, filled - offset));
  }

  uint64_t lanes = 0;
  int left_out = 0;
  for (int l = 0; l < lanes_; ++l) {
    if (!known(first, length, l)) {
      ++left_out;
    } else if (rng_() % 2) {
      lanes |= uint64_t{1} << l;
    }
  }

  uint32_t play = DCT_SPY_PLAY_FIRST(first) | DCT_SPY_PLAY_LENGTH(length);
  if (rng_() % 2) play |= DCT_SPY_PLAY_CAPTURE_OUT;
  if (rng_() % 4 == 0) play |= DCT_SPY_PLAY_LOOP;
  bench_.write(DCT_REG_SPY_PLAY, play);
  bench_.write(DCT_REG_PLAY_LANES_LO, static_cast<uint32_t>(lanes));
  bench_.write(DCT_REG_PLAY_LANES_HI, static_cast<uint32_t>(lanes >> 32));
  bool taken = !bench_.apb(DCT_REG_SPY_CTRL, true, DCT_SPY_CTRL_PLAY).slverr;
  log_.add("spy PLAY " + hex32(play) + " lanes " + hex32(static_cast<uint32_t>(lanes)) + " " +
           hex32(static_cast<uint32_t>(lanes >> 32)) + (older ? " anywhere in the ring" : " of the last capture") +
           ", " + std::to_string(left_out) + " lanes left out" + (taken ? "" : " SLVERR"));
  if (!taken) return;
  ++plays_;
  if (older && lanes) ++older_plays_;
}

// Software writes through the window: a tag, a few raw words, or whole frames
// of a few lanes at the entry's tag, which pass the frame checks when played
// at that BCN
void Stress::spy_write() {
  int entry = pick(rng_, 0, 63);
  switch (rng_() % 3) {
    case 0: {
      uint32_t orbit = bench_.lanes().orbit_len();
      uint32_t tag = rng_() % 8 ? static_cast<uint32_t>(pick(rng_, 0, static_cast<int>(orbit) - 1))
                                : static_cast<uint32_t>(rng_() & 0xFFF);
      bench_.write(DCT_REG_SPY_ADDR, DCT_SPY_ADDR(0, entry, 0, 0));
      bench_.write(DCT_REG_SPY_TAG, tag);
      log_.add("spy tag of entry " + std::to_string(entry) + " = " + std::to_string(tag));
      break;
    }
    case 1: {
      int word = pick(rng_, 0, 8);
      int lane = pick(rng_, 0, lanes_ - 1);
      bench_.write(DCT_REG_SPY_ADDR, DCT_SPY_ADDR(0, entry, word, lane));
      int count = pick(rng_, 1, 6);
      // W keeps what a skipped half held, also from a read of an undefined word
      for (int n = 0; n < count; ++n) {
        if (rng_() % 4) bench_.write(DCT_REG_SPY_DATA_LO, static_cast<uint32_t>(rng_()));
        if (rng_() % 4) bench_.write(DCT_REG_SPY_DATA_VALID, static_cast<uint32_t>(rng_() % 2));
        bench_.write(DCT_REG_SPY_DATA_HI, static_cast<uint32_t>(rng_()));
      }
      log_.add("spy " + std::to_string(count) + " ring words from entry " + std::to_string(entry) + " word " +
               std::to_string(word) + " lane " + std::to_string(lane));
      break;
    }
    default: {
      bench_.write(DCT_REG_SPY_ADDR, DCT_SPY_ADDR(0, entry, 0, 0));
      uint32_t bcn = bench_.read(DCT_REG_SPY_TAG) & 0xFFFu;
      std::string text = "spy frames at BCN " + std::to_string(bcn) + " into entry " + std::to_string(entry) + ", lanes";
      for (int n = pick(rng_, 1, 4); n > 0; --n) {
        int lane = pick(rng_, 0, lanes_ - 1);
        uint32_t towers[16];
        for (uint32_t& tower : towers) tower = rng_() % 3 ? static_cast<uint32_t>(rng_()) & 0x3FFFFFu : 0;
        auto frame = build_lane_frame(lane, bcn, bcn == 0, towers);
        for (int k = 0; k < dct::kFrameWords; ++k) {
          bench_.write(DCT_REG_SPY_ADDR, DCT_SPY_ADDR(0, entry, k, lane));
          bench_.write(DCT_REG_SPY_DATA_LO, static_cast<uint32_t>(frame[k]));
          bench_.write(DCT_REG_SPY_DATA_VALID, 1);
          bench_.write(DCT_REG_SPY_DATA_HI, static_cast<uint32_t>(frame[k] >> 32));
        }
        text += " " + std::to_string(lane);
      }
      log_.add(text);
      break;
    }
  }
  ++ring_writes_;
}

void Stress::monitor() {
  switch (rng_() % 6) {
    case 0:
      bench_.write(DCT_REG_MON_STATUS, static_cast<uint32_t>(rng_()), static_cast<uint8_t>(pick(rng_, 1, 15)));
      log_.add("MON_STATUS W1C");
      break;
    case 1:
      bench_.write(DCT_REG_MON_ENABLE, static_cast<uint32_t>(rng_()), static_cast<uint8_t>(pick(rng_, 1, 15)));
      log_.add("MON_ENABLE write");
      break;
    case 2:
      if (rng_() % 4 == 0) {
        bench_.write(DCT_REG_MON_CLEAR, DCT_MON_CLEAR_COUNTERS);
        log_.add("MON_CLEAR");
      }
      break;
    default:
      bench_.read(rng_() % 2 ? DCT_REG_MON_STATUS : DCT_REG_MON_PENDING);
      bench_.read(static_cast<uint16_t>(DCT_REG_MON_LANE(pick(rng_, 0, lanes_ - 1))));
      break;
  }
}

// Commit and rollback progress, read from CFG_STATUS as software would
void Stress::poll() {
  if (!commit_pending_ && !rollback_pending_) return;
  uint32_t status = bench_.status();
  if (rollback_pending_ && (status & DCT_CFG_STATUS_ROLLBACK_PENDING)) return;
  bool busy = status & DCT_CFG_STATUS_BUSY;
  if (commit_pending_ && !walk_seen_ && (!busy || (status & DCT_CFG_STATUS_ARMED))) {
    bench_.model().walk_done();
    walk_seen_ = true;
  }
  if (busy) return;
  bool swapped = (status & DCT_CFG_STATUS_ACTIVE) == static_cast<uint32_t>(commit_shadow_);
  if (commit_pending_ && bench_.model().commit_uncertain()) bench_.model().resolve_commit(swapped);
  uint32_t result = DCT_CFG_STATUS_RESULT(status);
  if (commit_pending_ && result == DCT_RESULT_OK) ++swaps_;
  if (commit_pending_) {
    ++results_[result & 7u];
    last_result_ = result;
    failed_in_row_ = result == DCT_RESULT_OK ? 0 : failed_in_row_ + 1;
  }
  log_.add(std::string(commit_pending_ ? "commit" : "rollback") + " ended with RESULT " + std::to_string(result));
  commit_pending_ = rollback_pending_ = false;
}

// One SRAM row cleared through TABLE_CLEAR, false on SLVERR
bool Stress::clear_row(int sram, int row) {
  int table = sram < dct::kSramJetA ? 0 : 1;
  int bank = (sram % 64) >= 32 ? 1 : 0;
  int table_row = table ? (sram % 32) * core_ * 4 + row : row * bench_.model().cal_positions() + sram % 32;
  uint32_t value = DCT_TABLE_CLEAR_ROW | (table ? DCT_TABLE_CLEAR_JET : 0) | (bank ? DCT_TABLE_CLEAR_BANK_B : 0) |
                   static_cast<uint32_t>(table_row);
  ApbSeen seen = bench_.apb(DCT_REG_TABLE_CLEAR, true, value);
  log_.add("TABLE_CLEAR " + hex32(value) + (seen.slverr ? " SLVERR" : ""));
  if (seen.slverr) return false;
  bench_.run(static_cast<uint64_t>(pick(rng_, 4, 20)));
  return true;
}

// Uncorrectable rows that have reached the shadow bank are cleared, so that
// later commits can succeed
void Stress::clean_uncorrectable() {
  if (commit_pending_ || rollback_pending_ || config_frozen() || uncorrectable_.empty()) return;
  int shadow = bench_.shadow_bank();
  for (auto it = uncorrectable_.begin(); it != uncorrectable_.end();) {
    int bank = (it->first % 64) >= 32 ? 1 : 0;
    if (bank != shadow) {
      ++it;
      continue;
    }
    if (!clear_row(it->first, it->second)) return;
    it = uncorrectable_.erase(it);
  }
}

// Uncorrectable shadow rows that still wait for a write-back
void Stress::clean_restorable() {
  if (commit_pending_ || rollback_pending_ || config_frozen()) return;
  dct::DctModel& model = bench_.model();
  int shadow = bench_.shadow_bank();
  for (const auto& [sram, row] : model.rows_awaiting_repair()) {
    int bank = (sram % 64) >= 32 ? 1 : 0;
    dct::Row data, fixed;
    if (bank != shadow ||
        dct::codec::decode(model.physical_row(sram, row), data, fixed) != dct::codec::Status::kUncorrectable)
      continue;
    // The testbench takes a row that turns into its clean codeword for a
    // write-back, so a row whose clean content is all zero is left alone.
    if (model.clean_codeword(sram, row) == dct::Row{}) continue;
    if (!clear_row(sram, row)) return;
    uncorrectable_.erase({sram, row});
  }
}

// Reset in mid-traffic, with an APB write in the first cycle after it ends.
// The release falls anywhere in the orbit, and in half the resets the first
// lane cycle after the clear is within 3 cycles of a BC0 header.
void Stress::mid_traffic_reset() {
  LaneDriver& driver = bench_.lanes();
  bench_.assert_reset();
  bench_.run(static_cast<uint64_t>(pick(rng_, 1, 30)));
  uint64_t first_lane = static_cast<uint64_t>(bench_.model().first_lane_cycle());
  uint64_t wait = static_cast<uint64_t>(pick(rng_, 0, 9 * static_cast<int>(driver.orbit_len()) - 1));
  if (rng_() % 2) {
    uint64_t earliest = bench_.cycle() + first_lane + 3;
    uint64_t crossing = (earliest - driver.base() + 8) / 9;
    while (driver.bcn(crossing) != 0) ++crossing;
    uint64_t header = driver.base() + 9 * crossing;
    wait = header - (bench_.cycle() + first_lane) + static_cast<uint64_t>(pick(rng_, -3, 3));
  }
  bench_.run(wait);
  uint64_t first = bench_.cycle() + first_lane - driver.base();
  // the lanes keep their latest orbit length, so the block gets it again
  bench_.release_reset_with_access(DCT_REG_ORBIT_LEN, true, driver.orbit_len());
  log_.add("reset, first lane cycle in word " + std::to_string(first % 9) + " of lane BCN " +
           std::to_string(driver.bcn(first / 9)) + ", ORBIT_LEN written in the first cycle after it");
  commit_pending_ = rollback_pending_ = false;
  uncorrectable_.clear();
  mask_ = 0;
  bench_.wait_lock();
  Config config = random_config(rng_, core_);
  config.params.epoch = static_cast<uint32_t>(rng_() & 0xFF);
  draw_tau_params(rng_, config.params);
  configure(bench_, config);
  load_other_bank(bench_);
  log_.add("configured again after the reset");
  ++resets_;
}

void Stress::run(int rounds, int resets) {
  std::vector<int> reset_rounds;
  for (int i = 0; i < resets; ++i) reset_rounds.push_back((i + 1) * rounds / (resets + 1) + pick(rng_, -5, 5));

  bench_.write(DCT_REG_MON_ENABLE, static_cast<uint32_t>(rng_()) & DCT_MON_STATUS_MASK);
  for (int round = 0; round < rounds; ++round) {
    for (int at : reset_rounds) {
      if (at == round) mid_traffic_reset();
    }
    // a walk gets an upset in about every third round it spans
    if (commit_pending_ && bench_.model().commit_walking() && rng_() % 3 == 0) upset();
    int action = pick(rng_, 0, 99);
    if (commit_retry_) {
      commit();
    } else if (action < 16) {
      lane_errors();
    } else if (action < 18) {
      lane_slip();
    } else if (action < 20) {
      lane_mask();
    } else if (action < 40) {
      upset();
    } else if (action < 50) {
      table_write();
    } else if (action < 60) {
      table_read();
    } else if (action < 67) {
      commit();
    } else if (action < 69) {
      rollback();
    } else if (action < 82) {
      spy();
    } else if (action < 84) {
      orbit_length();
    } else {
      monitor();
    }
    bench_.run(static_cast<uint64_t>(pick(rng_, 0, 40)));
    bench_.read(static_cast<uint16_t>(DCT_REG_MON_LANE_CRC + 4 * pick(rng_, 0, dct::kMonWordCounters - 1)));
    poll();
    if (round % (wide_ ? 24 : 8) == 0) clean_uncorrectable();
    log_.check();
  }

  // let every pending operation end and compare the last frames
  bench_.run_until(
      [&] {
        poll();
        bench_.run(20);
        return !commit_pending_ && !rollback_pending_;
      },
      9 * 400, "the last commit");
  bench_.run_crossings(12);
  log_.check();
  std::printf("stress: %d rounds, %d commits (%d swapped, %d one or two orbits ahead), %d upsets (%d in the shadow "
              "while its walk ran), %d resets, %d captures (%d with MEM_UE, %d with COMMIT_FAIL), %d playbacks (%d "
              "anywhere in the ring), %d ring writes, %d ORBIT_LEN writes\n",
              rounds, commits_, swaps_, near_targets_, upsets_, walk_upsets_, resets_, captures_, ue_arms_, fail_arms_,
              plays_, older_plays_, ring_writes_, orbit_writes_);
  std::printf("stress: commit results OK %d, MISMATCH %d, UE %d, PAST %d\n", results_[DCT_RESULT_OK],
              results_[DCT_RESULT_MISMATCH], results_[DCT_RESULT_UE], results_[DCT_RESULT_PAST]);
  if (wide_) {
    std::printf("stress: %d upsets on a row that held one, %d rows left uncorrectable until a queued write-back, %d "
                "commits of a shadow with an uncorrectable row, %d rows made uncorrectable after the walk read them\n",
                second_upsets_, restorable_, ue_commits_, late_walk_upsets_);
    if (second_upsets_ == 0 || ue_commits_ == 0)
      bench_.error("the wide run missed a second upset on a row or a commit of an uncorrectable shadow");
  }
  if (bench_.frames_compared() == 0) bench_.error("no output frame was compared");
  if (swaps_ == 0 || commits_ == swaps_ || upsets_ == 0 || resets_ != resets || captures_ == 0 || plays_ == 0 ||
      older_plays_ == 0 || ring_writes_ == 0 || orbit_writes_ == 0 || near_targets_ == 0)
    bench_.error("the run missed a kind of stimulus: a swap, a failed commit, an upset, a reset, a capture, a playback, "
                 "a playback anywhere in the ring, a ring write, an ORBIT_LEN write or a target one or two orbits "
                 "ahead");
}

void stress(Bench& bench, bool wide) {
  auto& rng = bench.rng();
  int core = bench.core();
  // physics, random occupancy and saturated crossings, mixed
  bench.lanes().set_generator([&rng, core](uint64_t) {
    switch (rng() % 8) {
      case 0:
        return saturated_grid(core, rng);
      case 1:
      case 2:
        return occupancy_grid(core, rng, 0.05 + 0.5 * static_cast<double>(rng() % 100) / 100.0);
      default:
        return physics_grid(core, rng, 10, 5);
    }
  });
  bring_up(bench, kOrbit, [&rng](int lane) { return lane == 0 ? 0 : pick(rng, 0, 4); });
  Config config = random_config(rng, core);
  config.params.epoch = 0x01;
  draw_tau_params(rng, config.params);
  configure(bench, config);
  load_other_bank(bench);
  Stress stress(bench, wide);
  stress.run(crossings(bench, 400), 2);
}

void test_stress(Bench& bench) { stress(bench, false); }

// Upsets of every shape in any row of either bank, also on rows that still
// hold one, and commits of a shadow that holds an uncorrectable row
void test_stress_wide(Bench& bench) { stress(bench, true); }

// STOP in each cycle of the last played crossing L of a pass, from R_L + 2 to
// R_L + 8, first without and then with LOOP. The end of the pass is decided in
// R_L + 7, so a STOP acting in A + 1 wins only up to A = R_L + 5. Later, a
// single pass has already ended with DONE, while a loop is waiting again and
// the STOP ends that wait.
void test_spy_stop_last(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  bench.lanes().set_generator([&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  configure(bench, unity_config(core));

  auto wait_idle = [&](const std::string& what) {
    bench.run_until(
        [&] {
          if (!(bench.read(DCT_REG_SPY_STATUS) & DCT_SPY_STATUS_BUSY)) return true;
          bench.run(10);
          return false;
        },
        9 * 200, what);
  };
  bench.write(DCT_REG_SPY_CONFIG, DCT_SPY_CONFIG_POST_COUNT(10));
  bench.write(DCT_REG_SPY_CTRL, DCT_SPY_CTRL_ARM);
  bench.run_crossings(20);
  bench.write(DCT_REG_SPY_CTRL, DCT_SPY_CTRL_TRIGGER);
  wait_idle("the freeze");
  uint32_t position = bench.read(DCT_REG_SPY_POSITION);
  int oldest = static_cast<int>(DCT_SPY_POSITION_OLDEST(position));
  bench.write(DCT_REG_PLAY_LANES_LO, (1u << bench.lanes().lanes()) - 1);

  for (uint32_t loop : {0u, DCT_SPY_PLAY_LOOP}) {
    for (int offset = 2; offset <= 8; ++offset) {
      bench.write(DCT_REG_SPY_PLAY, DCT_SPY_PLAY_FIRST(oldest) | DCT_SPY_PLAY_LENGTH(1) | loop);
      bench.write(DCT_REG_SPY_CTRL, DCT_SPY_CTRL_PLAY);
      bench.run_until([&] { return bench.model().spy().played_any; }, 9 * 200, "the played crossing");
      uint64_t access = bench.model_base() + bench.model().spy().played_r + static_cast<uint64_t>(offset);
      bench.apb_at(access, DCT_REG_SPY_CTRL, true, DCT_SPY_CTRL_STOP);
      wait_idle("the end of playback");
      uint32_t result = DCT_SPY_STATUS_RESULT(bench.read(DCT_REG_SPY_STATUS));
      std::printf("STOP with access cycle R_L + %d%s: RESULT %u\n", offset, loop ? ", loop" : "", result);

      // the rule itself, apart from the model
      uint32_t expected = loop || offset <= 5 ? DCT_PLAY_RESULT_STOPPED : DCT_PLAY_RESULT_DONE;
      if (result != expected)
        bench.error("STOP at R_L + " + std::to_string(offset) + (loop ? " with LOOP" : "") + ": RESULT " +
                    std::to_string(result) + ", expected " + std::to_string(expected));
    }
  }
  bench.run_crossings(10);
}

// Three bad frames in a row around a BC0 crossing, on a lane that stays
// aligned and keeps its tap there. Only a good frame resets the run, so the
// third bad frame unaligns the lane wherever the BC0 crossing falls, and the
// lane is bad until it relocks one orbit later. The third bad frame has BCN 0,
// 1 or 2. The model decides every frame; the test also reads the lane's LOST
// field.
void test_lane_run_bc0(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  bench.lanes().set_generator([&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  const int lane = 3;
  for (uint32_t last = 0; last <= 2; ++last) {
    bring_up(bench, kOrbit, [](int l) { return l % 5; });
    uint64_t crossing = bench.current_crossing() + 4;
    while (bench.lanes().bcn(crossing) != last) ++crossing;
    for (uint64_t k = crossing - 2; k <= crossing; ++k) bench.lanes().inject(lane, k, LaneError::kCrc);

    // lane 0 runs at skew 0, so crossing k is at the alignment point from base + 9k + 4
    uint64_t read_point = bench.lanes().base() + 9 * crossing + 4;
    bench.run(read_point + 9 * (kOrbit + 2) + 80 - bench.cycle());
    uint32_t lost = DCT_MON_LANE_LOST(bench.read(static_cast<uint16_t>(DCT_REG_MON_LANE(lane))));
    std::printf("third bad frame on BCN %u: lane %d LOST %u\n", last, lane, lost);
    if (lost != 1)
      bench.error("third bad frame on BCN " + std::to_string(last) + ": lane " + std::to_string(lane) + " LOST " +
                  std::to_string(lost) + ", expected 1");
  }
  bench.run_crossings(4);
}

TestRegistration stress_test("top_stress", test_stress);
TestRegistration stress_wide_test("top_stress_wide", test_stress_wide);
TestRegistration spy_stop_last_test("top_spy_stop_last", test_spy_stop_last);
TestRegistration lane_run_bc0_test("top_lane_run_bc0", test_lane_run_bc0);

}  // namespace

}  // namespace tb
