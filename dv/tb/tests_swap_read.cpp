// Table reads of the bank that a commit or rollback makes active, issued around its phase 0

#include <algorithm>
#include <string>
#include <vector>

#include "bench.h"
#include "commit_timing.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

namespace {

enum class Swap { kCommit, kRollback };

struct Plan {
  Swap swap;
  int table;
  int offset;  // access cycle from P0_s
};

class SwapRead {
 public:
  explicit SwapRead(Bench& bench) : bench_(bench), rng_(bench.rng()) {}
  void run();

 private:
  void round(const Plan& plan);
  bool arm_commit(uint64_t& swap);
  bool start_rollback(uint64_t& swap);
  uint64_t sram_cycle(uint64_t access, uint64_t swap_phase0, bool& phase8) const;
  bool frame_header(uint64_t crossing, uint64_t& header) const;

  Bench& bench_;
  std::mt19937_64& rng_;
  Config configs_[2];
  uint32_t epoch_ = 0x50;
};

// The specification's Shadow-side access rules for a read of the bank that
// becomes active in P0_s. The bank is in use from P0_s, so a read reaching
// the port in a phase 8 from P0_s is served there, and otherwise the bank is
// checked in I, the first data cycle from A + 3. Before P0_s the read goes in
// I, and from P0_s it waits for the next phase 8. The test keeps every
// position free of upsets and leaves a scrub turn between its reads, so that
// phase 8 is the read's.
uint64_t SwapRead::sram_cycle(uint64_t access, uint64_t swap_phase0, bool& phase8) const {
  uint64_t cycle = access + 3;
  phase8 = true;
  if (phase_of(bench_, cycle) == 8 && cycle >= swap_phase0) return cycle;
  while (phase_of(bench_, cycle) == 8) ++cycle;
  if (cycle < swap_phase0) {
    phase8 = false;
    return cycle;
  }
  do {
    ++cycle;
  } while (phase_of(bench_, cycle) != 8);
  return cycle;
}

bool SwapRead::frame_header(uint64_t crossing, uint64_t& header) const {
  uint64_t start = read_point(bench_, crossing) + 8 + 72;
  for (const auto& frame : bench_.seen_frames()) {
    if (frame.cycle != start) continue;
    header = frame.words.lane0[0];
    return true;
  }
  return false;
}

// New tables and epoch in the shadow, armed for the BC0 crossing s
bool SwapRead::arm_commit(uint64_t& swap) {
  int bank = bench_.shadow_bank();
  Config config = random_config(rng_, bench_.core());
  config.params.epoch = ++epoch_;
  bench_.load_shadow(config, 2);
  bench_.dump_config(config);
  configs_[bank] = config;

  swap = crossing_with_bcn(bench_, calibrating(bench_, bench_.cycle()) + commit_lead(bench_), 0);
  bool ue = false;
  bench_.expect_write(DCT_REG_COMMIT_CRC, bench_.model().walk_crc(bank, ue), false, "COMMIT_CRC");
  bench_.expect_write(DCT_REG_COMMIT_ORBIT, orbit_of(bench_, swap), false, "COMMIT_ORBIT");
  bench_.expect_write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_COMMIT, false, "COMMIT");
  bench_.run_until([&] { return (bench_.status() & DCT_CFG_STATUS_ARMED) != 0; }, 9 * commit_lead(bench_),
                   "the commit to arm");
  bench_.model().walk_done();
  return (bench_.status() & DCT_CFG_STATUS_ARMED) != 0;
}

// ROLLBACK two crossings ahead of the BC0 crossing s, where it swaps
bool SwapRead::start_rollback(uint64_t& swap) {
  swap = crossing_with_bcn(bench_, calibrating(bench_, bench_.cycle()) + 3, 0);
  if (bench_.apb_at(phase0(bench_, swap) - 9 * 2 + 4, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_ROLLBACK).slverr)
    return false;
  return (bench_.status() & DCT_CFG_STATUS_ROLLBACK_PENDING) != 0;
}

void SwapRead::round(const Plan& plan) {
  bool commit = plan.swap == Swap::kCommit;
  wait_shadow_free(bench_);
  int old_bank = bench_.model().active_bank();
  int new_bank = 1 - old_bank;
  uint32_t old_epoch = configs_[old_bank].params.epoch;

  std::string what = std::string(commit ? "commit" : "rollback") + ", " + (plan.table ? "JET" : "CAL") +
                     " read with access P0_s - " + std::to_string(-plan.offset);
  uint64_t swap = 0;
  if (commit ? !arm_commit(swap) : !start_rollback(swap)) {
    bench_.error(what + ": the swap is not pending, " + status_text(bench_.status()));
    return;
  }
  uint64_t swap_phase0 = phase0(bench_, swap);
  uint64_t access = shifted(swap_phase0, plan.offset);
  if (bench_.cycle() + 1 > access) {
    bench_.error(what + ": the swap became pending too late for the read");
    return;
  }

  // one row and word of the bank that the swap makes active
  int row = pick(rng_, 0, bench_.model().table_rows(plan.table) - 1);
  int word = pick(rng_, 0, 6);
  uint16_t window = plan.table ? DCT_WIN_JET(new_bank) : DCT_WIN_CAL(new_bank);
  ApbSeen seen = bench_.apb_at(access, static_cast<uint16_t>(window + DCT_ROW_STRIDE * row + 4 * word), false);
  uint64_t ready = access - 1 + seen.cycles;
  bool phase8 = false;
  uint64_t used = sram_cycle(access, swap_phase0, phase8);
  what += " (row " + std::to_string(row) + " word " + std::to_string(word) + ")";
  bench_.note(what + ": P0_s " + std::to_string(swap_phase0) + ", pready P0_s + " +
              std::to_string(static_cast<int64_t>(ready) - static_cast<int64_t>(swap_phase0)) + ", expected P0_s + " +
              std::to_string(static_cast<int64_t>(used + 6) - static_cast<int64_t>(swap_phase0)) +
              (phase8 ? " from the phase 8 in P0_s + " +
                            std::to_string(static_cast<int64_t>(used) - static_cast<int64_t>(swap_phase0))
                      : std::string(" from a data cycle")));
  if (ready != used + 6)
    bench_.error(what + ": pready in cycle " + std::to_string(ready) + ", expected " + std::to_string(used + 6));

  const dct::Row& data = plan.table ? configs_[new_bank].jet[row] : configs_[new_bank].cal[row];
  uint32_t want = get_bits(data, 32 * word, word == 6 ? 30 : 32);
  if (seen.slverr || seen.rdata != want)
    bench_.error(what + ": read 0x" + hex(seen.rdata).substr(8) + (seen.slverr ? " with SLVERR" : "") +
                 ", written 0x" + hex(want).substr(8));

  // the swap at that P0_s: CFG_STATUS now, and the frames of s - 1 and s
  uint32_t status = bench_.status();
  uint32_t result = commit ? DCT_RESULT_OK : DCT_RESULT_ROLLBACK;
  if ((status & DCT_CFG_STATUS_ACTIVE) != static_cast<uint32_t>(new_bank) ||
      DCT_CFG_STATUS_RESULT(status) != result || DCT_CFG_STATUS_EPOCH(status) != configs_[new_bank].params.epoch ||
      (status & (DCT_CFG_STATUS_BUSY | DCT_CFG_STATUS_ROLLBACK_PENDING)) || !(status & DCT_CFG_STATUS_SHADOW_IN_USE))
    bench_.error(what + ": after the read " + status_text(status));
  bench_.run_until([&] { return bench_.cycle() > read_point(bench_, swap) + 90; }, 9 * 20, "the frame of crossing s");
  uint64_t before = 0, after = 0;
  if (!frame_header(swap - 1, before) || !frame_header(swap, after)) {
    bench_.error(what + ": no frame of crossing s - 1 or s");
    return;
  }
  auto bank_of = [](uint64_t header) { return static_cast<int>((header >> 4) & 1u); };
  auto epoch_of = [](uint64_t header) { return static_cast<uint32_t>((header >> 32) & 0xFFu); };
  if (bank_of(before) != old_bank || epoch_of(before) != old_epoch || bank_of(after) != new_bank ||
      epoch_of(after) != configs_[new_bank].params.epoch || ((after >> 40) & 0xFFFu) != 0)
    bench_.error(what + ": frame headers of crossings s - 1 and s " + hex(before) + " and " + hex(after));
}

// Reads of CAL and JET rows of the bank that the swap makes active, with
// access cycles P0_s - 5 to P0_s - 1, one read per swap, for commits and for
// rollbacks. From P0_s - 4 on the read finds its bank in use and waits for
// the phase 8 in P0_s + 8. WB_DONE shows that no write-back took a turn.
void test_swap_phase0_read(Bench& bench) {
  traffic(bench);
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  SwapRead(bench).run();
  bench.run_crossings(crossings(bench, 10));
}

void SwapRead::run() {
  // both banks configured, so that a rollback finds a configured bank
  for (int k = 0; k < 2; ++k) {
    int bank = bench_.shadow_bank();
    configs_[bank] = random_config(rng_, bench_.core());
    configs_[bank].params.epoch = ++epoch_;
    configure(bench_, configs_[bank], 2);
  }
  uint32_t write_backs = bench_.read(DCT_REG_MON_WB_DONE);

  std::vector<Plan> commits, rollbacks;
  for (int table = 0; table < 2; ++table) {
    for (int offset = -5; offset <= -1; ++offset) {
      commits.push_back({Swap::kCommit, table, offset});
      rollbacks.push_back({Swap::kRollback, table, offset});
    }
  }
  std::shuffle(commits.begin(), commits.end(), rng_);
  std::shuffle(rollbacks.begin(), rollbacks.end(), rng_);
  for (size_t k = 0; k < commits.size(); ++k) {
    round(commits[k]);
    round(rollbacks[k]);
  }

  if (bench_.read(DCT_REG_MON_WB_DONE) != write_backs) bench_.error("a write-back was written during the reads");
}

const TestRegistration kSwapPhase0Read("top_swap_phase0_read", test_swap_phase0_read);

}  // namespace

}  // namespace tb
