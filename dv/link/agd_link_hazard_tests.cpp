#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_link_sideband_log.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;
constexpr int kSnoopPort = 1;
constexpr int kResponsePort = 2;

bool bring_up(Bench& bench, ApbPair& apb) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles) && registers_answer(bench, apb);
}

struct EndStatus {
  int tx = 0;
  int rx = 0;
  bool up = false;
  int cause = 0;
};

EndStatus end_status(ApbPort& port) {
  uint32_t value = port.read_ok(AGD_STATUS);
  EndStatus status;
  status.tx = static_cast<int>(AGD_FIELD_GET(value, AGD_STATUS_TX_STATE));
  status.rx = static_cast<int>(AGD_FIELD_GET(value, AGD_STATUS_RX_STATE));
  status.up = value & AGD_STATUS_LINK_UP_MASK;
  status.cause = static_cast<int>(AGD_FIELD_GET(value, AGD_STATUS_DOWN_CAUSE));
  return status;
}

// ERROR LOG
uint32_t log_pointer(ApbPort& port) { return port.read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK; }

std::vector<uint32_t> log_since(ApbPort& port, uint32_t pointer) {
  std::vector<uint32_t> words;
  uint32_t next = log_pointer(port);
  for (uint32_t index = pointer; index != next; index = (index + 1) % AGD_ERRLOG_ENTRIES) {
    words.push_back(port.read_ok(AGD_ERRLOG_CODE(index)));
  }
  return words;
}

std::vector<uint32_t> of_code(const std::vector<uint32_t>& words, uint32_t code) {
  std::vector<uint32_t> found;
  for (uint32_t word : words) {
    if (AGD_FIELD_GET(word, AGD_ERRLOG_CODE) == code) found.push_back(word);
  }
  return found;
}

// LANE MAPS
uint64_t lowest_mask(const std::vector<int>& excluded) {
  uint64_t mask = 0;
  int taken = 0;
  for (int lane = 0; lane < kPhysLanes && taken < kNumLanes; lane++) {
    if (std::find(excluded.begin(), excluded.end(), lane) != excluded.end()) continue;
    mask |= 1ull << lane;
    taken++;
  }
  return mask;
}

uint64_t map_register(ApbPort& port, uint32_t low, uint32_t high) {
  uint64_t upper = AGD_FIELD_GET(port.read_ok(high), AGD_MAP_HI_MASK);
  return (upper << 32) | port.read_ok(low);
}

uint64_t failed_lanes(ApbPort& port) {
  return (static_cast<uint64_t>(port.read_ok(AGD_LANE_FAILED_HI)) << 32) | port.read_ok(AGD_LANE_FAILED_LO);
}

// The map at A's pins and in both ends' map registers must hold exactly the expected lanes
void check_map(Bench& bench, ApbPair& apb, uint64_t expected, const char* when) {
  const LaneMap& map = bench.monitor(0).map();
  uint64_t tx = map_register(apb[0], AGD_TX_MAP_LO, AGD_TX_MAP_HI);
  uint64_t rx = map_register(apb[1], AGD_RX_MAP_LO, AGD_RX_MAP_HI);
  std::printf("%s: A to B x%d epoch %d on mask %010llx, A TX_MAP %010llx, B RX_MAP %010llx\n", when, map.width,
              map.epoch, static_cast<unsigned long long>(map.mask), static_cast<unsigned long long>(tx),
              static_cast<unsigned long long>(rx));
  if (map.width != kNumLanes || map.mask != expected || tx != expected || rx != expected) {
    bench.report().error(bench.time(), "%s: A to B x%d on %010llx at the pins, TX_MAP %010llx, RX_MAP %010llx; "
                         "expected x%d on %010llx", when, map.width, static_cast<unsigned long long>(map.mask),
                         static_cast<unsigned long long>(tx), static_cast<unsigned long long>(rx), kNumLanes,
                         static_cast<unsigned long long>(expected));
  }
}

// FAST PATH WITH A CAP OF 0
// A cap of 0 counts as 1, so every new flit carries at most one snoop or response slot and both
// VCs keep moving, the served one going second in the next flit.
constexpr uint64_t kFastCycles = 4000;
constexpr uint64_t kFastGap = 1000;  // longest wait for a delivery, well past a replay round trip

class FastWatch {
 public:
  explicit FastWatch(Bench& bench) : bench_(bench) {
    bench.checker().sequenced_listeners.push_back([this](const FlitSeen& seen, bool first) { flit(seen, first); });
    bench.on_cycle.push_back([this] { cycle(); });
  }
  FastWatch(const FastWatch&) = delete;
  FastWatch& operator=(const FastWatch&) = delete;

  void restart() {
    for (int end = 0; end < kEnds; end++) {
      for (int i = 0; i < 2; i++) {
        int vc = kVcCohSnp + i;
        seen_[end][i] = bench_.model().delivered[end][vc];
        last_[end][i] = bench_.time();
        longest_[end][i] = 0;
        count_[end][i] = 0;
      }
      flits_[end] = 0;
      crowded_[end] = 0;
    }
    armed_ = true;
  }
  void stop() { armed_ = false; }

  // Receiving end, 0 snoop and 1 response
  uint64_t count(int end, int i) const { return count_[end][i]; }
  uint64_t longest(int end, int i) const {
    return std::max(longest_[end][i], bench_.time() - last_[end][i]);
  }
  uint64_t flits(int transmitter) const { return flits_[transmitter]; }
  uint64_t crowded(int transmitter) const { return crowded_[transmitter]; }

 private:
  void flit(const FlitSeen& seen, bool first) {
    if (!armed_ || !first) return;
    int fast = 0;
    for (int slot = 0; slot < seen.trailer.used_slots && slot < kMsgSlots; slot++) {
      int vc = seen.trailer.slot_vc[slot];
      fast += vc == kVcCohSnp || vc == kVcCohRsp;
    }
    if (fast == 0) return;
    flits_[seen.end]++;
    if (fast > 1 && crowded_[seen.end]++ == 0) {
      bench_.report().error(seen.time, "end %d flit seq %d carries %d snoop and response slots at a cap of 0", seen.end,
                            seen.trailer.seq, fast);
    }
  }

  void cycle() {
    if (!armed_) return;
    for (int end = 0; end < kEnds; end++) {
      for (int i = 0; i < 2; i++) {
        uint64_t now = bench_.model().delivered[end][kVcCohSnp + i];
        if (now == seen_[end][i]) continue;
        count_[end][i] += now - seen_[end][i];
        seen_[end][i] = now;
        longest_[end][i] = std::max(longest_[end][i], bench_.time() - last_[end][i]);
        last_[end][i] = bench_.time();
      }
    }
  }

  Bench& bench_;
  bool armed_ = false;
  std::array<std::array<uint64_t, 2>, kEnds> seen_{};
  std::array<std::array<uint64_t, 2>, kEnds> last_{};
  std::array<std::array<uint64_t, 2>, kEnds> longest_{};
  std::array<std::array<uint64_t, 2>, kEnds> count_{};
  std::array<uint64_t, kEnds> flits_{};
  std::array<uint64_t, kEnds> crowded_{};
};

void check_fast_flow(Bench& bench, const FastWatch& watch, const std::vector<int>& receivers, const char* when) {
  static const char* const names[2] = {"snoops", "responses"};
  uint64_t least = kFastCycles / 64;
  for (int end : receivers) {
    std::printf("%s: end %d received %llu snoops and %llu responses, longest waits %llu and %llu cycles, %llu flits "
                "from end %d carried the fast path\n", when, end,
                static_cast<unsigned long long>(watch.count(end, 0)), static_cast<unsigned long long>(watch.count(end, 1)),
                static_cast<unsigned long long>(watch.longest(end, 0)),
                static_cast<unsigned long long>(watch.longest(end, 1)),
                static_cast<unsigned long long>(watch.flits(1 - end)), 1 - end);
    for (int i = 0; i < 2; i++) {
      if (watch.count(end, i) < least || watch.longest(end, i) > kFastGap) {
        bench.report().error(bench.time(), "%s: end %d received %llu %s in %llu cycles with no delivery for %llu cycles; "
                             "expected at least %llu and no wait over %llu", when, end,
                             static_cast<unsigned long long>(watch.count(end, i)), names[i],
                             static_cast<unsigned long long>(kFastCycles),
                             static_cast<unsigned long long>(watch.longest(end, i)),
                             static_cast<unsigned long long>(least), static_cast<unsigned long long>(kFastGap));
      }
    }
  }
}

int test_fast_cap_zero(BenchOptions& options) {
  const char* name = "hazard_fast_cap_zero";
  Bench bench(options);
  ApbPair apb(bench);
  FastWatch watch(bench);
  for (int end = 0; end < kEnds; end++) {
    bench.sinks_open(end);
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.3;
  }
  if (!bring_up(bench, apb)) return bench.finish(name);
  bench.run(2000);

  // Cap 0 at both ends, snoops and responses from A alone
  std::array<uint64_t, 2> before{bench.model().accepted[0][kVcCohSnp], bench.model().accepted[0][kVcCohRsp]};
  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(AGD_FAST_CAP, 0);
    uint32_t cap = apb[end].read_ok(AGD_FAST_CAP);
    if (cap != 0) bench.report().error(bench.time(), "end %d FAST_CAP reads %u after a write of 0", end, cap);
  }
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) {
      bool fast = end == 0 && (port == kSnoopPort || port == kResponsePort);
      bench.source(end, port).enabled = fast;
      bench.source(end, port).gap = 0.0;
    }
  }
  bench.run(200);
  watch.restart();
  uint64_t start = bench.time();
  std::array<uint64_t, 2> offered{};
  std::array<uint64_t, 2> ready{};
  for (uint64_t cycle = 0; cycle < kFastCycles; cycle++) {
    bench.step();
    for (int i = 0; i < 2; i++) {
      int port = kSnoopPort + i;
      offered[i] += bench.source(0, port).valid;
      ready[i] += bench.tx_ready(0, port);
    }
  }
  std::printf("A's snoop and response ports ready in %llu and %llu of %llu cycles from cycle %llu, %llu and %llu "
              "taken since the cap was written\n", static_cast<unsigned long long>(ready[0]),
              static_cast<unsigned long long>(ready[1]), static_cast<unsigned long long>(kFastCycles),
              static_cast<unsigned long long>(start),
              static_cast<unsigned long long>(bench.model().accepted[0][kVcCohSnp] - before[0]),
              static_cast<unsigned long long>(bench.model().accepted[0][kVcCohRsp] - before[1]));
  if (offered[0] == 0 || offered[1] == 0) bench.report().error(bench.time(), "setup: A offered no snoop or response");
  check_fast_flow(bench, watch, {1}, "A alone");

  // Every stack loaded both ways
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).enabled = true;
  }
  watch.restart();
  bench.run(kFastCycles);
  check_fast_flow(bench, watch, {0, 1}, "all stacks loaded");
  watch.stop();

  for (int end = 0; end < kEnds; end++) apb[end].write_ok(AGD_FAST_CAP, AGD_FAST_CAP_RESET);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.3;
  }
  bench.run(2000);
  return bench.finish(name);
}

// AXI DISABLE WITH A REQUEST IN THE REPLAY BUFFER
// A lane of A to B is cut and A's subordinate then takes one transaction, whose flit can reach B
// only after the direction has retrained onto a spare. A commits an AXI disable in the meantime.
// A may send CFG propose only once the request has reached B's port, so B's drain waits for the
// response and the transaction completes with the data or the B of B's memory.
constexpr int kCutLane = 5;
constexpr uint32_t kDrainLimit = 20000;
constexpr uint32_t kAxiOff = kStackCoh | kStackStream;
constexpr uint64_t kDisableTimeout = 60000;
constexpr int kBurstLen = 3;  // four beats of 64 bytes

void one_transaction(AxiDriver& driver, int kind, uint64_t address) {
  driver.gap = 0.0;
  driver.write_share = kind == kWrite ? 1.0 : 0.0;
  driver.error_region_chance = 0.0;
  driver.early_w_chance = 0.0;
  driver.max_outstanding = {kind == kWrite ? 1 : 0, kind == kRead ? 1 : 0};
  driver.shape = [address](AxiTxn& txn) {
    txn.ax.id = 3;
    txn.ax.addr = address;
    txn.ax.len = kBurstLen;
    txn.ax.size = 6;
    txn.ax.burst = kBurstIncr;
    txn.ax.lock = false;
    txn.early_w = false;
    if (txn.kind != kWrite) return;
    txn.w.clear();
    for (int beat = 0; beat <= kBurstLen; beat++) {
      AxiBeat w;
      for (int i = 0; i < kAxiBusWords; i++) w.data[i] = 0x5A000000u | static_cast<uint32_t>(address >> 4) | (beat << 8) | i;
      w.strb = ~0ull;
      w.last = beat == kBurstLen;
      txn.w.push_back(w);
    }
  };
}

void no_transactions(AxiDriver& driver) {
  driver.max_outstanding = {0, 0};
  driver.shape = nullptr;
}

int axi_disable(BenchOptions& options, const char* name, int kind) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  SidebandLog log(bench);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  for (int end = 0; end < kEnds; end++) {
    no_transactions(axi.driver(end));
    axi.driver(end).ready[0].open();
    axi.driver(end).ready[1].open();
  }
  const char* what = kind == kWrite ? "write" : "read";
  const std::array<int, 3> delays{20, 50, 80};

  // Cycles in which A to B resumed on its repaired map and B's manager issued the request
  int old_epoch = -1;
  uint64_t issued_before = 0;
  uint64_t repaired_at = 0;
  uint64_t issued_at = 0;
  bench.on_cycle.push_back([&] {
    const LaneMap& map = bench.monitor(0).map();
    if (old_epoch >= 0 && !repaired_at && bench.monitor(0).carrying_flits() && map.epoch != old_epoch) {
      repaired_at = bench.time();
    }
    if (old_epoch >= 0 && !issued_at && axi.memory(1).seen[kind] != issued_before) issued_at = bench.time();
  });

  for (size_t round = 0; round < delays.size(); round++) {
    int delay = delays[round];
    if (round > 0) tracker.link_reset();
    if (!bring_up(bench, apb)) return bench.finish(name);
    bench.run(3000);

    std::array<uint32_t, kEnds> pointer{};
    for (int end = 0; end < kEnds; end++) {
      apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
      pointer[end] = log_pointer(apb[end]);
    }
    apb[0].write_ok(AGD_DRAIN_CFG, kDrainLimit);
    apb[0].write_ok(AGD_SHADOW_CTRL, kAxiOff);

    // Lane cut, then one transaction taken at A
    AxiDriver& driver = axi.driver(0);
    const AxiStats& stats = axi.stats();
    uint64_t taken = stats.taken[kind];
    uint64_t completed = stats.completed[kind];
    uint64_t okay = stats.resp[kind][kRespOkay];
    uint64_t w_beats = stats.w_beats;
    uint64_t seen = axi.memory(1).seen[kind];
    int epoch = bench.monitor(0).map().epoch;
    size_t frames = log.frames[0].size();
    repaired_at = 0;
    issued_at = 0;
    issued_before = seen;
    old_epoch = epoch;
    bench.channel(0).lane(kCutLane).set_fault(LaneFault::kCutLow);
    uint64_t cut = bench.time();
    one_transaction(driver, kind, 0x00020000ull + 0x1000ull * round);
    auto in = [&] {
      if (stats.taken[kind] == taken) return false;
      return kind == kRead || stats.w_beats - w_beats == kBurstLen + 1;
    };
    if (!bench.run_until(in, 2000)) {
      bench.report().error(bench.time(), "setup: A's subordinate took no %s within 2000 cycles of the cut", what);
      return bench.finish(name);
    }
    no_transactions(driver);
    uint64_t handshake = bench.time();
    bench.run(delay);
    tracker.expect_commit(kAxiOff);
    apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
    uint64_t commit = bench.time();

    // Both ends idle again
    auto idle = [&] {
      if (bench.time() % 200 != 0) return false;
      return !CfgStatus::decode(apb[0].read_ok(AGD_CFG_STATUS)).pending &&
             !CfgStatus::decode(apb[1].read_ok(AGD_CFG_STATUS)).pending && driver.idle();
    };
    bool settled = bench.run_until(idle, kDisableTimeout);
    bench.run(500);
    old_epoch = -1;

    // CFG propose only once the request has reached B, which needs the repaired direction
    uint64_t propose = 0;
    for (size_t i = frames; i < log.frames[0].size() && !propose; i++) {
      if (log.frames[0][i].type() == kSbCfgPropose) propose = log.frames[0][i].start;
    }
    std::printf("delay %d: lane %d cut in cycle %llu, %s taken by cycle %llu, COMMIT at A in cycle %llu, A to B "
                "resumed in cycle %llu, B's manager issued the %s in cycle %llu, CFG propose from cycle %llu\n", delay,
                kCutLane, static_cast<unsigned long long>(cut), what, static_cast<unsigned long long>(handshake),
                static_cast<unsigned long long>(commit), static_cast<unsigned long long>(repaired_at), what,
                static_cast<unsigned long long>(issued_at), static_cast<unsigned long long>(propose));
    if (!repaired_at || repaired_at < commit) {
      bench.report().error(bench.time(), "setup: A to B resumed in cycle %llu, not after the commit in cycle %llu",
                           static_cast<unsigned long long>(repaired_at), static_cast<unsigned long long>(commit));
    }
    if (!propose || propose < repaired_at) {
      bench.report().error(bench.time(), "delay %d: A's CFG propose started in cycle %llu, before the %s could reach B "
                           "(A to B resumed in cycle %llu)", delay, static_cast<unsigned long long>(propose), what,
                           static_cast<unsigned long long>(repaired_at));
    }

    std::array<CfgStatus, kEnds> cfg{};
    std::array<uint32_t, kEnds> enable{};
    std::array<uint32_t, kEnds> irq{};
    std::array<EndStatus, kEnds> status{};
    for (int end = 0; end < kEnds; end++) {
      cfg[end] = CfgStatus::decode(apb[end].read_ok(AGD_CFG_STATUS));
      enable[end] = AGD_FIELD_GET(apb[end].read_ok(AGD_CTRL), AGD_CTRL_STACK_ENABLE);
      irq[end] = apb[end].read_ok(AGD_IRQ_STATUS);
      status[end] = end_status(apb[end]);
    }
    std::printf("delay %d: %s, pending %d and %d, stack_enable %x and %x, IRQ_STATUS %02x and %02x, %llu of %d %s "
                "OKAY, A to B x%d on %010llx epoch %d\n", delay, settled ? "settled" : "not settled", cfg[0].pending,
                cfg[1].pending, enable[0], enable[1], irq[0], irq[1],
                static_cast<unsigned long long>(stats.resp[kind][kRespOkay] - okay), kind == kWrite ? 1 : kBurstLen + 1,
                kind == kWrite ? "B" : "R beats", bench.monitor(0).map().width,
                static_cast<unsigned long long>(bench.monitor(0).map().mask), bench.monitor(0).map().epoch);

    // The transaction completed with the far memory's response
    uint64_t responses = stats.resp[kind][kRespOkay] - okay;
    uint64_t due = kind == kWrite ? 1 : kBurstLen + 1;
    if (stats.completed[kind] - completed != 1 || responses != due || !driver.idle()) {
      bench.report().error(bench.time(), "delay %d: the %s taken in cycle %llu did not complete, %llu of %llu "
                           "responses OKAY", delay, what, static_cast<unsigned long long>(handshake),
                           static_cast<unsigned long long>(responses), static_cast<unsigned long long>(due));
    }
    if (axi.memory(1).seen[kind] - seen != 1) {
      bench.report().error(bench.time(), "delay %d: B's manager issued %llu %ss, expected 1", delay,
                           static_cast<unsigned long long>(axi.memory(1).seen[kind] - seen), what);
    }

    // The disable went through at both ends, on a link that stayed up
    for (int end = 0; end < kEnds; end++) {
      if (cfg[end].pending || enable[end] != kAxiOff) {
        bench.report().error(bench.time(), "delay %d: end %d CFG_STATUS.pending %d, stack_enable %x; expected 0 and %x",
                             delay, end, cfg[end].pending, enable[end], kAxiOff);
      }
      if (irq[end] & (kIrqDrainTimeout | kIrqDisabledDrop)) {
        bench.report().error(bench.time(), "delay %d: end %d IRQ_STATUS %02x with drain_timeout or disabled_drop",
                             delay, end, irq[end]);
      }
      std::vector<uint32_t> words = log_since(apb[end], pointer[end]);
      std::vector<uint32_t> drops = of_code(words, AGD_ERR_DISABLED_DROP);
      std::vector<uint32_t> timeouts = of_code(words, AGD_ERR_DRAIN_TIMEOUT);
      if (!drops.empty() || !timeouts.empty()) {
        bench.report().error(bench.time(), "delay %d: end %d logged%s", delay, end, hex_list(words).c_str());
      }
      if (!status[end].up) {
        bench.report().error(bench.time(), "delay %d: end %d link_up low (tx %d rx %d)", delay, end, status[end].tx,
                             status[end].rx);
      }
    }
    if (bench.monitor(0).map().contains(kCutLane) || bench.monitor(0).map().width != kNumLanes ||
        bench.monitor(0).map().epoch == epoch) {
      bench.report().error(bench.time(), "delay %d: A to B not repaired onto a spare without lane %d", delay,
                           kCutLane);
    }
    bench.channel(0).lane(kCutLane).set_fault(LaneFault::kNone);
  }

  apb[0].write_ok(AGD_DRAIN_CFG, AGD_DRAIN_CFG_RESET);
  bench.run(2000);
  return bench.finish(name);
}

int test_axi_disable_read(BenchOptions& options) { return axi_disable(options, "hazard_axi_disable_read", kRead); }
int test_axi_disable_write(BenchOptions& options) { return axi_disable(options, "hazard_axi_disable_write", kWrite); }

// PRBS ERRORS AT BRING-UP
// A burst of PRBS errors on lane a keeps it out of the first map, and one error on lane b leaves it
// in. Neither counts toward a failed mark, which counts from the direction entering ACTIVE, so a
// clean software retrain brings lane a back.
constexpr uint32_t kPrbsThreshold = 4;
constexpr uint32_t kPrbsClocks = 512;
constexpr int kBurstFlips = 13;
constexpr uint64_t kFlipSpacing = 25;
constexpr uint64_t kFlipLead = 20;  // plus the channel delay, so the first error reaches B well after lock
constexpr uint32_t kFlipBit = 1u << 10;

class PrbsBurst {
 public:
  PrbsBurst(Bench& bench, int burst_lane, int single_lane, int delay)
      : bench_(bench), burst_lane_(burst_lane), single_lane_(single_lane), delay_(delay) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  PrbsBurst(const PrbsBurst&) = delete;
  PrbsBurst& operator=(const PrbsBurst&) = delete;

  std::array<uint64_t, kEnds> train{};  // first cycle each end drove a lane valid
  uint64_t first = 0;
  uint64_t last = 0;
  int burst = 0;
  int single = 0;

 private:
  // B trains from its own PARAM completion and A's PRBS reaches it a channel delay after A starts,
  // so the burst starts from the later of the two
  void cycle() {
    uint64_t now = bench_.time();
    for (int end = 0; end < kEnds; end++) {
      if (!train[end] && !bench_.in_reset(end) && bench_.tx_valid(end)) train[end] = now;
    }
    if (!train[0] || !train[1] || burst == kBurstFlips) return;
    uint64_t start = std::max(train[0] + delay_, train[1]) + kFlipLead;
    if (now < start || (now - start) % kFlipSpacing != 0) return;
    bench_.channel(0).flip[burst_lane_] ^= kFlipBit;
    if (!burst) first = now;
    last = now;
    burst++;
    if (burst == kBurstFlips / 2 + 1) {
      bench_.channel(0).flip[single_lane_] ^= kFlipBit;
      single++;
    }
  }

  Bench& bench_;
  int burst_lane_;
  int single_lane_;
  uint64_t delay_;
};

int test_prbs_burst(BenchOptions& options) {
  const char* name = "hazard_prbs_burst";
  const int burst_lane = kSmall ? 2 : 5;
  const int single_lane = kSmall ? 6 : 9;
  Bench bench(options);
  ApbPair apb(bench);
  PrbsBurst errors(bench, burst_lane, single_lane, options.delay[0]);

  bench.reset_both(20);
  apb[1].write_ok(AGD_TRAIN_CFG, (kPrbsThreshold << AGD_TRAIN_CFG_LANE_THRESHOLD_SHIFT) | kPrbsClocks);
  if (!bench.wait_link_up(kBringUpCycles) || !registers_answer(bench, apb)) return bench.finish(name);
  std::printf("lanes valid at A from cycle %llu and at B from cycle %llu; %d flips on lane %d in cycles %llu to %llu, "
              "%d on lane %d, at A's pins\n", static_cast<unsigned long long>(errors.train[0]),
              static_cast<unsigned long long>(errors.train[1]), errors.burst, burst_lane,
              static_cast<unsigned long long>(errors.first), static_cast<unsigned long long>(errors.last),
              errors.single, single_lane);
  if (errors.burst != kBurstFlips || errors.single != 1) {
    bench.report().error(bench.time(), "setup: %d and %d flips placed, expected %d and 1", errors.burst, errors.single,
                         kBurstFlips);
  }

  // First map and the marks on entering ACTIVE
  uint32_t burst_count = apb[1].read_ok(AGD_LANE_ERR(burst_lane));
  uint32_t single_count = apb[1].read_ok(AGD_LANE_ERR(single_lane));
  uint64_t failed = failed_lanes(apb[1]);
  uint32_t irq = apb[1].read_ok(AGD_IRQ_STATUS);
  std::vector<uint32_t> words = log_since(apb[1], 0);
  std::printf("B at link up: LANE_ERR[%d] %u, LANE_ERR[%d] %u, LANE_FAILED %010llx, IRQ_STATUS %02x, log%s\n",
              burst_lane, burst_count, single_lane, single_count, static_cast<unsigned long long>(failed), irq,
              hex_list(words).c_str());
  if (burst_count < kBurstFlips || single_count == 0 || single_count > kPrbsThreshold) {
    bench.report().error(bench.time(), "setup: B counted %u PRBS errors on lane %d and %u on lane %d", burst_count,
                         burst_lane, single_count, single_lane);
  }
  check_map(bench, apb, lowest_mask({burst_lane}), "first map");
  if (failed || (irq & kIrqLaneFailed) || !of_code(words, AGD_ERR_LANE_FAILED).empty()) {
    bench.report().error(bench.time(), "B marked a lane failed for PRBS errors before ACTIVE: LANE_FAILED %010llx, "
                         "IRQ_STATUS %02x, log%s", static_cast<unsigned long long>(failed), irq,
                         hex_list(words).c_str());
  }

  // Clean software retrain at B
  bench.run(3000);
  int epoch = bench.monitor(0).map().epoch;
  apb[1].write_ok(AGD_CMD, kCmdRetrain);
  bool back = bench.run_until(
      [&] { return bench.monitor(0).carrying_flits() && bench.monitor(0).map().epoch != epoch; }, 40000);
  if (!back) {
    bench.report().error(bench.time(), "A to B not on a new map 40000 cycles after CMD retrain at B");
    return bench.finish(name);
  }
  bench.run(3000);
  check_map(bench, apb, lowest_mask({}), "after the retrain");
  failed = failed_lanes(apb[1]);
  irq = apb[1].read_ok(AGD_IRQ_STATUS);
  words = log_since(apb[1], 0);
  std::printf("B after the retrain: LANE_FAILED %010llx, IRQ_STATUS %02x, log%s\n",
              static_cast<unsigned long long>(failed), irq, hex_list(words).c_str());
  if (failed || (irq & kIrqLaneFailed) || !of_code(words, AGD_ERR_LANE_FAILED).empty()) {
    bench.report().error(bench.time(), "B shows a failed lane after a clean retrain: LANE_FAILED %010llx, "
                         "IRQ_STATUS %02x", static_cast<unsigned long long>(failed), irq);
  }

  apb[1].write_ok(AGD_TRAIN_CFG, AGD_TRAIN_CFG_RESET);
  bench.run(2000);
  return bench.finish(name);
}

// SECOND DIRECTION INTO LINK_DOWN
// B's receive direction goes down with cause 2. B's sideband then fails on a message whose ACK
// never comes, which takes B's transmit direction down with cause 3. That is a second LINK_DOWN
// event: link_down is raised again and logged with cause 3, while down_cause keeps the first.
constexpr int kLanesLeft = 7;
constexpr uint32_t kSbTimeout = 1300;
constexpr uint64_t kDownTimeout = 300000;

int test_second_down(BenchOptions& options) {
  const char* name = "hazard_second_down";
  Bench bench(options);
  ApbPair apb(bench);
  SidebandLog log(bench);
  if (!bring_up(bench, apb)) return bench.finish(name);
  bench.run(2000);
  for (int end = 0; end < kEnds; end++) apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
  uint32_t pointer = log_pointer(apb[1]);

  // Receive direction of B down with cause 2
  for (int lane = kLanesLeft; lane < kPhysLanes; lane++) bench.channel(0).lane(lane).set_fault(LaneFault::kCutLow);
  EndStatus status;
  bool down = bench.run_until(
      [&] {
        if (bench.time() % 500 != 0) return false;
        status = end_status(apb[1]);
        return status.rx == AGD_STATE_LINK_DOWN;
      },
      kDownTimeout);
  if (!down) {
    bench.report().error(bench.time(), "setup: B's receive direction not in LINK_DOWN with %d lanes left", kLanesLeft);
    return bench.finish(name);
  }
  bench.run(kSbSlot * 4);
  status = end_status(apb[1]);
  uint32_t irq = apb[1].read_ok(AGD_IRQ_STATUS);
  std::vector<uint32_t> downs = of_code(log_since(apb[1], pointer), AGD_ERR_LINK_DOWN);
  std::printf("B rx in LINK_DOWN by cycle %llu: tx %d rx %d down_cause %d, IRQ_STATUS %02x, code 3 entries%s\n",
              static_cast<unsigned long long>(bench.time()), status.tx, status.rx, status.cause, irq,
              hex_list(downs).c_str());
  uint32_t first_entry = AGD_ERR_LINK_DOWN | (AGD_DOWN_FEW_LANES << AGD_ERRLOG_DETAIL_SHIFT);
  if (status.cause != static_cast<int>(AGD_DOWN_FEW_LANES) || status.tx == AGD_STATE_LINK_DOWN ||
      !(irq & kIrqLinkDown) || downs.size() != 1 || downs[0] != first_entry) {
    bench.report().error(bench.time(), "setup: first LINK_DOWN at B with tx %d, cause %d, IRQ_STATUS %02x, code 3 "
                         "entries%s", status.tx, status.cause, irq, hex_list(downs).c_str());
  }
  if (!bench.run_until([&] { return log.idle(2 * kSbSlot); }, 20000)) {
    bench.report().error(bench.time(), "setup: sideband still busy before the cut");
  }

  // Sideband of B fails on its REMOTE read
  apb[1].write_ok(AGD_IRQ_STATUS, kIrqAll);
  pointer = log_pointer(apb[1]);
  uint32_t sb_cfg = (0u << AGD_SB_CFG_RETRY_MAX_SHIFT) | kSbTimeout;
  for (int end = 0; end < kEnds; end++) apb[end].write_ok(AGD_SB_CFG, sb_cfg);
  bench.sideband(0).set_cut(true);
  apb[1].set_limit(ApbPort::kRemoteLimit);
  ApbResult remote = apb[1].read(kRemoteBase + AGD_ID);
  apb[1].set_limit(ApbPort::kLocalLimit);
  bench.run(kSbSlot);

  status = end_status(apb[1]);
  irq = apb[1].read_ok(AGD_IRQ_STATUS);
  std::vector<uint32_t> words = log_since(apb[1], pointer);
  downs = of_code(words, AGD_ERR_LINK_DOWN);
  std::printf("REMOTE read at B set up in cycle %llu, %s in cycle %llu\n", static_cast<unsigned long long>(remote.start),
              apb_status_name(remote.status), static_cast<unsigned long long>(remote.end));
  std::printf("B after the sideband failure: tx %d rx %d down_cause %d link_up %d, IRQ_STATUS %02x, log%s\n", status.tx,
              status.rx, status.cause, status.up, irq, hex_list(words).c_str());
  if (!remote.error()) {
    bench.report().error(bench.time(), "REMOTE read at B ended with %s, expected PSLVERR", apb_status_name(remote.status));
  }
  if (status.tx != AGD_STATE_LINK_DOWN || status.rx != AGD_STATE_LINK_DOWN ||
      status.cause != static_cast<int>(AGD_DOWN_FEW_LANES) || status.up) {
    bench.report().error(bench.time(), "B tx %d rx %d down_cause %d link_up %d; expected both directions in LINK_DOWN "
                         "and cause %u", status.tx, status.rx, status.cause, status.up, AGD_DOWN_FEW_LANES);
  }
  if (!(irq & kIrqLinkDown)) {
    bench.report().error(bench.time(), "B IRQ_STATUS %02x, link_down not set for the transmit direction", irq);
  }
  uint32_t second_entry = AGD_ERR_LINK_DOWN | (AGD_DOWN_SIDEBAND << AGD_ERRLOG_DETAIL_SHIFT);
  if (downs.size() != 1 || downs[0] != second_entry) {
    bench.report().error(bench.time(), "B logged code 3 entries%s after the sideband failure, expected %08x",
                         hex_list(downs).c_str(), second_entry);
  }

  // Reset both, so that the bench can drain
  bench.sideband(0).set_cut(false);
  for (int lane = kLanesLeft; lane < kPhysLanes; lane++) bench.channel(0).lane(lane).set_fault(LaneFault::kNone);
  if (!bring_up(bench, apb)) return bench.finish(name);
  bench.run(3000);
  return bench.finish(name);
}

}  // namespace

LinkTestEntry hazard_fast_cap_zero_entry("hazard_fast_cap_zero", test_fast_cap_zero);
LinkTestEntry hazard_axi_disable_read_entry("hazard_axi_disable_read", test_axi_disable_read);
LinkTestEntry hazard_axi_disable_write_entry("hazard_axi_disable_write", test_axi_disable_write);
LinkTestEntry hazard_prbs_burst_entry("hazard_prbs_burst", test_prbs_burst);
LinkTestEntry hazard_second_down_entry("hazard_second_down", test_second_down);

}  // namespace agd
