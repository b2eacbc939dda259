// Tables, parameters and tower traffic for the top-level tests

#include "stimulus.h"

#include <cmath>

namespace tb {

void set_bits(dct::Row& row, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint64_t mask = uint64_t{1} << (bit % 64);
    if ((value >> i) & 1u) row[bit / 64] |= mask;
    else row[bit / 64] &= ~mask;
  }
}

uint32_t get_bits(const dct::Row& row, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint32_t>((row[bit / 64] >> (bit % 64)) & 1u) << i;
  }
  return value;
}

void cal_location(int core, int phi, int eta, int& row, int& slot) {
  int grid = core + 8;
  int positions = grid * grid / 32;
  int position = (phi % (grid / 8)) * (grid / 4) + eta / 4;
  row = (phi / (grid / 8)) * positions + position;
  slot = eta % 4;
}

void set_cal(Config& config, int core, int phi, int eta, int layer, uint32_t ped, uint32_t gain, uint32_t thr) {
  int row, slot;
  cal_location(core, phi, eta, row, slot);
  int lsb = 54 * slot + 27 * layer;
  set_bits(config.cal[row], lsb, 8, ped);
  set_bits(config.cal[row], lsb + 8, 9, gain);
  set_bits(config.cal[row], lsb + 17, 10, thr);
}

void set_jet(Config& config, int eta, int code, uint32_t gain, int32_t offset) {
  int row = 8 * eta + code / 8;
  int lsb = 27 * (code % 8);
  set_bits(config.jet[row], lsb, 11, gain);
  set_bits(config.jet[row], lsb + 11, 10, static_cast<uint32_t>(offset) & 0x3FF);
}

Config unity_config(int core) {
  int grid = core + 8;
  Config config;
  config.cal.assign(grid * grid / 4, dct::Row{});
  config.jet.assign(core * 8, dct::Row{});
  for (int phi = 0; phi < grid; ++phi) {
    for (int eta = 0; eta < grid; ++eta) {
      for (int layer = 0; layer < 2; ++layer) set_cal(config, core, phi, eta, layer, 0, 128, 0);
    }
  }
  for (int eta = 0; eta < core; ++eta) {
    for (int code = 0; code < 64; ++code) set_jet(config, eta, code, 256, 0);
  }
  return config;
}

dct::Params random_params(std::mt19937_64& rng) {
  auto pick = [&](uint32_t low, uint32_t high) { return low + static_cast<uint32_t>(rng() % (high - low + 1)); };
  dct::Params params;
  params.epoch = pick(1, 255);
  params.eg_seed_thr = pick(0, 12);
  params.eg_he_ratio = pick(0, 255);
  params.eg_iso_ratio = pick(0, 255);
  params.jet_seed_thr = pick(0, 30);
  params.pu_factor = pick(0, 255);
  params.sum_tower_thr = pick(0, 6);
  params.ht_thr = pick(0, 60);
  params.phi_offset = pick(0, 79);
  return params;
}

Config random_config(std::mt19937_64& rng, int core) {
  int grid = core + 8;
  Config config = unity_config(core);
  for (int phi = 0; phi < grid; ++phi) {
    for (int eta = 0; eta < grid; ++eta) {
      for (int layer = 0; layer < 2; ++layer) {
        uint32_t ped = rng() % 4 == 0 ? rng() % 256 : rng() % 6;
        uint32_t gain = rng() % 8 == 0 ? rng() % 512 : 96 + rng() % 96;
        uint32_t thr = rng() % 4 == 0 ? rng() % 1024 : rng() % 4;
        set_cal(config, core, phi, eta, layer, ped, gain, thr);
      }
    }
  }
  for (int eta = 0; eta < core; ++eta) {
    for (int code = 0; code < 64; ++code) {
      uint32_t gain = rng() % 8 == 0 ? rng() % 2048 : 192 + rng() % 160;
      int32_t offset = static_cast<int32_t>(rng() % 1024) - 512;
      if (rng() % 2) offset /= 16;
      set_jet(config, eta, code, gain, offset);
    }
  }
  // reserved bits carry random data, the datapath must ignore them
  for (auto& row : config.cal) set_bits(row, 216, 6, static_cast<uint32_t>(rng() % 64));
  for (auto& row : config.jet) {
    for (int k = 0; k < 8; ++k) set_bits(row, 27 * k + 21, 6, static_cast<uint32_t>(rng() % 64));
  }
  config.params = random_params(rng);
  return config;
}

uint32_t tower(uint32_t ecal, uint32_t hcal, uint32_t flags) {
  return (ecal & 0x3FF) | ((hcal & 0x3FF) << 10) | ((flags & 3u) << 20);
}

Grid empty_grid(int core) { return Grid((core + 8) * (core + 8), 0); }

Grid saturated_grid(int core, std::mt19937_64& rng) {
  Grid grid = empty_grid(core);
  for (auto& value : grid) value = tower(1023, 1023, static_cast<uint32_t>(rng() % 4));
  return grid;
}

Grid occupancy_grid(int core, std::mt19937_64& rng, double occupancy) {
  Grid grid = empty_grid(core);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  for (auto& value : grid) {
    if (uniform(rng) < occupancy) value = static_cast<uint32_t>(rng() & 0x3FFFFF);
  }
  return grid;
}

Grid physics_grid(int core, std::mt19937_64& rng, int showers, int jets) {
  int size = core + 8;
  Grid grid = empty_grid(core);
  std::vector<uint32_t> ecal(grid.size(), 0), hcal(grid.size(), 0), flags(grid.size(), 0);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::exponential_distribution<double> falling(1.0 / 30.0);

  // noise
  for (size_t i = 0; i < grid.size(); ++i) {
    if (uniform(rng) < 0.15) ecal[i] = rng() % 4;
    if (uniform(rng) < 0.15) hcal[i] = rng() % 4;
  }
  auto deposit = [&](int phi, int eta, std::vector<uint32_t>& layer, double et) {
    if (phi < 0 || phi >= size || eta < 0 || eta >= size) return;
    uint32_t& value = layer[phi * size + eta];
    value = static_cast<uint32_t>(std::min(1023.0, value + et));
  };

  // electrons and photons
  for (int s = 0; s < showers; ++s) {
    int phi = static_cast<int>(rng() % size), eta = static_cast<int>(rng() % size);
    double et = 4 + falling(rng);
    deposit(phi, eta, ecal, et * 0.8);
    deposit(phi + 1, eta, ecal, et * 0.1);
    deposit(phi, eta + (rng() % 2 ? 1 : -1), ecal, et * 0.08);
    deposit(phi, eta, hcal, et * 0.05 * (rng() % 4));
    if (uniform(rng) < 0.7) flags[phi * size + eta] |= 1u;
    if (uniform(rng) < 0.05) flags[phi * size + eta] |= 2u;
  }

  // jets
  for (int j = 0; j < jets; ++j) {
    int phi = static_cast<int>(rng() % size), eta = static_cast<int>(rng() % size);
    double et = 20 + 3 * falling(rng);
    for (int dp = -2; dp <= 2; ++dp) {
      for (int de = -2; de <= 2; ++de) {
        double share = std::exp(-0.5 * (dp * dp + de * de)) / 6.3;
        deposit(phi + dp, eta + de, ecal, et * share * 0.4);
        deposit(phi + dp, eta + de, hcal, et * share * 0.6);
      }
    }
  }
  if (uniform(rng) < 0.1) ecal[rng() % grid.size()] = 1023;

  for (size_t i = 0; i < grid.size(); ++i) grid[i] = tower(ecal[i], hcal[i], flags[i]);
  return grid;
}

}  // namespace tb
