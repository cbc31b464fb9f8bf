#include <array>
#include <cstdio>
#include <vector>

#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kRepairLimit = 30000;
constexpr uint32_t kStateActive = 4;
constexpr int kCutLane = 7;  // logical lane, present at every width

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

uint32_t rx_state(uint32_t status) { return (status & AGD_STATUS_RX_STATE_MASK) >> AGD_STATUS_RX_STATE_SHIFT; }
uint32_t tx_state(uint32_t status) { return (status & AGD_STATUS_TX_STATE_MASK) >> AGD_STATUS_TX_STATE_SHIFT; }

// Both directions of both ends ACTIVE again
bool wait_active(Bench& bench, ApbPair& apb, uint64_t timeout) {
  uint64_t limit = bench.time() + timeout;
  while (bench.time() < limit) {
    bool active = true;
    for (int end = 0; end < kEnds && active; end++) {
      uint32_t status = apb[end].read_ok(AGD_STATUS);
      active = rx_state(status) == kStateActive && tx_state(status) == kStateActive;
    }
    if (active) return true;
    bench.run(50);
  }
  return false;
}

// Cycles from a cut until the first sequenced flit striped without the cut lane reaches the far end
struct RepairWatch {
  uint64_t cut_time = 0;
  uint64_t resume_time = 0;
  bool armed = false;
  int lane = -1;  // physical lane
};

void watch_repair(Bench& bench, int transmitter, RepairWatch& watch) {
  bench.checker().on_sequenced = [&bench, transmitter, &watch, previous = bench.checker().on_sequenced](
                                     const FlitSeen& seen, bool first) {
    if (previous) previous(seen, first);
    if (seen.end != transmitter || !watch.armed || watch.resume_time) return;
    if (seen.map.contains(watch.lane)) return;
    watch.resume_time = seen.time + bench.options().delay[transmitter];
  };
}

void cut(Bench& bench, int transmitter, RepairWatch& watch) {
  watch.lane = bench.monitor(transmitter).map().phys[kCutLane];
  bench.channel(transmitter).lane(watch.lane).set_fault(LaneFault::kCutLow, 0);
  watch.cut_time = bench.time();
  watch.armed = true;
}

// Waits for the repair, prints its MEASURE line and restores the lane
bool measure_repair(Bench& bench, int transmitter, RepairWatch& watch, const char* label) {
  bench.run_until([&watch] { return watch.resume_time != 0; }, kRepairLimit);
  if (!watch.resume_time) {
    bench.report().error(bench.time(), "%s: no flit striped without lane %d within %llu cycles", label, watch.lane,
                         static_cast<unsigned long long>(kRepairLimit));
    bench.report().measure(label, static_cast<double>(kRepairLimit), "cycles", "<= 5000", false);
    return false;
  }
  double cycles = static_cast<double>(watch.resume_time - watch.cut_time);
  bench.report().measure(label, cycles, "cycles", "<= 5000", cycles <= 5000);
  bench.channel(transmitter).lane(watch.lane).set_fault(LaneFault::kNone);
  return true;
}

// POISON
// Records the poisoned flits at the transmit pins of end 0
struct PoisonWatch {
  explicit PoisonWatch(Bench& bench) {
    bench.monitor(0).on_flit.push_back([this](const FlitSeen& seen) {
      if (seen.poisoned) times.push_back(seen.time);
    });
  }
  std::vector<uint64_t> times;
};

enum class PoisonFault { kFarRetrain, kNearRetrain, kBothRetrain, kLaneCut };

// One poison request from end 0, and a fault that starts once the poisoned flit has left the pins
// and before it reaches end 1. The far end must count exactly one CRC error for the poison.
int run_poison(BenchOptions& options, PoisonFault fault, const char* name) {
  options.max_skew = fault == PoisonFault::kLaneCut ? 0 : 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  PoisonWatch poisoned(bench);
  RepairWatch repair;
  watch_repair(bench, 0, repair);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish(name);
  bench.run(3000);

  // Setup
  apb[1].read_ok(AGD_CRC_ERRORS);
  uint64_t replays = bench.checker().stats(0).replayed_flits;
  bench.monitor(0).bad_crc_allowed = 2;
  apb[0].write_ok(AGD_CMD, AGD_CMD_POISON);
  if (!bench.run_until([&poisoned] { return !poisoned.times.empty(); }, 2000)) {
    bench.report().error(bench.time(), "%s: no poisoned flit at the pins of end 0", name);
    return bench.finish(name);
  }
  uint64_t sent = poisoned.times.front();
  uint64_t arrival = sent + static_cast<uint64_t>(bench.options().delay[0]);

  // Fault with the flit in flight
  switch (fault) {
    case PoisonFault::kFarRetrain: {
      apb[1].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
      uint32_t status = apb[1].read_ok(AGD_STATUS);
      if (rx_state(status) == kStateActive || bench.time() >= arrival) {
        bench.report().error(bench.time(), "%s: end 1 receiver state %u at cycle %llu, the flit arrives at %llu", name,
                             rx_state(status), static_cast<unsigned long long>(bench.time()),
                             static_cast<unsigned long long>(arrival));
      }
      break;
    }
    case PoisonFault::kNearRetrain: {
      apb[0].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
      uint32_t status = apb[0].read_ok(AGD_STATUS);
      if (tx_state(status) == kStateActive || bench.time() >= arrival) {
        bench.report().error(bench.time(), "%s: end 0 transmitter state %u at cycle %llu, the flit arrives at %llu",
                             name, tx_state(status), static_cast<unsigned long long>(bench.time()),
                             static_cast<unsigned long long>(arrival));
      }
      break;
    }
    case PoisonFault::kBothRetrain: {
      // B leaves ACTIVE before the flit arrives and drops it unchecked, and A is still ACTIVE
      // when its own CMD.retrain is taken, because B's retrain request has not reached it.
      uint64_t rows = bench.monitor(0).retrain_rows;
      apb[1].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
      uint64_t near_rows = bench.monitor(0).retrain_rows - rows;
      apb[0].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
      uint32_t status = apb[1].read_ok(AGD_STATUS);
      if (rx_state(status) == kStateActive || bench.time() >= arrival || near_rows != 0) {
        bench.report().error(bench.time(), "%s: end 1 receiver state %u at cycle %llu, the flit arrives at %llu, "
                             "%llu retrain rows at end 0 before its CMD.retrain", name, rx_state(status),
                             static_cast<unsigned long long>(bench.time()), static_cast<unsigned long long>(arrival),
                             static_cast<unsigned long long>(near_rows));
      }
      break;
    }
    case PoisonFault::kLaneCut:
      // The cut reaches B 20 cycles ahead of the poisoned flit. The lane FIFO starves, B stops
      // framing and retrains, and the poisoned flit is dropped unchecked. Cut a cycle before the
      // flit arrives, the flit ahead of it is padded as bad at the flush and counts a CRC error too.
      bench.run_until([&bench, arrival] { return bench.time() + 20 >= arrival; }, 2 * kRepairLimit);
      cut(bench, 0, repair);
      measure_repair(bench, 0, repair, "poison_lane_cut_repair");
      break;
  }

  // Outcome
  if (!wait_active(bench, apb, kRepairLimit)) {
    bench.report().error(bench.time(), "%s: link not ACTIVE again within %llu cycles", name,
                         static_cast<unsigned long long>(kRepairLimit));
    return bench.finish(name);
  }
  bench.run(4000);
  uint32_t errors = apb[1].read_ok(AGD_CRC_ERRORS);
  uint64_t replayed = bench.checker().stats(0).replayed_flits - replays;
  std::printf("%s: poisoned flit left the pins at %llu, %zu poisoned flits and %llu repeats at the pins, "
              "far CRC_ERRORS %u, %llu flits replayed\n",
              name, static_cast<unsigned long long>(sent), poisoned.times.size(),
              static_cast<unsigned long long>(bench.monitor(0).repeats), errors,
              static_cast<unsigned long long>(replayed));
  if (errors != 1) bench.report().error(bench.time(), "%s: far end counted %u CRC errors, expected 1", name, errors);
  if (replayed == 0) bench.report().error(bench.time(), "%s: no flit replayed", name);
  bench.monitor(0).bad_crc_allowed = 0;
  return bench.finish(name);
}

int test_poison_far_retrain(BenchOptions& options) {
  return run_poison(options, PoisonFault::kFarRetrain, "poison_far_retrain");
}

int test_poison_near_retrain(BenchOptions& options) {
  return run_poison(options, PoisonFault::kNearRetrain, "poison_near_retrain");
}

int test_poison_both_retrain(BenchOptions& options) {
  return run_poison(options, PoisonFault::kBothRetrain, "poison_both_retrain");
}

int test_poison_lane_cut(BenchOptions& options) {
  return run_poison(options, PoisonFault::kLaneCut, "poison_lane_cut");
}

// POISON CHECKED, THEN A FAR RETRAIN
// Rounds of CMD.poison at A and CMD.retrain at B, with the write started a given number of cycles
// after the poisoned flit's last row reaches B's pins. The offsets step through the round trip, one
// cycle apart where B checks the flit and both directions can retrain before its NAK leaves B.
// Each round must count exactly one CRC error at B, put exactly one poisoned copy of the flit on
// A's pins and resend the flit. The resent copy may be a repeat, which B takes as good once it
// has counted the poisoned copy.
constexpr uint32_t kPoisonedCrc = 0xffffffffu;  // CRC field XOR the CRC
constexpr uint32_t kRepeatCrc = 0xffff0000u;

struct PoisonRound {
  int seq = -1;
  uint64_t sent = 0;
  int poisoned = 0;
  int repeats = 0;
  int clean = 0;               // good copies of the seq after the poisoned one
  int other = 0;               // copies with any other CRC
  bool wrapped = false;        // a new flit took the seq again
  uint64_t nak_time = 0;       // B's first trailer naming the seq before it
  uint64_t far_unmapped = 0;   // B's lanes leave the map for the retrain
  bool open = false;
};

int test_poison_far_retrain_checked(BenchOptions& options) {
  const char* name = "poison_far_retrain_checked";
  std::vector<int> offsets;
  for (int offset = 0; offset <= 16; offset++) offsets.push_back(offset);
  for (int offset : {20, 24, 32, 48, 64, 80}) offsets.push_back(offset);
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  PoisonRound round;

  bench.checker().sequenced_listeners.push_back([&round](const FlitSeen& seen, bool first) {
    if (!round.open || seen.end != 0 || round.wrapped) return;
    if (round.seq < 0 && seen.crc_xor == kPoisonedCrc) {
      round.seq = seen.trailer.seq;
      round.sent = seen.time;
    } else if (first && seen.trailer.seq == round.seq) {
      round.wrapped = true;
      return;
    }
    if (round.seq < 0 || seen.trailer.seq != round.seq) return;
    if (seen.crc_ok) {
      round.clean++;
    } else if (seen.crc_xor == kPoisonedCrc) {
      round.poisoned++;
    } else if (seen.crc_xor == kRepeatCrc) {
      round.repeats++;
    } else {
      round.other++;
    }
  });
  bench.monitor(1).on_flit.push_back([&round](const FlitSeen& seen) {
    if (!round.open || round.seq < 0 || round.nak_time || !seen.crc_ok) return;
    if (seen.trailer.nak && seen.trailer.ack_seq == (round.seq + kSeqMod - 1) % kSeqMod) round.nak_time = seen.time;
  });
  bench.monitor(1).on_unmapped.push_back([&round](uint64_t time) {
    if (round.open && round.sent && !round.far_unmapped) round.far_unmapped = time;
  });

  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish(name);
  bench.run(3000);

  int windows = 0;
  for (int offset : offsets) {
    round = PoisonRound();
    round.open = true;
    apb[1].read_ok(AGD_CRC_ERRORS);
    bench.monitor(0).bad_crc_allowed = 2;
    apb[0].write_ok(AGD_CMD, AGD_CMD_POISON);
    if (!bench.run_until([&round] { return round.seq >= 0; }, 2000)) {
      bench.report().error(bench.time(), "offset %d: no poisoned flit at the pins of end 0", offset);
      break;
    }

    // Retrain at B with the flit at B's pins for offset cycles
    uint64_t arrival = round.sent + static_cast<uint64_t>(bench.options().delay[0]);
    uint64_t start = arrival + static_cast<uint64_t>(offset);
    if (bench.time() > start) {
      bench.report().error(bench.time(), "offset %d: cycle %llu already past the start %llu", offset,
                           static_cast<unsigned long long>(bench.time()), static_cast<unsigned long long>(start));
    }
    bench.run_until([&bench, start] { return bench.time() >= start; }, 1000);
    apb[1].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
    uint64_t written = bench.time();
    uint64_t round_trip = round.sent + static_cast<uint64_t>(bench.options().delay[0] + bench.options().delay[1]);
    if (written >= round_trip) {
      bench.report().error(bench.time(), "offset %d: CMD.retrain at B ended at %llu, after the round trip (%llu)", offset,
                           static_cast<unsigned long long>(written), static_cast<unsigned long long>(round_trip));
    }

    if (!wait_active(bench, apb, kRepairLimit)) {
      bench.report().error(bench.time(), "offset %d: link not ACTIVE again within %llu cycles", offset,
                           static_cast<unsigned long long>(kRepairLimit));
      break;
    }
    bench.run(4000);
    round.open = false;
    uint32_t errors = apb[1].read_ok(AGD_CRC_ERRORS);

    // The NAK left B ahead of its retrain rows, or B retrained with the NAK still unsent
    bool nak_first = round.nak_time && (!round.far_unmapped || round.nak_time < round.far_unmapped);
    windows += written > arrival && !nak_first;
    std::printf("offset %d: seq %d sent at %llu, CMD.retrain at B done %llu cycles after the flit reached B, NAK %s, "
                "B's CRC_ERRORS %u; copies of the seq at A: %d poisoned, %d repeat, %d good, %d other\n",
                offset, round.seq, static_cast<unsigned long long>(round.sent),
                static_cast<unsigned long long>(written - arrival),
                nak_first ? "ahead of B's retrain rows" : "not sent before B's retrain rows", errors, round.poisoned,
                round.repeats, round.clean, round.other);
    if (errors != 1) {
      bench.report().error(bench.time(), "offset %d: far end counted %u CRC errors for one poison, expected 1", offset,
                           errors);
    }
    if (round.poisoned != 1 || round.other != 0) {
      bench.report().error(bench.time(), "offset %d: %d poisoned copies and %d with another bad CRC of seq %d, expected "
                           "one poisoned copy", offset, round.poisoned, round.other, round.seq);
    }
    if (round.repeats > 1) {
      bench.report().error(bench.time(), "offset %d: %d repeats of seq %d after one retrain", offset, round.repeats,
                           round.seq);
    }
    if (round.repeats + round.clean == 0) {
      bench.report().error(bench.time(), "offset %d: seq %d never resent", offset, round.seq);
    }
  }
  bench.monitor(0).bad_crc_allowed = 0;

  // A check that never met its case fails
  std::printf("%d rounds retrained B after the flit reached it and before its NAK left\n", windows);
  if (windows == 0) {
    bench.report().error(bench.time(), "setup: no round retrained B after the flit reached it and before its NAK left");
  }
  return bench.finish(name);
}

// SIDEBAND PRIORITY
// A lane cut right after a COMMIT, while the CFG messages hold the sideband
int test_repair_after_commit(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  RepairWatch repair;
  watch_repair(bench, 0, repair);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("repair_after_commit");
  bench.run(3000);

  apb[0].write_ok(AGD_SHADOW_CTRL, AGD_STACK_COH | AGD_STACK_STREAM);
  apb[0].write_ok(AGD_COMMIT, 1);
  cut(bench, 0, repair);
  measure_repair(bench, 0, repair, "repair_after_commit");

  // The stack switch completes as well
  bool switched = bench.run_until([&] { return (apb[0].read_ok(AGD_CFG_STATUS) & 1u) == 0; }, 20000);
  if (!switched) bench.report().error(bench.time(), "COMMIT still pending after the repair");
  bench.run(3000);
  return bench.finish("repair_after_commit");
}

// Sideband frames of both wires from a given cycle on, type and tag by the cycle of their last
// message bit
void print_sideband(Bench& bench, uint64_t from, uint64_t to) {
  for (int end = 0; end < kEnds; end++) {
    const SidebandWire& wire = bench.sideband(end);
    uint64_t offset = bench.time() - wire.steps();
    for (const auto& frame : wire.frames) {
      uint64_t time = frame.second + offset;
      if (time < from || time > to) continue;
      std::printf("sideband %d to %d: type %2u tag %2u, message ends %lld cycles after the cut\n", end, 1 - end,
                  static_cast<unsigned>(frame.first & 0xF), static_cast<unsigned>((frame.first >> 4) & 0xF),
                  static_cast<long long>(time) - static_cast<long long>(from));
    }
  }
}

// The receiving end of the cut direction commits, so its CFG propose takes the sideband a few
// cycles before the link manager asks for it, as in the soak. The CFG propose of a disable waits
// until the end's own messages of the stack have landed, so the lane is cut as its frame starts.
int test_repair_commit_queued(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  RepairWatch repair;
  watch_repair(bench, 0, repair);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("repair_commit_queued");
  bench.run(3000);

  apb[1].write_ok(AGD_SHADOW_CTRL, AGD_STACK_COH | AGD_STACK_STREAM);
  apb[1].write_ok(AGD_COMMIT, 1);
  if (!bench.run_until([&] { return !bench.sideband_tx(1); }, 20000)) {
    bench.report().error(bench.time(), "setup: B sent no CFG propose after the COMMIT");
  }
  cut(bench, 0, repair);
  measure_repair(bench, 0, repair, "repair_commit_queued");
  print_sideband(bench, repair.cut_time, repair.resume_time ? repair.resume_time : bench.time());

  // The stack switch completes at both ends
  bool switched = bench.run_until(
      [&] {
        if (bench.time() % 64 != 0) return false;
        return (apb[0].read_ok(AGD_CFG_STATUS) & 1u) == 0 && (apb[1].read_ok(AGD_CFG_STATUS) & 1u) == 0;
      },
      20000);
  if (!switched) bench.report().error(bench.time(), "COMMIT at end 1 still pending after the repair");
  for (int end = 0; end < kEnds; end++) {
    uint32_t ctrl = apb[end].read_ok(AGD_CTRL);
    if ((ctrl & AGD_CTRL_STACK_ENABLE_MASK) != (AGD_STACK_COH | AGD_STACK_STREAM)) {
      bench.report().error(bench.time(), "end %d CTRL 0x%08x after the COMMIT", end, ctrl);
    }
  }
  bench.run(3000);
  return bench.finish("repair_commit_queued");
}

// A lane cut while both ends keep a remote register read in flight all the time
int test_repair_remote_burst(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  RepairWatch repair;
  watch_repair(bench, 0, repair);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("repair_remote_burst");
  bench.run(3000);

  std::array<uint64_t, kEnds> reads{};
  std::array<uint64_t, kEnds> failures{};
  std::array<bool, kEnds> started{};
  auto collect = [&](int end) {
    ApbPort& port = apb[end];
    if (!started[end] || !port.poll()) return;
    const ApbResult& done = port.result();
    reads[end]++;
    if (!done.ok() || done.data != kIdValue) failures[end]++;
    started[end] = false;
  };
  auto keep_reading = [&] {
    for (int end = 0; end < kEnds; end++) {
      collect(end);
      if (!started[end]) {
        apb[end].start(kRemoteBase + AGD_ID, false);
        started[end] = true;
      }
    }
  };
  for (int end = 0; end < kEnds; end++) apb[end].set_limit(ApbPort::kRemoteLimit);

  // Remote traffic under way, then the cut
  uint64_t start = bench.time();
  while (bench.time() < start + 3000) {
    keep_reading();
    bench.run(1);
  }
  cut(bench, 0, repair);
  while (!repair.resume_time && bench.time() < repair.cut_time + kRepairLimit) {
    keep_reading();
    bench.run(1);
  }
  measure_repair(bench, 0, repair, "repair_remote_burst");
  while (started[0] || started[1]) {
    for (int end = 0; end < kEnds; end++) collect(end);
    bench.run(1);
  }

  std::printf("remote reads: end 0 %llu, end 1 %llu\n", static_cast<unsigned long long>(reads[0]),
              static_cast<unsigned long long>(reads[1]));
  for (int end = 0; end < kEnds; end++) {
    if (reads[end] < 3) bench.report().error(bench.time(), "end %d: only %llu remote reads", end,
                                             static_cast<unsigned long long>(reads[end]));
    if (failures[end]) bench.report().error(bench.time(), "end %d: %llu remote reads failed", end,
                                            static_cast<unsigned long long>(failures[end]));
  }
  bench.run(3000);
  return bench.finish("repair_remote_burst");
}

// COUNTERS
// The valid of a spare outside the map falls every other cycle, one valid-drop error each time, so
// its 16-bit LANE_ERR saturates in about 131,000 cycles without touching the flits. Poisoned flits
// give an exact count of CRC errors.
int test_counters_saturate(BenchOptions& options) {
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.8, 0.0);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("counters_saturate");
  bench.run(2000);

  // LANE_ERR of the spare
  const int spare = kPhysLanes - 1;
  const uint32_t lane_max = AGD_LANE_ERR_MAX;
  if (bench.monitor(0).map().contains(spare)) {
    bench.report().error(bench.time(), "lane %d is in the map of end 0", spare);
    return bench.finish("counters_saturate");
  }
  bool toggling = true;
  bench.on_cycle.push_back([&bench, &toggling, spare] {
    if (!toggling) return;
    bool cut = (bench.time() & 1) != 0;
    bench.channel(0).lane(spare).set_fault(cut ? LaneFault::kCutLow : LaneFault::kNone);
  });
  apb[1].read_ok(AGD_LANE_ERR(spare));
  bench.run(1000);
  uint32_t rate = apb[1].read_ok(AGD_LANE_ERR(spare));
  if (rate < 400) {
    bench.report().error(bench.time(), "LANE_ERR[%d] counted %u in 1,000 cycles of valid drops", spare, rate);
    return bench.finish("counters_saturate");
  }
  uint64_t fill = (static_cast<uint64_t>(lane_max) * 1000 / rate) * 5 / 4;
  bench.run(fill);
  uint32_t saturated = apb[1].read_ok(AGD_LANE_ERR(spare));
  uint32_t after = apb[1].read_ok(AGD_LANE_ERR(spare));
  std::printf("LANE_ERR[%d]: %u in 1,000 cycles, %u after %llu more, %u on the next read\n", spare, rate, saturated,
              static_cast<unsigned long long>(fill), after);
  if (saturated != lane_max) {
    bench.report().error(bench.time(), "LANE_ERR[%d] read 0x%x, expected saturation at 0x%x", spare, saturated,
                         lane_max);
  }
  if (after >= 64) bench.report().error(bench.time(), "LANE_ERR[%d] read %u right after a clearing read", spare, after);
  toggling = false;
  bench.channel(0).lane(spare).set_fault(LaneFault::kNone);
  bench.run(200);
  apb[1].read_ok(AGD_LANE_ERR(spare));
  bench.run(500);
  uint32_t quiet = apb[1].read_ok(AGD_LANE_ERR(spare));
  if (quiet != 0) bench.report().error(bench.time(), "LANE_ERR[%d] read %u with the fault removed", spare, quiet);

  // CRC_ERRORS, one per poison
  const int kPoisons = 40;
  apb[1].read_ok(AGD_CRC_ERRORS);
  for (int i = 0; i < kPoisons; i++) {
    bench.monitor(0).bad_crc_allowed = 1;
    apb[0].write_ok(AGD_CMD, AGD_CMD_POISON);
    bench.run(1000);
  }
  uint32_t errors = apb[1].read_ok(AGD_CRC_ERRORS);
  uint32_t cleared = apb[1].read_ok(AGD_CRC_ERRORS);
  std::printf("CRC_ERRORS after %d poisons: %u, then %u\n", kPoisons, errors, cleared);
  if (errors != kPoisons) bench.report().error(bench.time(), "CRC_ERRORS read %u after %d poisons", errors, kPoisons);
  if (cleared != 0) bench.report().error(bench.time(), "CRC_ERRORS read %u after a clearing read", cleared);
  bench.monitor(0).bad_crc_allowed = 0;
  return bench.finish("counters_saturate");
}

LinkTestEntry poison_far_retrain_entry("poison_far_retrain", test_poison_far_retrain);
LinkTestEntry poison_near_retrain_entry("poison_near_retrain", test_poison_near_retrain);
LinkTestEntry poison_both_retrain_entry("poison_both_retrain", test_poison_both_retrain);
LinkTestEntry poison_lane_cut_entry("poison_lane_cut", test_poison_lane_cut);
LinkTestEntry poison_far_retrain_checked_entry("poison_far_retrain_checked", test_poison_far_retrain_checked);
LinkTestEntry repair_after_commit_entry("repair_after_commit", test_repair_after_commit);
LinkTestEntry repair_remote_burst_entry("repair_remote_burst", test_repair_remote_burst);
LinkTestEntry repair_commit_queued_entry("repair_commit_queued", test_repair_commit_queued);
LinkTestEntry counters_saturate_entry("counters_saturate", test_counters_saturate);

}  // namespace

}  // namespace agd
