// Board tests, each run in its short form from the test list and its long form
// with more crossings by make board-long

#include <algorithm>
#include <memory>
#include <random>
#include <string>

#include "board.h"
#include "scenario.h"
#include "stimulus.h"

namespace board {

namespace {

constexpr uint32_t kOrbitLength = 16;

// Detector skews: all zero, or 0 to 4 with lane 5 of every chip at 0 and lane
// 10 at 4, so that every chip sees the whole window
enum class Skews { kZero, kFull };

struct Setup {
  Mode mode = Mode::kDuplicated;
  Skews skews = Skews::kZero;
  int hop = 0;
  // Halo lanes with a hop of HOP + 1. Lane 2 of every chip is fed by lane 10
  // of its phi- neighbour, so with full skews and its hop at HOP + 1 it fills
  // the last offset of the exchange window.
  bool spread = false;
};

int crossings(const tb::Options& options, int fallback) { return options.crossings > 0 ? options.crossings : fallback; }

std::unique_ptr<Board> start(const tb::Options& options, int argc, char** argv, const Setup& setup,
                             uint64_t* commit = nullptr, const FrameLog* reference = nullptr) {
  std::unique_ptr<Board> board(new Board(options, argc, argv, setup.mode));
  board->compare_with(reference);
  std::mt19937_64 rng(options.seed * 0x5851F42D4C957F2Dull + 7);
  board->set_hop(setup.hop);
  for (int c = 0; c < kChips; ++c) {
    for (int lane = 0; lane < kLanes; ++lane) {
      int skew = setup.skews == Skews::kZero ? 0 : static_cast<int>(rng() % 5);
      if (setup.skews == Skews::kFull && lane == 5) skew = 0;
      if (setup.skews == Skews::kFull && lane == 10) skew = 4;
      board->set_skew(c, lane, skew);
      if (!core_lane(lane) && setup.spread) board->set_link_hop(c, lane, setup.hop + static_cast<int>(rng() % 2));
    }
    if (setup.spread) {
      board->set_link_hop(c, 2, setup.hop + 1);
      board->set_link_hop(c, 1, setup.hop);
    }
  }
  board->bring_up(kOrbitLength);
  // with full skews every chip locks with lanes at taps 0 and S, by the model
  for (int c = 0; c < kChips && setup.skews == Skews::kFull; ++c) {
    const dct::DctModel& model = board->chip(c).model();
    int low = 99;
    int high = -1;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!((model.lane_aligned() >> lane) & 1u)) continue;
      low = std::min(low, model.lane_tap(lane));
      high = std::max(high, model.lane_tap(lane));
    }
    if (low != 0 || high != model.lock_span())
      board->error("chip " + std::to_string(c) + " locked with taps " + std::to_string(low) + " to " +
                   std::to_string(high) + ", not the whole window");
  }
  uint64_t target = board->configure(commit ? *commit : 0);
  if (commit) *commit = target;
  return board;
}

// Duplicated links on one map, then the same map through the exchange, every
// frame of the second run compared with the first
int exchange_against_duplicated(const tb::Options& options, int argc, char** argv, Setup setup, int length) {
  Setup reference_setup = setup;
  reference_setup.mode = Mode::kDuplicated;
  FrameLog reference;
  int failed = 0;
  // both runs swap to their tables in the same crossing
  uint64_t commit = 0;
  {
    std::unique_ptr<Board> board = start(options, argc, argv, reference_setup, &commit);
    board->run_crossings(static_cast<uint64_t>(length) + 20);
    reference = board->frames();
    failed |= board->finish(options.test + " (duplicated links)");
  }
  setup.mode = Mode::kExchange;
  std::unique_ptr<Board> board = start(options, argc, argv, setup, &commit, &reference);
  board->run_crossings(static_cast<uint64_t>(length));
  failed |= board->finish(options.test);
  return failed;
}

// Duplicated links

BoardRegistration duplicated_zero("board_dup_skew0", [](const tb::Options& options, int argc, char** argv) {
  Setup setup;
  std::unique_ptr<Board> board = start(options, argc, argv, setup);
  board->run_crossings(static_cast<uint64_t>(crossings(options, 120)));
  return board->finish(options.test);
});

BoardRegistration duplicated_full("board_dup_skew_full", [](const tb::Options& options, int argc, char** argv) {
  Setup setup;
  setup.skews = Skews::kFull;
  std::unique_ptr<Board> board = start(options, argc, argv, setup);
  board->run_crossings(static_cast<uint64_t>(crossings(options, 120)));
  return board->finish(options.test);
});

// Exchange mode on one map, each against the duplicated-links run

// The exchange hop of a test: the entry's seed picks one of a range, so that
// the long list covers every value
int hop_from(const tb::Options& options, int low, int high) {
  return low + static_cast<int>(options.seed % static_cast<uint64_t>(high - low + 1));
}

int exchange_entry(const tb::Options& options, int argc, char** argv, Skews skews, int hop) {
  Setup setup;
  setup.skews = skews;
  setup.hop = hop;
  setup.spread = true;
  return exchange_against_duplicated(options, argc, argv, setup, crossings(options, 80));
}

BoardRegistration exchange_zero("board_exchange_skew0", [](const tb::Options& options, int argc, char** argv) {
  return exchange_entry(options, argc, argv, Skews::kZero, 10);
});

BoardRegistration exchange_full("board_exchange_skew_full", [](const tb::Options& options, int argc, char** argv) {
  return exchange_entry(options, argc, argv, Skews::kFull, 10);
});

BoardRegistration hop_small("board_hop_small", [](const tb::Options& options, int argc, char** argv) {
  return exchange_entry(options, argc, argv, Skews::kFull, hop_from(options, 0, 2));
});

BoardRegistration hop_large("board_hop_large", [](const tb::Options& options, int argc, char** argv) {
  return exchange_entry(options, argc, argv, Skews::kFull, hop_from(options, 20, 30));
});

Setup exchange_setup() {
  Setup setup;
  setup.mode = Mode::kExchange;
  setup.skews = Skews::kFull;
  setup.hop = 12;
  setup.spread = true;
  return setup;
}

// Lanes of a chip fed by another chip
uint64_t lanes_from(int chip, int source) {
  uint64_t lanes = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (!core_lane(lane) && neighbour(chip, lane_direction(lane)) == source) lanes |= uint64_t{1} << lane;
  }
  return lanes;
}

// The first crossing with BCN 0 whose header reaches every lane of the chip
// after a cycle and, on the lanes fed by a source chip, left the source's ports
// in a cycle from which it forwards again
uint64_t next_bc0(Board& board, int chip, uint64_t after, int source = -1, uint64_t forwarded = 0) {
  uint64_t k = board.crossing_now();
  for (;; ++k) {
    if (board.chip(chip).lanes().bcn(k) != 0) continue;
    bool later = true;
    for (int lane = 0; lane < kLanes; ++lane) {
      uint64_t arrival = board.arrival(chip, lane, k);
      later = later && arrival > after;
      if (!core_lane(lane) && neighbour(chip, lane_direction(lane)) == source)
        later = later && arrival - dct::kHxDelay - static_cast<uint64_t>(board.link_hop(chip, lane)) >= forwarded;
    }
    if (later) return k;
  }
}

// Frames of a chip over crossings, each lane-bad map against the one wanted
// (or, with either set, one of the two)
void expect_lane_bad(Board& board, int chip, uint64_t first, uint64_t last, uint64_t wanted, uint64_t either,
                     const std::string& what) {
  int seen = 0;
  for (uint64_t k = first; k <= last; ++k) {
    auto frame = board.frames()[chip].find(k);
    if (frame == board.frames()[chip].end()) continue;
    ++seen;
    uint64_t bad = lane_bad(frame->second);
    if (bad != wanted && (either == 0 || bad != (wanted | either)))
      board.error(what + ": chip " + std::to_string(chip) + " crossing " + std::to_string(k) + " lane-bad map " +
                  tb::hex(bad) + ", expected " + tb::hex(wanted) +
                  (either ? " or " + tb::hex(wanted | either) : std::string()));
  }
  if (seen == 0) board.error(what + ": no frame of chip " + std::to_string(chip) + " in crossings " +
                             std::to_string(first) + " to " + std::to_string(last));
}

// A neighbour's reset alone in mid-traffic: the chips around it see its lanes
// bad and relock them at the first BCN 0 crossing after its release, with no
// software action on them
BoardRegistration neighbour_reset("board_neighbour_reset", [](const tb::Options& options, int argc, char** argv) {
  Setup setup = exchange_setup();
  std::unique_ptr<Board> board = start(options, argc, argv, setup);
  constexpr int kReset = 2;
  board->run_crossings(5);
  uint64_t reset_at = board->crossing_now();
  for (int c = 0; c < kChips; ++c) board->disturb(c, reset_at - 1, UINT64_MAX);
  board->chip(kReset).assert_reset();
  int held = crossings(options, 24);
  board->run_crossings(static_cast<uint64_t>(held));
  uint64_t released = board->cycle();
  board->release(kReset);

  // Port words from cycle 2 after the release are forwarded, so each chip
  // relocks the lanes at the first BCN 0 crossing whose headers left the reset
  // chip from then on
  uint64_t relock = 0;
  for (int c = 0; c < kChips; ++c) {
    if (c != kReset) relock = std::max(relock, next_bc0(*board, c, released, kReset, released + 2));
  }
  for (int c = 0; c < kChips; ++c) {
    board->undisturb(c);
    board->disturb(c, reset_at - 1, relock);
  }
  board->run(board->chip(0).lanes().base() + 9 * (relock + 20) - board->cycle());
  board->run_crossings(12);

  // each neighbour: its lanes from the reset chip bad during the reset, all good after the relock
  for (int c = 0; c < kChips; ++c) {
    if (c == kReset) continue;
    uint64_t from = lanes_from(c, kReset);
    if (!from) board->error("chip " + std::to_string(c) + " has no lane from the reset chip");
    expect_lane_bad(*board, c, reset_at + 3, reset_at + static_cast<uint64_t>(held) - 1, board->mask(c) | from, 0,
                    "during the neighbour's reset");
    expect_lane_bad(*board, c, relock + 1, relock + 20, board->mask(c), 0, "after the relock");
    uint32_t aligned = board->chip(c).read(DCT_REG_LANE_ALIGNED_LO);
    if ((aligned & from) != from)
      board->error("chip " + std::to_string(c) + " LANE_ALIGNED 0x" + tb::hex(aligned).substr(8) +
                   " misses lanes of the released neighbour");
  }
  return board->finish(options.test);
});

// A word corrupted on one hop is flagged by the receiving chip only
BoardRegistration hop_corrupt("board_hop_corrupt", [](const tb::Options& options, int argc, char** argv) {
  Setup setup = exchange_setup();
  std::unique_ptr<Board> board = start(options, argc, argv, setup);
  std::mt19937_64 rng(options.seed * 31 + 5);
  int hits = crossings(options, 6);
  std::vector<std::tuple<int, int, uint64_t>> corrupted;
  for (int i = 0; i < hits; ++i) {
    int chip = static_cast<int>(rng() % kChips);
    int lane;
    do lane = static_cast<int>(rng() % kLanes);
    while (core_lane(lane) || (board->mask(chip) >> lane) & 1u);
    uint64_t k = board->crossing_now() + 6 + 8 * static_cast<uint64_t>(i);
    // the CRC covers words 0 to 7 and the CRC field of word 8
    int word = static_cast<int>(rng() % 9);
    int bit = static_cast<int>(rng() % (word == 8 ? 16 : 64));
    board->corrupt(chip, lane, board->arrival(chip, lane, k) + static_cast<uint64_t>(word), uint64_t{1} << bit);
    board->disturb(chip, k, k);
    corrupted.emplace_back(chip, lane, k);
  }
  board->run_crossings(8 * static_cast<uint64_t>(hits) + 20);
  for (const auto& [chip, lane, k] : corrupted) {
    for (int c = 0; c < kChips; ++c) {
      uint64_t wanted = board->mask(c) | (c == chip ? uint64_t{1} << lane : 0);
      expect_lane_bad(*board, c, k, k, wanted, 0, "word corrupted on the hop to lane " + std::to_string(lane) +
                                                     " of chip " + std::to_string(chip));
    }
  }
  return board->finish(options.test);
});

// TX_EN of one direction cleared and set again: the receiving chip loses those
// lanes and relocks them at a BCN 0 crossing
BoardRegistration tx_enable("board_tx_en", [](const tb::Options& options, int argc, char** argv) {
  Setup setup = exchange_setup();
  std::unique_ptr<Board> board = start(options, argc, argv, setup);
  constexpr int kSender = 0;
  constexpr int kDirection = kEtaPlus;
  int receiver = neighbour(kSender, kDirection);
  // the receiver's lanes on the side facing the sender's eta+ outputs
  uint64_t cut = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (lane_direction(lane) == opposite(kDirection)) cut |= uint64_t{1} << lane;
  }
  uint64_t from = board->crossing_now();
  board->disturb(receiver, from - 1, UINT64_MAX);
  board->write_exchange(kSender, board->hx_ctrl(kSender) & ~(1u << kDirection));
  int off = crossings(options, 20);
  board->run_crossings(static_cast<uint64_t>(off));
  uint64_t on_cycle = board->cycle();
  board->write_exchange(kSender, board->hx_ctrl(kSender));
  uint64_t relock = next_bc0(*board, receiver, on_cycle, kSender, on_cycle);
  board->undisturb(receiver);
  board->disturb(receiver, from - 1, relock);
  board->run(board->chip(0).lanes().base() + 9 * (relock + 16) - board->cycle());
  expect_lane_bad(*board, receiver, from + 3, from + static_cast<uint64_t>(off) - 2, board->mask(receiver) | cut, 0,
                  "TX_EN of the sender's eta+ clear");
  expect_lane_bad(*board, receiver, relock + 1, relock + 14, board->mask(receiver), 0, "TX_EN set again");
  return board->finish(options.test);
});

// RX_EN without one direction: lane ID errors on the lanes of that direction only
BoardRegistration rx_enable("board_rx_en_wrong", [](const tb::Options& options, int argc, char** argv) {
  Setup setup = exchange_setup();
  std::unique_ptr<Board> board = start(options, argc, argv, setup);
  constexpr int kChip = 1;
  constexpr int kDirection = kPhiPlus;
  uint64_t wrong = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (lane_direction(lane) == kDirection) wrong |= uint64_t{1} << lane;
  }
  // The frames in flight, up to about three crossings before the one being
  // sent, already take the new RX_EN
  uint64_t from = board->crossing_now();
  board->disturb(kChip, from - 4, UINT64_MAX);
  board->write_mid_crossing(kChip, dct::kRegHxCtrl, board->hx_ctrl(kChip) & ~(1u << (8 + kDirection)));
  int length = crossings(options, 12);
  board->run_crossings(static_cast<uint64_t>(length));
  uint64_t restored = board->write_mid_crossing(kChip, dct::kRegHxCtrl, board->hx_ctrl(kChip));
  uint64_t relock = next_bc0(*board, kChip, restored + 18);
  board->undisturb(kChip);
  board->disturb(kChip, from - 4, relock);
  board->run(board->chip(0).lanes().base() + 9 * (relock + 14) - board->cycle());
  expect_lane_bad(*board, kChip, from + 1, from + static_cast<uint64_t>(length) - 3, board->mask(kChip) | wrong, 0,
                  "RX_EN without phi+");
  expect_lane_bad(*board, kChip, relock + 1, relock + 12, board->mask(kChip), 0, "RX_EN right again");
  return board->finish(options.test);
});

// Design review case H2: chips lock with neighbour B held in reset, B's lanes
// masked or FORCE_LOCK, their lanes at detector offset 3 and B's at 0. After
// B's release and the unmask, B's halo is aligned from the next BCN 0 crossing.
int late_neighbour(const tb::Options& options, int argc, char** argv, bool forced) {
  constexpr int kLate = 0;
  std::unique_ptr<Board> board(new Board(options, argc, argv, Mode::kExchange));
  board->set_hop(12);
  for (int c = 0; c < kChips; ++c) {
    for (int lane = 0; lane < kLanes; ++lane) board->set_skew(c, lane, c == kLate ? 0 : 3);
    if (c == kLate) continue;
    if (forced) board->force_lock(c);
    else board->mask_extra(c, lanes_from(c, kLate));
  }
  board->hold(kLate);
  for (int c = 0; c < kChips; ++c) {
    if (c != kLate) board->disturb(c, 0, UINT64_MAX);
  }
  board->bring_up(kOrbitLength);
  board->configure();
  board->run_crossings(4);

  uint64_t released = board->cycle();
  board->release(kLate);
  board->run_crossings(4);
  uint64_t unmasked = board->cycle();
  for (int c = 0; c < kChips; ++c) {
    if (c == kLate) continue;
    board->mask_extra(c, 0);
    if (!forced) board->write_mid_crossing(c, DCT_REG_LANE_MASK_LO, static_cast<uint32_t>(board->mask(c)));
  }
  uint64_t relock = 0;
  for (int c = 0; c < kChips; ++c) {
    if (c != kLate) relock = std::max(relock, next_bc0(*board, c, board->cycle(), kLate, released + 2));
  }
  for (int c = 0; c < kChips; ++c) {
    if (c == kLate) continue;
    board->undisturb(c);
    board->disturb(c, 0, relock);
  }
  int after = crossings(options, 30);
  board->run(board->chip(0).lanes().base() + 9 * (relock + static_cast<uint64_t>(after) + 2) - board->cycle());
  for (int c = 0; c < kChips; ++c) {
    if (c == kLate) continue;
    expect_lane_bad(*board, c, relock + 1, relock + static_cast<uint64_t>(after), board->mask(c), 0,
                    "the late neighbour's halo");
    uint32_t aligned = board->chip(c).read(DCT_REG_LANE_ALIGNED_LO);
    uint64_t from = lanes_from(c, kLate);
    if ((aligned & from) != from)
      board->error("chip " + std::to_string(c) + " LANE_ALIGNED 0x" + tb::hex(aligned).substr(8) +
                   " misses lanes of the late neighbour");
  }
  board->note("late neighbour released in cycle " + std::to_string(released) + ", lanes unmasked in cycle " +
              std::to_string(unmasked) + ", relock at crossing " + std::to_string(relock));
  return board->finish(options.test);
}

BoardRegistration late_masked("board_h2_masked", [](const tb::Options& options, int argc, char** argv) {
  return late_neighbour(options, argc, argv, false);
});

BoardRegistration late_forced("board_h2_forced", [](const tb::Options& options, int argc, char** argv) {
  return late_neighbour(options, argc, argv, true);
});

// Commits under traffic on one chip at a time while its neighbours run on
BoardRegistration commit_traffic("board_commit_traffic", [](const tb::Options& options, int argc, char** argv) {
  Setup setup = exchange_setup();
  std::unique_ptr<Board> board = start(options, argc, argv, setup);
  int commits = crossings(options, 3);
  std::mt19937_64 rng(options.seed * 17 + 3);
  for (int i = 0; i < commits; ++i) {
    tb::Bench& chip = board->chip(static_cast<int>(rng() % kChips));
    tb::Config config = tb::random_config(rng, kCore);
    chip.load_shadow(config, 2);
    chip.commit(3);
  }
  board->run_crossings(20);
  return board->finish(options.test);
});

}  // namespace

}  // namespace board
