#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_link_reset_repair.h"
#include "agd_link_sideband_log.h"
#include "agd_regs.h"

namespace agd {

namespace {

using namespace reset_repair;

constexpr uint64_t kIntoAck = 8;     // from the far ACK's start bit at sb_rx to the reset
constexpr uint64_t kResetCycles = 3;
constexpr uint64_t kLateFrom = 500;  // the far frame must reach sb_rx after this cycle of the first slot

// ROUNDS
// The receiving end of the cut direction has its RETRAIN of the repair as last own message. The
// transmitting end sends nothing of its own in a repair, so it is given a REMOTE read of the far ID
// register, started when its ACK of the far RETRAIN goes out.
struct LateCase {
  const char* label;
  int reset_end;
  int message;  // type of the reset end's last own message
};

constexpr LateCase kCases[] = {
    {"rx", 1, kSbRetrain},
    {"tx", 0, kSbRegRead},
};

struct LateState {
  LateCase kind{};
  SbFrame own;  // from the probe
  uint64_t early = 0;  // a flit without the cut lane at the transmit pins before the reset
  uint64_t far_cycle = 0;
};

struct RemoteRead {
  RemoteRead(Bench& bench, int end) : port(bench, end, ApbPort::kRemoteLimit) {}
  ApbPort port;
  uint64_t after = 0;  // frames of the end started by the cut, plus one
  bool issued = false;
};

// Installed alike in the probe and in the run, so both see the same frames up to the reset
void stimulus(RepairSession& session, const LateState& state) {
  if (state.kind.message != kSbRegRead) return;
  int end = state.kind.reset_end;
  Bench& bench = session.bench;
  auto read = std::make_shared<RemoteRead>(bench, end);
  bench.on_cycle.push_back([&session, &bench, end, read] {
    if (!session.cut) return;
    if (!read->after) read->after = session.log.starts[end] + 1;
    if (!read->issued && session.log.starts[end] >= read->after) {
      read->port.start(kRemoteBase + AGD_ID, false);
      read->issued = true;
    }
    if (read->port.busy() && bench.in_reset(end)) read->port.abandon();
  });
}

void watch_resume(RepairSession& session, LateState& state, int transmitter) {
  session.bench.checker().sequenced_listeners.push_back([&session, &state, transmitter](const FlitSeen& seen, bool) {
    if (state.early || !session.cut || seen.end != transmitter || seen.map.contains(session.lane)) return;
    state.early = seen.time;
  });
}

// PLANNING
// The reset starts one bit time into the far ACK of the reset end's own message, so that ACK is on
// sb_rx through the reset and the far end's next frame waits for the slot boundary after it.
Plan plan_late(const BenchOptions& options, const Round& round, LateState& state) {
  Plan plan = probe_round(options, round, [&state](RepairSession& session) { stimulus(session, state); });
  if (!plan.probed) return plan;
  int near = round.reset_end;
  int far = 1 - near;
  uint64_t delay = static_cast<uint64_t>(options.sideband_delay);
  uint64_t release = round.cycles + kReleaseCycles - 1;

  bool own = false;
  for (const SbFrame& frame : plan.frames[near]) {
    if (frame.start < plan.cut || frame.type() != state.kind.message || !frame.good()) continue;
    state.own = frame;
    own = true;
    break;
  }
  if (!own) {
    std::printf("plan: end %d sent no %s after the cut\n", near, sb_name(state.kind.message));
    return plan;
  }
  bool ack = false;
  for (const SbFrame& frame : plan.frames[far]) {
    if (frame.start <= state.own.finish + delay) continue;
    ack = frame.type() == kSbAck && frame.acked_tag() == state.own.tag() && !acked_hello(frame);
    if (ack) plan.ack = frame;
    break;
  }
  if (!ack) {
    std::printf("plan: end %d's next frame after end %d's %s from cycle %llu is not its ACK\n", far, near,
                sb_name(state.own.type()), static_cast<unsigned long long>(state.own.start));
    return plan;
  }

  plan.at = plan.ack.start + delay + kIntoAck;
  bool last = true;
  for (const SbFrame& frame : plan.frames[near]) {
    if (frame.start > state.own.start && frame.start <= plan.at + release) last = false;
  }
  bool through = plan.ack.finish + delay >= plan.at + release;
  plan.found = last && through;
  std::printf("plan: end %d %s tag %d from cycle %llu, end %d ACK of it from %llu to %llu, reset of end %d from "
              "%llu for %llu cycles%s%s\n", near, sb_name(state.own.type()), state.own.tag(),
              static_cast<unsigned long long>(state.own.start), far, static_cast<unsigned long long>(plan.ack.start),
              static_cast<unsigned long long>(plan.ack.finish), near, static_cast<unsigned long long>(plan.at),
              static_cast<unsigned long long>(round.cycles), last ? "" : ", an own frame of the reset end in between",
              through ? "" : ", the ACK ends before the release");
  return plan;
}

// CHECKS
void check_late(RepairSession& session, const Round& round, const Plan& plan, const RoundOutcome& outcome,
                LateState& state) {
  Bench& bench = session.bench;
  Report& report = bench.report();
  int near = round.reset_end;
  int far = 1 - near;
  uint64_t delay = static_cast<uint64_t>(bench.options().sideband_delay);
  const std::vector<SbFrame>& own_frames = session.log.frames[near];
  const std::vector<SbFrame>& far_frames = session.log.frames[far];

  // Setup: the repair still in progress
  if (state.early && state.early < outcome.reset_at) {
    report.error(state.early, "setup: end %d resumed without lane %d in cycle %llu, before the reset in cycle %llu",
                 round.transmitter, session.lane, static_cast<unsigned long long>(state.early),
                 static_cast<unsigned long long>(outcome.reset_at));
  }

  // Setup: the own message is the reset end's last, and its far ACK is on sb_rx through the reset
  const SbFrame* last = nullptr;
  for (const SbFrame& frame : own_frames) {
    if (frame.start < outcome.reset_at && frame.type() != kSbAck) last = &frame;
  }
  if (!last || last->start != state.own.start || last->message != state.own.message) {
    report.error(outcome.reset_at, "setup: end %d's last own message before the reset is %s, expected %s tag %d "
                 "from cycle %llu", near, last ? sb_name(last->type()) : "none", sb_name(state.own.type()),
                 state.own.tag(), static_cast<unsigned long long>(state.own.start));
  }
  for (const SbFrame& frame : session.log.cut[near]) {
    if (frame.type() != kSbAck) {
      report.error(frame.start, "setup: the reset cut an own %s of end %d", sb_name(frame.type()), near);
    }
  }
  const SbFrame* ack = nullptr;
  for (const SbFrame& frame : far_frames) {
    if (frame.start == plan.ack.start && frame.message == plan.ack.message) ack = &frame;
  }
  uint64_t cycle_zero = outcome.cycle_one - 1;
  if (!ack) {
    report.error(outcome.reset_at, "setup: end %d sent no ACK of end %d's %s from cycle %llu", far, near,
                 sb_name(state.own.type()), static_cast<unsigned long long>(plan.ack.start));
  } else if (ack->start + delay >= outcome.reset_at || ack->finish + delay < cycle_zero) {
    report.error(outcome.reset_at, "setup: end %d's ACK is on end %d's sb_rx in cycles %llu to %llu, not through the "
                 "reset in %llu to %llu", far, near, static_cast<unsigned long long>(ack->start + delay),
                 static_cast<unsigned long long>(ack->finish + delay),
                 static_cast<unsigned long long>(outcome.reset_at), static_cast<unsigned long long>(cycle_zero));
  }

  // The far frame after the ACK, late in the first slot
  SbFrame next;
  bool sent = ack && first_from(far_frames, ack->finish + 1, next);
  if (!sent) {
    report.error(bench.time(), "setup: end %d sent no frame after its ACK", far);
  } else {
    uint64_t at_pin = next.start + delay;
    state.far_cycle = at_pin >= outcome.cycle_one ? at_pin - outcome.cycle_one + 1 : 0;
    if (state.far_cycle <= kLateFrom || state.far_cycle > kSbSlot) {
      report.error(next.start, "setup: end %d's %s after the ACK reaches end %d's sb_rx in cycle %llu, its cycle %lld, "
                   "expected %llu to %llu of its first slot", far, sb_name(next.type()), near,
                   static_cast<unsigned long long>(at_pin),
                   static_cast<long long>(at_pin) - static_cast<long long>(outcome.cycle_one) + 1,
                   static_cast<unsigned long long>(kLateFrom + 1), static_cast<unsigned long long>(kSbSlot));
    }
  }
  if (outcome.hello && (outcome.hello->type() != kSbHello || !out_of_step(*outcome.hello))) {
    report.error(outcome.hello->start, "end %d's first frame after the reset is not a HELLO with out_of_step", near);
  }

  std::printf("late far frame: end %d %s tag %d, end %d ACK on sb_rx from cycle %llu, reset from %llu to %llu; next "
              "far frame %s from cycle %llu (ACK + %lld), end %d's cycle %llu; repair %llu cycles\n", near,
              sb_name(state.own.type()), state.own.tag(), far,
              static_cast<unsigned long long>(plan.ack.start + delay),
              static_cast<unsigned long long>(outcome.reset_at), static_cast<unsigned long long>(cycle_zero),
              sent ? sb_name(next.type()) : "none", static_cast<unsigned long long>(sent ? next.start : 0),
              sent ? static_cast<long long>(next.start) - static_cast<long long>(plan.ack.start) : -1ll, near,
              static_cast<unsigned long long>(state.far_cycle), static_cast<unsigned long long>(outcome.repair));
  bool met = outcome.repair && outcome.repair <= kResetRepairBound;
  std::string figure = std::string("reset_late_far_frame_") + state.kind.label;
  std::printf("MEASURE %-28s %12.3f %-8s target %-10s %s, far frame in cycle %llu\n", figure.c_str(),
              static_cast<double>(outcome.repair), "cycles", "<= 7844", met ? "met" : "MISSED",
              static_cast<unsigned long long>(state.far_cycle));
}

// TESTS
// A's lane cut and each end of that direction reset in turn inside the far ACK of its last own
// message. The far end's next frame waits for the slot boundary after that ACK and reaches the reset
// end late in its first slot, so the far end holds the ACK of the HELLO for almost a slot.
int test_reset_late_far_frame(BenchOptions& options) {
  const char* name = "hazard_reset_late_far_frame";
  int failed = 0;
  int index = 0;
  for (const LateCase& kind : kCases) {
    Round round = example_round(options.seed);
    round.reset_end = kind.reset_end;
    round.cycles = kResetCycles;
    round.placement = Placement::kPlanned;
    LateState state;
    state.kind = kind;
    RoundHooks hooks;
    hooks.watch = [&state, &round](RepairSession& session) {
      stimulus(session, state);
      watch_resume(session, state, round.transmitter);
    };
    hooks.plan = [&state](const BenchOptions& base, const Round& planned) { return plan_late(base, planned, state); };
    hooks.check = [&state](RepairSession& session, const Round& checked, const Plan& plan,
                           const RoundOutcome& outcome) {
      check_late(session, checked, plan, outcome, state);
    };
    std::mt19937_64 rng(options.seed);
    failed += run_round(options, round, index++, name, rng, &hooks).code != 0;
  }
  return failed ? 1 : 0;
}

}  // namespace

LinkTestEntry hazard_reset_late_far_frame_entry("hazard_reset_late_far_frame", test_reset_late_far_frame);

}  // namespace agd
