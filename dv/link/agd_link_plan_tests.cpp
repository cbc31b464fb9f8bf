#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_link_sideband_log.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr int kStream = 4;
constexpr uint64_t kBringUpCycles = 60000;
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

// Every source quiet and every sink open, so that single flits can be followed
void traffic_off(Bench& bench) {
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).enabled = false;
    bench.sinks_open(end);
  }
}

void traffic_on(Bench& bench) {
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) {
      bench.source(end, port).enabled = true;
      bench.source(end, port).gap = 0.3;
    }
  }
}

struct LinkStatus {
  int tx = 0;
  int rx = 0;
  bool up = false;
  int cause = 0;
  bool down() const { return tx == AGD_STATE_LINK_DOWN && rx == AGD_STATE_LINK_DOWN; }
};

LinkStatus link_status(ApbPort& port) {
  uint32_t value = port.read_ok(AGD_STATUS);
  LinkStatus status;
  status.tx = static_cast<int>(field(value, AGD_STATUS_TX_STATE_MASK, AGD_STATUS_TX_STATE_SHIFT));
  status.rx = static_cast<int>(field(value, AGD_STATUS_RX_STATE_MASK, AGD_STATUS_RX_STATE_SHIFT));
  status.up = value & AGD_STATUS_LINK_UP_MASK;
  status.cause = static_cast<int>(field(value, AGD_STATUS_DOWN_CAUSE_MASK, AGD_STATUS_DOWN_CAUSE_SHIFT));
  return status;
}

// Polls both ends until both directions of each are in LINK_DOWN
bool wait_down(Bench& bench, ApbPair& apb, uint64_t timeout) {
  uint64_t start = bench.time();
  while (bench.time() - start < timeout) {
    if (link_status(apb[0]).down() && link_status(apb[1]).down()) return true;
    bench.run(200);
  }
  return false;
}

// Lowest usable lanes of a map that leaves out the lanes given
uint64_t lowest_mask(const std::vector<int>& excluded, int width = kNumLanes) {
  uint64_t mask = 0;
  int taken = 0;
  for (int lane = 0; lane < kPhysLanes && taken < width; lane++) {
    if (std::find(excluded.begin(), excluded.end(), lane) != excluded.end()) continue;
    mask |= 1ull << lane;
    taken++;
  }
  return mask;
}

void check_map(Bench& bench, int transmitter, const std::vector<int>& excluded, const char* when,
               int width = kNumLanes) {
  const LaneMap& map = bench.monitor(transmitter).map();
  uint64_t expected = lowest_mask(excluded, width);
  if (map.width != width || map.mask != expected) {
    bench.report().error(bench.time(), "%s: end %d transmits x%d on mask %010llx, expected x%d on %010llx", when,
                         transmitter, map.width, static_cast<unsigned long long>(map.mask), width,
                         static_cast<unsigned long long>(expected));
  }
}

// ERROR LOG
// Word 0 of every entry written since the pointer given
std::vector<uint32_t> log_since(ApbPort& port, uint32_t pointer) {
  std::vector<uint32_t> words;
  uint32_t next = port.read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
  for (uint32_t index = pointer; index != next; index = (index + 1) % AGD_ERRLOG_ENTRIES) {
    words.push_back(port.read_ok(AGD_ERRLOG_CODE(index)));
  }
  return words;
}

uint32_t log_pointer(ApbPort& port) { return port.read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK; }

uint32_t log_word(uint32_t code, uint32_t lane, uint32_t detail) {
  return code | (lane << AGD_ERRLOG_LANE_SHIFT) | (detail << AGD_ERRLOG_DETAIL_SHIFT);
}

// Expects exactly the entries given, in any order
void check_log(Bench& bench, int end, const std::vector<uint32_t>& words, std::vector<uint32_t> expected,
               const char* when) {
  std::vector<uint32_t> sorted = words;
  std::sort(sorted.begin(), sorted.end());
  std::sort(expected.begin(), expected.end());
  if (sorted == expected) return;
  bench.report().error(bench.time(), "%s: end %d logged%s, expected%s", when, end, hex_list(words).c_str(),
                       hex_list(expected).c_str());
}

// QUIET PINS
// While the link is not up, no coherence or stream port may take a message and no lane may carry a
// word. Counted by cycle and end.
class QuietWatch {
 public:
  explicit QuietWatch(Bench& bench) : bench_(bench) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  QuietWatch(const QuietWatch&) = delete;
  QuietWatch& operator=(const QuietWatch&) = delete;

  bool armed = false;

  void check(const char* when) {
    for (int end = 0; end < kEnds; end++) {
      if (ready_[end] || valid_[end]) {
        bench_.report().error(bench_.time(), "%s: end %d had a port ready in %llu cycles (first %llu) and lane valids in "
                              "%llu cycles (first %llu) while the link was not up", when, end,
                              static_cast<unsigned long long>(ready_[end]), static_cast<unsigned long long>(first_ready_[end]),
                              static_cast<unsigned long long>(valid_[end]), static_cast<unsigned long long>(first_valid_[end]));
      }
      ready_[end] = 0;
      valid_[end] = 0;
    }
  }

 private:
  void cycle() {
    if (!armed) return;
    uint64_t now = bench_.time() - 1;
    for (int end = 0; end < kEnds; end++) {
      if (bench_.in_reset(end)) continue;
      bool ready = false;
      for (int port = 0; port < kPortVcs; port++) ready = ready || bench_.tx_ready(end, port);
      if (ready && ready_[end]++ == 0) first_ready_[end] = now;
      if (bench_.tx_valid(end) && valid_[end]++ == 0) first_valid_[end] = now;
    }
  }

  Bench& bench_;
  std::array<uint64_t, kEnds> ready_{};
  std::array<uint64_t, kEnds> valid_{};
  std::array<uint64_t, kEnds> first_ready_{};
  std::array<uint64_t, kEnds> first_valid_{};
};

// DUPLICATES AND REPLAYS
// With A's replay timeout below the round trip, the timer resends every flit of A before its ACK
// can return. The first copy crossed the same clean lanes earlier and was accepted, so every later
// copy reaches B behind its expected seq and is dropped as a duplicate: B's DUPLICATES must equal
// the resent copies at A's pins, and A's REPLAYS the runs of them. Bursts are short enough that a
// replay ends long before the timer can expire again, so every run at the pins is one replay.
constexpr uint32_t kShortReplayTimeout = 100;

int test_duplicates(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_duplicates");

  traffic_off(bench);
  Source& stream = bench.source(0, kStream);
  stream.enabled = true;
  stream.gap = 1.0;
  bench.run(3000);
  bool quiet = bench.run_until([&] { return bench.checker().last_seq(0) == bench.checker().acked_seq(0); }, 5000);
  if (!quiet) bench.report().error(bench.time(), "setup: flits of A still unacknowledged on a quiet link");

  const uint32_t counters[] = {AGD_DUPLICATES, AGD_REPLAYS,           AGD_NAKS,
                               AGD_CRC_ERRORS, AGD_ACK_OUT_OF_WINDOW, AGD_RETRAINS};
  for (int end = 0; end < kEnds; end++) {
    for (uint32_t counter : counters) apb[end].read_ok(counter);
  }
  uint64_t steps = bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps;
  uint32_t replay_cfg = (AGD_REPLAY_CFG_RESET & ~AGD_REPLAY_CFG_TIMEOUT_MASK) | kShortReplayTimeout;
  apb[0].write_ok(AGD_REPLAY_CFG, replay_cfg);

  uint64_t first_copies = 0;
  uint64_t copies = 0;
  uint64_t runs = 0;
  int previous = -1;
  bool previous_first = true;
  bool watching = true;
  bench.checker().sequenced_listeners.push_back([&](const FlitSeen& seen, bool first) {
    if (!watching || seen.end != 0) return;
    int seq = seen.trailer.seq;
    if (first) {
      first_copies++;
    } else {
      copies++;
      int ahead = previous < 0 ? 0 : seq_diff(seq, previous);
      if (previous_first || ahead == 0 || ahead > kSeqWindow) runs++;
    }
    previous = seq;
    previous_first = first;
  });

  // Lone beats, each in a flit of its own
  constexpr int kLone = 30;
  for (int round = 0; round < kLone; round++) {
    stream.present_once = true;
    bench.run(600 + bench.rng()() % 64);
  }

  // Short bursts: a few flits back to back
  const uint64_t burst = kSmall ? 6 : 12;
  for (int round = 0; round < 10; round++) {
    uint64_t accepted = bench.model().accepted[0][kVcStream];
    stream.gap = 0.0;
    bench.run_until([&] { return bench.model().accepted[0][kVcStream] >= accepted + burst; }, 2000);
    stream.gap = 1.0;
    bench.run(1200 + bench.rng()() % 64);
  }
  bench.run(2000);
  watching = false;

  uint32_t duplicates = apb[1].read_ok(AGD_DUPLICATES);
  uint32_t naks = apb[1].read_ok(AGD_NAKS);
  uint32_t crc_errors = apb[1].read_ok(AGD_CRC_ERRORS);
  uint32_t far_replays = apb[1].read_ok(AGD_REPLAYS);
  uint32_t replays = apb[0].read_ok(AGD_REPLAYS);
  uint32_t near_duplicates = apb[0].read_ok(AGD_DUPLICATES);
  uint32_t out_of_window = apb[0].read_ok(AGD_ACK_OUT_OF_WINDOW);
  std::array<uint32_t, kEnds> retrains{apb[0].read_ok(AGD_RETRAINS), apb[1].read_ok(AGD_RETRAINS)};
  uint64_t steps_now = bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps;
  std::printf("A's pins: %llu new flits, %llu copies in %llu runs; B: DUPLICATES %u, NAKS %u, CRC_ERRORS %u, REPLAYS %u; "
              "A: REPLAYS %u, DUPLICATES %u, ACK_OUT_OF_WINDOW %u; RETRAINS %u and %u\n",
              static_cast<unsigned long long>(first_copies), static_cast<unsigned long long>(copies),
              static_cast<unsigned long long>(runs), duplicates, naks, crc_errors, far_replays, replays,
              near_duplicates, out_of_window, retrains[0], retrains[1]);
  if (runs < static_cast<uint64_t>(kLone)) {
    bench.report().error(bench.time(), "setup: %llu replay runs at A's pins for %d lone flits, each must be resent by "
                         "the timer", static_cast<unsigned long long>(runs), kLone);
  }
  if (duplicates != copies) {
    bench.report().error(bench.time(), "B's DUPLICATES %u, %llu copies of accepted flits reached it", duplicates,
                         static_cast<unsigned long long>(copies));
  }
  if (replays != runs) {
    bench.report().error(bench.time(), "A's REPLAYS %u, %llu replays at its pins", replays,
                         static_cast<unsigned long long>(runs));
  }
  if (naks || crc_errors || far_replays || near_duplicates || out_of_window) {
    bench.report().error(bench.time(), "duplicates counted as errors: B's NAKS %u, CRC_ERRORS %u, REPLAYS %u; A's "
                         "DUPLICATES %u, ACK_OUT_OF_WINDOW %u", naks, crc_errors, far_replays, near_duplicates,
                         out_of_window);
  }
  if (retrains[0] || retrains[1] || steps_now != steps) {
    bench.report().error(bench.time(), "a direction retrained under timer replays (RETRAINS %u and %u)", retrains[0],
                         retrains[1]);
  }

  apb[0].write_ok(AGD_REPLAY_CFG, AGD_REPLAY_CFG_RESET);
  traffic_on(bench);
  bench.run(3000);
  return bench.finish("plan_duplicates");
}

// REPLAY ESCALATION
// With the replay timeout below the round trip, a lone flit of A sees expiries without ACK progress.
// An expiry that finds the escalation limit already counted requests a retrain of A's transmit
// direction with cause 1: at the second expiry with a limit of 1, at the first with 0. A sends its
// retrain rows with cause 1, B retrains its receive direction on them, and each end counts and logs
// one retrain of cause 1. The reset values come back before the direction resumes.
int test_replay_escalation(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_replay_escalation");
  traffic_off(bench);
  Source& stream = bench.source(0, kStream);
  stream.enabled = true;
  stream.gap = 1.0;
  bench.run(3000);

  uint64_t copies = 0;
  bool counting = false;
  bench.checker().sequenced_listeners.push_back([&](const FlitSeen& seen, bool first) {
    if (counting && seen.end == 0 && !first) copies++;
  });

  constexpr uint32_t kReplayCause = 1;
  for (uint32_t escalate : {1u, 0u}) {
    char name[32];
    std::snprintf(name, sizeof name, "escalation limit %u", escalate);
    std::array<uint32_t, kEnds> pointer{};
    for (int end = 0; end < kEnds; end++) {
      apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
      apb[end].read_ok(AGD_RETRAINS);
      pointer[end] = log_pointer(apb[end]);
    }
    uint64_t steps_a = bench.monitor(0).epoch_steps;
    uint64_t steps_b = bench.monitor(1).epoch_steps;
    uint64_t rows = bench.monitor(0).retrain_rows;
    uint32_t replay_cfg = (AGD_REPLAY_CFG_RESET & ~(AGD_REPLAY_CFG_TIMEOUT_MASK | AGD_REPLAY_CFG_ESCALATE_MASK)) |
                          (escalate << AGD_REPLAY_CFG_ESCALATE_SHIFT) | kShortReplayTimeout;
    apb[0].write_ok(AGD_REPLAY_CFG, replay_cfg);
    copies = 0;
    counting = true;
    stream.present_once = true;
    bool retrained = bench.run_until([&] { return bench.monitor(0).retrain_rows != rows; }, 5000);
    counting = false;
    apb[0].write_ok(AGD_REPLAY_CFG, AGD_REPLAY_CFG_RESET);
    std::printf("%s: retrain rows at A's pins %s, cause %d, %llu copies before them\n", name,
                retrained ? "seen" : "not seen", bench.monitor(0).last_retrain_cause,
                static_cast<unsigned long long>(copies));
    if (!retrained || bench.monitor(0).last_retrain_cause != static_cast<int>(kReplayCause)) {
      bench.report().error(bench.time(), "%s: no retrain rows of cause 1 from A for a flit never acknowledged in time",
                           name);
    }
    if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("plan_replay_escalation");
    bench.run(3000);

    std::array<uint32_t, kEnds> retrains{apb[0].read_ok(AGD_RETRAINS), apb[1].read_ok(AGD_RETRAINS)};
    std::array<uint32_t, kEnds> irq{apb[0].read_ok(AGD_IRQ_STATUS), apb[1].read_ok(AGD_IRQ_STATUS)};
    std::printf("%s: RETRAINS %u and %u, IRQ_STATUS %02x and %02x, map steps %llu and %llu\n", name, retrains[0],
                retrains[1], irq[0], irq[1], static_cast<unsigned long long>(bench.monitor(0).epoch_steps - steps_a),
                static_cast<unsigned long long>(bench.monitor(1).epoch_steps - steps_b));
    if (retrains[0] != 1 || retrains[1] != 1 || !(irq[0] & kIrqRetrain) || !(irq[1] & kIrqRetrain) ||
        bench.monitor(0).epoch_steps != steps_a + 1 || bench.monitor(1).epoch_steps != steps_b) {
      bench.report().error(bench.time(), "%s: RETRAINS %u and %u, IRQ_STATUS %02x and %02x; expected one retrain of A "
                           "to B", name, retrains[0], retrains[1], irq[0], irq[1]);
    }
    for (int end = 0; end < kEnds; end++) {
      check_log(bench, end, log_since(apb[end], pointer[end]), {log_word(AGD_ERR_RETRAIN, 0, kReplayCause)}, name);
    }
  }
  traffic_on(bench);
  bench.run(3000);
  return bench.finish("plan_replay_escalation");
}

// POISON REQUESTS HELD, MERGED AND CANCELLED
// A poison request waits for the first transmission of the next new sequenced flit, so on a quiet
// link three CMD poison writes poison nothing until A sends a beat, and then exactly that flit, the
// seq after the last one sent. A request taken after the poisoned flit has started poisons the next
// new flit. A link reset cancels a held request. The monitor allows exactly the poisoned flits
// expected, so any other bad CRC at A's pins fails the test.
int test_poison_hold(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_poison_hold");
  traffic_off(bench);
  Source& stream = bench.source(0, kStream);
  stream.enabled = true;
  stream.gap = 1.0;
  bench.run(3000);

  std::vector<int> poisoned;
  bench.monitor(0).on_flit.push_back([&](const FlitSeen& seen) {
    if (seen.poisoned) poisoned.push_back(seen.trailer.seq);
  });
  auto send_beat = [&] {
    uint64_t delivered = bench.model().delivered[1][kVcStream];
    stream.present_once = true;
    bool arrived = bench.run_until([&] { return bench.model().delivered[1][kVcStream] > delivered; }, 5000);
    if (!arrived) bench.report().error(bench.time(), "a lone stream beat of A did not arrive");
    bench.run(1000);
  };

  // Held on a quiet link, three requests merged into one
  apb[1].read_ok(AGD_CRC_ERRORS);
  bench.monitor(0).bad_crc_allowed = 1;
  int next_seq = seq_add(bench.checker().last_seq(0), 1);
  for (int write = 0; write < 3; write++) apb[0].write_ok(AGD_CMD, kCmdPoison);
  bench.run(3000);
  size_t early = poisoned.size();
  send_beat();
  uint32_t errors = apb[1].read_ok(AGD_CRC_ERRORS);
  std::printf("three requests on a quiet link: %zu poisoned flits before the beat, seqs", early);
  for (int seq : poisoned) std::printf(" %d", seq);
  std::printf(" (next new seq %d), B's CRC_ERRORS %u\n", next_seq, errors);
  if (early || poisoned.size() != 1 || poisoned[0] != next_seq || errors != 1) {
    bench.report().error(bench.time(), "three merged requests on a quiet link: %zu poisoned flits (%zu before any new "
                         "flit), B counts %u; expected one, seq %d, and 1", poisoned.size(), early, errors, next_seq);
  }

  // A second request after the first flit has started poisons the next new flit
  poisoned.clear();
  bench.monitor(0).bad_crc_allowed = 2;
  apb[0].write_ok(AGD_CMD, kCmdPoison);
  send_beat();
  int first_seq = bench.checker().last_seq(0);
  apb[0].write_ok(AGD_CMD, kCmdPoison);
  send_beat();
  int second_seq = bench.checker().last_seq(0);
  errors = apb[1].read_ok(AGD_CRC_ERRORS);
  std::printf("two requests, one per flit: poisoned seqs");
  for (int seq : poisoned) std::printf(" %d", seq);
  std::printf(" (new seqs %d and %d), B's CRC_ERRORS %u\n", first_seq, second_seq, errors);
  if (poisoned != std::vector<int>{first_seq, second_seq} || errors != 2) {
    bench.report().error(bench.time(), "two requests one flit apart: %zu poisoned flits, B counts %u; expected seqs %d "
                         "and %d, and 2", poisoned.size(), errors, first_seq, second_seq);
  }

  // A link reset drops a held request
  poisoned.clear();
  bench.monitor(0).bad_crc_allowed = 0;
  apb[0].write_ok(AGD_CMD, kCmdPoison);
  bench.run(500);
  bench.set_reset(1, true);
  bench.run(40);
  bench.set_reset(1, false);
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("plan_poison_hold");
  bench.run(2000);
  for (int beat = 0; beat < 3; beat++) send_beat();
  errors = apb[1].read_ok(AGD_CRC_ERRORS);
  std::printf("request held across a reset of B: %zu poisoned flits, B's CRC_ERRORS %u\n", poisoned.size(), errors);
  if (!poisoned.empty() || errors) {
    bench.report().error(bench.time(), "a request held at a link reset poisoned %zu flits, B counts %u", poisoned.size(),
                         errors);
  }

  traffic_on(bench);
  bench.run(3000);
  return bench.finish("plan_poison_hold");
}

// SIDEBAND MESSAGE ORDER
// One message is in flight at a time, and queued messages go out link manager first, then
// configuration, then register access. A queues three at once behind a message in flight: a CFG
// propose in flight with a RETRAIN and a register read queued, then a RETRAIN in flight with a CFG
// propose and a register read queued. The register read must leave last in both rounds. MAP
// messages of the retrain may come in between, as they belong to the link manager too.

int test_sideband_order(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  SidebandLog log(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_sideband_order");
  bench.run(3000);

  for (int round = 0; round < 2; round++) {
    bool commit_first = round == 0;
    size_t from = log.frames[0].size();
    tracker.expect_commit(kStacksAll);
    if (commit_first) {
      apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
      apb[0].write_ok(AGD_CMD, kCmdRetrain);
    } else {
      apb[0].write_ok(AGD_CMD, kCmdRetrain);
      apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
    }
    apb[0].set_limit(ApbPort::kRemoteLimit);
    ApbResult read = apb[0].read(kRemoteBase + AGD_ID);
    apb[0].set_limit(ApbPort::kLocalLimit);
    if (!read.ok() || read.data != kIdValue) {
      bench.report().error(bench.time(), "round %d: remote ID read ended with %s, 0x%08x", round,
                           apb_status_name(read.status), read.data);
    }
    if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("plan_sideband_order");
    bench.run(3000);

    std::vector<SbFrame> sent;
    std::string order;
    for (size_t i = from; i < log.frames[0].size(); i++) {
      if (log.frames[0][i].type() == kSbAck) continue;
      sent.push_back(log.frames[0][i]);
      order += std::string(" ") + sb_name(log.frames[0][i].type());
    }
    std::printf("round %d (%s first): A sent%s\n", round, commit_first ? "COMMIT" : "CMD retrain", order.c_str());
    int first = commit_first ? kSbCfgPropose : kSbRetrain;
    int second = commit_first ? kSbRetrain : kSbCfgPropose;
    bool ok = sent.size() >= 3 && sent[0].type() == first;
    size_t at = 1;
    while (ok && at < sent.size() && (sent[at].type() == kSbMap || sent[at].type() == kSbRetrain) && sent[at].type() != second) {
      at++;
    }
    ok = ok && at < sent.size() && sent[at].type() == second;
    size_t reads = 0;
    for (size_t i = 0; i < sent.size(); i++) {
      if (sent[i].type() != kSbRegRead) continue;
      reads++;
      ok = ok && i > at;
    }
    if (!ok || reads != 1) {
      bench.report().error(bench.time(), "round %d: A sent%s; expected %s, then %s before the register read", round,
                           order.c_str(), sb_name(first), sb_name(second));
    }
  }
  bench.run(2000);
  return bench.finish("plan_sideband_order");
}

// RESPONSE AHEAD OF REQUEST
// An end sends its own register responses ahead of its own register requests. A's CFG propose is
// in flight when A queues a remote read and B's remote read of A arrives, so once the propose is
// acknowledged A holds a response and a request of the same client: the response must leave first.

int test_response_first(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  SidebandLog log(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_response_first");
  bench.run(3000);

  for (int round = 0; round < 3; round++) {
    size_t from = log.frames[0].size();
    uint64_t round_start = bench.time();
    tracker.expect_commit(kStacksAll);
    apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
    bench.run(static_cast<uint64_t>(round) * 100);
    std::printf("round %d: COMMIT at A from cycle %llu, remote reads at both ends from cycle %llu\n", round,
                static_cast<unsigned long long>(round_start), static_cast<unsigned long long>(bench.time()));
    for (int end = 0; end < kEnds; end++) {
      apb[end].set_limit(ApbPort::kRemoteLimit);
      apb[end].start(kRemoteBase + AGD_ID, false);
    }
    apb_both(bench, apb[0], apb[1]);
    for (int end = 0; end < kEnds; end++) {
      apb[end].set_limit(ApbPort::kLocalLimit);
      const ApbResult& read = apb[end].result();
      if (!read.ok() || read.data != kIdValue) {
        bench.report().error(bench.time(), "round %d: end %d remote ID read ended with %s, 0x%08x", round, end,
                             apb_status_name(read.status), read.data);
      }
    }
    bench.run(3000);

    std::string order;
    int response = -1;
    int request = -1;
    int index = 0;
    for (size_t i = from; i < log.frames[0].size(); i++) {
      int type = log.frames[0][i].type();
      if (type == kSbAck) continue;
      order += std::string(" ") + sb_name(type);
      if (type == kSbRegResponse && response < 0) response = index;
      if (type == kSbRegRead && request < 0) request = index;
      index++;
    }
    std::printf("round %d: A sent%s\n", round, order.c_str());
    for (int end = 0; end < kEnds; end++) {
      for (const SbFrame& frame : log.frames[end]) {
        if (frame.start < round_start) continue;
        std::printf("round %d: end %d %s tag %d from cycle %llu to %llu\n", round, end, sb_name(frame.type()),
                    frame.type() == kSbAck ? static_cast<int>(frame.bits(3, 0)) : frame.tag(),
                    static_cast<unsigned long long>(frame.start), static_cast<unsigned long long>(frame.finish));
      }
    }
    if (response < 0 || request < 0 || response > request) {
      bench.report().error(bench.time(), "round %d: A sent%s; expected its register response ahead of its register read",
                           round, order.c_str());
    }
  }
  bench.run(2000);
  return bench.finish("plan_response_first");
}

// STALE REMOTE RESPONSE
// B's response to A's remote read, renumbered on the wire with a good CRC-8, is dropped, and the
// read ends with PSLVERR at 4 x SB_CFG.timeout. Then B's response to a remote read of ID is dropped
// on the wire four times, so B sends it a fifth time long after that access timed out as well. A's
// next access reads FAST_CAP (9 at B) while the old response is still on its way: the response
// carries the old access number and must be dropped, so the access returns 9 or, if B drops the
// request because it is still answering the first, times out in the same way. A last read returns 9.
constexpr uint64_t kRemoteTimeout = 4 * 1600;  // SB_CFG.timeout at reset

int test_stale_response(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  SidebandLog log(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_stale_response");
  apb[1].write_ok(AGD_FAST_CAP, 9);
  bench.run(2000);
  apb[0].write_ok(AGD_IRQ_STATUS, kIrqAll);
  uint32_t pointer = log_pointer(apb[0]);

  // A response with another access number, otherwise good, is dropped as well
  apb[0].set_limit(ApbPort::kRemoteLimit);
  bench.sideband(1).rewrite_type = kSbRegResponse;
  bench.sideband(1).rewrite_mask = 1ull << (8 + 48);
  ApbResult renumbered = apb[0].read(kRemoteBase + AGD_ID);
  bench.sideband(1).rewrite_type = -1;
  uint64_t renumbered_expected = renumbered.start + 1 + kRemoteTimeout + 2;
  std::printf("access with its response renumbered on the wire (%llu frames): setup in cycle %llu, %s in cycle %llu\n",
              static_cast<unsigned long long>(bench.sideband(1).frames_rewritten),
              static_cast<unsigned long long>(renumbered.start), apb_status_name(renumbered.status),
              static_cast<unsigned long long>(renumbered.end));
  if (!renumbered.error() || renumbered.end != renumbered_expected || bench.sideband(1).frames_rewritten != 1) {
    bench.report().error(bench.time(), "access whose response carries another number ended with %s in cycle %llu, "
                         "expected PSLVERR in cycle %llu", apb_status_name(renumbered.status),
                         static_cast<unsigned long long>(renumbered.end),
                         static_cast<unsigned long long>(renumbered_expected));
  }
  bench.run(3000);

  int drops_left = 4;
  bench.on_cycle.push_back([&] {
    if (drops_left > 0 && bench.sideband(1).drop_type < 0) {
      bench.sideband(1).drop_type = kSbRegResponse;
      drops_left--;
    }
  });
  ApbResult first = apb[0].read(kRemoteBase + AGD_ID);
  ApbResult second = apb[0].read(kRemoteBase + AGD_FAST_CAP);
  bench.run(3000);
  ApbResult third = apb[0].read(kRemoteBase + AGD_FAST_CAP);
  apb[0].set_limit(ApbPort::kLocalLimit);

  std::vector<SbFrame> responses = log.of(1, kSbRegResponse);
  std::printf("B sent %zu register responses (%llu dropped on the wire)", responses.size(),
              static_cast<unsigned long long>(bench.sideband(1).frames_dropped));
  for (const SbFrame& frame : responses) {
    std::printf(", access %llu data %08llx ending in cycle %llu", static_cast<unsigned long long>(frame.bits(51, 48)),
                static_cast<unsigned long long>(frame.bits(31, 0)), static_cast<unsigned long long>(frame.finish));
  }
  std::printf("\n");
  const ApbResult* reads[] = {&first, &second, &third};
  for (int i = 0; i < 3; i++) {
    std::printf("access %d: setup in cycle %llu, %s in cycle %llu (%llu cycles), data 0x%08x\n", i + 1,
                static_cast<unsigned long long>(reads[i]->start), apb_status_name(reads[i]->status),
                static_cast<unsigned long long>(reads[i]->end),
                static_cast<unsigned long long>(reads[i]->end - reads[i]->start), reads[i]->data);
  }

  uint64_t first_expected = first.start + 1 + kRemoteTimeout + 2;
  if (!first.error() || first.end != first_expected) {
    bench.report().error(bench.time(), "first access ended with %s in cycle %llu, expected PSLVERR in cycle %llu",
                         apb_status_name(first.status), static_cast<unsigned long long>(first.end),
                         static_cast<unsigned long long>(first_expected));
  }
  uint64_t second_timeout = second.start + 1 + kRemoteTimeout + 2;
  bool second_ok = (second.ok() && second.data == 9) || (second.error() && second.end == second_timeout);
  if (!second_ok) {
    bench.report().error(bench.time(), "second access ended with %s in cycle %llu with data 0x%08x; expected FAST_CAP "
                         "9, or PSLVERR in cycle %llu", apb_status_name(second.status),
                         static_cast<unsigned long long>(second.end), second.data,
                         static_cast<unsigned long long>(second_timeout));
  }
  if (!third.ok() || third.data != 9) {
    bench.report().error(bench.time(), "third access ended with %s, data 0x%08x; expected FAST_CAP 9",
                         apb_status_name(third.status), third.data);
  }
  uint32_t irq = apb[0].read_ok(AGD_IRQ_STATUS);
  std::vector<uint32_t> words = log_since(apb[0], pointer);
  size_t timeouts = second.error() ? 3 : 2;
  if (!(irq & kIrqRemoteTimeout) || words != std::vector<uint32_t>(timeouts, AGD_ERR_REMOTE_TIMEOUT)) {
    bench.report().error(bench.time(), "IRQ_STATUS %02x, log%s; expected remote_timeout and %zu code 8 entries", irq,
                         hex_list(words).c_str(), timeouts);
  }
  if (bench.sideband(1).frames_dropped != 4) {
    bench.report().error(bench.time(), "setup: %llu responses dropped on the wire",
                         static_cast<unsigned long long>(bench.sideband(1).frames_dropped));
  }
  apb[1].write_ok(AGD_FAST_CAP, AGD_FAST_CAP_RESET);
  bench.run(2000);
  return bench.finish("plan_stale_response");
}

// MESSAGE CANCELLED BY A LINK RESET
// A's remote read is on the sideband when B is reset, so A sends it again every timeout. B is let go
// so that the third copy starts about 26 cycles after B's HELLO reaches A's sb_rx, before A has read
// its type bits, and is still on the wire when the HELLO arrives. The link reset at A cancels the
// message: the copy on the wire ends with a stop bit of 1, so it is no good frame, no copy follows,
// and the access ends with PSLVERR before the remote timeout, without remote_timeout.
int test_link_reset_cancel(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  SidebandLog log(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_link_reset_cancel");
  bench.run(3000);
  apb[0].write_ok(AGD_IRQ_STATUS, kIrqAll);

  size_t from = log.frames[0].size();
  apb[0].set_limit(ApbPort::kRemoteLimit);
  apb[0].start(kRemoteBase + AGD_ID, false);
  bench.run_until([&] { return log.starts[0] > from; }, 2000);
  bench.set_reset(1, true);

  auto copies = [&] {
    std::vector<SbFrame> found;
    for (size_t i = from; i < log.frames[0].size(); i++) {
      if (log.frames[0][i].type() == kSbRegRead) found.push_back(log.frames[0][i]);
    }
    return found;
  };

  // B's first frame starts about a slot after it leaves reset and reaches A one frame later
  bench.run_until([&] { return copies().size() >= 2; }, 10000);
  std::vector<SbFrame> sent = copies();
  bool released = false;
  uint64_t cancel_target = 0;
  if (sent.size() == 2) {
    uint64_t gap = sent[1].start - sent[0].finish;
    uint64_t third = sent[1].finish + gap;
    cancel_target = third + kSbFrameClocks - 20;
    uint64_t release = cancel_target - (kSbSlot + kSbFrameClocks + 8);
    released = bench.run_until([&] { return bench.time() >= release; }, 10000);
  }
  if (!released) {
    bench.report().error(bench.time(), "setup: %zu copies of A's register read while B is in reset", sent.size());
    return bench.finish("plan_link_reset_cancel");
  }
  bench.set_reset(1, false);
  bench.run_until([&] { return !apb[0].busy(); }, ApbPort::kRemoteLimit);
  apb[0].set_limit(ApbPort::kLocalLimit);
  ApbResult read = apb[0].result();
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("plan_link_reset_cancel");
  bench.run(5000);

  sent = copies();
  std::printf("A's register read sent %zu times:", sent.size());
  for (const SbFrame& frame : sent) {
    std::printf(" cycles %llu to %llu (%s, stop bit %d)", static_cast<unsigned long long>(frame.start),
                static_cast<unsigned long long>(frame.finish), frame.good() ? "good" : "bad", frame.stop);
  }
  std::printf("; B's HELLO due at A near cycle %llu; the access ended with %s in cycle %llu, %llu after its setup\n",
              static_cast<unsigned long long>(cancel_target), apb_status_name(read.status),
              static_cast<unsigned long long>(read.end), static_cast<unsigned long long>(read.end - read.start));
  uint32_t irq = apb[0].read_ok(AGD_IRQ_STATUS);
  bool cut = sent.size() == 3 && sent[0].good() && sent[1].good() && !sent[2].good();
  if (!cut) {
    bench.report().error(bench.time(), "A sent its register read %zu times; expected two good copies and a third cut "
                         "by the link reset", sent.size());
  }
  if (!read.error() || read.end >= read.start + 1 + kRemoteTimeout + 2 || (irq & kIrqRemoteTimeout)) {
    bench.report().error(bench.time(), "the remote read cancelled by the link reset ended with %s after %llu cycles, "
                         "IRQ_STATUS %02x", apb_status_name(read.status),
                         static_cast<unsigned long long>(read.end - read.start), irq);
  }
  return bench.finish("plan_link_reset_cancel");
}

// LANE ERROR THRESHOLD
// B's threshold is lowered to 5. One marker word of a lane of A's map is hit in each of five marker
// runs: the count is not above the threshold and nothing happens. The sixth marks the lane failed
// and retrains A to B alone without it. After a clear, five hits, a software retrain and five more
// hits leave the lane in, because the count restarts when the direction enters ACTIVE; the sixth
// hit of that period fails it again. LANE_ERR is read only before the first hit of a count and
// after a failure, so that no clearing read falls inside a count, and it then holds every hit.
constexpr uint32_t kThreshold = 5;
constexpr uint32_t kPrbsClocks = 512;
constexpr uint64_t kQuietCycles = 12000;  // about three periodic marker runs
constexpr uint64_t kFailCycles = 20000;

class MarkerHits {
 public:
  MarkerHits(Bench& bench, std::vector<int> lanes) : bench_(bench), lanes_(std::move(lanes)) {
    bench.monitor(0).on_marker.push_back([this](const MarkerRow& row) { marker(row); });
  }
  MarkerHits(const MarkerHits&) = delete;
  MarkerHits& operator=(const MarkerHits&) = delete;

  int pending = 0;
  int hits = 0;  // rows hit
  uint64_t last_hit = 0;

 private:
  // One bit of each lane's word in the first row of a run, so the row keeps its majority and the
  // lane shows its marker in the next row of the same run, which is no slip
  void marker(const MarkerRow& row) {
    bool first = row.time != previous_ + 1;
    previous_ = row.time;
    if (pending == 0 || !first || !row.consistent || !bench_.monitor(0).carrying_flits()) return;
    for (int lane : lanes_) {
      if (!row.map.contains(lane)) return;
    }
    for (int lane : lanes_) bench_.channel(0).flip[lane] ^= 1u << 3;
    pending--;
    hits++;
    last_hit = row.time;
  }

  Bench& bench_;
  std::vector<int> lanes_;
  uint64_t previous_ = ~0ull - 1;
};

bool lane_bit(uint32_t lo, uint32_t hi, int lane) { return ((lane < 32 ? lo : hi) >> (lane % 32)) & 1u; }

int test_lane_threshold(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  const int lane = kSmall ? 3 : 11;
  MarkerHits hits(bench, {lane});
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_lane_threshold");
  apb[1].write_ok(AGD_TRAIN_CFG, (kThreshold << AGD_TRAIN_CFG_LANE_THRESHOLD_SHIFT) | kPrbsClocks);
  bench.run(3000);

  auto settle = [&](const std::vector<int>& excluded, const char* when) {
    if (!bench.wait_link_up(kBringUpCycles)) return false;
    bench.run(3000);
    check_map(bench, 0, excluded, when);
    return true;
  };
  auto clear = [&](std::array<uint32_t, kEnds>& pointer) {
    for (int end = 0; end < kEnds; end++) {
      apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
      apb[end].read_ok(AGD_RETRAINS);
      pointer[end] = log_pointer(apb[end]);
    }
  };
  auto hit = [&](int count) {
    hits.pending = count;
    bool done = bench.run_until([&] { return hits.pending == 0; }, 60000);
    if (!done) bench.report().error(bench.time(), "setup: %d marker hits left unplaced", hits.pending);
    return done;
  };

  // Not above the threshold: the lane stays, nothing is raised
  auto expect_kept = [&](const char* when, uint64_t steps_a, uint64_t steps_b) {
    bench.run(kQuietCycles);
    LinkStatus status = link_status(apb[1]);
    uint32_t failed_lo = apb[1].read_ok(AGD_LANE_FAILED_LO);
    uint32_t failed_hi = apb[1].read_ok(AGD_LANE_FAILED_HI);
    uint32_t irq = apb[1].read_ok(AGD_IRQ_STATUS);
    std::printf("%s: %d hits, B rx state %d, LANE_FAILED %08x %02x, IRQ_STATUS %02x, map steps %llu and %llu\n", when,
                hits.hits, status.rx, failed_lo, failed_hi, irq,
                static_cast<unsigned long long>(bench.monitor(0).epoch_steps - steps_a),
                static_cast<unsigned long long>(bench.monitor(1).epoch_steps - steps_b));
    if (status.rx != AGD_STATE_ACTIVE || failed_lo || failed_hi || (irq & (kIrqLaneFailed | kIrqRetrain)) ||
        bench.monitor(0).epoch_steps != steps_a || bench.monitor(1).epoch_steps != steps_b ||
        !bench.monitor(0).map().contains(lane)) {
      bench.report().error(bench.time(), "%s: lane %d acted on with %u marker errors at threshold %u", when, lane,
                           kThreshold, kThreshold);
    }
  };

  // Above it: B marks the lane failed and retrains its receive direction with cause 3, and asks A
  // for A's transmit direction with the same cause
  auto expect_failed = [&](const char* when, const std::array<uint32_t, kEnds>& pointer, uint64_t steps_a,
                           uint64_t steps_b, uint32_t errors) {
    uint64_t hit_at = hits.last_hit;
    bool out = bench.run_until(
        [&] { return bench.monitor(0).carrying_flits() && !bench.monitor(0).map().contains(lane); }, kFailCycles);
    if (!out) {
      bench.report().error(bench.time(), "%s: lane %d still in the map %llu cycles after its marker error %u", when,
                           lane, static_cast<unsigned long long>(kFailCycles), kThreshold + 1);
      return false;
    }
    std::printf("%s: A transmits without lane %d from cycle %llu, %llu cycles after the last hit\n", when, lane,
                static_cast<unsigned long long>(bench.time()), static_cast<unsigned long long>(bench.time() - hit_at));
    if (!settle({lane}, when)) return false;
    uint32_t lane_errors = apb[1].read_ok(AGD_LANE_ERR(lane));
    bool failed = lane_bit(apb[1].read_ok(AGD_LANE_FAILED_LO), apb[1].read_ok(AGD_LANE_FAILED_HI), lane);
    std::array<uint32_t, kEnds> irq{};
    std::array<uint32_t, kEnds> retrains{};
    for (int end = 0; end < kEnds; end++) {
      irq[end] = apb[end].read_ok(AGD_IRQ_STATUS);
      retrains[end] = apb[end].read_ok(AGD_RETRAINS);
    }
    std::printf("%s: B LANE_ERR[%d] %u, failed %d, IRQ_STATUS %02x and %02x, RETRAINS %u and %u, map steps %llu and "
                "%llu\n", when, lane, lane_errors, failed, irq[0], irq[1], retrains[0], retrains[1],
                static_cast<unsigned long long>(bench.monitor(0).epoch_steps - steps_a),
                static_cast<unsigned long long>(bench.monitor(1).epoch_steps - steps_b));
    if (lane_errors != errors) {
      bench.report().error(bench.time(), "%s: B's LANE_ERR[%d] %u for %u marker words hit", when, lane, lane_errors,
                           errors);
    }
    if (!failed || !(irq[1] & kIrqLaneFailed)) {
      bench.report().error(bench.time(), "%s: lane %d not marked failed at B (IRQ_STATUS %02x)", when, lane, irq[1]);
    }
    if ((irq[0] & kIrqLaneFailed) || !(irq[0] & kIrqRetrain) || !(irq[1] & kIrqRetrain)) {
      bench.report().error(bench.time(), "%s: IRQ_STATUS %02x at A and %02x at B", when, irq[0], irq[1]);
    }
    if (retrains[0] != 1 || retrains[1] != 1 || bench.monitor(0).epoch_steps != steps_a + 1 ||
        bench.monitor(1).epoch_steps != steps_b) {
      bench.report().error(bench.time(), "%s: RETRAINS %u and %u, map steps %llu and %llu; expected A to B alone, once",
                           when, retrains[0], retrains[1],
                           static_cast<unsigned long long>(bench.monitor(0).epoch_steps - steps_a),
                           static_cast<unsigned long long>(bench.monitor(1).epoch_steps - steps_b));
    }
    constexpr uint32_t kLaneErrors = 3;
    check_log(bench, 0, log_since(apb[0], pointer[0]), {log_word(AGD_ERR_RETRAIN, 0, kLaneErrors)}, when);
    check_log(bench, 1, log_since(apb[1], pointer[1]),
              {log_word(AGD_ERR_RETRAIN, 0, kLaneErrors), log_word(AGD_ERR_LANE_FAILED, lane, 0)}, when);
    return true;
  };

  // First period: five hits kept, the sixth fails the lane
  std::array<uint32_t, kEnds> pointer{};
  apb[1].read_ok(AGD_LANE_ERR(lane));
  clear(pointer);
  uint64_t steps_a = bench.monitor(0).epoch_steps;
  uint64_t steps_b = bench.monitor(1).epoch_steps;
  if (!hit(kThreshold)) return bench.finish("plan_lane_threshold");
  expect_kept("five hits", steps_a, steps_b);
  if (!hit(1) || !expect_failed("sixth hit", pointer, steps_a, steps_b, kThreshold + 1)) {
    return bench.finish("plan_lane_threshold");
  }

  // The mark cleared and the lane back in the map
  apb[1].write_ok(AGD_CMD, kCmdClearFailed | kCmdRetrain);
  bench.run_until([&] { return !bench.monitor(0).carrying_flits(); }, 5000);
  if (!settle({}, "after the clear")) return bench.finish("plan_lane_threshold");
  apb[1].read_ok(AGD_LANE_ERR(lane));

  // Five hits, a software retrain at B, five more: each period stays at five
  clear(pointer);
  steps_a = bench.monitor(0).epoch_steps;
  steps_b = bench.monitor(1).epoch_steps;
  if (!hit(kThreshold)) return bench.finish("plan_lane_threshold");
  bench.run(3000);
  apb[1].write_ok(AGD_CMD, kCmdRetrain);
  bench.run_until([&] { return !bench.monitor(0).carrying_flits(); }, 5000);
  if (!settle({}, "after the software retrain")) return bench.finish("plan_lane_threshold");
  clear(pointer);
  steps_a = bench.monitor(0).epoch_steps;
  steps_b = bench.monitor(1).epoch_steps;
  if (!hit(kThreshold)) return bench.finish("plan_lane_threshold");
  expect_kept("five hits after a retrain", steps_a, steps_b);
  if (!hit(1)) return bench.finish("plan_lane_threshold");
  expect_failed("sixth hit after a retrain", pointer, steps_a, steps_b, 2 * kThreshold + 1);

  apb[1].write_ok(AGD_CMD, kCmdClearFailed);
  bench.run(3000);
  return bench.finish("plan_lane_threshold");
}

// SKEW BOUND
// One lane of A's map arrives 8 words after the others, which the deskew absorbs, then 9 words
// after them, and then 9 words before them. Each 9-word case overflows at every hunt, the overflow
// names that lane, and its second naming marks it failed and retrains the direction once, so the
// new map takes a spare in its place. B to A keeps its map.
int test_skew_bound(BenchOptions& options) {
  options.max_skew = 0;
  Bench bench(options);
  ApbPair apb(bench);
  const int lane = kSmall ? 5 : 13;

  auto set_skews = [&](int lane_skew, int other_skew) {
    for (int l = 0; l < kPhysLanes; l++) bench.channel(0).set_skew(l, l == lane ? lane_skew : other_skew);
  };

  struct Case {
    const char* name;
    int lane_skew;
    int other_skew;
    bool fails;
  };
  const Case cases[] = {{"lane 8 words late", 8, 0, false},
                        {"lane 9 words late", 9, 0, true},
                        {"lane 9 words early", 0, 9, true},
                        {"no skew", 0, 0, false}};
  for (const Case& round : cases) {
    // The skew changes take effect during the reset, on words of the old session
    set_skews(round.lane_skew, round.other_skew);
    bench.reset_both(150);
    if (!bench.wait_link_up(kBringUpCycles) || !registers_answer(bench, apb)) return bench.finish("plan_skew_bound");
    bench.run(3000);

    check_map(bench, 0, round.fails ? std::vector<int>{lane} : std::vector<int>{}, round.name);
    check_map(bench, 1, {}, round.name);
    bool failed = lane_bit(apb[1].read_ok(AGD_LANE_FAILED_LO), apb[1].read_ok(AGD_LANE_FAILED_HI), lane);
    uint32_t failed_a = apb[0].read_ok(AGD_LANE_FAILED_LO) | apb[0].read_ok(AGD_LANE_FAILED_HI);
    uint32_t irq = apb[1].read_ok(AGD_IRQ_STATUS);
    uint32_t retrains = apb[1].read_ok(AGD_RETRAINS);
    std::vector<uint32_t> words = log_since(apb[1], 0);
    int epoch_gap = (bench.monitor(0).map().epoch - bench.monitor(1).map().epoch) & 0xf;
    std::vector<uint32_t> lane_entries;
    for (uint32_t word : words) {
      if (field(word, AGD_ERRLOG_CODE_MASK, AGD_ERRLOG_CODE_SHIFT) == AGD_ERR_LANE_FAILED) lane_entries.push_back(word);
    }
    std::printf("%s: A to B mask %010llx epoch %d, B to A epoch %d; B LANE_FAILED bit %d, IRQ_STATUS %02x, RETRAINS %u, "
                "%zu log entries, %zu of code 7\n", round.name, static_cast<unsigned long long>(bench.monitor(0).map().mask),
                bench.monitor(0).map().epoch, bench.monitor(1).map().epoch, failed, irq, retrains, words.size(),
                lane_entries.size());
    if (failed_a) bench.report().error(bench.time(), "%s: A marked lanes %08x failed", round.name, failed_a);
    if (round.fails) {
      uint32_t expected = log_word(AGD_ERR_LANE_FAILED, static_cast<uint32_t>(lane), 0);
      if (!failed || !(irq & kIrqLaneFailed) || lane_entries.size() != 1 || lane_entries[0] != expected) {
        bench.report().error(bench.time(), "%s: lane %d failed %d, IRQ_STATUS %02x, %zu code-7 entries (first %08x), "
                             "expected one of %08x", round.name, lane, failed, irq, lane_entries.size(),
                             lane_entries.empty() ? 0u : lane_entries[0], expected);
      }
      if (retrains != 1 || epoch_gap != 1) {
        bench.report().error(bench.time(), "%s: B RETRAINS %u and the map of A to B %d epochs past B to A, expected one "
                             "retrain", round.name, retrains, epoch_gap);
      }
    } else if (failed || (irq & (kIrqLaneFailed | kIrqRetrain)) || retrains || epoch_gap || !lane_entries.empty()) {
      bench.report().error(bench.time(), "%s: lane %d failed %d, IRQ_STATUS %02x, RETRAINS %u, epoch gap %d; expected "
                           "a clean bring-up", round.name, lane, failed, irq, retrains, epoch_gap);
    }
  }
  bench.run(3000);
  return bench.finish("plan_skew_bound");
}

// SIDEBAND RETRY LIMIT
// B to A is cut from reset, so neither HELLO is ever acknowledged. An end sends its HELLO once and
// then once more per allowed retransmission, each after the timeout counted from the end of the
// frame before, 601 clocks more after a HELLO sent out of step, and the expiry after the last one
// fails the sideband. The out_of_step bit of every HELLO must match the sender's receiver. The
// limit is read at each expiry, so lowering it below the retransmissions already made fails at the
// next one. B still acknowledges every HELLO of A after its own sideband has failed.
struct RetryRound {
  const char* name;
  int a_retry;        // written after reset, -1 to keep the reset value
  int b_retry;
  int a_lower_after;  // transmissions of A after which its limit drops to 2, 0 for none
  int a_sends;
  int b_sends;
};

constexpr uint32_t kSbTimeout = 1600;      // reset value
constexpr uint32_t kSbShortTimeout = 1250;  // at least 1,200 plus twice the 4-clock wire delay

uint32_t sb_cfg(int retry, uint32_t timeout) {
  return (static_cast<uint32_t>(retry) << AGD_SB_CFG_RETRY_MAX_SHIFT) | timeout;
}

void check_retries(Bench& bench, const SidebandLog& log, const ReceiverStep& step, int end, int sends,
                   uint32_t timeout, const char* when) {
  std::vector<SbFrame> hellos = log.of(end, kSbHello);
  size_t others = log.frames[end].size() - hellos.size() - log.of(end, kSbAck).size();
  std::printf("%s: end %d sent %zu HELLOs and %zu other messages\n", when, end, hellos.size(), others);
  if (hellos.size() != static_cast<size_t>(sends) || others) {
    bench.report().error(bench.time(), "%s: end %d sent %zu HELLOs and %zu other messages, expected %d HELLOs alone", when,
                         end, hellos.size(), others, sends);
  }
  for (const SbFrame& hello : hellos) step.check_hello(end, hello.start, hello.out_of_step(), when);
  for (size_t i = 1; i < hellos.size(); i++) {
    uint64_t gap = hellos[i].start - hellos[i - 1].finish;
    uint64_t wait = sb_hello_timeout(hellos[i - 1].out_of_step(), timeout);
    bool same = ((hellos[i].message ^ hellos[0].message) & ~kSbOutOfStepBit) == 0;
    if (!same || gap < wait || gap > wait + kSbSlot) {
      bench.report().error(bench.time(), "%s: end %d HELLO %zu (%016llx) starts %llu clocks after the one before ended, "
                           "expected the same message after %llu to %llu", when, end, i,
                           static_cast<unsigned long long>(hellos[i].message), static_cast<unsigned long long>(gap),
                           static_cast<unsigned long long>(wait), static_cast<unsigned long long>(wait + kSbSlot));
    }
  }
}

int test_sideband_retry(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  SidebandLog log(bench);
  ReceiverStep step(bench);
  QuietWatch quiet(bench);
  bench.sideband(1).set_cut(true);

  const RetryRound rounds[] = {{"limits 2 and 0", 2, 0, 0, 3, 1}, {"limit lowered after 4 sends", -1, -1, 4, 4, 9}};
  for (const RetryRound& round : rounds) {
    quiet.armed = true;
    log.clear();
    bench.reset_both(20);
    uint64_t released = bench.time();
    std::array<uint32_t, kEnds> timeout{kSbTimeout, kSbTimeout};
    for (int end = 0; end < kEnds; end++) {
      int retry = end == 0 ? round.a_retry : round.b_retry;
      if (retry < 0) continue;
      timeout[end] = end == 0 ? kSbShortTimeout : kSbTimeout;
      apb[end].write_ok(AGD_SB_CFG, sb_cfg(retry, timeout[end]));
    }
    if (!log.frames[0].empty() || !log.frames[1].empty() || bench.time() > released + kSbSlot) {
      bench.report().error(bench.time(), "setup: SB_CFG written after the first frame");
    }

    if (round.a_lower_after) {
      bool started = bench.run_until([&] { return log.starts[0] >= static_cast<uint64_t>(round.a_lower_after); }, 40000);
      if (!started) bench.report().error(bench.time(), "%s: A never started HELLO %d", round.name, round.a_lower_after);
      apb[0].write_ok(AGD_SB_CFG, sb_cfg(2, kSbTimeout));
      if (log.of(0, kSbHello).size() >= static_cast<size_t>(round.a_lower_after)) {
        bench.report().error(bench.time(), "setup: A's SB_CFG written after its HELLO %d ended", round.a_lower_after);
      }
    }

    // A's last HELLO: the state must not fall to LINK_DOWN before its expiry, and must before the
    // next slot in which another HELLO could start
    bool sent = bench.run_until([&] { return log.of(0, kSbHello).size() >= static_cast<size_t>(round.a_sends); }, 60000);
    if (!sent) {
      bench.report().error(bench.time(), "%s: A sent %zu HELLOs", round.name, log.of(0, kSbHello).size());
      return bench.finish("plan_sideband_retry");
    }
    uint32_t a_timeout = timeout[0];
    SbFrame last = log.of(0, kSbHello).back();
    uint64_t expiry = last.finish + sb_hello_timeout(last.out_of_step(), a_timeout);
    bench.run_until([&] { return bench.time() + 40 >= expiry; }, 10000);
    uint64_t down_at = 0;
    while (bench.time() < expiry + kSbSlot) {
      ApbResult read = apb[0].read(AGD_STATUS);
      int tx = static_cast<int>(field(read.data, AGD_STATUS_TX_STATE_MASK, AGD_STATUS_TX_STATE_SHIFT));
      if (tx != AGD_STATE_LINK_DOWN) continue;
      down_at = read.start + 1;
      break;
    }
    std::printf("%s: A's last HELLO ended in cycle %llu, LINK_DOWN read in cycle %llu (%lld after the expiry)\n",
                round.name, static_cast<unsigned long long>(log.of(0, kSbHello).back().finish),
                static_cast<unsigned long long>(down_at), static_cast<long long>(down_at) - static_cast<long long>(expiry));
    if (!down_at || down_at + 2 < expiry) {
      bench.report().error(bench.time(), "%s: A's transmitter in LINK_DOWN in cycle %llu, its last HELLO expires in "
                           "cycle %llu", round.name, static_cast<unsigned long long>(down_at),
                           static_cast<unsigned long long>(expiry));
    }

    if (!wait_down(bench, apb, 60000)) {
      bench.report().error(bench.time(), "%s: not both ends in LINK_DOWN", round.name);
      return bench.finish("plan_sideband_retry");
    }
    bench.run(3 * (kSbTimeout + kSbSlot));
    check_retries(bench, log, step, 0, round.a_sends, a_timeout, round.name);
    check_retries(bench, log, step, 1, round.b_sends, timeout[1], round.name);
    std::vector<SbFrame> acks = log.of(1, kSbAck);
    uint64_t hello_tag = log.of(0, kSbHello).empty() ? 0 : static_cast<uint64_t>(log.of(0, kSbHello)[0].tag());
    size_t matching = 0;
    for (const SbFrame& ack : acks) matching += ack.bits(4, 4) == 1 && ack.bits(3, 0) == hello_tag;
    if (acks.size() != static_cast<size_t>(round.a_sends) || matching != acks.size() || !log.of(0, kSbAck).empty()) {
      bench.report().error(bench.time(), "%s: B sent %zu ACKs, %zu of them for A's HELLO, A sent %zu; expected %d and "
                           "none", round.name, acks.size(), matching, log.of(0, kSbAck).size(), round.a_sends);
    }

    // Held until reset: a software retrain changes nothing
    for (int end = 0; end < kEnds; end++) apb[end].write_ok(AGD_CMD, kCmdClearFailed | kCmdRetrain);
    bench.run(5000);
    for (int end = 0; end < kEnds; end++) {
      LinkStatus status = link_status(apb[end]);
      uint32_t irq = apb[end].read_ok(AGD_IRQ_STATUS);
      uint32_t retrains = apb[end].read_ok(AGD_RETRAINS);
      std::vector<uint32_t> words = log_since(apb[end], 0);
      bool logged = !words.empty() && words.size() <= 2;
      for (uint32_t word : words) logged = logged && word == log_word(AGD_ERR_LINK_DOWN, 0, AGD_DOWN_SIDEBAND);
      if (!status.down() || status.up || status.cause != AGD_DOWN_SIDEBAND || !(irq & kIrqLinkDown) ||
          (irq & kIrqRetrain) || retrains || !logged) {
        bench.report().error(bench.time(), "%s: end %d tx %d rx %d link_up %d cause %d, IRQ_STATUS %02x, RETRAINS %u, "
                             "%zu log entries (first %08x); expected LINK_DOWN with cause 3 logged", round.name, end,
                             status.tx, status.rx, status.up, status.cause, irq, retrains, words.size(),
                             words.empty() ? 0u : words[0]);
      }
    }
    quiet.check(round.name);
  }

  quiet.armed = false;
  bench.sideband(1).set_cut(false);
  if (!bring_up(bench)) return bench.finish("plan_sideband_retry");
  bench.run(5000);
  return bench.finish("plan_sideband_retry");
}

// LANES FAILED TOGETHER
// The same marker rows hit several lanes of A's map, so their counts pass B's threshold together.
// Each lane gets its own code 7 entry, lowest lane first, and the new map leaves all of them out:
// x16 on the lowest 16 usable lanes when three of 34 fail, LINK_DOWN with cause 2 when two of 9
// fail. CMD clear_failed with retrain at B brings the full map back.
constexpr uint32_t kLowThreshold = 2;

int test_lanes_failed_together(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  const std::vector<int> lanes = kSmall ? std::vector<int>{6, 3} : std::vector<int>{20, 5, 11};
  std::vector<int> ascending = lanes;
  std::sort(ascending.begin(), ascending.end());
  MarkerHits hits(bench, lanes);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_lanes_failed_together");
  apb[1].write_ok(AGD_TRAIN_CFG, (kLowThreshold << AGD_TRAIN_CFG_LANE_THRESHOLD_SHIFT) | kPrbsClocks);
  bench.run(3000);

  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
    apb[end].read_ok(AGD_RETRAINS);
  }
  for (int lane : lanes) apb[1].read_ok(AGD_LANE_ERR(lane));
  uint32_t pointer = log_pointer(apb[1]);
  uint64_t steps_b = bench.monitor(1).epoch_steps;

  hits.pending = kLowThreshold + 1;
  if (!bench.run_until([&] { return hits.pending == 0; }, 60000)) {
    bench.report().error(bench.time(), "setup: %d marker rows left unhit", hits.pending);
    return bench.finish("plan_lanes_failed_together");
  }
  uint64_t hit_at = hits.last_hit;

  const char* when = kSmall ? "two of 9 lanes failed" : "three of 34 lanes failed";
  if (kSmall) {
    LinkStatus status;
    bool down = bench.run_until(
        [&] {
          if (bench.time() % 200 != 0) return false;
          status = link_status(apb[1]);
          return status.rx == AGD_STATE_LINK_DOWN;
        },
        150000);
    std::printf("%s: B rx state %d, cause %d, %llu cycles after the last hit\n", when, status.rx, status.cause,
                static_cast<unsigned long long>(bench.time() - hit_at));
    if (!down || status.cause != AGD_DOWN_FEW_LANES || status.up) {
      bench.report().error(bench.time(), "%s: B rx state %d, cause %d, link_up %d; expected LINK_DOWN with cause 2",
                           when, status.rx, status.cause, status.up);
    }
    bench.run(2000);
  } else {
    bool degraded = bench.run_until(
        [&] { return bench.monitor(0).carrying_flits() && bench.monitor(0).map().width == 16; }, kFailCycles);
    if (!degraded) bench.report().error(bench.time(), "%s: A to B not at x16", when);
    bench.run(3000);
    check_map(bench, 0, lanes, when, 16);
    std::printf("%s: A to B x%d mask %010llx from %llu cycles after the last hit\n", when, bench.monitor(0).map().width,
                static_cast<unsigned long long>(bench.monitor(0).map().mask),
                static_cast<unsigned long long>(bench.time() - hit_at));
  }

  uint32_t failed_lo = apb[1].read_ok(AGD_LANE_FAILED_LO);
  uint32_t failed_hi = apb[1].read_ok(AGD_LANE_FAILED_HI);
  uint64_t failed = (static_cast<uint64_t>(failed_hi) << 32) | failed_lo;
  uint64_t expected_failed = 0;
  for (int lane : lanes) expected_failed |= 1ull << lane;
  uint32_t irq = apb[1].read_ok(AGD_IRQ_STATUS);
  uint32_t wanted_irq = kIrqLaneFailed | kIrqRetrain | (kSmall ? kIrqLinkDown : 0);
  std::vector<uint32_t> words = log_since(apb[1], pointer);
  std::vector<uint32_t> lane_entries;
  int retrain_entries = 0;
  int down_entries = 0;
  for (uint32_t word : words) {
    uint32_t code = field(word, AGD_ERRLOG_CODE_MASK, AGD_ERRLOG_CODE_SHIFT);
    if (code == AGD_ERR_LANE_FAILED) lane_entries.push_back(word);
    retrain_entries += word == log_word(AGD_ERR_RETRAIN, 0, 3);
    down_entries += word == log_word(AGD_ERR_LINK_DOWN, 0, AGD_DOWN_FEW_LANES);
  }
  std::string order;
  for (uint32_t word : lane_entries) order += " " + std::to_string(field(word, AGD_ERRLOG_LANE_MASK, AGD_ERRLOG_LANE_SHIFT));
  std::printf("%s: B LANE_FAILED %010llx, IRQ_STATUS %02x, %zu log entries, lanes in log order%s\n", when,
              static_cast<unsigned long long>(failed), irq, words.size(), order.c_str());
  if (failed != expected_failed || (irq & wanted_irq) != wanted_irq) {
    bench.report().error(bench.time(), "%s: B LANE_FAILED %010llx, IRQ_STATUS %02x; expected %010llx and %02x set", when,
                         static_cast<unsigned long long>(failed), irq, static_cast<unsigned long long>(expected_failed),
                         wanted_irq);
  }
  bool in_order = lane_entries.size() == ascending.size();
  for (size_t i = 0; in_order && i < ascending.size(); i++) {
    in_order = lane_entries[i] == log_word(AGD_ERR_LANE_FAILED, static_cast<uint32_t>(ascending[i]), 0);
  }
  if (!in_order) {
    bench.report().error(bench.time(), "%s: code 7 entries for lanes%s, expected one per failed lane, lowest first", when,
                         order.c_str());
  }
  if (retrain_entries != 1 || down_entries != (kSmall ? 1 : 0) ||
      words.size() != ascending.size() + 1 + (kSmall ? 1 : 0)) {
    bench.report().error(bench.time(), "%s: %zu entries at B with %d retrains of cause 3 and %d LINK_DOWNs of cause 2",
                         when, words.size(), retrain_entries, down_entries);
  }
  for (int lane : lanes) {
    uint32_t count = apb[1].read_ok(AGD_LANE_ERR(lane));
    if (count != kLowThreshold + 1) {
      bench.report().error(bench.time(), "%s: B LANE_ERR[%d] %u for %u marker words hit", when, lane, count,
                           kLowThreshold + 1);
    }
  }
  if (bench.monitor(1).epoch_steps != steps_b) {
    bench.report().error(bench.time(), "%s: B to A changed its map", when);
  }

  // Marks dropped and A to B retrained at full width
  apb[1].write_ok(AGD_CMD, kCmdClearFailed | kCmdRetrain);
  bool back = bench.run_until(
      [&] { return bench.link_up() && bench.monitor(0).map().width == kNumLanes; }, kBringUpCycles);
  if (!back) {
    bench.report().error(bench.time(), "A to B not back at x%d after CMD clear_failed and retrain", kNumLanes);
    return bench.finish("plan_lanes_failed_together");
  }
  bench.run(3000);
  check_map(bench, 0, {}, "after the clear");
  uint32_t cleared = apb[1].read_ok(AGD_LANE_FAILED_LO) | apb[1].read_ok(AGD_LANE_FAILED_HI);
  if (cleared) bench.report().error(bench.time(), "LANE_FAILED %08x after CMD clear_failed", cleared);
  bench.run(2000);
  return bench.finish("plan_lanes_failed_together");
}

// DRAIN TIMEOUT AT EACH END
// The far end times its drain from CFG propose and the proposer its wait before CFG propose from
// the commit, and each raises drain_timeout once, DRAIN_CFG clocks later, while the disable stays
// pending. First A's stream sink holds B's beats, so B cannot drain and never accepts. Then B's sink
// holds A's beats, so A's wait never ends and A sends no CFG propose. Each end's irq has
// drain_timeout alone enabled and is watched every cycle. The slack covers the sideband receiver,
// which takes the frame a few cycles after its stop bit leaves the far pins, and the two cycles from
// the event to IRQ_STATUS. The log entry must carry the cycle counter of the cycle in which irq rose.
constexpr uint32_t kDrainTimeout = 5000;
constexpr uint64_t kDrainSlack = 32;

int test_drain_timeout_ends(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  SidebandLog log(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_drain_timeout_ends");
  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(AGD_DRAIN_CFG, kDrainTimeout);
    apb[end].write_ok(AGD_IRQ_ENABLE, kIrqDrainTimeout);
  }
  bench.run(1000);

  std::array<uint64_t, kEnds> rise{};
  std::array<uint64_t, kEnds> rises{};
  std::array<bool, kEnds> level{};
  bench.on_cycle.push_back([&] {
    for (int end = 0; end < kEnds; end++) {
      bool high = bench.irq(end);
      if (high && !level[end]) {
        rises[end]++;
        if (!rise[end]) rise[end] = bench.time();
      }
      level[end] = high;
    }
  });

  for (int waiting = 1; waiting >= 0; waiting--) {
    int holder = 1 - waiting;  // holds the beats of the waiting end in its stream sink
    const char* name = waiting == 1 ? "far end" : "proposer";
    for (int end = 0; end < kEnds; end++) {
      apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
      bench.sinks_open(end);
      bench.source(end, kStream).gap = 0.3;
    }
    bench.source(waiting, kStream).gap = 0.0;
    bench.sink(holder, kStream).hold = true;
    std::array<uint32_t, kEnds> pointer{log_pointer(apb[0]), log_pointer(apb[1])};

    // The holder's buffer full of the waiting end's beats
    uint64_t taken = bench.model().accepted[waiting][kVcStream];
    uint64_t still = 0;
    bench.run_until(
        [&] {
          uint64_t now = bench.model().accepted[waiting][kVcStream];
          still = now == taken ? still + 1 : 0;
          taken = now;
          return still >= 1000;
        },
        20000);
    uint64_t delivered = bench.model().delivered[holder][kVcStream];
    bench.run(1000);
    if (still < 1000 || bench.model().delivered[holder][kVcStream] != delivered) {
      bench.report().error(bench.time(), "setup: %s: the stream of end %d still flows into the held sink", name, waiting);
    }
    rise = {};
    rises = {};
    size_t proposals = log.of(0, kSbCfgPropose).size();
    size_t switches = tracker.switches(waiting);
    size_t accepts = log.of(1, kSbCfgAccept).size();

    uint32_t mask = kStackAxi | kStackCoh;
    tracker.expect_commit(mask);
    apb[0].write_ok(AGD_SHADOW_CTRL, mask);
    ApbResult commit = apb[0].write(AGD_COMMIT, AGD_COMMIT_GO);
    bench.run_until([&] { return rise[waiting] != 0; }, 3 * kDrainTimeout);
    bench.run(kDrainSlack);

    // The far end starts from the CFG propose frame, the proposer from the commit pulse, which is
    // high in the cycle PREADY is sampled
    std::vector<SbFrame> frames = log.of(0, kSbCfgPropose);
    uint64_t start = 0;
    if (waiting == 0) {
      start = commit.ok() ? commit.end : 0;
    } else if (frames.size() > proposals) {
      start = frames[proposals].finish;
    }
    std::printf("%s: %s in cycle %llu, irq rose in cycles %llu and %llu (%llu and %llu times), %lld after "
                "it plus DRAIN_CFG\n", name, waiting == 1 ? "CFG propose ended" : "commit",
                static_cast<unsigned long long>(start), static_cast<unsigned long long>(rise[0]),
                static_cast<unsigned long long>(rise[1]), static_cast<unsigned long long>(rises[0]),
                static_cast<unsigned long long>(rises[1]),
                static_cast<long long>(rise[waiting]) - static_cast<long long>(start + kDrainTimeout));
    if (!start || !rise[waiting] || rise[waiting] < start + kDrainTimeout ||
        rise[waiting] > start + kDrainTimeout + kDrainSlack) {
      bench.report().error(bench.time(), "%s: drain_timeout raised in cycle %llu (%llu times), its wait started in "
                           "cycle %llu and DRAIN_CFG is %u", name,
                           static_cast<unsigned long long>(rise[waiting]),
                           static_cast<unsigned long long>(rises[waiting]), static_cast<unsigned long long>(start),
                           kDrainTimeout);
    }

    // Raised once: cleared, it stays clear while the disable keeps waiting
    apb[waiting].write_ok(AGD_IRQ_STATUS, kIrqDrainTimeout);
    bench.run(2 * kDrainTimeout);
    if (rises[waiting] != 1 || bench.irq(waiting)) {
      bench.report().error(bench.time(), "%s: drain_timeout raised %llu times, irq %d after the clear", name,
                           static_cast<unsigned long long>(rises[waiting]), bench.irq(waiting));
    }
    if (rises[holder]) {
      bench.report().error(bench.time(), "%s: end %d, whose drain is not held, raised drain_timeout", name, holder);
    }
    if (waiting == 1 && log.of(1, kSbCfgAccept).size() != accepts) {
      bench.report().error(bench.time(), "far end: B sent CFG accept before its drain");
    }
    if (waiting == 0 && log.of(0, kSbCfgPropose).size() != proposals) {
      bench.report().error(bench.time(), "proposer: A sent CFG propose with its beats in B's buffer");
    }
    CfgStatus status = CfgStatus::decode(apb[waiting].read_ok(AGD_CFG_STATUS));
    if (!status.pending || tracker.switches(waiting) != switches || !(bench.quiesce_req(waiting) & kStackStream)) {
      bench.report().error(bench.time(), "%s: pending %d, %llu switches, quiesce_req %x after the drain timeout", name,
                           status.pending, static_cast<unsigned long long>(tracker.switches(waiting) - switches),
                           bench.quiesce_req(waiting));
    }
    check_log(bench, waiting, log_since(apb[waiting], pointer[waiting]), {AGD_ERR_DRAIN_TIMEOUT}, name);
    check_log(bench, holder, log_since(apb[holder], pointer[holder]), {}, name);

    // The entry is written two cycles after the event, as the IRQ_STATUS bit is set, and stamped with
    // the cycle counter, 0 in the first cycle after reset: the second after rst_n rises
    uint32_t stamp = apb[waiting].read_ok(AGD_ERRLOG_TIME(pointer[waiting]));
    uint64_t counter = rise[waiting] - (bench.released_at(waiting) + 2);
    std::printf("%s: drain timeout entry stamped %u, irq rose at counter value %llu\n", name, stamp,
                static_cast<unsigned long long>(counter));
    if (stamp != static_cast<uint32_t>(counter)) {
      bench.report().error(bench.time(), "%s: drain timeout entry stamped %u, its event set IRQ_STATUS at counter value "
                           "%llu", name, stamp, static_cast<unsigned long long>(counter));
    }

    // Let go: the disable completes, and the stream comes back
    bench.sink(holder, kStream).hold = false;
    size_t switched = tracker.switches(0);
    bool done = bench.run_until([&] { return tracker.switches(0) > switched && tracker.switches(1) > switched; }, 30000);
    if (!done) {
      bench.report().error(bench.time(), "%s: the pending disable did not complete once the sink let go", name);
      return bench.finish("plan_drain_timeout_ends");
    }
    bench.run(2000);
    tracker.expect_commit(kStacksAll);
    apb[0].write_ok(AGD_SHADOW_CTRL, kStacksAll);
    apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
    bench.run_until([&] { return tracker.switches(0) > switched + 1 && tracker.switches(1) > switched + 1; }, 30000);
    bench.run(2000);
  }
  return bench.finish("plan_drain_timeout_ends");
}

// SPARE LANES ACROSS A RETRAIN
// A spare carries the PRBS pattern throughout, with a spare marker word in each marker row and each
// retrain row while its generator holds, and is checked continuously. On clean lanes no LANE_ERR
// may count anything across a software retrain started at either end. The commanding end's last
// spare is read every few cycles through the retrain, and the cycles of its counts are printed with
// the retrain rows of the far transmitter, for diagnosis.
int test_spare_errors(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  const int spare = kPhysLanes - 1;
  int far = 1;
  std::vector<uint64_t> rows;     // retrain rows at the far transmitter's pins
  std::vector<uint64_t> markers;  // first rows of marker runs there
  uint64_t rows_seen = 0;
  uint64_t last_marker = 0;
  for (int end = 0; end < kEnds; end++) {
    bench.monitor(end).on_marker.push_back([&, end](const MarkerRow& row) {
      if (end == far && row.time != last_marker + 1) markers.push_back(row.time);
      if (end == far) last_marker = row.time;
    });
  }
  bench.on_cycle.push_back([&] {
    if (bench.monitor(far).retrain_rows == rows_seen) return;
    rows_seen = bench.monitor(far).retrain_rows;
    rows.push_back(bench.time() - 1);
  });
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_spare_errors");
  bench.run(3000);
  for (int end = 0; end < kEnds; end++) {
    for (int lane = 0; lane < kPhysLanes; lane++) apb[end].read_ok(AGD_LANE_ERR(lane));
  }

  for (int commander = 0; commander < kEnds; commander++) {
    far = 1 - commander;
    rows_seen = bench.monitor(far).retrain_rows;
    rows.clear();
    markers.clear();
    uint64_t steps = bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps;
    ApbResult command = apb[commander].write(AGD_CMD, kCmdRetrain);
    uint32_t polled = 0;
    while (bench.time() < command.end + 3000) {
      ApbResult read = apb[commander].read(AGD_LANE_ERR(spare));
      if (!read.data) continue;
      polled += read.data;
      std::printf("CMD retrain at end %d (PREADY in cycle %llu): its LANE_ERR[%d] read taken in cycle %llu adds %u\n",
                  commander, static_cast<unsigned long long>(command.end), spare,
                  static_cast<unsigned long long>(read.start + 1), read.data);
    }
    for (uint64_t row : rows) {
      std::printf("retrain row at end %d's pins in cycle %llu, at end %d's pins in cycle %llu\n", far,
                  static_cast<unsigned long long>(row), commander,
                  static_cast<unsigned long long>(row + static_cast<uint64_t>(bench.options().delay[far])));
    }
    for (uint64_t row : markers) {
      if (rows.empty() || row > rows.back()) break;
      std::printf("marker run at end %d's pins from cycle %llu, at end %d's pins from cycle %llu\n", far,
                  static_cast<unsigned long long>(row), commander,
                  static_cast<unsigned long long>(row + static_cast<uint64_t>(bench.options().delay[far])));
    }
    if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("plan_spare_errors");
    bench.run(3000);
    if (bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps != steps + 2) {
      bench.report().error(bench.time(), "setup: CMD retrain at end %d did not retrain both directions once", commander);
    }
    for (int end = 0; end < kEnds; end++) {
      std::string counts;
      uint32_t total = 0;
      for (int lane = 0; lane < kPhysLanes; lane++) {
        uint32_t count = apb[end].read_ok(AGD_LANE_ERR(lane)) + (end == commander && lane == spare ? polled : 0);
        total += count;
        counts += " " + std::to_string(count);
      }
      std::printf("CMD retrain at end %d: end %d LANE_ERR%s\n", commander, end, counts.c_str());
      if (total) {
        bench.report().error(bench.time(), "CMD retrain at end %d on clean lanes: end %d LANE_ERR%s", commander, end,
                             counts.c_str());
      }
    }
  }
  bench.run(2000);
  return bench.finish("plan_spare_errors");
}

// PARAMETER MISMATCH
// Both wires rewrite one field of every PARAM, or the version of every HELLO, and give the frame a
// good CRC-8, so each end takes a far parameter that differs from its own. Both directions of both
// ends go to LINK_DOWN with cause 1 without training, logged and raised, and CMD retrain does not
// leave it. A reset with clean wires brings the link up.
struct MismatchCase {
  const char* name;
  int type;
  int payload_bit;
};

int test_param_mismatch(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  QuietWatch quiet(bench);
  const MismatchCase cases[] = {{"num_lanes", kSbParam, 0},
                                {"num_spares", kSbParam, 8},
                                {"seq_bits", kSbParam, 16},
                                {"replay_depth_log2", kSbParam, 24},
                                {"rx_buf_log2", kSbParam, 32},
                                {"HELLO version", kSbHello, 13}};
  for (const MismatchCase& round : cases) {
    for (int end = 0; end < kEnds; end++) {
      bench.sideband(end).rewrite_type = round.type;
      bench.sideband(end).rewrite_mask = 1ull << (8 + round.payload_bit);
      bench.sideband(end).frames_rewritten = 0;
    }
    quiet.armed = true;
    bench.reset_both(20);
    bool down = wait_down(bench, apb, 30000);
    std::printf("%s: %s LINK_DOWN at both ends by cycle %llu, %llu and %llu frames rewritten\n", round.name,
                down ? "" : "no", static_cast<unsigned long long>(bench.time()),
                static_cast<unsigned long long>(bench.sideband(0).frames_rewritten),
                static_cast<unsigned long long>(bench.sideband(1).frames_rewritten));
    if (!down || !bench.sideband(0).frames_rewritten || !bench.sideband(1).frames_rewritten) {
      bench.report().error(bench.time(), "%s: no LINK_DOWN at both ends on a far parameter that differs", round.name);
      continue;
    }
    for (int end = 0; end < kEnds; end++) apb[end].write_ok(AGD_CMD, kCmdClearFailed | kCmdRetrain);
    bench.run(5000);
    for (int end = 0; end < kEnds; end++) {
      LinkStatus status = link_status(apb[end]);
      uint32_t irq = apb[end].read_ok(AGD_IRQ_STATUS);
      uint32_t retrains = apb[end].read_ok(AGD_RETRAINS);
      std::vector<uint32_t> words = log_since(apb[end], 0);
      bool logged = !words.empty() && words.size() <= 2;
      for (uint32_t word : words) logged = logged && word == log_word(AGD_ERR_LINK_DOWN, 0, AGD_DOWN_PARAM_MISMATCH);
      std::printf("%s: end %d tx %d rx %d cause %d, IRQ_STATUS %02x, RETRAINS %u, %zu log entries\n", round.name, end,
                  status.tx, status.rx, status.cause, irq, retrains, words.size());
      if (!status.down() || status.up || status.cause != AGD_DOWN_PARAM_MISMATCH || !(irq & kIrqLinkDown) ||
          (irq & kIrqRetrain) || retrains || !logged) {
        bench.report().error(bench.time(), "%s: end %d tx %d rx %d link_up %d cause %d, IRQ_STATUS %02x, RETRAINS %u, "
                             "%zu log entries (first %08x); expected LINK_DOWN with cause 1 logged, after CMD retrain too",
                             round.name, end, status.tx, status.rx, status.up, status.cause, irq, retrains, words.size(),
                             words.empty() ? 0u : words[0]);
      }
    }
    quiet.check(round.name);
  }

  quiet.armed = false;
  for (int end = 0; end < kEnds; end++) bench.sideband(end).rewrite_type = -1;
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("plan_param_mismatch");
  for (int end = 0; end < kEnds; end++) {
    LinkStatus status = link_status(apb[end]);
    if (status.cause || !status.up) {
      bench.report().error(bench.time(), "end %d cause %d, link_up %d after a reset with clean wires", end, status.cause,
                           status.up);
    }
  }
  bench.run(5000);
  return bench.finish("plan_param_mismatch");
}

}  // namespace

LinkTestEntry plan_duplicates_entry("plan_duplicates", test_duplicates);
LinkTestEntry plan_lane_threshold_entry("plan_lane_threshold", test_lane_threshold);
LinkTestEntry plan_skew_bound_entry("plan_skew_bound", test_skew_bound);
LinkTestEntry plan_sideband_retry_entry("plan_sideband_retry", test_sideband_retry);
LinkTestEntry plan_param_mismatch_entry("plan_param_mismatch", test_param_mismatch);
LinkTestEntry plan_lanes_failed_together_entry("plan_lanes_failed_together", test_lanes_failed_together);
LinkTestEntry plan_drain_timeout_ends_entry("plan_drain_timeout_ends", test_drain_timeout_ends);
LinkTestEntry plan_spare_errors_entry("plan_spare_errors", test_spare_errors);
LinkTestEntry plan_replay_escalation_entry("plan_replay_escalation", test_replay_escalation);
LinkTestEntry plan_poison_hold_entry("plan_poison_hold", test_poison_hold);
LinkTestEntry plan_sideband_order_entry("plan_sideband_order", test_sideband_order);
LinkTestEntry plan_response_first_entry("plan_response_first", test_response_first);
LinkTestEntry plan_stale_response_entry("plan_stale_response", test_stale_response);
LinkTestEntry plan_link_reset_cancel_entry("plan_link_reset_cancel", test_link_reset_cancel);

}  // namespace agd

