// Row codec, CRC-16 and CRC-32 of the reference model
#pragma once

#include <cstddef>
#include <cstdint>

#include "dct_model.h"

namespace dct {
namespace codec {

enum class Status { kClean, kCorrected, kUncorrectable };

constexpr int kSlots = 28;
constexpr int kDataSymbols = 25;
constexpr int kCheckSymbols = 3;
constexpr int kHammingData = 22;

uint8_t gf_mul(uint8_t a, uint8_t b);
uint8_t gf_div(uint8_t a, uint8_t b);
uint8_t gf_pow_alpha(int power);
int gf_log(uint8_t value);

// RS generator, highest degree first: x^3 + g[1] x^2 + g[2] x + g[3]
const uint8_t* rs_generator();
void rs_encode(const uint8_t data[kDataSymbols], uint8_t check[kCheckSymbols]);

Row encode(const Row& data);
Status decode(const Row& codeword, Row& data, Row& corrected);

bool get_bit(const Row& row, int bit);
void set_bit(Row& row, int bit, bool value);
void flip_bit(Row& row, int bit);
uint32_t get_field(const Row& row, int lsb, int width);
void set_field(Row& row, int lsb, int width, uint32_t value);

uint16_t crc16(const uint8_t* bytes, size_t length, uint16_t crc = 0xFFFF);
uint16_t crc16_words(const uint64_t* words, int count);
uint32_t crc32(const uint8_t* bytes, size_t length, uint32_t crc = 0);

}  // namespace codec
}  // namespace dct
