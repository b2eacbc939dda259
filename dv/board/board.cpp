// Board of six CORE 8 chips on one tower map

#include "board.h"

#include <cinttypes>
#include <cstdio>
#include <type_traits>
#include <utility>

#include "Vdct_board_top.h"
#include "commit_timing.h"
#include "dct_sram_dpi.h"
#include "model_hardware.h"
#include "stimulus.h"
#include "verilated.h"

namespace board {

// Geometry

int chip_eta(int chip) { return chip % kEtaChips; }
int chip_phi(int chip) { return chip / kEtaChips; }

namespace {

int patch_row(int lane) { return lane / kPatches; }
int patch_column(int lane) { return lane % kPatches; }

// eta and phi step towards the neighbour of each direction
constexpr int kEtaStep[8] = {1, -1, 0, 0, 1, -1, 1, -1};
constexpr int kPhiStep[8] = {0, 0, 1, -1, 1, 1, -1, -1};

uint64_t splitmix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

}  // namespace

bool core_lane(int lane) { return lane_direction(lane) < 0; }

int lane_direction(int lane) {
  int eta = patch_column(lane) == 0 ? -1 : patch_column(lane) == kPatches - 1 ? 1 : 0;
  int phi = patch_row(lane) == 0 ? -1 : patch_row(lane) == kPatches - 1 ? 1 : 0;
  for (int d = 0; d < 8; ++d) {
    if (kEtaStep[d] == eta && kPhiStep[d] == phi) return d;
  }
  return -1;
}

int opposite(int direction) {
  for (int d = 0; d < 8; ++d) {
    if (kEtaStep[d] == -kEtaStep[direction] && kPhiStep[d] == -kPhiStep[direction]) return d;
  }
  return -1;
}

int neighbour(int chip, int direction) {
  int eta = chip_eta(chip) + kEtaStep[direction];
  if (eta < 0 || eta >= kEtaChips) return -1;
  int phi = (chip_phi(chip) + kPhiStep[direction] + kPhiChips) % kPhiChips;
  return phi * kEtaChips + eta;
}

// The neighbour sends on its output of the opposite direction, at the same
// position along the side: the patch row on an eta side, the patch column on a
// phi side
int source_output(int lane) {
  int direction = opposite(lane_direction(lane));
  if (direction >= kEtaPlusPhiPlus) return 4 * kSide + direction - kEtaPlusPhiPlus;
  int position = direction <= kEtaMinus ? patch_row(lane) - 1 : patch_column(lane) - 1;
  return direction * kSide + position;
}

// The halo patch moved CORE/4 patches towards the core where it lies in the halo
int source_lane(int lane) {
  int row = patch_row(lane);
  int column = patch_column(lane);
  if (column == 0) column = kSide;
  else if (column == kPatches - 1) column = kPatches - 1 - kSide;
  if (row == 0) row = kSide;
  else if (row == kPatches - 1) row = kPatches - 1 - kSide;
  return row * kPatches + column;
}

uint64_t edge_lanes(int chip) {
  uint64_t lanes = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    int direction = lane_direction(lane);
    if (direction >= 0 && neighbour(chip, direction) < 0) lanes |= uint64_t{1} << lane;
  }
  return lanes;
}

uint32_t receive_directions(int chip) {
  uint32_t directions = 0;
  for (int d = 0; d < 8; ++d) {
    if (neighbour(chip, d) >= 0) directions |= 1u << d;
  }
  return directions;
}

// Core lane forwarded on an exchange output, by the output order of the
// specification (eta+, eta-, phi+, phi- in patch order, then the diagonals)
static int output_source(int output) {
  int last = kPatches - 2;
  if (output >= 4 * kSide) {
    int direction = kEtaPlusPhiPlus + output - 4 * kSide;
    int row = kPhiStep[direction] > 0 ? last : 1;
    int column = kEtaStep[direction] > 0 ? last : 1;
    return row * kPatches + column;
  }
  int position = output % kSide;
  switch (output / kSide) {
    case kEtaPlus: return (1 + position) * kPatches + last;
    case kEtaMinus: return (1 + position) * kPatches + 1;
    case kPhiPlus: return last * kPatches + 1 + position;
    default: return kPatches + 1 + position;
  }
}

// Tower map

const std::vector<uint32_t>& TowerMap::crossing(uint64_t k) {
  auto found = maps_.find(k);
  if (found != maps_.end()) return found->second;
  std::mt19937_64 rng(splitmix(seed_ * 0x2545F4914F6CDD1Dull + k));
  std::vector<uint32_t> towers(kMapEta * kMapPhi, 0);
  int occupancy = 10 + static_cast<int>(rng() % 50);
  for (uint32_t& tower : towers) {
    if (static_cast<int>(rng() % 100) >= occupancy) continue;
    tower = tb::tower(static_cast<uint32_t>(rng() % 160), static_cast<uint32_t>(rng() % 160),
                      static_cast<uint32_t>(rng() & 3));
  }
  // saturated towers in every third crossing or so
  if (rng() % 3 == 0) {
    int count = 1 + static_cast<int>(rng() % 6);
    for (int i = 0; i < count; ++i) {
      uint32_t& tower = towers[rng() % towers.size()];
      int layers = static_cast<int>(rng() % 3);
      tower = tb::tower(layers != 1 ? 1023 : static_cast<uint32_t>(rng() % 160),
                        layers != 0 ? 1023 : static_cast<uint32_t>(rng() % 160), static_cast<uint32_t>(rng() & 3));
      ++saturated_;
    }
  }
  return maps_.emplace(k, std::move(towers)).first->second;
}

tb::LaneDriver::Grid TowerMap::cut(int chip, uint64_t k) {
  const std::vector<uint32_t>& towers = crossing(k);
  tb::LaneDriver::Grid grid(kGrid * kGrid, 0);
  for (int phi = 0; phi < kGrid; ++phi) {
    int map_phi = (chip_phi(chip) * kCore - 4 + phi + kMapPhi) % kMapPhi;
    for (int eta = 0; eta < kGrid; ++eta) {
      int map_eta = chip_eta(chip) * kCore - 4 + eta;
      if (map_eta < 0 || map_eta >= kMapEta) continue;
      grid[phi * kGrid + eta] = towers[map_phi * kMapEta + map_eta];
    }
  }
  return grid;
}

void TowerMap::forget_before(uint64_t k) {
  while (!maps_.empty() && maps_.begin()->first < k) maps_.erase(maps_.begin());
}

// Hardware: the ports of every chip as fields of the board's packed arrays

namespace {

template <typename Port>
std::enable_if_t<std::is_integral<Port>::value> put(Port& port, int lsb, int width, uint64_t value) {
  uint64_t mask = width == 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  uint64_t word = static_cast<uint64_t>(port);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  port = static_cast<Port>(word);
}

template <std::size_t N>
void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width;) {
    int index = (lsb + bit) / 32;
    int offset = (lsb + bit) % 32;
    int take = std::min(32 - offset, width - bit);
    uint32_t mask = take == 32 ? 0xFFFFFFFFu : ((1u << take) - 1) << offset;
    uint32_t part = static_cast<uint32_t>(value >> bit) << offset;
    port[index] = (port[index] & ~mask) | (part & mask);
    bit += take;
  }
}

template <typename Port>
std::enable_if_t<std::is_integral<Port>::value, uint64_t> get(const Port& port, int lsb, int width) {
  uint64_t mask = width == 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return (static_cast<uint64_t>(port) >> lsb) & mask;
}

template <std::size_t N>
uint64_t get(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width;) {
    int index = (lsb + bit) / 32;
    int offset = (lsb + bit) % 32;
    int take = std::min(32 - offset, width - bit);
    uint64_t part = (port[index] >> offset) & (take == 32 ? 0xFFFFFFFFull : ((1ull << take) - 1));
    value |= part << bit;
    bit += take;
  }
  return value;
}

}  // namespace

class BoardHardware : public tb::ModelHardware<Vdct_board_top> {
 public:
  BoardHardware(const tb::Options& options, int argc, char** argv) : ModelHardware(options, argc, argv) { power_up(); }

  int chips() const override { return kChips; }
  void set_inputs(int chip, const tb::PortsIn& in) override {
    put(top_->rst_n, chip, 1, in.rst_n);
    put(top_->lane_valid, kLanes * chip, kLanes, in.lane_valid);
    for (int l = 0; l < kLanes; ++l) put(top_->lane_data, 64 * (kLanes * chip + l), 64, in.lane_data[l]);
    put(top_->psel, chip, 1, in.psel);
    put(top_->penable, chip, 1, in.penable);
    put(top_->pwrite, chip, 1, in.pwrite);
    put(top_->paddr, 16 * chip, 16, in.paddr);
    put(top_->pwdata, 32 * chip, 32, in.pwdata);
    put(top_->pstrb, 4 * chip, 4, in.pstrb);
    put(top_->pprot, 3 * chip, 3, in.pprot);
  }
  void get_outputs(int chip, tb::PortsOut& out) const override {
    out.out_valid = static_cast<uint8_t>(get(top_->out_valid, 2 * chip, 2));
    out.out_data[0] = get(top_->out_data, 128 * chip, 64);
    out.out_data[1] = get(top_->out_data, 128 * chip + 64, 64);
    out.pready = get(top_->pready, chip, 1);
    out.prdata = static_cast<uint32_t>(get(top_->prdata, 32 * chip, 32));
    out.pslverr = get(top_->pslverr, chip, 1);
    out.irq = get(top_->irq, chip, 1);
    out.hx_valid = static_cast<uint32_t>(get(top_->hx_valid, kHxLanes * chip, kHxLanes));
    for (int j = 0; j < kHxLanes; ++j) out.hx_data[j] = get(top_->hx_data, 64 * (kHxLanes * chip + j), 64);
  }
  bool has_exchange() const override { return true; }
};

// Board

Board::Board(const tb::Options& options, int argc, char** argv, Mode mode)
    : options_(options), mode_(mode), map_(options.seed) {
  // SRAMs are filed by the chip of their scope, g_chip[N]
  dct_sram_set_owner_rule([](const std::string& scope) {
    size_t at = scope.find("g_chip");
    if (at == std::string::npos) return 0;
    at = scope.find_first_of("0123456789", at);
    return at == std::string::npos ? 0 : std::atoi(scope.c_str() + at);
  });
  hardware_.reset(new BoardHardware(options, argc, argv));
  for (int c = 0; c < kChips; ++c) {
    tb::Options chip_options = options;
    chip_options.test = options.test + " chip " + std::to_string(c);
    chip_options.dump.clear();
    chip_options.trace.clear();
    chip_options.coverage.clear();
    benches_.emplace_back(new tb::Bench(chip_options, *hardware_, c));
    tb::Bench& bench = *benches_.back();
    bench.set_name("chip " + std::to_string(c));
    bench.set_clock([this] { step(); });
    bench.set_lane_source([this, c](uint64_t cycle) { return lane_inputs(c, cycle); });
    bench.lanes().set_generator([this, c](uint64_t k) { return map_.cut(c, k); });
  }
  for (auto& hops : link_hop_) hops.fill(0);

  // the two readings of the wiring agree with each other and with the model
  for (int output = 0; output < kHxLanes; ++output) {
    if (dct::hx_source_lane(kCore, output) != output_source(output))
      error("board wiring: output " + std::to_string(output) + " forwards lane " +
            std::to_string(output_source(output)) + ", the model says " +
            std::to_string(dct::hx_source_lane(kCore, output)));
  }
  for (int lane = 0; lane < kLanes; ++lane) {
    if (dct::hx_lane_dir(kCore, lane) != (core_lane(lane) ? dct::kNoDirection : lane_direction(lane)))
      error("board wiring: lane " + std::to_string(lane) + " lies on another side for the model");
    if (core_lane(lane)) continue;
    if (dct::hx_source_id(kCore, lane) != source_lane(lane))
      error("board wiring: halo lane " + std::to_string(lane) + " expects ID " +
            std::to_string(dct::hx_source_id(kCore, lane)) + " for the model, " + std::to_string(source_lane(lane)) +
            " for the board");
    if (output_source(source_output(lane)) != source_lane(lane))
      error("board wiring: halo lane " + std::to_string(lane) + " is fed by output " +
            std::to_string(source_output(lane)) + ", which forwards lane " +
            std::to_string(output_source(source_output(lane))) + ", not the source lane " +
            std::to_string(source_lane(lane)));
  }
}

Board::~Board() = default;

void Board::error(const std::string& message) {
  ++errors_;
  if (errors_ <= 40) std::printf("ERROR board cycle %" PRIu64 ": %s\n", cycle(), message.c_str());
}

void Board::note(const std::string& message) { std::printf("board cycle %" PRIu64 ": %s\n", cycle(), message.c_str()); }

// Exchange outputs are registered, so after the last rising edge they already
// show this cycle's words, and a hop of 0 reaches the neighbour in the same cycle
void Board::record_exchange() {
  uint64_t now = cycle();
  for (int c = 0; c < kChips; ++c) {
    tb::PortsOut out;
    hardware_->get_outputs(c, out);
    Exchange& entry = history_[c][now % kHopHistory];
    entry.cycle = now;
    entry.valid = out.hx_valid;
    for (int j = 0; j < kHxLanes; ++j) entry.data[j] = out.hx_data[j];
  }
}

dct::LaneInputs Board::lane_inputs(int chip, uint64_t cycle) {
  dct::LaneInputs inputs = benches_[chip]->lanes().drive(cycle);
  if (mode_ != Mode::kExchange) return inputs;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (core_lane(lane)) continue;
    int source = neighbour(chip, lane_direction(lane));
    if (source < 0) continue;
    int hop = link_hop_[chip][lane];
    if (cycle < static_cast<uint64_t>(hop)) continue;
    const Exchange& entry = history_[source][(cycle - hop) % kHopHistory];
    if (entry.cycle != cycle - hop) continue;
    int output = source_output(lane);
    uint64_t data = entry.data[output];
    auto corruption = corruptions_.find({chip, lane, cycle});
    if (corruption != corruptions_.end()) data ^= corruption->second;
    if ((entry.valid >> output) & 1u) inputs.valid |= uint64_t{1} << lane;
    inputs.data[lane] = data;
  }
  return inputs;
}

void Board::step() {
  record_exchange();
  for (auto& bench : benches_) bench->drive();
  hardware_->eval_low();
  for (auto& bench : benches_) bench->sample();
  hardware_->eval_high();
  for (auto& bench : benches_) bench->advance();
  for (int c = 0; c < kChips; ++c) check_new_frames(c);
  if (cycle() % (9 * 64) == 0) {
    uint64_t now = crossing_now();
    if (now > 128) map_.forget_before(now - 128);
  }
}

void Board::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Board::set_hop(int hop) {
  hop_ = hop;
  for (auto& hops : link_hop_) hops.fill(hop);
}

uint32_t Board::hx_ctrl(int chip) const {
  uint32_t receive = mode_ == Mode::kExchange ? receive_directions(chip) : 0;
  return 0xFFu | (receive << 8) | (static_cast<uint32_t>(hop_) << 16);
}

void Board::write_exchange(int chip, uint32_t value) { benches_[chip]->write(dct::kRegHxCtrl, value); }

uint64_t Board::write_mid_crossing(int chip, uint16_t addr, uint32_t value) {
  tb::Bench& bench = *benches_[chip];
  uint64_t access = bench.cycle() + 2;
  while (tb::phase_of(bench, access) != 4) ++access;
  if (bench.apb_at(access, addr, true, value).slverr) bench.error("write refused at 0x" + tb::hex(addr).substr(12));
  return access;
}

void Board::bring_up(uint32_t orbit_len) {
  orbit_len_ = orbit_len;
  for (auto& bench : benches_) {
    bench->lanes().stop();
    bench->assert_reset();
  }
  run(5);
  for (int c = 0; c < kChips; ++c) {
    if (!held(c)) release(c);
  }
  uint64_t start = cycle() + 20;
  for (auto& bench : benches_) bench->lanes().start(start, orbit_len);
  for (int c = 0; c < kChips; ++c) {
    if (!held(c)) benches_[c]->wait_lock();
  }
  note("locked at crossing " + std::to_string(crossing_now()));
}

void Board::release(int chip) {
  held_.erase(chip);
  tb::Bench& bench = *benches_[chip];
  bench.release_reset();
  bench.write(DCT_REG_ORBIT_LEN, orbit_len_);
  bench.write(DCT_REG_LANE_MASK_LO, static_cast<uint32_t>(mask(chip)));
  if (mode_ == Mode::kExchange) write_exchange(chip, hx_ctrl(chip));
  if (force_[chip]) bench.write(DCT_REG_LINK_CTRL, DCT_LINK_CTRL_FORCE_LOCK);
  for (int lane = 0; lane < kLanes; ++lane) {
    int direction = lane_direction(lane);
    int source = direction < 0 ? chip : neighbour(chip, direction);
    bool sent = source >= 0 && (direction < 0 || mode_ == Mode::kDuplicated);
    bench.lanes().set_window(lane, sent ? 0 : UINT64_MAX, UINT64_MAX);
    if (source < 0) continue;
    // A halo lane's skew is its source's, and in exchange mode it reaches the
    // ports HX_DELAY and its hop later, which the bench needs for the timing
    // of the lock window
    int skew = direction < 0 ? skew_[chip][lane] : skew_[source][source_lane(lane)];
    if (direction >= 0 && mode_ == Mode::kExchange) skew += dct::kHxDelay + link_hop_[chip][lane];
    bench.lanes().set_skew(lane, skew);
  }
}

uint64_t Board::arrival(int chip, int lane, uint64_t k) const {
  const tb::LaneDriver& lanes = benches_[chip]->lanes();
  return lanes.base() + 9 * k + static_cast<uint64_t>(lanes.skew(lane));
}

uint64_t Board::configure(uint64_t target) {
  // tables of a chip depend only on the seed, so that two runs of one map match
  std::vector<tb::Config> configs;
  for (int c = 0; c < kChips; ++c) {
    if (held(c)) continue;
    tb::Bench& bench = *benches_[c];
    std::mt19937_64 rng(splitmix(options_.seed * 0x9E3779B97F4A7C15ull + static_cast<uint64_t>(c)));
    configs.push_back(tb::random_config(rng, kCore));
    bench.load_shadow(configs.back(), 0);
  }
  note("tables loaded on every chip at crossing " + std::to_string(crossing_now()));
  // one swap crossing on every chip, at a BCN 0 crossing some 28 crossings on
  if (target == 0) target = tb::crossing_with_bcn(*benches_[0], crossing_now() + 28, 0);
  for (int c = 0; c < kChips; ++c) {
    if (held(c)) continue;
    tb::Bench& bench = *benches_[c];
    uint32_t orbit = tb::orbit_of(bench, target);
    if (!bench.commit_start(orbit)) bench.error("COMMIT refused");
  }
  for (int c = 0; c < kChips; ++c) {
    if (held(c)) continue;
    tb::Bench* bench = benches_[c].get();
    uint32_t result = bench->wait_commit_result(80);
    if (result != DCT_RESULT_OK) bench->error("commit result " + std::to_string(result) + ", expected OK");
  }
  configured_ = true;
  note("commit at crossing " + std::to_string(target) + " done at crossing " + std::to_string(crossing_now()));
  return target;
}

int64_t Board::crossing_of_frame(int chip, uint64_t start) const {
  tb::Bench& bench = *benches_[chip];
  uint64_t first = bench.lanes().base() + static_cast<uint64_t>(bench.earliest_skew() + bench.lock_span()) + 8 + 72;
  if (start < first || (start - first) % 9) return -1;
  return static_cast<int64_t>((start - first) / 9);
}

bool Board::is_disturbed(int chip, uint64_t k) const {
  for (const auto& [first, last] : disturbed_[chip]) {
    if (k >= first && k <= last) return true;
  }
  return false;
}

// Every new frame of a chip against the model on the chip's cut of the map,
// with the eta-edge lanes masked, and against the reference run
void Board::check_new_frames(int chip) {
  tb::Bench& bench = *benches_[chip];
  const auto& seen = bench.seen_frames();
  if (seen.empty() || seen.back().cycle <= last_frame_[chip]) return;
  auto frame = seen.end();
  while (frame != seen.begin() && std::prev(frame)->cycle > last_frame_[chip]) --frame;
  for (; frame != seen.end(); ++frame) {
    last_frame_[chip] = frame->cycle;
    const dct::FrameWords& words = frame->words;
    uint64_t header = words.lane0[0];
    uint32_t bcn = (header >> 40) & 0xFFF;
    int64_t k = crossing_of_frame(chip, frame->cycle);
    std::string name = "chip " + std::to_string(chip) + " frame BCN " + std::to_string(bcn);
    if (k < 0 || bench.lanes().bcn(static_cast<uint64_t>(k)) != bcn) {
      error(name + " in cycle " + std::to_string(frame->cycle) + " matches no crossing of the map by its timing and BCN");
      continue;
    }
    uint64_t crossing = static_cast<uint64_t>(k);
    frames_[chip][crossing] = words;
    if (is_disturbed(chip, crossing)) {
      ++map_skipped_;
      continue;
    }

    dct::Crossing input;
    input.bcn = bcn;
    input.orbit = (header >> 8) & 0xFFFFFF;
    input.lane_bad = edge_lanes(chip);
    input.raw = map_.cut(chip, crossing);
    int bank = static_cast<int>((header >> 4) & 1u);
    dct::ExpectedFrame expected;
    expected.bcn = bcn;
    expected.orbit = input.orbit;
    expected.options.push_back(bench.model().build_frame(input, bank));
    ++map_checked_;
    if (!expected.matches(words))
      error(name + " of crossing " + std::to_string(crossing) + " differs from the model on the map:\n" +
            dct::DctModel::describe_diff(expected, words));

    if (!reference_) continue;
    auto other = (*reference_)[chip].find(crossing);
    if (other == (*reference_)[chip].end()) continue;
    // the orbit count and the CRC over it depend on the lock
    constexpr uint64_t kOrbitField = uint64_t{0xFFFFFF} << 8;
    bool same = true;
    for (int w = 0; w < 8; ++w) {
      uint64_t mask = w == 0 ? ~kOrbitField : ~uint64_t{0};
      same = same && ((words.lane0[w] ^ other->second.lane0[w]) & mask) == 0 &&
             ((words.lane1[w] ^ other->second.lane1[w]) & mask) == 0;
    }
    ++reference_checked_;
    if (!same) {
      dct::ExpectedFrame reference;
      reference.options.push_back(other->second);
      error(name + " of crossing " + std::to_string(crossing) + " differs from the duplicated-links run:\n" +
            dct::DctModel::describe_diff(reference, words));
    }
  }
}

int Board::finish(const std::string& test) {
  int failed = 0;
  uint64_t energy = 0;
  uint64_t configured = 0;
  for (auto& bench : benches_) {
    failed += bench->finish();
    energy += bench->seen_energy();
    configured += bench->seen_configured();
  }
  std::printf("board: %" PRIu64 " frames configured, %" PRIu64 " with jets or sums\n", configured, energy);
  if (energy == 0) error("no frame carried a jet or a sum");
  std::printf("board: %" PRIu64 " frames against the map (%" PRIu64 " left out for faults), %" PRIu64
              " against the duplicated-links run, %" PRIu64 " saturated towers in the map\n",
              map_checked_, map_skipped_, reference_checked_, map_.saturated());
  if (map_checked_ == 0) error("no frame was checked against the map");
  if (reference_ && reference_checked_ == 0) error("no frame was checked against the duplicated-links run");
  if (!configured_) error("the chips were never configured");
  std::printf("%s: %s with %d board errors and %d failed chips\n", test.c_str(),
              errors_ || failed ? "FAILED" : "PASSED", errors_, failed);
  std::fflush(stdout);
  return errors_ || failed ? 1 : 0;
}

}  // namespace board
