// Tables, parameters and tower traffic for the top-level tests
#pragma once

#include <random>

#include "bench.h"

namespace tb {

void set_bits(dct::Row& row, int lsb, int width, uint32_t value);
uint32_t get_bits(const dct::Row& row, int lsb, int width);

// CAL row and tower slot of a grid tower
void cal_location(int core, int phi, int eta, int& row, int& slot);
void set_cal(Config& config, int core, int phi, int eta, int layer, uint32_t ped, uint32_t gain, uint32_t thr);
void set_jet(Config& config, int eta, int code, uint32_t gain, int32_t offset);

// Unity calibration (pedestal 0, gain 1.0, no threshold) and unity jet table
Config unity_config(int core);
Config random_config(std::mt19937_64& rng, int core);
dct::Params random_params(std::mt19937_64& rng);

uint32_t tower(uint32_t ecal, uint32_t hcal, uint32_t flags = 0);

using Grid = LaneDriver::Grid;
Grid empty_grid(int core);
Grid saturated_grid(int core, std::mt19937_64& rng);
Grid occupancy_grid(int core, std::mt19937_64& rng, double occupancy);
// Showers on low noise: e/gamma-like deposits and jets spread over 5 x 5
Grid physics_grid(int core, std::mt19937_64& rng, int showers, int jets);

}  // namespace tb
