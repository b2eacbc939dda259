// Top-level tests of the cycles in which LANE_MASK and a spy PLAY are taken

#include <cstdio>
#include <string>

#include "bench.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

namespace {

constexpr int kSpan = 6;

// Lane 0 runs at skew 0 in every test here, so it opens the lock window and
// crossing k is at the alignment point from cycle base + 9k + 4.
uint64_t read_point(Bench& bench, uint64_t crossing) { return bench.lanes().base() + 9 * crossing + 4; }
uint64_t word8_point(Bench& bench, uint64_t crossing) { return read_point(bench, crossing) + 8; }

// Next crossing with that lane BCN whose read point is at least margin cycles ahead
uint64_t upcoming(Bench& bench, uint32_t bcn, uint64_t margin) {
  uint64_t crossing = bench.current_crossing();
  while (read_point(bench, crossing) < bench.cycle() + margin || bench.lanes().bcn(crossing) != bcn) ++crossing;
  return crossing;
}

void traffic(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  bench.lanes().set_generator([&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
}

const Bench::SeenFrame* frame_of(Bench& bench, uint64_t crossing) {
  uint64_t start = word8_point(bench, crossing) + 72;
  for (const auto& frame : bench.seen_frames()) {
    if (frame.cycle == start) return &frame;
  }
  return nullptr;
}

uint64_t lane_bad(const Bench::SeenFrame& frame) { return frame.words.lane1[1] & 0xFFFFFFFFFull; }

std::string signed_offset(int offset) { return (offset < 0 ? "" : "+") + std::to_string(offset); }

// Lane-bad bit of one lane in the frame of crossing k, against the expected value
void expect_bad(Bench& bench, uint64_t crossing, int lane, bool want, const std::string& what) {
  const Bench::SeenFrame* frame = frame_of(bench, crossing);
  if (!frame) {
    bench.error(what + ": no output frame");
    return;
  }
  bool seen = (lane_bad(*frame) >> lane) & 1u;
  if (seen != want)
    bench.error(what + ": lane " + std::to_string(lane) + " lane-bad " + std::to_string(seen) + ", expected " +
                std::to_string(want));
  else if (bench.options().verbose)
    bench.note(what + ": lane " + std::to_string(lane) + " lane-bad " + std::to_string(seen));
}

// LANE_MASK written with every access cycle from A_n - 6 to A_n + 6
//
// The lane checks of crossing n take LANE_MASK as it is in cycle A_n + 1, so a
// write with A <= A_n applies to crossing n and a later one first to n + 1.
// Each round masks one lane with its access around A_n and clears the mask with
// the same offset around A_(n+2), then reads the lane-bad bits of crossings
// n - 1 to n + 3. The lanes send good frames, so only the mask makes a lane bad.
void test_mask_checks(Bench& bench) {
  traffic(bench);
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  const int lanes = bench.lanes().lanes();
  for (int offset = -kSpan; offset <= kSpan; ++offset) {
    int lane = pick(bench.rng(), 1, lanes - 1);
    uint32_t bit = lane < 32 ? 1u << lane : 0;
    uint16_t addr = lane < 32 ? DCT_REG_LANE_MASK_LO : DCT_REG_LANE_MASK_HI;
    uint32_t value = lane < 32 ? bit : 1u << (lane - 32);
    // BCN 8 keeps every crossing of the round away from the relock at BCN 0
    uint64_t n = upcoming(bench, 8, 9 * 3 + kSpan);
    bench.apb_at(word8_point(bench, n) + offset, addr, true, value);
    bench.apb_at(word8_point(bench, n + 2) + offset, addr, true, 0);
    bench.run(word8_point(bench, n + 3) + 72 + 9 - bench.cycle());

    bool early = offset <= 0;
    std::string what = "LANE_MASK access A_n" + signed_offset(offset);
    expect_bad(bench, n - 1, lane, false, what + ", crossing n-1");
    expect_bad(bench, n, lane, early, what + ", crossing n");
    expect_bad(bench, n + 1, lane, true, what + ", crossing n+1");
    expect_bad(bench, n + 2, lane, !early, what + " cleared at A_(n+2)" + signed_offset(offset) + ", crossing n+2");
    expect_bad(bench, n + 3, lane, false, what + " cleared, crossing n+3");
  }
  bench.run_crossings(4);
}

// LANE_MASK written with every access cycle from R_n - 6 to R_n + 6 of a BCN 0 crossing n
//
// The relock at crossing n takes LANE_MASK as it is in cycle R_n, so a write
// with A <= R_n - 1 counts for it. Two lanes lose their alignment by three bad
// frames a few crossings before n. Their BC0 headers of n arrive in R_n - 4
// (skew 0, tap 4) and in R_n (skew 4, tap 0), at both ends of the relock range.
// Clearing their mask relocks them at n when the write counts and otherwise one
// orbit later. Setting the mask of the unmasked lanes keeps them out of the
// relock at n when the write counts. LANE_ALIGNED is read after the write and
// the lane-bad bits of n and n + 1 are checked. The lane checks of n take the
// mask in A_n + 1, after every write of the sweep, so a lane is bad in n only
// while it is unaligned or masked.
void test_mask_relock(Bench& bench) {
  traffic(bench);
  const int early_lane = 5;  // skew 0
  const int late_lane = 4;   // skew 4
  const uint32_t both = (1u << early_lane) | (1u << late_lane);
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  const int lanes = bench.lanes().lanes();
  const uint32_t all = lanes >= 32 ? 0xFFFFFFFFu : (1u << lanes) - 1;

  for (int unmask = 1; unmask >= 0; --unmask) {
    for (int offset = -kSpan; offset <= kSpan; ++offset) {
      uint64_t n = upcoming(bench, 0, 9 * 8 + kSpan);
      for (int lane : {early_lane, late_lane}) {
        for (uint64_t k = n - 5; k <= n - 3; ++k) bench.lanes().inject(lane, k, LaneError::kCrc);
      }
      if (unmask) bench.write(DCT_REG_LANE_MASK_LO, both);

      // both lanes are unaligned from R_(n-2) + 1
      bench.apb_at(read_point(bench, n - 1), DCT_REG_LANE_ALIGNED_LO, false);
      bench.apb_at(read_point(bench, n) + offset, DCT_REG_LANE_MASK_LO, true, unmask ? 0 : both);
      bool counts = offset <= -1;
      bool relocked = unmask ? counts : !counts;
      std::string what = std::string(unmask ? "LANE_MASK cleared" : "LANE_MASK set") + " with access R_n" +
                         signed_offset(offset) + " of a BCN 0 crossing";

      uint32_t aligned = bench.apb_at(read_point(bench, n) + 10, DCT_REG_LANE_ALIGNED_LO, false).rdata;
      uint32_t want = relocked ? all : all & ~both;
      if (aligned != want) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: LANE_ALIGNED_LO 0x%08x at R_n+10, expected 0x%08x", what.c_str(),
                      aligned, want);
        bench.error(text);
      } else if (bench.options().verbose) {
        bench.note(what + (relocked ? ": relocked at n" : ": not relocked at n"));
      }
      bench.run(word8_point(bench, n + 1) + 72 + 9 - bench.cycle());
      for (int lane : {early_lane, late_lane}) {
        expect_bad(bench, n, lane, !relocked || !unmask, what + ", crossing n");
        expect_bad(bench, n + 1, lane, !relocked || !unmask, what + ", crossing n+1");
      }

      // back to every lane aligned and unmasked, by the relock one orbit later
      if (!unmask) bench.write(DCT_REG_LANE_MASK_LO, 0);
      if (!relocked || !unmask) {
        uint64_t next = upcoming(bench, 0, 9);
        bench.run(read_point(bench, next) + 12 - bench.cycle());
      }
      if (bench.read(DCT_REG_LANE_ALIGNED_LO) != all) bench.error(what + ": lanes not aligned again one orbit later");
    }
  }
  bench.run_crossings(4);
}

// SPY_CTRL.PLAY with every access cycle from H + 8 to H + 14 of the lock
//
// PLAY is refused while the block is unlocked, and LOCKED rises in H + 12.
// The spy takes the command in A + 1, so a PLAY with A <= H + 10 returns
// SLVERR and starts nothing, and one with A >= H + 11 is accepted and plays
// entry 5, tagged BCN 4, on crossing 4 of the lock orbit. PLAY_LANES is 0, so
// only the PLAYBACK flag marks the pass. Each round starts from a reset.
void test_play_lock(Bench& bench) {
  traffic(bench);
  find_phase0(bench);
  const int lanes = bench.lanes().lanes();
  const uint32_t tag = 4;
  const int entry = 5;
  for (int offset = 8; offset <= 14; ++offset) {
    bench.lanes().stop();
    bench.assert_reset();
    bench.run(5);
    bench.release_reset_with_access(DCT_REG_ORBIT_LEN, true, kOrbit);
    bench.write(DCT_REG_SPY_ADDR, DCT_SPY_ADDR(0, entry, 0, 0));
    bench.write(DCT_REG_SPY_TAG, tag);
    bench.write(DCT_REG_SPY_PLAY, DCT_SPY_PLAY_FIRST(entry) | DCT_SPY_PLAY_LENGTH(1));
    for (int l = 0; l < lanes; ++l) {
      bench.lanes().set_skew(l, l % 5);
      bench.lanes().set_window(l, 0, UINT64_MAX);
    }
    bench.start_traffic(kOrbit, 10);

    uint64_t h = bench.lanes().base();
    bool accepted = offset >= 11;
    std::string what = "PLAY with access H+" + std::to_string(offset);
    ApbSeen seen = bench.apb_at(h + offset, DCT_REG_SPY_CTRL, true, DCT_SPY_CTRL_PLAY);
    if (seen.slverr == accepted)
      bench.error(what + ": " + (seen.slverr ? "SLVERR" : "OKAY") + ", expected " + (accepted ? "OKAY" : "SLVERR"));
    else if (bench.options().verbose)
      bench.note(what + ": " + (seen.slverr ? "SLVERR" : "OKAY"));

    bench.run(word8_point(bench, tag + 1) + 72 + 9 - bench.cycle());
    uint32_t status = bench.read(DCT_REG_SPY_STATUS);
    uint32_t result = DCT_SPY_STATUS_RESULT(status);
    uint32_t want = accepted ? DCT_PLAY_RESULT_DONE : DCT_PLAY_RESULT_NONE;
    if (result != want || (status & (DCT_SPY_STATUS_WAITING | DCT_SPY_STATUS_PLAYING)))
      bench.error(what + ": SPY_STATUS " + hex(status) + ", expected RESULT " + std::to_string(want) +
                  " and no playback running");
    for (uint64_t k = 2; k <= tag + 1; ++k) {
      const Bench::SeenFrame* frame = frame_of(bench, k);
      bool flag = frame && ((frame->words.lane0[0] >> 2) & 1u);
      bool want_flag = accepted && k == tag;
      if (!frame)
        bench.error(what + ": no frame of crossing " + std::to_string(k));
      else if (flag != want_flag)
        bench.error(what + ": PLAYBACK flag " + std::to_string(flag) + " on crossing " + std::to_string(k) +
                    ", expected " + std::to_string(want_flag));
    }
    bench.run_crossings(4);
  }
}

TestRegistration mask_checks("top_timing_mask_checks", test_mask_checks);
TestRegistration mask_relock("top_timing_mask_relock", test_mask_relock);
TestRegistration play_lock("top_timing_play_lock", test_play_lock);

}  // namespace

}  // namespace tb
