#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vagd_regs_tb.h"
#include "agd_regs.h"
#include "../coverage/agd_coverage.h"

namespace {

// CONFIGURATION
#ifdef AGD_SMALL
constexpr int kPhysLanes = AGD_PHYS_LANES_SMALL;
constexpr uint32_t kCtrlReset = AGD_CTRL_RESET_SMALL;
constexpr uint32_t kCreditReset = AGD_CREDIT_RESET_SMALL;
constexpr uint32_t kLaneLoMask = AGD_LANE_LO_MASK_SMALL;
constexpr uint32_t kLaneHiMask = AGD_LANE_HI_MASK_SMALL;
#else
constexpr int kPhysLanes = AGD_PHYS_LANES;
constexpr uint32_t kCtrlReset = AGD_CTRL_RESET;
constexpr uint32_t kCreditReset = AGD_CREDIT_RESET;
constexpr uint32_t kLaneLoMask = AGD_LANE_LO_MASK;
constexpr uint32_t kLaneHiMask = AGD_LANE_HI_MASK;
#endif
constexpr int kMaxLanes = 40;
constexpr int kWaitStates = 2;
constexpr int kFarLatency = 2;
constexpr int kEventLatency = 2;

// CHECK REPORTING
std::string g_test;
uint64_t g_cycle = 0;
int g_failures = 0;

void Fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void Fail(const char* fmt, ...) {
  ++g_failures;
  if (g_failures <= 20) {
    std::printf("  FAIL [%s] cycle %llu: ", g_test.c_str(), static_cast<unsigned long long>(g_cycle));
    va_list args;
    va_start(args, fmt);
    std::vprintf(fmt, args);
    va_end(args);
    std::printf("\n");
  }
}

void Expect(bool ok, const char* what) {
  if (!ok) Fail("%s", what);
}

void ExpectEq(uint64_t got, uint64_t want, const char* what) {
  if (got != want) {
    Fail("%s: got 0x%llx, expected 0x%llx", what, static_cast<unsigned long long>(got),
         static_cast<unsigned long long>(want));
  }
}

void SetWide(VlWide<3>& wide, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

uint64_t LaneBit(int lane) { return 1ull << lane; }

// BENCH
struct Access {
  uint32_t data = 0;
  bool error = false;
  int waits = 0;
  uint64_t ready_cycle = 0;
  uint64_t taken_cycle = 0;
};

struct FarRequest {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
};

struct FarResponse {
  uint64_t cycle = 0;
  uint64_t taken_cycle = 0;
  uint32_t data = 0;
  bool error = false;
};

struct RemoteRequest {
  uint64_t cycle = 0;
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vagd_regs_tb(context)) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->paddr = 0;
    top_->pwdata = 0;
    top_->pstrb = 0;
    top_->remote_req_ready = 0;
    top_->remote_rsp_valid = 0;
    top_->remote_rsp_rdata = 0;
    top_->remote_rsp_error = 0;
    top_->far_req_valid = 0;
    top_->far_req_write = 0;
    top_->far_req_addr = 0;
    top_->far_req_wdata = 0;
    status_reset();
    clear_events();
    top_->eval();
  }

  Vagd_regs_tb& top() { return *top_; }
  uint64_t since_reset() const { return g_cycle - reset_cycle_; }

  // Units show these values in reset
  void status_reset() {
    top_->tx_state = 0;
    top_->rx_state = 0;
    top_->link_up = 0;
    top_->down_cause = 0;
    top_->tx_mask = 0;
    top_->tx_width = 0;
    top_->tx_epoch = 0;
    top_->rx_mask = 0;
    top_->rx_width = 0;
    top_->rx_epoch = 0;
    top_->stack_enable = 7;
    top_->cfg_pending = 0;
    top_->cfg_epoch = 0;
    top_->switch_seq = 0;
    top_->lane_failed = 0;
    for (int vc = 0; vc < 8; ++vc) {
      SetWide(top_->credit_advertised, 12 * vc, 12, kCreditReset);
      SetWide(top_->credit_limit, 12 * vc, 12, 0);
    }
  }

  void clear_events() {
    top_->crc_error = 0;
    top_->nak_sent = 0;
    top_->replay_started = 0;
    top_->duplicate = 0;
    top_->retrain = 0;
    top_->retrain_both = 0;
    top_->lost_flits = 0;
    top_->lost_count = 0;
    top_->ack_out_of_window = 0;
    top_->overrun = 0;
    top_->disabled_drop = 0;
    top_->link_down = 0;
    top_->link_down_cause = 0;
    top_->drain_timeout = 0;
    top_->lane_failed_event = 0;
    top_->remote_timeout = 0;
    top_->lane_error = 0;
  }

  // Holds reset for some cycles; the APB setup phase may already be on the bus.
  void reset(int cycles) {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    status_reset();
    clear_events();
    for (int i = 0; i < cycles; ++i) {
      tick();
      Expect(!top_->pready, "pready high in reset");
      Expect(!top_->far_req_ready, "far_req_ready high in reset");
      Expect(!top_->irq, "irq high in reset");
    }
    top_->rst_n = 1;
    top_->eval();
    reset_cycle_ = g_cycle;
  }

  void tick() {
    if (!far_queue_.empty()) {
      top_->far_req_valid = 1;
      top_->far_req_write = far_queue_.front().write;
      top_->far_req_addr = far_queue_.front().addr;
      top_->far_req_wdata = far_queue_.front().data;
    } else {
      top_->far_req_valid = 0;
    }
    top_->remote_req_ready = remote_ready_delay_ == 0;
    top_->remote_rsp_valid = 0;
    if (remote_due_ != 0 && g_cycle >= remote_due_) {
      top_->remote_rsp_valid = 1;
      top_->remote_rsp_rdata = remote_rdata_;
      top_->remote_rsp_error = remote_error_;
      remote_due_ = 0;
    }
    if (before_edge) before_edge();

    top_->clk = 0;
    top_->eval();
    if (!top_->rst_n) {
      top_->clk = 1;
      top_->eval();
      ++g_cycle;
      clear_events();
      return;
    }
    bool far_taken = top_->far_req_valid && top_->far_req_ready;
    if (top_->remote_req_valid) {
      if (top_->remote_req_ready) {
        remote_requests.push_back({g_cycle, top_->remote_req_write != 0,
                                   static_cast<uint16_t>(top_->remote_req_addr), top_->remote_req_wdata});
        remote_due_ = g_cycle + 1 + remote_latency;
      } else {
        --remote_ready_delay_;
      }
    }
    if (top_->sw_retrain) pulses["retrain"].push_back(g_cycle);
    if (top_->poison) pulses["poison"].push_back(g_cycle);
    if (top_->clear_failed) pulses["clear_failed"].push_back(g_cycle);
    if (top_->commit) pulses["commit"].push_back(g_cycle);
    if (top_->far_rsp_valid) {
      FarResponse response;
      response.cycle = g_cycle;
      response.data = top_->far_rsp_rdata;
      response.error = top_->far_rsp_error;
      if (!far_taken_cycles_.empty()) {
        response.taken_cycle = far_taken_cycles_.front();
        far_taken_cycles_.pop_front();
      } else {
        Fail("far response without a request");
      }
      far_responses.push_back(response);
    }

    top_->clk = 1;
    top_->eval();
    if (far_taken) {
      far_taken_cycles_.push_back(g_cycle);
      far_queue_.pop_front();
    }
    ++g_cycle;
    clear_events();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  // One APB transfer. on_access(-1) runs before the setup cycle and on_access(k) before the
  // k-th cycle of the access phase; with setup_done the setup phase was driven in reset.
  Access apb(bool write, uint32_t addr, uint32_t data, uint32_t strb = 0xF,
             const std::function<void(int)>& on_access = nullptr, bool setup_done = false) {
    Access result;
    top_->psel = 1;
    top_->penable = 0;
    top_->pwrite = write;
    top_->paddr = addr;
    top_->pwdata = data;
    top_->pstrb = write ? strb : 0;
    if (!setup_done) {
      if (on_access) on_access(-1);
      tick();
    }
    top_->penable = 1;
    result.taken_cycle = g_cycle;
    for (int k = 0;; ++k) {
      if (on_access) on_access(k);
      top_->clk = 0;
      top_->eval();
      if (top_->pready) {
        result.data = top_->prdata;
        result.error = top_->pslverr;
        result.ready_cycle = g_cycle;
        tick();
        break;
      }
      if (k == 0 && top_->far_req_ready) Fail("far_req_ready high in the cycle an APB access is taken");
      tick();
      ++result.waits;
      if (result.waits > 200000) {
        Fail("APB access to 0x%03x never completed", addr);
        break;
      }
    }
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    return result;
  }

  uint32_t read(uint32_t addr, bool expect_error = false) {
    Access access = apb(false, addr, 0);
    if (access.error != expect_error) Fail("read 0x%03x: PSLVERR %d, expected %d", addr, access.error, expect_error);
    if (!access.error && addr < AGD_REMOTE(0) && access.waits != kWaitStates) {
      Fail("read 0x%03x took %d wait states", addr, access.waits);
    }
    if (access.error && access.data != 0) Fail("read 0x%03x with PSLVERR returned data 0x%08x", addr, access.data);
    return access.data;
  }

  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool expect_error = false) {
    Access access = apb(true, addr, data, strb);
    if (access.error != expect_error) Fail("write 0x%03x: PSLVERR %d, expected %d", addr, access.error, expect_error);
    if (addr < AGD_REMOTE(0) && access.waits != kWaitStates) {
      Fail("write 0x%03x took %d wait states", addr, access.waits);
    }
    if (access.data != 0) Fail("write 0x%03x returned PRDATA 0x%08x", addr, access.data);
  }

  void check(uint32_t addr, uint32_t want, const char* name) {
    uint32_t got = read(addr);
    if (got != want) Fail("%s (0x%03x) reads 0x%08x, expected 0x%08x", name, addr, got, want);
  }

  void far(bool write, uint16_t addr, uint32_t data = 0) { far_queue_.push_back({write, addr, data}); }
  bool far_idle() const { return far_queue_.empty() && far_taken_cycles_.empty(); }

  void remote_answer(uint32_t rdata, bool error) {
    remote_rdata_ = rdata;
    remote_error_ = error;
  }
  void remote_stall(int cycles) { remote_ready_delay_ = cycles; }

  std::function<void()> before_edge;
  std::map<std::string, std::vector<uint64_t>> pulses;
  std::vector<FarResponse> far_responses;
  std::vector<RemoteRequest> remote_requests;
  int remote_latency = 20;

 private:
  std::unique_ptr<Vagd_regs_tb> top_;
  uint64_t reset_cycle_ = 0;
  std::deque<FarRequest> far_queue_;
  std::deque<uint64_t> far_taken_cycles_;
  uint64_t remote_due_ = 0;
  uint32_t remote_rdata_ = 0;
  bool remote_error_ = false;
  int remote_ready_delay_ = 0;
};

// Every field of the control struct at its reset value
void CheckControlsAtReset(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  ExpectEq(top.replay_timeout, AGD_FIELD_GET(AGD_REPLAY_CFG_RESET, AGD_REPLAY_CFG_TIMEOUT), "replay_timeout");
  ExpectEq(top.replay_escalate, AGD_FIELD_GET(AGD_REPLAY_CFG_RESET, AGD_REPLAY_CFG_ESCALATE), "replay_escalate");
  ExpectEq(top.crc_fail_retrain, AGD_FIELD_GET(AGD_REPLAY_CFG_RESET, AGD_REPLAY_CFG_CRC_FAIL_RETRAIN),
           "crc_fail_retrain");
  ExpectEq(top.prbs_test_clocks, AGD_FIELD_GET(AGD_TRAIN_CFG_RESET, AGD_TRAIN_CFG_PRBS_CLOCKS), "prbs_test_clocks");
  ExpectEq(top.lane_err_threshold, AGD_FIELD_GET(AGD_TRAIN_CFG_RESET, AGD_TRAIN_CFG_LANE_THRESHOLD),
           "lane_err_threshold");
  ExpectEq(top.wrr_weight, AGD_WRR_RESET, "wrr_weight");
  ExpectEq(top.fast_cap, AGD_FAST_CAP_RESET, "fast_cap");
  ExpectEq(top.sb_timeout, AGD_FIELD_GET(AGD_SB_CFG_RESET, AGD_SB_CFG_TIMEOUT), "sb_timeout");
  ExpectEq(top.sb_retry_max, AGD_FIELD_GET(AGD_SB_CFG_RESET, AGD_SB_CFG_RETRY_MAX), "sb_retry_max");
  ExpectEq(top.max_width, AGD_FIELD_GET(kCtrlReset, AGD_CTRL_MAX_WIDTH), "max_width");
  ExpectEq(top.lane_disable, 0, "lane_disable");
  ExpectEq(top.loopback, 0, "loopback");
  ExpectEq(top.sw_retrain | top.poison | top.clear_failed | top.commit, 0, "command pulses");
  ExpectEq(top.shadow_stack_enable, AGD_SHADOW_CTRL_RESET, "shadow_stack_enable");
  ExpectEq(top.irq, 0, "irq");
}

void CheckResetValues(Bench& bench) {
  bench.check(AGD_ID, AGD_ID_VALUE, "ID");
  bench.check(AGD_CTRL, kCtrlReset, "CTRL");
  bench.check(AGD_CMD, 0, "CMD");
  bench.check(AGD_STATUS, AGD_STATUS_RESET, "STATUS");
  bench.check(AGD_IRQ_STATUS, AGD_IRQ_STATUS_RESET, "IRQ_STATUS");
  bench.check(AGD_IRQ_ENABLE, AGD_IRQ_ENABLE_RESET, "IRQ_ENABLE");
  bench.check(AGD_REPLAY_CFG, AGD_REPLAY_CFG_RESET, "REPLAY_CFG");
  bench.check(AGD_TRAIN_CFG, AGD_TRAIN_CFG_RESET, "TRAIN_CFG");
  bench.check(AGD_WRR, AGD_WRR_RESET, "WRR");
  bench.check(AGD_FAST_CAP, AGD_FAST_CAP_RESET, "FAST_CAP");
  bench.check(AGD_SB_CFG, AGD_SB_CFG_RESET, "SB_CFG");
  bench.check(AGD_LANE_DISABLE_LO, 0, "LANE_DISABLE_LO");
  bench.check(AGD_LANE_DISABLE_HI, 0, "LANE_DISABLE_HI");
  bench.check(AGD_LANE_FAILED_LO, 0, "LANE_FAILED_LO");
  bench.check(AGD_LANE_FAILED_HI, 0, "LANE_FAILED_HI");
  bench.check(AGD_TX_MAP_LO, 0, "TX_MAP_LO");
  bench.check(AGD_TX_MAP_HI, 0, "TX_MAP_HI");
  bench.check(AGD_RX_MAP_LO, 0, "RX_MAP_LO");
  bench.check(AGD_RX_MAP_HI, 0, "RX_MAP_HI");
  for (uint32_t addr = AGD_CRC_ERRORS; addr <= AGD_OVERRUNS; addr += 4) bench.check(addr, 0, "counter");
  for (int vc = 0; vc < 8; ++vc) bench.check(AGD_CREDIT(vc), kCreditReset, "CREDIT");
  for (int lane = 0; lane < kPhysLanes; ++lane) bench.check(AGD_LANE_ERR(lane), 0, "LANE_ERR");
  for (uint32_t i = 0; i < AGD_ERRLOG_ENTRIES; ++i) {
    bench.check(AGD_ERRLOG_CODE(i), 0, "ERRLOG word 0");
    bench.check(AGD_ERRLOG_TIME(i), 0, "ERRLOG word 1");
  }
  bench.check(AGD_ERRLOG_PTR, 0, "ERRLOG_PTR");
  bench.check(AGD_SHADOW_CTRL, AGD_SHADOW_CTRL_RESET, "SHADOW_CTRL");
  bench.check(AGD_COMMIT, 0, "COMMIT");
  bench.check(AGD_CFG_STATUS, 0, "CFG_STATUS");
  bench.check(AGD_DRAIN_CFG, AGD_DRAIN_CFG_RESET, "DRAIN_CFG");
}

// TESTS
// Reset values, and an access phase in the first cycle after reset
void TestReset(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  for (int round = 0; round < 2; ++round) {
    top.psel = 1;
    top.penable = 0;
    top.pwrite = 0;
    top.paddr = AGD_ID;
    bench.reset(5);
    uint64_t release = g_cycle;
    Expect(!top.far_req_ready, "far_req_ready high in the first cycle after reset");
    CheckControlsAtReset(bench);
    Access first = bench.apb(false, AGD_ID, 0, 0xF, nullptr, true);
    ExpectEq(first.taken_cycle, release, "first access taken in the first cycle after reset");
    ExpectEq(first.ready_cycle, release + kWaitStates, "PREADY of the first access");
    ExpectEq(first.data, AGD_ID_VALUE, "ID in the first access after reset");
    Expect(!first.error, "first access after reset");
    CheckResetValues(bench);

    // Dirty some state before the second reset
    bench.write(AGD_CTRL, 0x110);
    bench.write(AGD_IRQ_ENABLE, 0xFF);
    top.retrain = 1;
    bench.run(4);
    Expect(top.irq, "irq after an enabled event");
  }
}

// Read and write of every RW field, byte strobes, and the commands
void TestAccess(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  bench.reset(3);
  bench.run(2);

  // CTRL: stack_enable is status, max_width ignores 3
  top.stack_enable = 5;
  bench.write(AGD_CTRL, 0xFFFFFFFF);
  uint32_t ctrl_expected = 5 | AGD_FIELD_SET(AGD_FIELD_GET(kCtrlReset, AGD_CTRL_MAX_WIDTH), AGD_CTRL_MAX_WIDTH) |
                           AGD_CTRL_LOOPBACK_MASK;
  bench.check(AGD_CTRL, ctrl_expected, "CTRL after writing all ones");
  ExpectEq(top.loopback, 1, "loopback");
  bench.write(AGD_CTRL, AGD_FIELD_SET(AGD_WIDTH_X16, AGD_CTRL_MAX_WIDTH));
  bench.check(AGD_CTRL, 5 | AGD_FIELD_SET(AGD_WIDTH_X16, AGD_CTRL_MAX_WIDTH), "CTRL max_width x16");
  ExpectEq(top.max_width, AGD_WIDTH_X16, "max_width output");
  ExpectEq(top.loopback, 0, "loopback cleared");
  bench.write(AGD_CTRL, AGD_CTRL_LOOPBACK_MASK, 0x2);
  ExpectEq(top.max_width, AGD_WIDTH_X16, "max_width kept by a byte 1 write");
  ExpectEq(top.loopback, 1, "loopback set by a byte 1 write");

  // Configuration registers with random data and strobes
  struct Field {
    uint32_t addr;
    uint32_t mask;
    uint32_t reset;
  };
  const Field fields[] = {
      {AGD_IRQ_ENABLE, AGD_IRQ_ALL, AGD_IRQ_ENABLE_RESET},
      {AGD_REPLAY_CFG, 0x00FFFFFFu, AGD_REPLAY_CFG_RESET},
      {AGD_TRAIN_CFG, 0xFFFFFFFFu, AGD_TRAIN_CFG_RESET},
      {AGD_WRR, 0xFFFFFFFFu, AGD_WRR_RESET},
      {AGD_FAST_CAP, AGD_FAST_CAP_MASK, AGD_FAST_CAP_RESET},
      {AGD_SB_CFG, 0x000FFFFFu, AGD_SB_CFG_RESET},
      {AGD_LANE_DISABLE_LO, kLaneLoMask, 0},
      {AGD_LANE_DISABLE_HI, kLaneHiMask, 0},
      {AGD_SHADOW_CTRL, AGD_SHADOW_CTRL_STACK_ENABLE_MASK, AGD_SHADOW_CTRL_RESET},
      {AGD_DRAIN_CFG, AGD_DRAIN_CFG_TIMEOUT_MASK, AGD_DRAIN_CFG_RESET},
  };
  std::mt19937 random(7);
  std::map<uint32_t, uint32_t> model;
  for (const Field& field : fields) model[field.addr] = field.reset;
  for (int round = 0; round < 40; ++round) {
    const Field& field = fields[random() % (sizeof(fields) / sizeof(fields[0]))];
    uint32_t data = random();
    uint32_t strb = random() & 0xF;
    uint32_t bytes = 0;
    for (int b = 0; b < 4; ++b) bytes |= ((strb >> b) & 1) ? 0xFFu << (8 * b) : 0;
    bench.write(field.addr, data, strb);
    model[field.addr] = (model[field.addr] & ~(bytes & field.mask)) | (data & bytes & field.mask);
    bench.check(field.addr, model[field.addr], "RW register after a strobed write");
  }

  // Control outputs follow the fields
  ExpectEq(top.replay_timeout, AGD_FIELD_GET(model[AGD_REPLAY_CFG], AGD_REPLAY_CFG_TIMEOUT), "replay_timeout");
  ExpectEq(top.replay_escalate, AGD_FIELD_GET(model[AGD_REPLAY_CFG], AGD_REPLAY_CFG_ESCALATE), "replay_escalate");
  ExpectEq(top.crc_fail_retrain, AGD_FIELD_GET(model[AGD_REPLAY_CFG], AGD_REPLAY_CFG_CRC_FAIL_RETRAIN),
           "crc_fail_retrain");
  ExpectEq(top.prbs_test_clocks, AGD_FIELD_GET(model[AGD_TRAIN_CFG], AGD_TRAIN_CFG_PRBS_CLOCKS), "prbs_test_clocks");
  ExpectEq(top.lane_err_threshold, AGD_FIELD_GET(model[AGD_TRAIN_CFG], AGD_TRAIN_CFG_LANE_THRESHOLD),
           "lane_err_threshold");
  ExpectEq(top.wrr_weight, model[AGD_WRR], "wrr_weight");
  ExpectEq(top.fast_cap, model[AGD_FAST_CAP], "fast_cap");
  ExpectEq(top.sb_timeout, AGD_FIELD_GET(model[AGD_SB_CFG], AGD_SB_CFG_TIMEOUT), "sb_timeout");
  ExpectEq(top.sb_retry_max, AGD_FIELD_GET(model[AGD_SB_CFG], AGD_SB_CFG_RETRY_MAX), "sb_retry_max");
  ExpectEq(top.lane_disable,
           (static_cast<uint64_t>(model[AGD_LANE_DISABLE_HI]) << 32) | model[AGD_LANE_DISABLE_LO], "lane_disable");
  ExpectEq(top.shadow_stack_enable, model[AGD_SHADOW_CTRL], "shadow_stack_enable");

  // A written value reaches the outputs in the PREADY cycle
  uint64_t seen_cycle = 0;
  bench.before_edge = [&] {
    if (seen_cycle == 0 && top.fast_cap == 9) seen_cycle = g_cycle;
  };
  Access fast = bench.apb(true, AGD_FAST_CAP, 9);
  bench.before_edge = nullptr;
  ExpectEq(seen_cycle, fast.ready_cycle, "cycle a write reaches the outputs");

  // Commands pulse once, in the PREADY cycle, only with their strobe
  bench.pulses.clear();
  Access cmd = bench.apb(true, AGD_CMD, AGD_CMD_RETRAIN | AGD_CMD_POISON | AGD_CMD_CLEAR_FAILED);
  Access commit = bench.apb(true, AGD_COMMIT, AGD_COMMIT_GO);
  bench.write(AGD_CMD, 0x7, 0xE);
  bench.write(AGD_COMMIT, 1, 0x0);
  bench.write(AGD_CMD, AGD_CMD_POISON);
  bench.write(AGD_COMMIT, 0x2);
  bench.run(3);
  for (const char* name : {"retrain", "clear_failed", "commit"}) {
    const std::vector<uint64_t>& seen = bench.pulses[name];
    uint64_t want = std::string(name) == "commit" ? commit.ready_cycle : cmd.ready_cycle;
    if (seen.size() != 1 || seen[0] != want) {
      Fail("%s pulsed %zu times, first at %llu, expected once at %llu", name, seen.size(),
           static_cast<unsigned long long>(seen.empty() ? 0 : seen[0]), static_cast<unsigned long long>(want));
    }
  }
  ExpectEq(bench.pulses["poison"].size(), 2, "poison pulses");
  bench.check(AGD_CMD, 0, "CMD reads 0");
  bench.check(AGD_COMMIT, 0, "COMMIT reads 0");

  // Status mirrors
  top.tx_state = 4;
  top.rx_state = 5;
  top.link_up = 1;
  top.down_cause = 0xA;
  top.tx_mask = 0xA5'1234'5678ull;
  top.tx_width = 2;
  top.tx_epoch = 0x9;
  top.rx_mask = 0x3C'8765'4321ull;
  top.rx_width = 1;
  top.rx_epoch = 0x6;
  top.cfg_pending = 1;
  top.cfg_epoch = 3;
  top.switch_seq = 0x2B7;
  top.lane_failed = 0xC3'0000'0011ull;
  for (int vc = 0; vc < 8; ++vc) {
    SetWide(top.credit_advertised, 12 * vc, 12, 0x100u * vc + 0x0AB);
    SetWide(top.credit_limit, 12 * vc, 12, 0xF00u - 0x10u * vc);
  }
  bench.run(1);
  bench.check(AGD_STATUS,
              AGD_FIELD_SET(4, AGD_STATUS_TX_STATE) | AGD_FIELD_SET(5, AGD_STATUS_RX_STATE) |
                  AGD_FIELD_SET(1, AGD_STATUS_LINK_UP) | AGD_FIELD_SET(0xA, AGD_STATUS_DOWN_CAUSE) |
                  AGD_FIELD_SET(2, AGD_STATUS_TX_WIDTH) | AGD_FIELD_SET(1, AGD_STATUS_RX_WIDTH) |
                  AGD_FIELD_SET(9, AGD_STATUS_TX_EPOCH) | AGD_FIELD_SET(6, AGD_STATUS_RX_EPOCH) |
                  AGD_FIELD_SET(3, AGD_STATUS_CFG_EPOCH),
              "STATUS");
  bench.check(AGD_TX_MAP_LO, 0x12345678u, "TX_MAP_LO");
  bench.check(AGD_TX_MAP_HI,
              AGD_FIELD_SET(0xA5, AGD_MAP_HI_MASK) | AGD_FIELD_SET(2, AGD_MAP_HI_WIDTH) |
                  AGD_FIELD_SET(9, AGD_MAP_HI_EPOCH),
              "TX_MAP_HI");
  bench.check(AGD_RX_MAP_LO, 0x87654321u, "RX_MAP_LO");
  bench.check(AGD_RX_MAP_HI,
              AGD_FIELD_SET(0x3C, AGD_MAP_HI_MASK) | AGD_FIELD_SET(1, AGD_MAP_HI_WIDTH) |
                  AGD_FIELD_SET(6, AGD_MAP_HI_EPOCH),
              "RX_MAP_HI");
  bench.check(AGD_LANE_FAILED_LO, 0x11u, "LANE_FAILED_LO");
  bench.check(AGD_LANE_FAILED_HI, 0xC3u, "LANE_FAILED_HI");
  bench.check(AGD_CFG_STATUS,
              AGD_FIELD_SET(1, AGD_CFG_STATUS_PENDING) | AGD_FIELD_SET(3, AGD_CFG_STATUS_EPOCH) |
                  AGD_FIELD_SET(0x2B7, AGD_CFG_STATUS_SWITCH_SEQ),
              "CFG_STATUS");
  for (int vc = 0; vc < 8; ++vc) {
    bench.check(AGD_CREDIT(vc),
                AGD_FIELD_SET(0x100u * vc + 0x0AB, AGD_CREDIT_ADVERTISED) |
                    AGD_FIELD_SET(0xF00u - 0x10u * vc, AGD_CREDIT_LIMIT),
                "CREDIT");
  }
  bench.check(AGD_CTRL | 3u, 5 | AGD_FIELD_SET(AGD_WIDTH_X16, AGD_CTRL_MAX_WIDTH) | AGD_CTRL_LOOPBACK_MASK,
              "CTRL with address bits 1:0 set");
}

// PSLVERR cases, and no change behind them
void TestErrors(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  bench.reset(3);
  std::vector<uint32_t> unmapped = {0x03C,  0x050,  0x05C,  0x0A0,  0x0FC,  0x1FC,  0x284, 0x2FC,
                                    0x310,  0x7FC,  0x1000, 0x1800, 0x8000, 0xFFFC, AGD_LANE_ERR(kPhysLanes)};
  for (uint32_t addr : unmapped) {
    bench.read(addr, true);
    bench.write(addr, 0xFFFFFFFF, 0xF, true);
  }

  // Read-only and clear-on-read registers refuse writes
  top.crc_error = 1;
  bench.run(3);
  std::vector<uint32_t> read_only = {AGD_ID,         AGD_STATUS,        AGD_LANE_FAILED_LO, AGD_LANE_FAILED_HI,
                                     AGD_TX_MAP_LO,  AGD_TX_MAP_HI,     AGD_RX_MAP_LO,      AGD_RX_MAP_HI,
                                     AGD_CRC_ERRORS, AGD_OVERRUNS,      AGD_CREDIT(0),      AGD_CREDIT(7),
                                     AGD_LANE_ERR(0), AGD_ERRLOG_CODE(0), AGD_ERRLOG_TIME(15), AGD_ERRLOG_PTR,
                                     AGD_CFG_STATUS};
  for (uint32_t addr : read_only) bench.write(addr, 0, 0xF, true);
  bench.check(AGD_ID, AGD_ID_VALUE, "ID after a write");
  bench.check(AGD_CRC_ERRORS, 1, "CRC_ERRORS after a refused write");
  bench.check(AGD_CTRL, kCtrlReset, "CTRL after the refused writes");

  // REMOTE write without every strobe is refused and sends nothing
  bench.write(AGD_REMOTE(0x18), 0x1234, 0x3, true);
  bench.write(AGD_REMOTE(0x18), 0x1234, 0x0, true);
  bench.run(30);
  ExpectEq(bench.remote_requests.size(), 0, "remote requests after refused writes");
}

// Counter amounts, clear on read, the clearing-read boundary and saturation
void TestCounters(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  bench.reset(3);

  struct Counter {
    uint32_t addr;
    std::function<void(int)> fire;
    uint32_t amount;
  };
  std::vector<Counter> counters = {
      {AGD_CRC_ERRORS, [&](int) { top.crc_error = 1; }, 1},
      {AGD_NAKS, [&](int) { top.nak_sent = 1; }, 1},
      {AGD_REPLAYS, [&](int) { top.replay_started = 1; }, 1},
      {AGD_DUPLICATES, [&](int) { top.duplicate = 1; }, 1},
      {AGD_RETRAINS, [&](int) { top.retrain = 1; }, 1},
      {AGD_RETRAINS,
       [&](int) {
         top.retrain = 1;
         top.retrain_both = 1;
       },
       2},
      {AGD_LOST_FLITS,
       [&](int) {
         top.lost_flits = 1;
         top.lost_count = 200;
       },
       200},
      {AGD_ACK_OUT_OF_WINDOW, [&](int) { top.ack_out_of_window = 1; }, 1},
      {AGD_OVERRUNS, [&](int) { top.overrun = 0xA7; }, 5},
      {AGD_LANE_ERR(kPhysLanes - 1), [&](int) { top.lane_error = LaneBit(kPhysLanes - 1); }, 1},
  };
  for (const Counter& counter : counters) {
    for (int i = 0; i < 3; ++i) {
      counter.fire(0);
      bench.tick();
      bench.tick();
    }
    bench.run(kEventLatency);
    bench.check(counter.addr, 3 * counter.amount, "counter after three events");
    bench.check(counter.addr, 0, "counter after its clearing read");

    // Event one cycle before the read is taken counts in the read, one in the taken cycle after it
    Access access = bench.apb(false, counter.addr, 0, 0, [&](int k) {
      if (k == 0) counter.fire(0);
    });
    ExpectEq(access.data, 0, "clearing read with an event in its taken cycle");
    bench.run(kEventLatency);
    bench.check(counter.addr, counter.amount, "event of the taken cycle after the clear");

    access = bench.apb(false, counter.addr, 0, 0, [&](int k) {
      if (k == -1) counter.fire(0);
    });
    ExpectEq(access.data, counter.amount, "event of the setup cycle in the read");
    bench.check(counter.addr, 0, "counter after the read");
  }

  // Other lanes untouched, a lane counts only its own errors
  top.lane_error = LaneBit(0) | LaneBit(3);
  bench.tick();
  bench.run(kEventLatency);
  bench.check(AGD_LANE_ERR(0), 1, "LANE_ERR[0]");
  bench.check(AGD_LANE_ERR(1), 0, "LANE_ERR[1]");
  bench.check(AGD_LANE_ERR(3), 1, "LANE_ERR[3]");

  // LANE_ERR saturates at 16 bits
  bench.before_edge = [&] { top.lane_error = LaneBit(2); };
  bench.run(AGD_LANE_ERR_MAX + 40);
  bench.before_edge = nullptr;
  bench.run(kEventLatency);
  bench.check(AGD_LANE_ERR(2), AGD_LANE_ERR_MAX, "LANE_ERR saturated");
  bench.check(AGD_LANE_ERR(2), 0, "LANE_ERR after the clear");

  // LOST_FLITS keeps adding at 255 per event without wrapping
  for (int i = 0; i < 300; ++i) {
    top.lost_flits = 1;
    top.lost_count = 255;
    bench.tick();
  }
  bench.run(kEventLatency);
  bench.check(AGD_LOST_FLITS, 300u * 255u, "LOST_FLITS sum");
}

// An event counter saturates at 32 bits. LOST_FLITS takes 255 a cycle, so it gets there in about
// 16.8 million cycles.
void TestCounterSaturate(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  bench.reset(3);
  const uint64_t full = 0xFFFFFFFFull;
  const int events = static_cast<int>(full / 255) + 1000;
  bench.before_edge = [&] {
    top.lost_flits = 1;
    top.lost_count = 255;
  };
  bench.run(events);
  bench.before_edge = nullptr;
  bench.run(kEventLatency);
  bench.check(AGD_LOST_FLITS, static_cast<uint32_t>(full), "LOST_FLITS saturated");
  bench.check(AGD_LOST_FLITS, 0, "LOST_FLITS after the clear");
  bench.check(AGD_CRC_ERRORS, 0, "CRC_ERRORS beside LOST_FLITS");
}

// Event to bit mapping, enable, W1C with strobes, and the clearing-write boundary
void TestIrq(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  bench.reset(3);
  const std::vector<std::pair<uint32_t, std::function<void()>>> sources = {
      {AGD_IRQ_LINK_DOWN, [&] { top.link_down = 1; }},
      {AGD_IRQ_RETRAIN, [&] { top.retrain = 1; }},
      {AGD_IRQ_OVERRUN, [&] { top.overrun = 0x80; }},
      {AGD_IRQ_DISABLED_DROP, [&] { top.disabled_drop = 0x01; }},
      {AGD_IRQ_LOST_FLITS,
       [&] {
         top.lost_flits = 1;
         top.lost_count = 1;
       }},
      {AGD_IRQ_DRAIN_TIMEOUT, [&] { top.drain_timeout = 1; }},
      {AGD_IRQ_LANE_FAILED, [&] { top.lane_failed_event = LaneBit(kPhysLanes - 1); }},
      {AGD_IRQ_REMOTE_TIMEOUT, [&] { top.remote_timeout = 1; }},
  };
  for (const auto& source : sources) {
    source.second();
    bench.tick();
    Expect(!top.irq, "irq one cycle after the event");
    bench.tick();
    Expect(!top.irq, "irq with the bit disabled");
    bench.check(AGD_IRQ_STATUS, source.first, "IRQ_STATUS bit of the event");
    bench.write(AGD_IRQ_STATUS, source.first);
    bench.check(AGD_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
  }

  // Enabled bit: irq rises with the bit, two cycles after the event
  bench.write(AGD_IRQ_ENABLE, AGD_IRQ_RETRAIN | AGD_IRQ_LANE_FAILED);
  top.drain_timeout = 1;
  bench.run(4);
  Expect(!top.irq, "irq for a disabled bit");
  top.retrain = 1;
  bench.tick();
  Expect(!top.irq, "irq one cycle after an enabled event");
  bench.tick();
  Expect(top.irq, "irq two cycles after an enabled event");
  bench.check(AGD_IRQ_STATUS, AGD_IRQ_RETRAIN | AGD_IRQ_DRAIN_TIMEOUT, "IRQ_STATUS with two bits");

  // A W1C without the byte 0 strobe clears nothing
  bench.write(AGD_IRQ_STATUS, 0xFF, 0xE);
  bench.check(AGD_IRQ_STATUS, AGD_IRQ_RETRAIN | AGD_IRQ_DRAIN_TIMEOUT, "IRQ_STATUS after a strobe-less W1C");
  bench.write(AGD_IRQ_STATUS, AGD_IRQ_RETRAIN);
  bench.run(1);
  Expect(!top.irq, "irq after its bit was cleared");
  bench.check(AGD_IRQ_STATUS, AGD_IRQ_DRAIN_TIMEOUT, "IRQ_STATUS after clearing one bit");

  // Event in the taken cycle of the clearing write survives it, one in the setup cycle does not
  top.lane_failed_event = LaneBit(2);
  bench.run(1 + kEventLatency);
  bench.apb(true, AGD_IRQ_STATUS, AGD_IRQ_ALL, 0xF, [&](int k) {
    if (k == 0) top.lane_failed_event = LaneBit(0);
  });
  bench.run(kEventLatency);
  bench.check(AGD_IRQ_STATUS, AGD_IRQ_LANE_FAILED, "bit set in the taken cycle of the W1C");
  Expect(top.irq, "irq after the surviving event");
  bench.apb(true, AGD_IRQ_STATUS, AGD_IRQ_ALL, 0xF, [&](int k) {
    if (k == -1) top.lane_failed_event = LaneBit(1);
  });
  bench.check(AGD_IRQ_STATUS, 0, "bit set in the setup cycle of the W1C");
  bench.run(1);
  Expect(!top.irq, "irq after the last clear");
}

struct Entry {
  uint32_t code;
  uint32_t vc;
  uint32_t lane;
  uint32_t detail;
};

void CheckEntry(Bench& bench, uint32_t index, const Entry& want, uint64_t time, const char* what) {
  uint32_t word = bench.read(AGD_ERRLOG_CODE(index));
  uint32_t want_word = AGD_FIELD_SET(want.code, AGD_ERRLOG_CODE) | AGD_FIELD_SET(want.vc, AGD_ERRLOG_VC) |
                       AGD_FIELD_SET(want.lane, AGD_ERRLOG_LANE) | AGD_FIELD_SET(want.detail, AGD_ERRLOG_DETAIL);
  if (word != want_word) Fail("%s: ERRLOG[%u] word 0 is 0x%08x, expected 0x%08x", what, index, word, want_word);
  uint32_t stamp = bench.read(AGD_ERRLOG_TIME(index));
  if (stamp != static_cast<uint32_t>(time)) {
    Fail("%s: ERRLOG[%u] timestamp %u, expected %llu", what, index, stamp, static_cast<unsigned long long>(time));
  }
}

// Codes, fields, timestamps, the order of waiting events, merging and wrap
void TestErrlog(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  bench.reset(3);
  uint32_t next = 0;

  // One event at a time
  struct Single {
    std::function<void()> fire;
    Entry entry;
  };
  top.down_cause = AGD_DOWN_SIDEBAND;
  const std::vector<Single> singles = {
      {[&] { top.overrun = 0x40; }, {AGD_ERR_OVERRUN, 6, 0, 0}},
      {[&] { top.disabled_drop = 0x08; }, {AGD_ERR_DISABLED_DROP, 3, 0, 0}},
      {[&] {
         top.link_down = 1;
         top.link_down_cause = AGD_DOWN_SIDEBAND;
       },
       {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_SIDEBAND}},
      {[&] { top.retrain = 1; }, {AGD_ERR_RETRAIN, 0, 0, 0}},
      {[&] {
         top.lost_flits = 1;
         top.lost_count = 77;
       },
       {AGD_ERR_LOST_FLITS, 0, 0, 77}},
      {[&] { top.drain_timeout = 1; }, {AGD_ERR_DRAIN_TIMEOUT, 0, 0, 0}},
      {[&] { top.lane_failed_event = LaneBit(kPhysLanes - 1); },
       {AGD_ERR_LANE_FAILED, 0, static_cast<uint32_t>(kPhysLanes - 1), 0}},
      {[&] { top.remote_timeout = 1; }, {AGD_ERR_REMOTE_TIMEOUT, 0, 0, 0}},
  };
  for (const Single& single : singles) {
    bench.run(5);
    uint64_t event_time = bench.since_reset();
    single.fire();
    bench.tick();
    bench.run(3);
    CheckEntry(bench, next, single.entry, event_time + kEventLatency, "single event");
    next++;
    bench.check(AGD_ERRLOG_PTR, next, "ERRLOG_PTR");
  }

  // Events of one cycle are written lowest code first, then lowest VC or lane
  bench.run(3);
  uint64_t burst_time = bench.since_reset();
  top.overrun = 0x22;
  top.lane_failed_event = LaneBit(0) | LaneBit(4);
  top.link_down = 1;
  top.link_down_cause = AGD_DOWN_FEW_LANES;
  top.down_cause = AGD_DOWN_FEW_LANES;
  top.lost_flits = 1;
  top.lost_count = 200;
  bench.tick();
  top.lost_flits = 1;  // merges into the waiting lost-flits entry, saturating
  top.lost_count = 100;
  bench.tick();
  bench.run(10);
  const std::vector<Entry> burst = {
      {AGD_ERR_OVERRUN, 1, 0, 0},
      {AGD_ERR_OVERRUN, 5, 0, 0},
      {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_FEW_LANES},
      {AGD_ERR_LOST_FLITS, 0, 0, 255},
      {AGD_ERR_LANE_FAILED, 0, 0, 0},
      {AGD_ERR_LANE_FAILED, 0, 4, 0},
  };
  for (size_t i = 0; i < burst.size(); ++i) {
    CheckEntry(bench, next % AGD_ERRLOG_ENTRIES, burst[i], burst_time + kEventLatency + i, "burst");
    next++;
  }
  bench.check(AGD_ERRLOG_PTR, next % AGD_ERRLOG_ENTRIES, "ERRLOG_PTR after the burst");

  // Wrap the ring
  while (next < AGD_ERRLOG_ENTRIES + 3) {
    top.retrain = 1;
    bench.tick();
    bench.tick();
    next++;
  }
  bench.run(4);
  bench.check(AGD_ERRLOG_PTR, AGD_ERRLOG_PTR_WRAPPED_MASK | (next % AGD_ERRLOG_ENTRIES), "ERRLOG_PTR wrapped");
  for (uint32_t index : {0u, 2u}) {
    uint32_t word = bench.read(AGD_ERRLOG_CODE(index));
    ExpectEq(AGD_FIELD_GET(word, AGD_ERRLOG_CODE), AGD_ERR_RETRAIN, "entry overwritten after the wrap");
  }
  uint32_t oldest = bench.read(AGD_ERRLOG_CODE(next % AGD_ERRLOG_ENTRIES));
  ExpectEq(AGD_FIELD_GET(oldest, AGD_ERRLOG_CODE), AGD_ERR_RETRAIN, "oldest entry after the wrap");
}

// Each direction entering LINK_DOWN sets the interrupt and writes its own entry with the cause it
// entered with, while STATUS keeps the first cause
void TestDownEvents(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  bench.reset(3);
  constexpr int kReceive = 1;
  constexpr int kTransmit = 2;
  uint32_t next = 0;

  auto fire = [&](int directions, uint32_t cause) {
    top.link_down = directions;
    top.link_down_cause = cause;
    bench.tick();
  };
  auto expect_irq = [&](const char* what) {
    bench.check(AGD_IRQ_STATUS, AGD_IRQ_LINK_DOWN, what);
    bench.write(AGD_IRQ_STATUS, AGD_IRQ_ALL);
    bench.check(AGD_IRQ_STATUS, 0, "IRQ_STATUS after the clear");
  };

  // In sequence: the receive direction for lack of lanes, later the transmit direction for a
  // failed sideband
  top.down_cause = AGD_DOWN_FEW_LANES;
  bench.run(5);
  uint64_t time = bench.since_reset();
  fire(kReceive, AGD_DOWN_FEW_LANES);
  bench.run(3);
  CheckEntry(bench, next++, {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_FEW_LANES}, time + kEventLatency,
             "receive direction down");
  expect_irq("IRQ_STATUS after the receive direction");
  bench.run(20);
  time = bench.since_reset();
  fire(kTransmit, AGD_DOWN_SIDEBAND);
  bench.run(3);
  CheckEntry(bench, next++, {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_SIDEBAND}, time + kEventLatency,
             "transmit direction down after the receive direction");
  expect_irq("IRQ_STATUS after the transmit direction");
  bench.check(AGD_ERRLOG_PTR, next, "ERRLOG_PTR after two directions in sequence");

  // In consecutive cycles, each with its own cause
  bench.run(5);
  time = bench.since_reset();
  fire(kReceive, AGD_DOWN_FEW_LANES);
  fire(kTransmit, AGD_DOWN_SIDEBAND);
  bench.run(4);
  CheckEntry(bench, next++, {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_FEW_LANES}, time + kEventLatency,
             "receive direction, one cycle ahead");
  CheckEntry(bench, next++, {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_SIDEBAND}, time + kEventLatency + 1,
             "transmit direction, one cycle behind");
  expect_irq("IRQ_STATUS after consecutive cycles");

  // In the same cycle: two entries, receive direction first, both with the shared cause
  top.down_cause = AGD_DOWN_PARAM_MISMATCH;
  bench.run(5);
  time = bench.since_reset();
  fire(kReceive | kTransmit, AGD_DOWN_PARAM_MISMATCH);
  bench.run(4);
  CheckEntry(bench, next++, {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_PARAM_MISMATCH}, time + kEventLatency,
             "both directions, first entry");
  CheckEntry(bench, next++, {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_PARAM_MISMATCH}, time + kEventLatency + 1,
             "both directions, second entry");
  expect_irq("IRQ_STATUS after both directions");

  // Behind a waiting overrun, both in the same cycle again, with the cause of a failed sideband
  bench.run(5);
  time = bench.since_reset();
  top.overrun = 0x01;
  fire(kReceive | kTransmit, AGD_DOWN_SIDEBAND);
  bench.run(5);
  CheckEntry(bench, next++, {AGD_ERR_OVERRUN, 0, 0, 0}, time + kEventLatency, "overrun ahead");
  CheckEntry(bench, next++, {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_SIDEBAND}, time + kEventLatency + 1,
             "both directions behind an overrun, first entry");
  CheckEntry(bench, next++, {AGD_ERR_LINK_DOWN, 0, 0, AGD_DOWN_SIDEBAND}, time + kEventLatency + 2,
             "both directions behind an overrun, second entry");
  bench.check(AGD_ERRLOG_PTR, next, "ERRLOG_PTR after every LINK_DOWN entry");
}

// The REMOTE window, far accesses served meanwhile, and APB first on a shared cycle
void TestRemote(Bench& bench) {
  Vagd_regs_tb& top = bench.top();
  bench.reset(3);
  bench.run(2);

  // Remote read
  bench.remote_answer(0xCAFE0001, false);
  Access read = bench.apb(false, AGD_REMOTE(0x0C), 0);
  ExpectEq(bench.remote_requests.size(), 1, "remote requests after a read");
  if (!bench.remote_requests.empty()) {
    const RemoteRequest& request = bench.remote_requests.back();
    ExpectEq(request.write, 0, "remote read is a read");
    ExpectEq(request.addr, 0x0C, "remote read address");
    ExpectEq(request.cycle, read.taken_cycle, "remote read handed over in the cycle APB takes it");
    ExpectEq(read.ready_cycle, request.cycle + 1 + bench.remote_latency + 1, "PREADY the cycle after the answer");
  }
  ExpectEq(read.data, 0xCAFE0001, "remote read data");
  Expect(!read.error, "remote read error");

  // Remote write with a stalled request and an error answer; far accesses go on meanwhile
  bench.remote_stall(6);
  bench.remote_answer(0x12345678, true);
  bench.far(true, AGD_IRQ_ENABLE, 0x5A);
  bench.far(false, AGD_IRQ_ENABLE);
  bench.far(false, AGD_ID);
  bench.far(false, AGD_REMOTE(0x10));
  bench.far(true, AGD_ID, 1);
  bench.far(false, 0x03C);
  Access write = bench.apb(true, AGD_REMOTE(0x7FC) | 3u, 0xDEADBEEF);
  ExpectEq(bench.remote_requests.size(), 2, "remote requests after a write");
  if (bench.remote_requests.size() == 2) {
    const RemoteRequest& request = bench.remote_requests.back();
    ExpectEq(request.write, 1, "remote write is a write");
    ExpectEq(request.addr, 0x7FC, "remote write address");
    ExpectEq(request.data, 0xDEADBEEF, "remote write data");
    ExpectEq(request.cycle, write.taken_cycle + 6, "stalled remote write taken when the controller is ready");
  }
  Expect(write.error, "remote write answered with error");
  ExpectEq(write.data, 0, "PRDATA of a failed remote write");
  Expect(bench.far_idle(), "far requests all served while APB waited");
  const std::vector<std::pair<uint32_t, bool>> far_expected = {
      {0, false}, {0x5A, false}, {AGD_ID_VALUE, false}, {0, true}, {0, true}, {0, true}};
  ExpectEq(bench.far_responses.size(), far_expected.size(), "far responses");
  for (size_t i = 0; i < bench.far_responses.size() && i < far_expected.size(); ++i) {
    const FarResponse& response = bench.far_responses[i];
    ExpectEq(response.data, far_expected[i].first, "far response data");
    ExpectEq(response.error, far_expected[i].second, "far response error");
    ExpectEq(response.cycle - response.taken_cycle, kFarLatency, "far response latency");
  }
  bench.check(AGD_IRQ_ENABLE, 0x5A, "IRQ_ENABLE written from the far end");

  // An access that the controller ends in the cycle after it takes it, as on a failed sideband,
  // takes the wait states of a local access
  int latency = bench.remote_latency;
  bench.remote_latency = 0;
  bench.remote_answer(0, true);
  Access refused = bench.apb(false, AGD_REMOTE(0x0C), 0);
  Expect(refused.error, "remote read ended at once without PSLVERR");
  ExpectEq(refused.waits, kWaitStates, "wait states of a remote read ended at once");
  bench.remote_latency = latency;

  // Far read clears a counter
  top.nak_sent = 1;
  bench.run(4);
  bench.far(false, AGD_NAKS);
  bench.run(5);
  ExpectEq(bench.far_responses.back().data, 1, "far read of NAKS");
  bench.check(AGD_NAKS, 0, "NAKS after the far read");

  // Far write offered in the cycle the APB write is taken goes second
  bench.far_responses.clear();
  bench.apb(true, AGD_LANE_DISABLE_LO, 0x1, 0xF, [&](int k) {
    if (k == 0) bench.far(true, AGD_LANE_DISABLE_LO, 0x2);
  });
  bench.run(4);
  ExpectEq(bench.far_responses.size(), 1, "far write answered");
  bench.check(AGD_LANE_DISABLE_LO, 0x2, "far write ordered after the APB write");
  ExpectEq(top.lane_disable, 0x2, "lane_disable after both writes");

  // Far requests back to back are taken every cycle
  bench.far_responses.clear();
  for (int i = 0; i < 6; ++i) bench.far(false, AGD_ID);
  bench.run(10);
  ExpectEq(bench.far_responses.size(), 6, "back-to-back far responses");
  for (size_t i = 1; i < bench.far_responses.size(); ++i) {
    ExpectEq(bench.far_responses[i].cycle - bench.far_responses[i - 1].cycle, 1, "far response spacing");
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* test_arg = context->commandArgsPlusMatch("test=");
  std::string test = (test_arg && *test_arg) ? std::string(test_arg).substr(6) : "";

  const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"reset", TestReset},   {"access", TestAccess}, {"errors", TestErrors},
      {"counters", TestCounters}, {"irq", TestIrq},       {"errlog", TestErrlog},
      {"remote", TestRemote},     {"counter_saturate", TestCounterSaturate},
      {"down_events", TestDownEvents},
  };
  auto found = tests.find(test);
  if (found == tests.end()) {
    std::printf("TEST FAILED: unknown test '%s'\n", test.c_str());
    return 1;
  }
  g_test = test;
  Bench bench(context.get());
  found->second(bench);
  bench.run(5);
  bench.top().final();
  agd_coverage_save(context.get());
  if (g_failures != 0) {
    std::printf("TEST FAILED: %d failures\n", g_failures);
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
