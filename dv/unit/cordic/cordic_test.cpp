// Self-checking test of dct_cordic against a C++ model and double precision
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "verilated.h"

namespace {

constexpr int IN_W = 36;
constexpr uint64_t IN_MASK = (uint64_t{1} << IN_W) - 1;
constexpr int LATENCY = 11;
constexpr int RING_ROWS = 80;
constexpr int CORE_ROWS = 16;
constexpr int ANGLE_TURN = 36864;
constexpr int PHI_BINS = 144;
constexpr int64_t MAGNITUDE_MAX = (int64_t{1} << 20) - 1;
constexpr int64_t ROW_SUM_MAX = 16 * 2046;
constexpr int64_t JET_ET_MAX = 65535;
// The one-bin bound on phi holds for vectors of at least 1 ET, and shorter vectors
// are only counted
constexpr double BIN_MIN_MAGNITUDE = 1.0;

const int ATAN_TABLE[16] = {4608, 2720, 1437, 730, 366, 183, 92, 46,
                            23,   11,   6,    3,    1,   1,   0,   0};

int failures = 0;

void fail(const char* format, long a, long b, long c) {
  if (failures < 20) {
    std::printf("FAIL ");
    std::printf(format, a, b, c);
    std::printf("\n");
  }
  failures++;
}

int64_t floor_shift(int64_t value, int shift) {
  int64_t divisor = int64_t{1} << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return quotient;
}

struct Result {
  int64_t magnitude;
  int bin;
};

// The vectoring CORDIC of the energy sums, step by step
Result cordic_model(int64_t vx, int64_t vy) {
  int64_t x0 = floor_shift(vx, 6);
  int64_t y0 = floor_shift(vy, 6);
  if (x0 == 0 && y0 == 0) return {0, 0};
  int64_t x = x0, y = y0, z = 0;
  if (x0 < 0) {
    x = -x0;
    y = -y0;
    z = ANGLE_TURN / 2;
  }
  for (int i = 0; i < 16; i++) {
    int64_t dx = floor_shift(y, i);
    int64_t dy = floor_shift(x, i);
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += ATAN_TABLE[i];
    } else {
      x -= dx;
      y += dy;
      z -= ATAN_TABLE[i];
    }
  }
  z = ((z % ANGLE_TURN) + ANGLE_TURN) % ANGLE_TURN;
  int64_t magnitude = (x * 39797 + (int64_t{1} << 23)) >> 24;
  if (magnitude > MAGNITUDE_MAX) magnitude = MAGNITUDE_MAX;
  return {magnitude, static_cast<int>(z >> 8)};
}

int64_t round_half_up(double value) { return static_cast<int64_t>(std::floor(value + 0.5)); }

struct Vector {
  std::string kind;
  int offset = 0;
  std::vector<int64_t> weights;
  int64_t x = 0;
  int64_t y = 0;
  double exact_x = 0;
  double exact_y = 0;
};

struct Tables {
  int64_t cosine[RING_ROWS];
  int64_t sine[RING_ROWS];
  Tables() {
    for (int row = 0; row < RING_ROWS; row++) {
      double angle = (row + 0.5) * 2 * M_PI / RING_ROWS;
      cosine[row] = round_half_up(16384 * std::cos(angle));
      sine[row] = round_half_up(16384 * std::sin(angle));
    }
  }
};

const Tables tables;

// Missing energy vector of per-row weights, as the sums unit forms it
Vector from_rows(const std::string& kind, int offset, const std::vector<int64_t>& weights) {
  Vector vector;
  vector.kind = kind;
  vector.offset = offset;
  vector.weights = weights;
  for (int row = 0; row < CORE_ROWS; row++) {
    int ring = (offset + row) % RING_ROWS;
    double angle = (ring + 0.5) * 2 * M_PI / RING_ROWS;
    vector.x -= weights[row] * tables.cosine[ring];
    vector.y -= weights[row] * tables.sine[ring];
    vector.exact_x -= weights[row] * std::cos(angle);
    vector.exact_y -= weights[row] * std::sin(angle);
  }
  return vector;
}

Vector from_raw(int64_t x, int64_t y) {
  Vector vector;
  vector.kind = "raw";
  vector.x = x;
  vector.y = y;
  vector.exact_x = x / 16384.0;
  vector.exact_y = y / 16384.0;
  return vector;
}

struct Generator {
  std::mt19937_64 rng;
  explicit Generator(uint64_t seed) : rng(seed) {}

  int64_t uniform(int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(rng);
  }

  Vector met() {
    std::vector<int64_t> weights(CORE_ROWS, 0);
    int style = uniform(0, 4);
    for (int row = 0; row < CORE_ROWS; row++) {
      switch (style) {
        case 0: weights[row] = uniform(0, ROW_SUM_MAX); break;
        case 1: weights[row] = uniform(0, 3) == 0 ? uniform(0, ROW_SUM_MAX) : 0; break;
        case 2: weights[row] = uniform(0, 200); break;
        case 3: weights[row] = row < 8 ? ROW_SUM_MAX : uniform(0, 64); break;
        default: weights[row] = uniform(0, 7) == 0 ? uniform(0, 4000) : uniform(0, 40); break;
      }
    }
    return from_rows("met", uniform(0, RING_ROWS - 1), weights);
  }

  // Jets sit one per 4 x 4 block, so a core row holds up to four of them
  Vector mht() {
    std::vector<int64_t> weights(CORE_ROWS, 0);
    int jets = uniform(1, 16);
    for (int jet = 0; jet < jets; jet++) {
      int row = 4 * uniform(0, 3) + uniform(0, 3);
      int64_t et = uniform(0, 1) ? uniform(0, JET_ET_MAX) : uniform(0, 300);
      weights[row] += et;
    }
    return from_rows("mht", uniform(0, RING_ROWS - 1), weights);
  }

  Vector raw() {
    int64_t limit = (int64_t{1} << 35) - 1;
    switch (uniform(0, 3)) {
      case 0: return from_raw(uniform(-limit - 1, limit), uniform(-limit - 1, limit));
      case 1: return from_raw(uniform(-100000, 100000), uniform(-100000, 100000));
      case 2: return from_raw(uniform(-3000, 3000), uniform(-3000, 3000));
      default: {
        int64_t length = uniform(1024, int64_t{1} << 30);
        double angle = std::uniform_real_distribution<double>(0, 2 * M_PI)(rng);
        return from_raw(round_half_up(length * std::cos(angle)),
                        round_half_up(length * std::sin(angle)));
      }
    }
  }

  Vector next() {
    int pick = uniform(0, 2);
    if (pick == 0) return met();
    if (pick == 1) return mht();
    return raw();
  }
};

std::vector<Vector> directed() {
  std::vector<Vector> list;
  int64_t limit = (int64_t{1} << 35) - 1;
  int64_t corners[][2] = {{0, 0},           {1023, 1023},    {-1, 0},          {0, -1},
                          {1024, 0},        {-1024, 0},      {0, 1024},        {0, -1024},
                          {-1025, -1},      {limit, limit},  {-limit - 1, 0},  {0, -limit - 1},
                          {-limit - 1, -limit - 1}, {limit, -limit - 1}, {1 << 24, 1 << 24},
                          {-(1 << 24), 1 << 24}};
  for (auto& corner : corners) list.push_back(from_raw(corner[0], corner[1]));
  std::vector<int64_t> zero(CORE_ROWS, 0);
  std::vector<int64_t> full(CORE_ROWS, ROW_SUM_MAX);
  list.push_back(from_rows("met", 0, zero));
  list.push_back(from_rows("met", 0, full));
  for (int offset = 0; offset < RING_ROWS; offset++) {
    std::vector<int64_t> one(CORE_ROWS, 0);
    one[offset % CORE_ROWS] = ROW_SUM_MAX;
    list.push_back(from_rows("met", offset, one));
    std::vector<int64_t> jets(CORE_ROWS, 0);
    jets[offset % CORE_ROWS] = 4 * JET_ET_MAX;
    list.push_back(from_rows("mht", offset, jets));
    std::vector<int64_t> small(CORE_ROWS, 0);
    small[offset % CORE_ROWS] = offset % 5 + 1;
    list.push_back(from_rows("met", offset, small));
  }
  return list;
}

struct Pending {
  long index;
  long due;
};

struct Figures {
  double worst_magnitude_error = 0;  // in LSB
  double worst_magnitude_ratio = 0;  // error over the larger of 1% and 2 LSB
  int worst_bin_error = 0;
  long checked = 0;
  long bins_checked = 0;
  long short_vectors = 0;
  long short_off = 0;
  int short_worst = 0;
};

int bin_distance(int a, int b) {
  int d = std::abs(a - b) % PHI_BINS;
  return std::min(d, PHI_BINS - d);
}

void compare_exact(const Vector& vector, const Result& result, Figures& figures, long index) {
  double length = std::hypot(vector.exact_x, vector.exact_y);
  double error = std::fabs(static_cast<double>(result.magnitude) - std::min(length, 1048575.0));
  double allowed = std::max(0.01 * length, 2.0);
  figures.checked++;
  figures.worst_magnitude_error = std::max(figures.worst_magnitude_error, error);
  figures.worst_magnitude_ratio = std::max(figures.worst_magnitude_ratio, error / allowed);
  if (error > allowed) fail("vector %ld: magnitude %ld off the exact length by more than %ld", index,
                            result.magnitude, static_cast<long>(allowed));
  if (length == 0) return;
  double angle = std::atan2(vector.exact_y, vector.exact_x);
  if (angle < 0) angle += 2 * M_PI;
  int exact_bin = static_cast<int>(std::floor(angle * PHI_BINS / (2 * M_PI))) % PHI_BINS;
  int distance = bin_distance(exact_bin, result.bin);
  if (length < BIN_MIN_MAGNITUDE) {
    figures.short_vectors++;
    if (distance > 1) figures.short_off++;
    figures.short_worst = std::max(figures.short_worst, distance);
  } else {
    figures.bins_checked++;
    figures.worst_bin_error = std::max(figures.worst_bin_error, distance);
    if (distance > 1) fail("vector %ld: bin %ld, exact bin %ld", index, result.bin, exact_bin);
  }
}

struct Bench {
  VerilatedContext* context;
  Vtb* top;
  long cycle = 0;

  void step() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    cycle++;
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  long count = 200000;
  const char* dump_path = nullptr;
  for (int arg = 1; arg < argc; arg++) {
    if (!std::strncmp(argv[arg], "+seed=", 6)) seed = std::strtoull(argv[arg] + 6, nullptr, 10);
    if (!std::strncmp(argv[arg], "+count=", 7)) count = std::strtol(argv[arg] + 7, nullptr, 10);
    if (!std::strncmp(argv[arg], "+dump=", 6)) dump_path = argv[arg] + 6;
  }

  auto* context = new VerilatedContext;
  context->randReset(2);
  context->randSeed(static_cast<int>(seed));
  context->commandArgs(argc, argv);
  Bench bench{context, new Vtb{context}};
  Vtb* top = bench.top;
  Generator generator(seed);

  FILE* dump = nullptr;
  if (dump_path) {
    dump = std::fopen(dump_path, "w");
    if (!dump) {
      std::printf("FAIL cannot open %s\n", dump_path);
      return 1;
    }
  }

  std::vector<Vector> vectors = directed();
  std::deque<Pending> pending;
  Figures figures;
  long exact_matches = 0;
  long next_vector = 0;
  long resets = 0;
  long flushed = 0;

  // Reset with random state inside
  top->rst_n = 0;
  top->sum_cordic_valid_s0 = 0;
  for (int i = 0; i < 5; i++) bench.step();
  top->rst_n = 1;

  auto issue = [&](bool valid) {
    top->sum_cordic_valid_s0 = valid;
    top->sum_cordic_x_s0 = generator.rng() & IN_MASK;
    top->sum_cordic_y_s0 = generator.rng() & IN_MASK;
    top->sum_cordic_tag_s0 = generator.rng() & 0xff;
    if (!valid) return;
    if (next_vector >= static_cast<long>(vectors.size())) vectors.push_back(generator.next());
    const Vector& vector = vectors[next_vector];
    top->sum_cordic_x_s0 = static_cast<uint64_t>(vector.x) & IN_MASK;
    top->sum_cordic_y_s0 = static_cast<uint64_t>(vector.y) & IN_MASK;
    top->sum_cordic_tag_s0 = next_vector & 0xff;
    pending.push_back({next_vector, bench.cycle + LATENCY});
    next_vector++;
  };

  auto collect = [&]() {
    if (top->cordic_sum_valid_s11) {
      if (pending.empty() || pending.front().due != bench.cycle) {
        fail("cycle %ld: unexpected output, tag %ld%ld", bench.cycle, top->cordic_sum_tag_s11, 0);
        return;
      }
      long index = pending.front().index;
      pending.pop_front();
      const Vector& vector = vectors[index];
      Result expected = cordic_model(vector.x, vector.y);
      Result actual{static_cast<int64_t>(top->cordic_sum_magnitude_s11),
                    static_cast<int>(top->cordic_sum_bin_s11)};
      if (top->cordic_sum_tag_s11 != (index & 0xff))
        fail("vector %ld: tag %ld, expected %ld", index, top->cordic_sum_tag_s11, index & 0xff);
      if (actual.magnitude != expected.magnitude)
        fail("vector %ld: magnitude %ld, model %ld", index, actual.magnitude, expected.magnitude);
      if (actual.bin != expected.bin)
        fail("vector %ld: bin %ld, model %ld", index, actual.bin, expected.bin);
      if (actual.magnitude == expected.magnitude && actual.bin == expected.bin) exact_matches++;
      compare_exact(vector, actual, figures, index);
      if (dump) {
        std::fprintf(dump, "%s %d %lld %lld", vector.kind.c_str(), vector.offset,
                     static_cast<long long>(vector.x), static_cast<long long>(vector.y));
        for (int64_t weight : vector.weights) std::fprintf(dump, " %lld", static_cast<long long>(weight));
        std::fprintf(dump, " | %lld %d\n", static_cast<long long>(actual.magnitude), actual.bin);
      }
    } else if (!pending.empty() && pending.front().due == bench.cycle) {
      fail("vector %ld: no output at cycle %ld%ld", pending.front().index, bench.cycle, 0);
      pending.pop_front();
    }
  };

  while (next_vector < count || !pending.empty()) {
    // Reset in mid-traffic, then a vector in the first cycle after it
    if (next_vector > 0 && next_vector < count && generator.uniform(0, 20000) == 0) {
      top->rst_n = 0;
      top->sum_cordic_valid_s0 = generator.uniform(0, 1);
      bench.step();
      for (int i = 0; i < 2; i++) {
        if (top->cordic_sum_valid_s11) fail("cycle %ld: valid during reset%ld%ld", bench.cycle, 0, 0);
        bench.step();
      }
      flushed += pending.size();
      pending.clear();
      top->rst_n = 1;
      resets++;
      issue(true);
      bench.step();
      collect();
      continue;
    }
    bool valid = next_vector < count && generator.uniform(0, 3) != 0;
    issue(valid);
    bench.step();
    collect();
  }
  for (int i = 0; i < LATENCY + 2; i++) {
    issue(false);
    bench.step();
    if (top->cordic_sum_valid_s11) fail("cycle %ld: output after the last vector%ld%ld", bench.cycle, 0, 0);
  }
  if (dump) std::fclose(dump);

  std::printf("cordic: %ld vectors, %ld bit-exact with the model, %d resets in traffic (%ld flushed)\n",
              next_vector - flushed, exact_matches, static_cast<int>(resets), flushed);
  std::printf("cordic: worst magnitude error %.3f LSB, %.3f of the allowed 1%% or 2 LSB\n",
              figures.worst_magnitude_error, figures.worst_magnitude_ratio);
  std::printf("cordic: worst phi error %d bin over %ld vectors of at least %.0f LSB\n",
              figures.worst_bin_error, figures.bins_checked, BIN_MIN_MAGNITUDE);
  std::printf("cordic: %ld shorter vectors, %ld of them more than one bin off, worst %d bins\n",
              figures.short_vectors, figures.short_off, figures.short_worst);
  delete top;
  delete context;
  if (failures || exact_matches == 0) {
    std::printf("FAILED: %d failures\n", failures);
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}
