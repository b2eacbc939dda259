// Reference model of the table row code
#include "codec_model.h"

namespace codec_model {

namespace {

uint8_t symbol_of(const Row& row, int slot) {
  uint8_t value = 0;
  for (int bit = 0; bit < 8; ++bit) value |= static_cast<uint8_t>(row[9 * slot + bit]) << bit;
  return value;
}

void set_symbol(Row& row, int slot, uint8_t value) {
  for (int bit = 0; bit < 8; ++bit) row[9 * slot + bit] = (value >> bit) & 1;
}

bool is_power_of_two(int value) { return value > 0 && (value & (value - 1)) == 0; }

}  // namespace

Codec::Codec() {
  // Field tables from the primitive polynomial 0x11D
  int value = 1;
  for (int power = 0; power < 255; ++power) {
    exp_[power] = static_cast<uint8_t>(value);
    exp_[power + 255] = static_cast<uint8_t>(value);
    log_[value] = power;
    value <<= 1;
    if (value & 0x100) value ^= 0x11d;
  }
  log_[0] = -1;

  // Generator, highest degree first: (x + 1)(x + a)(x + a^2)
  generator_ = {1, 0, 0, 0};
  for (int root = 0; root < kCheckSymbols; ++root) {
    std::array<uint8_t, kCheckSymbols + 1> next{};
    for (int term = 0; term <= root; ++term) {
      next[term] ^= generator_[term];
      next[term + 1] ^= mul(generator_[term], exp_[root]);
    }
    generator_ = next;
  }

  // Hamming data positions
  int data_bit = 0;
  for (int position = 3; position < kSlots; ++position) {
    if (!is_power_of_two(position)) ham_position_[data_bit++] = position;
  }
}

uint8_t Codec::mul(uint8_t left, uint8_t right) const {
  if (left == 0 || right == 0) return 0;
  return exp_[log_[left] + log_[right]];
}

Row Codec::encode(const Data& data) const {
  Row row;
  std::array<uint8_t, kDataSymbols> message{};
  for (int slot = 0; slot < kDataSymbols; ++slot) {
    for (int bit = 0; bit < 8; ++bit) message[slot] |= static_cast<uint8_t>(data[8 * slot + bit]) << bit;
    set_symbol(row, slot, message[slot]);
  }

  // Long division of message * x^3 by the generator
  std::array<uint8_t, kCheckSymbols> remainder{};
  for (uint8_t symbol : message) {
    uint8_t feedback = symbol ^ remainder[0];
    for (int term = 0; term < kCheckSymbols - 1; ++term) {
      remainder[term] = remainder[term + 1] ^ mul(feedback, generator_[term + 1]);
    }
    remainder[kCheckSymbols - 1] = mul(feedback, generator_[kCheckSymbols]);
  }
  for (int check = 0; check < kCheckSymbols; ++check) set_symbol(row, kDataSymbols + check, remainder[check]);

  // Hamming bits
  std::array<int, kSlots> single{};
  for (int bit = 0; bit < kHamDataBits; ++bit) single[ham_position_[bit]] = data[8 * kDataSymbols + bit];
  for (int parity = 0; (1 << parity) < kSlots; ++parity) {
    int sum = 0;
    for (int position = 1; position < kSlots; ++position) {
      if ((position >> parity & 1) && position != (1 << parity)) sum ^= single[position];
    }
    single[1 << parity] = sum;
  }
  int overall = 0;
  for (int position = 1; position < kSlots; ++position) overall ^= single[position];
  single[0] = overall;
  for (int slot = 0; slot < kSlots; ++slot) row[9 * slot + 8] = single[slot];
  return row;
}

Data Codec::extract(const Row& row) const {
  Data data;
  for (int slot = 0; slot < kDataSymbols; ++slot) {
    for (int bit = 0; bit < 8; ++bit) data[8 * slot + bit] = row[9 * slot + bit];
  }
  for (int bit = 0; bit < kHamDataBits; ++bit) data[8 * kDataSymbols + bit] = row[9 * ham_position_[bit] + 8];
  return data;
}

Decoded Codec::decode(const Row& raw) const {
  Decoded result;
  Row row;
  for (int bit = 0; bit < 9 * kSlots; ++bit) row[bit] = raw[bit];

  // Reed-Solomon syndromes and the log rule
  std::array<uint8_t, kCheckSymbols> syndrome{};
  for (int root = 0; root < kCheckSymbols; ++root) {
    for (int slot = 0; slot < kSlots; ++slot) {
      syndrome[root] ^= mul(symbol_of(row, slot), exp_[(root * (kSlots - 1 - slot)) % 255]);
    }
  }
  bool rs_corrected = false;
  bool rs_uncorrectable = false;
  if (syndrome[0] | syndrome[1] | syndrome[2]) {
    bool all_nonzero = syndrome[0] && syndrome[1] && syndrome[2];
    if (all_nonzero && mul(syndrome[1], syndrome[1]) == mul(syndrome[0], syndrome[2])) {
      int locator = ((log_[syndrome[1]] - log_[syndrome[0]]) % 255 + 255) % 255;
      if (locator <= kSlots - 1) {
        int slot = kSlots - 1 - locator;
        set_symbol(row, slot, symbol_of(row, slot) ^ syndrome[0]);
        rs_corrected = true;
      } else {
        rs_uncorrectable = true;
      }
    } else {
      rs_uncorrectable = true;
    }
  }

  // Hamming syndrome
  int ham_syndrome = 0;
  int overall = 0;
  for (int position = 0; position < kSlots; ++position) {
    if (row[9 * position + 8]) {
      overall ^= 1;
      if (position > 0) ham_syndrome ^= position;
    }
  }
  bool ham_corrected = false;
  bool ham_uncorrectable = false;
  if (overall) {
    if (ham_syndrome < kSlots) {
      row.flip(9 * ham_syndrome + 8);
      ham_corrected = true;
    } else {
      ham_uncorrectable = true;
    }
  } else if (ham_syndrome != 0) {
    ham_uncorrectable = true;
  }

  result.uncorrectable = rs_uncorrectable || ham_uncorrectable;
  result.corrected = (rs_corrected || ham_corrected) && !result.uncorrectable;
  result.row = row;
  result.data = extract(row);
  return result;
}

}  // namespace codec_model
