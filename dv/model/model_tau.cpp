// Tau finder

#include <algorithm>
#include <cstdlib>

#include "dct_model.h"

namespace dct {

namespace {

constexpr uint32_t kTauEtMax = 16383;
constexpr uint32_t kSpike = 2;

}  // namespace

std::vector<Tau> DctModel::find_taus(const std::vector<Tower>& towers, const Params& params,
                                     std::vector<TauWindow>* windows) const {
  int half = core_ / 2;
  std::vector<Tau> slots(half * half);
  if (!tau_en_) return slots;
  auto total = [&](int phi, int eta) { return towers[phi * grid_ + eta].total; };

  for (int cphi = 0; cphi < core_; ++cphi) {
    for (int ceta = 0; ceta < core_; ++ceta) {
      int phi = cphi + 4;
      int eta = ceta + 4;
      const Tower& seed = towers[phi * grid_ + eta];
      uint32_t energy = seed.total;
      if (energy == 0 || energy < params.tau_seed_thr) continue;
      if (seed.flags & kSpike) continue;

      // tie pattern over the 3 x 5 footprint
      bool is_seed = true;
      for (int dp = -2; dp <= 2 && is_seed; ++dp) {
        for (int de = -1; de <= 1; ++de) {
          if (dp == 0 && de == 0) continue;
          uint32_t other = total(phi + dp, eta + de);
          bool strict = dp > 0 || (dp == 0 && de > 0);
          if (strict ? !(energy > other) : !(energy >= other)) {
            is_seed = false;
            break;
          }
        }
      }
      if (!is_seed) continue;

      TauWindow sums;
      sums.eta = ceta;
      sums.phi = cphi;
      for (int dp = -3; dp <= 3; ++dp) {
        for (int de = -3; de <= 3; ++de) {
          uint32_t tower = total(phi + dp, eta + de);
          sums.window += tower;
          if (std::abs(de) > 1) continue;
          if (std::abs(dp) <= 1) sums.c3 += tower;
          if (dp == 2) sums.north += tower;
          if (dp == -2) sums.south += tower;
        }
      }
      sums.side = sums.north >= sums.south;
      sums.cluster = sums.c3 + (sums.side ? sums.north : sums.south);
      sums.isolation = sums.window - sums.cluster;
      sums.iso = sums.isolation <= params.tau_iso_floor ||
                 uint64_t{sums.isolation} * 128 <= uint64_t{sums.cluster} * params.tau_iso_ratio;
      if (windows) windows->push_back(sums);

      Tau& tau = slots[(cphi / 2) * half + ceta / 2];
      tau.valid = true;
      tau.et = std::min(sums.cluster, kTauEtMax);
      tau.eta = ceta;
      tau.phi = cphi;
      tau.iso = sums.iso;
      tau.side = sums.side;
    }
  }
  return slots;
}

uint32_t DctModel::tau_record(const Tau& tau) {
  if (!tau.valid) return 0;
  return (tau.et & 0x3FFFu) | (tau.eta & 0xFu) << 14 | (tau.phi & 0xFu) << 18 | uint32_t{tau.iso} << 22 |
         uint32_t{tau.side} << 23;
}

bool DctModel::take_tau_windows(uint64_t frame_cycle, int bank, std::vector<TauWindow>& windows) {
  auto found = tau_windows_.find({frame_cycle, bank});
  bool known = found != tau_windows_.end();
  if (known) windows = found->second;
  tau_windows_.erase(tau_windows_.begin(), tau_windows_.upper_bound({frame_cycle, 1}));
  return known;
}

}  // namespace dct
