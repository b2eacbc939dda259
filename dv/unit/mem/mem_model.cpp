// Row code and CRC reference for the table memory testbench
#include "mem_model.h"

namespace mem_model {

RowCode::RowCode() {
  // GF(2^8), primitive polynomial 0x11D, alpha = 2
  int value = 1;
  for (int power = 0; power < 255; power++) {
    exp_[power] = static_cast<uint8_t>(value);
    log_[value] = power;
    value <<= 1;
    if (value & 0x100) value ^= 0x11d;
  }
  for (int power = 255; power < 512; power++) exp_[power] = exp_[power - 255];

  // Generator (x + alpha^0)(x + alpha^1)(x + alpha^2), highest degree first,
  // built the way reedsolo builds it
  std::vector<uint8_t> poly = {1};
  for (int root = 0; root < kCheckSymbols; root++) {
    std::vector<uint8_t> next(poly.size() + 1, 0);
    for (std::size_t i = 0; i < poly.size(); i++) {
      next[i] ^= poly[i];
      next[i + 1] ^= mul(poly[i], exp_[root]);
    }
    poly = next;
  }
  for (int i = 0; i <= kCheckSymbols; i++) generator_[i] = poly[i];

  // Hamming data positions: 1..27 without the powers of two
  int data_bit = 0;
  for (int position = 1; position < kSlots; position++) {
    if ((position & (position - 1)) != 0) ham_position_[data_bit++] = position;
  }
}

uint8_t RowCode::mul(uint8_t left, uint8_t right) const {
  if (left == 0 || right == 0) return 0;
  return exp_[log_[left] + log_[right]];
}

Bits RowCode::encode(const Bits& data) const {
  // Reed-Solomon, systematic, slot k is the coefficient of x^(27-k)
  std::array<uint8_t, kSlots> codeword{};
  for (int k = 0; k < kDataSymbols; k++) {
    uint8_t symbol = 0;
    for (int b = 0; b < 8; b++) symbol |= get_bit(data, 8 * k + b) << b;
    codeword[k] = symbol;
  }
  std::array<uint8_t, kSlots> work = codeword;
  for (int i = 0; i < kDataSymbols; i++) {
    uint8_t coefficient = work[i];
    if (coefficient == 0) continue;
    for (int j = 1; j <= kCheckSymbols; j++) work[i + j] ^= mul(generator_[j], coefficient);
  }
  for (int i = kDataSymbols; i < kSlots; i++) codeword[i] = work[i];

  // Extended Hamming over the single bits
  std::array<int, kSlots> singles{};
  for (int j = 0; j < 22; j++) singles[ham_position_[j]] = get_bit(data, 200 + j);
  for (int p = 0; p < 5; p++) {
    int parity = 0;
    for (int position = 1; position < kSlots; position++) {
      if ((position >> p) & 1 && position != (1 << p)) parity ^= singles[position];
    }
    singles[1 << p] = parity;
  }
  int overall = 0;
  for (int position = 1; position < kSlots; position++) overall ^= singles[position];
  singles[0] = overall;

  Bits row{};
  for (int k = 0; k < kSlots; k++) {
    for (int b = 0; b < 8; b++) set_bit(row, 9 * k + b, (codeword[k] >> b) & 1);
    set_bit(row, 9 * k + 8, singles[k]);
  }
  return row;
}

RowCode::Damage RowCode::damage(const Bits& raw, const Bits& clean) {
  Damage result;
  for (int k = 0; k < kSlots; k++) {
    bool symbol_differs = false;
    for (int b = 0; b < 8; b++) {
      if (get_bit(raw, 9 * k + b) != get_bit(clean, 9 * k + b)) symbol_differs = true;
    }
    if (symbol_differs) result.symbols++;
    if (get_bit(raw, 9 * k + 8) != get_bit(clean, 9 * k + 8)) result.singles++;
  }
  return result;
}

uint32_t crc32_update(uint32_t crc, uint32_t word) {
  static std::array<uint32_t, 256> table = [] {
    std::array<uint32_t, 256> entries{};
    for (uint32_t n = 0; n < 256; n++) {
      uint32_t c = n;
      for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
      entries[n] = c;
    }
    return entries;
  }();
  for (int byte = 0; byte < 4; byte++) {
    uint8_t value = (word >> (8 * byte)) & 0xff;
    crc = table[(crc ^ value) & 0xff] ^ (crc >> 8);
  }
  return crc;
}

}  // namespace mem_model
