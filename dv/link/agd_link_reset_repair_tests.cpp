#include <algorithm>
#include <array>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "agd_link_reset_repair.h"

namespace agd {

namespace {

using namespace reset_repair;

// Cycles from the end of the far frame at the reset end's sb_rx to the reset, as in the case that
// the directed test reproduces
constexpr uint64_t kAfterFarGap = 38;

// Due cycle of the far retransmission, counted from s + 40. A reset before the stop bit of the ACK
// cannot put it less than about 370 cycles in.
constexpr uint64_t kResendInWindow = 390;

// PLANNING
// rst_n is low from cycle at for the round's cycles and high in the two cycles before cycle 1. No
// far frame may be on the wire in any of them.
Plan plan_round(const BenchOptions& options, const Round& round, std::mt19937_64& rng) {
  Plan plan = probe_round(options, round);
  if (!plan.probed) return plan;
  std::vector<Interval> busy = pin_intervals(plan.frames[1 - round.reset_end],
                                             static_cast<uint64_t>(options.sideband_delay));
  uint64_t window = round.cycles + kReleaseCycles - 1;
  std::vector<uint64_t> idle;
  for (uint64_t at = plan.cut; at <= plan.cut + kOffsetMax; at++) {
    if (!overlaps(busy, at, at + window)) idle.push_back(at);
  }
  if (idle.empty()) return plan;
  plan.found = true;
  plan.at = idle[std::uniform_int_distribution<size_t>(0, idle.size() - 1)(rng)];
  return plan;
}

// The far end's first RETRAIN after the cut, the reset end's ACK of it, and the cycle in which the
// far end's retransmission falls due. The HELLO reaches the far sb_rx in cycle s, 603 cycles after
// rst_n rises plus the wire delay, and the reset is placed for a due cycle of s + 40 +
// kResendInWindow. It must fall before the stop bit of the ACK, so the far end drops the frame.
Plan plan_resend(const BenchOptions& options, const Round& round) {
  Plan plan = probe_round(options, round);
  if (!plan.probed) return plan;
  uint64_t delay = static_cast<uint64_t>(options.sideband_delay);
  bool retrain = false;
  for (const SbFrame& frame : plan.frames[1 - round.reset_end]) {
    if (frame.start < plan.cut || frame.type() != kSbRetrain) continue;
    plan.retrain = frame;
    retrain = true;
    break;
  }
  if (!retrain) return plan;
  bool ack = false;
  for (const SbFrame& frame : plan.frames[round.reset_end]) {
    if (frame.start <= plan.retrain.finish + delay) continue;
    if (frame.type() == kSbAck && frame.acked_tag() == plan.retrain.tag() && !acked_hello(frame)) {
      plan.ack = frame;
      ack = true;
    }
    break;
  }
  if (!ack) return plan;

  plan.due = plan.retrain.finish + kSbBitClocks + kTimeout;
  uint64_t lead = kTypeSampled + kResendInWindow + delay + kFirstStart - 1 + kReleaseCycles + round.cycles;
  if (plan.due < lead) return plan;
  plan.at = plan.due - lead;
  plan.found = plan.at > plan.ack.start && plan.at + kSbBitClocks <= plan.ack.finish;
  return plan;
}

// The far end's first frame after the cut, followed on the wire
bool after_far_frame(RepairSession& session, int far, uint64_t& at) {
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
// The far end waits with its own messages while the HELLO arrives, and its ACK of the HELLO goes
// out in the cycle after the arrival. The RETRAIN is cancelled by the link reset, never sent again.
void check_far_resend(RepairSession& session, const Round& round, const Plan& plan, const SbFrame& hello,
                      bool step_due, uint64_t reset_at, uint64_t repair) {
  Bench& bench = session.bench;
  Report& report = bench.report();
  int near = round.reset_end;
  int far = 1 - near;
  const std::vector<SbFrame>& frames = session.log.frames[far];
  uint64_t s = hello.start + static_cast<uint64_t>(bench.options().sideband_delay);
  uint64_t waits_from = s + kTypeSampled;
  uint64_t arrival = s + kSbFrameClocks;

  // Setup: the ACK cut, the RETRAIN due inside the HELLO
  const std::vector<SbFrame>& cut = session.log.cut[near];
  bool ack_cut = cut.size() == 1 && cut[0].start == plan.ack.start && cut[0].start < reset_at &&
                 reset_at + kSbBitClocks <= plan.ack.finish;
  if (!ack_cut) {
    report.error(bench.time(), "setup: end %d's reset in cycle %llu cut %zu frames, expected its ACK of end %d's "
                 "RETRAIN from cycle %llu before the stop bit", near, static_cast<unsigned long long>(reset_at),
                 cut.size(), far, static_cast<unsigned long long>(plan.ack.start));
  }
  SbFrame retrain;
  bool sent = first_from(frames, plan.cut, retrain);
  if (!sent || retrain.start != plan.retrain.start || retrain.message != plan.retrain.message) {
    report.error(bench.time(), "setup: end %d's first frame after the cut is not the probe's RETRAIN from cycle %llu",
                 far, static_cast<unsigned long long>(plan.retrain.start));
  }
  SbFrame next;
  bool before = first_from(frames, plan.retrain.finish, next) && next.start < waits_from;
  if (before) {
    report.error(next.start, "setup: end %d sent %s from cycle %llu, before end %d's HELLO reached cycle s + 40 (%llu)",
                 far, sb_name(next.type()), static_cast<unsigned long long>(next.start), near,
                 static_cast<unsigned long long>(waits_from));
  }
  if (plan.due <= waits_from || plan.due >= arrival) {
    report.error(bench.time(), "setup: end %d's RETRAIN due again in cycle %llu, outside cycles %llu to %llu of "
                 "end %d's HELLO", far, static_cast<unsigned long long>(plan.due),
                 static_cast<unsigned long long>(waits_from), static_cast<unsigned long long>(arrival), near);
  }
  if (step_due) {
    report.error(hello.start, "setup: end %d's HELLO is due with out_of_step, so its ACK waits for a quiet run", near);
  }

  // No own frame from s + 40 to the arrival
  for (const SbFrame& frame : frames) {
    if (frame.start < waits_from || frame.start > arrival) continue;
    report.error(frame.start, "end %d started %s tag %d in cycle %llu (s + %llu) while end %d's HELLO with "
                 "just_reset arrived, no own frame allowed in s + 40 to s + 592 (s = %llu)", far,
                 sb_name(frame.type()), frame.tag(), static_cast<unsigned long long>(frame.start),
                 static_cast<unsigned long long>(frame.start - s), near, static_cast<unsigned long long>(s));
  }

  // ACK of the HELLO next, in the cycle after the arrival
  bool acked = first_from(frames, waits_from, next);
  if (!acked) {
    report.error(bench.time(), "end %d sent no frame after end %d's HELLO arrived in cycle %llu", far, near,
                 static_cast<unsigned long long>(arrival));
  } else if (next.type() != kSbAck || !acked_hello(next) || next.acked_tag() != hello.tag() || !next.good()) {
    report.error(next.start, "end %d's first frame after end %d's HELLO is %s %016llx, expected the ACK of the "
                 "HELLO (acked_hello set, tag %d)", far, near, sb_name(next.type()),
                 static_cast<unsigned long long>(next.message), hello.tag());
  }
  if (acked && next.start != arrival + 1) {
    report.error(next.start, "end %d's first frame after end %d's HELLO starts in cycle %llu (s + %llu), expected "
                 "%llu (s + 593)", far, near, static_cast<unsigned long long>(next.start),
                 static_cast<unsigned long long>(next.start - s), static_cast<unsigned long long>(arrival + 1));
  }

  // RETRAIN cancelled by the link reset
  for (const SbFrame& frame : frames) {
    if (frame.start < waits_from || frame.message != plan.retrain.message) continue;
    report.error(frame.start, "end %d sent its RETRAIN tag %d again in cycle %llu, after end %d's HELLO reached its "
                 "sb_rx in cycle %llu", far, frame.tag(), static_cast<unsigned long long>(frame.start), near,
                 static_cast<unsigned long long>(s));
  }

  const SbFrame* ack = nullptr;
  for (const SbFrame& frame : frames) {
    if (frame.start >= s && frame.type() == kSbAck && acked_hello(frame)) {
      ack = &frame;
      break;
    }
  }
  std::string next_text = acked ? std::string(sb_name(next.type())) + " from " + std::to_string(next.start) +
                                      " (s + " + std::to_string(next.start - s) + ")"
                                : "none";
  std::string ack_text = ack ? std::to_string(ack->start) + " (s + " + std::to_string(ack->start - s) + ")" : "none";
  std::printf("far resend: end %d RETRAIN tag %d from cycle %llu, end %d ACK of it from %llu cut by the reset in "
              "%llu; HELLO at end %d's sb_rx from s = %llu, RETRAIN due again in %llu (s + %llu); next frame %s, ACK "
              "of the HELLO from %s; repair %llu cycles from the end of the reset\n", far, plan.retrain.tag(),
              static_cast<unsigned long long>(plan.retrain.start), near,
              static_cast<unsigned long long>(plan.ack.start), static_cast<unsigned long long>(reset_at), far,
              static_cast<unsigned long long>(s), static_cast<unsigned long long>(plan.due),
              static_cast<unsigned long long>(plan.due - s), next_text.c_str(), ack_text.c_str(),
              static_cast<unsigned long long>(repair));
}

}  // namespace

namespace reset_repair {

Plan probe_round(const BenchOptions& options, const Round& round, const std::function<void(RepairSession&)>& watch) {
  Plan plan;
  RepairSession probe(options);
  if (watch) watch(probe);
  if (!probe.start(round.transmitter, round.logical)) return plan;
  probe.bench.run(kProbeCycles);
  plan.probed = true;
  plan.up = probe.up;
  plan.cut = probe.cut;
  for (int end = 0; end < kEnds; end++) plan.frames[end] = probe.log.frames[end];
  return plan;
}

RoundResult run_round(const BenchOptions& base, const Round& round, int index, const char* name,
                      std::mt19937_64& rng, const RoundHooks* hooks) {
  BenchOptions options = base;
  options.seed = round.seed;
  RoundResult result;
  int far = 1 - round.reset_end;
  std::string label = std::string(name) + " round " + std::to_string(index);

  Plan plan;
  bool planned = round.placement == Placement::kQuietWire || round.placement == Placement::kInNearAck ||
                 round.placement == Placement::kPlanned;
  if (round.placement == Placement::kQuietWire) {
    plan = plan_round(options, round, rng);
    if (!plan.found) {
      std::printf("round %d: ERROR setup: the probe run found no reset cycle of the plan within %llu cycles of the "
                  "cut (link up in cycle %llu, cut in %llu)\n", index, static_cast<unsigned long long>(kOffsetMax),
                  static_cast<unsigned long long>(plan.up), static_cast<unsigned long long>(plan.cut));
      return result;
    }
  }
  if (round.placement == Placement::kPlanned) {
    if (hooks && hooks->plan) plan = hooks->plan(options, round);
    if (!plan.found) {
      std::printf("round %d: ERROR setup: the probe run (link up in cycle %llu, cut in %llu) gave no reset cycle "
                  "of the test's plan\n", index, static_cast<unsigned long long>(plan.up),
                  static_cast<unsigned long long>(plan.cut));
      return result;
    }
  }
  if (round.placement == Placement::kInNearAck) {
    plan = plan_resend(options, round);
    if (!plan.found) {
      std::printf("round %d: ERROR setup: the probe run (link up in cycle %llu, cut in %llu) shows end %d RETRAIN "
                  "from cycle %llu and end %d ACK of it from %llu, retransmission due in %llu; no reset cycle inside "
                  "that ACK puts the due cycle %llu cycles after the HELLO's type bits\n", index,
                  static_cast<unsigned long long>(plan.up), static_cast<unsigned long long>(plan.cut), far,
                  static_cast<unsigned long long>(plan.retrain.start), round.reset_end,
                  static_cast<unsigned long long>(plan.ack.start), static_cast<unsigned long long>(plan.due),
                  static_cast<unsigned long long>(kResendInWindow));
      return result;
    }
  }

  uint64_t reset_at = 0;
  RepairSession session(options);
  Bench& bench = session.bench;
  Report& report = bench.report();
  const int transmitter = round.transmitter;
  RepairWatch watch(session, transmitter);
  if (round.placement == Placement::kPlanned && hooks && hooks->watch) hooks->watch(session);
  if (!session.start(round.transmitter, round.logical)) return {bench.finish(label.c_str()), 0};

  uint64_t at = planned ? plan.at : session.cut + round.offset;
  if (round.placement == Placement::kAfterFarFrame && !after_far_frame(session, far, at)) {
    return {bench.finish(label.c_str()), 0};
  }
  reset_at = at;
  watch.arm(reset_at);
  if (planned && (session.up != plan.up || session.cut != plan.cut)) {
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
  bench.run_until([&] { return watch.resumed != 0; }, kResumeLimit);
  if (watch.resumed) bench.wait_link_up(RepairSession::kBringUpCycles);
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
  if (planned) {
    for (int end = 0; end < kEnds; end++) {
      if (!same_frames(plan.frames[end], session.log.frames[end], reset_at)) {
        report.error(bench.time(), "setup: end %d sideband frames before the reset differ from the probe's", end);
      }
    }
  }
  if (round.placement != Placement::kAnyCycle && round.placement != Placement::kPlanned && far_on_wire) {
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
  uint64_t longest = session.longest_high(round.reset_end, cycle_one - kSyncFlops, due - 1 - kSyncFlops);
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
  result.repair = check_resumed(report, watch, transmitter, session.lane, released, bench.time(), kResumeLimit);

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
              hold_text.c_str(), static_cast<unsigned long long>(result.repair), watch.map.epoch,
              static_cast<unsigned long long>(watch.map.mask));
  if (round.placement == Placement::kInNearAck && hello) {
    check_far_resend(session, round, plan, *hello, step_due, reset_at, result.repair);
  }
  if (round.placement == Placement::kPlanned) {
    RoundOutcome outcome;
    outcome.hello = hello;
    outcome.reset_at = reset_at;
    outcome.released = released;
    outcome.cycle_one = cycle_one;
    outcome.step_due = step_due;
    outcome.repair = result.repair;
    if (hooks && hooks->check) {
      hooks->check(session, round, plan, outcome);
    } else {
      report.error(bench.time(), "setup: a planned round without a check of its own");
    }
  }
  if (report.errors()) print_frames_since_cut(session);

  if (bench.link_up()) bench.run(kTailCycles);
  result.code = bench.finish(label.c_str());
  return result;
}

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

}  // namespace reset_repair

namespace {

using namespace reset_repair;

// TESTS
// B is reset on an idle wire shortly after A's first frame of the repair. A's receiver loses B's
// lanes a channel delay later and A's RETRAIN then starts in B's first slot, so B's receiver is
// still out of step when its HELLO goes out.
int test_reset_quiet_wire(BenchOptions& options) {
  const char* name = "hazard_reset_quiet_wire";
  std::mt19937_64 rng(options.seed);
  RoundResult result = run_round(options, example_round(options.seed), 0, name, rng);
  return result.code;
}

// End 0, the transmitting end of the cut lane, is reset inside its ACK of end 1's RETRAIN. The
// retransmission of the RETRAIN falls due one sideband timeout later, while end 0's HELLO arrives.
int test_reset_far_resend(BenchOptions& options) {
  Round round = example_round(options.seed);
  round.reset_end = 0;
  round.cycles = 4;
  round.placement = Placement::kInNearAck;
  std::mt19937_64 rng(options.seed);
  return run_round(options, round, 0, "hazard_reset_far_resend", rng).code;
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
    over += result.repair > kResetRepairBound;
  }
  std::printf("%s: %d rounds, %d failed, worst repair %llu cycles from the end of the reset, %d over %llu\n", name,
              ran, failed, static_cast<unsigned long long>(worst), over,
              static_cast<unsigned long long>(kResetRepairBound));
  Report summary;
  std::string figure = std::string(name).substr(std::string("hazard_").size()) + "_worst";
  summary.measure(figure.c_str(), static_cast<double>(worst), "cycles", "<= 7844", ran && worst <= kResetRepairBound);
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
LinkTestEntry hazard_reset_far_resend_entry("hazard_reset_far_resend", test_reset_far_resend);
LinkTestEntry hazard_reset_repair_any_entry("hazard_reset_repair_any", test_reset_repair_any);

}  // namespace agd
