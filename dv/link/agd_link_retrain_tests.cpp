#include <array>
#include <cstdio>
#include <map>
#include <vector>

#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_regs.h"

using namespace agd;

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kRetrainTimeout = 40000;
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;

// Retrain causes as the RETRAIN message and the error log code them
constexpr int kCauseLaneErr = 3;
constexpr int kCauseSoftware = 4;

constexpr int kNear = 0;  // the end where software starts the change
constexpr int kFar = 1;
constexpr int kDisabledLane = 5;
constexpr int kSbRetrainType = 3;
constexpr uint32_t kLongSbTimeout = 6000;  // clocks, well past the length of one retrain
constexpr uint64_t kErrorWindow = 20000;  // cycles at the error rate before and after the change

enum class Change { kCommand, kLaneDisable, kWidth };

int width_code(int width) { return width == 32 ? 2 : width == 16 ? 1 : 0; }

void set_max_width(ApbPort& port, int width) {
  uint32_t ctrl = port.read_ok(AGD_CTRL);
  uint32_t field = static_cast<uint32_t>(width_code(width)) << AGD_CTRL_MAX_WIDTH_SHIFT;
  port.write_ok(AGD_CTRL, (ctrl & ~AGD_CTRL_MAX_WIDTH_MASK) | field);
}

bool carrying(Bench& bench) { return bench.monitor(0).carrying_flits() && bench.monitor(1).carrying_flits(); }

bool bring_up(Bench& bench, ApbPair& apb) {
  bench.reset_both(20);
  if (!bench.wait_link_up(kBringUpCycles)) return false;
  for (int end = 0; end < kEnds; end++) {
    ApbResult id = apb[end].read(AGD_ID);
    if (id.ok() && id.data == kIdValue) continue;
    bench.report().error(bench.time(), "end %d ID read ended with %s: no register file", end,
                         apb_status_name(id.status));
    return false;
  }
  return true;
}

// Both directions at the width, reached by max_width at both ends
bool reach_width(Bench& bench, ApbPair& apb, int width) {
  if (bench.monitor(0).map().width == width && bench.monitor(1).map().width == width) return true;
  for (int end = 0; end < kEnds; end++) set_max_width(apb[end], width);
  bool done = bench.run_until(
      [&] { return carrying(bench) && bench.monitor(0).map().width == width && bench.monitor(1).map().width == width; },
      kRetrainTimeout);
  if (!done) bench.report().error(bench.time(), "setup: maps not at x%d after max_width", width);
  return done;
}

// ERROR LOG AND COUNTERS
struct Window {
  std::array<uint32_t, kEnds> log_next{};
  std::array<uint32_t, kEnds> crc_errors{};
  std::array<uint32_t, kEnds> retrains{};
  std::array<std::vector<int>, kEnds> causes;  // detail of every retrain entry written
  std::array<int, kEnds> other_entries{};
  std::array<uint64_t, kEnds> epoch_steps{};    // by transmitting end, as the monitors saw the maps
};

// Clears the counters and notes where the log goes on
void open_window(Bench& bench, ApbPair& apb, Window& window) {
  for (int end = 0; end < kEnds; end++) {
    window.epoch_steps[end] = bench.monitor(end).epoch_steps;
    apb[end].read_ok(AGD_CRC_ERRORS);
    apb[end].read_ok(AGD_RETRAINS);
    window.log_next[end] = apb[end].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
  }
}

void close_window(Bench& bench, ApbPair& apb, Window& window) {
  for (int end = 0; end < kEnds; end++) {
    window.epoch_steps[end] = bench.monitor(end).epoch_steps - window.epoch_steps[end];
    window.crc_errors[end] = apb[end].read_ok(AGD_CRC_ERRORS);
    window.retrains[end] = apb[end].read_ok(AGD_RETRAINS);
    uint32_t next = apb[end].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
    for (uint32_t entry = window.log_next[end]; entry != next; entry = (entry + 1) % AGD_ERRLOG_ENTRIES) {
      uint32_t word = apb[end].read_ok(AGD_ERRLOG_CODE(entry));
      uint32_t code = AGD_FIELD_GET(word, AGD_ERRLOG_CODE);
      if (code == AGD_ERR_RETRAIN) {
        window.causes[end].push_back(static_cast<int>(AGD_FIELD_GET(word, AGD_ERRLOG_DETAIL)));
      } else {
        window.other_entries[end]++;
      }
    }
    std::printf("end %d: CRC_ERRORS %u, RETRAINS %u, retrain log causes", end, window.crc_errors[end],
                window.retrains[end]);
    for (int cause : window.causes[end]) std::printf(" %d", cause);
    std::printf(", %d other entries, transmit map epoch moved by %llu\n", window.other_entries[end],
                static_cast<unsigned long long>(window.epoch_steps[end]));
  }
}

// Each end counts every retrain of either direction, and each retrain of a direction moves its
// map epoch by one
void expect_retrains(Bench& bench, const Window& window) {
  uint64_t expected = window.epoch_steps[0] + window.epoch_steps[1];
  for (int end = 0; end < kEnds; end++) {
    if (window.retrains[end] != expected) {
      bench.report().error(bench.time(), "end %d RETRAINS %u, expected %llu for map epochs moved by %llu and %llu", end,
                           window.retrains[end], static_cast<unsigned long long>(expected),
                           static_cast<unsigned long long>(window.epoch_steps[0]),
                           static_cast<unsigned long long>(window.epoch_steps[1]));
    }
  }
}

void expect_causes(Bench& bench, const Window& window, int cause) {
  for (int end = 0; end < kEnds; end++) {
    if (window.causes[end].empty()) {
      bench.report().error(bench.time(), "end %d logged no retrain", end);
    }
    for (int logged : window.causes[end]) {
      if (logged != cause) {
        bench.report().error(bench.time(), "end %d logged a retrain with cause %d, expected %d", end, logged, cause);
      }
    }
  }
}

// PHY RECORD OF FLIT ROWS HIT
// Counts the flits at one transmitter's pins whose rows took a bit error on a lane of the map, from
// the PHY model's own record of what it injected. Each such flit fails its CRC at the far end.
class HitFlits {
 public:
  HitFlits(Bench& bench, int transmitter) : bench_(bench), transmitter_(transmitter) {
    bench.monitor(transmitter).on_flit.push_back([this](const FlitSeen& seen) {
      if (!on_) return;
      // The last row enters the channel in this cycle's step, after the monitor
      uint64_t last = bench_.channel(transmitter_).steps();
      flits_.push_back({last + 1 - static_cast<uint64_t>(seen.rows), last, seen.map.mask});
    });
  }

  void start(double ber) {
    on_ = true;
    bench_.channel(transmitter_).record_injections = true;
    bench_.channel(transmitter_).set_ber(ber);
  }

  void stop() {
    bench_.channel(transmitter_).set_ber(0.0);
    on_ = false;
  }

  uint64_t count() const {
    std::map<uint64_t, uint64_t> lanes_hit;  // entry step, lanes
    for (const auto& injection : bench_.channel(transmitter_).injections) {
      lanes_hit[injection.entered] |= 1ull << injection.lane;
    }
    uint64_t hit = 0;
    for (const auto& flit : flits_) {
      bool any = false;
      for (auto it = lanes_hit.lower_bound(flit.first); it != lanes_hit.end() && it->first <= flit.last; ++it) {
        any = any || (it->second & flit.mask) != 0;
      }
      hit += any;
    }
    return hit;
  }

  uint64_t injected_words() const { return bench_.channel(transmitter_).injections.size(); }
  size_t flits() const { return flits_.size(); }

 private:
  struct Rows {
    uint64_t first;
    uint64_t last;
    uint64_t mask;
  };
  Bench& bench_;
  int transmitter_;
  bool on_ = false;
  std::vector<Rows> flits_;
};

// ONE CHANGE AT ONE END UNDER SATURATED TRAFFIC
// The change starts at the near end. Neither receiver may count a CRC error, both logs must give
// the cause of the change, and the scoreboard checks delivery when the bench finishes.
int retrain_case(BenchOptions& options, const char* name, Change change, int width, double ber) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  if (!bring_up(bench, apb)) return bench.finish(name);
  bench.run(2000);
  if (!reach_width(bench, apb, width)) return bench.finish(name);
  bench.run(3000);

  Window window;
  open_window(bench, apb, window);
  HitFlits hits_near(bench, kNear);
  HitFlits hits_far(bench, kFar);
  if (ber > 0.0) {
    hits_near.start(ber);
    hits_far.start(ber);
    bench.run(kErrorWindow);
  }

  const int near_tx_epoch = bench.monitor(kNear).map().epoch;
  const int near_rx_epoch = bench.monitor(kFar).map().epoch;
  int cause = kCauseLaneErr;
  int new_width = width;
  switch (change) {
    case Change::kCommand:
      cause = kCauseSoftware;
      apb[kNear].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
      break;
    case Change::kLaneDisable:
      apb[kNear].write_ok(AGD_LANE_DISABLE_LO, 1u << kDisabledLane);
      break;
    case Change::kWidth:
      new_width = width == 8 ? 16 : width / 2;
      set_max_width(apb[kNear], new_width);
      break;
  }
  uint64_t start = bench.time();

  // The near receive direction changes in every case, its transmit direction unless only the width
  // limit changed
  bool both = change != Change::kWidth;
  bool done = bench.run_until(
      [&] {
        if (!carrying(bench) || bench.monitor(kFar).map().epoch == near_rx_epoch) return false;
        if (bench.monitor(kFar).map().width != new_width) return false;
        return !both || bench.monitor(kNear).map().epoch != near_tx_epoch;
      },
      kRetrainTimeout);
  if (!done) bench.report().error(bench.time(), "maps not changed %llu cycles after the write",
                                  static_cast<unsigned long long>(kRetrainTimeout));
  std::printf("maps changed %llu cycles after the write: near transmit x%d epoch %d, near receive x%d epoch %d\n",
              static_cast<unsigned long long>(bench.time() - start), bench.monitor(kNear).map().width,
              bench.monitor(kNear).map().epoch, bench.monitor(kFar).map().width, bench.monitor(kFar).map().epoch);
  if (change == Change::kLaneDisable) {
    for (int end = 0; end < kEnds; end++) {
      if (bench.monitor(end).map().contains(kDisabledLane)) {
        bench.report().error(bench.time(), "end %d transmit map still holds disabled lane %d", end, kDisabledLane);
      }
    }
  }
  bench.run(5000);
  if (ber > 0.0) {
    bench.run(kErrorWindow);
    hits_near.stop();
    hits_far.stop();
    bench.run(3000);
  }

  close_window(bench, apb, window);
  expect_causes(bench, window, cause);
  // The near receiver leaves ACTIVE at once, and a flit it was receiving is completed with bad
  // beats, which is one CRC error at most. It drops, unchecked, what the far end sends until the
  // request reaches it.
  if (ber == 0.0) {
    if (window.crc_errors[kFar] != 0) {
      bench.report().error(bench.time(), "far end counted %u CRC errors, none injected", window.crc_errors[kFar]);
    }
    if (window.crc_errors[kNear] > 1) {
      bench.report().error(bench.time(), "near end counted %u CRC errors, none injected", window.crc_errors[kNear]);
    }
  } else {
    // The far receiver frames every flit the near end sends
    uint64_t far_expected = hits_near.count();
    uint64_t near_bound = hits_far.count() + 1;
    std::printf("far end: %u CRC errors, %llu flits of %zu hit (%llu words); near end: %u CRC errors, at most %llu\n",
                window.crc_errors[kFar], static_cast<unsigned long long>(far_expected), hits_near.flits(),
                static_cast<unsigned long long>(hits_near.injected_words()), window.crc_errors[kNear],
                static_cast<unsigned long long>(near_bound));
    if (window.crc_errors[kFar] != far_expected) {
      bench.report().error(bench.time(), "far end counted %u CRC errors, the PHY hit %llu flits", window.crc_errors[kFar],
                           static_cast<unsigned long long>(far_expected));
    }
    if (window.crc_errors[kNear] > near_bound) {
      bench.report().error(bench.time(), "near end counted %u CRC errors, the PHY hit %llu flits",
                           window.crc_errors[kNear], static_cast<unsigned long long>(near_bound));
    }
  }
  // One retrain of each direction that changes, so the epochs check the monitors as well
  uint64_t near_steps = both ? 1 : 0;
  if (ber == 0.0 && (window.epoch_steps[kNear] != near_steps || window.epoch_steps[kFar] != 1)) {
    bench.report().error(bench.time(), "map epochs moved by %llu (near transmit) and %llu (near receive), expected "
                         "%llu and 1", static_cast<unsigned long long>(window.epoch_steps[kNear]),
                         static_cast<unsigned long long>(window.epoch_steps[kFar]),
                         static_cast<unsigned long long>(near_steps));
  }
  expect_retrains(bench, window);
  return bench.finish(name);
}

int not_applicable(const char* name) {
  std::printf("TEST NOT APPLICABLE: %s needs the x32 build\n", name);
  return 1;
}

int test_command_x32(BenchOptions& o) {
  return kSmall ? not_applicable("retrain_command_x32") : retrain_case(o, "retrain_command_x32", Change::kCommand, 32, 0.0);
}
int test_command_x16(BenchOptions& o) {
  return kSmall ? not_applicable("retrain_command_x16") : retrain_case(o, "retrain_command_x16", Change::kCommand, 16, 0.0);
}
int test_command_x8(BenchOptions& o) { return retrain_case(o, "retrain_command_x8", Change::kCommand, 8, 0.0); }
int test_lane_x32(BenchOptions& o) {
  return kSmall ? not_applicable("retrain_lane_x32") : retrain_case(o, "retrain_lane_x32", Change::kLaneDisable, 32, 0.0);
}
int test_lane_x16(BenchOptions& o) {
  return kSmall ? not_applicable("retrain_lane_x16") : retrain_case(o, "retrain_lane_x16", Change::kLaneDisable, 16, 0.0);
}
int test_lane_x8(BenchOptions& o) { return retrain_case(o, "retrain_lane_x8", Change::kLaneDisable, 8, 0.0); }
int test_width_x32(BenchOptions& o) {
  return kSmall ? not_applicable("retrain_width_x32") : retrain_case(o, "retrain_width_x32", Change::kWidth, 32, 0.0);
}
int test_width_x16(BenchOptions& o) {
  return kSmall ? not_applicable("retrain_width_x16") : retrain_case(o, "retrain_width_x16", Change::kWidth, 16, 0.0);
}
int test_width_x8(BenchOptions& o) {
  return kSmall ? not_applicable("retrain_width_x8") : retrain_case(o, "retrain_width_x8", Change::kWidth, 8, 0.0);
}
int test_command_ber(BenchOptions& o) {
  int width = kSmall ? 8 : 32;
  return retrain_case(o, "retrain_command_ber", Change::kCommand, width, 1e-7);
}

// STALE FAR REQUEST
// A lane of the near transmit map alone is disabled, so only that direction retrains. The first
// transmission of its RETRAIN request is lost on the sideband, the far receiver retrains without
// it, and the retransmission arrives after the direction is back in ACTIVE. It names the old epoch
// and must start nothing: one retrain at each end.
int test_stale_request(BenchOptions& options) {
  const char* name = "retrain_stale_request";
  if (kSmall) return not_applicable(name);
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  if (!bring_up(bench, apb)) return bench.finish(name);
  bench.run(2000);

  // Near receive direction at x16, so lane 20 is in the near transmit map only
  const int lane = 20;
  set_max_width(apb[kNear], 16);
  bool narrow = bench.run_until([&] { return carrying(bench) && bench.monitor(kFar).map().width == 16; },
                                kRetrainTimeout);
  if (!narrow) {
    bench.report().error(bench.time(), "setup: near receive direction not at x16");
    return bench.finish(name);
  }
  bench.run(3000);

  // The retransmission comes one sideband timeout after the lost frame. A long timeout at the near
  // end puts it after the retrain however the far receiver was taken out of ACTIVE.
  uint32_t sideband = apb[kNear].read_ok(AGD_SB_CFG);
  apb[kNear].write_ok(AGD_SB_CFG, (sideband & ~AGD_SB_CFG_TIMEOUT_MASK) | (kLongSbTimeout << AGD_SB_CFG_TIMEOUT_SHIFT));

  Window window;
  open_window(bench, apb, window);
  const int epoch = bench.monitor(kNear).map().epoch;
  const size_t frames_before = bench.sideband(kNear).frames.size();
  bench.sideband(kNear).drop_type = kSbRetrainType;
  apb[kNear].write_ok(AGD_LANE_DISABLE_LO, 1u << lane);
  uint64_t start = bench.time();

  bool back = bench.run_until(
      [&] { return carrying(bench) && bench.monitor(kNear).map().epoch != epoch; }, kRetrainTimeout);
  uint64_t back_step = bench.sideband(kNear).steps();
  if (!back) bench.report().error(bench.time(), "near transmit direction did not retrain");
  std::printf("near transmit direction back at x%d epoch %d, %llu cycles after the write\n",
              bench.monitor(kNear).map().width, bench.monitor(kNear).map().epoch,
              static_cast<unsigned long long>(bench.time() - start));

  // The retransmitted request must reach the far end after that
  auto retrain_frames = [&] {
    std::vector<uint64_t> ends;
    const auto& frames = bench.sideband(kNear).frames;
    for (size_t i = frames_before; i < frames.size(); i++) {
      if (static_cast<int>(frames[i].first & 0xfu) == kSbRetrainType) ends.push_back(frames[i].second);
    }
    return ends;
  };
  bool resent = bench.run_until([&] { return retrain_frames().size() >= 2; }, 4 * kLongSbTimeout);
  std::vector<uint64_t> ends = retrain_frames();
  if (!resent || bench.sideband(kNear).frames_dropped != 1) {
    bench.report().error(bench.time(), "setup: %zu RETRAIN frames sent, %llu dropped", ends.size(),
                         static_cast<unsigned long long>(bench.sideband(kNear).frames_dropped));
  } else if (ends[1] <= back_step) {
    bench.report().error(bench.time(), "setup: the retransmitted RETRAIN ended %llu cycles before the direction was back",
                         static_cast<unsigned long long>(back_step - ends[1]));
  } else {
    std::printf("retransmitted RETRAIN ended %llu cycles after the direction was back\n",
                static_cast<unsigned long long>(ends[1] - back_step));
  }
  bench.run(8000);

  close_window(bench, apb, window);
  expect_causes(bench, window, kCauseLaneErr);
  expect_retrains(bench, window);
  for (int end = 0; end < kEnds; end++) {
    if (window.retrains[end] != 1 || window.causes[end].size() != 1) {
      bench.report().error(bench.time(), "end %d: RETRAINS %u and %zu retrain log entries, expected one each", end,
                           window.retrains[end], window.causes[end].size());
    }
    if (window.crc_errors[end] != 0) {
      bench.report().error(bench.time(), "end %d counted %u CRC errors, none injected", end, window.crc_errors[end]);
    }
  }
  if (bench.monitor(kNear).map().epoch != ((epoch + 1) & 0xf) || bench.monitor(kNear).map().contains(lane)) {
    bench.report().error(bench.time(), "near transmit map at epoch %d (from %d), lane %d %s",
                         bench.monitor(kNear).map().epoch, epoch, lane,
                         bench.monitor(kNear).map().contains(lane) ? "still in" : "out");
  }
  return bench.finish(name);
}

LinkTestEntry command_x32_entry("retrain_command_x32", test_command_x32);
LinkTestEntry command_x16_entry("retrain_command_x16", test_command_x16);
LinkTestEntry command_x8_entry("retrain_command_x8", test_command_x8);
LinkTestEntry lane_x32_entry("retrain_lane_x32", test_lane_x32);
LinkTestEntry lane_x16_entry("retrain_lane_x16", test_lane_x16);
LinkTestEntry lane_x8_entry("retrain_lane_x8", test_lane_x8);
LinkTestEntry width_x32_entry("retrain_width_x32", test_width_x32);
LinkTestEntry width_x16_entry("retrain_width_x16", test_width_x16);
LinkTestEntry width_x8_entry("retrain_width_x8", test_width_x8);
LinkTestEntry command_ber_entry("retrain_command_ber", test_command_ber);
LinkTestEntry stale_entry("retrain_stale_request", test_stale_request);

}  // namespace
