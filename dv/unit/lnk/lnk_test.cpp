// Aligner test of dct_lnk. A transmitter drives the lanes with skew, slips and frame
// faults, and a model of the lock, tap and frame check rules, written from the
// specification, predicts every processed crossing: its phase 0 cycle, sideband,
// towers, lane-bad map and error report. The model follows both alignment modes, with
// the core lanes delayed by HX_DELAY + HOP in exchange mode and the halo lanes sent
// as a neighbour's exchange outputs would arrive.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb.h"
#include "verilated.h"

namespace {

// The region size follows from the width of the lane port of the build
constexpr int LANES = static_cast<int>(std::remove_reference_t<decltype(Vtb::lane_data)>::Words) / 2;
constexpr int GRID = LANES == 36 ? 24 : 16;
constexpr int CORE = GRID - 8;
static_assert(GRID * GRID / 16 == LANES, "CORE 16 or CORE 8 build");
constexpr int TPC = GRID * GRID / 8;
constexpr int GROUPS = 8;
constexpr int GROUP_ROWS = GRID / GROUPS;
constexpr int PATCHES = GRID / 4;
constexpr int TOWERS_PER_LANE = 16;
constexpr int TOWER_W = 22;
constexpr int WORDS = 9;
constexpr int SPAN_DUPLICATED = 4;
constexpr int SPAN_EXCHANGE = 5;
constexpr int HX_DELAY = 2;
constexpr int LOCK_RISE = 12;
constexpr int BAD_RUN = 3;
constexpr int FIRST_BCN = 2;
constexpr int LATENCY = 72;
constexpr int CLEAR_CYCLES = 70;
// Lane words count from the second cycle after the clear is done
constexpr int LANE_START_DELAY = 2;
constexpr uint64_t BC0_HEADER = 0x179;  // bits 63:55, marker 0xBC and BC0
constexpr uint32_t ORBIT_MASK = 0xFFFFFF;

// The first output word leaves at A + 72 and phase 0 is at A + 2, so the last word of
// a crossing leaves at P0 + 78 and the datapath is empty from P0 + 79 on.
constexpr int DRAIN = LATENCY - 2 + WORDS;

// Bit positions of the error report: valid, kinds (word_invalid .. crc), lost, relocked
enum Kind { KIND_CRC, KIND_BC0, KIND_BCN, KIND_LANE_ID, KIND_MARKER, KIND_VALID, KIND_COUNT };
const char* const KIND_NAMES[KIND_COUNT] = {"crc", "bc0", "bcn", "lane_id", "marker", "valid"};

enum Fault {
  FAULT_NONE,
  FAULT_VALID,
  FAULT_MARKER,
  FAULT_LANE_ID,
  FAULT_BCN,
  FAULT_BC0_MISSING,
  FAULT_BC0_WRONG,
  FAULT_CRC_PAYLOAD,
  FAULT_CRC_WORD8,
  FAULT_DEAD,
  FAULT_FAKE_HEADER
};

struct Word {
  bool valid;
  uint64_t data;
};

uint64_t lane_bit(int lane) { return uint64_t{1} << lane; }

// Field access on Verilator port values of any width
template <typename T>
uint64_t field(const T& value, int lsb, int width) {
  uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return (static_cast<uint64_t>(value) >> lsb) & mask;
}

template <std::size_t N>
uint64_t field(const VlWide<N>& value, int lsb, int width) {
  uint64_t result = 0;
  for (int offset = 0; offset < width; offset++) {
    int bit = lsb + offset;
    if ((value[bit / 32] >> (bit % 32)) & 1) result |= uint64_t{1} << offset;
  }
  return result;
}

template <std::size_t N>
void set_lane_word(VlWide<N>& value, int lane, uint64_t data) {
  value[2 * lane] = static_cast<uint32_t>(data);
  value[2 * lane + 1] = static_cast<uint32_t>(data >> 32);
}

// CRC-16/CCITT-FALSE, bit by bit
uint16_t crc16_bits(uint16_t crc, uint64_t value, int bits) {
  for (int bit = bits - 1; bit >= 0; bit--) {
    bool feedback = ((crc >> 15) ^ (value >> bit)) & 1;
    crc = static_cast<uint16_t>(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

uint16_t frame_crc(const std::vector<Word>& words) {
  uint16_t crc = 0xFFFF;
  for (int k = 0; k < WORDS - 1; k++) crc = crc16_bits(crc, words[k].data, 64);
  return crc;
}

uint32_t payload_tower(const std::vector<Word>& words, int tower) {
  uint32_t value = 0;
  for (int offset = 0; offset < TOWER_W; offset++) {
    int bit = tower * TOWER_W + offset;
    if ((words[1 + bit / 64].data >> (bit % 64)) & 1) value |= 1u << offset;
  }
  return value;
}

bool is_bc0_header(const Word& word) { return word.valid && (word.data >> 55) == BC0_HEADER; }

// Exchange geometry. A halo lane's direction names the side of the grid where it
// lies (0 eta+, 1 eta-, 2 phi+, 3 phi-, then the corners eta+phi+, eta-phi+,
// eta+phi-, eta-phi-), and -1 marks a core lane.
int lane_direction(int lane) {
  int row = lane / PATCHES;
  int column = lane % PATCHES;
  int eta = column == 0 ? -1 : (column == PATCHES - 1 ? 1 : 0);
  int phi = row == 0 ? -1 : (row == PATCHES - 1 ? 1 : 0);
  if (eta == 0 && phi == 0) return -1;
  if (phi == 0) return eta > 0 ? 0 : 1;
  if (eta == 0) return phi > 0 ? 2 : 3;
  if (phi > 0) return eta > 0 ? 4 : 5;
  return eta > 0 ? 6 : 7;
}

bool is_core_lane(int lane) { return lane_direction(lane) < 0; }

// The neighbour's patch: moved CORE/4 patches towards the core in each coordinate
// where the halo patch lies in the halo
int source_id(int lane) {
  int row = lane / PATCHES;
  int column = lane % PATCHES;
  if (column == 0) column = CORE / 4;
  if (column == PATCHES - 1) column = PATCHES - 1 - CORE / 4;
  if (row == 0) row = CORE / 4;
  if (row == PATCHES - 1) row = PATCHES - 1 - CORE / 4;
  return row * PATCHES + column;
}

// Lane transmitter: one frame per lane every nine cycles, through a per-lane queue
// that holds the lane's skew
struct Transmitter {
  std::mt19937_64 rng{1};
  int orbit_len = 16;
  int bcn_start = 10;
  // Payload words with the BC0 header pattern, off in the directed scenarios
  bool fake_headers = false;
  long now = 0;
  long next_push = 0;
  long crossing = 0;
  std::vector<std::deque<Word>> queues = std::vector<std::deque<Word>>(LANES);
  std::map<std::pair<int, long>, Fault> faults;
  std::vector<bool> dead = std::vector<bool>(LANES, false);
  std::vector<int> ids = [] {
    std::vector<int> own(LANES);
    for (int lane = 0; lane < LANES; lane++) own[lane] = lane;
    return own;
  }();
  std::vector<std::vector<long>> bc0_cycles = std::vector<std::vector<long>>(LANES);

  int bcn_of(long index) const { return static_cast<int>((bcn_start + index) % orbit_len); }

  // Next crossing at or after `from` with the given BCN
  long next_with_bcn(long from, int bcn) const {
    long index = from;
    while (bcn_of(index) != bcn) index++;
    return index;
  }

  void add_skew(int lane, int cycles) {
    for (int i = 0; i < cycles; i++) queues[lane].push_back({false, rng()});
  }

  // The lane loses words, so everything after arrives earlier
  void slip_earlier(int lane, int cycles) {
    for (int i = 0; i < cycles && !queues[lane].empty(); i++) queues[lane].pop_front();
  }

  std::vector<Word> make_frame(int lane, int bcn, Fault fault) {
    std::vector<Word> words(WORDS);
    uint64_t header = (uint64_t{0xBC} << 56) | (uint64_t{bcn == 0} << 55) | ((rng() & 7) << 52) |
                      (uint64_t(bcn) << 40) | (uint64_t(ids[lane]) << 32) | (rng() & 0xFFFFFFFF);
    switch (fault) {
      case FAULT_MARKER: header ^= uint64_t(1 + rng() % 255) << 56; break;
      case FAULT_LANE_ID: header ^= uint64_t(1 + rng() % 255) << 32; break;
      case FAULT_BCN: header ^= uint64_t(1 + rng() % 4095) << 40; break;
      case FAULT_BC0_MISSING: header &= ~(uint64_t{1} << 55); break;
      case FAULT_BC0_WRONG: header |= uint64_t{1} << 55; break;
      default: break;
    }
    words[0] = {true, header};
    for (int k = 1; k < WORDS - 1; k++) words[k] = {true, rng()};
    words[WORDS - 1] = {true, rng()};
    if (!fake_headers) {
      for (int k = 1; k < WORDS; k++) {
        if ((words[k].data >> 55) == BC0_HEADER) words[k].data ^= uint64_t{1} << 55;
      }
    }
    if (fault == FAULT_FAKE_HEADER) {
      words[2].data = (words[2].data & ((uint64_t{1} << 55) - 1)) | (BC0_HEADER << 55);
    }
    words[WORDS - 1].data = (words[WORDS - 1].data & ~uint64_t{0xFFFF}) | frame_crc(words);
    switch (fault) {
      case FAULT_CRC_PAYLOAD: words[1 + rng() % 7].data ^= uint64_t{1} << (rng() % 64); break;
      case FAULT_CRC_WORD8: words[WORDS - 1].data ^= uint64_t{1} << (rng() % 16); break;
      case FAULT_VALID: words[rng() % WORDS].valid = false; break;
      default: break;
    }
    if (fault == FAULT_DEAD) {
      for (auto& word : words) word.valid = false;
    }
    return words;
  }

  std::vector<Word> tick() {
    if (now == next_push) {
      for (int lane = 0; lane < LANES; lane++) {
        auto found = faults.find({lane, crossing});
        Fault fault = found == faults.end() ? FAULT_NONE : found->second;
        if (dead[lane]) fault = FAULT_DEAD;
        for (const auto& word : make_frame(lane, bcn_of(crossing), fault)) {
          queues[lane].push_back(word);
        }
      }
      crossing++;
      next_push += WORDS;
    }
    std::vector<Word> out(LANES);
    for (int lane = 0; lane < LANES; lane++) {
      if (queues[lane].empty()) {
        out[lane] = {false, rng()};
      } else {
        out[lane] = queues[lane].front();
        queues[lane].pop_front();
      }
      if (is_bc0_header(out[lane])) bc0_cycles[lane].push_back(now);
    }
    now++;
    return out;
  }
};

// Expected result of one processed crossing
struct Expected {
  long p0 = 0;
  long crossing = 0;
  int bcn = 0;
  uint32_t orbit = 0;
  uint64_t lane_bad = 0;
  uint64_t lane_error = 0;
  uint64_t lost = 0;
  bool relocked = false;
  int kinds = 0;
  std::vector<uint32_t> towers = std::vector<uint32_t>(LANES * TOWERS_PER_LANE, 0);
};

// The link ingest rules of the specification, one input cycle at a time
struct Model {
  uint32_t orbit_len = 16;
  uint32_t preset = 0;
  uint64_t mask = 0;
  bool force_pending = false;
  unsigned rx_en = 0;
  int hop = 0;

  // Exchange setting: HX_CTRL of the cycle before, held from the first header of a
  // collection to its decision and from a lock to the resync
  unsigned previous_rx_en = 0;
  int previous_hop = 0;
  bool exchange = false;
  int held_hop = 0;
  long hold_until = -1;
  long locked_from = 0;

  std::vector<std::vector<Word>> ports = std::vector<std::vector<Word>>(LANES);
  std::vector<std::vector<Word>> history = std::vector<std::vector<Word>>(LANES);
  bool locked = false;
  long read_point = 0;
  std::vector<int> tap = std::vector<int>(LANES, 0);
  std::vector<bool> aligned = std::vector<bool>(LANES, false);
  std::vector<int> run = std::vector<int>(LANES, 0);

  bool collecting = false;
  long first_header = 0;
  std::vector<int> hits = std::vector<int>(LANES, 0);

  long drain_until = 0;
  long last_p0 = -1000000;
  std::map<long, Expected> expected;

  // Statistics for the scenarios
  int events = 0;
  int locks = 0;
  int last_window = -1;
  long last_lock_header = -1;
  bool last_lock_exchange = false;
  int relocks = 0;
  int lost_lanes = 0;
  int kind_count[KIND_COUNT] = {};

  bool masked(int lane) const { return (mask >> lane) & 1; }

  int span() const { return exchange ? SPAN_EXCHANGE : SPAN_DUPLICATED; }

  bool locked_status(long cycle) const { return locked && cycle >= locked_from; }

  // A halo lane whose direction receives through the exchange expects the source ID
  int expected_id(int lane) const {
    int direction = lane_direction(lane);
    return direction >= 0 && ((rx_en >> direction) & 1) ? source_id(lane) : lane;
  }

  // The word at a lane's deskew input: a core lane's port word of HX_DELAY + HOP
  // cycles before in exchange mode
  Word deskew_word(int lane, long cycle) const {
    if (!exchange || !is_core_lane(lane)) return ports[lane][cycle];
    long source = cycle - (HX_DELAY + held_hop);
    return source >= 0 ? ports[lane][source] : Word{false, 0};
  }

  uint64_t aligned_map() const {
    uint64_t map = 0;
    for (int lane = 0; lane < LANES; lane++) {
      if (aligned[lane]) map |= lane_bit(lane);
    }
    return map;
  }

  void step(long cycle, const std::vector<Word>& ports_in, bool clear_done, bool resync,
            bool force) {
    if (!locked && cycle > hold_until) {
      exchange = previous_rx_en != 0;
      held_hop = previous_hop;
    }
    previous_rx_en = rx_en;
    previous_hop = hop;
    std::vector<Word> in(LANES);
    for (int lane = 0; lane < LANES; lane++) {
      ports[lane].push_back(ports_in[lane]);
      in[lane] = deskew_word(lane, cycle);
      history[lane].push_back(in[lane]);
    }
    if (force) force_pending = true;
    if (resync) {
      locked = false;
      collecting = false;
      hold_until = -1;
      for (int lane = 0; lane < LANES; lane++) {
        aligned[lane] = false;
        run[lane] = 0;
      }
      while (!expected.empty() && expected.rbegin()->first > cycle) {
        expected.erase(std::prev(expected.end()));
      }
      last_p0 = expected.empty() ? last_p0 : expected.rbegin()->first;
      drain_until = last_p0 + DRAIN;
      return;
    }
    if (!locked) {
      seek(cycle, in, clear_done);
      return;
    }
    long since = cycle - read_point;
    if (since > 0 && since % WORDS == 0) relock(cycle, since / WORDS);
    if (since >= WORDS - 1 && (since - (WORDS - 1)) % WORDS == 0) {
      long crossing = (since - (WORDS - 1)) / WORDS;
      if (crossing >= FIRST_BCN) check(cycle, crossing);
    }
  }

  bool seeking(long cycle, bool clear_done) const {
    return clear_done && !locked && cycle >= drain_until;
  }

  void seek(long cycle, const std::vector<Word>& in, bool clear_done) {
    std::vector<bool> header(LANES);
    bool any = false;
    for (int lane = 0; lane < LANES; lane++) {
      header[lane] = is_bc0_header(in[lane]) && !masked(lane);
      any = any || header[lane];
    }
    if (collecting) {
      int offset = static_cast<int>(cycle - first_header);
      // A lane counts with its first header
      for (int lane = 0; lane < LANES; lane++) {
        if (header[lane] && hits[lane] == 0) hits[lane] = 1 << offset;
      }
      if (offset == WORDS - 1) evaluate();
    } else if (seeking(cycle, clear_done) && any) {
      collecting = true;
      first_header = cycle;
      hold_until = cycle + LOCK_RISE - 1;
      for (int lane = 0; lane < LANES; lane++) hits[lane] = header[lane] ? 1 : 0;
    }
  }

  void evaluate() {
    const int deskew = span();
    const int window_mask = (1 << (deskew + 1)) - 1;
    const int windows = WORDS - deskew;
    std::vector<int> count(windows, 0);
    for (int window = 0; window < windows; window++) {
      for (int lane = 0; lane < LANES; lane++) {
        if (hits[lane] & (window_mask << window)) count[window]++;
      }
    }
    int best = 0;
    for (int window = 1; window < windows; window++) {
      if (count[window] > count[best]) best = window;
    }
    bool all_in = true;
    for (int lane = 0; lane < LANES; lane++) {
      if (!masked(lane) && !(hits[lane] & (window_mask << best))) all_in = false;
    }
    bool lock = all_in || force_pending;
    force_pending = false;
    collecting = false;
    events++;
    if (!lock) return;
    locks++;
    locked = true;
    locked_from = first_header + LOCK_RISE;
    last_window = best;
    last_lock_header = first_header;
    last_lock_exchange = exchange;
    read_point = first_header + best + deskew;
    for (int lane = 0; lane < LANES; lane++) {
      int window_hits = (hits[lane] >> best) & window_mask;
      aligned[lane] = window_hits != 0;
      run[lane] = 0;
      for (int slot = 0; slot <= deskew; slot++) {
        if ((window_hits >> slot) & 1) tap[lane] = deskew - slot;
      }
    }
  }

  void relock(long cycle, long crossing) {
    if (crossing % orbit_len != 0) return;
    for (int lane = 0; lane < LANES; lane++) {
      if (masked(lane)) continue;
      // An aligned lane keeps a tap that still holds a header, else the newest wins
      long kept = cycle - tap[lane];
      bool keep = aligned[lane] && is_bc0_header(history[lane][kept]);
      for (long arrival = cycle; arrival >= cycle - 2 * span(); arrival--) {
        if (!is_bc0_header(history[lane][arrival])) continue;
        if (keep) arrival = kept;
        int new_tap = static_cast<int>(cycle - arrival);
        bool changed = !aligned[lane] || new_tap != tap[lane];
        aligned[lane] = true;
        tap[lane] = new_tap;
        run[lane] = 0;
        auto previous = expected.find(cycle + 1);
        if (previous != expected.end()) {
          previous->second.relocked = previous->second.relocked || changed;
          if (previous->second.lost & lane_bit(lane)) lost_lanes--;
          previous->second.lost &= ~lane_bit(lane);
        }
        if (changed) relocks++;
        break;
      }
    }
  }

  void check(long cycle, long crossing) {
    Expected result;
    result.p0 = cycle + 2;
    result.crossing = crossing;
    result.bcn = static_cast<int>(crossing % orbit_len);
    result.orbit = static_cast<uint32_t>(preset + crossing / orbit_len) & ORBIT_MASK;
    long start = cycle - (WORDS - 1);
    for (int lane = 0; lane < LANES; lane++) {
      bool was_aligned = aligned[lane];
      bool frame_bad = false;
      std::vector<Word> words(WORDS);
      if (was_aligned) {
        for (int k = 0; k < WORDS; k++) words[k] = history[lane][start + k - tap[lane]];
        int kinds = 0;
        for (const auto& word : words) {
          if (!word.valid) kinds |= 1 << KIND_VALID;
        }
        uint64_t header = words[0].data;
        if ((header >> 56) != 0xBC) kinds |= 1 << KIND_MARKER;
        if (((header >> 32) & 0xFF) != static_cast<uint64_t>(expected_id(lane))) {
          kinds |= 1 << KIND_LANE_ID;
        }
        if (((header >> 40) & 0xFFF) != static_cast<uint64_t>(result.bcn)) kinds |= 1 << KIND_BCN;
        if (((header >> 55) & 1) != static_cast<uint64_t>(result.bcn == 0)) kinds |= 1 << KIND_BC0;
        if ((words[WORDS - 1].data & 0xFFFF) != frame_crc(words)) kinds |= 1 << KIND_CRC;
        frame_bad = kinds != 0;
        if (frame_bad) {
          result.kinds |= kinds;
          result.lane_error |= lane_bit(lane);
          for (int kind = 0; kind < KIND_COUNT; kind++) {
            if ((kinds >> kind) & 1) kind_count[kind]++;
          }
          if (++run[lane] == BAD_RUN) {
            aligned[lane] = false;
            run[lane] = 0;
            result.lost |= lane_bit(lane);
            lost_lanes++;
          }
        } else {
          run[lane] = 0;
        }
      }
      bool lane_bad = !was_aligned || masked(lane) || frame_bad;
      if (lane_bad) {
        result.lane_bad |= lane_bit(lane);
      } else {
        for (int tower = 0; tower < TOWERS_PER_LANE; tower++) {
          result.towers[lane * TOWERS_PER_LANE + tower] = payload_tower(words, tower);
        }
      }
    }
    expected[result.p0] = result;
    last_p0 = result.p0;
  }
};

struct Bench {
  VerilatedContext* context;
  Vtb* top;
  Transmitter tx;
  Model model;
  long cycle = 0;
  long tx_offset = 0;
  long checks = 0;
  int failures = 0;
  long crossings_seen = 0;
  int assert_errors_at_start = 0;

  bool clear_done = false;
  bool resync = false;
  bool force = false;
  uint64_t mask = 0;
  uint32_t orbit_len = 16;
  uint32_t preset = 0;
  unsigned tx_en = 0xFF;
  unsigned rx_en = 0;
  int hop = 0;

  // First cycles in which LOCKED and EXCHANGE read 1
  long locked_rise = -1;
  long exchange_rise = -1;

  explicit Bench(VerilatedContext* ctx) : context(ctx), top(new Vtb{ctx}) {}
  ~Bench() {
    top->final();
    delete top;
  }

  void check(bool condition, const std::string& what) {
    checks++;
    if (!condition) {
      if (failures < 25) std::printf("  FAIL cycle %ld: %s\n", cycle, what.c_str());
      failures++;
    }
  }

  void drive(const std::vector<Word>& in) {
    uint64_t valid = 0;
    for (int lane = 0; lane < LANES; lane++) {
      if (in[lane].valid) valid |= lane_bit(lane);
      set_lane_word(top->lane_data, lane, in[lane].data);
    }
    top->lane_valid = valid;
    top->mem_all_clear_done = clear_done;
    top->cfg_lnk_lane_mask = mask;
    top->cfg_lnk_orbit_len = orbit_len;
    top->cfg_lnk_orbit_preset = preset;
    top->cfg_lnk_resync = resync;
    top->cfg_lnk_force_lock = force;
    top->cfg_lnk_hx_tx_en = tx_en;
    top->cfg_lnk_hx_rx_en = rx_en;
    top->cfg_lnk_hx_hop = hop;

    // No playback in this testbench
    top->spy_lnk_play_enable = 0;
    top->spy_lnk_play_valid = 0;
    std::memset(&top->spy_lnk_play_data, 0, sizeof(top->spy_lnk_play_data));
    top->spy_lnk_playback_s1 = 0;
  }

  // Reset with the lanes running, then the bank clear
  void reset(int cycles = 4) {
    // An edge of rst_n, so the asynchronous reset acts before the first clock
    top->rst_n = 1;
    top->eval();
    top->rst_n = 0;
    top->eval();
    for (int i = 0; i < cycles; i++) {
      clear_done = false;
      drive(tx.tick());
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
    tx_offset = tx.now;
    model = Model{};
    model.orbit_len = orbit_len;
    model.preset = preset;
    model.mask = mask;
    model.rx_en = rx_en;
    model.hop = hop;
    locked_rise = -1;
    exchange_rise = -1;
    cycle = 0;
  }

  void step() {
    std::vector<Word> in = tx.tick();
    clear_done = cycle >= CLEAR_CYCLES;
    model.mask = mask;
    model.orbit_len = orbit_len;
    model.preset = preset;
    model.rx_en = rx_en;
    model.hop = hop;
    drive(in);
    top->clk = 0;
    top->eval();
    compare();
    model.step(cycle, in, lanes_used(), resync, force);
    top->clk = 1;
    top->eval();
    resync = false;
    force = false;
    cycle++;
  }

  bool lanes_used() const { return cycle >= CLEAR_CYCLES + LANE_START_DELAY; }

  void run(long cycles) {
    for (long i = 0; i < cycles; i++) step();
  }

  // Until a transmitted crossing has been checked and shown in calibration
  void run_past(long crossing) {
    run_until([&] { return tx.crossing > crossing + 1; }, 64L * WORDS);
    run(WORDS + 12);
  }

  void run_until(const std::function<bool()>& done, long limit) {
    for (long i = 0; i < limit && !done(); i++) step();
    check(done(), "condition reached within the cycle limit");
  }

  // A cycle in the middle of a crossing, away from every sampling point of the mask
  void run_to_quiet_cycle() {
    for (int i = 0; i < 2 * WORDS; i++) {
      if (model.locked && (cycle - model.read_point) % WORDS == 4) return;
      step();
    }
  }

  // Every cycle against the model's prediction of the crossing in calibration
  void compare() {
    uint64_t timing = top->lnk_all_timing;
    int phase = static_cast<int>(field(timing, 36, 4));
    bool running = field(timing, 40, 1);
    const auto& xing = top->lnk_cal_xing;
    bool xing_valid = field(xing, 76, 1);
    uint64_t errors = top->lnk_mon_errors;
    bool strobe = field(errors, 8, 1);

    check(top->lnk_cfg_seeking ==
              (lanes_used() && !top->lnk_cfg_locked && cycle >= model.drain_until),
          "seeking while unlocked, after the clear and the drain");
    if (top->lnk_cfg_locked) check(model.locked, "locked only after a lock event");
    if (model.locked_status(cycle)) check(top->lnk_cfg_locked, "locked from H + 12");
    check(top->lnk_cfg_exchange == (top->lnk_cfg_locked && model.exchange),
          "EXCHANGE while locked in exchange mode");
    if (top->lnk_cfg_locked && locked_rise < 0) locked_rise = cycle;
    if (top->lnk_cfg_exchange && exchange_rise < 0) exchange_rise = cycle;

    const Expected* slot = nullptr;
    auto found = model.expected.upper_bound(cycle);
    if (found != model.expected.begin()) {
      --found;
      if (cycle <= found->first + WORDS - 1) slot = &found->second;
    }
    if (slot == nullptr) {
      check(!xing_valid && !running, "no crossing in calibration");
      check(!strobe, "no error report outside phase 0 of a checked crossing");
      return;
    }

    int k = static_cast<int>(cycle - slot->p0);
    std::string tag = " (crossing " + std::to_string(slot->crossing) + " phase " +
                      std::to_string(k) + ")";
    check(phase == k, "phase" + tag);
    check(running, "timing running" + tag);
    check(field(timing, 24, 12) == static_cast<uint64_t>(slot->bcn), "timing BCN" + tag);
    check(field(timing, 0, 24) == slot->orbit, "timing orbit" + tag);
    check(xing_valid, "xing valid" + tag);
    check(field(xing, 64, 12) == static_cast<uint64_t>(slot->bcn), "xing BCN" + tag);
    check(field(xing, 63, 1) == static_cast<uint64_t>(slot->bcn == 0), "xing BC0" + tag);
    check(field(xing, 39, 24) == slot->orbit, "xing orbit" + tag);
    check(field(xing, 38, 1) == 0 && field(xing, 0, 2) == 0, "bank, MEM_UE, playback zero" + tag);
    check(field(xing, 2, 36) == slot->lane_bad, "lane-bad map" + tag);

    if (k < GROUPS) {
      int wrong = 0;
      for (int index = 0; index < TPC; index++) {
        int row = GROUP_ROWS * k + index / GRID;
        int eta = index % GRID;
        int lane = (row / 4) * PATCHES + eta / 4;
        int tower = (row % 4) * 4 + eta % 4;
        uint64_t expected_tower = slot->towers[lane * TOWERS_PER_LANE + tower];
        bool expected_bad = (slot->lane_bad >> lane) & 1;
        if (field(top->lnk_cal_towers, index * TOWER_W, TOWER_W) != expected_tower) wrong++;
        if (field(top->lnk_cal_bad, index, 1) != static_cast<uint64_t>(expected_bad)) wrong++;
      }
      check(wrong == 0, "towers and bad bits of the row group" + tag);
    }

    if (k == 0) {
      crossings_seen++;
      check(top->lnk_cfg_locked, "locked" + tag);
      check(strobe, "error report strobe" + tag);
      check(static_cast<int>(field(errors, 2, 6)) == slot->kinds, "error kinds" + tag);
      check(field(errors, 1, 1) == static_cast<uint64_t>(slot->lost != 0), "lane lost" + tag);
      check(field(errors, 0, 1) == static_cast<uint64_t>(slot->relocked), "lane relocked" + tag);
      check(static_cast<uint64_t>(top->lnk_mon_lane_error) == slot->lane_error,
            "lane error map" + tag);
      check(static_cast<uint64_t>(top->lnk_cfg_aligned) == model.aligned_map(),
            "aligned lanes" + tag);
    } else {
      check(!strobe, "error report only in phase 0" + tag);
    }
  }

  bool passed() const { return failures == 0 && context->errorCount() == assert_errors_at_start; }
};

// Scenarios

using Scenario = std::function<void(Bench&)>;

void start(Bench& bench, const std::vector<int>& skews, int orbit_len = 16,
           uint32_t preset = 0) {
  bench.orbit_len = static_cast<uint32_t>(orbit_len);
  bench.preset = preset;
  bench.tx.orbit_len = orbit_len;
  for (int lane = 0; lane < LANES; lane++) bench.tx.add_skew(lane, skews[lane]);
  bench.reset();
}

std::vector<int> skew_pattern(int modulus, int base = 0) {
  std::vector<int> skews(LANES);
  for (int lane = 0; lane < LANES; lane++) skews[lane] = base + lane % modulus;
  return skews;
}

void lock_and_run(Bench& bench, long crossings) {
  bench.run_until([&] { return bench.model.locks > 0; }, 40L * 16 * WORDS);
  bench.run(crossings * WORDS + 40);
}

// Skews 0 to 4, one lock event, every lane aligned, and A = E + 4 for the lane with
// the earliest BC0 header
void scenario_lock_skews(Bench& bench) {
  start(bench, skew_pattern(5));
  lock_and_run(bench, 40);
  Model& model = bench.model;
  bench.check(model.events == 1 && model.locks == 1, "locked at the first BC0 event");
  bench.check(model.last_window == 0, "window 0 chosen");
  bench.check(model.aligned_map() == lane_bit(LANES) - 1, "every lane aligned");
  long earliest = -1;
  for (long header : bench.tx.bc0_cycles[0]) {
    if (header - bench.tx_offset >= model.last_lock_header) {
      earliest = header;
      break;
    }
  }
  long word8 = earliest - bench.tx_offset + WORDS - 1;
  auto first = model.expected.begin();
  bench.check(first != model.expected.end() && first->second.crossing == FIRST_BCN,
              "first processed crossing is BCN 2");
  bench.check(first->first == word8 + 4 + 2 + FIRST_BCN * WORDS,
              "phase 0 of BCN 2 is E + 6 + 18 for the earliest lane's word 8 at E");
  bench.check(bench.crossings_seen >= 38, "processed crossings compared");
}

// Only lane 5 sends BC0 in the first orbit, so that event cannot lock
void scenario_late_training(Bench& bench) {
  std::mt19937 rng(7);
  std::vector<int> skews(LANES);
  for (auto& skew : skews) skew = static_cast<int>(rng() % 5);
  bench.tx.orbit_len = 16;
  long first_bc0 = bench.tx.next_with_bcn(bench.tx.crossing + 12, 0);
  for (int lane = 0; lane < LANES; lane++) {
    if (lane != 5) bench.tx.faults[{lane, first_bc0}] = FAULT_BC0_MISSING;
  }
  start(bench, skews);
  bench.run_until([&] { return bench.model.events > 0; }, 4000);
  bench.check(bench.model.locks == 0, "a one-lane event does not lock");
  bench.run(60);
  bench.check(!bench.top->lnk_cfg_locked, "still unlocked after the first event");
  lock_and_run(bench, 30);
  bench.check(bench.model.events == 2 && bench.model.locks == 1, "locked at the second event");
  bench.check(bench.model.aligned_map() == lane_bit(LANES) - 1, "every lane aligned");
  bench.check(bench.crossings_seen >= 28, "processed crossings compared");
}

// A dead lane blocks the lock until FORCE_LOCK, and it relocks once it comes up
void scenario_force_lock(Bench& bench) {
  bench.tx.dead[7] = true;
  start(bench, skew_pattern(5));
  bench.run_until([&] { return bench.model.events >= 2; }, 6000);
  bench.check(bench.model.locks == 0, "no lock while a lane is dead");
  bench.check(!bench.top->lnk_cfg_force_pending, "nothing pending before the write");
  bench.run(20);
  bench.force = true;
  bench.step();
  bench.step();
  bench.check(bench.top->lnk_cfg_force_pending, "FORCE_LOCK reads 1 while pending");
  bench.run(40);
  bench.check(bench.top->lnk_cfg_force_pending, "FORCE_LOCK still pending until an event");
  lock_and_run(bench, 20);
  bench.check(!bench.top->lnk_cfg_force_pending, "FORCE_LOCK used by the event");
  bench.check(bench.model.locks == 1 && !bench.model.aligned[7], "locked without lane 7");
  bench.tx.dead[7] = false;
  bench.run(3L * 16 * WORDS);
  bench.check(bench.model.aligned[7], "lane 7 relocked at BCN 0");
  bench.check(bench.model.relocks >= 1, "relock reported");
}

// A dead lane that is masked does not block the lock
void scenario_masked_dead(Bench& bench) {
  bench.tx.dead[7] = true;
  bench.mask = lane_bit(7);
  start(bench, skew_pattern(5));
  lock_and_run(bench, 20);
  bench.check(bench.model.events == 1 && bench.model.locks == 1, "locked with lane 7 masked");
  bench.check(!bench.model.aligned[7], "lane 7 unaligned");
}

// Payload words with the header pattern: at the lock a lane counts with its first
// header, and at BCN 0 an aligned lane keeps a tap that still holds a header
void scenario_fake_headers(Bench& bench) {
  long lock_bc0 = bench.tx.next_with_bcn(bench.tx.crossing + 12, 0);
  bench.tx.faults[{0, lock_bc0}] = FAULT_FAKE_HEADER;
  bench.tx.faults[{2, lock_bc0}] = FAULT_FAKE_HEADER;
  start(bench, skew_pattern(5));
  lock_and_run(bench, 18);
  bench.check(bench.model.events == 1 && bench.model.tap[0] == 4 && bench.model.tap[2] == 2,
              "taps from the first header");
  long next_bc0 = bench.tx.next_with_bcn(bench.tx.crossing + 1, 0);
  for (int lane = 0; lane < LANES; lane++) bench.tx.faults[{lane, next_bc0}] = FAULT_FAKE_HEADER;
  bench.run_past(next_bc0 + 2);
  bench.check(bench.model.relocks == 0 && bench.model.kind_count[KIND_BCN] == 0,
              "no lane moved by a payload header");
}

// The fullest window need not start at the first header, and ties take the lowest
void scenario_window_choice(Bench& bench) {
  std::vector<int> skews(LANES);
  for (int lane = 0; lane < LANES; lane++) skews[lane] = lane == 0 ? 0 : 4 + lane % 5;
  start(bench, skews);
  bench.run_until([&] { return bench.model.events >= 1; }, 6000);
  bench.check(bench.model.locks == 0, "lane 0 outside the window blocks the lock");
  bench.run(30);
  bench.force = true;
  bench.run_until([&] { return bench.model.locks > 0; }, 40L * 16 * WORDS);
  bench.check(bench.model.last_window == 4, "window 4 chosen");
  bench.check(!bench.model.aligned[0] && bench.model.aligned[1], "lane 0 left out");
  // Lane 0 arrives 8 cycles before the read point, the earliest tap of the relock range
  bench.run(2L * 16 * WORDS);
  bench.check(bench.model.aligned[0] && bench.model.tap[0] == 2 * SPAN_DUPLICATED,
              "lane 0 joins at tap 8 at BCN 0");
}

void scenario_window_tie(Bench& bench) {
  std::vector<int> skews(LANES);
  for (int lane = 0; lane < LANES; lane++) skews[lane] = lane < LANES / 2 ? 0 : 5;
  start(bench, skews);
  bench.run(10);
  bench.force = true;
  lock_and_run(bench, 20);
  bench.check(bench.model.last_window == 0, "tie goes to the lowest window");
  bench.check(bench.model.aligned[0] && !bench.model.aligned[LANES - 1], "half the lanes in");
}

// Three bad frames unlock a lane, two do not, and BCN 0 relocks it
void scenario_relock_single(Bench& bench) {
  start(bench, skew_pattern(5));
  lock_and_run(bench, 20);
  long base = bench.tx.next_with_bcn(bench.tx.crossing + 2, 3);
  for (long offset = 0; offset < 3; offset++) bench.tx.faults[{3, base + offset}] = FAULT_VALID;
  bench.tx.faults[{4, base}] = FAULT_VALID;
  bench.tx.faults[{4, base + 1}] = FAULT_CRC_PAYLOAD;
  bench.tx.faults[{4, base + 3}] = FAULT_MARKER;
  bench.tx.faults[{4, base + 4}] = FAULT_VALID;
  bench.run_past(base + 4);
  bench.check(!bench.model.aligned[3], "lane 3 lost after three bad frames");
  bench.check(bench.model.aligned[4], "lane 4 kept, its run was broken");
  bench.run(20L * WORDS);
  bench.check(bench.model.aligned[3], "lane 3 relocked at BCN 0");
  bench.check(bench.model.lost_lanes == 1, "one loss");
}

// A lane slips from tap 2 to tap 4: once just before BCN 0, where the relock
// overrides the third bad frame, and once mid-orbit, where it is lost first
void scenario_slip(Bench& bench) {
  start(bench, skew_pattern(5));
  lock_and_run(bench, 18);
  bench.check(bench.model.tap[2] == 2 && bench.model.tap[7] == 2, "lanes 2 and 7 at tap 2");
  long mid = bench.tx.next_with_bcn(bench.tx.crossing + 1, 5);
  long late = bench.tx.next_with_bcn(mid, 14);
  bench.run_until([&] { return bench.tx.crossing == mid + 1; }, 40L * WORDS);
  bench.tx.slip_earlier(7, 2);
  bench.run(5L * WORDS);
  bench.check(!bench.model.aligned[7], "lane 7 lost mid-orbit");
  bench.run_until([&] { return bench.tx.crossing == late + 1; }, 40L * WORDS);
  bench.tx.slip_earlier(2, 2);
  bench.run(30L * WORDS);
  bench.check(bench.model.aligned[2] && bench.model.tap[2] == 4, "lane 2 follows to tap 4");
  bench.check(bench.model.aligned[7] && bench.model.tap[7] == 4, "lane 7 relocked at tap 4");
  bench.check(bench.model.lost_lanes == 1, "only lane 7 was lost");
}

// Every frame check on its own
void scenario_bad_kinds(Bench& bench) {
  start(bench, skew_pattern(5));
  lock_and_run(bench, 18);
  long base = bench.tx.next_with_bcn(bench.tx.crossing + 2, 4);
  long bc0 = bench.tx.next_with_bcn(base, 0);
  bench.tx.faults[{1, base}] = FAULT_VALID;
  bench.tx.faults[{2, base + 1}] = FAULT_MARKER;
  bench.tx.faults[{3, base + 2}] = FAULT_LANE_ID;
  bench.tx.faults[{4, base + 3}] = FAULT_BCN;
  bench.tx.faults[{5, bc0}] = FAULT_BC0_MISSING;
  bench.tx.faults[{6, base + 4}] = FAULT_BC0_WRONG;
  bench.tx.faults[{8, base + 5}] = FAULT_CRC_PAYLOAD;
  bench.tx.faults[{9, base + 6}] = FAULT_CRC_WORD8;
  bench.tx.faults[{10, base + 7}] = FAULT_DEAD;
  bench.run_past(std::max(bc0, base + 7) + 1);
  for (int kind = 0; kind < KIND_COUNT; kind++) {
    bench.check(bench.model.kind_count[kind] > 0,
                std::string("frame check seen: ") + KIND_NAMES[kind]);
  }
  bench.check(bench.model.lost_lanes == 0, "no lane lost by single bad frames");
}

// A masked lane is bad and keeps its alignment, and is still checked
void scenario_masking(Bench& bench) {
  start(bench, skew_pattern(5));
  lock_and_run(bench, 18);
  bench.run_to_quiet_cycle();
  bench.mask = lane_bit(4) | lane_bit(10);
  long now = bench.tx.crossing;
  bench.tx.faults[{4, now + 2}] = FAULT_CRC_PAYLOAD;
  for (long offset = 2; offset < 5; offset++) bench.tx.faults[{10, now + offset}] = FAULT_VALID;
  bench.run_past(now + 4);
  bench.check(bench.model.aligned[4], "masked lane 4 stays aligned");
  bench.check(!bench.model.aligned[10], "masked lane 10 is still checked and lost");
  bench.run_to_quiet_cycle();
  bench.mask = 0;
  bench.run(6L * WORDS);
  bench.run_to_quiet_cycle();
  bench.mask = lane_bit(4);
  bench.run(3L * WORDS);
  bench.run_to_quiet_cycle();
  bench.mask = 0;
  bench.run(30L * WORDS);
  bench.check(bench.model.aligned[10], "lane 10 relocked after the unmask");
}

// Resync: crossings in flight finish, BC0 inside the drain is ignored, then relock
// with a new ORBIT_PRESET
void scenario_resync(Bench& bench) {
  start(bench, skew_pattern(5), 16, 0x000123);
  lock_and_run(bench, 20);
  long next_bc0 = bench.tx.next_with_bcn(bench.tx.crossing + 1, 0);
  bench.run_until([&] { return bench.tx.crossing == next_bc0 - 2; }, 40L * WORDS);
  bench.run(5);
  bench.resync = true;
  bench.preset = 0x000456;
  bench.step();
  long resync_cycle = bench.cycle - 1;
  bench.step();
  bench.check(!bench.top->lnk_cfg_locked && bench.top->lnk_cfg_aligned == 0,
              "resync unlocks and unaligns");
  int events_before = bench.model.events;
  bench.run(3L * 16 * WORDS);
  bench.check(bench.model.locks == 2, "locked again");
  bench.check(bench.model.last_lock_header >= bench.model.drain_until &&
                  bench.model.last_lock_header > resync_cycle + 100,
              "BC0 inside the drain ignored");
  bench.check(bench.model.events == events_before + 1, "one event after the drain");
  bench.run(20L * WORDS);
  bench.check(bench.model.expected.rbegin()->second.orbit >= 0x000456, "new orbit preset");
}

// The orbit counter wraps from 0xFFFFFF to 0
void scenario_orbit_wrap(Bench& bench) {
  start(bench, skew_pattern(5), 16, 0xFFFFFE);
  lock_and_run(bench, 16 * 4);
  bool wrapped = false;
  for (const auto& entry : bench.model.expected) wrapped = wrapped || entry.second.orbit == 0;
  bench.check(wrapped, "orbit 0 reached after 0xFFFFFF");
}

// Reset in mid-traffic, then lock again
void scenario_reset_traffic(Bench& bench) {
  start(bench, skew_pattern(5));
  lock_and_run(bench, 20);
  bench.run(4);
  bench.reset(3);
  bench.step();
  bench.check(!bench.top->lnk_cfg_locked && bench.top->lnk_cfg_aligned == 0 &&
                  !bench.top->lnk_cfg_seeking,
              "reset unlocks and waits for the clear");
  lock_and_run(bench, 20);
  bench.check(bench.model.locks == 1, "locked after reset");
}

// Every lane's first BC0 header after reset comes `offset` cycles after the first
// cycle whose lane words count. A header before that cycle is ignored, so the lock
// waits for the next orbit.
void scenario_clear_edge(Bench& bench, int offset) {
  constexpr int RESET_CYCLES = 4;
  constexpr int ORBIT = 16;
  long first_used = CLEAR_CYCLES + LANE_START_DELAY;
  long header_tx = first_used + offset + RESET_CYCLES;
  long crossing = header_tx / WORDS;
  bench.tx.bcn_start = static_cast<int>((ORBIT - crossing % ORBIT) % ORBIT);
  bench.tx.orbit_len = ORBIT;
  bench.orbit_len = ORBIT;
  for (int lane = 0; lane < LANES; lane++) bench.tx.add_skew(lane, static_cast<int>(header_tx % WORDS));
  bench.reset(RESET_CYCLES);
  lock_and_run(bench, 20);
  long expected = first_used + offset + (offset < 0 ? ORBIT * WORDS : 0);
  bench.check(bench.tx.bc0_cycles[0].front() - bench.tx_offset == first_used + offset,
              "first header at the planned cycle");
  bench.check(bench.model.locks == 1 && bench.model.last_lock_header == expected,
              "locked at the header of cycle " + std::to_string(expected));
}

// Random skews, faults, masks, slips and resyncs on a fixed seed
void scenario_random(Bench& bench) {
  std::mt19937 rng(12345);
  std::vector<int> skews(LANES);
  int base = static_cast<int>(rng() % 3);
  for (auto& skew : skews) skew = base + static_cast<int>(rng() % 5);
  int orbit_len = 16 + static_cast<int>(rng() % 20);
  bench.tx.fake_headers = true;
  start(bench, skews, orbit_len, rng() & ORBIT_MASK);
  const Fault kinds[] = {FAULT_VALID,       FAULT_MARKER,    FAULT_LANE_ID,
                         FAULT_BCN,         FAULT_BC0_MISSING, FAULT_BC0_WRONG,
                         FAULT_CRC_PAYLOAD, FAULT_CRC_WORD8, FAULT_DEAD};
  for (long crossing = 0; crossing < 4000; crossing++) {
    for (int lane = 0; lane < LANES; lane++) {
      if (rng() % 100 < 2) bench.tx.faults[{lane, crossing}] = kinds[rng() % 9];
    }
  }
  for (int round = 0; round < 12; round++) {
    bench.run(static_cast<long>(200 + rng() % 1500));
    switch (rng() % 4) {
      case 0:
        if (bench.model.locked) {
          bench.run_to_quiet_cycle();
          bench.mask ^= lane_bit(static_cast<int>(rng() % LANES));
        }
        break;
      case 1: {
        int lane = static_cast<int>(rng() % LANES);
        if (rng() % 2) {
          bench.tx.slip_earlier(lane, 1);
        } else {
          bench.tx.add_skew(lane, 1);
        }
        break;
      }
      case 2:
        if (bench.model.locked) bench.resync = true;
        break;
      default:
        break;
    }
  }
  bench.run(3000);
  bench.check(bench.crossings_seen > 500, "processed crossings compared");
  bench.check(bench.model.lost_lanes > 0 && bench.model.relocks > 0, "losses and relocks seen");
}

// Exchange mode: the core lanes at their detector skew, and each halo lane at its
// detector skew plus HX_DELAY + HOP and a hop spread of 0 or 1, carrying the source
// ID where its direction's RX_EN bit is set
void start_exchange(Bench& bench, int hop, const std::vector<int>& skews,
                    const std::vector<int>& spread, unsigned rx_en = 0xFF) {
  bench.rx_en = rx_en;
  bench.hop = hop;
  std::vector<int> port_skews(LANES);
  for (int lane = 0; lane < LANES; lane++) {
    int direction = lane_direction(lane);
    port_skews[lane] = skews[lane] + (direction < 0 ? 0 : HX_DELAY + hop + spread[lane]);
    if (direction >= 0 && ((rx_en >> direction) & 1)) bench.tx.ids[lane] = source_id(lane);
  }
  start(bench, port_skews);
}

// The earliest port BC0 header of a lane whose deskew input reaches it at or after
// the lock's first header
long lock_header_at_port(Bench& bench, int lane, int delay) {
  for (long header : bench.tx.bc0_cycles[lane]) {
    if (header - bench.tx_offset + delay >= bench.model.last_lock_header) return header;
  }
  return -1;
}

// Exchange lock at skews 0 to 4 and spreads 0 and 1: a 6-offset window, LOCKED and
// EXCHANGE from H + 12, and phase 0 of BCN 2 at E + HOP + 9 + 18 for a core lane
// whose port word 8 is at E, so the output is at E + HOP + 79
void scenario_exchange_lock(Bench& bench, int hop) {
  std::mt19937 rng(static_cast<unsigned>(hop) + 3);
  std::vector<int> skews = skew_pattern(5);
  std::vector<int> spread(LANES);
  for (auto& value : spread) value = static_cast<int>(rng() % 2);
  start_exchange(bench, hop, skews, spread);
  lock_and_run(bench, 40);
  Model& model = bench.model;
  bench.check(model.events == 1 && model.locks == 1, "locked at the first BC0 event");
  bench.check(model.last_lock_exchange && model.last_window == 0, "exchange mode, window 0");
  bench.check(model.aligned_map() == lane_bit(LANES) - 1, "every lane aligned");
  bench.check(bench.locked_rise == model.last_lock_header + LOCK_RISE, "LOCKED from H + 12");
  bench.check(bench.exchange_rise == bench.locked_rise, "EXCHANGE with LOCKED");
  // Lane 10 is a core lane at skew 0 in both builds
  long header = lock_header_at_port(bench, 10, HX_DELAY + hop);
  long word8 = header - bench.tx_offset + WORDS - 1;
  auto first = model.expected.begin();
  bench.check(first != model.expected.end() && first->second.crossing == FIRST_BCN,
              "first processed crossing is BCN 2");
  bench.check(first->first == word8 + hop + 9 + FIRST_BCN * WORDS,
              "phase 0 of BCN 2 at E + HOP + 9 + 18");
  bench.check(bench.crossings_seen >= 38, "processed crossings compared");
}

// A lane absent at the lock arrives 2S cycles before the read point and joins at tap
// 2S at the next BCN 0 crossing: masked at the lock on duplicated links, dead under
// FORCE_LOCK in exchange mode
void scenario_join_earliest(Bench& bench, bool exchange) {
  constexpr int JOIN = 0;
  Model& model = bench.model;
  if (exchange) {
    constexpr int HOP = 1;
    std::vector<int> skews(LANES);
    std::vector<int> spread(LANES, 0);
    for (int lane = 0; lane < LANES; lane++) skews[lane] = SPAN_EXCHANGE - HX_DELAY - HOP;
    skews[JOIN] = 0;
    spread[JOIN] = -(HX_DELAY + HOP);
    bench.tx.dead[JOIN] = true;
    start_exchange(bench, HOP, skews, spread);
    bench.run_until([&] { return model.events >= 1; }, 6000);
    bench.check(model.locks == 0, "no lock while the lane is dead");
    bench.run(20);
    bench.force = true;
  } else {
    std::vector<int> skews(LANES, SPAN_DUPLICATED);
    skews[JOIN] = 0;
    bench.mask = lane_bit(JOIN);
    start(bench, skews);
  }
  lock_and_run(bench, 4);
  int span = exchange ? SPAN_EXCHANGE : SPAN_DUPLICATED;
  bench.check(model.locks == 1 && model.last_lock_exchange == exchange, "locked in the mode");
  bench.check(!model.aligned[JOIN], "lane absent at the lock");
  bench.run_to_quiet_cycle();
  bench.tx.dead[JOIN] = false;
  bench.mask = 0;
  bench.run(2L * 16 * WORDS);
  bench.check(model.aligned[JOIN] && model.tap[JOIN] == 2 * span, "joined at tap 2S");
  bench.check(model.relocks == 1, "one relock");
  bench.check(model.read_point == model.last_lock_header + span, "read point unchanged");
}

// RX_EN and HOP written while locked leave the alignment alone, and RX_EN moves the
// lane ID expectation of its direction at once
void scenario_exchange_writes(Bench& bench) {
  constexpr int HOP = 2;
  constexpr int DIRECTION = 1;
  std::vector<int> spread(LANES, 1);
  start_exchange(bench, HOP, skew_pattern(5), spread);
  lock_and_run(bench, 20);
  Model& model = bench.model;
  bench.check(model.locks == 1 && model.last_lock_exchange, "locked in exchange mode");
  bench.run_to_quiet_cycle();
  bench.hop = HOP + 6;
  bench.rx_en = 0xFF & ~(1u << DIRECTION);
  long from = bench.cycle;
  bench.run(6L * WORDS);
  uint64_t direction_lanes = 0;
  for (int lane = 0; lane < LANES; lane++) {
    if (lane_direction(lane) == DIRECTION) direction_lanes |= lane_bit(lane);
  }
  uint64_t errors = 0;
  for (const auto& entry : model.expected) {
    if (entry.first > from) errors |= entry.second.lane_error;
  }
  bench.check(errors == direction_lanes, "lane ID errors on that direction only");
  bench.check(bench.top->lnk_cfg_exchange, "still in exchange mode");
  bench.run_to_quiet_cycle();
  bench.rx_en = 0xFF;
  bench.run(3L * 16 * WORDS);
  bench.check(model.aligned_map() == lane_bit(LANES) - 1, "the direction relocks");
  bench.check(model.locks == 1, "no new lock");
}

// Random exchange traffic with faults, masks, slips, resyncs and HX_CTRL writes
void scenario_exchange_random(Bench& bench) {
  std::mt19937 rng(54321);
  constexpr int HOP = 4;
  std::vector<int> skews(LANES);
  std::vector<int> spread(LANES);
  for (int lane = 0; lane < LANES; lane++) {
    skews[lane] = static_cast<int>(rng() % 5);
    spread[lane] = static_cast<int>(rng() % 2);
  }
  bench.tx.fake_headers = true;
  start_exchange(bench, HOP, skews, spread);
  const Fault kinds[] = {FAULT_VALID,       FAULT_MARKER,    FAULT_LANE_ID,
                         FAULT_BCN,         FAULT_BC0_MISSING, FAULT_BC0_WRONG,
                         FAULT_CRC_PAYLOAD, FAULT_CRC_WORD8, FAULT_DEAD};
  for (long crossing = 0; crossing < 4000; crossing++) {
    for (int lane = 0; lane < LANES; lane++) {
      if (rng() % 100 < 2) bench.tx.faults[{lane, crossing}] = kinds[rng() % 9];
    }
  }
  for (int round = 0; round < 16; round++) {
    bench.run(static_cast<long>(200 + rng() % 1500));
    switch (rng() % 6) {
      case 0:
        if (bench.model.locked) {
          bench.run_to_quiet_cycle();
          bench.mask ^= lane_bit(static_cast<int>(rng() % LANES));
        }
        break;
      case 1: {
        int lane = static_cast<int>(rng() % LANES);
        if (rng() % 2) {
          bench.tx.slip_earlier(lane, 1);
        } else {
          bench.tx.add_skew(lane, 1);
        }
        break;
      }
      case 2:
        if (bench.model.locked) bench.resync = true;
        break;
      case 3:
        bench.hop = bench.hop == HOP ? HOP + 1 : HOP;
        break;
      case 4:
        if (bench.model.locked) {
          bench.run_to_quiet_cycle();
          bench.rx_en ^= 1u << (rng() % 8);
          if (bench.rx_en == 0) bench.rx_en = 0xFF;
        }
        break;
      default:
        break;
    }
  }
  bench.run(3000);
  bench.check(bench.crossings_seen > 500, "processed crossings compared");
  bench.check(bench.model.locks > 1, "locks in exchange mode");
  bench.check(bench.model.lost_lanes > 0 && bench.model.relocks > 0, "losses and relocks seen");
}

bool self_test_crc() {
  uint16_t crc = 0xFFFF;
  for (char c : std::string("123456789")) crc = crc16_bits(crc, static_cast<uint8_t>(c), 8);
  const uint64_t example[WORDS] = {0xBC01230700000000, 0x0081540102C00001, 0x050CC01029C0307E,
                                   0x2051C0711E0183D4, 0xB1BE0286540916C0, 0x88D40D20C03079C0,
                                   0x00000000C0F25E03, 0x0000000000000000, 0x0000000000001F5C};
  std::vector<Word> words;
  for (uint64_t value : example) words.push_back({true, value});
  bool tower_ok = true;
  for (int tower = 0; tower < TOWERS_PER_LANE; tower++) {
    uint32_t expected = static_cast<uint32_t>((10 * tower + 1) | (tower << 10) | ((tower % 4) << 20));
    tower_ok = tower_ok && payload_tower(words, tower) == expected;
  }
  return crc == 0x29B1 && frame_crc(words) == 0x1F5C && tower_ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  context->errorLimit(1000000);

  const std::vector<std::pair<std::string, Scenario>> scenarios = {
      {"lock_skews", scenario_lock_skews},
      {"late_training", scenario_late_training},
      {"force_lock", scenario_force_lock},
      {"masked_dead", scenario_masked_dead},
      {"fake_headers", scenario_fake_headers},
      {"window_choice", scenario_window_choice},
      {"window_tie", scenario_window_tie},
      {"relock_single", scenario_relock_single},
      {"slip", scenario_slip},
      {"bad_kinds", scenario_bad_kinds},
      {"masking", scenario_masking},
      {"resync", scenario_resync},
      {"orbit_wrap", scenario_orbit_wrap},
      {"reset_traffic", scenario_reset_traffic},
      {"clear_edge_-2", [](Bench& bench) { scenario_clear_edge(bench, -2); }},
      {"clear_edge_-1", [](Bench& bench) { scenario_clear_edge(bench, -1); }},
      {"clear_edge_0", [](Bench& bench) { scenario_clear_edge(bench, 0); }},
      {"clear_edge_1", [](Bench& bench) { scenario_clear_edge(bench, 1); }},
      {"random", scenario_random},
      {"exchange_lock_hop0", [](Bench& bench) { scenario_exchange_lock(bench, 0); }},
      {"exchange_lock_hop31", [](Bench& bench) { scenario_exchange_lock(bench, 31); }},
      {"join_earliest_duplicated", [](Bench& bench) { scenario_join_earliest(bench, false); }},
      {"join_earliest_exchange", [](Bench& bench) { scenario_join_earliest(bench, true); }},
      {"exchange_writes", scenario_exchange_writes},
      {"exchange_random", scenario_exchange_random},
  };

  int passed = 0;
  int failed = 0;
  bool crc_ok = self_test_crc();
  std::printf("%s crc_reference\n", crc_ok ? "PASS" : "FAIL");
  crc_ok ? passed++ : failed++;

  for (const auto& [name, scenario] : scenarios) {
    Bench bench(context.get());
    bench.assert_errors_at_start = context->errorCount();
    scenario(bench);
    bool ok = bench.passed();
    if (!ok) {
      std::printf("  model: events %d locks %d window %d header %ld relocks %d lost %d\n",
                  bench.model.events, bench.model.locks, bench.model.last_window,
                  bench.model.last_lock_header, bench.model.relocks, bench.model.lost_lanes);
    }
    std::printf("%s %s: %ld checks, %d failed, %ld crossings, %d assertion errors\n",
                ok ? "PASS" : "FAIL", name.c_str(), bench.checks, bench.failures,
                bench.crossings_seen, context->errorCount() - bench.assert_errors_at_start);
    ok ? passed++ : failed++;
  }

  std::printf("dct_lnk aligner test, CORE %d\n", CORE);
  std::printf("aligner: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
