// Directed top-level tests of the tau finder

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"
#include "dct_model.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

namespace {

constexpr int kHalo = 4;
constexpr int kTopTaus = 4;
constexpr uint32_t kEtLimit = 16383;
constexpr uint32_t kTowerLimit = 2046;
constexpr uint32_t kSpike = 2;
// First output word of crossing k, counted from the cycle in which a lane of skew 0 sends word 0
constexpr uint64_t kFrameLead = 8 + 4 + 72;
// Frames are checked every so many crossings, well inside the frames the bench keeps
constexpr uint64_t kCheckChunk = 48;

struct TauParams {
  uint32_t seed_thr = 8;
  uint32_t iso_floor = 8;
  uint32_t iso_ratio = 0x20;
};

struct TauRecord {
  uint32_t et = 0;
  int eta = 0;
  int phi = 0;
  bool iso = false;
  bool side = false;

  uint32_t bits() const {
    return et | static_cast<uint32_t>(eta) << 14 | static_cast<uint32_t>(phi) << 18 | uint32_t{iso} << 22 |
           uint32_t{side} << 23;
  }
  static TauRecord of(uint32_t bits) {
    TauRecord record;
    record.et = bits & 0x3FFF;
    record.eta = static_cast<int>((bits >> 14) & 0xF);
    record.phi = static_cast<int>((bits >> 18) & 0xF);
    record.iso = (bits >> 22) & 1u;
    record.side = (bits >> 23) & 1u;
    return record;
  }
  std::string text() const {
    char buffer[96];
    std::snprintf(buffer, sizeof buffer, "0x%06x (ET %u, eta %d, phi %d, iso %d, side %d)", bits(), et, eta, phi,
                  iso ? 1 : 0, side ? 1 : 0);
    return buffer;
  }
};

std::array<uint32_t, kTopTaus> tau_words(const dct::FrameWords& frame) {
  return {static_cast<uint32_t>(frame.lane0[7] & 0xFFFFFF), static_cast<uint32_t>((frame.lane0[7] >> 24) & 0xFFFFFF),
          static_cast<uint32_t>(frame.lane1[7] & 0xFFFFFF), static_cast<uint32_t>((frame.lane1[7] >> 24) & 0xFFFFFF)};
}

// Tower grid in core coordinates, the halo at -4 to -1 and CORE to CORE+3
class TowerGrid {
 public:
  explicit TowerGrid(int core) : core_(core), size_(core + 2 * kHalo), raw_(empty_grid(core)) {}
  TowerGrid(int core, Grid raw) : core_(core), size_(core + 2 * kHalo), raw_(std::move(raw)) {}

  bool inside(int eta, int phi) const {
    return eta >= -kHalo && eta < core_ + kHalo && phi >= -kHalo && phi < core_ + kHalo;
  }
  bool in_core(int eta, int phi) const { return eta >= 0 && eta < core_ && phi >= 0 && phi < core_; }
  uint32_t& raw(int eta, int phi) { return raw_[index(eta, phi)]; }
  uint32_t raw(int eta, int phi) const { return raw_[index(eta, phi)]; }
  // Unity calibration passes both layers through, and a saturated 1023 stays 1023
  uint32_t total(int eta, int phi) const {
    uint32_t value = raw(eta, phi);
    return (value & 0x3FF) + ((value >> 10) & 0x3FF);
  }
  bool spike(int eta, int phi) const { return (raw(eta, phi) >> 20) & kSpike; }
  void zero(int eta, int phi) { raw(eta, phi) = 0; }
  const Grid& raw_grid() const { return raw_; }
  int core() const { return core_; }
  int size() const { return size_; }

 private:
  int index(int eta, int phi) const { return (phi + kHalo) * size_ + eta + kHalo; }
  int core_;
  int size_;
  Grid raw_;
};

// A raw tower with the given tower total, split at random between the layers
uint32_t raw_total(std::mt19937_64& rng, uint32_t total, uint32_t flags = 0) {
  uint32_t low = total > 1023 ? total - 1023 : 0;
  uint32_t high = std::min<uint32_t>(total, 1023);
  uint32_t ecal = low + static_cast<uint32_t>(rng() % (high - low + 1));
  return tower(ecal, total - ecal, flags);
}

// Tie pattern of the 3 x 5 footprint: strictly greater towards higher phi, and
// towards higher eta within the row
bool strict_side(int de, int dp) { return dp > 0 || (dp == 0 && de > 0); }

bool in_footprint(int de, int dp) { return de >= -1 && de <= 1 && dp >= -2 && dp <= 2; }

bool is_seed(const TowerGrid& grid, int eta, int phi, uint32_t threshold) {
  uint32_t value = grid.total(eta, phi);
  if (!grid.in_core(eta, phi) || value == 0 || value < threshold || grid.spike(eta, phi)) return false;
  for (int dp = -2; dp <= 2; ++dp) {
    for (int de = -1; de <= 1; ++de) {
      if (de == 0 && dp == 0) continue;
      uint32_t other = grid.total(eta + de, phi + dp);
      if (strict_side(de, dp) ? value <= other : value < other) return false;
    }
  }
  return true;
}

// The record a seed gives, from the sums of the specification
TauRecord record_at(const TowerGrid& grid, int eta, int phi, const TauParams& params) {
  uint64_t c3 = 0, north = 0, south = 0, window = 0;
  for (int dp = -3; dp <= 3; ++dp) {
    for (int de = -3; de <= 3; ++de) {
      uint32_t value = grid.total(eta + de, phi + dp);
      window += value;
      if (de >= -1 && de <= 1) {
        if (dp >= -1 && dp <= 1) c3 += value;
        if (dp == 2) north += value;
        if (dp == -2) south += value;
      }
    }
  }
  TauRecord record;
  record.side = north >= south;
  uint64_t cluster = c3 + (record.side ? north : south);
  uint64_t isolation = window - cluster;
  record.iso = isolation <= params.iso_floor || isolation * 128 <= cluster * params.iso_ratio;
  record.et = static_cast<uint32_t>(std::min<uint64_t>(cluster, kEtLimit));
  record.eta = eta;
  record.phi = phi;
  return record;
}

int slot_of(int core, int eta, int phi) { return (phi / 2) * (core / 2) + eta / 2; }

// What one crossing must give in word 7
struct Plan {
  uint32_t epoch = 0;
  TauParams params;
  Grid raw;
  bool unity = true;  // tables at unity, so the tower total is the sum of the raw layers
  // Every seed of the crossing in core (eta, phi). Only seeds that the stimulus
  // makes certain are listed, and no other tower of the crossing can seed.
  bool seeds_known = true;
  std::vector<std::pair<int, int>> seeds;
  // Records given by the specification's own numbers, each present in word 7
  std::vector<uint32_t> literal;
  // A tau may only come from these core rows
  int first_row = 0;
  int last_row = 15;
  // The CAL row holding this grid tower is uncorrectable while MEM_UE is set
  int ue_eta = -1000;
  int ue_phi = -1000;
};

// Places every output frame at its crossing and checks word 7 against the plan
class TauChecker {
 public:
  explicit TauChecker(Bench& bench) : bench_(bench) {}

  // frames before this point belong to an earlier lock
  void start() { last_cycle_ = bench_.cycle(); }
  void plan(uint64_t crossing, Plan plan);
  void run(uint64_t crossings);
  void scan();
  // every planned crossing must have been checked once its frame is out
  void finish(const std::string& test, int minimum);
  int checked() const { return checked_; }
  std::function<void(uint64_t, const Plan&, const dct::FrameWords&)> extra;

 private:
  void check(uint64_t crossing, const Plan& plan, const dct::FrameWords& frame);
  std::vector<TauRecord> expected_records(const TowerGrid& grid, const Plan& plan) const;

  Bench& bench_;
  std::map<uint64_t, Plan> plans_;
  uint64_t last_cycle_ = 0;
  int checked_ = 0;
  int planned_ = 0;
  int headers_ = 0;
};

// The stimulus is checked against the rules too, so that a placement mistake
// shows as such rather than as a fault of the design
void TauChecker::plan(uint64_t crossing, Plan plan) {
  plan.last_row = std::min(plan.last_row, bench_.core() - 1);
  TowerGrid grid(bench_.core(), plan.raw);
  std::string where = "test stimulus of crossing " + std::to_string(crossing) + ": ";
  for (const auto& [eta, phi] : plan.seeds) {
    if (!is_seed(grid, eta, phi, plan.params.seed_thr))
      bench_.error(where + "planned seed (" + std::to_string(eta) + ", " + std::to_string(phi) +
                   ") fails the seed test");
  }
  if (plan.seeds_known && plan.unity) {
    std::vector<TauRecord> expected = expected_records(grid, plan);
    for (uint32_t literal : plan.literal) {
      bool found = false;
      for (const auto& record : expected) found |= record.bits() == literal;
      if (!found) bench_.error(where + "the stimulus does not give the record " + TauRecord::of(literal).text());
    }
  }
  plans_[crossing] = std::move(plan);
  ++planned_;
}

std::vector<TauRecord> TauChecker::expected_records(const TowerGrid& grid, const Plan& plan) const {
  const int core = bench_.core();
  std::vector<TauRecord> expected;
  for (const auto& [eta, phi] : plan.seeds) {
    if (grid.total(eta, phi) > 0) expected.push_back(record_at(grid, eta, phi, plan.params));
  }
  std::stable_sort(expected.begin(), expected.end(), [core](const TauRecord& a, const TauRecord& b) {
    if (a.et != b.et) return a.et > b.et;
    return slot_of(core, a.eta, a.phi) < slot_of(core, b.eta, b.phi);
  });
  if (expected.size() > kTopTaus) expected.resize(kTopTaus);
  return expected;
}

void TauChecker::run(uint64_t crossings) {
  while (crossings) {
    uint64_t step = std::min(crossings, kCheckChunk);
    bench_.run_crossings(step);
    crossings -= step;
    scan();
  }
}

void TauChecker::scan() {
  LaneDriver& lanes = bench_.lanes();
  for (const auto& seen : bench_.seen_frames()) {
    if (seen.cycle <= last_cycle_) continue;
    last_cycle_ = seen.cycle;
    const dct::FrameWords& frame = seen.words;
    uint64_t header = frame.lane0[0];
    ++headers_;
    if (!lanes.running() || seen.cycle < lanes.base() + kFrameLead) continue;
    uint64_t offset = seen.cycle - lanes.base() - kFrameLead;
    uint64_t crossing = offset / 9;
    uint32_t bcn = (header >> 40) & 0xFFF;
    if (offset % 9 || lanes.bcn(crossing) != bcn) {
      bench_.error("frame with BCN " + std::to_string(bcn) + " at cycle " + std::to_string(seen.cycle) +
                   " belongs to no crossing of the lanes");
      continue;
    }
    auto found = plans_.find(crossing);
    if (found == plans_.end()) continue;
    const Plan& plan = found->second;
    uint32_t epoch = (header >> 32) & 0xFF;
    if (!(header & 1u) || epoch != plan.epoch) continue;
    check(crossing, plan, frame);
    plans_.erase(found);
    ++checked_;
  }
}

void TauChecker::check(uint64_t crossing, const Plan& plan, const dct::FrameWords& frame) {
  if (!bench_.tau()) return;
  const int core = bench_.core();
  const auto words = tau_words(frame);
  std::string where = "crossing " + std::to_string(crossing) + " (BCN " +
                      std::to_string((frame.lane0[0] >> 40) & 0xFFF) + ")";

  // valid entries first, each from a row that holds towers
  bool gap = false;
  for (int rank = 0; rank < kTopTaus; ++rank) {
    if (!words[rank]) {
      gap = true;
      continue;
    }
    if (gap) bench_.error(where + ": tau at rank " + std::to_string(rank) + " after an empty rank");
    TauRecord seen = TauRecord::of(words[rank]);
    if (seen.phi < plan.first_row || seen.phi > plan.last_row || seen.eta >= core)
      bench_.error(where + ": tau " + seen.text() + " outside core rows " + std::to_string(plan.first_row) + " to " +
                   std::to_string(plan.last_row));
  }
  if (extra) extra(crossing, plan, frame);

  // towers of bad lanes and of an uncorrectable CAL row count as zero
  TowerGrid grid(core, plan.raw);
  uint64_t lane_bad = frame.lane1[1] & 0xFFFFFFFFFull;
  bool zeroed = lane_bad != 0;
  const int patches = grid.size() / 4;
  for (int lane = 0; lane < bench_.lanes().lanes(); ++lane) {
    if (!((lane_bad >> lane) & 1u)) continue;
    for (int t = 0; t < 16; ++t) grid.zero(4 * (lane % patches) + t % 4 - kHalo, 4 * (lane / patches) + t / 4 - kHalo);
  }
  if ((frame.lane0[0] & 2u) && plan.ue_phi > -1000) {
    int first = ((plan.ue_eta + kHalo) / 4) * 4 - kHalo;
    for (int j = 0; j < 4; ++j) grid.zero(first + j, plan.ue_phi);
    zeroed = true;
  }

  if (!zeroed) {
    for (uint32_t literal : plan.literal) {
      if (std::find(words.begin(), words.end(), literal) == words.end())
        bench_.error(where + ": the record " + TauRecord::of(literal).text() +
                     " of the specification is not in word 7");
    }
  }
  if (!plan.seeds_known || !plan.unity) return;

  std::vector<TauRecord> expected = expected_records(grid, plan);
  int count = 0;
  for (uint32_t word : words) count += word != 0;
  if (count != static_cast<int>(expected.size()))
    bench_.error(where + ": " + std::to_string(count) + " taus in word 7, the seed rule gives " +
                 std::to_string(expected.size()));
  for (int rank = 0; rank < kTopTaus; ++rank) {
    uint32_t want = rank < static_cast<int>(expected.size()) ? expected[rank].bits() : 0;
    if (words[rank] != want)
      bench_.error(where + ": tau rank " + std::to_string(rank) + " is " + TauRecord::of(words[rank]).text() +
                   ", expected " + (want ? expected[rank].text() : std::string("none")));
  }
}

void TauChecker::finish(const std::string& test, int minimum) {
  bench_.run_crossings(14);
  scan();
  std::printf("%s: %d of %d planned crossings checked, %d frames placed\n", test.c_str(), checked_, planned_,
              headers_);
  if (checked_ < minimum)
    bench_.error(test + ": only " + std::to_string(checked_) + " crossings checked, at least " +
                 std::to_string(minimum) + " wanted");
  if (!plans_.empty()) {
    uint64_t first = plans_.begin()->first;
    bench_.error(test + ": " + std::to_string(plans_.size()) + " planned crossings never checked, first " +
                 std::to_string(first));
  }
}

// Bring-up with lanes at skews 0 to 2, so that lane 0 is among the earliest
void tau_bring_up(Bench& bench, TauChecker& checker) {
  bring_up(bench, kOrbit, [](int lane) { return lane % 3; });
  checker.start();
  uint32_t caps = bench.read(DCT_REG_CAPS);
  if (((caps & DCT_CAPS_TAU) != 0) != bench.tau())
    bench.error("CAPS.TAU reads " + std::to_string((caps & DCT_CAPS_TAU) != 0) + " in a build with TAU_EN " +
                std::to_string(bench.tau()));
}

// Tables and parameters into the shadow, the tau words read back, then the commit
void configure_tau(Bench& bench, Config config, uint32_t epoch, const TauParams& tau, int apb_rows = 8) {
  config.params.epoch = epoch;
  config.params.tau_seed_thr = tau.seed_thr;
  config.params.tau_iso_floor = tau.iso_floor;
  config.params.tau_iso_ratio = tau.iso_ratio;
  bench.load_shadow(config, apb_rows);
  const uint16_t base = static_cast<uint16_t>(DCT_REG_PARAM(bench.shadow_bank()));
  bench.read(static_cast<uint16_t>(base + DCT_PAR_TAU_SEED_THR));
  bench.read(static_cast<uint16_t>(base + DCT_PAR_TAU_ISO_FLOOR));
  bench.read(static_cast<uint16_t>(base + DCT_PAR_TAU_ISO_RATIO));
  bench.dump_config(config);
  int ahead = bench.core() == 16 ? 5 : 3;
  if (bench.commit(ahead) != DCT_RESULT_OK) return;
  if (DCT_CFG_STATUS_EPOCH(bench.status()) != epoch) bench.error("epoch after the commit");
}

// Places seeds and their towers at random until they fit
class Placer {
 public:
  Placer(int core, std::mt19937_64& rng) : core_(core), rng_(rng) {}
  // A core position at least the given distance from every placed seed in eta or in phi
  bool pick_seed(int& eta, int& phi, int eta_gap, int phi_gap) {
    for (int attempt = 0; attempt < 400; ++attempt) {
      eta = pick(rng_, 0, core_ - 1);
      phi = pick(rng_, 0, core_ - 1);
      if (fits(eta, phi, eta_gap, phi_gap)) {
        taken_.push_back({eta, phi});
        return true;
      }
    }
    return false;
  }
  bool fits(int eta, int phi, int eta_gap, int phi_gap) const {
    for (const auto& [e, p] : taken_) {
      if (std::abs(e - eta) < eta_gap && std::abs(p - phi) < phi_gap) return false;
    }
    return true;
  }
  void take(int eta, int phi) { taken_.push_back({eta, phi}); }

 private:
  int core_;
  std::mt19937_64& rng_;
  std::vector<std::pair<int, int>> taken_;
};

// Spreads a sum over towers at random, each at most its own limit
void spread(std::mt19937_64& rng, TowerGrid& grid, const std::vector<std::pair<int, int>>& towers,
            const std::vector<uint32_t>& limits, uint32_t sum) {
  std::vector<uint32_t> values(towers.size(), 0);
  uint64_t room = 0;
  for (uint32_t limit : limits) room += limit;
  if (sum > room) sum = static_cast<uint32_t>(room);
  uint32_t left = sum;
  // random shares first, then fill up in a random order
  for (size_t i = 0; i < towers.size() && left; ++i) {
    uint32_t share = std::min<uint32_t>(left, static_cast<uint32_t>(rng() % (limits[i] + 1)) / 2);
    values[i] = share;
    left -= share;
  }
  std::vector<size_t> order(towers.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = i;
  std::shuffle(order.begin(), order.end(), rng);
  for (size_t i : order) {
    uint32_t more = std::min(left, limits[i] - values[i]);
    values[i] += more;
    left -= more;
  }
  for (size_t i = 0; i < towers.size(); ++i)
    grid.raw(towers[i].first, towers[i].second) = values[i] ? raw_total(rng, values[i]) : 0;
}

// T1: equal-energy pairs at every offset of the footprint, and the review's split deposit
void test_tau_split(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  const TauParams params{10, 8, 0x20};
  const uint32_t epoch = 0x71;
  TauChecker checker(bench);

  // offsets inside the footprint give one seed, the ones outside it two
  struct Placement {
    int de, dp, kind;
  };
  std::vector<Placement> queue;
  std::vector<std::pair<int, int>> offsets;
  for (int dp = -2; dp <= 2; ++dp) {
    for (int de = -1; de <= 1; ++de) {
      if (de || dp) offsets.push_back({de, dp});
    }
  }
  offsets.insert(offsets.end(), {{0, 3}, {0, -3}, {2, 0}, {-2, 1}, {1, -3}});
  // kinds 0 to 3 set the parity of the first tower (2 x 2 block boundaries),
  // 4 to 7 put it on a core edge with its partner free to fall into the halo
  for (int kind = 0; kind < 8; ++kind) {
    for (const auto& [de, dp] : offsets) queue.push_back({de, dp, kind});
  }
  size_t next = 0;

  // The review's case at (5, P) and (5, P - 2), and the worked example of the
  // specification, moved down four rows at CORE 8 where row 8 is outside the core
  const int top = core == 16 ? 8 : 4;
  struct Review {
    uint32_t peak, lower, middle;
    uint32_t et;
    bool side;
  };
  const Review reviews[] = {{60, 40, 0, 100, false}, {60, 60, 0, 120, false}, {60, 40, 20, 120, false},
                            {60, 60, 20, 140, false}};
  const int kReviews = 4;
  const int kExamples = 2;
  int special = 0;
  bool active = false;

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    if (!active) return grid.raw_grid();
    Plan plan;
    plan.epoch = epoch;
    plan.params = params;
    if (special < kReviews) {
      const Review& review = reviews[special++];
      grid.raw(5, top) = raw_total(rng, review.peak);
      grid.raw(5, top - 2) = raw_total(rng, review.lower);
      if (review.middle) grid.raw(5, top - 1) = raw_total(rng, review.middle);
      plan.seeds = {{5, top}};
      TauRecord record{review.et, 5, top, true, review.side};
      plan.literal = {record.bits()};
    } else if (special < kReviews + kExamples) {
      bool moved = special++ == kReviews + 1;
      const int at = top;
      auto put = [&](int eta, int dphi, uint32_t total) { grid.raw(eta, at + dphi) = raw_total(rng, total); };
      put(5, 0, 60);
      put(4, 0, 10);
      put(6, 0, 12);
      put(5, 1, 20);
      put(5, -1, 8);
      put(4, 2, 3);
      put(5, 2, 15);
      put(5, -2, moved ? 40 : 6);
      put(8, 0, 5);
      put(5, 3, 4);
      plan.seeds = {{5, at}};
      TauRecord record = moved ? TauRecord{150, 5, at, true, false} : TauRecord{128, 5, at, true, true};
      plan.literal = {record.bits()};
      if (!moved && core == 16 && record.bits() != 0xE14080) bench.error("worked example record is not 0xE14080");
    } else {
      Placer placer(core, rng);
      std::vector<std::pair<int, int>> towers;
      int pairs = 0;
      while (next < queue.size() && pairs < kTopTaus) {
        const Placement& placement = queue[next];
        bool inside = in_footprint(placement.de, placement.dp);
        if (!inside && plan.seeds.size() + 2 > kTopTaus) break;
        bool placed = false;
        for (int attempt = 0; attempt < 400 && !placed; ++attempt) {
          int eta = pick(rng, 0, core - 1), phi = pick(rng, 0, core - 1);
          if (placement.kind < 4) {
            if ((eta & 1) != (placement.kind & 1) || (phi & 1) != (placement.kind >> 1)) continue;
          } else {
            int edge = placement.kind - 4;
            if (edge == 0) eta = 0;
            if (edge == 1) eta = core - 1;
            if (edge == 2) phi = 0;
            if (edge == 3) phi = core - 1;
          }
          int eta2 = eta + placement.de, phi2 = phi + placement.dp;
          if (!grid.inside(eta2, phi2)) continue;
          if (placement.kind < 4 && !grid.in_core(eta2, phi2)) continue;
          // every tower of another pair stays outside this pair's footprints
          bool clear = true;
          for (const auto& [e, p] : towers) {
            for (const auto& [e2, p2] : {std::pair<int, int>{eta, phi}, std::pair<int, int>{eta2, phi2}}) {
              if (in_footprint(e - e2, p - p2)) clear = false;
            }
          }
          if (!clear) continue;
          uint32_t total = static_cast<uint32_t>(pick(rng, 20, 2000));
          grid.raw(eta, phi) = raw_total(rng, total, static_cast<uint32_t>(rng() % 2));
          grid.raw(eta2, phi2) = raw_total(rng, total, static_cast<uint32_t>(rng() % 2));
          towers.push_back({eta, phi});
          towers.push_back({eta2, phi2});
          std::vector<std::pair<int, int>> seeds;
          if (!inside) seeds = {{eta, phi}, {eta2, phi2}};
          else if (strict_side(placement.de, placement.dp)) seeds = {{eta2, phi2}};
          else seeds = {{eta, phi}};
          for (const auto& seed : seeds) {
            if (grid.in_core(seed.first, seed.second)) plan.seeds.push_back(seed);
          }
          placed = true;
        }
        if (!placed) break;
        ++next;
        ++pairs;
      }
    }
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    return grid.raw_grid();
  });

  tau_bring_up(bench, checker);
  configure_tau(bench, unity_config(core), epoch, params);
  active = true;
  while (next < queue.size()) checker.run(8);
  active = false;
  checker.finish("top_tau_split", static_cast<int>(queue.size() / kTopTaus));
  if (next < queue.size()) bench.error("pair sweep did not finish");
}

// N == S at a seed, and N one above and one below S
void test_tau_strip_tie(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  const TauParams params{20, 30, 0x28};
  const uint32_t epoch = 0x72;
  TauChecker checker(bench);
  int clusters = 0;
  const int kClusters = crossings(bench, 72);
  bool active = false;

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    if (!active) return grid.raw_grid();
    Plan plan;
    plan.epoch = epoch;
    plan.params = params;
    Placer placer(core, rng);
    for (int n = 0; n < kTopTaus && clusters < kClusters; ++n) {
      int eta, phi;
      if (!placer.pick_seed(eta, phi, 5, 6)) break;
      int kind = clusters++ % 4;
      uint32_t peak = static_cast<uint32_t>(pick(rng, 300, 2046));
      grid.raw(eta, phi) = raw_total(rng, peak, static_cast<uint32_t>(rng() % 2));
      for (int dp = -1; dp <= 1; ++dp) {
        for (int de = -1; de <= 1; ++de) {
          if ((de || dp) && rng() % 2) grid.raw(eta + de, phi + dp) = raw_total(rng, static_cast<uint32_t>(rng() % (peak / 2)));
        }
      }
      // kind 0 ties at zero, 1 ties, 2 has N = S + 1 and 3 N = S - 1
      uint32_t room = 3 * (peak - 1) - 1;
      uint32_t south = kind == 0 ? 0 : static_cast<uint32_t>(pick(rng, 1, static_cast<int>(room)));
      uint32_t north = kind == 2 ? south + 1 : kind == 3 ? south - 1 : south;
      std::vector<uint32_t> limits(3, peak - 1);
      std::vector<std::pair<int, int>> strip_north, strip_south;
      for (int de = -1; de <= 1; ++de) {
        strip_north.push_back({eta + de, phi + 2});
        strip_south.push_back({eta + de, phi - 2});
      }
      spread(rng, grid, strip_north, limits, north);
      spread(rng, grid, strip_south, limits, south);
      plan.seeds.push_back({eta, phi});
    }
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    return grid.raw_grid();
  });

  tau_bring_up(bench, checker);
  configure_tau(bench, unity_config(core), epoch, params);
  active = true;
  while (clusters < kClusters) checker.run(8);
  active = false;
  checker.finish("top_tau_strip_tie", kClusters / kTopTaus);
}

// Seeds on every core edge and corner, with every halo tower nonzero
void test_tau_edges(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  const TauParams params{40, 8, 0x30};
  const uint32_t epoch = 0x73;
  TauChecker checker(bench);
  int placed = 0;
  const int kCrossings = crossings(bench, 40);
  bool active = false;

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    if (!active) return grid.raw_grid();
    Plan plan;
    plan.epoch = epoch;
    plan.params = params;
    int pattern = placed++;
    // halo towers up to a level that changes from crossing to crossing, core noise below the threshold
    uint32_t level = pattern % 3 == 0 ? 3 : pattern % 3 == 1 ? 60 : 900;
    for (int phi = -kHalo; phi < core + kHalo; ++phi) {
      for (int eta = -kHalo; eta < core + kHalo; ++eta) {
        if (grid.in_core(eta, phi)) {
          if (rng() % 3 == 0) grid.raw(eta, phi) = raw_total(rng, static_cast<uint32_t>(rng() % params.seed_thr));
        } else {
          grid.raw(eta, phi) = raw_total(rng, 1 + static_cast<uint32_t>(rng() % level), static_cast<uint32_t>(rng() % 4));
        }
      }
    }
    std::vector<std::pair<int, int>> seeds;
    if (pattern % 2 == 0) {
      seeds = {{0, 0}, {core - 1, 0}, {0, core - 1}, {core - 1, core - 1}};
    } else {
      // one seed per edge, 0 to 3 towers in from it
      int depth = (pattern / 2) % 4;
      Placer placer(core, rng);
      for (int edge = 0; edge < 4; ++edge) {
        for (int attempt = 0; attempt < 200; ++attempt) {
          int along = pick(rng, 0, core - 1);
          int eta = edge == 0 ? depth : edge == 1 ? core - 1 - depth : along;
          int phi = edge == 2 ? depth : edge == 3 ? core - 1 - depth : along;
          if (placer.fits(eta, phi, 3, 5)) {
            placer.take(eta, phi);
            seeds.push_back({eta, phi});
            break;
          }
        }
      }
    }
    for (const auto& [eta, phi] : seeds) {
      // every tower of the footprint stays below the seed
      uint32_t peak = static_cast<uint32_t>(pick(rng, static_cast<int>(level) + 1, 2046));
      peak = std::max<uint32_t>(peak, params.seed_thr + 1);
      for (int dp = -2; dp <= 2; ++dp) {
        for (int de = -1; de <= 1; ++de) {
          if (grid.total(eta + de, phi + dp) >= peak) grid.raw(eta + de, phi + dp) = raw_total(rng, peak - 1);
        }
      }
      grid.raw(eta, phi) = raw_total(rng, peak, static_cast<uint32_t>(rng() % 2));
      plan.seeds.push_back({eta, phi});
    }
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    return grid.raw_grid();
  });

  tau_bring_up(bench, checker);
  configure_tau(bench, unity_config(core), epoch, params);
  active = true;
  while (placed < kCrossings) checker.run(8);
  active = false;
  checker.finish("top_tau_edges", kCrossings - 8);
}

// Saturated towers everywhere, and single deposits whose C passes the 14-bit ET
void test_tau_saturated(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  const TauParams params{8, 8, 0x20};
  const uint32_t epoch = 0x74;
  TauChecker checker(bench);
  int made = 0;
  const int kCrossings = crossings(bench, 48);
  bool active = false;
  bool unity = true;
  const uint32_t targets[] = {16382, 16383, 16384, 24541};

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    if (!active) return saturated_grid(core, rng);
    Plan plan;
    plan.epoch = epoch + (unity ? 0 : 1);
    plan.params = params;
    plan.unity = unity;
    int kind = made++ % 3;
    if (!unity) {
      // saturating tables: every tower of a busy crossing calibrates to 1023 in both layers
      plan.seeds_known = false;
      grid = TowerGrid(core, kind == 0 ? saturated_grid(core, rng) : occupancy_grid(core, rng, 0.2 + 0.4 * kind));
    } else if (kind == 0) {
      // every tower at 2046 has an equal tower above it, so nothing seeds
      grid = TowerGrid(core, saturated_grid(core, rng));
    } else if (kind == 1) {
      // a plateau at 2045 with a few seeds at 2046
      for (int phi = -kHalo; phi < core + kHalo; ++phi) {
        for (int eta = -kHalo; eta < core + kHalo; ++eta)
          grid.raw(eta, phi) = tower(1023, 1022, static_cast<uint32_t>(rng() % 4));
      }
      Placer placer(core, rng);
      for (int n = 0; n < kTopTaus; ++n) {
        int eta, phi;
        if (!placer.pick_seed(eta, phi, 2, 3)) break;
        grid.raw(eta, phi) = tower(1023, 1023, static_cast<uint32_t>(rng() % 2));
        plan.seeds.push_back({eta, phi});
      }
    } else {
      // isolated deposits with C just below, at and above 16383, and the largest C
      Placer placer(core, rng);
      for (int n = 0; n < kTopTaus; ++n) {
        uint32_t target = targets[(n + made / 3) % kTopTaus];
        int eta, phi;
        if (!placer.pick_seed(eta, phi, 5, 6)) break;
        grid.raw(eta, phi) = tower(1023, 1023, static_cast<uint32_t>(rng() % 2));
        std::vector<std::pair<int, int>> towers;
        for (int dp = -1; dp <= 2; ++dp) {
          for (int de = -1; de <= 1; ++de) {
            if (de || dp) towers.push_back({eta + de, phi + dp});
          }
        }
        spread(rng, grid, towers, std::vector<uint32_t>(towers.size(), kTowerLimit - 1), target - kTowerLimit);
        plan.seeds.push_back({eta, phi});
        TauRecord record{std::min(target, kEtLimit), eta, phi, true, true};
        plan.literal.push_back(record.bits());
      }
    }
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    return grid.raw_grid();
  });

  tau_bring_up(bench, checker);
  configure_tau(bench, unity_config(core), epoch, params);
  active = true;
  while (made < kCrossings) checker.run(8);

  // highest gain and no pedestal saturate every tower with an input of 257 or more
  Config config = unity_config(core);
  for (auto& row : config.cal) {
    for (int j = 0; j < 4; ++j) {
      for (int layer = 0; layer < 2; ++layer) {
        set_bits(row, 54 * j + 27 * layer, 8, 0);
        set_bits(row, 54 * j + 27 * layer + 8, 9, 511);
        set_bits(row, 54 * j + 27 * layer + 17, 10, 0);
      }
    }
  }
  active = false;
  configure_tau(bench, config, epoch + 1, TauParams{0, 0, 0xFF});
  unity = false;
  active = true;
  made = 0;
  while (made < kCrossings / 2) checker.run(8);
  active = false;
  checker.finish("top_tau_saturated", kCrossings);
}

// A bad lane, a masked lane and an uncorrectable CAL row under tau windows
void test_tau_errors(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  const int lanes = bench.lanes().lanes();
  const int patches = (core + 2 * kHalo) / 4;
  const TauParams params{60, 40, 0x20};
  uint32_t epoch = 0x75;
  TauChecker checker(bench);
  bool active = false;
  // a seed kept in place while a CAL row under its window is bad
  int fixed_eta = -1, fixed_phi = -1, ue_eta = -1000, ue_phi = -1000;
  // bad-frame injections: the crossing and the tower of the window that the lane holds
  bool inject = false;
  int injected = 0;

  auto lane_of = [&](int eta, int phi) { return ((phi + kHalo) / 4) * patches + (eta + kHalo) / 4; };
  auto window_tower = [&](int eta, int phi, int& e, int& p) {
    switch (rng() % 3) {
      case 0: e = eta, p = phi; break;  // the seed
      case 1: e = eta + pick(rng, -1, 1), p = phi + pick(rng, -2, 2); break;  // the cluster footprint
      default: e = eta + (rng() % 2 ? 3 : -3), p = phi + pick(rng, -3, 3); break;  // the isolation ring
    }
  };

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    for (int phi = -kHalo; phi < core + kHalo; ++phi) {
      for (int eta = -kHalo; eta < core + kHalo; ++eta) {
        if (rng() % 5 < 3) grid.raw(eta, phi) = raw_total(rng, static_cast<uint32_t>(rng() % params.seed_thr));
      }
    }
    if (!active) return grid.raw_grid();
    Plan plan;
    plan.epoch = epoch;
    plan.params = params;
    Placer placer(core, rng);
    std::vector<std::pair<int, int>> seeds;
    if (fixed_eta >= 0) {
      placer.take(fixed_eta, fixed_phi);
      seeds.push_back({fixed_eta, fixed_phi});
      plan.ue_eta = ue_eta;
      plan.ue_phi = ue_phi;
    }
    while (seeds.size() < 3) {
      int eta, phi;
      if (!placer.pick_seed(eta, phi, 3, 5)) break;
      seeds.push_back({eta, phi});
    }
    for (const auto& [eta, phi] : seeds) {
      grid.raw(eta, phi) = raw_total(rng, static_cast<uint32_t>(pick(rng, 600, 2046)));
      plan.seeds.push_back({eta, phi});
    }
    // every other crossing, one lane under a window sends a bad frame
    if (inject && crossing % 2 == 0 && !seeds.empty()) {
      const auto& [eta, phi] = seeds[rng() % seeds.size()];
      int e, p;
      window_tower(eta, phi, e, p);
      int lane = lane_of(e, p);
      if (lane > 0 && lane < lanes) {
        bench.lanes().inject(lane, crossing, rng() % 3 ? LaneError::kCrc : LaneError::kValidDrop);
        ++injected;
      }
    }
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    return grid.raw_grid();
  });

  tau_bring_up(bench, checker);
  configure_tau(bench, unity_config(core), epoch, params);
  active = true;

  // bad frames
  inject = true;
  checker.run(crossings(bench, 24));
  inject = false;
  if (injected < 6) bench.error("only " + std::to_string(injected) + " bad frames under tau windows");

  // a masked lane under a seed that stays in place
  fixed_eta = pick(rng, 1, core - 2);
  fixed_phi = pick(rng, 1, core - 2);
  checker.run(2);
  uint64_t mask = uint64_t{1} << lane_of(fixed_eta + pick(rng, -1, 1), fixed_phi + pick(rng, -2, 2));
  if (mask & 1u) mask = uint64_t{1} << lane_of(fixed_eta, fixed_phi + 3);
  bench.write(DCT_REG_LANE_MASK_LO, static_cast<uint32_t>(mask));
  bench.write(DCT_REG_LANE_MASK_HI, static_cast<uint32_t>(mask >> 32));
  checker.run(10);
  bench.write(DCT_REG_LANE_MASK_LO, 0);
  bench.write(DCT_REG_LANE_MASK_HI, 0);
  checker.run(4);

  // an uncorrectable CAL row under the seed, the cluster or the ring of the fixed seed
  for (int round = 0; round < 3; ++round) {
    fixed_eta = pick(rng, 0, core - 1);
    fixed_phi = pick(rng, 0, core - 1);
    int e = fixed_eta, p = fixed_phi;
    if (round == 1) e += pick(rng, -1, 1), p += rng() % 2 ? 2 : -2;
    if (round == 2) e += rng() % 2 ? 3 : -3, p += pick(rng, -3, 3);
    ue_eta = e;
    ue_phi = p;
    checker.run(2);
    int row, slot;
    cal_location(core, p + kHalo, e + kHalo, row, slot);
    int sram, index;
    bench.model().table_location(0, bench.model().active_bank(), row, sram, index);
    bench.clear_seen();
    make_uncorrectable(bench, sram, index);
    checker.run(20);
    if (bench.seen_mem_ue() < 8) bench.error("MEM_UE missing from frames that read the uncorrectable CAL row");
    // the bad row stays in the old bank, which the next configuration rewrites through the backdoor
    active = false;
    fixed_eta = -1;
    ue_eta = ue_phi = -1000;
    configure_tau(bench, unity_config(core), ++epoch, params, 0);
    active = true;
    checker.run(4);
  }
  active = false;
  checker.finish("top_tau_errors", 60);
}

// Isolation right at TAU_ISO_FLOOR and at the ratio, equal and one LSB past
void test_tau_iso_boundary(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  TauChecker checker(bench);

  struct Case {
    uint32_t cluster;
    uint32_t isolation;
    bool iso;
  };
  struct Set {
    TauParams params;
    bool corners;  // the window partly in the halo, for the largest isolation sums
    std::vector<Case> cases;
  };
  const std::vector<Set> sets = {
      // the floor alone, then the ratio above the floor (1000 * 32 = 250 * 128, 2000 * 32 = 500 * 128)
      {{100, 300, 0x20}, false,
       {{1000, 300, true}, {1000, 301, false}, {2000, 500, true}, {2000, 501, false}, {1999, 500, false},
        {2001, 500, true}, {1000, 250, true}, {1000, 0, true}}},
      // the ratio at its largest, 1024 * 255 = 2040 * 128
      {{100, 0, 0xFF}, false, {{1024, 2040, true}, {1024, 2041, false}, {1023, 2040, false}, {1025, 2040, true}}},
      // no ratio and no floor, only I = 0 is isolated
      {{8, 0, 0}, false, {{500, 0, true}, {500, 1, false}, {2046, 0, true}, {9, 1, false}}},
      // the widest floor, I of 65535 and 65536 from towers in the halo and below the threshold
      {{2046, 0xFFFF, 0}, true, {{2046, 65535, true}, {2046, 65536, false}, {2046, 65535, true}, {2046, 65536, false}}},
  };

  const Set* current = nullptr;
  uint32_t epoch = 0x80;
  size_t next_case = 0;
  int rounds = 0;

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    if (!current) return grid.raw_grid();
    Plan plan;
    plan.epoch = epoch;
    plan.params = current->params;
    const uint32_t threshold = current->params.seed_thr;
    Placer placer(core, rng);
    for (int n = 0; n < kTopTaus; ++n) {
      const Case& item = current->cases[next_case % current->cases.size()];
      int eta, phi;
      if (current->corners) {
        eta = n & 1 ? core - 1 : 0;
        phi = n & 2 ? core - 1 : 0;
        placer.take(eta, phi);
      } else if (!placer.pick_seed(eta, phi, 7, 7)) {
        break;
      }
      ++next_case;
      // C from the seed, its 3 x 3 and the N strip, S empty so that N wins
      int lowest = static_cast<int>(std::max(threshold, item.cluster / 3 + 1));
      uint32_t peak = static_cast<uint32_t>(pick(rng, std::min(lowest, static_cast<int>(item.cluster)),
                                                 static_cast<int>(item.cluster)));
      grid.raw(eta, phi) = raw_total(rng, peak);
      std::vector<std::pair<int, int>> cluster;
      for (int dp = -1; dp <= 2; ++dp) {
        for (int de = -1; de <= 1; ++de) {
          if (de || dp) cluster.push_back({eta + de, phi + dp});
        }
      }
      spread(rng, grid, cluster, std::vector<uint32_t>(cluster.size(), peak - 1), item.cluster - peak);
      // I from the towers of the window outside the footprint, none of which can seed
      std::vector<std::pair<int, int>> ring;
      std::vector<uint32_t> limits;
      for (int dp = -3; dp <= 3; ++dp) {
        for (int de = -3; de <= 3; ++de) {
          if (in_footprint(de, dp)) continue;
          ring.push_back({eta + de, phi + dp});
          limits.push_back(grid.in_core(eta + de, phi + dp) ? threshold - 1 : kTowerLimit);
        }
      }
      spread(rng, grid, ring, limits, item.isolation);
      plan.seeds.push_back({eta, phi});
      TauRecord record{std::min(item.cluster, kEtLimit), eta, phi, item.iso, true};
      plan.literal.push_back(record.bits());
    }
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    return grid.raw_grid();
  });

  tau_bring_up(bench, checker);
  for (const Set& set : sets) {
    current = nullptr;
    configure_tau(bench, unity_config(core), ++epoch, set.params);
    next_case = 0;
    current = &set;
    // every case twice, one to four of them a crossing
    while (next_case < 2 * set.cases.size()) checker.run(2);
    ++rounds;
  }
  current = nullptr;
  checker.finish("top_tau_iso_boundary", rounds * 4);
}

// More than four taus with equal ET (slot order), and mixed ETs
void test_tau_order(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  const TauParams params{8, 8, 0x20};
  const uint32_t epoch = 0x76;
  TauChecker checker(bench);
  int made = 0;
  const int kCrossings = crossings(bench, 40);
  bool active = false;

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    if (!active) return grid.raw_grid();
    Plan plan;
    plan.epoch = epoch;
    plan.params = params;
    int kind = made++ % 4;
    // single towers 2 apart in eta and 3 in phi, outside each other's footprints
    int eta0 = pick(rng, 0, 1), phi0 = pick(rng, 0, 2);
    std::vector<std::pair<int, int>> lattice;
    for (int phi = phi0; phi < core; phi += 3) {
      for (int eta = eta0; eta < core; eta += 2) lattice.push_back({eta, phi});
    }
    std::shuffle(lattice.begin(), lattice.end(), rng);
    size_t count = kind == 3 ? static_cast<size_t>(pick(rng, 0, 6)) : lattice.size();
    uint32_t level = static_cast<uint32_t>(pick(rng, 20, 1500));
    for (size_t i = 0; i < count && i < lattice.size(); ++i) {
      const auto& [eta, phi] = lattice[i];
      uint32_t total = level;
      if (kind == 1) total = level + 100 * static_cast<uint32_t>(rng() % 3);  // a few ET levels, ties among them
      if (kind == 2) total = static_cast<uint32_t>(pick(rng, 8, 2046));
      grid.raw(eta, phi) = raw_total(rng, total, static_cast<uint32_t>(rng() % 2));
      plan.seeds.push_back({eta, phi});
    }
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    return grid.raw_grid();
  });

  tau_bring_up(bench, checker);
  configure_tau(bench, unity_config(core), epoch, params);
  active = true;
  while (made < kCrossings) checker.run(8);
  active = false;
  checker.finish("top_tau_order", kCrossings - 8);
}

// T2: towers only in the last core rows of one crossing and the first of the next, back to back
void test_tau_back_to_back(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  const TauParams params{8, 16, 0x30};
  const uint32_t epoch = 0x77;
  TauChecker checker(bench);
  int made = 0;
  const int kCrossings = crossings(bench, 120);
  bool active = false;
  // core rows 12 to 15 and 1 to 5 at CORE 16, the last 4 and the first 5 at CORE 8
  const int late_first = core - 4, late_last = core - 1;
  const int early_first = core == 16 ? 1 : 0, early_last = core == 16 ? 5 : 4;

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    bool late = crossing % 2 == 0;
    int first = late ? late_first : early_first, last = late ? late_last : early_last;
    double occupancy = 0.1 + 0.6 * static_cast<double>(rng() % 100) / 100.0;
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    for (int phi = first; phi <= last; ++phi) {
      for (int eta = 0; eta < core; ++eta) {
        if (uniform(rng) < occupancy) grid.raw(eta, phi) = raw_total(rng, static_cast<uint32_t>(rng() % 200), static_cast<uint32_t>(rng() % 4));
      }
    }
    // a few tau-like deposits: a peak with a share spread in phi
    for (int n = 0; n < 4; ++n) {
      int eta = pick(rng, 0, core - 1), phi = pick(rng, first, last);
      uint32_t peak = static_cast<uint32_t>(pick(rng, 200, 2000));
      grid.raw(eta, phi) = raw_total(rng, peak, static_cast<uint32_t>(rng() % 2));
      int other = phi + (rng() % 2 ? 1 : -1) * pick(rng, 1, 2);
      if (other >= first && other <= last) grid.raw(eta, other) = raw_total(rng, peak / pick(rng, 2, 4));
    }
    if (!active) return grid.raw_grid();
    Plan plan;
    plan.epoch = epoch;
    plan.params = params;
    plan.seeds_known = false;
    plan.first_row = first;
    plan.last_row = last;
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    ++made;
    return grid.raw_grid();
  });

  int with_taus = 0;
  checker.extra = [&](uint64_t, const Plan&, const dct::FrameWords& frame) { with_taus += (frame.lane0[7] & 0xFFFFFF) != 0; };
  tau_bring_up(bench, checker);
  configure_tau(bench, unity_config(core), epoch, params);
  active = true;
  while (made < kCrossings) checker.run(8);
  active = false;
  checker.finish("top_tau_back_to_back", kCrossings - 8);
  if (bench.tau() && with_taus < checker.checked() / 2)
    bench.error("only " + std::to_string(with_taus) + " of " + std::to_string(checker.checked()) +
                " crossings gave a tau");
}

// Tau-like deposits in every crossing, run on the lite build and on the build without the tau finder.
// Two commits change the tau words, so the checksum covers all 12 parameter words in either build.
void test_tau_build(Bench& bench) {
  auto& rng = bench.rng();
  const int core = bench.core();
  TauParams params{12, 20, 0x30};
  uint32_t epoch = 0x78;
  TauChecker checker(bench);
  bool active = false;

  bench.lanes().set_generator([&](uint64_t crossing) {
    TowerGrid grid(core);
    if (!active) return grid.raw_grid();
    Plan plan;
    plan.epoch = epoch;
    plan.params = params;
    Placer placer(core, rng);
    int count = pick(rng, 1, kTopTaus);
    for (int n = 0; n < count; ++n) {
      int eta, phi;
      if (!placer.pick_seed(eta, phi, 3, 5)) break;
      uint32_t peak = static_cast<uint32_t>(pick(rng, 40, 2046));
      grid.raw(eta, phi) = raw_total(rng, peak, static_cast<uint32_t>(rng() % 2));
      for (int dp = -2; dp <= 2; ++dp) {
        for (int de = -1; de <= 1; ++de) {
          if ((de || dp) && rng() % 3 == 0) grid.raw(eta + de, phi + dp) = raw_total(rng, static_cast<uint32_t>(rng() % (peak / 2)));
        }
      }
      plan.seeds.push_back({eta, phi});
    }
    plan.raw = grid.raw_grid();
    checker.plan(crossing, std::move(plan));
    return grid.raw_grid();
  });

  tau_bring_up(bench, checker);
  uint32_t caps = bench.read(DCT_REG_CAPS);
  if (((caps & DCT_CAPS_EGM) != 0) != (TB_EGM_EN != 0)) bench.error("CAPS.EGM does not match the build");
  if (((caps & DCT_CAPS_SPY) != 0) != (TB_SPY_EN != 0)) bench.error("CAPS.SPY does not match the build");
  configure_tau(bench, unity_config(core), epoch, params);
  active = true;
  checker.run(crossings(bench, 30));
  active = false;
  params = TauParams{30, 100, 0x10};
  configure_tau(bench, unity_config(core), ++epoch, params);
  active = true;
  checker.run(crossings(bench, 30));
  active = false;
  checker.finish(bench.options().test, 2 * crossings(bench, 30) - 8);
}

TestRegistration split("top_tau_split", test_tau_split);
TestRegistration strip_tie("top_tau_strip_tie", test_tau_strip_tie);
TestRegistration edges("top_tau_edges", test_tau_edges);
TestRegistration saturated("top_tau_saturated", test_tau_saturated);
TestRegistration errors("top_tau_errors", test_tau_errors);
TestRegistration iso_boundary("top_tau_iso_boundary", test_tau_iso_boundary);
TestRegistration order("top_tau_order", test_tau_order);
TestRegistration back_to_back("top_tau_back_to_back", test_tau_back_to_back);
TestRegistration lite("top_tau_lite", test_tau_build);
TestRegistration notau("top_tau_notau", test_tau_build);

}  // namespace

}  // namespace tb
