#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace agd {

struct LaneWord {
  uint32_t data = 0;
  bool valid = false;
};

enum class LaneFault { kNone, kCutLow, kCutGarbage, kStuck };

// One lane of one direction: a delay line with skew, slip, faults and bit errors
class PhyLane {
 public:
  void reset(int delay, uint64_t seed);
  LaneWord step(LaneWord in, uint32_t flip);

  void set_delay(int delay);
  int delay() const { return delay_; }
  void slip_insert();
  void slip_delete();
  void set_fault(LaneFault fault, uint32_t stuck_value = 0);
  LaneFault fault() const { return fault_; }
  void set_ber(double ber);

  uint64_t bit_errors = 0;
  uint64_t words_hit = 0;
  uint32_t last_error = 0;  // bit errors on the word that left the lane last

 private:
  void draw_gap();

  std::deque<LaneWord> line_;
  int delay_ = 0;
  int pending_inserts_ = 0;
  int pending_deletes_ = 0;
  LaneFault fault_ = LaneFault::kNone;
  uint32_t stuck_value_ = 0;
  double ber_ = 0.0;
  uint64_t bits_to_error_ = 0;  // bits left before the next error
  std::mt19937_64 rng_;
};

// Every lane of one direction, from one end's transmit pins to the other end's receive pins
class PhyChannel {
 public:
  PhyChannel(int lanes, int delay, uint64_t seed);

  void step(const uint32_t* tx_data, const uint8_t* tx_valid, const uint8_t* tx_lane_en, uint32_t* rx_data,
            uint8_t* rx_valid);

  int lanes() const { return static_cast<int>(lane_.size()); }
  PhyLane& lane(int index) { return lane_[index]; }
  void set_delay(int delay);
  void set_skew(int index, int words) { lane_[index].set_delay(delay_ + words); }
  void set_ber(double ber);
  uint64_t bit_errors() const;

  // One-shot flips applied to the words entering the channel this cycle
  std::vector<uint32_t> flip;

  // Bit errors drawn from the error rate, by the step at which the word entered the channel
  struct Injection {
    uint64_t entered = 0;
    int lane = 0;
    uint32_t mask = 0;
  };
  bool record_injections = false;
  std::vector<Injection> injections;
  uint64_t steps() const { return steps_; }  // index of the next step

 private:
  std::vector<PhyLane> lane_;
  int delay_;
  uint64_t steps_ = 0;
};

// Sideband wire: delay line that idles high, with single-bit flips on request
class SidebandWire {
 public:
  explicit SidebandWire(int delay) : line_(delay > 0 ? delay : 0, 1) {}
  uint8_t step(uint8_t tx);
  void flip_next() { flip_pending_ = true; }
  uint64_t flips = 0;

  // A cut wire idles high at the far end. Corruption inverts one message bit of every frame, so
  // each one fails its CRC-8 and nothing gets through.
  void set_cut(bool cut) { cut_ = cut; }
  void set_corrupt(bool corrupt) { corrupt_ = corrupt; }
  bool cut() const { return cut_; }
  bool corrupt() const { return corrupt_; }
  uint64_t frames_corrupted = 0;

  // Frames entering the wire are decoded. The next frame of drop_type (a message type, -1 for
  // none) has one payload bit inverted for a whole bit time, so the far end drops it on its CRC.
  int drop_type = -1;
  uint64_t frames_dropped = 0;

  // Every frame of rewrite_type has the message bits of rewrite_mask inverted and its CRC-8
  // recomputed, so the far end takes a good frame with other contents. The mask must leave the
  // type bits 3:0 alone.
  int rewrite_type = -1;
  uint64_t rewrite_mask = 0;
  uint64_t frames_rewritten = 0;
  std::vector<std::pair<uint64_t, uint64_t>> frames;  // message and step of its last bit
  uint64_t steps() const { return step_; }

 private:
  bool watch(uint8_t bit);

  std::deque<uint8_t> line_;
  bool flip_pending_ = false;
  uint64_t step_ = 0;
  uint8_t previous_ = 1;
  bool in_frame_ = false;
  uint64_t frame_clock_ = 0;
  uint64_t message_ = 0;
  bool dropping_ = false;
  bool rewriting_ = false;
  bool cut_ = false;
  bool corrupt_ = false;
};

}  // namespace agd
