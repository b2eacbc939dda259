// Top-level tests of the error counters and the interrupt

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "bench.h"
#include "dct_sram_dpi.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

namespace {

constexpr uint32_t kAllStatus = DCT_MON_STATUS_MASK;

uint16_t counter_address(int id) { return static_cast<uint16_t>(DCT_REG_MON_LANE_CRC + 4 * id); }

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// Read a monitor register. The testbench compares it with the model; here we
// also insist that the model fixes the value, because the scenario is built so
// that the specification leaves nothing open.
uint32_t read_exact(Bench& bench, uint16_t address, const std::string& what) {
  uint32_t value = bench.read(address);
  const dct::ApbResult& expected = bench.last_expected();
  if (expected.ranged || expected.rdata_mask != 0xFFFFFFFFu)
    bench.error("model leaves " + what + " open at this read (" + hex32(expected.rdata) + " to " +
                hex32(expected.ranged ? expected.rdata_high : expected.rdata) + ")");
  return value;
}

uint32_t counter(Bench& bench, int id, const std::string& what) { return read_exact(bench, counter_address(id), what); }

uint32_t mem_address(bool uncorrectable, int table, int bank, int kind) {
  return uncorrectable ? DCT_REG_MON_MEM_UE(table, bank, kind) : DCT_REG_MON_MEM_CORR(table, bank, kind);
}

void expect_equal(Bench& bench, const std::string& what, uint64_t seen, uint64_t wanted) {
  if (seen != wanted)
    bench.error(what + ": read " + std::to_string(seen) + ", the scenario gives " + std::to_string(wanted));
}

// Sparse traffic: one jet at a fixed core eta in every crossing, ET 200, code 12.
// The seed keeps off grid row avoid_phi.
Grid single_jet_grid(int core, std::mt19937_64& rng, int eta, int avoid_phi = -1) {
  Grid towers = empty_grid(core);
  int grid = core + 8;
  int phi = 4 + pick(rng, 0, core - 1);
  while (phi == avoid_phi) phi = 4 + pick(rng, 0, core - 1);
  towers[phi * grid + 4 + eta] = tower(100, 100);
  return towers;
}

// CAL table row of a grid tower: SRAM row p and position s cover grid phi
// (GRID/8)*p + s/(GRID/4) and grid eta 4*(s % (GRID/4)) to 4*(s % (GRID/4)) + 3
int cal_row_of(Bench& bench, int grid_phi, int grid_eta) {
  int grid = bench.core() + 8;
  int position = (grid_phi % (grid / 8)) * (grid / 4) + grid_eta / 4;
  return (grid_phi / (grid / 8)) * bench.model().cal_positions() + position;
}

// Grid phi of the towers of a CAL row when they include grid eta, else -1
int cal_row_phi(Bench& bench, int row, int grid_eta) {
  int grid = bench.core() + 8;
  int positions = bench.model().cal_positions();
  int position = row % positions;
  if (grid_eta / 4 != position % (grid / 4)) return -1;
  return (grid / 8) * (row / positions) + position / (grid / 4);
}

// Access cycle of a counter read that holds every JET read of crossing k and
// none of crossing k + 1. The last seed of a crossing reads in
// P0 + 27 + CORE*CORE/32 - 1, its event is I + 6, and a read sees E <= t - 2.
// The first seed of k + 1 reads 36 cycles after the P0 of k, so its event
// comes after this read.
uint64_t after_jet_reads(const Bench& bench, uint64_t crossing) {
  int core = bench.core();
  return bench.crossing_phase0(crossing) + 27 + static_cast<uint64_t>(core * core / 32 - 1) + 6 + 2;
}

uint64_t next_jet_window(const Bench& bench) {
  uint64_t crossing = bench.current_crossing();
  while (after_jet_reads(bench, crossing) < bench.cycle() + 2) ++crossing;
  return crossing;
}

void start(Bench& bench, const LaneDriver::Generator& generator) {
  bench.lanes().set_generator(generator);
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  configure(bench, unity_config(bench.core()));
}

void wait_drain(Bench& bench) {
  bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the drain");
}

// Flip in a cycle of phase 2, four cycles from the reads of a row 6 in phases 6 and 8
void flip_at_phase(Bench& bench, int sram, int row, int bit) {
  bench.run_until([&] { return bench.model().phase() == 2; }, 40, "phase 2");
  bench.flip(sram, row, bit);
}

void uncorrectable_at_phase(Bench& bench, int sram, int row) {
  bench.run_until([&] { return bench.model().phase() == 2; }, 40, "phase 2");
  make_uncorrectable(bench, sram, row);
}

bool wait_repairs(Bench& bench, uint64_t crossings) {
  return bench.run_until([&] { return bench.model().rows_awaiting_repair().empty(); }, 9 * crossings,
                         "the write-back of the corrected rows");
}

// Lane errors of every kind, many lanes in one crossing, loss of alignment
void test_mon_lanes(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int lanes = bench.lanes().lanes();
  start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  LaneDriver& driver = bench.lanes();

  bench.write(DCT_REG_MON_ENABLE, DCT_MON_LANE_ERROR | DCT_MON_ALIGN_LOST);
  bench.run_crossings(2);
  for (int id = dct::kMonLaneCrc; id <= dct::kMonLaneBad; ++id)
    expect_equal(bench, "lane counter " + std::to_string(id) + " before any error", counter(bench, id, "a lane counter"), 0);
  if (bench.irq()) bench.error("irq high before any lane error");

  // each kind on several lanes of one crossing and once more on its own
  struct Kind {
    LaneError error;
    int counter;
    const char* name;
  };
  const Kind kinds[] = {{LaneError::kCrc, dct::kMonLaneCrc, "LANE_CRC"},
                        {LaneError::kMarker, dct::kMonLaneMarker, "LANE_MARKER"},
                        {LaneError::kLaneId, dct::kMonLaneId, "LANE_ID"},
                        {LaneError::kBcn, dct::kMonLaneBcn, "LANE_BCN"},
                        {LaneError::kBc0Wrong, dct::kMonLaneBc0, "LANE_BC0"},
                        {LaneError::kValidDrop, dct::kMonLaneValid, "LANE_VALID"}};
  std::vector<uint32_t> bad_fields(lanes, 0);
  uint32_t bad_total = 0;
  for (const Kind& kind : kinds) {
    uint32_t before = counter(bench, kind.counter, kind.name);
    uint64_t k = bench.current_crossing() + 4;
    while (driver.bcn(k) == 0 || driver.bcn(k + 2) == 0) ++k;
    std::set<int> chosen;
    int count = pick(rng, 2, std::min(lanes, 12));
    while (static_cast<int>(chosen.size()) < count) chosen.insert(pick(rng, 0, lanes - 1));
    for (int lane : chosen) {
      driver.inject(lane, k, kind.error);
      ++bad_fields[lane];
    }
    int single = pick(rng, 0, lanes - 1);
    driver.inject(single, k + 2, kind.error);
    ++bad_fields[single];
    bad_total += count + 1;
    bench.run_until([&] { return bench.cycle() > bench.crossing_phase0(k + 2) + 4; }, 9 * 12, "the injected crossings");
    expect_equal(bench, kind.name, counter(bench, kind.counter, kind.name), before + count + 1);
    expect_equal(bench, std::string("LANE_BAD after ") + kind.name, counter(bench, dct::kMonLaneBad, "LANE_BAD"),
                 bad_total);
    for (int lane : chosen) {
      uint32_t field = read_exact(bench, static_cast<uint16_t>(DCT_REG_MON_LANE(lane)), "a LANE register");
      expect_equal(bench, "BAD field of lane " + std::to_string(lane), DCT_MON_LANE_BAD(field), bad_fields[lane]);
    }
    if (!bench.irq()) bench.error(std::string("irq low after ") + kind.name + " errors with LANE_ERROR enabled");
    bench.write(DCT_REG_MON_STATUS, DCT_MON_LANE_ERROR);
    bench.run(4);
    if (bench.irq()) bench.error("irq still high after LANE_ERROR was cleared");
  }

  // BC0 missing on the BC0 crossing
  uint32_t bc0_before = counter(bench, dct::kMonLaneBc0, "LANE_BC0");
  uint64_t bc0 = (bench.current_crossing() / kOrbit + 1) * kOrbit;
  if (bc0 < bench.current_crossing() + 3) bc0 += kOrbit;
  for (int lane : {1, lanes - 2, lanes / 2}) driver.inject(lane, bc0, LaneError::kBc0Missing);
  bench.run_until([&] { return bench.cycle() > bench.crossing_phase0(bc0) + 4; }, 9 * 40, "the BC0 crossing");
  expect_equal(bench, "LANE_BC0 after a missing BC0", counter(bench, dct::kMonLaneBc0, "LANE_BC0"), bc0_before + 3);

  // every lane with a bad CRC in one crossing
  uint32_t crc_before = counter(bench, dct::kMonLaneCrc, "LANE_CRC");
  uint64_t all = bench.current_crossing() + 4;
  if (driver.bcn(all) == kOrbit - 1) ++all;
  for (int lane = 0; lane < lanes; ++lane) driver.inject(lane, all, LaneError::kCrc);
  bench.run_until([&] { return bench.cycle() > bench.crossing_phase0(all) + 4; }, 9 * 12, "the crossing with every lane bad");
  expect_equal(bench, "LANE_CRC with every lane bad at once", counter(bench, dct::kMonLaneCrc, "LANE_CRC"),
               crc_before + lanes);

  // three bad frames unalign a lane, except when the third is the last of the orbit and BC0 relocks it
  uint32_t lost_before = counter(bench, dct::kMonLaneLost, "LANE_LOST");
  int lost_lane = pick(rng, 0, lanes - 1);
  int kept_lane = (lost_lane + 1 + pick(rng, 0, lanes - 2)) % lanes;
  uint64_t orbit = (bench.current_crossing() / kOrbit + 1) * kOrbit;
  for (uint64_t k = orbit + 3; k < orbit + 6; ++k) driver.inject(lost_lane, k, LaneError::kCrc);
  for (uint64_t k = orbit + kOrbit - 3; k < orbit + kOrbit; ++k) driver.inject(kept_lane, k, LaneError::kCrc);
  bench.run_until([&] { return bench.cycle() > bench.crossing_phase0(orbit + kOrbit + 2); }, 9 * 60, "the lane losses");
  expect_equal(bench, "LANE_LOST", counter(bench, dct::kMonLaneLost, "LANE_LOST"), lost_before + 1);
  uint32_t lost_field = read_exact(bench, static_cast<uint16_t>(DCT_REG_MON_LANE(lost_lane)), "a LANE register");
  uint32_t kept_field = read_exact(bench, static_cast<uint16_t>(DCT_REG_MON_LANE(kept_lane)), "a LANE register");
  expect_equal(bench, "LOST field of the unaligned lane", DCT_MON_LANE_LOST(lost_field), 1);
  expect_equal(bench, "LOST field of the lane relocked at BC0", DCT_MON_LANE_LOST(kept_field), 0);
  if (!(bench.read(DCT_REG_MON_STATUS) & DCT_MON_ALIGN_LOST)) bench.error("ALIGN_LOST not set after a loss");

  // a masked lane is still checked, and every crossing with it has LANE_BAD
  int masked = pick(rng, 0, lanes - 1);
  uint64_t mask = uint64_t{1} << masked;
  uint32_t out_before = counter(bench, dct::kMonOutLaneBad, "OUT_LANE_BAD");
  uint32_t masked_before = DCT_MON_LANE_BAD(bench.read(static_cast<uint16_t>(DCT_REG_MON_LANE(masked))));
  bench.write(DCT_REG_LANE_MASK_LO, static_cast<uint32_t>(mask));
  bench.write(DCT_REG_LANE_MASK_HI, static_cast<uint32_t>(mask >> 32));
  uint64_t masked_error = bench.current_crossing() + 4;
  driver.inject(masked, masked_error, LaneError::kMarker);
  bench.run_crossings(12);
  bench.write(DCT_REG_LANE_MASK_LO, 0);
  bench.write(DCT_REG_LANE_MASK_HI, 0);
  bench.run_crossings(12);
  uint32_t masked_after = DCT_MON_LANE_BAD(read_exact(bench, static_cast<uint16_t>(DCT_REG_MON_LANE(masked)), "a LANE register"));
  expect_equal(bench, "BAD field of a masked lane with one bad frame", masked_after, masked_before + 1);
  uint32_t out_after = counter(bench, dct::kMonOutLaneBad, "OUT_LANE_BAD");
  if (out_after < out_before + 10) bench.error("OUT_LANE_BAD did not count the crossings with a masked lane");

  // LANE_BAD is the sum of the BAD fields
  uint64_t sum = 0;
  for (int lane = 0; lane < lanes; ++lane)
    sum += DCT_MON_LANE_BAD(read_exact(bench, static_cast<uint16_t>(DCT_REG_MON_LANE(lane)), "a LANE register"));
  expect_equal(bench, "LANE_BAD against the sum of the BAD fields", counter(bench, dct::kMonLaneBad, "LANE_BAD"), sum);

  // a resync unaligns every lane and counts no loss
  uint32_t lost = counter(bench, dct::kMonLaneLost, "LANE_LOST");
  bench.write(DCT_REG_LINK_CTRL, DCT_LINK_CTRL_RESYNC);
  bench.wait_lock();
  bench.run_crossings(4);
  expect_equal(bench, "LANE_LOST after a resync", counter(bench, dct::kMonLaneLost, "LANE_LOST"), lost);

  // a random mixture, checked by the model alone
  const LaneError mixture[] = {LaneError::kCrc,       LaneError::kMarker,    LaneError::kBcn,
                               LaneError::kLaneId,    LaneError::kValidDrop, LaneError::kBc0Wrong,
                               LaneError::kBc0Missing, LaneError::kGarbage};
  for (int i = 0; i < 30; ++i)
    driver.inject(pick(rng, 0, lanes - 1), bench.current_crossing() + 3 + pick(rng, 0, 40), mixture[rng() % 8]);
  for (int i = 0; i < 12; ++i) {
    bench.run_crossings(4);
    for (int id = dct::kMonLaneCrc; id <= dct::kMonLaneBad; ++id) bench.read(counter_address(id));
    bench.read(static_cast<uint16_t>(DCT_REG_MON_LANE(pick(rng, 0, lanes - 1))));
    bench.read(DCT_REG_MON_STATUS);
  }
  bench.run_crossings(crossings(bench, 10));
}

// irq with the mask and W1C, a W1C or MON_CLEAR that meets a new event, read timing
void test_mon_irq(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int lanes = bench.lanes().lanes();
  start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 4, 2); });
  LaneDriver& driver = bench.lanes();

  // SLVERR raises its bit, irq follows the enable
  bench.write(DCT_REG_MON_ENABLE, DCT_MON_SLVERR);
  bench.run(6);
  if (bench.irq()) bench.error("irq high with nothing set");
  bench.expect_write(DCT_REG_ID, 0, true, "write to ID");
  bench.run(5);
  if (!bench.irq()) bench.error("irq low after an enabled SLVERR");
  expect_equal(bench, "PENDING after SLVERR", read_exact(bench, DCT_REG_MON_PENDING, "PENDING"), DCT_MON_SLVERR);
  bench.write(DCT_REG_MON_ENABLE, 0);
  bench.run(3);
  if (bench.irq()) bench.error("irq high after the enable was cleared");
  expect_equal(bench, "STATUS keeps SLVERR while disabled", read_exact(bench, DCT_REG_MON_STATUS, "STATUS") & DCT_MON_SLVERR,
               DCT_MON_SLVERR);
  expect_equal(bench, "PENDING while disabled", read_exact(bench, DCT_REG_MON_PENDING, "PENDING"), 0);
  bench.write(DCT_REG_MON_ENABLE, kAllStatus);
  bench.run(3);
  if (!bench.irq()) bench.error("irq low after the enable was set again");
  // W1C in a byte that is not strobed does nothing
  bench.write(DCT_REG_MON_STATUS, DCT_MON_SLVERR, 0x1);
  bench.run(3);
  if (!bench.irq()) bench.error("W1C without the strobe of its byte cleared SLVERR");
  bench.write(DCT_REG_MON_STATUS, kAllStatus);
  bench.run(3);
  if (bench.irq()) bench.error("irq high after every status bit was cleared");
  expect_equal(bench, "STATUS after W1C of every bit", read_exact(bench, DCT_REG_MON_STATUS, "STATUS"), 0);
  bench.write(DCT_REG_MON_ENABLE, DCT_MON_LANE_ERROR);

  // one lane error in crossing k, E = P0(k); pick the access cycle of each transfer
  auto lane_error = [&](int count) {
    uint64_t k = bench.current_crossing() + 5;
    while (driver.bcn(k) == 0) ++k;
    std::set<int> chosen;
    while (static_cast<int>(chosen.size()) < count) chosen.insert(pick(rng, 0, lanes - 1));
    for (int lane : chosen) driver.inject(lane, k, LaneError::kCrc);
    return bench.crossing_phase0(k);
  };

  // read timing: access P0 + 1 does not see the event, P0 + 2 does
  uint32_t before = counter(bench, dct::kMonLaneCrc, "LANE_CRC");
  uint64_t phase0 = lane_error(1);
  ApbSeen early = bench.apb_at(phase0 + 1, DCT_REG_MON_LANE_CRC, false);
  ApbSeen late = bench.apb_at(bench.cycle() + 1 > phase0 + 2 ? bench.cycle() + 1 : phase0 + 2, DCT_REG_MON_LANE_CRC, false);
  expect_equal(bench, "LANE_CRC read with access P0 + 1", early.rdata, before);
  expect_equal(bench, "LANE_CRC read after the event", late.rdata, before + 1);
  phase0 = lane_error(1);
  late = bench.apb_at(phase0 + 2, DCT_REG_MON_LANE_CRC, false);
  expect_equal(bench, "LANE_CRC read with access P0 + 2", late.rdata, before + 2);
  // irq rises in P0 + 4 (the testbench checks every cycle against the model)
  bench.run(6);
  if (!bench.irq()) bench.error("irq low after an enabled lane error");

  // W1C with access P0 + 1 meets the event and keeps the bit; P0 + 2 clears it
  bench.write(DCT_REG_MON_STATUS, DCT_MON_LANE_ERROR);
  bench.run_crossings(2);
  phase0 = lane_error(1);
  bench.apb_at(phase0 + 1, DCT_REG_MON_STATUS, true, DCT_MON_LANE_ERROR);
  expect_equal(bench, "LANE_ERROR after a W1C that met its event",
               read_exact(bench, DCT_REG_MON_STATUS, "STATUS") & DCT_MON_LANE_ERROR, DCT_MON_LANE_ERROR);
  if (!bench.irq()) bench.error("irq low after a W1C that met a new event");
  bench.write(DCT_REG_MON_STATUS, DCT_MON_LANE_ERROR);
  bench.run_crossings(2);
  phase0 = lane_error(1);
  bench.apb_at(phase0 + 2, DCT_REG_MON_STATUS, true, DCT_MON_LANE_ERROR);
  expect_equal(bench, "LANE_ERROR after a W1C one cycle later",
               read_exact(bench, DCT_REG_MON_STATUS, "STATUS") & DCT_MON_LANE_ERROR, 0);
  if (bench.irq()) bench.error("irq high after a W1C that came after the event");

  // MON_CLEAR with access P0 + 1 keeps the events of that crossing, P0 + 2 drops them
  int many = pick(rng, 3, lanes);
  phase0 = lane_error(many);
  bench.apb_at(phase0 + 1, DCT_REG_MON_CLEAR, true, DCT_MON_CLEAR_COUNTERS);
  expect_equal(bench, "LANE_CRC after a clear that met the increment", counter(bench, dct::kMonLaneCrc, "LANE_CRC"),
               static_cast<uint32_t>(many));
  expect_equal(bench, "LANE_BAD after a clear that met the increment", counter(bench, dct::kMonLaneBad, "LANE_BAD"),
               static_cast<uint32_t>(many));
  phase0 = lane_error(many);
  bench.apb_at(phase0 + 2, DCT_REG_MON_CLEAR, true, DCT_MON_CLEAR_COUNTERS);
  expect_equal(bench, "LANE_CRC after a clear one cycle later", counter(bench, dct::kMonLaneCrc, "LANE_CRC"), 0);
  // a write of MON_CLEAR without bit 0, or without the strobe of byte 0, clears nothing
  lane_error(1);
  bench.run_crossings(8);
  bench.write(DCT_REG_MON_CLEAR, 0xFFFFFFFEu);
  bench.write(DCT_REG_MON_CLEAR, DCT_MON_CLEAR_COUNTERS, 0xE);
  expect_equal(bench, "LANE_CRC after clears that do not act", counter(bench, dct::kMonLaneCrc, "LANE_CRC"), 1);
  expect_equal(bench, "MON_CLEAR reads 0", read_exact(bench, DCT_REG_MON_CLEAR, "MON_CLEAR"), 0);

  // the enable toggled around a set bit
  bench.write(DCT_REG_MON_ENABLE, 0);
  bench.run(4);
  if (bench.irq()) bench.error("irq high with everything disabled");
  bench.write(DCT_REG_MON_ENABLE, DCT_MON_LANE_ERROR, 0x1);
  bench.run(4);
  if (!bench.irq()) bench.error("irq low after enabling a set bit");
  bench.write(DCT_REG_MON_ENABLE, 0xFFFFFFFFu, 0x2);
  uint32_t enable = read_exact(bench, DCT_REG_MON_ENABLE, "ENABLE");
  expect_equal(bench, "ENABLE after a write of byte 1", enable, DCT_MON_LANE_ERROR | 0xFF00u);

  // random status traffic against the model, irq checked in every cycle
  for (int i = 0; i < 40; ++i) {
    switch (rng() % 5) {
      case 0: lane_error(pick(rng, 1, 4)); break;
      case 1: bench.write(DCT_REG_MON_STATUS, static_cast<uint32_t>(rng()), static_cast<uint8_t>(pick(rng, 1, 15))); break;
      case 2: bench.write(DCT_REG_MON_ENABLE, static_cast<uint32_t>(rng()), static_cast<uint8_t>(pick(rng, 1, 15))); break;
      case 3: bench.write(DCT_REG_ID, 0); break;
      default: bench.read(DCT_REG_MON_PENDING); break;
    }
    bench.run(static_cast<uint64_t>(pick(rng, 0, 30)));
    bench.read(DCT_REG_MON_STATUS);
  }
  bench.run_crossings(crossings(bench, 10));
}

// Correctable and uncorrectable rows in both tables and banks, found by
// datapath, scrub and APB reads, in two rounds so that each bank is once
// active and once the shadow
void test_mon_memory(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int positions = bench.model().cal_positions();
  int jet_rows = core * 4;
  int jet_eta = pick(rng, 0, core - 1);
  auto avoid_phi = std::make_shared<int>(-1);
  start(bench, [&rng, core, jet_eta, avoid_phi](uint64_t) { return single_jet_grid(core, rng, jet_eta, *avoid_phi); });
  bench.write(DCT_REG_MON_ENABLE, kAllStatus & ~DCT_MON_SLVERR);
  const int cal_row = 6;  // SRAM row of the CAL rows we upset, read in phase 6

  for (int round = 0; round < 2; ++round) {
    wait_drain(bench);
    int active = bench.model().active_bank();
    int shadow = 1 - active;
    int cal_active = (active ? dct::kSramCalB : dct::kSramCalA);
    int cal_shadow = (shadow ? dct::kSramCalB : dct::kSramCalA);
    int jet_active = (active ? dct::kSramJetB : dct::kSramJetA);
    int jet_shadow = (shadow ? dct::kSramJetB : dct::kSramJetA);
    std::string bank_name = std::string(" (round ") + std::to_string(round) + ")";

    // a correctable upset in every CAL position of the active bank, all read in one cycle
    uint32_t wb_before = counter(bench, dct::kMonWbDone, "WB_DONE");
    uint32_t datapath_before = read_exact(bench, DCT_REG_MON_MEM_CORR(0, active, 0), "MEM_CORR datapath");
    bench.run_until([&] { return bench.model().phase() == 2; }, 40, "phase 2");
    for (int position = 0; position < positions; ++position)
      bench.flip(cal_active + position, cal_row, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
    wait_repairs(bench, 20);
    bench.run_crossings(2);
    uint32_t datapath = read_exact(bench, DCT_REG_MON_MEM_CORR(0, active, 0), "MEM_CORR datapath");
    if (datapath < datapath_before + positions)
      bench.error("MEM_CORR datapath grew by " + std::to_string(datapath - datapath_before) + " for " +
                  std::to_string(positions) + " corrected rows" + bank_name);
    expect_equal(bench, "WB_DONE after one upset in every CAL position" + bank_name,
                 counter(bench, dct::kMonWbDone, "WB_DONE"), wb_before + positions);
    bench.read(counter_address(dct::kMonWbDropped));
    bench.read(mem_address(false, 0, active, 1));

    // an uncorrectable active CAL row: once per crossing from the datapath, once per 16 crossings from the scrubber
    int ue_position = pick(rng, 0, positions - 1);
    // A seed on a tower of this row would be masked and read no JET row, so
    // the jet keeps off its towers for the JET count below.
    *avoid_phi = cal_row_phi(bench, cal_row * positions + ue_position, 4 + jet_eta);
    uncorrectable_at_phase(bench, cal_active + ue_position, cal_row);
    // past the output latency, so that every crossing in the window has its frame out too
    bench.run_crossings(12);
    uint64_t first = bench.cycle() + 2;
    uint32_t ue_datapath = bench.apb_at(first, static_cast<uint16_t>(DCT_REG_MON_MEM_UE(0, active, 0)), false).rdata;
    uint32_t ue_scrub = bench.apb_at(first + 8, static_cast<uint16_t>(DCT_REG_MON_MEM_UE(0, active, 1)), false).rdata;
    uint32_t out_ue = bench.apb_at(first + 16, DCT_REG_MON_OUT_MEM_UE, false).rdata;
    const int span = 32;
    uint64_t second = first + 9 * span;
    uint32_t ue_datapath2 = bench.apb_at(second, static_cast<uint16_t>(DCT_REG_MON_MEM_UE(0, active, 0)), false).rdata;
    uint32_t ue_scrub2 = bench.apb_at(second + 8, static_cast<uint16_t>(DCT_REG_MON_MEM_UE(0, active, 1)), false).rdata;
    uint32_t out_ue2 = bench.apb_at(second + 16, DCT_REG_MON_OUT_MEM_UE, false).rdata;
    expect_equal(bench, "datapath MEM_UE over 32 crossings" + bank_name, ue_datapath2 - ue_datapath, span);
    expect_equal(bench, "scrub MEM_UE over 32 crossings" + bank_name, ue_scrub2 - ue_scrub, span / 16);
    expect_equal(bench, "OUT_MEM_UE over 32 crossings" + bank_name, out_ue2 - out_ue, span);
    uint32_t status = bench.read(DCT_REG_MON_STATUS);
    uint32_t cal_ue_bit = active ? DCT_MON_CAL_UE_B : DCT_MON_CAL_UE_A;
    if (!(status & cal_ue_bit)) bench.error("CAL_UE status bit of the active bank not set" + bank_name);
    // an APB read of it returns SLVERR and counts as an APB read
    uint32_t apb_ue = read_exact(bench, DCT_REG_MON_MEM_UE(0, active, 2), "MEM_UE APB");
    int ue_table_row = cal_row * positions + ue_position;
    if (!bench.apb(static_cast<uint16_t>(DCT_WIN_CAL(active) + 32 * ue_table_row), false).slverr)
      bench.error("read of an uncorrectable active row without SLVERR");
    expect_equal(bench, "MEM_UE APB after reading the active row" + bank_name,
                 read_exact(bench, DCT_REG_MON_MEM_UE(0, active, 2), "MEM_UE APB"), apb_ue + 1);

    // shadow CAL: a correctable row found by the scrubber, another read over APB first
    int scrub_position = (ue_position + 1) % positions;
    int apb_position = (ue_position + 2) % positions;
    // scrub counters may carry an open count from earlier rounds, so only their growth is fixed
    uint32_t scrub_corr = bench.read(DCT_REG_MON_MEM_CORR(0, shadow, 1));
    uint32_t apb_corr = read_exact(bench, DCT_REG_MON_MEM_CORR(0, shadow, 2), "MEM_CORR APB");
    wb_before = counter(bench, dct::kMonWbDone, "WB_DONE");
    flip_at_phase(bench, cal_shadow + scrub_position, cal_row, 9 * pick(rng, 0, 27) + pick(rng, 0, 7));
    flip_at_phase(bench, cal_shadow + apb_position, cal_row, 9 * pick(rng, 0, 27) + 8);
    int apb_table_row = cal_row * positions + apb_position;
    uint32_t word = bench.read(static_cast<uint16_t>(DCT_WIN_CAL(shadow) + 32 * apb_table_row + 4 * pick(rng, 0, 6)));
    (void)word;
    expect_equal(bench, "MEM_CORR APB after reading a corrected shadow row" + bank_name,
                 read_exact(bench, DCT_REG_MON_MEM_CORR(0, shadow, 2), "MEM_CORR APB"), apb_corr + 1);
    wait_repairs(bench, 2 * 16 + 4);
    bench.run_crossings(2);
    expect_equal(bench, "MEM_CORR scrub of the shadow bank" + bank_name, bench.read(DCT_REG_MON_MEM_CORR(0, shadow, 1)),
                 scrub_corr + 2);
    expect_equal(bench, "WB_DONE after two scrubbed shadow rows" + bank_name, counter(bench, dct::kMonWbDone, "WB_DONE"),
                 wb_before + 2);

    // shadow CAL: an uncorrectable row read by the scrubber every 16 crossings, then by APB, then cleared
    int shadow_ue_position = (ue_position + 3) % positions;
    uncorrectable_at_phase(bench, cal_shadow + shadow_ue_position, cal_row);
    bench.run_crossings(2);
    first = bench.cycle() + 2;
    uint32_t shadow_scrub = bench.apb_at(first, static_cast<uint16_t>(DCT_REG_MON_MEM_UE(0, shadow, 1)), false).rdata;
    uint32_t shadow_scrub2 =
        bench.apb_at(first + 9 * 48, static_cast<uint16_t>(DCT_REG_MON_MEM_UE(0, shadow, 1)), false).rdata;
    expect_equal(bench, "scrub MEM_UE of a shadow CAL row over 48 crossings" + bank_name, shadow_scrub2 - shadow_scrub, 3);
    int shadow_ue_row = cal_row * positions + shadow_ue_position;
    uint16_t shadow_address = static_cast<uint16_t>(DCT_WIN_CAL(shadow) + 32 * shadow_ue_row);
    uint32_t shadow_apb = read_exact(bench, DCT_REG_MON_MEM_UE(0, shadow, 2), "MEM_UE APB");
    if (!bench.apb(shadow_address, false).slverr) bench.error("read of an uncorrectable shadow row without SLVERR");
    bench.expect_write(shadow_address, 0x5A5A5A5A, true, "write to an uncorrectable shadow row");
    expect_equal(bench, "MEM_UE APB after a read and a write of the shadow row" + bank_name,
                 read_exact(bench, DCT_REG_MON_MEM_UE(0, shadow, 2), "MEM_UE APB"), shadow_apb + 2);
    bench.expect_write(DCT_REG_TABLE_CLEAR, DCT_TABLE_CLEAR_ROW | (shadow ? DCT_TABLE_CLEAR_BANK_B : 0) | shadow_ue_row,
                       false, "ROW clear of the shadow row");

    // JET rows: the active one under the jet, the shadow ones for the scrubber
    int jet_row = 8 * jet_eta + 1;  // code 12
    int jet_sram = jet_active + jet_row / jet_rows;
    int jet_index = jet_row % jet_rows;
    uint32_t jet_corr = read_exact(bench, DCT_REG_MON_MEM_CORR(1, active, 0), "JET MEM_CORR datapath");
    bench.flip(jet_sram, jet_index, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
    wait_repairs(bench, 2 * jet_rows + 4);
    bench.run_crossings(12);
    uint32_t jet_corr2 = bench.read(DCT_REG_MON_MEM_CORR(1, active, 0));
    uint32_t jet_scrub = bench.read(DCT_REG_MON_MEM_CORR(1, active, 1));
    if (jet_corr2 == jet_corr && jet_scrub == 0) bench.error("corrected active JET row counted nowhere" + bank_name);

    make_uncorrectable(bench, jet_sram, jet_index);
    bench.run_crossings(12);
    uint64_t window = next_jet_window(bench);
    uint32_t jet_ue =
        bench.apb_at(after_jet_reads(bench, window), static_cast<uint16_t>(DCT_REG_MON_MEM_UE(1, active, 0)), false).rdata;
    uint32_t jet_ue2 = bench.apb_at(after_jet_reads(bench, window + 24),
                                    static_cast<uint16_t>(DCT_REG_MON_MEM_UE(1, active, 0)), false)
                           .rdata;
    expect_equal(bench, "datapath MEM_UE of the JET row under the jet over 24 crossings" + bank_name, jet_ue2 - jet_ue, 24);
    uint32_t jet_ue_bit = active ? DCT_MON_JET_UE_B : DCT_MON_JET_UE_A;
    if (!(bench.read(DCT_REG_MON_STATUS) & jet_ue_bit)) bench.error("JET_UE status bit not set" + bank_name);

    int jet_position = pick(rng, 0, 1);
    int jet_shadow_row = pick(rng, 0, jet_rows - 1);
    uint32_t jet_shadow_scrub = bench.read(DCT_REG_MON_MEM_CORR(1, shadow, 1));
    flip_at_phase(bench, jet_shadow + jet_position, jet_shadow_row, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
    uint32_t jet_apb = read_exact(bench, DCT_REG_MON_MEM_CORR(1, shadow, 2), "JET MEM_CORR APB");
    bench.read(static_cast<uint16_t>(DCT_WIN_JET(shadow) + 32 * (jet_position * jet_rows + jet_shadow_row)));
    expect_equal(bench, "MEM_CORR APB after reading a corrected shadow JET row" + bank_name,
                 read_exact(bench, DCT_REG_MON_MEM_CORR(1, shadow, 2), "JET MEM_CORR APB"), jet_apb + 1);
    wait_repairs(bench, 2 * jet_rows + 4);
    bench.run_crossings(2);
    expect_equal(bench, "scrub MEM_CORR of a shadow JET row" + bank_name, bench.read(DCT_REG_MON_MEM_CORR(1, shadow, 1)),
                 jet_shadow_scrub + 1);
    uncorrectable_at_phase(bench, jet_shadow + 1 - jet_position, jet_shadow_row);
    bench.run_crossings(2);
    first = bench.cycle() + 2;
    uint32_t jet_shadow_ue = bench.apb_at(first, static_cast<uint16_t>(DCT_REG_MON_MEM_UE(1, shadow, 1)), false).rdata;
    uint32_t jet_shadow_ue2 =
        bench.apb_at(first + 9 * 2 * jet_rows, static_cast<uint16_t>(DCT_REG_MON_MEM_UE(1, shadow, 1)), false).rdata;
    expect_equal(bench, "scrub MEM_UE of a shadow JET row over one scrub cycle" + bank_name,
                 jet_shadow_ue2 - jet_shadow_ue, 1);
    int jet_shadow_table_row = (1 - jet_position) * jet_rows + jet_shadow_row;
    uint32_t jet_apb_ue = read_exact(bench, DCT_REG_MON_MEM_UE(1, shadow, 2), "JET MEM_UE APB");
    if (!bench.apb(static_cast<uint16_t>(DCT_WIN_JET(shadow) + 32 * jet_shadow_table_row + 4), false).slverr)
      bench.error("read of an uncorrectable shadow JET row without SLVERR");
    expect_equal(bench, "MEM_UE APB after reading an uncorrectable shadow JET row" + bank_name,
                 read_exact(bench, DCT_REG_MON_MEM_UE(1, shadow, 2), "JET MEM_UE APB"), jet_apb_ue + 1);
    bench.expect_write(DCT_REG_TABLE_CLEAR,
                       DCT_TABLE_CLEAR_ROW | DCT_TABLE_CLEAR_JET | (shadow ? DCT_TABLE_CLEAR_BANK_B : 0) | jet_shadow_table_row,
                       false, "ROW clear of the shadow JET row");

    // the write-back identity: corrected datapath and scrub reads = WB_DONE + WB_DROPPED, nothing pending
    bench.run_crossings(4);
    uint64_t corrected = 0;
    for (int table = 0; table < 2; ++table)
      for (int bank = 0; bank < 2; ++bank)
        for (int kind = 0; kind < 2; ++kind) corrected += bench.read(static_cast<uint16_t>(DCT_REG_MON_MEM_CORR(table, bank, kind)));
    uint64_t written = bench.read(DCT_REG_MON_WB_DONE) + bench.read(DCT_REG_MON_WB_DROPPED);
    expect_equal(bench, "corrected datapath and scrub reads against WB_DONE + WB_DROPPED" + bank_name, written, corrected);

    // swap, so that the rows with uncorrectable errors go to the shadow, and clear them there
    configure(bench, unity_config(core));
    wait_drain(bench);
    bench.expect_write(DCT_REG_TABLE_CLEAR, DCT_TABLE_CLEAR_BANK | (active ? DCT_TABLE_CLEAR_BANK_B : 0), false,
                       "BANK clear of the old active bank");
  }
  for (int i = 0; i < 60; ++i) bench.read(static_cast<uint16_t>(DCT_REG_MON_LANE_CRC + 4 * pick(rng, 0, 45)));
  bench.run_crossings(crossings(bench, 10));
}

// A jet seed on a tower whose active CAL row is uncorrectable is masked, so
// it is no seed and reads no JET row. The seed moves onto that tower in a
// random third of the crossings, and the JET row under the jet is
// uncorrectable, so its datapath MEM_UE moves in exactly the other crossings.
void test_mon_masked_seed(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int grid = core + 8;
  int jet_eta = pick(rng, 0, core - 1);
  int masked_phi = 4 + pick(rng, 0, core - 1);
  auto on_masked = std::make_shared<std::map<uint64_t, bool>>();
  start(bench, [&rng, core, grid, jet_eta, masked_phi, on_masked](uint64_t crossing) {
    bool masked = rng() % 3 == 0;
    (*on_masked)[crossing] = masked;
    if (!masked) return single_jet_grid(core, rng, jet_eta, masked_phi);
    Grid towers = empty_grid(core);
    towers[masked_phi * grid + 4 + jet_eta] = tower(100, 100);
    return towers;
  });
  wait_drain(bench);
  int active = bench.model().active_bank();

  // The CAL row of the masked tower, then the JET row of code 12 once no
  // crossing that read the CAL row clean is in flight. The model gives a
  // crossing in flight the outcomes of the upsets in the order they were
  // made, so upsets of both rows at once would leave out the crossing that
  // read the CAL row before them and the JET row after them.
  int cal_row = cal_row_of(bench, masked_phi, 4 + jet_eta);
  if (cal_row_phi(bench, cal_row, 4 + jet_eta) != masked_phi) bench.error("CAL row of the masked tower");
  int sram, index;
  bench.model().table_location(0, active, cal_row, sram, index);
  make_uncorrectable(bench, sram, index);
  bench.run_crossings(12);
  bench.model().table_location(1, active, 8 * jet_eta + 1, sram, index);
  make_uncorrectable(bench, sram, index);
  bench.note("masked tower at grid phi " + std::to_string(masked_phi) + " eta " + std::to_string(4 + jet_eta) +
             ", CAL row " + std::to_string(cal_row));
  bench.run_crossings(12);

  // one counter read after the JET reads of every crossing
  const int span = 24;
  uint64_t window = next_jet_window(bench);
  uint16_t address = static_cast<uint16_t>(DCT_REG_MON_MEM_UE(1, active, 0));
  uint32_t previous = bench.apb_at(after_jet_reads(bench, window), address, false).rdata;
  int masked_count = 0;
  for (uint64_t crossing = window + 1; crossing <= window + span; ++crossing) {
    uint64_t access = after_jet_reads(bench, crossing);
    uint32_t value = bench.apb_at(access, address, false).rdata;
    bool masked = on_masked->count(crossing) && on_masked->at(crossing);
    masked_count += masked;
    uint32_t wanted = masked ? 0 : 1;
    if (value - previous != wanted)
      bench.error("crossing " + std::to_string(crossing) + (masked ? " with the seed masked" : " with the seed clear") +
                  ": JET datapath MEM_UE moved by " + std::to_string(value - previous) + " by access " +
                  std::to_string(access));
    previous = value;
  }
  bench.note(std::to_string(masked_count) + " of " + std::to_string(span) + " crossings had the seed masked");
  if (masked_count == 0 || masked_count == span) bench.error("the window needs crossings of both kinds");
  bench.run_crossings(crossings(bench, 10));
}

void run_to(Bench& bench, uint64_t cycle) {
  if (bench.cycle() > cycle) bench.error("test ran past cycle " + std::to_string(cycle));
  if (bench.cycle() < cycle) bench.run(cycle - bench.cycle());
}

// A correctable shadow CAL row is scrubbed in a phase 8 X and written back in
// X + 9, and a second upset of the row lands in X + 1 to X + 8. The write-back
// restores the codeword that the read at X corrected, so the second upset is
// overwritten unread and the scrubber counts the row once. A probe upset of
// the row finds the scrubber's turn first, and the row's next scrub read
// comes 17 phase 8s later: the write-back, then 16 scrub reads.
void test_mon_scrub_late_upset(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int positions = bench.model().cal_positions();
  start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  wait_drain(bench);
  int shadow = bench.shadow_bank();
  uint16_t scrub_corr = static_cast<uint16_t>(DCT_REG_MON_MEM_CORR(0, shadow, 1));
  uint16_t scrub_ue = static_cast<uint16_t>(DCT_REG_MON_MEM_UE(0, shadow, 1));
  auto phase8 = [&bench](uint64_t crossing) { return bench.crossing_phase0(crossing) + 8; };

  for (int round = 0; round < 6; ++round) {
    std::string name = " (round " + std::to_string(round) + ")";
    int position = pick(rng, 0, positions - 1);
    int row = pick(rng, 0, 7);
    int sram = (shadow ? dct::kSramCalB : dct::kSramCalA) + position;
    int symbol = pick(rng, 0, 27);

    // probe: a read with access X + 8 holds the scrub reads up to X
    uint32_t corrected = read_exact(bench, scrub_corr, "scrub MEM_CORR");
    uint32_t ue = read_exact(bench, scrub_ue, "scrub MEM_UE");
    uint32_t written = read_exact(bench, DCT_REG_MON_WB_DONE, "WB_DONE");
    bench.flip(sram, row, 9 * symbol + pick(rng, 0, 7));
    uint64_t crossing = bench.current_crossing() - 4;
    while (phase8(crossing) < bench.cycle()) ++crossing;
    uint64_t found = 0;
    for (int tries = 0; tries < 20 && !found; ++tries, ++crossing) {
      if (bench.apb_at(phase8(crossing) + 8, scrub_corr, false).rdata != corrected) found = phase8(crossing);
    }
    if (!found) {
      bench.error("the scrubber did not find the probe upset" + name);
      return;
    }
    if (!bench.model().row_is_clean(sram, row)) bench.error("probe row not written back in X + 9" + name);

    // The next scrub read of the row, an upset before it and one after it.
    // Half the rounds put the first upset right after the probe's
    // write-back, so that it waits a whole scrub pass for that read.
    uint64_t read = found + 9 * 17;
    uint64_t earliest = bench.cycle() + 1;
    uint64_t first = round % 4 < 2 ? earliest + static_cast<uint64_t>(pick(rng, 0, 4))
                                   : static_cast<uint64_t>(pick(rng, static_cast<int>(earliest), static_cast<int>(read - 1)));
    int late = pick(rng, 1, 8);
    bool uncorrectable = round % 2 == 1;
    int bit = 9 * symbol + pick(rng, 0, 7);
    int second = uncorrectable ? 9 * ((symbol + pick(rng, 1, 27)) % 28) + pick(rng, 0, 7)
                               : (bit / 9) * 9 + (bit % 9 + pick(rng, 1, 7)) % 8;
    run_to(bench, first);
    bench.flip(sram, row, bit);
    run_to(bench, read + static_cast<uint64_t>(late));
    bench.flip(sram, row, second);
    bench.note("scrub read of SRAM " + std::to_string(sram) + " row " + std::to_string(row) + " in " +
               std::to_string(read) + ", upsets in " + std::to_string(first) + " and " + std::to_string(read + late) +
               (uncorrectable ? ", the second uncorrectable" : ""));
    run_to(bench, read + 10);
    if (!bench.model().row_is_clean(sram, row)) bench.error("row not restored by the write-back in X + 9" + name);

    // the probe and the first upset, one scrub read and one write-back each
    bench.run_crossings(2);
    expect_equal(bench, "scrub MEM_CORR over the probe and the two upsets" + name,
                 read_exact(bench, scrub_corr, "scrub MEM_CORR"), corrected + 2);
    expect_equal(bench, "scrub MEM_UE over the probe and the two upsets" + name, read_exact(bench, scrub_ue, "scrub MEM_UE"),
                 ue);
    expect_equal(bench, "WB_DONE over the probe and the two upsets" + name,
                 read_exact(bench, DCT_REG_MON_WB_DONE, "WB_DONE"), written + 2);
    bench.run(static_cast<uint64_t>(pick(rng, 0, 40)));
  }
  bench.run_crossings(crossings(bench, 10));
}

// Results of commits and rollbacks, each reason once
void test_mon_commit(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  bench.write(DCT_REG_MON_ENABLE, DCT_MON_COMMIT_FAILED);
  std::vector<uint32_t> wanted(8, 0);
  wanted[DCT_RESULT_OK] = 1;
  auto check = [&](const std::string& what) {
    bench.run(40);
    for (uint32_t code = 1; code <= 7; ++code)
      expect_equal(bench, "RESULT " + std::to_string(code) + " after " + what,
                   read_exact(bench, static_cast<uint16_t>(DCT_REG_MON_RESULT(code)), "a RESULT counter"), wanted[code]);
  };
  check("the first commit");

  Config config = random_config(rng, core);
  bench.load_shadow(config, 4);
  bool ue = false;
  uint32_t crc = bench.model().walk_crc(bench.shadow_bank(), ue);

  bench.write(DCT_REG_COMMIT_CRC, crc ^ 1u);
  bench.write(DCT_REG_COMMIT_ORBIT, (bench.read(DCT_REG_ORBIT) + 10) & 0xFFFFFF);
  bench.write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_COMMIT);
  if (bench.wait_commit_result(300) != DCT_RESULT_MISMATCH) bench.error("wrong checksum did not fail with MISMATCH");
  ++wanted[DCT_RESULT_MISMATCH];
  check("MISMATCH");
  if (!bench.irq()) bench.error("irq low after a failed commit with COMMIT_FAILED enabled");
  bench.write(DCT_REG_MON_STATUS, DCT_MON_COMMIT_FAILED);

  bench.write(DCT_REG_COMMIT_CRC, crc);
  bench.write(DCT_REG_COMMIT_ORBIT, bench.read(DCT_REG_ORBIT));
  bench.write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_COMMIT);
  if (bench.wait_commit_result(300) != DCT_RESULT_PAST) bench.error("current orbit did not fail with PAST");
  ++wanted[DCT_RESULT_PAST];
  check("PAST");

  bench.write(DCT_REG_COMMIT_ORBIT, (bench.read(DCT_REG_ORBIT) + 20) & 0xFFFFFF);
  bench.write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_COMMIT);
  bench.run_crossings(3);
  bench.expect_write(DCT_REG_COMMIT_ORBIT, 0, true, "COMMIT_ORBIT while a commit is pending");
  bench.expect_write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_CANCEL, false, "CANCEL");
  if (bench.wait_commit_result(300) != DCT_RESULT_CANCELLED) bench.error("CANCEL did not give CANCELLED");
  ++wanted[DCT_RESULT_CANCELLED];
  check("CANCELLED");

  bench.write(DCT_REG_COMMIT_ORBIT, (bench.read(DCT_REG_ORBIT) + 20) & 0xFFFFFF);
  bench.write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_COMMIT);
  bench.run_crossings(3);
  bench.write(DCT_REG_LINK_CTRL, DCT_LINK_CTRL_RESYNC);
  if (bench.wait_commit_result(300) != DCT_RESULT_RESYNC) bench.error("resync did not give RESYNC");
  ++wanted[DCT_RESULT_RESYNC];
  bench.wait_lock();
  check("RESYNC");

  // an uncorrectable shadow row found by the walk, counted as an APB read
  int shadow = bench.shadow_bank();
  int row = pick(rng, 0, bench.model().table_rows(0) - 1);
  int sram, index;
  bench.model().table_location(0, shadow, row, sram, index);
  make_uncorrectable(bench, sram, index);
  uint32_t walk_ue = bench.read(DCT_REG_MON_MEM_UE(0, shadow, 2));
  if (bench.commit(0, false) != DCT_RESULT_UE) bench.error("uncorrectable shadow row did not fail with UE");
  ++wanted[DCT_RESULT_UE];
  check("UE");
  if (bench.read(DCT_REG_MON_MEM_UE(0, shadow, 2)) < walk_ue + 1) bench.error("the walk's uncorrectable row was not counted");
  bench.expect_write(DCT_REG_TABLE_CLEAR, DCT_TABLE_CLEAR_ROW | (shadow ? DCT_TABLE_CLEAR_BANK_B : 0) | row, false, "ROW clear");
  for (int w = 0; w < 7; ++w)
    bench.expect_write(static_cast<uint16_t>(DCT_WIN_CAL(shadow) + 32 * row + 4 * w),
                       get_bits(config.cal[row], 32 * w, w == 6 ? 30 : 32), false, "rewrite of the cleared row");

  bench.write(DCT_REG_MON_ENABLE, DCT_MON_COMMIT_DONE | DCT_MON_ROLLBACK_DONE);
  if (bench.commit() != DCT_RESULT_OK) bench.error("commit after the failures");
  ++wanted[DCT_RESULT_OK];
  check("OK");
  if (!bench.irq()) bench.error("irq low after a swap with COMMIT_DONE enabled");
  bench.write(DCT_REG_MON_STATUS, kAllStatus);
  bench.run_crossings(12);

  bench.expect_write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_ROLLBACK, false, "ROLLBACK");
  bench.run_crossings(2 * kOrbit + 2);
  if (DCT_CFG_STATUS_RESULT(bench.status()) != DCT_RESULT_ROLLBACK) bench.error("rollback did not finish");
  ++wanted[DCT_RESULT_ROLLBACK];
  check("ROLLBACK");
  if (!(bench.read(DCT_REG_MON_STATUS) & DCT_MON_ROLLBACK_DONE)) bench.error("ROLLBACK_DONE not set");
  bench.run_crossings(12);

  // a rollback cancelled before its BC0 counts as CANCELLED
  uint64_t bc0 = (bench.current_crossing() / kOrbit + 1) * kOrbit;
  bench.run_until([&] { return bench.current_crossing() >= bc0 + 2; }, 9 * 40, "the start of an orbit");
  bench.expect_write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_ROLLBACK, false, "ROLLBACK");
  bench.expect_write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_CANCEL, false, "CANCEL of the rollback");
  ++wanted[DCT_RESULT_CANCELLED];
  check("a cancelled rollback");
  bench.run_crossings(crossings(bench, 10));
}

// SLVERR responses of every kind, monitor registers among them
void test_mon_slverr(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int lanes = bench.lanes().lanes();
  start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  uint32_t info = read_exact(bench, DCT_REG_MON_INFO, "MON_INFO");
  expect_equal(bench, "MON_INFO", info, 32u | (16u << 8) | (static_cast<uint32_t>(lanes) << 16));
  uint32_t before = counter(bench, dct::kMonSlverr, "SLVERR");
  int active = bench.model().active_bank();
  struct Access {
    uint16_t address;
    bool write;
    const char* what;
  };
  std::vector<Access> refused = {
      {DCT_REG_ID, true, "write to ID"},
      {DCT_REG_BCN, true, "write to BCN"},
      {0x0300 + 4 * 40, false, "read past the LANE registers"},
      {static_cast<uint16_t>(DCT_REG_MON_LANE(lanes)), false, "read of the first unmapped LANE register"},
      {static_cast<uint16_t>(DCT_REG_MON_LANE(lanes)), true, "write of the first unmapped LANE register"},
      {0x0214, false, "read of 0x214"},
      {0x023C, true, "write of 0x23C"},
      {0x02F8, false, "read of 0x2F8"},
      {0x02FC, false, "read of 0x2FC"},
      {DCT_REG_MON_INFO, true, "write to MON_INFO"},
      {DCT_REG_MON_PENDING, true, "write to MON_PENDING"},
      {DCT_REG_MON_LANE_CRC, true, "write to a counter"},
      {DCT_REG_MON_SLVERR, true, "write to the SLVERR counter"},
      {static_cast<uint16_t>(DCT_REG_MON_LANE(0)), true, "write to LANE 0"},
      {0x0202, false, "misaligned monitor read"},
      {0x0205, true, "misaligned monitor write"},
      {static_cast<uint16_t>(DCT_WIN_CAL(active) + 64), true, "write to the active CAL bank"},
      {0x0300 + 4 * 60, true, "write past the LANE registers"},
  };
  std::shuffle(refused.begin(), refused.end(), rng);
  uint32_t count = 0;
  for (const Access& access : refused) {
    ApbSeen seen = bench.apb(access.address, access.write, static_cast<uint32_t>(rng()));
    if (!seen.slverr) bench.error(std::string(access.what) + " without SLVERR");
    ++count;
    if (rng() % 3 == 0) expect_equal(bench, "SLVERR counter", counter(bench, dct::kMonSlverr, "SLVERR"), before + count);
  }
  // mapped accesses that must not count
  bench.read(DCT_REG_MON_STATUS);
  bench.read(static_cast<uint16_t>(DCT_REG_MON_LANE(lanes - 1)));
  bench.read(DCT_REG_MON_OUT_LANE_BAD);
  bench.write(DCT_REG_MON_CLEAR, 0);
  bench.write(DCT_REG_MON_ENABLE, DCT_MON_SLVERR);
  expect_equal(bench, "SLVERR counter after the refused accesses", counter(bench, dct::kMonSlverr, "SLVERR"),
               before + count);
  if (!(read_exact(bench, DCT_REG_MON_STATUS, "STATUS") & DCT_MON_SLVERR)) bench.error("SLVERR status bit not set");
  bench.run(4);
  if (!bench.irq()) bench.error("irq low with SLVERR set and enabled");
  bench.write(DCT_REG_MON_CLEAR, DCT_MON_CLEAR_COUNTERS);
  expect_equal(bench, "SLVERR counter after MON_CLEAR", counter(bench, dct::kMonSlverr, "SLVERR"), 0);
  bench.expect_write(0x02F8, 0, true, "write of 0x2F8");
  expect_equal(bench, "SLVERR counter after one more", counter(bench, dct::kMonSlverr, "SLVERR"), 1);
  bench.run_crossings(crossings(bench, 10));
}

// Reset in mid-traffic: counters, status, enable and irq cleared, a counter read in the first cycle after reset
void test_mon_reset(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int lanes = bench.lanes().lanes();
  for (int round = 0; round < 2; ++round) {
    start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
    bench.write(DCT_REG_MON_ENABLE, kAllStatus);
    LaneDriver& driver = bench.lanes();
    for (uint64_t k = bench.current_crossing() + 3; k < bench.current_crossing() + 60; ++k)
      driver.inject(pick(rng, 0, lanes - 1), k, LaneError::kCrc);
    bench.expect_write(DCT_REG_ID, 0, true, "write to ID");
    bench.run_crossings(static_cast<uint64_t>(pick(rng, 8, 20)));
    if (!bench.irq()) bench.error("irq low before the reset");
    if (counter(bench, dct::kMonLaneCrc, "LANE_CRC") == 0) bench.error("no lane error counted before the reset");
    bench.run(static_cast<uint64_t>(pick(rng, 0, 8)));

    bench.assert_reset();
    bench.run(static_cast<uint64_t>(pick(rng, 2, 12)));
    if (bench.irq()) bench.error("irq high during reset");
    uint16_t first = round == 0 ? static_cast<uint16_t>(DCT_REG_MON_LANE_CRC) : static_cast<uint16_t>(DCT_REG_MON_STATUS);
    ApbSeen seen = bench.release_reset_with_access(first, false, 0);
    expect_equal(bench, "first monitor read after reset", seen.rdata, 0);
    if (seen.slverr) bench.error("first monitor read after reset returned SLVERR");
    bench.write(DCT_REG_ORBIT_LEN, kOrbit);
    expect_equal(bench, "ENABLE after reset", read_exact(bench, DCT_REG_MON_ENABLE, "ENABLE"), 0);
    // the rest against the model, while the lanes lock again
    for (int id = 0; id < dct::kMonWordCounters; ++id) bench.read(counter_address(id));
    bench.read(static_cast<uint16_t>(DCT_REG_MON_LANE(pick(rng, 0, lanes - 1))));
    bench.read(DCT_REG_MON_STATUS);
    bench.run_crossings(8);
  }
  bench.run_crossings(crossings(bench, 10));
}

// Scrub passes: one per 2 * CORE * 4 crossings for each bank when nothing delays the JET positions
void test_mon_scrub(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  uint64_t cycle = 2 * 4 * static_cast<uint64_t>(core);
  for (int i = 0; i < 3; ++i) {
    uint64_t first = bench.cycle() + 2;
    uint32_t a = bench.apb_at(first, DCT_REG_MON_SCRUB_PASS_A, false).rdata;
    uint32_t b = bench.apb_at(first + 8, DCT_REG_MON_SCRUB_PASS_B, false).rdata;
    uint32_t a2 = bench.apb_at(first + 9 * cycle, DCT_REG_MON_SCRUB_PASS_A, false).rdata;
    uint32_t b2 = bench.apb_at(first + 9 * cycle + 8, DCT_REG_MON_SCRUB_PASS_B, false).rdata;
    expect_equal(bench, "SCRUB_PASS_A over one scrub cycle", a2 - a, 1);
    expect_equal(bench, "SCRUB_PASS_B over one scrub cycle", b2 - b, 1);
    bench.run(static_cast<uint64_t>(pick(rng, 0, 200)));
  }
  // Find the event cycle of a pass of bank A from back-to-back reads, then
  // clear with access E + 1 (the pass is kept) and E + 2 (it is discarded) at
  // the next passes, which come exactly 9 * cycle later.
  uint32_t now_a = bench.read(DCT_REG_MON_SCRUB_PASS_A);
  uint64_t previous = bench.cycle();
  uint64_t found = 0;
  for (uint64_t limit = bench.cycle() + 9 * (cycle + 4); bench.cycle() < limit && !found;) {
    uint64_t access = bench.cycle() + 1;
    uint32_t value = bench.read(DCT_REG_MON_SCRUB_PASS_A);
    if (value != now_a) {
      // E lies in [previous access - 1, access - 2] and E - 6 starts a phase 8
      uint64_t phase8 = bench.model().last_phase8() + bench.model_base();
      for (uint64_t e = previous - 1; e + 2 <= access && !found; ++e) {
        if ((e - 6 + 9 * 1000 - phase8) % 9 == 0) found = e;
      }
    }
    previous = access;
  }
  if (!found) {
    bench.error("no scrub pass of bank A seen in one scrub cycle");
  } else {
    bench.note("scrub pass of bank A with E at cycle " + std::to_string(found));
    if (bench.options().verbose) {
      const auto& starts = bench.model().mon_phase8_starts();
      uint64_t count = 0;
      for (uint64_t start : starts) count += start + bench.model_base() <= found - 6;
      std::string text = "model phase 8 starts up to E - 6: " + std::to_string(count) + ", first";
      for (size_t i = 0; i < starts.size() && i < 40; ++i) text += " " + std::to_string(starts[i] + bench.model_base());
      bench.note(text);
    }
    uint64_t next = found + 9 * cycle;
    bench.apb_at(next + 1, DCT_REG_MON_CLEAR, true, DCT_MON_CLEAR_COUNTERS);
    expect_equal(bench, "SCRUB_PASS_A after a clear that met the pass", bench.read(DCT_REG_MON_SCRUB_PASS_A), 1);
    next += 9 * cycle;
    bench.apb_at(next + 2, DCT_REG_MON_CLEAR, true, DCT_MON_CLEAR_COUNTERS);
    expect_equal(bench, "SCRUB_PASS_A after a clear one cycle after the pass", bench.read(DCT_REG_MON_SCRUB_PASS_A), 0);
    next += 9 * cycle;
    bench.run_until([&] { return bench.cycle() > next + 4; }, 9 * (cycle + 4), "the next pass");
    expect_equal(bench, "SCRUB_PASS_A one pass after the clear", bench.read(DCT_REG_MON_SCRUB_PASS_A), 1);
  }

  // a clear does not restart a pass
  bench.write(DCT_REG_MON_CLEAR, DCT_MON_CLEAR_COUNTERS);
  bench.run_crossings(cycle + 2);
  uint32_t a = bench.read(DCT_REG_MON_SCRUB_PASS_A);
  uint32_t b = bench.read(DCT_REG_MON_SCRUB_PASS_B);
  if (a < 1 || a > 2 || b < 1 || b > 2) bench.error("scrub passes after a clear: A " + std::to_string(a) + " B " + std::to_string(b));
  bench.run_crossings(crossings(bench, 4));
}

// Random lane errors, upsets, SLVERR, W1C, enable and clear, every monitor register read against the model
void test_mon_random(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int lanes = bench.lanes().lanes();
  int positions = bench.model().cal_positions();
  int jet_rows = core * 4;
  start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 8, 4); });
  LaneDriver& driver = bench.lanes();
  wait_drain(bench);
  bench.write(DCT_REG_MON_ENABLE, static_cast<uint32_t>(rng()) & kAllStatus);

  // at most one upset row per SRAM position, so that no two corrections meet in a write-back register
  auto position_busy = [&](int table, int position) {
    for (const auto& [sram, row] : bench.model().rows_awaiting_repair()) {
      if ((sram < dct::kSramJetA ? 0 : 1) == table && sram % 32 == position) return true;
    }
    return false;
  };
  int shadow_ue_sram = -1, shadow_ue_row = -1;
  int rounds = crossings(bench, 120);
  for (int i = 0; i < rounds; ++i) {
    switch (rng() % 8) {
      case 0:
      case 1: {
        static const LaneError kinds[] = {LaneError::kCrc,      LaneError::kMarker,  LaneError::kBcn,
                                          LaneError::kLaneId,   LaneError::kValidDrop, LaneError::kBc0Wrong,
                                          LaneError::kBc0Missing, LaneError::kGarbage};
        int count = pick(rng, 1, lanes);
        uint64_t k = bench.current_crossing() + 3 + pick(rng, 0, 6);
        for (int n = 0; n < count; ++n) driver.inject(pick(rng, 0, lanes - 1), k, kinds[rng() % 8]);
        break;
      }
      case 2: {
        int table = rng() % 4 == 0 ? 1 : 0;
        int bank = pick(rng, 0, 1);
        int position = table ? pick(rng, 0, 1) : pick(rng, 0, positions - 1);
        if (position_busy(table, position)) break;
        int sram = (table ? (bank ? dct::kSramJetB : dct::kSramJetA) : (bank ? dct::kSramCalB : dct::kSramCalA)) + position;
        int row = table ? pick(rng, 0, jet_rows - 1) : pick(rng, 0, 7);
        if (sram == shadow_ue_sram && row == shadow_ue_row) break;
        if (!bench.model().row_is_clean(sram, row)) break;
        int bit = 9 * pick(rng, 0, 27) + pick(rng, 0, 8);
        bench.flip(sram, row, bit);
        if (rng() % 2 && bit % 9 != 8) bench.flip(sram, row, bit + 1);
        break;
      }
      case 3: {
        // an uncorrectable shadow row, cleared again later
        int shadow = bench.shadow_bank();
        if (shadow_ue_sram >= 0) {
          int table_row = shadow_ue_row * positions + (shadow_ue_sram % 32);
          bench.write(DCT_REG_TABLE_CLEAR, DCT_TABLE_CLEAR_ROW | (shadow ? DCT_TABLE_CLEAR_BANK_B : 0) | table_row);
          shadow_ue_sram = -1;
        } else {
          int position = pick(rng, 0, positions - 1);
          if (position_busy(0, position)) break;
          shadow_ue_sram = (shadow ? dct::kSramCalB : dct::kSramCalA) + position;
          shadow_ue_row = pick(rng, 0, 7);
          make_uncorrectable(bench, shadow_ue_sram, shadow_ue_row);
        }
        break;
      }
      case 4: {
        static const uint16_t refused[] = {DCT_REG_ID, 0x0214, 0x02F8, DCT_REG_MON_INFO, DCT_REG_MON_SLVERR, 0x0203};
        bench.apb(refused[rng() % 6], rng() % 2 == 0, static_cast<uint32_t>(rng()));
        break;
      }
      case 5:
        bench.write(DCT_REG_MON_STATUS, static_cast<uint32_t>(rng()), static_cast<uint8_t>(pick(rng, 1, 15)));
        bench.write(DCT_REG_MON_ENABLE, static_cast<uint32_t>(rng()), static_cast<uint8_t>(pick(rng, 1, 15)));
        break;
      case 6: {
        // a shadow table read, corrected or not
        int shadow = bench.shadow_bank();
        int table = pick(rng, 0, 1);
        int row = pick(rng, 0, bench.model().table_rows(table) - 1);
        bench.apb(static_cast<uint16_t>((table ? DCT_WIN_JET(shadow) : DCT_WIN_CAL(shadow)) + 32 * row + 4 * pick(rng, 0, 6)),
                  false);
        break;
      }
      default:
        if (rng() % 6 == 0) bench.write(DCT_REG_MON_CLEAR, DCT_MON_CLEAR_COUNTERS);
        break;
    }
    bench.run(static_cast<uint64_t>(pick(rng, 0, 60)));
    for (int n = 0; n < 3; ++n) {
      int id = pick(rng, 0, dct::kMonWordCounters - 1);
      bench.read(counter_address(id));
    }
    bench.read(static_cast<uint16_t>(DCT_REG_MON_LANE(pick(rng, 0, lanes - 1))));
    if (rng() % 2) bench.read(rng() % 2 ? DCT_REG_MON_STATUS : DCT_REG_MON_PENDING);
  }
  bench.run_crossings(crossings(bench, 10) / 10 + 4);
}

// Corrections dropped because their SRAM is written: a correctable shadow row
// while APB keeps writing another row of the same SRAM, then a commit whose
// walk meets a corrected row
void test_mon_writeback(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int positions = bench.model().cal_positions();
  start(bench, [&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  wait_drain(bench);
  int shadow = bench.shadow_bank();
  int base = shadow ? dct::kSramCalB : dct::kSramCalA;

  uint64_t dropped_total = 0;
  for (int round = 0; round < 4; ++round) {
    int position = pick(rng, 0, positions - 1);
    int row = pick(rng, 0, 7);
    int other = (row + 1 + pick(rng, 0, 6)) % 8;
    flip_at_phase(bench, base + position, row, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
    uint16_t address = static_cast<uint16_t>(DCT_WIN_CAL(shadow) + 32 * (other * positions + position) + 4 * pick(rng, 0, 6));
    uint64_t until = bench.cycle() + 9 * 40;
    while (bench.cycle() < until) {
      bench.write(address, static_cast<uint32_t>(rng()), static_cast<uint8_t>(pick(rng, 1, 15)));
      bench.run(static_cast<uint64_t>(pick(rng, 0, 6)));
    }
    wait_repairs(bench, 2 * 16 + 4);
    bench.run_crossings(2);
    uint64_t dropped = check_identity(bench, "after writes to the SRAM of a pending correction, round " + std::to_string(round));
    dropped_total = dropped;
  }
  bench.note("WB_DROPPED after the writes: " + std::to_string(dropped_total));
  if (dropped_total == 0) bench.error("no correction was dropped while its SRAM was written");

  // the walk of a commit meets a corrected shadow row and does not write it back
  Config config = unity_config(core);
  config.params.epoch = 0x44;
  bench.load_shadow(config, 2);
  int table = pick(rng, 0, 1);
  int table_row = pick(rng, 0, bench.model().table_rows(table) - 1);
  int sram, index;
  bench.model().table_location(table, shadow, table_row, sram, index);
  uint32_t walk_before = read_exact(bench, static_cast<uint16_t>(DCT_REG_MON_MEM_CORR(table, shadow, 2)), "MEM_CORR APB");
  bench.flip(sram, index, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
  if (bench.commit() != DCT_RESULT_OK) bench.error("commit over a corrected shadow row");
  uint32_t walk_after = bench.read(static_cast<uint16_t>(DCT_REG_MON_MEM_CORR(table, shadow, 2)));
  if (walk_after > walk_before + 1) bench.error("the walk counted a corrected row more than once");
  wait_repairs(bench, 2 * 4 * static_cast<uint64_t>(core) + 4);
  bench.run_crossings(2);
  check_identity(bench, "after the commit");
  bench.run_crossings(crossings(bench, 10));
}

TestRegistration random_test("mon_random", test_mon_random);
TestRegistration writeback_test("mon_writeback", test_mon_writeback);
TestRegistration lanes_test("mon_lanes", test_mon_lanes);
TestRegistration irq_test("mon_irq", test_mon_irq);
TestRegistration memory_test("mon_memory", test_mon_memory);
TestRegistration masked_seed_test("mon_masked_seed", test_mon_masked_seed);
TestRegistration scrub_late_upset_test("mon_scrub_late_upset", test_mon_scrub_late_upset);
TestRegistration commit_test("mon_commit", test_mon_commit);
TestRegistration slverr_test("mon_slverr", test_mon_slverr);
TestRegistration reset_test("mon_reset", test_mon_reset);
TestRegistration scrub_test("mon_scrub", test_mon_scrub);

}  // namespace

}  // namespace tb
