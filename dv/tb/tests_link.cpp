// Top-level tests of the link timing at the end of the post-reset clear and of ORBIT_LEN and ORBIT_PRESET writes

#include <algorithm>
#include <cstdio>
#include <string>
#include <utility>

#include "bench.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

namespace {

constexpr uint32_t kLongOrbit = 40;
constexpr int kSweep = 6;

// Lane 0 runs at skew 0 in every pattern here, so it opens the lock window and
// crossing k is at the alignment point from cycle base + 9k + 4.
uint64_t read_point(Bench& bench, uint64_t crossing) { return bench.lanes().base() + 9 * crossing + 4; }

// First crossing from this one on whose lane BCN is the given value
uint64_t crossing_with_bcn(Bench& bench, uint64_t from, uint32_t bcn) {
  uint64_t crossing = from;
  while (bench.lanes().bcn(crossing) != bcn) ++crossing;
  return crossing;
}

// Next crossing with that lane BCN whose read point is at least margin cycles ahead
uint64_t upcoming(Bench& bench, uint32_t bcn, uint64_t margin) {
  uint64_t crossing = bench.current_crossing();
  while (read_point(bench, crossing) < bench.cycle() + margin) ++crossing;
  return crossing_with_bcn(bench, crossing, bcn);
}

void traffic(Bench& bench) {
  auto& rng = bench.rng();
  int core = bench.core();
  bench.lanes().set_generator([&rng, core](uint64_t) { return physics_grid(core, rng, 6, 3); });
}

// BCN in the output header of the frame built from crossing k, -1 when none came
int frame_bcn(Bench& bench, uint64_t crossing) {
  uint64_t start = read_point(bench, crossing) + 8 + 72;
  for (const auto& frame : bench.seen_frames()) {
    if (frame.cycle == start) return static_cast<int>((frame.words.lane0[0] >> 40) & 0xFFF);
  }
  return -1;
}

bool played(Bench& bench, uint64_t crossing) {
  uint64_t start = read_point(bench, crossing) + 8 + 72;
  for (const auto& frame : bench.seen_frames()) {
    if (frame.cycle == start) return (frame.words.lane0[0] >> 2) & 1u;
  }
  return false;
}

// BC0 headers at every offset around the first lane cycle after the clear
//
// The lanes start fresh, so the first BC0 header of lane l comes in cycle
// base + skew. Headers before the first cycle the aligner looks at are
// ignored, and a lock event that misses a lane is discarded, so the block then
// locks on the BC0 one orbit later. The model decides every case; the test
// also checks the lock crossing from the rule directly.
void test_clear_bc0(Bench& bench) {
  traffic(bench);
  find_phase0(bench);
  const int lanes = bench.lanes().lanes();
  for (int pattern = 0; pattern < 2; ++pattern) {
    for (int offset = -kSweep; offset <= kSweep; ++offset) {
      bench.lanes().stop();
      bench.assert_reset();
      bench.run(static_cast<uint64_t>(pick(bench.rng(), 1, 6)));
      uint64_t release = bench.cycle();
      uint64_t first = release + bench.model().first_lane_cycle();
      int latest = 0;
      for (int l = 0; l < lanes; ++l) {
        int skew = pattern == 0 ? 0 : l % 5;
        latest = std::max(latest, skew);
        bench.lanes().set_skew(l, skew);
        bench.lanes().set_window(l, 0, UINT64_MAX);
      }
      bench.lanes().start(first + offset, kOrbit);
      bench.release_reset_with_access(DCT_REG_ORBIT_LEN, true, kOrbit);
      if (!bench.wait_lock(3 * kOrbit)) return;

      // every lane's first header counts only when the earliest one is seen
      uint64_t lock_crossing = offset >= 0 ? 0 : kOrbit;
      uint64_t last = read_point(bench, lock_crossing + 4) + 8 + 72 + 9;
      if (bench.cycle() < last) bench.run(last - bench.cycle());
      uint64_t expected = read_point(bench, lock_crossing + 2) + 8 + 72;
      uint64_t seen = 0;
      for (const auto& frame : bench.seen_frames()) {
        if (frame.cycle > release && !seen) seen = frame.cycle;
      }
      int bcn = frame_bcn(bench, lock_crossing + 2);
      if (seen != expected || bcn != 2)
        bench.error("BC0 at offset " + std::to_string(offset) + " from the first lane cycle, skews 0 to " +
                    std::to_string(latest) + ": first frame " + std::to_string(static_cast<int64_t>(seen - release)) +
                    " cycles after the release, expected " + std::to_string(expected - release) +
                    " (BCN 2 of lane crossing " + std::to_string(lock_crossing + 2) + ")");
      bench.read(DCT_REG_LINK_STATUS);
      bench.read(DCT_REG_LANE_ALIGNED_LO);
      bench.read(DCT_REG_BCN);
    }
  }
}

// ORBIT_LEN written at every access cycle around the read point of crossing n
//
// Lowering: the lanes count to 40 and ORBIT_LEN drops to 21 while crossing n
// would get BCN 21, so n gets BCN 0 when the new length applies to it and 21
// otherwise. Raising: ORBIT_LEN goes from 16 to 40 while crossing n would wrap
// to 0, so n gets BCN 16 or 0. The lanes switch to the new length on the
// crossing the rule gives, so a block that switches on another crossing also
// fails the BCN check of its lanes there. Lane 3 sends bad frames on the three
// crossings before n, so its loss of alignment is undone exactly when n gets
// BCN 0 and its BC0 header relocks it.
void test_orbit_len_boundary(Bench& bench) {
  traffic(bench);
  const int span = 12;
  for (int raise = 0; raise < 2; ++raise) {
    uint32_t orbit = raise ? kOrbit : kLongOrbit;
    uint32_t bcn = raise ? 0 : 21;
    uint32_t length = raise ? kLongOrbit : 21;
    for (int offset = -span; offset <= span; ++offset) {
      bring_up(bench, orbit, [](int lane) { return lane % 5; });
      uint64_t crossing = upcoming(bench, bcn, 9 * 6 + span);
      uint64_t access = read_point(bench, crossing) + offset;
      // lane 3 loses its alignment on crossing n - 1, and only a relock at n undoes the loss
      const int lane = 3;
      for (uint64_t k = crossing - 3; k < crossing; ++k) bench.lanes().inject(lane, k, LaneError::kCrc);
      // the new length counts for crossing n when A <= R_n - 4 and for n + 1 when
      // A <= R_n + 5, and the lanes follow it
      uint64_t change = crossing + (offset <= -4 ? 0 : offset <= 5 ? 1 : 2);
      bench.lanes().change_orbit(change, length);
      bench.apb_at(access, DCT_REG_ORBIT_LEN, true, length);
      bench.run(read_point(bench, crossing) + 8 + 72 + 18 - bench.cycle());
      int seen = frame_bcn(bench, crossing);
      int want = offset <= -4 ? (raise ? 16 : 0) : (raise ? 0 : 21);
      if (seen != want)
        bench.error("ORBIT_LEN " + std::to_string(length) + " with access " + std::to_string(offset) +
                    " cycles from R_n: crossing n has BCN " + std::to_string(seen) + ", expected " +
                    std::to_string(want));
      bool relocked = want == 0;
      uint32_t lost = DCT_MON_LANE_LOST(bench.read(static_cast<uint16_t>(DCT_REG_MON_LANE(lane))));
      if (lost != (relocked ? 0u : 1u))
        bench.error("ORBIT_LEN " + std::to_string(length) + " with access " + std::to_string(offset) +
                    " cycles from R_n: lane " + std::to_string(lane) + " LOST " + std::to_string(lost) + ", expected " +
                    (relocked ? "0 after the relock on BCN 0" : "1"));
      bench.read(DCT_REG_MON_LANE_LOST);
      if (bench.options().verbose)
        bench.note("ORBIT_LEN " + std::to_string(length) + " access R_n" + (offset < 0 ? "" : "+") +
                   std::to_string(offset) + ": crossing n BCN " + std::to_string(seen) + ", lane LOST " +
                   std::to_string(lost));
      bench.read(DCT_REG_BCN);
    }
  }
}

// ORBIT_LEN written at every access cycle around the playback decision of crossing n
//
// The decision for crossing n is taken in cycle R_n - 2 from the BCN that n
// will have. With the lanes at BCN 20 before n and ORBIT_LEN dropping to 21:
// a first entry tagged 0 starts its pass on the first crossing that wraps to
// BCN 0 under the new length (n, n + 1 or n + 2 by the access cycle), and a
// first entry tagged 21 ends with NO_BCN when the new length counts for n and
// otherwise starts its pass on n. A block whose decision took another length
// than the crossing would start one orbit late or not at all. PLAY_LANES is 0,
// so only the PLAYBACK flag marks the pass.
void test_orbit_len_playback(Bench& bench) {
  traffic(bench);
  const int span = 8;
  for (int variant = 0; variant < 2; ++variant) {
    uint32_t tag = variant == 0 ? 0 : 21;
    for (int offset = -span; offset <= span; ++offset) {
      bring_up(bench, kLongOrbit, [](int lane) { return lane % 5; });
      bench.write(DCT_REG_SPY_ADDR, DCT_SPY_ADDR(0, 5, 0, 0));
      bench.write(DCT_REG_SPY_TAG, tag);
      bench.write(DCT_REG_SPY_PLAY, DCT_SPY_PLAY_FIRST(5) | DCT_SPY_PLAY_LENGTH(1));
      bench.write(DCT_REG_PLAY_LANES_LO, 0);
      bench.write(DCT_REG_PLAY_LANES_HI, 0);
      uint64_t crossing = upcoming(bench, 21, 9 * 6 + span);
      // PLAY once the crossings before n have passed tag 0, so only n and later can match
      bench.run_until([&] { return bench.lanes().bcn(bench.current_crossing()) >= 6; }, 9 * kLongOrbit, "BCN 6");
      bench.write(DCT_REG_SPY_CTRL, DCT_SPY_CTRL_PLAY);
      uint64_t decision = read_point(bench, crossing) - 2;
      // the write counts for crossing n and its decision when A <= R_n - 4, and
      // for n + 1 when A <= R_n + 5
      bool applies = offset <= -2;
      int wrap = applies ? 0 : offset <= 7 ? 1 : 2;
      bench.lanes().change_orbit(crossing + static_cast<uint64_t>(wrap), 21);
      bench.apb_at(decision + offset, DCT_REG_ORBIT_LEN, true, 21);
      bench.run_until(
          [&] {
            bool idle = !(bench.read(DCT_REG_SPY_STATUS) & DCT_SPY_STATUS_BUSY);
            if (!idle) bench.run(9);
            return idle;
          },
          9 * 3 * kLongOrbit, "the end of playback");
      bench.run_crossings(4);
      std::string where = variant == 0 ? "tag 0" : "tag 21";
      int first = -1;
      for (int i = 0; i < 3 && first < 0; ++i) {
        if (played(bench, crossing + i)) first = i;
      }
      uint32_t result = DCT_SPY_STATUS_RESULT(bench.read(DCT_REG_SPY_STATUS));
      if (bench.options().verbose)
        bench.note(where + " ORBIT_LEN access decision" + (offset < 0 ? "" : "+") + std::to_string(offset) +
                   ": first played crossing n+" + std::to_string(first) + ", result " + std::to_string(result));

      int want_first = variant == 0 ? wrap : (applies ? -1 : 0);
      uint32_t want_result = variant == 1 && applies ? DCT_PLAY_RESULT_NO_BCN : DCT_PLAY_RESULT_DONE;
      auto pass = [](int index) { return index < 0 ? std::string("no pass") : "pass from n+" + std::to_string(index); };
      if (first != want_first || result != want_result)
        bench.error(where + ", ORBIT_LEN access " + std::to_string(offset) + " cycles from the decision: " + pass(first) +
                    " result " + std::to_string(result) + ", expected " + pass(want_first) + " result " +
                    std::to_string(want_result));
    }
  }
}

// Transfers set up from 3 cycles before to 2 after the end of the clear
//
// A transfer whose access cycle would come before cycle D takes D as its access
// cycle, and a later one is served as usual. A register, a monitor and a spy
// window access are tried at every offset, each after its own reset, while the
// lanes keep running so that the lock after each reset is compared as well.
void test_reset_access(Bench& bench) {
  traffic(bench);
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  const uint16_t addresses[] = {DCT_REG_ORBIT_LEN, DCT_REG_MON_STATUS, DCT_REG_SPY_STATUS};
  for (uint16_t address : addresses) {
    for (int offset = -3; offset <= 2; ++offset) {
      bench.run(static_cast<uint64_t>(pick(bench.rng(), 0, 40)));
      bench.assert_reset();
      bench.run(static_cast<uint64_t>(pick(bench.rng(), 1, 6)));
      bench.release_reset();
      uint64_t setup = bench.clear_end() + static_cast<uint64_t>(offset);
      bench.run(setup - bench.cycle());
      bool write = address == DCT_REG_ORBIT_LEN;
      ApbSeen seen = bench.apb(address, write, kOrbit);
      uint64_t access = std::max(setup + 1, bench.clear_end());
      uint64_t want = access + bench.apb_wait_states(address) - setup;
      if (seen.cycles != want) {
        char text[160];
        std::snprintf(text, sizeof text,
                      "transfer to 0x%03x set up %d cycles from the end of the clear took %llu cycles, expected %llu",
                      address, offset, static_cast<unsigned long long>(seen.cycles),
                      static_cast<unsigned long long>(want));
        bench.error(text);
      }
      if (!write) bench.write(DCT_REG_ORBIT_LEN, kOrbit);
      bench.wait_lock(3 * kOrbit);
      bench.run_crossings(14);
    }
  }
}

// Reads of the link registers at every access cycle around their changes
//
// Lane 0 runs at skew 0, so the first BC0 header of lane crossing k is in
// cycle H = base + 9k, its read point R_k is H + 4 and its phase 0 is R_k + 10.
// Each read is checked by the model and against the rule here: LOCKED,
// SEEKING and the lanes of a lock from H + 12, FORCE_LOCK pending up to
// H + 10 when the decision in H + 11 uses it, BCN and ORBIT of the latest
// processed crossing whose phase 0 is at or before the access cycle, a lane
// lost from the event cycle P0_m of its third bad frame, a relock at a BCN 0
// crossing n from R_n + 1, and SEEKING from 79 cycles after the last
// processed phase 0 of a resync.
constexpr uint32_t kPreset = 0x5A5A17;
constexpr int kLossLane = 3;

uint64_t phase0_of(Bench& bench, uint64_t crossing) { return read_point(bench, crossing) + 10; }

// Orbit of lane crossing n when crossing first is the lock crossing
uint32_t orbit_of(Bench& bench, uint64_t first, uint64_t crossing, uint32_t preset) {
  uint32_t orbit = preset;
  for (uint64_t k = first + 1; k <= crossing; ++k) {
    if (bench.lanes().bcn(k) == 0) orbit = (orbit + 1) & 0xFFFFFF;
  }
  return orbit;
}

const char* register_name(uint16_t addr) {
  switch (addr) {
    case DCT_REG_LINK_CTRL:
      return "LINK_CTRL";
    case DCT_REG_LINK_STATUS:
      return "LINK_STATUS";
    case DCT_REG_LANE_ALIGNED_LO:
      return "LANE_ALIGNED_LO";
    case DCT_REG_BCN:
      return "BCN";
    case DCT_REG_ORBIT:
      return "ORBIT";
    default:
      return "register";
  }
}

void expect_read(Bench& bench, uint64_t access, int offset, const std::string& change, uint16_t addr, uint32_t want,
                 uint32_t mask = 0xFFFFFFFFu) {
  uint32_t seen = bench.apb_at(access, addr, false).rdata;
  char text[200];
  std::snprintf(text, sizeof text, "%s read with access %s%+d: 0x%08x, expected 0x%08x in bits 0x%08x",
                register_name(addr), change.c_str(), offset, seen, want & mask, mask);
  if ((seen ^ want) & mask)
    bench.error(text);
  else if (bench.options().verbose)
    bench.note(text);
}

// Lock rise. Every lock starts from a reset with the lanes at skews 0 to 4.
// Under FORCE_LOCK the other lanes run at skews 2 to 6, so the window starts
// at offset 2 and leaves lane 0 out, R is H + 6 and LOCKED still rises in H + 12.
void reads_at_lock(Bench& bench) {
  const int lanes = bench.lanes().lanes();
  const uint32_t all = lanes >= 32 ? 0xFFFFFFFFu : (1u << lanes) - 1;
  const std::pair<uint16_t, bool> registers[] = {{DCT_REG_LINK_STATUS, false},
                                                 {DCT_REG_LANE_ALIGNED_LO, false},
                                                 {DCT_REG_LINK_CTRL, true},
                                                 {DCT_REG_LINK_STATUS, true}};
  int round = 0;
  for (const auto& [addr, force] : registers) {
    for (int offset = -3; offset <= 2; ++offset, ++round) {
      bench.lanes().stop();
      bench.assert_reset();
      bench.run(5);

      // SEEKING is 0 in cycle D and rises with the first lane word in use, D + 2
      uint32_t status = bench.release_reset_with_access(DCT_REG_LINK_STATUS, false, 0).rdata;
      if (status != 0) bench.error("LINK_STATUS read with access D: " + std::to_string(status) + ", expected 0");
      expect_read(bench, bench.clear_end() + 3, 3, "D", DCT_REG_LINK_STATUS, DCT_LINK_STATUS_SEEKING);
      bench.write(DCT_REG_ORBIT_LEN, kOrbit);
      bench.write(DCT_REG_ORBIT_PRESET, kPreset);
      if (force) bench.write(DCT_REG_LINK_CTRL, DCT_LINK_CTRL_FORCE_LOCK);
      for (int l = 0; l < lanes; ++l) {
        bench.lanes().set_skew(l, force && l > 0 ? 2 + l % 5 : l % 5);
        bench.lanes().set_window(l, 0, UINT64_MAX);
      }
      bench.start_traffic(kOrbit, 10);
      uint64_t lock = bench.lanes().base() + 12;
      uint64_t access = lock + static_cast<uint64_t>(offset);
      bool locked = offset >= 0;
      uint32_t want = 0;
      if (addr == DCT_REG_LINK_STATUS) want = locked ? DCT_LINK_STATUS_LOCKED : DCT_LINK_STATUS_SEEKING;
      if (addr == DCT_REG_LANE_ALIGNED_LO) want = locked ? all : 0;
      if (addr == DCT_REG_LINK_CTRL) want = offset >= -1 ? 0 : DCT_LINK_CTRL_FORCE_LOCK;
      expect_read(bench, access, offset, force ? "H+12, FORCE_LOCK" : "H+12", addr, want);
      if (force) expect_read(bench, access + 3, offset + 3, "H+12, lane 0 outside the window", DCT_REG_LANE_ALIGNED_LO,
                             all & ~1u);

      // the first processed crossing is the one with BCN 2
      int step = round % 5 - 2;
      bool orbit = (round / 5) % 2;
      uint64_t first = phase0_of(bench, 2) + (force ? 2 : 0);
      if (orbit)
        expect_read(bench, first + step, step, "P0 of BCN 2", DCT_REG_ORBIT, step >= 0 ? kPreset : 0);
      else
        expect_read(bench, first + step, step, "P0 of BCN 2", DCT_REG_BCN, step >= 0 ? 2 : 0);
      bench.run_crossings(4);
    }
  }
}

// FORCE_LOCK and LANE_MASK written with every access cycle from H + 6 to H + 12
//
// The decision in H + 11 sees FORCE_LOCK as pending in H + 10 and LANE_MASK as
// it is in H + 9, so a write with A <= H + 8 counts for the event at H and a
// later one first for the next BC0 event, one orbit later at H'. Three setups
// turn on it. Under FORCE_LOCK lane 0 sits alone at offset 0 outside the
// window. With a mask, lane 5 arrives at offset 7 outside the window. With an
// unmask, lane 5 is masked when its header arrives in H, so that header is
// ignored, and the unmask fails the event when it counts for it; a later unmask
// lets H lock without lane 5, which then relocks at the next BCN 0 crossing.
// FORCE_LOCK is read in every cycle from three after the write to H + 14.
void writes_at_lock(Bench& bench) {
  const int lanes = bench.lanes().lanes();
  const uint32_t all = lanes >= 32 ? 0xFFFFFFFFu : (1u << lanes) - 1;
  const int late = 5;
  const uint32_t bit = 1u << late;
  enum Setup { kForce, kMaskLate, kUnmask };
  const char* names[] = {"FORCE_LOCK", "LANE_MASK of a late lane", "LANE_MASK cleared"};

  for (int setup = kForce; setup <= kUnmask; ++setup) {
    for (int offset = 6; offset <= 12; ++offset) {
      int last_read = setup == kForce ? std::max(offset + 3, 14) : offset + 3;
      for (int read = offset + 3; read <= last_read; ++read) {
        bench.lanes().stop();
        bench.assert_reset();
        bench.run(5);
        bench.release_reset_with_access(DCT_REG_ORBIT_LEN, true, kOrbit);
        if (setup == kUnmask) bench.write(DCT_REG_LANE_MASK_LO, bit);
        for (int l = 0; l < lanes; ++l) {
          int skew = l % 5;
          if (setup == kForce && l > 0) skew = 2 + l % 5;
          if (setup == kMaskLate && l == late) skew = 7;
          bench.lanes().set_skew(l, skew);
          bench.lanes().set_window(l, 0, UINT64_MAX);
        }
        bench.start_traffic(kOrbit, 10);

        // lane 0 opens the collection in H, and H' is the BC0 event after it
        uint64_t h = bench.lanes().base();
        uint64_t next = h + 9 * kOrbit;
        bool counts = offset <= 8;
        bool lock_at_h = setup == kUnmask ? !counts : counts;
        std::string what = std::string(names[setup]) + " at H+" + std::to_string(offset);
        std::string change = what + ", H";
        if (setup == kForce)
          bench.apb_at(h + offset, DCT_REG_LINK_CTRL, true, DCT_LINK_CTRL_FORCE_LOCK);
        else
          bench.apb_at(h + offset, DCT_REG_LANE_MASK_LO, true, setup == kUnmask ? 0 : bit);

        uint32_t aligned = setup == kForce ? all & ~1u : all & ~bit;
        if (setup == kUnmask && !lock_at_h) aligned = all;
        if (setup == kForce)
          expect_read(bench, h + read, read, change, DCT_REG_LINK_CTRL,
                      lock_at_h && read >= 11 ? 0 : DCT_LINK_CTRL_FORCE_LOCK);
        int status = std::max(12, read + (setup == kForce ? 3 : 0));
        expect_read(bench, h + status, status, change, DCT_REG_LINK_STATUS,
                    lock_at_h ? DCT_LINK_STATUS_LOCKED : DCT_LINK_STATUS_SEEKING);
        expect_read(bench, h + status + 3, status + 3, change, DCT_REG_LANE_ALIGNED_LO, lock_at_h ? aligned : 0);

        if (lock_at_h && setup == kUnmask) {
          // lane 5 relocks at crossing 16, BCN 0, whose read point is H' + 4
          int step = offset - 10;
          expect_read(bench, next + 4 + step, step, what + ", R_n of the relock", DCT_REG_LANE_ALIGNED_LO,
                      step >= 1 ? all : aligned);
        } else if (!lock_at_h) {
          int step = (offset + read) % 2;
          uint64_t status_at = next + 12;
          if (setup == kForce) {
            expect_read(bench, next + 10 + step, 10 + step, change + "'", DCT_REG_LINK_CTRL,
                        step ? 0 : DCT_LINK_CTRL_FORCE_LOCK);
            status_at = next + 14;
          } else {
            status_at = next + 11 + step;
          }
          expect_read(bench, status_at, static_cast<int>(status_at - next), change + "'", DCT_REG_LINK_STATUS,
                      status_at >= next + 12 ? DCT_LINK_STATUS_LOCKED : DCT_LINK_STATUS_SEEKING);
          expect_read(bench, status_at + 3, static_cast<int>(status_at + 3 - next), change + "'",
                      DCT_REG_LANE_ALIGNED_LO, status_at + 3 >= next + 12 ? aligned : 0);
        }
        bench.run_crossings(4);
      }
    }
  }
}

// BCN and ORBIT around an ordinary phase 0 and around the one of a BCN 0 crossing
void reads_at_phase0(Bench& bench) {
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  for (uint32_t bcn : {8u, 0u}) {
    for (uint16_t addr : {DCT_REG_BCN, DCT_REG_ORBIT}) {
      for (int offset = -2; offset <= 2; ++offset) {
        uint64_t crossing = upcoming(bench, bcn, 20);
        uint64_t access = phase0_of(bench, crossing) + static_cast<uint64_t>(offset);
        uint64_t shown = offset >= 0 ? crossing : crossing - 1;
        uint32_t want = addr == DCT_REG_BCN ? bench.lanes().bcn(shown) : orbit_of(bench, 0, shown, 0);
        expect_read(bench, access, offset, bcn ? "P0 of BCN 8" : "P0 of BCN 0", addr, want);
      }
    }
  }
}

// Loss of lane 3 after three bad frames ending on crossing m, and its relock at
// the next BCN 0 crossing n. A loss on the last crossing of the orbit is undone
// by the relock at the crossing right after it, so the lane reads aligned throughout.
void reads_at_loss(Bench& bench) {
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  const uint32_t bit = 1u << kLossLane;
  for (int offset = -3; offset <= 12; ++offset) {
    uint64_t m = upcoming(bench, 8, 9 * 4);
    for (uint64_t k = m - 2; k <= m; ++k) bench.lanes().inject(kLossLane, k, LaneError::kCrc);
    if (offset <= 3) {
      uint64_t access = phase0_of(bench, m) + static_cast<uint64_t>(offset);
      expect_read(bench, access, offset, "P0_m of the third bad frame", DCT_REG_LANE_ALIGNED_LO, offset < 0 ? bit : 0,
                  bit);
    }
    uint64_t n = crossing_with_bcn(bench, m + 1, 0);
    uint64_t access = read_point(bench, n) + static_cast<uint64_t>(offset);
    expect_read(bench, access, offset, "R_n of the relock", DCT_REG_LANE_ALIGNED_LO, offset >= 1 ? bit : 0, bit);
  }
  for (int offset = -3; offset <= 12; ++offset) {
    uint64_t m = upcoming(bench, kOrbit - 1, 9 * 4);
    for (uint64_t k = m - 2; k <= m; ++k) bench.lanes().inject(kLossLane, k, LaneError::kCrc);
    uint64_t access = phase0_of(bench, m) + static_cast<uint64_t>(offset);
    expect_read(bench, access, offset, "P0_m of a third bad frame at the orbit end", DCT_REG_LANE_ALIGNED_LO, bit, bit);
  }
}

// RESYNC with access cycles around the phase 0 of crossing s: BCN and ORBIT keep
// the last processed crossing, and SEEKING rises 79 cycles after its phase 0
void reads_at_resync(Bench& bench) {
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  bench.write(DCT_REG_ORBIT_PRESET, kPreset);
  uint64_t lock = 0;
  uint32_t preset = 0;
  for (int round = 0; round < 20; ++round) {
    int before = round % 4 - 3;
    int offset = (round / 4) % 5 - 2;
    uint64_t s = upcoming(bench, 5, 9 * 3);
    uint64_t a = phase0_of(bench, s) + static_cast<uint64_t>(before);
    bench.apb_at(a, DCT_REG_LINK_CTRL, true, DCT_LINK_CTRL_RESYNC);
    uint64_t last = a + 1 >= phase0_of(bench, s) ? s : s - 1;
    std::string where = "a=P0_s" + std::to_string(before) + ", a";
    expect_read(bench, a + 3, 3, where, DCT_REG_BCN, bench.lanes().bcn(last));
    expect_read(bench, a + 6, 6, where, DCT_REG_ORBIT, orbit_of(bench, lock, last, preset));
    expect_read(bench, a + 9, 9, where, DCT_REG_LANE_ALIGNED_LO, 0);
    uint64_t seek = phase0_of(bench, last) + 79;
    expect_read(bench, seek + static_cast<uint64_t>(offset), offset, "P0+79 after " + where, DCT_REG_LINK_STATUS,
                offset >= 0 ? DCT_LINK_STATUS_SEEKING : 0);
    // the next BC0 header from the rise of SEEKING on locks again
    lock = crossing_with_bcn(bench, (seek - bench.lanes().base() + 8) / 9, 0);
    preset = kPreset;
    bench.run_until([&] { return bench.cycle() > read_point(bench, lock) + 9; }, 9 * 3 * kOrbit, "the relock");
    if (!bench.wait_lock(3 * kOrbit)) return;
  }
}

// ORBIT_PRESET written with every access cycle from H + 7 to H + 12 of a lock
//
// A lock gives its BC0 crossing the orbit that ORBIT_PRESET holds in cycle
// H + 11, so a write with A <= H + 10 names the lock orbit and a later one
// only the next lock. Each round writes a value of its own first, unlocks with
// a RESYNC at the phase 0 of a BCN 5 crossing s and relocks on the first BCN 0
// crossing k after the rise of SEEKING, whose first header comes from lane 0
// in H = base + 9k. The new value is written at H + offset. ORBIT is read in
// the lock orbit and after the wrap into the next one, and the orbit field of
// every output header from crossing k + 2 to k + 17 is checked.
void test_orbit_preset(Bench& bench) {
  traffic(bench);
  bring_up(bench, kOrbit, [](int lane) { return lane % 5; });
  for (int offset = 7; offset <= 12; ++offset) {
    uint32_t before = 0x3C0000u + 0x11u * static_cast<uint32_t>(offset);
    uint32_t written = 0xA50000u + 0x101u * static_cast<uint32_t>(offset);
    bench.write(DCT_REG_ORBIT_PRESET, before);

    uint64_t s = upcoming(bench, 5, 9 * 3);
    bench.apb_at(phase0_of(bench, s), DCT_REG_LINK_CTRL, true, DCT_LINK_CTRL_RESYNC);
    uint64_t seek = phase0_of(bench, s) + 79;
    uint64_t k = crossing_with_bcn(bench, (seek - bench.lanes().base() + 8) / 9, 0);
    uint64_t h = bench.lanes().base() + 9 * k;
    bench.apb_at(h + static_cast<uint64_t>(offset), DCT_REG_ORBIT_PRESET, true, written);

    bool counts = offset <= 10;
    uint32_t orbit = counts ? written : before;
    std::string what = "ORBIT_PRESET at H+" + std::to_string(offset);
    expect_read(bench, h + 16, 16, what + ", H", DCT_REG_LINK_STATUS, DCT_LINK_STATUS_LOCKED);
    expect_read(bench, phase0_of(bench, k + 5), 0, what + ", P0 of BCN 5", DCT_REG_ORBIT, orbit);
    expect_read(bench, phase0_of(bench, k + 16), 0, what + ", P0 of BCN 0", DCT_REG_ORBIT, (orbit + 1) & 0xFFFFFF);
    expect_read(bench, phase0_of(bench, k + 16) + 3, 3, what + ", P0 of BCN 0", DCT_REG_ORBIT_PRESET, written);

    bench.run(read_point(bench, k + 17) + 8 + 72 + 9 - bench.cycle());
    for (uint64_t crossing = k + 2; crossing <= k + 17; ++crossing) {
      uint32_t want = orbit_of(bench, k, crossing, orbit);
      const Bench::SeenFrame* frame = nullptr;
      uint64_t start = read_point(bench, crossing) + 8 + 72;
      for (const auto& seen : bench.seen_frames()) {
        if (seen.cycle == start) frame = &seen;
      }
      uint32_t header = frame ? static_cast<uint32_t>((frame->words.lane0[0] >> 8) & 0xFFFFFF) : 0;
      std::string where = what + ": crossing k+" + std::to_string(crossing - k);
      if (!frame)
        bench.error(where + ": no output frame");
      else if (header != want)
        bench.error(where + ": header orbit 0x" + hex(header).substr(10) + ", expected 0x" + hex(want).substr(10));
      else if (bench.options().verbose && crossing == k + 2)
        bench.note(where + ": header orbit 0x" + hex(header).substr(10) +
                   (counts ? ", the write counted" : ", the earlier value"));
    }
  }
  bench.run_crossings(4);
}

void test_reads(Bench& bench) {
  traffic(bench);
  find_phase0(bench);
  reads_at_lock(bench);
  writes_at_lock(bench);
  reads_at_phase0(bench);
  reads_at_loss(bench);
  reads_at_resync(bench);
  bench.run_crossings(4);
}

TestRegistration clear_bc0("top_link_clear_bc0", test_clear_bc0);
TestRegistration reset_access("top_link_reset_access", test_reset_access);
TestRegistration orbit_len_boundary("top_link_orbit_len", test_orbit_len_boundary);
TestRegistration orbit_len_playback("top_link_orbit_len_playback", test_orbit_len_playback);
TestRegistration reads("top_link_reads", test_reads);
TestRegistration orbit_preset("top_link_orbit_preset", test_orbit_preset);

}  // namespace

}  // namespace tb
