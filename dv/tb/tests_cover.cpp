// Directed top-level tests for coverage points that the other tests reach without checking

#include <cstdio>
#include <deque>
#include <string>

#include "bench.h"
#include "scenario.h"
#include "stimulus.h"

namespace tb {

namespace {

// Every word of two spy entries, input and output ring
//
// Each ring row holds three of the nine words, so a whole entry goes through
// every row select arm of the window. The input words are compared with the
// frames built again from the entry's tag, the output words with the frames
// the testbench saw at the port, and every read with the model by the bench.
void test_spy_ring_words(Bench& bench) {
  const int core = bench.core();
  const int grid = bench.grid();
  const int lanes = bench.lanes().lanes();
  auto grid_of_bcn = [core](uint64_t bcn) {
    std::mt19937_64 local(3000 + bcn);
    return physics_grid(core, local, 6, 3);
  };
  bench.lanes().set_generator([&](uint64_t crossing) { return grid_of_bcn(bench.lanes().bcn(crossing)); });
  bring_up(bench, kOrbit, [&](int lane) { return lane % 5; });
  configure(bench, unity_config(core));
  bench.run_crossings(4);

  const int post = pick(bench.rng(), 1, static_cast<int>(kOrbit) - 1);
  bench.expect_write(DCT_REG_SPY_CONFIG, DCT_SPY_CONFIG_POST_COUNT(post), false, "SPY_CONFIG");
  bench.expect_write(DCT_REG_SPY_CTRL, DCT_SPY_CTRL_ARM, false, "ARM");
  bench.run_crossings(static_cast<uint64_t>(pick(bench.rng(), 66, 80)));
  bench.expect_write(DCT_REG_SPY_CTRL, DCT_SPY_CTRL_TRIGGER, false, "TRIGGER");
  if (!bench.run_until([&] { return (bench.read(DCT_REG_SPY_STATUS) & DCT_SPY_STATUS_BUSY) == 0; }, 9 * 200,
                       "spy freeze"))
    return;
  // the window reads take hundreds of crossings, longer than the bench keeps frames
  const std::deque<Bench::SeenFrame> before_freeze = bench.seen_frames();
  uint32_t position = bench.read(DCT_REG_SPY_POSITION);
  if (DCT_SPY_POSITION_FILLED(position) != DCT_SPY_ENTRIES) bench.error("ring not full after the freeze");
  const int newest = static_cast<int>((DCT_SPY_POSITION_NEXT(position) + DCT_SPY_ENTRIES - 1) % DCT_SPY_ENTRIES);
  const int trigger = static_cast<int>(DCT_SPY_POSITION_TRIGGER(position));

  int wrong = 0;
  auto report = [&](const std::string& text) {
    if (wrong++ < 8) bench.error(text);
  };

  for (int entry : {trigger, newest}) {
    bench.write(DCT_REG_SPY_ADDR, DCT_SPY_ADDR(0, entry, 0, 0));
    const uint32_t tag = bench.read(DCT_REG_SPY_TAG);
    const LaneDriver::Grid towers = grid_of_bcn(tag);

    // input ring: lane by lane within a word, as the window advances
    for (int word = 0; word < static_cast<int>(DCT_SPY_WORDS); ++word) {
      for (int lane = 0; lane < lanes; ++lane) {
        uint32_t tower[16];
        for (int t = 0; t < 16; ++t) {
          int phi = 4 * (lane / (grid / 4)) + t / 4;
          int eta = 4 * (lane % (grid / 4)) + t % 4;
          tower[t] = towers[phi * grid + eta];
        }
        const auto frame = build_lane_frame(lane, tag, tag == 0, tower);
        uint64_t low = bench.read(DCT_REG_SPY_DATA_LO);
        uint32_t valid = bench.read(DCT_REG_SPY_DATA_VALID);
        uint64_t high = bench.read(DCT_REG_SPY_DATA_HI);
        uint64_t seen = (high << 32) | low;
        if (seen != frame[word] || valid != 1)
          report("input entry " + std::to_string(entry) + " word " + std::to_string(word) + " lane " +
                 std::to_string(lane) + " reads " + hex(seen) + " valid " + std::to_string(valid) + ", sent " +
                 hex(frame[word]));
      }
    }

    // output ring: the last frame with this BCN before the freeze
    const Bench::SeenFrame* sent = nullptr;
    for (const auto& frame : before_freeze) {
      if (((frame.words.lane0[0] >> 40) & 0xFFF) == tag) sent = &frame;
    }
    if (!sent) {
      bench.error("no output frame with BCN " + std::to_string(tag) + " before the freeze");
      continue;
    }
    bench.write(DCT_REG_SPY_ADDR, DCT_SPY_ADDR(1, entry, 0, 0));
    for (int word = 0; word < static_cast<int>(DCT_SPY_WORDS); ++word) {
      for (int lane = 0; lane < 2; ++lane) {
        uint64_t low = bench.read(DCT_REG_SPY_DATA_LO);
        uint64_t high = bench.read(DCT_REG_SPY_DATA_HI);
        uint64_t seen = (high << 32) | low;
        uint64_t expected = lane ? sent->words.lane1[word] : sent->words.lane0[word];
        if (seen != expected)
          report("output entry " + std::to_string(entry) + " word " + std::to_string(word) + " lane " +
                 std::to_string(lane) + " reads " + hex(seen) + ", sent " + hex(expected));
      }
    }
  }
  if (wrong) bench.error("ring words differ from the frames sent and seen: " + std::to_string(wrong));
  bench.run_crossings(4);
}

TestRegistration spy_ring_words("top_spy_ring_words", test_spy_ring_words);

}  // namespace

}  // namespace tb
