#pragma once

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

  void clear() {
    for (int end = 0; end < kEnds; end++) {
      frames[end].clear();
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
      std::printf("%s: end %d %s %s %d, cycles %llu to %llu%s\n", label, end, sb_name(frame.type()),
                  frame.type() == kSbAck ? "acks tag" : "tag", frame.type() == kSbAck ? frame.acked_tag() : frame.tag(),
                  static_cast<unsigned long long>(frame.start), static_cast<unsigned long long>(frame.finish),
                  frame.good() ? "" : ", bad at the pins");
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

}  // namespace agd
