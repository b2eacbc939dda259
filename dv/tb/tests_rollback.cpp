// Commits and rollbacks: the walk of a cancelled commit, and the tau parameters

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>

#include "bench.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

namespace {

int phase_of(const Bench& bench, uint64_t cycle) { return static_cast<int>((cycle - bench.crossing_phase0(0)) % 9); }

// Walk timing with the shadow free and no other APB transfer after C, so
// G = C + 1 and I_0 is the first cycle of phases 0 to 7 from C + 3
struct WalkCycles {
  uint64_t ready = 0;
  uint64_t first = 0;
  uint64_t last = 0;
};

WalkCycles walk_cycles(const Bench& bench, uint64_t ready) {
  WalkCycles walk;
  walk.ready = ready;
  walk.first = ready + 3;
  while (phase_of(bench, walk.first) == 8) ++walk.first;
  uint64_t reads = static_cast<uint64_t>(bench.grid() * bench.grid() / 4 + bench.core() * 8);
  uint64_t phase = static_cast<uint64_t>(phase_of(bench, walk.first));
  walk.last = walk.first + (reads - 1) + (phase + reads - 1) / 8;
  return walk;
}

uint64_t crossing_with_bcn(Bench& bench, uint32_t bcn, uint64_t ahead) {
  uint64_t crossing = bench.current_crossing() + ahead;
  while (bench.lanes().bcn(crossing) != bcn) ++crossing;
  return crossing;
}

enum class Stop { kCancel, kResync };

struct Round {
  Stop stop;
  int last_refused;  // access of the last refused ROLLBACK, from I_L
  int accepted;      // access of the accepted ROLLBACK, from I_L
  bool table_read;   // a table read of the walked bank inside the walk
};

class RollbackWalk {
 public:
  RollbackWalk(Bench& bench, bool resync) : bench_(bench), rng_(bench.rng()), resync_(resync) {}
  void run();

 private:
  void round(const Round& plan);
  void wait_shadow_free();
  void check_row(int bank, int table, int row, int word, const ApbSeen& seen, const std::string& what);
  int read_table(int bank, int table, int row, int word, ApbSeen& seen);
  void check_frames(uint64_t from, int old_bank, int new_bank);

  Bench& bench_;
  std::mt19937_64& rng_;
  bool resync_;
  Config configs_[2];
};

void RollbackWalk::wait_shadow_free() {
  bench_.run_until([&] { return !(bench_.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the shadow to drain");
}

int RollbackWalk::read_table(int bank, int table, int row, int word, ApbSeen& seen) {
  uint16_t window = table ? DCT_WIN_JET(bank) : DCT_WIN_CAL(bank);
  seen = bench_.apb(static_cast<uint16_t>(window + DCT_ROW_STRIDE * row + 4 * word), false);
  return static_cast<int>(seen.cycles);
}

// The row as the testbench wrote it, independent of the model's decoder
void RollbackWalk::check_row(int bank, int table, int row, int word, const ApbSeen& seen, const std::string& what) {
  const dct::Row& data = table ? configs_[bank].jet[row] : configs_[bank].cal[row];
  uint32_t want = get_bits(data, 32 * word, word == 6 ? 30 : 32);
  if (seen.slverr || seen.rdata != want) {
    char text[160];
    std::snprintf(text, sizeof text, "%s: %s row %d word %d of bank %d read 0x%08x slverr %d, written 0x%08x",
                  what.c_str(), table ? "JET" : "CAL", row, word, bank, seen.rdata, seen.slverr ? 1 : 0, want);
    bench_.error(text);
  }
}

// From the given cycle every frame carries the old bank until a BCN 0 frame
// that carries the new one, and no old frame follows it
void RollbackWalk::check_frames(uint64_t from, int old_bank, int new_bank) {
  int old_frames = 0, new_frames = 0;
  for (const auto& frame : bench_.seen_frames()) {
    if (frame.cycle < from) continue;
    uint64_t header = frame.words.lane0[0];
    int bank = static_cast<int>((header >> 4) & 1u);
    uint32_t epoch = static_cast<uint32_t>((header >> 32) & 0xFFu);
    uint32_t bcn = static_cast<uint32_t>((header >> 40) & 0xFFFu);
    int expected_bank = new_frames ? new_bank : old_bank;
    if (!new_frames && bank == new_bank && bcn == 0) expected_bank = new_bank;
    if (bank != expected_bank || epoch != configs_[bank].params.epoch) {
      char text[160];
      std::snprintf(text, sizeof text, "frame at cycle %llu, BCN %u: bank %d epoch 0x%02x, expected bank %d epoch 0x%02x",
                    static_cast<unsigned long long>(frame.cycle), bcn, bank, epoch, expected_bank,
                    configs_[expected_bank].params.epoch);
      bench_.error(text);
    }
    if (bank == new_bank) ++new_frames;
    else ++old_frames;
  }
  if (!old_frames || new_frames < 4)
    bench_.error("rollback frames: " + std::to_string(old_frames) + " before the swap, " + std::to_string(new_frames) +
                 " after it");
}

void RollbackWalk::round(const Round& plan) {
  bool resync = plan.stop == Stop::kResync;
  wait_shadow_free();
  int active = bench_.model().active_bank();
  int walked = bench_.shadow_bank();
  uint32_t status = bench_.status();
  if (status & (DCT_CFG_STATUS_DIRTY | DCT_CFG_STATUS_BUSY | DCT_CFG_STATUS_ROLLBACK_PENDING))
    bench_.error("round starts with CFG_STATUS 0x" + hex(status).substr(8));

  // COMMIT of the clean shadow at phase 3 of a chosen crossing
  bool ue = false;
  bench_.expect_write(DCT_REG_COMMIT_CRC, bench_.model().walk_crc(walked, ue), false, "COMMIT_CRC");
  bench_.expect_write(DCT_REG_COMMIT_ORBIT, (bench_.read(DCT_REG_ORBIT) + 10) & 0xFFFFFF, false, "COMMIT_ORBIT");
  // With BCN 3 the relock BC0 comes after the datapath has emptied and early
  // enough for several ROLLBACKs before the walk ends
  uint64_t start = crossing_with_bcn(bench_, resync ? 3 : 4, 2);
  uint64_t from = bench_.crossing_phase0(start);
  uint64_t commit_access = from + 3;
  ApbSeen seen = bench_.apb_at(commit_access, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_COMMIT);
  if (seen.slverr) bench_.error("COMMIT refused");
  WalkCycles walk = walk_cycles(bench_, commit_access - 1 + seen.cycles);
  bench_.note("walk of bank " + std::to_string(walked) + ": C " + std::to_string(walk.ready) + ", I_0 " +
              std::to_string(walk.first) + ", I_L " + std::to_string(walk.last));

  // stop the commit once its walk runs
  uint64_t stop_access = walk.first + static_cast<uint64_t>(resync ? 1 : pick(rng_, 1, 4));
  if (resync) {
    bench_.apb_at(stop_access, DCT_REG_LINK_CTRL, true, DCT_LINK_CTRL_RESYNC);
  } else if (bench_.apb_at(stop_access, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_CANCEL).slverr) {
    bench_.error("CANCEL refused");
  }
  uint32_t stopped = bench_.status();
  uint32_t result = resync ? DCT_RESULT_RESYNC : DCT_RESULT_CANCELLED;
  if ((stopped & DCT_CFG_STATUS_BUSY) || DCT_CFG_STATUS_RESULT(stopped) != result)
    bench_.error("stopped commit: CFG_STATUS 0x" + hex(stopped).substr(8));
  // monitor state before the refused ROLLBACKs
  bench_.expect_write(DCT_REG_MON_STATUS, DCT_MON_COMMIT_FAILED | DCT_MON_SLVERR, false, "MON_STATUS clear");
  uint32_t slverr_before = bench_.read(DCT_REG_MON_SLVERR);
  uint32_t rollbacks_before = bench_.read(DCT_REG_MON_RESULT(DCT_RESULT_ROLLBACK));

  if (resync) {
    bench_.wait_lock(40);
    if (bench_.cycle() + 20 > walk.last)
      bench_.error("relock at cycle " + std::to_string(bench_.cycle()) + " leaves no room before I_L " +
                   std::to_string(walk.last));
  }

  // refused ROLLBACKs, the last at a fixed distance from I_L
  uint64_t last_refused = walk.last + static_cast<uint64_t>(plan.last_refused);
  uint32_t refused = 0;
  bool status_read = false, table_read = false;
  uint64_t table_ready = 0;
  auto rollback = [&](uint64_t access) {
    bool refused_now = bench_.apb_at(access, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_ROLLBACK).slverr;
    if (!refused_now) bench_.error("ROLLBACK accepted with access " + std::to_string(access) + ", I_L " +
                                   std::to_string(walk.last));
    ++refused;
  };
  while (bench_.cycle() + 24 < last_refused) {
    rollback(bench_.cycle() + 1 + static_cast<uint64_t>(pick(rng_, 0, 12)));
    if (!status_read && refused >= 1) {
      uint32_t now = bench_.status();
      if (DCT_CFG_STATUS_RESULT(now) != result || (now & (DCT_CFG_STATUS_ROLLBACK_PENDING | DCT_CFG_STATUS_BUSY)) ||
          DCT_CFG_STATUS_EPOCH(now) != configs_[active].params.epoch)
        bench_.error("CFG_STATUS after refused ROLLBACKs 0x" + hex(now).substr(8));
      status_read = true;
    }
    if (plan.table_read && !table_read && refused >= 3) {
      // waits for the walk and completes as an access in I_L + 5 would
      int table = pick(rng_, 0, 1);
      int row = pick(rng_, 0, bench_.model().table_rows(table) - 1);
      int word = pick(rng_, 0, 6);
      uint64_t access = bench_.cycle() + 1;
      ApbSeen read;
      read_table(walked, table, row, word, read);
      table_ready = access + read.cycles - 1;
      bench_.note("table read during the walk, access " + std::to_string(access) + ", pready " +
                  std::to_string(table_ready));
      if (table_ready < walk.last + 6 || table_ready > walk.last + 5 + 9 + 6)
        bench_.error("table read with access " + std::to_string(access) + " ready in " + std::to_string(table_ready) +
                     ", expected I_L + 6 to I_L + 20 with I_L " + std::to_string(walk.last));
      check_row(walked, table, row, word, read, "table read during the walk");
      table_read = true;
      break;
    }
  }
  if (plan.table_read && !table_read) bench_.error("no room for the table read inside the walk");
  if (!plan.table_read) rollback(last_refused);
  if (refused < (resync ? 2u : 3u) || !status_read) bench_.error("only " + std::to_string(refused) + " ROLLBACKs inside the walk");

  // the accepted ROLLBACK
  uint64_t accept_access = plan.table_read ? bench_.cycle() + 1 : walk.last + static_cast<uint64_t>(plan.accepted);
  if (accept_access < walk.last + 6) bench_.error("accepted ROLLBACK planned inside the walk");
  seen = bench_.apb_at(accept_access, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_ROLLBACK);
  if (seen.slverr)
    bench_.error("ROLLBACK refused with access " + std::to_string(accept_access) + ", I_L " +
                 std::to_string(walk.last));
  uint64_t accepted_ready = accept_access - 1 + seen.cycles;
  uint32_t pending = bench_.status();
  if (!(pending & DCT_CFG_STATUS_ROLLBACK_PENDING) || DCT_CFG_STATUS_RESULT(pending) != result)
    bench_.error("CFG_STATUS after the accepted ROLLBACK 0x" + hex(pending).substr(8));

  // the refused ROLLBACKs counted as SLVERR only
  uint32_t slverr_after = bench_.read(DCT_REG_MON_SLVERR);
  if (slverr_after != slverr_before + refused)
    bench_.error("SLVERR count " + std::to_string(slverr_after) + ", expected " +
                 std::to_string(slverr_before + refused));
  uint32_t mon_status = bench_.read(DCT_REG_MON_STATUS);
  if ((mon_status & DCT_MON_COMMIT_FAILED) || !(mon_status & DCT_MON_SLVERR))
    bench_.error("MON_STATUS after the refused ROLLBACKs 0x" + hex(mon_status).substr(8));
  if (bench_.read(DCT_REG_MON_RESULT(DCT_RESULT_ROLLBACK)) != rollbacks_before)
    bench_.error("ROLLBACK result counted before the swap");

  // swap at the next crossing with BCN 0
  uint64_t swap = bench_.current_crossing();
  while (bench_.lanes().bcn(swap) != 0 || bench_.crossing_phase0(swap) <= accepted_ready) ++swap;
  uint64_t swap_phase0 = bench_.crossing_phase0(swap);
  uint32_t before = bench_.apb_at(swap_phase0 - 5, DCT_REG_CFG_STATUS, false).rdata;
  uint32_t after = bench_.apb_at(swap_phase0 + 2, DCT_REG_CFG_STATUS, false).rdata;
  if (!(before & DCT_CFG_STATUS_ROLLBACK_PENDING) || (before & DCT_CFG_STATUS_ACTIVE) != static_cast<uint32_t>(active))
    bench_.error("CFG_STATUS just before the swap 0x" + hex(before).substr(8));
  if ((after & DCT_CFG_STATUS_ROLLBACK_PENDING) || (after & DCT_CFG_STATUS_ACTIVE) != static_cast<uint32_t>(walked) ||
      DCT_CFG_STATUS_RESULT(after) != DCT_RESULT_ROLLBACK || !(after & DCT_CFG_STATUS_SHADOW_IN_USE) ||
      DCT_CFG_STATUS_EPOCH(after) != configs_[walked].params.epoch)
    bench_.error("CFG_STATUS just after the swap 0x" + hex(after).substr(8));
  if (bench_.read(DCT_REG_MON_RESULT(DCT_RESULT_ROLLBACK)) != rollbacks_before + 1)
    bench_.error("ROLLBACK result not counted once");

  // table reads of both banks still complete, the draining one within four phase 8s
  for (int bank : {active, walked}) {
    int table = pick(rng_, 0, 1);
    int row = pick(rng_, 0, bench_.model().table_rows(table) - 1);
    int word = pick(rng_, 0, 6);
    ApbSeen read;
    if (read_table(bank, table, row, word, read) > 9 * 5)
      bench_.error("table read of bank " + std::to_string(bank) + " after the swap took " +
                   std::to_string(read.cycles) + " cycles");
    check_row(bank, table, row, word, read, "table read after the swap");
  }

  bench_.run_crossings(12);
  check_frames(walk.ready, active, walked);
}

void RollbackWalk::run() {
  int core = bench_.core();
  bench_.lanes().set_generator([this, core](uint64_t) { return physics_grid(core, rng_, 8, 4); });
  bring_up(bench_, kOrbit, [](int lane) { return lane % 5; });

  // two commits, so that either bank is configured and a rollback is allowed
  for (uint32_t epoch : {0x11u, 0x22u}) {
    int bank = bench_.shadow_bank();
    configs_[bank] = random_config(rng_, core);
    configs_[bank].params.epoch = epoch;
    configure(bench_, configs_[bank]);
  }

  const Round cancels[] = {
      {Stop::kCancel, 5, 8, false},
      {Stop::kCancel, 2, 6, false},
      {Stop::kCancel, 0, 0, true},
  };
  if (resync_) {
    round({Stop::kResync, 5, 8, false});
    round({Stop::kResync, 2, 6, false});
  } else {
    for (const Round& plan : cancels) round(plan);
  }

  // the port is free: a shadow write and a full commit after the last rollback
  wait_shadow_free();
  int shadow = bench_.shadow_bank();
  int row = pick(rng_, 0, bench_.model().table_rows(1) - 1);
  bench_.expect_write(static_cast<uint16_t>(DCT_WIN_JET(shadow) + DCT_ROW_STRIDE * row), static_cast<uint32_t>(rng_()),
                      false, "shadow write after the rollbacks");
  Config last = random_config(rng_, core);
  last.params.epoch = 0x33;
  configure(bench_, last);
  if (DCT_CFG_STATUS_EPOCH(bench_.status()) != 0x33) bench_.error("commit after the rollbacks did not swap");
  bench_.run_crossings(crossings(bench_, 20));
}

void test_rollback_walk(Bench& bench) { RollbackWalk(bench, false).run(); }
void test_rollback_walk_resync(Bench& bench) { RollbackWalk(bench, true).run(); }

// ROLLBACK at the end of a walk that runs across a relock which moves the phase
//
// A commit of the clean shadow walks, a RESYNC in I_0 + 1 fails it and the
// walk reads on. The lanes then stop and start again so that the relock puts
// H where the phase 8 of the old phase falls in H + x. The phase runs on
// unheld up to its first phase 8 from H + 12, which is held until the phase 0
// of a crossing of the new lock (Link ingest, Lock), so for x = 9 to 11 that
// phase 8 is the one at H + x + 9, and the phase 8 at H + x runs into phase 0.
// H is placed so that the walk has one to eight reads left at H + x, so I_L
// comes 13 - x cycles earlier than it would if that phase 8 were held. A
// ROLLBACK with access I_L + 5 is refused and one with I_L + 6 is accepted and
// swaps at the next BCN 0 crossing. x = 8 and x = 12 are the rounds on either
// side.
constexpr uint64_t kHoldFrom = 12;
constexpr uint64_t kRelockPhase0 = 14;  // lane 0 at skew 0 and window offset 0: R = H + 4

void test_rollback_walk_relock(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  bench.lanes().set_generator([&rng, core](uint64_t) { return physics_grid(core, rng, 8, 4); });
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  configure(bench, random_config(rng, core));
  const uint64_t reads = static_cast<uint64_t>(bench.grid() * bench.grid() / 4 + bench.core() * 8);

  for (int x = 8; x <= 12; ++x) {
    for (uint64_t edge = 5; edge <= 6; ++edge) {
      std::string what = "relock with the phase 8 at H+" + std::to_string(x) + ", ROLLBACK at I_L+" +
                         std::to_string(edge);
      bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the drain");
      uint64_t old_phase0 = bench.crossing_phase0(0);
      auto old_phase = [&](uint64_t cycle) { return static_cast<int>((cycle - old_phase0) % 9); };

      // COMMIT of the clean shadow, so G = C + 1 and I_0 is the first data cycle from C + 3
      bench.write(DCT_REG_COMMIT_CRC, 0);
      bench.write(DCT_REG_COMMIT_ORBIT, (bench.read(DCT_REG_ORBIT) + 10) & 0xFFFFFF);
      uint64_t commit_access = bench.cycle() + 2;
      if (bench.apb_at(commit_access, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_COMMIT).slverr)
        bench.error(what + ": COMMIT refused");
      uint64_t first = commit_access + 1 + 3;
      while (old_phase(first) == 8) ++first;
      uint64_t resync = first + 1;
      bench.apb_at(resync, DCT_REG_LINK_CTRL, true, DCT_LINK_CTRL_RESYNC);
      bench.lanes().stop();

      // H with the old phase 8 in H + x and one to eight reads left there
      uint64_t h = resync + 85;
      while (old_phase(h + static_cast<uint64_t>(x)) != 8) ++h;
      auto reads_before = [&](uint64_t end) {
        uint64_t count = 0;
        for (uint64_t c = first; c < end; ++c) count += old_phase(c) != 8;
        return count;
      };
      uint64_t done = reads_before(h + static_cast<uint64_t>(x));
      for (; done + 8 < reads; done = reads_before(h + static_cast<uint64_t>(x))) h += 9;
      if (done >= reads) {
        bench.error(what + ": the walk ends before H+" + std::to_string(x));
        return;
      }
      uint64_t left = reads - done;

      // the phase of the specification from H on
      uint64_t held = h + kHoldFrom;
      while (old_phase(held) != 8) ++held;
      uint64_t new_phase0 = held + 1;
      while ((new_phase0 - (h + kRelockPhase0)) % 9 != 0) ++new_phase0;
      auto phase = [&](uint64_t cycle) {
        if (cycle < held) return old_phase(cycle);
        if (cycle < new_phase0) return 8;
        return static_cast<int>((cycle - new_phase0) % 9);
      };
      uint64_t last = h + static_cast<uint64_t>(x);
      for (uint64_t count = 0; count < left; ++last) count += phase(last) != 8;
      --last;

      // the old frames are out by resync + 80
      bench.run(resync + 82 - bench.cycle());
      bench.lanes().start(h, kOrbit);
      if (bench.options().verbose)
        bench.note(what + ": I_0 " + std::to_string(first) + ", H " + std::to_string(h) + ", " +
                   std::to_string(left) + " reads left at H+" + std::to_string(x) + ", I_L " + std::to_string(last));

      bool accepted = edge == 6;
      ApbSeen seen = bench.apb_at(last + edge, DCT_REG_CFG_CTRL, true, DCT_CFG_CTRL_ROLLBACK);
      if (seen.slverr == accepted)
        bench.error(what + ": " + (seen.slverr ? "SLVERR" : "OKAY") + ", expected " + (accepted ? "OKAY" : "SLVERR"));
      if (bench.read(DCT_REG_LINK_STATUS) != DCT_LINK_STATUS_LOCKED) bench.error(what + ": not locked after H+12");
      if (!seen.slverr)
        bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_ROLLBACK_PENDING); }, 9 * 40, "the rollback");
    }
  }
  bench.run_crossings(4);
}

// Tau parameters

// CRC-32/ISO-HDLC of 32-bit words, least significant byte first, chained as
// zlib.crc32 chains it
uint32_t crc32_word(uint32_t crc, uint32_t word) {
  crc = ~crc;
  for (int b = 0; b < 4; ++b) {
    crc ^= (word >> (8 * b)) & 0xFFu;
    for (int k = 0; k < 8; ++k) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

// The checksum software computes over what it wrote: every CAL row, every
// JET row, then the first param_words words of the PARAM block
uint32_t software_checksum(const Config& config, uint32_t param_words) {
  uint32_t crc = 0;
  for (const std::vector<dct::Row>* table : {&config.cal, &config.jet}) {
    for (const dct::Row& row : *table) {
      for (int w = 0; w < 7; ++w) crc = crc32_word(crc, get_bits(row, 32 * w, w == 6 ? 30 : 32));
    }
  }
  for (uint32_t w = 0; w < param_words; ++w) crc = crc32_word(crc, config.params.word(static_cast<int>(w)));
  return crc;
}

bool checksum_self_check() {
  // "1234" and "5678" as two words give the check value of "12345678"
  return crc32_word(crc32_word(0, 0x34333231u), 0x38373635u) == 0x9AE0DAAFu;
}

uint32_t commit_with(Bench& bench, uint32_t crc) {
  uint32_t ahead = 2 + 120 / bench.lanes().orbit_len();
  bench.expect_write(DCT_REG_COMMIT_CRC, crc, false, "COMMIT_CRC");
  bench.expect_write(DCT_REG_COMMIT_ORBIT, (bench.read(DCT_REG_ORBIT) + ahead) & 0xFFFFFF, false, "COMMIT_ORBIT");
  if (!bench.write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_COMMIT)) {
    bench.error("COMMIT refused");
    return 0xFF;
  }
  return bench.wait_commit_result((ahead + 4) * bench.lanes().orbit_len() + 100);
}

// Isolated narrow deposits with tower totals of 20 to 400 on a little noise,
// so that a seed threshold inside that range decides which ones are taus
Grid tau_grid(int core, std::mt19937_64& rng) {
  int grid = core + 8;
  Grid towers = empty_grid(core);
  for (auto& value : towers) value = rng() % 8 == 0 ? tower(static_cast<uint32_t>(rng() % 2), 0) : 0;
  for (int attempt = 0; attempt < 30; ++attempt) {
    int phi = pick(rng, 4, grid - 5), eta = pick(rng, 4, grid - 5);
    bool clear = true;
    for (int dp = -3; dp <= 3 && clear; ++dp) {
      for (int de = -3; de <= 3; ++de) {
        if (towers[(phi + dp) * grid + eta + de] > tower(1, 0)) clear = false;
      }
    }
    if (!clear) continue;
    uint32_t total = static_cast<uint32_t>(pick(rng, 20, 400));
    towers[phi * grid + eta] = tower(total / 2, total - total / 2);
    // a decay product two rows away in phi, inside the strip
    if (rng() % 2) towers[(phi + (rng() % 2 ? 2 : -2)) * grid + eta] = tower(total / 8, 0);
  }
  return towers;
}

void set_tau(dct::Params& params, uint32_t seed_thr, uint32_t iso_floor, uint32_t iso_ratio) {
  params.tau_seed_thr = seed_thr;
  params.tau_iso_floor = iso_floor;
  params.tau_iso_ratio = iso_ratio;
}

// Frames from a given cycle checked against the parameters of their own epoch,
// independently of the model: the epoch changes only in a BCN 0 frame, each
// epoch stays in its bank, and every tau in word 7 is sorted and has ET of at
// least TAU_SEED_THR (ET is C, which holds the seed's T). A floor of 0xFFFF
// makes every tau of this traffic isolated.
class EpochFrames {
 public:
  explicit EpochFrames(Bench& bench) : bench_(bench) {}
  void add(uint32_t epoch, int bank, const dct::Params& params) { epochs_[epoch] = {bank, params}; }
  void check(bool taus_built);
  int taus(uint32_t epoch) const {
    auto found = taus_.find(epoch);
    return found == taus_.end() ? 0 : found->second;
  }

 private:
  struct Entry {
    int bank;
    dct::Params params;
  };
  Bench& bench_;
  std::map<uint32_t, Entry> epochs_;
  std::map<uint32_t, int> taus_;
  uint64_t checked_ = 0;
  int previous_ = -1;
};

void EpochFrames::check(bool taus_built) {
  for (const auto& frame : bench_.seen_frames()) {
    if (frame.cycle <= checked_) continue;
    checked_ = frame.cycle;
    uint64_t header = frame.words.lane0[0];
    uint32_t epoch = static_cast<uint32_t>((header >> 32) & 0xFFu);
    int bank = static_cast<int>((header >> 4) & 1u);
    uint32_t bcn = static_cast<uint32_t>((header >> 40) & 0xFFFu);
    std::string where = "frame at cycle " + std::to_string(frame.cycle) + ", BCN " + std::to_string(bcn) + ", epoch " +
                        std::to_string(epoch);
    auto found = epochs_.find(epoch);
    if (found == epochs_.end() || found->second.bank != bank) {
      bench_.error(where + ": epoch unknown or in bank " + std::to_string(bank));
      continue;
    }
    if (previous_ >= 0 && static_cast<uint32_t>(previous_) != epoch && bcn != 0)
      bench_.error(where + ": epoch changed from " + std::to_string(previous_) + " outside a BCN 0 frame");
    previous_ = static_cast<int>(epoch);

    const dct::Params& params = found->second.params;
    uint64_t records[4] = {frame.words.lane0[7] & 0xFFFFFF, (frame.words.lane0[7] >> 24) & 0xFFFFFF,
                           frame.words.lane1[7] & 0xFFFFFF, (frame.words.lane1[7] >> 24) & 0xFFFFFF};
    uint32_t last_et = 0x3FFF;
    for (uint64_t record : records) {
      uint32_t et = static_cast<uint32_t>(record & 0x3FFF);
      bool iso = (record >> 22) & 1u;
      if (record == 0) continue;
      if (!taus_built) {
        bench_.error(where + ": a tau in a build without the tau finder");
        break;
      }
      ++taus_[epoch];
      if (et < std::max(1u, params.tau_seed_thr) || et > last_et)
        bench_.error(where + ": tau ET " + std::to_string(et) + " against TAU_SEED_THR " +
                     std::to_string(params.tau_seed_thr) + " or out of order");
      if (params.tau_iso_floor == 0xFFFF && !iso) bench_.error(where + ": tau not isolated under a floor of 0xFFFF");
      last_et = et;
    }
  }
}

// Tau parameter words and the 12-word checksum
//
// The three tau words read their reset values in both banks, keep only their
// field bits, take strobed bytes only and are refused in the active bank.
// The checksum is computed here from the written tables and words, as
// software does: one over the first 9 words fails with MISMATCH while
// WALK_CRC shows the 12-word value, and the 12-word one swaps. A change of
// TAU_ISO_RATIO alone after the checksum was taken fails the same way.
void test_commit_tau(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  if (!checksum_self_check()) bench.error("CRC-32 of the test does not give the check value");
  bench.lanes().set_generator([&rng, core](uint64_t) { return tau_grid(core, rng); });
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  bool taus = (bench.read(DCT_REG_CAPS) & DCT_CAPS_TAU) != 0;
  bench.note(std::string("CAPS.TAU ") + (taus ? "1" : "0"));

  const uint16_t words[3] = {DCT_PAR_TAU_SEED_THR, DCT_PAR_TAU_ISO_FLOOR, DCT_PAR_TAU_ISO_RATIO};
  const uint32_t reset[3] = {8, 8, 0x20};
  const uint32_t full[3] = {0x7FF, 0xFFFF, 0xFF};
  int active = bench.model().active_bank();
  int shadow = bench.shadow_bank();
  for (int i = 0; i < 3; ++i) {
    std::string name = "PARAM word " + std::to_string(9 + i);
    for (int bank = 0; bank < 2; ++bank) {
      if (bench.read(static_cast<uint16_t>(DCT_REG_PARAM(bank) + words[i])) != reset[i])
        bench.error(name + " of bank " + std::to_string(bank) + " not at its reset value");
    }
    uint16_t address = static_cast<uint16_t>(DCT_REG_PARAM(shadow) + words[i]);
    bench.expect_write(address, 0xFFFFFFFFu, false, name + " all ones");
    if (bench.read(address) != full[i]) bench.error(name + " keeps bits outside its field");
    bench.expect_write(static_cast<uint16_t>(DCT_REG_PARAM(active) + words[i]), 0, true, name + " of the active bank");
  }
  uint16_t floor = static_cast<uint16_t>(DCT_REG_PARAM(shadow) + DCT_PAR_TAU_ISO_FLOOR);
  if (bench.apb(floor, true, 0x12345678u, 0x1).slverr || bench.read(floor) != 0xFF78u)
    bench.error("TAU_ISO_FLOOR written with byte 0 strobed");
  if (bench.apb(floor, true, 0x0000AB00u, 0x2).slverr || bench.read(floor) != 0xAB78u)
    bench.error("TAU_ISO_FLOOR written with byte 1 strobed");
  bench.expect_write(static_cast<uint16_t>(DCT_REG_PARAM(shadow) + 4 * DCT_PARAM_WORDS), 1, true, "PARAM word 12");

  // nine words, then twelve
  Config first = unity_config(core);
  first.params.epoch = 0x71;
  set_tau(first.params, static_cast<uint32_t>(pick(rng, 4, 60)), static_cast<uint32_t>(pick(rng, 0, 300)),
          static_cast<uint32_t>(pick(rng, 0x10, 0xFF)));
  bench.load_shadow(first, 4);
  bench.dump_config(first);
  bool ue = false;
  uint32_t twelve = software_checksum(first, DCT_PARAM_WORDS);
  uint32_t nine = software_checksum(first, 9);
  if (twelve != bench.model().walk_crc(shadow, ue)) bench.error("the checksum of the test and of the model differ");
  if (commit_with(bench, nine) != DCT_RESULT_MISMATCH) bench.error("a checksum over 9 PARAM words did not fail");
  if (bench.read(DCT_REG_WALK_CRC) != twelve) bench.error("WALK_CRC is not the checksum over 12 PARAM words");
  if (commit_with(bench, twelve) != DCT_RESULT_OK) bench.error("a checksum over 12 PARAM words did not swap");
  if (DCT_CFG_STATUS_EPOCH(bench.status()) != 0x71) bench.error("epoch after the first swap");
  for (int i = 0; i < 3; ++i) {
    if (bench.read(static_cast<uint16_t>(DCT_REG_PARAM(shadow) + words[i])) != first.params.word(9 + i))
      bench.error("PARAM word " + std::to_string(9 + i) + " of the active bank after the swap");
  }
  EpochFrames frames(bench);
  frames.add(0, active, dct::Params{});
  frames.add(0x71, shadow, first.params);
  bench.run_crossings(crossings(bench, 30));
  frames.check(taus);

  // only a tau word changes after the checksum was taken
  bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the drain");
  Config second = unity_config(core);
  second.params = first.params;
  second.params.epoch = 0x72;
  set_tau(second.params, static_cast<uint32_t>(pick(rng, 4, 60)), static_cast<uint32_t>(pick(rng, 0, 300)),
          static_cast<uint32_t>(pick(rng, 0x10, 0xFF)));
  bench.load_shadow(second, 4);
  uint32_t stale = software_checksum(second, DCT_PARAM_WORDS);
  second.params.tau_iso_ratio ^= 0x40;
  bench.expect_write(static_cast<uint16_t>(DCT_REG_PARAM(bench.shadow_bank()) + DCT_PAR_TAU_ISO_RATIO),
                     second.params.tau_iso_ratio, false, "TAU_ISO_RATIO after the checksum");
  bench.dump_config(second);
  if (commit_with(bench, stale) != DCT_RESULT_MISMATCH) bench.error("a stale TAU_ISO_RATIO was not found by the walk");
  if (commit_with(bench, software_checksum(second, DCT_PARAM_WORDS)) != DCT_RESULT_OK)
    bench.error("the commit with TAU_ISO_RATIO in the checksum did not swap");
  if (DCT_CFG_STATUS_EPOCH(bench.status()) != 0x72) bench.error("epoch after the second swap");
  frames.add(0x72, active, second.params);
  bench.run_crossings(crossings(bench, 30));
  frames.check(taus);
  bench.note("frames with taus: epoch 0x71 " + std::to_string(frames.taus(0x71)) + ", epoch 0x72 " +
             std::to_string(frames.taus(0x72)));
  if (taus && (!frames.taus(0x71) || !frames.taus(0x72))) bench.error("no tau seen under one of the epochs");
}

// Commits and rollbacks that switch the tau parameters under tau traffic
//
// One bank takes a threshold of 1 with every tau isolated, the other a
// threshold of 150 that only the larger deposits pass, so a crossing computed
// with the other bank's words shows in word 7. A commit then changes the tau
// words of the second bank, and two rollbacks go back and forth. Every frame
// is compared with the model, and the epochs and taus are checked here too.
void test_rollback_tau(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  bench.lanes().set_generator([&rng, core](uint64_t) { return tau_grid(core, rng); });
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  bool taus = (bench.read(DCT_REG_CAPS) & DCT_CAPS_TAU) != 0;
  EpochFrames frames(bench);
  frames.add(0, bench.model().active_bank(), dct::Params{});

  Config loose = unity_config(core);
  loose.params.epoch = 0x31;
  set_tau(loose.params, 1, 0xFFFF, 0xFF);
  Config tight = unity_config(core);
  tight.params.epoch = 0x32;
  set_tau(tight.params, 150, 0, 0);
  for (const Config* config : {&loose, &tight}) {
    frames.add(config->params.epoch, bench.shadow_bank(), config->params);
    configure(bench, *config, 4);
    bench.run_crossings(6);
    frames.check(taus);
  }

  auto rollback = [&](uint32_t epoch) {
    bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the drain");
    bench.expect_write(DCT_REG_CFG_CTRL, DCT_CFG_CTRL_ROLLBACK, false, "ROLLBACK");
    bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_ROLLBACK_PENDING); }, 9 * 40, "the rollback");
    uint32_t status = bench.status();
    if (DCT_CFG_STATUS_RESULT(status) != DCT_RESULT_ROLLBACK || DCT_CFG_STATUS_EPOCH(status) != epoch)
      bench.error("rollback to epoch " + std::to_string(epoch) + ": CFG_STATUS 0x" + hex(status).substr(8));
    bench.run_crossings(12);
    frames.check(taus);
  };
  rollback(0x31);

  // new tau words in the bank that held epoch 0x32
  bench.run_until([&] { return !(bench.status() & DCT_CFG_STATUS_SHADOW_IN_USE); }, 9 * 40, "the drain");
  Config changed = tight;
  changed.params.epoch = 0x33;
  set_tau(changed.params, 60, 40, 0x30);
  int shadow = bench.shadow_bank();
  for (uint16_t word : {DCT_PAR_EPOCH, DCT_PAR_TAU_SEED_THR, DCT_PAR_TAU_ISO_FLOOR, DCT_PAR_TAU_ISO_RATIO}) {
    bench.expect_write(static_cast<uint16_t>(DCT_REG_PARAM(shadow) + word), changed.params.word(word / 4), false,
                       "tau word of the shadow");
  }
  frames.add(0x33, shadow, changed.params);
  bench.dump_config(changed);
  if (commit_with(bench, software_checksum(changed, DCT_PARAM_WORDS)) != DCT_RESULT_OK)
    bench.error("commit of the changed tau words did not swap");
  bench.run_crossings(12);
  frames.check(taus);
  rollback(0x31);
  rollback(0x33);
  bench.run_crossings(crossings(bench, 20));
  frames.check(taus);

  bench.note("frames with taus: epoch 0x31 " + std::to_string(frames.taus(0x31)) + ", 0x32 " +
             std::to_string(frames.taus(0x32)) + ", 0x33 " + std::to_string(frames.taus(0x33)));
  if (taus && (!frames.taus(0x31) || !frames.taus(0x32) || !frames.taus(0x33)))
    bench.error("no tau seen under one of the epochs");
}

const TestRegistration kRollbackWalk("top_rollback_walk", test_rollback_walk);
const TestRegistration kRollbackWalkResync("top_rollback_walk_resync", test_rollback_walk_resync);
const TestRegistration kRollbackWalkRelock("top_rollback_walk_relock", test_rollback_walk_relock);
const TestRegistration kCommitTau("top_commit_tau", test_commit_tau);
const TestRegistration kRollbackTau("top_rollback_tau", test_rollback_tau);

}  // namespace

}  // namespace tb
