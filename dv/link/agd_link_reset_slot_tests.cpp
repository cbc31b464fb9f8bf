#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "agd_link_regs.h"
#include "agd_link_reset_repair.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr int kTransmitter = 1;  // loses a lane and is reset
constexpr int kReceiver = 0;
constexpr int kLogicalLane = 5;
constexpr uint64_t kReleaseCycles = 2;  // rst_n high while the adapter is still in reset
constexpr uint64_t kSetupLimit = 20000;
constexpr uint64_t kResumeLimit = 30000;
constexpr uint64_t kTimeout = 1600;  // SB_CFG.timeout at reset
constexpr uint64_t kTailCycles = 3000;

// ROUNDS
enum class FarFrame {
  kMap,          // the far MAP of the repair
  kRetrain,      // the far RETRAIN once the reset end's lanes go dark at the far receiver
  kRetrainLate,  // that RETRAIN behind the far ACK of the reset end's register response
};

struct SlotRound {
  const char* name;
  FarFrame frame;
  uint64_t cycles;  // rst_n low
  uint64_t slot_cycle;  // planned cycle of the far start bit after the reset, 0 when unplanned
};

// The first round puts the far MAP 114 cycles after the reset starts. The third relies on the far
// end sending its RETRAIN at the slot boundary after its ACK, which the check of the slot cycle
// confirms.
constexpr std::array<SlotRound, 3> kRounds{{
    {"far MAP", FarFrame::kMap, 12, 105},
    {"far RETRAIN", FarFrame::kRetrain, 12, 0},
    {"far RETRAIN behind an ACK", FarFrame::kRetrainLate, 4, 586},
}};

const char* frame_name(FarFrame frame) { return frame == FarFrame::kMap ? "MAP" : "RETRAIN"; }

int frame_type(FarFrame frame) { return frame == FarFrame::kMap ? kSbMap : kSbRetrain; }

uint64_t reset_for_slot_cycle(uint64_t far_start, uint64_t delay, const SlotRound& round) {
  return far_start + delay + 1 - round.slot_cycle - round.cycles - kReleaseCycles;
}

struct RoundResult {
  int code = 1;
  uint64_t repair = 0;  // 0 when traffic never resumed
};

// PROBE
// The far MAP of the repair, from a run of the same seed without the reset
struct MapProbe {
  bool found = false;
  uint64_t up = 0;
  uint64_t cut = 0;
  SbFrame map;
  std::array<std::vector<SbFrame>, kEnds> frames;
};

MapProbe probe_map(const BenchOptions& options) {
  MapProbe probe;
  RepairSession session(options);
  if (!session.start(kTransmitter, kLogicalLane)) return probe;
  const std::vector<SbFrame>& far = session.log.frames[kReceiver];
  auto sent = [&] { return !far.empty() && far.back().start >= session.cut && far.back().type() == kSbMap; };
  probe.found = session.bench.run_until(sent, kSetupLimit);
  probe.up = session.up;
  probe.cut = session.cut;
  if (probe.found) probe.map = far.back();
  probe.frames = session.log.frames;
  return probe;
}

// ONE ROUND
RoundResult run_round(const BenchOptions& options, const SlotRound& round, int index, const char* name) {
  RoundResult result;
  std::string label = std::string(name) + " round " + std::to_string(index);
  uint64_t delay = static_cast<uint64_t>(options.sideband_delay);

  MapProbe probe;
  if (round.frame == FarFrame::kMap) {
    probe = probe_map(options);
    if (!probe.found) {
      std::printf("round %d: ERROR setup: the probe run shows no MAP of end %d within %llu cycles of the cut\n", index,
                  kReceiver, static_cast<unsigned long long>(kSetupLimit));
      return result;
    }
  }

  RepairSession session(options);
  Bench& bench = session.bench;
  Report& report = bench.report();
  ReceiverStep step(bench);
  ApbPort far_port(bench, kReceiver, ApbPort::kRemoteLimit);
  RepairWatch repaired(session, kTransmitter);
  RepairWatch watch(session, kTransmitter);
  if (!session.start(kTransmitter, kLogicalLane)) return {bench.finish(label.c_str()), 0};
  const std::vector<SbFrame>& own = session.log.frames[kTransmitter];
  const std::vector<SbFrame>& far = session.log.frames[kReceiver];

  // Reset cycle
  uint64_t reset_at = 0;
  uint64_t ack_start = 0;
  SbFrame response;
  if (round.frame == FarFrame::kMap) {
    if (session.up != probe.up || session.cut != probe.cut) {
      report.error(bench.time(), "setup: link up in cycle %llu and cut in %llu, the probe had %llu and %llu",
                   static_cast<unsigned long long>(session.up), static_cast<unsigned long long>(session.cut),
                   static_cast<unsigned long long>(probe.up), static_cast<unsigned long long>(probe.cut));
      return {bench.finish(label.c_str()), 0};
    }
    reset_at = reset_for_slot_cycle(probe.map.start, delay, round);
  } else {
    // Repaired map in use and both wires quiet for a slot
    repaired.arm(session.cut);
    if (!bench.run_until([&] { return repaired.resumed && session.log.idle(kSbSlot); }, kSetupLimit)) {
      report.error(bench.time(), "setup: no quiet sideband after the repair within %llu cycles of the cut",
                   static_cast<unsigned long long>(kSetupLimit));
      return {bench.finish(label.c_str()), 0};
    }
    reset_at = bench.time();
  }
  if (round.frame == FarFrame::kRetrainLate) {
    // The far end reads the reset end's ID, and the reset falls inside its ACK of the response
    uint64_t asked = bench.time();
    far_port.start(kRemoteBase + AGD_ID, false);
    auto answered = [&] { return !own.empty() && own.back().start > asked && own.back().type() == kSbRegResponse; };
    bool seen = bench.run_until(answered, kSetupLimit);
    uint64_t starts = session.log.starts[kReceiver];
    if (seen) seen = bench.run_until([&] { return session.log.starts[kReceiver] > starts; }, 2 * kSbSlot);
    if (!seen) {
      report.error(bench.time(), "setup: no register response of end %d and frame of end %d after it",
                   kTransmitter, kReceiver);
      return {bench.finish(label.c_str()), 0};
    }
    response = own.back();
    ack_start = bench.time();
    reset_at = reset_for_slot_cycle(ack_start + kSbSlot, delay, round);
    if (reset_at <= ack_start) {
      report.error(bench.time(), "setup: slot cycle %llu puts the reset before end %d's frame from cycle %llu",
                   static_cast<unsigned long long>(round.slot_cycle), kReceiver,
                   static_cast<unsigned long long>(ack_start));
      return {bench.finish(label.c_str()), 0};
    }
  }
  if (reset_at < bench.time()) {
    report.error(bench.time(), "setup: reset planned in cycle %llu, already past",
                 static_cast<unsigned long long>(reset_at));
    return {bench.finish(label.c_str()), 0};
  }

  watch.arm(reset_at);
  bench.reset_pulse(kTransmitter, reset_at, round.cycles);
  bench.run_until([&] { return !bench.pulse_pending(kTransmitter) && !bench.in_reset(kTransmitter); },
                  reset_at + round.cycles + 1 - bench.time());
  uint64_t released = bench.released_at(kTransmitter);
  uint64_t cycle_one = sb_cycle(released, 1);
  if (released != reset_at + round.cycles) {
    report.error(bench.time(), "setup: end %d released in cycle %llu, planned %llu", kTransmitter,
                 static_cast<unsigned long long>(released), static_cast<unsigned long long>(reset_at + round.cycles));
  }

  // Traffic back, and any HELLO sent again by then
  bench.run_until([&] { return watch.resumed != 0; }, kResumeLimit);
  if (watch.resumed) bench.wait_link_up(RepairSession::kBringUpCycles);
  uint64_t horizon = sb_cycle(released, kSbFirstStart) + kSbFrameClocks + sb_hello_timeout(true, kTimeout) + 2 * kSbSlot;
  if (bench.time() < horizon) bench.run(horizon - bench.time());

  // Setup: the planned cycles
  if (round.frame == FarFrame::kMap) {
    for (int end = 0; end < kEnds; end++) {
      if (!same_frames(probe.frames[end], session.log.frames[end], reset_at)) {
        report.error(bench.time(), "setup: end %d sideband frames before the reset differ from the probe's", end);
      }
    }
  }
  SbFrame ack;
  if (round.frame == FarFrame::kRetrainLate) {
    bool sent = first_from(far, ack_start, ack) && ack.start == ack_start;
    if (!sent || ack.type() != kSbAck || ack.acked_tag() != response.tag() || !ack.good()) {
      report.error(bench.time(), "setup: end %d frame from cycle %llu is not its ACK of end %d's register response "
                   "tag %d", kReceiver, static_cast<unsigned long long>(ack_start), kTransmitter, response.tag());
    } else if (ack.finish + delay < cycle_one) {
      report.error(bench.time(), "setup: end %d ACK from cycle %llu left end %d's sb_rx before cycle 1 (%llu)",
                   kReceiver, static_cast<unsigned long long>(ack.start), kTransmitter,
                   static_cast<unsigned long long>(cycle_one));
    }
    if (far_port.busy() || !far_port.result().ok() || far_port.result().data != AGD_ID_VALUE) {
      report.error(bench.time(), "setup: end %d REMOTE read of ID ended with %s, 0x%08x", kReceiver,
                   far_port.busy() ? "nothing" : apb_status_name(far_port.result().status), far_port.result().data);
    }
  }

  // Position: a far start bit in the first slot
  SbFrame slot;
  bool in_slot = false;
  for (const SbFrame& frame : far) {
    if (frame.start + delay < cycle_one) continue;
    slot = frame;
    in_slot = frame.start + delay < cycle_one + kSbSlot;
    break;
  }
  uint64_t pin = slot.start + delay;
  uint64_t slot_cycle = in_slot ? pin - cycle_one + 1 : 0;
  if (!in_slot) {
    report.error(bench.time(), "setup: no frame of end %d reached end %d's sb_rx in cycles 1 to 600 (%llu to %llu)",
                 kReceiver, kTransmitter, static_cast<unsigned long long>(cycle_one),
                 static_cast<unsigned long long>(cycle_one + kSbSlot - 1));
  } else {
    if (slot.type() != frame_type(round.frame)) {
      report.error(pin, "setup: end %d frame in the first slot is %s, expected %s", kReceiver, sb_name(slot.type()),
                   frame_name(round.frame));
    }
    if (session.rx_pin(kTransmitter, pin) != 0 || session.rx_pin(kTransmitter, pin - 1) != 1) {
      report.error(pin, "setup: no falling edge on end %d's sb_rx in cycle %llu", kTransmitter,
                   static_cast<unsigned long long>(pin));
    }
  }
  if (round.frame == FarFrame::kMap && in_slot && slot.start != probe.map.start) {
    report.error(pin, "setup: end %d MAP from cycle %llu, the probe had %llu", kReceiver,
                 static_cast<unsigned long long>(slot.start), static_cast<unsigned long long>(probe.map.start));
  }
  if (round.slot_cycle && in_slot && slot_cycle != round.slot_cycle) {
    report.error(pin, "setup: far start bit in cycle %llu of the first slot, planned %llu",
                 static_cast<unsigned long long>(slot_cycle), static_cast<unsigned long long>(round.slot_cycle));
  }

  // HELLO with just_reset in cycle 602, out_of_step set
  SbFrame hello;
  bool sent = first_from(own, released, hello);
  int hellos = 0;
  for (const SbFrame& frame : own) hellos += frame.start >= released && frame.type() == kSbHello;
  if (!sent) {
    report.error(bench.time(), "end %d sent no frame after its reset", kTransmitter);
  } else if (hello.type() != kSbHello || !hello.good() || !hello.just_reset()) {
    report.error(hello.start, "end %d first frame after reset is %s %016llx, expected HELLO with just_reset",
                 kTransmitter, sb_name(hello.type()), static_cast<unsigned long long>(hello.message));
  } else {
    uint64_t due = sb_cycle(released, kSbFirstStart);
    if (hello.start != due) {
      report.error(hello.start, "end %d HELLO from cycle %llu, expected %llu (cycle 602)", kTransmitter,
                   static_cast<unsigned long long>(hello.start), static_cast<unsigned long long>(due));
    }
    if (step.hello_out_of_step(kTransmitter, hello.start) != 1) {
      report.error(hello.start, "setup: end %d receiver in step from cycle %llu, so a HELLO from %llu is not due with "
                   "out_of_step", kTransmitter,
                   static_cast<unsigned long long>(step.in_step_from(kTransmitter, hello.start)),
                   static_cast<unsigned long long>(hello.start));
    }
    if (!hello.out_of_step()) {
      report.error(hello.start, "end %d HELLO from cycle %llu has out_of_step clear after a far start bit in its "
                   "cycle %llu", kTransmitter, static_cast<unsigned long long>(hello.start),
                   static_cast<unsigned long long>(slot_cycle));
    }
  }
  if (hellos != 1) report.error(bench.time(), "end %d sent %d HELLO frames after its reset", kTransmitter, hellos);

  // Far hold after the out-of-step HELLO
  uint64_t arrival = 0;
  SbHold hold;
  if (sent && hello.type() == kSbHello && hello.out_of_step()) {
    arrival = hello.start + delay + kSbFrameClocks;
    hold = sb_hold(far, arrival, 0);
    check_hold(bench, hold, kReceiver, arrival, label.c_str());
    if (hold.found) {
      SbFrame next;
      first_from(far, arrival, next);
      if (next.type() != kSbAck || !next.good() || next.acked_tag() != hello.tag() || !next.bits(4, 4)) {
        report.error(next.start, "end %d first frame after the HELLO arrived is %s %016llx, expected the ACK of the "
                     "HELLO", kReceiver, sb_name(next.type()), static_cast<unsigned long long>(next.message));
      }
    }
  }

  // Traffic back on a map without the cut lane
  result.repair = check_resumed(report, watch, kTransmitter, session.lane, released, bench.time(), kResumeLimit);

  std::printf("round %d (%s): lane %d of end %d cut in cycle %llu, end %d rst_n low in cycles %llu to %llu (cycle 1 "
              "is %llu); end %d %s from cycle %llu, start bit at sb_rx in cycle %llu of the first slot; HELLO from "
              "%llu, out_of_step %d; ACK of it %lld cycles after the HELLO arrived (%llu high before it); repair %llu "
              "cycles from the end of the reset, on epoch %d mask %010llx\n", index, round.name, session.lane,
              kTransmitter, static_cast<unsigned long long>(session.cut), kTransmitter,
              static_cast<unsigned long long>(reset_at), static_cast<unsigned long long>(released - 1),
              static_cast<unsigned long long>(cycle_one), kReceiver, sb_name(slot.type()),
              static_cast<unsigned long long>(slot.start), static_cast<unsigned long long>(slot_cycle),
              static_cast<unsigned long long>(hello.start), sent ? hello.out_of_step() : -1,
              hold.found ? static_cast<long long>(hold.start) - static_cast<long long>(arrival) : -1ll,
              static_cast<unsigned long long>(hold.run), static_cast<unsigned long long>(result.repair),
              watch.map.epoch, static_cast<unsigned long long>(watch.map.mask));
  if (report.errors()) print_frames_since_cut(session);

  if (bench.link_up()) bench.run(kTailCycles);
  result.code = bench.finish(label.c_str());
  return result;
}

// TEST
// Lane 5 of B's transmit map is cut and B is reset while a far frame reaches B's sb_rx in its
// first slot, before its receiver is in step: A's MAP of the repair, A's RETRAIN once B's lanes go
// dark, and that RETRAIN held to the slot boundary by A's ACK of B's register response.
int test_reset_first_slot(BenchOptions& options) {
  const char* name = "hazard_reset_first_slot";
  int failed = 0;
  uint64_t worst = 0;
  bool resumed = true;
  for (size_t index = 0; index < kRounds.size(); index++) {
    RoundResult result = run_round(options, kRounds[index], static_cast<int>(index), name);
    failed += result.code != 0;
    worst = std::max(worst, result.repair);
    resumed = resumed && result.repair;
  }
  std::printf("%s: %zu rounds, %d failed, worst repair %llu cycles from the end of the reset\n", name, kRounds.size(),
              failed, static_cast<unsigned long long>(worst));
  Report summary;
  summary.measure("reset_first_slot_worst", static_cast<double>(worst), "cycles", "<= 7844",
                  resumed && worst <= kResetRepairBound);
  return failed || summary.errors() ? 1 : 0;
}

}  // namespace

LinkTestEntry hazard_reset_first_slot_entry("hazard_reset_first_slot", test_reset_first_slot);

}  // namespace agd
