// Reference model of the table row code and the table contents, written from the specification
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace mem_model {

constexpr int kSlots = 28;
constexpr int kDataSymbols = 25;
constexpr int kCheckSymbols = 3;
constexpr int kRowBits = 256;
constexpr int kDataBits = 222;
constexpr int kRowWords = kRowBits / 32;
constexpr int kApbWords = 7;

// 256-bit row or 222-bit data, 32 bits a word, word 0 holding bits 31:0
using Bits = std::array<uint32_t, kRowWords>;

inline int get_bit(const Bits& bits, int index) { return (bits[index / 32] >> (index % 32)) & 1; }
inline void set_bit(Bits& bits, int index, int value) {
  if (value)
    bits[index / 32] |= 1u << (index % 32);
  else
    bits[index / 32] &= ~(1u << (index % 32));
}

class RowCode {
 public:
  RowCode();
  Bits encode(const Bits& data) const;

  // Error pattern of a raw row against the clean codeword: symbols and
  // single bits that differ. Pad bits 255:252 are ignored.
  struct Damage {
    int symbols = 0;
    int singles = 0;
    bool clean() const { return symbols == 0 && singles == 0; }
    bool uncorrectable() const { return symbols >= 2 || singles >= 2; }
  };
  static Damage damage(const Bits& raw, const Bits& clean);

 private:
  uint8_t mul(uint8_t left, uint8_t right) const;
  std::array<uint8_t, 512> exp_{};
  std::array<int, 256> log_{};
  std::array<uint8_t, kCheckSymbols + 1> generator_{};
  std::array<int, 22> ham_position_{};
};

// CRC-32/ISO-HDLC register, no final XOR
uint32_t crc32_update(uint32_t crc, uint32_t word);

}  // namespace mem_model
