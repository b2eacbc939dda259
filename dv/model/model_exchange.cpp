// Halo exchange: output geometry, forwarding, the exchange setting and the core-lane delay

#include "dct_model.h"

namespace dct {

namespace {

int patch_lane(int core, int row, int column) { return row * ((core + 8) / 4) + column; }

}  // namespace

int hx_output_dir(int core, int output) {
  int side = core / 4;
  return output < 4 * side ? output / side : 4 + output - 4 * side;
}

int hx_source_lane(int core, int output) {
  int side = core / 4;
  int last = (core + 8) / 4 - 2;
  int position = output % side;
  switch (hx_output_dir(core, output)) {
    case kEtaPlus:
      return patch_lane(core, 1 + position, last);
    case kEtaMinus:
      return patch_lane(core, 1 + position, 1);
    case kPhiPlus:
      return patch_lane(core, last, 1 + position);
    case kPhiMinus:
      return patch_lane(core, 1, 1 + position);
    case kEtaPlusPhiPlus:
      return patch_lane(core, last, last);
    case kEtaMinusPhiPlus:
      return patch_lane(core, last, 1);
    case kEtaPlusPhiMinus:
      return patch_lane(core, 1, last);
    default:
      return patch_lane(core, 1, 1);
  }
}

int hx_lane_dir(int core, int lane) {
  int patches = (core + 8) / 4;
  int row = lane / patches;
  int column = lane % patches;
  int eta = column == 0 ? -1 : column == patches - 1 ? 1 : 0;
  int phi = row == 0 ? -1 : row == patches - 1 ? 1 : 0;
  if (phi == 0) return eta == 0 ? kNoDirection : eta > 0 ? kEtaPlus : kEtaMinus;
  if (eta == 0) return phi > 0 ? kPhiPlus : kPhiMinus;
  if (phi > 0) return eta > 0 ? kEtaPlusPhiPlus : kEtaMinusPhiPlus;
  return eta > 0 ? kEtaPlusPhiMinus : kEtaMinusPhiMinus;
}

int hx_source_id(int core, int lane) {
  int patches = (core + 8) / 4;
  int shift = core / 4;
  int row = lane / patches;
  int column = lane % patches;
  if (column == 0) column += shift;
  else if (column == patches - 1) column -= shift;
  if (row == 0) row += shift;
  else if (row == patches - 1) row -= shift;
  return patch_lane(core, row, column);
}

uint32_t DctModel::expected_lane_id(int lane) const {
  int direction = hx_lane_dir(core_, lane);
  if (direction != kNoDirection && ((hx_rx_en_ >> direction) & 1u)) return static_cast<uint32_t>(hx_source_id(core_, lane));
  return static_cast<uint32_t>(lane);
}

// Output j in cycle t carries the port word of its source lane of t - 2 while
// TX_EN of t - 1 has its direction set. The model holds the register of t - 1
// in its step of t. Port words of cycle 2 after the release come out first.
void DctModel::hx_forward() {
  hx_outputs_ = HxOutputs{};
  if (!released_ || now_ < release_cycle_ + 2 + kHxDelay) return;
  if (port_history_.size() <= static_cast<size_t>(kHxDelay)) return;
  const LaneInputs& source = port_history_[kHxDelay];
  for (int j = 0; j < hx_lanes(core_); ++j) {
    if (!((hx_tx_en_ >> hx_output_dir(core_, j)) & 1u)) continue;
    int lane = hx_source_lane(core_, j);
    if ((source.valid >> lane) & 1u) hx_outputs_.valid |= 1u << j;
    hx_outputs_.data[j] = source.data[lane];
  }
}

// X of cycle t is HX_CTRL of t - 1 while the block is unlocked and no
// collection is open, and is held from H through the decision in H + 11
void DctModel::follow_setting() {
  if (locked_ || collecting_ || event_pending_ || now_ <= setting_held_until_) return;
  setting_exchange_ = (hx_rx_en_ & 0xFFu) != 0;
  setting_hop_ = static_cast<int>(hx_hop_ & 0x1Fu);
}

// Deskew inputs of this cycle: in exchange mode every core lane comes K cycles
// after its port word, the halo lanes come straight from the ports
void DctModel::push_deskew() {
  LaneInputs inputs = port_history_.front();
  if (setting_exchange_) {
    size_t delay = static_cast<size_t>(kHxDelay + setting_hop_);
    LaneInputs delayed = delay < port_history_.size() ? port_history_[delay] : LaneInputs{};
    for (int l = 0; l < lanes_count_; ++l) {
      if (!core_lane(l)) continue;
      uint64_t bit = uint64_t{1} << l;
      inputs.valid = (inputs.valid & ~bit) | (delayed.valid & bit);
      inputs.data[l] = delayed.data[l];
    }
  }
  history_.push_front(inputs);
  deskew_front_ = now_;
}

const LaneInputs* DctModel::deskew_inputs(uint64_t cycle) const {
  if (history_.empty() || cycle > deskew_front_) return nullptr;
  uint64_t age = deskew_front_ - cycle;
  return age < history_.size() ? &history_[age] : nullptr;
}

}  // namespace dct
