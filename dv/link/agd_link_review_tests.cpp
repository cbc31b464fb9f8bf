#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_link_sideband_log.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kWatchdog = 40000;      // command to both directions ACTIVE again
constexpr uint64_t kPollCycles = 100;
constexpr uint64_t kSettleCycles = 8000;   // past an alignment timeout and a retransmission
constexpr uint64_t kSbTimeout = 1600;      // SB_CFG.timeout at reset
constexpr uint64_t kRemoteTimeout = 4 * kSbTimeout;
constexpr int kCauseSoftware = 4;

bool bring_up(Bench& bench, ApbPair& apb) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles) && registers_answer(bench, apb);
}

bool carrying(Bench& bench) { return bench.monitor(0).carrying_flits() && bench.monitor(1).carrying_flits(); }

uint32_t log_pointer(ApbPort& port) { return port.read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK; }

// LINK STATUS
struct EndStatus {
  int tx = 0;
  int rx = 0;
  int tx_epoch = 0;
  int rx_epoch = 0;
  bool up = false;
  bool active() const { return tx == AGD_STATE_ACTIVE && rx == AGD_STATE_ACTIVE; }
  bool same(const EndStatus& other) const {
    return tx == other.tx && rx == other.rx && tx_epoch == other.tx_epoch && rx_epoch == other.rx_epoch &&
           up == other.up;
  }
};

const char* state_name(int state) {
  static const char* const names[] = {"RESET", "PARAM", "TRAIN", "ALIGN", "ACTIVE", "RETRAIN", "LINK_DOWN", "state 7"};
  return names[state & 7];
}

// Polled STATUS of both ends, printed on every change. Polling misses states shorter than the poll
// period.
class StatusTrace {
 public:
  StatusTrace(Bench& bench, ApbPair& apb) : bench_(bench), apb_(apb) {}

  EndStatus poll(int end) {
    uint32_t value = apb_[end].read_ok(AGD_STATUS);
    EndStatus status;
    status.tx = static_cast<int>(AGD_FIELD_GET(value, AGD_STATUS_TX_STATE));
    status.rx = static_cast<int>(AGD_FIELD_GET(value, AGD_STATUS_RX_STATE));
    status.tx_epoch = static_cast<int>(AGD_FIELD_GET(value, AGD_STATUS_TX_EPOCH));
    status.rx_epoch = static_cast<int>(AGD_FIELD_GET(value, AGD_STATUS_RX_EPOCH));
    status.up = value & AGD_STATUS_LINK_UP_MASK;
    if (!seen_[end] || !status.same(last_[end])) {
      std::printf("cycle %llu: end %d tx %s epoch %d, rx %s epoch %d, link_up %d\n",
                  static_cast<unsigned long long>(bench_.time()), end, state_name(status.tx), status.tx_epoch,
                  state_name(status.rx), status.rx_epoch, status.up);
    }
    last_[end] = status;
    seen_[end] = true;
    return status;
  }

 private:
  Bench& bench_;
  ApbPair& apb_;
  std::array<EndStatus, kEnds> last_{};
  std::array<bool, kEnds> seen_{};
};

// CMD RETRAIN AT BOTH ENDS IN ONE CYCLE
// Both ends write CMD retrain in the same cycle under saturated traffic, with every direction
// ACTIVE. Each end retrains both of its directions with cause 4, and the far request finds each
// direction already retraining, so every direction retrains once: RETRAINS 2 at each end and each
// map epoch one step on. lost names the end whose first RETRAIN frame is corrupted on its wire
// (-1 none). Every direction must be back in ACTIVE within the watchdog and carry messages again,
// and the scoreboard checks delivery, exactly once and in order, when the bench finishes.
int retrain_cross(BenchOptions& options, const char* name, int lost) {
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  SidebandLog log(bench);
  StatusTrace trace(bench, apb);
  if (!bring_up(bench, apb)) return bench.finish(name);
  bench.run(3000);

  // Counters cleared, epochs and log pointers noted
  std::array<uint32_t, kEnds> log_next{};
  std::array<int, kEnds> epoch{};
  std::array<uint64_t, kEnds> steps{};
  std::array<size_t, kEnds> from{};
  for (int end = 0; end < kEnds; end++) {
    apb[end].read_ok(AGD_RETRAINS);
    log_next[end] = log_pointer(apb[end]);
    EndStatus status = trace.poll(end);
    if (!status.active()) bench.report().error(bench.time(), "setup: end %d not ACTIVE in both directions", end);
  }
  for (int end = 0; end < kEnds; end++) {
    epoch[end] = bench.monitor(end).map().epoch;
    steps[end] = bench.monitor(end).epoch_steps;
    from[end] = log.frames[end].size();
  }
  if (lost >= 0) bench.sideband(lost).drop_type = kSbRetrain;

  for (int end = 0; end < kEnds; end++) apb[end].start(AGD_CMD, true, kCmdRetrain);
  bool written = apb_both(bench, apb[0], apb[1]);
  uint64_t command = apb[0].result().start;
  if (!written || apb[1].result().start != command) {
    bench.report().error(bench.time(), "setup: CMD writes ended with %s and %s, set up in cycles %llu and %llu",
                         apb_status_name(apb[0].result().status), apb_status_name(apb[1].result().status),
                         static_cast<unsigned long long>(command),
                         static_cast<unsigned long long>(apb[1].result().start));
  }
  std::printf("CMD retrain at both ends, setup phase in cycle %llu, first RETRAIN frame of %s corrupted\n",
              static_cast<unsigned long long>(command), lost < 0 ? "neither end" : lost == 0 ? "A" : "B");

  // Watchdog
  auto moved = [&] { return bench.monitor(0).map().epoch != epoch[0] && bench.monitor(1).map().epoch != epoch[1]; };
  bool back = false;
  while (!back && bench.time() - command < kWatchdog) {
    EndStatus a = trace.poll(0);
    EndStatus b = trace.poll(1);
    back = a.active() && b.active() && moved() && carrying(bench);
    if (!back) bench.run(kPollCycles);
  }
  if (!back) {
    bench.report().error(bench.time(), "watchdog: both directions not ACTIVE on new maps %llu cycles after the command "
                         "(map epochs %d and %d, from %d and %d)", static_cast<unsigned long long>(kWatchdog),
                         bench.monitor(0).map().epoch, bench.monitor(1).map().epoch, epoch[0], epoch[1]);
  } else {
    std::printf("both directions ACTIVE %llu cycles after the command, A to B epoch %d, B to A epoch %d\n",
                static_cast<unsigned long long>(bench.time() - command), bench.monitor(0).map().epoch,
                bench.monitor(1).map().epoch);
  }

  // Messages flow again in both directions
  std::array<uint64_t, kEnds> delivered{};
  for (int end = 0; end < kEnds; end++) delivered[end] = bench.model().delivered_total(end);
  bench.run(kSettleCycles);
  for (int end = 0; end < kEnds; end++) {
    uint64_t count = bench.model().delivered_total(end) - delivered[end];
    if (count == 0) {
      bench.report().error(bench.time(), "end %d received no message in the %llu cycles after the retrain", end,
                           static_cast<unsigned long long>(kSettleCycles));
    }
  }

  for (int end = 0; end < kEnds; end++) log.print(end, from[end], "sideband");
  if (lost >= 0) {
    size_t copies = 0;
    for (size_t i = from[lost]; i < log.frames[lost].size(); i++) copies += log.frames[lost][i].type() == kSbRetrain;
    if (bench.sideband(lost).frames_dropped != 1 || copies < 2) {
      bench.report().error(bench.time(), "setup: %llu frames corrupted on the wire of end %d, %zu RETRAIN frames sent",
                           static_cast<unsigned long long>(bench.sideband(lost).frames_dropped), lost, copies);
    }
  }

  // Status, epochs and counters
  std::array<EndStatus, kEnds> status{trace.poll(0), trace.poll(1)};
  for (int transmitter = 0; transmitter < kEnds; transmitter++) {
    int receiver = 1 - transmitter;
    const LaneMap& map = bench.monitor(transmitter).map();
    uint64_t moved_by = bench.monitor(transmitter).epoch_steps - steps[transmitter];
    int expected = (epoch[transmitter] + 1) & 0xf;
    std::printf("end %d to %d: map epoch %d, moved by %llu; STATUS tx epoch %d at %d, rx epoch %d at %d\n", transmitter,
                receiver, map.epoch, static_cast<unsigned long long>(moved_by), status[transmitter].tx_epoch,
                transmitter, status[receiver].rx_epoch, receiver);
    if (moved_by != 1 || map.epoch != expected) {
      bench.report().error(bench.time(), "end %d to %d: map epoch %d, moved by %llu; expected %d, one step",
                           transmitter, receiver, map.epoch, static_cast<unsigned long long>(moved_by), expected);
    }
    if (status[transmitter].tx_epoch != map.epoch || status[receiver].rx_epoch != map.epoch) {
      bench.report().error(bench.time(), "end %d to %d: STATUS epochs %d (tx) and %d (rx), lanes carry epoch %d",
                           transmitter, receiver, status[transmitter].tx_epoch, status[receiver].rx_epoch, map.epoch);
    }
  }
  for (int end = 0; end < kEnds; end++) {
    if (!status[end].active() || !status[end].up) {
      bench.report().error(bench.time(), "end %d tx %s, rx %s, link_up %d at the end", end, state_name(status[end].tx),
                           state_name(status[end].rx), status[end].up);
    }
    uint32_t retrains = apb[end].read_ok(AGD_RETRAINS);
    uint32_t next = log_pointer(apb[end]);
    std::vector<int> causes;
    for (uint32_t entry = log_next[end]; entry != next; entry = (entry + 1) % AGD_ERRLOG_ENTRIES) {
      uint32_t word = apb[end].read_ok(AGD_ERRLOG_CODE(entry));
      if (AGD_FIELD_GET(word, AGD_ERRLOG_CODE) == AGD_ERR_RETRAIN) {
        causes.push_back(static_cast<int>(AGD_FIELD_GET(word, AGD_ERRLOG_DETAIL)));
      }
    }
    std::string listed;
    for (int cause : causes) listed += " " + std::to_string(cause);
    std::printf("end %d: RETRAINS %u, retrain log causes%s\n", end, retrains,
                listed.empty() ? " none" : listed.c_str());
    if (retrains != 2) {
      bench.report().error(bench.time(), "end %d RETRAINS %u, expected 2 (both directions once)", end, retrains);
    }
    if (causes.empty()) bench.report().error(bench.time(), "end %d logged no retrain", end);
    for (int cause : causes) {
      if (cause != kCauseSoftware) {
        bench.report().error(bench.time(), "end %d logged a retrain with cause %d, expected %d", end, cause,
                             kCauseSoftware);
      }
    }
  }
  return bench.finish(name);
}

int test_retrain_cross(BenchOptions& options) { return retrain_cross(options, "review_retrain_cross", 1); }
int test_retrain_cross_lost_a(BenchOptions& options) {
  return retrain_cross(options, "review_retrain_cross_lost_a", 0);
}
int test_retrain_cross_clean(BenchOptions& options) {
  return retrain_cross(options, "review_retrain_cross_clean", -1);
}

// REMOTE WRITE BEHIND A LOST ACK
// A's REMOTE read of B's FAST_CAP completes, and A's ACK of B's response is corrupted on A's wire,
// so B keeps the response in flight and sends it again one sideband timeout later. A writes B's
// FAST_CAP through the window in the next cycle. B must perform the write and answer it after the
// repeated response, A must drop that repeated response by its access number, and the write must
// end with PREADY and no PSLVERR on the write's own response.
int test_remote_ack_lost(BenchOptions& options) {
  const char* name = "review_remote_ack_lost";
  Bench bench(options);
  ApbPair apb(bench);
  SidebandLog log(bench);
  if (!bring_up(bench, apb)) return bench.finish(name);
  apb[1].write_ok(AGD_FAST_CAP, 9);
  apb[0].write_ok(AGD_IRQ_STATUS, kIrqAll);
  bench.run(3000);
  if (!log.idle(kSbSlot)) bench.report().error(bench.time(), "setup: sideband not idle");

  std::array<size_t, kEnds> from{log.frames[0].size(), log.frames[1].size()};
  bench.sideband(0).drop_type = kSbAck;
  apb[0].set_limit(ApbPort::kRemoteLimit);
  ApbResult read = apb[0].read(kRemoteBase + AGD_FAST_CAP);
  ApbResult write = apb[0].write(kRemoteBase + AGD_FAST_CAP, 6);
  bench.run(2 * kSbSlot);
  ApbResult back = apb[0].read(kRemoteBase + AGD_FAST_CAP);
  apb[0].set_limit(ApbPort::kLocalLimit);
  bench.run(2 * kSbSlot);
  uint32_t local = apb[1].read_ok(AGD_FAST_CAP);
  uint32_t irq = apb[0].read_ok(AGD_IRQ_STATUS);

  const ApbResult* accesses[] = {&read, &write, &back};
  const char* names[] = {"read", "write", "read back"};
  for (int i = 0; i < 3; i++) {
    std::printf("%s: setup in cycle %llu, %s in cycle %llu, data 0x%08x\n", names[i],
                static_cast<unsigned long long>(accesses[i]->start), apb_status_name(accesses[i]->status),
                static_cast<unsigned long long>(accesses[i]->end), accesses[i]->data);
  }
  for (int end = 0; end < kEnds; end++) log.print(end, from[end], "sideband");

  // Frames of the three accesses
  int read_access = -1;
  int write_access = -1;
  for (size_t i = from[0]; i < log.frames[0].size(); i++) {
    const SbFrame& frame = log.frames[0][i];
    if (frame.type() == kSbRegRead && read_access < 0) read_access = frame.access();
    if (frame.type() == kSbRegWrite && write_access < 0) write_access = frame.access();
  }
  std::vector<SbFrame> read_responses;
  std::vector<SbFrame> write_responses;
  size_t write_response_index = 0;
  size_t last_read_response_index = 0;
  for (size_t i = from[1]; i < log.frames[1].size(); i++) {
    const SbFrame& frame = log.frames[1][i];
    if (frame.type() != kSbRegResponse) continue;
    if (frame.access() == read_access && write_responses.empty()) {
      read_responses.push_back(frame);
      last_read_response_index = i;
    }
    if (frame.access() == write_access) {
      if (write_responses.empty()) write_response_index = i;
      write_responses.push_back(frame);
    }
  }
  bool acked = false;
  SbFrame lost_ack;
  for (size_t i = from[0]; i < log.frames[0].size() && !acked; i++) {
    if (log.frames[0][i].type() != kSbAck) continue;
    lost_ack = log.frames[0][i];
    acked = true;
  }

  // Setup: the first ACK on A's wire was the one of the response, and B repeated the response
  bool setup = read.ok() && read.data == 9 && bench.sideband(0).frames_dropped == 1 && acked &&
               !read_responses.empty() && lost_ack.acked_tag() == read_responses[0].tag() &&
               read_responses.size() == 2 && read_responses[1].start >= read_responses[0].finish + kSbTimeout;
  if (!setup) {
    bench.report().error(bench.time(), "setup: read ended with %s, data 0x%08x, %llu ACKs corrupted on A's wire, "
                         "%zu copies of the read response (access %d)", apb_status_name(read.status), read.data,
                         static_cast<unsigned long long>(bench.sideband(0).frames_dropped), read_responses.size(),
                         read_access);
  } else {
    std::printf("read response repeated from cycle %llu, %llu cycles after the first copy ended; write set up in cycle "
                "%llu\n", static_cast<unsigned long long>(read_responses[1].start),
                static_cast<unsigned long long>(read_responses[1].start - read_responses[0].finish),
                static_cast<unsigned long long>(write.start));
  }

  // The write is answered once, after the repeated read response, and only its own answer ends it
  if (!write.ok()) {
    bench.report().error(bench.time(), "REMOTE write ended with %s in cycle %llu, %llu cycles after its setup; "
                         "expected PREADY without PSLVERR", apb_status_name(write.status),
                         static_cast<unsigned long long>(write.end),
                         static_cast<unsigned long long>(write.end - write.start));
  }
  if (write_responses.size() != 1) {
    bench.report().error(bench.time(), "B sent %zu responses with the write's access number %d, expected one",
                         write_responses.size(), write_access);
  } else {
    const SbFrame& answer = write_responses[0];
    if (answer.bits(32, 32) || answer.bits(31, 0) != 0) {
      bench.report().error(bench.time(), "write response with error %llu and data 0x%08llx, expected 0 and 0",
                           static_cast<unsigned long long>(answer.bits(32, 32)),
                           static_cast<unsigned long long>(answer.bits(31, 0)));
    }
    if (write_response_index < last_read_response_index) {
      bench.report().error(bench.time(), "write response sent ahead of the repeated read response");
    }
    if (write.ok() && write.end <= answer.finish) {
      bench.report().error(bench.time(), "REMOTE write ended in cycle %llu, before its response frame ended in cycle "
                           "%llu", static_cast<unsigned long long>(write.end),
                           static_cast<unsigned long long>(answer.finish));
    }
  }
  if (!back.ok() || back.data != 6 || local != 6) {
    bench.report().error(bench.time(), "FAST_CAP at B reads 0x%08x through the window (%s) and 0x%08x locally, "
                         "expected 6", back.data, apb_status_name(back.status), local);
  }
  if (irq & kIrqRemoteTimeout) bench.report().error(bench.time(), "A raised remote_timeout, IRQ_STATUS %02x", irq);

  apb[1].write_ok(AGD_FAST_CAP, AGD_FAST_CAP_RESET);
  bench.run(2000);
  return bench.finish(name);
}

// REMOTE READS CROSSING
// Both ends read the far FAST_CAP in the same cycle with both sidebands idle. The order of the
// frames on each wire is printed and left free, and both reads must return the far value.
int test_remote_cross(BenchOptions& options) {
  const char* name = "review_remote_cross";
  Bench bench(options);
  ApbPair apb(bench);
  SidebandLog log(bench);
  if (!bring_up(bench, apb)) return bench.finish(name);
  const std::array<uint32_t, kEnds> values{5, 9};
  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(AGD_FAST_CAP, values[end]);
    apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
  }
  bench.run(3000);
  if (!log.idle(2 * kSbSlot)) bench.report().error(bench.time(), "setup: sideband not idle");

  std::array<size_t, kEnds> from{log.frames[0].size(), log.frames[1].size()};
  for (int end = 0; end < kEnds; end++) {
    apb[end].set_limit(ApbPort::kRemoteLimit);
    apb[end].start(kRemoteBase + AGD_FAST_CAP, false);
  }
  apb_both(bench, apb[0], apb[1]);
  for (int end = 0; end < kEnds; end++) apb[end].set_limit(ApbPort::kLocalLimit);
  bench.run(2 * kSbSlot);

  for (int end = 0; end < kEnds; end++) {
    const ApbResult& result = apb[end].result();
    std::printf("end %d: setup in cycle %llu, %s in cycle %llu (%llu cycles), data 0x%08x\n", end,
                static_cast<unsigned long long>(result.start), apb_status_name(result.status),
                static_cast<unsigned long long>(result.end), static_cast<unsigned long long>(result.end - result.start),
                result.data);
    if (!result.ok() || result.data != values[1 - end]) {
      bench.report().error(bench.time(), "end %d REMOTE read of FAST_CAP ended with %s, data 0x%08x; expected 0x%08x",
                           end, apb_status_name(result.status), result.data, values[1 - end]);
    }
    if (result.end > result.start + 1 + kRemoteTimeout) {
      bench.report().error(bench.time(), "end %d REMOTE read took %llu cycles, past the remote timeout", end,
                           static_cast<unsigned long long>(result.end - result.start));
    }
  }
  for (int end = 0; end < kEnds; end++) {
    log.print(end, from[end], "sideband");
    std::printf("order on the wire of end %d: %s\n", end, log.order(end, from[end]).c_str());
    uint32_t irq = apb[end].read_ok(AGD_IRQ_STATUS);
    if (irq & kIrqRemoteTimeout) bench.report().error(bench.time(), "end %d raised remote_timeout", end);
    apb[end].write_ok(AGD_FAST_CAP, AGD_FAST_CAP_RESET);
  }
  bench.run(2000);
  return bench.finish(name);
}

}  // namespace

LinkTestEntry review_retrain_cross_entry("review_retrain_cross", test_retrain_cross);
LinkTestEntry review_retrain_cross_lost_a_entry("review_retrain_cross_lost_a", test_retrain_cross_lost_a);
LinkTestEntry review_retrain_cross_clean_entry("review_retrain_cross_clean", test_retrain_cross_clean);
LinkTestEntry review_remote_ack_lost_entry("review_remote_ack_lost", test_remote_ack_lost);
LinkTestEntry review_remote_cross_entry("review_remote_cross", test_remote_cross);

}  // namespace agd
