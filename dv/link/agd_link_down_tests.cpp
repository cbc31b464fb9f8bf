#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;

// Nine transmissions of one message, each followed by the 1,600-clock timeout, take about 19,800
// clocks; the bound leaves room for a message that waits behind others and for a second end.
constexpr uint64_t kSidebandFailCycles = 60000;
constexpr uint64_t kPollCycles = 200;
constexpr uint64_t kClosedCycles = 3000;

const char* state_name(int state) {
  static const char* const names[] = {"RESET", "PARAM", "TRAIN", "ALIGN", "ACTIVE", "RETRAIN", "LINK_DOWN", "7"};
  return names[state & 7];
}

struct LinkStatus {
  bool read = false;
  int tx = 0;
  int rx = 0;
  bool up = false;
  int cause = 0;
  int tx_epoch = 0;
  int rx_epoch = 0;
  int tx_width = 0;
  int rx_width = 0;
  bool down() const { return tx == AGD_STATE_LINK_DOWN && rx == AGD_STATE_LINK_DOWN; }
};

LinkStatus read_status(Bench& bench, int end) {
  LinkStatus status;
  uint32_t value = 0;
  status.read = bench.apb_read(end, AGD_STATUS, value);
  status.tx = static_cast<int>((value & AGD_STATUS_TX_STATE_MASK) >> AGD_STATUS_TX_STATE_SHIFT);
  status.rx = static_cast<int>((value & AGD_STATUS_RX_STATE_MASK) >> AGD_STATUS_RX_STATE_SHIFT);
  status.up = value & AGD_STATUS_LINK_UP_MASK;
  status.cause = static_cast<int>((value & AGD_STATUS_DOWN_CAUSE_MASK) >> AGD_STATUS_DOWN_CAUSE_SHIFT);
  status.tx_epoch = static_cast<int>((value & AGD_STATUS_TX_EPOCH_MASK) >> AGD_STATUS_TX_EPOCH_SHIFT);
  status.rx_epoch = static_cast<int>((value & AGD_STATUS_RX_EPOCH_MASK) >> AGD_STATUS_RX_EPOCH_SHIFT);
  status.tx_width = static_cast<int>((value & AGD_STATUS_TX_WIDTH_MASK) >> AGD_STATUS_TX_WIDTH_SHIFT);
  status.rx_width = static_cast<int>((value & AGD_STATUS_RX_WIDTH_MASK) >> AGD_STATUS_RX_WIDTH_SHIFT);
  if (!status.read) bench.report().error(bench.time(), "end %d STATUS read ended with PSLVERR", end);
  return status;
}

// STATE TRACE
// Polled states of both ends, printed on every change, so a log shows which state each direction
// left for LINK_DOWN or PARAM. Polling misses states shorter than the poll period.
class StateTrace {
 public:
  explicit StateTrace(Bench& bench) : bench_(bench) {}

  LinkStatus poll(int end) {
    LinkStatus status = read_status(bench_, end);
    if (!seen_[end] || status.tx != last_[end].tx || status.rx != last_[end].rx || status.cause != last_[end].cause) {
      std::printf("cycle %llu: end %d tx %s, rx %s, cause %d, link_up %d\n",
                  static_cast<unsigned long long>(bench_.time()), end, state_name(status.tx), state_name(status.rx),
                  status.cause, status.up);
      if (status.tx == AGD_STATE_LINK_DOWN && seen_[end] && last_[end].tx != AGD_STATE_LINK_DOWN) {
        tx_before_down[end] = last_[end].tx;
      }
      if (status.rx == AGD_STATE_LINK_DOWN && seen_[end] && last_[end].rx != AGD_STATE_LINK_DOWN) {
        rx_before_down[end] = last_[end].rx;
        first_cause[end] = first_cause[end] ? first_cause[end] : status.cause;
      }
    }
    if (status.cause && !first_cause[end]) first_cause[end] = status.cause;
    last_[end] = status;
    seen_[end] = true;
    return status;
  }

  // Polls both ends until both directions of every end in the mask are in LINK_DOWN
  bool wait_down(uint32_t ends, uint64_t timeout) {
    uint64_t start = bench_.time();
    while (bench_.time() - start < timeout) {
      bool all = true;
      for (int end = 0; end < kEnds; end++) {
        LinkStatus status = poll(end);
        if ((ends >> end) & 1u) all = all && status.down();
      }
      if (all) return true;
      bench_.run(kPollCycles);
    }
    return false;
  }

  const LinkStatus& last(int end) const { return last_[end]; }

  std::array<int, kEnds> tx_before_down{-1, -1};
  std::array<int, kEnds> rx_before_down{-1, -1};
  std::array<int, kEnds> first_cause{};

 private:
  Bench& bench_;
  std::array<LinkStatus, kEnds> last_{};
  std::array<bool, kEnds> seen_{};
};

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

// Polls an end until its transmitter is back in PARAM, the mark of a link reset, and reports the
// last state seen before it
bool wait_link_reset(Bench& bench, StateTrace& trace, int end, uint64_t timeout, int& last_tx) {
  uint64_t start = bench.time();
  while (bench.time() - start < timeout) {
    LinkStatus status = trace.poll(end);
    if (status.tx == AGD_STATE_PARAM) return true;
    last_tx = status.tx;
    bench.run(8);
  }
  return false;
}

bool registers_answer(Bench& bench) {
  uint32_t id = 0;
  if (bench.apb_read(0, AGD_ID, id) && id == AGD_ID_VALUE) return true;
  bench.report().error(bench.time(), "the register file does not answer (ID 0x%08x)", id);
  return false;
}

void light_traffic(Bench& bench, bool axi) {
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.3;
    bench.backpressure(end, 0.85, 0.0002);
  }
  bench.axi().enable(axi);
  for (int end = 0; end < kEnds; end++) {
    AxiDriver& driver = bench.axi().driver(end);
    driver.gap = 0.4;
    driver.max_len = 15;
    driver.full_length_chance = 0.0;
  }
}

void sideband_fault(Bench& bench, int transmitter, bool corrupt, bool on) {
  if (corrupt) {
    bench.sideband(transmitter).set_corrupt(on);
  } else {
    bench.sideband(transmitter).set_cut(on);
  }
}

// CHECKS IN LINK_DOWN
// Both directions down with the cause, link_up low, the link_down interrupt raised, and no
// coherence or stream ready for a while
void check_down(Bench& bench, int end, const std::vector<int>& causes, const char* label) {
  LinkStatus status = read_status(bench, end);
  bool cause_ok = false;
  for (int cause : causes) cause_ok = cause_ok || status.cause == cause;
  if (!status.down() || status.up || !cause_ok) {
    bench.report().error(bench.time(), "%s: end %d tx %s, rx %s, link_up %d, cause %d, expected both LINK_DOWN, "
                         "link_up 0 and cause %d", label, end, state_name(status.tx), state_name(status.rx),
                         status.up, status.cause, causes.front());
  }
  uint32_t irq = 0;
  bench.apb_read(end, AGD_IRQ_STATUS, irq);
  if (!(irq & AGD_IRQ_LINK_DOWN)) {
    bench.report().error(bench.time(), "%s: end %d IRQ_STATUS %08x without link_down", label, end, irq);
  }
}

void check_ports_closed(Bench& bench, uint32_t ends, uint64_t cycles, const char* label) {
  uint64_t open_at = 0;
  int open_end = -1;
  int open_port = -1;
  bench.run_until(
      [&] {
        for (int end = 0; end < kEnds; end++) {
          if (!((ends >> end) & 1u) || bench.in_reset(end)) continue;
          for (int port = 0; port < kPortVcs; port++) {
            if (bench.tx_ready(end, port)) {
              open_at = bench.time();
              open_end = end;
              open_port = port;
              return true;
            }
          }
        }
        return false;
      },
      cycles);
  if (open_end >= 0) {
    bench.report().error(open_at, "%s: end %d ready high on port %d in LINK_DOWN", label, open_end, open_port);
  }
}

// Every transaction outstanding at LINK_DOWN and every new one completes, with SLVERR for what the
// link can no longer carry
void check_axi_in_down(Bench& bench, uint32_t ends, const char* label) {
  AxiTraffic& axi = bench.axi();
  const AxiStats& stats = axi.stats();
  uint64_t errors = stats.flagged_errors[kWrite] + stats.flagged_errors[kRead];
  uint64_t taken = stats.taken[kWrite] + stats.taken[kRead];
  bench.run(4000);
  if (stats.taken[kWrite] + stats.taken[kRead] == taken) {
    bench.report().error(bench.time(), "%s: no AXI request taken in 4000 cycles of LINK_DOWN", label);
  }
  axi.traffic(false);
  bool idle = bench.run_until(
      [&] {
        for (int end = 0; end < kEnds; end++) {
          if (!((ends >> end) & 1u)) continue;
          AxiDriver& driver = axi.driver(end);
          if (driver.outstanding(kWrite) + driver.outstanding(kRead) > 0) return false;
        }
        return true;
      },
      8000);
  if (!idle) {
    for (int end = 0; end < kEnds; end++) {
      if (!((ends >> end) & 1u)) continue;
      bench.report().error(bench.time(), "%s: end %d still has %d writes and %d reads outstanding 8000 cycles into "
                           "LINK_DOWN", label, end, axi.driver(end).outstanding(kWrite),
                           axi.driver(end).outstanding(kRead));
    }
  }
  uint64_t slverr = stats.flagged_errors[kWrite] + stats.flagged_errors[kRead] - errors;
  std::printf("%s: %llu AXI completions with SLVERR in LINK_DOWN\n", label, static_cast<unsigned long long>(slverr));
  if (slverr == 0) bench.report().error(bench.time(), "%s: no AXI transaction completed with SLVERR", label);
  axi.traffic(true);
}

// A failed sideband holds until reset, so a software retrain changes nothing
void check_retrain_ignored(Bench& bench, int end, int cause, const char* label) {
  bench.apb_write(end, AGD_CMD, AGD_CMD_CLEAR_FAILED | AGD_CMD_RETRAIN);
  bench.run(6000);
  for (int side = 0; side < kEnds; side++) {
    LinkStatus status = read_status(bench, side);
    if (!status.down() || status.cause != cause) {
      bench.report().error(bench.time(), "%s: after CMD retrain at end %d, end %d tx %s, rx %s, cause %d, expected "
                           "LINK_DOWN with cause %d", label, end, side, state_name(status.tx), state_name(status.rx),
                           status.cause, cause);
    }
  }
}

// Reset of both ends with the wires mended: the link comes up and carries traffic again
bool recover_by_reset(Bench& bench, const char* label) {
  for (int end = 0; end < kEnds; end++) {
    bench.sideband(end).set_cut(false);
    bench.sideband(end).set_corrupt(false);
  }
  if (!bring_up(bench)) return false;
  bench.axi().link_down(false);
  for (int end = 0; end < kEnds; end++) {
    LinkStatus status = read_status(bench, end);
    if (status.cause != 0 || !status.up) {
      bench.report().error(bench.time(), "%s: end %d cause %d, link_up %d after the reset", label, end, status.cause,
                           status.up);
    }
  }
  std::array<uint64_t, kEnds> delivered{bench.model().delivered_total(0), bench.model().delivered_total(1)};
  bench.run(5000);
  for (int end = 0; end < kEnds; end++) {
    if (bench.model().delivered_total(end) == delivered[end]) {
      bench.report().error(bench.time(), "%s: end %d received nothing in 5000 cycles after the reset", label, end);
    }
  }
  return true;
}

// PORTS ACROSS A LINK RESET
// The surviving end must keep its coherence and stream ports closed until a credit count of the new
// session can have reached it, which is one channel delay after the far end's first fresh flit
class ReopenWatch {
 public:
  ReopenWatch(Bench& bench, int end) : bench_(bench), end_(end) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  ReopenWatch(const ReopenWatch&) = delete;
  ReopenWatch& operator=(const ReopenWatch&) = delete;

  void arm() {
    armed_ = true;
    far_flits_ = 0;
    opened_ = 0;
  }

  void check(const char* label) {
    armed_ = false;
    int far = 1 - end_;
    uint64_t bound = far_flits_ + static_cast<uint64_t>(bench_.options().delay[far]);
    std::printf("%s: far flits of the new session from cycle %llu, end %d ports open in cycle %llu\n", label,
                static_cast<unsigned long long>(far_flits_), end_, static_cast<unsigned long long>(opened_));
    if (!far_flits_ || !opened_) {
      bench_.report().error(bench_.time(), "%s: no new session seen (far flits %llu, ports open %llu)", label,
                            static_cast<unsigned long long>(far_flits_), static_cast<unsigned long long>(opened_));
    } else if (opened_ + kSlack < bound) {
      bench_.report().error(bench_.time(), "%s: end %d opened its ports in cycle %llu, before a credit of the new "
                            "session could arrive (%llu)", label, end_, static_cast<unsigned long long>(opened_),
                            static_cast<unsigned long long>(bound));
    }
  }

 private:
  static constexpr uint64_t kSlack = 8;  // poll after the edge, monitor lock a few cycles late

  void cycle() {
    if (!armed_ || bench_.in_reset(end_)) return;
    uint64_t now = bench_.time() - 1;
    int far = 1 - end_;
    if (!far_flits_ && bench_.monitor(far).carrying_flits() && bench_.checker().session_fresh(far)) far_flits_ = now;
    for (int port = 0; port < kPortVcs && !opened_; port++) {
      if (bench_.tx_ready(end_, port)) opened_ = now;
    }
  }

  Bench& bench_;
  int end_;
  bool armed_ = false;
  uint64_t far_flits_ = 0;
  uint64_t opened_ = 0;
};

// TESTS: SIDEBAND FAILURE
// The sideband is cut both ways from reset, so no HELLO is ever acknowledged. Both ends give up
// after the retry limit with both directions in LINK_DOWN, cause 3.
int test_down_sideband_reset(BenchOptions& options) {
  Bench bench(options);
  light_traffic(bench, true);
  StateTrace trace(bench);
  for (int end = 0; end < kEnds; end++) bench.sideband(end).set_cut(true);
  bench.axi().link_down(true);
  bench.reset_both(20);
  if (!registers_answer(bench)) return bench.finish("down_sideband_reset");

  uint64_t start = bench.time();
  bool down = trace.wait_down(0x3, kSidebandFailCycles);
  std::printf("both ends in LINK_DOWN %llu cycles after reset\n", static_cast<unsigned long long>(bench.time() - start));
  if (!down) {
    bench.report().error(bench.time(), "no LINK_DOWN at both ends with the sideband cut from reset");
    return bench.finish("down_sideband_reset");
  }
  for (int end = 0; end < kEnds; end++) check_down(bench, end, {AGD_DOWN_SIDEBAND}, "cut from reset");
  for (int end = 0; end < kEnds; end++) {
    if (bench.monitor(end).carrying_flits()) {
      bench.report().error(bench.time(), "end %d sends flits without a sideband", end);
    }
  }
  check_ports_closed(bench, 0x3, kClosedCycles, "cut from reset");
  check_axi_in_down(bench, 0x3, "cut from reset");
  check_retrain_ignored(bench, 0, AGD_DOWN_SIDEBAND, "cut from reset");
  recover_by_reset(bench, "cut from reset");
  return bench.finish("down_sideband_reset");
}

// With traffic on every stack, A's frames are corrupted on the wire and a remote read at A needs
// the sideband. A gives up first. B then loses A's flits, its own retrain request gets no
// acknowledgment, and it gives up as well.
int test_down_sideband_active(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  light_traffic(bench, true);
  StateTrace trace(bench);
  ApbPort remote(bench, 0, ApbPort::kRemoteLimit);
  if (!bring_up(bench) || !registers_answer(bench)) return bench.finish("down_sideband_active");
  bench.run(3000 + bench.rng()() % 2000);

  bench.sideband(0).set_corrupt(true);
  bench.axi().link_down(true);
  remote.start(kRemoteBase + AGD_ID, false);
  uint64_t cut = bench.time();

  // A's APB is busy with the remote read until it times out, so A is polled only after it
  bool remote_done = bench.run_until([&] { return remote.poll(); }, kSidebandFailCycles);
  bool down = trace.wait_down(0x3, 2 * kSidebandFailCycles);
  std::printf("A's frames corrupted from cycle %llu, %llu frames hit, both ends down by cycle %llu\n",
              static_cast<unsigned long long>(cut), static_cast<unsigned long long>(bench.sideband(0).frames_corrupted),
              static_cast<unsigned long long>(bench.time()));
  if (!down) {
    bench.report().error(bench.time(), "no LINK_DOWN at both ends with A's sideband frames corrupted");
    return bench.finish("down_sideband_active");
  }
  if (trace.tx_before_down[0] != AGD_STATE_ACTIVE || trace.rx_before_down[0] != AGD_STATE_ACTIVE) {
    std::printf("note: end A was seen in tx %s and rx %s before LINK_DOWN\n", state_name(trace.tx_before_down[0]),
                state_name(trace.rx_before_down[0]));
  }
  const ApbResult& result = remote.result();
  if (!remote_done || !result.error()) {
    bench.report().error(bench.time(), "remote read at A ended with %s, expected PSLVERR",
                         remote_done ? apb_status_name(result.status) : "nothing");
  }

  // A remote access on a failed sideband ends in the cycle after it is taken, and PREADY follows in
  // the next cycle, as late as a local access at the most. One cycle more is allowed for where the
  // access is taken.
  ApbResult local = remote.read(AGD_ID);
  ApbResult late = remote.read(kRemoteBase + AGD_ID);
  uint64_t local_cycles = local.end - local.start;
  uint64_t took = late.end - late.start;
  std::printf("remote read on the failed sideband: %s after %llu cycles, local read %llu cycles\n",
              apb_status_name(late.status), static_cast<unsigned long long>(took),
              static_cast<unsigned long long>(local_cycles));
  if (!late.error() || took > local_cycles + 1) {
    bench.report().error(bench.time(), "remote read on the failed sideband ended with %s after %llu cycles, expected "
                         "PSLVERR within %llu", apb_status_name(late.status), static_cast<unsigned long long>(took),
                         static_cast<unsigned long long>(local_cycles + 1));
  }

  for (int end = 0; end < kEnds; end++) check_down(bench, end, {AGD_DOWN_SIDEBAND}, "sideband failed in ACTIVE");
  check_ports_closed(bench, 0x3, kClosedCycles, "sideband failed in ACTIVE");
  check_axi_in_down(bench, 0x3, "sideband failed in ACTIVE");
  check_retrain_ignored(bench, 1, AGD_DOWN_SIDEBAND, "sideband failed in ACTIVE");
  recover_by_reset(bench, "sideband failed in ACTIVE");
  return bench.finish("down_sideband_active");
}

// The sideband from B to A is cut as A's transmitter enters TRAIN at bring-up. No MAP reaches A and
// no acknowledgment of A's MAP comes back, so both ends give up during training and alignment.
int test_down_sideband_train(BenchOptions& options) {
  Bench bench(options);
  light_traffic(bench, false);
  StateTrace trace(bench);
  bench.reset_both(20);
  bool training = false;
  uint64_t start = bench.time();
  while (bench.time() - start < kBringUpCycles) {
    LinkStatus status = trace.poll(0);
    if (status.tx == AGD_STATE_TRAIN) {
      training = true;
      break;
    }
    if (status.tx > static_cast<int>(AGD_STATE_TRAIN)) break;
  }
  if (!training) {
    bench.report().error(bench.time(), "setup: A's transmitter never seen in TRAIN at bring-up");
    return bench.finish("down_sideband_train");
  }
  bench.sideband(1).set_cut(true);
  std::printf("sideband from B cut in cycle %llu\n", static_cast<unsigned long long>(bench.time()));

  if (!trace.wait_down(0x3, 2 * kSidebandFailCycles)) {
    bench.report().error(bench.time(), "no LINK_DOWN at both ends with B's sideband cut during training");
    return bench.finish("down_sideband_train");
  }
  for (int end = 0; end < kEnds; end++) {
    std::printf("end %d left tx %s and rx %s for LINK_DOWN\n", end, state_name(trace.tx_before_down[end]),
                state_name(trace.rx_before_down[end]));
    check_down(bench, end, {AGD_DOWN_SIDEBAND}, "sideband cut in TRAIN");
  }
  check_ports_closed(bench, 0x3, kClosedCycles, "sideband cut in TRAIN");
  recover_by_reset(bench, "sideband cut in TRAIN");
  return bench.finish("down_sideband_train");
}

// The sideband is cut both ways under traffic and A then asks for a retrain. A's retrain request
// never arrives, so A's transmitter is still retraining when the retry limit runs out. B's receiver
// sees A's PRBS instead of flits and retrains in turn. The first cause of each end is kept.
int test_down_sideband_retrain(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  light_traffic(bench, true);
  StateTrace trace(bench);
  if (!bring_up(bench) || !registers_answer(bench)) return bench.finish("down_sideband_retrain");
  bench.run(3000 + bench.rng()() % 2000);

  bool corrupt = bench.rng()() % 2;
  for (int end = 0; end < kEnds; end++) sideband_fault(bench, end, corrupt, true);
  bench.axi().link_down(true);
  bench.apb_write(0, AGD_CMD, AGD_CMD_RETRAIN);
  std::printf("sideband %s both ways and CMD retrain at A in cycle %llu\n", corrupt ? "corrupted" : "cut",
              static_cast<unsigned long long>(bench.time()));

  if (!trace.wait_down(0x3, 2 * kSidebandFailCycles)) {
    bench.report().error(bench.time(), "no LINK_DOWN at both ends after a retrain without a sideband");
    return bench.finish("down_sideband_retrain");
  }
  for (int end = 0; end < kEnds; end++) {
    std::printf("end %d left tx %s and rx %s for LINK_DOWN, first cause %d\n", end,
                state_name(trace.tx_before_down[end]), state_name(trace.rx_before_down[end]), trace.first_cause[end]);

    // A receive direction that ran out of lanes first keeps cause 2
    std::vector<int> causes{AGD_DOWN_SIDEBAND};
    if (trace.first_cause[end] == AGD_DOWN_FEW_LANES) causes.push_back(AGD_DOWN_FEW_LANES);
    check_down(bench, end, causes, "sideband failed in a retrain");
  }
  check_ports_closed(bench, 0x3, kClosedCycles, "sideband failed in a retrain");
  check_axi_in_down(bench, 0x3, "sideband failed in a retrain");
  recover_by_reset(bench, "sideband failed in a retrain");
  return bench.finish("down_sideband_retrain");
}

// TESTS: LINK RESET IN A RETRAIN
// B is held in reset while A retrains from software, so A's transmitter waits for a MAP that only
// the new session can send. B's HELLO then arrives with A's transmitter still retraining.
int test_down_reset_in_retrain(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  light_traffic(bench, true);
  StateTrace trace(bench);
  ReopenWatch watch(bench, 0);
  if (!bring_up(bench) || !registers_answer(bench)) return bench.finish("down_reset_in_retrain");

  for (int round = 0; round < 2; round++) {
    bench.run(2000 + bench.rng()() % 2000);
    bench.set_reset(1, true);
    bench.run(20);
    bench.apb_write(0, AGD_CMD, AGD_CMD_RETRAIN);
    bench.run(100 + bench.rng()() % 400);
    LinkStatus before = trace.poll(0);
    bench.set_reset(1, false);
    int last_tx = before.tx;
    bool in_param = wait_link_reset(bench, trace, 0, 20000, last_tx);
    watch.arm();
    std::printf("round %d: A's transmitter in %s when B left reset, %s before the link reset\n", round,
                state_name(before.tx), state_name(last_tx));
    if (!in_param) bench.report().error(bench.time(), "round %d: A never returned to PARAM after B's reset", round);
    if (before.tx != AGD_STATE_RETRAIN && before.tx != AGD_STATE_TRAIN) {
      bench.report().error(bench.time(), "setup: A's transmitter in %s after CMD retrain, not retraining",
                           state_name(before.tx));
    }
    if (!bench.wait_link_up(kBringUpCycles)) break;
    watch.check("link reset in a retrain");
    uint32_t lost = 0;
    bench.apb_read(0, AGD_LOST_FLITS, lost);
    std::printf("round %d: A counts %u lost flits\n", round, lost);
  }
  return bench.finish("down_reset_in_retrain");
}

// B retrains its receive direction from software and is reset while A's transmitter waits in ALIGN
// for B's ready, which a reset B never sends
int test_down_reset_in_align(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  light_traffic(bench, true);
  StateTrace trace(bench);
  ReopenWatch watch(bench, 0);
  if (!bring_up(bench) || !registers_answer(bench)) return bench.finish("down_reset_in_align");

  int hits = 0;
  for (int round = 0; round < 3; round++) {
    bench.run(2000 + bench.rng()() % 2000);
    bench.apb_write(1, AGD_CMD, AGD_CMD_RETRAIN);
    bool aligning = false;
    uint64_t start = bench.time();
    while (bench.time() - start < 20000) {
      LinkStatus status = trace.poll(0);
      if (status.tx == AGD_STATE_ALIGN) {
        aligning = true;
        break;
      }
    }
    if (!aligning) {
      bench.report().error(bench.time(), "setup: round %d, A's transmitter not seen in ALIGN after B's retrain", round);
      break;
    }
    bench.set_reset(1, true);
    bench.run(20 + bench.rng()() % 60);
    LinkStatus held = trace.poll(0);
    bench.set_reset(1, false);
    int last_tx = held.tx;
    bool in_param = wait_link_reset(bench, trace, 0, 20000, last_tx);
    watch.arm();
    hits += last_tx == AGD_STATE_ALIGN;
    std::printf("round %d: B reset with A's transmitter in ALIGN, %s when B left reset, %s before the link reset\n",
                round, state_name(held.tx), state_name(last_tx));
    if (!in_param) bench.report().error(bench.time(), "round %d: A never returned to PARAM after B's reset", round);
    if (!bench.wait_link_up(kBringUpCycles)) break;
    watch.check("link reset in ALIGN");
  }
  if (!hits) bench.report().error(bench.time(), "setup: A's transmitter never still in ALIGN at the link reset");
  return bench.finish("down_reset_in_align");
}

// TESTS: A SECOND MAP CHANGE
// B changes its receive map twice in a row under traffic. The lanes from B to A are slow, so the
// ready for the first map can still be on its way to A when the request for the second arrives over
// the sideband. A must follow both maps, and nothing may be lost, duplicated or reordered.
// The small build has the x8 width only, so there B changes its maps through LANE_DISABLE instead:
// lane 3 out, then lane 3 back and lane 5 out. Both lanes are in both of B's maps, so each change
// retrains both of B's directions, and B's transmit map must end without lane 5 as well.
int test_remap_before_ready(BenchOptions& options) {
  constexpr int kFirstOut = 3;
  constexpr int kSecondOut = 5;
  const uint64_t small_mask = ((1ull << kPhysLanes) - 1) & ~(1ull << kSecondOut);
  options.max_skew = 2;
  options.delay = {100, 1500};
  Bench bench(options);
  light_traffic(bench, false);
  StateTrace trace(bench);
  if (!bring_up(bench) || !registers_answer(bench)) return bench.finish("remap_before_ready");

  for (int round = 0; round < 3; round++) {
    bench.run(3000 + bench.rng()() % 2000);
    uint32_t ctrl = 0;
    bench.apb_read(1, AGD_CTRL, ctrl);
    uint32_t first = AGD_WIDTH_X16;
    uint32_t second = AGD_WIDTH_X32;
    LinkStatus before = trace.poll(1);
    if (kSmall) {
      bench.apb_write(1, AGD_LANE_DISABLE_LO, 1u << kFirstOut);
    } else {
      bench.apb_write(1, AGD_CTRL, (ctrl & ~AGD_CTRL_MAX_WIDTH_MASK) | (first << AGD_CTRL_MAX_WIDTH_SHIFT));
    }

    // B's receiver back in ACTIVE on the first new map, then at once the second change
    bool active = false;
    uint64_t start = bench.time();
    while (bench.time() - start < 30000) {
      LinkStatus status = trace.poll(1);
      if (status.rx == AGD_STATE_ACTIVE && status.rx_epoch != before.rx_epoch) {
        active = true;
        break;
      }
    }
    if (!active) {
      bench.report().error(bench.time(), "round %d: B's receiver not back in ACTIVE after the first change", round);
      break;
    }
    if (kSmall) {
      bench.apb_write(1, AGD_LANE_DISABLE_LO, 1u << kSecondOut);
    } else {
      bench.apb_write(1, AGD_CTRL, (ctrl & ~AGD_CTRL_MAX_WIDTH_MASK) | (second << AGD_CTRL_MAX_WIDTH_SHIFT));
    }
    int expected_width = kSmall ? 8 : 32;
    int expected_epoch = (before.rx_epoch + 2) & 0xf;

    // Watch A's transmitter through both changes
    start = bench.time();
    bool done = false;
    while (bench.time() - start < 40000) {
      LinkStatus a = trace.poll(0);
      LinkStatus b = trace.poll(1);
      if (a.tx == AGD_STATE_ACTIVE && b.rx == AGD_STATE_ACTIVE && b.rx_epoch == expected_epoch &&
          a.tx_epoch == expected_epoch) {
        done = true;
        break;
      }
      bench.run(50);
    }
    if (!done) {
      bench.report().error(bench.time(), "round %d: A and B not both ACTIVE on epoch %d after two changes", round,
                           expected_epoch);
      break;
    }
    bench.run(2000);
    if (bench.monitor(0).map().width != expected_width) {
      bench.report().error(bench.time(), "round %d: A transmits at x%d after the second change, expected x%d", round,
                           bench.monitor(0).map().width, expected_width);
    }
    if (!kSmall) continue;

    // Lane 3 is enabled again before the retrains of the second change, so both maps take it back
    if (bench.monitor(0).map().mask != small_mask) {
      bench.report().error(bench.time(), "round %d: A transmits on %03llx after the second change, expected %03llx",
                           round, static_cast<unsigned long long>(bench.monitor(0).map().mask),
                           static_cast<unsigned long long>(small_mask));
    }
    bool settled = bench.run_until(
        [&] { return bench.monitor(1).carrying_flits() && bench.monitor(1).map().mask == small_mask; }, 40000);
    if (!settled) {
      bench.report().error(bench.time(), "round %d: B transmits on %03llx 40000 cycles after the second change, "
                           "expected %03llx", round, static_cast<unsigned long long>(bench.monitor(1).map().mask),
                           static_cast<unsigned long long>(small_mask));
      break;
    }
    std::printf("round %d: A transmits on %03llx, B on %03llx\n", round,
                static_cast<unsigned long long>(bench.monitor(0).map().mask),
                static_cast<unsigned long long>(bench.monitor(1).map().mask));
  }
  if (kSmall) {
    bench.apb_write(1, AGD_LANE_DISABLE_LO, 0);
    bench.run(3000);
  }
  return bench.finish("remap_before_ready");
}

// TESTS: LANE DISABLED IN ALIGN
// B retrains its receive direction from software, and A disables a lane of its transmit map while its
// transmitter waits in ALIGN. The lane stays in the new map, so A asks again once ACTIVE, and the
// map after that must leave the lane out.
int test_lane_disable_in_align(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  light_traffic(bench, true);
  StateTrace trace(bench);
  if (!bring_up(bench) || !registers_answer(bench)) return bench.finish("lane_disable_in_align");

  const int lane = 3;
  bench.run(2000 + bench.rng()() % 2000);
  LinkStatus before = trace.poll(1);
  bench.apb_write(1, AGD_CMD, AGD_CMD_RETRAIN);
  bool aligning = false;
  uint64_t start = bench.time();
  while (bench.time() - start < 20000) {
    LinkStatus status = trace.poll(0);
    if (status.tx == AGD_STATE_ALIGN) {
      aligning = true;
      break;
    }
  }
  if (!aligning) {
    bench.report().error(bench.time(), "setup: A's transmitter not seen in ALIGN after B's retrain");
    return bench.finish("lane_disable_in_align");
  }
  bench.apb_write(0, AGD_LANE_DISABLE_LO, 1u << lane);
  LinkStatus after = trace.poll(0);
  std::printf("lane %d disabled at A with A's transmitter in %s\n", lane, state_name(after.tx));

  // Both maps settle without the lane
  bool settled = false;
  start = bench.time();
  while (!settled && bench.time() - start < 60000) {
    trace.poll(0);
    bench.run(20);
    settled = bench.monitor(0).carrying_flits() && !bench.monitor(0).map().contains(lane) &&
              bench.monitor(0).map().epoch != before.rx_epoch;
  }
  for (int end = 0; end < kEnds; end++) trace.poll(end);
  if (!settled) {
    bench.report().error(bench.time(), "A's flits still striped over lane %d or not flowing 60000 cycles after the "
                         "disable", lane);
  }
  LinkStatus b = trace.poll(1);
  std::printf("B's receive epoch %d before, %d after\n", before.rx_epoch, b.rx_epoch);
  bench.run(3000);
  bench.apb_write(0, AGD_LANE_DISABLE_LO, 0);
  bench.run(3000);
  return bench.finish("lane_disable_in_align");
}

LinkTestEntry sideband_reset_entry("down_sideband_reset", test_down_sideband_reset);
LinkTestEntry sideband_active_entry("down_sideband_active", test_down_sideband_active);
LinkTestEntry sideband_train_entry("down_sideband_train", test_down_sideband_train);
LinkTestEntry sideband_retrain_entry("down_sideband_retrain", test_down_sideband_retrain);
LinkTestEntry reset_retrain_entry("down_reset_in_retrain", test_down_reset_in_retrain);
LinkTestEntry reset_align_entry("down_reset_in_align", test_down_reset_in_align);
LinkTestEntry remap_entry("remap_before_ready", test_remap_before_ready);
LinkTestEntry lane_disable_entry("lane_disable_in_align", test_lane_disable_in_align);

}  // namespace

}  // namespace agd
