// Jet finder reference model, straight from the rules without the separable shortcuts
#pragma once

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace jet_model {

inline void table_location(int core, int eta, int code, int* position, int* sram_row, int* entry) {
  const int row = eta * kEntriesPerRow + code / kEntriesPerRow;
  *position = row / (core * 4);
  *sram_row = row % (core * 4);
  *entry = code % kEntriesPerRow;
}

template <typename UeFn>
Result evaluate(int core, const std::vector<std::vector<uint32_t>>& grid, const Params& params,
                int bank, const JetTable& table, UeFn ue) {
  const int size = core + 2 * kHalo;
  const int slots = core * core / 16;
  Result result;
  result.jets.assign(slots, Jet{});
  auto map = [&] { return std::vector<std::vector<uint32_t>>(core, std::vector<uint32_t>(core)); };
  result.raw = map();
  result.north = map();
  result.south = map();
  result.east = map();
  result.west = map();
  std::vector<int> slot_owner(slots, -1);

  auto inside = [&](int index) { return index >= 0 && index < size; };
  auto eta_strip = [&](int phi, int eta) {
    uint32_t sum = 0;
    for (int de = -4; de <= 4; de++) sum += grid[phi][eta + de];
    return sum;
  };
  auto phi_strip = [&](int phi, int eta) {
    uint32_t sum = 0;
    for (int dp = -4; dp <= 4; dp++) sum += grid[phi + dp][eta];
    return sum;
  };

  for (int core_phi = 0; core_phi < core; core_phi++) {
    for (int core_eta = 0; core_eta < core; core_eta++) {
      const int phi = core_phi + kHalo;
      const int eta = core_eta + kHalo;
      const uint32_t center = grid[phi][eta];

      // 9x9 sum and the four outer strips
      uint32_t raw = 0;
      for (int dp = -4; dp <= 4; dp++)
        for (int de = -4; de <= 4; de++) raw += grid[phi + dp][eta + de];
      const bool has_north = inside(phi + 5), has_south = inside(phi - 5);
      const bool has_east = inside(eta + 5), has_west = inside(eta - 5);
      if (!has_north && !has_south) abort();
      if (!has_east && !has_west) abort();
      uint32_t north = has_north ? eta_strip(phi + 5, eta) : eta_strip(phi - 5, eta);
      uint32_t south = has_south ? eta_strip(phi - 5, eta) : eta_strip(phi + 5, eta);
      uint32_t east = has_east ? phi_strip(phi, eta + 5) : phi_strip(phi, eta - 5);
      uint32_t west = has_west ? phi_strip(phi, eta - 5) : phi_strip(phi, eta + 5);
      result.raw[core_phi][core_eta] = raw;
      result.north[core_phi][core_eta] = north;
      result.south[core_phi][core_eta] = south;
      result.east[core_phi][core_eta] = east;
      result.west[core_phi][core_eta] = west;

      // Seed with the tie rule
      bool seed = center > 0 && center >= params.seed_threshold;
      for (int dp = -4; dp <= 4 && seed; dp++) {
        for (int de = -4; de <= 4 && seed; de++) {
          if (dp == 0 && de == 0) continue;
          const uint32_t other = grid[phi + dp][eta + de];
          const bool strict = dp > 0 || (dp == 0 && de > 0);
          seed = strict ? center > other : center >= other;
        }
      }
      if (!seed) continue;

      result.seeds++;
      if (!has_north || !has_south || !has_east || !has_west) result.edge_seeds++;
      const int slot = (core_phi / 4) * (core / 4) + core_eta / 4;
      if (slot_owner[slot] >= 0) {
        fprintf(stderr, "model: two seeds in slot %d\n", slot);
        abort();
      }
      slot_owner[slot] = core_phi * core + core_eta;

      // Pile-up
      const uint64_t strips[4] = {north, south, east, west};
      const uint64_t largest = *std::max_element(strips, strips + 4);
      const uint64_t pu = strips[0] + strips[1] + strips[2] + strips[3] - largest;
      const uint64_t pileup = (pu * params.pu_factor + 16) >> 5;
      const uint64_t et = raw > pileup ? raw - pileup : 0;
      const int code = static_cast<int>(std::min<uint64_t>(63, et >> 4));
      if (et == 0) result.et_zero++;
      if (code == 63) result.code_max++;

      // Calibration
      int position, sram_row, entry;
      table_location(core, core_eta, code, &position, &sram_row, &entry);
      result.reads.push_back(TableRead{bank, position, sram_row});
      if (ue(bank, position, sram_row)) {
        result.jet_ue = true;
        result.dropped_ue++;
        continue;
      }
      const TableEntry& cell = table.entries[core_eta][code];
      int64_t cal = static_cast<int64_t>((et * cell.gain + 128) >> 8) + cell.offset;
      if (cal > 65535) {
        cal = 65535;
        result.clamped_high++;
      }
      if (cal <= 0) {
        result.dropped_nonpositive++;
        continue;
      }
      Jet& jet = result.jets[slot];
      jet.valid = true;
      jet.et = static_cast<uint32_t>(cal);
      jet.eta = core_eta;
      jet.phi = core_phi;
    }
  }
  return result;
}

}  // namespace jet_model
