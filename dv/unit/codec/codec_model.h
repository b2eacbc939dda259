// Reference model of the table row code, written from the code definition
#pragma once

#include <array>
#include <bitset>
#include <cstdint>

namespace codec_model {

constexpr int kSlots = 28;
constexpr int kDataSymbols = 25;
constexpr int kCheckSymbols = 3;
constexpr int kRowBits = 256;
constexpr int kHamDataBits = 22;
constexpr int kDataBits = 8 * kDataSymbols + kHamDataBits;

using Row = std::bitset<kRowBits>;
using Data = std::bitset<kDataBits>;

struct Decoded {
  bool corrected = false;
  bool uncorrectable = false;
  Row row;
  Data data;
};

class Codec {
 public:
  Codec();
  Row encode(const Data& data) const;
  Decoded decode(const Row& raw) const;
  Data extract(const Row& row) const;
  uint8_t mul(uint8_t left, uint8_t right) const;

 private:
  std::array<uint8_t, 512> exp_{};
  std::array<int, 256> log_{};
  std::array<uint8_t, kCheckSymbols + 1> generator_{};
  std::array<int, kHamDataBits> ham_position_{};
};

}  // namespace codec_model
