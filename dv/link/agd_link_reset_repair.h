#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <random>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_link_sideband_log.h"

namespace agd {

// Listed bound of a repair met by a reset of one end, from the end of the reset
constexpr uint64_t kResetRepairBound = 7844;

// FRAMES ON THE WIRE
struct Interval {
  uint64_t first = 0;
  uint64_t last = 0;
};

// Cycles in which frames are on the far sb_rx
inline std::vector<Interval> pin_intervals(const std::vector<SbFrame>& frames, uint64_t delay) {
  std::vector<Interval> busy;
  for (const SbFrame& frame : frames) busy.push_back({frame.start + delay, frame.finish + delay});
  return busy;
}

inline bool overlaps(const std::vector<Interval>& busy, uint64_t first, uint64_t last) {
  for (const Interval& interval : busy) {
    if (interval.first <= last && interval.last >= first) return true;
  }
  return false;
}

inline bool first_from(const std::vector<SbFrame>& frames, uint64_t from, SbFrame& found) {
  for (const SbFrame& frame : frames) {
    if (frame.start < from) continue;
    found = frame;
    return true;
  }
  return false;
}

// The run shows the probe's frames up to the cycle before
inline bool same_frames(const std::vector<SbFrame>& probe, const std::vector<SbFrame>& run, uint64_t before) {
  size_t count = 0;
  for (const SbFrame& frame : probe) {
    if (frame.finish >= before) break;
    if (count >= run.size() || run[count].start != frame.start || run[count].message != frame.message) return false;
    count++;
  }
  return count == run.size() || run[count].finish >= before;
}

// SESSION
// Bring-up under traffic on every stack, then the cut. A probe and the run it plans take the same
// steps from the same seed, so they agree cycle for cycle until the reset.
struct RepairSession {
  static constexpr uint64_t kBringUpCycles = 60000;
  static constexpr uint64_t kWarmCycles = 3000;

  explicit RepairSession(const BenchOptions& options) : bench(options), log(bench) {
    for (int end = 0; end < kEnds; end++) {
      for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.3;
      bench.backpressure(end, 0.85, 0.0002);
      bench.axi().driver(end).gap = 0.4;
    }
    bench.axi().enable(true);
    bench.on_cycle.push_back([this] {
      if (!recording) return;
      for (int end = 0; end < kEnds; end++) rx[end].push_back(bench.sideband_rx(end));
    });
  }
  RepairSession(const RepairSession&) = delete;
  RepairSession& operator=(const RepairSession&) = delete;

  bool start(int transmitter, int logical) {
    bench.reset_both(20);
    if (!bench.wait_link_up(kBringUpCycles)) return false;
    up = bench.time();
    bench.run(kWarmCycles);
    lane = bench.monitor(transmitter).map().phys[logical];
    bench.channel(transmitter).lane(lane).set_fault(LaneFault::kCutLow);
    cut = bench.time();
    recording = true;
    return true;
  }

  // sb_rx of an end as driven in that cycle, recorded from the cut
  uint8_t rx_pin(int end, uint64_t cycle) const {
    uint64_t index = cycle - cut;
    return cycle >= cut && index < rx[end].size() ? rx[end][index] : 1;
  }

  // Cycles in which frames of an end are on the other end's sb_rx
  std::vector<Interval> on_far_pin(int end) const {
    return pin_intervals(log.frames[end], static_cast<uint64_t>(bench.options().sideband_delay));
  }

  uint64_t longest_high(int end, uint64_t first, uint64_t last) const {
    uint64_t longest = 0;
    uint64_t run = 0;
    for (uint64_t cycle = first; cycle <= last; cycle++) {
      run = rx_pin(end, cycle) ? run + 1 : 0;
      longest = std::max(longest, run);
    }
    return longest;
  }

  Bench bench;
  SidebandLog log;
  bool recording = false;
  std::array<std::vector<uint8_t>, kEnds> rx;
  uint64_t up = 0;
  uint64_t cut = 0;
  int lane = -1;
};

// RESUMED TRAFFIC
// First sequenced flit of the cut direction from the reset on, on a map without the cut lane, timed
// at the far receive pins. A flit of the new session on a map with the cut lane is a stray.
class RepairWatch {
 public:
  RepairWatch(RepairSession& session, int transmitter) : session_(session), transmitter_(transmitter) {
    session.bench.checker().sequenced_listeners.push_back([this](const FlitSeen& seen, bool) { flit(seen); });
  }
  RepairWatch(const RepairWatch&) = delete;
  RepairWatch& operator=(const RepairWatch&) = delete;

  void arm(uint64_t reset_at) { from_ = reset_at; }

  uint64_t resumed = 0;
  uint64_t stray = 0;
  LaneMap map;

 private:
  void flit(const FlitSeen& seen) {
    if (seen.end != transmitter_ || !from_ || seen.time < from_) return;
    if (seen.map.contains(session_.lane)) {
      if (!stray) stray = seen.time;
      return;
    }
    if (resumed) return;
    resumed = seen.time + static_cast<uint64_t>(session_.bench.options().delay[transmitter_]);
    map = seen.map;
  }

  RepairSession& session_;
  int transmitter_;
  uint64_t from_ = 0;
};

// Sideband frames of both ends from the cut on
inline void print_frames_since_cut(RepairSession& session) {
  for (int end = 0; end < kEnds; end++) {
    size_t from = 0;
    while (from < session.log.frames[end].size() && session.log.frames[end][from].finish < session.cut) from++;
    session.log.print(end, from, "trace");
  }
}

// Traffic back on a map without the cut lane, within the listed bound. Returns the repair figure,
// 0 when no flit resumed.
inline uint64_t check_resumed(Report& report, const RepairWatch& watch, int transmitter, int lane,
                              uint64_t released, uint64_t now, uint64_t limit) {
  if (watch.stray) {
    report.error(watch.stray, "end %d sent a sequenced flit of the new session on a map with the cut lane %d",
                 transmitter, lane);
  }
  if (!watch.resumed) {
    report.error(now, "no sequenced flit of end %d without lane %d within %llu cycles of the reset", transmitter,
                 lane, static_cast<unsigned long long>(limit));
    return 0;
  }
  uint64_t repair = watch.resumed - released;
  if (repair > kResetRepairBound) {
    report.error(watch.resumed, "repair %llu cycles from the end of the reset, over %llu",
                 static_cast<unsigned long long>(repair), static_cast<unsigned long long>(kResetRepairBound));
  }
  return repair;
}

// ROUNDS OF THE RESET AND REPAIR TESTS
namespace reset_repair {

constexpr uint64_t kOffsetMax = 3500;
constexpr uint64_t kReleaseCycles = 2;  // rst_n high while the adapter is still in reset
constexpr uint64_t kSyncFlops = 2;      // sb_rx synchronizer
constexpr uint64_t kFirstStart = 602;   // cycle of the first start bit, counted from 1
constexpr uint64_t kFirstSlot = 600;
constexpr uint64_t kInStepRun = 592;
constexpr uint64_t kHoldRun = 601;
constexpr uint64_t kTimeout = 1600;  // SB_CFG.timeout at reset
constexpr uint64_t kHelloTimeout = kTimeout + kSbHoldTimeout;  // HELLO sent out of step
constexpr uint64_t kTypeSampled = 40;  // from the far start bit at sb_rx to the type bits taken
constexpr uint64_t kResumeLimit = 30000;
constexpr uint64_t kTailCycles = 3000;
constexpr uint64_t kProbeCycles = kOffsetMax + 1400;
constexpr int kResetMin = 2;
constexpr int kResetMax = 21;

inline bool just_reset(const SbFrame& frame) { return frame.bits(0, 0) != 0; }
inline bool out_of_step(const SbFrame& frame) { return frame.bits(1, 1) != 0; }
inline bool acked_hello(const SbFrame& frame) { return frame.bits(4, 4) != 0; }

enum class Placement {
  kAfterFarFrame,  // a fixed gap after the far end's first frame past the cut
  kQuietWire,      // any cycle of the window whose reset finds the far wire idle
  kAnyCycle,       // the drawn cycle, inside a far frame or not
  kInNearAck,      // inside the reset end's ACK of the far RETRAIN, so the RETRAIN falls due again
  kPlanned,        // a cycle that the test plans from a probe run of its own
};

struct Round {
  uint64_t seed = 1;
  int transmitter = 0;  // end whose transmit direction loses a lane
  int logical = 0;      // lane of that map, by its logical number
  int reset_end = 1;
  uint64_t offset = 0;  // kAnyCycle only, cycles after the cut
  uint64_t cycles = 4;  // rst_n low
  Placement placement = Placement::kQuietWire;
};

struct RoundResult {
  int code = 1;
  uint64_t repair = 0;  // 0 when traffic never resumed
};

// PLANNING
struct Plan {
  bool probed = false;
  bool found = false;
  uint64_t at = 0;
  uint64_t up = 0;
  uint64_t cut = 0;
  std::array<std::vector<SbFrame>, kEnds> frames;
  SbFrame retrain;  // kInNearAck: the far RETRAIN
  SbFrame ack;      // the ACK that the reset cuts, or for kPlanned the far ACK that it meets
  uint64_t due = 0;  // the far retransmission
};

Plan probe_round(const BenchOptions& options, const Round& round,
                 const std::function<void(RepairSession&)>& watch = nullptr);

// CHECKS OF ONE ROUND
// What a round saw, handed to the check of a planned placement
struct RoundOutcome {
  const SbFrame* hello = nullptr;  // first frame of the reset end after its reset
  uint64_t reset_at = 0;
  uint64_t released = 0;
  uint64_t cycle_one = 0;
  bool step_due = false;
  uint64_t repair = 0;
};

// A placement of a test's own: its plan gives the reset cycle, and its check follows those of
// every round
struct RoundHooks {
  std::function<void(RepairSession&)> watch;  // before the bring-up of the planned run
  std::function<Plan(const BenchOptions&, const Round&)> plan;
  std::function<void(RepairSession&, const Round&, const Plan&, const RoundOutcome&)> check;
};

RoundResult run_round(const BenchOptions& base, const Round& round, int index, const char* name,
                      std::mt19937_64& rng, const RoundHooks* hooks = nullptr);

// Lane 17 of A's transmit map cut (lane 5 in the small bench), B reset for 3 cycles
Round example_round(uint64_t seed);

}  // namespace reset_repair

}  // namespace agd
