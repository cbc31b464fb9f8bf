#include <verilated.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vagd_sideband_tb.h"
#include "../coverage/agd_coverage.h"

namespace {

// FORMAT CONSTANTS
constexpr int kStepsPerClock = 16;
constexpr int kBitClocks = 8;
constexpr int kFrameBits = 74;
constexpr int kFrameClocks = kFrameBits * kBitClocks;
constexpr int kSlotClocks = (kFrameBits + 1) * kBitClocks;
constexpr int kClients = 3;
constexpr int kStopSample = (kFrameBits - 1) * kBitClocks;
constexpr int kStopBit = 0;                  // a cancelled frame ends with the other value
constexpr int kInStepClocks = kFrameClocks;  // idle run a receiver needs after reset
constexpr int kQuietRun = kSlotClocks + 1;    // sb_tx high before a frame after reset or an out-of-step HELLO
constexpr int kLateClocks = kSlotClocks + 1;  // added to the timeout of a HELLO sent out of step
constexpr int kFirstFrameCycle = 602;
constexpr int kOutOfStepBit = 9;
constexpr int kJustResetBit = 8;
// A far HELLO holds own message frames whose start bit falls in s + 40 to s + 592, or only to
// s + 79 when just_reset reads 0
constexpr int kHelloHoldFrom = 40;
constexpr int kHelloHoldShort = 79;
// The receiver comes into step through its synchronizer, so a HELLO that starts less than this
// many clocks after the receive model's in-step edge may carry either value of out_of_step.
constexpr int kInStepBlur = 3;
constexpr int kLookahead = 10 * kBitClocks;  // the channel holds back type and tag before the start bit leaves

enum MsgType {
  kTypeNone = 0,
  kTypeHello = 1,
  kTypeParam = 2,
  kTypeRetrain = 3,
  kTypeMap = 4,
  kTypeCfgPropose = 5,
  kTypeCfgAccept = 6,
  kTypeRegRead = 7,
  kTypeRegWrite = 8,
  kTypeRegResp = 9,
  kTypeAck = 10
};

int TypeOf(uint64_t msg) { return static_cast<int>(msg & 0xF); }
int TagOf(uint64_t msg) { return static_cast<int>((msg >> 4) & 0xF); }
uint64_t WithTag(uint64_t msg, int tag) { return (msg & ~0xF0ULL) | (static_cast<uint64_t>(tag) << 4); }
uint64_t IdOf(uint64_t msg) { return (msg >> 24) & 0xFFFFFF; }
bool IsData(int type) { return type >= kTypeHello && type <= kTypeRegResp; }
int AckedTagOf(uint64_t msg) { return static_cast<int>((msg >> 8) & 0xF); }
bool AckedHelloOf(uint64_t msg) { return ((msg >> 12) & 1) != 0; }
bool OutOfStepOf(uint64_t msg) { return ((msg >> kOutOfStepBit) & 1) != 0; }
uint64_t WithOutOfStep(uint64_t msg, bool set) {
  return (msg & ~(1ULL << kOutOfStepBit)) | (set ? 1ULL << kOutOfStepBit : 0);
}
uint64_t WithJustReset(uint64_t msg, bool set) {
  return (msg & ~(1ULL << kJustResetBit)) | (set ? 1ULL << kJustResetBit : 0);
}
uint64_t AckKey(int tag, bool hello) { return static_cast<uint64_t>(tag) | (hello ? 0x10ULL : 0); }

// CRC-8, polynomial 0x07, initial 0, message bit 63 first
uint8_t Crc8(uint64_t msg) {
  uint8_t crc = 0;
  for (int i = 63; i >= 0; --i) {
    int feedback = ((crc >> 7) & 1) ^ static_cast<int>((msg >> i) & 1);
    crc = static_cast<uint8_t>(crc << 1);
    if (feedback) crc ^= 0x07;
  }
  return crc;
}

// CHECK REPORTING
std::string g_test;
uint64_t g_step = 0;
int g_failures = 0;
int g_test_failures = 0;
bool g_trace = false;

void Fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void Fail(const char* fmt, ...) {
  ++g_failures;
  ++g_test_failures;
  if (g_test_failures <= 10) {
    std::printf("  FAIL [%s] cycle %llu: ", g_test.c_str(),
                static_cast<unsigned long long>(g_step / kStepsPerClock));
    va_list args;
    va_start(args, fmt);
    std::vprintf(fmt, args);
    va_end(args);
    std::printf("\n");
  }
}

#define CHECK(cond, ...)        \
  do {                          \
    if (!(cond)) Fail(__VA_ARGS__); \
  } while (0)

// CHANNEL FATES
struct Fate {
  enum Kind { kPass, kDrop, kFlip } kind = kPass;
  int bit = 0;
};

struct FrameInfo {
  int type;
  int tag;
  int sender;
  uint64_t index;  // frames of this sender so far
};

using Policy = std::function<Fate(const FrameInfo&)>;

struct Event {
  uint64_t step;
  uint64_t value;
  uint64_t cycle = 0;  // owed ACK: receiver cycle of the frame's arrival
};

struct Stats {
  uint64_t frames = 0;
  uint64_t ack_frames = 0;
  uint64_t retransmissions = 0;
  uint64_t flips = 0;
  uint64_t drops = 0;
  uint64_t duplicates = 0;
  uint64_t acts = 0;
  uint64_t dones = 0;
  uint64_t hellos = 0;
  uint64_t gated_drops = 0;
  uint64_t stale_acks = 0;  // tag matched the message in flight, HELLO flag did not
  uint64_t killed = 0;      // frames ended with a wrong stop bit after a cancel
  std::map<uint64_t, int> frames_of;  // complete data frames per message id
  std::map<uint64_t, int> killed_of;
};

Stats g_stats;

// PER-SIDE MODEL
struct Side {
  int index = 0;
  int phase = 0;
  uint64_t cycle = 0;
  bool in_reset = true;
  uint64_t release_step = 0;
  uint64_t release_cycle = 0;
  bool first_cycle = false;

  // client drivers
  std::deque<uint64_t> queue[kClients];
  bool valid[kClients] = {};
  uint64_t msg[kClients] = {};
  uint64_t next_cycle[kClients] = {};
  int gap_max = 40;
  std::vector<int> accept_order;
  uint8_t handshake = 0;

  // transmit model
  int tag = 0;
  struct Inflight {
    bool valid = false;
    uint64_t msg = 0;
    int client = 0;
    int sends = 0;
    uint64_t last_end_cycle = 0;
    uint64_t cleared_step = 0;
    uint64_t accept_cycle = 0;
    bool late = false;  // last copy was a HELLO sent with out_of_step set
  } inflight, recent;
  bool failed = false;

  // receive model
  bool gated = true;  // from reset until the ACK of this side's HELLO
  bool tag_valid = false;
  int last_tag = 0;
  std::deque<Event> owed;  // delivered data frames still to be acknowledged, value = AckKey
  std::vector<uint64_t> gated_dropped;
  int hello_acks_gated = 0;  // HELLO ACKs sent while gated
  int hello_sends = 0;       // copies sent of the last HELLO completed

  std::deque<Event> expected_acts;
  std::deque<Event> actual_acts;
  std::deque<Event> expected_done;
  std::deque<Event> actual_done;

  std::vector<uint64_t> acted;     // every message acted on here, as matched with the model
  std::vector<uint64_t> received;  // every rx_valid of the design, kept across resets

  // cancel pulse
  bool cancel_next = false;
  bool cancel_now = false;
  uint64_t cancel_count = 0;
  uint8_t withdraw_on_cancel = 0;  // clients whose waiting request is taken back at a cancel
  std::vector<uint64_t> withdrawn;
  int done_count[kClients] = {};
};

uint64_t CycleSteps(int cycles) { return static_cast<uint64_t>(cycles) * kStepsPerClock; }

// ONE DIRECTION OF THE CHANNEL
struct Direction {
  Side* sender = nullptr;
  Side* receiver = nullptr;
  Policy policy;

  // sender-side decoder
  bool in_frame = false;
  bool frame_aborted = false;
  std::vector<int> samples;
  uint64_t frame_start_cycle = 0;
  uint64_t frame_start_step = 0;
  uint64_t last_start_cycle = 0;
  bool have_last_start = false;
  uint64_t frame_count = 0;
  int frame_id = -1;
  int next_frame_id = 0;
  bool frame_is_data = false;
  bool prev_was_ack = false;
  uint64_t prev_start_cycle = 0;
  bool cur_was_ack = false;
  uint64_t cur_start_cycle = 0;
  Side::Inflight frame_owner;
  bool own_copy = false;  // the frame is a copy of the message in flight
  enum StopBit { kStopNormal, kStopCut, kStopEither } stop_expect = kStopNormal;

  // frames written by the test in place of the sender's wire
  bool inject = false;
  struct InjectFrame {
    uint64_t start;  // sender cycle
    uint64_t msg;
    int cut = kFrameBits;  // the sender's reset holds the wire high from this bit on
  };
  std::deque<InjectFrame> inject_frames;
  std::vector<int> inject_bits;
  size_t inject_pos = 0;
  std::map<int, Fate> fates;

  struct Sample {
    int level;
    int frame;
    int index;
  };
  std::deque<Sample> pipe;
  struct Timed {
    uint64_t step;
    int level;
  };
  std::deque<Timed> line;
  uint64_t delay_steps = 0;
  uint64_t last_emit = 0;
  int level_out = 1;

  // quiet run of the sender's wire
  int high_run = 0;       // cycles of sb_tx high up to the last one sampled
  bool hold = false;      // the next frame starting from cycle hold_from waits for kQuietRun
  uint64_t hold_from = 0;
  bool held_frame = false;
  uint64_t held_start_step = 0;
  int expect_out_of_step = 0;  // for a HELLO frame: 0, 1, or -1 for either
  int holds = 0;
  int blurred = 0;

  // receiver-side decoder (the receive model)
  bool rx_enabled = false;
  uint64_t rx_enable_step = 0;
  int rx_prev = 1;
  bool rx_in_step = false;  // a start bit is taken only after a whole frame of idle wire
  int rx_idle_run = 0;
  std::function<void(int)> on_edge;  // wire level at each clock edge of the receiver
  bool rx_busy = false;
  int rx_count = 0;
  std::vector<int> rx_bits;
  bool rx_start_pending = false;
  uint64_t rx_start_cycle = 0;    // first receiver edge that saw the start bit low
  uint64_t rx_in_step_cycle = 0;  // receiver edge at which the model came into step

  // far HELLOs that hold the receiver's own messages, in cycles of the start bit on its sb_tx
  struct HelloHold {
    uint64_t start;  // s of the HELLO
    uint64_t from;
    uint64_t to;
  };
  std::deque<HelloHold> hello_holds;
  bool rx_hello = false;
};

Direction g_dir[2];  // 0: A to B, 1: B to A
Side g_side[2];
Vagd_sideband_tb* g_top = nullptr;
std::mt19937_64 g_rng;
int g_timeout = 1600;
int g_retry_max = 8;

uint64_t Timeout(const Side::Inflight& inflight) {
  return static_cast<uint64_t>(g_timeout) + (inflight.late ? kLateClocks : 0);
}

uint64_t Rand(uint64_t n) { return n ? g_rng() % n : 0; }

void DeliverToReceiver(Direction& d, uint64_t msg, uint64_t step) {
  Side& r = *d.receiver;
  Side& s = *d.sender;
  int type = TypeOf(msg);
  if (g_trace)
    std::printf("    %llu deliver %d->%d %016llx\n", static_cast<unsigned long long>(step / kStepsPerClock),
                s.index, r.index, static_cast<unsigned long long>(msg));
  if (type == kTypeAck) {
    bool hello_ack = AckedHelloOf(msg);
    bool inflight_hello = TypeOf(r.inflight.msg) == kTypeHello;
    bool tag_match = r.inflight.valid && r.inflight.sends > 0 && AckedTagOf(msg) == TagOf(r.inflight.msg);
    // While gated, the gate stops such an ACK as well
    if (tag_match && hello_ack != inflight_hello) ++g_stats.stale_acks;
    if (!tag_match || hello_ack != inflight_hello || (r.gated && !hello_ack)) return;
    if (inflight_hello) {
      r.gated = false;
      r.hello_sends = r.inflight.sends;
    }
    r.expected_done.push_back({step, static_cast<uint64_t>(r.inflight.client)});
    r.recent = r.inflight;
    r.recent.cleared_step = step;
    r.inflight.valid = false;
    return;
  }
  if (!IsData(type)) return;
  if (r.gated && type != kTypeHello) {
    ++g_stats.gated_drops;
    r.gated_dropped.push_back(msg);
    return;
  }
  // A frame arrives in cycle s + 592, s being the first cycle its start bit is low at sb_rx
  uint64_t arrival = d.rx_start_cycle + kFrameClocks;
  r.owed.push_back({step, AckKey(TagOf(msg), type == kTypeHello), arrival});
  if (type == kTypeHello && OutOfStepOf(msg)) {
    // A frame that starts in the arrival cycle is already on the wire, so the hold falls on the
    // one after it.
    Direction& out = g_dir[r.index];
    if (!out.hold) out.hold_from = arrival;
    out.hold = true;
  }
  bool duplicate = type != kTypeHello && r.tag_valid && TagOf(msg) == r.last_tag;
  if (type == kTypeHello) {
    r.tag_valid = false;
  } else {
    r.tag_valid = true;
    r.last_tag = TagOf(msg);
  }
  if (duplicate) {
    ++g_stats.duplicates;
  } else {
    r.expected_acts.push_back({step, msg});
  }
  (void)s;
}

// Receive model: falling edge while idle, every bit sampled in its middle.
void ReceiveSample(Direction& d, const Direction::Timed& sample) {
  if (!d.rx_enabled || sample.step < d.rx_enable_step) {
    return;
  }
  int level = sample.level;
  if (!d.rx_busy) {
    if (d.rx_in_step && d.rx_prev == 1 && level == 0) {
      d.rx_start_pending = true;
      d.rx_busy = true;
      d.rx_count = 0;
      d.rx_bits.clear();
    }
  } else {
    ++d.rx_count;
    if (d.rx_count % kBitClocks == kBitClocks / 2) {
      d.rx_bits.push_back(level);
      int bit = static_cast<int>(d.rx_bits.size()) - 1;
      if (bit == 0 && level == 1) d.rx_busy = false;
      // type bits in
      if (bit == 4) {
        int type = 0;
        for (int i = 0; i < 4; ++i) type |= d.rx_bits[1 + i] << i;
        d.rx_hello = type == kTypeHello;
        if (d.rx_hello) {
          uint64_t s = d.rx_start_cycle;
          while (!d.hello_holds.empty() && d.hello_holds.front().to + 2 * kSlotClocks < s)
            d.hello_holds.pop_front();
          d.hello_holds.push_back({s, s + kHelloHoldFrom, s + kFrameClocks});
        }
      }
      if (bit == 1 + kJustResetBit && d.rx_hello && level == 0)
        d.hello_holds.back().to = d.hello_holds.back().start + kHelloHoldShort;
      if (bit == kFrameBits - 1) {
        d.rx_busy = false;
        uint64_t msg = 0;
        for (int i = 0; i < 64; ++i) msg |= static_cast<uint64_t>(d.rx_bits[1 + i]) << i;
        int crc = 0;
        for (int i = 0; i < 8; ++i) crc |= d.rx_bits[65 + i] << i;
        if (level == kStopBit && crc == Crc8(msg)) DeliverToReceiver(d, msg, sample.step);
      }
    }
  }
  d.rx_prev = level;
}

void ReceiverReset(Direction& d) {
  d.rx_enabled = false;
  d.hello_holds.clear();
  d.rx_hello = false;
  d.rx_start_pending = false;
  d.rx_busy = false;
  d.rx_in_step = false;
  d.rx_idle_run = 0;
}

// The receiver's idle run, counted in the wire levels it samples at its own clock edges
void ReceiverEdge(Direction& d) {
  if (d.on_edge) d.on_edge(d.level_out);
  uint64_t edge = d.receiver->cycle + 1;
  if (d.rx_start_pending) {
    d.rx_start_pending = false;
    d.rx_start_cycle = edge;
  }
  if (!d.rx_enabled || d.rx_in_step) return;
  d.rx_idle_run = d.level_out ? d.rx_idle_run + 1 : 0;
  if (d.rx_idle_run >= kInStepClocks) {
    d.rx_in_step = true;
    d.rx_in_step_cycle = edge;
  }
}

void ReceiverRelease(Direction& d, uint64_t step) {
  d.rx_enabled = true;
  d.rx_enable_step = step + CycleSteps(2);
  d.hello_holds.clear();
  d.rx_hello = false;
  d.rx_prev = 1;
  d.rx_start_pending = false;
  d.rx_busy = false;
  d.rx_in_step = false;
  d.rx_idle_run = 0;
}

int LineAt(Direction& d, uint64_t step) {
  while (!d.line.empty() && d.line.front().step <= step) {
    ReceiveSample(d, d.line.front());
    d.level_out = d.line.front().level;
    d.line.pop_front();
  }
  return d.level_out;
}

bool ChannelIdle(const Direction& d) {
  for (const auto& s : d.pipe)
    if (s.frame >= 0 || s.level == 0) return false;
  for (const auto& t : d.line)
    if (t.level == 0) return false;
  return !d.in_frame && !d.rx_busy;
}

// A shorter delay squeezes the idle samples already queued, so it shrinks by at most what the
// idle samples in the lookahead can absorb.
void SetDelay(Direction& d, uint64_t steps) {
  if (!ChannelIdle(d)) return;
  uint64_t max_cut = static_cast<uint64_t>(kLookahead - 8) * (kStepsPerClock - 1);
  if (steps + max_cut < d.delay_steps) steps = d.delay_steps - max_cut;
  d.delay_steps = steps;
}

// Sender-side check of one complete frame, bit by bit.
void CheckFrame(Direction& d) {
  Side& s = *d.sender;
  for (int bit = 0; bit < kFrameBits; ++bit) {
    for (int k = 1; k < kBitClocks; ++k) {
      if (d.samples[bit * kBitClocks + k] != d.samples[bit * kBitClocks]) {
        Fail("side %d frame bit %d not held for %d clocks", s.index, bit, kBitClocks);
        return;
      }
    }
  }
  auto bit_at = [&](int bit) { return d.samples[bit * kBitClocks]; };
  CHECK(bit_at(0) == 0, "side %d start bit is 1", s.index);
  uint64_t msg = 0;
  for (int i = 0; i < 64; ++i) msg |= static_cast<uint64_t>(bit_at(1 + i)) << i;
  int crc = 0;
  for (int i = 0; i < 8; ++i) crc |= bit_at(65 + i) << i;
  CHECK(crc == Crc8(msg), "side %d frame CRC %02x, expected %02x", s.index, crc, Crc8(msg));
  int type = TypeOf(msg);

  // A frame cut by a cancel before its stop bit ends with the wrong stop bit
  int stop = bit_at(kFrameBits - 1);
  Direction::StopBit expect = type == kTypeAck ? Direction::kStopNormal : d.stop_expect;
  if (expect == Direction::kStopNormal)
    CHECK(stop == kStopBit, "side %d stop bit is %d in %016llx", s.index, stop,
          static_cast<unsigned long long>(msg));
  if (expect == Direction::kStopCut)
    CHECK(stop != kStopBit, "side %d frame %016llx cancelled before its stop bit was not cut", s.index,
          static_cast<unsigned long long>(msg));
  if (type != kTypeAck) {
    ++g_stats.frames_of[IdOf(msg)];
    if (stop != kStopBit) {
      ++g_stats.killed;
      ++g_stats.killed_of[IdOf(msg)];
    }
  }
  if (type == kTypeAck) {
    CHECK((msg >> 13) == 0 && TagOf(msg) == 0, "side %d ACK frame has stray bits %016llx",
          s.index, static_cast<unsigned long long>(msg));
    return;
  }
  CHECK(IsData(type), "side %d sent a frame of type %d", s.index, type);
  if (!d.frame_owner.valid) {
    Fail("side %d sent data frame %016llx with no message in flight", s.index,
         static_cast<unsigned long long>(msg));
  } else {
    uint64_t expected = d.frame_owner.msg;
    if (type == kTypeHello && TypeOf(expected) == kTypeHello) {
      bool flag = d.expect_out_of_step < 0 ? OutOfStepOf(msg) : d.expect_out_of_step != 0;
      expected = WithOutOfStep(expected, flag);
    }
    CHECK(msg == expected, "side %d sent %016llx, expected %016llx", s.index,
          static_cast<unsigned long long>(msg), static_cast<unsigned long long>(expected));
  }
}

// out_of_step of a HELLO starting at this sender edge: set unless the own receiver is in step
int ExpectedOutOfStep(const Side& s) {
  const Direction& in = g_dir[1 - s.index];
  if (!in.rx_in_step) return 1;
  if (s.cycle < in.rx_in_step_cycle + kInStepBlur) return -1;
  return 0;
}

// The far HELLO whose arrival holds an own message frame with its start bit on sb_tx in this
// cycle. A frame whose level goes low at sender edge k has its start bit in cycle k + 1.
const Direction::HelloHold* HelloHolding(const Side& s, uint64_t start_bit_cycle) {
  for (const auto& hold : g_dir[1 - s.index].hello_holds)
    if (start_bit_cycle >= hold.from && start_bit_cycle <= hold.to) return &hold;
  return nullptr;
}

// Something the sender must start at this edge once it may: an owed ACK of a frame that has
// arrived, or a new own message taken at an earlier edge and not held by a far HELLO
bool FrameDue(const Side& s) {
  for (const Event& e : s.owed)
    if (e.cycle <= s.cycle) return true;
  return s.inflight.valid && s.inflight.sends == 0 && s.inflight.accept_cycle < s.cycle && !s.failed &&
         !HelloHolding(s, s.cycle + 1);
}

// ACK content: the tag and HELLO flag of a delivered data frame, and no newer one delivered well
// before.
void CheckAckStart(Direction& d, uint64_t acked) {
  Side& s = *d.sender;
  uint64_t margin = CycleSteps(8);
  uint64_t start = d.frame_start_step;
  int match = -1;
  for (size_t i = 0; i < s.owed.size(); ++i)
    if (s.owed[i].step <= start && s.owed[i].value == acked) match = static_cast<int>(i);
  if (match < 0) {
    Fail("side %d sent ACK(%llx) for no delivered frame", s.index, static_cast<unsigned long long>(acked));
    return;
  }
  for (size_t i = static_cast<size_t>(match) + 1; i < s.owed.size(); ++i)
    CHECK(!(s.owed[i].step + margin <= start && s.owed[i].value != acked),
          "side %d sent ACK(%llx) although %llx arrived earlier", s.index,
          static_cast<unsigned long long>(acked), static_cast<unsigned long long>(s.owed[i].value));
  s.owed.erase(s.owed.begin(), s.owed.begin() + match + 1);
}

// Cycle number after the last reset of a level on the sender's wire at this edge. Cycle 1 ends at
// the first edge after the release, and the level set at edge k is on the wire in cycle k + 1.
uint64_t WireCycle(const Side& s) { return s.cycle - s.release_cycle + 1; }

// Start of a frame: first frame after reset, quiet run, and the out_of_step flag it must carry
void StartRules(Direction& d, int run_before, uint64_t step) {
  Side& s = *d.sender;
  if (!d.have_last_start)
    CHECK(WireCycle(s) >= kFirstFrameCycle, "side %d started its first frame in cycle %llu after reset",
          s.index, static_cast<unsigned long long>(WireCycle(s)));
  d.held_frame = d.hold && s.cycle >= d.hold_from;
  if (d.held_frame) {
    CHECK(run_before >= kQuietRun, "side %d started a frame after %d cycles of sb_tx high, expected %d",
          s.index, run_before, kQuietRun);
    d.hold = false;
    d.held_start_step = step;
    ++d.holds;
  }
  d.expect_out_of_step = ExpectedOutOfStep(s);
  if (d.expect_out_of_step < 0) ++d.blurred;
}

void SenderCycle(Direction& d, int level, uint64_t step) {
  Side& s = *d.sender;
  int run_before = d.high_run;
  d.high_run = level ? d.high_run + 1 : 0;
  if (!d.in_frame && level == 1 && !s.in_reset && !d.inject && d.hold && s.cycle >= d.hold_from &&
      run_before >= kQuietRun && FrameDue(s)) {
    Fail("side %d held a frame past a quiet run of %d cycles", s.index, run_before);
    d.hold = false;
  }
  if (!d.in_frame) {
    if (level == 0 && !s.in_reset) {
      if (!d.inject) StartRules(d, run_before, step);
      if (d.have_last_start)
        CHECK(s.cycle - d.last_start_cycle >= static_cast<uint64_t>(kSlotClocks),
              "side %d frames only %llu clocks apart", s.index,
              static_cast<unsigned long long>(s.cycle - d.last_start_cycle));
      d.in_frame = true;
      d.frame_aborted = false;
      d.samples.clear();
      d.frame_start_cycle = s.cycle;
      d.frame_start_step = step;
      d.last_start_cycle = s.cycle;
      d.have_last_start = true;
      d.frame_id = d.next_frame_id++;
      d.stop_expect = Direction::kStopNormal;
      if (s.inflight.valid) {
        d.frame_owner = s.inflight;
      } else if (s.recent.valid && step <= s.recent.cleared_step + CycleSteps(10)) {
        d.frame_owner = s.recent;
      } else {
        d.frame_owner = Side::Inflight();
      }
    }
  }
  int frame = -1;
  int index = 0;
  if (d.in_frame) {
    d.samples.push_back(level);
    frame = d.frame_id;
    index = static_cast<int>(d.samples.size()) - 1;
    if (static_cast<int>(d.samples.size()) == 9 * kBitClocks) {
      int type = 0;
      int tag = 0;
      for (int i = 0; i < 4; ++i) type |= d.samples[(1 + i) * kBitClocks] << i;
      for (int i = 0; i < 4; ++i) tag |= d.samples[(5 + i) * kBitClocks] << i;
      FrameInfo info{type, tag, s.index, d.frame_count++};
      Fate fate = d.policy ? d.policy(info) : Fate();
      if (g_trace)
        std::printf("    %llu frame from %d type %d tag %d fate %d\n",
                    static_cast<unsigned long long>(step / kStepsPerClock), s.index, type, tag,
                    static_cast<int>(fate.kind));
      d.fates[d.frame_id] = fate;
      ++g_stats.frames;
      if (fate.kind == Fate::kDrop) ++g_stats.drops;
      if (fate.kind == Fate::kFlip) ++g_stats.flips;
      d.frame_is_data = type != kTypeAck;
      d.prev_was_ack = d.cur_was_ack;
      d.prev_start_cycle = d.cur_start_cycle;
      d.cur_was_ack = type == kTypeAck;
      d.cur_start_cycle = d.frame_start_cycle;
      if (d.inject) {
      } else if (type == kTypeAck) {
        ++g_stats.ack_frames;
      } else {
        // An owed ACK goes out at the next frame boundary, ahead of any message
        if (!s.owed.empty() && s.owed.front().step + CycleSteps(8) <= d.frame_start_step)
          Fail("side %d sent a message while ACK(%llx) was owed", s.index,
               static_cast<unsigned long long>(s.owed.front().value));
        if (const Direction::HelloHold* hold = HelloHolding(s, d.frame_start_cycle + 1))
          Fail("side %d started a message frame in cycle s + %llu of a far HELLO, held to s + %llu",
               s.index, static_cast<unsigned long long>(d.frame_start_cycle + 1 - hold->start),
               static_cast<unsigned long long>(hold->to - hold->start));
      }
      d.own_copy = false;
      if (!d.inject && type != kTypeAck && d.frame_owner.valid && s.inflight.valid &&
                 d.frame_owner.msg == s.inflight.msg) {
        // A resend starts when the timeout expires, straight after the ACK frames that hold
        // the line at that moment, or in the first cycle after the window of a far HELLO
        if (s.inflight.sends > 0) {
          ++g_stats.retransmissions;
          uint64_t expiry = s.inflight.last_end_cycle + Timeout(s.inflight);
          uint64_t start = d.frame_start_cycle;
          bool on_time = start >= expiry && start <= expiry + 8;
          bool behind_ack = d.prev_was_ack && start >= expiry &&
                            start <= d.prev_start_cycle + kSlotClocks + 3 &&
                            d.prev_start_cycle + kSlotClocks >= expiry;
          bool behind_hello = false;
          for (const auto& hold : g_dir[1 - s.index].hello_holds)
            behind_hello = behind_hello || (expiry + 1 <= hold.to && expiry + 9 >= hold.from &&
                                            start >= hold.to && start <= hold.to + 8);
          CHECK(on_time || behind_ack || behind_hello,
                "side %d resent %llu clocks after the previous frame, timeout %llu", s.index,
                static_cast<unsigned long long>(start - s.inflight.last_end_cycle),
                static_cast<unsigned long long>(Timeout(s.inflight)));
        }
        d.own_copy = true;
        ++s.inflight.sends;
        s.inflight.last_end_cycle = d.frame_start_cycle + kSlotClocks;
        CHECK(s.inflight.sends <= g_retry_max + 1, "side %d sent a message %d times with a limit of %d",
              s.index, s.inflight.sends, g_retry_max);
      }
    }
    // The timeout of the next copy follows the flag this copy carries on the wire
    if (static_cast<int>(d.samples.size()) == (kOutOfStepBit + 2) * kBitClocks && d.own_copy &&
        s.inflight.valid && s.inflight.msg == d.frame_owner.msg)
      s.inflight.late =
          TypeOf(s.inflight.msg) == kTypeHello && d.samples[(kOutOfStepBit + 1) * kBitClocks] != 0;
    if (static_cast<int>(d.samples.size()) == 14 * kBitClocks && !d.frame_is_data && !d.inject) {
      int acked = 0;
      for (int i = 0; i < 4; ++i) acked |= d.samples[(9 + i) * kBitClocks] << i;
      bool hello = d.samples[13 * kBitClocks] != 0;
      CHECK(hello || !s.gated,
            "side %d acknowledged a frame other than HELLO before its HELLO was acknowledged", s.index);
      if (hello && s.gated) ++s.hello_acks_gated;
      CheckAckStart(d, AckKey(acked, hello));
    }
    if (static_cast<int>(d.samples.size()) == kFrameClocks) {
      if (!d.frame_aborted && !d.inject) CheckFrame(d);
      d.in_frame = false;
    }
  }

  d.pipe.push_back({level, frame, index});
  if (static_cast<int>(d.pipe.size()) > kLookahead) {
    Direction::Sample out = d.pipe.front();
    d.pipe.pop_front();
    int emitted = out.level;
    if (out.frame >= 0) {
      auto it = d.fates.find(out.frame);
      if (it != d.fates.end()) {
        if (it->second.kind == Fate::kDrop) emitted = 1;
        if (it->second.kind == Fate::kFlip && out.index / kBitClocks == it->second.bit)
          emitted ^= 1;
        if (out.index == kFrameClocks - 1) d.fates.erase(it);
      }
    }
    uint64_t when = step + d.delay_steps;
    if (when <= d.last_emit) when = d.last_emit + 1;
    d.last_emit = when;
    d.line.push_back({when, emitted});
  }
}

// Frame bits written straight onto a wire, eight clocks per bit
int InjectLevel(Direction& d, uint64_t cycle) {
  if (d.inject_pos >= d.inject_bits.size()) {
    d.inject_bits.clear();
    d.inject_pos = 0;
    if (d.inject_frames.empty() || d.inject_frames.front().start > cycle) return 1;
    uint64_t msg = d.inject_frames.front().msg;
    int cut = d.inject_frames.front().cut;
    d.inject_frames.pop_front();
    std::vector<int> bits;
    bits.push_back(0);
    for (int i = 0; i < 64; ++i) bits.push_back(static_cast<int>((msg >> i) & 1));
    uint8_t crc = Crc8(msg);
    for (int i = 0; i < 8; ++i) bits.push_back((crc >> i) & 1);
    bits.push_back(kStopBit);
    for (size_t i = static_cast<size_t>(cut); i < bits.size(); ++i) bits[i] = 1;
    for (int bit : bits)
      for (int k = 0; k < kBitClocks; ++k) d.inject_bits.push_back(bit);
  }
  return d.inject_bits[d.inject_pos++];
}

// The message in flight is dropped and completed at once unless it is HELLO or PARAM. A frame of
// it on the line loses its stop bit if the cancel reaches the design no later than the edge that
// starts that bit (sample 584). Shortly after an ACK the design may still hold the acknowledged
// message, so either outcome is allowed there.
void ModelCancel(Side& s) {
  ++s.cancel_count;
  Direction& d = g_dir[s.index];
  auto cancellable = [](uint64_t msg) {
    return TypeOf(msg) != kTypeHello && TypeOf(msg) != kTypeParam;
  };
  bool effective = s.inflight.valid && cancellable(s.inflight.msg);
  bool maybe = !s.inflight.valid && s.recent.valid && cancellable(s.recent.msg) &&
               g_step <= s.recent.cleared_step + CycleSteps(16);
  if (effective) {
    s.expected_done.push_back({g_step, static_cast<uint64_t>(s.inflight.client)});
    s.inflight.valid = false;
  }
  if (d.in_frame && !d.inject) {
    int sample = static_cast<int>(d.samples.size());
    if (maybe) d.stop_expect = Direction::kStopEither;
    else if (effective && sample <= kStopSample) d.stop_expect = Direction::kStopCut;
  }
  for (int c = 0; c < kClients; ++c) {
    if ((s.withdraw_on_cancel & (1 << c)) && s.valid[c]) {
      s.withdrawn.push_back(s.msg[c]);
      s.valid[c] = false;
      s.queue[c].pop_front();
    }
  }
  s.withdraw_on_cancel = 0;
}

// SIMULATION KERNEL
void SetInputs(Side& s) {
  uint8_t valid = 0;
  for (int c = 0; c < kClients; ++c)
    if (s.valid[c]) valid |= static_cast<uint8_t>(1 << c);
  if (s.index == 0) g_top->a_cancel = s.cancel_now;
  else g_top->b_cancel = s.cancel_now;
  auto& msg_port = s.index == 0 ? g_top->a_req_msg : g_top->b_req_msg;
  for (int c = 0; c < kClients; ++c) {
    msg_port[2 * c] = static_cast<uint32_t>(s.msg[c]);
    msg_port[2 * c + 1] = static_cast<uint32_t>(s.msg[c] >> 32);
  }
  if (s.index == 0) g_top->a_req_valid = valid;
  else g_top->b_req_valid = valid;
}

void PreEdge(Side& s) {
  s.cancel_now = s.cancel_next && !s.in_reset;
  s.cancel_next = false;
  if (!s.in_reset) {
    for (int c = 0; c < kClients; ++c) {
      if (!s.valid[c] && !s.queue[c].empty() && s.cycle + 1 >= s.next_cycle[c]) {
        s.valid[c] = true;
        s.msg[c] = s.queue[c].front();
      }
    }
  }
  SetInputs(s);
  g_top->eval();
  uint8_t ready = s.index == 0 ? g_top->a_req_ready : g_top->b_req_ready;
  uint8_t valid = 0;
  for (int c = 0; c < kClients; ++c)
    if (s.valid[c]) valid |= static_cast<uint8_t>(1 << c);
  uint8_t lowest = valid & static_cast<uint8_t>(-valid);
  CHECK((ready & ~lowest) == 0, "side %d ready %x with valid %x", s.index, ready, valid);
  if (s.first_cycle && valid && !s.failed && !s.cancel_now)
    CHECK(ready != 0, "side %d not ready in the first cycle after reset", s.index);
  CHECK(!(s.cancel_now && ready), "side %d ready %x during a cancel", s.index, ready);
  s.handshake = s.in_reset ? 0 : (valid & ready);
}

void PostEdge(Side& s) {
  ++s.cycle;
  s.first_cycle = false;
  if (s.in_reset) return;
  if (s.handshake) {
    int c = __builtin_ctz(s.handshake);
    CHECK(!s.inflight.valid, "side %d accepted a second message while one is in flight", s.index);
    s.inflight = Side::Inflight();
    s.inflight.valid = true;
    s.inflight.msg = WithTag(s.msg[c], s.tag);
    s.inflight.client = c;
    s.inflight.accept_cycle = s.cycle;
    s.tag = (s.tag + 1) & 0xF;
    s.accept_order.push_back(c);
    s.queue[c].pop_front();
    s.valid[c] = false;
    s.next_cycle[c] = s.cycle + Rand(static_cast<uint64_t>(s.gap_max) + 1);
  }
  uint8_t done = s.index == 0 ? g_top->a_req_done : g_top->b_req_done;
  for (int c = 0; c < kClients; ++c) {
    if (done & (1 << c)) {
      s.actual_done.push_back({g_step, static_cast<uint64_t>(c)});
      ++s.done_count[c];
    }
  }
  if (s.cancel_now) ModelCancel(s);
  bool rx_valid = s.index == 0 ? g_top->a_rx_valid : g_top->b_rx_valid;
  uint64_t rx_msg = s.index == 0 ? g_top->a_rx_msg : g_top->b_rx_msg;
  if (rx_valid) {
    s.actual_acts.push_back({g_step, rx_msg});
    s.received.push_back(rx_msg);
  }
  if (g_trace && rx_valid)
    std::printf("    %llu side %d acts %016llx\n", static_cast<unsigned long long>(g_step / kStepsPerClock),
                s.index, static_cast<unsigned long long>(rx_msg));
  bool failed = s.index == 0 ? g_top->a_failed : g_top->b_failed;
  if (failed && !s.failed) {
    s.failed = true;
    // The limit is read at each expiry and may have been lowered below the copies already sent.
    CHECK(s.inflight.valid && s.inflight.sends >= g_retry_max + 1,
          "side %d failed after %d sends", s.index, s.inflight.sends);
    uint64_t wait = s.cycle - s.inflight.last_end_cycle;
    CHECK(wait >= Timeout(s.inflight) && wait <= Timeout(s.inflight) + 8,
          "side %d failed %llu clocks after its last frame, timeout %llu", s.index,
          static_cast<unsigned long long>(wait), static_cast<unsigned long long>(Timeout(s.inflight)));
    s.inflight.valid = false;
  }
  CHECK(!(s.failed && !failed), "side %d failed dropped", s.index);
}

// Events at the two ends must pair up within a few clocks.
void MatchEvents(Side& s, bool final_check) {
  uint64_t window = CycleSteps(40);
  while (!s.expected_acts.empty() && !s.actual_acts.empty()) {
    Event e = s.expected_acts.front();
    Event a = s.actual_acts.front();
    CHECK(e.value == a.value, "side %d acted on %016llx, expected %016llx", s.index,
          static_cast<unsigned long long>(a.value), static_cast<unsigned long long>(e.value));
    s.acted.push_back(a.value);
    ++g_stats.acts;
    if (TypeOf(a.value) == kTypeHello) ++g_stats.hellos;
    s.expected_acts.pop_front();
    s.actual_acts.pop_front();
  }
  while (!s.expected_done.empty() && !s.actual_done.empty()) {
    CHECK(s.expected_done.front().value == s.actual_done.front().value,
          "side %d done for client %llu, expected %llu", s.index,
          static_cast<unsigned long long>(s.actual_done.front().value),
          static_cast<unsigned long long>(s.expected_done.front().value));
    ++g_stats.dones;
    s.expected_done.pop_front();
    s.actual_done.pop_front();
  }
  auto stale = [&](const std::deque<Event>& q) {
    return !q.empty() && (final_check || q.front().step + window < g_step);
  };
  if (stale(s.expected_acts)) {
    Fail("side %d never acted on %016llx", s.index,
         static_cast<unsigned long long>(s.expected_acts.front().value));
    s.expected_acts.pop_front();
  }
  if (stale(s.actual_acts)) {
    Fail("side %d acted on %016llx unexpectedly", s.index,
         static_cast<unsigned long long>(s.actual_acts.front().value));
    s.actual_acts.pop_front();
  }
  if (stale(s.expected_done)) {
    Fail("side %d gave no done after its ACK arrived", s.index);
    s.expected_done.pop_front();
  }
  if (stale(s.actual_done)) {
    Fail("side %d gave a done without an ACK", s.index);
    s.actual_done.pop_front();
  }
  // An owed ACK must start within one slot, or within the same time after the end of a quiet run.
  // While the run is still due, the sender's own check stands in for this one.
  const Direction& out = g_dir[s.index];
  uint64_t ack_seen = CycleSteps(13 * kBitClocks + 24);
  uint64_t owed_deadline = s.owed.empty() ? 0 : s.owed.front().step + CycleSteps(kSlotClocks) + ack_seen;
  if (out.held_frame) owed_deadline = std::max(owed_deadline, out.held_start_step + ack_seen);
  bool quiet_due = out.hold && s.cycle >= out.hold_from;
  if (!s.owed.empty() && !s.in_reset && !out.inject && !quiet_due && owed_deadline < g_step) {
    Fail("side %d has owed ACK(%llx) for too long", s.index,
         static_cast<unsigned long long>(s.owed.front().value));
    s.owed.clear();
  }
  // A message whose last copy timed out must be resent or fail
  if (s.inflight.valid && s.inflight.sends > 0 && !s.failed) {
    uint64_t limit = s.inflight.sends >= g_retry_max + 1
                         ? Timeout(s.inflight) + 16
                         : Timeout(s.inflight) + 3 * kSlotClocks + 9 * kBitClocks;
    if (s.cycle > s.inflight.last_end_cycle + limit) {
      Fail("side %d neither resent nor failed %llu clocks after its frame", s.index,
           static_cast<unsigned long long>(s.cycle - s.inflight.last_end_cycle));
      s.inflight.valid = false;
    }
  }
}

void AssertReset(Side& s) {
  s.in_reset = true;
  if (s.index == 0) g_top->rst_a_n = 0;
  else g_top->rst_b_n = 0;
  for (int c = 0; c < kClients; ++c) s.valid[c] = false;
  s.inflight = Side::Inflight();
  s.recent = Side::Inflight();
  s.cancel_next = false;
  s.withdraw_on_cancel = 0;
  s.failed = false;
  s.tag = 0;
  s.gated = true;
  s.tag_valid = false;
  s.owed.clear();
  s.expected_acts.clear();
  s.actual_acts.clear();
  s.expected_done.clear();
  s.actual_done.clear();
  Direction& out = g_dir[s.index];
  out.frame_aborted = true;
  out.in_frame = false;
  out.have_last_start = false;
  out.hold = false;
  out.held_frame = false;
  ReceiverReset(g_dir[1 - s.index]);
}

void Step() {
  ++g_step;
  bool rise[2];
  bool fall[2];
  for (int i = 0; i < 2; ++i) {
    rise[i] = static_cast<int>(g_step % kStepsPerClock) == g_side[i].phase;
    fall[i] = static_cast<int>(g_step % kStepsPerClock) == (g_side[i].phase + kStepsPerClock / 2) % kStepsPerClock;
  }
  for (int i = 0; i < 2; ++i)
    if (rise[i]) PreEdge(g_side[i]);
  if (rise[0]) g_top->clk_a = 1;
  if (fall[0]) g_top->clk_a = 0;
  if (rise[1]) g_top->clk_b = 1;
  if (fall[1]) g_top->clk_b = 0;
  g_top->b_sb_rx = LineAt(g_dir[0], g_step);
  g_top->a_sb_rx = LineAt(g_dir[1], g_step);
  for (int i = 0; i < 2; ++i)
    if (rise[i]) ReceiverEdge(g_dir[1 - i]);
  g_top->eval();
  for (int i = 0; i < 2; ++i) {
    if (!rise[i]) continue;
    PostEdge(g_side[i]);
    int level = i == 0 ? g_top->a_sb_tx : g_top->b_sb_tx;
    if (g_dir[i].inject) level = InjectLevel(g_dir[i], g_side[i].cycle);
    SenderCycle(g_dir[i], level, g_step);
    MatchEvents(g_side[i], false);
  }
}

// Reset is released just after a falling edge, so the next rising edge is the first cycle.
void ReleaseReset(Side& s) {
  while (static_cast<int>(g_step % kStepsPerClock) != (s.phase + kStepsPerClock / 2) % kStepsPerClock) Step();
  Step();
  s.in_reset = false;
  s.first_cycle = true;
  s.release_step = g_step;
  s.release_cycle = s.cycle;
  if (s.index == 0) g_top->rst_a_n = 1;
  else g_top->rst_b_n = 1;
  g_top->eval();
  ReceiverRelease(g_dir[1 - s.index], g_step);

  // The first frame waits for a quiet run, of which cycle 1 is the first
  Direction& out = g_dir[s.index];
  out.hold = true;
  out.hold_from = 0;
  out.high_run = 1;
}

void RunCycles(uint64_t cycles) {
  uint64_t end = g_step + CycleSteps(static_cast<int>(cycles));
  while (g_step < end) Step();
}

bool Quiet() {
  for (auto& s : g_side) {
    for (int c = 0; c < kClients; ++c)
      if (s.valid[c] || !s.queue[c].empty()) return false;
    if (s.inflight.valid && !s.failed) return false;
    if (!s.expected_acts.empty() || !s.expected_done.empty() || !s.owed.empty()) return false;
  }
  return ChannelIdle(g_dir[0]) && ChannelIdle(g_dir[1]);
}

bool RunUntilQuiet(uint64_t max_cycles) {
  uint64_t end = g_step + CycleSteps(static_cast<int>(max_cycles));
  while (g_step < end) {
    RunCycles(64);
    if (Quiet()) {
      RunCycles(kSlotClocks * 2);
      if (Quiet()) return true;
    }
  }
  Fail("traffic did not drain in %llu clocks", static_cast<unsigned long long>(max_cycles));
  return false;
}

uint64_t g_next_id = 1;

uint64_t MakeMessage(int type) {
  uint64_t msg = g_rng() & ~(0xFFFFFFULL << 24);
  msg |= (g_next_id++ & 0xFFFFFF) << 24;
  msg = (msg & ~0xFULL) | static_cast<uint64_t>(type);
  msg = (msg & ~0xF0ULL) | (Rand(16) << 4);  // a client's tag is ignored
  return msg;
}

uint64_t HelloAck(int tag) { return kTypeAck | (AckKey(tag, true) << 8); }

uint64_t RandomData() { return MakeMessage(kTypeParam + static_cast<int>(Rand(8))); }

void Queue(Side& s, int client, uint64_t msg) { s.queue[client].push_back(msg); }

// HELLO goes first on client 0, as the link manager sends it after reset
uint64_t QueueHello(Side& s) {
  uint64_t hello = MakeMessage(kTypeHello);
  s.queue[0].push_front(hello);
  s.next_cycle[0] = 0;
  return hello;
}

bool Acted(const Side& s, uint64_t msg) {
  for (uint64_t m : s.acted)
    if (IdOf(m) == IdOf(msg)) return true;
  return false;
}

bool Received(const Side& s, uint64_t msg) {
  for (uint64_t m : s.received)
    if (IdOf(m) == IdOf(msg)) return true;
  return false;
}

// Each message handed over and acknowledged was acted on exactly once by the far end. HELLO acts
// again on every copy that arrives.
void CheckExactlyOnce() {
  for (int i = 0; i < 2; ++i) {
    std::map<uint64_t, int> count;
    for (uint64_t m : g_side[1 - i].acted)
      if (TypeOf(m) != kTypeHello) ++count[IdOf(m)];
    for (auto& kv : count) {
      CHECK(kv.second == 1, "message id %llu acted on %d times by side %d",
            static_cast<unsigned long long>(kv.first), kv.second, 1 - i);
    }
  }
}

void StartTest(const std::string& name, uint64_t seed, int timeout, int retry_max) {
  g_test = name;
  g_test_failures = 0;
  g_stats = Stats();
  g_rng.seed(seed);
  g_timeout = timeout;
  g_retry_max = retry_max;
  Verilated::randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  if (g_top) agd_coverage_save(g_top->contextp());
  delete g_top;
  g_top = new Vagd_sideband_tb;
  g_top->sb_timeout = static_cast<uint16_t>(timeout);
  g_top->sb_retry_max = static_cast<uint8_t>(retry_max);
  g_top->clk_a = 0;
  g_top->clk_b = 0;
  g_top->rst_a_n = 0;
  g_top->rst_b_n = 0;
  g_top->a_sb_rx = 1;
  g_top->b_sb_rx = 1;
  g_top->a_cancel = 0;
  g_top->b_cancel = 0;
  g_top->eval();
  for (int i = 0; i < 2; ++i) {
    g_side[i] = Side();
    g_side[i].index = i;
    g_dir[i] = Direction();
    g_dir[i].sender = &g_side[i];
    g_dir[i].receiver = &g_side[1 - i];
  }
  g_side[0].phase = 0;
  g_side[1].phase = static_cast<int>(Rand(kStepsPerClock));
  g_dir[0].delay_steps = Rand(CycleSteps(120));
  g_dir[1].delay_steps = Rand(CycleSteps(120));
  for (int i = 0; i < 2; ++i) AssertReset(g_side[i]);
  RunCycles(4);
}

void EndTest(bool exactly_once) {
  for (int i = 0; i < 2; ++i) MatchEvents(g_side[i], true);
  if (exactly_once) CheckExactlyOnce();
  std::printf("%-20s %s  frames %llu (ack %llu) resent %llu flipped %llu dropped %llu dup %llu acts %llu done %llu"
              " held %d blurred %d\n",
              g_test.c_str(), g_test_failures ? "FAIL" : "pass",
              static_cast<unsigned long long>(g_stats.frames),
              static_cast<unsigned long long>(g_stats.ack_frames),
              static_cast<unsigned long long>(g_stats.retransmissions),
              static_cast<unsigned long long>(g_stats.flips),
              static_cast<unsigned long long>(g_stats.drops),
              static_cast<unsigned long long>(g_stats.duplicates),
              static_cast<unsigned long long>(g_stats.acts),
              static_cast<unsigned long long>(g_stats.dones), g_dir[0].holds + g_dir[1].holds,
              g_dir[0].blurred + g_dir[1].blurred);
}

void ReleaseBoth() {
  for (auto& s : g_side) QueueHello(s);
  ReleaseReset(g_side[0]);
  ReleaseReset(g_side[1]);
}

// A HELLO lost on the wire is sent again and acts again, so only its minimum is known.
void CheckActs(uint64_t data) {
  CHECK(g_stats.acts - g_stats.hellos == data && g_stats.hellos >= 2,
        "acts %llu with %llu HELLOs, expected %llu and at least 2 HELLOs",
        static_cast<unsigned long long>(g_stats.acts), static_cast<unsigned long long>(g_stats.hellos),
        static_cast<unsigned long long>(data));
}

void RandomTraffic(int per_side, int gap_max) {
  for (auto& s : g_side) {
    s.gap_max = gap_max;
    for (int n = 0; n < per_side; ++n) Queue(s, static_cast<int>(Rand(kClients)), RandomData());
  }
}

// TESTS
void TestBasic(uint64_t seed) {
  StartTest("basic", seed, 1600, 8);
  ReleaseBoth();
  RandomTraffic(40, 200);
  RunUntilQuiet(200000);
  CheckActs(80);
  EndTest(true);
}

void TestSameCycle(uint64_t seed) {
  StartTest("same_cycle", seed, 1600, 8);
  g_side[1].phase = 0;
  g_dir[0].delay_steps = g_dir[1].delay_steps = CycleSteps(50);
  ReleaseBoth();
  for (int n = 0; n < 30; ++n) {
    for (auto& s : g_side) {
      s.gap_max = 0;
      Queue(s, 0, RandomData());
    }
  }
  RunUntilQuiet(200000);
  CheckActs(60);
  EndTest(true);
}

// Dense traffic both ways with a timeout below one round trip, so every message is resent and
// owed ACKs keep meeting due messages at frame boundaries
void TestAckFirst(uint64_t seed) {
  StartTest("ack_first", seed, 700, 15);
  ReleaseBoth();
  RandomTraffic(60, 0);
  RunUntilQuiet(400000);
  CheckActs(120);
  EndTest(true);
}

// A resend falls due while an ACK frame is on the line and a resent far frame owes another ACK:
// both ACKs go out before the resend
void TestAckBeforeResend(uint64_t seed) {
  StartTest("ack_before_resend", seed, 1600, 8);
  g_side[1].phase = 0;
  g_dir[0].delay_steps = 0;
  g_dir[1].delay_steps = 0;
  g_dir[1].inject = true;
  QueueHello(g_side[0]);
  ReleaseReset(g_side[0]);
  ReleaseReset(g_side[1]);

  // bring A up with an ACK of its HELLO written onto B's wire
  uint64_t guard = g_step + CycleSteps(5000);
  while (!g_dir[0].in_frame && g_step < guard) Step();
  g_dir[1].inject_frames.push_back({g_dir[0].frame_start_cycle + kSlotClocks, HelloAck(0)});
  guard = g_step + CycleSteps(5000);
  while (g_side[0].gated && g_step < guard) Step();
  CHECK(!g_side[0].gated, "A's HELLO was not acknowledged");
  RunCycles(kSlotClocks);

  Queue(g_side[0], 0, RandomData());
  guard = g_step + CycleSteps(5000);
  while (!g_dir[0].in_frame && g_step < guard) Step();
  uint64_t first = g_dir[0].frame_start_cycle;
  uint64_t expiry = first + kSlotClocks + 1600;
  uint64_t arrival = expiry - 300;
  uint64_t far_msg = WithTag(RandomData(), 5);
  uint64_t far_start = arrival - kFrameClocks - kLookahead;
  g_dir[1].inject_frames.push_back({far_start, far_msg});
  g_dir[1].inject_frames.push_back({far_start + kSlotClocks, far_msg});
  std::vector<std::pair<uint64_t, bool>> frames;
  uint64_t seen = first;
  uint64_t end = g_step + CycleSteps(static_cast<int>(expiry - g_side[0].cycle) + 2000);
  while (g_step < end) {
    Step();
    if (g_dir[0].cur_start_cycle != seen && g_dir[0].samples.size() == 9 * kBitClocks) {
      seen = g_dir[0].cur_start_cycle;
      frames.push_back({seen, g_dir[0].cur_was_ack});
    }
  }
  CHECK(frames.size() >= 3 && frames[0].second && frames[1].second && !frames[2].second,
        "A did not send ACK, ACK, resend after its timeout");
  if (frames.size() >= 3)
    CHECK(frames[2].first >= frames[1].first + kSlotClocks && frames[0].first < expiry &&
              frames[1].first > expiry - kSlotClocks,
          "frames at %llu, %llu, %llu around expiry %llu",
          static_cast<unsigned long long>(frames[0].first), static_cast<unsigned long long>(frames[1].first),
          static_cast<unsigned long long>(frames[2].first), static_cast<unsigned long long>(expiry));
  g_side[0].inflight.valid = false;
  g_side[1].expected_acts.clear();
  g_side[1].actual_acts.clear();
  EndTest(false);
}

void TestCrcErrors(uint64_t seed) {
  StartTest("crc_errors", seed, 1600, 8);
  for (auto& d : g_dir) {
    d.policy = [](const FrameInfo&) {
      Fate f;
      if (Rand(100) < 15) {
        f.kind = Fate::kFlip;
        f.bit = 1 + static_cast<int>(Rand(kFrameBits - 2));
      }
      return f;
    };
  }
  ReleaseBoth();
  RandomTraffic(40, 100);
  RunUntilQuiet(1000000);
  CHECK(g_stats.flips > 10 && g_stats.retransmissions > 5, "too few errors injected");
  CheckActs(80);
  EndTest(true);
}

void TestLostFrames(uint64_t seed) {
  StartTest("lost_frames", seed, 1600, 8);
  for (auto& d : g_dir) {
    d.policy = [](const FrameInfo&) {
      Fate f;
      if (Rand(100) < 15) f.kind = Fate::kDrop;
      return f;
    };
  }
  ReleaseBoth();
  RandomTraffic(40, 100);
  RunUntilQuiet(1000000);
  CHECK(g_stats.drops > 10, "too few frames dropped");
  CheckActs(80);
  EndTest(true);
}

void TestDuplicates(uint64_t seed) {
  StartTest("duplicates", seed, 1600, 8);
  // Every other ACK from B is lost, so A resends and B sees the same tag again
  g_dir[1].policy = [](const FrameInfo& info) {
    Fate f;
    if (info.type == kTypeAck && info.index % 2 == 0) f.kind = Fate::kDrop;
    return f;
  };
  ReleaseBoth();
  g_side[0].gap_max = 50;
  for (int n = 0; n < 40; ++n) Queue(g_side[0], static_cast<int>(Rand(kClients)), RandomData());
  RunUntilQuiet(1000000);
  CHECK(g_stats.duplicates > 5, "only %llu duplicates", static_cast<unsigned long long>(g_stats.duplicates));
  CheckActs(40);
  EndTest(true);
}

// Brings the link up, passes three messages from A, then loses every later frame of A. Returns the
// frames seen so far.
int DropFromA() {
  ReleaseBoth();
  for (int n = 0; n < 3; ++n) Queue(g_side[0], 1, RandomData());
  RunUntilQuiet(100000);
  g_dir[0].policy = [](const FrameInfo&) {
    Fate f;
    f.kind = Fate::kDrop;
    return f;
  };
  return static_cast<int>(g_stats.frames);
}

void TestRetryLimit(uint64_t seed, int retry_max) {
  StartTest(retry_max ? "retry_limit" : "retry_limit_zero", seed, 1300, retry_max);
  int sends_before = DropFromA();
  Queue(g_side[0], 2, RandomData());
  Queue(g_side[0], 0, RandomData());
  RunCycles(static_cast<uint64_t>(retry_max + 2) * (1300 + kSlotClocks) + 2000);
  CHECK(g_side[0].failed, "side 0 did not fail");
  int data_frames = static_cast<int>(g_stats.frames) - sends_before;
  CHECK(data_frames == retry_max + 1, "%d frames before failing, expected %d", data_frames,
        retry_max + 1);
  CHECK(g_side[0].valid[2] && g_side[0].handshake == 0, "failed side accepted a message");
  CHECK(!g_side[1].failed, "far side failed");
  EndTest(false);
}

// The limit is lowered below the copies already sent while every frame of A is lost. A fails at
// the next expiry instead of sending on.
void TestRetryLimitLowered(uint64_t seed) {
  StartTest("retry_limit_lowered", seed, 1300, 8);
  int sends_before = DropFromA();
  Queue(g_side[0], 1, RandomData());

  int lower_at = 3 + static_cast<int>(Rand(4));
  int lowered = static_cast<int>(Rand(static_cast<uint64_t>(lower_at - 1)));
  uint64_t waited = 0;
  while (g_side[0].inflight.sends < lower_at && waited < 20000) {
    RunCycles(1);
    ++waited;
  }
  CHECK(g_side[0].inflight.sends == lower_at, "copy %d of the message never started", lower_at);
  g_retry_max = lowered;
  g_top->sb_retry_max = static_cast<uint8_t>(lowered);
  std::printf("limit lowered from 8 to %d at copy %d\n", lowered, lower_at);

  RunCycles(static_cast<uint64_t>(1300 + 4 * kSlotClocks));
  CHECK(g_side[0].failed, "side 0 did not fail at the expiry after the limit was lowered");
  int data_frames = static_cast<int>(g_stats.frames) - sends_before;
  CHECK(data_frames == lower_at, "%d frames before failing, expected %d", data_frames, lower_at);
  RunCycles(static_cast<uint64_t>(17 * (1300 + kSlotClocks)));
  data_frames = static_cast<int>(g_stats.frames) - sends_before;
  CHECK(data_frames == lower_at, "%d frames in all, expected %d", data_frames, lower_at);
  CHECK(!g_side[1].failed, "far side failed");
  EndTest(false);
}

// Reset A after B has last accepted tag v, for every v: HELLO acts and the next message is taken.
void TestHelloAfterReset(uint64_t seed) {
  StartTest("hello_after_reset", seed, 1600, 8);
  ReleaseBoth();
  RunUntilQuiet(100000);
  g_side[1].gap_max = 300;
  for (int v = 0; v < 16; ++v) {
    int count = ((v - g_side[0].tag) & 0xF) + 1;
    for (int n = 0; n < count; ++n) Queue(g_side[0], 2, RandomData());
    // B keeps sending to A, so the reset often cuts a frame in either direction
    for (int n = 0; n < 3; ++n) Queue(g_side[1], static_cast<int>(Rand(kClients)), RandomData());
    uint64_t guard = g_step + CycleSteps(400000);
    while ((!g_side[0].queue[2].empty() || g_side[0].valid[2] || g_side[0].inflight.valid) &&
           g_step < guard)
      Step();
    CHECK(g_side[1].last_tag == v && g_side[1].tag_valid, "B's last tag %d, expected %d",
          g_side[1].last_tag, v);
    RunCycles(Rand(900));
    AssertReset(g_side[0]);
    RunCycles(1 + Rand(20));
    uint64_t hello = MakeMessage(kTypeHello);
    uint64_t next = RandomData();
    Queue(g_side[0], 0, hello);
    Queue(g_side[0], 1, next);
    g_side[0].next_cycle[0] = 0;
    size_t acted_before = g_side[1].acted.size();
    ReleaseReset(g_side[0]);
    RunUntilQuiet(200000);
    bool hello_seen = false;
    bool next_seen = false;
    for (size_t k = acted_before; k < g_side[1].acted.size(); ++k) {
      if (IdOf(g_side[1].acted[k]) == IdOf(hello)) hello_seen = true;
      if (IdOf(g_side[1].acted[k]) == IdOf(next)) next_seen = true;
    }
    CHECK(hello_seen, "HELLO not acted on after B's last tag %d", v);
    CHECK(next_seen, "message after HELLO dropped after B's last tag %d", v);
  }
  EndTest(false);
}

void TestFirstCycle(uint64_t seed) {
  StartTest("first_cycle", seed, 1600, 8);
  // Both ends come out of reset with a request waiting on every client
  for (auto& s : g_side)
    for (int c = 0; c < kClients; ++c) Queue(s, c, RandomData());
  ReleaseBoth();
  RunUntilQuiet(100000);
  CheckActs(6);
  // Reset B alone in mid-traffic and request in its first cycle again
  RandomTraffic(10, 100);
  RunCycles(3000 + Rand(2000));
  AssertReset(g_side[1]);
  for (int c = 0; c < kClients; ++c) g_side[1].queue[c].clear();
  RunCycles(3);
  Queue(g_side[1], 1, RandomData());
  g_side[1].next_cycle[1] = 0;
  QueueHello(g_side[1]);
  ReleaseReset(g_side[1]);
  RunUntilQuiet(400000);
  CHECK(!g_side[1].accept_order.empty(), "B accepted nothing");
  EndTest(false);
}

void TestPriority(uint64_t seed) {
  StartTest("priority", seed, 1600, 8);
  for (int c = kClients - 1; c >= 0; --c)
    for (int n = 0; n < 4; ++n) Queue(g_side[0], c, RandomData());
  g_side[0].gap_max = 0;
  ReleaseBoth();
  RunUntilQuiet(200000);
  std::vector<int> expected = {0};  // HELLO
  for (int c = 0; c < kClients; ++c)
    for (int n = 0; n < 4; ++n) expected.push_back(c);
  CHECK(g_side[0].accept_order == expected, "clients not served lowest index first");
  EndTest(true);
}

void TestPhaseShift(uint64_t seed) {
  StartTest("phase_shift", seed, 1600, 8);
  ReleaseBoth();
  RandomTraffic(40, 400);
  for (int round = 0; round < 400 && !Quiet(); ++round) {
    RunCycles(500);
    for (auto& d : g_dir) SetDelay(d, Rand(CycleSteps(150)));
  }
  RunUntilQuiet(400000);
  CheckActs(80);
  EndTest(true);
}

void TestRandomMix(uint64_t seed) {
  StartTest("random_mix", seed, 1600, 8);
  for (auto& d : g_dir) {
    d.policy = [](const FrameInfo&) {
      Fate f;
      uint64_t r = Rand(100);
      if (r < 6) {
        f.kind = Fate::kFlip;
        f.bit = static_cast<int>(Rand(kFrameBits));
      } else if (r < 12) {
        f.kind = Fate::kDrop;
      }
      return f;
    };
  }
  ReleaseBoth();
  for (int round = 0; round < 12; ++round) {
    RandomTraffic(8, 300);
    RunCycles(10000 + Rand(20000));
    int victim = static_cast<int>(Rand(2));
    if (Rand(3) == 0) {
      AssertReset(g_side[victim]);
      for (int c = 0; c < kClients; ++c) g_side[victim].queue[c].clear();
      RunCycles(1 + Rand(50));
      Queue(g_side[victim], 0, MakeMessage(kTypeHello));
      g_side[victim].next_cycle[0] = 0;
      ReleaseReset(g_side[victim]);
    }
    for (auto& d : g_dir) SetDelay(d, Rand(CycleSteps(150)));
  }
  RunUntilQuiet(2000000);
  EndTest(false);
}

// Runs until the frame on a sender's wire has `samples` samples, the first being its start
bool WaitFrameSample(int side, size_t samples, uint64_t max_cycles) {
  Direction& d = g_dir[side];
  uint64_t guard = g_step + CycleSteps(static_cast<int>(max_cycles));
  while (g_step < guard) {
    if (d.in_frame && d.samples.size() == samples) return true;
    Step();
  }
  return false;
}

bool WaitFrameStart(int side, uint64_t max_cycles) {
  uint64_t guard = g_step + CycleSteps(static_cast<int>(max_cycles));
  while (g_step < guard) {
    Step();
    if (g_dir[side].in_frame && g_dir[side].samples.size() == 1) return true;
  }
  return false;
}

// out_of_step of the frame on a sender's wire, once that bit has been sampled
int OutOfStepOnWire(int side) {
  if (!WaitFrameSample(side, (kOutOfStepBit + 1) * kBitClocks + 1, kFrameClocks)) return -1;
  return g_dir[side].samples[(kOutOfStepBit + 1) * kBitClocks];
}

// Reset A for a few clocks
void ResetA() {
  RunCycles(Rand(8));
  AssertReset(g_side[0]);
  for (int c = 0; c < kClients; ++c) g_side[0].queue[c].clear();
  RunCycles(2 + Rand(6));
}

// Drops the first frames of one type that a sender puts on its wire after the call
Policy DropFirst(int type, int count = 1) {
  auto left = std::make_shared<int>(count);
  return [left, type](const FrameInfo& info) {
    Fate f;
    if (*left > 0 && info.type == type) {
      --*left;
      f.kind = Fate::kDrop;
    }
    return f;
  };
}

// A CFG propose that B sends after A's reset, before A's HELLO has reached it, is dropped without
// an ACK until A's HELLO is acknowledged. B starts it once A's receiver is in step, so that it is
// not lost with the frames that arrive earlier.
void TestPreResetFrame(uint64_t seed) {
  StartTest("pre_reset_frame", seed, 1600, 8);
  for (auto& d : g_dir) d.delay_steps = CycleSteps(100 + static_cast<int>(Rand(50)));
  ReleaseBoth();
  RunUntilQuiet(100000);
  for (int round = 0; round < 4; ++round) {
    ResetA();
    uint64_t hello = QueueHello(g_side[0]);
    size_t dropped_before = g_side[0].gated_dropped.size();
    ReleaseReset(g_side[0]);

    uint64_t propose = MakeMessage(kTypeCfgPropose);
    uint64_t guard = g_step + CycleSteps(2000);
    while (!g_dir[1].rx_in_step && g_step < guard) Step();
    Queue(g_side[1], 1, propose);
    CHECK(WaitFrameStart(1, 5000), "B sent no frame");
    CHECK(g_dir[1].frame_owner.valid && IdOf(g_dir[1].frame_owner.msg) == IdOf(propose),
          "B's frame is not its CFG propose");

    guard = g_step + CycleSteps(20000);
    while (g_side[0].gated && g_step < guard) Step();
    CHECK(!g_side[0].gated, "A's HELLO was not acknowledged in round %d", round);
    bool dropped = false;
    for (size_t k = dropped_before; k < g_side[0].gated_dropped.size(); ++k)
      if (IdOf(g_side[0].gated_dropped[k]) == IdOf(propose)) dropped = true;
    CHECK(dropped, "B's CFG propose did not reach A before A's HELLO was acknowledged, round %d",
          round);
    CHECK(!Received(g_side[0], propose),
          "A acted on the CFG propose before its HELLO was acknowledged, round %d", round);

    // B still holds its propose and sends it again once its timer runs out. That copy arrives
    // after A's HELLO and is taken, since nothing at the sideband tells it from a new message.
    RunUntilQuiet(100000);
    CHECK(Acted(g_side[1], hello), "B did not act on A's HELLO, round %d", round);
  }
  CHECK(g_stats.gated_drops >= 4, "only %llu frames dropped at the gate",
        static_cast<unsigned long long>(g_stats.gated_drops));
  EndTest(false);
}

// A's message with tag 0 is acknowledged, and A resets once its frame has left and before that
// ACK arrives. The ACK reaches A after its new HELLO (also tag 0) has left, and must not complete
// it. The first HELLO frame is lost, so only the resend can reach B, and A completes on B's ACK of
// it. The wires are long, so that the ACK arrives once A's receiver is in step again, and the
// timeout covers the round trip.
void TestStaleAck(uint64_t seed) {
  StartTest("stale_ack", seed, 2200, 8);
  for (auto& d : g_dir) d.delay_steps = CycleSteps(300 + static_cast<int>(Rand(30)));
  ReleaseBoth();
  RunUntilQuiet(100000);
  for (int round = 0; round < 4; ++round) {
    g_side[0].gap_max = 50;
    for (int n = (16 - g_side[0].tag) & 0xF; n > 0; --n) Queue(g_side[0], 1, RandomData());
    RunUntilQuiet(400000);
    CHECK(g_side[0].tag == 0, "A's next tag is %d", g_side[0].tag);

    // tag 0, then B's ACK of it
    uint64_t message = RandomData();
    Queue(g_side[0], 2, message);
    uint64_t guard = g_step + CycleSteps(5000);
    while (!g_dir[0].in_frame && g_step < guard) Step();
    while (g_dir[0].in_frame && g_step < guard) Step();
    CHECK(!g_dir[0].in_frame, "A's frame did not end");

    ResetA();
    uint64_t hello = QueueHello(g_side[0]);
    g_dir[0].policy = DropFirst(kTypeHello);
    uint64_t stale_before = g_stats.stale_acks;
    ReleaseReset(g_side[0]);
    RunUntilQuiet(100000);

    CHECK(Acted(g_side[1], message), "B did not act on A's tag 0 message, round %d", round);
    CHECK(g_stats.stale_acks == stale_before + 1,
          "%llu ACKs with tag 0 reached A's waiting HELLO, expected 1, round %d",
          static_cast<unsigned long long>(g_stats.stale_acks - stale_before), round);
    CHECK(!g_side[0].gated && g_side[0].hello_sends == 2,
          "A's HELLO completed after %d copies, expected 2, round %d", g_side[0].hello_sends, round);
    CHECK(Acted(g_side[1], hello), "B did not act on A's HELLO, round %d", round);
    g_dir[0].policy = nullptr;
  }
  EndTest(false);
}

// Both ends reset in the same cycle. Each waits for the ACK of its HELLO and acknowledges the far
// HELLO meanwhile. Some rounds lose the first HELLO of A or the first ACK of B.
void TestBothReset(uint64_t seed) {
  StartTest("both_reset", seed, 1600, 8);
  ReleaseBoth();
  RunUntilQuiet(100000);
  for (int round = 0; round < 6; ++round) {
    RandomTraffic(6, 200);
    RunCycles(2000 + Rand(6000));
    for (auto& s : g_side) {
      AssertReset(s);
      for (int c = 0; c < kClients; ++c) s.queue[c].clear();
    }
    RunCycles(1 + Rand(20));

    int variant = round % 3;
    if (variant == 1) g_dir[0].policy = DropFirst(kTypeHello);
    if (variant == 2) g_dir[1].policy = DropFirst(kTypeAck);
    uint64_t hello[2];
    std::vector<uint64_t> data[2];
    int gated_acks[2];
    for (int i = 0; i < 2; ++i) {
      for (int n = 0; n < 3; ++n) {
        data[i].push_back(RandomData());
        Queue(g_side[i], static_cast<int>(Rand(kClients)), data[i].back());
      }
      hello[i] = QueueHello(g_side[i]);
      gated_acks[i] = g_side[i].hello_acks_gated;
    }
    ReleaseReset(g_side[0]);
    ReleaseReset(g_side[1]);
    RunUntilQuiet(400000);

    for (int i = 0; i < 2; ++i) {
      CHECK(!g_side[i].gated, "side %d HELLO not acknowledged, round %d", i, round);
      CHECK(Acted(g_side[1 - i], hello[i]), "side %d did not act on the HELLO of side %d, round %d",
            1 - i, i, round);
      for (uint64_t m : data[i])
        CHECK(Acted(g_side[1 - i], m), "side %d message %016llx lost after the reset, round %d", i,
              static_cast<unsigned long long>(m), round);
    }
    // With A's HELLO lost, B is acknowledged first and takes A's resend with its gate open
    for (int i = 0; i < 2; ++i)
      if (variant != 1 || i == 0)
        CHECK(g_side[i].hello_acks_gated > gated_acks[i],
              "side %d did not acknowledge the far HELLO while waiting for its own, round %d", i,
              round);
    for (auto& d : g_dir) d.policy = nullptr;
  }
  EndTest(true);
}


// RESETS AROUND A FRAME
// A brought up against the bench, which writes B's wire and sends the ACK of A's HELLO one slot
// after it. Both clocks run in phase and the wires add only the channel lookahead.
void BringUpAAlone() {
  g_side[1].phase = 0;
  g_dir[0].delay_steps = 0;
  g_dir[1].delay_steps = 0;
  g_dir[1].inject = true;
  QueueHello(g_side[0]);
  ReleaseReset(g_side[0]);
  ReleaseReset(g_side[1]);
  uint64_t guard = g_step + CycleSteps(5000);
  while (!g_dir[0].in_frame && g_step < guard) Step();
  g_dir[1].inject_frames.push_back({g_dir[0].frame_start_cycle + kSlotClocks, HelloAck(0)});
  guard = g_step + CycleSteps(5000);
  while (g_side[0].gated && g_step < guard) Step();
  CHECK(!g_side[0].gated, "A's HELLO was not acknowledged");
  RunCycles(kSlotClocks);
}

// Clocks from the start cycle of a frame written onto B's wire to the first edge at which A
// samples it low. A frame of message 0 is low throughout (type 0, CRC-8 0, stop bit 0) and is
// never acted on.
constexpr uint64_t kZeroFrame = 0;

uint64_t InjectLag() {
  uint64_t low_edge = 0;
  g_dir[1].on_edge = [&](int level) {
    if (level == 0 && !low_edge) low_edge = g_side[0].cycle + 1;
  };
  uint64_t start = g_side[1].cycle + 5;
  g_dir[1].inject_frames.push_back({start, kZeroFrame});
  RunCycles(2 * kSlotClocks);
  g_dir[1].on_edge = nullptr;
  CHECK(low_edge > start, "no frame seen at A");
  return low_edge > start ? low_edge - start : 0;
}

// The bench plays a sender that is reset at each bit of its frame, so the wire stays high from
// that bit on, and its next frame follows a slot later. A must act on no cut frame and on every
// good frame between them. Cut at message bit 43, the write of 0x853B657D to WRR ends in ones whose
// CRC-8 is 0xFF, and so does the MAP with an all-ones payload cut anywhere after its tag.
void TestCutFrame(uint64_t seed) {
  StartTest("cut_frame", seed, 1600, 8);
  BringUpAAlone();
  const uint64_t write = kTypeRegWrite | (1ULL << 4) | (0x020ULL << 8) | (0x853B657DULL << 24);
  const uint64_t map = kTypeMap | (4ULL << 4) | (~0ULL << 8);
  CHECK(Crc8(write | ~0ULL << 43) == 0xFF && Crc8(map) == 0xFF, "cut frames do not end in a CRC-8 of 0xFF");

  std::vector<uint64_t> good;
  int tag = 8;
  for (uint64_t msg : {write, map}) {
    for (int cut = 1; cut < kFrameBits; ++cut) {
      uint64_t start = g_side[1].cycle + 10;
      g_dir[1].inject_frames.push_back({start, msg, cut});
      uint64_t next = WithTag(MakeMessage(kTypeRetrain + static_cast<int>(Rand(7))), tag);
      tag = tag == 15 ? 8 : tag + 1;
      good.push_back(next);
      g_dir[1].inject_frames.push_back({start + 2 * kSlotClocks, next});
      RunCycles(4 * kSlotClocks);
    }
  }
  RunCycles(kSlotClocks);

  int cut_taken = 0;
  for (uint64_t m : g_side[0].received) {
    bool expected = false;
    for (uint64_t g : good) expected = expected || m == g;
    if (!expected && ++cut_taken <= 4)
      Fail("A acted on %016llx, which no good frame carried", static_cast<unsigned long long>(m));
  }
  int missed = 0;
  for (uint64_t g : good) missed += Received(g_side[0], g) ? 0 : 1;
  CHECK(cut_taken == 0 && missed == 0, "A acted on %d cut frames and missed %d of %zu good frames", cut_taken,
        missed, good.size());
  CHECK(g_stats.ack_frames == good.size(), "A sent %llu ACKs for %zu good frames",
        static_cast<unsigned long long>(g_stats.ack_frames), good.size());
  EndTest(false);
}

// A is reset for 3 to 12 clocks while a frame of B is on its wire, at offsets across that frame,
// and a second frame of B follows at the minimum spacing, as an ACK and a register response do.
// A's HELLO starts in cycle 602, and out of step, since no idle run of a frame has passed. B
// answers as the far link manager does over a wire without delay: the ACK as soon as the HELLO
// has arrived, but only after 601 cycles of its own wire high because the HELLO is out of step,
// and its own HELLO one slot later. A must take both, so its HELLO goes out once and B's HELLO is
// acted on and acknowledged. Neither frame around the reset is acted on.
void TestResetInFrame(uint64_t seed) {
  StartTest("reset_in_frame", seed, 1600, 8);
  BringUpAAlone();
  uint64_t lag = InjectLag();
  const int offsets[] = {24, 150, 280, 330, 350, 370, 390, 405, 420, 500, 570};
  int round = 0;
  for (int offset : offsets) {
    uint64_t first = MakeMessage(kTypeRegResp);
    uint64_t second = MakeMessage(kTypeRegResp);
    uint64_t start = g_side[1].cycle + 10;
    g_dir[1].inject_frames.push_back({start, first});
    g_dir[1].inject_frames.push_back({start + kSlotClocks, second});
    uint64_t guard = g_step + CycleSteps(1000);
    while (g_dir[1].level_out != 0 && g_step < guard) Step();
    RunCycles(static_cast<uint64_t>(offset));

    AssertReset(g_side[0]);
    for (int c = 0; c < kClients; ++c) g_side[0].queue[c].clear();
    RunCycles(3 + Rand(10));
    uint64_t hello = QueueHello(g_side[0]);
    int done_before = g_side[0].done_count[0];
    uint64_t acks_before = g_stats.ack_frames;
    ReleaseReset(g_side[0]);

    CHECK(WaitFrameStart(0, 5000), "offset %d: A sent no HELLO", offset);
    uint64_t hello_cycle = WireCycle(g_side[0]);
    int out_of_step = OutOfStepOnWire(0);
    CHECK(hello_cycle == kFirstFrameCycle && out_of_step == 1,
          "offset %d: A's HELLO in cycle %llu with out_of_step %d, expected cycle %d and 1", offset,
          static_cast<unsigned long long>(hello_cycle), out_of_step, kFirstFrameCycle);
    // B samples the start bit one edge later, takes the frame 590 edges after that and starts its
    // ACK two edges on, so A sees it low 594 edges after its own start bit. B's second frame
    // ends with its stop bit, and its wire is high from the cycle after.
    uint64_t answer = g_dir[0].frame_start_cycle + kFrameClocks + 2 - lag;
    if (out_of_step == 1)
      answer = std::max(answer, start + kSlotClocks + kFrameClocks + kQuietRun);
    uint64_t far_hello = WithOutOfStep(WithTag(MakeMessage(kTypeHello), static_cast<int>(Rand(16))), false);
    g_dir[1].inject_frames.push_back({answer, HelloAck(0)});
    g_dir[1].inject_frames.push_back({answer + kSlotClocks, far_hello});
    RunCycles(static_cast<uint64_t>(answer + 3 * kSlotClocks - g_side[1].cycle));

    CHECK(g_side[0].done_count[0] == done_before + 1 && g_stats.frames_of[IdOf(hello)] == 1,
          "offset %d: A's HELLO sent %d times, %d dones", offset, g_stats.frames_of[IdOf(hello)],
          g_side[0].done_count[0] - done_before);
    CHECK(Received(g_side[0], far_hello) && g_stats.ack_frames > acks_before,
          "offset %d: B's HELLO %s, %llu ACKs from A", offset,
          Received(g_side[0], far_hello) ? "taken" : "not taken",
          static_cast<unsigned long long>(g_stats.ack_frames - acks_before));
    CHECK(!Received(g_side[0], first) && !Received(g_side[0], second),
          "offset %d: A acted on a frame sent around its reset", offset);
    RunCycles(static_cast<uint64_t>(g_timeout));
    ++round;
  }
  CHECK(round == static_cast<int>(sizeof(offsets) / sizeof(offsets[0])), "only %d rounds", round);
  EndTest(false);
}

// After reset A takes a start bit only once it has sampled the wire high at 592 edges in a row,
// on a quiet wire and behind a frame that was on the wire at its release. A far HELLO after a run
// of 591 is ignored, one after 592 is taken. A's own first frame starts in cycle 602 whatever the
// wire carries, and its out_of_step is clear only if A's receiver is in step by then, which it is
// from cycle c + 592 when the run starts at edge c.
void TestInStep(uint64_t seed) {
  StartTest("in_step", seed, 1600, 8);
  g_side[1].phase = 0;
  g_dir[0].delay_steps = 0;
  g_dir[1].delay_steps = 0;
  g_dir[1].inject = true;
  uint64_t lag = InjectLag();

  for (int variant = 0; variant < 4; ++variant) {
    bool busy = variant >= 2;
    int run = variant % 2 ? kInStepClocks : kInStepClocks - 1;
    AssertReset(g_side[0]);
    for (int c = 0; c < kClients; ++c) g_side[0].queue[c].clear();
    RunCycles(4);

    // Cycle numbers from here on count A's edges after its release, the first being 1
    int64_t c = 1;
    if (busy) {
      uint64_t low = g_side[0].cycle + 100;
      g_dir[1].inject_frames.push_back({low - lag, kZeroFrame});
      RunCycles(300);
      ReleaseReset(g_side[0]);
      c = static_cast<int64_t>(low + kFrameClocks) - static_cast<int64_t>(g_side[0].release_cycle);
    } else {
      ReleaseReset(g_side[0]);
    }
    uint64_t release = g_side[0].release_cycle;
    QueueHello(g_side[0]);
    uint64_t far_hello = WithTag(MakeMessage(kTypeHello), static_cast<int>(Rand(16)));
    int64_t hello_low = c + run;
    g_dir[1].inject_frames.push_back({release + static_cast<uint64_t>(hello_low) - lag, far_hello});

    bool taken = run >= kInStepClocks;
    int64_t c_first = taken ? c : hello_low + kFrameClocks;
    int expected_flag = c_first + kInStepClocks > kFirstFrameCycle ? 1 : 0;
    CHECK(WaitFrameStart(0, 4000), "%s wire, run %d: A sent no frame", busy ? "busy" : "quiet", run);
    uint64_t first = WireCycle(g_side[0]);
    int flag = OutOfStepOnWire(0);
    std::printf("in_step %s wire, run %d: first frame of A in cycle %llu with out_of_step %d, "
                "expected %d and %d\n",
                busy ? "busy" : "quiet", run, static_cast<unsigned long long>(first), flag, kFirstFrameCycle,
                expected_flag);
    CHECK(first == kFirstFrameCycle && flag == expected_flag,
          "%s wire, run %d: A's first frame in cycle %llu with out_of_step %d, expected %d and %d",
          busy ? "busy" : "quiet", run, static_cast<unsigned long long>(first), flag, kFirstFrameCycle,
          expected_flag);
    RunCycles(2 * kSlotClocks);
    CHECK(Received(g_side[0], far_hello) == taken, "%s wire, run %d: far HELLO %s", busy ? "busy" : "quiet",
          run, taken ? "not taken" : "taken");
  }
  EndTest(false);
}


// FIRST FRAME AND OUT-OF-STEP HELLO
// Clocks from the start cycle of a frame that B drives to the first edge at which A samples it low
uint64_t FarLag() {
  Queue(g_side[1], 1, RandomData());
  g_side[1].next_cycle[1] = 0;
  CHECK(WaitFrameStart(1, 5000), "B sent no frame");
  uint64_t start = g_dir[1].frame_start_cycle;
  uint64_t low_edge = 0;
  g_dir[1].on_edge = [&](int level) {
    if (level == 0 && !low_edge) low_edge = g_side[0].cycle + 1;
  };
  RunCycles(kSlotClocks);
  g_dir[1].on_edge = nullptr;
  RunUntilQuiet(100000);
  CHECK(low_edge > start, "B's frame not seen at A");
  return low_edge > start ? low_edge - start : 0;
}

// Resets A so that a RETRAIN from B has its start bit low at A's sb_rx first in cycle offset + 1
// after the release, with the wire idle at A through the reset. Returns A's HELLO, which waits
// for the first cycle.
uint64_t ResetWithFarFrame(int offset, uint64_t lag, uint64_t* retrain) {
  Side& a = g_side[0];
  AssertReset(a);
  for (int c = 0; c < kClients; ++c) a.queue[c].clear();
  uint64_t release = a.cycle + lag + 20 + Rand(20);
  *retrain = MakeMessage(kTypeRetrain);
  Queue(g_side[1], 0, *retrain);
  // B takes the request at the edge before its start bit
  g_side[1].next_cycle[0] = release + static_cast<uint64_t>(offset) - lag;
  while (a.cycle < release) Step();
  uint64_t hello = QueueHello(a);
  ReleaseReset(a);

  uint64_t low_edge = 0;
  g_dir[1].on_edge = [&](int level) {
    if (level == 0 && !low_edge) low_edge = a.cycle + 1;
  };
  uint64_t guard = g_step + CycleSteps(kSlotClocks + 20);
  while (!low_edge && g_step < guard) Step();
  g_dir[1].on_edge = nullptr;
  CHECK(low_edge == release + 1 + static_cast<uint64_t>(offset),
        "B's frame low at A in cycle %lld after the reset, expected %d",
        static_cast<long long>(low_edge) - static_cast<long long>(release), offset + 1);
  return hello;
}

// A is reset while B sends a frame in A's first slot, its start bit reaching A 0 to 600 cycles
// after the release. A's HELLO starts in cycle 602 in every round. Its out_of_step is set exactly
// when fewer than 592 cycles of idle wire came before B's frame, and then B holds its ACK until A
// is in step, so A takes the first ACK and sends its HELLO once.
void TestHelloFixedCycle(uint64_t seed) {
  StartTest("hello_fixed_cycle", seed, 1600, 8);
  ReleaseBoth();
  RunUntilQuiet(100000);
  uint64_t lag = FarLag();
  std::vector<int> offsets = {0, 1, 2, 100, 300, 500, 583, 590, 591, 592, 593, 594, 600};
  for (int n = 0; n < 3; ++n) offsets.push_back(static_cast<int>(Rand(kSlotClocks + 1)));
  for (int offset : offsets) {
    uint64_t retrain = 0;
    uint64_t hello = ResetWithFarFrame(offset, lag, &retrain);
    CHECK(WaitFrameStart(0, 2 * kSlotClocks), "offset %d: A sent no HELLO", offset);
    uint64_t cycle = WireCycle(g_side[0]);
    int flag = OutOfStepOnWire(0);
    int expected = offset < kInStepClocks ? 1 : 0;
    uint64_t guard = g_step + CycleSteps(20000);
    while (g_side[0].gated && g_step < guard) Step();
    int copies = g_stats.frames_of[IdOf(hello)];
    std::printf("hello_fixed_cycle offset %d: HELLO in cycle %llu with out_of_step %d, expected %d and %d, "
                "%d copies\n",
                offset, static_cast<unsigned long long>(cycle), flag, kFirstFrameCycle, expected, copies);
    CHECK(cycle == kFirstFrameCycle && flag == expected,
          "offset %d: A's HELLO in cycle %llu with out_of_step %d, expected cycle %d and %d", offset,
          static_cast<unsigned long long>(cycle), flag, kFirstFrameCycle, expected);
    CHECK(!g_side[0].gated && g_side[0].hello_sends == 1 && copies == 1,
          "offset %d: A's HELLO %s after %d copies, expected the first to be acknowledged", offset,
          g_side[0].gated ? "not acknowledged" : "acknowledged", copies);
    RunUntilQuiet(100000);
    CHECK(Acted(g_side[0], retrain), "offset %d: A did not act on B's RETRAIN", offset);
  }
  EndTest(true);
}

// A takes HELLOs that the bench writes onto B's wire, with out_of_step set or clear, arriving at
// set distances after the start of A's own frame. With the flag set, A's ACK starts once A's wire
// has been high for 601 cycles, so after the end of a frame in progress at the arrival, and no
// earlier. A frame whose start bit is on the wire in the arrival cycle is in progress. With the
// flag clear, the ACK takes the next slot boundary. The HELLOs carry just_reset clear, so they
// hold A's own frames only from s + 40 to s + 79, where no own frame of these cases starts.
void TestOutOfStepHold(uint64_t seed) {
  StartTest("out_of_step_hold", seed, 1600, 8);
  BringUpAAlone();
  uint64_t lag = InjectLag();
  struct Case {
    bool out_of_step;
    int gap;  // arrival cycle minus the start cycle of A's frame, 0 for none
  };
  const Case cases[] = {{true, 0},    {true, 1},    {true, 2},    {true, 300},  {true, 591},  {true, 592},
                        {true, 600},  {true, 1000}, {true, 1192}, {true, 1193}, {true, 1194}, {false, 0},
                        {false, 1},   {false, 300}, {false, 599}, {false, 600}, {false, 601}};
  for (const Case& c : cases) {
    RunCycles(2 * kQuietRun + Rand(100));
    Side& a = g_side[0];
    uint64_t arrival = a.cycle + 40 + kFrameClocks + lag + static_cast<uint64_t>(c.gap);
    uint64_t own_start = arrival - static_cast<uint64_t>(c.gap);
    int done_before = a.done_count[1];
    if (c.gap) {
      Queue(a, 1, RandomData());
      a.next_cycle[1] = own_start - 1;
    }
    uint64_t hello = WithTag(MakeMessage(kTypeHello), static_cast<int>(Rand(16)));
    hello = WithJustReset(WithOutOfStep(hello, c.out_of_step), false);
    g_dir[1].inject_frames.push_back({arrival - kFrameClocks - lag, hello});

    // A's frame level goes low at edge own_start, so its start bit is in s + 593 - gap
    int own_offset = kFrameClocks + 1 - c.gap;
    if (c.gap)
      CHECK(own_offset < kHelloHoldFrom || own_offset > kHelloHoldShort,
            "gap %d: A's frame planned in s + %d, inside the hold of the HELLO", c.gap, own_offset);

    while (a.cycle + 1 < arrival) Step();
    uint64_t last = g_dir[0].last_start_cycle;
    uint64_t seen = g_dir[1].rx_start_cycle + kFrameClocks;
    CHECK(seen == arrival, "gap %d: HELLO arrives in cycle %llu, planned %llu", c.gap,
          static_cast<unsigned long long>(seen), static_cast<unsigned long long>(arrival));
    if (c.gap)
      CHECK(last == own_start, "gap %d: A's frame started %lld cycles early", c.gap,
            static_cast<long long>(own_start) - static_cast<long long>(last));
    uint64_t expected = c.out_of_step ? std::max<uint64_t>(arrival, last + kFrameClocks + kQuietRun)
                                      : std::max<uint64_t>(arrival, last + kSlotClocks);

    uint64_t guard = g_step + CycleSteps(3 * kSlotClocks);
    while (!(g_dir[0].in_frame && g_dir[0].frame_start_cycle > last) && g_step < guard) Step();
    CHECK(g_dir[0].in_frame, "gap %d: A sent no ACK", c.gap);
    uint64_t start = g_dir[0].frame_start_cycle;
    WaitFrameSample(0, 9 * kBitClocks, kSlotClocks);
    bool ack = g_dir[0].cur_was_ack;
    std::printf("out_of_step_hold out_of_step %d, gap %d: ACK %lld cycles after the arrival, expected %lld\n",
                c.out_of_step, c.gap, static_cast<long long>(start - arrival),
                static_cast<long long>(expected - arrival));
    CHECK(ack && start == expected,
          "out_of_step %d, gap %d: A's next frame %s %lld cycles after the arrival, expected an ACK %lld",
          c.out_of_step, c.gap, ack ? "is an ACK" : "is no ACK", static_cast<long long>(start - arrival),
          static_cast<long long>(expected - arrival));

    // The bench acknowledges A's message behind the HELLO
    if (c.gap) {
      CHECK(a.inflight.valid, "gap %d: A's message not in flight", c.gap);
      uint64_t ack_msg = kTypeAck | (AckKey(TagOf(a.inflight.msg), false) << 8);
      g_dir[1].inject_frames.push_back({g_side[1].cycle + 10, ack_msg});
    }
    RunCycles(3 * kSlotClocks);
    CHECK(a.done_count[1] == done_before + (c.gap ? 1 : 0), "gap %d: A's message not done", c.gap);
  }
  EndTest(false);
}

// FAR HELLO HOLD
enum class FarFrame { kResetHello, kHello, kBadHello, kOther };

struct HoldCase {
  FarFrame far;
  int due;  // cycle from s at which the message's start bit would be on sb_tx without a hold
  bool resend = false;  // due is that of a copy sent again after the timeout
};

struct HoldFrame {
  int64_t start;  // cycle of the start bit on A's sb_tx, from s
  bool ack;
  bool operator==(const HoldFrame& other) const { return start == other.start && ack == other.ack; }
};

const char* FarName(FarFrame far) {
  switch (far) {
    case FarFrame::kResetHello: return "HELLO just_reset 1";
    case FarFrame::kHello: return "HELLO just_reset 0";
    case FarFrame::kBadHello: return "HELLO just_reset 1, bad CRC";
    default: return "PARAM to register response, bit 8 set";
  }
}

std::string HoldFrameList(const std::vector<HoldFrame>& frames) {
  std::string text;
  for (const HoldFrame& frame : frames)
    text += std::string(text.empty() ? "" : ", ") + (frame.ack ? "ACK" : "message") +
            (frame.start < 0 ? " s - " : " s + ") + std::to_string(std::llabs(frame.start));
  return text.empty() ? "none" : text;
}

// A's frames by the rule. A message held by a HELLO starts in the cycle after the hold. One whose
// start bit is on the wire by s + 592 runs on, and the ACK owed from then takes the slot after
// it. Otherwise that ACK starts in s + 593 and the message takes the slot after the ACK.
std::vector<HoldFrame> ExpectedHoldFrames(const HoldCase& c) {
  std::vector<HoldFrame> frames;
  if (c.resend) frames.push_back({c.due - kSlotClocks - g_timeout, false});
  int to = c.far == FarFrame::kHello ? kHelloHoldShort : kFrameClocks;
  bool held = c.far != FarFrame::kOther && c.due >= kHelloHoldFrom && c.due <= to;
  int64_t message = held ? to + 1 : c.due;
  int64_t owed = kFrameClocks + 1;
  if (c.far == FarFrame::kBadHello) {
    frames.push_back({message, false});
  } else if (message < owed) {
    frames.push_back({message, false});
    frames.push_back({std::max<int64_t>(owed, message + kSlotClocks), true});
  } else {
    frames.push_back({owed, true});
    frames.push_back({std::max<int64_t>(message, owed + kSlotClocks), false});
  }
  return frames;
}

// The bench writes a far frame onto B's wire while A has a message due. A message due in cycle
// s + n is handed over for cycle s + n - 2 and taken there, so on an idle sideband its start bit
// would be on sb_tx in s + n, as for a REMOTE access offered in a + 2 with its start bit in a + 4.
// Here s is the first cycle in which the far start bit is low at A's sb_rx. The HELLOs carry
// out_of_step clear, so their ACK waits for no quiet run. In the resend cases the first copy goes
// unacknowledged and the timeout brings the next one due in s + 300, give or take the 8 clocks
// the bench allows a resend.
void TestResetHelloHold(uint64_t seed) {
  StartTest("reset_hello_hold", seed, 1600, 8);
  BringUpAAlone();
  uint64_t lag = InjectLag();
  Side& a = g_side[0];

  int early = 1 + static_cast<int>(Rand(kHelloHoldFrom - 2));
  int inside = kHelloHoldFrom + 2 + static_cast<int>(Rand(kFrameClocks - kHelloHoldFrom - 3));
  int after = kFrameClocks + 2 + static_cast<int>(Rand(kSlotClocks));
  const HoldCase cases[] = {
      {FarFrame::kResetHello, early}, {FarFrame::kResetHello, 39},     {FarFrame::kResetHello, 40},
      {FarFrame::kResetHello, 41},    {FarFrame::kResetHello, inside}, {FarFrame::kResetHello, 591},
      {FarFrame::kResetHello, 592},   {FarFrame::kResetHello, 593},    {FarFrame::kResetHello, after},
      {FarFrame::kHello, 40},         {FarFrame::kHello, 79},          {FarFrame::kHello, 80},
      {FarFrame::kBadHello, 40},      {FarFrame::kBadHello, inside},   {FarFrame::kBadHello, 592},
      {FarFrame::kOther, 40},         {FarFrame::kOther, inside},      {FarFrame::kOther, 592},
      {FarFrame::kResetHello, 300, true}, {FarFrame::kBadHello, 300, true}};

  for (const HoldCase& c : cases) {
    RunCycles(2 * kSlotClocks + Rand(100));
    int first_due = c.resend ? c.due - kSlotClocks - g_timeout : c.due;
    uint64_t s = a.cycle + lag + 100 + static_cast<uint64_t>(c.due - first_due);

    // far frame
    uint64_t far = 0;
    if (c.far == FarFrame::kOther) {
      far = WithJustReset(MakeMessage(kTypeParam + static_cast<int>(Rand(8))), true);
    } else {
      far = WithOutOfStep(MakeMessage(kTypeHello), false);
      far = WithJustReset(far, c.far != FarFrame::kHello);
    }
    far = WithTag(far, static_cast<int>(Rand(16)));
    if (c.far == FarFrame::kBadHello) {
      int bit = 65 + static_cast<int>(Rand(8));
      g_dir[1].policy = [bit](const FrameInfo& info) {
        Fate fate;
        if (info.type == kTypeHello) {
          fate.kind = Fate::kFlip;
          fate.bit = bit;
        }
        return fate;
      };
    }
    g_dir[1].inject_frames.push_back({s - lag, far});

    // own message
    uint64_t message = RandomData();
    int done_before = a.done_count[1];
    uint64_t acks_before = g_stats.ack_frames;
    Queue(a, 1, message);
    uint64_t offer = static_cast<uint64_t>(static_cast<int64_t>(s) + first_due - 2);
    a.next_cycle[1] = offer;

    // A's frames up to the end of the slot after s + 1193
    std::vector<HoldFrame> seen;
    uint64_t last_start = g_dir[0].last_start_cycle;
    uint64_t accept = 0;
    uint64_t far_start = 0;
    uint64_t end = s + kFrameClocks + 1 + 2 * kSlotClocks;
    while (a.cycle < end) {
      Step();
      if (a.inflight.valid && IdOf(a.inflight.msg) == IdOf(message)) accept = a.inflight.accept_cycle;
      if (!far_start && a.cycle == s + kFrameClocks) far_start = g_dir[1].rx_start_cycle;
      Direction& out = g_dir[0];
      if (!(out.in_frame && out.samples.size() == 9 * kBitClocks && out.frame_start_cycle != last_start))
        continue;
      last_start = out.frame_start_cycle;
      int64_t offset = static_cast<int64_t>(out.frame_start_cycle + 1) - static_cast<int64_t>(s);
      seen.push_back({offset, out.cur_was_ack});
      // The bench acknowledges A's message once the far frame and an idle bit have passed
      if (!out.cur_was_ack && a.inflight.valid && !(c.resend && a.inflight.sends == 1)) {
        uint64_t ack = kTypeAck | (AckKey(TagOf(a.inflight.msg), false) << 8);
        g_dir[1].inject_frames.push_back({std::max(g_side[1].cycle + 10, s - lag + kSlotClocks), ack});
      }
    }
    g_dir[1].policy = nullptr;

    std::vector<HoldFrame> expected = ExpectedHoldFrames(c);
    std::printf("reset_hello_hold %s, %s s + %d: A's frames %s, expected %s\n", FarName(c.far),
                c.resend ? "resend due" : "due", c.due, HoldFrameList(seen).c_str(),
                HoldFrameList(expected).c_str());
    CHECK(far_start == s, "%s, due s + %d: far start bit first low at A %lld cycles from the planned s",
          FarName(c.far), c.due, static_cast<long long>(far_start) - static_cast<long long>(s));
    CHECK(accept == offer,
          "%s, due s + %d: message taken in s + %lld, expected s + %d", FarName(c.far), c.due,
          static_cast<long long>(accept) - static_cast<long long>(s), first_due - 2);
    CHECK(seen == expected, "%s, due s + %d: A's frames %s, expected %s", FarName(c.far), c.due,
          HoldFrameList(seen).c_str(), HoldFrameList(expected).c_str());
    bool taken = Received(a, far);
    CHECK(taken == (c.far != FarFrame::kBadHello), "%s, due s + %d: far frame %s", FarName(c.far), c.due,
          taken ? "taken" : "not taken");

    RunCycles(2 * kSlotClocks);
    CHECK(a.done_count[1] == done_before + 1, "%s, due s + %d: A's message not done", FarName(c.far), c.due);
    if (c.far == FarFrame::kBadHello)
      CHECK(g_stats.ack_frames == acks_before, "%s, due s + %d: A sent %llu ACKs", FarName(c.far), c.due,
            static_cast<unsigned long long>(g_stats.ack_frames - acks_before));
  }
  EndTest(false);
}

struct HelloCopies {
  std::vector<uint64_t> starts;
  std::vector<int> out_of_step;
  uint64_t failed = 0;  // A's cycle at its failure, 0 if it did not fail
};

// A's frames until it fails or its HELLO is acknowledged. With cut set, the frames written onto
// B's wire end once the first copy has started.
HelloCopies RecordHello(uint64_t max_cycles, bool cut) {
  HelloCopies copies;
  uint64_t guard = g_step + CycleSteps(static_cast<int>(max_cycles));
  while (g_step < guard && !g_side[0].failed && g_side[0].gated) {
    Step();
    if (!(g_dir[0].in_frame && g_dir[0].samples.size() == 1)) continue;
    copies.starts.push_back(g_dir[0].frame_start_cycle);
    copies.out_of_step.push_back(OutOfStepOnWire(0));
    if (cut) g_dir[1].inject_frames.clear();
  }
  if (g_side[0].failed) copies.failed = g_side[0].cycle;
  return copies;
}

// Zero frames back to back on B's wire, which keep A's receiver out of step
void ZeroStream(int frames) {
  uint64_t start = g_side[1].cycle + 10;
  for (int n = 0; n < frames; ++n)
    g_dir[1].inject_frames.push_back({start + static_cast<uint64_t>(n) * kSlotClocks, kZeroFrame});
}

std::string FlagList(const std::vector<int>& flags) {
  std::string text;
  for (int flag : flags) text += static_cast<char>('0' + flag);
  return text;
}

// Copies of A's HELLO, their out_of_step flags and the spacing of their starts. The spacing after
// the last copy runs to the failure.
void CheckCopies(const char* name, const HelloCopies& copies, const std::vector<int>& flags,
                 const std::vector<uint64_t>& gaps) {
  std::vector<uint64_t> seen;
  for (size_t n = 1; n < copies.starts.size(); ++n) seen.push_back(copies.starts[n] - copies.starts[n - 1]);
  if (copies.failed && !copies.starts.empty()) seen.push_back(copies.failed - copies.starts.back());
  std::string text;
  for (uint64_t gap : seen) text += " " + std::to_string(gap);
  uint64_t first = copies.starts.empty() ? 0 : copies.starts[0] - g_side[0].release_cycle + 1;
  std::printf("late_timeout %s: copies from cycle %llu, out_of_step %s, spacing%s\n", name,
              static_cast<unsigned long long>(first), FlagList(copies.out_of_step).c_str(), text.c_str());
  CHECK(first == kFirstFrameCycle, "%s: A's first HELLO in cycle %llu, expected %d", name,
        static_cast<unsigned long long>(first), kFirstFrameCycle);
  CHECK(copies.out_of_step == flags, "%s: out_of_step %s, expected %s", name,
        FlagList(copies.out_of_step).c_str(), FlagList(flags).c_str());
  CHECK(seen == gaps, "%s: spacing of the copies does not match", name);
}

// A's HELLO goes unacknowledged with a retry limit of 2, so three copies go out and A fails. A
// copy sent out of step waits 601 clocks longer for its ACK than one sent in step. The far wire is
// quiet (every copy in step), carries a stream of frames that keeps A's receiver out of step
// (every copy out of step), or carries that stream until the first copy has started. Then against
// B, which holds its ACK of the out-of-step copy, the bench drops the ACKs of the first two copies
// and the third is acknowledged.
void TestLateTimeout(uint64_t seed) {
  StartTest("late_timeout", seed, 1600, 2);
  g_dir[1].inject = true;
  Side& a = g_side[0];

  QueueHello(a);
  ReleaseReset(a);
  HelloCopies plain = RecordHello(20000, false);
  uint64_t resend = plain.starts.size() >= 2 ? plain.starts[1] - plain.starts[0] : 0;
  uint64_t fail = plain.failed && !plain.starts.empty() ? plain.failed - plain.starts.back() : 0;
  CHECK(resend >= static_cast<uint64_t>(kSlotClocks + g_timeout) &&
            resend <= static_cast<uint64_t>(kSlotClocks + g_timeout + 8),
        "copies of an in-step HELLO %llu cycles apart, timeout %d", static_cast<unsigned long long>(resend),
        g_timeout);
  CheckCopies("in step", plain, {0, 0, 0}, {resend, resend, fail});

  ResetA();
  ZeroStream(30);
  RunCycles(kSlotClocks);
  QueueHello(a);
  ReleaseReset(a);
  HelloCopies late = RecordHello(20000, false);
  CheckCopies("out of step", late, {1, 1, 1},
              {resend + kLateClocks, resend + kLateClocks, fail + kLateClocks});
  g_dir[1].inject_frames.clear();
  RunCycles(2 * kSlotClocks);

  ResetA();
  ZeroStream(30);
  RunCycles(kSlotClocks);
  QueueHello(a);
  ReleaseReset(a);
  HelloCopies mixed = RecordHello(20000, true);
  CheckCopies("first copy out of step", mixed, {1, 0, 0}, {resend + kLateClocks, resend, fail});
  RunCycles(2 * kSlotClocks);

  // Both ends up, B's wire its own again
  AssertReset(a);
  g_dir[1].inject = false;
  g_retry_max = 8;
  g_top->sb_retry_max = 8;
  RunCycles(4);
  ReleaseBoth();
  RunUntilQuiet(100000);
  uint64_t lag = FarLag();
  g_dir[1].policy = DropFirst(kTypeAck, 2);
  uint64_t retrain = 0;
  uint64_t hello = ResetWithFarFrame(static_cast<int>(Rand(kInStepClocks - 10)), lag, &retrain);
  HelloCopies dropped = RecordHello(20000, false);
  RunCycles(2 * kFrameClocks);
  CheckCopies("ACKs dropped", dropped, {1, 0, 0}, {resend + kLateClocks, resend});
  CHECK(!a.gated && a.hello_sends == 3 && g_stats.frames_of[IdOf(hello)] == 3,
        "A's HELLO %s after %d copies, expected the third to be acknowledged",
        a.gated ? "not acknowledged" : "acknowledged", g_stats.frames_of[IdOf(hello)]);
  g_dir[1].policy = nullptr;
  RunUntilQuiet(100000);
  CHECK(Acted(a, retrain), "A did not act on B's RETRAIN");
  EndTest(false);
}

// CANCEL
int ReceivedCount(const Side& s, uint64_t msg) {
  int count = 0;
  for (uint64_t m : s.received)
    if (IdOf(m) == IdOf(msg)) ++count;
  return count;
}

uint64_t CancellableData() { return MakeMessage(kTypeRetrain + static_cast<int>(Rand(7))); }

// Runs until sample `sample` of a data frame of msg has been taken on the sender's wire
bool RunToFrameSample(Side& s, uint64_t msg, int sample, uint64_t max_cycles) {
  Direction& d = g_dir[s.index];
  uint64_t guard = g_step + CycleSteps(static_cast<int>(max_cycles));
  while (g_step < guard) {
    Step();
    if (d.in_frame && static_cast<int>(d.samples.size()) == sample && sample >= 9 * kBitClocks &&
        !d.cur_was_ack && d.frame_owner.valid && IdOf(d.frame_owner.msg) == IdOf(msg))
      return true;
  }
  return false;
}

void PulseCancel(Side& s) {
  uint64_t count = s.cancel_count;
  s.cancel_next = true;
  while (s.cancel_count == count) Step();
}

// A cancel drops a message in flight at every stage: waiting for its first slot, on the line,
// and waiting for its ACK with a resend due. Nothing of it reaches the far end afterwards, and its
// client sees one done. HELLO and PARAM are never cancelled, a waiting request may be withdrawn in
// the cancel cycle, and a cancel with nothing in flight does nothing.
void TestCancel(uint64_t seed) {
  StartTest("cancel", seed, 1600, 8);
  ReleaseBoth();
  RunUntilQuiet(100000);
  const int boundary[] = {kStopSample - 1, kStopSample, kStopSample + 1};
  for (int round = 0; round < 30; ++round) {
    Side& s = g_side[round % 2];
    Side& far = g_side[1 - round % 2];
    int variant = (round / 2) % 5;
    int client = 1 + static_cast<int>(Rand(2));
    uint64_t x = variant == 3 ? MakeMessage(Rand(2) ? kTypeHello : kTypeParam) : CancellableData();
    if (variant == 3) client = 0;
    int done_before = s.done_count[client];
    s.gap_max = 0;
    Queue(s, client, x);

    uint64_t y = 0;
    uint64_t param = 0;
    if (variant == 0) {
      // On the line, at a random bit or at the edges of the stop bit
      int sample = round < 6 ? boundary[round / 2] : 9 * kBitClocks + static_cast<int>(Rand(520));
      CHECK(RunToFrameSample(s, x, sample, 5000), "no frame of the message, round %d", round);
      PulseCancel(s);
    } else if (variant == 1) {
      // Waiting for an ACK that was lost, up to and into the resend
      g_dir[far.index].policy = DropFirst(kTypeAck);
      CHECK(RunToFrameSample(s, x, 9 * kBitClocks, 5000), "no frame of the message, round %d", round);
      uint64_t guard = g_step + CycleSteps(2000);
      while (g_dir[s.index].in_frame && g_step < guard) Step();
      RunCycles(Rand(static_cast<uint64_t>(g_timeout) + 700));
      PulseCancel(s);
    } else if (variant == 2) {
      // Accepted, first slot not yet taken, or the frame only just started
      uint64_t guard = g_step + CycleSteps(5000);
      while (!(s.inflight.valid && IdOf(s.inflight.msg) == IdOf(x)) && g_step < guard) Step();
      RunCycles(Rand(3));
      PulseCancel(s);
    } else if (variant == 3) {
      // HELLO or PARAM stays
      int sample = 9 * kBitClocks + static_cast<int>(Rand(520));
      CHECK(RunToFrameSample(s, x, sample, 5000), "no frame of the message, round %d", round);
      PulseCancel(s);
    } else {
      // Two requests wait behind x: the one on client 1 is withdrawn, PARAM on client 0 stays
      client = 2;
      s.queue[1].clear();
      s.queue[2].clear();
      done_before = s.done_count[client];
      Queue(s, client, x);
      CHECK(RunToFrameSample(s, x, 9 * kBitClocks + static_cast<int>(Rand(400)), 5000),
            "no frame of the message, round %d", round);
      y = CancellableData();
      param = MakeMessage(kTypeParam);
      Queue(s, 1, y);
      Queue(s, 0, param);
      RunCycles(2);
      CHECK(s.valid[0] && s.valid[1], "requests not waiting, round %d", round);
      s.withdraw_on_cancel = 0x2;
      PulseCancel(s);
    }
    RunUntilQuiet(100000);
    g_dir[far.index].policy = nullptr;

    int frames = g_stats.frames_of[IdOf(x)];
    int killed = g_stats.killed_of[IdOf(x)];
    int arrived = ReceivedCount(far, x);
    CHECK(s.done_count[client] == done_before + 1, "client %d saw %d dones, expected 1, round %d",
          client, s.done_count[client] - done_before, round);
    if (variant == 3) {
      CHECK(killed == 0 && arrived >= 1, "%s cancelled (%d of %d frames cut, %d arrived), round %d",
            TypeOf(x) == kTypeHello ? "HELLO" : "PARAM", killed, frames, arrived, round);
    } else if (variant == 1) {
      CHECK(arrived == 1 && frames <= 2 && killed <= 1,
            "message after a cancel in the ACK wait: %d frames, %d cut, arrived %d times, round %d",
            frames, killed, arrived, round);
    } else {
      CHECK(frames <= 1 && killed + arrived == frames,
            "cancelled message: %d frames, %d cut, arrived %d times, round %d", frames, killed,
            arrived, round);
    }
    if (variant == 4) {
      CHECK(s.withdrawn.size() == 1 && IdOf(s.withdrawn[0]) == IdOf(y),
            "client 1 request not withdrawn, round %d", round);
      CHECK(g_stats.frames_of[IdOf(y)] == 0 && !Received(far, y),
            "withdrawn request was sent, round %d", round);
      CHECK(Acted(far, param), "PARAM waiting at the cancel was lost, round %d", round);
      s.withdrawn.clear();
    }

    // Tags go on, and the next message is taken as new
    uint64_t next = CancellableData();
    Queue(s, static_cast<int>(Rand(kClients)), next);
    RunUntilQuiet(100000);
    CHECK(Acted(far, next), "message after the cancel not acted on, round %d", round);

    // Nothing in flight and a request raised in the cancel cycle: no done, nothing taken. The
    // request is withdrawn in odd rounds and taken in the next cycle otherwise.
    int dones = s.done_count[0] + s.done_count[1] + s.done_count[2];
    uint64_t late = CancellableData();
    int late_client = static_cast<int>(Rand(kClients));
    Queue(s, late_client, late);
    s.next_cycle[late_client] = 0;
    if (round % 2) s.withdraw_on_cancel = static_cast<uint8_t>(1 << late_client);
    PulseCancel(s);
    CHECK(!s.inflight.valid, "request taken in the cancel cycle, round %d", round);
    RunCycles(20);
    CHECK(s.done_count[0] + s.done_count[1] + s.done_count[2] == dones,
          "cancel with nothing in flight gave a done, round %d", round);
    RunUntilQuiet(100000);
    CHECK(Received(far, late) == !(round % 2), "request raised in the cancel cycle %s, round %d",
          round % 2 ? "was sent after its withdrawal" : "was lost", round);
    s.withdrawn.clear();
  }
  CHECK(g_stats.killed >= 6, "only %llu frames cut", static_cast<unsigned long long>(g_stats.killed));
  EndTest(true);
}

}  // namespace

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
      {"basic", TestBasic},
      {"same_cycle", TestSameCycle},
      {"ack_first", TestAckFirst},
      {"ack_before_resend", TestAckBeforeResend},
      {"crc_errors", TestCrcErrors},
      {"lost_frames", TestLostFrames},
      {"duplicates", TestDuplicates},
      {"retry_limit", [](uint64_t s) { TestRetryLimit(s, 3); }},
      {"retry_limit_zero", [](uint64_t s) { TestRetryLimit(s, 0); }},
      {"retry_limit_lowered", TestRetryLimitLowered},
      {"hello_after_reset", TestHelloAfterReset},
      {"first_cycle", TestFirstCycle},
      {"priority", TestPriority},
      {"phase_shift", TestPhaseShift},
      {"random_mix", TestRandomMix},
      {"pre_reset_frame", TestPreResetFrame},
      {"stale_ack", TestStaleAck},
      {"both_reset", TestBothReset},
      {"cancel", TestCancel},
      {"cut_frame", TestCutFrame},
      {"reset_in_frame", TestResetInFrame},
      {"in_step", TestInStep},
      {"hello_fixed_cycle", TestHelloFixedCycle},
      {"out_of_step_hold", TestOutOfStepHold},
      {"reset_hello_hold", TestResetHelloHold},
      {"late_timeout", TestLateTimeout},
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
