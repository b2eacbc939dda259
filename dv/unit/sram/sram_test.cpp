// Self-checking test of dct_sram_sp: port timing, read data valid for one cycle, and the DPI backdoor
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vtb.h"
#include "dct_sram_dpi.h"
#include "verilated.h"

namespace {

constexpr int WIDE_ID = 3;
constexpr int WIDE_DEPTH = 64;
constexpr int WIDE_WORDS = 8;
constexpr int NARROW_ID = 130;
constexpr int NARROW_DEPTH = 16;
constexpr uint32_t NARROW_MASK = 0xffffff;
constexpr int RANDOM_CYCLES = 20000;

using Row = std::vector<uint32_t>;

int failures = 0;

void check(bool condition, const char* what, long cycle) {
  if (!condition) {
    if (failures < 20) std::printf("FAIL cycle %ld: %s\n", cycle, what);
    failures++;
  }
}

// Reference for one SRAM: contents and the read register
struct SramModel {
  std::vector<Row> rows;
  Row read_data;
  bool read_valid = false;
};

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

  void idle() {
    top->wide_ram_en = 0;
    top->wide_ram_we = 0;
    top->narrow_ram_en = 0;
    top->narrow_ram_we = 0;
  }

  void drive_wide(bool enable, bool write, int addr, const Row& data) {
    top->wide_ram_en = enable;
    top->wide_ram_we = write;
    top->wide_ram_addr = addr;
    for (int w = 0; w < WIDE_WORDS; w++) top->wide_ram_wdata[w] = data[w];
  }

  Row wide_rdata() const {
    Row data(WIDE_WORDS);
    for (int w = 0; w < WIDE_WORDS; w++) data[w] = top->wide_ram_rdata[w];
    return data;
  }
};

Row random_row(std::mt19937& rng, int words, uint32_t top_mask) {
  Row row(words);
  for (auto& word : row) word = rng();
  row[words - 1] &= top_mask;
  return row;
}

void load_model(SramModel& model, int sram_id) {
  int depth = dct_sram_depth(sram_id);
  model.rows.resize(depth);
  for (int r = 0; r < depth; r++) dct_sram_read_row(sram_id, r, model.rows[r]);
}

void check_registry(long cycle) {
  check(dct_sram_known(WIDE_ID), "wide SRAM registered", cycle);
  check(dct_sram_known(NARROW_ID), "narrow SRAM registered", cycle);
  check(!dct_sram_known(4), "no SRAM 4", cycle);
  check(dct_sram_ids().size() == 2, "two SRAMs registered", cycle);
  check(dct_sram_depth(WIDE_ID) == WIDE_DEPTH && dct_sram_width(WIDE_ID) == 256,
        "wide shape", cycle);
  check(dct_sram_depth(NARROW_ID) == NARROW_DEPTH && dct_sram_width(NARROW_ID) == 24,
        "narrow shape", cycle);

  // Out of range requests are refused
  check(!dct_sram_flip_bit(4, 0, 0), "flip on unknown SRAM refused", cycle);
  check(!dct_sram_flip_bit(WIDE_ID, WIDE_DEPTH, 0), "flip past depth refused", cycle);
  check(!dct_sram_flip_bit(NARROW_ID, 0, 24), "flip past width refused", cycle);
  check(dct_sram_peek_bit(NARROW_ID, -1, 0) == -1, "peek of row -1 refused", cycle);
}

void check_initial_contents(bool zero_fill, long cycle) {
  long ones = 0;
  long bits = 0;
  for (int id : {WIDE_ID, NARROW_ID}) {
    for (int r = 0; r < dct_sram_depth(id); r++) {
      for (int b = 0; b < dct_sram_width(id); b++) {
        ones += dct_sram_peek_bit(id, r, b);
        bits++;
      }
    }
  }
  if (zero_fill) {
    check(ones == 0, "+dct_sram_zero leaves every bit clear", cycle);
  } else {
    check(ones > bits * 45 / 100 && ones < bits * 55 / 100,
          "random fill has about half the bits set", cycle);
  }
  std::printf("initial contents: %ld of %ld bits set\n", ones, bits);
}

void directed_wide(Bench& bench, std::mt19937& rng) {
  Row first = random_row(rng, WIDE_WORDS, ~0u);
  Row second = random_row(rng, WIDE_WORDS, ~0u);

  // Write, then read with one cycle of latency
  bench.drive_wide(true, true, 5, first);
  bench.step();
  Row before = bench.wide_rdata();
  bench.drive_wide(true, false, 5, second);
  bench.top->eval();
  check(bench.wide_rdata() == before, "read data stable until the clock edge", bench.cycle);
  bench.step();
  check(bench.wide_rdata() == first, "read data after one cycle", bench.cycle);

  // Read data is not held, as on the macros: an idle cycle or a write after the
  // valid cycle leaves no copy of the row on the port
  bench.idle();
  bench.step();
  check(bench.wide_rdata() != first, "read data not held over an idle cycle", bench.cycle);
  bench.drive_wide(true, false, 5, first);
  bench.step();
  check(bench.wide_rdata() == first, "read data after a second read", bench.cycle);
  bench.drive_wide(true, true, 5, second);
  bench.step();
  check(bench.wide_rdata() != first, "read data not held over a write", bench.cycle);
  bench.drive_wide(false, false, 5, first);
  bench.step();

  // Backdoor sees the port write
  Row backdoor;
  dct_sram_read_row(WIDE_ID, 5, backdoor);
  check(backdoor == second, "backdoor row equals the port write", bench.cycle);

  // Flip one bit and read it through the port
  check(dct_sram_flip_bit(WIDE_ID, 5, 200), "flip accepted", bench.cycle);
  Row flipped = second;
  flipped[200 / 32] ^= 1u << (200 % 32);
  check(dct_sram_peek_bit(WIDE_ID, 5, 200) == static_cast<int>((flipped[6] >> 8) & 1),
        "peek shows the flipped bit", bench.cycle);
  bench.drive_wide(true, false, 5, first);
  bench.step();
  check(bench.wide_rdata() == flipped, "port read shows the flip", bench.cycle);

  // A second flip restores the row
  dct_sram_flip_bit(WIDE_ID, 5, 200);
  bench.step();
  check(bench.wide_rdata() == second, "second flip restores the row", bench.cycle);
  bench.idle();
  bench.step();
}

void random_traffic(Bench& bench, std::mt19937& rng, SramModel& wide, SramModel& narrow) {
  for (int n = 0; n < RANDOM_CYCLES; n++) {
    // Wide port
    bool wide_enable = rng() % 4 != 0;
    bool wide_write = rng() % 2;
    int wide_addr = rng() % WIDE_DEPTH;
    Row wide_data = random_row(rng, WIDE_WORDS, ~0u);
    bench.drive_wide(wide_enable, wide_write, wide_addr, wide_data);

    // Narrow port
    bool narrow_enable = rng() % 4 != 0;
    bool narrow_write = rng() % 2;
    int narrow_addr = rng() % NARROW_DEPTH;
    uint32_t narrow_data = rng() & NARROW_MASK;
    bench.top->narrow_ram_en = narrow_enable;
    bench.top->narrow_ram_we = narrow_write;
    bench.top->narrow_ram_addr = narrow_addr;
    bench.top->narrow_ram_wdata = narrow_data;

    // Upsets and backdoor writes between edges
    if (rng() % 8 == 0) {
      int row = rng() % WIDE_DEPTH;
      int bit = rng() % 256;
      dct_sram_flip_bit(WIDE_ID, row, bit);
      wide.rows[row][bit / 32] ^= 1u << (bit % 32);
    }
    if (rng() % 8 == 0) {
      int row = rng() % NARROW_DEPTH;
      int bit = rng() % 24;
      dct_sram_flip_bit(NARROW_ID, row, bit);
      narrow.rows[row][0] ^= 1u << bit;
    }
    if (rng() % 64 == 0) {
      int row = rng() % NARROW_DEPTH;
      Row data = random_row(rng, 1, NARROW_MASK);
      dct_sram_write_row(NARROW_ID, row, data);
      narrow.rows[row] = data;
    }

    bench.step();

    // Reference update after the edge
    if (wide_enable && wide_write) wide.rows[wide_addr] = wide_data;
    if (wide_enable && !wide_write) {
      wide.read_data = wide.rows[wide_addr];
      wide.read_valid = true;
    }
    if (narrow_enable && narrow_write) narrow.rows[narrow_addr] = Row{narrow_data};
    if (narrow_enable && !narrow_write) {
      narrow.read_data = narrow.rows[narrow_addr];
      narrow.read_valid = true;
    }
    bool wide_stale = wide.read_valid && !(wide_enable && !wide_write);
    bool narrow_stale = narrow.read_valid && !(narrow_enable && !narrow_write);
    if (wide_stale) {
      check(bench.wide_rdata() != wide.read_data, "wide read data not held", bench.cycle);
      wide.read_valid = false;
    }
    if (narrow_stale) {
      check(bench.top->narrow_ram_rdata != narrow.read_data[0], "narrow read data not held",
            bench.cycle);
      narrow.read_valid = false;
    }

    if (wide.read_valid) {
      check(bench.wide_rdata() == wide.read_data, "wide read data matches", bench.cycle);
    }
    if (narrow.read_valid) {
      check(bench.top->narrow_ram_rdata == narrow.read_data[0], "narrow read data matches",
            bench.cycle);
    }

    // Backdoor read of a random row
    if (rng() % 16 == 0) {
      int row = rng() % WIDE_DEPTH;
      Row backdoor;
      check(dct_sram_read_row(WIDE_ID, row, backdoor) && backdoor == wide.rows[row],
            "backdoor row matches", bench.cycle);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  Bench bench{context, new Vtb{context}};
  std::mt19937 rng(12345);

  bench.idle();
  bench.top->clk = 0;
  bench.top->eval();

  bool zero_fill = context->commandArgsPlusMatch("dct_sram_zero")[0] != '\0';
  check_registry(bench.cycle);
  check_initial_contents(zero_fill, bench.cycle);

  directed_wide(bench, rng);

  SramModel wide;
  SramModel narrow;
  load_model(wide, WIDE_ID);
  load_model(narrow, NARROW_ID);
  random_traffic(bench, rng, wide, narrow);

  bench.top->final();
  std::printf("%s: %ld cycles, %d failures\n", failures ? "FAIL" : "PASS", bench.cycle,
              failures);
  delete bench.top;
  delete context;
  return failures ? 1 : 0;
}
