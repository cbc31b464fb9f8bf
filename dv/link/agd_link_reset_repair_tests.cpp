#include <algorithm>
#include <array>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_link_sideband_log.h"

namespace agd {

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kWarmCycles = 3000;
constexpr uint64_t kOffsetMax = 3500;
constexpr uint64_t kReleaseCycles = 2;  // rst_n high while the adapter is still in reset
constexpr uint64_t kSyncFlops = 2;      // sb_rx synchronizer
constexpr uint64_t kFirstStart = 602;   // cycle of the first start bit, counted from 1
constexpr uint64_t kFirstSlot = 600;
constexpr uint64_t kInStepRun = 592;
constexpr uint64_t kHoldRun = 601;
constexpr uint64_t kHelloTimeout = 1600 + 601;  // SB_CFG.timeout at reset, HELLO sent out of step
constexpr uint64_t kRepairBound = 7844;
constexpr uint64_t kResumeLimit = 30000;
constexpr uint64_t kTailCycles = 3000;
constexpr uint64_t kProbeCycles = kOffsetMax + 1400;
constexpr int kResetMin = 2;
constexpr int kResetMax = 21;

bool just_reset(const SbFrame& frame) { return frame.bits(0, 0) != 0; }
bool out_of_step(const SbFrame& frame) { return frame.bits(1, 1) != 0; }

// ROUNDS
enum class Placement {
  kAfterFarFrame,  // a fixed gap after the far end's first frame past the cut
  kQuietWire,      // any cycle of the window whose reset finds the far wire idle
  kAnyCycle,       // the drawn cycle, inside a far frame or not
};

// Cycles from the end of the far frame at the reset end's sb_rx to the reset, as in the case that
// the directed test reproduces
constexpr uint64_t kAfterFarGap = 38;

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

struct Interval {
  uint64_t first = 0;
  uint64_t last = 0;
};

bool overlaps(const std::vector<Interval>& busy, uint64_t first, uint64_t last) {
  for (const Interval& interval : busy) {
    if (interval.first <= last && interval.last >= first) return true;
  }
  return false;
}

// Bring-up under traffic on every stack, then the cut. A probe and the run it plans take the same
// steps from the same seed, so they agree cycle for cycle until the reset.
struct Session {
  explicit Session(const BenchOptions& options) : bench(options), log(bench) {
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
  Session(const Session&) = delete;
  Session& operator=(const Session&) = delete;

  bool start(const Round& round) {
    bench.reset_both(20);
    if (!bench.wait_link_up(kBringUpCycles)) return false;
    up = bench.time();
    bench.run(kWarmCycles);
    lane = bench.monitor(round.transmitter).map().phys[round.logical];
    bench.channel(round.transmitter).lane(lane).set_fault(LaneFault::kCutLow);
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
    uint64_t delay = static_cast<uint64_t>(bench.options().sideband_delay);
    std::vector<Interval> busy;
    for (const SbFrame& frame : log.frames[end]) busy.push_back({frame.start + delay, frame.finish + delay});
    return busy;
  }

  Bench bench;
  SidebandLog log;
  bool recording = false;
  std::array<std::vector<uint8_t>, kEnds> rx;
  uint64_t up = 0;
  uint64_t cut = 0;
  int lane = -1;
};

// PLANNING
struct Plan {
  bool found = false;
  uint64_t at = 0;
  uint64_t up = 0;
  uint64_t cut = 0;
  std::array<std::vector<SbFrame>, kEnds> frames;
};

// rst_n is low from cycle at for the round's cycles and high in the two cycles before cycle 1. No
// far frame may be on the wire in any of them.
Plan plan_round(const BenchOptions& options, const Round& round, std::mt19937_64& rng) {
  Plan plan;
  Session probe(options);
  if (!probe.start(round)) return plan;
  probe.bench.run(kProbeCycles);
  plan.up = probe.up;
  plan.cut = probe.cut;
  for (int end = 0; end < kEnds; end++) plan.frames[end] = probe.log.frames[end];

  std::vector<Interval> busy = probe.on_far_pin(1 - round.reset_end);
  uint64_t window = round.cycles + kReleaseCycles - 1;
  std::vector<uint64_t> idle;
  for (uint64_t at = probe.cut; at <= probe.cut + kOffsetMax; at++) {
    if (!overlaps(busy, at, at + window)) idle.push_back(at);
  }
  if (idle.empty()) return plan;
  plan.found = true;
  plan.at = idle[std::uniform_int_distribution<size_t>(0, idle.size() - 1)(rng)];
  return plan;
}

bool same_frames(const std::vector<SbFrame>& probe, const std::vector<SbFrame>& run, uint64_t before) {
  size_t count = 0;
  for (const SbFrame& frame : probe) {
    if (frame.finish >= before) break;
    if (count >= run.size() || run[count].start != frame.start || run[count].message != frame.message) return false;
    count++;
  }
  return count == run.size() || run[count].finish >= before;
}

// The far end's first frame after the cut, followed on the wire
bool after_far_frame(Session& session, int far, uint64_t& at) {
  Bench& bench = session.bench;
  const std::vector<SbFrame>& frames = session.log.frames[far];
  auto seen = [&] { return !frames.empty() && frames.back().start >= session.cut; };
  if (!bench.run_until(seen, kOffsetMax)) {
    bench.report().error(bench.time(), "setup: end %d sent no frame within %llu cycles of the cut", far,
                         static_cast<unsigned long long>(kOffsetMax));
    return false;
  }
  at = frames.back().finish + static_cast<uint64_t>(bench.options().sideband_delay) + kAfterFarGap;
  if (at > session.cut + kOffsetMax) {
    bench.report().error(bench.time(), "setup: end %d frame after the cut ends in cycle %llu, too late for a reset "
                         "within %llu cycles of the cut", far, static_cast<unsigned long long>(frames.back().finish),
                         static_cast<unsigned long long>(kOffsetMax));
    return false;
  }
  return true;
}

// CHECKS OF ONE ROUND
uint64_t longest_high(const Session& session, int end, uint64_t first, uint64_t last) {
  uint64_t longest = 0;
  uint64_t run = 0;
  for (uint64_t cycle = first; cycle <= last; cycle++) {
    run = session.rx_pin(end, cycle) ? run + 1 : 0;
    longest = std::max(longest, run);
  }
  return longest;
}

bool first_from(const std::vector<SbFrame>& frames, uint64_t from, SbFrame& found) {
  for (const SbFrame& frame : frames) {
    if (frame.start < from) continue;
    found = frame;
    return true;
  }
  return false;
}

RoundResult run_round(const BenchOptions& base, const Round& round, int index, const char* name,
                      std::mt19937_64& rng) {
  BenchOptions options = base;
  options.seed = round.seed;
  RoundResult result;
  int far = 1 - round.reset_end;
  std::string label = std::string(name) + " round " + std::to_string(index);

  Plan plan;
  if (round.placement == Placement::kQuietWire) {
    plan = plan_round(options, round, rng);
    if (!plan.found) {
      std::printf("round %d: ERROR setup: the probe run found no reset cycle of the plan within %llu cycles of the "
                  "cut (link up in cycle %llu, cut in %llu)\n", index, static_cast<unsigned long long>(kOffsetMax),
                  static_cast<unsigned long long>(plan.up), static_cast<unsigned long long>(plan.cut));
      return result;
    }
  }

  uint64_t resumed = 0;
  uint64_t stray = 0;
  LaneMap resumed_map;
  uint64_t reset_at = 0;
  Session session(options);
  Bench& bench = session.bench;
  Report& report = bench.report();
  const int transmitter = round.transmitter;
  bench.checker().sequenced_listeners.push_back([&](const FlitSeen& seen, bool) {
    if (seen.end != transmitter || !reset_at || seen.time < reset_at) return;
    if (seen.map.contains(session.lane)) {
      if (!stray) stray = seen.time;
      return;
    }
    if (!resumed) {
      resumed = seen.time + static_cast<uint64_t>(bench.options().delay[transmitter]);
      resumed_map = seen.map;
    }
  });
  if (!session.start(round)) return {bench.finish(label.c_str()), 0};

  uint64_t at = round.placement == Placement::kQuietWire ? plan.at : session.cut + round.offset;
  if (round.placement == Placement::kAfterFarFrame && !after_far_frame(session, far, at)) {
    return {bench.finish(label.c_str()), 0};
  }
  reset_at = at;
  if (round.placement == Placement::kQuietWire && (session.up != plan.up || session.cut != plan.cut)) {
    report.error(bench.time(), "setup: link up in cycle %llu and cut in %llu, the probe had %llu and %llu",
                 static_cast<unsigned long long>(session.up), static_cast<unsigned long long>(session.cut),
                 static_cast<unsigned long long>(plan.up), static_cast<unsigned long long>(plan.cut));
    return {bench.finish(label.c_str()), 0};
  }
  bench.reset_pulse(round.reset_end, reset_at, round.cycles);
  bench.run_until([&] { return !bench.pulse_pending(round.reset_end) && !bench.in_reset(round.reset_end); },
                  reset_at + round.cycles + 1 - bench.time());
  uint64_t released = bench.released_at(round.reset_end);
  uint64_t cycle_one = released + kReleaseCycles;
  if (released != reset_at + round.cycles) {
    report.error(bench.time(), "setup: end %d released in cycle %llu, planned %llu", round.reset_end,
                 static_cast<unsigned long long>(released), static_cast<unsigned long long>(reset_at + round.cycles));
  }

  // Traffic back, and every retransmission of HELLO due by then
  bench.run_until([&] { return resumed != 0; }, kResumeLimit);
  if (resumed) bench.wait_link_up(kBringUpCycles);
  SbFrame first;
  bool sent = first_from(session.log.frames[round.reset_end], released, first);
  uint64_t horizon = (sent ? first.start : cycle_one) + kSbSlot + kHelloTimeout + 2 * kSbSlot;
  if (bench.time() < horizon) bench.run(horizon - bench.time());
  sent = first_from(session.log.frames[round.reset_end], released, first);
  const SbFrame* hello = sent ? &first : nullptr;

  // Setup: the reset cycle the plan asked for
  std::vector<Interval> busy = session.on_far_pin(far);
  bool far_on_wire = overlaps(busy, reset_at, cycle_one - 1);
  const Interval* first_slot = nullptr;
  for (const Interval& frame : busy) {
    if (frame.first >= cycle_one && frame.first < cycle_one + kFirstSlot) first_slot = &frame;
  }
  if (round.placement == Placement::kQuietWire) {
    for (int end = 0; end < kEnds; end++) {
      if (!same_frames(plan.frames[end], session.log.frames[end], reset_at)) {
        report.error(bench.time(), "setup: end %d sideband frames before the reset differ from the probe's", end);
      }
    }
  }
  if (round.placement != Placement::kAnyCycle && far_on_wire) {
    report.error(bench.time(), "setup: a frame of end %d on end %d's sb_rx between the reset in cycle %llu and "
                 "cycle 0 (%llu)", far, round.reset_end, static_cast<unsigned long long>(reset_at),
                 static_cast<unsigned long long>(cycle_one - 1));
  }
  if (round.placement == Placement::kAfterFarFrame && !first_slot) {
    report.error(bench.time(), "setup: no frame of end %d reached end %d's sb_rx in its first slot", far,
                 round.reset_end);
  }

  // First frame: HELLO with just_reset, start bit in cycle 602. The receiver counts synchronized
  // sb_rx from cycle 1, which shows the pin two cycles late.
  uint64_t due = cycle_one + kFirstStart - 1;
  uint64_t longest = longest_high(session, round.reset_end, cycle_one - kSyncFlops, due - 1 - kSyncFlops);
  bool step_due = longest < kInStepRun;
  if (!hello) {
    report.error(bench.time(), "end %d sent no frame after its reset", round.reset_end);
  } else {
    if (hello->type() != kSbHello || !hello->good() || !just_reset(*hello)) {
      report.error(hello->start, "end %d first frame after reset is %s %016llx%s, expected HELLO with just_reset",
                   round.reset_end, sb_name(hello->type()), static_cast<unsigned long long>(hello->message),
                   hello->good() ? "" : " with a bad CRC or stop bit");
    }
    if (hello->start != due) {
      report.error(hello->start, "end %d first start bit in cycle %llu (cycle %lld after reset), expected %llu "
                   "(cycle %llu; rst_n high from cycle %llu)", round.reset_end,
                   static_cast<unsigned long long>(hello->start),
                   static_cast<long long>(hello->start) - static_cast<long long>(cycle_one) + 1,
                   static_cast<unsigned long long>(due), static_cast<unsigned long long>(kFirstStart),
                   static_cast<unsigned long long>(released));
    }
    if (hello->type() == kSbHello && out_of_step(*hello) != step_due) {
      report.error(hello->start, "end %d HELLO has out_of_step %d, expected %d: its synchronized sb_rx was high "
                   "for at most %llu consecutive cycles before the start bit", round.reset_end, out_of_step(*hello),
                   step_due, static_cast<unsigned long long>(longest));
    }
  }

  // HELLO sent once
  int hellos = 0;
  for (const SbFrame& frame : session.log.frames[round.reset_end]) {
    if (frame.start >= released && frame.type() == kSbHello) hellos++;
  }
  if (hellos != 1) report.error(bench.time(), "end %d sent %d HELLO frames after its reset", round.reset_end, hellos);

  // The far end's next frame after an out-of-step HELLO
  uint64_t far_idle = 0;
  const SbFrame* far_next = nullptr;
  if (hello && hello->type() == kSbHello && out_of_step(*hello)) {
    uint64_t arrival = hello->start + static_cast<uint64_t>(bench.options().sideband_delay) + kSbFrameClocks;
    const std::vector<SbFrame>& frames = session.log.frames[far];
    for (size_t i = 0; i < frames.size() && !far_next; i++) {
      if (frames[i].start <= arrival) continue;
      far_next = &frames[i];
      uint64_t after = i > 0 ? frames[i - 1].finish + 1 : 0;
      far_idle = far_next->start - after;
    }
    if (!far_next) {
      report.error(bench.time(), "end %d sent no frame after end %d's HELLO arrived in cycle %llu", far,
                   round.reset_end, static_cast<unsigned long long>(arrival));
    } else if (far_idle < kHoldRun) {
      report.error(far_next->start, "end %d %s starts after %llu cycles of sb_tx high, expected at least %llu after "
                   "end %d's HELLO with out_of_step (arrived in cycle %llu)", far, sb_name(far_next->type()),
                   static_cast<unsigned long long>(far_idle), static_cast<unsigned long long>(kHoldRun),
                   round.reset_end, static_cast<unsigned long long>(arrival));
    }
  }

  // Traffic back on a map without the cut lane
  if (stray) {
    report.error(stray, "end %d sent a sequenced flit of the new session on a map with the cut lane %d",
                 transmitter, session.lane);
  }
  if (!resumed) {
    report.error(bench.time(), "no sequenced flit of end %d without lane %d within %llu cycles of the reset",
                 transmitter, session.lane, static_cast<unsigned long long>(kResumeLimit));
  } else {
    result.repair = resumed - released;
    if (result.repair > kRepairBound) {
      report.error(resumed, "repair %llu cycles from the end of the reset, over %llu",
                   static_cast<unsigned long long>(result.repair), static_cast<unsigned long long>(kRepairBound));
    }
  }

  std::string far_text = first_slot ? "far frame from cycle " + std::to_string(first_slot->first - cycle_one + 1)
                                    : "no far frame in the first slot";
  std::string hold_text = far_next ? std::string("end ") + std::to_string(far) + " " + sb_name(far_next->type()) +
                                         " after " + std::to_string(far_idle) + " idle cycles"
                                   : "no hold due";
  std::printf("round %d: lane %d of end %d cut in cycle %llu, end %d reset for %llu cycles from cycle %llu (offset "
              "%llu%s), %s; HELLO from cycle %lld, out_of_step %d (due %d, high run %llu), %d HELLO, %s; repair "
              "%llu cycles from the end of the reset, on epoch %d mask %010llx\n", index, session.lane, transmitter,
              static_cast<unsigned long long>(session.cut), round.reset_end,
              static_cast<unsigned long long>(round.cycles), static_cast<unsigned long long>(reset_at),
              static_cast<unsigned long long>(reset_at - session.cut), far_on_wire ? ", in a far frame" : "",
              far_text.c_str(), hello ? static_cast<long long>(hello->start - cycle_one + 1) : -1ll,
              hello ? out_of_step(*hello) : -1, step_due, static_cast<unsigned long long>(longest), hellos,
              hold_text.c_str(), static_cast<unsigned long long>(result.repair), resumed_map.epoch,
              static_cast<unsigned long long>(resumed_map.mask));
  if (report.errors()) {
    for (int end = 0; end < kEnds; end++) {
      size_t from = 0;
      while (from < session.log.frames[end].size() && session.log.frames[end][from].finish < session.cut) from++;
      session.log.print(end, from, "trace");
    }
  }

  if (bench.link_up()) bench.run(kTailCycles);
  result.code = bench.finish(label.c_str());
  return result;
}

// TESTS
Round example_round(uint64_t seed) {
  Round round;
  round.seed = seed;
  round.transmitter = 0;
  round.logical = kNumLanes == kSmallConfig.num_lanes ? 5 : 17;
  round.reset_end = 1;
  round.cycles = 3;
  round.placement = Placement::kAfterFarFrame;
  return round;
}

// B is reset on an idle wire shortly after A's first frame of the repair. A's receiver loses B's
// lanes a channel delay later and A's RETRAIN then starts in B's first slot, so B's receiver is
// still out of step when its HELLO goes out.
int test_reset_quiet_wire(BenchOptions& options) {
  const char* name = "hazard_reset_quiet_wire";
  std::mt19937_64 rng(options.seed);
  RoundResult result = run_round(options, example_round(options.seed), 0, name, rng);
  return result.code;
}

constexpr int kRounds = 16;

// +round=N runs round N alone, with the draws it has in the whole run
int only_round(const BenchOptions& options) {
  for (int i = 1; i < options.argc; i++) {
    std::string argument = options.argv[i];
    if (argument.rfind("+round=", 0) == 0) return std::stoi(argument.substr(7));
  }
  return -1;
}

int repair_rounds(BenchOptions& options, const char* name, Placement placement) {
  int only = only_round(options);
  int failed = 0;
  int ran = 0;
  uint64_t worst = 0;
  int over = 0;
  for (int index = 0; index < kRounds; index++) {
    if (only >= 0 && index != only) continue;
    Round round;
    round.seed = options.seed * 1000 + static_cast<uint64_t>(index);
    std::mt19937_64 rng(round.seed * 0x9E3779B97F4A7C15ull + 7);
    auto pick = [&rng](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
    round.transmitter = pick(0, 1);
    round.logical = pick(0, kNumLanes - 1);
    round.reset_end = pick(0, 1);
    round.cycles = static_cast<uint64_t>(pick(kResetMin, kResetMax));
    round.offset = static_cast<uint64_t>(pick(0, static_cast<int>(kOffsetMax)));
    round.placement = placement;
    RoundResult result = run_round(options, round, index, name, rng);
    ran++;
    failed += result.code != 0;
    worst = std::max(worst, result.repair);
    over += result.repair > kRepairBound;
  }
  std::printf("%s: %d rounds, %d failed, worst repair %llu cycles from the end of the reset, %d over %llu\n", name,
              ran, failed, static_cast<unsigned long long>(worst), over, static_cast<unsigned long long>(kRepairBound));
  Report summary;
  std::string figure = std::string(name).substr(std::string("hazard_").size()) + "_worst";
  summary.measure(figure.c_str(), static_cast<double>(worst), "cycles", "<= 7844", ran && worst <= kRepairBound);
  return failed || summary.errors() ? 1 : 0;
}

int test_reset_repair(BenchOptions& options) {
  return repair_rounds(options, "hazard_reset_repair", Placement::kQuietWire);
}

int test_reset_repair_any(BenchOptions& options) {
  return repair_rounds(options, "hazard_reset_repair_any", Placement::kAnyCycle);
}

}  // namespace

LinkTestEntry hazard_reset_quiet_wire_entry("hazard_reset_quiet_wire", test_reset_quiet_wire);
LinkTestEntry hazard_reset_repair_entry("hazard_reset_repair", test_reset_repair);
LinkTestEntry hazard_reset_repair_any_entry("hazard_reset_repair_any", test_reset_repair_any);

}  // namespace agd
