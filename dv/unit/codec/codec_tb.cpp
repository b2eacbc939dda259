// Codec unit test: encoder, decoder and narrow-write update against the reference model
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb.h"
#include "codec_model.h"
#include "verilated.h"

using codec_model::Data;
using codec_model::Decoded;
using codec_model::Row;

namespace {

constexpr int kDecLatency = 2;
constexpr int kPayloadBits = 9 * codec_model::kSlots;
constexpr int kClusterInjections = 100000;

enum Category { kClean, kSingle, kDouble, kSymbol, kSymbolSingle, kTwoSymbol, kCluster3, kBlock3, kRandom, kCategories };
const char* const kCategoryName[kCategories] = {"clean",      "single",   "double", "symbol", "symbol_single",
                                                "two_symbol", "cluster3", "block3", "random"};

struct Job {
  Category category;
  Data data;
  Row codeword;
  Row error;
  uint8_t tag;
  uint64_t edge;
};

struct Tally {
  uint64_t rows = 0;
  uint64_t clean = 0;
  uint64_t corrected = 0;
  uint64_t uncorrectable = 0;
  uint64_t silent = 0;
};

template <size_t N, typename Wide>
void to_wide(const std::bitset<N>& bits, Wide& wide, int words) {
  for (int word = 0; word < words; ++word) {
    uint32_t value = 0;
    for (int bit = 0; bit < 32 && word * 32 + bit < static_cast<int>(N); ++bit) {
      value |= static_cast<uint32_t>(bits[word * 32 + bit]) << bit;
    }
    wide[word] = value;
  }
}

template <size_t N, typename Wide>
std::bitset<N> from_wide(const Wide& wide) {
  std::bitset<N> bits;
  for (size_t bit = 0; bit < N; ++bit) bits[bit] = (wide[bit / 32] >> (bit % 32)) & 1;
  return bits;
}

template <size_t N>
std::string hex(const std::bitset<N>& bits) {
  static const char kDigits[] = "0123456789abcdef";
  std::string text;
  for (int nibble = static_cast<int>((N + 3) / 4) - 1; nibble >= 0; --nibble) {
    int value = 0;
    for (int bit = 3; bit >= 0; --bit) {
      size_t index = static_cast<size_t>(nibble * 4 + bit);
      value = value << 1 | (index < N ? static_cast<int>(bits[index]) : 0);
    }
    text.push_back(kDigits[value]);
  }
  return text;
}

Row payload_mask() {
  Row mask;
  for (int bit = 0; bit < kPayloadBits; ++bit) mask[bit] = true;
  return mask;
}

class Bench {
 public:
  Bench(const std::string& out_dir, uint64_t seed) : rng_(seed) {
    context_.reset(new VerilatedContext);
    top_.reset(new Vtb(context_.get()));
    enc_file_ = std::fopen((out_dir + "/enc_vectors.txt").c_str(), "w");
    dec_file_ = std::fopen((out_dir + "/dec_vectors.txt").c_str(), "w");
    upd_file_ = std::fopen((out_dir + "/upd_vectors.txt").c_str(), "w");
    if (!enc_file_ || !dec_file_ || !upd_file_) {
      std::fprintf(stderr, "FAIL: cannot write vectors to %s\n", out_dir.c_str());
      std::exit(1);
    }
  }

  ~Bench() {
    top_->final();
    std::fclose(enc_file_);
    std::fclose(dec_file_);
    std::fclose(upd_file_);
  }

  void reset() {
    top_->rst_n = 0;
    top_->tb_dec_valid_s0 = 0;
    top_->clk = 0;
    top_->eval();
    for (int cycle = 0; cycle < 3; ++cycle) clock();
    top_->rst_n = 1;
    top_->eval();
    in_flight_.clear();
  }

  Data random_data() {
    Data data;
    for (int bit = 0; bit < codec_model::kDataBits; ++bit) data[bit] = rng_() & 1;
    return data;
  }

  // Encoder against the model, row returned for injection
  Row encode(const Data& data) {
    to_wide(data, top_->tb_enc_data_s0, 7);
    top_->eval();
    Row rtl = from_wide<256>(top_->enc_tb_row_s0);
    Row expected = model_.encode(data);
    ++encodes_;
    if (rtl != expected) {
      ++encode_failures_;
      if (encode_failures_ <= 5) {
        std::printf("FAIL encode data=%s\n  rtl=%s\n  exp=%s\n", hex(data).c_str(), hex(rtl).c_str(),
                    hex(expected).c_str());
      }
    }
    if (enc_dumped_ < 20000) {
      std::fprintf(enc_file_, "%s %s\n", hex(data).c_str(), hex(rtl).c_str());
      ++enc_dumped_;
    }
    return rtl;
  }

  void decode(Category category, const Data& data, const Row& codeword, const Row& error) {
    Job job{category, data, codeword, error, static_cast<uint8_t>(rng_()), 0};
    // Random bubbles keep the pipeline seeing both back-to-back and isolated rows.
    while (rng_() % 8 == 0) idle();
    to_wide(codeword ^ error, top_->tb_dec_row_s0, 8);
    top_->tb_dec_tag_s0 = job.tag;
    top_->tb_dec_valid_s0 = 1;
    job.edge = edge_;
    in_flight_.push_back(job);
    clock();
    top_->tb_dec_valid_s0 = 0;
  }

  void idle() {
    top_->tb_dec_valid_s0 = 0;
    to_wide(random_data(), top_->tb_dec_row_s0, 7);
    clock();
  }

  void drain() {
    for (int cycle = 0; cycle < kDecLatency + 1; ++cycle) idle();
    if (!in_flight_.empty()) fail("drain", "%zu rows never came out", in_flight_.size());
  }

  void update_check(const Data& old_data, const Data& new_data, uint32_t strobe) {
    Row old_row = encode(old_data);
    Data merged = old_data;
    for (int bit = 0; bit < codec_model::kDataBits; ++bit) {
      if (strobe >> (bit / 8) & 1) merged[bit] = new_data[bit];
    }
    to_wide(old_row, top_->tb_upd_row_s0, 8);
    to_wide(new_data, top_->tb_upd_data_s0, 7);
    top_->tb_upd_strobe_s0 = strobe;
    top_->eval();
    Row rtl = from_wide<256>(top_->upd_tb_row_s0);
    Row expected = model_.encode(merged);
    ++updates_;
    if (rtl != expected) {
      ++update_failures_;
      if (update_failures_ <= 5) {
        std::printf("FAIL update strobe=%07x\n  rtl=%s\n  exp=%s\n", strobe, hex(rtl).c_str(), hex(expected).c_str());
      }
    }
    if (upd_dumped_ < 5000) {
      std::fprintf(upd_file_, "%s %s %07x %s\n", hex(old_data).c_str(), hex(new_data).c_str(), strobe,
                   hex(rtl).c_str());
      ++upd_dumped_;
    }
  }

  // Reset with rows in the pipeline, then a row in the first cycle after reset
  void reset_in_traffic() {
    Data data = random_data();
    Row codeword = encode(data);
    Row error;
    error[17] = true;
    decode(kSingle, data, codeword, error);
    decode(kSingle, data, codeword, error);
    top_->rst_n = 0;
    top_->eval();
    in_flight_.clear();
    if (top_->dec_tb_valid_s2) fail("reset", "valid out while in reset");
    clock();
    if (top_->dec_tb_valid_s2) fail("reset", "valid out while in reset");
    top_->rst_n = 1;
    top_->eval();
    decode(kSingle, data, codeword, error);
    drain();
  }

  std::mt19937_64& rng() { return rng_; }
  std::map<int, Tally>& tally() { return tally_; }
  uint64_t failures() const { return failures_ + encode_failures_ + update_failures_; }
  uint64_t encodes() const { return encodes_; }
  uint64_t encode_failures() const { return encode_failures_; }
  uint64_t updates() const { return updates_; }
  uint64_t update_failures() const { return update_failures_; }

 private:
  template <typename... Args>
  void fail(const char* where, const char* format, Args... args) {
    ++failures_;
    if (failures_ <= 20) {
      std::printf("FAIL %s at edge %llu: ", where, static_cast<unsigned long long>(edge_));
      std::printf(format, args...);
      std::printf("\n");
    }
  }

  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    check_output();
    ++edge_;
  }

  void check_output() {
    if (!top_->dec_tb_valid_s2) {
      if (!in_flight_.empty() && edge_ - in_flight_.front().edge >= kDecLatency - 1) {
        fail("latency", "row issued at edge %llu missing", static_cast<unsigned long long>(in_flight_.front().edge));
        in_flight_.pop_front();
      }
      return;
    }
    if (in_flight_.empty()) {
      fail("valid", "output valid with no row in flight");
      return;
    }
    Job job = in_flight_.front();
    in_flight_.pop_front();
    if (edge_ - job.edge != kDecLatency - 1) {
      fail("latency", "row issued at edge %llu came out at %llu", static_cast<unsigned long long>(job.edge),
           static_cast<unsigned long long>(edge_));
    }
    check_result(job);
  }

  void check_result(const Job& job) {
    Row out_row = from_wide<256>(top_->dec_tb_row_s2);
    Data out_data = from_wide<codec_model::kDataBits>(top_->dec_tb_data_s2);
    bool corrected = top_->dec_tb_corrected_s2;
    bool uncorrectable = top_->dec_tb_uncorrectable_s2;
    Decoded expected = model_.decode(job.codeword ^ job.error);
    Tally& tally = tally_[job.category];
    ++tally.rows;
    tally.clean += !corrected && !uncorrectable;
    tally.corrected += corrected;
    tally.uncorrectable += uncorrectable;
    const char* name = kCategoryName[job.category];

    if (top_->dec_tb_tag_s2 != job.tag) fail(name, "tag %02x expected %02x", top_->dec_tb_tag_s2, job.tag);
    if (corrected != expected.corrected || uncorrectable != expected.uncorrectable) {
      fail(name, "flags c=%d u=%d, model c=%d u=%d, error %s", corrected, uncorrectable, expected.corrected,
           expected.uncorrectable, hex(job.error).c_str());
    } else if (!uncorrectable && (out_row != expected.row || out_data != expected.data)) {
      fail(name, "row differs from model, error %s", hex(job.error).c_str());
    }

    // What the code must guarantee for each kind of upset
    bool payload_error = (job.error & payload_mask()).any();
    bool recovered = !uncorrectable && out_data == job.data && out_row == (job.codeword & payload_mask());
    switch (job.category) {
      case kClean:
        if (!recovered || corrected) fail(name, "clean row not passed through");
        break;
      case kSingle:
      case kDouble:
      case kSymbol:
      case kSymbolSingle:
        if (!recovered || corrected != payload_error) fail(name, "not corrected, error %s", hex(job.error).c_str());
        break;
      case kTwoSymbol:
        if (!uncorrectable) fail(name, "two-symbol error not flagged, error %s", hex(job.error).c_str());
        break;
      case kCluster3:
      case kBlock3:
        if (!uncorrectable && out_data != job.data) {
          ++tally.silent;
          std::printf("MISS %s error %s\n", name, hex(job.error).c_str());
        }
        break;
      default:
        break;
    }

    bool cluster = job.category == kCluster3 || job.category == kBlock3;
    if (!cluster || dec_dumped_ < 10000) {
      dec_dumped_ += cluster;
      std::fprintf(dec_file_, "%s %s %s %s %s %d %d\n", name, hex(job.codeword).c_str(), hex(job.error).c_str(),
                   hex(out_row).c_str(), hex(out_data).c_str(), corrected, uncorrectable);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  codec_model::Codec model_;
  std::mt19937_64 rng_;
  std::deque<Job> in_flight_;
  std::map<int, Tally> tally_;
  uint64_t edge_ = 0;
  uint64_t failures_ = 0;
  uint64_t encodes_ = 0;
  uint64_t encode_failures_ = 0;
  uint64_t updates_ = 0;
  uint64_t update_failures_ = 0;
  int enc_dumped_ = 0;
  int upd_dumped_ = 0;
  int dec_dumped_ = 0;
  FILE* enc_file_;
  FILE* dec_file_;
  FILE* upd_file_;
};

Row symbol_error(int slot, uint8_t value) {
  Row error;
  for (int bit = 0; bit < 8; ++bit) error[9 * slot + bit] = (value >> bit) & 1;
  return error;
}

Row single_bit_error(int slot) {
  Row error;
  error[9 * slot + 8] = true;
  return error;
}

}  // namespace

int main(int argc, char** argv) {
  std::string out_dir = "build/codec";
  uint64_t seed = 1;
  for (int arg = 1; arg + 1 < argc; ++arg) {
    if (std::string(argv[arg]) == "--out") out_dir = argv[++arg];
    else if (std::string(argv[arg]) == "--seed") seed = std::strtoull(argv[++arg], nullptr, 0);
  }
  Bench bench(out_dir, seed);
  std::mt19937_64& rng = bench.rng();
  bench.reset();

  // Clean rows: zero, ones, walking one, random
  std::vector<Data> rows;
  rows.push_back(Data());
  rows.push_back(Data().set());
  for (int bit = 0; bit < codec_model::kDataBits; ++bit) rows.push_back(Data().set(bit));
  for (int count = 0; count < 2000; ++count) rows.push_back(bench.random_data());
  for (const Data& data : rows) bench.decode(kClean, data, bench.encode(data), Row());

  // Every single and every horizontally adjacent double, pad bits included
  for (int count = 0; count < 40; ++count) {
    Data data = count == 0 ? Data() : bench.random_data();
    Row codeword = bench.encode(data);
    for (int bit = 0; bit < 256; ++bit) bench.decode(kSingle, data, codeword, Row().set(bit));
    for (int bit = 0; bit + 1 < 256; ++bit) bench.decode(kDouble, data, codeword, Row().set(bit).set(bit + 1));
  }

  // Upsets inside one symbol, alone and with one single bit anywhere
  for (int count = 0; count < 20000; ++count) {
    Data data = bench.random_data();
    Row codeword = bench.encode(data);
    int slot = rng() % codec_model::kSlots;
    uint8_t value = 1 + rng() % 255;
    if (count % 2) {
      bench.decode(kSymbol, data, codeword, symbol_error(slot, value));
    } else {
      bench.decode(kSymbolSingle, data, codeword, symbol_error(slot, value) ^ single_bit_error(rng() % codec_model::kSlots));
    }
  }

  // Two symbols of any nonzero values, with at most one single bit
  for (int count = 0; count < 20000; ++count) {
    Data data = bench.random_data();
    Row codeword = bench.encode(data);
    int first = rng() % codec_model::kSlots;
    int second = (first + 1 + rng() % (codec_model::kSlots - 1)) % codec_model::kSlots;
    Row error = symbol_error(first, 1 + rng() % 255) ^ symbol_error(second, 1 + rng() % 255);
    if (count % 2) error ^= single_bit_error(rng() % codec_model::kSlots);
    bench.decode(kTwoSymbol, data, codeword, error);
  }

  // 3-bit clustered upsets: three adjacent cells of one row
  for (int count = 0; count < kClusterInjections; ++count) {
    Data data = bench.random_data();
    Row codeword = bench.encode(data);
    int start = rng() % 254;
    bench.decode(kCluster3, data, codeword, Row().set(start).set(start + 1).set(start + 2));
  }

  // 3-bit clustered upsets in a 3 x 3 cell block over three rows, each row decoded
  for (int count = 0; count < kClusterInjections; ++count) {
    int column = rng() % 254;
    int cells[3];
    cells[0] = rng() % 9;
    do cells[1] = rng() % 9; while (cells[1] == cells[0]);
    do cells[2] = rng() % 9; while (cells[2] == cells[0] || cells[2] == cells[1]);
    for (int row = 0; row < 3; ++row) {
      Row error;
      for (int cell : cells) {
        if (cell / 3 == row) error[column + cell % 3] = true;
      }
      if (error.none()) continue;
      Data data = bench.random_data();
      bench.decode(kBlock3, data, bench.encode(data), error);
    }
  }

  // Random rows and random multi-bit errors against the model only
  for (int count = 0; count < 20000; ++count) {
    Data data = bench.random_data();
    Row codeword = bench.encode(data);
    Row error;
    int flips = 1 + rng() % 6;
    for (int flip = 0; flip < flips; ++flip) error.flip(rng() % 256);
    bench.decode(kRandom, data, codeword, error);
  }
  bench.drain();
  bench.reset_in_traffic();

  // Narrow writes against a full encode of the merged data
  const uint32_t kAllLanes = (1u << codec_model::kSlots) - 1;
  for (int lane = 0; lane < codec_model::kSlots; ++lane) {
    bench.update_check(bench.random_data(), bench.random_data(), 1u << lane);
  }
  bench.update_check(bench.random_data(), bench.random_data(), 0);
  bench.update_check(bench.random_data(), bench.random_data(), kAllLanes);
  for (int count = 0; count < 20000; ++count) {
    bench.update_check(bench.random_data(), bench.random_data(), static_cast<uint32_t>(rng()) & kAllLanes);
  }

  // Summary
  std::printf("%-14s %9s %9s %9s %9s %7s\n", "category", "rows", "clean", "corrected", "ue", "silent");
  for (auto& entry : bench.tally()) {
    const Tally& tally = entry.second;
    std::printf("%-14s %9llu %9llu %9llu %9llu %7llu\n", kCategoryName[entry.first],
                static_cast<unsigned long long>(tally.rows), static_cast<unsigned long long>(tally.clean),
                static_cast<unsigned long long>(tally.corrected), static_cast<unsigned long long>(tally.uncorrectable),
                static_cast<unsigned long long>(tally.silent));
  }
  for (Category category : {kCluster3, kBlock3}) {
    const Tally& tally = bench.tally()[category];
    double rate = tally.rows ? 100.0 * tally.silent / tally.rows : 100.0;
    std::printf("%s silent rate %.4f%% (%llu of %llu), limit 0.1%%\n", kCategoryName[category], rate,
                static_cast<unsigned long long>(tally.silent), static_cast<unsigned long long>(tally.rows));
    if (tally.rows == 0 || rate >= 0.1) {
      std::printf("FAIL %s silent rate over the limit\n", kCategoryName[category]);
      return 1;
    }
  }
  std::printf("encodes %llu (%llu failed), updates %llu (%llu failed)\n",
              static_cast<unsigned long long>(bench.encodes()), static_cast<unsigned long long>(bench.encode_failures()),
              static_cast<unsigned long long>(bench.updates()), static_cast<unsigned long long>(bench.update_failures()));
  if (bench.failures() != 0) {
    std::printf("FAIL codec: %llu failures\n", static_cast<unsigned long long>(bench.failures()));
    return 1;
  }
  std::printf("PASS codec\n");
  return 0;
}
