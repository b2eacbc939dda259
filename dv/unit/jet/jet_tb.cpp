// Jet finder unit testbench: row stream driver, JET table model and checks against the model

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb.h"
#include "jet_model.h"
#include "verilated.h"

#ifndef JET_CORE
#define JET_CORE 16
#endif

namespace {

constexpr int kCore = JET_CORE;
constexpr int kGrid = kCore + 8;
constexpr int kTowersPerGroup = kGrid * kGrid / 8;
constexpr int kRowsPerGroup = kGrid / 8;
constexpr int kSlots = kCore * kCore / 16;
constexpr int kPairs = kCore / 2;
constexpr int kPhases = 9;
constexpr int kMaintPhase = 8;
constexpr int kMemReadLatency = 4;     // MEM_RD_LATENCY of the interface
constexpr int kLatestValidAfterP0 = 44;
constexpr int kTowerMax = 2046;
constexpr int kRowDataBits = 222;
constexpr int kTableRows = kCore * 4;  // used rows per SRAM position
constexpr int kEntryBits = 27;

// Bit access on Verilator ports of any width
template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type put_bits(T& port, int lsb, int width,
                                                                   uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const T mask = static_cast<T>(T(1) << (lsb + bit));
    if ((value >> bit) & 1) port = static_cast<T>(port | mask);
    else port = static_cast<T>(port & ~mask);
  }
}

template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int position = lsb + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) port[position / 32] |= mask;
    else port[position / 32] &= ~mask;
  }
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_bits(const T& port, int lsb,
                                                                             int width) {
  return (static_cast<uint64_t>(port) >> lsb) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    const int position = lsb + bit;
    value |= static_cast<uint64_t>((port[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

using Grid = std::vector<std::vector<uint32_t>>;

struct Xing {
  bool valid;
  uint32_t bcn;
  bool bc0;
  uint32_t orbit;
  int bank;
  uint64_t lane_bad;
  bool mem_ue;
  bool playback;
};

struct Crossing {
  int id = 0;
  std::string kind;
  Grid grid;
  Xing xing{};
  jet_model::Params params;
  jet_model::Result expected;
  uint64_t group0_cycle = 0;
  bool dump = false;
  bool partial = false;  // starts past group 0, so the unit must drop it
  int first_group = 0;
};

struct Response {
  bool valid = false;
  bool ue = false;
  bool corrected = false;
  std::vector<uint32_t> data;
};

struct Stats {
  long crossings = 0, outputs = 0, seeds = 0, valid_jets = 0, dropped_ue = 0;
  long dropped_nonpositive = 0, clamped_high = 0, edge_seeds = 0, code_max = 0, et_zero = 0;
  long mem_ue_out = 0, reads = 0, tap_pairs = 0, tap_values = 0, resets = 0, partial = 0;
  long slot_checks = 0, errors = 0, dumped = 0, tie_patterns = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed, int cal_latency, double ue_rate, const std::string& dump_path)
      : context_(context), random_(seed), cal_latency_(cal_latency), ue_rate_(ue_rate) {
    dut_ = std::make_unique<Vtb>(context_);
    if (!dump_path.empty()) {
      dump_.open(dump_path);
      if (!dump_) {
        fprintf(stderr, "cannot open %s\n", dump_path.c_str());
        exit(2);
      }
      dump_ << "core " << kCore << "\n";
    }
    for (int bank = 0; bank < 2; bank++) {
      tables_[bank].entries.resize(kCore);
      ue_[bank].assign(2, std::vector<bool>(kTableRows, false));
      reserved_[bank].assign(2, std::vector<uint32_t>(kTableRows, 0));
      randomize_params(bank);
    }
    randomize_tables();
    origin_ = 0;
  }

  Stats& stats() { return stats_; }
  int latency() const { return latency_; }

  // Reset at power-up with traffic absent
  void power_up() {
    rst_n_ = false;
    for (int cycle = 0; cycle < 5; cycle++) step();
    rst_n_ = true;
    origin_ = now_ + 3;
  }

  // A segment is a run of back-to-back crossings. Tables and UE rows change only between
  // segments, once the pipeline has drained.
  void segment(int count, bool reset_inside, bool partial_after_reset) {
    randomize_tables();
    segment_reads_.clear();
    segment_expected_reads_.clear();
    int reset_at = reset_inside ? static_cast<int>(uniform(2, std::max(2, count - 2))) : -1;
    uint64_t next_start = next_group0_cycle();
    for (int n = 0; n < count; n++) {
      if (n == reset_at) {
        // Reset somewhere inside the previous crossing or between crossings
        const uint64_t reset_cycle = next_start - uniform(0, 12);
        while (now_ < reset_cycle) step();
        apply_reset(static_cast<int>(uniform(1, 6)));
        if (partial_after_reset) {
          // The first cycle after reset carries row groups 3 to 7 of a cut crossing.
          start_crossing(now_, 3);
          origin_ = now_ - cal_latency_ - 3;
          next_start = now_ + 6 + kPhases * uniform(0, 1);
        } else {
          // The first cycle after reset carries row group 0.
          origin_ = now_ - cal_latency_;
          next_start = now_;
        }
      }
      while (now_ < next_start) step();
      start_crossing(next_start, 0);
      next_start += kPhases;
    }
    drain();
    if (!segment_dirty_) {
      std::multiset<jet_model::TableRead> expected(segment_expected_reads_.begin(),
                                                   segment_expected_reads_.end());
      std::multiset<jet_model::TableRead> seen(segment_reads_.begin(), segment_reads_.end());
      if (expected != seen) {
        error("segment JET reads differ: %zu expected, %zu issued", expected.size(), seen.size());
      }
    }
    segment_dirty_ = false;
  }

  void finish() {
    drain();
    if (!expected_.empty()) error("%zu crossings never came out", expected_.size());
  }

 private:
  uint64_t uniform(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(random_);
  }
  bool chance(double probability) { return std::bernoulli_distribution(probability)(random_); }

  template <typename... Args>
  void error(const char* format, Args... args) {
    stats_.errors++;
    if (stats_.errors <= 20) {
      fprintf(stdout, "ERROR cycle %" PRIu64 ": ", now_);
      fprintf(stdout, format, args...);
      fprintf(stdout, "\n");
    }
  }

  int phase_of(uint64_t cycle) const {
    const int64_t offset = static_cast<int64_t>(cycle) - static_cast<int64_t>(origin_);
    return static_cast<int>(((offset % kPhases) + kPhases) % kPhases);
  }

  uint64_t next_group0_cycle() const {
    uint64_t cycle = now_ + 1;
    while (phase_of(cycle) != cal_latency_ % kPhases) cycle++;
    return cycle;
  }

  void randomize_params(int bank) {
    jet_model::Params& params = params_[bank];
    const int pick = static_cast<int>(uniform(0, 9));
    params.seed_threshold = pick < 4 ? uniform(0, 12) : pick < 8 ? uniform(0, 300) : uniform(0, 2047);
    const int factor_pick = static_cast<int>(uniform(0, 5));
    params.pu_factor = factor_pick == 0 ? 0x60 : factor_pick == 1 ? 0 : factor_pick == 2 ? 255
                                                                                           : uniform(0, 255);
  }

  void randomize_tables() {
    for (int bank = 0; bank < 2; bank++) {
      for (int eta = 0; eta < kCore; eta++) {
        for (int code = 0; code < 64; code++) {
          jet_model::TableEntry& entry = tables_[bank].entries[eta][code];
          const int pick = static_cast<int>(uniform(0, 9));
          entry.gain = pick < 3 ? 256 : pick < 4 ? 2047 : pick < 5 ? 0 : uniform(0, 2047);
          const int offset_pick = static_cast<int>(uniform(0, 9));
          entry.offset = offset_pick < 3 ? 0 : offset_pick < 4 ? -512 : offset_pick < 5 ? 511
                                                                                         : static_cast<int>(uniform(0, 1023)) - 512;
        }
      }
      for (int position = 0; position < 2; position++) {
        for (int row = 0; row < kTableRows; row++) {
          ue_[bank][position][row] = chance(ue_rate_);
          reserved_[bank][position][row] = static_cast<uint32_t>(random_());
        }
      }
    }
  }

  // JET row contents as the table memory returns them
  std::vector<uint32_t> row_data(int bank, int position, int sram_row) {
    std::vector<uint32_t> words((kRowDataBits + 31) / 32, 0);
    const int row = position * kTableRows + sram_row;
    const int eta = row / 8;
    const uint32_t reserved = reserved_[bank][position][sram_row];
    auto put = [&](int lsb, int width, uint64_t value) {
      for (int bit = 0; bit < width; bit++) {
        const int index = lsb + bit;
        if ((value >> bit) & 1) words[index / 32] |= 1u << (index % 32);
      }
    };
    for (int entry = 0; entry < 8; entry++) {
      const int code = 8 * (row % 8) + entry;
      const jet_model::TableEntry& cell = tables_[bank].entries[eta][code];
      put(27 * entry, 11, cell.gain);
      put(27 * entry + 11, 10, static_cast<uint32_t>(cell.offset) & 0x3FF);
      put(27 * entry + 21, 6, (reserved >> entry) & 0x3F);
    }
    put(216, 6, reserved >> 26);
    return words;
  }

  // Tower patterns
  Grid make_grid(std::string* kind) {
    Grid grid(kGrid, std::vector<uint32_t>(kGrid, 0));
    const int pick = static_cast<int>(uniform(0, 15));
    auto core_position = [&](int* phi, int* eta) {
      *phi = static_cast<int>(uniform(4, kGrid - 5));
      *eta = static_cast<int>(uniform(4, kGrid - 5));
    };
    if (pick <= 1) {
      *kind = "sparse";
      const int count = static_cast<int>(uniform(1, 12));
      for (int n = 0; n < count; n++)
        grid[uniform(0, kGrid - 1)][uniform(0, kGrid - 1)] = uniform(1, kTowerMax);
    } else if (pick <= 3) {
      *kind = "dense";
      for (auto& row : grid)
        for (auto& tower : row) tower = uniform(0, kTowerMax);
    } else if (pick == 4) {
      *kind = "small";
      for (auto& row : grid)
        for (auto& tower : row) tower = uniform(0, 3);
    } else if (pick == 5) {
      *kind = "saturated";
      for (auto& row : grid)
        for (auto& tower : row) tower = kTowerMax;
    } else if (pick == 6) {
      *kind = "saturated_peaks";
      for (auto& row : grid)
        for (auto& tower : row) tower = kTowerMax - 1;
      for (int phi = 4; phi < kGrid - 4; phi += 5)
        for (int eta = 4; eta < kGrid - 4; eta += 5) grid[phi][eta] = kTowerMax;
    } else if (pick == 7) {
      *kind = "near_saturated";
      for (auto& row : grid)
        for (auto& tower : row) tower = uniform(kTowerMax - 8, kTowerMax);
    } else if (pick <= 10) {
      // Two equal towers at every offset of the window in turn
      *kind = "tie";
      stats_.tie_patterns++;
      for (auto& row : grid)
        for (auto& tower : row) tower = uniform(0, 2);
      const int offset = tie_offset_++ % 80;
      int dp = offset / 9 - 4, de = offset % 9 - 4;
      if (dp == 0 && de >= 0) de += 1;
      if (de > 4) {
        de = -4;
        dp += 1;
      }
      int phi, eta;
      do core_position(&phi, &eta);
      while (phi + dp < 0 || phi + dp >= kGrid || eta + de < 0 || eta + de >= kGrid);
      const uint32_t value = uniform(3, kTowerMax);
      grid[phi][eta] = value;
      grid[phi + dp][eta + de] = value;
      if (chance(0.3)) {
        // A plateau somewhere else
        int plateau_phi, plateau_eta;
        core_position(&plateau_phi, &plateau_eta);
        const uint32_t plateau = uniform(3, kTowerMax);
        for (int p = plateau_phi - 1; p <= std::min(kGrid - 1, plateau_phi + 1); p++)
          for (int e = plateau_eta - 1; e <= std::min(kGrid - 1, plateau_eta + 1); e++)
            grid[p][e] = plateau;
      }
    } else if (pick <= 12) {
      // Seeds on the core edge, with the halo filled so the strips differ
      *kind = "edge";
      for (auto& row : grid)
        for (auto& tower : row) tower = uniform(0, 60);
      const int edge = kGrid - 5;
      const int places[][2] = {{4, 4}, {4, edge}, {edge, 4}, {edge, edge}};
      for (const auto& place : places)
        if (chance(0.6)) grid[place[0]][place[1]] = uniform(200, kTowerMax);
      for (int n = 0; n < 3; n++) {
        const int along = static_cast<int>(uniform(4, edge));
        const int side = static_cast<int>(uniform(0, 3));
        const int phi = side == 0 ? 4 : side == 1 ? edge : along;
        const int eta = side == 2 ? 4 : side == 3 ? edge : along;
        grid[phi][eta] = uniform(200, kTowerMax);
      }
    } else {
      // One hot pile-up strip next to a seed
      *kind = "hot_strip";
      for (auto& row : grid)
        for (auto& tower : row) tower = uniform(0, 20);
      int phi, eta;
      core_position(&phi, &eta);
      grid[phi][eta] = uniform(1500, kTowerMax);
      const int side = static_cast<int>(uniform(0, 3));
      const uint32_t hot = uniform(100, 1400);
      for (int step = -4; step <= 4; step++) {
        int p = phi, e = eta;
        if (side == 0) p += 5, e += step;
        if (side == 1) p -= 5, e += step;
        if (side == 2) e += 5, p += step;
        if (side == 3) e -= 5, p += step;
        if (p >= 0 && p < kGrid && e >= 0 && e < kGrid) grid[p][e] = hot;
      }
    }
    return grid;
  }

  void start_crossing(uint64_t group0_cycle, int first_group) {
    auto crossing = std::make_shared<Crossing>();
    crossing->id = next_id_++;
    crossing->grid = make_grid(&crossing->kind);
    crossing->first_group = first_group;
    crossing->partial = first_group != 0;
    crossing->group0_cycle = group0_cycle;

    // Bank runs, as a swap would make them
    if (chance(0.15)) current_bank_ ^= 1;
    const int bank = current_bank_;
    if (in_flight_[bank] == 0 && chance(0.5)) randomize_params(bank);
    crossing->params = params_[bank];
    crossing->xing.valid = true;
    crossing->xing.bcn = bcn_ = (bcn_ + 1) % 3564;
    crossing->xing.bc0 = bcn_ == 0;
    crossing->xing.orbit = orbit_;
    crossing->xing.bank = bank;
    crossing->xing.lane_bad = (static_cast<uint64_t>(random_()) << 32 | random_()) & ((1ull << 36) - 1);
    crossing->xing.mem_ue = chance(0.1);
    crossing->xing.playback = chance(0.1);
    crossing->expected = jet_model::evaluate(
        kCore, crossing->grid, crossing->params, bank, tables_[bank],
        [&](int b, int position, int row) { return static_cast<bool>(ue_[b][position][row]); });
    crossing->dump = dump_.is_open() && !crossing->partial && dumped_ < 6 &&
                     (crossing->id % 7 == 3 || crossing->kind == "edge");

    if (crossing->partial) {
      stats_.partial++;
    } else {
      in_flight_[bank]++;
      expected_.push_back(crossing);
      taps_expected_.push_back(crossing);
      for (const auto& read : crossing->expected.reads) segment_expected_reads_.push_back(read);
      stats_.crossings++;
      if (crossing->dump) dumped_++;
    }
    for (int group = first_group; group < 8; group++) {
      drives_[group0_cycle + group - first_group] = {crossing, group};
    }
  }

  void apply_reset(int cycles) {
    stats_.resets++;
    rst_n_ = false;
    drives_.clear();
    for (int cycle = 0; cycle < cycles; cycle++) {
      step();
    }
    rst_n_ = true;
    expected_.clear();
    taps_expected_.clear();
    tap_pairs_seen_ = 0;
    in_flight_[0] = in_flight_[1] = 0;
    segment_dirty_ = true;
    have_outputs_ = false;
  }

  void drain() {
    const uint64_t until = now_ + 80;
    while (now_ < until || !drives_.empty()) step();
  }

  void drive_inputs() {
    Vtb& dut = *dut_;
    dut.rst_n = rst_n_;
    dut.timing_running = 1;
    dut.timing_phase = phase_of(now_);
    dut.param_noise = (static_cast<uint64_t>(random_()) << 32) | random_();

    // Row stream
    auto drive = drives_.find(now_);
    const bool rows = rst_n_ && drive != drives_.end();
    dut.row_valid = rows;
    if (rows) {
      const Crossing& crossing = *drive->second.first;
      const int group = drive->second.second;
      dut.row_index = group;
      for (int tower = 0; tower < kTowersPerGroup; tower++) {
        const int phi = kRowsPerGroup * group + tower / kGrid;
        const int eta = tower % kGrid;
        put_bits(dut.row_total, 11 * tower, 11, crossing.grid[phi][eta]);
      }
      const Xing& xing = crossing.xing;
      dut.xing_valid = xing.valid;
      dut.xing_bcn = xing.bcn;
      dut.xing_bc0 = xing.bc0;
      dut.xing_orbit = xing.orbit;
      dut.xing_bank = xing.bank;
      dut.xing_lane_bad = xing.lane_bad;
      // MEM_UE is only final with row group 7
      dut.xing_mem_ue = group == 7 ? xing.mem_ue : chance(0.5);
      dut.xing_playback = xing.playback;
      drives_.erase(drive);
    } else {
      dut.row_index = uniform(0, 7);
      for (int tower = 0; tower < kTowersPerGroup; tower++)
        put_bits(dut.row_total, 11 * tower, 11, uniform(0, 2047));
      dut.xing_valid = chance(0.5);
      dut.xing_bcn = uniform(0, 4095);
      dut.xing_bank = chance(0.5);
      dut.xing_mem_ue = chance(0.5);
    }

    // Parameters of a bank that no crossing is using may change at any time.
    for (int bank = 0; bank < 2; bank++) {
      if (in_flight_[bank] == 0 && bank != current_bank_ && chance(0.2)) randomize_params(bank);
    }
    dut.seed_threshold_a = params_[0].seed_threshold;
    dut.seed_threshold_b = params_[1].seed_threshold;
    dut.pu_factor_a = params_[0].pu_factor;
    dut.pu_factor_b = params_[1].pu_factor;

    // Table answers
    auto answer = responses_.find(now_);
    for (int position = 0; position < 2; position++) {
      Response response;
      if (answer != responses_.end()) response = answer->second[position];
      if (!response.valid) {
        response.ue = chance(0.5);
        response.corrected = chance(0.5);
        response.data.assign((kRowDataBits + 31) / 32, 0);
        for (auto& word : response.data) word = static_cast<uint32_t>(random_());
      }
      put_bits(dut.rdata_valid, position, 1, response.valid);
      put_bits(dut.rdata_ue, position, 1, response.ue);
      put_bits(dut.rdata_corrected, position, 1, response.corrected);
      auto& port = position == 0 ? dut.rdata_data_0 : dut.rdata_data_1;
      for (int bit = 0; bit < kRowDataBits; bit += 32) {
        const int width = std::min(32, kRowDataBits - bit);
        put_bits(port, bit, width, response.data[bit / 32]);
      }
    }
    if (answer != responses_.end()) responses_.erase(answer);
  }

  void check_outputs() {
    Vtb& dut = *dut_;
    const int phase = phase_of(now_);

    // Outputs are only known after the first clock edge in reset.
    if (!rst_n_) {
      if (reset_edges_ > 0 && (dut.jet_valid || dut.rd_en)) error("output active during reset");
      return;
    }

    // Table reads
    for (int position = 0; position < 2; position++) {
      if (!get_bits(dut.rd_en, position, 1)) continue;
      if (!rst_n_) error("JET read during reset");
      if (phase == kMaintPhase) error("JET read in phase 8");
      const int bank = static_cast<int>(get_bits(dut.rd_bank, position, 1));
      const int row = static_cast<int>(position == 0 ? dut.rd_row_0 : dut.rd_row_1);
      if (row >= kTableRows) {
        error("JET read of unused row %d", row);
        continue;
      }
      stats_.reads++;
      segment_reads_.push_back(jet_model::TableRead{bank, position, row});
      Response& response = responses_[now_ + kMemReadLatency][position];
      response.valid = true;
      response.ue = ue_[bank][position][row];
      response.corrected = chance(0.2);
      response.data = row_data(bank, position, row);
    }

    // Window sums of every core tower
    if (dut.tap_valid && rst_n_) {
      const int pair = static_cast<int>(dut.tap_pair);
      if (taps_expected_.empty()) {
        error("window sums for pair %d without a crossing", pair);
      } else if (pair != tap_pairs_seen_) {
        error("pair %d out of order, expected %d", pair, tap_pairs_seen_);
      } else {
        const Crossing& crossing = *taps_expected_.front();
        const jet_model::Result& model = crossing.expected;
        stats_.tap_pairs++;
        for (int row = 0; row < 2; row++) {
          const int phi = 2 * pair + row;
          for (int eta = 0; eta < kCore; eta++) {
            const int index = row * kCore + eta;
            const uint32_t raw = get_bits(dut.tap_raw, 18 * index, 18);
            const uint32_t north = get_bits(dut.tap_north, 15 * index, 15);
            const uint32_t south = get_bits(dut.tap_south, 15 * index, 15);
            const uint32_t east = get_bits(dut.tap_east, 15 * index, 15);
            const uint32_t west = get_bits(dut.tap_west, 15 * index, 15);
            stats_.tap_values += 5;
            if (raw != model.raw[phi][eta] || north != model.north[phi][eta] ||
                south != model.south[phi][eta] || east != model.east[phi][eta] ||
                west != model.west[phi][eta]) {
              error("crossing %d (%s) tower phi %d eta %d: sums %u %u %u %u %u, model %u %u %u %u %u",
                    crossing.id, crossing.kind.c_str(), phi, eta, raw, north, south, east, west,
                    model.raw[phi][eta], model.north[phi][eta], model.south[phi][eta],
                    model.east[phi][eta], model.west[phi][eta]);
            }
            dut_sums_[phi][eta] = {raw, north, south, east, west};
          }
        }
        tap_pairs_seen_++;
        if (tap_pairs_seen_ == kPairs) {
          if (crossing.dump) write_dump(crossing);
          taps_expected_.pop_front();
          tap_pairs_seen_ = 0;
        }
      }
    }

    // Jets
    if (dut.jet_valid) {
      if (!rst_n_) error("jet valid during reset");
      if (expected_.empty()) {
        error("jet output without a crossing");
      } else {
        const auto crossing = expected_.front();
        expected_.pop_front();
        in_flight_[crossing->xing.bank]--;
        check_crossing(*crossing);
      }
      for (int slot = 0; slot < kSlots; slot++) held_[slot] = read_jet(slot);
      held_xing_ = read_xing();
      have_outputs_ = true;
    } else if (have_outputs_ && rst_n_) {
      for (int slot = 0; slot < kSlots; slot++) {
        const jet_model::Jet jet = read_jet(slot);
        if (jet.valid != held_[slot].valid || jet.et != held_[slot].et ||
            jet.eta != held_[slot].eta || jet.phi != held_[slot].phi) {
          error("slot %d changed between valid pulses", slot);
        }
      }
      const Xing xing = read_xing();
      if (xing.bcn != held_xing_.bcn || xing.mem_ue != held_xing_.mem_ue ||
          xing.bank != held_xing_.bank || xing.lane_bad != held_xing_.lane_bad) {
        error("sideband changed between valid pulses");
      }
    }
  }

  jet_model::Jet read_jet(int slot) {
    Vtb& dut = *dut_;
    jet_model::Jet jet;
    jet.valid = get_bits(dut.jet_slot_valid, slot, 1);
    jet.et = static_cast<uint32_t>(get_bits(dut.jet_slot_et, 16 * slot, 16));
    jet.eta = static_cast<uint32_t>(get_bits(dut.jet_slot_eta, 4 * slot, 4));
    jet.phi = static_cast<uint32_t>(get_bits(dut.jet_slot_phi, 4 * slot, 4));
    return jet;
  }

  Xing read_xing() {
    Vtb& dut = *dut_;
    Xing xing{};
    xing.valid = dut.out_xing_valid;
    xing.bcn = dut.out_xing_bcn;
    xing.bc0 = dut.out_xing_bc0;
    xing.orbit = dut.out_xing_orbit;
    xing.bank = dut.out_xing_bank;
    xing.lane_bad = dut.out_xing_lane_bad;
    xing.mem_ue = dut.out_xing_mem_ue;
    xing.playback = dut.out_xing_playback;
    return xing;
  }

  void check_crossing(const Crossing& crossing) {
    stats_.outputs++;
    const jet_model::Result& model = crossing.expected;
    stats_.seeds += model.seeds;
    stats_.dropped_ue += model.dropped_ue;
    stats_.dropped_nonpositive += model.dropped_nonpositive;
    stats_.clamped_high += model.clamped_high;
    stats_.edge_seeds += model.edge_seeds;
    stats_.code_max += model.code_max;
    stats_.et_zero += model.et_zero;

    // Fixed latency from row group 0
    const int latency = static_cast<int>(now_ - crossing.group0_cycle);
    if (latency_ < 0) latency_ = latency;
    if (latency != latency_) error("crossing %d latency %d, earlier %d", crossing.id, latency, latency_);
    if (latency + cal_latency_ > kLatestValidAfterP0)
      error("crossing %d valid at P0+%d, later than P0+%d", crossing.id, latency + cal_latency_,
            kLatestValidAfterP0);

    for (int slot = 0; slot < kSlots; slot++) {
      stats_.slot_checks++;
      const jet_model::Jet jet = read_jet(slot);
      const jet_model::Jet& want = model.jets[slot];
      if (want.valid) stats_.valid_jets++;
      const bool same = jet.valid == want.valid &&
                        (!want.valid || (jet.et == want.et && jet.eta == want.eta && jet.phi == want.phi));
      if (!same) {
        error("crossing %d (%s) slot %d: got valid %d et %u eta %u phi %u, model valid %d et %u eta %u phi %u",
              crossing.id, crossing.kind.c_str(), slot, jet.valid, jet.et, jet.eta, jet.phi, want.valid,
              want.et, want.eta, want.phi);
      }
    }

    const Xing xing = read_xing();
    Xing want = crossing.xing;
    want.mem_ue = want.mem_ue || model.jet_ue;
    if (want.mem_ue) stats_.mem_ue_out++;
    if (xing.valid != want.valid || xing.bcn != want.bcn || xing.bc0 != want.bc0 ||
        xing.orbit != want.orbit || xing.bank != want.bank || xing.lane_bad != want.lane_bad ||
        xing.mem_ue != want.mem_ue || xing.playback != want.playback) {
      error("crossing %d sideband: bcn %u bank %d mem_ue %d, model bcn %u bank %d mem_ue %d", crossing.id,
            xing.bcn, xing.bank, xing.mem_ue, want.bcn, want.bank, want.mem_ue);
    }
  }

  void write_dump(const Crossing& crossing) {
    stats_.dumped++;
    dump_ << "crossing " << crossing.id << " " << crossing.kind << "\n";
    dump_ << "grid\n";
    for (int phi = 0; phi < kGrid; phi++) {
      for (int eta = 0; eta < kGrid; eta++) dump_ << crossing.grid[phi][eta] << (eta + 1 < kGrid ? " " : "\n");
    }
    const char* names[5] = {"raw", "north", "south", "east", "west"};
    for (int map = 0; map < 5; map++) {
      dump_ << names[map] << "\n";
      for (int phi = 0; phi < kCore; phi++) {
        for (int eta = 0; eta < kCore; eta++)
          dump_ << dut_sums_[phi][eta][map] << (eta + 1 < kCore ? " " : "\n");
      }
    }
  }

  void step() {
    drive_inputs();
    dut_->clk = 0;
    dut_->eval();
    check_outputs();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    reset_edges_ = rst_n_ ? 0 : reset_edges_ + 1;
    now_++;
  }

  VerilatedContext* context_;
  std::mt19937_64 random_;
  int cal_latency_;
  double ue_rate_;
  std::unique_ptr<Vtb> dut_;
  int reset_edges_ = 0;
  std::ofstream dump_;
  uint64_t now_ = 0;
  uint64_t origin_ = 0;
  bool rst_n_ = false;
  int current_bank_ = 0;
  int in_flight_[2] = {0, 0};
  int next_id_ = 0;
  int tie_offset_ = 0;
  int dumped_ = 0;
  uint32_t bcn_ = 0;
  uint32_t orbit_ = 77;
  int latency_ = -1;
  jet_model::Params params_[2];
  jet_model::JetTable tables_[2];
  std::vector<std::vector<bool>> ue_[2];
  std::vector<std::vector<uint32_t>> reserved_[2];
  std::map<uint64_t, std::pair<std::shared_ptr<Crossing>, int>> drives_;
  std::map<uint64_t, std::array<Response, 2>> responses_;
  std::deque<std::shared_ptr<Crossing>> expected_;
  std::deque<std::shared_ptr<Crossing>> taps_expected_;
  int tap_pairs_seen_ = 0;
  std::array<std::array<std::array<uint32_t, 5>, kCore>, kCore> dut_sums_{};
  std::vector<jet_model::TableRead> segment_reads_;
  std::vector<jet_model::TableRead> segment_expected_reads_;
  bool segment_dirty_ = false;
  bool have_outputs_ = false;
  jet_model::Jet held_[kSlots];
  Xing held_xing_{};
  Stats stats_;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int crossings = 2000;
  int cal_latency = 6;
  double ue_rate = 0.03;
  std::string dump_path;
  for (int arg = 1; arg < argc; arg++) {
    const std::string name = argv[arg];
    auto value = [&]() -> std::string {
      if (arg + 1 >= argc) {
        fprintf(stderr, "%s needs a value\n", name.c_str());
        exit(2);
      }
      return argv[++arg];
    };
    if (name == "--seed") seed = std::stoull(value());
    else if (name == "--crossings") crossings = std::stoi(value());
    else if (name == "--cal-latency") cal_latency = std::stoi(value());
    else if (name == "--ue-rate") ue_rate = std::stod(value());
    else if (name == "--dump") dump_path = value();
    else if (name.rfind("+", 0) == 0) continue;
    else {
      fprintf(stderr, "unknown option %s\n", name.c_str());
      return 2;
    }
  }

  Bench bench(context.get(), seed, cal_latency, ue_rate, dump_path);
  bench.power_up();
  std::mt19937_64 plan(seed ^ 0x5eed);
  int done = 0;
  int segment = 0;
  while (done < crossings) {
    const int count = std::min(crossings - done, static_cast<int>(12 + plan() % 40));
    const bool reset_inside = segment % 5 == 3 && count >= 6;
    const bool partial = segment % 10 == 8;
    bench.segment(count, reset_inside, partial);
    done += count;
    segment++;
  }
  bench.finish();

  Stats& stats = bench.stats();
  printf("jet unit test: CORE %d, seed %" PRIu64 ", row group 0 to jet valid %d cycles (CAL_LATENCY %d)\n",
         kCore, seed, bench.latency(), cal_latency);
  printf("  crossings %ld, outputs %ld, slot checks %ld, seeds %ld, valid jets %ld\n", stats.crossings,
         stats.outputs, stats.slot_checks, stats.seeds, stats.valid_jets);
  printf("  dropped by UE %ld, dropped cal<=0 %ld, clamped 65535 %ld, code 63 %ld, et 0 %ld\n",
         stats.dropped_ue, stats.dropped_nonpositive, stats.clamped_high, stats.code_max, stats.et_zero);
  printf("  edge seeds %ld, tie patterns %ld, MEM_UE out %ld, JET reads %ld\n", stats.edge_seeds,
         stats.tie_patterns, stats.mem_ue_out, stats.reads);
  printf("  window sum values checked %ld over %ld pairs, resets %ld, cut crossings %ld, dumped %ld\n",
         stats.tap_values, stats.tap_pairs, stats.resets, stats.partial, stats.dumped);
  const bool enough = stats.outputs > 0 && stats.valid_jets > 0 && stats.dropped_ue > 0 &&
                      stats.edge_seeds > 0 && stats.tap_values > 0;
  if (!enough) printf("  the run did not reach every case\n");
  if (stats.errors == 0 && enough) {
    printf("PASS %ld crossings, %ld errors\n", stats.outputs, stats.errors);
    return 0;
  }
  printf("FAIL %ld crossings, %ld errors\n", stats.outputs, stats.errors);
  return 1;
}
