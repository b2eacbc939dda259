// Two upsets waiting for one write-back register

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

// Every corrected datapath and scrub read is written back or dropped once
// nothing is pending
uint64_t check_identity(Bench& bench, const std::string& what) {
  uint64_t corrected = 0;
  for (int table = 0; table < 2; ++table)
    for (int bank = 0; bank < 2; ++bank)
      for (int kind = 0; kind < 2; ++kind)
        corrected += bench.read(static_cast<uint16_t>(DCT_REG_MON_MEM_CORR(table, bank, kind)));
  uint64_t done = bench.read(DCT_REG_MON_WB_DONE);
  uint64_t dropped = bench.read(DCT_REG_MON_WB_DROPPED);
  if (done + dropped != corrected)
    bench.error("WB_DONE " + std::to_string(done) + " + WB_DROPPED " + std::to_string(dropped) +
                " differ from the corrected datapath and scrub reads " + std::to_string(corrected) + " " + what);
  return dropped;
}

namespace {

std::string where(int sram, int row) { return "SRAM " + std::to_string(sram) + " row " + std::to_string(row); }

bool awaiting(Bench& bench, int sram, int row) {
  for (const auto& key : bench.model().rows_awaiting_repair()) {
    if (key.first == sram && key.second == row) return true;
  }
  return false;
}

// A few monitor reads, each compared with the model's range by the bench
void read_memory_counters(Bench& bench, int table, int bank) {
  bench.read(DCT_REG_MON_WB_DONE);
  bench.read(DCT_REG_MON_WB_DROPPED);
  bench.read(static_cast<uint16_t>(DCT_REG_MON_MEM_CORR(table, bank, 0)));
  bench.read(static_cast<uint16_t>(DCT_REG_MON_MEM_CORR(table, bank, 1)));
  bench.read(DCT_REG_MON_STATUS);
}

// Run until no row waits for repair, reading the counters on the way
bool run_to_repair(Bench& bench, int table, int bank, uint64_t crossings) {
  uint64_t limit = bench.cycle() + 9 * crossings;
  while (bench.cycle() < limit) {
    if (bench.model().rows_awaiting_repair().empty()) return true;
    read_memory_counters(bench, table, bank);
    bench.run(static_cast<uint64_t>(pick(bench.rng(), 0, 20)));
  }
  bench.error("rows still wait for write-back after " + std::to_string(crossings) + " crossings");
  return false;
}

// Two rows of one CAL position: the first correction fills the register, the
// second row waits until it is written back. Both end up repaired.
void full_register(Bench& bench, int sram, int row_first, int row_second, int table, int bank, uint64_t bound) {
  auto& rng = bench.rng();
  bench.flip(sram, row_first, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
  bench.run(static_cast<uint64_t>(pick(rng, 0, 12)));
  int bit = 9 * pick(rng, 0, 26) + pick(rng, 0, 7);
  bench.flip(sram, row_second, bit);
  if (rng() % 2) bench.flip(sram, row_second, bit + 1);
  run_to_repair(bench, table, bank, bound);
}

// The replace rule. Row a was just written back, so the register is empty and
// remembers a. Upset a and b (a < b) again in the cycle the write-back is seen,
// before the next crossing reads them (row 3 and up, in P0 + 3 or later): a's
// correction is taken and marked as a repeat of the row written back last, and
// b's correction replaces it. So b is written back before a, which a register
// without the rule would never do.
void replace_round(Bench& bench, int sram, int row_a, int row_b, int bank, int& replaced) {
  auto& rng = bench.rng();
  bench.flip(sram, row_a, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
  bench.run_until([&] { return !awaiting(bench, sram, row_a); }, 9 * (4 * 2 * 8 + 8), "the write-back of the first upset");
  bench.flip(sram, row_a, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
  bench.flip(sram, row_b, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
  bool b_first = false, a_first = false;
  bench.run_until(
      [&] {
        bool a = awaiting(bench, sram, row_a), b = awaiting(bench, sram, row_b);
        b_first = !b && a;
        a_first = !a && b;
        return !a || !b;
      },
      9 * 40, "the first write-back after the second upsets");
  if (a_first)
    bench.error(where(sram, row_a) + " written back before " + where(sram, row_b) +
                ": the correction of another row did not replace the repeat correction");
  if (b_first) ++replaced;
  run_to_repair(bench, 0, bank, 4 * 2 * 8 + 8);
}

void test_wb_two_upsets(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  int positions = bench.model().cal_positions();
  bench.lanes().set_generator([&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  configure(bench, unity_config(core));
  bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the drain");
  bench.write(DCT_REG_MON_ENABLE, DCT_MON_STATUS_MASK);
  int active = bench.model().active_bank();
  int shadow = 1 - active;
  int cal_active = active ? dct::kSramCalB : dct::kSramCalA;
  int cal_shadow = shadow ? dct::kSramCalB : dct::kSramCalA;
  int jet_shadow = shadow ? dct::kSramJetB : dct::kSramJetA;

  int rounds = crossings(bench, 3);
  int replaced = 0;
  for (int round = 0; round < rounds; ++round) {
    std::string name = "round " + std::to_string(round);

    // two active rows of one position, both read by every crossing
    int position = pick(rng, 0, positions - 1);
    int first = pick(rng, 0, 7);
    int second = (first + pick(rng, 1, 7)) % 8;
    full_register(bench, cal_active + position, first, second, 0, active, 4 * 2 * 8 + 8);
    bench.run_crossings(2);
    check_identity(bench, "after two active rows of one position, " + name);

    // an active row and a shadow row of the same position, which share its register
    position = pick(rng, 0, positions - 1);
    bench.flip(cal_shadow + position, pick(rng, 0, 7), 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
    bench.flip(cal_active + position, pick(rng, 0, 7), 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
    run_to_repair(bench, 0, shadow, 4 * 2 * 8 + 8);
    bench.run_crossings(2);
    check_identity(bench, "after an active and a shadow row of one position, " + name);

    // two shadow JET rows of one position, found by the scrubber only
    int jet = jet_shadow + pick(rng, 0, 1);
    int jet_first = pick(rng, 0, core * 4 - 1);
    int jet_second = (jet_first + pick(rng, 1, core * 4 - 1)) % (core * 4);
    full_register(bench, jet, jet_first, jet_second, 1, shadow, 2 * (4 * 2 * core * 4) + 8);
    bench.run_crossings(2);
    check_identity(bench, "after two shadow JET rows of one position, " + name);

    // the replace rule
    position = pick(rng, 0, positions - 1);
    int row_a = pick(rng, 3, 5);
    int row_b = pick(rng, row_a + 1, 7);
    replace_round(bench, cal_active + position, row_a, row_b, active, replaced);
    bench.run_crossings(2);
    check_identity(bench, "after the replace round, " + name);
  }
  bench.note("replace rule seen in " + std::to_string(replaced) + " of " + std::to_string(rounds) + " rounds");
  if (replaced == 0) bench.error("the replace rule was never reached");

  // the new configuration still commits and runs clean
  Config config = unity_config(core);
  config.params.epoch = 0x5A;
  configure(bench, config);
  bench.run_crossings(10);
}

// The checksum walk reads every shadow row once, also after an uncorrectable
// row, so corrected JET rows behind an uncorrectable CAL row are counted, and
// so are they in a walk without one
void test_walk_after_ue(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  bench.lanes().set_generator([&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  configure(bench, unity_config(core));
  bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the drain");
  for (int round = 0; round < 2; ++round) {
    int shadow = bench.shadow_bank();
    int cal = (shadow ? dct::kSramCalB : dct::kSramCalA) + pick(rng, 0, bench.model().cal_positions() - 1);
    int jet = (shadow ? dct::kSramJetB : dct::kSramJetA) + pick(rng, 0, 1);
    int jet_rows = core * 4;
    uint16_t corrected = static_cast<uint16_t>(DCT_REG_MON_MEM_CORR(1, shadow, 2));
    uint32_t before = bench.read(corrected);
    bool with_ue = round == 0;
    if (with_ue) make_uncorrectable(bench, cal, pick(rng, 0, 7));
    int first = pick(rng, 0, jet_rows - 1);
    bench.flip(jet, first, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
    bench.flip(jet, (first + 1 + pick(rng, 0, jet_rows - 2)) % jet_rows, 9 * pick(rng, 0, 27) + pick(rng, 0, 8));
    uint32_t result = bench.commit(9, false);
    if (result != (with_ue ? DCT_RESULT_UE : DCT_RESULT_OK))
      bench.error("commit " + std::string(with_ue ? "over an uncorrectable shadow row" : "over corrected rows") +
                  " ended with " + std::to_string(result));
    uint32_t after = bench.read(corrected);
    std::printf("round %d: MEM_CORR JET bank %d APB %u -> %u\n", round, shadow, before, after);
    if (with_ue) {
      bench.write(DCT_REG_TABLE_CLEAR, DCT_TABLE_CLEAR_BANK | (shadow ? DCT_TABLE_CLEAR_BANK_B : 0));
      bench.run_crossings(4);
      Config config = unity_config(core);
      config.params.epoch = static_cast<uint32_t>(0x30 + round);
      configure(bench, config);
    }
    bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the drain");
  }
  bench.run_crossings(10);
}

TestRegistration wb_two_upsets_test("top_wb_two_upsets", test_wb_two_upsets);
TestRegistration walk_after_ue_test("top_walk_after_ue", test_walk_after_ue);

}  // namespace

}  // namespace tb
