// Energy sums and the vectoring CORDIC

#include <algorithm>
#include <array>
#include <cmath>

#include "dct_model.h"

namespace dct {

namespace {

constexpr int kRingRows = 80;
constexpr int64_t kTurn = 36864;
constexpr int64_t kHalfTurn = 18432;
constexpr int64_t kGain = 39797;
constexpr uint32_t kSumMax = (1u << 20) - 1;

struct RingTable {
  std::array<int16_t, kRingRows> cosine{};
  std::array<int16_t, kRingRows> sine{};
  RingTable() {
    const double pi = std::acos(-1.0);
    for (int g = 0; g < kRingRows; ++g) {
      double angle = (g + 0.5) * 2.0 * pi / kRingRows;
      cosine[g] = static_cast<int16_t>(std::lround(16384.0 * std::cos(angle)));
      sine[g] = static_cast<int16_t>(std::lround(16384.0 * std::sin(angle)));
    }
  }
};

const RingTable& ring() {
  static const RingTable instance;
  return instance;
}

const int64_t kAtan[16] = {4608, 2720, 1437, 730, 366, 183, 92, 46, 23, 11, 6, 3, 1, 1, 0, 0};

// floor shift of a signed value
int64_t shift_floor(int64_t value, int amount) {
  return value >= 0 ? value >> amount : -((-value + (int64_t{1} << amount) - 1) >> amount);
}

}  // namespace

int16_t DctModel::ring_cos(int row) { return ring().cosine[row % kRingRows]; }
int16_t DctModel::ring_sin(int row) { return ring().sine[row % kRingRows]; }

CordicResult DctModel::cordic(int64_t x_in, int64_t y_in) {
  CordicResult result;
  int64_t x0 = shift_floor(x_in, 6);
  int64_t y0 = shift_floor(y_in, 6);
  if (x0 == 0 && y0 == 0) return result;

  int64_t x, y, z;
  if (x0 < 0) {
    x = -x0;
    y = -y0;
    z = kHalfTurn;
  } else {
    x = x0;
    y = y0;
    z = 0;
  }
  for (int i = 0; i < 16; ++i) {
    int64_t dx = shift_floor(y, i);
    int64_t dy = shift_floor(x, i);
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += kAtan[i];
    } else {
      x -= dx;
      y += dy;
      z -= kAtan[i];
    }
  }
  z %= kTurn;
  if (z < 0) z += kTurn;
  result.bin = static_cast<uint32_t>(z >> 8);
  int64_t magnitude = (x * kGain + (int64_t{1} << 23)) >> 24;
  result.magnitude = static_cast<uint32_t>(std::min<int64_t>(magnitude, kSumMax));
  return result;
}

Sums DctModel::sum_energy(const std::vector<Tower>& towers, const std::vector<Jet>& jets,
                          const Params& params) const {
  Sums sums;
  uint64_t scalar = 0;
  int64_t x = 0, y = 0;

  // towers
  for (int cphi = 0; cphi < core_; ++cphi) {
    uint64_t row_sum = 0;
    for (int ceta = 0; ceta < core_; ++ceta) {
      const Tower& tower = towers[(cphi + 4) * grid_ + ceta + 4];
      if (tower.total >= params.sum_tower_thr) row_sum += tower.total;
    }
    scalar += row_sum;
    int g = static_cast<int>((params.phi_offset + cphi) % kRingRows);
    x -= static_cast<int64_t>(row_sum) * ring_cos(g);
    y -= static_cast<int64_t>(row_sum) * ring_sin(g);
  }
  sums.et = static_cast<uint32_t>(std::min<uint64_t>(scalar, kSumMax));
  CordicResult met = cordic(x, y);
  sums.met = met.magnitude;
  sums.met_phi = met.bin;

  // jets
  uint64_t hard = 0;
  x = 0;
  y = 0;
  for (const Jet& jet : jets) {
    if (!jet.valid || jet.et < params.ht_thr) continue;
    hard += jet.et;
    int g = static_cast<int>((params.phi_offset + jet.phi) % kRingRows);
    x -= static_cast<int64_t>(jet.et) * ring_cos(g);
    y -= static_cast<int64_t>(jet.et) * ring_sin(g);
  }
  sums.ht = static_cast<uint32_t>(std::min<uint64_t>(hard, kSumMax));
  CordicResult mht = cordic(x, y);
  sums.mht = mht.magnitude;
  sums.mht_phi = mht.bin;
  return sums;
}

}  // namespace dct
