// Spy capture, trigger, ring window and playback

#include <algorithm>

#include "../../sw/dct_regs.h"
#include "dct_model.h"

namespace dct {

namespace {

// Status bits whose cycle the specification leaves open are not compared for
// this many cycles either side of their change.
constexpr uint64_t kSlack = 2;
constexpr uint64_t kOutputStart = 80;
constexpr uint64_t kFreeze = 90;

constexpr uint32_t kConfigFields = 0x0F3Fu;
constexpr uint32_t kPlayFields = 0x33F3Fu;
constexpr uint32_t kAddrFields = 0x013F0F3Fu;

constexpr uint32_t kArmed = DCT_SPY_STATUS_ARMED;
constexpr uint32_t kTriggered = DCT_SPY_STATUS_TRIGGERED;
constexpr uint32_t kWaiting = DCT_SPY_STATUS_WAITING;
constexpr uint32_t kPlaying = DCT_SPY_STATUS_PLAYING;
constexpr uint32_t kBusy = DCT_SPY_STATUS_BUSY;
constexpr uint32_t kResult = 0x700u;

uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1u) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

ApbResult refused() {
  ApbResult result;
  result.slverr = true;
  result.rdata = 0;
  return result;
}

ApbResult value(uint32_t data, uint32_t mask = 0xFFFFFFFFu) {
  ApbResult result;
  result.rdata = data;
  result.rdata_mask = mask;
  return result;
}

ApbResult written() {
  ApbResult result;
  result.rdata_mask = 0;
  return result;
}

int addr_lane(uint32_t addr) { return static_cast<int>(addr & 0x3Fu); }
int addr_word(uint32_t addr) { return static_cast<int>((addr >> 8) & 0xFu); }
int addr_entry(uint32_t addr) { return static_cast<int>((addr >> 16) & 0x3Fu); }
int addr_ring(uint32_t addr) { return static_cast<int>((addr >> 24) & 1u); }

void fuzz(SpyState& spy, int reg, uint32_t bits, uint64_t from, uint64_t to) {
  spy.fuzz.push_back({reg, bits, from > kSlack ? from - kSlack : 0, to + kSlack});
}

int post_count(const SpyState& spy) { return static_cast<int>(spy.config & 0x3Fu); }
int play_first(const SpyState& spy) { return static_cast<int>(spy.play & 0x3Fu); }
int play_length(const SpyState& spy) { return static_cast<int>((spy.play >> 8) & 0x3Fu) + 1; }

}  // namespace

void DctModel::spy_reset() {
  present_tap_.fill(0);
  spy_.assign(1, SpyState{});
  spy_lane_events_.clear();
  spy_new_crossing_ = false;
  spy_request_ = false;
  spy_result_ready_ = false;
}

void DctModel::spy_request(uint16_t addr, bool write, uint32_t data, uint8_t strb) {
  spy_request_ = true;
  spy_request_addr_ = addr;
  spy_request_write_ = write;
  spy_request_data_ = data;
  spy_request_strb_ = strb;
  spy_result_ready_ = false;
}

bool DctModel::spy_busy(const SpyState& spy, uint64_t t) const {
  return spy.capture_busy || spy.waiting || spy.playing || spy.starting || t < spy.busy_until;
}

// Per cycle: timed changes, trigger events, the APB access of this cycle,
// then the start of a captured crossing
void DctModel::spy_cycle() {
  uint64_t t = now_;
  for (SpyState& spy : spy_) spy_tick(spy);

  // lane events
  for (auto& [cycle, enable] : spy_lane_events_) {
    if (cycle != t) continue;
    for (SpyState& spy : spy_) {
      if (spy.config & enable) spy_trigger(spy, t);
    }
  }
  spy_lane_events_.erase(std::remove_if(spy_lane_events_.begin(), spy_lane_events_.end(),
                                        [&](const std::pair<uint64_t, uint32_t>& event) { return event.first <= t; }),
                         spy_lane_events_.end());

  // playback decision for the next crossing, in its cycle R - 2
  if (locked_ && lock_r_ + 9 * next_crossing_ == t + 2) {
    for (SpyState& spy : spy_) spy_decide(spy);
  }

  // APB access in its cycle A + 1
  if (spy_request_) {
    spy_request_ = false;
    std::vector<ApbResult> results;
    for (SpyState& spy : spy_)
      results.push_back(spy_access(spy, spy_request_addr_, spy_request_write_, spy_request_data_, spy_request_strb_, t));
    ApbResult merged = results.front();
    for (const ApbResult& other : results) {
      if (other.slverr != merged.slverr) merged.slverr_known = false;
      merged.rdata_mask &= other.rdata_mask & ~(other.rdata ^ merged.rdata);
    }
    spy_result_ = merged;
    spy_result_ready_ = true;
  }

  if (spy_new_crossing_) {
    spy_new_crossing_ = false;
    for (SpyState& spy : spy_) spy_capture_start(spy, spy_new_r_, spy_new_bcn_);
  }
}

void DctModel::spy_tick(SpyState& spy) {
  uint64_t t = now_;
  if (spy.current.active && t == spy.current.r + kSpyWords) spy_finalize(spy, kSpyWords);
  if (spy.freeze_pending && t >= spy.freeze_at) {
    spy.freeze_pending = false;
    spy.frozen = true;
    mon_spy_event(kMonSpyFrozenBit, spy.freeze_at);
    spy.capture_busy = false;
  }
  if (spy.starting && t >= spy.start_at) {
    spy.starting = false;
    spy.waiting = false;
    spy.playing = true;
    spy.pass_index = 0;
  }
  if (spy.end_pending && t >= spy.end_at) {
    spy.end_pending = false;
    spy.waiting = false;
    spy.playing = false;
    spy.result = spy.end_result;
    mon_spy_event(spy.end_result <= DCT_PLAY_RESULT_STOPPED ? kMonPlaybackDoneBit : kMonPlaybackErrorBit, spy.end_at);
  }

  // output words of a captured or played crossing, R + 80 to R + 88
  for (auto it = spy.output_writes.begin(); it != spy.output_writes.end();) {
    if (t < it->r + kOutputStart + 8) {
      ++it;
      continue;
    }
    const ExpectedFrame* frame = nullptr;
    for (const ExpectedFrame& candidate : frames_) {
      if (candidate.cycle == it->r + kOutputStart) frame = &candidate;
    }
    for (int k = 0; k < kSpyWords; ++k) {
      for (int o = 0; o < 2; ++o) {
        int index = SpyRing::out_index(it->entry, k, o);
        uint64_t word = 0, mask = ~uint64_t{0};
        if (frame && !frame->options.empty()) {
          word = o ? frame->options.front().lane1[k] : frame->options.front().lane0[k];
          for (const FrameWords& option : frame->options) mask &= ~(word ^ (o ? option.lane1[k] : option.lane0[k]));
        }
        spy.ring.out_data[index] = word;
        spy.ring.out_mask[index] = mask;
      }
    }
    it = spy.output_writes.erase(it);
  }

  // forget old fuzz
  spy.fuzz.erase(std::remove_if(spy.fuzz.begin(), spy.fuzz.end(), [&](const SpyFuzz& entry) { return entry.to < t; }),
                 spy.fuzz.end());
}

// The trigger crossing is the captured crossing at the alignment point in the
// event cycle, or else the next captured one
void DctModel::spy_trigger(SpyState& spy, uint64_t cycle) {
  if (!spy.armed || spy.triggered || spy.trigger_pending) return;
  if (spy.current.active && spy.current.r <= cycle && cycle <= spy.current.r + 8) {
    spy.triggered = true;
    spy.trigger_entry = spy.current.entry;
    spy.after_trigger = 0;
    if (post_count(spy) == 0) spy.current.last = true;
    spy.trigger_shown = cycle + 2;
    mon_spy_event(kMonSpyTriggeredBit, spy.trigger_shown);
  } else {
    spy.trigger_pending = true;
  }
}

void DctModel::spy_capture_start(SpyState& spy, uint64_t r_cycle, uint32_t bcn) {
  if (!spy.armed || spy.stopping) return;
  SpyCrossing& crossing = spy.current;
  crossing = SpyCrossing{};
  crossing.active = true;
  crossing.entry = spy.next;
  crossing.r = r_cycle;
  crossing.next_before = spy.next;
  crossing.filled_before = spy.filled;
  for (int l = 0; l < kSpyLanes; ++l) crossing.taps[l] = present_tap_[l];
  spy.next = (spy.next + 1) % kSpyEntries;
  spy.filled = std::min(kSpyEntries, spy.filled + 1);
  spy.ring.tags[crossing.entry] = bcn;
  spy.log.emplace_back(r_cycle, crossing.entry);
  if (spy.log.size() > 2 * kSpyEntries) spy.log.erase(spy.log.begin());

  if (spy.trigger_pending) {
    spy.trigger_pending = false;
    spy.triggered = true;
    spy.trigger_entry = crossing.entry;
    spy.after_trigger = 0;
    if (post_count(spy) == 0) crossing.last = true;
    spy.trigger_shown = r_cycle + 2;
    mon_spy_event(kMonSpyTriggeredBit, spy.trigger_shown);
  } else if (spy.triggered) {
    if (++spy.after_trigger == post_count(spy)) crossing.last = true;
  }
}

// Write the first words of the crossing being captured into its entry
void DctModel::spy_finalize(SpyState& spy, int words) {
  SpyCrossing& crossing = spy.current;
  for (int k = 0; k < words; ++k) {
    for (int l = 0; l < lanes_count_; ++l) {
      bool valid = false;
      uint64_t word = lane_word(l, crossing.r + k - crossing.taps[l], valid);
      int index = SpyRing::in_index(crossing.entry, k, l);
      spy.ring.in_data[index] = word;
      spy.ring.in_valid[index] = valid;
      spy.ring.in_known[index] = 1;
    }
  }
  crossing.active = false;
  spy.have_last = true;
  spy.last_r = crossing.r;
  spy.output_writes.push_back({crossing.entry, crossing.r});
  if (crossing.last) spy_end_capture(spy, crossing.r + kFreeze, crossing.r + 10);
}

void DctModel::spy_end_capture(SpyState& spy, uint64_t freeze_at, uint64_t armed_clear) {
  spy.armed = false;
  spy.stopping = false;
  spy.trigger_pending = false;
  spy.capture_end = now_;
  spy.freeze_pending = true;
  spy.freeze_at = freeze_at;
  spy.armed_shown = armed_clear;
}

void DctModel::spy_end_play(SpyState& spy, uint64_t at, uint32_t result) {
  spy.end_pending = true;
  spy.end_at = at;
  spy.end_result = result;
  spy.busy_until = std::max(at, spy.played_any ? spy.played_r + kFreeze : at);
}

// Playback decision and the entry played on a crossing
void DctModel::spy_crossing_start(Crossing& crossing, uint64_t r_cycle) {
  spy_new_crossing_ = true;
  spy_new_r_ = r_cycle;
  spy_new_bcn_ = crossing.bcn;

  for (size_t s = 0; s < spy_.size(); ++s) {
    SpyState& spy = spy_[s];
    int first = play_first(spy);
    if (!spy.playing || spy.end_pending) continue;

    int entry = (first + spy.pass_index) % kSpyEntries;
    if (s == 0) {
      crossing.playback = true;
      crossing.play_entry = entry;
      crossing.play_lanes = spy.play_lanes;
    }
    if (spy.play & DCT_SPY_PLAY_CAPTURE_OUT) spy.output_writes.push_back({entry, r_cycle});
    spy.played_any = true;
    spy.played_r = r_cycle;
    if (++spy.pass_index < play_length(spy)) continue;

    if ((spy.play & DCT_SPY_PLAY_LOOP) && !spy.last_pass) {
      spy.playing = false;
      spy.waiting = true;
      spy.play_from = r_cycle + 1;
      fuzz(spy, 0, kWaiting | kPlaying, r_cycle, r_cycle + 9);
    } else {
      spy_end_play(spy, r_cycle + 8, spy.last_pass ? DCT_PLAY_RESULT_STOPPED : DCT_PLAY_RESULT_DONE);
    }
  }
}

// The decision for the crossing two cycles ahead, shown from the next cycle. It
// uses the orbit length of that crossing, fixed one cycle earlier.
void DctModel::spy_decide(SpyState& spy) {
  uint64_t t = now_;
  if (!spy.waiting || spy.starting || spy.end_pending || t + 2 < spy.play_from) return;
  uint32_t bcn = bcn_ + 1 >= next_orbit_len_ ? 0 : bcn_ + 1;
  uint32_t tag = spy.ring.tags[play_first(spy)];
  if (tag >= next_orbit_len_) {
    spy_end_play(spy, t + 1, DCT_PLAY_RESULT_NO_BCN);
  } else if (tag == bcn) {
    spy.starting = true;
    spy.start_at = t + 1;
  }
}

bool DctModel::spy_play_word(const Crossing& crossing, int lane, int word, uint64_t& data, bool& valid) const {
  if (!crossing.playback || !((crossing.play_lanes >> lane) & 1u)) return false;
  int index = SpyRing::in_index(crossing.play_entry, word, lane);
  data = spy_.front().ring.in_data[index];
  valid = spy_.front().ring.in_valid[index];
  return true;
}

// A resync cuts the crossing at the alignment point after cycle A, the cycle
// before the edge at which the write completed
void DctModel::spy_resync(uint64_t edge) {
  for (SpyState& spy : spy_) {
    SpyCrossing& crossing = spy.current;
    if (crossing.active) {
      if (crossing.r >= edge) {
        spy.next = crossing.next_before;
        spy.filled = crossing.filled_before;
        if (!spy.log.empty()) spy.log.pop_back();
        if (spy.triggered && spy.trigger_entry == crossing.entry && spy.after_trigger == 0) {
          spy.triggered = false;
          spy.trigger_pending = true;
        } else if (spy.triggered && spy.after_trigger > 0) {
          --spy.after_trigger;
        }
        crossing.active = false;
      } else {
        bool last = crossing.last;
        spy_finalize(spy, static_cast<int>(edge - crossing.r));
        if (last) spy.armed_shown = edge + 2;
      }
    }
    bool running = spy.waiting || spy.playing || spy.starting || (spy.end_pending && spy.end_at > edge);
    if (running) {
      // the crossing whose word 0 came with the RESYNC access is not the last played one
      if (spy.played_any && spy.played_r >= edge) {
        if (spy.pass_index > 1) {
          spy.played_r -= 9;
        } else {
          spy.played_any = false;
        }
      }
      spy.starting = false;
      spy_end_play(spy, edge + 2, DCT_PLAY_RESULT_RESYNC);
    }
  }
}

// Trigger events of the table memory and the commit that the model times
// itself. An event of the cycle just stepped is applied at once.
void DctModel::spy_source_event(uint32_t enable, uint64_t cycle) {
  if (!spy_en_) return;
  if (cycle >= now_) {
    spy_lane_events_.emplace_back(cycle, enable);
    return;
  }
  for (SpyState& spy : spy_) {
    if (spy.config & enable) spy_trigger(spy, cycle);
  }
}

bool DctModel::spy_source_open(uint32_t enable) const {
  for (const SpyState& spy : spy_) {
    if (spy.armed && !spy.triggered && !spy.trigger_pending && (spy.config & enable)) return true;
  }
  return false;
}

uint32_t DctModel::spy_status(const SpyState& spy, uint64_t t, uint32_t& mask) const {
  uint32_t status = 0;
  if (spy.armed || t < spy.armed_shown) status |= kArmed;
  if (spy.triggered && t >= spy.trigger_shown) status |= kTriggered;
  if (spy.frozen) status |= DCT_SPY_STATUS_FROZEN;
  if (spy.waiting) status |= kWaiting;
  if (spy.playing) status |= kPlaying;
  if (spy_busy(spy, t)) status |= kBusy;
  status |= (spy.result & 7u) << 8;
  mask = 0xFFFFFFFFu;
  for (const SpyFuzz& entry : spy.fuzz) {
    if (entry.reg == 0 && entry.from <= t && t <= entry.to) mask &= ~entry.bits;
  }
  return status;
}

uint32_t DctModel::spy_position(const SpyState& spy, uint64_t t, uint32_t& mask) const {
  auto pack = [&](int next, int filled) {
    int oldest = filled < kSpyEntries ? spy.start : next;
    if (filled == 0) oldest = next;
    uint32_t position = static_cast<uint32_t>(next) | (static_cast<uint32_t>(oldest) << 8) |
                        (static_cast<uint32_t>(filled) << 24);
    if (spy.triggered) position |= static_cast<uint32_t>(spy.trigger_entry) << 16;
    return position;
  };
  // NEXT and FILLED show the captured crossing from R + 2
  bool early = spy.current.active && t < spy.current.r + 2;
  uint32_t position = early ? pack(spy.current.next_before, spy.current.filled_before) : pack(spy.next, spy.filled);
  mask = 0xFFFFFFFFu;
  if (!spy.triggered || t < spy.trigger_shown) mask &= ~0x3F0000u;
  for (const SpyFuzz& entry : spy.fuzz) {
    if (entry.reg == 1 && entry.from <= t && t <= entry.to) mask &= ~entry.bits;
  }
  return position;
}

ApbResult DctModel::spy_command(SpyState& spy, uint32_t command, uint64_t t) {
  if (command & (command - 1)) return refused();
  bool busy = spy_busy(spy, t);
  bool playback = spy.waiting || spy.playing || spy.starting;
  switch (command) {
    case 0:
      return written();

    case DCT_SPY_CTRL_ARM:
      if (busy) return refused();
      spy.armed = true;
      spy.capture_busy = true;
      spy.stopping = false;
      spy.triggered = false;
      spy.trigger_pending = false;
      spy.frozen = false;
      spy.freeze_pending = false;
      spy.start = spy.next;
      spy.filled = 0;
      spy.after_trigger = 0;
      spy.have_last = false;
      spy.arm_cycle = t;
      spy.capture_end = 0;
      spy.log.clear();
      return written();

    case DCT_SPY_CTRL_TRIGGER:
      // Refused only once TRIGGERED shows a trigger. Before that, in c + 1 or
      // while a trigger waits for its crossing, the command is taken and ignored.
      if (!spy.armed || (spy.triggered && t >= spy.trigger_shown)) return refused();
      spy_trigger(spy, t);
      return written();

    case DCT_SPY_CTRL_PLAY:
      // refused while LOCKED reads 0 in A + 1, up to H + 11 of a lock
      if (busy || !shown_locked(t) || spy.ring.tags[play_first(spy)] >= orbit_len_) return refused();
      spy.waiting = true;
      spy.playing = false;
      spy.starting = false;
      spy.last_pass = false;
      spy.play_from = t + 3;
      spy.pass_index = 0;
      spy.played_any = false;
      return written();

    case DCT_SPY_CTRL_STOP: {
      // The model ends the capture in R_L + 9, ahead of the access handed
      // over in that cycle. A STOP whose access cycle still reads ARMED 1
      // finds the capture running, so it is taken and changes nothing.
      bool ending = !spy.armed && t < spy.armed_shown;
      if (!spy.armed && !playback && !ending) return refused();
      if (spy.armed) {
        if (spy.current.active) {
          spy.stopping = true;
          spy.current.last = true;
        } else {
          uint64_t freeze_at = spy.have_last ? std::max(t + 1, spy.last_r + kFreeze) : t + 1;
          spy_end_capture(spy, freeze_at, t + 1);
        }
      }
      if (playback) {
        // The end of a pass is decided in R_L + 7. A STOP acting before it
        // makes the pass the last one, a later one leaves a DONE alone or
        // meets the wait or pass that follows in a loop.
        bool pass_open = spy.played_any && t < spy.played_r + 7;
        if (spy.playing || spy.starting) {
          spy.last_pass = true;
          if (spy.end_pending && spy.end_result == DCT_PLAY_RESULT_DONE && pass_open)
            spy.end_result = DCT_PLAY_RESULT_STOPPED;
        } else if (pass_open) {
          spy_end_play(spy, spy.played_r + 8, DCT_PLAY_RESULT_STOPPED);
        } else {
          spy_end_play(spy, t + 1, DCT_PLAY_RESULT_STOPPED);
        }
      }
      return written();
    }

    default:
      return refused();
  }
}

ApbResult DctModel::spy_access(SpyState& spy, uint16_t addr, bool write, uint32_t data, uint8_t strb, uint64_t t) {
  if (addr & 3u) return refused();
  bool busy = spy_busy(spy, t);
  uint32_t strobed = strobe_mask(strb);
  auto merge = [&](uint32_t old_value) { return (old_value & ~strobed) | (data & strobed); };
  uint64_t lanes = lanes_count_ == 64 ? ~uint64_t{0} : (uint64_t{1} << lanes_count_) - 1;
  int ring = addr_ring(spy.addr);
  int entry = addr_entry(spy.addr);
  int word = addr_word(spy.addr);
  int lane = addr_lane(spy.addr);
  auto advance = [&] {
    int lane_count = ring ? 2 : lanes_count_;
    if (++lane >= lane_count) {
      lane = 0;
      if (++word >= kSpyWords) {
        word = 0;
        entry = (entry + 1) % kSpyEntries;
      }
    }
    spy.addr = (static_cast<uint32_t>(ring) << 24) | (static_cast<uint32_t>(entry) << 16) |
               (static_cast<uint32_t>(word) << 8) | static_cast<uint32_t>(lane);
  };

  switch (addr) {
    case DCT_REG_SPY_CTRL:
      if (!write) return value(0);
      return spy_command(spy, data & strobed & 0xFu, t);

    case DCT_REG_SPY_CONFIG:
      if (!write) return value(spy.config);
      if (busy) return refused();
      spy.config = merge(spy.config) & kConfigFields;
      return written();

    case DCT_REG_SPY_STATUS: {
      if (write) return refused();
      uint32_t mask = 0;
      uint32_t status = spy_status(spy, t, mask);
      return value(status, mask);
    }

    case DCT_REG_SPY_POSITION: {
      if (write) return refused();
      uint32_t mask = 0;
      uint32_t position = spy_position(spy, t, mask);
      return value(position, mask);
    }

    case DCT_REG_SPY_PLAY:
      if (!write) return value(spy.play);
      if (busy) return refused();
      spy.play = merge(spy.play) & kPlayFields;
      return written();

    case DCT_REG_PLAY_LANES_LO:
      if (!write) return value(static_cast<uint32_t>(spy.play_lanes));
      if (busy) return refused();
      spy.play_lanes = ((spy.play_lanes & ~uint64_t{0xFFFFFFFFu}) | merge(static_cast<uint32_t>(spy.play_lanes))) & lanes;
      return written();

    case DCT_REG_PLAY_LANES_HI: {
      if (!write) return value(static_cast<uint32_t>(spy.play_lanes >> 32));
      if (busy) return refused();
      uint64_t high = merge(static_cast<uint32_t>(spy.play_lanes >> 32));
      spy.play_lanes = ((spy.play_lanes & 0xFFFFFFFFu) | (high << 32)) & lanes;
      return written();
    }

    case DCT_REG_SPY_ADDR: {
      if (!write) return value(spy.addr);
      uint32_t next = merge(spy.addr) & kAddrFields;
      int next_lane = addr_lane(next);
      if (addr_word(next) >= kSpyWords || next_lane >= (addr_ring(next) ? 2 : lanes_count_)) return refused();
      spy.addr = next;
      return written();
    }

    case DCT_REG_SPY_DATA_LO:
    case DCT_REG_SPY_DATA_HI:
    case DCT_REG_SPY_DATA_VALID:
    case DCT_REG_SPY_TAG:
      break;

    default:
      return refused();
  }

  // ring window, tags and W
  if (busy) return refused();
  if (addr == DCT_REG_SPY_TAG) {
    if (!write) return value(spy.ring.tags[entry] & 0xFFFu);
    spy.ring.tags[entry] = merge(spy.ring.tags[entry]) & 0xFFFu;
    return written();
  }
  if (!write) {
    if (addr == DCT_REG_SPY_DATA_LO) {
      if (ring == 0) {
        int index = SpyRing::in_index(entry, word, lane);
        bool known = spy.ring.in_known[index];
        spy.window = spy.ring.in_data[index];
        spy.window_mask = known ? ~uint64_t{0} : 0;
        spy.window_valid = spy.ring.in_valid[index];
        spy.window_valid_known = known;
      } else {
        int index = SpyRing::out_index(entry, word, lane);
        spy.window = spy.ring.out_data[index];
        spy.window_mask = spy.ring.out_mask[index];
        spy.window_valid = false;
        spy.window_valid_known = true;
      }
      return value(static_cast<uint32_t>(spy.window), static_cast<uint32_t>(spy.window_mask));
    }
    if (addr == DCT_REG_SPY_DATA_HI) {
      ApbResult result = value(static_cast<uint32_t>(spy.window >> 32), static_cast<uint32_t>(spy.window_mask >> 32));
      advance();
      return result;
    }
    return value(spy.window_valid ? 1u : 0u, spy.window_valid_known ? 0xFFFFFFFFu : 0xFFFFFFFEu);
  }

  if (addr == DCT_REG_SPY_DATA_LO) {
    uint32_t low = merge(static_cast<uint32_t>(spy.window));
    spy.window = (spy.window & ~uint64_t{0xFFFFFFFFu}) | low;
    spy.window_mask |= strobed;
    return written();
  }
  if (addr == DCT_REG_SPY_DATA_VALID) {
    if (strb & 1u) {
      spy.window_valid = data & 1u;
      spy.window_valid_known = true;
    }
    return written();
  }
  if (ring == 1) return refused();
  uint32_t high = merge(static_cast<uint32_t>(spy.window >> 32));
  spy.window = (spy.window & 0xFFFFFFFFu) | (static_cast<uint64_t>(high) << 32);
  spy.window_mask |= static_cast<uint64_t>(strobed) << 32;
  int index = SpyRing::in_index(entry, word, lane);
  spy.ring.in_data[index] = spy.window;
  spy.ring.in_valid[index] = spy.window_valid;
  spy.ring.in_known[index] = spy.window_mask == ~uint64_t{0} && spy.window_valid_known;
  advance();
  return written();
}

// The response of a spy window transfer, computed in its cycle A + 1
ApbResult DctModel::spy_response(uint16_t addr, bool write) {
  if (!spy_en_) return refused();
  if (spy_result_ready_) {
    spy_result_ready_ = false;
    return spy_result_;
  }
  if (spy_problem_.empty()) spy_problem_ = "spy window transfer completed without its request";
  ApbResult unknown;
  unknown.slverr_known = false;
  unknown.rdata_mask = 0;
  (void)addr;
  (void)write;
  return unknown;
}

}  // namespace dct
