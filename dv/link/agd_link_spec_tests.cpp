#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_link_sideband_log.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr int kStream = 4;
constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kSwitchTimeout = 30000;
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;

constexpr uint32_t kLogLostFlits = 5;

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

bool cfg_pending(ApbPort& port) { return CfgStatus::decode(port.read_ok(AGD_CFG_STATUS)).pending; }

bool wait_idle(Bench& bench, ApbPair& apb, uint64_t timeout) {
  uint64_t start = bench.time();
  while (bench.time() - start < timeout) {
    if (!cfg_pending(apb[0]) && !cfg_pending(apb[1])) return true;
    bench.run(16);
  }
  return false;
}

bool commit_and_wait(Bench& bench, ApbPair& apb, StackTracker& tracker, uint32_t enable) {
  size_t before = tracker.switches(0);
  tracker.expect_commit(enable);
  apb[0].write_ok(AGD_SHADOW_CTRL, enable);
  apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
  bool done =
      bench.run_until([&] { return tracker.switches(0) > before && tracker.switches(1) > before; }, kSwitchTimeout) &&
      wait_idle(bench, apb, kSwitchTimeout);
  if (!done) bench.report().error(bench.time(), "commit of stacks %x did not switch both ends", enable);
  return done;
}

// CREDIT REGISTERS
// On a quiet link every count has reached the far end, so CREDIT[v] is exact: the own freed count
// is the buffer depth plus the messages delivered at this end's port, modulo 4,096, and the limit
// is the far end's freed count.
using Delivered = std::array<std::array<uint64_t, kNumVcs>, kEnds>;

void check_credit_registers(Bench& bench, ApbPair& apb, const char* when, const Delivered& session_start) {
  for (int end = 0; end < kEnds; end++) {
    for (int vc = 0; vc < kNumVcs; vc++) {
      uint32_t value = apb[end].read_ok(AGD_CREDIT(vc));
      uint32_t advertised = field(value, AGD_CREDIT_ADVERTISED_MASK, AGD_CREDIT_ADVERTISED_SHIFT);
      uint32_t limit = field(value, AGD_CREDIT_LIMIT_MASK, AGD_CREDIT_LIMIT_SHIFT);
      uint64_t delivered = bench.model().delivered[end][vc] - session_start[end][vc];
      uint64_t far_delivered = bench.model().delivered[1 - end][vc] - session_start[1 - end][vc];
      uint32_t own = static_cast<uint32_t>((kRxBufDepth + delivered) % kCreditMod);
      uint32_t far = static_cast<uint32_t>((kRxBufDepth + far_delivered) % kCreditMod);
      uint32_t stray = value & ~(AGD_CREDIT_ADVERTISED_MASK | AGD_CREDIT_LIMIT_MASK);
      if (advertised != own || limit != far || stray) {
        bench.report().error(bench.time(), "%s: end %d CREDIT[%d] 0x%08x, expected advertised %u and limit %u "
                             "(%llu and %llu delivered)", when, end, vc, value, own, far,
                             static_cast<unsigned long long>(delivered), static_cast<unsigned long long>(far_delivered));
      }
    }
  }
}

// A disable and enable of the stream stack leaves the counts where they stood. A reset of B on a
// quiet link restarts both receivers' counts at the buffer depth, since every entry is free then.
int test_credit_registers(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_credit_registers");

  Delivered session_start{};
  bench.drain(20000);
  bench.run(1500);
  check_credit_registers(bench, apb, "after bring-up", session_start);

  // Stream saturated both ways until each count has wrapped
  bench.traffic(true);
  for (int end = 0; end < kEnds; end++) {
    bench.source(end, kStream).gap = 0.0;
    bench.backpressure(end, 0.8, 0.0003);
  }
  uint64_t wrapped = kCreditMod + 300;
  bool done = bench.run_until(
      [&] {
        return bench.model().delivered[0][kVcStream] > wrapped && bench.model().delivered[1][kVcStream] > wrapped;
      },
      100000);
  if (!done) bench.report().error(bench.time(), "setup: fewer than %llu stream beats delivered at each end",
                                  static_cast<unsigned long long>(wrapped));
  bench.drain(60000);
  bench.run(1500);
  check_credit_registers(bench, apb, "after the counts wrapped", session_start);

  bench.traffic(true);
  for (int end = 0; end < kEnds; end++) bench.source(end, kStream).gap = 0.3;
  commit_and_wait(bench, apb, tracker, kStackAxi | kStackCoh);
  bench.run(2000);
  commit_and_wait(bench, apb, tracker, kStacksAll);
  bench.run(3000);
  bench.drain(60000);
  bench.run(1500);
  check_credit_registers(bench, apb, "after the stream stack was disabled and enabled", session_start);

  session_start = bench.model().delivered;
  bench.set_reset(1, true);
  bench.run(40);
  bench.set_reset(1, false);
  tracker.link_reset();
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_credit_registers");
  bench.traffic(true);
  bench.run(5000);
  bench.drain(60000);
  bench.run(1500);
  check_credit_registers(bench, apb, "after a reset of B", session_start);

  bench.traffic(true);
  bench.run(3000);
  return bench.finish("spec_credit_registers");
}

// BYTE STROBES ON COMMANDS
// A write updates only the bytes whose strobe is set, and this holds for the command bits of CMD and
// COMMIT and for W1C bits, so each command below with byte 0 off must do nothing.
int test_pstrb_commands(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_pstrb_commands");
  bench.run(2000);

  for (int end = 0; end < kEnds; end++) {
    int far = 1 - end;
    for (int e = 0; e < kEnds; e++) {
      apb[e].write_ok(AGD_IRQ_STATUS, kIrqAll);
      apb[e].read_ok(AGD_RETRAINS);
      apb[e].read_ok(AGD_CRC_ERRORS);
    }
    uint64_t steps = bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps;
    uint64_t switches = tracker.switches(0) + tracker.switches(1);

    apb[end].write_ok(AGD_SHADOW_CTRL, kStackAxi | kStackCoh, 0x0);
    uint32_t shadow = apb[end].read_ok(AGD_SHADOW_CTRL);
    if (shadow != kStacksAll) {
      bench.report().error(bench.time(), "end %d SHADOW_CTRL 0x%x after a write with PSTRB 0", end, shadow);
    }
    apb[end].write_ok(AGD_SHADOW_CTRL, kStackAxi | kStackCoh);
    for (uint32_t strobe : {0x0u, 0xeu}) {
      apb[end].write_ok(AGD_CMD, kCmdRetrain | kCmdPoison | kCmdClearFailed, strobe);
      apb[end].write_ok(AGD_COMMIT, AGD_COMMIT_GO, strobe);
    }
    bench.run(6000);

    uint32_t retrains = apb[end].read_ok(AGD_RETRAINS);
    uint32_t far_crc = apb[far].read_ok(AGD_CRC_ERRORS);
    uint32_t irq = apb[end].read_ok(AGD_IRQ_STATUS);
    CfgStatus status = CfgStatus::decode(apb[end].read_ok(AGD_CFG_STATUS));
    uint32_t enables = apb[end].read_ok(AGD_CTRL) & AGD_CTRL_STACK_ENABLE_MASK;
    uint64_t steps_now = bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps;
    uint64_t switches_now = tracker.switches(0) + tracker.switches(1);
    std::printf("end %d after CMD and COMMIT with PSTRB 0 and 0xe: RETRAINS %u, far CRC_ERRORS %u, IRQ_STATUS 0x%02x, "
                "pending %d epoch %d, stack_enable %x, map steps %llu, switches %llu\n", end, retrains, far_crc, irq,
                status.pending, status.epoch, enables, static_cast<unsigned long long>(steps_now - steps),
                static_cast<unsigned long long>(switches_now - switches));
    if (retrains || steps_now != steps || (irq & kIrqRetrain)) {
      bench.report().error(bench.time(), "end %d retrained on a CMD write without byte 0", end);
    }
    if (far_crc) bench.report().error(bench.time(), "end %d poisoned a flit on a CMD write without byte 0", end);
    if (status.pending || status.epoch || switches_now != switches || enables != kStacksAll ||
        bench.quiesce_req(end) || bench.quiesce_req(far)) {
      bench.report().error(bench.time(), "end %d committed on a COMMIT write without byte 0", end);
    }

    // The same command with byte 0 retrains, and the W1C bit it sets obeys the strobes too
    apb[end].write_ok(AGD_SHADOW_CTRL, kStacksAll);
    apb[end].write_ok(AGD_CMD, kCmdRetrain, 0x1);
    bench.run_until([&] { return !bench.monitor(far).carrying_flits(); }, 5000);
    if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_pstrb_commands");
    bench.run(500);
    for (uint32_t strobe : {0x0u, 0xeu}) {
      apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll, strobe);
      irq = apb[end].read_ok(AGD_IRQ_STATUS);
      if (!(irq & kIrqRetrain)) {
        bench.report().error(bench.time(), "end %d IRQ_STATUS 0x%02x: retrain cleared by a write with PSTRB 0x%x", end,
                             irq, strobe);
      }
    }
    apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll, 0x1);
    irq = apb[end].read_ok(AGD_IRQ_STATUS);
    if (irq) bench.report().error(bench.time(), "end %d IRQ_STATUS 0x%02x after a write of ones with PSTRB 0x1", end, irq);
  }

  bench.run(2000);
  return bench.finish("spec_pstrb_commands");
}

// LOST FLITS AT A LINK RESET
// B is reset. Its last trailers carry the newest ACK that A will ever take, and A keeps sending new
// flits until its own link reset, which drops every one of them past that ACK.
int test_lost_flits(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_lost_flits");

  bool watching = false;
  int newest = 0;
  int acked = 0;
  bench.monitor(0).on_flit.push_back([&](const FlitSeen& seen) {
    if (!watching || !seen.crc_ok || !seen.trailer.sequenced()) return;
    if (seen.trailer.seq == seq_add(newest, 1)) newest = seen.trailer.seq;
  });
  bench.monitor(0).on_unmapped.push_back([&](uint64_t) { watching = false; });

  for (int round = 0; round < 2; round++) {
    bool light = round == 1;
    if (light) {
      // Everything acknowledged, then five lone stream beats from A while B is in reset and after
      bench.drain(20000);
      bool quiet = bench.run_until([&] { return bench.checker().last_seq(0) == bench.checker().acked_seq(0); }, 5000);
      if (!quiet) bench.report().error(bench.time(), "setup: flits of A still unacknowledged on a quiet link");
      bench.traffic(true);
      for (int end = 0; end < kEnds; end++) {
        for (int port = 0; port < kPortVcs; port++) bench.source(end, port).enabled = false;
      }
      bench.source(0, kStream).enabled = true;
      bench.source(0, kStream).gap = 1.0;
    } else {
      bench.saturate(0);
      bench.run(3000);
    }

    for (int end = 0; end < kEnds; end++) {
      apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
      apb[end].read_ok(AGD_LOST_FLITS);
    }
    uint32_t pointer = apb[0].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;

    newest = bench.checker().last_seq(0);
    acked = bench.checker().acked_seq(0);
    int acked_at_reset = acked;
    watching = true;
    uint64_t reset_time = bench.time();
    bench.set_reset(1, true);
    for (int cycle = 0; cycle < 240; cycle++) {
      if (cycle == 40) bench.set_reset(1, false);
      if (light && cycle % 48 == 0) bench.source(0, kStream).present_once = true;
      bench.step();
    }
    if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_lost_flits");
    if (watching) bench.report().error(bench.time(), "A's lanes never left flits after B's reset");
    int expected = seq_diff(newest, acked_at_reset);

    uint32_t lost = apb[0].read_ok(AGD_LOST_FLITS);
    uint32_t lost_far = apb[1].read_ok(AGD_LOST_FLITS);
    uint32_t irq = apb[0].read_ok(AGD_IRQ_STATUS);
    uint32_t irq_far = apb[1].read_ok(AGD_IRQ_STATUS);
    uint32_t pointer_now = apb[0].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
    int entries = 0;
    uint32_t logged = 0;
    for (uint32_t index = pointer; index != pointer_now; index = (index + 1) % AGD_ERRLOG_ENTRIES) {
      uint32_t word = apb[0].read_ok(AGD_ERRLOG_CODE(index));
      if (field(word, AGD_ERRLOG_CODE_MASK, AGD_ERRLOG_CODE_SHIFT) != kLogLostFlits) continue;
      entries++;
      logged = word;
    }
    std::printf("round %d: B reset in cycle %llu with A's newest ACK %d; A's last new flit seq %d, %d unacknowledged; "
                "LOST_FLITS %u at A and %u at B; IRQ_STATUS 0x%02x and 0x%02x; %d code-5 log entries (0x%08x)\n",
                round, static_cast<unsigned long long>(reset_time), acked_at_reset, newest, expected, lost, lost_far,
                irq, irq_far, entries, logged);
    if (expected == 0) bench.report().error(bench.time(), "setup: no flit of A unacknowledged at B's reset");
    if (light && expected != 5) std::printf("note: the five beats took %d flits\n", expected);
    if (lost != static_cast<uint32_t>(expected)) {
      bench.report().error(bench.time(), "round %d: A's LOST_FLITS %u, %d flits unacknowledged at its pins", round, lost,
                           expected);
    }
    if (!(irq & kIrqLostFlits)) bench.report().error(bench.time(), "round %d: lost_flits not set at A", round);
    if (lost_far || (irq_far & kIrqLostFlits)) {
      bench.report().error(bench.time(), "round %d: B, the end reset, counts %u lost flits (IRQ_STATUS 0x%02x)", round,
                           lost_far, irq_far);
    }
    uint32_t detail = static_cast<uint32_t>(std::min(expected, 255));
    uint32_t expected_word = kLogLostFlits | (detail << AGD_ERRLOG_DETAIL_SHIFT);
    if (entries != 1 || logged != expected_word) {
      bench.report().error(bench.time(), "round %d: %d lost-flit log entries, last 0x%08x, expected one of 0x%08x", round,
                           entries, logged, expected_word);
    }

    for (int end = 0; end < kEnds; end++) {
      for (int port = 0; port < kPortVcs; port++) {
        bench.source(end, port).enabled = true;
        bench.source(end, port).gap = 0.3;
      }
    }
    bench.run(2000);
  }
  return bench.finish("spec_lost_flits");
}

// QUIESCE HANDSHAKE
// A disable waits for quiesce_ack of the stack at each end that drains. While the test holds the
// acknowledgment back no end may switch, and a port takes nothing after the cycle it raised
// quiesce_req except the message already waiting then. The proposer sends CFG propose only after its
// own acknowledgment, so while A holds it back B has not raised quiesce_req.
struct QuiesceWatch {
  std::array<uint64_t, kEnds> rise{};
  std::array<std::array<uint64_t, kPortVcs>, kEnds> at_rise{};
  std::array<uint64_t, kEnds> low_while_disabled{};
  bool disabled = false;
};

std::vector<int> stack_ports(int stack) {
  if (stack == 2) return {kStream};
  return {0, 1, 2, 3};
}

int test_quiesce_hold(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_quiesce_hold");
  bench.run(1000);

  QuiesceWatch watch;
  int stack = 0;
  bench.on_cycle.push_back([&] {
    for (int end = 0; end < kEnds; end++) {
      bool raised = (bench.quiesce_req(end) >> stack) & 1u;
      if (raised && !watch.rise[end]) {
        watch.rise[end] = bench.time();
        for (int port = 0; port < kPortVcs; port++) watch.at_rise[end][port] = bench.model().accepted[end][port_vc(port)];
      }
      if (watch.disabled && !raised) watch.low_while_disabled[end]++;
    }
  });

  auto check_taken = [&](const char* when) {
    for (int end = 0; end < kEnds; end++) {
      if (!watch.rise[end]) continue;
      for (int port : stack_ports(stack)) {
        uint64_t taken = bench.model().accepted[end][port_vc(port)] - watch.at_rise[end][port];
        if (taken > 1) {
          bench.report().error(bench.time(), "%s: end %d %s took %llu messages from cycle %llu, when it raised "
                               "quiesce_req", when, end, vc_name(port_vc(port)), static_cast<unsigned long long>(taken),
                               static_cast<unsigned long long>(watch.rise[end]));
        }
      }
    }
  };

  // Round 0: the stream disable with A's acknowledgment held. Round 1: the coherence disable with B's.
  for (int round = 0; round < 2; round++) {
    stack = round == 0 ? 2 : 1;
    int holder = round;
    uint32_t mask = kStacksAll & ~(1u << stack);
    for (int end = 0; end < kEnds; end++) {
      for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.3;
      for (int port : stack_ports(stack)) bench.source(end, port).gap = 0.0;
      bench.sinks_open(end);
    }
    bench.run(1000);
    watch = QuiesceWatch();
    size_t before = tracker.switches(0);
    bench.quiesce_ack_hold[holder] = 1u << stack;

    tracker.expect_commit(mask);
    apb[0].write_ok(AGD_SHADOW_CTRL, mask);
    apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
    bench.run(4000);

    bool proposer_pending = cfg_pending(apb[0]);
    uint32_t enables = apb[0].read_ok(AGD_CTRL) & AGD_CTRL_STACK_ENABLE_MASK;
    std::printf("round %d: quiesce_req of stack %d raised in cycles %llu and %llu, acknowledgment held at end %d; "
                "after 4000 cycles %llu and %llu switches, A pending %d, A stack_enable %x\n", round, stack,
                static_cast<unsigned long long>(watch.rise[0]), static_cast<unsigned long long>(watch.rise[1]), holder,
                static_cast<unsigned long long>(tracker.switches(0) - before),
                static_cast<unsigned long long>(tracker.switches(1) - before), proposer_pending, enables);
    bool far_asked = holder == 1;
    if (!watch.rise[0] || (watch.rise[1] != 0) != far_asked) {
      bench.report().error(bench.time(), "round %d: quiesce_req of stack %d raised at A in cycle %llu and at B in cycle "
                           "%llu, B expected %s", round, stack, static_cast<unsigned long long>(watch.rise[0]),
                           static_cast<unsigned long long>(watch.rise[1]), far_asked ? "raised" : "low");
    }
    if (tracker.switches(holder) != before || (holder == 1 && tracker.switches(0) != before)) {
      bench.report().error(bench.time(), "round %d: switched while end %d held quiesce_ack low", round, holder);
    }
    if (!proposer_pending || enables != kStacksAll) {
      bench.report().error(bench.time(), "round %d: A pending %d, stack_enable %x while quiesce_ack is held", round,
                           proposer_pending, enables);
    }
    check_taken("acknowledgment held");

    bench.quiesce_ack_hold[holder] = 0;
    bool switched = bench.run_until(
        [&] { return tracker.switches(0) > before && tracker.switches(1) > before; }, kSwitchTimeout);
    if (!switched || !wait_idle(bench, apb, kSwitchTimeout)) {
      bench.report().error(bench.time(), "round %d: no switch once quiesce_ack was given", round);
      return bench.finish("spec_quiesce_hold");
    }
    if (!watch.rise[1]) bench.report().error(bench.time(), "round %d: B switched without raising quiesce_req", round);
    for (int end = 0; end < kEnds; end++) {
      uint32_t applied = apb[end].read_ok(AGD_CTRL) & AGD_CTRL_STACK_ENABLE_MASK;
      if (applied != mask) bench.report().error(bench.time(), "end %d stack_enable %x, expected %x", end, applied, mask);
    }
    watch.disabled = true;
    bench.run(2000);
    watch.disabled = false;
    check_taken("stack disabled");
    for (int end = 0; end < kEnds; end++) {
      if (watch.low_while_disabled[end]) {
        bench.report().error(bench.time(), "round %d: end %d quiesce_req of stack %d low for %llu cycles while disabled",
                             round, end, stack, static_cast<unsigned long long>(watch.low_while_disabled[end]));
      }
    }

    // Enabled again: the request falls and the message each port left waiting is taken
    std::array<std::array<uint64_t, kPortVcs>, kEnds> accepted{};
    for (int end = 0; end < kEnds; end++) {
      for (int port = 0; port < kPortVcs; port++) accepted[end][port] = bench.model().accepted[end][port_vc(port)];
    }
    if (!commit_and_wait(bench, apb, tracker, kStacksAll)) return bench.finish("spec_quiesce_hold");
    bench.run(200);
    for (int end = 0; end < kEnds; end++) {
      if ((bench.quiesce_req(end) >> stack) & 1u) {
        bench.report().error(bench.time(), "round %d: end %d quiesce_req 0x%x after the stack was enabled again", round,
                             end, bench.quiesce_req(end));
      }
      for (int port : stack_ports(stack)) {
        if (bench.model().accepted[end][port_vc(port)] == accepted[end][port]) {
          bench.report().error(bench.time(), "round %d: end %d %s took nothing after the enable", round, end,
                               vc_name(port_vc(port)));
        }
      }
    }
    bench.run(2000);
  }
  return bench.finish("spec_quiesce_hold");
}

// SIDEBAND FRAMES
// Both wires decoded at the pins, eight clocks a bit: start bit, 64 message bits, CRC-8 of the
// message and a 0 stop bit, frame starts at least 600 clocks apart, and each message laid out as the
// message table gives it.
struct PinFrame {
  int end = 0;
  uint64_t start = 0;
  uint64_t finish = 0;  // cycle of the last clock of the stop bit
  uint64_t message = 0;
  int type() const { return static_cast<int>(message & 0xf); }
  int tag() const { return static_cast<int>((message >> 4) & 0xf); }
  uint64_t payload() const { return message >> 8; }
  uint64_t bits(int high, int low) const { return (payload() >> low) & ((1ull << (high - low + 1)) - 1); }
};

constexpr uint64_t kSbFrameBits = 74;

class SidebandDecoder {
 public:
  explicit SidebandDecoder(Bench& bench) : bench_(bench) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  SidebandDecoder(const SidebandDecoder&) = delete;
  SidebandDecoder& operator=(const SidebandDecoder&) = delete;

  std::array<std::vector<PinFrame>, kEnds> frames;
  std::array<uint64_t, kEnds> first_after_reset{};  // start of the first frame after the last release
  std::array<std::vector<uint64_t>, kEnds> resets;   // cycles in which each end entered reset

 private:
  struct Wire {
    bool in_frame = false;
    uint64_t start = 0;
    std::array<uint8_t, kSbFrameBits> bit{};
    bool reset_seen = false;
    uint64_t last_start = 0;
    bool have_last = false;
    bool waiting_first = false;
  };

  void cycle() {
    // The value after the clock edge is the one the wire carries in cycle time()
    uint64_t now = bench_.time();
    for (int end = 0; end < kEnds; end++) {
      Wire& wire = wire_[end];
      uint8_t bit = bench_.sideband_tx(end);
      if (bench_.in_reset(end) || now < bench_.released_at(end) + 2) {
        if (now > 1 && !bit) bench_.report().error(now, "end %d sb_tx low in reset", end);
        if (!wire.waiting_first) resets[end].push_back(now);
        wire.in_frame = false;
        wire.have_last = false;
        wire.waiting_first = true;
        continue;
      }
      if (!wire.in_frame) {
        if (bit) continue;
        wire.in_frame = true;
        wire.start = now;
        if (wire.have_last && now < wire.last_start + kSbSlot) {
          bench_.report().error(now, "end %d sideband frame starts %llu clocks after the one before", end,
                                static_cast<unsigned long long>(now - wire.last_start));
        }
        if (wire.waiting_first) {
          first_after_reset[end] = now;
          wire.waiting_first = false;
        }
        wire.last_start = now;
        wire.have_last = true;
      }
      uint64_t clock = now - wire.start;
      uint64_t index = clock / kSbBitClocks;
      if (clock % kSbBitClocks == 0) {
        wire.bit[index] = bit;
      } else if (bit != wire.bit[index]) {
        bench_.report().error(now, "end %d sideband bit %llu of the frame from cycle %llu changes inside its bit time",
                              end, static_cast<unsigned long long>(index), static_cast<unsigned long long>(wire.start));
      }
      if (clock + 1 < kSbFrameBits * kSbBitClocks) continue;

      wire.in_frame = false;
      PinFrame frame;
      frame.end = end;
      frame.start = wire.start;
      frame.finish = now;
      for (int i = 0; i < 64; i++) frame.message |= static_cast<uint64_t>(wire.bit[1 + i]) << i;
      uint32_t crc = 0;
      for (int i = 0; i < 8; i++) crc |= static_cast<uint32_t>(wire.bit[65 + i]) << i;
      if (crc != crc8(frame.message, 64) || wire.bit[73] != 0) {
        bench_.report().error(now, "end %d sideband frame from cycle %llu: message %016llx, CRC-8 %02x (expected %02x), "
                              "stop bit %d", end, static_cast<unsigned long long>(wire.start),
                              static_cast<unsigned long long>(frame.message), crc, crc8(frame.message, 64),
                              wire.bit[73]);
      }
      frames[end].push_back(frame);
    }
  }

  Bench& bench_;
  std::array<Wire, kEnds> wire_{};
};

// Bits of the payload that the message table leaves zero, by type
uint64_t sb_reserved(int type) {
  auto above = [](int bit) { return bit >= 56 ? 0ull : ~0ull << bit & ((1ull << 56) - 1); };
  switch (type) {
    case kSbHello:
      return 0xfcull | above(16);
    case kSbParam:
      return above(40);
    case kSbRetrain:
      return above(10);
    case kSbMap:
      return above(46);
    case kSbCfgPropose:
      return above(38);
    case kSbCfgAccept:
      return above(34);
    case kSbRegRead:
      return (above(16) & ~above(48)) | above(52);
    case kSbRegWrite:
      return above(52);
    case kSbRegResponse:
      return (above(33) & ~above(48)) | above(52);
    case kSbAck:
      return above(5);
    default:
      return above(0);
  }
}

void check_frame_layout(Bench& bench, const PinFrame& frame) {
  int type = frame.type();
  if (type < kSbHello || type > kSbAck) {
    bench.report().error(frame.finish, "end %d sends a sideband frame of %s", frame.end, sb_name(type));
    return;
  }
  uint64_t stray = frame.payload() & sb_reserved(type);
  if (stray) {
    bench.report().error(frame.finish, "end %d %s %016llx sets reserved payload bits %014llx", frame.end, sb_name(type),
                         static_cast<unsigned long long>(frame.message), static_cast<unsigned long long>(stray));
  }
  if (type == kSbAck && frame.tag() != 0) {
    bench.report().error(frame.finish, "end %d ACK with tag field %d", frame.end, frame.tag());
  }
  if (type == kSbParam) {
    const uint64_t expected[5] = {static_cast<uint64_t>(kNumLanes), static_cast<uint64_t>(kConfig.num_spares), 10, 7,
                                  kSmall ? 6ull : 8ull};
    for (int i = 0; i < 5; i++) {
      if (frame.bits(8 * i + 7, 8 * i) != expected[i]) {
        bench.report().error(frame.finish, "end %d PARAM field %d is %llu, expected %llu", frame.end, i,
                             static_cast<unsigned long long>(frame.bits(8 * i + 7, 8 * i)),
                             static_cast<unsigned long long>(expected[i]));
      }
    }
  }
}

// A receiver that was reset drops every message but HELLO, without ACK, until its own HELLO is
// acknowledged, so a message that ends in that window must go unanswered
bool gated(const SidebandDecoder& decoder, int receiver, const PinFrame& message) {
  if (message.type() == kSbHello) return false;
  for (uint64_t reset : decoder.resets[receiver]) {
    if (message.finish < reset) continue;
    uint64_t open = ~0ull;
    for (const auto& frame : decoder.frames[message.end]) {
      if (frame.type() == kSbAck && frame.bits(4, 4) && frame.start > reset) {
        open = frame.finish;
        break;
      }
    }
    if (message.start < open) return true;
  }
  return false;
}

// Every message gets one ACK with its tag from the other end before its sender starts the next
// message, and every ACK answers the message just received. A message sent again carries its tag.
void check_handshakes(Bench& bench, const SidebandDecoder& decoder) {
  for (int sender = 0; sender < kEnds; sender++) {
    int receiver = 1 - sender;
    const auto& sent = decoder.frames[sender];
    std::vector<const PinFrame*> messages;
    for (const auto& frame : sent) {
      if (frame.type() != kSbAck) messages.push_back(&frame);
    }
    for (size_t i = 0; i < messages.size(); i++) {
      const PinFrame& message = *messages[i];
      bool again = i + 1 < messages.size() && messages[i + 1]->message == message.message;
      if (i + 1 < messages.size() && !again && messages[i + 1]->tag() != ((message.tag() + 1) & 0xf) &&
          messages[i + 1]->type() != kSbHello) {
        bench.report().error(messages[i + 1]->start, "end %d %s tag %d follows %s tag %d", sender,
                             sb_name(messages[i + 1]->type()), messages[i + 1]->tag(), sb_name(message.type()),
                             message.tag());
      }
      uint64_t next = i + 1 < messages.size() ? messages[i + 1]->start : bench.time();
      int acks = 0;
      for (const auto& frame : decoder.frames[receiver]) {
        if (frame.type() != kSbAck || frame.start <= message.finish || frame.finish >= next) continue;
        bool hello = frame.bits(4, 4);
        if (static_cast<int>(frame.bits(3, 0)) == message.tag() && hello == (message.type() == kSbHello)) acks++;
      }
      bool dropped = gated(decoder, receiver, message);
      if (dropped ? acks != 0 : acks != 1 && !again) {
        bench.report().error(message.finish, "end %d %s tag %d (%016llx) got %d ACKs from end %d before its next message",
                             sender, sb_name(message.type()), message.tag(),
                             static_cast<unsigned long long>(message.message), acks, receiver);
      }
    }

    // Both ends sending in the same cycle: each ACK goes out at the next frame boundary, except
    // that of a HELLO with out_of_step, which check_holds times
    for (const PinFrame* message : messages) {
      if (message->type() == kSbHello && message->bits(1, 1)) continue;
      for (const auto& other : decoder.frames[receiver]) {
        if (other.start != message->start || other.type() == kSbAck) continue;
        bool on_time = false;
        for (const auto& frame : decoder.frames[receiver]) {
          on_time = on_time || (frame.type() == kSbAck && frame.start == message->start + kSbSlot &&
                                static_cast<int>(frame.bits(3, 0)) == message->tag());
        }
        if (!on_time) {
          bench.report().error(message->start, "end %d %s and end %d %s both started in cycle %llu, and end %d's ACK "
                               "is not at the next frame boundary", sender, sb_name(message->type()), receiver,
                               sb_name(other.type()), static_cast<unsigned long long>(message->start), receiver);
        }
      }
    }

    // An ACK names the newest message of the far end that ended before it
    for (const auto& frame : decoder.frames[receiver]) {
      if (frame.type() != kSbAck) continue;
      const PinFrame* newest = nullptr;
      for (const PinFrame* message : messages) {
        if (message->finish < frame.start) newest = message;
      }
      bool hello = frame.bits(4, 4);
      if (!newest || static_cast<int>(frame.bits(3, 0)) != newest->tag() || hello != (newest->type() == kSbHello)) {
        bench.report().error(frame.start, "end %d ACK of tag %d (hello %d) answers no message of end %d just received",
                             receiver, static_cast<int>(frame.bits(3, 0)), hello, sender);
      }
    }
  }
}

const PinFrame* last_of(const SidebandDecoder& decoder, int end, int type, uint64_t since) {
  const PinFrame* found = nullptr;
  for (const auto& frame : decoder.frames[end]) {
    if (frame.type() == type && frame.start >= since) found = &frame;
  }
  return found;
}

// The last MAP of each receiving end describes the map its far transmitter stripes under
void check_maps(Bench& bench, const SidebandDecoder& decoder, const char* when) {
  for (int receiver = 0; receiver < kEnds; receiver++) {
    const LaneMap& map = bench.monitor(1 - receiver).map();
    const PinFrame* frame = last_of(decoder, receiver, kSbMap, 0);
    int width_code = map.width == 32 ? 2 : map.width == 16 ? 1 : 0;
    if (!frame || frame->bits(39, 0) != map.mask || static_cast<int>(frame->bits(41, 40)) != width_code ||
        static_cast<int>(frame->bits(45, 42)) != map.epoch) {
      bench.report().error(bench.time(), "%s: end %d MAP %016llx, lanes show mask %010llx width %d epoch %d", when,
                           receiver, frame ? static_cast<unsigned long long>(frame->message) : 0ull,
                           static_cast<unsigned long long>(map.mask), map.width, map.epoch);
    }
  }
}

// First frame after a reset: HELLO in cycle 602 with just_reset, the die ID, version 1 and
// out_of_step as the end's receiver stood when it started
void check_hello(Bench& bench, const SidebandDecoder& decoder, const ReceiverStep& step, int end, uint64_t released) {
  uint64_t start = decoder.first_after_reset[end];
  const PinFrame* first = nullptr;
  for (const auto& frame : decoder.frames[end]) {
    if (frame.start == start) first = &frame;
  }
  uint64_t due = sb_cycle(released, kSbFirstStart);
  uint64_t in_step = step.in_step_from(end, start);
  std::printf("end %d first frame %llu cycles after its release: %s %016llx, receiver in step from %llu cycles after "
              "the release\n", end, static_cast<unsigned long long>(start - released),
              first ? sb_name(first->type()) : "none", first ? static_cast<unsigned long long>(first->message) : 0ull,
              static_cast<unsigned long long>(in_step ? in_step - released : 0));
  if (!start || start != due) {
    bench.report().error(bench.time(), "end %d first frame after reset in cycle %llu, expected cycle 602 after reset, "
                         "%llu (rst_n released in cycle %llu)", end, static_cast<unsigned long long>(start),
                         static_cast<unsigned long long>(due), static_cast<unsigned long long>(released));
  }
  if (!first || first->type() != kSbHello || first->bits(0, 0) != 1 || first->bits(11, 8) != static_cast<uint64_t>(end) ||
      first->bits(15, 12) != 1) {
    bench.report().error(bench.time(), "end %d first frame after reset is not HELLO with just_reset, die ID %d and "
                         "version 1", end, end);
    return;
  }
  step.check_hello(end, start, first->bits(1, 1), "first frame after reset");
}

// Every HELLO with out_of_step in this test reaches an end that is up, and that end's next frame
// waits for 601 cycles of its sb_tx high
int check_holds(Bench& bench, const SidebandDecoder& decoder) {
  int holds = 0;
  for (int sender = 0; sender < kEnds; sender++) {
    int receiver = 1 - sender;
    for (const auto& hello : decoder.frames[sender]) {
      if (hello.type() != kSbHello || !hello.bits(1, 1)) continue;
      holds++;
      uint64_t arrival = hello.start + static_cast<uint64_t>(bench.options().sideband_delay) + kSbFrameClocks;
      check_hold(bench, sb_hold(decoder.frames[receiver], arrival, 0), receiver, arrival, "HELLO of the far end");
    }
  }
  return holds;
}

int test_sideband_frames(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  SidebandDecoder decoder(bench);
  ReceiverStep step(bench);
  if (!bring_up(bench)) return bench.finish("spec_sideband_frames");
  for (int end = 0; end < kEnds; end++) check_hello(bench, decoder, step, end, bench.released_at(end));
  if (!registers_answer(bench, apb)) return bench.finish("spec_sideband_frames");
  bench.run(3000);
  check_maps(bench, decoder, "bring-up");

  // Software retrain at A: each RETRAIN names the epoch of A's transmit map and cause 4, and
  // together they ask for both far directions
  int tx_epoch = bench.monitor(0).map().epoch;
  uint64_t since = bench.time();
  apb[0].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
  bench.run_until([&] { return !bench.monitor(1).carrying_flits(); }, 5000);
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_sideband_frames");
  bench.run(3000);
  uint32_t asked = 0;
  for (int end = 0; end < kEnds; end++) {
    for (const auto& frame : decoder.frames[end]) {
      if (frame.start < since || frame.type() != kSbRetrain) continue;
      std::printf("end %d RETRAIN cause %llu tx_epoch %llu far_rx %llu far_tx %llu\n", end,
                  static_cast<unsigned long long>(frame.bits(3, 0)), static_cast<unsigned long long>(frame.bits(7, 4)),
                  static_cast<unsigned long long>(frame.bits(8, 8)), static_cast<unsigned long long>(frame.bits(9, 9)));
      if (frame.bits(3, 0) != 4) {
        bench.report().error(frame.finish, "end %d RETRAIN after CMD retrain has cause %llu", end,
                             static_cast<unsigned long long>(frame.bits(3, 0)));
      }
      if (end == 0) {
        asked |= static_cast<uint32_t>(frame.bits(9, 8));
        if (static_cast<int>(frame.bits(7, 4)) != tx_epoch) {
          bench.report().error(frame.finish, "A's RETRAIN names transmit epoch %llu, its map had epoch %d",
                               static_cast<unsigned long long>(frame.bits(7, 4)), tx_epoch);
        }
      }
    }
  }
  if (asked != 3) bench.report().error(bench.time(), "A's RETRAIN frames ask for far directions %x, expected both", asked);
  check_maps(bench, decoder, "after CMD retrain");

  // Commit at A: propose and accept of epoch 1 with the staged enables
  since = bench.time();
  apb[0].write_ok(AGD_SHADOW_CTRL, kStacksAll);
  apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
  wait_idle(bench, apb, kSwitchTimeout);
  const PinFrame* propose = last_of(decoder, 0, kSbCfgPropose, since);
  const PinFrame* accept = last_of(decoder, 1, kSbCfgAccept, since);
  if (!propose || propose->bits(1, 0) != 1 || propose->bits(33, 2) != kStacksAll || propose->bits(37, 34) != 0) {
    bench.report().error(bench.time(), "A's CFG propose %016llx, expected epoch 1, value 7, die ID 0",
                         propose ? static_cast<unsigned long long>(propose->message) : 0ull);
  }
  if (!accept || accept->bits(1, 0) != 1 || accept->bits(33, 2) != kStacksAll) {
    bench.report().error(bench.time(), "B's CFG accept %016llx, expected epoch 1 and value 7",
                         accept ? static_cast<unsigned long long>(accept->message) : 0ull);
  }

  // Remote accesses from A: request and response carry the same access number, one more each time
  apb[0].set_limit(ApbPort::kRemoteLimit);
  struct Access {
    bool write;
    uint32_t address;
    uint32_t data;
    bool error;
    uint32_t response;
  };
  const Access accesses[] = {{false, AGD_ID, 0, false, kIdValue},
                             {true, AGD_FAST_CAP, 5, false, 0},
                             {false, AGD_FAST_CAP, 0, false, 5},
                             {false, 0x03C, 0, true, 0}};
  int previous_number = -1;
  for (const Access& access : accesses) {
    since = bench.time();
    ApbResult result = access.write ? apb[0].write(kRemoteBase + access.address, access.data)
                                    : apb[0].read(kRemoteBase + access.address);
    const PinFrame* request = last_of(decoder, 0, access.write ? kSbRegWrite : kSbRegRead, since);
    const PinFrame* response = last_of(decoder, 1, kSbRegResponse, since);
    bool ok = request && response && request->bits(15, 0) == access.address &&
              (!access.write || request->bits(47, 16) == access.data) && response->bits(31, 0) == access.response &&
              response->bits(32, 32) == static_cast<uint64_t>(access.error) &&
              response->bits(51, 48) == request->bits(51, 48) &&
              (previous_number < 0 || static_cast<int>(request->bits(51, 48)) == ((previous_number + 1) & 0xf));
    if (!ok || result.error() != access.error) {
      bench.report().error(bench.time(), "remote %s of 0x%03x: request %016llx, response %016llx, APB %s",
                           access.write ? "write" : "read", access.address,
                           request ? static_cast<unsigned long long>(request->message) : 0ull,
                           response ? static_cast<unsigned long long>(response->message) : 0ull,
                           apb_status_name(result.status));
    }
    if (request) previous_number = static_cast<int>(request->bits(51, 48));
  }
  apb[0].set_limit(ApbPort::kLocalLimit);
  apb[1].write_ok(AGD_FAST_CAP, AGD_FAST_CAP_RESET);

  // B reset on a quiet link: its first frame is a new HELLO in cycle 602, with out_of_step when
  // A's RETRAIN is still on B's wire
  bench.run(3000);
  bench.set_reset(1, true);
  bench.run(40);
  bench.set_reset(1, false);
  uint64_t released = bench.time();
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_sideband_frames");
  bench.run(3000);
  check_hello(bench, decoder, step, 1, released);
  check_maps(bench, decoder, "after B's reset");

  for (int end = 0; end < kEnds; end++) {
    for (const auto& frame : decoder.frames[end]) {
      check_frame_layout(bench, frame);
      std::printf("end %d frame %llu to %llu: %s tag %d, %016llx\n", end, static_cast<unsigned long long>(frame.start),
                  static_cast<unsigned long long>(frame.finish), sb_name(frame.type()), frame.tag(),
                  static_cast<unsigned long long>(frame.message));
    }
  }
  check_handshakes(bench, decoder);
  if (check_holds(bench, decoder) == 0) {
    bench.report().error(bench.time(), "setup: no HELLO with out_of_step, so the hold after one went unchecked");
  }
  return bench.finish("spec_sideband_frames");
}

// AXI REQUEST TURNS
// AW and AR share one VC 0 queue: one request a cycle, and when both wait and both can go they
// alternate. At most 48 of each kind are outstanding, so no tag list runs dry.
int test_axi_request_turns(BenchOptions& options) {
  options.delay = {10, 10};
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  axi.driver(1).max_outstanding = {0, 0};
  AxiDriver& driver = axi.driver(0);
  driver.gap = 0.0;
  driver.early_w_chance = 0.0;
  driver.max_outstanding = {48, 48};
  driver.max_len = 3;
  driver.full_length_chance = 0.0;
  for (int end = 0; end < kEnds; end++) axi.memory(end).delay_max = 8;
  if (!bring_up(bench)) return bench.finish("spec_axi_request_turns");

  const AxiStats& stats = axi.stats();
  std::array<uint64_t, 2> taken{stats.taken[kWrite], stats.taken[kRead]};
  std::array<int, 2> passed{};  // takes of the other kind while this one waited
  uint64_t contested = 0;
  uint64_t both = 0;
  bool counting = false;
  bench.on_cycle.push_back([&] {
    const AxiPortIn& pins = driver.driven();
    uint64_t now = bench.time() - 1;
    std::array<bool, 2> valid{pins.sub_ax_valid[0], pins.sub_ax_valid[1]};
    std::array<bool, 2> took{stats.taken[kWrite] != taken[kWrite], stats.taken[kRead] != taken[kRead]};
    taken = {stats.taken[kWrite], stats.taken[kRead]};
    if (!counting) return;
    if (took[0] && took[1]) {
      both++;
      bench.report().error(now, "A's subordinate took AW and AR in one cycle");
    }
    for (int kind = 0; kind < 2; kind++) {
      int other = 1 - kind;
      if (took[kind]) {
        passed[kind] = 0;
        if (valid[other] && !took[other]) {
          contested++;
          if (++passed[other] == 2) {
            bench.report().error(now, "A's subordinate took %s twice while %s waited", kind == kWrite ? "AW" : "AR",
                                 other == kWrite ? "AW" : "AR");
          }
        }
      }
      if (!valid[kind]) passed[kind] = 0;
    }
  });

  bool running = bench.run_until([&] { return stats.taken[kWrite] > 0 && stats.taken[kRead] > 0; }, 5000);
  if (!running) bench.report().error(bench.time(), "no AW and AR taken within 5000 cycles of link up");
  counting = true;
  bench.run(20000);
  counting = false;
  std::printf("%llu writes and %llu reads taken, %llu takes with the other kind waiting, %llu cycles with both\n",
              static_cast<unsigned long long>(stats.taken[kWrite]), static_cast<unsigned long long>(stats.taken[kRead]),
              static_cast<unsigned long long>(contested), static_cast<unsigned long long>(both));
  if (contested < 200) bench.report().error(bench.time(), "setup: only %llu takes with AW and AR both waiting",
                                            static_cast<unsigned long long>(contested));
  return bench.finish("spec_axi_request_turns");
}

// W AHEAD OF AW
// With the link up the subordinate holds up to 4 W beats of a burst whose AW has not come. With
// the AW held back, a burst of more beats gets exactly 4 taken and the rest wait for the AW.
int test_axi_w_ahead(BenchOptions& options) {
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  axi.driver(1).max_outstanding = {0, 0};
  AxiDriver& driver = axi.driver(0);
  driver.gap = 0.0;
  driver.write_share = 1.0;
  driver.early_w_chance = 1.0;
  driver.error_region_chance = 0.0;
  driver.max_outstanding = {1, 0};
  driver.hold_aw = true;
  int beats = 8;
  driver.shape = [&beats](AxiTxn& txn) {
    txn.ax.burst = kBurstIncr;
    txn.ax.size = 6;
    txn.ax.len = beats - 1;
    txn.ax.lock = false;
    txn.ax.addr &= ~0xfffull;
    txn.w.resize(beats);
    for (int beat = 0; beat < beats; beat++) {
      txn.w[beat].strb = ~0ull;
      txn.w[beat].last = beat == beats - 1;
    }
  };
  if (!bring_up(bench)) return bench.finish("spec_axi_w_ahead");

  // The first burst is presented from the first cycle after reset, and W waits for the link
  const AxiStats& stats = axi.stats();
  uint64_t w_before = 0;
  for (int round_beats : {8, 5, 4, 2, 1, 16}) {
    beats = round_beats;
    uint64_t taken_before = stats.taken[kWrite];
    uint64_t completed_before = stats.completed[kWrite];
    bench.run(1500);
    uint64_t ahead = stats.w_beats - w_before;
    bool waiting = driver.driven().sub_w_valid;
    uint64_t expected = static_cast<uint64_t>(std::min(beats, 4));
    std::printf("%d-beat burst: %llu W beats taken with its AW held back%s\n", beats,
                static_cast<unsigned long long>(ahead), waiting ? ", the next one waiting" : "");
    if (ahead != expected || stats.taken[kWrite] != taken_before) {
      bench.report().error(bench.time(), "%d-beat burst: %llu W beats taken ahead of its AW, expected %llu", beats,
                           static_cast<unsigned long long>(ahead), static_cast<unsigned long long>(expected));
    }
    if ((beats > 4) != waiting) {
      bench.report().error(bench.time(), "setup: %d-beat burst with W valid %d after the hold", beats, waiting);
    }

    driver.hold_aw = false;
    bool done = bench.run_until([&] { return stats.taken[kWrite] > taken_before; }, 2000);
    driver.hold_aw = true;
    done = done && bench.run_until([&] { return stats.completed[kWrite] > completed_before; }, 5000);
    if (!done) {
      bench.report().error(bench.time(), "%d-beat burst did not complete once its AW was presented", beats);
      break;
    }
    w_before = stats.w_beats;
  }
  driver.hold_aw = false;
  return bench.finish("spec_axi_w_ahead");
}

// LEAVING LINK_DOWN OF CAUSE 2
// A to B loses all but 7 lanes, so B's receive direction goes to LINK_DOWN with cause 2, and the
// software retrain at B brings it back: straight to TRAIN, down_cause 0 from the next cycle, one
// retrain counted and logged with cause 4, the map epoch up by 1, B's transmit direction left
// alone and nothing lost, because no link reset takes place.
constexpr uint32_t kLogLinkDown = 3;
constexpr uint32_t kLogRetrain = 4;

struct StatusFields {
  int tx = 0;
  int rx = 0;
  bool up = false;
  int cause = 0;
};

StatusFields status_fields(uint32_t value) {
  StatusFields status;
  status.tx = static_cast<int>(field(value, AGD_STATUS_TX_STATE_MASK, AGD_STATUS_TX_STATE_SHIFT));
  status.rx = static_cast<int>(field(value, AGD_STATUS_RX_STATE_MASK, AGD_STATUS_RX_STATE_SHIFT));
  status.up = value & AGD_STATUS_LINK_UP_MASK;
  status.cause = static_cast<int>(field(value, AGD_STATUS_DOWN_CAUSE_MASK, AGD_STATUS_DOWN_CAUSE_SHIFT));
  return status;
}

// Entries written since pointer, by code
std::vector<uint32_t> log_entries(ApbPort& port, uint32_t pointer, uint32_t code) {
  std::vector<uint32_t> found;
  uint32_t next = port.read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
  for (uint32_t index = pointer; index != next; index = (index + 1) % AGD_ERRLOG_ENTRIES) {
    uint32_t word = port.read_ok(AGD_ERRLOG_CODE(index));
    if ((word & AGD_ERRLOG_CODE_MASK) == code) found.push_back(word);
  }
  return found;
}

int test_down_cause_two(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  SidebandDecoder decoder(bench);
  std::vector<uint64_t> reverse_maps;  // cycles in which B's transmit map changed at its pins
  bench.monitor(1).on_marker.push_back([&](const MarkerRow& row) {
    if (row.new_map) reverse_maps.push_back(row.time);
  });
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_down_cause_two");
  bench.run(2000);

  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
    apb[end].read_ok(AGD_RETRAINS);
  }
  uint32_t pointer = apb[1].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
  int epoch = bench.monitor(0).map().epoch;
  uint64_t reverse_steps = bench.monitor(1).epoch_steps;

  constexpr int kLanesLeft = 7;
  for (int lane = kLanesLeft; lane < kPhysLanes; lane++) bench.channel(0).lane(lane).set_fault(LaneFault::kCutLow);
  StatusFields status;
  bool down = bench.run_until(
      [&] {
        if (bench.time() % 500 != 0) return false;
        status = status_fields(apb[1].read_ok(AGD_STATUS));
        return status.rx == AGD_STATE_LINK_DOWN;
      },
      300000);
  if (!down) {
    bench.report().error(bench.time(), "B's receive direction not in LINK_DOWN with %d lanes left (state %d)", kLanesLeft,
                         status.rx);
    return bench.finish("spec_down_cause_two");
  }
  bench.run(1000);
  status = status_fields(apb[1].read_ok(AGD_STATUS));
  uint32_t irq = apb[1].read_ok(AGD_IRQ_STATUS);
  std::vector<uint32_t> downs = log_entries(apb[1], pointer, kLogLinkDown);
  std::printf("B in LINK_DOWN by cycle %llu: tx %d rx %d link_up %d down_cause %d, IRQ_STATUS 0x%02x, %zu code-3 entries\n",
              static_cast<unsigned long long>(bench.time()), status.tx, status.rx, status.up, status.cause, irq,
              downs.size());
  if (status.cause != 2 || status.up || !(irq & kIrqLinkDown)) {
    bench.report().error(bench.time(), "B down_cause %d, link_up %d, IRQ_STATUS 0x%02x; expected cause 2, link down and "
                         "link_down set", status.cause, status.up, irq);
  }
  uint32_t expected_down = kLogLinkDown | (2u << AGD_ERRLOG_DETAIL_SHIFT);
  if (downs.size() != 1 || downs[0] != expected_down) {
    bench.report().error(bench.time(), "B logged %zu LINK_DOWN entries (first 0x%08x), expected one of 0x%08x",
                         downs.size(), downs.empty() ? 0u : downs[0], expected_down);
  }
  uint64_t open = 0;
  for (int cycle = 0; cycle < 1000; cycle++) {
    for (int port = 0; port < kPortVcs; port++) open += bench.tx_ready(1, port);
    bench.step();
  }
  if (open) bench.report().error(bench.time(), "B's coherence or stream ports ready in LINK_DOWN (%llu)",
                                 static_cast<unsigned long long>(open));

  // Lanes back, then the software retrain at B
  for (int lane = kLanesLeft; lane < kPhysLanes; lane++) bench.channel(0).lane(lane).set_fault(LaneFault::kNone);
  apb[1].write_ok(AGD_IRQ_STATUS, kIrqAll);
  apb[1].read_ok(AGD_RETRAINS);
  pointer = apb[1].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
  uint64_t command = bench.time();
  uint64_t steps_at_command = bench.monitor(1).epoch_steps;
  apb[1].write_ok(AGD_CMD, AGD_CMD_CLEAR_FAILED | AGD_CMD_RETRAIN);
  status = status_fields(apb[1].read_ok(AGD_STATUS));
  std::printf("B right after CMD retrain: rx %d down_cause %d\n", status.rx, status.cause);
  if (status.cause != 0 || status.rx != AGD_STATE_TRAIN) {
    bench.report().error(bench.time(), "B after CMD retrain: rx state %d, down_cause %d; expected TRAIN and 0", status.rx,
                         status.cause);
  }
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_down_cause_two");
  bench.run(2000);

  uint32_t retrains = apb[1].read_ok(AGD_RETRAINS);
  irq = apb[1].read_ok(AGD_IRQ_STATUS);
  std::vector<uint32_t> logged = log_entries(apb[1], pointer, kLogRetrain);
  const LaneMap& map = bench.monitor(0).map();
  std::printf("after the retrain: B RETRAINS %u, IRQ_STATUS 0x%02x, %zu retrain entries (0x%08x), A to B x%d epoch %d "
              "(was %d), B to A epoch steps %llu\n", retrains, irq, logged.size(), logged.empty() ? 0u : logged[0],
              map.width, map.epoch, epoch,
              static_cast<unsigned long long>(bench.monitor(1).epoch_steps - reverse_steps));
  if (retrains != 1 || !(irq & kIrqRetrain)) {
    bench.report().error(bench.time(), "B RETRAINS %u and IRQ_STATUS 0x%02x for one retrain out of LINK_DOWN", retrains,
                         irq);
  }
  uint32_t expected_retrain = kLogRetrain | (4u << AGD_ERRLOG_DETAIL_SHIFT);
  if (logged.size() != 1 || logged[0] != expected_retrain) {
    bench.report().error(bench.time(), "B logged %zu retrain entries (first 0x%08x), expected one of 0x%08x",
                         logged.size(), logged.empty() ? 0u : logged[0], expected_retrain);
  }
  uint64_t lowest = kNumLanes == 64 ? ~0ull : (1ull << kNumLanes) - 1;
  if (map.epoch != ((epoch + 1) & 0xf) || map.width != kNumLanes || map.mask != lowest) {
    bench.report().error(bench.time(), "A to B map x%d mask %llx epoch %d, expected x%d on the lowest lanes, epoch %d",
                         map.width, static_cast<unsigned long long>(map.mask), map.epoch, kNumLanes, (epoch + 1) & 0xf);
  }
  for (int end = 0; end < kEnds; end++) {
    for (const auto& frame : decoder.frames[end]) {
      if (frame.start < command || frame.type() != kSbRetrain) continue;
      bench.report().error(bench.time(), "end %d sent RETRAIN %016llx in cycle %llu, after the CMD retrain out of "
                           "LINK_DOWN in cycle %llu", end, static_cast<unsigned long long>(frame.message),
                           static_cast<unsigned long long>(frame.start), static_cast<unsigned long long>(command));
    }
  }
  for (uint64_t time : reverse_maps) std::printf("B to A map changed at B's pins in cycle %llu\n",
                                                  static_cast<unsigned long long>(time));
  if (bench.monitor(1).epoch_steps != reverse_steps) {
    bench.report().error(bench.time(), "B's transmit map epoch stepped %llu times before the CMD retrain and %llu after",
                         static_cast<unsigned long long>(steps_at_command - reverse_steps),
                         static_cast<unsigned long long>(bench.monitor(1).epoch_steps - steps_at_command));
  }
  bench.run(3000);
  return bench.finish("spec_down_cause_two");
}

// SPARE LANE DISABLED
// A lane outside both maps that software disables is switched off at once and no direction
// retrains. The far receiver sees its valid fall once, which is one valid-drop error, and its PRBS
// checker counts nothing while the valid is low. Enabling the lane again changes no map.
int test_spare_disable(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_spare_disable");
  bench.run(2000);

  const int lane = kPhysLanes - 1;
  if (bench.monitor(0).map().contains(lane) || bench.monitor(1).map().contains(lane)) {
    bench.report().error(bench.time(), "setup: lane %d is in a map", lane);
  }
  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
    apb[end].read_ok(AGD_RETRAINS);
  }
  apb[1].read_ok(AGD_LANE_ERR(lane));
  uint64_t steps = bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps;
  uint32_t address = lane < 32 ? AGD_LANE_DISABLE_LO : AGD_LANE_DISABLE_HI;
  uint32_t bit = 1u << (lane % 32);

  ApbResult written = apb[0].write(address, bit);
  uint64_t off = 0;
  bench.run_until(
      [&] {
        if ((bench.tx_lane_enable(0) >> lane) & 1u) return false;
        off = bench.time();
        return true;
      },
      200);
  std::printf("lane %d disabled at A: PREADY in cycle %llu, lane enable low from cycle %llu\n", lane,
              static_cast<unsigned long long>(written.end), static_cast<unsigned long long>(off));
  if (!written.ok() || !off || off > written.end + 4) {
    bench.report().error(bench.time(), "A's lane %d not switched off within 4 cycles of its LANE_DISABLE write", lane);
  }
  bench.run(5000);

  uint32_t lane_errors = apb[1].read_ok(AGD_LANE_ERR(lane));
  uint32_t failed = apb[1].read_ok(lane < 32 ? AGD_LANE_FAILED_LO : AGD_LANE_FAILED_HI);
  std::array<uint32_t, kEnds> retrains{};
  std::array<uint32_t, kEnds> irq{};
  for (int end = 0; end < kEnds; end++) {
    retrains[end] = apb[end].read_ok(AGD_RETRAINS);
    irq[end] = apb[end].read_ok(AGD_IRQ_STATUS);
  }
  uint64_t steps_now = bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps;
  std::printf("5000 cycles later: B's LANE_ERR[%d] %u, LANE_FAILED 0x%x; RETRAINS %u and %u, IRQ_STATUS 0x%02x and "
              "0x%02x, map steps %llu\n", lane, lane_errors, failed, retrains[0], retrains[1], irq[0], irq[1],
              static_cast<unsigned long long>(steps_now - steps));
  if (retrains[0] || retrains[1] || steps_now != steps || ((irq[0] | irq[1]) & kIrqRetrain)) {
    bench.report().error(bench.time(), "a direction retrained after a lane outside both maps was disabled");
  }
  if (lane_errors != 1 || (failed & bit) || (irq[1] & kIrqLaneFailed)) {
    bench.report().error(bench.time(), "B's LANE_ERR[%d] %u (expected 1 valid-drop error), failed %d", lane, lane_errors,
                         (failed & bit) != 0);
  }
  if ((bench.tx_lane_enable(0) >> lane) & 1u) bench.report().error(bench.time(), "A's lane %d enabled again", lane);

  apb[0].write_ok(address, 0);
  bench.run(5000);
  for (int end = 0; end < kEnds; end++) retrains[end] = apb[end].read_ok(AGD_RETRAINS);
  if (retrains[0] || retrains[1] || bench.monitor(0).epoch_steps + bench.monitor(1).epoch_steps != steps) {
    bench.report().error(bench.time(), "a direction retrained after the lane was enabled again (RETRAINS %u and %u)",
                         retrains[0], retrains[1]);
  }
  return bench.finish("spec_spare_disable");
}

// LOOPBACK PIN
// CTRL.loopback drives phy_loopback, and a written value reaches the other units from the cycle in
// which PREADY is asserted. The bench PHY does not loop back, so the link carries on.
int test_loopback_pin(BenchOptions& options) {
  Bench bench(options);
  bench.loopback_allowed = true;
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_loopback_pin");
  bench.run(1000);

  std::array<std::vector<uint64_t>, kEnds> changes;  // cycles in which phy_loopback took a new value
  std::array<bool, kEnds> level{};
  bench.on_cycle.push_back([&] {
    for (int end = 0; end < kEnds; end++) {
      if (bench.loopback(end) == level[end]) continue;
      level[end] = !level[end];
      changes[end].push_back(bench.time());
    }
  });

  for (int end = 0; end < kEnds; end++) {
    uint32_t ctrl = apb[end].read_ok(AGD_CTRL);
    for (bool on : {true, false}) {
      uint32_t value = on ? ctrl | AGD_CTRL_LOOPBACK_MASK : ctrl & ~AGD_CTRL_LOOPBACK_MASK;
      changes = {};
      ApbResult written = apb[end].write(AGD_CTRL, value);
      bench.run(500);
      uint32_t read = apb[end].read_ok(AGD_CTRL);
      bool read_on = read & AGD_CTRL_LOOPBACK_MASK;
      uint64_t changed = changes[end].empty() ? 0 : changes[end].front();
      std::printf("end %d CTRL.loopback %d: PREADY in cycle %llu, pin changes %zu, first in cycle %llu, far end %zu\n",
                  end, on, static_cast<unsigned long long>(written.end), changes[end].size(),
                  static_cast<unsigned long long>(changed), changes[1 - end].size());
      if (!written.ok() || changes[end].size() != 1 || changed < written.end || changed > written.end + 1 ||
          level[end] != on || read_on != on) {
        bench.report().error(bench.time(), "end %d phy_loopback after CTRL.loopback %d at PREADY cycle %llu: %zu changes, "
                             "first in cycle %llu, now %d, CTRL reads 0x%08x", end, on,
                             static_cast<unsigned long long>(written.end), changes[end].size(),
                             static_cast<unsigned long long>(changed), level[end], read);
      }
      if (!changes[1 - end].empty()) bench.report().error(bench.time(), "end %d phy_loopback moved", 1 - end);
    }
  }
  if (!bench.link_up()) bench.wait_link_up(kBringUpCycles);
  bench.run(2000);
  return bench.finish("spec_loopback_pin");
}

// A STREAK OF CRC FAILURES
// Eight flits in a row from A reach B with a bit error. B counts 8 CRC errors in one NAK episode,
// sets marker_req in one trailer of the streak, and retrains its receive direction with cause 0 at
// the eighth. It asks A for A's transmit direction only, so each end counts one retrain, A logs the
// cause of B's request, and only the map of A to B changes.
int test_crc_streak(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_crc_streak");
  bench.run(3000);

  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(AGD_IRQ_STATUS, kIrqAll);
    for (uint32_t counter : {AGD_CRC_ERRORS, AGD_NAKS, AGD_RETRAINS}) apb[end].read_ok(counter);
  }
  std::array<uint32_t, kEnds> pointer{};
  for (int end = 0; end < kEnds; end++) pointer[end] = apb[end].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
  std::array<uint64_t, kEnds> steps{bench.monitor(0).epoch_steps, bench.monitor(1).epoch_steps};

  // Every row of the next eight flits after a flit boundary, one bit of logical lane 0
  constexpr int kStreak = 8;
  const int rows = kStreak * kConfig.flit_rows();
  bool armed = false;
  bool start = false;
  int rows_left = 0;
  uint64_t first_row = 0;
  uint64_t markers_at_start = 0;
  uint64_t markers_in_window = 0;
  int lane = bench.monitor(0).map().phys[0];
  bench.monitor(0).on_flit.push_back([&](const FlitSeen&) {
    if (armed) {
      start = true;
      armed = false;
    }
  });
  bench.on_cycle.push_back([&] {
    if (start) {
      start = false;
      rows_left = rows;
      first_row = bench.time();
      markers_at_start = bench.monitor(0).marker_rows;
    }
    if (rows_left > 0) {
      bench.channel(0).flip[lane] ^= 1u;
      if (--rows_left == 0) markers_in_window = bench.monitor(0).marker_rows - markers_at_start;
    }
  });
  int marker_requests = 0;
  bench.monitor(1).on_flit.push_back([&](const FlitSeen& seen) {
    if (first_row && seen.crc_ok && seen.trailer.marker_req && seen.time < first_row + 2000) marker_requests++;
  });

  armed = true;
  bench.run_until([&] { return first_row != 0; }, 1000);
  bench.run_until([&] { return !bench.monitor(0).carrying_flits(); }, 10000);
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_crc_streak");
  bench.run(3000);

  std::array<uint32_t, kEnds> crc{};
  std::array<uint32_t, kEnds> naks{};
  std::array<uint32_t, kEnds> retrains{};
  std::array<std::vector<uint32_t>, kEnds> logged;
  for (int end = 0; end < kEnds; end++) {
    crc[end] = apb[end].read_ok(AGD_CRC_ERRORS);
    naks[end] = apb[end].read_ok(AGD_NAKS);
    retrains[end] = apb[end].read_ok(AGD_RETRAINS);
    logged[end] = log_entries(apb[end], pointer[end], kLogRetrain);
  }
  std::printf("streak from cycle %llu on physical lane %d, %llu marker rows in it; CRC_ERRORS %u and %u, NAKS %u and %u, "
              "RETRAINS %u and %u, retrain entries %zu (0x%08x) and %zu (0x%08x), marker_req trailers from B %d, "
              "map steps %llu and %llu\n", static_cast<unsigned long long>(first_row), lane,
              static_cast<unsigned long long>(markers_in_window), crc[0], crc[1], naks[0], naks[1], retrains[0],
              retrains[1], logged[0].size(), logged[0].empty() ? 0u : logged[0][0], logged[1].size(),
              logged[1].empty() ? 0u : logged[1][0], marker_requests,
              static_cast<unsigned long long>(bench.monitor(0).epoch_steps - steps[0]),
              static_cast<unsigned long long>(bench.monitor(1).epoch_steps - steps[1]));
  if (!first_row || markers_in_window) {
    bench.report().error(bench.time(), "setup: streak not placed on eight flits back to back");
    return bench.finish("spec_crc_streak");
  }
  if (crc[1] != kStreak || crc[0] != 0) {
    bench.report().error(bench.time(), "CRC_ERRORS %u at A and %u at B, expected 0 and %d", crc[0], crc[1], kStreak);
  }
  if (naks[1] != 1 || naks[0] != 0) {
    bench.report().error(bench.time(), "NAKS %u at A and %u at B, expected 0 and one episode", naks[0], naks[1]);
  }
  if (marker_requests != 1) {
    bench.report().error(bench.time(), "%d trailers from B set marker_req for one streak", marker_requests);
  }
  uint32_t expected = kLogRetrain;
  for (int end = 0; end < kEnds; end++) {
    if (retrains[end] != 1 || logged[end].size() != 1 || logged[end][0] != expected) {
      bench.report().error(bench.time(), "end %d RETRAINS %u, %zu retrain entries (first 0x%08x), expected one with "
                           "cause 0", end, retrains[end], logged[end].size(), logged[end].empty() ? 0u : logged[end][0]);
    }
  }
  if (bench.monitor(0).epoch_steps - steps[0] != 1 || bench.monitor(1).epoch_steps != steps[1]) {
    bench.report().error(bench.time(), "map epochs of A to B and B to A moved by %llu and %llu, expected 1 and 0",
                         static_cast<unsigned long long>(bench.monitor(0).epoch_steps - steps[0]),
                         static_cast<unsigned long long>(bench.monitor(1).epoch_steps - steps[1]));
  }
  return bench.finish("spec_crc_streak");
}

// REMOTE ACCESS TIMEOUT
// With the far end held in reset nothing answers. The access is taken in the first cycle of its
// access phase, the timeout comes 4 x SB_CFG.timeout clocks later, the access ends in the cycle
// after it and PREADY follows in the cycle after that, with PSLVERR, remote_timeout and one log
// entry of code 8. Checked at the reset timeout and at a shorter one. The cycles in which irq rises
// and the entry is stamped are printed, not checked: two cycles after the event puts them in the
// PREADY cycle if the timeout is the event and one cycle later if the end of the access is.
constexpr uint32_t kLogRemoteTimeout = 8;

int test_remote_timeout(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_remote_timeout");

  for (uint32_t timeout : {1600u, 1250u}) {
    bench.run(1000);
    uint32_t sb_cfg = apb[0].read_ok(AGD_SB_CFG);
    apb[0].write_ok(AGD_SB_CFG, (sb_cfg & ~AGD_SB_CFG_TIMEOUT_MASK) | (timeout << AGD_SB_CFG_TIMEOUT_SHIFT));
    apb[0].write_ok(AGD_IRQ_STATUS, kIrqAll);
    apb[0].write_ok(AGD_IRQ_ENABLE, kIrqRemoteTimeout);
    uint32_t pointer = apb[0].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;

    bench.set_reset(1, true);
    bench.run(10);
    uint64_t irq_rise = 0;
    bool watching = true;
    bench.on_cycle.push_back([&] {
      if (watching && !irq_rise && bench.irq(0)) irq_rise = bench.time();
    });
    apb[0].set_limit(ApbPort::kRemoteLimit);
    ApbResult read = apb[0].read(kRemoteBase + AGD_ID);
    apb[0].set_limit(ApbPort::kLocalLimit);
    watching = false;
    uint32_t stamp = 0;
    uint32_t next = apb[0].read_ok(AGD_ERRLOG_PTR) & AGD_ERRLOG_PTR_NEXT_MASK;
    for (uint32_t index = pointer; index != next; index = (index + 1) % AGD_ERRLOG_ENTRIES) {
      if ((apb[0].read_ok(AGD_ERRLOG_CODE(index)) & AGD_ERRLOG_CODE_MASK) == kLogRemoteTimeout) {
        stamp = apb[0].read_ok(AGD_ERRLOG_TIME(index));
      }
    }
    uint64_t counter = read.end - (bench.released_at(0) + 2);
    std::printf("irq rose in cycle %llu, the log entry is stamped %u, the cycle counter read %llu in the PREADY cycle\n",
                static_cast<unsigned long long>(irq_rise), stamp, static_cast<unsigned long long>(counter));
    uint64_t expected = read.start + 1 + 4ull * timeout + 2;
    uint32_t irq = apb[0].read_ok(AGD_IRQ_STATUS);
    std::vector<uint32_t> logged = log_entries(apb[0], pointer, kLogRemoteTimeout);
    std::printf("SB_CFG.timeout %u: remote read with setup in cycle %llu ended with %s in cycle %llu (%llu cycles), "
                "expected cycle %llu; IRQ_STATUS 0x%02x, %zu code-8 entries (0x%08x)\n", timeout,
                static_cast<unsigned long long>(read.start), apb_status_name(read.status),
                static_cast<unsigned long long>(read.end), static_cast<unsigned long long>(read.end - read.start),
                static_cast<unsigned long long>(expected), irq, logged.size(), logged.empty() ? 0u : logged[0]);
    if (!read.error() || read.end != expected) {
      bench.report().error(bench.time(), "remote read timed out with %s in cycle %llu, expected PSLVERR in cycle %llu",
                           apb_status_name(read.status), static_cast<unsigned long long>(read.end),
                           static_cast<unsigned long long>(expected));
    }
    if (!(irq & kIrqRemoteTimeout) || logged.size() != 1 || logged[0] != kLogRemoteTimeout) {
      bench.report().error(bench.time(), "IRQ_STATUS 0x%02x and %zu remote timeout log entries after one timeout", irq,
                           logged.size());
    }

    // A may have gone to LINK_DOWN with no far lanes, which only a reset leaves
    bench.reset_both(20);
    if (!bench.wait_link_up(kBringUpCycles)) break;
  }
  return bench.finish("spec_remote_timeout");
}

// W AT THE FAR MANAGER
// WVALID of a burst rises no earlier than AWVALID of that burst and does not wait for AWREADY. With
// the fabric's AWREADY held low, the manager presents the first AW and all W beats of its burst,
// which the fabric takes, and the next burst's W waits because its AW cannot be presented yet.
class ManagerWatch {
 public:
  ManagerWatch(Bench& bench, int end) : bench_(bench), memory_(bench.axi().memory(end)) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  ManagerWatch(const ManagerWatch&) = delete;
  ManagerWatch& operator=(const ManagerWatch&) = delete;

  uint64_t aw_taken = 0;
  uint64_t w_taken = 0;
  uint64_t beats_due = 0;  // W beats of the AWs taken
  uint64_t bursts_done = 0;
  bool aw_valid = false;
  int aw_len = 0;
  uint64_t early_w = 0;  // W beats taken before their AW

 private:
  void cycle() {
    const AxiPortOut& out = memory_.pins();
    uint64_t now = bench_.time() - 1;
    aw_valid = out.mgr_ax_valid[0];
    aw_len = out.mgr_ax[0].len;
    uint64_t presented = aw_taken + (aw_valid ? 1 : 0);
    if (out.mgr_w_valid && bursts_done >= presented) {
      bench_.report().error(now, "manager WVALID for burst %llu before its AWVALID (%llu AWs presented)",
                            static_cast<unsigned long long>(bursts_done), static_cast<unsigned long long>(presented));
    }
    if (out.mgr_w_valid && memory_.ready[1].value) {
      w_taken++;
      if (w_taken > beats_due) early_w++;
      if (out.mgr_w.last) bursts_done++;
    }
    if (aw_valid && memory_.ready[0].value) {
      aw_taken++;
      beats_due += static_cast<uint64_t>(out.mgr_ax[0].len) + 1;
    }
  }

  Bench& bench_;
  AxiMemory& memory_;
};

int test_axi_manager_w(BenchOptions& options) {
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  axi.driver(1).max_outstanding = {0, 0};
  AxiDriver& driver = axi.driver(0);
  driver.gap = 0.3;
  driver.write_share = 1.0;
  driver.early_w_chance = 0.0;
  driver.max_outstanding = {8, 0};
  driver.max_len = 7;
  driver.full_length_chance = 0.0;
  AxiMemory& memory = axi.memory(1);
  memory.ready[1].open();
  ManagerWatch watch(bench, 1);
  if (!bring_up(bench)) return bench.finish("spec_axi_manager_w");
  bench.run(3000);

  for (int round = 0; round < 4; round++) {
    bool quiet = bench.run_until([&] { return watch.beats_due == watch.w_taken && !watch.aw_valid; }, 20000);
    memory.ready[0].hold = true;
    uint64_t aw_before = watch.aw_taken;
    uint64_t w_before = watch.w_taken;
    bench.run(1500);
    bool held = watch.aw_valid;
    int len = watch.aw_len;
    uint64_t w_during = watch.w_taken - w_before;
    std::printf("round %d: AWREADY held for 1500 cycles, AW %s (%d beats), %llu W beats taken meanwhile\n", round,
                held ? "presented" : "not presented", len + 1, static_cast<unsigned long long>(w_during));
    if (!quiet || !held || watch.aw_taken != aw_before) {
      bench.report().error(bench.time(), "setup: round %d found no quiet W channel or no AW waiting", round);
    } else if (w_during != static_cast<uint64_t>(len) + 1) {
      bench.report().error(bench.time(), "round %d: %llu W beats taken while the AW of a %d-beat burst waited for "
                           "AWREADY", round, static_cast<unsigned long long>(w_during), len + 1);
    }
    memory.ready[0].hold = false;
    bench.run(2000);
  }
  std::printf("%llu AWs and %llu W beats at B's manager, %llu W beats taken before their AW\n",
              static_cast<unsigned long long>(watch.aw_taken), static_cast<unsigned long long>(watch.w_taken),
              static_cast<unsigned long long>(watch.early_w));
  return bench.finish("spec_axi_manager_w");
}

// COMMIT BEFORE LINK UP
// A commit while the link is not up is held until it is. A commits in its first accesses after
// reset, so its CFG propose must not reach the sideband before STATUS.link_up rises at A, and the
// commit then completes at both ends.
int test_commit_before_link_up(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  SidebandDecoder decoder(bench);
  bench.reset_both(20);
  uint32_t mask = kStackAxi | kStackCoh;
  tracker.expect_commit(mask);
  apb[0].write_ok(AGD_SHADOW_CTRL, mask);
  ApbResult commit = apb[0].write(AGD_COMMIT, AGD_COMMIT_GO);

  uint64_t last_down = 0;
  uint64_t first_up = 0;
  while (bench.time() < commit.end + kBringUpCycles) {
    ApbResult status = apb[0].read(AGD_STATUS);
    uint64_t taken = status.start + 1;
    if (status.data & AGD_STATUS_LINK_UP_MASK) {
      first_up = taken;
      break;
    }
    last_down = taken;
  }
  bool switched = bench.run_until([&] { return tracker.switches(0) && tracker.switches(1); }, kSwitchTimeout) &&
                  wait_idle(bench, apb, kSwitchTimeout);
  const PinFrame* propose = nullptr;
  for (const auto& frame : decoder.frames[0]) {
    if (frame.type() == kSbCfgPropose && !propose) propose = &frame;
  }
  std::printf("COMMIT at A in cycle %llu; link_up low at A in cycle %llu and high in %llu; CFG propose from cycle %llu\n",
              static_cast<unsigned long long>(commit.end), static_cast<unsigned long long>(last_down),
              static_cast<unsigned long long>(first_up), propose ? static_cast<unsigned long long>(propose->start) : 0ull);
  if (!commit.ok() || !first_up) {
    bench.report().error(bench.time(), "setup: COMMIT %s, link up at A %s", apb_status_name(commit.status),
                         first_up ? "seen" : "never seen");
    return bench.finish("spec_commit_before_link_up");
  }
  if (!propose || propose->start <= last_down) {
    bench.report().error(bench.time(), "A's CFG propose went out in cycle %llu, while its link was not up (cycle %llu)",
                         propose ? static_cast<unsigned long long>(propose->start) : 0ull,
                         static_cast<unsigned long long>(last_down));
  }
  if (!switched) bench.report().error(bench.time(), "the commit held until link up did not complete at both ends");
  for (int end = 0; end < kEnds; end++) {
    uint32_t applied = apb[end].read_ok(AGD_CTRL) & AGD_CTRL_STACK_ENABLE_MASK;
    if (applied != mask) bench.report().error(bench.time(), "end %d stack_enable %x, expected %x", end, applied, mask);
  }
  commit_and_wait(bench, apb, tracker, kStacksAll);
  bench.run(2000);
  return bench.finish("spec_commit_before_link_up");
}

// OUTPUTS IN RESET
// An end reset in the middle of things holds its outputs at their reset values from the first cycle
// of reset until it leaves reset on the second edge after rst_n rises: irq low (IRQ_STATUS clears),
// quiesce_req low (every stack enabled), phy_loopback low (CTRL.loopback clears), sb_tx idle high.
// Before the reset A has irq high, a stream disable waiting on a held far sink, and loopback set.
int test_reset_outputs(BenchOptions& options) {
  Bench bench(options);
  bench.loopback_allowed = true;
  ApbPair apb(bench);
  StackTracker tracker(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_reset_outputs");
  bench.run(1000);

  apb[0].write_ok(AGD_IRQ_ENABLE, kIrqAll);
  apb[0].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_reset_outputs");
  uint32_t ctrl = apb[0].read_ok(AGD_CTRL);
  apb[0].write_ok(AGD_CTRL, ctrl | AGD_CTRL_LOOPBACK_MASK);

  // Far stream sink held, so the stream disable cannot drain
  bench.sink(1, kStream).hold = true;
  bench.source(0, kStream).gap = 0.0;
  bench.run(2000);
  tracker.expect_commit(kStackAxi | kStackCoh);
  apb[0].write_ok(AGD_SHADOW_CTRL, kStackAxi | kStackCoh);
  apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
  bench.run(3000);
  bool armed = bench.irq(0) && (bench.quiesce_req(0) & kStackStream) && bench.loopback(0);
  std::printf("before the reset of A: irq %d, quiesce_req %x, phy_loopback %d, %llu stream switches\n", bench.irq(0),
              bench.quiesce_req(0), bench.loopback(0), static_cast<unsigned long long>(tracker.switches(0)));
  if (!armed || tracker.switches(0)) bench.report().error(bench.time(), "setup: A not in the state to be reset");

  uint64_t checked = 0;
  uint64_t wrong = 0;
  bool watching = true;
  bench.on_cycle.push_back([&] {
    if (!watching) return;
    uint64_t now = bench.time();
    bool held = bench.in_reset(0) || now <= bench.released_at(0) + 1;
    if (!held) return;
    checked++;
    if (bench.irq(0) || bench.quiesce_req(0) || bench.loopback(0) || !bench.sideband_tx(0)) {
      if (wrong++ == 0) {
        bench.report().error(now, "A in reset: irq %d, quiesce_req %x, phy_loopback %d, sb_tx %d", bench.irq(0),
                             bench.quiesce_req(0), bench.loopback(0), bench.sideband_tx(0));
      }
    }
  });
  bench.set_reset(0, true);
  bench.run(50);
  bench.set_reset(0, false);
  bench.run(4);
  watching = false;
  tracker.link_reset();
  std::printf("%llu cycles checked in reset, %llu with an output off its reset value\n",
              static_cast<unsigned long long>(checked), static_cast<unsigned long long>(wrong));
  if (checked != 50 + 1) bench.report().error(bench.time(), "setup: %llu cycles checked", static_cast<unsigned long long>(checked));

  bench.sink(1, kStream).hold = false;
  bench.source(0, kStream).gap = 0.3;
  if (!bench.wait_link_up(kBringUpCycles)) return bench.finish("spec_reset_outputs");
  bench.run(3000);
  return bench.finish("spec_reset_outputs");
}

// AXI4 QUIESCE HANDSHAKE
// The AXI disable waits for quiesce_ack at each end as well. The subordinate closes AW and AR in the
// cycle it raises quiesce_req, and only the AW and AR waiting then are still taken (no W beat runs
// ahead of its AW here, so no other AW is owed). No end whose drain waits on the held
// acknowledgment switches, and once it comes the disable completes with nothing outstanding. While A
// holds its acknowledgment it sends no CFG propose, so B has not raised quiesce_req.
int test_axi_quiesce(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  for (int end = 0; end < kEnds; end++) {
    AxiDriver& driver = axi.driver(end);
    driver.gap = 0.0;
    driver.early_w_chance = 0.0;
    driver.max_outstanding = {16, 16};
    driver.max_len = 15;
    driver.full_length_chance = 0.0;
  }
  if (!bring_up(bench) || !registers_answer(bench, apb)) return bench.finish("spec_axi_quiesce");
  bench.run(3000);

  std::array<uint64_t, kEnds> rise{};
  std::array<std::array<size_t, 2>, kEnds> at_rise{};
  bench.on_cycle.push_back([&] {
    for (int end = 0; end < kEnds; end++) {
      if (rise[end] || !(bench.quiesce_req(end) & kStackAxi)) continue;
      rise[end] = bench.time();
      for (int kind : {kWrite, kRead}) at_rise[end][kind] = axi.driver(end).taken_order(kind).size();
    }
  });
  auto check_taken = [&](int round, const char* when) {
    for (int end = 0; end < kEnds; end++) {
      if (!rise[end]) continue;
      for (int kind : {kWrite, kRead}) {
        size_t taken = axi.driver(end).taken_order(kind).size() - at_rise[end][kind];
        if (taken > 1) {
          bench.report().error(bench.time(), "round %d, %s: end %d took %zu %s requests from cycle %llu, when it raised "
                               "quiesce_req", round, when, end, taken, kind == kWrite ? "AW" : "AR",
                               static_cast<unsigned long long>(rise[end]));
        }
      }
    }
  };

  uint32_t mask = kStackCoh | kStackStream;
  for (int holder = 0; holder < kEnds; holder++) {
    rise = {};
    size_t before = tracker.switches(0);
    bench.quiesce_ack_hold[holder] = kStackAxi;
    tracker.expect_commit(mask);
    apb[0].write_ok(AGD_SHADOW_CTRL, mask);
    apb[0].write_ok(AGD_COMMIT, AGD_COMMIT_GO);
    bench.run(4000);
    bool pending = cfg_pending(apb[0]);
    std::printf("round %d: AXI quiesce_req raised in cycles %llu and %llu, acknowledgment held at end %d; %llu and %llu "
                "switches, A pending %d\n", holder, static_cast<unsigned long long>(rise[0]),
                static_cast<unsigned long long>(rise[1]), holder,
                static_cast<unsigned long long>(tracker.switches(0) - before),
                static_cast<unsigned long long>(tracker.switches(1) - before), pending);
    if (!rise[0] || (rise[1] != 0) != (holder == 1)) {
      bench.report().error(bench.time(), "round %d: AXI quiesce_req raised at A in cycle %llu and at B in cycle %llu, B "
                           "expected %s", holder, static_cast<unsigned long long>(rise[0]),
                           static_cast<unsigned long long>(rise[1]), holder == 1 ? "raised" : "low");
    }
    if (tracker.switches(holder) != before || (holder == 1 && tracker.switches(0) != before) || !pending) {
      bench.report().error(bench.time(), "round %d: switched while end %d held quiesce_ack low", holder, holder);
    }
    check_taken(holder, "acknowledgment held");

    bench.quiesce_ack_hold[holder] = 0;
    bool switched = bench.run_until(
        [&] { return tracker.switches(0) > before && tracker.switches(1) > before; }, 60000);
    if (!switched || !wait_idle(bench, apb, kSwitchTimeout)) {
      bench.report().error(bench.time(), "round %d: the AXI disable did not switch once quiesce_ack was given", holder);
      return bench.finish("spec_axi_quiesce");
    }
    if (!rise[1]) bench.report().error(bench.time(), "round %d: B switched without raising AXI quiesce_req", holder);
    check_taken(holder, "stack disabled");
    for (int end = 0; end < kEnds; end++) {
      int outstanding = axi.driver(end).outstanding(kWrite) + axi.driver(end).outstanding(kRead);
      if (outstanding) {
        bench.report().error(bench.time(), "round %d: end %d has %d AXI transactions outstanding after the switch", holder,
                             end, outstanding);
      }
    }
    bench.run(1000);
    check_taken(holder, "stack disabled");
    if (!commit_and_wait(bench, apb, tracker, kStacksAll)) return bench.finish("spec_axi_quiesce");
    bench.run(3000);
  }
  return bench.finish("spec_axi_quiesce");
}

}  // namespace

LinkTestEntry spec_credit_registers_entry("spec_credit_registers", test_credit_registers);
LinkTestEntry spec_pstrb_commands_entry("spec_pstrb_commands", test_pstrb_commands);
LinkTestEntry spec_lost_flits_entry("spec_lost_flits", test_lost_flits);
LinkTestEntry spec_quiesce_hold_entry("spec_quiesce_hold", test_quiesce_hold);
LinkTestEntry spec_sideband_frames_entry("spec_sideband_frames", test_sideband_frames);
LinkTestEntry spec_axi_request_turns_entry("spec_axi_request_turns", test_axi_request_turns);
LinkTestEntry spec_axi_w_ahead_entry("spec_axi_w_ahead", test_axi_w_ahead);
LinkTestEntry spec_down_cause_two_entry("spec_down_cause_two", test_down_cause_two);
LinkTestEntry spec_spare_disable_entry("spec_spare_disable", test_spare_disable);
LinkTestEntry spec_loopback_pin_entry("spec_loopback_pin", test_loopback_pin);
LinkTestEntry spec_crc_streak_entry("spec_crc_streak", test_crc_streak);
LinkTestEntry spec_remote_timeout_entry("spec_remote_timeout", test_remote_timeout);
LinkTestEntry spec_axi_manager_w_entry("spec_axi_manager_w", test_axi_manager_w);
LinkTestEntry spec_commit_before_link_up_entry("spec_commit_before_link_up", test_commit_before_link_up);
LinkTestEntry spec_reset_outputs_entry("spec_reset_outputs", test_reset_outputs);
LinkTestEntry spec_axi_quiesce_entry("spec_axi_quiesce", test_axi_quiesce);

}  // namespace agd
