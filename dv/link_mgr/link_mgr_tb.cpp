#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <limits>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vagd_link_mgr_tb.h"
#include "../coverage/agd_coverage.h"

namespace {

// CONFIGURATION
#ifdef AGD_SMALL
constexpr int kNumLanes = 8;
constexpr int kPhysLanes = 9;
#else
constexpr int kNumLanes = 32;
constexpr int kPhysLanes = 34;
#endif
constexpr int kMaxLanes = 40;
constexpr int kMapBits = 46;
constexpr int kChannelDelay = 40;  // distributor to deskew, cycles
constexpr int kSbDelay = 30;       // sideband wire, cycles
constexpr int kLockWords = 8;
constexpr int kAlignDelay = 48;
constexpr int kMarkerPeriod = 32;
constexpr int kBringUpLimit = 30000;
constexpr int kPrbsTestClocks = 512;
constexpr int kSbTimeout = 1600;

enum LinkState { kReset = 0, kParam, kTrain, kAlign, kActive, kRetrain, kDown };
enum TxMode { kTxOff = 0, kTxPrbs, kTxAlign, kTxActive };
enum RxMode { kRxOff = 0, kRxTrain, kRxAlign, kRxActive };
enum Cause { kCauseCrc = 0, kCauseReplay = 1 };
enum Width { kWidth8 = 0, kWidth16 = 1, kWidth32 = 2 };

const char* StateName(int s) {
  static const char* names[] = {"RESET", "PARAM", "TRAIN", "ALIGN", "ACTIVE", "RETRAIN", "DOWN", "?"};
  return names[s & 7];
}

// PORT ACCESS
uint64_t Mask(int width) { return width >= 64 ? ~0ULL : ((1ULL << width) - 1); }

template <std::size_t N>
uint64_t Get(const VlWide<N>& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    if ((w[b / 32] >> (b % 32)) & 1) v |= 1ULL << i;
  }
  return v;
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
uint64_t Get(T v, int lsb, int width) {
  return (static_cast<uint64_t>(v) >> lsb) & Mask(width);
}

template <std::size_t N>
void Set(VlWide<N>& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    uint32_t bit = 1U << (b % 32);
    if ((v >> i) & 1) w[b / 32] |= bit;
    else w[b / 32] &= ~bit;
  }
}

template <typename T, typename std::enable_if<std::is_integral<T>::value, int>::type = 0>
void Set(T& port, int lsb, int width, uint64_t v) {
  uint64_t cur = static_cast<uint64_t>(port);
  cur = (cur & ~(Mask(width) << lsb)) | ((v & Mask(width)) << lsb);
  port = static_cast<T>(cur);
}

struct Map {
  uint64_t mask = 0;
  int width = 0;
  int epoch = 0;
  bool operator==(const Map& o) const { return mask == o.mask && width == o.width && epoch == o.epoch; }
  bool operator!=(const Map& o) const { return !(*this == o); }
};

Map DecodeMap(uint64_t bits) {
  Map m;
  m.epoch = static_cast<int>(bits & 0xF);
  m.width = static_cast<int>((bits >> 4) & 3);
  m.mask = (bits >> 6) & Mask(kMaxLanes);
  return m;
}

int WidthLanes(int width) { return width == kWidth32 ? 32 : width == kWidth16 ? 16 : 8; }

// CHECK REPORTING
std::string g_test;
uint64_t g_cycle = 0;
int g_failures = 0;
int g_test_failures = 0;
bool g_trace = false;

void Fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void Fail(const char* fmt, ...) {
  ++g_failures;
  ++g_test_failures;
  if (g_test_failures <= 10) {
    std::printf("  FAIL [%s] cycle %llu: ", g_test.c_str(), static_cast<unsigned long long>(g_cycle));
    va_list args;
    va_start(args, fmt);
    std::vprintf(fmt, args);
    va_end(args);
    std::printf("\n");
  }
}

#define CHECK(cond, ...)            \
  do {                              \
    if (!(cond)) Fail(__VA_ARGS__); \
  } while (0)

// MODEL STATE
struct EndOut {
  int tx_state = 0;
  int tx_mode = 0;
  int rx_state = 0;
  int rx_mode = 0;
  Map tx_map;
  Map rx_map;
  bool deskew_flush = false;
  bool rx_ready = false;
  int rx_epoch = 0;
  uint64_t lane_en = 0;
  bool link_flush = false;
  bool replay_resume = false;
  bool tx_active = false;
  bool link_active = false;
  bool link_up = false;
  bool marker_req = false;
  bool link_down = false;
  int down_cause = 0;
  int down_start = 0;  // bit 0 receive, bit 1 transmit
  int down_start_cause = 0;
  int retrain_count = 0;
  uint64_t lane_failed = 0;
  bool sb_failed = false;
  int sb_tx = 1;
  bool lm_valid = false;
  bool lm_ready = false;
  uint64_t lm_msg = 0;
  bool sb_rx_valid = false;
  uint64_t sb_rx_msg = 0;
  bool sb_cancel = false;
  bool reg_ready = false;
  bool reg_done = false;
};

// SIDEBAND MESSAGES
enum SbType { kSbHello = 1, kSbParam = 2, kSbRetrain = 3, kSbMap = 4, kSbRegRead = 7, kSbAck = 10 };

int SbTypeOf(uint64_t msg) { return static_cast<int>(msg & 0xF); }
uint64_t SbPayloadOf(uint64_t msg) { return msg >> 8; }

struct SbEvent {
  uint64_t cycle;
  uint64_t msg;
};

struct Snapshot {
  int mode = kTxOff;
  Map map;
  bool rx_ready = false;
  int rx_epoch = 0;
  bool tx_active = false;
  uint64_t lane_en = 0;
};

// One direction: the distributor of end `from`, the lanes, and the deskew of the other end.
struct Channel {
  int applied_mode = kTxOff;
  Map applied_map;
  int pending = 0;
  std::deque<Snapshot> line;
  int lock_count[kMaxLanes] = {};
  bool valid_prev[kMaxLanes] = {};
  int align_count = 0;
  uint64_t cut = 0;
  double noise[kMaxLanes] = {};
  std::deque<int> sb_line;
  bool sb_cut = false;

  // Frame decoder on the sending side, for corrupting one frame of a chosen type
  int sb_prev = 1;
  bool sb_in_frame = false;
  int sb_clock = 0;
  int sb_type = 0;
  int corrupt_type = -1;
  uint32_t corrupt_mask = 0;  // bit i: the i-th frame of corrupt_type from now gets a CRC bit flipped
  bool corrupting = false;
  int corrupted = 0;
};

struct Inject {
  bool overflow = false;
  uint64_t overflow_lanes = 0;  // named in the cycle after the overflow, as the deskew does
  uint64_t names_due = 0;
  bool crc_error = false;
  bool hold_flits = false;  // no CRC-good flit arrives
  bool misaligned = false;
  bool hold_align = false;  // the deskew never aligns
  bool retrain = false;
  int cause = 0;
  uint64_t marker_err = 0;
  uint64_t prbs_err = 0;
  bool stale_status = false;
  int stale_epoch = 0;
  bool force_lock = false;  // lock_lanes and prbs_err replace the lane model
  uint64_t lock_lanes = 0;
};

struct Counters {
  int link_flush = 0;
  int replay_resume = 0;
  int marker_req = 0;
  int tx_left_active = 0;
  int rx_left_active = 0;
  int sb_cancel = 0;
  int reg_done = 0;
};

struct DownEvent {
  uint64_t cycle;
  int directions;
  int cause;
};

Vagd_link_mgr_tb* g_top = nullptr;
std::mt19937_64 g_rng;
EndOut g_out[2];
EndOut g_prev[2];
Channel g_ch[2];  // index = transmitting end
Inject g_inject[2];
Counters g_count[2];
bool g_in_reset[2] = {true, true};
uint64_t g_release_cycle[2] = {};
uint64_t g_disable[2] = {};
uint64_t g_disable_cycle[2] = {};  // last change of g_disable
int g_train_run[2] = {};           // cycles the transmitter has been in TRAIN
int g_max_width[2] = {kWidth32, kWidth32};
std::vector<SbEvent> g_handed[2];    // messages the link manager handed to its sideband
std::vector<SbEvent> g_received[2];  // messages the sideband passed up, kept across resets
uint64_t g_failed_expected[2] = {};  // receive lanes the test expects marked failed
uint64_t g_test_fail_expected[2] = {};  // receive lanes the test expects to fail their PRBS test
std::vector<DownEvent> g_down_events[2];

uint64_t Rand(uint64_t n) { return n ? g_rng() % n : 0; }
double RandUnit() { return static_cast<double>(g_rng() >> 11) / static_cast<double>(1ULL << 53); }

void ReadOutputs() {
  for (int e = 0; e < 2; ++e) {
    EndOut& o = g_out[e];
    o.tx_state = static_cast<int>(Get(g_top->tx_state, 3 * e, 3));
    o.rx_state = static_cast<int>(Get(g_top->rx_state, 3 * e, 3));
    o.tx_mode = static_cast<int>(Get(g_top->tx_mode, 2 * e, 2));
    o.rx_mode = static_cast<int>(Get(g_top->rx_mode, 2 * e, 2));
    o.tx_map = DecodeMap(Get(g_top->tx_map, kMapBits * e, kMapBits));
    o.rx_map = DecodeMap(Get(g_top->rx_map, kMapBits * e, kMapBits));
    o.deskew_flush = Get(g_top->deskew_flush, e, 1);
    o.rx_ready = Get(g_top->rx_ready, e, 1);
    o.rx_epoch = static_cast<int>(Get(g_top->rx_map_epoch, 4 * e, 4));
    o.lane_en = Get(g_top->lane_en, kMaxLanes * e, kMaxLanes);
    o.link_flush = Get(g_top->link_flush, e, 1);
    o.replay_resume = Get(g_top->replay_resume, e, 1);
    o.tx_active = Get(g_top->tx_active, e, 1);
    o.link_active = Get(g_top->link_active, e, 1);
    o.link_up = Get(g_top->link_up, e, 1);
    o.marker_req = Get(g_top->marker_req, e, 1);
    o.link_down = Get(g_top->link_down, e, 1);
    o.down_cause = static_cast<int>(Get(g_top->down_cause, 4 * e, 4));
    o.down_start = static_cast<int>(Get(g_top->down_start, 2 * e, 2));
    o.down_start_cause = static_cast<int>(Get(g_top->down_start_cause, 4 * e, 4));
    o.retrain_count = static_cast<int>(Get(g_top->retrain_count, 16 * e, 16));
    o.lane_failed = Get(g_top->lane_failed, kMaxLanes * e, kMaxLanes);
    o.sb_failed = Get(g_top->sb_failed, e, 1);
    o.sb_tx = static_cast<int>(Get(g_top->sb_tx, e, 1));
    o.lm_valid = Get(g_top->lm_valid, e, 1);
    o.lm_ready = Get(g_top->lm_ready, e, 1);
    o.lm_msg = Get(g_top->lm_msg, 64 * e, 64);
    o.sb_rx_valid = Get(g_top->sb_rx_valid, e, 1);
    o.sb_rx_msg = Get(g_top->sb_rx_msg, 64 * e, 64);
    o.sb_cancel = Get(g_top->sb_cancel, e, 1);
    o.reg_ready = Get(g_top->reg_ready, e, 1);
    o.reg_done = Get(g_top->reg_done, e, 1);
  }
}

// Every end's view of the far receiver, and the invariants that join the two ends.
void CheckEnds() {
  for (int e = 0; e < 2; ++e) {
    const EndOut& o = g_out[e];
    const EndOut& p = g_prev[e];
    const EndOut& far = g_out[1 - e];
    if (g_in_reset[e]) continue;
    if (g_trace && (o.tx_state != p.tx_state || o.rx_state != p.rx_state))
      std::printf("    %llu end %d tx %s rx %s\n", static_cast<unsigned long long>(g_cycle), e,
                  StateName(o.tx_state), StateName(o.rx_state));
    if (o.tx_state == kActive && p.tx_state != kActive) {
      CHECK(far.rx_ready && far.rx_epoch == o.tx_map.epoch && far.rx_map == o.tx_map,
            "end %d transmitter went ACTIVE on epoch %d, far receiver ready %d on epoch %d", e,
            o.tx_map.epoch, far.rx_ready, far.rx_epoch);
    }
    if (p.tx_state == kActive && o.tx_state != kActive) ++g_count[e].tx_left_active;
    if (p.rx_state == kActive && o.rx_state != kActive) ++g_count[e].rx_left_active;
    if (o.link_flush) ++g_count[e].link_flush;
    if (o.replay_resume) ++g_count[e].replay_resume;
    if (o.marker_req) ++g_count[e].marker_req;
    if (o.sb_cancel) ++g_count[e].sb_cancel;
    if (o.reg_done) ++g_count[e].reg_done;
    if (o.lm_valid && o.lm_ready) g_handed[e].push_back({g_cycle, o.lm_msg});
    if (o.sb_rx_valid) g_received[e].push_back({g_cycle, o.sb_rx_msg});
    if (g_trace && o.sb_rx_valid)
      std::printf("    %llu end %d takes %016llx\n", static_cast<unsigned long long>(g_cycle), e,
                  static_cast<unsigned long long>(o.sb_rx_msg));
    CHECK(!(o.link_up && o.link_down), "end %d link up and down at once", e);

    // One LINK_DOWN event per direction, in the cycle the direction shows LINK_DOWN first
    int entered = (o.rx_state == kDown && p.rx_state != kDown ? 1 : 0) |
                  (o.tx_state == kDown && p.tx_state != kDown ? 2 : 0);
    CHECK(o.down_start == entered, "end %d LINK_DOWN events %d for directions entering %d", e, o.down_start,
          entered);
    if (o.down_start) g_down_events[e].push_back({g_cycle, o.down_start, o.down_start_cause});
    if (o.rx_map != p.rx_map)
      CHECK(!(o.rx_map.mask & o.lane_failed), "end %d new receive map %llx holds failed lanes %llx", e,
            static_cast<unsigned long long>(o.rx_map.mask), static_cast<unsigned long long>(o.lane_failed));
    CHECK(!o.tx_active || o.tx_state == kActive, "end %d sends flits outside ACTIVE", e);

    // Lane enables: every allowed lane is on, a disabled lane is on only while it is in the
    // transmit map, never cut from the map while the direction is ACTIVE, and off once the
    // direction trains.
    if (g_cycle > g_release_cycle[e] + 1 && g_cycle > g_disable_cycle[e] + 1) {
      uint64_t allowed = ~g_disable[e] & Mask(kPhysLanes);
      uint64_t tx_lanes = o.tx_map.mask & Mask(kPhysLanes);
      CHECK((o.lane_en & allowed) == allowed, "end %d lane enables %llx, allowed %llx", e,
            static_cast<unsigned long long>(o.lane_en), static_cast<unsigned long long>(allowed));
      CHECK((o.lane_en & ~allowed & ~tx_lanes) == 0, "end %d disabled lanes on: %llx", e,
            static_cast<unsigned long long>(o.lane_en & ~allowed));
      if (p.tx_state == kActive && o.tx_state == kActive)
        CHECK((tx_lanes & ~o.lane_en) == 0, "end %d cut lanes %llx of its ACTIVE map", e,
              static_cast<unsigned long long>(tx_lanes & ~o.lane_en));
      if (g_train_run[e] > 20)
        CHECK(o.lane_en == allowed, "end %d lane enables %llx while training", e,
              static_cast<unsigned long long>(o.lane_en));
    }
    g_train_run[e] = o.tx_state == kTrain ? g_train_run[e] + 1 : 0;
  }
}

// Distributor, lanes and deskew of one direction for one cycle.
void StepChannel(int from) {
  int to = 1 - from;
  Channel& ch = g_ch[from];
  const EndOut& tx = g_out[from];
  const EndOut& rx = g_out[to];

  // Distributor applies a new mode or map a few cycles later, at a flit boundary
  if (g_in_reset[from]) {
    ch.applied_mode = kTxOff;
    ch.applied_map = Map();
    ch.pending = 0;
  } else if (tx.tx_mode != ch.applied_mode || tx.tx_map != ch.applied_map) {
    if (ch.pending == 0) {
      ch.pending = 1 + static_cast<int>(Rand(6));
    } else if (--ch.pending == 0) {
      ch.applied_mode = tx.tx_mode;
      ch.applied_map = tx.tx_map;
    }
  } else {
    ch.pending = 0;
  }

  Snapshot seen;
  if (static_cast<int>(ch.line.size()) >= kChannelDelay) {
    seen = ch.line.front();
    ch.line.pop_front();
  }

  // No flit may arrive under a map the receiver does not hold
  if (seen.tx_active && !g_in_reset[to] && rx.rx_mode == kRxActive)
    CHECK(rx.rx_map == seen.map, "flit from end %d under epoch %d reached a receiver on epoch %d",
          from, seen.map.epoch, rx.rx_map.epoch);

  uint64_t locked = 0;
  uint64_t prbs_err = 0;
  uint64_t valid_drop = 0;
  bool rx_live = !g_in_reset[to];
  bool map_lanes_ok = true;
  for (int p = 0; p < kPhysLanes; ++p) {
    uint64_t bit = 1ULL << p;
    bool valid = !(ch.cut & bit) && (seen.lane_en & bit) && seen.mode != kTxOff;
    bool prbs = valid && (seen.mode == kTxPrbs ||
                          ((seen.mode == kTxAlign || seen.mode == kTxActive) && !(seen.map.mask & bit)));
    bool report = rx.rx_mode == kRxTrain ||
                  ((rx.rx_mode == kRxAlign || rx.rx_mode == kRxActive) && !(rx.rx_map.mask & bit));
    // Like the deskew checker: scrambled idle rows look like the pattern, and a lane without
    // valid words loses its lock
    if (!rx_live || !valid) {
      ch.lock_count[p] = 0;
    } else if (valid && ch.lock_count[p] < kLockWords) {
      ++ch.lock_count[p];
    }
    bool lane_locked = ch.lock_count[p] >= kLockWords;
    if (lane_locked) locked |= bit;
    if (rx_live && lane_locked && report && valid && (!prbs || RandUnit() < ch.noise[p]))
      prbs_err |= bit;
    if (rx_live && ch.valid_prev[p] && !valid) valid_drop |= bit;
    ch.valid_prev[p] = valid;
    if ((seen.map.mask & bit) && !valid) map_lanes_ok = false;
  }

  bool can_align = rx_live && (rx.rx_mode == kRxAlign || rx.rx_mode == kRxActive) &&
                   (seen.mode == kTxAlign || seen.mode == kTxActive) && seen.map == rx.rx_map &&
                   map_lanes_ok;
  if (!can_align || rx.deskew_flush) ch.align_count = 0;
  else if (ch.align_count < kAlignDelay) ++ch.align_count;
  bool aligned = ch.align_count >= kAlignDelay && !g_inject[to].hold_align;

  bool marker = aligned && g_cycle % kMarkerPeriod == 0;
  bool flit = aligned && seen.tx_active && rx.rx_mode == kRxActive && g_cycle % 2 == 0;
  if (g_inject[to].hold_flits || g_inject[to].crc_error) flit = false;

  Inject& inj = g_inject[to];
  if (inj.force_lock) {
    locked = inj.lock_lanes;
    prbs_err = 0;
  }
  Set(g_top->prbs_locked, kMaxLanes * to, kMaxLanes, locked);
  if (rx_live) prbs_err |= inj.prbs_err;
  Set(g_top->lane_prbs_err, kMaxLanes * to, kMaxLanes, prbs_err);
  Set(g_top->lane_valid_drop, kMaxLanes * to, kMaxLanes, valid_drop);
  Set(g_top->lane_marker_err, kMaxLanes * to, kMaxLanes, inj.marker_err);
  Set(g_top->aligned, to, 1, aligned);
  Set(g_top->overflow, to, 1, inj.overflow);
  Set(g_top->overflow_lanes, kMaxLanes * to, kMaxLanes, inj.names_due);
  inj.names_due = inj.overflow ? inj.overflow_lanes : 0;
  Set(g_top->crc_error, to, 1, inj.crc_error);
  Set(g_top->misaligned, to, 1, inj.misaligned);
  Set(g_top->replay_retrain_req, to, 1, inj.retrain);
  Set(g_top->replay_retrain_cause, 4 * to, 4, static_cast<uint64_t>(inj.cause));
  if (inj.stale_status) {
    Set(g_top->marker_far_valid, to, 1, 1);
    Set(g_top->marker_far_rx_ready, to, 1, 1);
    Set(g_top->marker_far_rx_epoch, 4 * to, 4, static_cast<uint64_t>(inj.stale_epoch));
  } else {
    Set(g_top->marker_far_valid, to, 1, marker);
    Set(g_top->marker_far_rx_ready, to, 1, seen.rx_ready);
    Set(g_top->marker_far_rx_epoch, 4 * to, 4, static_cast<uint64_t>(seen.rx_epoch));
  }
  Set(g_top->flit_far_valid, to, 1, flit);
  Set(g_top->flit_far_rx_ready, to, 1, seen.rx_ready);
  Set(g_top->flit_far_rx_epoch, 4 * to, 4, static_cast<uint64_t>(seen.rx_epoch));
  inj.overflow = false;
  inj.overflow_lanes = 0;
  inj.crc_error = false;
  inj.misaligned = false;
  inj.retrain = false;
  inj.marker_err = 0;
  inj.prbs_err = 0;

  // Distributor status back to the transmitting end
  Set(g_top->tx_mode_applied, 2 * from, 2, static_cast<uint64_t>(ch.applied_mode));
  Set(g_top->tx_map_epoch_applied, 4 * from, 4, static_cast<uint64_t>(ch.applied_map.epoch));

  // Sideband wire, with a CRC bit flipped in a frame picked by type
  int sb_raw = g_in_reset[from] ? 1 : tx.sb_tx;
  int sb_level_in = sb_raw;
  if (!ch.sb_in_frame) {
    if (ch.sb_prev == 1 && sb_raw == 0) {
      ch.sb_in_frame = true;
      ch.sb_clock = 0;
      ch.sb_type = 0;
      ch.corrupting = false;
    }
  } else {
    ++ch.sb_clock;
  }
  if (ch.sb_in_frame) {
    int bit = ch.sb_clock / 8;
    if (ch.sb_clock % 8 == 4 && bit >= 1 && bit <= 4) ch.sb_type |= sb_raw << (bit - 1);
    if (ch.sb_clock == 5 * 8 && ch.sb_type == ch.corrupt_type) {
      ch.corrupting = ch.corrupt_mask & 1;
      ch.corrupt_mask >>= 1;
      if (ch.corrupting) ++ch.corrupted;
    }
    if (ch.corrupting && bit == 66) sb_level_in ^= 1;
    if (ch.sb_clock == 74 * 8 - 1) ch.sb_in_frame = false;
  }
  ch.sb_prev = sb_raw;
  ch.sb_line.push_back(sb_level_in);
  int sb_level = 1;
  if (static_cast<int>(ch.sb_line.size()) > kSbDelay) {
    sb_level = ch.sb_line.front();
    ch.sb_line.pop_front();
  }
  Set(g_top->sb_rx, to, 1, ch.sb_cut ? 1 : static_cast<uint64_t>(sb_level));
}

// What the transmitting end puts on the lanes in this cycle
void PushSnapshot(int from) {
  Channel& ch = g_ch[from];
  const EndOut& tx = g_out[from];
  Snapshot now;
  now.mode = ch.applied_mode;
  now.map = ch.applied_map;
  now.rx_ready = !g_in_reset[from] && tx.rx_ready;
  now.rx_epoch = g_in_reset[from] ? 0 : tx.rx_epoch;
  now.tx_active = !g_in_reset[from] && tx.tx_active;
  now.lane_en = g_in_reset[from] ? 0 : tx.lane_en;
  ch.line.push_back(now);
}

// LANE DRIVE
// A test can drive the lock and PRBS error inputs of end 1's receiver itself, with lock spans given
// in cycles. The expected PRBS test runs test_clocks from test_start and is probed with errors. The
// guard lane errs in every clock of TRAIN outside the test while it is locked, and it passes only
// if none of those errors is counted. The counted lane errs in the first and the last clock of the
// test and must fail.
constexpr uint64_t kNone = ~0ULL;
constexpr uint64_t kCutLane = 1ULL << 2;
constexpr uint64_t kGuardLane = 1ULL << 5;
constexpr uint64_t kCountedLane = kNumLanes > 8 ? 1ULL << 9 : 0;  // the small build has no lane to lose

struct LaneDrive {
  bool on = false;
  int last_state = -1;
  std::function<void(uint64_t)> on_train;  // once, in the first clock of the next TRAIN
  std::vector<std::pair<uint64_t, uint64_t>> locked[kMaxLanes];  // [from, until)
  uint64_t test_start = kNone;
  uint64_t test_clocks = 0;
  uint64_t guard_from = 0;
  uint64_t errors_at = kNone;
  uint64_t error_lanes = 0;
  uint64_t entry = kNone;  // first clock of the TRAIN under test
  uint64_t leave = kNone;  // first clock after it
};

LaneDrive g_drive;

void LockFrom(int lane, uint64_t from, uint64_t until = kNone) { g_drive.locked[lane].push_back({from, until}); }

// Runs in every cycle on the outputs of that cycle, ahead of the lane model
void DriveLanes() {
  LaneDrive& d = g_drive;
  if (!d.on) return;
  const int state = g_out[1].rx_state;
  if (state == kTrain && d.last_state != kTrain && d.on_train) {
    std::function<void(uint64_t)> setup = std::move(d.on_train);
    d.on_train = nullptr;
    d.entry = g_cycle;
    setup(g_cycle);
  }
  d.last_state = state;
  Inject& inj = g_inject[1];

  // The receiver left the TRAIN under test: hand the lanes back to the model
  if (d.entry != kNone && d.test_start != kNone && state != kTrain) {
    d.leave = g_cycle;
    d.on = false;
    inj.force_lock = false;
    Set(g_top->lane_err_threshold, 16, 16, 64);
    return;
  }

  uint64_t locked = 0;
  for (int p = 0; p < kPhysLanes; ++p)
    for (const auto& span : d.locked[p])
      if (g_cycle >= span.first && g_cycle < span.second) locked |= 1ULL << p;
  inj.force_lock = true;
  inj.lock_lanes = locked;
  if (g_cycle == d.errors_at) inj.prbs_err |= d.error_lanes & locked;
  if (d.test_start == kNone) return;

  const uint64_t test_end = d.test_start + d.test_clocks;
  const bool in_test = g_cycle >= d.test_start && g_cycle < test_end;
  if (state == kTrain && !in_test && g_cycle >= d.guard_from) inj.prbs_err |= kGuardLane & locked;
  if (g_cycle == d.test_start || g_cycle == test_end - 1) inj.prbs_err |= kCountedLane & locked;
}

// Outputs are sampled just before the rising edge, where the next stage samples them.
void Cycle() {
  ReadOutputs();
  DriveLanes();
  for (int e = 0; e < 2; ++e) StepChannel(e);
  for (int e = 0; e < 2; ++e) {
    Set(g_top->lane_disable, kMaxLanes * e, kMaxLanes, g_disable[e]);
    Set(g_top->max_width, 2 * e, 2, static_cast<uint64_t>(g_max_width[e]));
    if (g_in_reset[e]) g_release_cycle[e] = g_cycle + 1;
    Set(g_top->rst_n, e, 1, !g_in_reset[e]);
  }
  g_top->clk = 0;
  g_top->eval();
  ReadOutputs();
  CheckEnds();
  for (int e = 0; e < 2; ++e) PushSnapshot(e);
  g_prev[0] = g_out[0];
  g_prev[1] = g_out[1];
  g_top->clk = 1;
  g_top->eval();
  Set(g_top->sw_retrain, 0, 2, 0);
  Set(g_top->clear_failed, 0, 2, 0);
  ++g_cycle;
}

void Run(int cycles) {
  for (int i = 0; i < cycles; ++i) Cycle();
}

bool RunUntil(const std::function<bool()>& done, int limit) {
  for (int i = 0; i < limit; ++i) {
    if (done()) return true;
    Cycle();
  }
  return done();
}

bool BothUp() { return g_out[0].link_up && g_out[1].link_up; }

// The map a receiver must choose: the lowest usable lanes at the widest width that fits.
Map ExpectedMap(int from) {
  int to = 1 - from;
  uint64_t usable = 0;
  int count = 0;
  for (int p = 0; p < kPhysLanes; ++p) {
    uint64_t bit = 1ULL << p;
    bool ok = !(g_ch[from].cut & bit) && !(g_disable[from] & bit) && !(g_disable[to] & bit) &&
              g_ch[from].noise[p] < 0.01 && !(g_failed_expected[to] & bit) &&
              !(g_test_fail_expected[to] & bit);
    if (ok) {
      usable |= bit;
      ++count;
    }
  }
  int limit = std::min(WidthLanes(g_max_width[to]), kNumLanes);
  Map m;
  int lanes = 0;
  if (count >= 32 && limit >= 32) {
    m.width = kWidth32;
    lanes = 32;
  } else if (count >= 16 && limit >= 16) {
    m.width = kWidth16;
    lanes = 16;
  } else if (count >= 8) {
    m.width = kWidth8;
    lanes = 8;
  } else {
    m.width = -1;
  }
  for (int p = 0, taken = 0; p < kPhysLanes && taken < lanes; ++p) {
    if (usable & (1ULL << p)) {
      m.mask |= 1ULL << p;
      ++taken;
    }
  }
  return m;
}

void CheckMaps(const char* when) {
  for (int from = 0; from < 2; ++from) {
    int to = 1 - from;
    Map want = ExpectedMap(from);
    const Map& rx = g_out[to].rx_map;
    const Map& tx = g_out[from].tx_map;
    CHECK(rx.mask == want.mask && rx.width == want.width,
          "%s: end %d receive map %llx x%d, expected %llx x%d", when, to,
          static_cast<unsigned long long>(rx.mask), WidthLanes(rx.width),
          static_cast<unsigned long long>(want.mask), WidthLanes(want.width));
    CHECK(tx == rx, "%s: end %d transmit map epoch %d differs from end %d receive map epoch %d", when,
          from, tx.epoch, to, rx.epoch);
  }
}

void StartTest(const std::string& name, uint64_t seed) {
  g_test = name;
  g_test_failures = 0;
  g_rng.seed(seed);
  Verilated::randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  if (g_top) agd_coverage_save(g_top->contextp());
  delete g_top;
  g_top = new Vagd_link_mgr_tb;
  for (int e = 0; e < 2; ++e) {
    g_ch[e] = Channel();
    g_inject[e] = Inject();
    g_count[e] = Counters();
    g_out[e] = EndOut();
    g_prev[e] = EndOut();
    g_in_reset[e] = true;
    g_disable[e] = 0;
    g_disable_cycle[e] = 0;
    g_train_run[e] = 0;
    g_max_width[e] = kNumLanes >= 32 ? kWidth32 : kWidth8;
    g_failed_expected[e] = 0;
    g_test_fail_expected[e] = 0;
    g_down_events[e].clear();
    Set(g_top->lane_err_threshold, 16 * e, 16, 64);
    Set(g_top->prbs_test_clocks, 16 * e, 16, kPrbsTestClocks);
    Set(g_top->sb_timeout, 16 * e, 16, kSbTimeout);
    Set(g_top->die_id, 4 * e, 4, static_cast<uint64_t>(e + 1));
  }
  g_drive = LaneDrive();
  g_top->corrupt_param = 0;
  g_top->clear_failed = 0;
  g_top->reg_valid = 0;
  for (int e = 0; e < 2; ++e) {
    Set(g_top->reg_msg, 64 * e, 64, 0);
    g_handed[e].clear();
    g_received[e].clear();
  }
  g_top->sb_rx = 3;
  g_top->clk = 0;
  g_top->eval();
  Run(5);
}

void Release(int e) { g_in_reset[e] = false; }

void ResetEnd(int e, int cycles) {
  g_in_reset[e] = true;
  Run(cycles);
  g_in_reset[e] = false;
}

bool BringUp() {
  bool up = RunUntil(BothUp, kBringUpLimit);
  CHECK(up, "link not up: end 0 tx %s rx %s, end 1 tx %s rx %s", StateName(g_out[0].tx_state),
        StateName(g_out[0].rx_state), StateName(g_out[1].tx_state), StateName(g_out[1].rx_state));
  Run(500);
  return up;
}

void EndTest() {
  std::printf("%-24s %s  cycles %llu retrains %d/%d flush %d/%d\n", g_test.c_str(),
              g_test_failures ? "FAIL" : "pass", static_cast<unsigned long long>(g_cycle),
              g_out[0].retrain_count, g_out[1].retrain_count, g_count[0].link_flush,
              g_count[1].link_flush);
}

// TESTS
void TestBringUp(uint64_t seed) {
  StartTest("bringup", seed);
  Release(0);
  Release(1);
  BringUp();
  CheckMaps("bring-up");
  for (int e = 0; e < 2; ++e) {
    CHECK(g_out[e].rx_map.epoch == 1, "end %d epoch %d after bring-up", e, g_out[e].rx_map.epoch);
    CHECK(g_count[e].replay_resume == 1, "end %d resumed %d times", e, g_count[e].replay_resume);
    CHECK(g_count[e].link_flush == 0, "end %d flushed at bring-up", e);
    CHECK(g_out[e].retrain_count == 0 && !g_out[e].link_down, "end %d retrained or down", e);
  }
  EndTest();
}

// Reset releases a few cycles apart, in either order
void TestBringUpSkewed(uint64_t seed) {
  StartTest("bringup_skewed", seed);
  int first = static_cast<int>(Rand(2));
  Release(first);
  Run(1 + static_cast<int>(Rand(3000)));
  Release(1 - first);
  BringUp();
  CheckMaps("bring-up");
  EndTest();
}

void TestSpare(uint64_t seed) {
  StartTest("spare", seed);
  g_ch[0].cut = (1ULL << 3) | (kPhysLanes > 17 ? (1ULL << 17) : 0);
  g_ch[1].noise[kNumLanes > 8 ? 7 : 2] = 0.5;
  Release(0);
  Release(1);
  BringUp();
  CheckMaps("spare");
  EndTest();
}

void TestDegrade(uint64_t seed, int cuts, int max_width) {
  StartTest(cuts ? "degrade_cut" : "degrade_max_width", seed);
  for (int k = 0; k < cuts; ++k) g_ch[0].cut |= 1ULL << (2 + 3 * k);
  g_max_width[1] = max_width;
  Release(0);
  Release(1);
  BringUp();
  CheckMaps("degrade");
  EndTest();
}

void TestLaneDisable(uint64_t seed) {
  StartTest("lane_disable", seed);
  g_disable[0] = 1ULL << 4;
  Release(0);
  Release(1);
  BringUp();
  CheckMaps("disable");
  EndTest();
}

// Software changes under traffic. Each change retrains only the directions that need a new map.
void Disable(int e, uint64_t lanes) {
  g_disable[e] = lanes;
  g_disable_cycle[e] = g_cycle;
}

bool Settled() {
  return g_out[0].link_active && g_out[1].link_active && g_out[0].tx_active && g_out[1].tx_active;
}

void TestMaxWidthLive(uint64_t seed) {
  StartTest("max_width_live", seed);
  Release(0);
  Release(1);
  BringUp();
  CheckMaps("bring-up");
  const int down_to = kNumLanes >= 32 ? kWidth16 : kWidth8;
  const int steps[3] = {down_to, kWidth8, kWidth32};
  for (int width : steps) {
    int before[2] = {g_count[0].rx_left_active, g_count[1].rx_left_active};
    int epoch = g_out[1].rx_map.epoch;
    int old_limit = std::min(WidthLanes(g_max_width[1]), kNumLanes);
    g_max_width[1] = width;
    bool change = std::min(WidthLanes(width), kNumLanes) != old_limit;
    Run(50);
    RunUntil(Settled, kBringUpLimit);
    Run(3000);
    CheckMaps("after a width change");
    CHECK(g_count[1].rx_left_active - before[1] == (change ? 1 : 0),
          "end 1 receiver retrained %d times for limit x%d", g_count[1].rx_left_active - before[1],
          WidthLanes(width));
    CHECK(g_count[0].rx_left_active == before[0], "end 0 receiver retrained for a far width change");
    CHECK(g_out[1].rx_map.epoch == ((epoch + (change ? 1 : 0)) & 0xF), "end 1 epoch %d after %d",
          g_out[1].rx_map.epoch, epoch);
  }
  CHECK(g_count[0].link_flush == 0 && g_count[1].link_flush == 0, "link reset on a width change");
  EndTest();
}

void TestLaneDisableLive(uint64_t seed) {
  StartTest("lane_disable_live", seed);
  Release(0);
  Release(1);
  BringUp();
  CheckMaps("bring-up");

  // A spare lane leaves without a retrain
  const uint64_t spare = 1ULL << (kPhysLanes - 1);
  Disable(1, spare);
  Run(3000);
  CHECK(g_count[0].rx_left_active == 0 && g_count[1].rx_left_active == 0,
        "retrain for a disabled spare lane");
  CHECK(!(g_out[1].lane_en & spare), "disabled spare lane still enabled");

  // A lane of both maps: each direction retrains once and leaves it out. The spare comes back
  // at the same time, so the small configuration keeps 8 lanes.
  const int lane = 5;
  CHECK((g_out[1].rx_map.mask >> lane & 1) && (g_out[1].tx_map.mask >> lane & 1),
        "lane %d not in both maps", lane);
  g_ch[1].lock_count[kPhysLanes - 1] = 0;
  Disable(1, 1ULL << lane);
  Run(50);
  RunUntil(Settled, kBringUpLimit);
  Run(3000);
  CheckMaps("after disabling a lane");
  for (int e = 0; e < 2; ++e) {
    CHECK(g_count[e].rx_left_active == 1, "end %d receiver retrained %d times", e,
          g_count[e].rx_left_active);
    CHECK(!(g_out[e].rx_map.mask >> lane & 1), "lane %d still in the map of end %d", lane, e);
  }

  // Enabling it again changes no map until the next retrain, which takes it back. The deskew
  // checker drops its lock on a valid gap, which this channel model does not do by itself, so
  // a lane locks again when it returns.
  g_ch[1].lock_count[lane] = 0;
  Disable(1, 0);
  Run(3000);
  CHECK(g_count[0].rx_left_active == 1 && g_count[1].rx_left_active == 1,
        "retrain on enabling a lane");
  CHECK(g_out[0].lane_failed == 0 && g_out[1].lane_failed == 0, "lanes marked failed: %llx %llx",
        static_cast<unsigned long long>(g_out[0].lane_failed),
        static_cast<unsigned long long>(g_out[1].lane_failed));
  Set(g_top->sw_retrain, 1, 1, 1);
  Run(50);
  RunUntil(Settled, kBringUpLimit);
  Run(3000);
  CheckMaps("after the software retrain");
  for (int e = 0; e < 2; ++e)
    CHECK(g_out[e].rx_map.mask >> lane & 1, "lane %d not back in the map of end %d", lane, e);
  CHECK(g_count[0].link_flush == 0 && g_count[1].link_flush == 0, "link reset on a lane disable");
  EndTest();
}

void TestTooFewLanes(uint64_t seed) {
  StartTest("too_few_lanes", seed);
  for (int p = 0; p < kPhysLanes - 7; ++p) g_ch[0].cut |= 1ULL << p;
  Release(0);
  Release(1);
  bool down = RunUntil([] { return g_out[1].rx_state == kDown; }, 4 * kBringUpLimit);
  Run(100);
  CHECK(down && g_out[1].down_cause == 2 && g_out[1].link_down,
        "end 1 receiver %s, cause %d", StateName(g_out[1].rx_state), g_out[1].down_cause);
  CHECK(!g_out[0].link_up && !g_out[1].link_up, "link up with too few lanes");
  CHECK(g_out[0].tx_state == kTrain, "end 0 transmitter in %s", StateName(g_out[0].tx_state));
  EndTest();
}

void TestParamMismatch(uint64_t seed) {
  StartTest("param_mismatch", seed);
  g_top->corrupt_param = 3;
  Release(0);
  Release(1);
  bool down = RunUntil([] { return g_out[0].link_down && g_out[1].link_down; }, kBringUpLimit);
  Run(100);
  for (int e = 0; e < 2; ++e)
    CHECK(down && g_out[e].down_cause == 1 && g_out[e].tx_state == kDown && g_out[e].rx_state == kDown,
          "end %d tx %s rx %s cause %d", e, StateName(g_out[e].tx_state),
          StateName(g_out[e].rx_state), g_out[e].down_cause);

  // A software retrain cannot clear a mismatch
  Set(g_top->sw_retrain, 0, 2, 3);
  Run(2000);
  for (int e = 0; e < 2; ++e)
    CHECK(g_out[e].down_cause == 1 && g_out[e].tx_state == kDown && g_out[e].rx_state == kDown,
          "end %d after retrain: tx %s rx %s cause %d", e, StateName(g_out[e].tx_state),
          StateName(g_out[e].rx_state), g_out[e].down_cause);
  EndTest();
}

void TestSidebandFail(uint64_t seed) {
  StartTest("sideband_fail", seed);
  g_ch[1].sb_cut = true;  // end 0 never hears end 1, so its ACKs never arrive
  Release(0);
  Release(1);
  bool down = RunUntil([] { return g_out[0].link_down; }, 4 * kBringUpLimit);
  Run(100);
  CHECK(down && g_out[0].down_cause == 3 && g_out[0].tx_state == kDown && g_out[0].rx_state == kDown,
        "end 0 tx %s rx %s cause %d", StateName(g_out[0].tx_state), StateName(g_out[0].rx_state),
        g_out[0].down_cause);
  CHECK(!g_out[1].link_up, "end 1 link up without a far end");

  Set(g_top->sw_retrain, 0, 1, 1);
  Run(2000);
  CHECK(g_out[0].down_cause == 3 && g_out[0].tx_state == kDown && g_out[0].rx_state == kDown,
        "end 0 after retrain: tx %s rx %s cause %d", StateName(g_out[0].tx_state),
        StateName(g_out[0].rx_state), g_out[0].down_cause);
  EndTest();
}

// Both receivers lose all but 7 lanes, then software brings each receive direction back
void TestDownRetrain(uint64_t seed) {
  StartTest("down_retrain", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};

  uint64_t cut = 0;
  for (int p = 7; p < kPhysLanes; ++p) cut |= 1ULL << p;
  g_ch[0].cut = cut;
  g_ch[1].cut = cut;
  Run(100);
  for (int e = 0; e < 2; ++e) {
    g_inject[e].retrain = true;
    g_inject[e].cause = kCauseCrc;
  }
  Run(5);
  bool down = RunUntil([] { return g_out[0].rx_state == kDown && g_out[1].rx_state == kDown; },
                       4 * kBringUpLimit);
  Run(100);
  int retrains[2] = {g_out[0].retrain_count, g_out[1].retrain_count};
  for (int e = 0; e < 2; ++e) {
    CHECK(down && g_out[e].down_cause == 2 && g_out[e].link_down && !g_out[e].link_up,
          "end %d receiver %s, cause %d, link up %d", e, StateName(g_out[e].rx_state),
          g_out[e].down_cause, g_out[e].link_up);
    CHECK(g_out[e].tx_state == kTrain, "end %d transmitter in %s", e, StateName(g_out[e].tx_state));
  }

  // Lanes back, end 0 retrains alone
  g_ch[0].cut = 0;
  g_ch[1].cut = 0;
  Run(200);
  Set(g_top->sw_retrain, 0, 1, 1);
  Set(g_top->clear_failed, 0, 1, 1);
  Run(3);
  CHECK(g_out[0].rx_state == kTrain && g_out[0].down_cause == 0 && !g_out[0].link_down,
        "end 0 receiver %s, cause %d after its retrain", StateName(g_out[0].rx_state),
        g_out[0].down_cause);
  CHECK(g_out[0].retrain_count == retrains[0] + 1, "end 0 retrain count %d after %d",
        g_out[0].retrain_count, retrains[0]);
  // The transmitter waits in ALIGN for a status that only the dead direction can carry
  bool half = RunUntil([] { return g_out[0].rx_state == kActive && g_out[1].tx_state == kAlign; },
                       kBringUpLimit);
  Run(1000);
  CHECK(half && g_out[0].rx_state == kActive && g_out[1].tx_state == kAlign,
        "end 0 receiver %s, end 1 transmitter %s", StateName(g_out[0].rx_state),
        StateName(g_out[1].tx_state));
  CHECK(g_out[1].rx_state == kDown && g_out[1].down_cause == 2 && g_out[0].tx_state == kTrain,
        "end 1 receiver %s cause %d, end 0 transmitter %s before end 1 retrains",
        StateName(g_out[1].rx_state), g_out[1].down_cause, StateName(g_out[0].tx_state));
  CHECK(!g_out[0].link_up && !g_out[1].link_up, "link up with one direction down");

  // Then end 1
  Set(g_top->sw_retrain, 1, 1, 1);
  Set(g_top->clear_failed, 1, 1, 1);
  bool up = RunUntil(BothUp, kBringUpLimit);
  Run(1000);
  CHECK(up, "link not up after both retrains");
  CheckMaps("after leaving LINK_DOWN");
  for (int e = 0; e < 2; ++e) {
    CHECK(g_out[e].down_cause == 0 && !g_out[e].link_down, "end %d cause %d", e, g_out[e].down_cause);
    CHECK(g_out[e].rx_map.epoch == ((epoch[e] + 1) & 0xF), "end %d receive epoch %d after %d", e,
          g_out[e].rx_map.epoch, epoch[e]);
    CHECK(g_out[e].retrain_count == retrains[e] + 1, "end %d retrain count %d after %d", e,
          g_out[e].retrain_count, retrains[e]);
  }
  EndTest();
}

void TestFarReset(uint64_t seed, int victim) {
  StartTest(victim ? "far_reset_b" : "far_reset_a", seed);
  Release(0);
  Release(1);
  BringUp();
  int survivor = 1 - victim;
  int epoch = g_out[survivor].rx_map.epoch;
  ResetEnd(victim, 20 + static_cast<int>(Rand(500)));
  BringUp();
  CheckMaps("after reset");
  CHECK(g_count[survivor].link_flush == 1, "surviving end flushed %d times", g_count[survivor].link_flush);
  CHECK(g_count[victim].link_flush == 0, "reset end flushed %d times", g_count[victim].link_flush);
  CHECK(g_out[survivor].rx_map.epoch == ((epoch + 1) & 0xF), "surviving receiver epoch %d after %d",
        g_out[survivor].rx_map.epoch, epoch);
  CHECK(g_out[victim].rx_map.epoch == 1, "reset receiver epoch %d", g_out[victim].rx_map.epoch);
  EndTest();
}

void TestResetBoth(uint64_t seed) {
  StartTest("reset_both", seed);
  Release(0);
  Release(1);
  BringUp();
  g_in_reset[0] = g_in_reset[1] = true;
  Run(10);
  g_in_reset[0] = g_in_reset[1] = false;
  BringUp();
  CheckMaps("after both reset");
  CHECK(g_count[0].link_flush == 0 && g_count[1].link_flush == 0, "flush after a reset of both");
  for (int e = 0; e < 2; ++e)
    CHECK(Get(g_top->hello_count, 8 * e, 8) == 1, "end %d acted on %d HELLOs", e,
          static_cast<int>(Get(g_top->hello_count, 8 * e, 8)));
  EndTest();
}

// Resets of either end at random points of the bring-up and of ACTIVE
void TestResetRandom(uint64_t seed) {
  StartTest("reset_random", seed);
  Release(0);
  Release(1);
  for (int round = 0; round < 8; ++round) {
    Run(static_cast<int>(Rand(12000)));
    int which = static_cast<int>(Rand(3));
    if (which == 2) {
      g_in_reset[0] = g_in_reset[1] = true;
      Run(5);
      g_in_reset[0] = g_in_reset[1] = false;
    } else {
      ResetEnd(which, 1 + static_cast<int>(Rand(300)));
    }
  }
  BringUp();
  CheckMaps("after resets");
  EndTest();
}

// A receiver-side trigger at one end retrains that end's receive direction only
void TestRetrainCrc(uint64_t seed) {
  StartTest("retrain_crc", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch_rx0 = g_out[0].rx_map.epoch;
  int epoch_rx1 = g_out[1].rx_map.epoch;
  g_inject[0].retrain = true;
  g_inject[0].cause = kCauseCrc;
  Run(2);
  CHECK(g_out[0].rx_state == kRetrain, "end 0 receiver in %s", StateName(g_out[0].rx_state));
  BringUp();
  RunUntil([] { return g_out[0].rx_state == kActive && g_out[1].tx_state == kActive; }, kBringUpLimit);
  Run(200);
  CheckMaps("after retrain");
  CHECK(g_out[0].rx_map.epoch == ((epoch_rx0 + 1) & 0xF), "end 0 receive epoch %d", g_out[0].rx_map.epoch);
  CHECK(g_out[1].rx_map.epoch == epoch_rx1, "end 1 receive direction retrained");
  CHECK(g_count[0].tx_left_active == 0 && g_count[1].rx_left_active == 0,
        "the other direction left ACTIVE");
  CHECK(g_out[0].link_up && g_out[1].link_up, "ports closed by a retrain");
  CHECK(g_out[0].retrain_count == 1 && g_out[1].retrain_count == 1, "retrain counts %d %d",
        g_out[0].retrain_count, g_out[1].retrain_count);
  CHECK(g_count[1].replay_resume == 2, "end 1 resumed %d times", g_count[1].replay_resume);
  EndTest();
}

// Replay escalation at a transmitter asks the far receiver to retrain that direction
void TestRetrainReplay(uint64_t seed) {
  StartTest("retrain_replay", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch_rx0 = g_out[0].rx_map.epoch;
  int epoch_rx1 = g_out[1].rx_map.epoch;
  g_inject[0].retrain = true;
  g_inject[0].cause = kCauseReplay;
  Run(2);
  CHECK(g_out[0].tx_state == kRetrain, "end 0 transmitter in %s", StateName(g_out[0].tx_state));
  RunUntil([] { return g_out[0].tx_state == kActive && g_out[1].rx_state == kActive; }, kBringUpLimit);
  Run(200);
  CheckMaps("after retrain");
  CHECK(g_out[1].rx_map.epoch == ((epoch_rx1 + 1) & 0xF), "end 1 receive epoch %d", g_out[1].rx_map.epoch);
  CHECK(g_out[0].rx_map.epoch == epoch_rx0, "end 0 receive direction retrained");
  CHECK(g_count[0].rx_left_active == 0 && g_count[1].tx_left_active == 0,
        "the other direction left ACTIVE");
  EndTest();
}

// Both receivers trigger in the same cycle: each direction retrains once, on its own
void TestRetrainBothEnds(uint64_t seed) {
  StartTest("retrain_both_ends", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};
  for (int e = 0; e < 2; ++e) {
    g_inject[e].retrain = true;
    g_inject[e].cause = kCauseCrc;
  }
  Run(5);
  BringUp();
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after both retrain");
  for (int e = 0; e < 2; ++e)
    CHECK(g_out[e].rx_map.epoch == ((epoch[e] + 1) & 0xF), "end %d receive epoch %d after %d", e,
          g_out[e].rx_map.epoch, epoch[e]);
  EndTest();
}

// Receiver and transmitter of one direction trigger in the same cycle: one retrain
void TestRetrainSameDirection(uint64_t seed) {
  StartTest("retrain_same_direction", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};
  g_inject[0].retrain = true;
  g_inject[0].cause = kCauseCrc;
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseReplay;
  Run(5);
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(3000);
  CheckMaps("after retrain");
  CHECK(g_out[0].rx_map.epoch == ((epoch[0] + 1) & 0xF), "end 0 receive epoch %d after %d",
        g_out[0].rx_map.epoch, epoch[0]);
  CHECK(g_out[1].rx_map.epoch == epoch[1], "end 1 receive direction retrained");
  EndTest();
}

void TestSwRetrain(uint64_t seed) {
  StartTest("sw_retrain", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};
  Set(g_top->sw_retrain, 0, 1, 1);
  Run(5);
  CHECK(g_out[0].tx_state == kRetrain && g_out[0].rx_state == kRetrain, "software retrain ignored");
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(3000);
  CheckMaps("after software retrain");
  for (int e = 0; e < 2; ++e)
    CHECK(g_out[e].rx_map.epoch == ((epoch[e] + 1) & 0xF), "end %d receive epoch %d after %d", e,
          g_out[e].rx_map.epoch, epoch[e]);
  EndTest();
}

// CMD RETRAIN AGAINST ALIGN
// Directions named by the last SbRetrain that end `e` handed to its sideband since `cycle`
bool LastRetrainAsks(int e, uint64_t cycle, bool* far_rx, bool* far_tx) {
  bool found = false;
  for (const SbEvent& ev : g_handed[e]) {
    if (ev.cycle < cycle || SbTypeOf(ev.msg) != kSbRetrain) continue;
    uint64_t payload = SbPayloadOf(ev.msg);
    *far_rx = (payload >> 8) & 1;
    *far_tx = (payload >> 9) & 1;
    found = true;
  }
  return found;
}

// CMD retrain retrains every direction of the end that is in ALIGN or ACTIVE and names exactly
// those in its SbRetrain, so each end counts one retrain per map epoch step of each direction.
void CheckCommandRetrain(int e, uint64_t cycle, const int epoch_before[2], int steps_before) {
  int far = 1 - e;
  bool both = RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  CHECK(both, "link not active again: end 0 tx %s rx %s, end 1 tx %s rx %s", StateName(g_out[0].tx_state),
        StateName(g_out[0].rx_state), StateName(g_out[1].tx_state), StateName(g_out[1].rx_state));
  Run(3000);
  CheckMaps("after CMD retrain");
  bool far_rx = false;
  bool far_tx = false;
  CHECK(LastRetrainAsks(e, cycle, &far_rx, &far_tx), "end %d sent no SbRetrain after CMD retrain", e);
  CHECK(far_rx && far_tx, "end %d SbRetrain asks far_rx %d far_tx %d", e, far_rx, far_tx);
  for (int end = 0; end < 2; ++end)
    CHECK(g_out[end].rx_map.epoch == ((epoch_before[end] + 1) & 0xF), "end %d receive epoch %d after %d", end,
          g_out[end].rx_map.epoch, epoch_before[end]);
  for (int end = 0; end < 2; ++end)
    CHECK(g_out[end].retrain_count == steps_before + 2, "end %d retrain count %d, expected %d", end,
          g_out[end].retrain_count, steps_before + 2);
  CHECK(g_out[far].rx_state == kActive && g_out[e].rx_state == kActive, "receive directions not ACTIVE");
}

// B's receiver retrains on CRC errors, and CMD retrain is written at B while its receive
// direction waits in ALIGN on the new map and A's transmitter has taken that map
void TestSwRetrainRxAlign(uint64_t seed) {
  StartTest("sw_retrain_rx_align", seed);
  Release(0);
  Release(1);
  BringUp();
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  bool align = RunUntil([] { return g_out[1].rx_state == kAlign && g_out[0].tx_state == kAlign; },
                        kBringUpLimit);
  CHECK(align, "setup: end 1 receiver %s, end 0 transmitter %s", StateName(g_out[1].rx_state),
        StateName(g_out[0].tx_state));
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};
  uint64_t cycle = g_cycle;
  Set(g_top->sw_retrain, 1, 1, 1);
  Run(3);
  CHECK(g_out[1].rx_state == kRetrain && g_out[1].tx_state == kRetrain, "end 1 tx %s rx %s after CMD retrain",
        StateName(g_out[1].tx_state), StateName(g_out[1].rx_state));
  bool trained = RunUntil([] { return g_out[0].tx_state == kTrain; }, kBringUpLimit);
  CHECK(trained, "end 0 transmitter never back in TRAIN");
  CheckCommandRetrain(1, cycle, epoch, 1);
  EndTest();
}

// The mirror case: CMD retrain at A while A's transmitter waits in ALIGN for B's ready
void TestSwRetrainTxAlign(uint64_t seed) {
  StartTest("sw_retrain_tx_align", seed);
  Release(0);
  Release(1);
  BringUp();
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  bool align = RunUntil([] { return g_out[0].tx_state == kAlign && g_out[1].rx_state == kActive; },
                        kBringUpLimit);
  CHECK(align, "setup: end 0 transmitter %s, end 1 receiver %s", StateName(g_out[0].tx_state),
        StateName(g_out[1].rx_state));
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};
  uint64_t cycle = g_cycle;
  Set(g_top->sw_retrain, 0, 1, 1);
  Run(3);
  CHECK(g_out[0].tx_state == kRetrain && g_out[0].rx_state == kRetrain, "end 0 tx %s rx %s after CMD retrain",
        StateName(g_out[0].tx_state), StateName(g_out[0].rx_state));
  bool trained = RunUntil([] { return g_out[0].tx_state == kTrain; }, kBringUpLimit);
  CHECK(trained, "end 0 transmitter never back in TRAIN");
  CheckCommandRetrain(0, cycle, epoch, 1);
  EndTest();
}

// B's receiver retrains on CRC errors and waits in ALIGN on its new map, which A's transmitter
// has taken, when CMD retrain at A retrains that transmitter. A's SbRetrain names B's receive
// direction with the epoch B aligns on, so B's receiver must retrain on it and not wait for its
// alignment timeout, which a long sideband timeout at B puts far away.
void TestSwRetrainFarAlign(uint64_t seed) {
  StartTest("sw_retrain_far_align", seed);
  Release(0);
  Release(1);
  BringUp();
  Set(g_top->sb_timeout, 16, 16, 20000);
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};
  g_inject[1].hold_align = true;
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  bool align = RunUntil([] { return g_out[1].rx_state == kAlign && g_out[0].tx_state == kAlign; },
                        kBringUpLimit);
  CHECK(align, "setup: end 1 receiver %s, end 0 transmitter %s", StateName(g_out[1].rx_state),
        StateName(g_out[0].tx_state));
  const int new_epoch = g_out[1].rx_map.epoch;
  CHECK(g_out[0].tx_map.epoch == new_epoch, "end 0 transmitter on epoch %d, end 1 receiver on %d",
        g_out[0].tx_map.epoch, new_epoch);
  Run(100);
  const uint64_t cycle = g_cycle;
  Set(g_top->sw_retrain, 0, 1, 1);
  Run(3);
  CHECK(g_out[0].tx_state == kRetrain && g_out[0].rx_state == kRetrain, "end 0 tx %s rx %s after CMD retrain",
        StateName(g_out[0].tx_state), StateName(g_out[0].rx_state));
  bool left = RunUntil([] { return g_out[1].rx_state != kAlign; }, 4000);
  CHECK(left && g_out[1].rx_state == kRetrain, "end 1 receiver %s %llu cycles after the command",
        StateName(g_out[1].rx_state), static_cast<unsigned long long>(g_cycle - cycle));
  CHECK(g_out[1].rx_map.epoch == new_epoch, "end 1 receiver left epoch %d for %d before the request",
        new_epoch, g_out[1].rx_map.epoch);
  std::printf("end 1 receiver left ALIGN %llu cycles after the command\n",
              static_cast<unsigned long long>(g_cycle - cycle));
  g_inject[1].hold_align = false;
  bool both = RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  CHECK(both, "link not active again: end 0 tx %s rx %s, end 1 tx %s rx %s", StateName(g_out[0].tx_state),
        StateName(g_out[0].rx_state), StateName(g_out[1].tx_state), StateName(g_out[1].rx_state));
  Run(3000);
  CheckMaps("after CMD retrain");
  CHECK(g_out[0].rx_map.epoch == ((epoch[0] + 1) & 0xF), "end 0 receive epoch %d after %d",
        g_out[0].rx_map.epoch, epoch[0]);
  CHECK(g_out[1].rx_map.epoch == ((epoch[1] + 2) & 0xF), "end 1 receive epoch %d after %d",
        g_out[1].rx_map.epoch, epoch[1]);
  for (int end = 0; end < 2; ++end)
    CHECK(g_out[end].retrain_count == 3, "end %d retrain count %d, expected 3", end, g_out[end].retrain_count);
  EndTest();
}

// CMD retrain at both ends in the same cycle, every direction ACTIVE, and B's SbRetrain lost
// once on the wire. A's MAP then reaches B's transmitter before the ACK of B's request, and the
// transmitter must enter ALIGN on it and stay there when the ACK comes.
void TestSwRetrainCrossLost(uint64_t seed) {
  StartTest("sw_retrain_cross_lost", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};
  g_ch[1].corrupt_type = kSbRetrain;
  g_ch[1].corrupt_mask = 1;
  const uint64_t cycle = g_cycle;
  Set(g_top->sw_retrain, 0, 2, 3);
  Run(3);
  for (int e = 0; e < 2; ++e)
    CHECK(g_out[e].tx_state == kRetrain && g_out[e].rx_state == kRetrain, "end %d tx %s rx %s after CMD retrain",
          e, StateName(g_out[e].tx_state), StateName(g_out[e].rx_state));
  bool map_in_retrain = false;
  int tx_align_entries = 0;
  int prev = g_out[1].tx_state;
  bool both = RunUntil(
      [&] {
        const int state = g_out[1].tx_state;
        if (state != prev) {
          if (state == kAlign) {
            tx_align_entries++;
            if (prev == kRetrain) map_in_retrain = true;
          }
          CHECK(prev != kAlign || state == kActive, "end 1 transmitter left ALIGN for %s", StateName(state));
          prev = state;
        }
        return g_out[0].link_active && g_out[1].link_active;
      },
      kBringUpLimit);
  CHECK(g_ch[1].corrupted == 1, "%d SbRetrain frames of end 1 corrupted", g_ch[1].corrupted);
  CHECK(both, "link not active again: end 0 tx %s rx %s, end 1 tx %s rx %s", StateName(g_out[0].tx_state),
        StateName(g_out[0].rx_state), StateName(g_out[1].tx_state), StateName(g_out[1].rx_state));
  CHECK(map_in_retrain && tx_align_entries == 1,
        "end 1 transmitter entered ALIGN %d times, from RETRAIN on the MAP: %d", tx_align_entries,
        map_in_retrain);
  std::printf("link active again %llu cycles after the command\n",
              static_cast<unsigned long long>(g_cycle - cycle));
  Run(3000);
  CheckMaps("after CMD retrain at both ends");
  for (int end = 0; end < 2; ++end) {
    CHECK(g_out[end].rx_map.epoch == ((epoch[end] + 1) & 0xF), "end %d receive epoch %d after %d", end,
          g_out[end].rx_map.epoch, epoch[end]);
    CHECK(g_out[end].retrain_count == 2, "end %d retrain count %d, expected 2", end, g_out[end].retrain_count);
  }
  EndTest();
}

// CMD retrain at A while A's transmitter waits in TRAIN for the MAP of B's retrain. The
// transmitter already trains, so it ignores the command, and the SbRetrain asks only for B's
// transmitter.
void TestSwRetrainTxTrain(uint64_t seed) {
  StartTest("sw_retrain_tx_train", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch[2] = {g_out[0].rx_map.epoch, g_out[1].rx_map.epoch};
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  bool train = RunUntil([] { return g_out[0].tx_state == kTrain; }, kBringUpLimit);
  CHECK(train, "setup: end 0 transmitter %s", StateName(g_out[0].tx_state));
  uint64_t cycle = g_cycle;
  Set(g_top->sw_retrain, 0, 1, 1);
  Run(3);
  CHECK(g_out[0].tx_state == kTrain && g_out[0].rx_state == kRetrain, "end 0 tx %s rx %s after CMD retrain",
        StateName(g_out[0].tx_state), StateName(g_out[0].rx_state));
  bool both = RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  CHECK(both, "link not active again");
  Run(3000);
  CheckMaps("after CMD retrain");
  bool far_rx = true;
  bool far_tx = false;
  CHECK(LastRetrainAsks(0, cycle, &far_rx, &far_tx), "end 0 sent no SbRetrain after CMD retrain");
  CHECK(!far_rx && far_tx, "end 0 SbRetrain asks far_rx %d far_tx %d", far_rx, far_tx);
  CHECK(g_out[0].rx_map.epoch == ((epoch[0] + 1) & 0xF), "end 0 receive epoch %d after %d", g_out[0].rx_map.epoch,
        epoch[0]);
  CHECK(g_out[1].rx_map.epoch == ((epoch[1] + 1) & 0xF), "end 1 receive epoch %d after %d", g_out[1].rx_map.epoch,
        epoch[1]);
  for (int end = 0; end < 2; ++end)
    CHECK(g_out[end].retrain_count == 2, "end %d retrain count %d, expected 2", end, g_out[end].retrain_count);
  EndTest();
}

// Marker errors on one lane of the map: marker requests, then the lane fails and a spare
// takes its place
void TestLaneFail(uint64_t seed) {
  StartTest("lane_fail", seed);
  Release(0);
  Release(1);
  BringUp();
  int lane = 5;
  int epoch = g_out[1].rx_map.epoch;
  for (int k = 0; k < 65; ++k) {
    g_inject[1].marker_err = 1ULL << lane;
    Run(3);
  }
  g_failed_expected[1] = 1ULL << lane;
  CHECK(g_count[1].marker_req >= 60, "end 1 asked for %d marker rows", g_count[1].marker_req);
  RunUntil([] { return g_out[1].rx_state != kActive; }, 100);
  CHECK(g_out[1].rx_state == kRetrain, "end 1 receiver in %s after the lane failed",
        StateName(g_out[1].rx_state));
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after lane failure");
  CHECK(!(g_out[1].rx_map.mask & (1ULL << lane)), "failed lane still in the map");
  CHECK(g_out[1].lane_failed == (1ULL << lane), "end 1 failed lanes %llx",
        static_cast<unsigned long long>(g_out[1].lane_failed));
  CHECK(g_out[1].rx_map.epoch == ((epoch + 1) & 0xF), "end 1 receive epoch %d", g_out[1].rx_map.epoch);
  // The lane stays out through a later retrain
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  Run(5);
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after a second retrain");
  EndTest();
}

// One overflow in ALIGN per lane, into one bring-up
void OverflowNaming(int end, uint64_t lanes) {
  g_inject[end].overflow = true;
  g_inject[end].overflow_lanes = lanes;
  Run(10);
}

// Overflows naming one lane twice in one ALIGN mark it failed; a spare replaces it until
// software clears the mark
void TestOverflowFail(uint64_t seed) {
  StartTest("overflow_fail", seed);
  const int lane = kNumLanes > 8 ? 13 : 3;
  const int other = kNumLanes > 8 ? 20 : 5;
  Release(0);
  Release(1);

  // Single namings of two lanes in the first ALIGN fail neither
  RunUntil([] { return g_out[1].rx_state == kAlign; }, kBringUpLimit);
  OverflowNaming(1, 1ULL << lane);
  OverflowNaming(1, 1ULL << other);
  CHECK(g_out[1].rx_state == kAlign, "end 1 receiver in %s after two single namings",
        StateName(g_out[1].rx_state));
  BringUp();
  CheckMaps("bring-up");
  CHECK(g_out[1].lane_failed == 0, "end 1 failed lanes %llx after single namings",
        static_cast<unsigned long long>(g_out[1].lane_failed));

  // One naming per retrain never adds up
  int epoch = g_out[1].rx_map.epoch;
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  RunUntil([] { return g_out[1].rx_state == kAlign; }, kBringUpLimit);
  OverflowNaming(1, 1ULL << lane);
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after one more naming");
  CHECK(g_out[1].lane_failed == 0, "end 1 failed lanes %llx after one naming in each of two bring-ups",
        static_cast<unsigned long long>(g_out[1].lane_failed));
  CHECK(g_out[1].rx_map.epoch == ((epoch + 1) & 0xF), "end 1 receive epoch %d after %d", g_out[1].rx_map.epoch,
        epoch);

  // Two namings in one ALIGN fail the lane and retrain at once
  epoch = g_out[1].rx_map.epoch;
  int retrains = g_out[1].retrain_count;
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  RunUntil([] { return g_out[1].rx_state == kAlign; }, kBringUpLimit);
  OverflowNaming(1, 1ULL << lane);
  CHECK(g_out[1].rx_state == kAlign && g_out[1].lane_failed == 0, "end 1 receiver in %s, failed %llx after one naming",
        StateName(g_out[1].rx_state), static_cast<unsigned long long>(g_out[1].lane_failed));
  OverflowNaming(1, (1ULL << lane) | (1ULL << other));
  CHECK(g_out[1].lane_failed == (1ULL << lane), "end 1 failed lanes %llx after two namings of lane %d",
        static_cast<unsigned long long>(g_out[1].lane_failed), lane);
  CHECK(g_out[1].rx_state == kRetrain || g_out[1].rx_state == kTrain, "end 1 receiver in %s after the lane failed",
        StateName(g_out[1].rx_state));
  g_failed_expected[1] = 1ULL << lane;
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after the lane failed");
  CHECK(g_out[1].rx_map.epoch == ((epoch + 2) & 0xF), "end 1 receive epoch %d after %d", g_out[1].rx_map.epoch,
        epoch);
  CHECK(g_out[1].retrain_count == retrains + 2, "end 1 retrain count %d after %d", g_out[1].retrain_count,
        retrains);

  // The mark holds through a retrain and goes with clear_failed; the next map takes the lane back
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  Run(5);
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after a retrain with the mark");
  Set(g_top->clear_failed, 1, 1, 1);
  Run(2);
  CHECK(g_out[1].lane_failed == 0, "end 1 failed lanes %llx after clear_failed",
        static_cast<unsigned long long>(g_out[1].lane_failed));
  CHECK(g_out[1].rx_state == kActive, "end 1 receiver in %s after clear_failed", StateName(g_out[1].rx_state));
  g_failed_expected[1] = 0;
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  Run(5);
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after clear_failed");
  CHECK(g_out[1].rx_map.mask & (1ULL << lane), "lane %d not back in the map after clear_failed", lane);
  CHECK(g_out[0].lane_failed == 0, "end 0 failed lanes %llx", static_cast<unsigned long long>(g_out[0].lane_failed));
  EndTest();
}

// The second CRC error in a row asks for one marker run; a good flit ends the streak
void TestCrcMarkerReq(uint64_t seed) {
  StartTest("crc_marker_req", seed);
  Release(0);
  Release(1);
  BringUp();
  auto crc_error = [](int count, int spacing) {
    for (int k = 0; k < count; ++k) {
      g_inject[1].crc_error = true;
      Run(spacing);
    }
  };
  const int base = g_count[1].marker_req;
  g_inject[1].hold_flits = true;
  crc_error(1, 20);
  CHECK(g_count[1].marker_req == base, "%d marker requests after one CRC error", g_count[1].marker_req - base);
  crc_error(1, 20);
  CHECK(g_count[1].marker_req == base + 1, "%d marker requests after two CRC errors in a row",
        g_count[1].marker_req - base);
  crc_error(6, 7);
  CHECK(g_count[1].marker_req == base + 1, "%d marker requests after eight CRC errors in a row",
        g_count[1].marker_req - base);

  // A good flit between two errors: no streak
  g_inject[1].hold_flits = false;
  Run(6);
  g_inject[1].hold_flits = true;
  crc_error(1, 3);
  g_inject[1].hold_flits = false;
  Run(6);
  g_inject[1].hold_flits = true;
  crc_error(1, 3);
  CHECK(g_count[1].marker_req == base + 1, "%d marker requests with a good flit between the errors",
        g_count[1].marker_req - base);
  crc_error(1, 3);
  CHECK(g_count[1].marker_req == base + 2, "%d marker requests after a second streak", g_count[1].marker_req - base);
  CHECK(g_count[0].marker_req == 0, "end 0 asked for %d marker runs", g_count[0].marker_req);

  // Outside ACTIVE a streak asks for nothing
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  Run(3);
  CHECK(g_out[1].rx_state != kActive, "end 1 receiver still ACTIVE");
  crc_error(2, 3);
  CHECK(g_count[1].marker_req == base + 2, "%d marker requests outside ACTIVE", g_count[1].marker_req - base);
  g_inject[1].hold_flits = false;
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after the retrain");
  EndTest();
}

// A lane of the map and a spare are cut while ACTIVE; both still look locked to the checker
void TestCutActive(uint64_t seed) {
  StartTest("cut_active", seed);
  Release(0);
  Release(1);
  BringUp();
  g_ch[0].cut = (1ULL << 3) | (kNumLanes >= 32 ? 1ULL << (kPhysLanes - 1) : 0);
  Run(100);
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  Run(5);
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after the cut");
  EndTest();
}

void TestMisaligned(uint64_t seed) {
  StartTest("misaligned", seed);
  Release(0);
  Release(1);
  BringUp();
  int epoch = g_out[0].rx_map.epoch;
  g_inject[0].misaligned = true;
  Run(3);
  CHECK(g_out[0].rx_state == kRetrain, "end 0 receiver in %s", StateName(g_out[0].rx_state));
  // Overflow pulses in the following ALIGN retrain once more
  RunUntil([] { return g_out[0].rx_state == kAlign; }, kBringUpLimit);
  for (int k = 0; k < 4; ++k) {
    g_inject[0].overflow = true;
    Run(10);
  }
  CHECK(g_out[0].rx_state == kRetrain, "end 0 receiver in %s after overflows", StateName(g_out[0].rx_state));
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after realign");
  CHECK(g_out[0].rx_map.epoch == ((epoch + 2) & 0xF), "end 0 receive epoch %d after %d",
        g_out[0].rx_map.epoch, epoch);
  EndTest();
}

// A transmitter in ALIGN sees rx_ready on the old epoch and must keep waiting
void TestStaleStatus(uint64_t seed) {
  StartTest("stale_status", seed);
  Release(0);
  Release(1);
  BringUp();
  int old_epoch = g_out[0].rx_map.epoch;
  g_inject[0].retrain = true;
  g_inject[0].cause = kCauseCrc;
  RunUntil([] { return g_out[1].tx_state == kAlign; }, kBringUpLimit);
  for (int k = 0; k < 2000 && g_out[1].tx_state != kActive; ++k) {
    g_inject[1].stale_status = true;
    g_inject[1].stale_epoch = old_epoch;
    Cycle();
    CHECK(g_out[1].tx_state != kActive || g_out[0].rx_ready, "end 1 went ACTIVE on a stale rx_ready");
  }
  g_inject[1].stale_status = false;
  RunUntil([] { return g_out[0].link_active && g_out[1].link_active; }, kBringUpLimit);
  Run(200);
  CheckMaps("after stale status");
  EndTest();
}


// FAR RESET WITH A MESSAGE OUTSTANDING
// Messages of one type that end `e` took from the sideband since `cycle`
int CountReceived(int e, int type, uint64_t cycle) {
  int count = 0;
  for (const SbEvent& ev : g_received[e])
    if (ev.cycle >= cycle && SbTypeOf(ev.msg) == type) ++count;
  return count;
}

int CountHanded(int e, int type, uint64_t cycle) {
  int count = 0;
  for (const SbEvent& ev : g_handed[e])
    if (ev.cycle >= cycle && SbTypeOf(ev.msg) == type) ++count;
  return count;
}

bool ReceivedPayload(int e, uint64_t msg, uint64_t cycle) {
  for (const SbEvent& ev : g_received[e])
    if (ev.cycle >= cycle && SbTypeOf(ev.msg) == SbTypeOf(msg) &&
        SbPayloadOf(ev.msg) == SbPayloadOf(msg))
      return true;
  return false;
}

// Hands one message to the register client of end e and waits for it to be taken
bool SendRegister(int e, uint64_t msg) {
  Set(g_top->reg_valid, e, 1, 1);
  Set(g_top->reg_msg, 64 * e, 64, msg);
  bool taken = false;
  for (int k = 0; k < 5000 && !taken; ++k) {
    Cycle();
    taken = g_out[e].reg_ready;
  }
  Set(g_top->reg_valid, e, 1, 0);
  return taken;
}

// The reset end is held in reset past the wire delay before its line is restored, so no piece of
// a frame cut by the reset reaches the surviving end.
void ResetBehindCut(int victim, int cycles) {
  g_in_reset[victim] = true;
  Run(kSbDelay + 10);
  g_ch[victim].sb_cut = false;
  Run(cycles);
  g_in_reset[victim] = false;
}

enum Outstanding { kMapInFlight, kRetrainInFlight, kMapQueued };

// The surviving end has a MAP or RETRAIN that the far end never acknowledged when the far end is
// reset, because every frame from the far end is lost from then on. In the queued case the MAP
// waits behind a register read that is never acknowledged either. The surviving end must drop its
// message at the link reset, so that the reset end never acts on it after its reset, even once its
// HELLO is acknowledged and a resend would pass.
void TestFarResetOutstanding(uint64_t seed, Outstanding kind) {
  static const char* names[] = {"far_reset_map", "far_reset_retrain", "far_reset_map_queued"};
  StartTest(names[kind], seed);
  Release(0);
  Release(1);
  BringUp();
  int survivor = static_cast<int>(Rand(2));
  int victim = 1 - survivor;
  uint64_t start = g_cycle;

  // Retrain the surviving receiver: RETRAIN goes out first, then MAP once TRAIN is over
  g_inject[survivor].retrain = true;
  g_inject[survivor].cause = kCauseCrc;
  uint64_t stale = 0;
  uint64_t reg_read = 0;
  int reg_done = g_count[survivor].reg_done;
  if (kind == kRetrainInFlight) {
    bool sent = RunUntil([&] { return CountHanded(survivor, kSbRetrain, start) > 0; }, 5000);
    CHECK(sent, "end %d handed over no RETRAIN", survivor);
    g_ch[victim].sb_cut = true;
  } else if (kind == kMapInFlight) {
    bool sent = RunUntil([&] { return CountHanded(survivor, kSbMap, start) > 0; }, kBringUpLimit);
    CHECK(sent, "end %d handed over no MAP", survivor);
    g_ch[victim].sb_cut = true;
  } else {
    bool train = RunUntil([&] { return g_out[survivor].rx_state == kTrain; }, kBringUpLimit);
    CHECK(train, "end %d receiver did not reach TRAIN", survivor);
    g_ch[victim].sb_cut = true;
    reg_read = kSbRegRead | (Rand(1ULL << 16) << 8);
    CHECK(SendRegister(survivor, reg_read), "end %d took no register read", survivor);
    bool waiting = RunUntil([&] { return g_out[survivor].lm_valid && SbTypeOf(g_out[survivor].lm_msg) == kSbMap; },
                            kBringUpLimit);
    CHECK(waiting, "end %d raised no MAP", survivor);
    stale = g_out[survivor].lm_msg;
  }
  if (kind != kMapQueued) stale = g_handed[survivor].back().msg;
  Run(static_cast<int>(Rand(1500)));
  if (kind == kMapQueued)
    CHECK(g_out[survivor].lm_valid && CountHanded(survivor, kSbMap, start) == 0,
          "MAP of end %d no longer waiting behind the register read", survivor);

  ResetBehindCut(victim, 20 + static_cast<int>(Rand(300)));
  uint64_t release = g_cycle;
  BringUp();
  CheckMaps("after reset");
  Run(3 * 1600 + 2000);  // long enough for any resend of the old message

  CHECK(!ReceivedPayload(victim, stale, release), "reset end %d acted on %s %016llx from before its reset",
        victim, SbTypeOf(stale) == kSbMap ? "MAP" : "RETRAIN", static_cast<unsigned long long>(stale));
  if (kind == kRetrainInFlight)
    CHECK(CountReceived(victim, kSbRetrain, release) == 0, "reset end %d took %d RETRAINs after its reset",
          victim, CountReceived(victim, kSbRetrain, release));
  if (kind == kMapQueued) {
    CHECK(!ReceivedPayload(victim, reg_read, release), "reset end %d took the register read after its reset",
          victim);
    CHECK(g_count[survivor].reg_done == reg_done + 1, "register client of end %d saw %d dones", survivor,
          g_count[survivor].reg_done - reg_done);
    for (const SbEvent& ev : g_handed[survivor])
      CHECK(!(SbTypeOf(ev.msg) == kSbMap && SbPayloadOf(ev.msg) == SbPayloadOf(stale)),
            "withdrawn MAP of end %d was handed over at cycle %llu", survivor,
            static_cast<unsigned long long>(ev.cycle));
  }
  CHECK(g_count[survivor].sb_cancel == 1 && g_count[survivor].link_flush == 1,
        "surviving end %d cancelled %d times with %d link resets", survivor, g_count[survivor].sb_cancel,
        g_count[survivor].link_flush);
  CHECK(g_count[victim].link_flush == 0 && g_count[victim].sb_cancel == 0, "reset end %d link reset %d times",
        victim, g_count[victim].link_flush);
  CHECK(CountReceived(victim, kSbParam, release) == 1 && CountHanded(survivor, kSbParam, release) == 1,
        "reset end %d took %d PARAMs, %d handed over", victim, CountReceived(victim, kSbParam, release),
        CountHanded(survivor, kSbParam, release));
  for (int e = 0; e < 2; ++e) CHECK(!g_out[e].sb_failed, "end %d sideband failed", e);
  EndTest();
}

// The ACK of the reset end's HELLO is lost, so the HELLO arrives twice at the surviving end, the
// second time with that end in PARAM, its own HELLO acknowledged and its PARAM in flight. The PARAM
// is kept and the surviving end sends HELLO again behind it. In the second round the ACK of the
// reset end's PARAM is lost as well, so that HELLO reaches the reset end while it is still in
// PARAM. Each round the link resets once and comes up once, and one PARAM is taken each way.
void TestHelloTwice(uint64_t seed) {
  StartTest("hello_twice", seed);
  Release(0);
  Release(1);
  BringUp();
  int survivor = static_cast<int>(Rand(2));
  int victim = 1 - survivor;
  for (int round = 0; round < 2; ++round) {
    int hellos = static_cast<int>(Get(g_top->hello_count, 8 * survivor, 8));
    int flushes[2] = {g_count[0].link_flush, g_count[1].link_flush};
    int corrupted = g_ch[survivor].corrupted;
    ResetEnd(victim, 20 + static_cast<int>(Rand(300)));
    uint64_t release = g_cycle;
    bool hello = RunUntil([&] { return CountReceived(survivor, kSbHello, release) > 0; }, 5000);
    CHECK(hello, "end %d got no HELLO, round %d", survivor, round);

    // ACKs of the surviving end from here: HELLO, repeated HELLO, PARAM of the reset end
    g_ch[survivor].corrupt_type = kSbAck;
    g_ch[survivor].corrupt_mask = round == 0 ? 0x1 : 0x5;
    BringUp();
    CheckMaps("after reset");
    Run(3000);
    g_ch[survivor].corrupt_mask = 0;

    CHECK(g_ch[survivor].corrupted == corrupted + (round == 0 ? 1 : 2),
          "%d ACKs of end %d corrupted, round %d", g_ch[survivor].corrupted - corrupted, survivor, round);
    CHECK(CountReceived(survivor, kSbHello, release) == 2, "end %d took the HELLO %d times, round %d",
          survivor, CountReceived(survivor, kSbHello, release), round);
    CHECK(static_cast<int>(Get(g_top->hello_count, 8 * survivor, 8)) == hellos + 2,
          "end %d HELLO count, round %d", survivor, round);
    CHECK(CountHanded(survivor, kSbHello, release) == 2, "end %d sent HELLO %d times, expected 2, round %d",
          survivor, CountHanded(survivor, kSbHello, release), round);
    CHECK(CountHanded(survivor, kSbParam, release) == 1,
          "end %d handed over %d PARAMs after the link reset, round %d", survivor,
          CountHanded(survivor, kSbParam, release), round);
    for (int e = 0; e < 2; ++e)
      CHECK(CountReceived(e, kSbParam, release) == 1, "end %d took %d PARAMs, round %d", e,
            CountReceived(e, kSbParam, release), round);
    CHECK(g_count[survivor].link_flush == flushes[survivor] + 1 && g_count[victim].link_flush == flushes[victim],
          "link resets %d at the surviving end, %d at the reset end, round %d",
          g_count[survivor].link_flush - flushes[survivor], g_count[victim].link_flush - flushes[victim], round);
  }
  EndTest();
}

// Both maps of an end hold their reset value, 0, from its reset until it takes a map: the
// transmit map until the transmitter enters ALIGN, the receive map until the receiver leaves PARAM
void TestResetMaps(uint64_t seed) {
  StartTest("reset_maps", seed);
  bool tx_fresh[2] = {true, true};
  bool rx_fresh[2] = {true, true};
  auto check_fresh = [&] {
    for (int e = 0; e < 2; ++e) {
      const EndOut& o = g_out[e];
      if (g_in_reset[e]) {
        tx_fresh[e] = rx_fresh[e] = true;
      } else {
        if (o.tx_state != kReset && o.tx_state != kParam && o.tx_state != kTrain) tx_fresh[e] = false;
        if (o.rx_state != kReset && o.rx_state != kParam) rx_fresh[e] = false;
      }
      if (tx_fresh[e])
        CHECK(o.tx_map == Map(), "end %d transmit map %llx x%d epoch %d in %s%s", e,
              static_cast<unsigned long long>(o.tx_map.mask), WidthLanes(o.tx_map.width), o.tx_map.epoch,
              StateName(o.tx_state), g_in_reset[e] ? " in reset" : "");
      if (rx_fresh[e])
        CHECK(o.rx_map == Map(), "end %d receive map %llx x%d epoch %d in %s%s", e,
              static_cast<unsigned long long>(o.rx_map.mask), WidthLanes(o.rx_map.width), o.rx_map.epoch,
              StateName(o.rx_state), g_in_reset[e] ? " in reset" : "");
    }
    return !tx_fresh[0] && !tx_fresh[1] && !rx_fresh[0] && !rx_fresh[1];
  };

  check_fresh();
  Release(0);
  Release(1);
  CHECK(RunUntil(check_fresh, kBringUpLimit), "maps not taken after reset");
  BringUp();
  CheckMaps("bring-up");

  // Resets of one end while the link is up
  for (int round = 0; round < 4; ++round) {
    const int victim = static_cast<int>(Rand(2));
    const int cycles = 1 + static_cast<int>(Rand(300));
    g_in_reset[victim] = true;
    for (int i = 0; i < cycles; ++i) {
      Cycle();
      check_fresh();
    }
    g_in_reset[victim] = false;
    CHECK(RunUntil(check_fresh, kBringUpLimit), "end %d maps not taken after its reset, round %d", victim, round);
    BringUp();
    CheckMaps("after reset");
  }
  EndTest();
}

}  // namespace

// Errors of a PRBS test decide the map only. The lane error counts that mark lanes failed start
// when the direction enters ACTIVE, for a spare as for a lane of the map.
void TestPrbsCountActive(uint64_t seed) {
  StartTest("prbs_count_active", seed);
  constexpr int kThreshold = 4;
  const int lane_a = 3;
  const int lane_b = 6;
  const uint64_t bit_a = 1ULL << lane_a;
  const uint64_t bit_b = 1ULL << lane_b;
  Set(g_top->lane_err_threshold, 16, 16, kThreshold);

  // Errors on the lanes of end 1's receiver for as long as it trains: one every 25 cycles on
  // `steady`, one in all on `single`, 300 cycles into the train
  auto train_with_errors = [&](uint64_t steady, uint64_t single) {
    bool training = RunUntil([] { return g_out[1].rx_state == kTrain; }, kBringUpLimit);
    CHECK(training, "end 1 receiver never trained");
    int clocks = 0;
    while (training && g_out[1].rx_state == kTrain && clocks < kBringUpLimit) {
      g_inject[1].prbs_err = (clocks % 25 == 24 ? steady : 0) | (clocks == 300 ? single : 0);
      Cycle();
      ++clocks;
    }
    CHECK(clocks > 512, "end 1 receiver trained for %d cycles only", clocks);
  };
  auto marks_none = [&](const char* when) {
    CHECK(g_out[1].lane_failed == 0, "%s: end 1 failed lanes %llx", when,
          static_cast<unsigned long long>(g_out[1].lane_failed));
  };

  // Bring-up: lane a fails the test, lane b passes with one error
  Release(0);
  Release(1);
  train_with_errors(bit_a, bit_b);
  CHECK(RunUntil(BothUp, kBringUpLimit), "link not up after bring-up");
  Run(2000);
  CHECK(!(g_out[1].rx_map.mask & bit_a) && (g_out[1].rx_map.mask & bit_b), "bring-up map %llx",
        static_cast<unsigned long long>(g_out[1].rx_map.mask));
  marks_none("after bring-up");
  CHECK(g_out[0].retrain_count == 0 && g_out[1].retrain_count == 0, "retrains %d and %d after bring-up",
        g_out[0].retrain_count, g_out[1].retrain_count);

  // A software retrain in which lane a passes takes it back, and lane b fails its test
  Set(g_top->sw_retrain, 1, 1, 1);
  Run(5);
  train_with_errors(bit_b, 0);
  CHECK(RunUntil(Settled, kBringUpLimit), "link not settled after the software retrain");
  Run(2000);
  CHECK((g_out[1].rx_map.mask & bit_a) && !(g_out[1].rx_map.mask & bit_b), "map %llx after the retrain",
        static_cast<unsigned long long>(g_out[1].rx_map.mask));
  marks_none("after the retrain");

  // Lane b, now outside the map, is marked on the fifth PRBS error counted in ACTIVE, with no
  // retrain
  int retrains = g_out[1].retrain_count;
  for (int k = 0; k < kThreshold; ++k) {
    g_inject[1].prbs_err = bit_b;
    Run(20);
  }
  Run(200);
  marks_none("four PRBS errors on the spare in ACTIVE");
  g_inject[1].prbs_err = bit_b;
  Run(200);
  CHECK(g_out[1].lane_failed == bit_b, "end 1 failed lanes %llx after five PRBS errors on lane %d",
        static_cast<unsigned long long>(g_out[1].lane_failed), lane_b);
  CHECK(g_out[1].retrain_count == retrains && g_out[1].rx_state == kActive,
        "end 1 retrained for a spare, receiver %s", StateName(g_out[1].rx_state));
  Set(g_top->clear_failed, 1, 1, 1);
  Run(10);
  marks_none("after the clear");

  // Lane a, in the map, is marked on its fifth marker error and leaves the map
  for (int k = 0; k < kThreshold; ++k) {
    g_inject[1].marker_err = bit_a;
    Run(20);
  }
  Run(200);
  marks_none("four marker errors in ACTIVE");
  CHECK(g_out[1].retrain_count == retrains && g_out[1].rx_state == kActive, "end 1 receiver %s",
        StateName(g_out[1].rx_state));
  g_inject[1].marker_err = bit_a;
  Run(10);
  CHECK(g_out[1].lane_failed == bit_a, "end 1 failed lanes %llx after five marker errors on lane %d",
        static_cast<unsigned long long>(g_out[1].lane_failed), lane_a);
  CHECK(RunUntil([] { return g_out[1].rx_state != kActive; }, 100), "end 1 did not retrain for lane %d",
        lane_a);
  CHECK(RunUntil(Settled, kBringUpLimit), "link not settled after the repair");
  Run(500);
  CHECK(!(g_out[1].rx_map.mask & bit_a) && (g_out[1].rx_map.mask & bit_b), "map %llx after the repair",
        static_cast<unsigned long long>(g_out[1].rx_map.mask));
  CHECK(g_out[1].lane_failed == bit_a, "end 1 failed lanes %llx after the repair",
        static_cast<unsigned long long>(g_out[1].lane_failed));
  EndTest();
}

// LINK_DOWN EVENTS
std::string DownEvents(int e) {
  std::string text;
  for (const DownEvent& event : g_down_events[e]) {
    char item[64];
    std::snprintf(item, sizeof item, " [cycle %llu directions %d cause %d]",
                  static_cast<unsigned long long>(event.cycle), event.directions, event.cause);
    text += item;
  }
  return text.empty() ? " none" : text;
}

// End 1's receive direction goes down for lack of lanes, then its transmit direction for a failed
// sideband. Each entry is its own event with its own cause, while down_cause keeps the first.
void TestDownEach(uint64_t seed) {
  StartTest("down_each", seed);
  for (int p = 0; p < kPhysLanes - 7; ++p) g_ch[0].cut |= 1ULL << p;
  Release(0);
  Release(1);
  bool down = RunUntil([] { return g_out[1].rx_state == kDown; }, 4 * kBringUpLimit);
  Run(100);
  CHECK(down && g_out[1].down_cause == 2, "end 1 receiver %s, cause %d", StateName(g_out[1].rx_state),
        g_out[1].down_cause);
  CHECK(g_down_events[1].size() == 1 && g_down_events[1][0].directions == 1 && g_down_events[1][0].cause == 2,
        "end 1 LINK_DOWN events after the receive direction:%s", DownEvents(1).c_str());

  // Acknowledgments to end 1 are lost, so its register read fails the sideband
  Set(g_top->sb_timeout, 16, 16, 1300);
  g_ch[0].sb_cut = true;
  Run(kSbDelay + 10);
  CHECK(SendRegister(1, kSbRegRead | (0x0C0ULL << 8)), "end 1 took no register read");
  bool failed = RunUntil([] { return g_out[1].tx_state == kDown; }, 4 * kBringUpLimit);
  Run(100);
  CHECK(failed && g_out[1].sb_failed && g_out[1].down_cause == 2, "end 1 transmitter %s, sideband failed %d, cause %d",
        StateName(g_out[1].tx_state), g_out[1].sb_failed, g_out[1].down_cause);
  CHECK(g_down_events[1].size() == 2 && g_down_events[1][1].directions == 2 && g_down_events[1][1].cause == 3,
        "end 1 LINK_DOWN events after the transmit direction:%s", DownEvents(1).c_str());
  EndTest();
}

// A parameter mismatch puts both directions of each end down in the same cycle, one event each
void TestDownBoth(uint64_t seed) {
  StartTest("down_both", seed);
  g_top->corrupt_param = 3;
  Release(0);
  Release(1);
  RunUntil([] { return g_out[0].link_down && g_out[1].link_down; }, kBringUpLimit);
  Run(2000);
  for (int e = 0; e < 2; ++e) {
    CHECK(g_out[e].tx_state == kDown && g_out[e].rx_state == kDown, "end %d tx %s rx %s", e,
          StateName(g_out[e].tx_state), StateName(g_out[e].rx_state));
    CHECK(g_down_events[e].size() == 1 && g_down_events[e][0].directions == 3 && g_down_events[e][0].cause == 1,
          "end %d LINK_DOWN events:%s", e, DownEvents(e).c_str());
  }
  EndTest();
}

// LOCK WAIT
// Lock times of the lanes into end 1, in clocks of TRAIN counted from 0. A lane at kAtEntry is
// locked before TRAIN starts.
constexpr int kAtEntry = -1;
constexpr int kNever = std::numeric_limits<int>::max();
using LockPlan = std::vector<int>;

// The lead lane, picked at random, locks in clock `lead`, the others in `rest` to `rest + spread`
LockPlan MakePlan(int lead, int rest, int spread, uint64_t never) {
  LockPlan plan(kPhysLanes, kNever);
  std::vector<int> lanes;
  for (int p = 0; p < kPhysLanes; ++p)
    if (!(never >> p & 1)) lanes.push_back(p);
  const int first = lanes[Rand(lanes.size())];
  for (int p : lanes) plan[p] = p == first ? lead : rest < 0 ? rest : rest + static_cast<int>(Rand(spread + 1));
  return plan;
}

// Clock in which the wait ends, counted from the first clock of TRAIN, for lanes that stay locked
// once locked. Every lane is a candidate.
int WaitEnd(const LockPlan& plan, bool long_wait, int prbs_clocks, int sb_timeout) {
  int first = kNever;
  int all = 0;
  for (int lock : plan) {
    first = std::min(first, std::max(lock, 0));
    all = std::max(all, std::max(lock, 0));
  }
  int end = long_wait ? prbs_clocks + sb_timeout : prbs_clocks;
  if (all != kNever) end = std::min(end, std::max(16, all));
  if (long_wait && first != kNever) end = std::min(end, std::max(16, first) + prbs_clocks);
  return end;
}

// Drives the lanes by `plan` from the next TRAIN of end 1's receiver, whose wait ends in clock
// `wait_end`. That clock is the last of the wait, and the test counts the next PRBS test time.
void StartDrive(const LockPlan& plan, int wait_end, int prbs_clocks) {
  g_drive = LaneDrive();
  g_drive.on = true;
  g_drive.test_clocks = prbs_clocks;
  for (int p = 0; p < kPhysLanes; ++p)
    if (plan[p] == kAtEntry) LockFrom(p, 0);
  g_drive.on_train = [plan, wait_end](uint64_t entry) {
    for (int p = 0; p < kPhysLanes; ++p)
      if (plan[p] >= 0 && plan[p] != kNever) LockFrom(p, entry + plan[p]);
    g_drive.test_start = entry + wait_end + 1;
  };
}

long long SinceEntry(uint64_t cycle) {
  return cycle == kNone || g_drive.entry == kNone ? -1 : static_cast<long long>(cycle - g_drive.entry);
}

// The receiver trains until its test has ended, and the probe lanes pass and fail as that test
// decides
void CheckTestWindow(const char* when) {
  const LaneDrive& d = g_drive;
  std::printf("  %s: TRAIN from cycle %lld, test expected in clocks %lld to %lld, left TRAIN in clock %lld\n", when,
              d.entry == kNone ? -1LL : static_cast<long long>(d.entry), SinceEntry(d.test_start),
              SinceEntry(d.test_start) + static_cast<long long>(d.test_clocks) - 1, SinceEntry(d.leave));
  CHECK(d.entry != kNone && d.test_start != kNone, "%s: end 1 receiver never in the TRAIN under test", when);
  if (d.entry == kNone || d.test_start == kNone) return;
  CHECK(d.leave != kNone && d.leave >= d.test_start + d.test_clocks,
        "%s: end 1 receiver left TRAIN in clock %lld, before its test ends in clock %lld", when, SinceEntry(d.leave),
        SinceEntry(d.test_start + d.test_clocks - 1));
  const Map& map = g_out[1].rx_map;
  CHECK(map.mask & kGuardLane, "%s: guard lane left out of map %llx, so an error outside clocks %lld to %lld counted",
        when, static_cast<unsigned long long>(map.mask), SinceEntry(d.test_start),
        SinceEntry(d.test_start + d.test_clocks - 1));
  CHECK(!(map.mask & kCountedLane), "%s: counted lane in map %llx, so clock %lld or %lld was not counted", when,
        static_cast<unsigned long long>(map.mask), SinceEntry(d.test_start),
        SinceEntry(d.test_start + d.test_clocks - 1));
}

void SetTimes(int prbs_clocks, int sb_timeout) {
  for (int e = 0; e < 2; ++e) {
    Set(g_top->prbs_test_clocks, 16 * e, 16, static_cast<uint64_t>(prbs_clocks));
    Set(g_top->sb_timeout, 16 * e, 16, static_cast<uint64_t>(sb_timeout));
  }
}

// A threshold of 0 fails a lane on one counted error. It holds at end 1 until the drive ends.
void ProbeLanes(bool cut) {
  Set(g_top->lane_err_threshold, 16, 16, 0);
  g_ch[0].cut = cut ? kCutLane : 0;
  g_test_fail_expected[1] = kCountedLane;
}

struct BringUpCase {
  const char* label;
  int lead;    // clock in which the first lane locks
  int rest;    // the other lanes lock from this clock
  int spread;  // up to this many clocks later
  bool cut;    // the cut lane never locks
  int prbs_clocks;
  int sb_timeout;
};

void RunBringUpCase(const std::string& name, uint64_t seed, const BringUpCase& c) {
  StartTest(name + " " + c.label, seed);
  SetTimes(c.prbs_clocks, c.sb_timeout);
  ProbeLanes(c.cut);
  const LockPlan plan = MakePlan(c.lead, c.rest, c.spread, c.cut ? kCutLane : 0);
  StartDrive(plan, WaitEnd(plan, true, c.prbs_clocks, c.sb_timeout), c.prbs_clocks);
  Release(0);
  Release(1);
  BringUp();
  CheckTestWindow("bring-up");
  CheckMaps("bring-up");
  CHECK(g_out[1].rx_map.epoch == 1, "end 1 epoch %d after bring-up", g_out[1].rx_map.epoch);
  EndTest();
}

// The far transmitter starts late at bring-up and the cut lane never locks, so the first lock
// ends the wait
void TestLockWaitFirstLock(uint64_t seed) {
  const BringUpCase cases[] = {
      {"t=16", 16, 17, 40, true, kPrbsTestClocks, kSbTimeout},
      {"t=17", 17, 18, 40, true, kPrbsTestClocks, kSbTimeout},
      {"t=300", 300, 301, 40, true, kPrbsTestClocks, kSbTimeout},
      {"t=1500", 1500, 1501, 40, true, kPrbsTestClocks, kSbTimeout},
      {"t=1599", 1599, 1600, 40, true, kPrbsTestClocks, kSbTimeout},
      {"t=1601", 1601, 1602, 40, true, kPrbsTestClocks, kSbTimeout},
      {"t=2000", 2000, 2001, 40, true, kPrbsTestClocks, kSbTimeout},
      {"t=700 prbs=256 timeout=1300", 700, 701, 40, true, 256, 1300},
      {"t=300/all", 300, 301, 40, false, kPrbsTestClocks, kSbTimeout},
  };
  for (const BringUpCase& c : cases) RunBringUpCase("lock_wait_first_lock", seed++, c);
}

// A lane locked before clock 16 counts as a lock in clock 16
void TestLockWaitEarlyLock(uint64_t seed) {
  const BringUpCase cases[] = {
      {"at entry", kAtEntry, kAtEntry, 0, true, kPrbsTestClocks, kSbTimeout},
      {"t=5", 5, 200, 40, true, kPrbsTestClocks, kSbTimeout},
  };
  for (const BringUpCase& c : cases) RunBringUpCase("lock_wait_early_lock", seed++, c);
}

// No lane into end 1 ever locks. Every one of the 4 attempts waits to the limit and then tests.
// The time an attempt takes to decide is not specified, so 64 clocks are allowed for it.
void TestLockWaitNoLock(uint64_t seed) {
  StartTest("lock_wait_no_lock", seed);
  constexpr int kAttempts = 4;
  constexpr int kDecideClocks = 64;
  StartDrive(LockPlan(kPhysLanes, kNever), 0, kPrbsTestClocks);
  g_drive.on_train = [](uint64_t) {};  // only notes the entry
  Release(0);
  Release(1);
  const bool down = RunUntil([] { return g_out[1].rx_state == kDown; }, 4 * kBringUpLimit);
  const long long took = SinceEntry(g_cycle - 1);
  const long long attempt = 2 * kPrbsTestClocks + kSbTimeout + 1;
  Run(100);
  std::printf("  TRAIN from cycle %lld, LINK_DOWN in clock %lld of it\n", static_cast<long long>(g_drive.entry), took);
  CHECK(down && g_out[1].down_cause == 2 && g_out[1].link_down, "end 1 receiver %s, cause %d",
        StateName(g_out[1].rx_state), g_out[1].down_cause);
  CHECK(took >= kAttempts * attempt && took <= kAttempts * (attempt + kDecideClocks),
        "end 1 receiver down in clock %lld of TRAIN, expected %lld to %lld", took, kAttempts * attempt,
        kAttempts * (attempt + kDecideClocks));
  CHECK(CountHanded(1, kSbMap, 0) == 0, "end 1 sent %d MAPs", CountHanded(1, kSbMap, 0));
  CHECK(!g_out[0].link_up && !g_out[1].link_up, "link up without a lane");
  CHECK(g_out[0].tx_state == kTrain, "end 0 transmitter in %s", StateName(g_out[0].tx_state));
  EndTest();
}

// The first attempt of a bring-up fails on errors in its test and every lane loses its lock. In
// the second attempt the lanes lock 300 clocks after the first test ended. That is at least 16
// clocks into the attempt as long as it starts within 284 clocks, so its wait ends one PRBS test
// time after the lock.
void TestLockWaitRetry(uint64_t seed) {
  StartTest("lock_wait_retry", seed);
  constexpr int kRelock = 300;
  ProbeLanes(true);
  const LockPlan first = MakePlan(300, 301, 40, kCutLane);
  const int first_test = WaitEnd(first, true, kPrbsTestClocks, kSbTimeout) + 1;
  const int relock = first_test + kPrbsTestClocks + kRelock;
  const LockPlan second = MakePlan(relock, relock + 1, 40, kCutLane);
  StartDrive(LockPlan(kPhysLanes, kNever), 0, kPrbsTestClocks);
  g_drive.on_train = [first, second, first_test, relock](uint64_t entry) {
    for (int p = 0; p < kPhysLanes; ++p) {
      if (first[p] == kNever) continue;
      LockFrom(p, entry + first[p], entry + first_test + 100);
      LockFrom(p, entry + second[p]);
    }

    // Every lane errs in the first test
    g_drive.errors_at = entry + first_test + 50;
    g_drive.error_lanes = Mask(kPhysLanes);

    // Probes of the second
    g_drive.guard_from = entry + relock;
    g_drive.test_start = entry + relock + kPrbsTestClocks + 1;
  };
  Release(0);
  Release(1);
  BringUp();
  CheckTestWindow("second attempt");
  CheckMaps("bring-up");
  CHECK(CountHanded(1, kSbMap, 0) == 1, "end 1 sent %d MAPs", CountHanded(1, kSbMap, 0));
  EndTest();
}

// End 1's receive direction goes down with no lane locked and comes back on CMD retrain
void TestLockWaitLinkDown(uint64_t seed) {
  StartTest("lock_wait_link_down", seed);
  Release(0);
  Release(1);
  BringUp();
  CheckMaps("bring-up");
  const int epoch = g_out[1].rx_map.epoch;
  StartDrive(LockPlan(kPhysLanes, kNever), 0, kPrbsTestClocks);
  g_drive.on_train = nullptr;  // no TRAIN under test yet
  g_inject[1].retrain = true;
  g_inject[1].cause = kCauseCrc;
  const bool down = RunUntil([] { return g_out[1].rx_state == kDown; }, 4 * kBringUpLimit);
  Run(200);
  CHECK(down && g_out[1].down_cause == 2, "end 1 receiver %s, cause %d", StateName(g_out[1].rx_state),
        g_out[1].down_cause);

  // Lanes lock from clock 400 of the TRAIN the command starts, and the cut lane never
  ProbeLanes(true);
  const LockPlan plan = MakePlan(400, 401, 40, kCutLane);
  StartDrive(plan, WaitEnd(plan, true, kPrbsTestClocks, kSbTimeout), kPrbsTestClocks);
  Set(g_top->sw_retrain, 1, 1, 1);
  Set(g_top->clear_failed, 1, 1, 1);
  const bool settled = RunUntil(Settled, kBringUpLimit);
  Run(3000);
  CHECK(settled, "link not settled after CMD retrain: end 1 rx %s, end 0 tx %s", StateName(g_out[1].rx_state),
        StateName(g_out[0].tx_state));
  CheckTestWindow("out of LINK_DOWN");
  CheckMaps("out of LINK_DOWN");
  CHECK(g_out[1].down_cause == 0 && !g_out[1].link_down, "end 1 cause %d", g_out[1].down_cause);
  CHECK(g_out[1].rx_map.epoch == ((epoch + 1) & 0xF), "end 1 receive epoch %d after %d", g_out[1].rx_map.epoch,
        epoch);
  EndTest();
}

// CRC retrains of end 1's receive direction keep the plain wait whatever the lanes do
void TestLockWaitRetrain(uint64_t seed) {
  StartTest("lock_wait_retrain", seed);
  Release(0);
  Release(1);
  BringUp();
  CheckMaps("bring-up");
  struct RetrainCase {
    const char* label;
    int lead;
    int rest;
    int spread;
    bool cut;
  };
  const RetrainCase cases[] = {
      {"locked at entry, lane cut", kAtEntry, kAtEntry, 0, true},
      {"t=300, lane cut", 300, 301, 40, true},
      {"all locked by t=240", 200, 201, 40, false},
      {"all locked at entry", kAtEntry, kAtEntry, 0, false},
  };
  for (const RetrainCase& c : cases) {
    const int epoch = g_out[1].rx_map.epoch;
    ProbeLanes(c.cut);
    const LockPlan plan = MakePlan(c.lead, c.rest, c.spread, c.cut ? kCutLane : 0);
    StartDrive(plan, WaitEnd(plan, false, kPrbsTestClocks, kSbTimeout), kPrbsTestClocks);
    g_inject[1].retrain = true;
    g_inject[1].cause = kCauseCrc;
    Run(5);
    const bool settled = RunUntil(Settled, kBringUpLimit);
    Run(3000);
    CHECK(settled, "%s: link not settled", c.label);
    CheckTestWindow(c.label);
    CheckMaps(c.label);
    CHECK(g_out[1].rx_map.epoch == ((epoch + 1) & 0xF), "%s: end 1 receive epoch %d after %d", c.label,
          g_out[1].rx_map.epoch, epoch);
  }
  EndTest();
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+test=", 6)) only = argv[i] + 6;
    if (!std::strcmp(argv[i], "+trace")) g_trace = true;
  }
  struct Entry {
    const char* name;
    std::function<void(uint64_t)> run;
  };
  std::vector<Entry> tests = {
      {"bringup", TestBringUp},
      {"bringup_skewed", TestBringUpSkewed},
      {"spare", TestSpare},
      {"degrade_cut", [](uint64_t s) { TestDegrade(s, kNumLanes >= 32 ? 3 : 1, kWidth32); }},
      {"degrade_max_width", [](uint64_t s) { TestDegrade(s, 0, kWidth8); }},
      {"lane_disable", TestLaneDisable},
      {"max_width_live", TestMaxWidthLive},
      {"lane_disable_live", TestLaneDisableLive},
      {"too_few_lanes", TestTooFewLanes},
      {"param_mismatch", TestParamMismatch},
      {"sideband_fail", TestSidebandFail},
      {"down_retrain", TestDownRetrain},
      {"far_reset_a", [](uint64_t s) { TestFarReset(s, 0); }},
      {"far_reset_b", [](uint64_t s) { TestFarReset(s, 1); }},
      {"reset_both", TestResetBoth},
      {"reset_random", TestResetRandom},
      {"retrain_crc", TestRetrainCrc},
      {"retrain_replay", TestRetrainReplay},
      {"retrain_both_ends", TestRetrainBothEnds},
      {"retrain_same_direction", TestRetrainSameDirection},
      {"sw_retrain", TestSwRetrain},
      {"sw_retrain_rx_align", TestSwRetrainRxAlign},
      {"sw_retrain_tx_align", TestSwRetrainTxAlign},
      {"sw_retrain_tx_train", TestSwRetrainTxTrain},
      {"sw_retrain_far_align", TestSwRetrainFarAlign},
      {"sw_retrain_cross_lost", TestSwRetrainCrossLost},
      {"lane_fail", TestLaneFail},
      {"prbs_count_active", TestPrbsCountActive},
      {"down_each", TestDownEach},
      {"down_both", TestDownBoth},
      {"overflow_fail", TestOverflowFail},
      {"crc_marker_req", TestCrcMarkerReq},
      {"cut_active", TestCutActive},
      {"misaligned", TestMisaligned},
      {"stale_status", TestStaleStatus},
      {"far_reset_map", [](uint64_t s) { TestFarResetOutstanding(s, kMapInFlight); }},
      {"far_reset_retrain", [](uint64_t s) { TestFarResetOutstanding(s, kRetrainInFlight); }},
      {"far_reset_map_queued", [](uint64_t s) { TestFarResetOutstanding(s, kMapQueued); }},
      {"hello_twice", TestHelloTwice},
      {"reset_maps", TestResetMaps},
      {"lock_wait_first_lock", TestLockWaitFirstLock},
      {"lock_wait_early_lock", TestLockWaitEarlyLock},
      {"lock_wait_no_lock", TestLockWaitNoLock},
      {"lock_wait_retry", TestLockWaitRetry},
      {"lock_wait_link_down", TestLockWaitLinkDown},
      {"lock_wait_retrain", TestLockWaitRetrain},
  };
  int run = 0;
  for (const Entry& test : tests) {
    if (!only.empty() && only != test.name) continue;
    test.run(seed * 7919 + static_cast<uint64_t>(run));
    ++run;
  }
  if (g_top) agd_coverage_save(g_top->contextp());
  delete g_top;
  if (run == 0) {
    std::printf("no test named %s\n", only.c_str());
    return 1;
  }
  if (g_failures) {
    std::printf("TEST FAILED: %d failures\n", g_failures);
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
