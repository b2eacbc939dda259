// Calibration, e/gamma and jets

#include <algorithm>
#include <cstdlib>

#include "dct_model.h"
#include "model_codec.h"

namespace dct {

uint32_t DctModel::calibrate_layer(uint32_t raw, uint32_t ped, uint32_t gain, uint32_t thr) {
  if (raw == 1023) return 1023;
  uint32_t above = raw > ped ? raw - ped : 0;
  uint32_t scaled = (above * gain + 64) >> 7;
  scaled = std::min<uint32_t>(scaled, 1023);
  return scaled < thr ? 0 : scaled;
}

std::vector<Tower> DctModel::calibrate(const Crossing& crossing, int bank, bool& mem_ue) const {
  std::vector<Tower> towers(grid_ * grid_);
  int rows_per_phase = grid_ / 8;
  int patches = grid_ / 4;

  for (int r = 0; r < cal_rows_; ++r) {
    int position = r % positions_;
    int phase = r / positions_;
    int phi = rows_per_phase * phase + position / patches;
    int eta0 = 4 * (position % patches);

    Row data;
    bool corrected = false;
    bool good = table_row_data(0, bank, r, data, corrected);
    if (!good) mem_ue = true;

    for (int j = 0; j < 4; ++j) {
      int eta = eta0 + j;
      int index = phi * grid_ + eta;
      Tower& tower = towers[index];
      int lane = (phi / 4) * patches + eta / 4;
      bool lane_bad = (crossing.lane_bad >> lane) & 1u;
      uint32_t raw = crossing.raw[index];
      tower.masked = lane_bad || !good;
      if (!good) continue;

      int base = 54 * j;
      uint32_t ecal = calibrate_layer(raw & 0x3FF, codec::get_field(data, base, 8),
                                      codec::get_field(data, base + 8, 9),
                                      codec::get_field(data, base + 17, 10));
      uint32_t hcal = calibrate_layer((raw >> 10) & 0x3FF, codec::get_field(data, base + 27, 8),
                                      codec::get_field(data, base + 35, 9),
                                      codec::get_field(data, base + 44, 10));
      tower.ecal = ecal;
      tower.hcal = hcal;
      tower.total = ecal + hcal;
      tower.flags = (raw >> 20) & 3u;
    }
  }
  return towers;
}

std::vector<EgCandidate> DctModel::find_egamma(const std::vector<Tower>& towers,
                                               const Params& params) const {
  int half = core_ / 2;
  std::vector<EgCandidate> slots(half * half);
  if (!egm_en_) return slots;
  auto at = [&](int phi, int eta) -> const Tower& { return towers[phi * grid_ + eta]; };

  for (int cphi = 0; cphi < core_; ++cphi) {
    for (int ceta = 0; ceta < core_; ++ceta) {
      int phi = cphi + 4;
      int eta = ceta + 4;
      const Tower& seed = at(phi, eta);
      uint32_t energy = seed.ecal;
      if (energy == 0 || energy < params.eg_seed_thr) continue;
      if (seed.flags & 2u) continue;

      // tie rule: strict toward +phi and toward +eta within the row
      bool is_seed = true;
      for (int dp = -1; dp <= 1 && is_seed; ++dp) {
        for (int de = -1; de <= 1; ++de) {
          if (dp == 0 && de == 0) continue;
          uint32_t other = at(phi + dp, eta + de).ecal;
          bool strict = dp > 0 || (dp == 0 && de > 0);
          if (strict ? !(energy > other) : !(energy >= other)) {
            is_seed = false;
            break;
          }
        }
      }
      if (!is_seed) continue;

      uint32_t e3 = 0, h3 = 0, ring = 0;
      for (int dp = -2; dp <= 2; ++dp) {
        for (int de = -2; de <= 2; ++de) {
          const Tower& tower = at(phi + dp, eta + de);
          if (std::abs(dp) <= 1 && std::abs(de) <= 1) {
            e3 += tower.ecal;
            h3 += tower.hcal;
          } else {
            ring += tower.total;
          }
        }
      }
      if (static_cast<uint64_t>(h3) * 128 > static_cast<uint64_t>(e3) * params.eg_he_ratio) continue;

      EgCandidate& candidate = slots[(cphi / 2) * half + ceta / 2];
      candidate.valid = true;
      candidate.et = e3;
      candidate.eta = ceta;
      candidate.phi = cphi;
      candidate.iso = static_cast<uint64_t>(ring) * 128 <= static_cast<uint64_t>(e3) * params.eg_iso_ratio;
      candidate.fg = seed.flags & 1u;
    }
  }
  return slots;
}

std::vector<Jet> DctModel::find_jets(const std::vector<Tower>& towers, const Params& params,
                                     int bank, bool& mem_ue) const {
  int quarter = core_ / 4;
  std::vector<Jet> slots(quarter * quarter);
  auto total = [&](int phi, int eta) -> uint32_t {
    if (phi < 0 || eta < 0 || phi >= grid_ || eta >= grid_) return 0;
    return towers[phi * grid_ + eta].total;
  };
  auto inside = [&](int index) { return index >= 0 && index < grid_; };

  for (int cphi = 0; cphi < core_; ++cphi) {
    for (int ceta = 0; ceta < core_; ++ceta) {
      int phi = cphi + 4;
      int eta = ceta + 4;
      uint32_t energy = total(phi, eta);
      if (energy == 0 || energy < params.jet_seed_thr) continue;

      bool is_seed = true;
      uint32_t window = 0;
      for (int dp = -4; dp <= 4; ++dp) {
        for (int de = -4; de <= 4; ++de) {
          uint32_t other = total(phi + dp, eta + de);
          window += other;
          if (dp == 0 && de == 0) continue;
          bool strict = dp > 0 || (dp == 0 && de > 0);
          if (strict ? !(energy > other) : !(energy >= other)) is_seed = false;
        }
      }
      if (!is_seed) continue;

      // pile-up strips just outside the window
      uint32_t north = 0, south = 0, east = 0, west = 0;
      for (int d = -4; d <= 4; ++d) {
        north += total(phi + 5, eta + d);
        south += total(phi - 5, eta + d);
        east += total(phi + d, eta + 5);
        west += total(phi + d, eta - 5);
      }
      if (!inside(phi + 5)) north = south;
      if (!inside(phi - 5)) south = north;
      if (!inside(eta + 5)) east = west;
      if (!inside(eta - 5)) west = east;
      uint32_t largest = std::max(std::max(north, south), std::max(east, west));
      uint64_t pileup_sum = static_cast<uint64_t>(north) + south + east + west - largest;
      uint64_t pileup = (pileup_sum * params.pu_factor + 16) >> 5;
      uint64_t et = window > pileup ? window - pileup : 0;
      et = std::min<uint64_t>(et, (1u << 18) - 1);
      uint32_t code = static_cast<uint32_t>(std::min<uint64_t>(63, et >> 4));

      // JET table lookup
      int row = ceta * 8 + static_cast<int>(code / 8);
      int entry = static_cast<int>(code % 8);
      if (jet_read_log_) jet_read_log_->push_back({row, (cphi / 4) * quarter + ceta / 4});
      Row data;
      bool corrected = false;
      if (!table_row_data(1, bank, row, data, corrected)) {
        mem_ue = true;
        continue;
      }
      uint32_t gain = codec::get_field(data, 27 * entry, 11);
      int32_t offset = static_cast<int32_t>(codec::get_field(data, 27 * entry + 11, 10));
      if (offset & 0x200) offset -= 0x400;
      int64_t calibrated = static_cast<int64_t>((et * gain + 128) >> 8) + offset;
      calibrated = std::max<int64_t>(0, std::min<int64_t>(65535, calibrated));
      if (calibrated <= 0) continue;

      Jet& jet = slots[(cphi / 4) * quarter + ceta / 4];
      jet.valid = true;
      jet.et = static_cast<uint32_t>(calibrated);
      jet.eta = ceta;
      jet.phi = cphi;
    }
  }
  return slots;
}

}  // namespace dct
