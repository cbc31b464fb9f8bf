#include <algorithm>
#include <array>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_regs.h"

using namespace agd;

namespace {

constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;
constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kRepairTarget = 5000;
constexpr uint64_t kRepairGiveUp = 40000;
constexpr uint64_t kSettleTimeout = 100000;
constexpr uint64_t kQuietCycles = 3000;
constexpr uint64_t kHangCycles = 30000;
constexpr double kBer = 1e-7;
constexpr uint64_t kAllLanes = (1ull << kPhysLanes) - 1;
constexpr uint64_t kInFlightSteps = 200;  // channel delay and skew, with room

// Bad lanes per direction at one time. The small build has one spare, and a second bad lane would
// leave fewer than 8 usable lanes and take the direction down.
constexpr int kMaxBadLanes = kSmall ? 1 : 4;

// Five expiries of the replay timer, each after a replay of up to 128 flits, plus the retrain request
constexpr uint64_t kEscalationBound = 5 * (1024 + 128 * 8) + 2000;

// Sideband message types
constexpr int kSbRetrain = 3;
constexpr int kSbMap = 4;
constexpr int kSbCfgPropose = 5;
constexpr int kSbCfgAccept = 6;
constexpr int kSbAck = 10;

constexpr int kLogRetrain = 4;
constexpr int kCauseCrc = 0;
constexpr int kCauseReplay = 1;

int width_code(int width) { return width == 32 ? 2 : width == 16 ? 1 : 0; }

int fit_width(int lanes) { return lanes >= 32 ? 32 : lanes >= 16 ? 16 : lanes >= 8 ? 8 : 0; }

int popcount(uint64_t mask) { return static_cast<int>(std::bitset<64>(mask).count()); }

bool flits_both_ways(Bench& bench) { return bench.monitor(0).carrying_flits() && bench.monitor(1).carrying_flits(); }

enum Kind {
  kCut,
  kTxDisable,
  kWidth,
  kRetrain,
  kStreak,
  kEscalate,
  kStacks,
  kReset,
  kBerRise,
  kSideband,
  kPoison,
  kKinds
};
const char* const kKindNames[kKinds] = {"cut",    "tx_disable", "width", "retrain",  "crc_streak", "escalation",
                                        "stacks", "reset",      "ber",   "sideband", "poison"};

// How an event follows the one before it in a round
enum Trigger { kSameCycle, kSoon, kInRepair, kInDrain, kInReplay, kTriggers };
const char* const kTriggerNames[kTriggers] = {"same cycle", "soon after", "during a repair", "during a drain",
                                              "during a replay"};

// One register write of an event, with the bench's own view of its effect
struct Write {
  int end = 0;
  uint32_t address = 0;
  uint32_t data = 0;
  std::function<void()> done;
};

// An event as planned: effects at the PHY and bench at once, then register writes in waves, one
// access per end at a time
struct Plan {
  Kind kind = kKinds;
  int reset_end = -1;
  std::function<void()> now;
  std::vector<std::vector<Write>> waves;
};

struct Repair {
  int direction = 0;
  int lane = 0;
  uint64_t cut = 0;
  uint64_t start = 0;  // the cut, or the last event that started the direction's training again
  uint64_t resumed = 0;
  std::string events;  // other events of the round while it ran
};

// What the pins and the sideband wires showed, for tracing a repair
struct Sighting {
  uint64_t time = 0;
  int direction = 0;
  std::string text;
};

// Channel entry steps of one lane that carried a corrupted word
struct Dirty {
  int lane = 0;
  uint64_t first = 0;
  uint64_t last = 0;
};

struct FlitRows {
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t mask = 0;
};

struct PoisonCheck {
  int end = 0;
  uint64_t steps = 0;     // epoch steps of the direction at the command
  uint64_t poisoned = 0;  // poisoned copies at the pins before the command
};

struct RetrainLogCheck {
  int direction = 0;
  int cause = 0;
  uint64_t time = 0;
  uint64_t steps = 0;
};

class Storm {
 public:
  Storm(Bench& bench, ApbPair& apb, StackTracker& tracker, bool resets);

  void round();
  bool opening_done() const { return opening_.empty(); }
  void checkpoint(bool last);
  void restore();
  void summary() const;

  std::array<int, kKinds> count{};
  std::array<int, kTriggers> triggers{};
  uint64_t worst_repair = 0;
  uint64_t worst_restarted_from_cut = 0;
  int repairs = 0;
  int restarted_repairs = 0;
  int missed_repairs = 0;
  int rounds = 0;

 private:
  std::mt19937_64& rng() { return bench_.rng(); }
  int pick(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng()); }
  uint32_t word() { return static_cast<uint32_t>(rng()()); }

  // Lane bookkeeping per direction, indexed by the transmitting end
  uint64_t faulted(int direction) const;
  uint64_t bad(int direction) const { return faulted(direction) | disable_[0] | disable_[1] | planned_[direction]; }
  int bad_count(int direction) const { return popcount(bad(direction)); }
  int random_map_lane(int direction, uint64_t avoid);

  // PLANS
  Kind draw_kind(const std::vector<Kind>& taken);
  bool plan(Kind kind, Plan& plan);
  bool plan_cut(Plan& plan);
  bool plan_tx_disable(Plan& plan);
  void plan_width(Plan& plan);
  void plan_retrain(Plan& plan);
  bool plan_streak(Plan& plan);
  bool plan_escalate(Plan& plan);
  bool plan_stacks(Plan& plan);
  bool plan_reset(Plan& plan);
  void plan_ber(Plan& plan);
  void plan_sideband(Plan& plan);
  bool plan_poison(Plan& plan);
  void execute(std::vector<Plan>& group);
  void wait_trigger(Trigger trigger);
  void mark(const std::string& what, uint64_t restarted);
  void mark(const std::string& what, const std::function<bool(const Repair&)>& restarts);
  bool may_align(const Repair& repair, int end) const;

  // TRACE
  void sight(int direction, const std::string& text);
  void sideband_frames();
  void trace(const Repair& repair) const;

  // PHY
  void set_fault(int direction, int lane, LaneFault fault);
  void start_flips(int direction, const std::vector<int>& lanes, int rows);
  void cycle();
  void escalation_flit(const FlitSeen& seen);
  void repair_flit(const FlitSeen& seen);
  uint64_t dirty_flits(int direction) const;

  // CHECKPOINT
  bool settle();
  void check_status();
  void check_maps();
  void check_stacks();
  void check_counters(bool last);
  void check_logs();
  void heal(bool all);
  void baseline();

  Bench& bench_;
  ApbPair& apb_;
  StackTracker& tracker_;
  bool resets_;

  // Registers as the test wrote them, by end
  std::array<int, kEnds> max_width_{kNumLanes, kNumLanes};  // effective, capped at the lane count
  std::array<int, kEnds> width_written_{kNumLanes, kNumLanes};
  std::array<uint64_t, kEnds> disable_{};
  uint32_t enable_ = kStacksAll;
  std::array<uint64_t, kEnds> planned_{};  // lanes a planned cut or disable takes, by direction

  // Lanes that were bad and are clean again: in a map only after their direction retrains
  std::array<uint64_t, kEnds> maybe_{};
  std::array<uint64_t, kEnds> maybe_steps_{};

  // Every kind opens one round, in random order, before the first events are drawn at random
  std::vector<Kind> opening_;

  // Round state
  bool reset_round_ = false;
  bool sideband_round_ = false;
  uint64_t reset_time_ = 0;
  uint64_t sideband_time_ = 0;
  bool disable_commit_ = false;
  std::vector<Kind> round_kinds_;
  std::vector<Repair> repairs_;
  std::array<int, kEnds> reset_left_{};
  std::array<int, kEnds> ber_left_{};
  std::array<int, kEnds> flip_left_{};
  std::array<std::vector<int>, kEnds> flip_lanes_;
  std::vector<PoisonCheck> poisons_;
  std::vector<RetrainLogCheck> log_checks_;
  std::array<uint64_t, kEnds> streak_steps_{};
  std::array<bool, kEnds> streak_armed_{};

  // Replay escalation: every copy of one seq has a map lane replaced by garbage on its way
  bool escalating_ = false;
  int escalation_direction_ = 0;
  int escalation_lane_ = 0;
  int escalation_seq_ = -1;
  uint64_t escalation_start_ = 0;
  uint64_t escalation_steps_ = 0;
  bool escalation_fault_ = false;
  std::vector<std::pair<uint64_t, uint64_t>> escalation_windows_;  // exit steps

  // Window since the last checkpoint read the counters
  std::array<std::vector<Dirty>, kEnds> dirty_;
  std::array<std::vector<FlitRows>, kEnds> flits_;
  std::array<uint64_t, kEnds> poisoned_{};
  std::array<uint64_t, kEnds> repeats_{};
  std::array<uint64_t, kEnds> base_steps_{};
  std::array<uint64_t, kEnds> base_naks_{};
  std::array<uint64_t, kEnds> base_replayed_{};
  std::array<uint64_t, kEnds> touched_{};  // lanes faulted, flipped or disabled in the window
  std::array<std::array<uint64_t, kPhysLanes>, kEnds> base_hits_{};
  std::array<uint64_t, kEnds> open_fault_{};  // lanes whose fault interval is still open
  std::array<std::array<size_t, kPhysLanes>, kEnds> fault_interval_{};
  std::array<uint64_t, kEnds> base_unmapped_{};

  std::array<std::array<uint64_t, 8>, kEnds> totals_{};
  uint64_t healthy_lane_errors_ = 0;  // LANE_ERR counts on unharmed lanes across retrains

  // Pins and sideband frames since the last checkpoint
  std::vector<Sighting> sightings_;
  std::array<size_t, kEnds> frames_seen_{};
  std::array<uint64_t, kEnds> drops_seen_{};
  std::array<uint64_t, kEnds> flips_seen_{};
  std::array<int, kEnds> ready_seen_{};
  std::array<uint64_t, kEnds> new_map_time_{};  // last markers of a new map at the transmit pins

  // Watchdog
  uint64_t delivered_seen_ = 0;
  uint64_t delivered_time_ = 0;
  bool hung_ = false;
};

Storm::Storm(Bench& bench, ApbPair& apb, StackTracker& tracker, bool resets)
    : bench_(bench), apb_(apb), tracker_(tracker), resets_(resets) {
  bench.on_cycle.push_back([this] { cycle(); });
  for (int end = 0; end < kEnds; end++) {
    bench.channel(end).record_injections = true;
    bench.monitor(end).on_flit.push_back([this, end](const FlitSeen& seen) {
      uint64_t last = bench_.channel(end).steps();
      flits_[end].push_back({last + 1 - static_cast<uint64_t>(seen.rows), last, seen.map.mask});
      poisoned_[end] += seen.poisoned;
      repeats_[end] += seen.repeat;
      escalation_flit(seen);
    });
    bench.monitor(end).on_unmapped.push_back([this, end](uint64_t) { sight(end, "PRBS at the transmit pins"); });
    bench.monitor(end).on_marker.push_back([this, end](const MarkerRow& row) {
      if (row.new_map) {
        new_map_time_[end] = bench_.time();
        sight(end, "markers of map epoch " + std::to_string(row.map.epoch) + ", x" + std::to_string(row.map.width));
      }
      int ready = row.rx_ready ? row.rx_epoch : -1;
      if (row.consistent && ready != ready_seen_[end]) {
        ready_seen_[end] = ready;
        sight(1 - end, ready < 0 ? std::string("receiver not ready")
                                 : "receiver ready on epoch " + std::to_string(ready));
      }
    });
  }
  // The victim of an escalation is a new flit, because the far receiver may already hold a resent one
  bench.checker().sequenced_listeners.push_back([this](const FlitSeen& seen, bool first) {
    repair_flit(seen);
    if (escalating_ && escalation_seq_ < 0 && first && seen.end == escalation_direction_) {
      escalation_seq_ = seen.trailer.seq;
    }
  });
  for (int kind = 0; kind < kKinds; kind++) {
    if (kind != kReset || resets_) opening_.push_back(static_cast<Kind>(kind));
  }
  std::shuffle(opening_.begin(), opening_.end(), bench.rng());
}

uint64_t Storm::faulted(int direction) const {
  uint64_t mask = 0;
  for (int p = 0; p < kPhysLanes; p++) {
    if (bench_.channel(direction).lane(p).fault() != LaneFault::kNone) mask |= 1ull << p;
  }
  if (escalating_ && escalation_direction_ == direction && escalation_fault_) mask &= ~(1ull << escalation_lane_);
  return mask;
}

int Storm::random_map_lane(int direction, uint64_t avoid) {
  const LaneMap& map = bench_.monitor(direction).map();
  std::vector<int> lanes;
  for (int l = 0; l < map.width; l++) {
    int p = map.phys[l];
    if (!((avoid >> p) & 1u)) lanes.push_back(p);
  }
  if (lanes.empty()) return -1;
  return lanes[pick(0, static_cast<int>(lanes.size()) - 1)];
}

// PHY
void Storm::set_fault(int direction, int lane, LaneFault fault) {
  PhyChannel& channel = bench_.channel(direction);
  uint64_t now = channel.steps();
  uint64_t delay = static_cast<uint64_t>(channel.lane(lane).delay());
  uint64_t bit = 1ull << lane;
  if (fault != LaneFault::kNone && !(open_fault_[direction] & bit)) {
    fault_interval_[direction][lane] = dirty_[direction].size();
    dirty_[direction].push_back({lane, now > delay + 2 ? now - delay - 2 : 0, ~0ull});
    open_fault_[direction] |= bit;
  }
  if (fault == LaneFault::kNone && (open_fault_[direction] & bit)) {
    dirty_[direction][fault_interval_[direction][lane]].last = now;
    open_fault_[direction] &= ~bit;
  }
  touched_[direction] |= bit;
  channel.lane(lane).set_fault(fault, word());
}

void Storm::start_flips(int direction, const std::vector<int>& lanes, int rows) {
  flip_lanes_[direction] = lanes;
  flip_left_[direction] = rows;
  uint64_t first = bench_.channel(direction).steps();
  for (int lane : lanes) {
    dirty_[direction].push_back({lane, first, first + static_cast<uint64_t>(rows)});
    touched_[direction] |= 1ull << lane;
  }
}

// Runs after every clock edge, so anything set here reaches the next channel step
void Storm::cycle() {
  sideband_frames();
  for (int end = 0; end < kEnds; end++) {
    if (reset_left_[end] > 0 && --reset_left_[end] == 0) bench_.set_reset(end, false);
    if (ber_left_[end] > 0 && --ber_left_[end] == 0) bench_.channel(end).set_ber(kBer);
    if (flip_left_[end] > 0) {
      flip_left_[end]--;
      for (int lane : flip_lanes_[end]) bench_.channel(end).flip[lane] ^= word() | 1u;
    }
  }

  if (escalating_) {
    int direction = escalation_direction_;
    PhyChannel& channel = bench_.channel(direction);
    uint64_t next = channel.steps();
    bool inside = false;
    for (const auto& window : escalation_windows_) inside = inside || (next >= window.first && next <= window.second);
    PhyLane& lane = channel.lane(escalation_lane_);
    if (inside && !escalation_fault_ && lane.fault() == LaneFault::kNone) {
      lane.set_fault(LaneFault::kCutGarbage);
      escalation_fault_ = true;
    } else if (!inside && escalation_fault_) {
      lane.set_fault(LaneFault::kNone);
      escalation_fault_ = false;
    }
    bool retrained = bench_.monitor(direction).epoch_steps != escalation_steps_;
    bool late = bench_.time() - escalation_start_ > kEscalationBound;
    if ((retrained || late) && !escalation_fault_) {
      if (late && !retrained) {
        bench_.report().error(bench_.time(), "escalation: seq %d of end %d failed every copy for %llu cycles, no "
                              "retrain", escalation_seq_, direction,
                              static_cast<unsigned long long>(kEscalationBound));
      }
      escalating_ = false;
      escalation_windows_.clear();
    }
  }

  // Watchdog: something is delivered somewhere while anything is owed
  AxiTraffic& axi = bench_.axi();
  uint64_t total = bench_.model().delivered_total(0) + bench_.model().delivered_total(1) + axi.delivered_slots[0] +
                   axi.delivered_slots[1];
  bool owed = bench_.model().pending_total() != 0;
  for (int end = 0; end < kEnds; end++) {
    owed = owed || axi.driver(end).outstanding(kWrite) + axi.driver(end).outstanding(kRead) != 0;
  }
  if (total != delivered_seen_ || !owed) {
    delivered_seen_ = total;
    delivered_time_ = bench_.time();
  } else if (!hung_ && bench_.time() - delivered_time_ > kHangCycles) {
    hung_ = true;
    bench_.report().error(bench_.time(), "watchdog: nothing delivered for %llu cycles, %llu messages owed",
                          static_cast<unsigned long long>(kHangCycles),
                          static_cast<unsigned long long>(bench_.model().pending_total()));
  }
}

// The first new flit of the direction after arming is the victim. Each copy of it loses one map
// lane to garbage on its way, from the channel step its first row leaves the lane.
void Storm::escalation_flit(const FlitSeen& seen) {
  if (!escalating_ || seen.end != escalation_direction_) return;
  if (!seen.trailer.sequenced() || (!seen.crc_ok && !seen.repeat && !seen.poisoned)) return;
  if (seen.trailer.seq != escalation_seq_ || !seen.map.contains(escalation_lane_)) return;
  PhyChannel& channel = bench_.channel(seen.end);
  uint64_t last = channel.steps();
  uint64_t first = last + 1 - static_cast<uint64_t>(seen.rows);
  uint64_t delay = static_cast<uint64_t>(channel.lane(escalation_lane_).delay());
  escalation_windows_.emplace_back(first + delay, last + delay);
  dirty_[seen.end].push_back({escalation_lane_, first, last});
  touched_[seen.end] |= 1ull << escalation_lane_;
}

void Storm::repair_flit(const FlitSeen& seen) {
  for (Repair& repair : repairs_) {
    if (repair.resumed || seen.end != repair.direction || seen.map.contains(repair.lane)) continue;
    if (seen.time < repair.cut) continue;
    repair.resumed = seen.time + static_cast<uint64_t>(bench_.options().delay[repair.direction]);
  }
}

uint64_t Storm::dirty_flits(int direction) const {
  std::vector<Dirty> all = dirty_[direction];
  for (const auto& injection : bench_.channel(direction).injections) {
    all.push_back({injection.lane, injection.entered, injection.entered});
  }
  uint64_t hit = 0;
  for (const FlitRows& flit : flits_[direction]) {
    bool any = false;
    for (const Dirty& dirty : all) {
      if (!((flit.mask >> dirty.lane) & 1u)) continue;
      if (dirty.first <= flit.last && dirty.last >= flit.first) {
        any = true;
        break;
      }
    }
    hit += any;
  }
  return hit;
}

// PLANS
Kind Storm::draw_kind(const std::vector<Kind>& taken) {
  static const int kWeights[kKinds] = {4, 2, 2, 2, 2, 1, 3, 2, 2, 2, 2};
  std::array<int, kKinds> weights{};
  for (int kind = 0; kind < kKinds; kind++) weights[kind] = kWeights[kind];
  if (!resets_) weights[kReset] = 0;
  for (Kind kind : taken) {
    if (kind == kStacks || kind == kReset || kind == kEscalate || kind == kPoison) weights[kind] = 0;

    // Whether a commit after a reset is dropped by the far end's link reset depends on when its
    // HELLO arrives, so none follows a reset
    if (kind == kReset) weights[kStacks] = 0;
  }
  std::discrete_distribution<int> draw(weights.begin(), weights.end());
  return static_cast<Kind>(draw(rng()));
}

bool Storm::plan(Kind kind, Plan& plan) {
  plan.kind = kind;
  switch (kind) {
    case kCut:
      return plan_cut(plan);
    case kTxDisable:
      return plan_tx_disable(plan);
    case kWidth:
      plan_width(plan);
      return true;
    case kRetrain:
      plan_retrain(plan);
      return true;
    case kStreak:
      return plan_streak(plan);
    case kEscalate:
      return plan_escalate(plan);
    case kStacks:
      return plan_stacks(plan);
    case kReset:
      return plan_reset(plan);
    case kBerRise:
      plan_ber(plan);
      return true;
    case kSideband:
      plan_sideband(plan);
      return true;
    case kPoison:
      return plan_poison(plan);
    default:
      return false;
  }
}

// A map lane of one direction cut (valid low), fed garbage or stuck
bool Storm::plan_cut(Plan& plan) {
  int direction = pick(0, 1);
  if (bad_count(direction) >= kMaxBadLanes) direction = 1 - direction;
  if (bad_count(direction) >= kMaxBadLanes) return false;
  uint64_t avoid = bad(direction) | maybe_[direction];
  if (escalating_ && escalation_direction_ == direction) avoid |= 1ull << escalation_lane_;
  int lane = random_map_lane(direction, avoid);
  if (lane < 0) return false;
  const LaneFault faults[] = {LaneFault::kCutLow, LaneFault::kCutGarbage, LaneFault::kStuck};
  LaneFault fault = faults[pick(0, 2)];
  planned_[direction] |= 1ull << lane;
  plan.now = [this, direction, lane, fault] {
    mark("cut of lane " + std::to_string(lane) + " of end " + std::to_string(direction), 1ull << direction);
    set_fault(direction, lane, fault);
    Repair repair;
    repair.direction = direction;
    repair.lane = lane;
    repair.cut = bench_.time();
    repair.start = repair.cut;
    if (reset_round_) repair.events = "after a reset in cycle " + std::to_string(reset_time_);
    if (sideband_round_) {
      repair.events += std::string(repair.events.empty() ? "" : ", ") + "after a sideband error in cycle " +
                       std::to_string(sideband_time_);
    }
    repairs_.push_back(repair);
    bench_.report().note(bench_.time(), "storm: lane %d of end %d cut (fault %d)", lane, direction,
                         static_cast<int>(fault));
  };
  return true;
}

// A lane of the transmit map disabled at its transmitter: a repair started at the transmitting end.
// The lane is in both maps of that end when both use it.
bool Storm::plan_tx_disable(Plan& plan) {
  int end = pick(0, 1);
  if (bad_count(0) >= kMaxBadLanes || bad_count(1) >= kMaxBadLanes) return false;
  int lane = random_map_lane(end, bad(0) | bad(1) | maybe_[0] | maybe_[1]);
  if (lane < 0) return false;
  uint64_t mask = disable_[end] | (1ull << lane);
  bool high = lane >= 32;
  Write write;
  write.end = end;
  write.address = high ? AGD_LANE_DISABLE_HI : AGD_LANE_DISABLE_LO;
  write.data = static_cast<uint32_t>(high ? mask >> 32 : mask);
  planned_[0] |= 1ull << lane;
  planned_[1] |= 1ull << lane;
  write.done = [this, end, mask, lane] {
    disable_[end] = mask;
    touched_[0] |= 1ull << lane;
    touched_[1] |= 1ull << lane;
    uint64_t restarted = 0;
    for (int direction = 0; direction < kEnds; direction++) {
      if (bench_.monitor(direction).map().contains(lane)) restarted |= 1ull << direction;
    }
    mark("LANE_DISABLE of lane " + std::to_string(lane) + " at end " + std::to_string(end), restarted);
  };
  plan.waves.push_back({write});
  plan.now = [this, end, lane] { bench_.report().note(bench_.time(), "storm: end %d disables lane %d", end, lane); };
  return true;
}

// CTRL.max_width at one end or at both in one cycle. At x8 the small build caps every value at its
// lane count, so no map may change there.
void Storm::plan_width(Plan& plan) {
  static const int kWidths[] = {32, 16, 8};
  int first = pick(0, 1);
  bool both = pick(0, 2) == 0;
  std::vector<Write> wave;
  for (int end : {first, 1 - first}) {
    if (end != first && !both) continue;
    std::vector<int> widths;
    for (int width : kWidths) {
      if (kSmall || width != width_written_[end]) widths.push_back(width);
    }
    int width = widths[pick(0, static_cast<int>(widths.size()) - 1)];
    Write write;
    write.end = end;
    write.address = AGD_CTRL;
    write.data = AGD_FIELD_SET(width_code(width), AGD_CTRL_MAX_WIDTH);
    write.done = [this, end, width] {
      bool changed = std::min(width, kNumLanes) != max_width_[end];
      width_written_[end] = width;
      max_width_[end] = std::min(width, kNumLanes);
      mark("max_width x" + std::to_string(width) + " at end " + std::to_string(end) + (changed ? "" : ", no change"),
           changed ? 1ull << (1 - end) : 0);
    };
    wave.push_back(write);
  }
  plan.waves.push_back(wave);
}

// CMD.retrain at one end or at both in one cycle
void Storm::plan_retrain(Plan& plan) {
  int first = pick(0, 1);
  bool both = pick(0, 2) == 0;
  std::vector<Write> wave;
  for (int end : {first, 1 - first}) {
    if (end != first && !both) continue;
    wave.push_back({end, AGD_CMD, AGD_CMD_RETRAIN, [this, end] {
                      mark("CMD.retrain at end " + std::to_string(end),
                           [this, end](const Repair& repair) { return may_align(repair, end); });
                    }});
  }
  plan.waves.push_back(wave);
}

// One map lane flipped on every row for more than eight flits: eight CRC failures in a row at the
// far receiver, which must retrain
bool Storm::plan_streak(Plan& plan) {
  int direction = pick(0, 1);
  if (!flits_both_ways(bench_)) return false;
  int lane = random_map_lane(direction, bad(direction));
  if (lane < 0) return false;
  int rows = 10 * (kFlitWords / bench_.monitor(direction).map().width) + pick(0, 8);
  plan.now = [this, direction, lane, rows] {
    mark("CRC streak on lane " + std::to_string(lane) + " of end " + std::to_string(direction), 0);
    start_flips(direction, {lane}, rows);
    if (!flits_both_ways(bench_)) return;
    streak_armed_[direction] = true;
    streak_steps_[direction] = bench_.monitor(direction).epoch_steps;
    log_checks_.push_back({direction, kCauseCrc, bench_.time(), bench_.monitor(direction).epoch_steps});
    bench_.report().note(bench_.time(), "storm: %d rows flipped on lane %d of end %d", rows, lane, direction);
  };
  return true;
}

bool Storm::plan_escalate(Plan& plan) {
  if (escalating_ || !flits_both_ways(bench_)) return false;
  int direction = pick(0, 1);
  int lane = random_map_lane(direction, bad(direction));
  if (lane < 0) return false;
  plan.now = [this, direction, lane] {
    mark("escalation on lane " + std::to_string(lane) + " of end " + std::to_string(direction), 0);
    escalating_ = true;
    escalation_direction_ = direction;
    escalation_lane_ = lane;
    escalation_seq_ = -1;
    escalation_start_ = bench_.time();
    escalation_steps_ = bench_.monitor(direction).epoch_steps;
    escalation_fault_ = false;
    escalation_windows_.clear();
    log_checks_.push_back({direction, kCauseReplay, bench_.time(), escalation_steps_});
    bench_.report().note(bench_.time(), "storm: every copy of the next seq of end %d hit on lane %d", direction, lane);
  };
  return true;
}

// SHADOW_CTRL and COMMIT at one end, or at both in the same cycles. Die 0 wins the contest and die
// 1's commit follows once its end is idle, so the stacks end as die 1 committed them.
bool Storm::plan_stacks(Plan& plan) {
  bool both = pick(0, 2) == 0;
  int first = pick(0, 1);
  std::array<uint32_t, kEnds> value{};
  std::vector<int> ends;
  for (int end = 0; end < kEnds; end++) {
    if (both || end == first) ends.push_back(end);
  }
  for (int end : ends) {
    value[end] = enable_;
    while (value[end] == enable_) value[end] = static_cast<uint32_t>(pick(1, 7));
  }
  std::vector<Write> shadow;
  std::vector<Write> commit;
  for (int end : ends) {
    shadow.push_back({end, AGD_SHADOW_CTRL, value[end], nullptr});
    commit.push_back({end, AGD_COMMIT, 1, nullptr});
  }
  plan.waves.push_back(shadow);
  plan.waves.push_back(commit);
  for (int end : ends) disable_commit_ = disable_commit_ || (enable_ & ~value[end]) != 0;
  plan.now = [this, ends, value] {
    bool axi_off = false;
    for (int end : ends) {
      tracker_.expect_commit(value[end]);
      axi_off = axi_off || !(value[end] & kStackAxi);
    }
    if (axi_off) bench_.axi().traffic(false);
    enable_ = value[ends.back()];
    bench_.report().note(bench_.time(), "storm: commit of stacks %x at end %d%s", enable_, ends.front(),
                         ends.size() > 1 ? " and both ends" : "");
  };
  return true;
}

// A reset of one adapter alone. The far end performs a link reset on its HELLO: epochs, enables
// and the reset end's registers start again.
bool Storm::plan_reset(Plan& plan) {
  int end = pick(0, 1);
  int cycles = pick(20, 60);
  plan.reset_end = end;
  plan.now = [this, end, cycles] {
    tracker_.link_reset();
    bench_.set_reset(end, true);
    reset_left_[end] = cycles;
    reset_round_ = true;
    enable_ = kStacksAll;
    max_width_[end] = kNumLanes;
    width_written_[end] = kNumLanes;
    uint64_t enabled = disable_[end];
    disable_[end] = 0;
    for (int direction = 0; direction < kEnds; direction++) maybe_[direction] |= enabled & ~bad(direction);
    reset_time_ = bench_.time();

    // The link reset drops the escalation's victim with every unacknowledged flit, so no replay of
    // it is due
    if (escalating_) {
      if (escalation_fault_) {
        bench_.channel(escalation_direction_).lane(escalation_lane_).set_fault(LaneFault::kNone);
      }
      escalating_ = false;
      escalation_fault_ = false;
      escalation_windows_.clear();
    }
    mark("reset of end " + std::to_string(end), 3);
    bench_.report().note(bench_.time(), "storm: end %d reset for %d cycles", end, cycles);
  };
  return true;
}

void Storm::plan_ber(Plan& plan) {
  int direction = pick(0, 2);
  double rate = pick(0, 1) ? 1e-6 : 1e-5;
  int cycles = pick(2000, 6000);
  plan.now = [this, direction, rate, cycles] {
    for (int end = 0; end < kEnds; end++) {
      if (direction != 2 && direction != end) continue;
      bench_.channel(end).set_ber(rate);
      ber_left_[end] = cycles;
    }
  };
}

// One bit flipped on a sideband wire, or the next frame of one type dropped on its CRC
void Storm::plan_sideband(Plan& plan) {
  static const int kTypes[] = {kSbRetrain, kSbMap, kSbCfgPropose, kSbCfgAccept, kSbAck};
  int wire = pick(0, 1);
  int type = pick(0, 1) ? kTypes[pick(0, 4)] : -1;
  plan.now = [this, wire, type] {
    sideband_round_ = true;
    sideband_time_ = bench_.time();
    if (type < 0) {
      bench_.sideband(wire).flip_next();
    } else {
      bench_.sideband(wire).drop_type = type;
    }
    mark(type < 0 ? "bit flip on the sideband of end " + std::to_string(wire)
                  : "drop of the next type " + std::to_string(type) + " frame of end " + std::to_string(wire),
         0);
  };
}

bool Storm::plan_poison(Plan& plan) {
  int end = pick(0, 1);
  if (bench_.monitor(end).bad_crc_allowed != 0) return false;
  plan.waves.push_back({{end, AGD_CMD, AGD_CMD_POISON, nullptr}});
  plan.now = [this, end] {
    bench_.monitor(end).bad_crc_allowed = 1;
    poisons_.push_back({end, bench_.monitor(end).epoch_steps, poisoned_[end]});
  };
  return true;
}

// Effects first, resets last, then the writes wave by wave. Writes at an end that is reset in the
// same group are dropped with their effect.
void Storm::execute(std::vector<Plan>& group) {
  std::array<bool, kEnds> reset{};
  for (Plan& plan : group) {
    if (plan.reset_end >= 0) reset[plan.reset_end] = true;
  }
  for (Plan& plan : group) {
    if (plan.kind == kStacks || plan.kind == kBerRise || plan.kind == kPoison) mark(kKindNames[plan.kind], 0);
  }
  for (Plan& plan : group) {
    if (plan.now && plan.reset_end < 0) plan.now();
  }
  for (Plan& plan : group) {
    if (plan.now && plan.reset_end >= 0) plan.now();
  }

  // A reset from an earlier event of the round ends before the writes start
  bench_.run_until([&] { return (reset[0] || !bench_.in_reset(0)) && (reset[1] || !bench_.in_reset(1)); }, 200);

  size_t waves = 0;
  for (const Plan& plan : group) waves = std::max(waves, plan.waves.size());
  for (size_t wave = 0; wave < waves; wave++) {
    std::array<std::vector<Write>, kEnds> queue;
    for (const Plan& plan : group) {
      if (wave >= plan.waves.size()) continue;
      for (const Write& write : plan.waves[wave]) {
        if (!reset[write.end]) queue[write.end].push_back(write);
      }
    }
    while (!queue[0].empty() || !queue[1].empty()) {
      std::array<bool, kEnds> started{};
      std::array<Write, kEnds> current;
      for (int end = 0; end < kEnds; end++) {
        if (queue[end].empty() || bench_.in_reset(end)) continue;
        current[end] = queue[end].front();
        queue[end].erase(queue[end].begin());
        apb_[end].start(current[end].address, true, current[end].data);
        started[end] = true;
      }
      if (!started[0] && !started[1]) break;
      bench_.run_until([&] { return !apb_[0].busy() && !apb_[1].busy(); }, ApbPort::kLocalLimit + 4);
      for (int end = 0; end < kEnds; end++) {
        if (!started[end]) continue;
        if (apb_[end].busy()) apb_[end].abandon();
        if (!apb_[end].result().ok()) {
          bench_.report().error(bench_.time(), "end %d APB write of 0x%08x to 0x%03x ended with %s", end,
                                current[end].data, current[end].address, apb_status_name(apb_[end].result().status));
        } else if (current[end].done) {
          current[end].done();
        }
      }
    }
  }
  planned_.fill(0);
}

// An event while repairs run. One that the specification says starts the training of a direction
// again (a reset, another lane lost, a new width limit, CMD.retrain in ALIGN) restarts the clock of
// that direction's repairs, and anything else leaves them held to the target from the cut. A width
// change or a lane disable restarts the clock also while the direction already trains, because the
// specification does not say whether training takes them in or starts again.
void Storm::mark(const std::string& what, uint64_t restarted) {
  mark(what, [restarted](const Repair& repair) { return ((restarted >> repair.direction) & 1u) != 0; });
}

void Storm::mark(const std::string& what, const std::function<bool(const Repair&)>& restarts) {
  for (Repair& repair : repairs_) {
    if (repair.resumed) continue;
    bool restart = restarts(repair);
    if (restart) repair.start = bench_.time();
    if (!repair.events.empty()) repair.events += ", ";
    repair.events += what + " in cycle " + std::to_string(bench_.time()) + (restart ? " (restarts)" : "");
  }
}

// Whether one end of a repaired direction can be in ALIGN, where CMD.retrain starts the training
// again. A transmitter is in ALIGN from the markers of the new map at its pins to the resumed
// traffic. A receiver can be there no earlier than the PRBS test after the far end acknowledged its
// RETRAIN (16 clocks of lock and 512 of counting), and it is taken to be there from then on, which
// is generous while it still waits for lock.
bool Storm::may_align(const Repair& repair, int end) const {
  constexpr uint64_t kTrainMin = 16 + 512;
  if (end == repair.direction) return new_map_time_[end] >= repair.cut;
  SidebandWire& request_wire = bench_.sideband(end);
  SidebandWire& ack_wire = bench_.sideband(repair.direction);
  uint64_t request_offset = bench_.time() - request_wire.steps();
  uint64_t ack_offset = bench_.time() - ack_wire.steps();
  std::vector<uint64_t> tags;
  for (size_t i = frames_seen_[end]; i < request_wire.frames.size(); i++) {
    uint64_t message = request_wire.frames[i].first;
    uint64_t time = request_wire.frames[i].second + request_offset;
    if (time >= repair.cut && static_cast<int>(message & 0xfu) == kSbRetrain) tags.push_back((message >> 4) & 0xfu);
  }
  for (size_t i = frames_seen_[repair.direction]; i < ack_wire.frames.size(); i++) {
    uint64_t message = ack_wire.frames[i].first;
    uint64_t time = ack_wire.frames[i].second + ack_offset;
    bool ack = time >= repair.cut && static_cast<int>(message & 0xfu) == kSbAck;
    if (ack && std::find(tags.begin(), tags.end(), (message >> 8) & 0xfu) != tags.end()) {
      return bench_.time() >= time + kTrainMin;
    }
  }
  return false;
}

void Storm::wait_trigger(Trigger trigger) {
  triggers[trigger]++;
  switch (trigger) {
    case kSoon:
      bench_.run(static_cast<uint64_t>(pick(1, 400)));
      break;
    case kInRepair:
      bench_.run_until([&] { return !flits_both_ways(bench_); }, 6000);
      bench_.run(static_cast<uint64_t>(pick(0, 2500)));
      break;
    case kInDrain:
      bench_.run_until([&] { return (bench_.quiesce_req(0) | bench_.quiesce_req(1)) != 0; }, 4000);
      bench_.run(static_cast<uint64_t>(pick(0, 200)));
      break;
    case kInReplay: {
      std::array<uint64_t, kEnds> replayed{};
      for (int end = 0; end < kEnds; end++) replayed[end] = bench_.checker().stats(end).replayed_flits;
      int direction = pick(0, 1);
      int lane = random_map_lane(direction, bad(direction));
      if (lane >= 0 && flits_both_ways(bench_) && flip_left_[direction] == 0) {
        start_flips(direction, {lane}, pick(1, 3));
      }
      bench_.run_until(
          [&] {
            return bench_.checker().stats(0).replayed_flits != replayed[0] ||
                   bench_.checker().stats(1).replayed_flits != replayed[1];
          },
          4000);
      break;
    }
    default:
      break;
  }
}

// TRACE
void Storm::sight(int direction, const std::string& text) { sightings_.push_back({bench_.time(), direction, text}); }

void Storm::sideband_frames() {
  for (int wire = 0; wire < kEnds; wire++) {
    SidebandWire& sideband = bench_.sideband(wire);
    if (sideband.frames_dropped != drops_seen_[wire]) {
      drops_seen_[wire] = sideband.frames_dropped;
      sight(wire, "sideband frame dropped on its CRC");
    }
    if (sideband.flips != flips_seen_[wire]) {
      flips_seen_[wire] = sideband.flips;
      sight(wire, "sideband bit flipped");
    }
  }
}

// The pins and both sideband wires from a little before the cut to the resumed traffic. Frames are
// stamped with the cycle their last message bit entered the wire.
void Storm::trace(const Repair& repair) const {
  static const char* const kTypes[16] = {"type 0", "HELLO", "PARAM", "RETRAIN", "MAP", "CFG propose", "CFG accept",
                                         "register read", "register write", "register response", "ACK", "type 11",
                                         "type 12", "type 13", "type 14", "type 15"};
  uint64_t from = repair.cut > 1200 ? repair.cut - 1200 : 0;
  uint64_t to = repair.resumed ? repair.resumed : bench_.time();
  std::vector<std::pair<uint64_t, std::string>> lines;
  for (const Sighting& sighting : sightings_) {
    if (sighting.time < from || sighting.time > to) continue;
    lines.emplace_back(sighting.time, "direction of end " + std::to_string(sighting.direction) + ": " + sighting.text);
  }
  for (int wire = 0; wire < kEnds; wire++) {
    SidebandWire& sideband = bench_.sideband(wire);
    uint64_t offset = bench_.time() - sideband.steps();
    for (size_t i = frames_seen_[wire]; i < sideband.frames.size(); i++) {
      uint64_t message = sideband.frames[i].first;
      uint64_t time = sideband.frames[i].second + offset;
      if (time < from || time > to) continue;
      int type = static_cast<int>(message & 0xfu);
      std::string text = "sideband of end " + std::to_string(wire) + ": " + kTypes[type] + " tag " +
                         std::to_string((message >> 4) & 0xfu);
      if (type == kSbAck) text += ", acknowledges tag " + std::to_string((message >> 8) & 0xfu);
      if (type == kSbRetrain) {
        text += ", far_rx " + std::to_string((message >> 16) & 1u) + " far_tx " + std::to_string((message >> 17) & 1u);
      }
      lines.emplace_back(time, text);
    }
  }
  std::stable_sort(lines.begin(), lines.end(),
                   [](const auto& left, const auto& right) { return left.first < right.first; });
  for (const auto& [time, text] : lines) {
    std::printf("[%8llu]   %s\n", static_cast<unsigned long long>(time), text.c_str());
  }
}

// ROUND
// One to three events close together: in the same cycle, within a few hundred cycles, or placed
// inside the repair, drain or replay that an earlier event started
void Storm::round() {
  rounds++;
  reset_round_ = false;
  sideband_round_ = false;
  disable_commit_ = false;
  round_kinds_.clear();
  log_checks_.clear();

  int events = pick(1, 3);
  std::vector<Plan> group;
  std::string trace;
  for (int i = 0; i < events; i++) {
    Kind kind = draw_kind(round_kinds_);
    bool opening = i == 0 && !opening_.empty();
    if (opening) {
      kind = opening_.front();
      opening_.erase(opening_.begin());
    }
    Trigger trigger = kSameCycle;
    if (i > 0) {
      std::vector<Trigger> options = {kSameCycle, kSoon, kInReplay};
      for (Kind earlier : round_kinds_) {
        if (earlier == kCut || earlier == kTxDisable) options.push_back(kInRepair);
        if (earlier == kStacks && disable_commit_) options.push_back(kInDrain);
      }
      trigger = options[pick(0, static_cast<int>(options.size()) - 1)];

      // A reset ends the session, so nothing follows it in the same cycle
      if (!round_kinds_.empty() && round_kinds_.back() == kReset && trigger == kSameCycle) trigger = kSoon;
      if (trigger == kSameCycle) triggers[kSameCycle]++;
      if (trigger != kSameCycle) {
        execute(group);
        group.clear();
        wait_trigger(trigger);
      }
    }
    Plan next;
    bool planned = plan(kind, next);
    if (!planned && opening) opening_.push_back(kind);
    for (int retry = 0; retry < 4 && !planned; retry++) {
      kind = draw_kind(round_kinds_);
      next = Plan();
      planned = plan(kind, next);
    }
    if (!planned) continue;
    count[kind]++;
    if (!trace.empty()) trace += std::string(", ") + kTriggerNames[trigger] + " ";
    round_kinds_.push_back(kind);
    trace += kKindNames[kind];
    group.push_back(std::move(next));
  }
  execute(group);
  std::printf("[%8llu] round %d: %s\n", static_cast<unsigned long long>(bench_.time()), rounds, trace.c_str());
}

// CHECKPOINT
// Every effect of the round has ended, the link carries flits both ways with no bit errors for a
// while, and no reconfiguration is pending
bool Storm::settle() {
  uint64_t start = bench_.time();
  bool done = bench_.run_until(
      [&] {
        bool busy = escalating_ || flip_left_[0] || flip_left_[1] || ber_left_[0] || ber_left_[1] ||
                    reset_left_[0] || reset_left_[1];
        for (const Repair& repair : repairs_) {
          busy = busy || (!repair.resumed && bench_.time() - repair.cut < kRepairGiveUp);
        }
        return !busy;
      },
      kSettleTimeout);
  bench_.channel(0).set_ber(0.0);
  bench_.channel(1).set_ber(0.0);
  for (int end = 0; end < kEnds; end++) bench_.sideband(end).drop_type = -1;
  if (done && reset_round_) done = bench_.wait_link_up(kBringUpCycles);

  uint64_t quiet_from = bench_.time();
  done = done && bench_.run_until(
                     [&] {
                       if (!flits_both_ways(bench_)) quiet_from = bench_.time();
                       if (bench_.time() - quiet_from < kQuietCycles || bench_.time() % 64 != 0) return false;
                       return !CfgStatus::decode(apb_[0].read_ok(AGD_CFG_STATUS)).pending &&
                              !CfgStatus::decode(apb_[1].read_ok(AGD_CFG_STATUS)).pending;
                     },
                     kSettleTimeout);
  if (!done) {
    bench_.report().error(bench_.time(), "storm round %d: link not settled %llu cycles after cycle %llu (flits %d %d)",
                          rounds, static_cast<unsigned long long>(bench_.time() - start),
                          static_cast<unsigned long long>(start), bench_.monitor(0).carrying_flits(),
                          bench_.monitor(1).carrying_flits());
  }
  return done;
}

void Storm::check_status() {
  for (int end = 0; end < kEnds; end++) {
    uint32_t status = apb_[end].read_ok(AGD_STATUS);
    const LaneMap& tx = bench_.monitor(end).map();
    const LaneMap& rx = bench_.monitor(1 - end).map();
    uint32_t expected = AGD_FIELD_SET(AGD_STATE_ACTIVE, AGD_STATUS_TX_STATE) |
                        AGD_FIELD_SET(AGD_STATE_ACTIVE, AGD_STATUS_RX_STATE) | AGD_STATUS_LINK_UP_MASK |
                        AGD_FIELD_SET(width_code(tx.width), AGD_STATUS_TX_WIDTH) |
                        AGD_FIELD_SET(width_code(rx.width), AGD_STATUS_RX_WIDTH) |
                        AGD_FIELD_SET(tx.epoch, AGD_STATUS_TX_EPOCH) | AGD_FIELD_SET(rx.epoch, AGD_STATUS_RX_EPOCH) |
                        AGD_FIELD_SET(tracker_.switches(end) % 4, AGD_STATUS_CFG_EPOCH);
    if (status != expected) {
      bench_.report().error(bench_.time(), "storm round %d: end %d STATUS 0x%08x, the pins give 0x%08x", rounds, end,
                            status, expected);
    }
    const std::pair<uint32_t, const LaneMap*> maps[] = {{AGD_TX_MAP_LO, &tx}, {AGD_RX_MAP_LO, &rx}};
    for (const auto& [address, map] : maps) {
      uint32_t low = apb_[end].read_ok(address);
      uint32_t high = apb_[end].read_ok(address + 4);
      uint32_t expected_high = static_cast<uint32_t>(map->mask >> 32) |
                               (static_cast<uint32_t>(width_code(map->width)) << 16) |
                               (static_cast<uint32_t>(map->epoch) << 20);
      if (low != static_cast<uint32_t>(map->mask) || high != expected_high) {
        bench_.report().error(bench_.time(), "storm round %d: end %d %s 0x%08x 0x%08x, the pins give 0x%08x 0x%08x",
                              rounds, end, address == AGD_TX_MAP_LO ? "TX_MAP" : "RX_MAP", low, high,
                              static_cast<uint32_t>(map->mask), expected_high);
      }
    }
  }
}

// Each map leaves out every bad lane, lies on the lowest usable lanes and is as wide as the usable
// lanes and the receiver's max_width allow. A lane that came back since the last retrain of its
// direction may or may not be usable yet.
void Storm::check_maps() {
  for (int direction = 0; direction < kEnds; direction++) {
    const LaneMap& map = bench_.monitor(direction).map();
    if (reset_round_ || bench_.monitor(direction).epoch_steps > maybe_steps_[direction]) maybe_[direction] = 0;
    uint64_t bad_lanes = bad(direction);
    uint64_t maybe = maybe_[direction] & ~bad_lanes;
    uint64_t good = kAllLanes & ~bad_lanes & ~maybe;
    int cap = std::min(max_width_[1 - direction], kNumLanes);

    bool feasible = false;
    for (int usable = popcount(good); usable <= popcount(good) + popcount(maybe); usable++) {
      feasible = feasible || fit_width(std::min(usable, cap)) == map.width;
    }
    int highest = 63 - __builtin_clzll(map.mask | 1);
    uint64_t below = (highest >= 63 ? ~0ull : (1ull << (highest + 1)) - 1);
    uint64_t skipped_good = below & good & ~map.mask;
    if ((map.mask & bad_lanes) || popcount(map.mask) != map.width || skipped_good || !feasible) {
      bench_.report().error(bench_.time(), "storm round %d: end %d transmits x%d on %010llx; bad lanes %010llx, lanes "
                            "that may be back %010llx, max_width x%d at end %d", rounds, direction, map.width,
                            static_cast<unsigned long long>(map.mask), static_cast<unsigned long long>(bad_lanes),
                            static_cast<unsigned long long>(maybe), cap, 1 - direction);
    }
  }
}

void Storm::check_stacks() {
  if (tracker_.switches(0) != tracker_.switches(1)) {
    bench_.report().error(bench_.time(), "storm round %d: %llu switches at end 0, %llu at end 1", rounds,
                          static_cast<unsigned long long>(tracker_.switches(0)),
                          static_cast<unsigned long long>(tracker_.switches(1)));
  }
  if (tracker_.switches(0) != tracker_.commits()) {
    bench_.report().error(bench_.time(), "storm round %d: %llu switches for %zu commits since the last link reset",
                          rounds, static_cast<unsigned long long>(tracker_.switches(0)), tracker_.commits());
  }
  int epoch = static_cast<int>(tracker_.switches(0) % 4);
  for (int end = 0; end < kEnds; end++) {
    CfgStatus status = CfgStatus::decode(apb_[end].read_ok(AGD_CFG_STATUS));
    uint32_t ctrl = apb_[end].read_ok(AGD_CTRL);
    if (status.pending || status.epoch != epoch || (ctrl & AGD_CTRL_STACK_ENABLE_MASK) != enable_) {
      bench_.report().error(bench_.time(), "storm round %d: end %d CTRL 0x%08x, CFG_STATUS pending %d epoch %d, "
                            "expected stacks %x at epoch %d", rounds, end, ctrl, status.pending, status.epoch, enable_,
                            epoch);
    }
    if (tracker_.switches(0) != 0 && status.switch_seq != tracker_.switch_seq(1 - end)) {
      bench_.report().error(bench_.time(), "storm round %d: end %d CFG_STATUS switch_seq %d, the far switch flit "
                            "carries seq %d", rounds, end, status.switch_seq, tracker_.switch_seq(1 - end));
    }
    uint32_t width = AGD_FIELD_GET(ctrl, AGD_CTRL_MAX_WIDTH);
    if (width != static_cast<uint32_t>(width_code(width_written_[end]))) {
      bench_.report().error(bench_.time(), "storm round %d: end %d CTRL.max_width %u, written x%d", rounds, end, width,
                            width_written_[end]);
    }
  }
}

// The retrains an event must cause, in the error logs of both ends, when nothing else in the round
// retrained the same direction
void Storm::check_logs() {
  if (log_checks_.empty() || round_kinds_.size() != 1 || reset_round_) return;
  for (const RetrainLogCheck& check : log_checks_) {
    if (bench_.monitor(check.direction).epoch_steps == check.steps) {
      bench_.report().error(bench_.time(), "storm round %d: %s on end %d, no retrain of the direction", rounds,
                            kKindNames[round_kinds_[0]], check.direction);
      continue;
    }
    for (int end = 0; end < kEnds; end++) {
      uint64_t counter_start = check.time - bench_.released_at(end) - 8;
      bool found = false;
      for (uint32_t i = 0; i < AGD_ERRLOG_ENTRIES; i++) {
        uint32_t code = apb_[end].read_ok(AGD_ERRLOG_CODE(i));
        uint32_t stamp = apb_[end].read_ok(AGD_ERRLOG_TIME(i));
        bool recent = static_cast<uint32_t>(stamp - static_cast<uint32_t>(counter_start)) < 0x80000000u;
        if ((code & 0xff) == kLogRetrain && static_cast<int>(code >> 24) == check.cause && recent) found = true;
      }
      if (!found) {
        bench_.report().error(bench_.time(), "storm round %d: %s on end %d, end %d logged no retrain with cause %d",
                              rounds, kKindNames[round_kinds_[0]], check.direction, end, check.cause);
      }
    }
  }
}

// The design's counters against what the PHY model did and what the pins showed since the last
// checkpoint. A reset clears the counters of its end, so a reset round checks only the bounds that
// hold for any part of the window.
void Storm::check_counters(bool last) {
  std::array<std::array<uint32_t, 8>, kEnds> value{};
  std::array<uint32_t, kEnds> irq{};
  std::array<std::array<uint32_t, kPhysLanes>, kEnds> lane_errors{};
  for (int end = 0; end < kEnds; end++) {
    irq[end] = apb_[end].read_ok(AGD_IRQ_STATUS);
    for (int i = 0; i < 8; i++) value[end][i] = apb_[end].read_ok(AGD_CRC_ERRORS + 4u * static_cast<uint32_t>(i));
    for (int p = 0; p < kPhysLanes; p++) lane_errors[end][p] = apb_[end].read_ok(AGD_LANE_ERR(p));
    apb_[end].write_ok(AGD_IRQ_STATUS, AGD_IRQ_ALL);
  }
  enum { kCrc, kNaks, kReplays, kDuplicates, kRetrains, kLost, kOutOfWindow, kOverruns };

  uint64_t steps = 0;
  for (int direction = 0; direction < kEnds; direction++) {
    steps += bench_.monitor(direction).epoch_steps - base_steps_[direction];
  }
  for (int direction = 0; direction < kEnds; direction++) {
    int receiver = 1 - direction;
    const DirectionStats& stats = bench_.checker().stats(direction);
    uint64_t hit = dirty_flits(direction);
    uint64_t ceiling = hit + poisoned_[direction] + repeats_[direction];
    uint64_t naks = stats.nak_episodes - base_naks_[direction];
    uint64_t replayed = stats.replayed_flits - base_replayed_[direction];
    uint64_t floor = 0;
    for (const PoisonCheck& poison : poisons_) {
      bool seen = poisoned_[direction] > poison.poisoned;
      if (poison.end == direction && seen && bench_.monitor(direction).epoch_steps == poison.steps) floor++;
    }
    bench_.report().note(bench_.time(), "storm round %d end %d to %d: CRC_ERRORS %u (%llu flits hit, %llu poisoned, "
                         "%llu repeats), NAKS %u (%llu at the pins), DUPLICATES %u (%llu replayed)", rounds, direction,
                         receiver, value[receiver][kCrc], static_cast<unsigned long long>(hit),
                         static_cast<unsigned long long>(poisoned_[direction]),
                         static_cast<unsigned long long>(repeats_[direction]), value[receiver][kNaks],
                         static_cast<unsigned long long>(naks), value[receiver][kDuplicates],
                         static_cast<unsigned long long>(replayed));
    if (value[receiver][kCrc] > ceiling) {
      bench_.report().error(bench_.time(), "storm round %d: end %d CRC_ERRORS %u, but only %llu flits were hit or "
                            "poisoned", rounds, receiver, value[receiver][kCrc],
                            static_cast<unsigned long long>(ceiling));
    }
    if (value[receiver][kDuplicates] > replayed) {
      bench_.report().error(bench_.time(), "storm round %d: end %d DUPLICATES %u, but end %d resent %llu flits", rounds,
                            receiver, value[receiver][kDuplicates], direction,
                            static_cast<unsigned long long>(replayed));
    }
    if (!reset_round_ && value[receiver][kNaks] < naks) {
      bench_.report().error(bench_.time(), "storm round %d: end %d NAKS %u, its pins opened %llu NAK episodes", rounds,
                            receiver, value[receiver][kNaks], static_cast<unsigned long long>(naks));
    }
    if (!reset_round_ && value[receiver][kCrc] < floor) {
      bench_.report().error(bench_.time(), "storm round %d: end %d CRC_ERRORS %u for %llu poisoned flits", rounds,
                            receiver, value[receiver][kCrc], static_cast<unsigned long long>(floor));
    }

    // On a direction that stayed ACTIVE through the window, a lane left alone counts at most each
    // word hit and the word after it. Across a retrain the specification leaves open what the
    // checkers make of the rows around the change, so those windows are only printed.
    bool steady = !reset_round_ && bench_.monitor(direction).epoch_steps == base_steps_[direction] &&
                  bench_.monitor(direction).unmapped_events == base_unmapped_[direction];
    for (int p = 0; p < kPhysLanes; p++) {
      if ((touched_[direction] >> p) & 1u) continue;
      uint64_t hits = bench_.channel(direction).lane(p).words_hit - base_hits_[direction][p];
      if (lane_errors[receiver][p] <= 2 * hits) continue;
      if (steady) {
        bench_.report().error(bench_.time(), "storm round %d: end %d LANE_ERR[%d] %u for %llu words hit", rounds,
                              receiver, p, lane_errors[receiver][p], static_cast<unsigned long long>(hits));
      } else if (!reset_round_) {
        healthy_lane_errors_ += lane_errors[receiver][p];
      }
    }
  }

  const uint32_t never = AGD_IRQ_LINK_DOWN | AGD_IRQ_OVERRUN | AGD_IRQ_DISABLED_DROP | AGD_IRQ_DRAIN_TIMEOUT |
                         AGD_IRQ_REMOTE_TIMEOUT | (reset_round_ ? 0u : AGD_IRQ_LOST_FLITS);
  for (int end = 0; end < kEnds; end++) {
    bench_.report().note(bench_.time(), "storm round %d end %d: RETRAINS %u for %llu epoch steps, LOST_FLITS %u, "
                         "IRQ_STATUS 0x%02x", rounds, end, value[end][kRetrains],
                         static_cast<unsigned long long>(steps), value[end][kLost], irq[end]);
    if (irq[end] & never) {
      bench_.report().error(bench_.time(), "storm round %d: end %d IRQ_STATUS 0x%02x", rounds, end, irq[end]);
    }
    if (value[end][kOverruns] || value[end][kOutOfWindow]) {
      bench_.report().error(bench_.time(), "storm round %d: end %d OVERRUNS %u, ACK_OUT_OF_WINDOW %u", rounds, end,
                            value[end][kOverruns], value[end][kOutOfWindow]);
    }
    uint32_t lost_limit = reset_round_ ? static_cast<uint32_t>(kSeqWindow) : 0;
    if (value[end][kLost] > lost_limit) {
      bench_.report().error(bench_.time(), "storm round %d: end %d LOST_FLITS %u", rounds, end, value[end][kLost]);
    }
    if (!reset_round_ && (value[end][kRetrains] != steps || ((irq[end] & AGD_IRQ_RETRAIN) != 0) != (steps != 0))) {
      bench_.report().error(bench_.time(), "storm round %d: end %d RETRAINS %u and IRQ_STATUS 0x%02x for %llu map "
                            "epoch steps at the pins", rounds, end, value[end][kRetrains], irq[end],
                            static_cast<unsigned long long>(steps));
    }
  }
  for (int end = 0; end < kEnds; end++) {
    for (int i = 0; i < 8; i++) totals_[end][i] += value[end][i];
  }
  if (last) {
    for (int end = 0; end < kEnds; end++) {
      std::printf("end %d counters over the run: CRC_ERRORS %llu NAKS %llu REPLAYS %llu DUPLICATES %llu RETRAINS %llu "
                  "LOST_FLITS %llu\n", end, static_cast<unsigned long long>(totals_[end][kCrc]),
                  static_cast<unsigned long long>(totals_[end][kNaks]),
                  static_cast<unsigned long long>(totals_[end][kReplays]),
                  static_cast<unsigned long long>(totals_[end][kDuplicates]),
                  static_cast<unsigned long long>(totals_[end][kRetrains]),
                  static_cast<unsigned long long>(totals_[end][kLost]));
    }
  }
}

// Cut lanes mended and disabled lanes enabled again, each at random (all at the end), and the
// failed marks cleared at both ends. The lanes come back at the next retrain of their direction.
void Storm::heal(bool all) {
  for (int direction = 0; direction < kEnds; direction++) {
    for (int p = 0; p < kPhysLanes; p++) {
      if (bench_.channel(direction).lane(p).fault() == LaneFault::kNone) continue;
      if (!all && pick(0, 1)) continue;
      set_fault(direction, p, LaneFault::kNone);
      maybe_[direction] |= 1ull << p;
      maybe_steps_[direction] = bench_.monitor(direction).epoch_steps;
    }
  }
  for (int end = 0; end < kEnds; end++) {
    uint64_t keep = 0;
    for (int p = 0; p < kPhysLanes; p++) {
      if (((disable_[end] >> p) & 1u) && !all && pick(0, 1)) keep |= 1ull << p;
    }
    uint64_t enabled = disable_[end] & ~keep;
    if (enabled == 0) continue;
    if (enabled & 0xffffffffull) apb_[end].write_ok(AGD_LANE_DISABLE_LO, static_cast<uint32_t>(keep));
    if (enabled >> 32) apb_[end].write_ok(AGD_LANE_DISABLE_HI, static_cast<uint32_t>(keep >> 32));
    disable_[end] = keep;
    for (int direction = 0; direction < kEnds; direction++) {
      maybe_[direction] |= enabled & ~bad(direction);
      maybe_steps_[direction] = bench_.monitor(direction).epoch_steps;
      touched_[direction] |= enabled;
    }
  }
  for (int end = 0; end < kEnds; end++) apb_[end].write_ok(AGD_CMD, AGD_CMD_CLEAR_FAILED);
  for (int end = 0; end < kEnds; end++) {
    uint32_t low = apb_[end].read_ok(AGD_LANE_FAILED_LO);
    uint32_t high = apb_[end].read_ok(AGD_LANE_FAILED_HI);
    if (low || high) {
      bench_.report().error(bench_.time(), "storm round %d: end %d LANE_FAILED 0x%02x%08x after CMD.clear_failed",
                            rounds, end, high, low);
    }
  }
}

void Storm::baseline() {
  for (int direction = 0; direction < kEnds; direction++) {
    dirty_[direction].clear();

    // Flits still in the channel belong to the next window, because the background errors come back
    // before they arrive and are drawn as words leave the channel
    uint64_t steps = bench_.channel(direction).steps();
    uint64_t in_flight = steps > kInFlightSteps ? steps - kInFlightSteps : 0;
    auto& flits = flits_[direction];
    flits.erase(std::remove_if(flits.begin(), flits.end(), [&](const FlitRows& flit) { return flit.last < in_flight; }),
                flits.end());
    bench_.channel(direction).injections.clear();
    poisoned_[direction] = 0;
    repeats_[direction] = 0;
    base_unmapped_[direction] = bench_.monitor(direction).unmapped_events;
    base_steps_[direction] = bench_.monitor(direction).epoch_steps;
    base_naks_[direction] = bench_.checker().stats(direction).nak_episodes;
    base_replayed_[direction] = bench_.checker().stats(direction).replayed_flits;
    touched_[direction] = faulted(direction) | disable_[0] | disable_[1];
    open_fault_[direction] = 0;
    for (int p = 0; p < kPhysLanes; p++) {
      base_hits_[direction][p] = bench_.channel(direction).lane(p).words_hit;
      if (bench_.channel(direction).lane(p).fault() != LaneFault::kNone) {
        fault_interval_[direction][p] = dirty_[direction].size();
        dirty_[direction].push_back({p, 0, ~0ull});
        open_fault_[direction] |= 1ull << p;
      }
    }
  }
  poisons_.clear();
  sightings_.clear();
  for (int wire = 0; wire < kEnds; wire++) frames_seen_[wire] = bench_.sideband(wire).frames.size();
}

void Storm::checkpoint(bool last) {
  bool settled = settle();

  // Repair times against the target, from the cut or from the last restart. A miss is printed with
  // its trace and fails the test at the end, so the storm goes on.
  for (const Repair& repair : repairs_) {
    uint64_t from_cut = repair.resumed ? repair.resumed - repair.cut : kRepairGiveUp;
    uint64_t cycles = repair.resumed ? repair.resumed - repair.start : kRepairGiveUp;
    bool restarted = repair.start != repair.cut;
    repairs++;
    worst_repair = std::max(worst_repair, cycles);
    if (restarted) {
      restarted_repairs++;
      worst_restarted_from_cut = std::max(worst_restarted_from_cut, from_cut);
    }
    std::printf("[%8llu] storm round %d: lane %d of end %d cut in cycle %llu, traffic resumed on a spare %llu cycles "
                "later%s%s%s\n", static_cast<unsigned long long>(bench_.time()), rounds, repair.lane, repair.direction,
                static_cast<unsigned long long>(repair.cut), static_cast<unsigned long long>(from_cut),
                restarted ? (", " + std::to_string(cycles) + " after the restart").c_str() : "",
                repair.events.empty() ? "" : "; ", repair.events.c_str());
    if (cycles > kRepairTarget) {
      missed_repairs++;
      std::printf("[%8llu] storm round %d: repair over %llu cycles\n", static_cast<unsigned long long>(bench_.time()),
                  rounds, static_cast<unsigned long long>(kRepairTarget));
    }
    if (cycles > kRepairTarget || !repair.events.empty()) trace(repair);
  }
  repairs_.clear();

  for (int direction = 0; direction < kEnds; direction++) {
    bool retrained = bench_.monitor(direction).epoch_steps != streak_steps_[direction];
    if (streak_armed_[direction] && !reset_round_ && !retrained) {
      bench_.report().error(bench_.time(), "storm round %d: CRC streak toward end %d, no retrain", rounds,
                            1 - direction);
    }
    streak_armed_[direction] = false;
  }

  if (settled) {
    check_status();
    check_maps();
    check_stacks();
    check_logs();
    check_counters(last);
  }
  for (int end = 0; end < kEnds; end++) {
    if (bench_.monitor(end).bad_crc_allowed != 0 && !reset_round_) {
      bench_.report().error(bench_.time(), "storm round %d: CMD.poison at end %d, no poisoned flit at the pins", rounds,
                            end);
    }
    bench_.monitor(end).bad_crc_allowed = 0;
  }
  baseline();
  if (!last) heal(false);
  if (enable_ & kStackAxi) bench_.axi().traffic(true);
  bench_.channel(0).set_ber(kBer);
  bench_.channel(1).set_ber(kBer);
}

// Every stack on and every lane back, so the final drain runs on a whole link
void Storm::restore() {
  heal(true);
  if (enable_ != kStacksAll) {
    tracker_.expect_commit(kStacksAll);
    apb_[0].write_ok(AGD_SHADOW_CTRL, kStacksAll);
    apb_[0].write_ok(AGD_COMMIT, 1);
    enable_ = kStacksAll;
  }
  round_kinds_.clear();
  reset_round_ = false;
  sideband_round_ = false;
  checkpoint(true);
}

void Storm::summary() const {
  std::printf("storm: %d rounds; events:", rounds);
  for (int kind = 0; kind < kKinds; kind++) std::printf(" %s %d", kKindNames[kind], count[kind]);
  std::printf("; following:");
  for (int trigger = 1; trigger < kTriggers; trigger++) {
    std::printf(" %s %d", kTriggerNames[trigger], triggers[trigger]);
  }
  std::printf(", same cycle %d\n", triggers[kSameCycle]);
  std::printf("storm: %llu LANE_ERR counts on lanes the PHY model left unharmed, in windows with a retrain\n",
              static_cast<unsigned long long>(healthy_lane_errors_));
}

int storm_test(BenchOptions& options, const char* name, bool resets, uint64_t budget) {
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
  Storm storm(bench, apb, tracker, resets);
  bench.reset_both(20);
  if (!bench.wait_link_up(kBringUpCycles) || !registers_answer(bench, apb)) return bench.finish(name);

  // One draw apart, so the two storm tests of one seed throw different storms
  if (resets) bench.rng().discard(1);
  bench.run(2000);
  storm.checkpoint(false);
  uint64_t end_time = bench.time() + budget;
  while ((bench.time() < end_time || !storm.opening_done()) && bench.report().errors() == 0) {
    bench.run(static_cast<uint64_t>(std::uniform_int_distribution<int>(200, 2000)(bench.rng())));
    storm.round();
    storm.checkpoint(false);
  }
  storm.restore();
  storm.summary();
  for (int kind = 0; kind < kKinds; kind++) {
    if (storm.count[kind] == 0 && (kind != kReset || resets)) {
      bench.report().error(bench.time(), "storm: no %s event ran", kKindNames[kind]);
    }
  }

  if (storm.repairs) {
    std::printf("storm: %d repairs, %d restarted, %d over the target\n", storm.repairs, storm.restarted_repairs,
                storm.missed_repairs);
    bench.report().measure("storm_repair_worst", static_cast<double>(storm.worst_repair), "cycles", "<= 5000",
                           storm.worst_repair <= kRepairTarget);
  }
  if (storm.restarted_repairs) {
    bench.report().figure("storm_repair_restarted_from_cut", static_cast<double>(storm.worst_restarted_from_cut),
                          "cycles");
  }
  if (tracker.epoch_errors()) bench.report().error(bench.time(), "epoch order broken at the pins");
  return bench.finish(name);
}

// CMD.RETRAIN WHILE THE TRANSMIT DIRECTION WAITS IN ALIGN
// The storm's case reduced: a lane of A to B is cut, and A writes CMD.retrain once its transmitter
// is in ALIGN on the repaired map, before B's ready can reach it. The command asks for both
// directions, so A's transmitter must go back through TRAIN as B's receiver does, and each end
// counts one retrain per epoch step at the pins.
int test_storm_align_retrain(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  bench.reset_both(20);
  if (!bench.wait_link_up(kBringUpCycles) || !registers_answer(bench, apb)) return bench.finish("storm_align_retrain");
  bench.run(2000);
  for (int end = 0; end < kEnds; end++) apb[end].read_ok(AGD_RETRAINS);
  std::array<uint64_t, kEnds> steps = {bench.monitor(0).epoch_steps, bench.monitor(1).epoch_steps};

  int lane = bench.monitor(0).map().phys[2];
  int epoch = bench.monitor(0).map().epoch;
  bench.channel(0).lane(lane).set_fault(LaneFault::kCutLow);
  if (!bench.run_until([&] { return bench.monitor(0).map().epoch != epoch; }, 20000)) {
    bench.report().error(bench.time(), "setup: no new map at A's pins after the cut");
  }
  bench.run(20);
  int align_epoch = bench.monitor(0).map().epoch;
  uint64_t unmapped = bench.monitor(0).unmapped_events;
  uint32_t status = apb[0].read_ok(AGD_STATUS);
  std::printf("CMD.retrain at A in cycle %llu, A's transmitter in state %u on epoch %d\n",
              static_cast<unsigned long long>(bench.time()), AGD_FIELD_GET(status, AGD_STATUS_TX_STATE), align_epoch);
  if (AGD_FIELD_GET(status, AGD_STATUS_TX_STATE) != AGD_STATE_ALIGN) {
    bench.report().error(bench.time(), "setup: A's transmitter not in ALIGN (STATUS 0x%08x)", status);
  }
  apb[0].write_ok(AGD_CMD, AGD_CMD_RETRAIN);

  bool done = bench.run_until(
      [&] {
        return flits_both_ways(bench) && bench.monitor(0).map().epoch != align_epoch &&
               bench.monitor(1).epoch_steps != steps[1];
      },
      40000);
  if (!done) bench.report().error(bench.time(), "both maps not renewed after CMD.retrain");
  bench.run(4000);

  uint64_t total = bench.monitor(0).epoch_steps - steps[0] + bench.monitor(1).epoch_steps - steps[1];
  std::array<uint32_t, kEnds> retrains{};
  for (int end = 0; end < kEnds; end++) retrains[end] = apb[end].read_ok(AGD_RETRAINS);
  std::printf("map epoch steps A to B %llu, B to A %llu; RETRAINS %u at A, %u at B; A's pins left the map %llu times "
              "after the command\n", static_cast<unsigned long long>(bench.monitor(0).epoch_steps - steps[0]),
              static_cast<unsigned long long>(bench.monitor(1).epoch_steps - steps[1]), retrains[0], retrains[1],
              static_cast<unsigned long long>(bench.monitor(0).unmapped_events - unmapped));
  if (bench.monitor(0).unmapped_events == unmapped) {
    bench.report().error(bench.time(), "A's transmitter went from epoch %d to epoch %d without TRAIN at its pins",
                         align_epoch, bench.monitor(0).map().epoch);
  }
  for (int end = 0; end < kEnds; end++) {
    if (retrains[end] != total) {
      bench.report().error(bench.time(), "end %d RETRAINS %u for %llu map epoch steps at the pins", end, retrains[end],
                           static_cast<unsigned long long>(total));
    }
  }
  bench.channel(0).lane(lane).set_fault(LaneFault::kNone);
  return bench.finish("storm_align_retrain");
}

LinkTestEntry storm_align_retrain_entry("storm_align_retrain", test_storm_align_retrain);

// CMD.RETRAIN WHILE THE RECEIVE DIRECTION WAITS IN ALIGN
// The mirror case: a lane of A to B is cut, and B writes CMD.retrain as soon as its STATUS shows
// its receive direction in ALIGN on the repaired map. The command retrains both directions of B,
// so both maps must be renewed and flits must flow both ways again.
int test_storm_align_rx_retrain(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  bench.reset_both(20);
  if (!bench.wait_link_up(kBringUpCycles) || !registers_answer(bench, apb)) {
    return bench.finish("storm_align_rx_retrain");
  }
  bench.run(2000);
  for (int end = 0; end < kEnds; end++) apb[end].read_ok(AGD_RETRAINS);
  std::array<uint64_t, kEnds> steps = {bench.monitor(0).epoch_steps, bench.monitor(1).epoch_steps};
  std::array<int, kEnds> epoch = {bench.monitor(0).map().epoch, bench.monitor(1).map().epoch};

  int lane = bench.monitor(0).map().phys[2];
  bench.channel(0).lane(lane).set_fault(LaneFault::kCutLow);
  uint32_t status = 0;
  bool align = bench.run_until(
      [&] {
        status = apb[1].read_ok(AGD_STATUS);
        return AGD_FIELD_GET(status, AGD_STATUS_RX_STATE) == AGD_STATE_ALIGN &&
               static_cast<int>(AGD_FIELD_GET(status, AGD_STATUS_RX_EPOCH)) != epoch[0];
      },
      20000);
  if (!align) bench.report().error(bench.time(), "setup: B's receive direction never in ALIGN on a new map");
  std::printf("CMD.retrain at B in cycle %llu, STATUS 0x%08x\n", static_cast<unsigned long long>(bench.time()), status);
  apb[1].write_ok(AGD_CMD, AGD_CMD_RETRAIN);

  bool done = bench.run_until(
      [&] {
        return flits_both_ways(bench) && bench.monitor(0).map().epoch != epoch[0] &&
               bench.monitor(1).map().epoch != epoch[1];
      },
      40000);
  if (!done) {
    std::array<uint32_t, kEnds> final_status{};
    for (int end = 0; end < kEnds; end++) final_status[end] = apb[end].read_ok(AGD_STATUS);
    bench.report().error(bench.time(), "flits not flowing both ways on new maps 40,000 cycles after CMD.retrain at B: "
                         "STATUS 0x%08x at A, 0x%08x at B", final_status[0], final_status[1]);
    bench.channel(0).lane(lane).set_fault(LaneFault::kNone);
    return bench.finish("storm_align_rx_retrain");
  }
  bench.run(4000);
  uint64_t total = bench.monitor(0).epoch_steps - steps[0] + bench.monitor(1).epoch_steps - steps[1];
  for (int end = 0; end < kEnds; end++) {
    uint32_t retrains = apb[end].read_ok(AGD_RETRAINS);
    if (retrains != total) {
      bench.report().error(bench.time(), "end %d RETRAINS %u for %llu map epoch steps at the pins", end, retrains,
                           static_cast<unsigned long long>(total));
    }
  }
  bench.channel(0).lane(lane).set_fault(LaneFault::kNone);
  return bench.finish("storm_align_rx_retrain");
}

LinkTestEntry storm_align_rx_retrain_entry("storm_align_rx_retrain", test_storm_align_rx_retrain);
constexpr uint64_t kStormCycles = 150000;

LinkTestEntry storm_reconfig_entry("storm_reconfig", [](BenchOptions& options) {
  return storm_test(options, "storm_reconfig", false, kStormCycles);
});
LinkTestEntry storm_reset_entry("storm_reset", [](BenchOptions& options) {
  return storm_test(options, "storm_reset", true, kStormCycles);
});

}  // namespace
