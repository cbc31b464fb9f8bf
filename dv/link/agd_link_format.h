#pragma once

#include <array>
#include <cstdint>

namespace agd {

// FIXED SIZES
constexpr int kWordBits = 32;
constexpr int kFlitWords = 64;
constexpr int kFlitBytes = 256;
constexpr int kCrcBytes = 252;
constexpr int kSlotWords = 4;
constexpr int kFlitSlots = 16;
constexpr int kMsgSlots = 15;
constexpr int kNumVcs = 8;
constexpr int kSeqMod = 1024;
constexpr int kSeqWindow = 128;
constexpr int kCreditMod = 4096;
constexpr int kCreditBits = 12;
constexpr uint32_t kMarkerSync = 0xB4;

enum Vc { kVcAxiReq, kVcAxiWr, kVcAxiRsp, kVcCohReq, kVcCohSnp, kVcCohRsp, kVcCohData, kVcStream };

// CHECK CODES
uint8_t crc8(uint64_t data, int bits);
uint32_t prbs_seed(int lane);

class Prbs31 {
 public:
  void load(uint32_t seed) { state_ = seed & 0x7fffffffu; }
  uint32_t state() const { return state_; }
  uint32_t next_word();
  uint32_t next_word_serial();

 private:
  uint32_t state_ = 1;  // bit i holds b[n-31+i]
};

// Next word of a PRBS31 stream, predicted from the word before it; true when
// the 33 bits that the recurrence fixes agree.
bool prbs_continues(uint32_t previous, uint32_t current);

// MARKER WORD
struct Marker {
  uint32_t sync = 0;
  int lane = 0;
  bool spare = false;
  int tx_epoch = 0;
  int rx_epoch = 0;
  bool rx_ready = false;
  uint32_t crc = 0;

  static Marker decode(uint32_t word);
  static uint32_t encode(int lane, bool spare, int tx_epoch, int rx_epoch, bool rx_ready);
  bool ok() const;
};

bool marker_ok(uint32_t word);

// Retrain word: the marker layout with its own sync, the cause in bits 22:19
constexpr uint32_t kRetrainSync = 0x4B;
bool retrain_word_ok(uint32_t word);
inline int retrain_word_cause(uint32_t word) { return (word >> 19) & 0xf; }

// FLIT AND TRAILER
using Flit = std::array<uint32_t, kFlitWords>;

struct Trailer {
  int used_slots = 0;
  std::array<int, kMsgSlots> slot_vc{};
  int seq = 0;
  int ack_seq = 0;
  bool nak = false;
  int credit_vc = 0;
  int credit_count = 0;
  int cfg_epoch = 0;
  bool rx_ready = false;
  int rx_epoch = 0;
  bool marker_req = false;
  bool seq_empty = false;
  int reserved = 0;
  uint32_t crc = 0;

  static Trailer decode(const Flit& flit);
  void encode(Flit& flit) const;
  bool sequenced() const { return used_slots > 0 || seq_empty; }
};

uint32_t flit_crc(const Flit& flit);
bool flit_crc_ok(const Flit& flit);
// A poison repeat carries its CRC XOR 0xFFFF0000
bool flit_repeat_ok(const Flit& flit);
void flit_seal(Flit& flit);

const uint32_t* flit_slot(const Flit& flit, int slot);
bool slot_zero(const Flit& flit, int slot);

// Freed counts of every VC in slot 0 of an idle flit, VC v at bits [12v+11:12v]
using CreditCounts = std::array<int, kNumVcs>;
CreditCounts idle_counts(const Flit& flit);
void set_idle_counts(Flit& flit, const CreditCounts& counts);
bool idle_slot_top_zero(const Flit& flit);  // slot 0 bits 127:96

// Message length in slots from its VC and header slot
int msg_len(int vc, const uint32_t* header);

// Slot count of a VC's messages where it does not depend on the header
int vc_slots(int vc);

inline int seq_add(int seq, int n) { return ((seq + n) % kSeqMod + kSeqMod) % kSeqMod; }
inline int seq_diff(int a, int b) { return ((a - b) % kSeqMod + kSeqMod) % kSeqMod; }
inline int credit_diff(int a, int b) { return ((a - b) % kCreditMod + kCreditMod) % kCreditMod; }

}  // namespace agd
