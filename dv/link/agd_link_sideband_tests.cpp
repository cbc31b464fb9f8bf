#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_link_sideband_log.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kBitClocks = 8;
constexpr int kFrameBits = 74;
constexpr uint64_t kFrameClocks = kFrameBits * kBitClocks;
constexpr uint64_t kSlot = 600;
constexpr uint64_t kSidebandTimeout = 1600;  // SB_CFG.timeout at reset
constexpr uint64_t kQuietGap = 2 * kSlot;
constexpr uint64_t kWatchSlack = 8;  // synchronizer and sample point, polled after the edge

constexpr int kTypeHello = 1;
constexpr int kTypeMap = 4;
constexpr int kTypeRegWrite = 8;
constexpr int kTypeRegResponse = 9;
constexpr int kTypeAck = 10;

constexpr int kRequester = 0;  // the end that is reset
constexpr int kFar = 1;

int message_bit(int bit) { return 1 + bit; }  // frame bit of a message bit
int crc_bit(int bit) { return 65 + bit; }

// WIRE OBSERVATION
struct WireFrame {
  uint64_t start = 0;   // first cycle of the start bit
  uint64_t finish = 0;  // last cycle of the stop bit, or the last cycle before a cut
  uint64_t message = 0;
  uint32_t crc = 0;
  int bits = 0;  // frame bits sampled, the start bit included
  int stop = -1;
  bool cut = false;  // transmitter reset inside the frame

  bool whole() const { return !cut && bits == kFrameBits; }
  bool crc_ok() const { return whole() && crc == crc8(message, 64); }
  int type() const { return bits > 4 ? static_cast<int>(message & 0xf) : -1; }
  int tag() const { return static_cast<int>((message >> 4) & 0xf); }
  uint64_t payload(int high, int low) const { return (message >> (8 + low)) & ((1ull << (high - low + 1)) - 1); }
};

// Frames on both sideband pins of both ends. A frame is taken as 74 bit times whatever its stop
// bit says, and the next start bit is hunted only once the wire has been high again.
class FrameWatch {
 public:
  struct Wire {
    bool high_seen = false;
    bool in_frame = false;
    WireFrame current;
    std::vector<WireFrame> frames;
  };

  explicit FrameWatch(Bench& bench) : bench_(bench) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  FrameWatch(const FrameWatch&) = delete;
  FrameWatch& operator=(const FrameWatch&) = delete;

  std::array<Wire, kEnds> tx;
  std::array<Wire, kEnds> rx;

  bool quiet(uint64_t gap) const {
    for (int end = 0; end < kEnds; end++) {
      for (const Wire* wire : {&tx[end], &rx[end]}) {
        if (wire->in_frame) return false;
        if (!wire->frames.empty() && bench_.time() < wire->frames.back().finish + gap) return false;
      }
    }
    return true;
  }

  std::vector<WireFrame> since(const Wire& wire, uint64_t from, int type) const {
    std::vector<WireFrame> found;
    for (const WireFrame& frame : wire.frames) {
      if (frame.start >= from && (type < 0 || frame.type() == type)) found.push_back(frame);
    }
    return found;
  }

  void print(const Wire& wire, uint64_t from, const char* label) const {
    for (const WireFrame& frame : wire.frames) {
      if (frame.start < from) continue;
      std::printf("  %s: type %d tag %d, cycles %llu to %llu, message %016llx, CRC %s, stop %d%s\n", label,
                  frame.type(), frame.tag(), static_cast<unsigned long long>(frame.start),
                  static_cast<unsigned long long>(frame.finish), static_cast<unsigned long long>(frame.message),
                  frame.crc_ok() ? "good" : "bad", frame.stop, frame.cut ? ", cut by reset" : "");
    }
  }

 private:
  void cycle() {
    uint64_t now = bench_.time();
    for (int end = 0; end < kEnds; end++) {
      Wire& wire = tx[end];
      if (bench_.in_reset(end) && wire.in_frame) {
        wire.current.cut = true;
        wire.current.finish = now - 1;
        wire.frames.push_back(wire.current);
        wire.in_frame = false;
      }
      sample(wire, bench_.sideband_tx(end), now);
      sample(rx[end], bench_.sideband_rx(end), now - 1);
    }
  }

  static void sample(Wire& wire, uint8_t bit, uint64_t now) {
    if (!wire.in_frame) {
      if (bit) wire.high_seen = true;
      if (bit || !wire.high_seen) return;
      wire.in_frame = true;
      wire.current = WireFrame();
      wire.current.start = now;
    }
    WireFrame& frame = wire.current;
    uint64_t clock = now - frame.start;
    int index = static_cast<int>(clock / kBitClocks);
    if (clock % kBitClocks == 4) {
      if (index >= 1 && index <= 64) frame.message |= static_cast<uint64_t>(bit) << (index - 1);
      if (index >= 65 && index <= 72) frame.crc |= static_cast<uint32_t>(bit) << (index - 65);
      if (index == 73) frame.stop = bit;
      frame.bits = index + 1;
    }
    if (clock + 1 < kFrameClocks) return;
    frame.finish = now;
    wire.frames.push_back(frame);
    wire.in_frame = false;
    wire.high_seen = false;
  }

  Bench& bench_;
};

// RESET INSIDE A FRAME
// Pulls R's rst_n low `phase` clocks into bit `bit` of the next matching frame on its sb_tx or
// sb_rx. A type can be matched only once frame bit 4 has been sampled. R's open APB access is
// dropped when the reset starts, otherwise R would take it again after reset.
class FrameCutter {
 public:
  FrameCutter(Bench& bench, FrameWatch& watch, ApbPort& port) : bench_(bench), watch_(watch), port_(port) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  FrameCutter(const FrameCutter&) = delete;
  FrameCutter& operator=(const FrameCutter&) = delete;

  void arm(bool receive, int type, int bit, uint64_t phase, uint64_t cycles) {
    receive_ = receive;
    type_ = type;
    bit_ = bit;
    phase_ = phase;
    cycles_ = cycles;
    armed_ = true;
    fired_ = false;
    after_ = bench_.time();
  }

  bool fired() const { return fired_; }
  bool over() const { return fired_ && !bench_.pulse_pending(kRequester) && !bench_.in_reset(kRequester); }
  uint64_t frame_start() const { return start_; }
  uint64_t reset_at() const { return at_; }

 private:
  void cycle() {
    if (bench_.in_reset(kRequester) && port_.busy()) port_.abandon();
    if (!armed_) return;
    const FrameWatch::Wire& wire = receive_ ? watch_.rx[kRequester] : watch_.tx[kRequester];
    if (!wire.in_frame || wire.current.start < after_) return;
    if (type_ >= 0 && wire.current.bits <= 4) return;
    if (type_ >= 0 && wire.current.type() != type_) return;
    armed_ = false;
    start_ = wire.current.start;
    at_ = start_ + kBitClocks * static_cast<uint64_t>(bit_) + phase_;
    bench_.reset_pulse(kRequester, at_, cycles_);
    fired_ = true;
  }

  Bench& bench_;
  FrameWatch& watch_;
  ApbPort& port_;
  bool receive_ = false;
  int type_ = -1;
  int bit_ = 0;
  uint64_t phase_ = 0;
  uint64_t cycles_ = 0;
  bool armed_ = false;
  bool fired_ = false;
  uint64_t after_ = 0;
  uint64_t start_ = 0;
  uint64_t at_ = 0;
};

bool bring_up(Bench& bench, ApbPair& apb) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles) && registers_answer(bench, apb);
}

bool settle(Bench& bench, FrameWatch& watch) {
  if (bench.run_until([&] { return watch.quiet(kQuietGap); }, 20000)) return true;
  bench.report().error(bench.time(), "setup: sideband not quiet for %llu cycles",
                       static_cast<unsigned long long>(kQuietGap));
  return false;
}

// Each remote access moves the requester's sideband tag on by one
void far_reads(Bench& bench, ApbPort& port, int count) {
  port.set_limit(ApbPort::kRemoteLimit);
  for (int i = 0; i < count; i++) {
    ApbResult read = port.read(kRemoteBase + AGD_FAST_CAP);
    if (!read.ok() || read.data != AGD_FAST_CAP_RESET) {
      bench.report().error(bench.time(), "setup: remote read of FAST_CAP ended with %s, 0x%08x",
                           apb_status_name(read.status), read.data);
    }
  }
  port.set_limit(ApbPort::kLocalLimit);
}

bool wait_cut(Bench& bench, FrameCutter& cutter, uint64_t timeout, const char* what) {
  if (bench.run_until([&] { return cutter.over(); }, timeout)) return true;
  bench.report().error(bench.time(), "setup: no %s on the wire of end %d within %llu cycles", what, kRequester,
                       static_cast<unsigned long long>(timeout));
  return false;
}

// TESTS: REGISTER WRITE CUT BY A RESET
struct CutPlan {
  uint32_t value;
  int bit;  // frame bit
  uint64_t phase;
  uint64_t cycles;
  int reads;  // far reads before the write, to move the tag
};

class WriteCuts {
 public:
  WriteCuts(Bench& bench, ApbPair& apb, FrameWatch& watch, FrameCutter& cutter)
      : bench_(bench), apb_(apb), watch_(watch), cutter_(cutter) {}

  // A write that is not cut must land
  bool whole(uint32_t value, uint32_t known) {
    apb_[kFar].write_ok(AGD_WRR, known);
    if (!settle(bench_, watch_)) return false;
    apb_[kRequester].set_limit(ApbPort::kRemoteLimit);
    ApbResult write = apb_[kRequester].write(kRemoteBase + AGD_WRR, value);
    apb_[kRequester].set_limit(ApbPort::kLocalLimit);
    uint32_t local = apb_[kFar].read_ok(AGD_WRR);
    std::printf("whole write of 0x%08x: %s, far WRR 0x%08x\n", value, apb_status_name(write.status), local);
    if (!write.ok() || local != value) {
      bench_.report().error(bench_.time(), "REMOTE write of 0x%08x to the far WRR ended with %s, far WRR reads "
                            "0x%08x", value, apb_status_name(write.status), local);
    }
    return true;
  }

  bool cut(const CutPlan& plan, uint32_t known) {
    apb_[kFar].write_ok(AGD_WRR, known);
    far_reads(bench_, apb_[kRequester], plan.reads);
    if (!settle(bench_, watch_)) return false;

    cutter_.arm(false, -1, plan.bit, plan.phase, plan.cycles);
    apb_[kRequester].set_limit(ApbPort::kRemoteLimit);
    apb_[kRequester].start(kRemoteBase + AGD_WRR, true, plan.value);
    bool cut = wait_cut(bench_, cutter_, 5000, "register write");
    apb_[kRequester].set_limit(ApbPort::kLocalLimit);
    if (!cut) return false;
    const WireFrame* frame = nullptr;
    for (const WireFrame& seen : watch_.tx[kRequester].frames) {
      if (seen.start == cutter_.frame_start()) frame = &seen;
    }
    if (!frame || !frame->cut || (frame->type() >= 0 && frame->type() != kTypeRegWrite)) {
      bench_.report().error(bench_.time(), "setup: frame from cycle %llu not a register write cut by the reset",
                            static_cast<unsigned long long>(cutter_.frame_start()));
      watch_.print(watch_.tx[kRequester], cutter_.frame_start(), "end 0");
      return false;
    }
    if (!bench_.wait_link_up(kBringUpCycles)) return false;
    if (!settle(bench_, watch_)) return false;

    // A frame cut by a reset ends in the high wire, so its stop bit reads 1 and it is dropped
    uint32_t local = apb_[kFar].read_ok(AGD_WRR);
    const char* position = plan.bit >= crc_bit(0) ? "CRC" : "message";
    int field_bit = plan.bit >= crc_bit(0) ? plan.bit - crc_bit(0) : plan.bit - message_bit(0);
    std::printf("0x%08x cut at %s bit %d (tag %d, phase %llu, %llu cycles, rst_n low in cycle %llu): far WRR "
                "0x%08x\n", plan.value, position, field_bit, frame->tag(), static_cast<unsigned long long>(plan.phase),
                static_cast<unsigned long long>(plan.cycles), static_cast<unsigned long long>(cutter_.reset_at()),
                local);
    cuts_++;
    if (local != known) {
      failures_++;
      int data_bit = plan.bit - message_bit(24);
      uint32_t ones = data_bit <= 0 ? ~0u : data_bit >= 32 ? 0u : ~0u << data_bit;
      const char* kind = local == plan.value            ? "the value in full"
                         : local == (plan.value | ones) ? "the cut value, ones from the cut on"
                                                        : "another value";
      bench_.report().error(bench_.time(), "far WRR changed from 0x%08x to 0x%08x (%s) by a register write of "
                            "0x%08x cut at %s bit %d", known, local, kind, plan.value, position, field_bit);
    }
    return true;
  }

  int cuts() const { return cuts_; }
  int failures() const { return failures_; }

 private:
  Bench& bench_;
  ApbPair& apb_;
  FrameWatch& watch_;
  FrameCutter& cutter_;
  int cuts_ = 0;
  int failures_ = 0;
};

// R writes the far WRR through its REMOTE window and is reset inside the register write frame,
// for every message and CRC bit and, at message bit 43, under every tag. No weight of either value
// is 0, so traffic keeps flowing whatever lands.
int test_sideband_reset_cut(BenchOptions& options) {
  const char* name = "hazard_sideband_reset_cut";
  constexpr uint32_t kValue = 0x853B657D;
  constexpr uint32_t kSecondValue = 0x6A3FC2B9;
  constexpr std::array<uint32_t, 2> kKnown{0x55555555, 0x4B1D2E3C};
  Bench bench(options);
  ApbPair apb(bench);
  FrameWatch watch(bench);
  FrameCutter cutter(bench, watch, apb[kRequester]);
  WriteCuts cuts(bench, apb, watch, cutter);
  if (!bring_up(bench, apb)) return bench.finish(name);
  if (!cuts.whole(kValue, kKnown[0])) return bench.finish(name);

  std::vector<CutPlan> plans;
  for (int reads = 0; reads < 16; reads++) plans.push_back({kValue, message_bit(43), 0, 4, reads});
  for (int bit = message_bit(0); bit <= crc_bit(7); bit++) {
    plans.push_back({kValue, bit, static_cast<uint64_t>(bit % 4), static_cast<uint64_t>(3 + bit % 5), 0});
  }
  for (int bit = message_bit(0); bit <= crc_bit(7); bit += 3) {
    plans.push_back({kSecondValue, bit, static_cast<uint64_t>(bit % 7), static_cast<uint64_t>(3 + bit % 9), 1});
  }
  for (size_t i = 0; i < plans.size(); i++) {
    if (!cuts.cut(plans[i], kKnown[i % 2])) return bench.finish(name);
  }

  if (!cuts.whole(kSecondValue, kKnown[1])) return bench.finish(name);
  std::printf("%d cut register writes, %d changed the far WRR\n", cuts.cuts(), cuts.failures());
  apb[kFar].write_ok(AGD_WRR, AGD_WRR_RESET);
  bench.run(2000);
  return bench.finish(name);
}

// TESTS: MAP CUT BY A RESET
// R retrains from software and is reset inside the MAP of its receive direction, cut within the
// mask so that every bit from the cut on reads as one, under every tag. The far transmitter must
// only ever stripe under a map that R sent in a whole frame.
int test_sideband_reset_map(BenchOptions& options) {
  const char* name = "hazard_sideband_reset_map";
  Bench bench(options);
  ApbPair apb(bench);
  FrameWatch watch(bench);
  FrameCutter cutter(bench, watch, apb[kRequester]);
  if (!bring_up(bench, apb)) return bench.finish(name);

  // Maps of the far transmitter against the whole MAP frames of R
  uint64_t foreign_rows = 0;
  bench.monitor(kFar).on_marker.push_back([&](const MarkerRow& row) {
    if (!row.consistent) return;
    int width_code = row.map.width == 32 ? 2 : row.map.width == 16 ? 1 : 0;
    for (const WireFrame& frame : watch.tx[kRequester].frames) {
      if (!frame.crc_ok() || frame.type() != kTypeMap || frame.finish >= row.time) continue;
      if (frame.payload(39, 0) == row.map.mask && static_cast<int>(frame.payload(41, 40)) == width_code &&
          static_cast<int>(frame.payload(45, 42)) == row.map.epoch) {
        return;
      }
    }
    if (foreign_rows++ < 4) {
      bench.report().error(row.time, "end %d lanes carry a marker row of map x%d epoch %d mask %010llx, which end %d "
                           "never sent in a whole MAP frame", kFar, row.map.width, row.map.epoch,
                           static_cast<unsigned long long>(row.map.mask), kRequester);
    }
  });

  int rounds = 0;
  for (int reads = 0; reads < 16; reads++) {
    far_reads(bench, apb[kRequester], reads);
    if (!settle(bench, watch)) break;
    int bit = message_bit(8 + (reads * 5) % kNumLanes);
    cutter.arm(false, kTypeMap, bit, static_cast<uint64_t>(reads % 4), static_cast<uint64_t>(3 + reads % 6));
    apb[kRequester].write_ok(AGD_CMD, AGD_CMD_RETRAIN);
    if (!wait_cut(bench, cutter, 30000, "MAP after CMD retrain")) break;
    const WireFrame& frame = watch.tx[kRequester].frames.back();
    std::printf("MAP tag %d cut at message bit %d, rst_n low in cycle %llu; far lanes %llu marker rows of unsent "
                "maps so far\n", frame.tag(), bit - message_bit(0), static_cast<unsigned long long>(cutter.reset_at()),
                static_cast<unsigned long long>(foreign_rows));
    if (frame.start != cutter.frame_start() || !frame.cut || frame.type() != kTypeMap) {
      bench.report().error(bench.time(), "setup: MAP from cycle %llu not cut by the reset",
                           static_cast<unsigned long long>(cutter.frame_start()));
      break;
    }
    if (!bench.wait_link_up(kBringUpCycles)) break;
    rounds++;
  }
  std::printf("%d MAP frames cut, %llu marker rows of maps never sent\n", rounds,
              static_cast<unsigned long long>(foreign_rows));
  bench.run(2000);
  return bench.finish(name);
}

// TESTS: RESET DURING A FAR FRAME
// R is reset while the far register response to its remote read of FAST_CAP or ID is on its
// sb_rx, between 330 and 420 cycles after the start bit, for 3 to 12 cycles. R's first frame is
// HELLO with just_reset in cycle 602 after reset whatever its sb_rx carries, and it sets
// out_of_step exactly when R's receiver has not yet seen 592 cycles of idle wire. The far end
// answers such a HELLO only once its own sb_tx has been high for 601 cycles. From the HELLO the
// bring-up takes the same steps as after a reset with a quiet sideband, which the test measures
// first on the same bench. The far end's ACK and its frames after it may fall one slot later
// against the far slot grid, and the hold costs at most one slot more, so the link must be up two
// slots after that figure. A HELLO sent again costs 2,793 cycles, since the timeout of one sent
// out of step is 601 clocks longer, and misses the bound.
struct FarFrameRound {
  uint64_t offset;
  uint64_t cycles;
};

struct Rebound {
  uint64_t released = 0;
  uint64_t hello = 0;
  uint64_t up = 0;
  size_t hellos = 0;
  bool out_of_step = false;
  bool acked_far_hello = false;
  bool far_hello = false;
};

// HELLO in its cycle, with out_of_step as R's receiver stands
void check_first_hello(Bench& bench, const ReceiverStep& step, const Rebound& result, const char* label) {
  uint64_t due = sb_cycle(result.released, kSbFirstStart);
  if (result.hello != due) {
    bench.report().error(bench.time(), "%s: end %d first frame from cycle %llu, expected cycle 602 after reset, %llu "
                         "(rst_n released in %llu)", label, kRequester, static_cast<unsigned long long>(result.hello),
                         static_cast<unsigned long long>(due), static_cast<unsigned long long>(result.released));
  }
  step.check_hello(kRequester, result.hello, result.out_of_step, label);
}

// The far end's first frame after it took R's HELLO with out_of_step
void check_far_hold(Bench& bench, FrameWatch& watch, const Rebound& result, const char* label) {
  std::vector<WireFrame> arrived = watch.since(watch.rx[kFar], result.hello, kTypeHello);
  if (arrived.empty()) {
    bench.report().error(bench.time(), "%s: no HELLO of end %d on end %d's sb_rx", label, kRequester, kFar);
    return;
  }
  uint64_t arrival = arrived.front().start + kFrameClocks;
  SbHold hold = sb_hold(watch.tx[kFar].frames, arrival, 0);
  if (!check_hold(bench, hold, kFar, arrival, label)) watch.print(watch.tx[kFar], result.released, "far");
}

Rebound watch_rebound(Bench& bench, FrameWatch& watch, const ReceiverStep& step, const char* label) {
  Rebound result;
  result.released = bench.released_at(kRequester);
  if (!bench.wait_link_up(kBringUpCycles)) return result;
  result.up = bench.time();
  std::vector<WireFrame> own = watch.since(watch.tx[kRequester], result.released, -1);
  if (!own.empty()) {
    result.hello = own.front().start;
    result.out_of_step = own.front().type() == kTypeHello && own.front().payload(1, 1);
    uint64_t timeout = sb_hello_timeout(result.out_of_step, kSidebandTimeout);
    uint64_t repeat_seen = result.hello + kFrameClocks + timeout + kSlot;
    if (bench.time() < repeat_seen) bench.run(repeat_seen - bench.time());
  }
  own = watch.since(watch.tx[kRequester], result.released, -1);
  std::vector<WireFrame> far_hellos = watch.since(watch.rx[kRequester], result.released, kTypeHello);
  result.far_hello = !far_hellos.empty();
  for (const WireFrame& frame : own) {
    if (frame.type() == kTypeHello) result.hellos++;
    if (frame.type() == kTypeAck && frame.crc_ok() && frame.payload(4, 4) && result.far_hello &&
        frame.start > far_hellos.front().finish) {
      result.acked_far_hello = true;
    }
  }
  if (own.empty() || own.front().type() != kTypeHello || !own.front().crc_ok() || own.front().payload(0, 0) != 1) {
    bench.report().error(bench.time(), "%s: end %d first frame after reset is not HELLO with just_reset", label,
                         kRequester);
    return result;
  }
  check_first_hello(bench, step, result, label);
  if (result.out_of_step) check_far_hold(bench, watch, result, label);
  if (result.hellos != 1 || !result.acked_far_hello) {
    bench.report().error(bench.time(), "%s: end %d sent %zu HELLO frames after reset (one expected) and %s the far "
                         "HELLO", label, kRequester, result.hellos, result.acked_far_hello ? "acknowledged" :
                         "did not acknowledge");
    watch.print(watch.tx[kRequester], result.released, "own");
    watch.print(watch.rx[kRequester], result.released, "far");
  }
  return result;
}

int test_reset_far_frame(BenchOptions& options) {
  const char* name = "hazard_reset_far_frame";
  Bench bench(options);
  ApbPair apb(bench);
  FrameWatch watch(bench);
  ReceiverStep step(bench);
  FrameCutter cutter(bench, watch, apb[kRequester]);
  if (!bring_up(bench, apb)) return bench.finish(name);

  // Quiet reset for the bring-up figure
  if (!settle(bench, watch)) return bench.finish(name);
  bench.reset_pulse(kRequester, bench.time(), 8);
  bench.run(9);
  Rebound quiet = watch_rebound(bench, watch, step, "quiet reset");
  if (!quiet.up || quiet.hellos != 1) return bench.finish(name);
  uint64_t figure = quiet.up - quiet.hello;
  std::printf("quiet reset: released in cycle %llu, HELLO from %llu with out_of_step %d, link up in %llu, %llu cycles "
              "from HELLO\n", static_cast<unsigned long long>(quiet.released),
              static_cast<unsigned long long>(quiet.hello), quiet.out_of_step, static_cast<unsigned long long>(quiet.up),
              static_cast<unsigned long long>(figure));

  constexpr std::array<uint64_t, 4> kCycles{3, 5, 8, 12};
  constexpr int kRounds = 14;
  for (int round = 0; round < kRounds; round++) {
    FarFrameRound plan{330 + 90 * static_cast<uint64_t>(round) / (kRounds - 1), kCycles[round % 4]};
    if (!settle(bench, watch)) break;
    cutter.arm(true, kTypeRegResponse, 0, plan.offset, plan.cycles);
    apb[kRequester].set_limit(ApbPort::kRemoteLimit);
    apb[kRequester].start(kRemoteBase + (round % 2 ? AGD_ID : AGD_FAST_CAP), false);
    bool cut = wait_cut(bench, cutter, 10000, "register response");
    apb[kRequester].set_limit(ApbPort::kLocalLimit);
    if (!cut) break;

    Rebound seen = watch_rebound(bench, watch, step, "reset in a far frame");
    if (!seen.up) break;
    uint64_t due = sb_cycle(seen.released, kSbFirstStart);
    uint64_t bound = due + figure + 2 * kSlot + kWatchSlack;
    std::printf("response from cycle %llu, rst_n low %llu cycles from %llu: HELLO from %llu (due %llu) with "
                "out_of_step %d, receiver in step from %llu, %zu HELLO frames, link up in %llu (bound %llu)\n",
                static_cast<unsigned long long>(cutter.frame_start()), static_cast<unsigned long long>(plan.cycles),
                static_cast<unsigned long long>(cutter.reset_at()), static_cast<unsigned long long>(seen.hello),
                static_cast<unsigned long long>(due), seen.out_of_step,
                static_cast<unsigned long long>(step.in_step_from(kRequester, seen.hello)), seen.hellos,
                static_cast<unsigned long long>(seen.up), static_cast<unsigned long long>(bound));
    if (seen.up > bound) {
      bench.report().error(bench.time(), "link up in cycle %llu, %llu cycles after the bound (HELLO due in %llu, "
                           "quiet bring-up %llu cycles from HELLO)", static_cast<unsigned long long>(seen.up),
                           static_cast<unsigned long long>(seen.up - bound), static_cast<unsigned long long>(due),
                           static_cast<unsigned long long>(figure));
    }
  }
  bench.run(2000);
  return bench.finish(name);
}

}  // namespace

LinkTestEntry hazard_sideband_reset_cut_entry("hazard_sideband_reset_cut", test_sideband_reset_cut);
LinkTestEntry hazard_sideband_reset_map_entry("hazard_sideband_reset_map", test_sideband_reset_map);
LinkTestEntry hazard_reset_far_frame_entry("hazard_reset_far_frame", test_reset_far_frame);

}  // namespace agd
