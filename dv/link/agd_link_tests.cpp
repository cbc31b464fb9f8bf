#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_regs.h"

using namespace agd;

namespace {

constexpr int kStream = 4;
constexpr uint64_t kBringUpCycles = 60000;
constexpr int kExitNotRunnable = 2;
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;
constexpr int kLaneThreshold = 64;  // TRAIN_CFG.lane_threshold at reset

// REGISTERS
constexpr uint32_t kRegId = AGD_ID;
constexpr uint32_t kRegCtrl = AGD_CTRL;
constexpr uint32_t kRegCmd = AGD_CMD;
constexpr uint32_t kRegReplayCfg = AGD_REPLAY_CFG;
constexpr uint32_t kRegCrcErrors = AGD_CRC_ERRORS;
constexpr uint32_t kRegStatus = AGD_STATUS;
constexpr uint32_t kRegShadowCtrl = AGD_SHADOW_CTRL;
constexpr uint32_t kRegCommit = AGD_COMMIT;
constexpr uint32_t kRegCfgStatus = AGD_CFG_STATUS;
constexpr uint32_t kIdValue = 0x41440001;

using Test = std::function<int(BenchOptions&)>;

int result(Bench& bench, const char* name) { return bench.finish(name); }

void cut_lanes(Bench& bench, int transmitter, const std::vector<int>& lanes, LaneFault fault) {
  for (int lane : lanes) bench.channel(transmitter).lane(lane).set_fault(fault, 0);
}

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

void check_map(Bench& bench, int transmitter, int width, const std::vector<int>& excluded) {
  const LaneMap& map = bench.monitor(transmitter).map();
  if (map.width != width) {
    bench.report().error(bench.time(), "end %d transmits at x%d, expected x%d", transmitter, map.width, width);
  }
  for (int lane : excluded) {
    if (map.contains(lane)) bench.report().error(bench.time(), "end %d map still carries lane %d", transmitter, lane);
  }
  uint64_t expected = 0;
  int taken = 0;
  for (int p = 0; p < kPhysLanes && taken < width; p++) {
    bool skip = false;
    for (int lane : excluded) skip = skip || lane == p;
    if (!skip) {
      expected |= 1ull << p;
      taken++;
    }
  }
  if (map.mask != expected) {
    bench.report().error(bench.time(), "end %d map mask %010llx, expected the lowest usable lanes %010llx", transmitter,
                         static_cast<unsigned long long>(map.mask), static_cast<unsigned long long>(expected));
  }
}

// A test written around the lane numbers of one configuration fails on the other bench
bool built_for(const LinkConfig& config, const char* name) {
  if (kConfig.num_lanes == config.num_lanes) return true;
  std::printf("TEST NOT APPLICABLE: %s is written for the %s configuration, this bench is built at %s\n", name,
              config.name, kConfig.name);
  return false;
}

// Registers exist once ID reads back; until then a test that needs them cannot run
bool registers_present(Bench& bench) {
  uint32_t id = 0;
  bool ok = bench.apb_read(0, kRegId, id);
  if (!ok || id != kIdValue) {
    std::printf("TEST NOT RUNNABLE: the register file does not answer (ID read %s, %08x)\n", ok ? "ok" : "PSLVERR", id);
    return false;
  }
  return true;
}

// Cycles from a cut until the first sequenced flit striped without the cut lanes reaches the far end
struct RepairWatch {
  uint64_t cut_time = 0;
  uint64_t resume_time = 0;
  bool armed = false;
  std::vector<int> lanes;
};

void watch_repair(Bench& bench, int transmitter, RepairWatch& watch) {
  bench.checker().on_sequenced = [&bench, transmitter, &watch, previous = bench.checker().on_sequenced](
                                     const FlitSeen& seen, bool first) {
    if (previous) previous(seen, first);
    if (seen.end != transmitter || !watch.armed || watch.resume_time) return;
    for (int lane : watch.lanes) {
      if (seen.map.contains(lane)) return;
    }
    watch.resume_time = seen.time + bench.options().delay[transmitter];
  };
}

// TESTS
int test_bringup(BenchOptions& options) {
  options.delay = {37, 61};
  options.max_skew = 8;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.5;
  }
  if (bring_up(bench)) {
    std::printf("bring-up took %llu cycles\n", static_cast<unsigned long long>(bench.time()));
    check_map(bench, 0, kNumLanes, {});
    check_map(bench, 1, kNumLanes, {});
    bench.run(4000);
  }
  return result(bench, "bringup");
}

int test_traffic(BenchOptions& options) {
  options.max_skew = 8;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.7, 0.0005);
  if (bring_up(bench)) bench.run(30000);
  return result(bench, "traffic");
}

int test_bit_errors(BenchOptions& options) {
  options.delay = {20, 30};
  options.max_skew = 4;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.85, 0.0002);

  // Every 50th new flit of end 0 also gets its trailer hit
  uint64_t trailer_hits = 0;
  bench.checker().on_sequenced = [&bench, &trailer_hits](const FlitSeen& seen, bool first) {
    if (seen.end != 0 || !first || seen.trailer.seq % 50 != 7) return;
    int logical = (kFlitWords - 4) % seen.map.width;
    bench.channel(0).flip[seen.map.phys[logical]] ^= 1u << 2;
    trailer_hits++;
  };

  if (bring_up(bench)) {
    bench.channel(0).set_ber(1e-5);
    bench.channel(1).set_ber(1e-5);
    bench.run(25000);
    bench.channel(0).set_ber(0.0);
    bench.channel(1).set_ber(0.0);
    for (int end = 0; end < kEnds; end++) {
      const DirectionStats& stats = bench.checker().stats(end);
      if (stats.nak_episodes == 0 || stats.replayed_flits == 0) {
        bench.report().error(bench.time(), "end %d saw no NAK or replay under bit errors", end);
      }
    }
    std::printf("trailer hits %llu, bit errors %llu and %llu\n", static_cast<unsigned long long>(trailer_hits),
                static_cast<unsigned long long>(bench.channel(0).bit_errors()),
                static_cast<unsigned long long>(bench.channel(1).bit_errors()));
  }
  return result(bench, "bit_errors");
}

int test_nak_wrap(BenchOptions& options) {
  options.delay = {50, 50};
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);

  // New flit number n carries seq n mod 1024 in a session that starts at 0
  struct Target {
    int end;
    uint64_t number;
    int seq;
    bool hit;
    bool resent;
  };
  std::vector<Target> targets = {{0, 1022, 1022, false, false}, {1, 1023, 1023, false, false},
                                 {0, 2048, 0, false, false}, {1, 2049, 1, false, false}};
  bench.checker().on_sequenced = [&bench, &targets](const FlitSeen& seen, bool first) {
    for (auto& target : targets) {
      if (seen.end != target.end || seen.trailer.seq != target.seq) continue;
      uint64_t number = bench.checker().stats(seen.end).new_flits - 1;
      if (first && number == target.number && !target.hit) {
        bench.channel(seen.end).flip[seen.map.phys[0]] ^= 1u << 7;
        target.hit = true;
      } else if (!first && target.hit) {
        target.resent = true;
      }
    }
  };

  if (bring_up(bench)) {
    bool done = bench.run_until([&bench] { return bench.checker().stats(0).new_flits > 2200 && bench.checker().stats(1).new_flits > 2200; },
                                40000);
    if (!done) bench.report().error(bench.time(), "sequence numbers did not wrap twice");
    bench.run(2000);
    for (const auto& target : targets) {
      if (!target.hit || !target.resent) {
        bench.report().error(bench.time(), "end %d seq %d (new flit %llu): corrupted %d, resent %d", target.end,
                             target.seq, static_cast<unsigned long long>(target.number), target.hit, target.resent);
      }
    }
  }
  return result(bench, "nak_wrap");
}

// At the small configuration the one spare stands in for one dead lane each way
int test_spare_bringup(BenchOptions& options) {
  options.max_skew = 3;
  Bench bench(options);
  std::vector<int> dead_forward = kSmall ? std::vector<int>{5} : std::vector<int>{5, 20};
  std::vector<int> dead_reverse = kSmall ? std::vector<int>{2} : std::vector<int>{0, 33};
  bench.channel(0).lane(5).set_fault(LaneFault::kCutLow);
  if (kSmall) {
    bench.channel(1).lane(2).set_fault(LaneFault::kStuck, 0xa5a5a5a5u);
  } else {
    bench.channel(0).lane(20).set_fault(LaneFault::kCutGarbage);
    bench.channel(1).lane(0).set_fault(LaneFault::kStuck, 0xa5a5a5a5u);
    bench.channel(1).lane(33).set_fault(LaneFault::kStuck, 0xffffffffu);
  }
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.8, 0.0003);
  if (bring_up(bench)) {
    check_map(bench, 0, kNumLanes, dead_forward);
    check_map(bench, 1, kNumLanes, dead_reverse);
    bench.run(8000);
  }
  return result(bench, "spare_bringup");
}

// An all-zero word stream satisfies the PRBS31 recurrence, so only the markers can catch this lane
int test_stuck_zero(BenchOptions& options) {
  options.max_skew = 3;
  Bench bench(options);
  int lane = kSmall ? 3 : 9;
  bench.channel(1).lane(lane).set_fault(LaneFault::kStuck, 0);
  if (bring_up(bench)) {
    check_map(bench, 0, kNumLanes, {});
    check_map(bench, 1, kNumLanes, {lane});
    bench.run(4000);
  }
  return result(bench, "stuck_zero");
}

int test_degrade(BenchOptions& options, const std::vector<int>& dead_forward, int width_forward,
                 const std::vector<int>& dead_reverse, int width_reverse, const char* name) {
  if (!built_for(kDefaultConfig, name)) return 1;
  options.max_skew = 3;
  Bench bench(options);
  cut_lanes(bench, 0, dead_forward, LaneFault::kCutLow);
  cut_lanes(bench, 1, dead_reverse, LaneFault::kCutGarbage);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.8, 0.0003);
  if (bring_up(bench)) {
    check_map(bench, 0, width_forward, dead_forward);
    check_map(bench, 1, width_reverse, dead_reverse);
    bench.run(8000);
  }
  return result(bench, name);
}

std::vector<int> lane_range(int first, int count) {
  std::vector<int> lanes;
  for (int i = 0; i < count; i++) lanes.push_back(first + i);
  return lanes;
}

// One end reset while the far end's buffers are full and its sinks stalled
int test_reset_one(BenchOptions& options, int reset_end, const char* name) {
  options.max_skew = 4;
  Bench bench(options);
  int survivor = 1 - reset_end;
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.1;
  }
  bench.source(reset_end, kStream).gap = 0.0;

  if (bring_up(bench)) {
    bench.run(2000);
    bench.hold_sinks(survivor, true);
    bench.run(4000);
    for (int port = 0; port < kPortVcs; port++) {
      int vc = port_vc(port);
      int left = bench.checker().credit_left(reset_end, vc);
      if (left != 0) {
        bench.report().error(bench.time(), "setup: %s from end %d still has %d credits with the far sinks stalled",
                             vc_name(vc), reset_end, left);
      }
    }

    bench.set_reset(reset_end, true);
    bench.run(50);
    bench.set_reset(reset_end, false);
    bench.run(1);
    bool beat = false;
    for (const auto& access : bench.first_accesses()) beat = beat || (access.end == reset_end && access.port == kStream);
    if (!beat) bench.report().error(bench.time(), "setup: no stream beat presented in the first cycle after reset");
    bench.run(2999);
    bench.hold_sinks(survivor, false);
    bench.backpressure(survivor, 0.8, 0.0);
    if (bench.wait_link_up(kBringUpCycles)) bench.run(8000);
  }
  return result(bench, name);
}

int test_reset_both(BenchOptions& options) {
  options.max_skew = 4;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.8, 0.0003);
  if (bring_up(bench)) {
    bench.run(3000);
    bench.reset_both(40);
    if (bench.wait_link_up(kBringUpCycles)) bench.run(6000);
  }
  return result(bench, "reset_both");
}

int test_reset_repeat(BenchOptions& options) {
  options.delay = {30, 30};
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.9, 0.0);
  if (bring_up(bench)) {
    for (int round = 0; round < 4; round++) {
      bench.run(500 + bench.rng()() % 3000);
      bench.set_reset(0, true);
      bench.run(30);
      bench.set_reset(0, false);
      if (!bench.wait_link_up(kBringUpCycles)) break;
    }
    bench.run(3000);
  }
  return result(bench, "reset_repeat");
}

int run_cut(Bench& bench, const std::vector<std::vector<int>>& cuts, LaneFault fault, int expected_width[2],
            const char* name, bool reset_first = true) {
  std::array<RepairWatch, kEnds> watch;
  for (int end = 0; end < kEnds; end++) {
    watch[end].lanes = cuts[end];
    watch_repair(bench, end, watch[end]);
  }
  if (reset_first ? !bring_up(bench) : !bench.wait_link_up(kBringUpCycles)) return result(bench, name);
  bench.run(3000);

  for (int end = 0; end < kEnds; end++) {
    if (cuts[end].empty()) continue;
    cut_lanes(bench, end, cuts[end], fault);
    watch[end].cut_time = bench.time();
    watch[end].armed = true;
  }
  bench.run_until(
      [&watch] {
        for (const auto& one : watch) {
          if (one.armed && !one.resume_time) return false;
        }
        return true;
      },
      30000);

  for (int end = 0; end < kEnds; end++) {
    if (!watch[end].armed) continue;
    std::string label = std::string(name) + (end ? "_repair_b_to_a" : "_repair_a_to_b");
    if (!watch[end].resume_time) {
      bench.report().error(bench.time(), "end %d: no flit striped without the cut lanes within 30000 cycles", end);
      bench.report().measure(label.c_str(), 30000, "cycles", "<= 5000", false);
      continue;
    }
    double cycles = static_cast<double>(watch[end].resume_time - watch[end].cut_time);
    bench.report().measure(label.c_str(), cycles, "cycles", "<= 5000", cycles <= 5000);
    check_map(bench, end, expected_width[end], cuts[end]);
  }
  bench.run(5000);
  return result(bench, name);
}

int test_lane_cut(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  int width[2] = {kNumLanes, kNumLanes};
  return run_cut(bench, {{7}, {}}, LaneFault::kCutLow, width, "lane_cut");
}

int test_lane_cut_both(BenchOptions& options) {
  if (!built_for(kDefaultConfig, "lane_cut_both")) return 1;
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  int width[2] = {32, 32};
  return run_cut(bench, {{7}, {12}}, LaneFault::kCutGarbage, width, "lane_cut_both");
}

// Three lanes lost under traffic degrade to x16; the first marker of the new map takes a bit error.
// The small build has no width below x8, so one lane is cut there and the marker of the map that
// moves it to the spare is hit instead.
int test_degrade_marker_error(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.9, 0.0);
  const std::vector<int> cut = kSmall ? std::vector<int>{3} : std::vector<int>{3, 9, 27};
  const int new_width = kSmall ? kNumLanes : 16;
  bool hit = false;
  bench.monitor(0).on_marker.push_back([&](const MarkerRow& row) {
    bool new_map = kSmall ? !row.map.contains(cut[0]) : row.map.width == 16;
    if (row.consistent && new_map && !hit) {
      bench.channel(0).flip[row.map.phys[5]] ^= 1u << 20;
      hit = true;
      std::printf("first marker row of map epoch %d hit on lane %d at cycle %llu\n", row.map.epoch, row.map.phys[5],
                  static_cast<unsigned long long>(row.time));
    }
  });
  int width[2] = {new_width, kNumLanes};
  int code = run_cut(bench, {cut, {}}, LaneFault::kCutLow, width, "degrade_marker_error");
  if (!hit) std::printf("no marker row of an x%d map without lane %d was seen, so none was hit\n", new_width, cut[0]);
  return hit ? code : 1;
}

int test_cut_during_replay(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  RepairWatch watch;
  watch.lanes = {4};
  watch_repair(bench, 0, watch);
  bool corrupt = false;
  bool corrupted = false;
  bench.checker().on_sequenced = [&, previous = bench.checker().on_sequenced](const FlitSeen& seen, bool first) {
    if (previous) previous(seen, first);
    if (seen.end != 0) return;
    if (corrupt && first && !corrupted) {
      bench.channel(0).flip[seen.map.phys[3]] ^= 1u;
      corrupted = true;
    } else if (corrupted && !first && !watch.armed) {
      bench.channel(0).lane(4).set_fault(LaneFault::kCutGarbage);
      watch.cut_time = seen.time;
      watch.armed = true;
    }
  };
  if (bring_up(bench)) {
    bench.run(3000);
    corrupt = true;
    bench.run_until([&watch] { return watch.resume_time != 0; }, 30000);
    if (!watch.armed) bench.report().error(bench.time(), "no replay started after the corrupted flit");
    double cycles = watch.resume_time ? static_cast<double>(watch.resume_time - watch.cut_time) : 30000.0;
    bench.report().measure("cut_during_replay_repair", cycles, "cycles", "<= 5000", watch.resume_time && cycles <= 5000);
    bench.run(5000);
  }
  return result(bench, "cut_during_replay");
}

int test_slip(BenchOptions& options) {
  options.delay = {40, 40};
  options.max_skew = 3;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.1;
  }
  if (bring_up(bench)) {
    for (int end = 0; end < kEnds; end++) {
      bench.run(2000);
      uint64_t unmapped = bench.monitor(end).unmapped_events;
      if (end == 0) {
        bench.channel(0).lane(kSmall ? 2 : 10).slip_insert();
      } else {
        bench.channel(1).lane(kSmall ? 5 : 20).slip_delete();
      }
      bool back = bench.run_until(
          [&bench, end, unmapped] {
            return bench.monitor(end).unmapped_events > unmapped && bench.monitor(end).carrying_flits();
          },
          40000);
      if (!back) {
        bench.report().error(bench.time(), "end %d did not realign after a slip", end);
        break;
      }
      bench.run(300);

      // Duplicates resent after the realignment are dropped without a NAK
      uint64_t naks = bench.checker().stats(end).nak_episodes;
      bench.run(3000);
      if (bench.checker().stats(end).nak_episodes != naks) {
        bench.report().error(bench.time(), "end %d: %llu NAK episodes after realignment with no error injected", end,
                             static_cast<unsigned long long>(bench.checker().stats(end).nak_episodes - naks));
      }
    }
  }
  return result(bench, "slip");
}

int test_skew_over_bound(BenchOptions& options) {
  if (!built_for(kDefaultConfig, "skew_over_bound")) return 1;
  options.max_skew = 0;
  Bench bench(options);
  bench.channel(0).set_skew(13, 12);
  if (bring_up(bench)) {
    check_map(bench, 0, 32, {13});
    check_map(bench, 1, 32, {});
    bench.run(4000);
  }
  return result(bench, "skew_over_bound");
}

int test_sideband_errors(BenchOptions& options) {
  options.max_skew = 4;
  Bench bench(options);
  const std::vector<std::pair<uint64_t, int>> flips = {{60, 0}, {340, 1}, {700, 0}, {1300, 1}, {1900, 0}, {2600, 0}};
  bench.reset_both(20);
  for (const auto& flip : flips) {
    bench.run(flip.first - std::min<uint64_t>(flip.first, bench.time()));
    bench.sideband(flip.second).flip_next();
  }
  if (bench.wait_link_up(kBringUpCycles)) bench.run(4000);
  return result(bench, "sideband_errors");
}

// MARGINAL LANE
// One lane takes random bit errors while its direction carries flits and none while it trains or
// aligns, so it passes every PRBS test. The bench counts the lane's marker words that arrive hit in
// ACTIVE, which is what the far receiver's lane error counter must count.
class MarginalLane {
 public:
  MarginalLane(Bench& bench, int transmitter, int lane, double ber)
      : bench_(bench), transmitter_(transmitter), lane_(lane), ber_(ber) {
    bench.monitor(transmitter).on_marker.push_back([this](const MarkerRow& row) {
      if (!row.consistent || !row.map.contains(lane_) || !bench_.monitor(transmitter_).carrying_flits()) return;
      arrivals_.push_back(row.time + static_cast<uint64_t>(bench_.channel(transmitter_).lane(lane_).delay()));
    });
    bench.on_cycle.push_back([this] { update(); });
  }

  void stop() {
    stopped_ = true;
    bench_.channel(transmitter_).lane(lane_).set_ber(0.0);
  }

  int errors() const { return errors_; }  // since the direction last entered ACTIVE
  int total_errors() const { return total_errors_; }
  uint64_t crossed_at() const { return crossed_at_; }
  int epoch() const { return epoch_; }

 private:
  void update() {
    if (stopped_) return;
    PhyLane& lane = bench_.channel(transmitter_).lane(lane_);
    const LaneMonitor& monitor = bench_.monitor(transmitter_);
    uint64_t now = bench_.time();
    bool carrying = monitor.carrying_flits();

    // A new map epoch carrying flits is a new ACTIVE period, and the count starts again
    if (carrying && monitor.map().epoch != epoch_) {
      epoch_ = monitor.map().epoch;
      since_ = now;
      errors_ = 0;
      crossed_at_ = 0;
    }

    // Errors start only once the rows sent in ALIGN have crossed the channel
    bool on = carrying && now >= since_ + static_cast<uint64_t>(lane.delay());
    if (on != ber_on_) {
      lane.set_ber(on ? ber_ : 0.0);
      ber_on_ = on;
    }

    // The last step moved the word sent at now - 1 - delay out of the channel
    while (!arrivals_.empty() && arrivals_.front() < now - 1) arrivals_.pop_front();
    while (!arrivals_.empty() && arrivals_.front() == now - 1) {
      arrivals_.pop_front();
      if (!lane.last_error) continue;
      errors_++;
      total_errors_++;
      if (errors_ == kLaneThreshold + 1) crossed_at_ = now - 1;
    }
  }

  Bench& bench_;
  int transmitter_;
  int lane_;
  double ber_;
  bool stopped_ = false;
  bool ber_on_ = false;
  int epoch_ = -1;
  uint64_t since_ = 0;
  int errors_ = 0;
  int total_errors_ = 0;
  uint64_t crossed_at_ = 0;
  std::deque<uint64_t> arrivals_;
};

// Waits for the transmitter to leave the given map epoch and carry flits under a new one
bool next_epoch(Bench& bench, int transmitter, int epoch, uint64_t timeout) {
  const LaneMonitor& monitor = bench.monitor(transmitter);
  return bench.run_until([&] { return monitor.carrying_flits() && monitor.map().epoch != epoch; }, timeout);
}

bool left_epoch(Bench& bench, int transmitter, int epoch) {
  const LaneMonitor& monitor = bench.monitor(transmitter);
  return monitor.state() == LaneMonitor::State::kNoMap || monitor.map().epoch != epoch;
}

// At 2e-3, or 1e-3 at x8 where the lane carries a quarter of every flit, a marker word is hit 3 to
// 6% of the time and a flit about 12 to 23%. Marker rows then reach the pins far more often than
// once in 4,096 rows, so the counter passes 64 within about 250,000 cycles, and eight failed flits
// in a row are rare enough that a CRC retrain seldom restarts the count.
int test_marginal_lane(BenchOptions& options) {
  constexpr double kBer = kSmall ? 1e-3 : 2e-3;
  constexpr uint64_t kCountTimeout = 2000000;
  options.delay = {30, 30};
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.7;
    bench.backpressure(end, 0.9, 0.0);
  }
  const int lane = kSmall ? 3 : 11;

  int corrupt_left = 0;
  bench.monitor(0).on_flit.push_back([&](const FlitSeen& seen) {
    if (corrupt_left <= 0) return;
    bench.channel(0).flip[seen.map.phys[0]] ^= 1u << 9;
    corrupt_left--;
  });

  if (!bring_up(bench)) return result(bench, "marginal_lane");
  check_map(bench, 0, kNumLanes, {});
  MarginalLane marginal(bench, 0, lane, kBer);
  uint64_t start = bench.time();
  uint64_t marker_rows = bench.monitor(0).marker_rows;

  // A retrain before the count passes the threshold keeps the lane, and the count starts again
  bool marked = false;
  for (int period = 0; period < 8 && !marked; period++) {
    int epoch = bench.monitor(0).map().epoch;
    bench.run_until([&] { return marginal.crossed_at() != 0 || left_epoch(bench, 0, epoch); }, kCountTimeout);
    if (marginal.crossed_at() == 0 && !left_epoch(bench, 0, epoch)) {
      bench.report().error(bench.time(), "lane %d: %d marker errors in %llu cycles, threshold never passed", lane,
                           marginal.errors(), static_cast<unsigned long long>(kCountTimeout));
      break;
    }
    bool crossed = marginal.crossed_at() != 0;
    uint64_t crossed_at = marginal.crossed_at();
    int errors = marginal.errors();
    if (crossed && !bench.run_until([&] { return left_epoch(bench, 0, epoch); }, 20000)) {
      bench.report().error(bench.time(), "lane %d passed %d marker errors at cycle %llu, no retrain 20000 cycles later",
                           lane, kLaneThreshold, static_cast<unsigned long long>(marginal.crossed_at()));
      break;
    }
    uint64_t left = bench.time();
    if (!next_epoch(bench, 0, epoch, 60000)) {
      bench.report().error(bench.time(), "no flits under a new map 60000 cycles after the retrain at cycle %llu",
                           static_cast<unsigned long long>(left));
      break;
    }
    if (crossed) {
      std::printf("lane %d: marker error %d at cycle %llu, retrain at %llu, new map x%d epoch %d at %llu\n", lane,
                  kLaneThreshold + 1, static_cast<unsigned long long>(crossed_at),
                  static_cast<unsigned long long>(left), bench.monitor(0).map().width, bench.monitor(0).map().epoch,
                  static_cast<unsigned long long>(bench.time()));
      check_map(bench, 0, kNumLanes, {lane});
      marked = true;
    } else {
      std::printf("lane %d: retrain at cycle %llu after only %d marker errors, lane kept\n", lane,
                  static_cast<unsigned long long>(left), errors);
      check_map(bench, 0, kNumLanes, {});
    }
  }

  if (!marked) bench.report().error(bench.time(), "lane %d never taken out of the map", lane);

  // Two later retrains, each from ten flits in a row failing their CRC, with the lane clean in TRAIN
  for (int round = 0; round < 2 && marked; round++) {
    bench.run(3000);
    int epoch = bench.monitor(0).map().epoch;
    corrupt_left = 10;
    if (!next_epoch(bench, 0, epoch, 60000)) {
      bench.report().error(bench.time(), "ten CRC failures in a row gave no retrain within 60000 cycles");
      break;
    }
    std::printf("later retrain %d: map x%d epoch %d mask %010llx at cycle %llu\n", round + 1,
                bench.monitor(0).map().width, bench.monitor(0).map().epoch,
                static_cast<unsigned long long>(bench.monitor(0).map().mask),
                static_cast<unsigned long long>(bench.time()));
    check_map(bench, 0, kNumLanes, {lane});
  }
  check_map(bench, 1, kNumLanes, {});

  marginal.stop();
  std::printf("marginal lane: %d marker words hit in %llu cycles at %.0e, %llu marker rows at the pins\n",
              marginal.total_errors(), static_cast<unsigned long long>(bench.time() - start), kBer,
              static_cast<unsigned long long>(bench.monitor(0).marker_rows - marker_rows));
  return result(bench, "marginal_lane");
}

// MEASUREMENTS
// A negative target prints the figure with no pass mark
int measure_payload(BenchOptions& options, double ber, uint64_t window, double target, bool axi, const char* name) {
  options.delay = {100, 100};
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  if (axi) bench.axi().saturate();
  if (bring_up(bench)) {
    if (ber > 0.0) {
      bench.channel(0).set_ber(ber);
      bench.channel(1).set_ber(ber);
    }
    bench.run(3000);
    std::array<uint64_t, kEnds> start{};
    std::array<uint64_t, kEnds> axi_start{};
    for (int end = 0; end < kEnds; end++) {
      axi_start[end] = bench.axi().delivered_slots[end];
      start[end] = bench.model().delivered_slots[end] + axi_start[end];
    }
    bench.run(window);
    char label[64];
    for (int end = 0; end < kEnds; end++) {
      if (bench.monitor(1 - end).map().width != kNumLanes) {
        bench.report().error(bench.time(), "end %d left x%d during the measurement", 1 - end, kNumLanes);
      }
      uint64_t slots = bench.model().delivered_slots[end] + bench.axi().delivered_slots[end] - start[end];
      uint64_t axi_slots = bench.axi().delivered_slots[end] - axi_start[end];
      if (axi) {
        std::printf("end %d: %llu slots delivered, %llu of them AXI4\n", end,
                    static_cast<unsigned long long>(slots), static_cast<unsigned long long>(axi_slots));
        if (axi_slots == 0) bench.report().error(bench.time(), "setup: end %d delivered no AXI4 message in the window", end);
      }
      double fraction = bench.payload_fraction(slots, window);
      std::snprintf(label, sizeof label, "%s_%s", name, end ? "a_to_b" : "b_to_a");
      if (target < 0.0) {
        bench.report().figure(label, 100.0 * fraction, "percent");
      } else {
        bench.report().measure(label, 100.0 * fraction, "percent", target >= 0.93 ? ">= 93" : ">= 88",
                               fraction >= target);
      }
    }
    std::printf("bit errors injected %llu and %llu\n", static_cast<unsigned long long>(bench.channel(0).bit_errors()),
                static_cast<unsigned long long>(bench.channel(1).bit_errors()));
    bench.channel(0).set_ber(0.0);
    bench.channel(1).set_ber(0.0);
  }
  return result(bench, name);
}

int measure_latency(BenchOptions& options, const std::vector<int>& dead, int width, const char* name) {
  options.delay = {0, 0};
  options.max_skew = 0;
  options.sideband_delay = 0;
  Bench bench(options);
  cut_lanes(bench, 0, dead, LaneFault::kCutLow);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).enabled = false;
    bench.sinks_open(end);
  }
  if (bring_up(bench)) {
    check_map(bench, 0, width, dead);
    bench.source(0, kStream).enabled = true;
    bench.source(0, kStream).gap = 0.99;
    bench.run(20000);
    const LatencyStats& latency = bench.model().latency[1][kVcStream];
    std::printf("stream beats %llu, latency min %llu mean %.1f max %llu cycles (delivered at cycle %llu), %llu "
                "beats over 40\n",
                static_cast<unsigned long long>(latency.count), static_cast<unsigned long long>(latency.min),
                latency.mean(), static_cast<unsigned long long>(latency.max),
                static_cast<unsigned long long>(latency.max_time), static_cast<unsigned long long>(latency.over_40));
    if (latency.count < 50) bench.report().error(bench.time(), "only %llu beats measured", static_cast<unsigned long long>(latency.count));
    bench.report().measure(name, static_cast<double>(latency.max), "cycles", "<= 40", latency.count && latency.max <= 40);
  }
  return result(bench, name);
}

// One stream sending alone at x32. A beat ends at most one message of a VC and a flit has two
// beats, so a five-slot VC gets two messages a flit (10 of its 15 message slots). A flit takes two
// rows, and a marker row follows every 4,096 rows. The port takes at most one beat a cycle.
int measure_lone_stream(BenchOptions& options) {
  options.delay = {100, 100};
  options.max_skew = 2;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).enabled = false;
    bench.sinks_open(end);
  }
  if (bring_up(bench)) {
    bench.source(0, kStream).enabled = true;
    bench.source(0, kStream).gap = 0.0;
    bench.run(3000);
    const uint64_t window = 20000;
    uint64_t start = bench.model().delivered[1][kVcStream];
    bench.run(window);
    uint64_t messages = bench.model().delivered[1][kVcStream] - start;
    double flit_beats = 16.0 / kBeatSlots;
    double per_flit = flit_beats < 3.0 ? flit_beats : 3.0;
    double flits_per_cycle = 1.0 / kConfig.flit_rows() * 4096.0 / 4097.0;
    double expected = per_flit * flits_per_cycle < 1.0 ? per_flit * flits_per_cycle : 1.0;
    double rate = static_cast<double>(messages) / static_cast<double>(window);
    std::printf("stream messages %llu in %llu cycles, %.4f a cycle, expected %.4f\n",
                static_cast<unsigned long long>(messages), static_cast<unsigned long long>(window), rate, expected);
    bench.report().measure("lone_stream_x32", rate, "messages a cycle", ">= 98% of 1.0", rate >= 0.98 * expected);
  }
  return result(bench, "lone_stream_x32");
}

// CREDITS AT SESSION START
// End 0 holds one stream beat before its ports open, so the beat is taken in the first open cycle.
// End 1 sends nothing and fills its lanes with idle flits. With every buffer of end 1 empty at the
// start of the session, slot 0 of each of those idle flits must give every VC the full depth, and
// the stream count may grow only by the beats delivered since.
class StartWatch {
 public:
  explicit StartWatch(Bench& bench) : bench_(bench) {
    bench.monitor(1).on_flit.push_back([this](const FlitSeen& seen) { idle_flit(seen); });
    bench.model().on_deliver = [this](uint64_t time, int end, const Message& message, uint64_t accept_time) {
      if (!armed_ || end != 1 || message.vc != kVcStream) return;
      if (delivered_++ == 0) {
        accept_time_ = accept_time;
        delivery_time_ = time;
      }
    };
  }

  void arm() {
    armed_ = true;
    delivered_ = 0;
    accept_time_ = 0;
    delivery_time_ = 0;
    arrivals_.clear();
    bad_counts_ = 0;
  }

  void disarm() { armed_ = false; }
  bool delivered() const { return delivered_ > 0; }
  uint64_t accept_time() const { return accept_time_; }
  uint64_t delivery_time() const { return delivery_time_; }
  int bad_counts() const { return bad_counts_; }

  // Arrival at end 0 of the first idle flit that reaches it at or after the given cycle, or 0
  uint64_t idle_arrival(uint64_t from) const {
    for (uint64_t arrival : arrivals_) {
      if (arrival >= from) return arrival;
    }
    return 0;
  }

 private:
  void idle_flit(const FlitSeen& seen) {
    if (!armed_ || !seen.crc_ok || seen.trailer.sequenced() || !bench_.checker().session_fresh(1)) return;
    arrivals_.push_back(seen.time + static_cast<uint64_t>(bench_.options().delay[1]));
    CreditCounts counts = idle_counts(seen.flit);
    for (int vc = 0; vc < kNumVcs; vc++) {
      int grown = credit_diff(counts[vc], kRxBufDepth);
      int allowed = vc == kVcStream ? static_cast<int>(delivered_) : 0;
      if (grown <= allowed) continue;
      if (bad_counts_++ == 0) {
        bench_.report().error(seen.time, "end 1 idle flit gives %s count %d, expected %d%s", vc_name(vc), counts[vc],
                              kRxBufDepth, vc == kVcStream ? " plus the beats delivered" : "");
      }
    }
  }

  Bench& bench_;
  bool armed_ = false;
  uint64_t delivered_ = 0;
  uint64_t accept_time_ = 0;
  uint64_t delivery_time_ = 0;
  std::vector<uint64_t> arrivals_;
  int bad_counts_ = 0;
};

// Checks one round once its beat is due, then lets traffic run both ways and settles the link
void close_round(Bench& bench, StartWatch& watch, const char* round) {
  bool delivered = bench.run_until([&watch] { return watch.delivered(); }, 20000);
  std::string label = std::string("credit_start_") + round;
  if (!delivered) {
    bench.report().error(bench.time(), "%s: the stream beat never arrived at end 1", round);
    bench.report().measure(label.c_str(), 20000, "cycles", "<= 40", false);
    watch.disarm();
    return;
  }
  bench.run(200);

  uint64_t taken = watch.accept_time();
  uint64_t arrival = watch.idle_arrival(taken);
  uint64_t from = arrival != 0 && arrival <= watch.delivery_time() ? arrival : taken;
  double cycles = static_cast<double>(watch.delivery_time() - from);
  std::printf("%s: first idle flit of end 1 in at cycle %llu, beat taken at %llu, next idle flit in at %llu, beat "
              "out at %llu (%llu after the take), %d wrong idle counts\n",
              round, static_cast<unsigned long long>(watch.idle_arrival(0)), static_cast<unsigned long long>(taken),
              static_cast<unsigned long long>(arrival),
              static_cast<unsigned long long>(watch.delivery_time()),
              static_cast<unsigned long long>(watch.delivery_time() - taken), watch.bad_counts());
  if (arrival == 0) bench.report().error(bench.time(), "%s: no idle flit of end 1 arrived after the take", round);
  bench.report().measure(label.c_str(), cycles, "cycles", "<= 40", cycles <= 40);
  watch.disarm();

  // Traffic both ways, then quiet with every buffer empty before the next reset
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) {
      bench.source(end, port).enabled = true;
      bench.source(end, port).gap = 0.6;
    }
  }
  bench.run(3000);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) {
      bench.source(end, port).enabled = end == 0 && port == kStream;
      bench.source(end, port).gap = 1.0;
    }
  }
  bool quiet = bench.run_until(
      [&bench] {
        for (int end = 0; end < kEnds; end++) {
          for (int port = 0; port < kPortVcs; port++) {
            if (bench.source(end, port).valid) return false;
          }
        }
        return bench.model().pending_total() == 0;
      },
      20000);
  if (!quiet) bench.report().error(bench.time(), "%s: traffic did not settle after the round", round);
  bench.run(500);
}

int test_credit_start(BenchOptions& options) {
  options.delay = {0, 0};
  options.max_skew = 0;
  options.sideband_delay = 0;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) {
      bench.source(end, port).enabled = end == 0 && port == kStream;
      bench.source(end, port).gap = 1.0;
    }
    bench.sinks_open(end);
  }
  StartWatch watch(bench);

  // Bring-up: the beat is presented in the first cycle after reset
  watch.arm();
  if (!bring_up(bench)) return result(bench, "credit_start");
  close_round(bench, watch, "bringup");

  // Reset of end 0, which presents the beat again in its first cycle after reset
  watch.arm();
  bench.set_reset(0, true);
  bench.run(50);
  bench.set_reset(0, false);
  if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "credit_start");
  close_round(bench, watch, "reset_a");

  // Reset of end 1. End 0 learns of it from the HELLO and takes its lanes down at its link reset,
  // and its port must be closed from then until the new session opens it.
  watch.arm();
  bench.set_reset(1, true);
  bench.run(50);
  bench.set_reset(1, false);
  if (!bench.run_until([&bench] { return bench.monitor(0).state() == LaneMonitor::State::kNoMap; }, 20000)) {
    bench.report().error(bench.time(), "end 0 never took its lanes down after the reset of end 1");
    return result(bench, "credit_start");
  }
  if (bench.tx_ready(0, kStream)) bench.report().error(bench.time(), "end 0 stream ready high during its link reset");
  bench.source(0, kStream).present_once = true;
  if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "credit_start");
  close_round(bench, watch, "reset_b");
  return result(bench, "credit_start");
}

// TESTS THAT NEED THE REGISTER FILE
int test_poison(BenchOptions& options) {
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  if (!bring_up(bench)) return result(bench, "poison");
  if (!registers_present(bench)) return kExitNotRunnable;

  uint32_t before = 0;
  bench.apb_read(1, kRegCrcErrors, before);
  uint64_t replays = bench.checker().stats(0).replayed_flits;
  bench.monitor(0).bad_crc_allowed = 1;
  if (!bench.apb_write(0, kRegCmd, 0x2)) bench.report().error(bench.time(), "CMD poison write failed");
  bench.run(3000);
  uint32_t errors = 0;
  bench.apb_read(1, kRegCrcErrors, errors);
  if (bench.monitor(0).bad_crc_allowed != 0) bench.report().error(bench.time(), "no poisoned flit seen at the pins");
  if (errors != 1) bench.report().error(bench.time(), "far end counted %u CRC errors after one poison, expected 1", errors);
  if (bench.checker().stats(0).replayed_flits == replays) bench.report().error(bench.time(), "poisoned flit not replayed");
  return result(bench, "poison");
}

// A poison request meets a software retrain at the transmitting end. The request is written
// together with the retrain, and in later rounds just after it, so that the poisoned flit is
// dropped in front of the lanes or held back until the direction is ACTIVE again. Each request
// must give exactly one bad CRC at the pins and one CRC error at the far receiver. The far
// receiver also fails the PRBS rows it frames before it leaves ACTIVE itself, so its count is
// cleared once it has left ACTIVE.
int test_poison_retrain(BenchOptions& options) {
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  if (!bring_up(bench)) return result(bench, "poison_retrain");
  if (!registers_present(bench)) return kExitNotRunnable;

  LaneMonitor& pins = bench.monitor(0);
  uint64_t left_map = 0;
  std::vector<uint64_t> poisoned;
  pins.on_unmapped.push_back([&](uint64_t time) {
    if (left_map == 0) left_map = time;
  });
  pins.on_flit.push_back([&](const FlitSeen& seen) {
    if (seen.poisoned) poisoned.push_back(seen.time);
  });

  const int kRounds = 6;
  const int kTogether = 4;
  const uint32_t kActive = 4;
  int held_back = 0;
  for (int round = 0; round < kRounds; round++) {
    bench.run(2000 + static_cast<uint64_t>(round));
    uint32_t errors = 0;
    bench.apb_read(1, kRegCrcErrors, errors);
    uint64_t pin_errors = pins.crc_errors;
    left_map = 0;
    poisoned.clear();
    pins.bad_crc_allowed = 1;

    if (round < kTogether) {
      if (!bench.apb_write(0, kRegCmd, 0x3)) bench.report().error(bench.time(), "CMD poison and retrain write failed");
    } else {
      if (!bench.apb_write(0, kRegCmd, 0x1)) bench.report().error(bench.time(), "CMD retrain write failed");
      if (!bench.apb_write(0, kRegCmd, 0x2)) bench.report().error(bench.time(), "CMD poison write failed");
    }

    // Far receiver out of ACTIVE, then its count cleared
    uint32_t status = 0;
    bool far_left = false;
    for (int poll = 0; poll < 500 && !far_left; poll++) {
      bench.apb_read(1, kRegStatus, status);
      far_left = ((status & AGD_STATUS_RX_STATE_MASK) >> AGD_STATUS_RX_STATE_SHIFT) != kActive;
      if (!far_left) bench.run(10);
    }
    if (!far_left) {
      bench.report().error(bench.time(), "round %d: end 1 receiver still ACTIVE after the retrain", round);
      break;
    }
    bench.run(100);
    bench.apb_read(1, kRegCrcErrors, errors);
    uint64_t cleared = bench.time();

    bool back = bench.run_until([&] { return left_map != 0 && pins.carrying_flits(); }, kBringUpCycles);
    bench.run(3000);
    bench.apb_read(1, kRegCrcErrors, errors);
    uint64_t seen = pins.crc_errors - pin_errors;
    bool late = !poisoned.empty() && poisoned.front() > cleared;
    std::printf("round %d: lanes left the map at %llu, far count cleared at %llu, poisoned flits at the pins %zu "
                "(first at %llu), far CRC_ERRORS since %u\n",
                round, static_cast<unsigned long long>(left_map), static_cast<unsigned long long>(cleared),
                poisoned.size(), static_cast<unsigned long long>(poisoned.empty() ? 0 : poisoned.front()), errors);
    if (!back) {
      bench.report().error(bench.time(), "round %d: end 0 lanes did not carry flits again after the retrain", round);
      break;
    }
    if (seen != 1 || poisoned.size() != 1) {
      bench.report().error(bench.time(), "round %d: %llu bad CRCs at the pins (%zu poisoned), expected exactly 1", round,
                           static_cast<unsigned long long>(seen), poisoned.size());
    }
    if (errors != (late ? 1u : 0u)) {
      bench.report().error(bench.time(), "round %d: far end counted %u CRC errors after the retrain, expected %d", round,
                           errors, late ? 1 : 0);
    }
    if (round < kTogether && late) held_back++;
  }
  if (held_back == 0) {
    bench.report().error(bench.time(), "every poison written with its retrain went out before it, no flit was held back");
  }
  pins.bad_crc_allowed = 0;
  return result(bench, "poison_retrain");
}

bool switched(Bench& bench, uint64_t timeout) {
  uint32_t status = 1;
  return bench.run_until(
      [&] {
        bench.apb_read(0, kRegCfgStatus, status);
        return (status & 1u) == 0;
      },
      timeout);
}

bool commit_stacks(Bench& bench, uint32_t enable, uint64_t timeout) {
  bench.apb_write(0, kRegShadowCtrl, enable);
  bench.apb_write(0, kRegCommit, 1);
  return switched(bench, timeout);
}

int test_stack_toggle(BenchOptions& options) {
  Bench bench(options);
  if (!bring_up(bench)) return result(bench, "stack_toggle");
  if (!registers_present(bench)) return kExitNotRunnable;

  // Disable and enable the stream stack, first on an idle link, then under full load
  for (int loaded = 0; loaded < 2; loaded++) {
    bench.traffic(loaded != 0);
    if (loaded) {
      bench.saturate(0);
      bench.saturate(1);
    }
    bench.run(2000);
    for (uint32_t enable : {0x3u, 0x7u}) {
      bench.source(0, kStream).enabled = enable == 0x7u;
      bench.source(1, kStream).enabled = enable == 0x7u;
      if (!commit_stacks(bench, enable, 20000)) {
        bench.report().error(bench.time(), "stack enable %x never switched (loaded %d)", enable, loaded);
      }
      bench.run(2000);
    }
  }

  // The far end holds stream credits: the disable waits until its sink lets them go
  bench.hold_sinks(1, true);
  bench.run(3000);
  bench.source(0, kStream).enabled = false;
  bench.source(1, kStream).enabled = false;
  if (commit_stacks(bench, 0x3u, 5000)) {
    bench.report().error(bench.time(), "stream disable switched while the far end held its credits");
  }
  bench.hold_sinks(1, false);
  if (!switched(bench, 20000)) {
    bench.report().error(bench.time(), "stream disable never switched after the far sink opened");
  }
  return result(bench, "stack_toggle");
}

int test_repair_min_timer(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  bench.reset_both(20);
  if (!registers_present(bench)) return kExitNotRunnable;

  // Smallest timeout above the 200-cycle round trip and the pipelines, escalation 4, CRC retrain 8
  for (int end = 0; end < kEnds; end++) bench.apb_write(end, kRegReplayCfg, 0x00840000u | 320u);

  // With no lane cut and no error injected, a replay can only be a timer expiry, and then the
  // timeout is below the round trip and the test does not test what it should
  bool early_replay = false;
  bench.checker().sequenced_listeners.push_back([&bench, &early_replay](const FlitSeen& seen, bool first) {
    if (first || early_replay || bench.channel(0).lane(7).fault() != LaneFault::kNone) return;
    early_replay = true;
    bench.report().error(seen.time, "setup: end %d replayed seq %d before the cut, so 320 cycles is below its round trip",
                         seen.end, seen.trailer.seq);
  });
  int width[2] = {kNumLanes, kNumLanes};
  return run_cut(bench, {{7}, {}}, LaneFault::kCutLow, width, "repair_min_timer", false);
}

int test_width_change_marker_error(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  if (!bring_up(bench)) return result(bench, "width_change_marker_error");
  if (!registers_present(bench)) return kExitNotRunnable;

  bool hit = false;
  int epoch = bench.monitor(0).map().epoch;
  bench.monitor(0).on_marker.push_back([&](const MarkerRow& row) {
    if (row.consistent && row.map.epoch != epoch && !hit) {
      bench.channel(0).flip[row.map.phys[row.map.width - 1]] ^= 1u << 16;
      hit = true;
    }
  });

  // Receiver of end 0's lanes asks for x16, then retrains
  uint32_t ctrl = 0;
  bench.apb_read(1, kRegCtrl, ctrl);
  bench.apb_write(1, kRegCtrl, (ctrl & ~0x30u) | (1u << 4));
  bench.apb_write(1, kRegCmd, 0x1);
  bench.run_until([&] { return hit && bench.monitor(0).carrying_flits() && bench.monitor(0).map().width == 16; }, 30000);
  check_map(bench, 0, 16, {});
  bench.run(5000);
  return result(bench, "width_change_marker_error");
}

const std::map<std::string, Test>& tests() {
  static const std::map<std::string, Test> table = {
      {"bringup", test_bringup},
      {"traffic", test_traffic},
      {"bit_errors", test_bit_errors},
      {"nak_wrap", test_nak_wrap},
      {"spare_bringup", test_spare_bringup},
      {"stuck_zero", test_stuck_zero},
      {"degrade_x16", [](BenchOptions& o) { return test_degrade(o, {3, 9, 27}, 16, {}, 32, "degrade_x16"); }},
      {"degrade_x8",
       [](BenchOptions& o) { return test_degrade(o, lane_range(0, 20), 8, {1, 2, 30}, 16, "degrade_x8"); }},
      {"reset_a", [](BenchOptions& o) { return test_reset_one(o, 0, "reset_a"); }},
      {"reset_b", [](BenchOptions& o) { return test_reset_one(o, 1, "reset_b"); }},
      {"reset_both", test_reset_both},
      {"reset_repeat", test_reset_repeat},
      {"lane_cut", test_lane_cut},
      {"lane_cut_both", test_lane_cut_both},
      {"degrade_marker_error", test_degrade_marker_error},
      {"cut_during_replay", test_cut_during_replay},
      {"slip", test_slip},
      {"skew_over_bound", test_skew_over_bound},
      {"sideband_errors", test_sideband_errors},
      {"marginal_lane", test_marginal_lane},
      {"payload_x32",
       [](BenchOptions& o) {
         return built_for(kDefaultConfig, "payload_x32") ? measure_payload(o, 0.0, 50000, 0.93, true, "payload_x32") : 1;
       }},
      {"payload_ber",
       [](BenchOptions& o) {
         return built_for(kDefaultConfig, "payload_ber") ? measure_payload(o, 1e-7, 150000, 0.88, true, "payload_ber") : 1;
       }},
      {"payload_x8",
       [](BenchOptions& o) {
         return built_for(kSmallConfig, "payload_x8") ? measure_payload(o, 0.0, 50000, -1.0, false, "payload_x8") : 1;
       }},
      {"payload_axi_x8",
       [](BenchOptions& o) {
         return built_for(kSmallConfig, "payload_axi_x8") ? measure_payload(o, 0.0, 50000, -1.0, true, "payload_axi_x8")
                                                          : 1;
       }},
      {"latency_x32",
       [](BenchOptions& o) {
         return built_for(kDefaultConfig, "latency_x32") ? measure_latency(o, {}, 32, "latency_x32") : 1;
       }},
      {"latency_x16",
       [](BenchOptions& o) {
         return built_for(kDefaultConfig, "latency_x16") ? measure_latency(o, {0, 1, 2}, 16, "latency_x16") : 1;
       }},
      {"latency_x8",
       [](BenchOptions& o) {
         return measure_latency(o, kSmall ? std::vector<int>{} : lane_range(0, 20), 8, "latency_x8");
       }},
      {"lone_stream_x32",
       [](BenchOptions& o) { return built_for(kDefaultConfig, "lone_stream_x32") ? measure_lone_stream(o) : 1; }},
      {"credit_start", test_credit_start},
      {"poison", test_poison},
      {"poison_retrain", test_poison_retrain},
      {"stack_toggle", test_stack_toggle},
      {"repair_min_timer", test_repair_min_timer},
      {"width_change_marker_error", test_width_change_marker_error},
  };
  return table;
}

std::map<std::string, Test> all_tests() {
  std::map<std::string, Test> table = tests();
  table.insert(extra_tests().begin(), extra_tests().end());
  table.insert(axi_tests().begin(), axi_tests().end());
  return table;
}

const char* plus_arg(int argc, char** argv, const char* name) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], name, length) == 0) return argv[i] + length;
  }
  return nullptr;
}

}  // namespace

int run_format_test(int argc, char** argv);

int main(int argc, char** argv) {
  const char* name = plus_arg(argc, argv, "+test=");
  const char* seed = plus_arg(argc, argv, "+seed=");
  if (!name) {
    std::printf("usage: %s +test=NAME [+seed=N] [+verbose]; tests: format", argv[0]);
    for (const auto& entry : all_tests()) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 1;
  }

  int code = 1;
  if (std::strcmp(name, "format") == 0) {
    code = run_format_test(argc, argv);
  } else {
    std::map<std::string, Test> table = all_tests();
    auto entry = table.find(name);
    if (entry == table.end()) {
      std::printf("unknown test %s\n", name);
      return 1;
    }
    BenchOptions options;
    options.seed = seed ? std::strtoull(seed, nullptr, 10) : 1;
    options.verbose = plus_arg(argc, argv, "+verbose") != nullptr;
    options.design_asserts_off = plus_arg(argc, argv, "+design_asserts_off") != nullptr;
    options.argc = argc;
    options.argv = argv;
    code = entry->second(options);
  }
  std::printf("%s %s\n", code == 0 ? "TEST PASSED" : "TEST FAILED", name);
  return code;
}
