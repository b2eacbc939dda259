// Scenario steps shared by the test files
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>

#include "bench.h"

namespace tb {

constexpr uint32_t kOrbit = 16;

int pick(std::mt19937_64& rng, int low, int high);

// Reset, lock every lane at the given skews and leave the tables unconfigured
void find_phase0(Bench& bench);
void bring_up(Bench& bench, uint32_t orbit_len, const std::function<int(int)>& skew);
void configure(Bench& bench, const Config& config, int apb_rows = 8);
int crossings(const Bench& bench, int fallback);
// Two flips in two different symbols make a row uncorrectable
void make_uncorrectable(Bench& bench, int sram, int row);
// Corrected reads against WB_DONE + WB_DROPPED once nothing is pending, returns WB_DROPPED
uint64_t check_identity(Bench& bench, const std::string& what);

// Tests in other files add themselves to run_test through a static TestRegistration
using TestBody = std::function<void(Bench&)>;
std::map<std::string, TestBody>& registered_tests();

struct TestRegistration {
  TestRegistration(const std::string& name, TestBody body) { registered_tests()[name] = std::move(body); }
};

}  // namespace tb
