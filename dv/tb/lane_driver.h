// Deserializer model for the link lanes
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <vector>

#include "dct_model.h"

namespace tb {

enum class LaneError {
  kNone,
  kCrc,
  kMarker,
  kBcn,
  kBc0Missing,
  kBc0Wrong,
  kLaneId,
  kValidDrop,
  kGarbage,
};

uint16_t crc16_words(const uint64_t* words, int count);

// Nine words of one lane frame, towers[t] is the 22-bit raw tower t
std::array<uint64_t, dct::kFrameWords> build_lane_frame(int lane, uint32_t bcn, bool bc0,
                                                        const uint32_t towers[16]);

class LaneDriver {
 public:
  using Grid = std::vector<uint32_t>;  // GRID*GRID raw towers, index phi*GRID + eta
  using Generator = std::function<Grid(uint64_t crossing)>;

  LaneDriver(int core);

  void start(uint64_t cycle, uint32_t orbit_len);
  void stop() { running_ = false; }
  bool running() const { return running_; }
  void set_generator(Generator generator) { generator_ = std::move(generator); }

  void set_skew(int lane, int skew) { skew_[lane] = skew; }
  // lane ID in the header, the lane itself unless set (a halo lane sent by a neighbour)
  void set_lane_id(int lane, int id) {
    lane_id_[lane] = id;
    frames_.clear();
  }
  int lane_id(int lane) const { return lane_id_[lane]; }
  int skew(int lane) const { return skew_[lane]; }
  // A lane sends nothing before its first crossing, and nothing from its last on
  void set_window(int lane, uint64_t first, uint64_t last) {
    first_[lane] = first;
    last_[lane] = last;
  }
  void inject(int lane, uint64_t crossing, LaneError error) {
    errors_[{lane, crossing}] = error;
    frames_.erase(crossing);
  }
  // From this crossing on the lane runs at a new skew. Only growth is allowed, the
  // gap shows as valid low.
  void slip(int lane, uint64_t crossing, int skew) { slips_[lane][crossing] = skew; }

  dct::LaneInputs drive(uint64_t cycle);

  int grid() const { return grid_; }
  int lanes() const { return lanes_; }
  // length of the latest orbit change, or the starting length
  uint32_t orbit_len() const { return changes_.empty() ? orbit_len_ : changes_.back().length; }
  uint64_t base() const { return base_; }
  uint32_t bcn(uint64_t crossing) const;
  // From this crossing on the lanes count to a new orbit length, as the
  // block does after an ORBIT_LEN write. A change replaces every later one.
  void change_orbit(uint64_t crossing, uint32_t orbit_len);
  uint32_t orbit_len_at(uint64_t crossing) const;
  int skew_at(int lane, uint64_t crossing) const;
  const Grid* grid_of(uint64_t crossing) const;
  // Crossing whose word 0 leaves a lane of this skew in this cycle, or -1
  int64_t crossing_at(uint64_t cycle, int skew) const;
  void forget_before(uint64_t crossing);

 private:
  int grid_;
  int lanes_;
  bool running_ = false;
  uint64_t base_ = 0;
  uint32_t orbit_len_ = 16;
  struct OrbitChange {
    uint64_t crossing;
    uint32_t bcn;  // BCN of that crossing
    uint32_t length;
  };
  std::vector<OrbitChange> changes_;
  Generator generator_;
  std::vector<int> skew_;
  std::vector<int> lane_id_;
  std::vector<uint64_t> first_, last_;
  std::map<std::pair<int, uint64_t>, LaneError> errors_;
  std::vector<std::map<uint64_t, int>> slips_;
  std::map<uint64_t, Grid> grids_;

  // frames of every lane, built once per crossing
  struct LaneFrame {
    std::array<uint64_t, dct::kFrameWords> words{};
    bool present = true;
    int invalid_word = -1;
  };
  std::map<uint64_t, std::vector<LaneFrame>> frames_;
  const std::vector<LaneFrame>& frames_of(uint64_t crossing);
};

}  // namespace tb
