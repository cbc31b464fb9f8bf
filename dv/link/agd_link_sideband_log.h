#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "agd_link_bench.h"

namespace agd {

// MESSAGE TYPES AND FRAME TIMING
constexpr int kSbHello = 1;
constexpr int kSbParam = 2;
constexpr int kSbRetrain = 3;
constexpr int kSbMap = 4;
constexpr int kSbCfgPropose = 5;
constexpr int kSbCfgAccept = 6;
constexpr int kSbRegRead = 7;
constexpr int kSbRegWrite = 8;
constexpr int kSbRegResponse = 9;
constexpr int kSbAck = 10;
constexpr uint64_t kSbBitClocks = 8;
constexpr uint64_t kSbFrameClocks = 74 * kSbBitClocks;
constexpr uint64_t kSbSlot = 600;

// RULE AFTER RESET
constexpr uint64_t kSbFirstStart = 602;  // cycle of the first start bit after reset
constexpr uint64_t kSbStepRun = 592;     // sb_rx high before the receiver takes a start bit
constexpr uint64_t kSbHoldRun = 601;     // sb_tx high before the frame after an out-of-step HELLO
constexpr uint64_t kSbHoldTimeout = 601;  // added to the timeout of a HELLO sent out of step
constexpr uint64_t kSbStepSlack = 4;     // synchronizer and start of the count
constexpr uint64_t kSbOutOfStepBit = 1ull << 9;  // HELLO message bit, set per frame

// Bench cycle of cycle n after a reset released in `released`, the first cycle with rst_n high.
// The adapter leaves reset on the second clock edge with rst_n high, and cycle 1 follows it.
inline uint64_t sb_cycle(uint64_t released, uint64_t n) { return released + 1 + n; }

inline const char* sb_name(int type) {
  static const char* const names[] = {"type 0", "HELLO", "PARAM", "RETRAIN", "MAP", "CFG propose", "CFG accept",
                                      "register read", "register write", "register response", "ACK"};
  return type >= 0 && type <= 10 ? names[type] : "reserved type";
}

struct SbFrame {
  uint64_t start = 0;
  uint64_t finish = 0;  // last clock of the stop bit
  uint64_t message = 0;
  uint32_t crc = 0;
  bool stop = true;  // stop bit, 0 in a good frame
  bool good() const { return !stop && crc == crc8(message, 64); }
  int type() const { return static_cast<int>(message & 0xf); }
  int tag() const { return static_cast<int>((message >> 4) & 0xf); }
  uint64_t bits(int high, int low) const { return (message >> (8 + low)) & ((1ull << (high - low + 1)) - 1); }
  int access() const { return static_cast<int>(bits(51, 48)); }
  int acked_tag() const { return static_cast<int>(bits(3, 0)); }
  bool just_reset() const { return bits(0, 0); }
  bool out_of_step() const { return bits(1, 1); }
};

// Frames as the transmitting end drives them, before the wire model corrupts any
class SidebandLog {
 public:
  explicit SidebandLog(Bench& bench) : bench_(bench) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  SidebandLog(const SidebandLog&) = delete;
  SidebandLog& operator=(const SidebandLog&) = delete;

  std::array<std::vector<SbFrame>, kEnds> frames;
  std::array<uint64_t, kEnds> starts{};  // frames started, the one on the wire included
  std::array<std::vector<SbFrame>, kEnds> cut;  // ended by a reset of their sender, bits so far

  void clear() {
    for (int end = 0; end < kEnds; end++) {
      frames[end].clear();
      cut[end].clear();
      starts[end] = 0;
    }
  }

  std::vector<SbFrame> of(int end, int type) const {
    std::vector<SbFrame> found;
    for (const SbFrame& frame : frames[end]) {
      if (frame.type() == type) found.push_back(frame);
    }
    return found;
  }

  // No frame on either wire, and none ended within the gap
  bool idle(uint64_t gap) const {
    for (int end = 0; end < kEnds; end++) {
      if (starts[end] != frames[end].size()) return false;
      if (!frames[end].empty() && bench_.time() - frames[end].back().finish < gap) return false;
    }
    return true;
  }

  void print(int end, size_t from, const char* label) const {
    for (size_t i = from; i < frames[end].size(); i++) {
      const SbFrame& frame = frames[end][i];
      bool held = frame.type() == kSbHello && frame.out_of_step();
      std::printf("%s: end %d %s %s %d, cycles %llu to %llu%s%s\n", label, end, sb_name(frame.type()),
                  frame.type() == kSbAck ? "acks tag" : "tag", frame.type() == kSbAck ? frame.acked_tag() : frame.tag(),
                  static_cast<unsigned long long>(frame.start), static_cast<unsigned long long>(frame.finish),
                  held ? ", out_of_step" : "", frame.good() ? "" : ", bad at the pins");
    }
  }

  std::string order(int end, size_t from) const {
    std::string text;
    for (size_t i = from; i < frames[end].size(); i++) {
      if (!text.empty()) text += ", ";
      text += sb_name(frames[end][i].type());
    }
    return text.empty() ? "nothing" : text;
  }

 private:
  struct Wire {
    bool in_frame = false;
    SbFrame frame;
  };

  void cycle() {
    uint64_t now = bench_.time();
    for (int end = 0; end < kEnds; end++) {
      Wire& wire = wire_[end];
      uint8_t bit = bench_.sideband_tx(end);
      if (bench_.in_reset(end)) {
        if (wire.in_frame) {
          wire.frame.finish = now - 1;
          cut[end].push_back(wire.frame);
        }
        wire.in_frame = false;
        continue;
      }
      if (!wire.in_frame) {
        if (bit) continue;
        wire.in_frame = true;
        wire.frame = SbFrame();
        wire.frame.start = now;
        starts[end]++;
      }
      uint64_t clock = now - wire.frame.start;
      uint64_t index = clock / kSbBitClocks;
      bool sample = clock % kSbBitClocks == 4;
      if (sample && index >= 1 && index <= 64) wire.frame.message |= static_cast<uint64_t>(bit) << (index - 1);
      if (sample && index >= 65 && index <= 72) wire.frame.crc |= static_cast<uint32_t>(bit) << (index - 65);
      if (sample && index == 73) wire.frame.stop = bit;
      if (clock + 1 < kSbFrameClocks) continue;
      wire.frame.finish = now;
      frames[end].push_back(wire.frame);
      wire.in_frame = false;
    }
  }

  Bench& bench_;
  std::array<Wire, kEnds> wire_{};
};

// RECEIVER STEP
// The receiver of each end after its last reset, followed at its sb_rx pin. It is in step from
// the cycle after the pin has been high in 592 consecutive cycles, counted from cycle 1.
class ReceiverStep {
 public:
  explicit ReceiverStep(Bench& bench) : bench_(bench) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  ReceiverStep(const ReceiverStep&) = delete;
  ReceiverStep& operator=(const ReceiverStep&) = delete;

  // First cycle in step after the reset before `start`, 0 while still out of step
  uint64_t in_step_from(int end, uint64_t start) const {
    const Session* session = find(end, start);
    return session ? session->in_step : 0;
  }

  // The out_of_step bit of a HELLO that starts in `start`, or -1 when that cycle lies within the
  // slack of the point where the receiver comes in step
  int hello_out_of_step(int end, uint64_t start) const {
    const Session* session = find(end, start);
    if (!session) return -1;
    if (!session->in_step) return start + kSbStepSlack < bench_.time() ? 1 : -1;
    if (start + kSbStepSlack < session->in_step) return 1;
    if (start >= session->in_step + kSbStepSlack) return 0;
    return -1;
  }

  void check_hello(int end, uint64_t start, bool out_of_step, const char* when) const {
    int expected = hello_out_of_step(end, start);
    unsigned long long in_step = in_step_from(end, start);
    if (expected < 0) {
      bench_.report().error(bench_.time(), "setup: %s: end %d HELLO from cycle %llu too near its receiver coming in "
                            "step (cycle %llu) to tell out_of_step", when, end, static_cast<unsigned long long>(start),
                            in_step);
    } else if (out_of_step != (expected == 1)) {
      bench_.report().error(bench_.time(), "%s: end %d HELLO from cycle %llu has out_of_step %d, its receiver in step "
                            "from cycle %llu", when, end, static_cast<unsigned long long>(start), out_of_step, in_step);
    }
  }

 private:
  struct Session {
    uint64_t released = 0;
    uint64_t run = 0;
    uint64_t in_step = 0;
  };

  const Session* find(int end, uint64_t start) const {
    const Session* found = nullptr;
    for (const Session& session : sessions_[end]) {
      if (session.released <= start) found = &session;
    }
    return found;
  }

  // The pin value read after the edge is the one driven in the cycle before
  void cycle() {
    uint64_t pin_cycle = bench_.time() - 1;
    for (int end = 0; end < kEnds; end++) {
      if (bench_.in_reset(end)) continue;
      uint64_t released = bench_.released_at(end);
      std::vector<Session>& sessions = sessions_[end];
      if (sessions.empty() || sessions.back().released != released) sessions.push_back({released, 0, 0});
      Session& session = sessions.back();
      if (session.in_step || pin_cycle < sb_cycle(released, 1)) continue;
      session.run = bench_.sideband_rx(end) ? session.run + 1 : 0;
      if (session.run == kSbStepRun) session.in_step = pin_cycle + 1;
    }
  }

  Bench& bench_;
  std::array<std::vector<Session>, kEnds> sessions_;
};

// HOLD AFTER AN OUT-OF-STEP HELLO
// The first frame an end starts from the cycle in which such a HELLO arrived, the frame then on
// its wire finished. Its sb_tx must have been high in at least 601 cycles before the start bit.
// When the ACK was owed a bit time or more before the end of that run, the ACK takes the end of
// the run, so the count is exactly 601.
struct SbHold {
  bool found = false;
  uint64_t start = 0;
  uint64_t run = 0;  // cycles of sb_tx high before the start bit
  bool exact = false;
  bool ok() const { return found && (exact ? run == kSbHoldRun : run >= kSbHoldRun); }
};

template <typename Frame>
SbHold sb_hold(const std::vector<Frame>& sent, uint64_t arrival, uint64_t high_from) {
  SbHold hold;
  for (const Frame& frame : sent) {
    if (frame.start < arrival) {
      high_from = std::max(high_from, frame.finish + 1);
      continue;
    }
    hold.found = true;
    hold.start = frame.start;
    hold.run = frame.start - high_from;
    hold.exact = arrival + kSbBitClocks <= high_from + kSbHoldRun;
    break;
  }
  return hold;
}

inline bool check_hold(Bench& bench, const SbHold& hold, int end, uint64_t arrival, const char* when) {
  std::printf("%s: end %d took a HELLO with out_of_step in cycle %llu, next frame from %llu after %llu cycles of "
              "sb_tx high (%s)\n", when, end, static_cast<unsigned long long>(arrival),
              static_cast<unsigned long long>(hold.start), static_cast<unsigned long long>(hold.run),
              hold.exact ? "601 expected" : "601 or more expected");
  if (!hold.found) {
    bench.report().error(bench.time(), "%s: end %d sent nothing after it took a HELLO with out_of_step in cycle %llu",
                         when, end, static_cast<unsigned long long>(arrival));
  } else if (!hold.ok()) {
    bench.report().error(bench.time(), "%s: end %d took a HELLO with out_of_step in cycle %llu and started its next "
                         "frame in cycle %llu after %llu cycles of sb_tx high, expected %s601", when, end,
                         static_cast<unsigned long long>(arrival), static_cast<unsigned long long>(hold.start),
                         static_cast<unsigned long long>(hold.run), hold.exact ? "" : "at least ");
  }
  return hold.ok();
}

// Timeout before a HELLO is sent again
inline uint64_t sb_hello_timeout(bool out_of_step, uint64_t timeout) {
  return out_of_step ? timeout + kSbHoldTimeout : timeout;
}

}  // namespace agd
