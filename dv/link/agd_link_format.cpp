#include "agd_link_format.h"

#include <cstring>
#include <zlib.h>

namespace agd {

// CHECK CODES
uint8_t crc8(uint64_t data, int bits) {
  uint32_t crc = 0;
  for (int i = bits - 1; i >= 0; i--) {
    uint32_t feedback = ((crc >> 7) ^ (data >> i)) & 1u;
    crc = ((crc << 1) & 0xffu) ^ (feedback ? 0x07u : 0u);
  }
  return static_cast<uint8_t>(crc);
}

uint32_t prbs_seed(int lane) {
  uint32_t product = static_cast<uint32_t>((static_cast<uint64_t>(lane) * 0x01357B9Dull) & 0x7fffffffull);
  uint32_t seed = (0x2B5C3A17u ^ product) & 0x7fffffffu;
  return seed == 0 ? 1u : seed;
}

uint32_t Prbs31::next_word_serial() {
  uint32_t word = 0;
  for (int k = 0; k < 32; k++) {
    uint32_t bit = (state_ ^ (state_ >> 3)) & 1u;  // b[n-31] ^ b[n-28]
    word |= bit << k;
    state_ = (state_ >> 1) | (bit << 30);
  }
  return word;
}

uint32_t Prbs31::next_word() {
  // Bits 0..27 come straight from the state, 28..30 need b[n..n+2] and bit 31 needs b[n+3].
  uint32_t word = (state_ ^ (state_ >> 3)) & 0x0fffffffu;
  word |= ((state_ >> 28) ^ word) << 28 & 0x70000000u;
  word |= ((word ^ (word >> 3)) & 1u) << 31;
  state_ = word >> 1;
  return word;
}

bool prbs_continues(uint32_t previous, uint32_t current) {
  uint64_t bits = (static_cast<uint64_t>(current) << 32) | previous;
  uint64_t taps = bits ^ (bits << 3);  // bit q is b[q] ^ b[q-3]
  return (((taps << 28) ^ bits) >> 31 & 0x1ffffffffull) == 0;
}

// MARKER WORD
Marker Marker::decode(uint32_t word) {
  Marker marker;
  marker.sync = word & 0xffu;
  marker.lane = (word >> 8) & 0x3f;
  marker.spare = (word >> 14) & 1u;
  marker.tx_epoch = (word >> 15) & 0xf;
  marker.rx_epoch = (word >> 19) & 0xf;
  marker.rx_ready = (word >> 23) & 1u;
  marker.crc = word >> 24;
  return marker;
}

uint32_t Marker::encode(int lane, bool spare, int tx_epoch, int rx_epoch, bool rx_ready) {
  uint32_t body = kMarkerSync | (static_cast<uint32_t>(lane & 0x3f) << 8) | (static_cast<uint32_t>(spare) << 14) |
                  (static_cast<uint32_t>(tx_epoch & 0xf) << 15) | (static_cast<uint32_t>(rx_epoch & 0xf) << 19) |
                  (static_cast<uint32_t>(rx_ready) << 23);
  return body | (static_cast<uint32_t>(crc8(body, 24)) << 24);
}

bool Marker::ok() const {
  return sync == kMarkerSync && crc == (encode(lane, spare, tx_epoch, rx_epoch, rx_ready) >> 24);
}

bool marker_ok(uint32_t word) { return (word & 0xffu) == kMarkerSync && (word >> 24) == crc8(word & 0x00ffffffu, 24); }

bool retrain_word_ok(uint32_t word) {
  return (word & 0xffu) == kRetrainSync && (word >> 24) == crc8(word & 0x00ffffffu, 24);
}

// FLIT AND TRAILER
namespace {

uint64_t trailer_bits(const Flit& flit, int low, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = 1920 + low + i;
    value |= static_cast<uint64_t>((flit[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void set_trailer_bits(Flit& flit, int low, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = 1920 + low + i;
    uint32_t mask = 1u << (bit % 32);
    flit[bit / 32] = ((value >> i) & 1u) ? (flit[bit / 32] | mask) : (flit[bit / 32] & ~mask);
  }
}

}  // namespace

Trailer Trailer::decode(const Flit& flit) {
  Trailer trailer;
  trailer.used_slots = static_cast<int>(trailer_bits(flit, 0, 4));
  for (int k = 0; k < kMsgSlots; k++) trailer.slot_vc[k] = static_cast<int>(trailer_bits(flit, 4 + 3 * k, 3));
  trailer.seq = static_cast<int>(trailer_bits(flit, 49, 10));
  trailer.ack_seq = static_cast<int>(trailer_bits(flit, 59, 10));
  trailer.nak = trailer_bits(flit, 69, 1);
  trailer.credit_vc = static_cast<int>(trailer_bits(flit, 70, 3));
  trailer.credit_count = static_cast<int>(trailer_bits(flit, 73, 12));
  trailer.cfg_epoch = static_cast<int>(trailer_bits(flit, 85, 2));
  trailer.rx_ready = trailer_bits(flit, 87, 1);
  trailer.rx_epoch = static_cast<int>(trailer_bits(flit, 88, 4));
  trailer.marker_req = trailer_bits(flit, 92, 1);
  trailer.seq_empty = trailer_bits(flit, 93, 1);
  trailer.reserved = static_cast<int>(trailer_bits(flit, 94, 2));
  trailer.crc = flit[63];
  return trailer;
}

void Trailer::encode(Flit& flit) const {
  set_trailer_bits(flit, 0, 4, used_slots);
  for (int k = 0; k < kMsgSlots; k++) set_trailer_bits(flit, 4 + 3 * k, 3, slot_vc[k]);
  set_trailer_bits(flit, 49, 10, seq);
  set_trailer_bits(flit, 59, 10, ack_seq);
  set_trailer_bits(flit, 69, 1, nak);
  set_trailer_bits(flit, 70, 3, credit_vc);
  set_trailer_bits(flit, 73, 12, credit_count);
  set_trailer_bits(flit, 85, 2, cfg_epoch);
  set_trailer_bits(flit, 87, 1, rx_ready);
  set_trailer_bits(flit, 88, 4, rx_epoch);
  set_trailer_bits(flit, 92, 1, marker_req);
  set_trailer_bits(flit, 93, 1, seq_empty);
  set_trailer_bits(flit, 94, 2, reserved);
  flit[63] = crc;
}

uint32_t flit_crc(const Flit& flit) {
  uint8_t bytes[kFlitBytes];
  for (int j = 0; j < kFlitWords; j++) {
    for (int b = 0; b < 4; b++) bytes[4 * j + b] = static_cast<uint8_t>(flit[j] >> (8 * b));
  }
  return static_cast<uint32_t>(crc32(0L, bytes, kCrcBytes));
}

bool flit_crc_ok(const Flit& flit) { return flit_crc(flit) == flit[63]; }

bool flit_repeat_ok(const Flit& flit) { return (flit_crc(flit) ^ 0xFFFF0000u) == flit[63]; }

void flit_seal(Flit& flit) { flit[63] = flit_crc(flit); }

const uint32_t* flit_slot(const Flit& flit, int slot) { return &flit[slot * kSlotWords]; }

bool slot_zero(const Flit& flit, int slot) {
  const uint32_t* words = flit_slot(flit, slot);
  return (words[0] | words[1] | words[2] | words[3]) == 0;
}

CreditCounts idle_counts(const Flit& flit) {
  CreditCounts counts{};
  for (int vc = 0; vc < kNumVcs; vc++) {
    for (int i = 0; i < kCreditBits; i++) {
      int bit = kCreditBits * vc + i;
      counts[vc] |= static_cast<int>((flit[bit / 32] >> (bit % 32)) & 1u) << i;
    }
  }
  return counts;
}

void set_idle_counts(Flit& flit, const CreditCounts& counts) {
  for (int vc = 0; vc < kNumVcs; vc++) {
    for (int i = 0; i < kCreditBits; i++) {
      int bit = kCreditBits * vc + i;
      uint32_t mask = 1u << (bit % 32);
      flit[bit / 32] = ((counts[vc] >> i) & 1) ? (flit[bit / 32] | mask) : (flit[bit / 32] & ~mask);
    }
  }
}

bool idle_slot_top_zero(const Flit& flit) { return flit[3] == 0; }

int msg_len(int vc, const uint32_t* header) {
  switch (vc) {
    case kVcAxiReq:
    case kVcCohReq:
    case kVcCohSnp:
    case kVcCohRsp:
      return 1;
    case kVcAxiRsp:
      return (header[0] & 1u) ? 1 : 5;
    default:
      return 5;
  }
}

int vc_slots(int vc) {
  switch (vc) {
    case kVcAxiReq:
    case kVcCohReq:
    case kVcCohSnp:
    case kVcCohRsp:
      return 1;
    default:
      return 5;
  }
}

}  // namespace agd
