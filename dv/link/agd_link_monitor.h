#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "agd_link_format.h"
#include "agd_link_report.h"

namespace agd {

struct LaneMap {
  int width = 0;
  int epoch = 0;
  uint64_t mask = 0;
  std::array<int, 32> phys{};  // physical lane of each logical lane

  bool same(const LaneMap& other) const { return width == other.width && epoch == other.epoch && mask == other.mask; }
  bool contains(int physical) const { return (mask >> physical) & 1u; }
};

struct MarkerRow {
  uint64_t time = 0;
  int end = 0;
  bool consistent = false;
  bool new_map = false;
  LaneMap map;
  int rx_epoch = 0;
  bool rx_ready = false;
};

struct FlitSeen {
  uint64_t time = 0;  // cycle of the last row at the transmit pins
  int end = 0;
  Flit flit{};
  Trailer trailer;
  bool crc_ok = false;
  bool poisoned = false;  // bad CRC the test asked for; the far receiver drops it
  uint32_t crc_xor = 0;   // CRC field XOR the CRC: 0xFFFFFFFF poisoned, 0xFFFF0000 repeat
  bool repeat = false;    // poison repeat, checked like a flit with a good CRC
  LaneMap map;
  int rows = 0;
};

// Decodes the transmit pins of one end: markers, map, descrambler, flit framing and CRC
class LaneMonitor {
 public:
  enum class State { kNoMap, kMapped };

  LaneMonitor(int end, int phys_lanes, int num_lanes, Report& report);

  void step(uint64_t time, const uint32_t* data, const uint8_t* valid, const uint8_t* lane_en);

  State state() const { return state_; }
  bool carrying_flits() const { return state_ == State::kMapped && locked_; }
  const LaneMap& map() const { return map_; }

  int end() const { return end_; }

  // LISTENERS
  std::vector<std::function<void(const MarkerRow&)>> on_marker;
  std::vector<std::function<void(const FlitSeen&)>> on_flit;
  std::vector<std::function<void(uint64_t)>> on_unmapped;

  int bad_crc_allowed = 0;  // flits the test corrupts on purpose before the pins

  // COUNTERS
  uint64_t flits = 0;
  uint64_t crc_errors = 0;
  uint64_t repeats = 0;
  uint64_t marker_rows = 0;
  uint64_t map_changes = 0;
  uint64_t epoch_steps = 0;  // map epochs advanced, one per retrain of the direction
  uint64_t partial_flits = 0;
  uint64_t unmapped_events = 0;
  uint64_t retrain_rows = 0;
  int last_retrain_cause = -1;

 private:
  void marker_row(uint64_t time, const uint32_t* data, const std::vector<int>& active);
  void data_row(uint64_t time, const uint32_t* data, const uint8_t* live);
  void enter_unmapped(uint64_t time);
  void complete_flit(uint64_t time, const Flit& flit);

  int end_;
  int phys_lanes_;
  int num_lanes_;
  Report& report_;

  State state_ = State::kNoMap;
  LaneMap map_;
  bool have_map_ = false;
  bool locked_ = false;
  int rows_per_flit_ = 0;
  int row_in_flit_ = 0;
  Flit flit_{};
  std::array<Prbs31, 32> scrambler_{};
  std::deque<std::vector<uint32_t>> window_;  // rows not yet framed, descrambled, logical order
  bool window_after_run_ = false;             // the window starts on the row after a marker run
  int marker_run_ = 0;                        // marker rows just before this row
  std::vector<uint32_t> previous_;            // raw word per physical lane, last cycle
  std::vector<uint8_t> previous_live_;
};

}  // namespace agd
