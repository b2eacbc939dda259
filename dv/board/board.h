// Board of six CORE 8 chips, three in a phi ring by two in eta, on one tower map
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "bench.h"

namespace board {

constexpr int kCore = 8;
constexpr int kGrid = kCore + 8;
constexpr int kLanes = kGrid * kGrid / 16;
constexpr int kPatches = kGrid / 4;
constexpr int kSide = kCore / 4;  // exchange outputs per side
constexpr int kHxLanes = 4 * kSide + 4;
constexpr int kEtaChips = 2;
constexpr int kPhiChips = 3;
constexpr int kChips = kEtaChips * kPhiChips;
constexpr int kMapEta = kEtaChips * kCore;
constexpr int kMapPhi = kPhiChips * kCore;
constexpr int kHopHistory = 64;

// Geometry, written from the interface specification: directions in the bit
// order of HX_CTRL, each naming the side where the neighbour sits
enum Direction { kEtaPlus, kEtaMinus, kPhiPlus, kPhiMinus, kEtaPlusPhiPlus, kEtaMinusPhiPlus,
                 kEtaPlusPhiMinus, kEtaMinusPhiMinus };
int chip_eta(int chip);
int chip_phi(int chip);
bool core_lane(int lane);
// side of the grid where a halo lane lies, -1 for a core lane
int lane_direction(int lane);
int opposite(int direction);
// chip on that side, -1 beyond the detector's eta edge
int neighbour(int chip, int direction);
// exchange output of the neighbour that feeds a halo lane
int source_output(int lane);
// core lane of the neighbour forwarded on that output, which is the lane ID it carries
int source_lane(int lane);
// lanes beyond the detector's eta edge, and the directions that receive
uint64_t edge_lanes(int chip);
uint32_t receive_directions(int chip);

// One tower map of 16 eta by 24 phi core towers per crossing, the same for a
// given seed and crossing in every run
class TowerMap {
 public:
  explicit TowerMap(uint64_t seed) : seed_(seed) {}
  const std::vector<uint32_t>& crossing(uint64_t k);
  // grid of a chip, index phi * GRID + eta, zero beyond the eta edge
  tb::LaneDriver::Grid cut(int chip, uint64_t k);
  void forget_before(uint64_t k);
  uint64_t saturated() const { return saturated_; }

 private:
  uint64_t seed_;
  std::map<uint64_t, std::vector<uint32_t>> maps_;
  uint64_t saturated_ = 0;
};

enum class Mode { kDuplicated, kExchange };

// Frames of every chip by crossing of the map
using FrameLog = std::array<std::map<uint64_t, dct::FrameWords>, kChips>;

class BoardHardware;

class Board {
 public:
  Board(const tb::Options& options, int argc, char** argv, Mode mode);
  ~Board();

  tb::Bench& chip(int c) { return *benches_[c]; }
  Mode mode() const { return mode_; }
  TowerMap& map() { return map_; }
  void step();
  void run(uint64_t cycles);
  void run_crossings(uint64_t crossings) { run(9 * crossings); }
  uint64_t cycle() const { return benches_[0]->cycle(); }
  void error(const std::string& message);
  void note(const std::string& message);

  // links, exchange mode: hop of HX_CTRL and each halo lane's own hop
  void set_hop(int hop);
  int hop() const { return hop_; }
  void set_link_hop(int chip, int lane, int hop) { link_hop_[chip][lane] = hop; }
  int link_hop(int chip, int lane) const { return link_hop_[chip][lane]; }
  // flip bits of the word that a halo lane receives in a cycle
  void corrupt(int chip, int lane, uint64_t cycle, uint64_t mask) { corruptions_[{chip, lane, cycle}] = mask; }

  // Detector skew of each core lane of the map, in chip and lane of the chip
  // that receives it, before the bring-up
  void set_skew(int chip, int lane, int skew) { skew_[chip][lane] = skew; }
  // Reset every chip, set the orbit, masks and HX_CTRL, start the detector and
  // wait for every chip to lock. A held chip stays in reset, and a chip with
  // extra masked lanes or FORCE_LOCK gets them before its lock.
  void bring_up(uint32_t orbit_len);
  void hold(int chip) { held_.insert(chip); }
  void mask_extra(int chip, uint64_t lanes) { extra_mask_[chip] = lanes; }
  void force_lock(int chip) { force_[chip] = true; }
  // release a held or reset chip and set it up again, without waiting for its lock
  void release(int chip);
  uint64_t mask(int chip) const { return edge_lanes(chip) | extra_mask_[chip]; }
  // cycle in which word 0 of crossing k reaches a lane of a chip at its ports
  uint64_t arrival(int chip, int lane, uint64_t k) const;
  // HX_CTRL value of a chip in this mode
  uint32_t hx_ctrl(int chip) const;
  void write_exchange(int chip, uint32_t value);
  // A write with its access cycle in phase 4 of the chip, away from the phase 8
  // in which LANE_MASK and RX_EN are taken for a crossing, returning that cycle
  uint64_t write_mid_crossing(int chip, uint16_t addr, uint32_t value);
  // Random tables on every chip, committed together at the orbit of a crossing
  // with BCN 0 (by default the first one 28 crossings on), which it returns
  uint64_t configure(uint64_t target = 0);
  // the chips that a configure() or the end of the test leave out
  bool held(int chip) const { return held_.count(chip) != 0; }
  uint64_t crossing_now() const { return benches_[0]->current_crossing(); }

  // Frames of these crossings of a chip are left out of the map expectation,
  // for a fault that the test puts on them
  void disturb(int chip, uint64_t first, uint64_t last) { disturbed_[chip].push_back({first, last}); }
  void undisturb(int chip) { disturbed_[chip].clear(); }
  // frames of a run of the same map to compare with, by crossing
  void compare_with(const FrameLog* reference) { reference_ = reference; }
  const FrameLog& frames() const { return frames_; }
  uint64_t map_checked() const { return map_checked_; }

  // every chip's result and the board's own checks
  int finish(const std::string& test);

 private:
  void record_exchange();
  dct::LaneInputs lane_inputs(int chip, uint64_t cycle);
  void check_new_frames(int chip);
  int64_t crossing_of_frame(int chip, uint64_t start) const;
  bool is_disturbed(int chip, uint64_t k) const;

  tb::Options options_;
  Mode mode_;
  TowerMap map_;
  std::unique_ptr<BoardHardware> hardware_;
  std::vector<std::unique_ptr<tb::Bench>> benches_;
  int errors_ = 0;
  int hop_ = 0;
  std::array<std::array<int, kLanes>, kChips> link_hop_{};
  std::array<std::array<int, kLanes>, kChips> skew_{};
  std::map<std::tuple<int, int, uint64_t>, uint64_t> corruptions_;
  // exchange outputs by cycle
  struct Exchange {
    uint64_t cycle = UINT64_MAX;
    uint32_t valid = 0;
    std::array<uint64_t, kHxLanes> data{};
  };
  std::array<std::array<Exchange, kHopHistory>, kChips> history_{};
  std::array<uint64_t, kChips> last_frame_{};
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, kChips> disturbed_;
  const FrameLog* reference_ = nullptr;
  FrameLog frames_;
  uint64_t map_checked_ = 0;
  uint64_t map_skipped_ = 0;
  uint64_t reference_checked_ = 0;
  bool configured_ = false;
  std::set<int> held_;
  std::array<uint64_t, kChips> extra_mask_{};
  std::array<bool, kChips> force_{};
  uint32_t orbit_len_ = 16;
};

// lane-bad map of an output frame
inline uint64_t lane_bad(const dct::FrameWords& frame) { return frame.lane1[1] & 0xFFFFFFFFFull; }

// Tests name themselves in a registry, and main runs the one asked for
using BoardTest = std::function<int(const tb::Options&, int argc, char** argv)>;
std::map<std::string, BoardTest>& board_tests();
struct BoardRegistration {
  BoardRegistration(const std::string& name, BoardTest body) { board_tests()[name] = std::move(body); }
};

}  // namespace board
