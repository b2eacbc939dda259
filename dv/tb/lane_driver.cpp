// Deserializer model for the link lanes

#include "lane_driver.h"

namespace tb {

namespace {

// A halo lane sent through a neighbour at a large HOP runs up to about 40 cycles late
constexpr int64_t kOldestCrossing = 6;

}  // namespace

uint16_t crc16_words(const uint64_t* words, int count) {
  static const auto table = [] {
    std::array<uint16_t, 256> entries{};
    for (int byte = 0; byte < 256; ++byte) {
      uint16_t crc = static_cast<uint16_t>(byte << 8);
      for (int b = 0; b < 8; ++b) crc = (crc & 0x8000) ? static_cast<uint16_t>((crc << 1) ^ 0x1021) : static_cast<uint16_t>(crc << 1);
      entries[byte] = crc;
    }
    return entries;
  }();
  uint16_t crc = 0xFFFF;
  for (int w = 0; w < count; ++w) {
    for (int byte = 7; byte >= 0; --byte) {
      uint8_t value = static_cast<uint8_t>(words[w] >> (8 * byte));
      crc = static_cast<uint16_t>((crc << 8) ^ table[((crc >> 8) ^ value) & 0xFF]);
    }
  }
  return crc;
}

std::array<uint64_t, dct::kFrameWords> build_lane_frame(int lane, uint32_t bcn, bool bc0,
                                                        const uint32_t towers[16]) {
  std::array<uint64_t, dct::kFrameWords> words{};
  words[0] = (uint64_t{0xBC} << 56) | (uint64_t{bc0} << 55) | (uint64_t{bcn & 0xFFFu} << 40) |
             (uint64_t(lane & 0xFF) << 32);
  for (int t = 0; t < 16; ++t) {
    uint64_t tower = towers[t] & 0x3FFFFFu;
    for (int b = 0; b < 22; ++b) {
      int bit = 22 * t + b;
      if ((tower >> b) & 1u) words[1 + bit / 64] |= uint64_t{1} << (bit % 64);
    }
  }
  words[8] = crc16_words(words.data(), 8);
  return words;
}

LaneDriver::LaneDriver(int core)
    : grid_(core + 8),
      lanes_((core + 8) * (core + 8) / 16),
      skew_(lanes_, 0),
      lane_id_(lanes_, 0),
      first_(lanes_, 0),
      last_(lanes_, UINT64_MAX),
      slips_(lanes_) {
  for (int lane = 0; lane < lanes_; ++lane) lane_id_[lane] = lane;
}

void LaneDriver::start(uint64_t cycle, uint32_t orbit_len) {
  running_ = true;
  frames_.clear();
  base_ = cycle;
  orbit_len_ = orbit_len;
  changes_.clear();
  grids_.clear();
  errors_.clear();
  for (auto& slips : slips_) slips.clear();
}

uint32_t LaneDriver::bcn(uint64_t crossing) const {
  for (auto change = changes_.rbegin(); change != changes_.rend(); ++change) {
    if (change->crossing <= crossing)
      return static_cast<uint32_t>((change->bcn + (crossing - change->crossing)) % change->length);
  }
  return static_cast<uint32_t>(crossing % orbit_len_);
}

uint32_t LaneDriver::orbit_len_at(uint64_t crossing) const {
  for (auto change = changes_.rbegin(); change != changes_.rend(); ++change) {
    if (change->crossing <= crossing) return change->length;
  }
  return orbit_len_;
}

void LaneDriver::change_orbit(uint64_t crossing, uint32_t orbit_len) {
  while (!changes_.empty() && changes_.back().crossing >= crossing) changes_.pop_back();
  uint32_t next = crossing == 0 ? 0 : bcn(crossing - 1) + 1;
  if (next >= orbit_len) next = 0;
  changes_.push_back({crossing, next, orbit_len});
  frames_.erase(frames_.lower_bound(crossing), frames_.end());
}

int LaneDriver::skew_at(int lane, uint64_t crossing) const {
  int skew = skew_[lane];
  for (const auto& [from, value] : slips_[lane]) {
    if (from <= crossing) skew = value;
  }
  return skew;
}

const LaneDriver::Grid* LaneDriver::grid_of(uint64_t crossing) const {
  auto found = grids_.find(crossing);
  return found == grids_.end() ? nullptr : &found->second;
}

int64_t LaneDriver::crossing_at(uint64_t cycle, int skew) const {
  if (cycle < base_ + skew) return -1;
  uint64_t offset = cycle - base_ - skew;
  return offset % 9 == 0 ? static_cast<int64_t>(offset / 9) : -1;
}

void LaneDriver::forget_before(uint64_t crossing) {
  while (!grids_.empty() && grids_.begin()->first < crossing) grids_.erase(grids_.begin());
}

const std::vector<LaneDriver::LaneFrame>& LaneDriver::frames_of(uint64_t k) {
  auto cached = frames_.find(k);
  if (cached != frames_.end()) return cached->second;

  auto found = grids_.find(k);
  if (found == grids_.end()) {
    Grid grid = generator_ ? generator_(k) : Grid(grid_ * grid_, 0);
    grid.resize(grid_ * grid_, 0);
    found = grids_.emplace(k, std::move(grid)).first;
  }
  const Grid& grid = found->second;
  int patches = grid_ / 4;
  std::vector<LaneFrame> frames(lanes_);
  for (int lane = 0; lane < lanes_; ++lane) {
    LaneFrame& frame = frames[lane];
    uint32_t towers[16];
    for (int t = 0; t < 16; ++t) {
      int phi = 4 * (lane / patches) + t / 4;
      int eta = 4 * (lane % patches) + t % 4;
      towers[t] = grid[phi * grid_ + eta];
    }
    uint32_t bcn_value = bcn(k);
    bool bc0 = bcn_value == 0;
    LaneError error = LaneError::kNone;
    auto injected = errors_.find({lane, k});
    if (injected != errors_.end()) error = injected->second;
    if (error == LaneError::kBcn) bcn_value = (bcn_value + 1) & 0xFFF;
    if (error == LaneError::kBc0Missing) bc0 = false;
    if (error == LaneError::kBc0Wrong) bc0 = true;
    int id = lane_id_[lane];
    frame.words = build_lane_frame(error == LaneError::kLaneId ? (id + 1) % 64 : id, bcn_value, bc0, towers);
    if (error == LaneError::kMarker) {
      frame.words[0] ^= uint64_t{0x01} << 56;
      frame.words[8] = crc16_words(frame.words.data(), 8);
    }
    if (error == LaneError::kCrc) frame.words[8] ^= 0x0100;
    if (error == LaneError::kGarbage) frame.present = false;
    if (error == LaneError::kValidDrop) frame.invalid_word = 4;
  }
  while (!frames_.empty() && frames_.begin()->first + kOldestCrossing < k) frames_.erase(frames_.begin());
  return frames_.emplace(k, std::move(frames)).first->second;
}

dct::LaneInputs LaneDriver::drive(uint64_t cycle) {
  dct::LaneInputs inputs;
  if (!running_ || cycle < base_) return inputs;

  uint64_t newest = (cycle - base_) / 9;
  for (int lane = 0; lane < lanes_; ++lane) {
    // latest crossing whose frame covers this cycle at its own skew
    int64_t crossing = -1;
    int word = 0;
    for (int64_t k = static_cast<int64_t>(newest); k >= 0 && k + kOldestCrossing >= static_cast<int64_t>(newest); --k) {
      uint64_t begin = base_ + 9 * static_cast<uint64_t>(k) + skew_at(lane, k);
      if (cycle >= begin && cycle < begin + 9) {
        crossing = k;
        word = static_cast<int>(cycle - begin);
        break;
      }
    }
    if (crossing < 0) continue;
    uint64_t k = static_cast<uint64_t>(crossing);
    if (k < first_[lane] || k >= last_[lane]) continue;
    const LaneFrame& frame = frames_of(k)[lane];
    if (!frame.present || frame.invalid_word == word) continue;
    inputs.valid |= uint64_t{1} << lane;
    inputs.data[lane] = frame.words[word];
  }
  return inputs;
}

}  // namespace tb
