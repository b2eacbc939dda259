// Reference model of the jet finder, written from the interface specification
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace jet_model {

constexpr int kHalo = 4;
constexpr int kEntriesPerRow = 8;

struct TableEntry {
  uint32_t gain = 0;   // u3.8, 11 bits
  int32_t offset = 0;  // signed 10 bits
};

// One bank of the JET table: core eta by ET code
struct JetTable {
  std::vector<std::array<TableEntry, 64>> entries;  // [core eta][code]
};

struct Params {
  uint32_t seed_threshold = 0;
  uint32_t pu_factor = 0;
};

struct Jet {
  bool valid = false;
  uint32_t et = 0;
  uint32_t eta = 0;
  uint32_t phi = 0;
};

struct TableRead {
  int bank;
  int position;
  int row;
  bool operator<(const TableRead& other) const {
    if (bank != other.bank) return bank < other.bank;
    if (position != other.position) return position < other.position;
    return row < other.row;
  }
  bool operator==(const TableRead& other) const {
    return bank == other.bank && position == other.position && row == other.row;
  }
};

struct Result {
  std::vector<Jet> jets;            // one per slot
  bool jet_ue = false;              // an uncorrectable row was read for a seed
  std::vector<TableRead> reads;     // JET rows the seeds need
  // Window sums per core tower, [phi][eta]
  std::vector<std::vector<uint32_t>> raw, north, south, east, west;
  // Counters for the summary
  int seeds = 0, dropped_ue = 0, dropped_nonpositive = 0, clamped_high = 0;
  int edge_seeds = 0, code_max = 0, et_zero = 0;
};

// The JET row that holds core eta and code, and its SRAM position and row
void table_location(int core, int eta, int code, int* position, int* sram_row, int* entry);

// grid[phi][eta] holds tower totals for a GRID x GRID region.
// ue(bank, position, sram_row) says whether that row reads uncorrectable.
template <typename UeFn>
Result evaluate(int core, const std::vector<std::vector<uint32_t>>& grid, const Params& params,
                int bank, const JetTable& table, UeFn ue);

}  // namespace jet_model

#include "jet_model_impl.h"
