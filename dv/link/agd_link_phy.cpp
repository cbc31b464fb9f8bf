#include "agd_link_phy.h"

#include <cmath>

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
    rx_data[l] = out.data;
    rx_valid[l] = out.valid;
  }
}

// SIDEBAND
uint8_t SidebandWire::step(uint8_t tx) {
  uint8_t bit = tx & 1u;

  // Frame timing follows the transmitter's own start bit
  if (frame_clock_ < 0 && bit == 0) frame_clock_ = 0;
  if (frame_clock_ >= 0) {
    if (corrupt_ && frame_clock_ / kBitClocks == kCorruptBit) {
      bit ^= 1u;
      if (frame_clock_ % kBitClocks == 0) frames_corrupted++;
    }
    if (++frame_clock_ == kFrameClocks) frame_clock_ = -1;
  }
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
