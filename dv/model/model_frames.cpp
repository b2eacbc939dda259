// Sorting, output frames and frame differences

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "dct_model.h"
#include "model_codec.h"

namespace dct {

namespace {

using Payload = std::array<uint64_t, 6>;

void put(Payload& payload, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint64_t mask = uint64_t{1} << (bit & 63);
    if ((value >> i) & 1u) {
      payload[bit >> 6] |= mask;
    } else {
      payload[bit >> 6] &= ~mask;
    }
  }
}

uint64_t take(const std::array<uint64_t, kFrameWords>& words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= ((words[1 + (bit >> 6)] >> (bit & 63)) & 1u) << i;
  }
  return value;
}

// Stable order: valid first, higher ET first, lower slot first
template <typename Entry>
std::vector<int> rank(const std::vector<Entry>& slots) {
  std::vector<int> order(slots.size());
  for (size_t i = 0; i < slots.size(); ++i) order[i] = static_cast<int>(i);
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) {
    if (slots[a].valid != slots[b].valid) return slots[a].valid;
    if (!slots[a].valid) return false;
    return slots[a].et > slots[b].et;
  });
  return order;
}

void finish_lane(std::array<uint64_t, kFrameWords>& lane, uint64_t header, const Payload& payload, uint64_t taus) {
  lane[0] = header;
  for (int k = 0; k < 6; ++k) lane[1 + k] = payload[k];
  lane[7] = taus;
  lane[8] = codec::crc16_words(lane.data(), 8);
}

}  // namespace

bool ExpectedFrame::matches(const FrameWords& seen) const {
  return std::any_of(options.begin(), options.end(), [&](const FrameWords& option) { return option == seen; });
}

std::array<uint64_t, 2> DctModel::tau_words(const std::vector<Tau>& slots) {
  std::array<uint64_t, 2> words{};
  std::vector<int> order = rank(slots);
  for (int i = 0; i < 4 && i < static_cast<int>(order.size()); ++i) {
    words[i / 2] |= uint64_t{tau_record(slots[order[i]])} << (24 * (i % 2));
  }
  return words;
}

FrameWords DctModel::build_frame(const Crossing& crossing, int bank) const {
  const Params& params = params_[bank];
  bool mem_ue = false;
  std::vector<Tower> towers = calibrate(crossing, bank, mem_ue);
  std::vector<EgCandidate> candidates = find_egamma(towers, params);
  std::vector<Jet> jets = find_jets(towers, params, bank, mem_ue);
  Sums sums = sum_energy(towers, jets, params);
  std::vector<TauWindow> windows;
  std::array<uint64_t, 2> taus = tau_words(find_taus(towers, params, keep_tau_windows_ ? &windows : nullptr));
  if (keep_tau_windows_) tau_windows_[{crossing.a_cycle + 72, bank}] = windows;

  uint64_t header = uint64_t{0xBC} << 56;
  header |= static_cast<uint64_t>(crossing.bcn == 0) << 55;
  header |= static_cast<uint64_t>(crossing.bcn & 0xFFF) << 40;
  header |= static_cast<uint64_t>(params.epoch & 0xFF) << 32;
  header |= static_cast<uint64_t>(crossing.orbit & 0xFFFFFF) << 8;
  header |= static_cast<uint64_t>(tau_en_) << 6;
  header |= static_cast<uint64_t>(egm_en_) << 5;
  header |= static_cast<uint64_t>(bank) << 4;
  header |= static_cast<uint64_t>(crossing.lane_bad != 0) << 3;
  header |= static_cast<uint64_t>(crossing.playback) << 2;
  header |= static_cast<uint64_t>(mem_ue) << 1;
  header |= static_cast<uint64_t>(bank_.configured[bank]);

  FrameWords frame;

  // lane 0: jets and sums
  Payload payload{};
  std::vector<int> order = rank(jets);
  for (int i = 0; i < 12 && i < static_cast<int>(order.size()); ++i) {
    const Jet& jet = jets[order[i]];
    if (!jet.valid) break;
    put(payload, 24 * i, 16, jet.et);
    put(payload, 24 * i + 16, 4, jet.eta);
    put(payload, 24 * i + 20, 4, jet.phi);
  }
  put(payload, 288, 20, sums.et);
  put(payload, 308, 20, sums.ht);
  put(payload, 328, 20, sums.met);
  put(payload, 348, 8, sums.met_phi);
  put(payload, 356, 20, sums.mht);
  put(payload, 376, 8, sums.mht_phi);
  finish_lane(frame.lane0, header, payload, taus[0]);

  // lane 1: lane-bad map and e/gamma
  payload = Payload{};
  put(payload, 0, 36, crossing.lane_bad);
  order = rank(candidates);
  for (int i = 0; i < 12 && i < static_cast<int>(order.size()); ++i) {
    const EgCandidate& candidate = candidates[order[i]];
    if (!candidate.valid) break;
    int base = 36 + 24 * i;
    put(payload, base, 14, candidate.et);
    put(payload, base + 14, 4, candidate.eta);
    put(payload, base + 18, 4, candidate.phi);
    put(payload, base + 22, 1, candidate.iso);
    put(payload, base + 23, 1, candidate.fg);
  }
  finish_lane(frame.lane1, header, payload, taus[1]);
  return frame;
}

std::string DctModel::describe_diff(const ExpectedFrame& expected, const FrameWords& seen) {
  std::ostringstream text;
  if (expected.options.empty()) return "no expectation";
  const FrameWords& want = expected.options.front();
  char line[160];
  std::snprintf(line, sizeof line, "frame at cycle %llu (BCN %u orbit %u", static_cast<unsigned long long>(expected.cycle),
                expected.bcn, expected.orbit);
  text << line;
  if (expected.options.size() > 1) text << ", " << expected.options.size() << " accepted outcomes, diff against the first";
  text << ")\n";

  struct Field {
    const char* name;
    int lane;
    int word;  // -1 for the payload in words 1 to 6
    int lsb;
    int width;
  };
  std::vector<Field> fields = {
      {"header marker", 2, 0, 56, 8},  {"header BC0", 2, 0, 55, 1},   {"header BCN", 2, 0, 40, 12},
      {"header EPOCH", 2, 0, 32, 8},   {"header orbit", 2, 0, 8, 24}, {"header bit 7", 2, 0, 7, 1},
      {"header TAU", 2, 0, 6, 1},      {"header EGM", 2, 0, 5, 1},    {"header BANK", 2, 0, 4, 1},
      {"header LANE_BAD", 2, 0, 3, 1}, {"header PLAYBACK", 2, 0, 2, 1}, {"header MEM_UE", 2, 0, 1, 1},
      {"header CONFIGURED", 2, 0, 0, 1},
      {"lane 0 ET", 0, -1, 288, 20},   {"lane 0 HT", 0, -1, 308, 20}, {"lane 0 MET", 0, -1, 328, 20},
      {"lane 0 MET phi", 0, -1, 348, 8}, {"lane 0 MHT", 0, -1, 356, 20}, {"lane 0 MHT phi", 0, -1, 376, 8},
      {"lane 1 lane-bad map", 1, -1, 0, 36}, {"lane 1 spare", 1, -1, 324, 60},
  };
  std::vector<std::string> names;
  for (int i = 0; i < 12; ++i) {
    names.push_back("jet " + std::to_string(i) + " ET");
    names.push_back("jet " + std::to_string(i) + " eta");
    names.push_back("jet " + std::to_string(i) + " phi");
    names.push_back("e/gamma " + std::to_string(i) + " ET");
    names.push_back("e/gamma " + std::to_string(i) + " eta");
    names.push_back("e/gamma " + std::to_string(i) + " phi");
    names.push_back("e/gamma " + std::to_string(i) + " iso");
    names.push_back("e/gamma " + std::to_string(i) + " fg");
  }
  for (int i = 0; i < 4; ++i) {
    names.push_back("tau " + std::to_string(i) + " ET");
    names.push_back("tau " + std::to_string(i) + " eta");
    names.push_back("tau " + std::to_string(i) + " phi");
    names.push_back("tau " + std::to_string(i) + " iso");
    names.push_back("tau " + std::to_string(i) + " side");
  }
  for (int i = 0; i < 12; ++i) {
    const std::string* base = &names[8 * i];
    fields.push_back({base[0].c_str(), 0, -1, 24 * i, 16});
    fields.push_back({base[1].c_str(), 0, -1, 24 * i + 16, 4});
    fields.push_back({base[2].c_str(), 0, -1, 24 * i + 20, 4});
    int lsb = 36 + 24 * i;
    fields.push_back({base[3].c_str(), 1, -1, lsb, 14});
    fields.push_back({base[4].c_str(), 1, -1, lsb + 14, 4});
    fields.push_back({base[5].c_str(), 1, -1, lsb + 18, 4});
    fields.push_back({base[6].c_str(), 1, -1, lsb + 22, 1});
    fields.push_back({base[7].c_str(), 1, -1, lsb + 23, 1});
  }
  for (int i = 0; i < 4; ++i) {
    const std::string* base = &names[8 * 12 + 5 * i];
    int lsb = 24 * (i % 2);
    int lane = i / 2;
    fields.push_back({base[0].c_str(), lane, 7, lsb, 14});
    fields.push_back({base[1].c_str(), lane, 7, lsb + 14, 4});
    fields.push_back({base[2].c_str(), lane, 7, lsb + 18, 4});
    fields.push_back({base[3].c_str(), lane, 7, lsb + 22, 1});
    fields.push_back({base[4].c_str(), lane, 7, lsb + 23, 1});
  }
  fields.push_back({"word 7 spare", 2, 7, 48, 16});

  auto report = [&](const char* name, int lane, uint64_t expected_value, uint64_t seen_value) {
    if (expected_value == seen_value) return;
    std::snprintf(line, sizeof line, "  lane %d %s: expected 0x%llx seen 0x%llx\n", lane, name,
                  static_cast<unsigned long long>(expected_value), static_cast<unsigned long long>(seen_value));
    text << line;
  };

  for (int lane = 0; lane < 2; ++lane) {
    const auto& a = lane ? want.lane1 : want.lane0;
    const auto& b = lane ? seen.lane1 : seen.lane0;
    for (const Field& field : fields) {
      if (field.lane != 2 && field.lane != lane) continue;
      if (field.word >= 0) {
        uint64_t mask = (uint64_t{1} << field.width) - 1;
        report(field.name, lane, (a[field.word] >> field.lsb) & mask, (b[field.word] >> field.lsb) & mask);
      } else {
        report(field.name, lane, take(a, field.lsb, field.width), take(b, field.lsb, field.width));
      }
    }
    report("CRC word 8", lane, a[8], b[8]);
  }
  return text.str();
}

}  // namespace dct
