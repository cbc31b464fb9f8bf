#include "agd_link_phy.h"

#include <cmath>

#include "agd_link_format.h"

namespace agd {

// LANE
void PhyLane::reset(int delay, uint64_t seed) {
  delay_ = delay;
  line_.assign(delay, LaneWord{});
  pending_inserts_ = 0;
  pending_deletes_ = 0;
  fault_ = LaneFault::kNone;
  ber_ = 0.0;
  rng_.seed(seed);
}

void PhyLane::set_delay(int delay) {
  if (delay > delay_) pending_inserts_ += delay - delay_;
  if (delay < delay_) pending_deletes_ += delay_ - delay;
  delay_ = delay;
}

void PhyLane::slip_insert() { set_delay(delay_ + 1); }

void PhyLane::slip_delete() {
  if (delay_ > 0) set_delay(delay_ - 1);
}

void PhyLane::set_fault(LaneFault fault, uint32_t stuck_value) {
  fault_ = fault;
  stuck_value_ = stuck_value;
}

void PhyLane::set_ber(double ber) {
  ber_ = ber;
  if (ber_ > 0.0) draw_gap();
}

void PhyLane::draw_gap() {
  // Geometric gap between errored bits, so low rates cost nothing per word
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  double u = 1.0 - uniform(rng_);
  double gap = std::floor(std::log(u) / std::log1p(-ber_));
  bits_to_error_ = gap > 1e18 ? static_cast<uint64_t>(1e18) : static_cast<uint64_t>(gap);
}

LaneWord PhyLane::step(LaneWord in, uint32_t flip) {
  in.data ^= flip;

  // Skew changes take effect one word at a time while words flow
  line_.push_back(in);
  if (pending_inserts_ > 0) {
    line_.push_back(in);
    pending_inserts_--;
  }
  LaneWord out = line_.front();
  line_.pop_front();
  if (pending_deletes_ > 0 && !line_.empty()) {
    line_.pop_front();
    pending_deletes_--;
  }

  switch (fault_) {
    case LaneFault::kCutLow:
      out.valid = false;
      out.data = 0;
      break;
    case LaneFault::kCutGarbage:
      out.valid = true;
      out.data = static_cast<uint32_t>(rng_());
      break;
    case LaneFault::kStuck:
      out.valid = true;
      out.data = stuck_value_;
      break;
    case LaneFault::kNone:
      break;
  }

  last_error = 0;
  if (ber_ > 0.0 && out.valid) {
    uint32_t mask = 0;
    uint64_t position = 0;
    while (bits_to_error_ < 32 - position) {
      position += bits_to_error_;
      mask |= 1u << position;
      position++;
      bit_errors++;
      draw_gap();
    }
    bits_to_error_ -= 32 - position;
    if (mask) {
      out.data ^= mask;
      words_hit++;
    }
    last_error = mask;
  }
  return out;
}

// CHANNEL
PhyChannel::PhyChannel(int lanes, int delay, uint64_t seed) : flip(lanes, 0), lane_(lanes), delay_(delay) {
  for (int l = 0; l < lanes; l++) lane_[l].reset(delay, seed * 1000003ull + static_cast<uint64_t>(l) * 7919ull + 1);
}

void PhyChannel::set_delay(int delay) {
  for (auto& lane : lane_) lane.set_delay(lane.delay() - delay_ + delay);
  delay_ = delay;
}

void PhyChannel::set_ber(double ber) {
  for (auto& lane : lane_) lane.set_ber(ber);
}

uint64_t PhyChannel::bit_errors() const {
  uint64_t total = 0;
  for (const auto& lane : lane_) total += lane.bit_errors;
  return total;
}

void PhyChannel::step(const uint32_t* tx_data, const uint8_t* tx_valid, const uint8_t* tx_lane_en,
                      uint32_t* rx_data, uint8_t* rx_valid) {
  for (int l = 0; l < lanes(); l++) {
    LaneWord in{tx_data[l], tx_valid[l] && tx_lane_en[l]};
    LaneWord out = lane_[l].step(in, flip[l]);
    flip[l] = 0;
    if (record_injections && lane_[l].last_error != 0) {
      uint64_t delay = static_cast<uint64_t>(lane_[l].delay());
      injections.push_back({steps_ >= delay ? steps_ - delay : 0, l, lane_[l].last_error});
    }
    rx_data[l] = out.data;
    rx_valid[l] = out.valid;
  }
  steps_++;
}

// SIDEBAND
// Bit k of a frame (0 the start bit, 1 to 64 the message, 73 the stop bit) is sampled 4 + 8k
// clocks after the falling edge, as the receiver does. Returns whether this clock is inverted.
bool SidebandWire::watch(uint8_t bit) {
  constexpr uint64_t kBitClocks = 8;
  constexpr uint64_t kFrameBits = 74;
  constexpr uint64_t kDropBit = 1 + 40;  // a payload bit
  constexpr uint64_t kCorruptBit = 1 + 11;
  if (!in_frame_ && previous_ == 1 && bit == 0) {
    in_frame_ = true;
    frame_clock_ = 0;
    message_ = 0;
    dropping_ = false;
    rewriting_ = false;
  }
  previous_ = bit;
  if (!in_frame_) return false;

  uint64_t index = frame_clock_ / kBitClocks;
  if (frame_clock_ % kBitClocks == 4 && index >= 1 && index <= 64) {
    message_ |= static_cast<uint64_t>(bit) << (index - 1);
    if (index == 4 && drop_type >= 0 && static_cast<int>(message_ & 0xfu) == drop_type) {
      dropping_ = true;
      drop_type = -1;
      frames_dropped++;
    }
    if (index == 4 && rewrite_type >= 0 && static_cast<int>(message_ & 0xfu) == rewrite_type) {
      rewriting_ = true;
      frames_rewritten++;
    }
    if (index == 64) frames.emplace_back(message_, step_);
  }

  // Message bits from bit 4 on, then the CRC-8 bits of the rewritten message
  bool rewritten = false;
  if (rewriting_ && index >= 5 && index <= 64) {
    rewritten = (rewrite_mask >> (index - 1)) & 1u;
  } else if (rewriting_ && index >= 65 && index <= 72) {
    uint32_t change = crc8(message_, 64) ^ crc8(message_ ^ rewrite_mask, 64);
    rewritten = (change >> (index - 65)) & 1u;
  }
  bool corrupting = corrupt_ && index == kCorruptBit;
  if (corrupting && frame_clock_ % kBitClocks == 0) frames_corrupted++;
  bool invert = (dropping_ && index == kDropBit) || corrupting || rewritten;
  frame_clock_++;
  if (frame_clock_ == kFrameBits * kBitClocks) in_frame_ = false;
  return invert;
}

uint8_t SidebandWire::step(uint8_t tx) {
  uint8_t bit = tx & 1u;
  if (watch(bit)) bit ^= 1u;
  step_++;
  if (cut_) bit = 1;
  if (flip_pending_) {
    bit ^= 1u;
    flip_pending_ = false;
    flips++;
  }
  if (line_.empty()) return bit;
  line_.push_back(bit);
  uint8_t out = line_.front();
  line_.pop_front();
  return out;
}

}  // namespace agd
