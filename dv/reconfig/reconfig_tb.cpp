#include <verilated.h>

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vagd_reconfig_tb.h"
#include "../coverage/agd_coverage.h"

namespace {

// FORMAT CONSTANTS
constexpr int kStacks = 3;
constexpr int kVcs = 8;
constexpr int kSeqMask = 1023;
constexpr int kEpochMask = 3;
constexpr int kStackAxi = 0;
constexpr int kStackCoh = 1;
constexpr int kStackStream = 2;
constexpr int kTypeHello = 1;
constexpr int kTypeCfgPropose = 5;
constexpr int kTypeCfgAccept = 6;
constexpr int kTypeRegRead = 7;
constexpr int kTypeRegWrite = 8;
constexpr int kTypeRegResp = 9;
constexpr int kDrainTimeout = 65536;
constexpr int kSbTimeout = 1600;
constexpr int kRemoteTimeout = 4 * kSbTimeout;
constexpr int kFlitLatency = 24;
constexpr int kAckLatency = 30;
constexpr int kBufferDepth = 8;
constexpr int kReplayDepth = 128;

int StackOfVc(int vc) { return vc <= 2 ? kStackAxi : vc <= 6 ? kStackCoh : kStackStream; }

// CHECK REPORTING
std::string g_test;
uint64_t g_cycle = 0;
int g_failures = 0;
int g_test_failures = 0;
int g_checks = 0;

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

void Check(bool ok, const char* fmt, ...) __attribute__((format(printf, 2, 3)));
void Check(bool ok, const char* fmt, ...) {
  ++g_checks;
  if (ok) return;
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

// PORT ACCESS
// Per-end fields are packed, end 0 in the low bits.
template <typename T>
uint64_t Get(const T& port, int end, int width) {
  return (static_cast<uint64_t>(port) >> (end * width)) & ((1ULL << width) - 1);
}

template <typename T>
void Set(T& port, int end, int width, uint64_t value) {
  const uint64_t mask = ((1ULL << width) - 1) << (end * width);
  uint64_t word = static_cast<uint64_t>(port);
  word = (word & ~mask) | ((value << (end * width)) & mask);
  port = static_cast<T>(word);
}

uint64_t GetMsg(const VlWide<4>& port, int end) {
  return static_cast<uint64_t>(port[2 * end]) | (static_cast<uint64_t>(port[2 * end + 1]) << 32);
}

void SetMsg(VlWide<4>& port, int end, uint64_t msg) {
  port[2 * end] = static_cast<uint32_t>(msg);
  port[2 * end + 1] = static_cast<uint32_t>(msg >> 32);
}

// ENVIRONMENT MODEL
struct Flit {
  uint64_t arrive;
  int seq;
  int epoch;
  std::array<int, kStacks> messages;
};

struct Ack {
  uint64_t at;
  int seq;
};

struct FarOp {
  uint64_t at;
  bool write;
  int addr;
  uint32_t data;
};

struct End {
  // Flit layer, this end's transmitter
  int next_seq = 0;
  int oldest = 0;
  std::deque<Flit> flits;
  std::deque<Ack> acks;
  std::map<int, int> first_seq;  // epoch -> seq of this end's first flit under it
  int last_epoch = 0;
  int empty_flits = 0;
  int payload_flits = 0;
  double other_load = 0.0;

  // Stacks
  std::array<int, kStacks> queue{};
  std::array<int, kStacks> in_flight{};
  std::array<int, kStacks> buffer{};  // messages from the far end waiting here
  std::array<int, kStacks> quiesce_cycles{};
  std::array<bool, kStacks> stack_acks{true, true, true};
  std::array<bool, kStacks> sink_stall{};
  std::array<double, kStacks> load{};
  std::array<long, kStacks> issued{};
  std::array<long, kStacks> delivered{};  // messages of this end delivered at the far end
  int held_credits = 0;                    // VCs whose credits the far end keeps back
  bool manager_busy = false;               // the AXI manager holds a transaction at its fabric

  // Remote register file
  std::map<int, uint32_t> regs;
  std::deque<FarOp> far_ops;
  bool far_stall = false;
  bool far_taken = false;

  // Link client
  bool hello_done = false;
  bool hello_sent = false;
};

Vagd_reconfig_tb* g_top = nullptr;
std::array<End, 2> g_end;
std::mt19937_64 g_rng;
std::map<int, int> g_expected;  // epoch -> agreed stack_enable, written by each test from the rules
bool g_link_up = false;
std::array<uint64_t, 2> g_propose_seen{};  // cycle a CFG propose reached each end
std::array<int, 2> g_propose_count{};
std::array<uint64_t, 2> g_accept_seen{};  // cycle a CFG accept reached each end
std::array<int, 2> g_drain_timeouts{};
std::array<uint64_t, 2> g_drain_timeout_cycle{};
std::array<std::vector<int>, 2> g_reg_received;  // register message types delivered at each end

double Uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(g_rng); }

bool IsMapped(int addr) { return addr < 0x400; }

uint32_t RegValue(End& end, int addr) {
  auto found = end.regs.find(addr);
  return found == end.regs.end() ? 0x5A000000u ^ static_cast<uint32_t>(addr) : found->second;
}

void Reset() {
  for (End& end : g_end) end = End();
  g_expected.clear();
  g_expected[0] = 7;
  g_link_up = false;
  g_propose_seen = {};
  g_propose_count = {};
  g_accept_seen = {};
  g_drain_timeouts = {};
  g_drain_timeout_cycle = {};
  g_reg_received = {};

  Vagd_reconfig_tb& top = *g_top;
  top.rst_n = 0;
  top.clk = 0;
  top.die_id = 3 | (5 << 4);
  top.sb_timeout = kSbTimeout;
  top.sb_retry_max = 8;
  top.wire_cut = 0;
  Set(top.drain_limit, 0, 24, kDrainTimeout);
  Set(top.drain_limit, 1, 24, kDrainTimeout);
  top.link_req_valid = 0;
  top.cancel = 0;
  top.link_flush = 0;
  top.link_up = 0;
  top.tx_active = 0;
  top.shadow_stack_enable = 7 | (7 << 3);
  top.commit = 0;
  top.seq_empty_ack = 0;
  top.tx_new_valid = 0;
  top.rx_accept = 0;
  top.tx_oldest_seq = 0;
  top.tx_unacked = 0;
  top.quiesced = 0;
  top.queue_empty = 0xFFFF;
  top.credit_returned = 0xFFFF;
  top.axi_idle = 3;
  top.req_valid = 0;
  top.far_req_ready = 0;
  top.far_rsp_valid = 0;
  for (int i = 0; i < 4; ++i) top.link_req_msg[i] = 0;
  for (int i = 0; i < 4; ++i) {
    top.clk = (i & 1) == 0;
    top.eval();
  }
  top.rst_n = 1;
  top.eval();
}

// One cycle: inputs from the models, rising edge, checks on the new outputs.
void Step();

// CYCLE MODEL
void DriveEnd(int e) {
  Vagd_reconfig_tb& top = *g_top;
  End& end = g_end[e];
  End& far = g_end[1 - e];

  Set(top.tx_new_valid, e, 1, 0);
  Set(top.seq_empty_ack, e, 1, 0);
  Set(top.far_rsp_valid, e, 1, 0);

  // Link client sends HELLO once after reset
  Set(top.link_req_valid, e, 1, !end.hello_sent);
  SetMsg(top.link_req_msg, e, kTypeHello | (1ULL << 8) | (Get(top.die_id, e, 4) << 16) | (1ULL << 20));

  // Stacks issue while their port is open and not quiesced
  const int tx_enable = static_cast<int>(Get(top.tx_stack_enable, e, 3));
  const int quiesce = static_cast<int>(Get(top.quiesce, e, 3));
  for (int s = 0; s < kStacks; ++s) {
    const bool quiescing = (quiesce >> s) & 1;
    end.quiesce_cycles[s] = quiescing ? end.quiesce_cycles[s] + 1 : 0;
    if (((tx_enable >> s) & 1) && !quiescing && end.queue[s] < 4 && Uniform() < end.load[s]) {
      ++end.queue[s];
      ++end.issued[s];
    }
  }

  // Transmitter at a flit boundary
  const bool active = Get(top.tx_active, e, 1);
  const int unacked = (end.next_seq - end.oldest) & kSeqMask;
  if (active && (g_cycle % 2) == 0 && unacked < kReplayDepth) {
    std::array<int, kStacks> take{};
    bool payload = Uniform() < end.other_load;
    for (int s = 0; s < kStacks; ++s) {
      const int room = kBufferDepth - end.in_flight[s] - far.buffer[s];
      take[s] = std::min(end.queue[s], std::max(room, 0));
      if (take[s]) payload = true;
    }
    const bool empty_req = Get(top.seq_empty_req, e, 1);
    if (payload || empty_req) {
      Flit flit;
      flit.seq = end.next_seq;
      flit.epoch = static_cast<int>(Get(top.tx_cfg_epoch, e, 2));
      flit.arrive = g_cycle + kFlitLatency;
      flit.messages = take;
      for (int s = 0; s < kStacks; ++s) {
        end.queue[s] -= take[s];
        end.in_flight[s] += take[s];
        if (take[s]) {
          auto agreed = g_expected.find(flit.epoch);
          Check(agreed != g_expected.end() && ((agreed->second >> s) & 1),
                "end %d sent a stack %d message under epoch %d, whose agreed value does not enable it", e,
                s, flit.epoch);
        }
      }
      if (flit.epoch != end.last_epoch) end.first_seq[flit.epoch] = flit.seq;
      end.last_epoch = flit.epoch;
      if (payload) {
        ++end.payload_flits;
      } else {
        ++end.empty_flits;
      }
      end.flits.push_back(flit);
      end.next_seq = (end.next_seq + 1) & kSeqMask;
      Set(top.tx_new_valid, e, 1, 1);
      Set(top.tx_new_seq, e, 10, flit.seq);
      Set(top.tx_new_epoch, e, 2, flit.epoch);
      Set(top.seq_empty_ack, e, 1, empty_req);
    }
  }

  // ACKs from the far receiver
  while (!end.acks.empty() && end.acks.front().at <= g_cycle) {
    end.oldest = (end.acks.front().seq + 1) & kSeqMask;
    end.acks.pop_front();
  }
  Set(top.tx_oldest_seq, e, 10, end.oldest);
  Set(top.tx_unacked, e, 10, (end.next_seq - end.oldest) & kSeqMask);

  // Far receiver of this end's flits (at most one arrives per cycle)
  if (!end.flits.empty() && end.flits.front().arrive <= g_cycle) {
    const Flit& flit = end.flits.front();
    Set(top.rx_accept, 1 - e, 1, 1);
    Set(top.rx_accept_seq, 1 - e, 10, flit.seq);
    Set(top.rx_accept_epoch, 1 - e, 2, flit.epoch);
  }

  // Sinks take messages from this end's receive buffer
  for (int s = 0; s < kStacks; ++s) {
    if (end.buffer[s] > 0 && !end.sink_stall[s] && Uniform() < 0.5) {
      --end.buffer[s];
      ++far.delivered[s];
    }
  }

  // Drain status
  int quiesced = 0;
  int queue_empty = 0;
  int credit_returned = 0;
  for (int s = 0; s < kStacks; ++s) {
    if (end.quiesce_cycles[s] >= 2 && end.queue[s] == 0 && end.stack_acks[s]) quiesced |= 1 << s;
  }
  for (int vc = 0; vc < kVcs; ++vc) {
    const int s = StackOfVc(vc);
    if (end.queue[s] == 0) queue_empty |= 1 << vc;
    if (end.in_flight[s] == 0 && far.buffer[s] == 0) credit_returned |= 1 << vc;
  }
  credit_returned &= ~end.held_credits;
  const bool axi_idle = end.queue[kStackAxi] == 0 && end.in_flight[kStackAxi] == 0 &&
                        far.buffer[kStackAxi] == 0 && far.in_flight[kStackAxi] == 0 &&
                        end.buffer[kStackAxi] == 0 && !end.manager_busy;
  Set(top.quiesced, e, 3, quiesced);
  Set(top.queue_empty, e, 8, queue_empty);
  Set(top.credit_returned, e, 8, credit_returned);
  Set(top.axi_idle, e, 1, axi_idle);

  // Register file serving far accesses
  Set(top.far_req_ready, e, 1, !end.far_stall);
  if (Get(top.far_req_valid, e, 1) && !end.far_stall) {
    FarOp op;
    op.at = g_cycle + 3;
    op.write = Get(top.far_req_write, e, 1);
    op.addr = static_cast<int>(Get(top.far_req_addr, e, 16));
    op.data = static_cast<uint32_t>(Get(top.far_req_wdata, e, 32));
    end.far_ops.push_back(op);
  }
  if (!end.far_ops.empty() && end.far_ops.front().at <= g_cycle) {
    const FarOp op = end.far_ops.front();
    end.far_ops.pop_front();
    const bool mapped = IsMapped(op.addr);
    uint32_t data = 0;
    if (mapped && op.write) end.regs[op.addr] = op.data;
    if (mapped && !op.write) data = RegValue(end, op.addr);
    Set(top.far_rsp_valid, e, 1, 1);
    Set(top.far_rsp_rdata, e, 32, data);
    Set(top.far_rsp_error, e, 1, !mapped);
  }
}

// After the edge: flit arrival, CFG traffic and pulses
void ObserveEnd(int e) {
  Vagd_reconfig_tb& top = *g_top;
  End& end = g_end[e];
  End& far = g_end[1 - e];

  if (Get(top.link_req_done, e, 1)) end.hello_done = true;

  // The flit presented to the far receiver this cycle has now been accepted.
  if (!end.flits.empty() && end.flits.front().arrive <= g_cycle - 1) {
    const Flit flit = end.flits.front();
    end.flits.pop_front();
    const int rx_enable = static_cast<int>(Get(top.rx_stack_enable, 1 - e, 3));
    for (int s = 0; s < kStacks; ++s) {
      if (!flit.messages[s]) continue;
      Check((rx_enable >> s) & 1, "end %d received %d stack %d messages with its receiver disabled (epoch %d)",
            1 - e, flit.messages[s], s, flit.epoch);
      end.in_flight[s] -= flit.messages[s];
      far.buffer[s] += flit.messages[s];
    }
    end.acks.push_back({g_cycle + kAckLatency, flit.seq});
  }

  if (Get(top.sb_rx_valid, e, 1)) {
    const uint64_t msg = GetMsg(top.sb_rx_msg, e);
    if ((msg & 0xF) == kTypeCfgPropose) {
      g_propose_seen[e] = g_cycle;
      ++g_propose_count[e];
    }
    if ((msg & 0xF) == kTypeCfgAccept) g_accept_seen[e] = g_cycle;
    const int type = static_cast<int>(msg & 0xF);
    if (type == kTypeRegRead || type == kTypeRegWrite || type == kTypeRegResp) g_reg_received[e].push_back(type);
  }

  if (Get(top.drain_timeout, e, 1)) {
    ++g_drain_timeouts[e];
    g_drain_timeout_cycle[e] = g_cycle;
  }

  // A transmitter runs the agreed value of the epoch its last flit carried.
  if (Get(top.tx_new_valid, e, 1)) {
    const int epoch = static_cast<int>(Get(top.tx_new_epoch, e, 2));
    auto agreed = g_expected.find(epoch);
    Check(agreed != g_expected.end(), "end %d sent a flit under epoch %d, which no commit produced", e, epoch);
    if (agreed != g_expected.end()) {
      Check(static_cast<int>(Get(top.tx_stack_enable, e, 3)) == agreed->second,
            "end %d transmit enables %llx after a flit of epoch %d, agreed %x", e,
            static_cast<unsigned long long>(Get(top.tx_stack_enable, e, 3)), epoch, agreed->second);
    }
  }
}

void Step() {
  Vagd_reconfig_tb& top = *g_top;
  top.rx_accept = 0;
  for (int e = 0; e < 2; ++e) DriveEnd(e);

  // The link client's ready depends on its valid, so settle before looking at it.
  top.eval();
  for (int e = 0; e < 2; ++e) {
    if (Get(top.link_req_valid, e, 1) && Get(top.link_req_ready, e, 1)) g_end[e].hello_sent = true;
  }
  top.clk = 1;
  top.eval();
  ++g_cycle;
  for (int e = 0; e < 2; ++e) ObserveEnd(e);
  top.clk = 0;
  top.eval();
  top.commit = 0;
}

void Run(int cycles) {
  for (int i = 0; i < cycles; ++i) Step();
}

bool RunUntil(const std::function<bool()>& done, int limit) {
  for (int i = 0; i < limit; ++i) {
    if (done()) return true;
    Step();
  }
  return done();
}

// TEST HELPERS
void Start(const std::string& name, uint64_t seed) {
  g_test = name;
  g_test_failures = 0;
  g_rng.seed(seed);
  Reset();
  Check(RunUntil([] { return g_end[0].hello_done && g_end[1].hello_done; }, 5000), "HELLO exchange did not finish");
  g_top->link_up = 3;
  g_top->tx_active = 3;
  g_link_up = true;
}

void Finish() {
  std::printf("%s %s (%d checks)\n", g_test.c_str(), g_test_failures ? "FAIL" : "pass", g_checks);
}

int Epoch(int e) { return static_cast<int>(Get(g_top->cfg_epoch_status, e, 2)); }
bool Pending(int e) { return Get(g_top->cfg_pending, e, 1); }

void Commit(int e, int value) {
  Set(g_top->shadow_stack_enable, e, 3, value);
  Set(g_top->commit, e, 1, 1);
  Step();
}

void SetLoad(double load) {
  for (End& end : g_end) {
    end.load = {load, load, load};
    end.other_load = load;
  }
}

// Every commit ends with both ends idle on the same epoch and value, and each receiver records
// the seq of the far transmitter's first flit under it.
void ExpectSettled(int epoch, int limit) {
  const bool settled = RunUntil([] { return !Pending(0) && !Pending(1); }, limit);
  Check(settled, "reconfiguration to epoch %d did not finish within %d cycles", epoch, limit);
  const int value = g_expected.count(epoch) ? g_expected[epoch] : -1;
  for (int e = 0; e < 2; ++e) {
    Check(Epoch(e) == epoch, "end %d on epoch %d, expected %d", e, Epoch(e), epoch);
    Check(static_cast<int>(Get(g_top->tx_stack_enable, e, 3)) == value, "end %d transmit enables %d, expected %d",
          e, static_cast<int>(Get(g_top->tx_stack_enable, e, 3)), value);
    Check(static_cast<int>(Get(g_top->rx_stack_enable, e, 3)) == value, "end %d receive enables %d, expected %d",
          e, static_cast<int>(Get(g_top->rx_stack_enable, e, 3)), value);
    Check(static_cast<int>(Get(g_top->quiesce, e, 3)) == (~value & 7), "end %d quiesce %d with enables %d", e,
          static_cast<int>(Get(g_top->quiesce, e, 3)), value);
    auto first = g_end[1 - e].first_seq.find(epoch);
    Check(first != g_end[1 - e].first_seq.end() &&
              static_cast<int>(Get(g_top->switch_seq, e, 10)) == first->second,
          "end %d switch_seq %d, far end's first flit of epoch %d was %d", e,
          static_cast<int>(Get(g_top->switch_seq, e, 10)), epoch,
          first == g_end[1 - e].first_seq.end() ? -1 : first->second);
  }
}

// Stop the traffic and check that every message issued was delivered exactly once.
void DrainAndCount() {
  SetLoad(0.0);
  for (End& end : g_end) end.sink_stall = {};
  const bool empty = RunUntil(
      [] {
        for (const End& end : g_end) {
          for (int s = 0; s < kStacks; ++s) {
            if (end.queue[s] || end.in_flight[s] || end.buffer[s]) return false;
          }
        }
        return true;
      },
      20000);
  Check(empty, "traffic did not drain");
  for (int e = 0; e < 2; ++e) {
    for (int s = 0; s < kStacks; ++s) {
      Check(g_end[e].queue[s] == 0, "end %d holds %d stack %d messages in a closed queue", e, g_end[e].queue[s], s);
      Check(g_end[e].issued[s] == g_end[e].delivered[s], "end %d stack %d: %ld issued, %ld delivered", e, s,
            g_end[e].issued[s], g_end[e].delivered[s]);
    }
  }
}

// RECONFIGURATION TESTS
// A quiet link switches on sequenced empty flits.
void TestQuietSwitch(uint64_t seed) {
  Start("quiet_switch", seed);
  SetLoad(0.0);
  g_expected[1] = 3;
  Commit(0, 3);
  ExpectSettled(1, 20000);
  Check(g_end[0].empty_flits > 0 && g_end[1].empty_flits > 0 && g_end[0].payload_flits == 0 &&
            g_end[1].payload_flits == 0,
        "switch flits were not sequenced empty flits (%d and %d empty)", g_end[0].empty_flits,
        g_end[1].empty_flits);
  const int empties = g_end[0].empty_flits + g_end[1].empty_flits;
  Run(3000);
  Check(g_end[0].empty_flits + g_end[1].empty_flits == empties, "sequenced empty flits continued after the switch");

  g_expected[2] = 7;
  Commit(1, 7);
  ExpectSettled(2, 20000);
  Finish();
}

// Disable and enable each stack from either end while every stack is loaded.
void TestUnderLoad(uint64_t seed) {
  Start("under_load", seed);
  SetLoad(0.3);
  Run(2000);
  const int values[] = {6, 7, 5, 7, 3, 7, 0, 7};
  for (int i = 0; i < 8; ++i) {
    const int epoch = (i + 1) & kEpochMask;
    g_expected[epoch] = values[i];
    Commit(i & 1, values[i]);
    ExpectSettled(epoch, 40000);
    Run(static_cast<int>(500 + g_rng() % 1500));
  }
  DrainAndCount();
  Finish();
}

// The far sink holds stream messages, so the stream disable waits until they are delivered. The
// proposer's own stream messages are among them, so CFG propose waits too.
void TestFarHoldsCredits(uint64_t seed) {
  Start("far_holds_credits", seed);
  SetLoad(0.3);
  Run(500);
  g_end[1].sink_stall[kStackStream] = true;
  Run(1500);
  Check(g_end[1].buffer[kStackStream] > 0, "the far buffer holds no stream message");
  g_expected[1] = 3;
  Commit(0, 3);
  Run(8000);
  Check(Get(g_top->tx_stack_enable, 0, 3) == 7 && Get(g_top->rx_stack_enable, 1, 3) == 7 && Pending(0),
        "stream disabled while the far end held its credits");
  Check(g_propose_count[1] == 0 && (Get(g_top->quiesce, 0, 3) & 4),
        "CFG propose sent, or stream not quiesced, while the far end held stream credits");
  g_end[1].sink_stall[kStackStream] = false;
  ExpectSettled(1, 20000);
  DrainAndCount();
  Finish();
}

// The far end keeps its own AXI and coherence traffic at full rate while this end disables them.
// The far stack stops only when CFG propose quiesces it, so the wait before CFG propose must not
// depend on the far stack.
void TestFarLoad(uint64_t seed) {
  Start("far_load", seed);
  g_end[1].load = {1.0, 1.0, 1.0};
  g_end[1].other_load = 1.0;
  g_end[0].load = {0.3, 0.3, 0.3};
  Run(1000);
  g_expected[1] = 4;
  Commit(0, 4);
  ExpectSettled(1, 30000);
  g_expected[2] = 7;
  Commit(0, 7);
  ExpectSettled(2, 30000);
  DrainAndCount();
  Finish();
}

// Both ends commit in the same cycle. The lower die ID wins, and the other commits again after.
void TestContest(uint64_t seed, bool low_first) {
  Start(low_first ? "contest" : "contest_swapped", seed);
  if (!low_first) g_top->die_id = 9 | (2 << 4);
  SetLoad(0.2);
  g_expected[1] = 3;
  Commit(0, 3);
  ExpectSettled(1, 20000);

  // Neither commit disables, so both propose at once.
  const int winner = low_first ? 0 : 1;
  const int value_of[2] = {7, 3};
  g_expected[2] = value_of[winner];
  g_expected[3] = value_of[1 - winner];
  Set(g_top->shadow_stack_enable, 0, 3, value_of[0]);
  Set(g_top->shadow_stack_enable, 1, 3, value_of[1]);
  g_top->commit = 3;
  Check(RunUntil([] { return g_propose_count[0] >= 1 && g_propose_count[1] >= 2; }, 5000),
        "both proposals did not cross");
  ExpectSettled(3, 60000);
  DrainAndCount();
  Finish();
}

// A commit while one is in flight is held and uses the staged value of the moment it starts.
void TestCommitHeld(uint64_t seed) {
  Start("commit_held", seed);
  SetLoad(0.2);
  g_expected[1] = 3;
  Commit(0, 3);
  Run(50);
  Check(Pending(0), "first commit not pending");
  Commit(0, 6);
  Run(50);
  Set(g_top->shadow_stack_enable, 0, 3, 5);
  g_expected[2] = 5;
  ExpectSettled(2, 60000);
  DrainAndCount();
  Finish();
}

// A commit while the link is not up waits for it.
void TestLinkNotUp(uint64_t seed) {
  Start("link_not_up", seed);
  SetLoad(0.0);
  Set(g_top->link_up, 0, 1, 0);
  g_expected[1] = 6;
  Commit(0, 6);
  Run(4000);
  Check(Pending(0) && g_propose_count[1] == 0 && Epoch(0) == 0, "commit started while the link was not up");
  Set(g_top->link_up, 0, 1, 1);
  ExpectSettled(1, 20000);
  Finish();
}

// A drain that never completes: one interrupt, the disable stays pending, and a link reset clears
// it.
void LinkReset() {
  g_top->cancel = 3;
  Step();
  g_top->cancel = 0;
  g_top->link_flush = 3;
  for (End& end : g_end) {
    end.flits.clear();
    end.acks.clear();
    end.next_seq = 0;
    end.oldest = 0;
    end.first_seq.clear();
    end.last_epoch = 0;
    end.in_flight = {};
  }
  g_expected.clear();
  g_expected[0] = 7;
  Step();
  g_top->link_flush = 0;
}

void ExpectResetState() {
  for (int e = 0; e < 2; ++e) {
    Check(Epoch(e) == 0 && Get(g_top->tx_stack_enable, e, 3) == 7 && Get(g_top->rx_stack_enable, e, 3) == 7 &&
              Get(g_top->quiesce, e, 3) == 0 && !Pending(e),
          "end %d not back at epoch 0 with every stack enabled after the link reset", e);
  }
}

void TestDrainTimeout(uint64_t seed, bool far_end) {
  Start(far_end ? "drain_timeout_far" : "drain_timeout", seed);
  SetLoad(0.0);
  const int stuck = far_end ? 1 : 0;
  if (far_end) {
    g_end[stuck].stack_acks[kStackAxi] = false;
  } else {
    g_end[stuck].manager_busy = true;
  }
  g_expected[1] = 6;
  Commit(0, 6);

  // The proposer times its drain from CFG accept, the far end from CFG propose. The proposer's
  // manager holds only the drain after CFG accept.
  Check(RunUntil([&] { return far_end ? g_propose_count[1] > 0 : g_accept_seen[0] > 0; }, 5000),
        "CFG %s did not arrive", far_end ? "propose" : "accept");
  const uint64_t from = far_end ? g_propose_seen[1] : g_accept_seen[0];
  Run(kDrainTimeout + 3000);
  Check(g_drain_timeouts[stuck] == 1, "end %d raised %d drain timeouts", stuck, g_drain_timeouts[stuck]);
  Check(g_drain_timeouts[1 - stuck] == 0, "end %d raised a drain timeout", 1 - stuck);
  Check(g_drain_timeout_cycle[stuck] >= from + kDrainTimeout - 2 &&
            g_drain_timeout_cycle[stuck] <= from + kDrainTimeout + 4,
        "drain timeout after %lld cycles", static_cast<long long>(g_drain_timeout_cycle[stuck] - from));
  Check(Pending(0) && Epoch(0) == 0 && Get(g_top->tx_stack_enable, 0, 3) == 7 &&
            (Get(g_top->quiesce, stuck, 3) & 1),
        "disable did not stay pending with the stack quiesced");
  Check(g_propose_count[1] == 1, "CFG propose count %d", g_propose_count[1]);
  LinkReset();
  Run(10);
  ExpectResetState();
  g_end[stuck].stack_acks[kStackAxi] = true;
  g_end[stuck].manager_busy = false;
  g_expected[1] = 5;
  Commit(1, 5);
  ExpectSettled(1, 20000);
  Finish();
}

// The stuck end's drain completes in the cycle in which software lowers DRAIN_CFG.timeout below
// the clocks already waited. The completion wins, so no timeout is raised and the disable ends.
void TestDrainDoneAtTimeout(uint64_t seed) {
  Start("drain_done_at_timeout", seed);
  SetLoad(0.0);
  const int stuck = 1;
  g_end[stuck].stack_acks[kStackAxi] = false;
  g_expected[1] = 6;
  Commit(0, 6);
  Check(RunUntil([&] { return g_propose_count[stuck] > 0; }, 5000), "CFG propose did not arrive");
  Run(5000);
  g_end[stuck].stack_acks[kStackAxi] = true;
  Set(g_top->drain_limit, stuck, 24, 1000);
  Step();
  Check(Get(g_top->quiesced, stuck, 3) & 1, "stack not quiesced in the cycle of the lower limit");
  ExpectSettled(1, 20000);
  Check(g_drain_timeouts[0] == 0 && g_drain_timeouts[1] == 0,
        "drain timeouts %d and %d for a drain that completed with the limit", g_drain_timeouts[0],
        g_drain_timeouts[1]);
  Finish();
}

// A drain that completes after drain_timeout still ends the wait, and the disable completes.
void TestDrainAfterTimeout(uint64_t seed) {
  Start("drain_after_timeout", seed);
  SetLoad(0.0);
  const int stuck = 0;
  const int limit = 3000;
  Set(g_top->drain_limit, stuck, 24, limit);
  g_end[stuck].manager_busy = true;
  g_expected[1] = 6;
  Commit(0, 6);
  Check(RunUntil([&] { return g_accept_seen[0] > 0; }, 5000), "CFG accept did not arrive");
  Run(limit + 500);
  Check(g_drain_timeouts[stuck] == 1, "end %d raised %d drain timeouts", stuck, g_drain_timeouts[stuck]);
  Check(Pending(0) && Epoch(0) == 0, "disable did not stay pending after the timeout");
  g_end[stuck].manager_busy = false;
  ExpectSettled(1, 20000);
  Check(g_drain_timeouts[stuck] == 1 && g_drain_timeouts[1 - stuck] == 0, "drain timeouts %d and %d",
        g_drain_timeouts[0], g_drain_timeouts[1]);
  Finish();
}

// Software lowers DRAIN_CFG.timeout below the clocks the stuck end has already waited. The
// timeout comes in the cycle after the new value, once, and the disable stays pending.
void TestDrainTimeoutLowered(uint64_t seed) {
  Start("drain_timeout_lowered", seed);
  SetLoad(0.0);
  const int stuck = 1;
  const int waited = 5000;
  const int lowered = 1000;
  g_end[stuck].stack_acks[kStackAxi] = false;
  g_expected[1] = 6;
  Commit(0, 6);
  Check(RunUntil([&] { return g_propose_count[stuck] > 0; }, 5000), "CFG propose did not arrive");
  Run(waited);
  Check(g_drain_timeouts[stuck] == 0, "drain timeout before the limit was lowered");
  Set(g_top->drain_limit, stuck, 24, lowered);
  const uint64_t written = g_cycle;
  Run(2000);
  Check(g_drain_timeouts[stuck] == 1, "end %d raised %d drain timeouts after the lower limit", stuck,
        g_drain_timeouts[stuck]);
  Check(g_drain_timeouts[stuck] == 0 || g_drain_timeout_cycle[stuck] == written + 1,
        "drain timeout %lld cycles after the lower limit, expected 1",
        static_cast<long long>(g_drain_timeout_cycle[stuck] - written));
  Check(g_drain_timeouts[1 - stuck] == 0, "end %d raised a drain timeout", 1 - stuck);
  Check(Pending(0) && Epoch(0) == 0 && (Get(g_top->quiesce, stuck, 3) & 1),
        "disable did not stay pending with the stack quiesced");
  LinkReset();
  Run(10);
  ExpectResetState();
  Set(g_top->drain_limit, stuck, 24, kDrainTimeout);
  g_end[stuck].stack_acks[kStackAxi] = true;
  g_expected[1] = 5;
  Commit(1, 5);
  ExpectSettled(1, 20000);
  Finish();
}

// A link reset in the middle of a reconfiguration drops it.
void TestLinkReset(uint64_t seed) {
  Start("link_reset", seed);
  SetLoad(0.0);
  g_expected[1] = 3;
  Commit(0, 3);
  Check(RunUntil([] { return g_propose_count[1] > 0; }, 5000), "CFG propose did not arrive");
  Run(static_cast<int>(g_rng() % 40));
  LinkReset();
  Run(5);
  ExpectResetState();
  Run(3000);
  ExpectResetState();
  g_expected[1] = 6;
  Commit(1, 6);
  ExpectSettled(1, 20000);
  Finish();
}

// WAIT BEFORE CFG PROPOSE
// The proposer holds CFG propose of a disable while the far end keeps back a credit of a VC that
// the disabled port sends on, and sends it once the credit is back.
void ExpectProposeHeld(int vc, int epoch) {
  const int stack = StackOfVc(vc);
  const int value = 7 & ~(1 << stack);
  const int proposals = g_propose_count[1];
  g_end[0].held_credits = 1 << vc;
  g_expected[epoch] = value;
  Commit(0, value);
  Run(3000);
  Check(g_propose_count[1] == proposals, "CFG propose sent with a VC %d credit out", vc);
  Check(Pending(0) && Epoch(0) == ((epoch - 1) & kEpochMask) && ((Get(g_top->quiesce, 0, 3) >> stack) & 1),
        "disable of stack %d not waiting quiesced with a VC %d credit out", stack, vc);
  g_end[0].held_credits = 0;
  Check(RunUntil([&] { return g_propose_count[1] > proposals; }, 2000),
        "CFG propose not sent after the VC %d credit returned", vc);
  ExpectSettled(epoch, 20000);
}

void TestProposeCredit(uint64_t seed, const char* name, const std::vector<int>& vcs) {
  Start(name, seed);
  SetLoad(0.2);
  Run(1000);
  int epoch = 0;
  for (int vc : vcs) {
    epoch = (epoch + 1) & kEpochMask;
    ExpectProposeHeld(vc, epoch);
    epoch = (epoch + 1) & kEpochMask;
    g_expected[epoch] = 7;
    Commit(0, 7);
    ExpectSettled(epoch, 20000);
  }
  DrainAndCount();
  Finish();
}

// VC 2 does not hold CFG propose, but it holds the proposer's drain after CFG accept.
void TestProposeSkipsVc2(uint64_t seed) {
  Start("propose_skips_vc2", seed);
  SetLoad(0.2);
  Run(1000);
  g_end[0].held_credits = (1 << 1) | (1 << 2);
  g_expected[1] = 6;
  Commit(0, 6);
  Run(3000);
  Check(g_propose_count[1] == 0, "CFG propose sent with a VC 1 credit out");
  g_end[0].held_credits = 1 << 2;
  Check(RunUntil([] { return g_accept_seen[0] > 0; }, 5000), "CFG accept did not arrive with only VC 2 held");
  Run(3000);
  Check(Pending(0) && Get(g_top->tx_stack_enable, 0, 3) == 7 && (Get(g_top->quiesce, 0, 3) & 1),
        "proposer switched with a VC 2 credit out");
  g_end[0].held_credits = 0;
  ExpectSettled(1, 20000);
  DrainAndCount();
  Finish();
}

// The wait before CFG propose is timed from the commit, and the drain after CFG accept afresh.
// Each raises drain_timeout once.
void TestProposeWaitTimeout(uint64_t seed) {
  Start("propose_wait_timeout", seed);
  SetLoad(0.0);
  const int limit = 3000;
  Set(g_top->drain_limit, 0, 24, limit);
  g_end[0].stack_acks[kStackAxi] = false;
  g_end[0].manager_busy = true;
  g_expected[1] = 6;
  Commit(0, 6);
  const uint64_t committed = g_cycle;
  Run(3 * limit);
  Check(g_drain_timeouts[0] == 1, "end 0 raised %d drain timeouts before CFG propose", g_drain_timeouts[0]);
  Check(g_drain_timeout_cycle[0] >= committed + limit - 2 && g_drain_timeout_cycle[0] <= committed + limit + 4,
        "drain timeout %lld cycles after the commit", static_cast<long long>(g_drain_timeout_cycle[0] - committed));
  Check(g_propose_count[1] == 0 && Pending(0) && (Get(g_top->quiesce, 0, 3) & 1),
        "CFG propose sent, or the disable not waiting quiesced, with the quiesce not acknowledged");

  g_end[0].stack_acks[kStackAxi] = true;
  Check(RunUntil([] { return g_accept_seen[0] > 0; }, 5000), "CFG accept did not arrive");
  const uint64_t accepted = g_accept_seen[0];
  Run(limit + 500);
  Check(g_drain_timeouts[0] == 2, "end 0 raised %d drain timeouts in all", g_drain_timeouts[0]);
  Check(g_drain_timeout_cycle[0] >= accepted + limit - 2 && g_drain_timeout_cycle[0] <= accepted + limit + 4,
        "drain timeout %lld cycles after CFG accept", static_cast<long long>(g_drain_timeout_cycle[0] - accepted));
  Check(Pending(0) && Epoch(0) == 0, "disable did not stay pending after the second timeout");
  g_end[0].manager_busy = false;
  ExpectSettled(1, 20000);
  Check(g_drain_timeouts[0] == 2 && g_drain_timeouts[1] == 0, "drain timeouts %d and %d", g_drain_timeouts[0],
        g_drain_timeouts[1]);
  Finish();
}

// A link reset during the wait drops it, and no CFG propose follows.
void TestProposeWaitLinkReset(uint64_t seed) {
  Start("propose_wait_link_reset", seed);
  SetLoad(0.0);
  g_end[0].held_credits = 1 << 0;
  g_expected[1] = 6;
  Commit(0, 6);
  Run(static_cast<int>(100 + g_rng() % 2000));
  Check(g_propose_count[1] == 0 && Pending(0), "CFG propose sent with a VC 0 credit out");
  LinkReset();
  Run(5);
  ExpectResetState();
  Run(3000);
  ExpectResetState();
  Check(g_propose_count[1] == 0 && g_drain_timeouts[0] == 0, "CFG propose or drain timeout after the link reset");
  g_end[0].held_credits = 0;
  Run(3000);
  Check(g_propose_count[1] == 0, "CFG propose sent after the link reset");
  g_expected[1] = 5;
  Commit(0, 5);
  ExpectSettled(1, 20000);
  Finish();
}

// Both ends commit while end 0 waits to send its CFG propose. The waiting end takes part in the
// contest. As loser it releases its quiesce and takes the far proposal, and it commits again once
// idle, waiting again.
void TestContestWaiting(uint64_t seed, bool waiting_wins) {
  Start(waiting_wins ? "contest_waiting" : "contest_waiting_loses", seed);
  if (!waiting_wins) g_top->die_id = 9 | (2 << 4);
  SetLoad(0.2);
  g_expected[1] = 3;
  Commit(0, 3);
  ExpectSettled(1, 20000);

  const int proposals = g_propose_count[1];
  g_end[0].held_credits = 1 << 0;
  Set(g_top->shadow_stack_enable, 0, 3, 2);
  Set(g_top->shadow_stack_enable, 1, 3, 7);
  g_top->commit = 3;
  Check(RunUntil([] { return g_propose_count[0] >= 1; }, 5000), "end 1's CFG propose did not arrive");
  if (waiting_wins) {
    g_expected[2] = 2;
    g_expected[3] = 7;
    Run(3000);
    Check(Epoch(0) == 1 && Epoch(1) == 1 && Pending(0) && Pending(1) && (Get(g_top->quiesce, 0, 3) & 1),
          "winner not waiting quiesced, or a switch without its proposal");
  } else {
    g_expected[2] = 7;
    g_expected[3] = 2;
    Check(RunUntil([] { return Epoch(0) == 2; }, 5000), "loser did not take the far proposal");
    Check((Get(g_top->quiesce, 0, 3) & 1) == 0, "loser kept its AXI quiesce after taking the far proposal");
    Check(RunUntil([] { return Epoch(1) == 2 && (Get(g_top->quiesce, 0, 3) & 1); }, 20000),
          "loser did not commit again");
    Run(3000);
    Check(Epoch(0) == 2 && Pending(0), "held commit did not wait for the VC 0 credit");
  }
  Check(g_propose_count[1] == proposals, "end 0 sent CFG propose with a VC 0 credit out");
  g_end[0].held_credits = 0;
  ExpectSettled(3, 60000);
  DrainAndCount();
  Finish();
}

// REMOTE ACCESS TESTS
struct Access {
  bool write;
  int addr;
  uint32_t data;
};

struct Result {
  bool done = false;
  bool error = false;
  uint32_t data = 0;
  uint64_t taken = 0;
  uint64_t ended = 0;
  bool timeout = false;
};

// Presents one access at end e and runs until it ends.
Result DoAccess(int e, const Access& access, int limit) {
  Result result;
  Set(g_top->req_valid, e, 1, 1);
  Set(g_top->req_write, e, 1, access.write);
  Set(g_top->req_addr, e, 16, access.addr);
  Set(g_top->req_wdata, e, 32, access.data);
  for (int i = 0; i < limit; ++i) {
    const bool ready = Get(g_top->req_ready, e, 1);
    const uint64_t cycle = g_cycle;
    Step();
    if (ready && Get(g_top->req_valid, e, 1)) {
      result.taken = cycle;  // the cycle of the handshake, before the edge that takes it
      Set(g_top->req_valid, e, 1, 0);
    }
    if (Get(g_top->remote_timeout, e, 1)) result.timeout = true;
    if (Get(g_top->rsp_valid, e, 1)) {
      result.done = true;
      result.ended = g_cycle;
      result.error = Get(g_top->rsp_error, e, 1);
      result.data = static_cast<uint32_t>(Get(g_top->rsp_rdata, e, 32));
      break;
    }
  }
  Set(g_top->req_valid, e, 1, 0);
  return result;
}

void TestRemoteBasic(uint64_t seed) {
  Start("remote_basic", seed);
  std::array<std::map<int, uint32_t>, 2> shadow;  // what each end has written to the far end
  for (int i = 0; i < 24; ++i) {
    const int e = static_cast<int>(g_rng() % 2);
    Access access;
    access.write = g_rng() % 2;
    access.addr = static_cast<int>((g_rng() % 0x500) & ~3);
    access.data = static_cast<uint32_t>(g_rng());
    const Result result = DoAccess(e, access, 20000);
    const bool mapped = IsMapped(access.addr);
    Check(result.done && !result.timeout, "access %d did not end normally", i);
    Check(result.error == !mapped, "access %d to %x: error %d", i, access.addr, result.error);
    if (access.write && mapped) shadow[e][access.addr] = access.data;
    if (!access.write && mapped) {
      auto found = shadow[e].find(access.addr);
      const uint32_t expected = found == shadow[e].end() ? 0x5A000000u ^ static_cast<uint32_t>(access.addr) : found->second;
      Check(result.data == expected, "read %x gave %08x, expected %08x", access.addr, result.data, expected);
    }
    if (access.write || !mapped) Check(result.data == 0, "write or error returned data %08x", result.data);
  }

  // Both directions at once
  Set(g_top->req_valid, 0, 1, 1);
  Set(g_top->req_write, 0, 1, 0);
  Set(g_top->req_addr, 0, 16, 0x10);
  Set(g_top->req_valid, 1, 1, 1);
  Set(g_top->req_write, 1, 1, 0);
  Set(g_top->req_addr, 1, 16, 0x20);
  std::array<bool, 2> ended{};
  std::array<uint32_t, 2> data{};
  for (int i = 0; i < 20000 && !(ended[0] && ended[1]); ++i) {
    std::array<bool, 2> ready = {static_cast<bool>(Get(g_top->req_ready, 0, 1)),
                                 static_cast<bool>(Get(g_top->req_ready, 1, 1))};
    Step();
    for (int e = 0; e < 2; ++e) {
      if (ready[e]) Set(g_top->req_valid, e, 1, 0);
      if (Get(g_top->rsp_valid, e, 1)) {
        ended[e] = true;
        data[e] = static_cast<uint32_t>(Get(g_top->rsp_rdata, e, 32));
        Check(!Get(g_top->rsp_error, e, 1), "crossed access at end %d failed", e);
      }
    }
  }
  Check(ended[0] && ended[1], "crossed accesses did not both end");
  Check(data[0] == RegValue(g_end[1], 0x10) && data[1] == RegValue(g_end[0], 0x20), "crossed accesses read wrong data");
  Finish();
}

// End 0's remote read waits behind its CFG propose while end 1's remote read of end 0 arrives and
// is answered. Once the propose is acknowledged, end 0 must send the response before its read. The
// CFG propose of a disable follows the wait for its stack, so the reads start once it is offered.
void TestRemoteResponseFirst(uint64_t seed) {
  Start("remote_response_first", seed);
  SetLoad(0.0);
  for (int round = 0; round < 4; ++round) {
    const int epoch = round + 1;
    const int value = round % 2 ? 7 : 3;
    g_expected[epoch & kEpochMask] = value;
    g_reg_received = {};
    Commit(0, value);
    Check(RunUntil([] { return Get(g_top->cfg_offer, 0, 1) != 0; }, 2000), "round %d: CFG propose not offered",
          round);
    Run(static_cast<int>(round * 3 + g_rng() % 4));

    const std::array<int, 2> addr = {0x10 + 4 * round, 0x40 + 4 * round};
    for (int e = 0; e < 2; ++e) {
      Set(g_top->req_valid, e, 1, 1);
      Set(g_top->req_write, e, 1, 0);
      Set(g_top->req_addr, e, 16, addr[e]);
    }
    std::array<bool, 2> ended{};
    std::array<bool, 2> failed{};
    std::array<uint32_t, 2> data{};
    for (int i = 0; i < 20000 && !(ended[0] && ended[1]); ++i) {
      const std::array<bool, 2> ready = {static_cast<bool>(Get(g_top->req_ready, 0, 1)),
                                         static_cast<bool>(Get(g_top->req_ready, 1, 1))};
      Step();
      for (int e = 0; e < 2; ++e) {
        if (ready[e]) Set(g_top->req_valid, e, 1, 0);
        if (!ended[e] && Get(g_top->rsp_valid, e, 1)) {
          ended[e] = true;
          failed[e] = Get(g_top->rsp_error, e, 1) || Get(g_top->remote_timeout, e, 1);
          data[e] = static_cast<uint32_t>(Get(g_top->rsp_rdata, e, 32));
        }
      }
    }
    for (int e = 0; e < 2; ++e) {
      Check(ended[e] && !failed[e], "round %d: end %d remote read did not end normally", round, e);
      Check(data[e] == RegValue(g_end[1 - e], addr[e]), "round %d: end %d read %08x, expected %08x", round, e,
            data[e], RegValue(g_end[1 - e], addr[e]));
    }

    std::string order;
    for (int type : g_reg_received[1]) order += " " + std::to_string(type);
    const std::vector<int> expected = {kTypeRegResp, kTypeRegRead};
    Check(g_reg_received[1] == expected, "round %d: end 1 received types%s from end 0, expected 9 7", round,
          order.c_str());
    ExpectSettled(epoch & kEpochMask, 20000);
  }
  Finish();
}

// Both ends set up a remote read in the same cycle with both sidebands idle. The requests are
// taken at once and cross, so each end receives the far request first and sends its response
// only after the ACK of its own request.
void TestRemoteCross(uint64_t seed) {
  Start("remote_cross", seed);
  SetLoad(0.0);
  for (int round = 0; round < 3; ++round) {
    Run(2000 + static_cast<int>(g_rng() % 50));
    g_reg_received = {};
    const std::array<int, 2> addr = {0x20 + 4 * round, 0x60 + 4 * round};
    for (int e = 0; e < 2; ++e) {
      Set(g_top->req_valid, e, 1, 1);
      Set(g_top->req_write, e, 1, 0);
      Set(g_top->req_addr, e, 16, addr[e]);
    }
    std::array<bool, 2> ended{};
    std::array<bool, 2> failed{};
    std::array<uint32_t, 2> data{};
    for (int i = 0; i < 20000 && !(ended[0] && ended[1]); ++i) {
      const std::array<bool, 2> ready = {static_cast<bool>(Get(g_top->req_ready, 0, 1)),
                                         static_cast<bool>(Get(g_top->req_ready, 1, 1))};
      Step();
      for (int e = 0; e < 2; ++e) {
        if (ready[e]) Set(g_top->req_valid, e, 1, 0);
        if (!ended[e] && Get(g_top->rsp_valid, e, 1)) {
          ended[e] = true;
          failed[e] = Get(g_top->rsp_error, e, 1) || Get(g_top->remote_timeout, e, 1);
          data[e] = static_cast<uint32_t>(Get(g_top->rsp_rdata, e, 32));
        }
      }
    }
    const std::vector<int> expected = {kTypeRegRead, kTypeRegResp};
    for (int e = 0; e < 2; ++e) {
      Check(ended[e] && !failed[e], "round %d: end %d remote read did not end normally", round, e);
      Check(data[e] == RegValue(g_end[1 - e], addr[e]), "round %d: end %d read %08x, expected %08x", round, e,
            data[e], RegValue(g_end[1 - e], addr[e]));
      std::string order;
      for (int type : g_reg_received[e]) order += " " + std::to_string(type);
      Check(g_reg_received[e] == expected, "round %d: end %d received types%s, expected 7 9", round, e,
            order.c_str());
    }
  }
  Finish();
}

// A's ACK of B's read response is lost, so B sends the response again one sideband timeout
// later. A's next access, a write, reaches B before that copy. B's answering ended when it
// offered the response, so it serves the write, and its response follows the repeated copy.
void TestRemoteAckLost(uint64_t seed) {
  Start("remote_ack_lost", seed);
  SetLoad(0.0);
  Run(2000);
  g_reg_received = {};
  const int read_addr = 0x24;
  const int write_addr = 0x68;
  const uint32_t write_data = 0xC0DE0000u | static_cast<uint32_t>(g_rng() & 0xFFFF);
  Set(g_top->req_valid, 0, 1, 1);
  Set(g_top->req_write, 0, 1, 0);
  Set(g_top->req_addr, 0, 16, read_addr);
  int accesses = 0;
  uint64_t response_cycle = 0;
  uint64_t uncut_cycle = 0;
  std::array<bool, 2> failed{};
  std::array<uint32_t, 2> data{};
  std::array<uint64_t, 2> ended{};
  for (int i = 0; i < 30000 && accesses < 2; ++i) {
    const bool ready = Get(g_top->req_ready, 0, 1);
    Step();
    if (ready) Set(g_top->req_valid, 0, 1, 0);
    if (response_cycle == 0 && !g_reg_received[0].empty()) {
      response_cycle = g_cycle;
      uncut_cycle = g_cycle + 596;
      Set(g_top->wire_cut, 0, 1, 1);
    }
    if (uncut_cycle != 0 && g_cycle == uncut_cycle) Set(g_top->wire_cut, 0, 1, 0);
    if (Get(g_top->rsp_valid, 0, 1)) {
      failed[accesses] = Get(g_top->rsp_error, 0, 1) || Get(g_top->remote_timeout, 0, 1);
      data[accesses] = static_cast<uint32_t>(Get(g_top->rsp_rdata, 0, 32));
      ended[accesses] = g_cycle;
      ++accesses;
      if (accesses == 1) {
        Set(g_top->req_valid, 0, 1, 1);
        Set(g_top->req_write, 0, 1, 1);
        Set(g_top->req_addr, 0, 16, write_addr);
        Set(g_top->req_wdata, 0, 32, write_data);
      }
    }
  }
  Set(g_top->wire_cut, 0, 1, 0);
  Run(4000);
  Check(accesses == 2, "%d of 2 accesses ended", accesses);
  Check(response_cycle != 0, "no read response reached end 0");
  Check(!failed[0] && data[0] == RegValue(g_end[1], read_addr), "read ended with error %d, data %08x", failed[0],
        data[0]);
  Check(!failed[1], "write ended with PSLVERR");
  Check(g_end[1].regs.count(write_addr) && g_end[1].regs[write_addr] == write_data,
        "write not performed at end 1");
  Check(ended[1] > response_cycle + kSbTimeout, "write ended %lld cycles after the read response, before the repeat",
        static_cast<long long>(ended[1] - response_cycle));
  const std::vector<int> at_far = {kTypeRegRead, kTypeRegWrite};
  const std::vector<int> at_near = {kTypeRegResp, kTypeRegResp};
  Check(g_reg_received[1] == at_far, "end 1 received %d register messages", static_cast<int>(g_reg_received[1].size()));
  Check(g_reg_received[0] == at_near, "end 0 received %d register messages", static_cast<int>(g_reg_received[0].size()));
  Finish();
}

// The far register file never answers: PSLVERR and the interrupt at 4 x timeout, and a late
// answer is not taken by the next access.
void TestRemoteTimeout(uint64_t seed) {
  Start("remote_timeout", seed);
  g_end[1].far_stall = true;
  const Result result = DoAccess(0, {false, 0x40, 0}, 20000);
  Check(result.done && result.error && result.timeout, "stalled access did not time out");
  const long waited = static_cast<long>(result.ended - result.taken);
  Check(waited >= kRemoteTimeout && waited <= kRemoteTimeout + 3, "timeout after %ld cycles, expected %d", waited,
        kRemoteTimeout);
  g_end[1].regs[0x44] = 0x1234;
  g_end[1].far_stall = false;
  const Result next = DoAccess(0, {false, 0x44, 0}, 20000);
  Check(next.done && !next.error && next.data == 0x1234, "access after a timeout read %08x (error %d)", next.data,
        next.error);
  Finish();
}

// A link reset ends an access at once with PSLVERR.
void TestRemoteCancel(uint64_t seed) {
  Start("remote_cancel", seed);
  g_end[1].far_stall = true;
  Set(g_top->req_valid, 0, 1, 1);
  Set(g_top->req_write, 0, 1, 1);
  Set(g_top->req_addr, 0, 16, 0x80);
  Set(g_top->req_wdata, 0, 32, 0xABCD);
  Step();
  Set(g_top->req_valid, 0, 1, 0);
  Run(static_cast<int>(100 + g_rng() % 2000));
  Check(!Get(g_top->rsp_valid, 0, 1), "access ended early");
  g_top->cancel = 3;
  Step();
  g_top->cancel = 0;
  Check(Get(g_top->rsp_valid, 0, 1) && Get(g_top->rsp_error, 0, 1) && !Get(g_top->remote_timeout, 0, 1),
        "cancelled access did not end with an error in the next cycle");
  g_top->link_flush = 3;
  Step();
  g_top->link_flush = 0;
  g_end[1].far_stall = false;
  Run(3000);
  const Result next = DoAccess(0, {false, 0x84, 0}, 20000);
  Check(next.done && !next.error && next.data == RegValue(g_end[1], 0x84), "access after the cancel failed");
  Finish();
}

// With the wire cut the sideband fails before the remote timeout, and the access ends then.
void TestRemoteSbFailed(uint64_t seed) {
  Start("remote_sb_failed", seed);
  g_top->sb_retry_max = 1;
  g_top->wire_cut = 1;
  const Result result = DoAccess(0, {false, 0x10, 0}, 20000);
  Check(Get(g_top->sb_failed, 0, 1), "sideband did not fail");
  Check(result.done && result.error && !result.timeout && result.ended - result.taken < kRemoteTimeout,
        "access did not end with the sideband failure");
  const Result next = DoAccess(0, {true, 0x10, 1}, 100);
  Check(next.done && next.error && next.ended - next.taken == 1, "access after the failure took %lld cycles",
        static_cast<long long>(next.ended - next.taken));
  Finish();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+test=", 6)) only = argv[i] + 6;
  }
  g_top = new Vagd_reconfig_tb;
  struct Entry {
    const char* name;
    std::function<void(uint64_t)> run;
  };
  std::vector<Entry> tests = {
      {"quiet_switch", TestQuietSwitch},
      {"under_load", TestUnderLoad},
      {"far_holds_credits", TestFarHoldsCredits},
      {"far_load", TestFarLoad},
      {"contest", [](uint64_t s) { TestContest(s, true); }},
      {"contest_swapped", [](uint64_t s) { TestContest(s, false); }},
      {"commit_held", TestCommitHeld},
      {"link_not_up", TestLinkNotUp},
      {"drain_timeout", [](uint64_t s) { TestDrainTimeout(s, false); }},
      {"drain_timeout_far", [](uint64_t s) { TestDrainTimeout(s, true); }},
      {"drain_timeout_lowered", TestDrainTimeoutLowered},
      {"drain_done_at_timeout", TestDrainDoneAtTimeout},
      {"drain_after_timeout", TestDrainAfterTimeout},
      {"link_reset", TestLinkReset},
      {"propose_axi_credit", [](uint64_t s) { TestProposeCredit(s, "propose_axi_credit", {0, 1}); }},
      {"propose_coh_stream_credit",
       [](uint64_t s) { TestProposeCredit(s, "propose_coh_stream_credit", {3, 4, 5, 6, 7}); }},
      {"propose_skips_vc2", TestProposeSkipsVc2},
      {"propose_wait_timeout", TestProposeWaitTimeout},
      {"propose_wait_link_reset", TestProposeWaitLinkReset},
      {"contest_waiting", [](uint64_t s) { TestContestWaiting(s, true); }},
      {"contest_waiting_loses", [](uint64_t s) { TestContestWaiting(s, false); }},
      {"remote_basic", TestRemoteBasic},
      {"remote_timeout", TestRemoteTimeout},
      {"remote_cancel", TestRemoteCancel},
      {"remote_sb_failed", TestRemoteSbFailed},
      {"remote_response_first", TestRemoteResponseFirst},
      {"remote_cross", TestRemoteCross},
      {"remote_ack_lost", TestRemoteAckLost},
  };
  int run = 0;
  for (const Entry& test : tests) {
    if (!only.empty() && only != test.name) continue;
    test.run(seed * 7919 + static_cast<uint64_t>(run));
    ++run;
  }
  g_top->final();
  agd_coverage_save(g_top->contextp());
  delete g_top;
  if (run == 0) {
    std::printf("no test named %s\n", only.c_str());
    return 1;
  }
  if (g_failures || g_checks == 0) {
    std::printf("TEST FAILED: %d failures, %d checks\n", g_failures, g_checks);
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
