#pragma once

#include <cstdint>
#include <vector>

namespace lane_model {

constexpr uint32_t kMarkerSync = 0xB4;
constexpr uint32_t kRetrainSync = 0x4B;
constexpr int kFlitWords = 64;

// CRC-8, polynomial 0x07, initial 0, most significant bit first
inline uint8_t crc8(uint32_t data, int bits) {
  uint8_t crc = 0;
  for (int i = bits - 1; i >= 0; --i) {
    const bool feedback = ((crc >> 7) & 1) ^ ((data >> i) & 1);
    crc = static_cast<uint8_t>(crc << 1);
    if (feedback) crc ^= 0x07;
  }
  return crc;
}

struct Marker {
  unsigned lane = 0;
  bool spare = false;
  unsigned tx_map_epoch = 0;
  unsigned rx_map_epoch = 0;
  bool rx_ready = false;
};

inline uint32_t marker_word(const Marker& m) {
  uint32_t low = kMarkerSync | ((m.lane & 0x3F) << 8) | (uint32_t(m.spare) << 14) |
                 ((m.tx_map_epoch & 0xF) << 15) | ((m.rx_map_epoch & 0xF) << 19) |
                 (uint32_t(m.rx_ready) << 23);
  return low | (uint32_t(crc8(low, 24)) << 24);
}

// Same layout as a marker, with the retrain cause in place of rx_map_epoch
inline uint32_t retrain_word(unsigned lane, unsigned epoch, unsigned cause) {
  const uint32_t low = kRetrainSync | ((lane & 0x3F) << 8) | ((epoch & 0xF) << 15) | ((cause & 0xF) << 19);
  return low | (uint32_t(crc8(low, 24)) << 24);
}

inline bool marker_ok(uint32_t word) {
  return (word & 0xFF) == kMarkerSync && (word >> 24) == crc8(word & 0xFFFFFF, 24);
}

inline Marker marker_fields(uint32_t word) {
  Marker m;
  m.lane = (word >> 8) & 0x3F;
  m.spare = (word >> 14) & 1;
  m.tx_map_epoch = (word >> 15) & 0xF;
  m.rx_map_epoch = (word >> 19) & 0xF;
  m.rx_ready = (word >> 23) & 1;
  return m;
}

// Seed of a logical lane, or of a physical lane outside the map (31 bits)
inline uint32_t prbs_seed(unsigned lane) {
  uint32_t seed = (0x2B5C3A17u ^ ((lane & 0x3F) * 0x01357B9Du)) & 0x7FFFFFFFu;
  return seed == 0 ? 1 : seed;
}

// PRBS31 x^31 + x^28 + 1. State bit i holds b[n-31+i], so b[n] = s[0] ^ s[3].
class Prbs31 {
 public:
  explicit Prbs31(uint32_t seed = 1) : state_(seed & 0x7FFFFFFFu) {}
  void load(uint32_t seed) { state_ = seed & 0x7FFFFFFFu; }
  uint32_t state() const { return state_; }

  // Sequence word at the current state, earliest bit in bit 0
  uint32_t peek() const {
    uint32_t s = state_;
    return step(s);
  }
  uint32_t next() { return step(state_); }

  // Back by whole words. Bit b[n-31] comes back as b[n] XOR b[n-28].
  void rewind(int words) {
    for (int k = 0; k < 32 * words; ++k) {
      const uint32_t bit = ((state_ >> 30) ^ (state_ >> 2)) & 1;
      state_ = ((state_ << 1) & 0x7FFFFFFFu) | bit;
    }
  }

 private:
  static uint32_t step(uint32_t& s) {
    uint32_t word = 0;
    for (int k = 0; k < 32; ++k) {
      const uint32_t bit = (s ^ (s >> 3)) & 1;
      s = (s >> 1) | (bit << 30);
      word |= bit << k;
    }
    return word;
  }
  uint32_t state_;
};

// Physical lane of each logical lane: logical lane i sits on the i-th usable physical lane
inline std::vector<int> map_lanes(uint64_t mask, int width, int phys_lanes) {
  std::vector<int> lanes;
  for (int p = 0; p < phys_lanes && int(lanes.size()) < width; ++p)
    if ((mask >> p) & 1) lanes.push_back(p);
  return lanes;
}

// Logical number of each physical lane, -1 outside the map
inline std::vector<int> logical_of(const std::vector<int>& lanes, int phys_lanes) {
  std::vector<int> logical(phys_lanes, -1);
  for (size_t i = 0; i < lanes.size(); ++i) logical[lanes[i]] = int(i);
  return logical;
}

// One flit as 64 words. Row r at width w holds words w*r to w*r+w-1.
using Flit = std::vector<uint32_t>;

// One row: a word and a valid bit per physical lane
struct Row {
  std::vector<uint32_t> word;
  std::vector<uint8_t> valid;
  explicit Row(int lanes = 0) : word(lanes, 0), valid(lanes, 1) {}
};

// Transmit side of the lane format for one map
class TxModel {
 public:
  TxModel(int phys_lanes, int data_lanes)
      : phys_(phys_lanes), data_lanes_(data_lanes), scrambler_(data_lanes), prbs_(phys_lanes) {
    for (int p = 0; p < phys_; ++p) prbs_[p].load(prbs_seed(p));
    for (int i = 0; i < data_lanes_; ++i) scrambler_[i].load(prbs_seed(i));
  }

  void set_map(uint64_t mask, int width, unsigned epoch) {
    width_ = width;
    epoch_ = epoch;
    lanes_ = map_lanes(mask, width, phys_);
    logical_ = logical_of(lanes_, phys_);
  }
  void set_status(bool rx_ready, unsigned rx_map_epoch) {
    rx_ready_ = rx_ready;
    rx_map_epoch_ = rx_map_epoch;
  }
  int width() const { return width_; }
  unsigned epoch() const { return epoch_; }
  const std::vector<int>& lanes() const { return lanes_; }
  const std::vector<int>& logical() const { return logical_; }

  uint32_t lane_marker(int phys) const {
    Marker m;
    m.spare = logical_[phys] < 0;
    m.lane = m.spare ? phys : logical_[phys];
    m.tx_map_epoch = epoch_;
    m.rx_map_epoch = rx_map_epoch_;
    m.rx_ready = rx_ready_;
    return marker_word(m);
  }

  // State of the PRBS pattern on a lane outside the map
  void load_prbs(int phys, uint32_t state) { prbs_[phys].load(state); }

  Row prbs_row() {
    Row row(phys_);
    for (int p = 0; p < phys_; ++p) row.word[p] = prbs_[p].next();
    return row;
  }

  // Marker words are not scrambled, and the scramblers restart on the next row
  Row marker_row() {
    Row row(phys_);
    for (int p = 0; p < phys_; ++p) row.word[p] = lane_marker(p);
    for (int i = 0; i < data_lanes_; ++i) scrambler_[i].load(prbs_seed(i));
    return row;
  }

  // Lanes outside the map send their spare marker word and hold their PRBS, as in a marker row
  Row retrain_row(unsigned cause) {
    Row row(phys_);
    for (int p = 0; p < phys_; ++p) {
      const int i = logical_[p];
      row.word[p] = i < 0 ? lane_marker(p) : retrain_word(unsigned(i), epoch_, cause);
    }
    return row;
  }

  // One word per logical lane, or scrambled zeros for nullptr
  Row data_row(const uint32_t* words) {
    Row row(phys_);
    for (int p = 0; p < phys_; ++p) {
      const int i = logical_[p];
      if (i < 0) {
        row.word[p] = prbs_[p].next();
      } else {
        row.word[p] = (words ? words[i] : 0) ^ scrambler_[i].next();
      }
    }
    return row;
  }

 private:
  int phys_;
  int data_lanes_;
  int width_ = 8;
  unsigned epoch_ = 0;
  bool rx_ready_ = false;
  unsigned rx_map_epoch_ = 0;
  std::vector<int> lanes_;
  std::vector<int> logical_;
  std::vector<Prbs31> scrambler_;
  std::vector<Prbs31> prbs_;
};

}  // namespace lane_model
