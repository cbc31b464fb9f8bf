#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_regs.h"

using namespace agd;

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kSettleTimeout = 40000;
constexpr uint64_t kSwitchTimeout = 80000;
constexpr uint64_t kHangCycles = 30000;
constexpr uint64_t kRepairTarget = 5000;
constexpr int64_t kStallTarget = 64;
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;
constexpr double kBer = 1e-7;
constexpr uint32_t kUnmapped = 0x03C;

const char* const kStackNames[3] = {"axi", "coh", "stream"};

int width_code(int width) { return width == 32 ? 2 : width == 16 ? 1 : 0; }

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

bool flits_both_ways(Bench& bench) { return bench.monitor(0).carrying_flits() && bench.monitor(1).carrying_flits(); }

// Both directions carry flits again and have done so for a while, so the registers have settled
bool settle(Bench& bench, const char* what) {
  bool done = bench.run_until([&] { return flits_both_ways(bench); }, kSettleTimeout);
  if (!done) {
    bench.report().error(bench.time(), "%s: flits not flowing both ways %llu cycles later", what,
                         static_cast<unsigned long long>(kSettleTimeout));
    return false;
  }
  bench.run(2000);
  return flits_both_ways(bench);
}

// WATCHDOG
// Flags a run in which nothing is delivered anywhere while messages or transactions are owed
class Watchdog {
 public:
  explicit Watchdog(Bench& bench) : bench_(bench) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  bool hung() const { return hung_; }

 private:
  void cycle() {
    AxiTraffic& axi = bench_.axi();
    uint64_t total = bench_.model().delivered_total(0) + bench_.model().delivered_total(1) + axi.delivered_slots[0] +
                     axi.delivered_slots[1];
    bool owed = bench_.model().pending_total() != 0;
    for (int end = 0; end < kEnds; end++) {
      owed = owed || axi.driver(end).outstanding(kWrite) + axi.driver(end).outstanding(kRead) != 0;
    }
    if (total != seen_ || !owed) {
      seen_ = total;
      last_ = bench_.time();
      return;
    }
    if (!hung_ && bench_.time() - last_ > kHangCycles) {
      hung_ = true;
      bench_.report().error(bench_.time(), "watchdog: nothing delivered for %llu cycles, %llu messages owed",
                            static_cast<unsigned long long>(kHangCycles),
                            static_cast<unsigned long long>(bench_.model().pending_total()));
    }
  }

  Bench& bench_;
  uint64_t seen_ = 0;
  uint64_t last_ = 0;
  bool hung_ = false;
};

// REGISTER VIEW OF THE LINK
// STATUS, TX_MAP and RX_MAP of each end must show the maps the monitors decode at the pins
void check_status(Bench& bench, ApbPair& apb, const char* what) {
  for (int end = 0; end < kEnds; end++) {
    uint32_t status = apb[end].read_ok(AGD_STATUS);
    const LaneMap& tx = bench.monitor(end).map();
    const LaneMap& rx = bench.monitor(1 - end).map();
    uint32_t expected = AGD_FIELD_SET(AGD_STATE_ACTIVE, AGD_STATUS_TX_STATE) |
                        AGD_FIELD_SET(AGD_STATE_ACTIVE, AGD_STATUS_RX_STATE) | AGD_STATUS_LINK_UP_MASK |
                        AGD_FIELD_SET(width_code(tx.width), AGD_STATUS_TX_WIDTH) |
                        AGD_FIELD_SET(width_code(rx.width), AGD_STATUS_RX_WIDTH) |
                        AGD_FIELD_SET(tx.epoch, AGD_STATUS_TX_EPOCH) | AGD_FIELD_SET(rx.epoch, AGD_STATUS_RX_EPOCH);
    uint32_t compared = status & ~AGD_STATUS_CFG_EPOCH_MASK;
    if (compared != expected) {
      bench.report().error(bench.time(), "%s: end %d STATUS 0x%08x, the pins give 0x%08x (cfg_epoch aside)", what,
                           end, status, expected);
    }

    const std::pair<uint32_t, const LaneMap*> maps[] = {{AGD_TX_MAP_LO, &tx}, {AGD_RX_MAP_LO, &rx}};
    for (const auto& [address, map] : maps) {
      uint32_t low = apb[end].read_ok(address);
      uint32_t high = apb[end].read_ok(address + 4);
      uint32_t expected_high = static_cast<uint32_t>(map->mask >> 32) |
                               (static_cast<uint32_t>(width_code(map->width)) << 16) |
                               (static_cast<uint32_t>(map->epoch) << 20);
      if (low != static_cast<uint32_t>(map->mask) || high != expected_high) {
        bench.report().error(bench.time(), "%s: end %d %s 0x%08x 0x%08x, the pins give 0x%08x 0x%08x", what, end,
                             address == AGD_TX_MAP_LO ? "TX_MAP" : "RX_MAP", low, high,
                             static_cast<uint32_t>(map->mask), expected_high);
      }
    }
  }
}

// The map of a direction lies on the lowest usable lanes, the excluded ones left out
void check_map(Bench& bench, int transmitter, int width, const std::vector<int>& excluded, const char* what) {
  const LaneMap& map = bench.monitor(transmitter).map();
  uint64_t expected = 0;
  int taken = 0;
  for (int p = 0; p < kPhysLanes && taken < width; p++) {
    if (std::find(excluded.begin(), excluded.end(), p) != excluded.end()) continue;
    expected |= 1ull << p;
    taken++;
  }
  if (map.width != width || map.mask != expected) {
    bench.report().error(bench.time(), "%s: end %d transmits x%d on %010llx, expected x%d on %010llx", what,
                         transmitter, map.width, static_cast<unsigned long long>(map.mask), width,
                         static_cast<unsigned long long>(expected));
  }
}

// SOAK
enum Event { kBurst, kCut, kWidth, kStacks, kRemote, kRetrain, kPoison, kEvents };
const char* const kEventNames[kEvents] = {"burst", "cut", "width", "stacks", "remote", "retrain", "poison"};

class Soak {
 public:
  Soak(Bench& bench, ApbPair& apb, StackTracker& tracker) : bench_(bench), apb_(apb), tracker_(tracker) {
    bench.on_cycle.push_back([this] { burst_cycle(); });
    bench.checker().on_sequenced = [this, previous = bench.checker().on_sequenced](const FlitSeen& seen, bool first) {
      if (previous) previous(seen, first);
      repair_flit(seen);
    };
  }

  void run(Event event);
  void restore_stacks();
  void summary() const;

  std::array<int, kEvents> count{};
  std::array<int, kEvents> overlapped{};  // cuts and retrains started inside a stack drain
  uint64_t worst_repair = 0;
  int repairs = 0;

 private:
  std::mt19937_64& rng() { return bench_.rng(); }
  int pick(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng()); }
  uint32_t word() { return static_cast<uint32_t>(rng()()); }

  void burst();
  void start_burst(int direction, int lanes, int rows);
  void burst_cycle();
  void cut();
  void cut_start();
  void cut_finish();
  void repair_flit(const FlitSeen& seen);
  void width();
  void stacks(uint32_t enable, int end, Event overlap = kEvents);
  void remote();
  void retrain();
  void retrain_start();
  void retrain_finish();
  void poison();

  Bench& bench_;
  ApbPair& apb_;
  StackTracker& tracker_;
  uint32_t enable_ = kStacksAll;
  int width_step_ = 0;
  int max_width_ = kNumLanes;

  // Burst of flipped words on some lanes of one direction
  int burst_left_ = 0;
  int burst_direction_ = 0;
  std::vector<int> burst_lanes_;

  // Lane cut in progress
  bool cut_armed_ = false;
  int cut_direction_ = 0;
  int cut_lane_ = 0;
  int cut_width_ = 0;
  uint64_t cut_time_ = 0;
  uint64_t resume_time_ = 0;

  int retrain_end_ = 0;
  std::array<int, kEnds> retrain_epoch_{};
  std::array<uint64_t, kEnds> retrain_steps_{};
};

void Soak::run(Event event) {
  // With every stack off no sequenced flit goes out, and a poison, a burst or a repair would wait
  // for the next one, so a stack comes back on first
  if (enable_ == 0 && event != kStacks) {
    count[kStacks]++;
    stacks(static_cast<uint32_t>(pick(1, 7)), pick(0, 1));
    settle(bench_, "stacks");
  }
  count[event]++;
  bench_.report().note(bench_.time(), "soak event %s", kEventNames[event]);
  switch (event) {
    case kBurst:
      burst();
      break;
    case kCut:
      cut();
      break;
    case kWidth:
      width();
      break;
    case kStacks: {
      uint32_t enable = enable_;
      while (enable == enable_) enable = static_cast<uint32_t>(pick(0, 7));
      const Event overlaps[] = {kEvents, kRetrain, kCut};
      Event overlap = enable ? overlaps[pick(0, 2)] : kEvents;
      if (overlap != kEvents) overlapped[overlap]++;
      stacks(enable, pick(0, 1), overlap);
      break;
    }
    case kRemote:
      remote();
      break;
    case kRetrain:
      retrain();
      break;
    case kPoison:
      poison();
      break;
    default:
      break;
  }
}

void Soak::start_burst(int direction, int lanes, int rows) {
  const LaneMap& map = bench_.monitor(direction).map();
  burst_lanes_.clear();
  for (int i = 0; i < lanes; i++) burst_lanes_.push_back(map.phys[pick(0, map.width - 1)]);
  burst_direction_ = direction;
  burst_left_ = rows;
}

// A burst longer than one flit hits a flit, so the far receiver must count a CRC error and the near
// end must replay
void Soak::burst() {
  int direction = pick(0, 1);
  int lanes = pick(1, 4);
  int rows = pick(kConfig.flit_rows() + 1, 12);
  apb_[1 - direction].read_ok(AGD_CRC_ERRORS);
  uint64_t replays = bench_.checker().stats(direction).replayed_flits;
  start_burst(direction, lanes, rows);
  bench_.run(3000);
  uint32_t errors = apb_[1 - direction].read_ok(AGD_CRC_ERRORS);
  if (errors == 0) {
    bench_.report().error(bench_.time(), "burst of %d rows on %d lanes toward end %d: no CRC error counted", rows,
                          lanes, 1 - direction);
  }
  if (bench_.checker().stats(direction).replayed_flits == replays) {
    bench_.report().error(bench_.time(), "burst of %d rows toward end %d: end %d replayed nothing", rows,
                          1 - direction, direction);
  }
  settle(bench_, "burst");
}

void Soak::burst_cycle() {
  if (burst_left_ == 0) return;
  burst_left_--;
  for (int lane : burst_lanes_) bench_.channel(burst_direction_).flip[lane] ^= word() | 1u;
}

// One map lane cut, stuck or fed garbage: repaired onto a spare within the target, then restored
void Soak::cut() {
  cut_start();
  cut_finish();
}

void Soak::cut_start() {
  int direction = pick(0, 1);
  const LaneMap& map = bench_.monitor(direction).map();
  int lane = map.phys[pick(0, map.width - 1)];
  LaneFault faults[] = {LaneFault::kCutLow, LaneFault::kCutGarbage, LaneFault::kStuck};
  LaneFault fault = faults[pick(0, 2)];

  cut_direction_ = direction;
  cut_lane_ = lane;
  cut_width_ = map.width;
  cut_time_ = bench_.time();
  resume_time_ = 0;
  cut_armed_ = true;
  bench_.channel(direction).lane(lane).set_fault(fault, word());
  bench_.report().note(bench_.time(), "lane %d of end %d cut (fault %d)", lane, direction, static_cast<int>(fault));
}

void Soak::cut_finish() {
  int direction = cut_direction_;
  int receiver = 1 - direction;
  int lane = cut_lane_;
  int width = cut_width_;
  bool repaired = bench_.run_until([&] { return resume_time_ != 0; }, 30000);
  cut_armed_ = false;
  uint64_t cycles = repaired ? resume_time_ - cut_time_ : 30000;
  repairs++;
  worst_repair = std::max(worst_repair, cycles);
  if (!repaired || cycles > kRepairTarget) {
    bench_.report().error(bench_.time(), "lane %d of end %d cut: traffic resumed on a spare after %llu cycles", lane,
                          direction, static_cast<unsigned long long>(cycles));
  }
  if (settle(bench_, "cut")) {
    check_map(bench_, direction, width, {lane}, "cut");
    check_status(bench_, apb_, "cut");
  }

  // Lane healed and its failed mark dropped: it is usable again from the next retrain on
  bench_.run(pick(1000, 4000));
  bench_.channel(direction).lane(lane).set_fault(LaneFault::kNone);
  bench_.run(200);
  apb_[receiver].write_ok(AGD_CMD, AGD_CMD_CLEAR_FAILED);
  uint32_t failed_low = apb_[receiver].read_ok(AGD_LANE_FAILED_LO);
  uint32_t failed_high = apb_[receiver].read_ok(AGD_LANE_FAILED_HI);
  if (failed_low != 0 || failed_high != 0) {
    bench_.report().error(bench_.time(), "end %d LANE_FAILED 0x%02x%08x after CMD.clear_failed", receiver, failed_high,
                          failed_low);
  }
}

void Soak::repair_flit(const FlitSeen& seen) {
  if (!cut_armed_ || resume_time_ || seen.end != cut_direction_ || seen.map.contains(cut_lane_)) return;
  resume_time_ = seen.time + bench_.options().delay[cut_direction_];
}

// x32, x16, x8 and back through CTRL.max_width at both ends, one step per event. The small build
// has the x8 width only, so a write of x32 there caps at the lane count and must change no map.
void Soak::width() {
  static const int kSequence[] = {16, 8, 32};
  int width = kSmall ? 32 : kSequence[width_step_ % 3];
  width_step_++;
  int epoch[2] = {bench_.monitor(0).map().epoch, bench_.monitor(1).map().epoch};
  int first = pick(0, 1);
  for (int end : {first, 1 - first}) {
    uint32_t ctrl = apb_[end].read_ok(AGD_CTRL);
    uint32_t value = (ctrl & ~AGD_CTRL_MAX_WIDTH_MASK) | AGD_FIELD_SET(width_code(width), AGD_CTRL_MAX_WIDTH);
    apb_[end].write_ok(AGD_CTRL, value);
    bench_.run(pick(0, 300));
  }

  if (kSmall) {
    bench_.run(8000);
    for (int end = 0; end < kEnds; end++) {
      if (bench_.monitor(end).map().epoch != epoch[end] || !bench_.monitor(end).carrying_flits()) {
        bench_.report().error(bench_.time(), "max_width x32 on the x8 build retrained end %d (epoch %d to %d)", end,
                              epoch[end], bench_.monitor(end).map().epoch);
      }
    }
    check_status(bench_, apb_, "width");
    return;
  }

  bool done = bench_.run_until(
      [&] {
        return flits_both_ways(bench_) && bench_.monitor(0).map().width == width &&
               bench_.monitor(1).map().width == width;
      },
      kSettleTimeout);
  max_width_ = width;
  if (!done) {
    bench_.report().error(bench_.time(), "max_width x%d at both ends: maps x%d and x%d after %llu cycles", width,
                          bench_.monitor(0).map().width, bench_.monitor(1).map().width,
                          static_cast<unsigned long long>(kSettleTimeout));
  }
  if (settle(bench_, "width")) {
    check_map(bench_, 0, width, {}, "width");
    check_map(bench_, 1, width, {}, "width");
    check_status(bench_, apb_, "width");
    for (int end = 0; end < kEnds; end++) {
      uint32_t ctrl = apb_[end].read_ok(AGD_CTRL);
      if (AGD_FIELD_GET(ctrl, AGD_CTRL_MAX_WIDTH) != static_cast<uint32_t>(width_code(width))) {
        bench_.report().error(bench_.time(), "end %d CTRL 0x%08x after max_width x%d", end, ctrl, width);
      }
    }
  }
}

// A stack disable under load drains both ways before the switch. The AXI fabric honours its
// quiesce request by issuing nothing new while its stack drains or stays disabled, because the
// subordinate's readies follow only the stack enable.
void Soak::stacks(uint32_t enable, int end, Event overlap) {
  AxiTraffic& axi = bench_.axi();
  if (!(enable & kStackAxi)) axi.traffic(false);
  uint64_t before = std::min(tracker_.switches(0), tracker_.switches(1));
  tracker_.expect_commit(enable);
  apb_[end].write_ok(AGD_SHADOW_CTRL, enable);
  apb_[end].write_ok(AGD_COMMIT, 1);
  if (overlap == kRetrain) retrain_start();
  if (overlap == kCut) cut_start();
  if (overlap == kEvents && pick(0, 1)) start_burst(pick(0, 1), pick(1, 4), pick(1, 8));

  bool done = bench_.run_until(
      [&] { return tracker_.switches(0) > before && tracker_.switches(1) > before; }, kSwitchTimeout);
  if (done) {
    done = bench_.run_until(
        [&] {
          if (bench_.time() % 64 != 0) return false;
          return !CfgStatus::decode(apb_[0].read_ok(AGD_CFG_STATUS)).pending &&
                 !CfgStatus::decode(apb_[1].read_ok(AGD_CFG_STATUS)).pending;
        },
        kSwitchTimeout);
  }
  if (!done) {
    bench_.report().error(bench_.time(), "commit of stacks %x at end %d: switches %llu and %llu, not both done in "
                          "%llu cycles", enable, end, static_cast<unsigned long long>(tracker_.switches(0)),
                          static_cast<unsigned long long>(tracker_.switches(1)),
                          static_cast<unsigned long long>(kSwitchTimeout));
  }
  enable_ = enable;
  if (enable & kStackAxi) axi.traffic(true);

  int epoch = static_cast<int>(tracker_.switches(0) % 4);
  for (int side = 0; side < kEnds; side++) {
    CfgStatus status = CfgStatus::decode(apb_[side].read_ok(AGD_CFG_STATUS));
    uint32_t ctrl = apb_[side].read_ok(AGD_CTRL);
    uint32_t cfg_epoch = AGD_FIELD_GET(apb_[side].read_ok(AGD_STATUS), AGD_STATUS_CFG_EPOCH);
    if (status.pending || status.epoch != epoch || static_cast<int>(cfg_epoch) != epoch ||
        (ctrl & AGD_CTRL_STACK_ENABLE_MASK) != enable) {
      bench_.report().error(bench_.time(), "commit of stacks %x: end %d CTRL 0x%08x, CFG_STATUS pending %d epoch %d, "
                            "STATUS cfg_epoch %u, expected epoch %d", enable, side, ctrl, status.pending,
                            status.epoch, cfg_epoch, epoch);
    }
    if (done && status.switch_seq != tracker_.switch_seq(1 - side)) {
      bench_.report().error(bench_.time(), "end %d CFG_STATUS switch_seq %d, the far switch flit carries seq %d", side,
                            status.switch_seq, tracker_.switch_seq(1 - side));
    }
  }
  if (overlap == kRetrain) retrain_finish();
  if (overlap == kCut) cut_finish();
}

void Soak::restore_stacks() {
  if (enable_ != kStacksAll) {
    count[kStacks]++;
    stacks(kStacksAll, pick(0, 1));
  }
}

// Remote reads and writes through the sideband: ID, a WRR round trip, and errors from the far end
void Soak::remote() {
  int end = pick(0, 1);
  int far = 1 - end;
  ApbPort& near = apb_[end];
  near.set_limit(ApbPort::kRemoteLimit);

  if (pick(0, 1)) start_burst(pick(0, 1), pick(1, 4), pick(1, 8));
  ApbResult id = near.read(AGD_REMOTE(AGD_ID));
  if (!id.ok() || id.data != AGD_ID_VALUE) {
    bench_.report().error(bench_.time(), "end %d remote ID read: %s, 0x%08x", end, apb_status_name(id.status), id.data);
  }

  uint32_t weights = 0;
  for (int vc = 0; vc < kNumVcs; vc++) weights |= static_cast<uint32_t>(pick(1, 15)) << (4 * vc);
  ApbResult write = near.write(AGD_REMOTE(AGD_WRR), weights);
  ApbResult back = near.read(AGD_REMOTE(AGD_WRR));
  uint32_t local = apb_[far].read_ok(AGD_WRR);
  if (!write.ok() || write.data != 0 || !back.ok() || back.data != weights || local != weights) {
    bench_.report().error(bench_.time(), "end %d remote WRR write 0x%08x: write %s, read back %s 0x%08x, far end reads "
                          "0x%08x", end, weights, apb_status_name(write.status), apb_status_name(back.status),
                          back.data, local);
  }

  ApbResult read_only = near.write(AGD_REMOTE(AGD_STATUS), 0);
  ApbResult unmapped = near.read(AGD_REMOTE(kUnmapped));
  if (!read_only.error() || !unmapped.error() || unmapped.data != 0) {
    bench_.report().error(bench_.time(), "end %d remote write to STATUS ended %s, remote read of 0x%03x %s 0x%08x",
                          end, apb_status_name(read_only.status), kUnmapped, apb_status_name(unmapped.status),
                          unmapped.data);
  }
  near.set_limit(ApbPort::kLocalLimit);
}

// CMD.retrain retrains both directions once, so each map epoch goes up by exactly one
void Soak::retrain() {
  retrain_start();
  retrain_finish();
}

void Soak::retrain_start() {
  int end = pick(0, 1);
  retrain_end_ = end;
  retrain_epoch_ = {bench_.monitor(0).map().epoch, bench_.monitor(1).map().epoch};
  retrain_steps_ = {bench_.monitor(0).epoch_steps, bench_.monitor(1).epoch_steps};
  apb_[end].write_ok(AGD_IRQ_STATUS, AGD_IRQ_RETRAIN);
  apb_[end].read_ok(AGD_RETRAINS);
  apb_[end].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
}

void Soak::retrain_finish() {
  int end = retrain_end_;
  const std::array<int, kEnds>& epoch = retrain_epoch_;
  bool done = bench_.run_until(
      [&] {
        return flits_both_ways(bench_) && bench_.monitor(0).map().epoch != epoch[0] &&
               bench_.monitor(1).map().epoch != epoch[1];
      },
      kSettleTimeout);
  if (!done) bench_.report().error(bench_.time(), "CMD.retrain at end %d: both maps not renewed", end);
  bench_.run(4000);
  if (!settle(bench_, "retrain")) return;
  for (int side = 0; side < kEnds; side++) {
    int expected = (epoch[side] + 1) % 16;
    if (bench_.monitor(side).map().epoch != expected) {
      bench_.report().error(bench_.time(), "CMD.retrain at end %d: end %d map epoch %d to %d, expected %d", end, side,
                            epoch[side], bench_.monitor(side).map().epoch, expected);
    }
    check_map(bench_, side, max_width_, {}, "retrain");
  }
  check_status(bench_, apb_, "retrain");
  // RETRAINS counts every retrain of either direction, the ones another event overlapped included
  uint64_t expected = 0;
  for (int side = 0; side < kEnds; side++) expected += bench_.monitor(side).epoch_steps - retrain_steps_[side];
  uint32_t irq = apb_[end].read_ok(AGD_IRQ_STATUS);
  uint32_t retrains = apb_[end].read_ok(AGD_RETRAINS);
  if (!(irq & AGD_IRQ_RETRAIN) || retrains != expected) {
    bench_.report().error(bench_.time(), "CMD.retrain at end %d: IRQ_STATUS 0x%02x, RETRAINS %u, expected %llu", end,
                          irq, retrains, static_cast<unsigned long long>(expected));
  }
}

// One poisoned transmission gives exactly one CRC error at the far end. Random bit errors on that
// direction stop meanwhile, so that no other flit fails.
void Soak::poison() {
  int end = pick(0, 1);
  int far = 1 - end;
  bench_.channel(end).set_ber(0.0);
  bench_.run(400);
  apb_[far].read_ok(AGD_CRC_ERRORS);
  uint64_t replays = bench_.checker().stats(end).replayed_flits;
  bench_.monitor(end).bad_crc_allowed = 1;
  apb_[end].write_ok(AGD_CMD, AGD_CMD_POISON);
  bench_.run(3000);
  uint32_t errors = apb_[far].read_ok(AGD_CRC_ERRORS);
  if (bench_.monitor(end).bad_crc_allowed != 0) {
    bench_.report().error(bench_.time(), "CMD.poison at end %d: no poisoned flit at the pins", end);
    bench_.monitor(end).bad_crc_allowed = 0;
  }
  if (errors != 1) {
    bench_.report().error(bench_.time(), "CMD.poison at end %d: far end counted %u CRC errors, expected 1", end, errors);
  }
  if (bench_.checker().stats(end).replayed_flits == replays) {
    bench_.report().error(bench_.time(), "CMD.poison at end %d: poisoned flit not replayed", end);
  }
  bench_.channel(end).set_ber(kBer);
}

void Soak::summary() const {
  std::printf("soak events:");
  for (int event = 0; event < kEvents; event++) std::printf(" %s %d", kEventNames[event], count[event]);
  std::printf("; inside a stack drain: cut %d retrain %d\n", overlapped[kCut], overlapped[kRetrain]);
}

int test_soak_mixed(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.0;
    bench.backpressure(end, 0.8, 0.0005);
  }
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  for (int end = 0; end < kEnds; end++) axi.driver(end).gap = 0.0;
  ApbPair apb(bench);
  StackTracker tracker(bench);
  Watchdog watchdog(bench);
  Soak soak(bench, apb, tracker);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("soak_mixed");
  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(AGD_IRQ_STATUS, AGD_IRQ_ALL);
    for (uint32_t counter : {AGD_OVERRUNS, AGD_ACK_OUT_OF_WINDOW, AGD_LOST_FLITS}) apb[end].read_ok(counter);
  }
  bench.channel(0).set_ber(kBer);
  bench.channel(1).set_ber(kBer);

  // Every kind once in random order, then random kinds until the cycle budget is spent
  const uint64_t budget = 200000;
  uint64_t end_time = bench.time() + budget;
  std::vector<Event> order;
  for (int event = 0; event < kEvents; event++) order.push_back(static_cast<Event>(event));
  std::shuffle(order.begin(), order.end(), bench.rng());
  const int weights[kEvents] = {3, 2, 2, 3, 3, 2, 2};
  std::discrete_distribution<int> draw(std::begin(weights), std::end(weights));
  size_t next = 0;
  while (bench.time() < end_time && !watchdog.hung()) {
    bench.run(std::uniform_int_distribution<int>(1000, 6000)(bench.rng()));
    Event event = next < order.size() ? order[next++] : static_cast<Event>(draw(bench.rng()));
    soak.run(event);
    if (!flits_both_ways(bench)) {
      bench.report().error(bench.time(), "soak: link not carrying flits after event %s", kEventNames[event]);
      break;
    }
  }

  soak.restore_stacks();
  bench.channel(0).set_ber(0.0);
  bench.channel(1).set_ber(0.0);
  bench.run(3000);
  soak.summary();
  for (int event = 0; event < kEvents; event++) {
    if (soak.count[event] == 0) bench.report().error(bench.time(), "soak: no %s event ran", kEventNames[event]);
  }

  // None of these events may have happened on a link that was never reset or taken down
  const uint32_t never = AGD_IRQ_LINK_DOWN | AGD_IRQ_OVERRUN | AGD_IRQ_DISABLED_DROP | AGD_IRQ_LOST_FLITS |
                         AGD_IRQ_DRAIN_TIMEOUT | AGD_IRQ_REMOTE_TIMEOUT;
  for (int end = 0; end < kEnds; end++) {
    uint32_t irq = apb[end].read_ok(AGD_IRQ_STATUS);
    uint32_t overruns = apb[end].read_ok(AGD_OVERRUNS);
    uint32_t out_of_window = apb[end].read_ok(AGD_ACK_OUT_OF_WINDOW);
    uint32_t lost = apb[end].read_ok(AGD_LOST_FLITS);
    if ((irq & never) || overruns || out_of_window || lost) {
      bench.report().error(bench.time(), "end %d after the soak: IRQ_STATUS 0x%02x, OVERRUNS %u, ACK_OUT_OF_WINDOW %u, "
                           "LOST_FLITS %u", end, irq, overruns, out_of_window, lost);
    }
  }
  if (soak.repairs) {
    bench.report().measure("soak_repair_worst", static_cast<double>(soak.worst_repair), "cycles", "<= 5000",
                           soak.worst_repair <= kRepairTarget);
  }
  if (tracker.epoch_errors()) bench.report().error(bench.time(), "epoch order broken at the pins");
  return bench.finish("soak_mixed");
}

LinkTestEntry soak_mixed_entry("soak_mixed", test_soak_mixed);

// STACK RECONFIGURATION STALL UNDER AXI LOAD
// Longest run of cycles without an AXI message slot delivered at one end's ports
class AxiGapWatch {
 public:
  AxiGapWatch(Bench& bench, int end) : bench_(bench), end_(end) {
    bench.on_cycle.push_back([this] { cycle(); });
    restart();
  }

  void restart() {
    last_ = bench_.time();
    longest_ = 0;
    seen_ = bench_.axi().delivered_slots[end_];
  }

  uint64_t longest() const {
    uint64_t open = bench_.time() - 1 - last_;
    return std::max(open, longest_);
  }

 private:
  void cycle() {
    uint64_t total = bench_.axi().delivered_slots[end_];
    if (total == seen_) return;
    seen_ = total;
    uint64_t now = bench_.time() - 1;
    longest_ = std::max(longest_, now - last_);
    last_ = now;
  }

  Bench& bench_;
  int end_;
  uint64_t last_ = 0;
  uint64_t longest_ = 0;
  uint64_t seen_ = 0;
};

bool commit_and_wait(Bench& bench, ApbPair& apb, StackTracker& tracker, int end, uint32_t enable) {
  uint64_t before = std::min(tracker.switches(0), tracker.switches(1));
  tracker.expect_commit(enable);
  apb[end].write_ok(AGD_SHADOW_CTRL, enable);
  apb[end].write_ok(AGD_COMMIT, 1);
  bool done = bench.run_until([&] { return tracker.switches(0) > before && tracker.switches(1) > before; },
                              kSwitchTimeout) &&
              bench.run_until(
                  [&] {
                    if (bench.time() % 16 != 0) return false;
                    return !CfgStatus::decode(apb[0].read_ok(AGD_CFG_STATUS)).pending &&
                           !CfgStatus::decode(apb[1].read_ok(AGD_CFG_STATUS)).pending;
                  },
                  kSwitchTimeout);
  if (!done) {
    bench.report().error(bench.time(), "commit of stacks %x at end %d did not switch both ends", enable, end);
  }
  return done;
}

// Every stack saturated both ways, AXI included, sinks always ready. The stall of a stack other
// than the one reconfigured is its longest delivery gap from the COMMIT write to 1,000 cycles after
// both ends switched, less its longest gap over 6,000 cycles without a reconfiguration.
int test_reconfig_stall_axi(BenchOptions& options) {
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  AxiTraffic& axi = bench.axi();
  axi.saturate();
  ApbPair apb(bench);
  StackTracker tracker(bench);
  Watchdog watchdog(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("reconfig_stall_axi");
  bench.run(3000);

  std::array<std::unique_ptr<AxiGapWatch>, kEnds> axi_gap;
  std::array<std::array<std::unique_ptr<GapWatch>, 3>, kEnds> gap;
  for (int end = 0; end < kEnds; end++) {
    axi_gap[end] = std::make_unique<AxiGapWatch>(bench, end);
    for (int stack = 1; stack < 3; stack++) gap[end][stack] = std::make_unique<GapWatch>(bench, end, 1u << stack);
  }
  auto longest = [&](int end, int stack) { return stack == 0 ? axi_gap[end]->longest() : gap[end][stack]->longest(); };
  auto restart = [&] {
    for (int end = 0; end < kEnds; end++) {
      axi_gap[end]->restart();
      for (int stack = 1; stack < 3; stack++) gap[end][stack]->restart();
    }
  };

  std::array<std::array<uint64_t, 3>, kEnds> baseline{};
  restart();
  bench.run(6000);
  for (int end = 0; end < kEnds; end++) {
    for (int stack = 0; stack < 3; stack++) baseline[end][stack] = longest(end, stack);
  }
  std::printf("longest delivery gap without reconfiguration: axi %llu and %llu, coh %llu and %llu, stream %llu and "
              "%llu cycles\n",
              static_cast<unsigned long long>(baseline[0][0]), static_cast<unsigned long long>(baseline[1][0]),
              static_cast<unsigned long long>(baseline[0][1]), static_cast<unsigned long long>(baseline[1][1]),
              static_cast<unsigned long long>(baseline[0][2]), static_cast<unsigned long long>(baseline[1][2]));

  for (int stack = 0; stack < 3; stack++) {
    for (bool enable : {false, true}) {
      uint32_t mask = enable ? kStacksAll : (kStacksAll & ~(1u << stack));

      // The AXI fabric stops issuing while its stack drains and stays disabled
      if (stack == 0 && !enable) axi.traffic(false);
      restart();
      bool done = commit_and_wait(bench, apb, tracker, 0, mask);
      if (stack == 0 && enable) axi.traffic(true);
      bench.run(1000);

      int64_t stall = 0;
      for (int end = 0; end < kEnds; end++) {
        for (int other = 0; other < 3; other++) {
          if (other == stack) continue;
          int64_t excess = static_cast<int64_t>(longest(end, other)) - static_cast<int64_t>(baseline[end][other]);
          stall = std::max(stall, excess);
          bench.report().note(bench.time(), "%s %s: end %d %s longest gap %llu cycles", enable ? "enable" : "disable",
                              kStackNames[stack], end, kStackNames[other],
                              static_cast<unsigned long long>(longest(end, other)));
        }
      }
      std::string label = std::string("axi_stall_") + (enable ? "enable_" : "disable_") + kStackNames[stack];
      bench.report().measure(label.c_str(), done ? static_cast<double>(stall) : 1e9, "cycles", "<= 64",
                             done && stall <= kStallTarget);
    }
  }
  if (watchdog.hung()) bench.report().error(bench.time(), "traffic stopped during the reconfigurations");
  bench.run(2000);
  return bench.finish("reconfig_stall_axi");
}

// BOTH ENDS REQUEST A REPAIR IN THE SAME CYCLE
// Both ends disable the same map lane in one cycle. Each direction has its receiver's own request
// and the SbRetrain of its transmitter, and must retrain once: each epoch goes up by exactly one
// and each map takes the spare. Enabling the lane again changes no map.
int test_repair_both_same_cycle(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.8, 0.0005);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("repair_both_same_cycle");
  bench.run(3000);

  const int lane = 5;
  int epoch[2] = {bench.monitor(0).map().epoch, bench.monitor(1).map().epoch};
  for (int end = 0; end < kEnds; end++) apb[end].write_ok(AGD_IRQ_STATUS, AGD_IRQ_ALL);
  apb[0].start(AGD_LANE_DISABLE_LO, true, 1u << lane);
  apb[1].start(AGD_LANE_DISABLE_LO, true, 1u << lane);
  if (!apb_both(bench, apb[0], apb[1])) bench.report().error(bench.time(), "a LANE_DISABLE write failed");
  if (apb[0].result().end != apb[1].result().end) {
    bench.report().error(bench.time(), "setup: LANE_DISABLE writes completed in cycles %llu and %llu",
                         static_cast<unsigned long long>(apb[0].result().end),
                         static_cast<unsigned long long>(apb[1].result().end));
  }
  uint64_t request = bench.time();

  bool done = bench.run_until(
      [&] {
        return flits_both_ways(bench) && !bench.monitor(0).map().contains(lane) &&
               !bench.monitor(1).map().contains(lane);
      },
      kSettleTimeout);
  if (!done) bench.report().error(bench.time(), "maps still carry lane %d after both ends disabled it", lane);
  std::printf("both maps without lane %d %llu cycles after the requests\n", lane,
              static_cast<unsigned long long>(bench.time() - request));

  // Long enough for a second retrain of either direction to show
  bench.run(15000);
  for (int end = 0; end < kEnds; end++) {
    int expected = (epoch[end] + 1) % 16;
    if (bench.monitor(end).map().epoch != expected) {
      bench.report().error(bench.time(), "end %d map epoch went from %d to %d, expected %d", end, epoch[end],
                           bench.monitor(end).map().epoch, expected);
    }
    check_map(bench, end, kNumLanes, {lane}, "repair");
    uint32_t irq = apb[end].read_ok(AGD_IRQ_STATUS);
    if (!(irq & AGD_IRQ_RETRAIN)) bench.report().error(bench.time(), "end %d IRQ_STATUS 0x%02x, no retrain", end, irq);
  }
  check_status(bench, apb, "repair");

  int renewed[2] = {bench.monitor(0).map().epoch, bench.monitor(1).map().epoch};
  apb[0].start(AGD_LANE_DISABLE_LO, true, 0);
  apb[1].start(AGD_LANE_DISABLE_LO, true, 0);
  if (!apb_both(bench, apb[0], apb[1])) bench.report().error(bench.time(), "a LANE_DISABLE write failed");
  bench.run(10000);
  for (int end = 0; end < kEnds; end++) {
    if (bench.monitor(end).map().epoch != renewed[end] || !bench.monitor(end).carrying_flits()) {
      bench.report().error(bench.time(), "end %d map changed from epoch %d to %d when the lane was enabled again", end,
                           renewed[end], bench.monitor(end).map().epoch);
    }
  }
  return bench.finish("repair_both_same_cycle");
}

// COHERENCE STACK DISABLED WHILE CREDITS ARE HELD
// Round 0: end 1's sinks hold end 0's coherence messages, so the proposer's credits are held far
// away. Round 1: end 0's own sinks hold end 1's, so the far end cannot drain. Either way no end
// may switch before the held messages leave, and nothing is dropped for the disabled stack.
int test_drain_coh_credits(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);

  // A port may still hold a message for a stalled sink when it switches, so sinks never stall here
  for (int end = 0; end < kEnds; end++) {
    bench.sinks_open(end);
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).enabled = false;
  }
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("drain_coh_credits");
  bench.run(1000);
  for (int end = 0; end < kEnds; end++) apb[end].write_ok(AGD_IRQ_STATUS, AGD_IRQ_ALL);

  const uint64_t target = std::min(60, kRxBufDepth - 4);
  uint64_t last_delivery = 0;
  int holder = 1;
  bench.model().on_deliver = [&](uint64_t time, int end, const Message& message, uint64_t) {
    if (end == holder && stack_of_vc(message.vc) == 1) last_delivery = time;
  };

  for (int round = 0; round < 2; round++) {
    holder = round == 0 ? 1 : 0;
    int sender = 1 - holder;
    for (int port = 0; port < 4; port++) bench.sink(holder, port).hold = true;

    // Fill every coherence VC of the holder with the target count
    std::array<uint64_t, 4> accepted{};
    for (int port = 0; port < 4; port++) {
      accepted[port] = bench.model().accepted[sender][port_vc(port)];
      bench.source(sender, port).enabled = true;
      bench.source(sender, port).gap = 0.0;
    }
    bench.run_until(
        [&] {
          bool all = true;
          for (int port = 0; port < 4; port++) {
            bool full = bench.model().accepted[sender][port_vc(port)] - accepted[port] >= target;
            if (full) bench.source(sender, port).enabled = false;
            all = all && full;
          }
          return all;
        },
        20000);
    bench.run(2000);
    uint64_t held = 0;
    for (int port = 0; port < 4; port++) held += bench.model().accepted[sender][port_vc(port)] - accepted[port];
    uint64_t delivered_before = 0;
    for (int port = 0; port < 4; port++) delivered_before += bench.model().delivered[holder][port_vc(port)];

    size_t switches = tracker.switches(0);
    tracker.expect_commit(kStackAxi | kStackStream);
    apb[0].write_ok(AGD_SHADOW_CTRL, kStackAxi | kStackStream);
    apb[0].write_ok(AGD_COMMIT, 1);
    bench.run(5000);
    bool proposer_switched = tracker.switches(0) != switches;
    bool far_switched = tracker.switches(1) != switches;
    if (proposer_switched || (round == 1 && far_switched)) {
      bench.report().error(bench.time(), "round %d: coherence disable switched (ends %d %d) with %llu messages held at "
                           "end %d", round, proposer_switched, far_switched, static_cast<unsigned long long>(held),
                           holder);
    }
    if (!CfgStatus::decode(apb[0].read_ok(AGD_CFG_STATUS)).pending) {
      bench.report().error(bench.time(), "round %d: CFG_STATUS of the proposer not pending", round);
    }

    for (int port = 0; port < 4; port++) bench.sink(holder, port).hold = false;
    bool done = bench.run_until([&] { return tracker.switches(0) > switches && tracker.switches(1) > switches; },
                                kSwitchTimeout);
    uint64_t delivered = 0;
    for (int port = 0; port < 4; port++) delivered += bench.model().delivered[holder][port_vc(port)];
    delivered -= delivered_before;
    std::printf("round %d: %llu of %llu held messages delivered, the last at %llu; switches at %llu and %llu\n",
                round, static_cast<unsigned long long>(delivered), static_cast<unsigned long long>(held),
                static_cast<unsigned long long>(last_delivery),
                static_cast<unsigned long long>(tracker.switch_time(0)),
                static_cast<unsigned long long>(tracker.switch_time(1)));
    for (int port = 0; port < 4; port++) {
      bench.report().note(bench.time(), "round %d %s: %llu accepted at end %d, %llu delivered at end %d", round,
                          vc_name(port_vc(port)),
                          static_cast<unsigned long long>(bench.model().accepted[sender][port_vc(port)]), sender,
                          static_cast<unsigned long long>(bench.model().delivered[holder][port_vc(port)]), holder);
    }
    int drained = round == 0 ? 0 : 1;  // the end whose credits were held
    if (!done || delivered != held || tracker.switch_time(drained) < last_delivery) {
      bench.report().error(bench.time(), "round %d: switched %d, %llu of %llu held messages delivered, end %d switched "
                           "at %llu, the last held message left at %llu", round, done,
                           static_cast<unsigned long long>(delivered), static_cast<unsigned long long>(held), drained,
                           static_cast<unsigned long long>(tracker.switch_time(drained)),
                           static_cast<unsigned long long>(last_delivery));
    }
    commit_and_wait(bench, apb, tracker, 0, kStacksAll);
    bench.run(1000);
  }

  for (int end = 0; end < kEnds; end++) {
    uint32_t irq = apb[end].read_ok(AGD_IRQ_STATUS);
    if (irq & AGD_IRQ_DISABLED_DROP) {
      bench.report().error(bench.time(), "end %d dropped a message for the disabled stack (IRQ_STATUS 0x%02x)", end, irq);
    }
  }
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) {
      bench.source(end, port).enabled = true;
      bench.source(end, port).gap = 0.3;
    }
  }
  bench.run(3000);
  return bench.finish("drain_coh_credits");
}

LinkTestEntry reconfig_stall_axi_entry("reconfig_stall_axi", test_reconfig_stall_axi);
LinkTestEntry repair_both_same_cycle_entry("repair_both_same_cycle", test_repair_both_same_cycle);
LinkTestEntry drain_coh_credits_entry("drain_coh_credits", test_drain_coh_credits);

}  // namespace
