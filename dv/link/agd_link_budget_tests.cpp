#include <algorithm>
#include <cstdio>
#include <vector>

#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kRepairLimit = 30000;
constexpr double kRepairTarget = 5000;
constexpr int kCutLane = 7;  // logical lane, present at every width
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

// REPAIR WATCH
// Cycles from a cut until the first sequenced flit striped over neither the cut lane nor a lane
// to avoid reaches the far end
struct RepairWatch {
  int transmitter = 0;
  int lane = -1;        // cut physical lane
  int avoid = -1;       // physical lane that cannot carry flits either, or -1
  uint64_t cut_time = 0;
  uint64_t resume_time = 0;
  bool armed = false;
};

void watch_repair(Bench& bench, RepairWatch& watch) {
  bench.checker().sequenced_listeners.push_back([&bench, &watch](const FlitSeen& seen, bool) {
    if (seen.end != watch.transmitter || !watch.armed || watch.resume_time) return;
    if (seen.map.contains(watch.lane)) return;
    if (watch.avoid >= 0 && seen.map.contains(watch.avoid)) return;
    watch.resume_time = seen.time + static_cast<uint64_t>(bench.options().delay[watch.transmitter]);
  });
}

void cut(Bench& bench, RepairWatch& watch) {
  watch.lane = bench.monitor(watch.transmitter).map().phys[kCutLane];
  bench.channel(watch.transmitter).lane(watch.lane).set_fault(LaneFault::kCutLow, 0);
  watch.cut_time = bench.time();
  watch.armed = true;
}

// SIDEBAND FRAMES
constexpr int kFrameClocks = 592;
constexpr int kSlotClocks = 600;  // frame and one idle bit time
constexpr int kLastBitClock = 4 + 8 * 64;  // sample of message bit 64 after the falling edge
constexpr int kTypeRetrain = 3;
constexpr int kTypeMap = 4;
constexpr int kTypeRead = 7;
constexpr int kTypeResponse = 9;
constexpr int kTypeAck = 10;

struct Frame {
  int type = 0;
  int64_t start = -1;  // falling edge of the start bit at the sending pin, cycles after the cut
  int64_t end = -1;    // end of the stop bit there
};

std::vector<Frame> frames_after(Bench& bench, int transmitter, uint64_t from) {
  std::vector<Frame> frames;
  const SidebandWire& wire = bench.sideband(transmitter);
  int64_t offset = static_cast<int64_t>(bench.time()) - static_cast<int64_t>(wire.steps());
  for (const auto& seen : wire.frames) {
    Frame frame;
    frame.type = static_cast<int>(seen.first & 0xf);
    frame.start = static_cast<int64_t>(seen.second) + offset - kLastBitClock - static_cast<int64_t>(from);
    frame.end = frame.start + kFrameClocks;
    if (frame.start >= 0) frames.push_back(frame);
  }
  return frames;
}

const Frame* first_frame(const std::vector<Frame>& frames, int type, int64_t after) {
  for (const Frame& frame : frames) {
    if (frame.type == type && frame.start >= after) return &frame;
  }
  return nullptr;
}

// SPARE STUCK ON ITS MARKER WORD
// The first spare of A to B holds the spare marker word that A sent on it in a marker row of
// ACTIVE, so B sees that valid word with the lane's own physical number in every cycle. The PRBS
// checker skips such a word, yet a stuck lane must never pass the PRBS test, so the lane must
// count errors and stay out of the map that the next repair computes. A cut of logical lane 7
// then needs a spare. In the default bench the second spare takes the place, within the repair
// target. In the small bench the stuck lane is the only spare, so B's receive direction must go
// to LINK_DOWN with cause 2 without putting the spare in a map, and CMD clear_failed with
// retrain at B brings it back once the cut lane is mended.
struct StuckSpare {
  int lane = -1;
  bool armed = false;
  bool stuck = false;
  uint64_t sent = 0;  // marker row at A's pins
  uint64_t due = 0;   // the same word leaves the channel
  uint32_t word = 0;
};

int test_spare_stuck_marker(BenchOptions& options) {
  const char* name = "review_spare_stuck_marker";
  Bench bench(options);
  ApbPair apb(bench);
  StuckSpare spare;
  spare.lane = kNumLanes;
  RepairWatch repair;
  repair.transmitter = 0;
  repair.avoid = spare.lane;
  watch_repair(bench, repair);

  // Maps of A to B at A's pins from the cut on, and the cycles A's lanes leave them
  std::vector<MarkerRow> maps;
  std::vector<uint64_t> unmapped;
  bench.monitor(0).on_unmapped.push_back([&](uint64_t time) {
    if (repair.armed) unmapped.push_back(time);
  });
  bench.monitor(0).on_marker.push_back([&](const MarkerRow& row) {
    if (row.consistent && row.new_map && repair.armed) maps.push_back(row);
    if (!spare.armed || spare.due || !row.consistent || row.map.contains(spare.lane)) return;
    uint64_t live = bench.tx_valid(0) & bench.tx_lane_enable(0);
    if (!((live >> spare.lane) & 1u)) return;
    spare.word = Marker::encode(spare.lane, true, row.map.epoch, row.rx_epoch, row.rx_ready);
    spare.sent = row.time;
    spare.due = row.time + static_cast<uint64_t>(bench.channel(0).lane(spare.lane).delay());
  });
  bench.on_cycle.push_back([&] {
    if (!spare.due || spare.stuck || bench.time() < spare.due) return;
    bench.channel(0).lane(spare.lane).set_fault(LaneFault::kStuck, spare.word);
    spare.stuck = true;
  });

  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish(name);
  bench.run(3000);
  const LaneMap& start = bench.monitor(0).map();
  uint64_t lowest = (1ull << kNumLanes) - 1;
  if (start.width != kNumLanes || start.mask != lowest) {
    bench.report().error(bench.time(), "setup: A to B map x%d mask %010llx, expected the lowest %d lanes", start.width,
                         static_cast<unsigned long long>(start.mask), kNumLanes);
    return bench.finish(name);
  }

  // Stuck on the marker word
  apb[1].read_ok(AGD_LANE_ERR(spare.lane));
  spare.armed = true;
  if (!bench.run_until([&] { return spare.stuck; }, 20000)) {
    bench.report().error(bench.time(), "setup: no marker row at A's pins with lane %d outside the map", spare.lane);
    return bench.finish(name);
  }
  std::printf("lane %d stuck at %08x from cycle %llu, the spare marker word A sent in cycle %llu\n", spare.lane,
              spare.word, static_cast<unsigned long long>(spare.due), static_cast<unsigned long long>(spare.sent));
  bench.run(3000);
  uint32_t count = apb[1].read_ok(AGD_LANE_ERR(spare.lane));
  std::printf("B's LANE_ERR[%d] %u in the 3,000 cycles after the lane stuck\n", spare.lane, count);
  if (count < 1 || count > 8) {
    bench.report().error(bench.time(), "B's LANE_ERR[%d] read %u for a stuck spare, expected 1 to 8", spare.lane,
                         count);
  }

  // Cut that needs a spare
  apb[1].read_ok(AGD_RETRAINS);
  cut(bench, repair);
  std::printf("logical lane %d (physical %d) of A to B cut in cycle %llu\n", kCutLane, repair.lane,
              static_cast<unsigned long long>(repair.cut_time));

  if (kSmall) {
    uint32_t status = 0;
    bool down = bench.run_until(
        [&] {
          if (bench.time() % 200 != 0) return false;
          status = apb[1].read_ok(AGD_STATUS);
          return field(status, AGD_STATUS_RX_STATE_MASK, AGD_STATUS_RX_STATE_SHIFT) == AGD_STATE_LINK_DOWN;
        },
        60000);
    uint32_t cause = field(status, AGD_STATUS_DOWN_CAUSE_MASK, AGD_STATUS_DOWN_CAUSE_SHIFT);
    std::printf("B rx state %u, cause %u, %llu cycles after the cut\n",
                field(status, AGD_STATUS_RX_STATE_MASK, AGD_STATUS_RX_STATE_SHIFT), cause,
                static_cast<unsigned long long>(bench.time() - repair.cut_time));
    if (!down || cause != AGD_DOWN_FEW_LANES) {
      bench.report().error(bench.time(), "B rx state %u cause %u after the cut with the only spare stuck, expected "
                           "LINK_DOWN with cause 2", field(status, AGD_STATUS_RX_STATE_MASK, AGD_STATUS_RX_STATE_SHIFT),
                           cause);
    }
  } else {
    bench.run_until([&] { return repair.resume_time != 0; }, kRepairLimit);
    double cycles = repair.resume_time ? static_cast<double>(repair.resume_time - repair.cut_time)
                                       : static_cast<double>(kRepairLimit);
    if (!repair.resume_time) {
      bench.report().error(bench.time(), "no flit striped without lanes %d and %d within %llu cycles of the cut",
                           repair.lane, spare.lane, static_cast<unsigned long long>(kRepairLimit));
    }
    bench.report().measure(name, cycles, "cycles", "<= 5000", repair.resume_time && cycles <= kRepairTarget);
  }
  uint64_t failed = apb[1].read_ok(AGD_LANE_FAILED_LO);
  failed |= static_cast<uint64_t>(apb[1].read_ok(AGD_LANE_FAILED_HI)) << 32;
  std::printf("B's RETRAINS %u since the cut, LANE_FAILED %010llx, LANE_ERR[%d] %u\n", apb[1].read_ok(AGD_RETRAINS),
              static_cast<unsigned long long>(failed), spare.lane, apb[1].read_ok(AGD_LANE_ERR(spare.lane)));

  // Events after the cut, for tracing
  for (uint64_t time : unmapped) {
    std::printf("A's lanes leave the map at A's pins in cycle %llu\n", static_cast<unsigned long long>(time));
  }
  for (const Frame& frame : frames_after(bench, 1, repair.cut_time)) {
    if (frame.type != kTypeRetrain && frame.type != kTypeMap) continue;
    std::printf("B sends %s from cycle %llu to %llu\n", frame.type == kTypeMap ? "MAP" : "RETRAIN",
                static_cast<unsigned long long>(repair.cut_time + frame.start),
                static_cast<unsigned long long>(repair.cut_time + frame.end));
  }

  // No map of the repair holds the stuck spare
  for (const MarkerRow& row : maps) {
    std::printf("A to B map x%d epoch %d mask %010llx at A's pins from cycle %llu\n", row.map.width, row.map.epoch,
                static_cast<unsigned long long>(row.map.mask), static_cast<unsigned long long>(row.time));
    if (row.map.contains(spare.lane)) {
      bench.report().error(row.time, "A to B map of epoch %d holds the stuck spare %d", row.map.epoch, spare.lane);
    }
  }

  // Cut mended, then delivery
  bench.channel(0).lane(repair.lane).set_fault(LaneFault::kNone);
  if (kSmall) {
    apb[1].write_ok(AGD_CMD, kCmdClearFailed | kCmdRetrain);
    if (!bench.run_until([&] { return bench.link_up(); }, kBringUpCycles)) {
      bench.report().error(bench.time(), "A to B not back after the cut lane was mended and CMD clear_failed and "
                           "retrain at B");
      return bench.finish(name);
    }
    if (bench.monitor(0).map().contains(spare.lane)) {
      bench.report().error(bench.time(), "A to B map holds the stuck spare %d after CMD retrain", spare.lane);
    }
  }
  bench.run(3000);
  return bench.finish(name);
}

// REMOTE READ ACROSS A REPAIR
// The case of repair_commit_queued (B commits and logical lane 7 of A to B is cut as B's CFG propose
// frame starts, so it holds the sideband when B asks for RETRAIN) with a REMOTE read of B's ID register
// from A. Each round is a fresh bench at the same seed, so everything up to the read repeats
// exactly, and the rounds move the APB access over the repair. The case looked for has A's request
// frame on A's wire when the RETRAIN arrives, so that A's ACK waits behind it, or B's register
// response ahead of B's MAP. Both are counted, and the worst repair of all rounds is measured.
struct CrossRound {
  int64_t offset = -1;  // APB setup of the read, cycles after the cut, -1 for none
  double repair = 0;
  bool resumed = false;
  bool crossed = false;
  bool response_first = false;
  int64_t retrain_arrival = -1;  // B's RETRAIN frame ends at A's pin
  int64_t request_start = -1;
  int64_t ack_start = -1;        // A's next ACK after the arrival
  int64_t response_start = -1;
  int64_t map_start = -1;
  bool read_ok = false;
  uint64_t errors = 0;
  std::vector<Frame> from_a;
  std::vector<Frame> from_b;
};

void run_cross_round(BenchOptions options, CrossRound& round) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  RepairWatch repair;
  repair.transmitter = 0;
  watch_repair(bench, repair);
  char name[64];
  std::snprintf(name, sizeof name, "review_repair_remote_cross round %lld", static_cast<long long>(round.offset));
  if (!bring_up(bench) || !registers_answer(bench, apb)) {
    bench.finish(name);
    round.errors = bench.report().errors() + 1;
    return;
  }
  bench.run(3000);

  apb[1].write_ok(AGD_SHADOW_CTRL, AGD_STACK_COH | AGD_STACK_STREAM);
  apb[1].write_ok(AGD_COMMIT, 1);
  if (!bench.run_until([&] { return !bench.sideband_tx(1); }, 20000)) {
    bench.report().error(bench.time(), "setup: B sent no CFG propose after the COMMIT");
  }
  cut(bench, repair);

  // Remote read at its offset, then the repair
  apb[0].set_limit(ApbPort::kRemoteLimit);
  bool reading = false;
  bool read_done = round.offset < 0;
  uint64_t read_at = repair.cut_time + static_cast<uint64_t>(std::max<int64_t>(round.offset, 0));
  auto poll_read = [&] {
    if (!read_done && !reading && bench.time() + 1 >= read_at) {
      apb[0].start(kRemoteBase + AGD_ID, false);
      reading = true;
    }
    if (reading && apb[0].poll()) {
      const ApbResult& result = apb[0].result();
      round.read_ok = result.ok() && result.data == kIdValue;
      if (!round.read_ok) {
        bench.report().error(bench.time(), "REMOTE read of B's ID: %s, data %08x, expected %08x",
                             apb_status_name(result.status), result.data, kIdValue);
      }
      reading = false;
      read_done = true;
    }
  };
  while (bench.time() < repair.cut_time + kRepairLimit && (!repair.resume_time || !read_done)) {
    poll_read();
    bench.run(1);
  }
  round.resumed = repair.resume_time != 0;
  round.repair = round.resumed ? static_cast<double>(repair.resume_time - repair.cut_time)
                               : static_cast<double>(kRepairLimit);
  if (!round.resumed) {
    bench.report().error(bench.time(), "no flit striped without lane %d within %llu cycles of the cut", repair.lane,
                         static_cast<unsigned long long>(kRepairLimit));
  }
  if (!read_done) bench.report().error(bench.time(), "REMOTE read still waiting");
  bench.channel(0).lane(repair.lane).set_fault(LaneFault::kNone);

  // Sideband frames of the round
  round.from_a = frames_after(bench, 0, repair.cut_time);
  round.from_b = frames_after(bench, 1, repair.cut_time);
  const std::vector<Frame>& from_a = round.from_a;
  const std::vector<Frame>& from_b = round.from_b;
  int64_t wire_delay = bench.options().sideband_delay;
  if (const Frame* retrain = first_frame(from_b, kTypeRetrain, 0)) {
    round.retrain_arrival = retrain->end + wire_delay;
    if (const Frame* ack = first_frame(from_a, kTypeAck, round.retrain_arrival - 8)) round.ack_start = ack->start;
  }
  if (const Frame* map = first_frame(from_b, kTypeMap, 0)) round.map_start = map->start;
  if (round.offset >= 0) {
    if (const Frame* request = first_frame(from_a, kTypeRead, round.offset)) {
      round.request_start = request->start;
      round.crossed = round.retrain_arrival >= request->start && round.retrain_arrival < request->end;
    }
    if (const Frame* response = first_frame(from_b, kTypeResponse, 0)) {
      round.response_start = response->start;
      round.response_first = round.map_start < 0 || response->start < round.map_start;
    }
  }

  // The commit completes at both ends
  bool switched = bench.run_until(
      [&] {
        if (bench.time() % 64 != 0) return false;
        return (apb[0].read_ok(AGD_CFG_STATUS) & 1u) == 0 && (apb[1].read_ok(AGD_CFG_STATUS) & 1u) == 0;
      },
      20000);
  if (!switched) bench.report().error(bench.time(), "COMMIT at B still pending after the repair");
  bench.run(500);
  bench.finish(name);
  round.errors = bench.report().errors();
}

void print_round(const CrossRound& round) {
  std::printf("read at %5lld: request frame from %5lld, RETRAIN at A %5lld (%s), A's ACK from %5lld, response from "
              "%5lld, MAP from %5lld (%s), repair %5.0f cycles, read %s, %llu errors\n",
              static_cast<long long>(round.offset), static_cast<long long>(round.request_start),
              static_cast<long long>(round.retrain_arrival), round.crossed ? "crossed" : "apart",
              static_cast<long long>(round.ack_start), static_cast<long long>(round.response_start),
              static_cast<long long>(round.map_start), round.response_first ? "response first" : "MAP first",
              round.repair, round.offset < 0 ? "none" : round.read_ok ? "ok" : "failed",
              static_cast<unsigned long long>(round.errors));
  std::fflush(stdout);
}

const char* frame_name(int type) {
  static const char* const kNames[] = {"type 0", "HELLO", "PARAM", "RETRAIN", "MAP", "CFG propose", "CFG accept",
                                       "register read", "register write", "register response", "ACK"};
  return type >= 0 && type <= kTypeAck ? kNames[type] : "other";
}

void print_frames(const CrossRound& round, int64_t until) {
  for (int end = 0; end < kEnds; end++) {
    for (const Frame& frame : end == 0 ? round.from_a : round.from_b) {
      if (frame.start > until) break;
      std::printf("  %c sends %-17s from %5lld to %5lld\n", end == 0 ? 'A' : 'B', frame_name(frame.type),
                  static_cast<long long>(frame.start), static_cast<long long>(frame.end));
    }
  }
}

int test_repair_remote_cross(BenchOptions& options) {
  const char* name = "review_repair_remote_cross";
  Report report;

  // Round without the read
  CrossRound base;
  run_cross_round(options, base);
  print_round(base);
  print_frames(base, static_cast<int64_t>(base.repair));
  if (base.errors || base.retrain_arrival < 0) {
    report.error(0, "setup: the round without a read failed or sent no RETRAIN from B");
    report.measure(name, static_cast<double>(kRepairLimit), "cycles", "<= 5000", false);
    std::printf("FAIL %s (%llu errors)\n", name, static_cast<unsigned long long>(report.errors()));
    return 1;
  }

  // Reads across the repair every 480 cycles, then every bit time around the read whose request
  // frame would reach B as B's MAP falls due, one slot before the MAP of the round without a read
  std::vector<CrossRound> rounds;
  auto run_at = [&](int64_t offset) {
    if (offset < 0) return;
    for (const CrossRound& done : rounds) {
      if (done.offset == offset) return;
    }
    CrossRound round;
    round.offset = offset;
    run_cross_round(options, round);
    print_round(round);
    if (round.errors) {
      report.error(0, "read at %lld: %llu errors", static_cast<long long>(offset),
                   static_cast<unsigned long long>(round.errors));
    }
    rounds.push_back(round);
  };
  int64_t last = base.retrain_arrival + 2 * kSlotClocks;
  for (int64_t offset = 0; offset <= last; offset += 480) run_at(offset);
  int64_t due = base.map_start - kSlotClocks;
  for (int64_t offset = due - 120; offset <= due + 32; offset += 8) run_at(offset);
  auto worst = [&rounds] {
    return *std::max_element(rounds.begin(), rounds.end(),
                             [](const CrossRound& a, const CrossRound& b) { return a.repair < b.repair; });
  };

  // Worst case, and the rounds of the case looked for
  std::sort(rounds.begin(), rounds.end(), [](const CrossRound& a, const CrossRound& b) { return a.offset < b.offset; });
  int crossed = 0;
  int response_first = 0;
  int missed = 0;
  int64_t first_missed = -1;
  int64_t last_missed = -1;
  for (const CrossRound& round : rounds) {
    crossed += round.crossed;
    response_first += round.response_first;
    if (round.repair <= kRepairTarget) continue;
    missed++;
    if (first_missed < 0) first_missed = round.offset;
    last_missed = round.offset;
  }
  CrossRound top = worst();
  std::printf("worst round, read at %lld:\n", static_cast<long long>(top.offset));
  print_frames(top, static_cast<int64_t>(top.repair));
  std::printf("%zu rounds: %d with A's request frame on A's wire when B's RETRAIN arrived, %d with B's response "
              "ahead of its MAP, %d over %.0f cycles (reads set up between %lld and %lld); worst repair %.0f cycles "
              "with the read at %lld cycles after the cut, %.0f without a read\n",
              rounds.size(), crossed, response_first, missed, kRepairTarget, static_cast<long long>(first_missed),
              static_cast<long long>(last_missed), top.repair, static_cast<long long>(top.offset), base.repair);
  if (response_first == 0) report.error(0, "setup: no round sent B's register response ahead of its MAP");
  report.measure(name, top.repair, "cycles", "<= 5000", top.resumed && top.repair <= kRepairTarget);
  bool pass = report.errors() == 0;
  std::printf("%s %s (%llu errors)\n", pass ? "PASS" : "FAIL", name, static_cast<unsigned long long>(report.errors()));
  return pass ? 0 : 1;
}

}  // namespace

LinkTestEntry review_spare_stuck_marker_entry("review_spare_stuck_marker", test_spare_stuck_marker);
LinkTestEntry review_repair_remote_cross_entry("review_repair_remote_cross", test_repair_remote_cross);

}  // namespace agd
