#include <algorithm>
#include <array>
#include <functional>
#include <memory>
#include <cstdio>
#include <string>
#include <vector>

#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_regs.h"

using namespace agd;

namespace {

constexpr int kStream = 4;
constexpr uint64_t kBringUpCycles = 60000;
constexpr uint64_t kSwitchTimeout = 30000;
constexpr bool kSmall = kNumLanes == kSmallConfig.num_lanes;
constexpr int kStallTarget = 64;

// REGISTER ADDRESSES
namespace reg {
constexpr uint32_t kId = AGD_ID;
constexpr uint32_t kCtrl = AGD_CTRL;
constexpr uint32_t kCmd = AGD_CMD;
constexpr uint32_t kStatus = AGD_STATUS;
constexpr uint32_t kIrqStatus = AGD_IRQ_STATUS;
constexpr uint32_t kIrqEnable = AGD_IRQ_ENABLE;
constexpr uint32_t kTrainCfg = AGD_TRAIN_CFG;
constexpr uint32_t kWrr = AGD_WRR;
constexpr uint32_t kFastCap = AGD_FAST_CAP;
constexpr uint32_t kLaneDisableLo = AGD_LANE_DISABLE_LO;
constexpr uint32_t kLaneFailedLo = AGD_LANE_FAILED_LO;
constexpr uint32_t kLaneFailedHi = AGD_LANE_FAILED_HI;
constexpr uint32_t kCrcErrors = AGD_CRC_ERRORS;
constexpr uint32_t kNaks = AGD_NAKS;
constexpr uint32_t kReplays = AGD_REPLAYS;
constexpr uint32_t kRetrains = AGD_RETRAINS;
constexpr uint32_t kLostFlits = AGD_LOST_FLITS;
constexpr uint32_t kLaneErr0 = AGD_LANE_ERR(0);
constexpr uint32_t kErrlog0 = AGD_ERRLOG_CODE(0);
constexpr uint32_t kErrlogPtr = AGD_ERRLOG_PTR;
constexpr uint32_t kShadowCtrl = AGD_SHADOW_CTRL;
constexpr uint32_t kCommit = AGD_COMMIT;
constexpr uint32_t kCfgStatus = AGD_CFG_STATUS;
constexpr uint32_t kDrainCfg = AGD_DRAIN_CFG;
}  // namespace reg

constexpr uint32_t kLogRetrain = 4;
constexpr uint32_t kLogDrainTimeout = 6;
constexpr uint32_t kLogRemoteTimeout = 8;
constexpr uint32_t kCtrlStackEnable = 0x7;
constexpr uint32_t kRemoteTimeout = 4 * 1600;  // 4 x SB_CFG.timeout at reset
constexpr uint64_t kTwoFrames = 2 * 592;        // sideband frames, clocks
constexpr uint64_t kSixSlots = 6 * 600;

constexpr uint32_t kMaxWidthShift = 4;
constexpr uint32_t kMaxWidthMask = 0x3u << kMaxWidthShift;
constexpr uint32_t kWidthCode[3] = {8, 16, 32};  // max_width and map width codes 0, 1, 2

const char* const kStackNames[3] = {"axi", "coh", "stream"};

int result(Bench& bench, const char* name) { return bench.finish(name); }

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

void all_sources(Bench& bench, bool enabled, double gap) {
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) {
      bench.source(end, port).enabled = enabled;
      bench.source(end, port).gap = gap;
    }
  }
}

// Stack enables apply to every port of the stack; the bench drives no AXI traffic
void stack_sources(Bench& bench, uint32_t enable) {
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) {
      bench.source(end, port).enabled = (enable >> stack_of_vc(port_vc(port))) & 1u;
    }
  }
}

CfgStatus cfg_status(ApbPort& port) { return CfgStatus::decode(port.read_ok(reg::kCfgStatus)); }

// Polls CFG_STATUS at both ends until neither has a reconfiguration pending
bool wait_switched(Bench& bench, ApbPair& apb, uint64_t timeout) {
  uint64_t start = bench.time();
  while (bench.time() - start < timeout) {
    if (!cfg_status(apb[0]).pending && !cfg_status(apb[1]).pending) return true;
    bench.run(16);
  }
  return false;
}

void commit(ApbPair& apb, StackTracker& tracker, int end, uint32_t enable) {
  tracker.expect_commit(enable);
  apb[end].write_ok(reg::kShadowCtrl, enable);
  apb[end].write_ok(reg::kCommit, 1);
}

bool commit_and_wait(Bench& bench, ApbPair& apb, StackTracker& tracker, int end, uint32_t enable) {
  size_t before = tracker.switches(end);
  commit(apb, tracker, end, enable);
  bool done =
      bench.run_until([&] { return tracker.switches(0) > before && tracker.switches(1) > before; }, kSwitchTimeout) &&
      wait_switched(bench, apb, kSwitchTimeout);
  if (!done) {
    bench.report().error(bench.time(), "commit of stack enables %x at end %d did not switch both ends in %llu cycles",
                         enable, end, static_cast<unsigned long long>(kSwitchTimeout));
  }
  return done;
}

// A map on the lowest usable physical lanes, the excluded ones left out
void check_map(Bench& bench, int transmitter, int width, const std::vector<int>& excluded) {
  const LaneMap& map = bench.monitor(transmitter).map();
  uint64_t expected = 0;
  int taken = 0;
  for (int p = 0; p < kPhysLanes && taken < width; p++) {
    if (std::find(excluded.begin(), excluded.end(), p) != excluded.end()) continue;
    expected |= 1ull << p;
    taken++;
  }
  if (map.width != width || map.mask != expected) {
    bench.report().error(bench.time(), "end %d transmits x%d on %010llx, expected x%d on %010llx", transmitter,
                         map.width, static_cast<unsigned long long>(map.mask), width,
                         static_cast<unsigned long long>(expected));
  }
}

// REGISTER MAP
// Values written to the RW registers keep the link usable while they stand
struct Pattern {
  const char* name;
  uint32_t first;
  uint32_t second;
};

const Pattern kPatterns[] = {
    {"CTRL", 0x00000117u, 0x00000027u},     {"IRQ_ENABLE", 0xa5, 0x5a},
    {"REPLAY_CFG", 0x00a5f00fu, 0x005a0ff0u}, {"TRAIN_CFG", 0xa5a55a5au, 0x5a5aa5a5u},
    {"WRR", 0xa5a5a5a5u, 0x5a5a5a5au},      {"FAST_CAP", 0xa, 0x5},
    {"SB_CFG", 0x000af5a5u, 0x00050a5au},    {"LANE_DISABLE_LO", 0xa5a5a5a5u, 0x5a5a5a5au},
    {"LANE_DISABLE_HI", 0xa5, 0x5a},        {"SHADOW_CTRL", 0x5, 0x2},
    {"DRAIN_CFG", 0x00a5a5a5u, 0x005a5a5au},
};

const Pattern* pattern_of(const char* name) {
  for (const Pattern& pattern : kPatterns) {
    if (std::string(pattern.name) == name) return &pattern;
  }
  return nullptr;
}

// What a register reads after a write; CTRL.stack_enable is read-only and shows the applied enables
uint32_t written_value(const RegSpec& spec, uint32_t value) {
  if (spec.address == reg::kCtrl) return (value & spec.fields & ~kCtrlStackEnable) | kStacksAll;
  return value & spec.fields;
}

void check_value(Bench& bench, int end, const RegSpec& spec, uint32_t value, uint32_t expected, const char* when) {
  if (value == expected) return;
  bench.report().error(bench.time(), "end %d %s (0x%03x, %s) %s: read 0x%08x, expected 0x%08x", end, spec.name,
                       spec.address, access_name(spec.access), when, value, expected);
}

// Registers that hold still on a running link with clean lanes
bool steady(const RegSpec& spec) {
  return !spec.live || spec.access == RegAccess::kRC || std::string(spec.name).find("MAP") != std::string::npos ||
         std::string(spec.name).find("ERRLOG") != std::string::npos ||
         std::string(spec.name).find("LANE_FAILED") != std::string::npos || spec.address == reg::kCfgStatus;
}

// The register header names every register at the address, reset value and fields of the table
struct HeaderName {
  const char* name;
  uint32_t address;
  uint32_t reset;
  uint32_t fields;
};

void check_header(Bench& bench) {
  constexpr uint32_t none = 0xdeadbeefu;  // no such macro in the header
  uint32_t wrr_fields = 0;
  for (int v = 0; v < kNumVcs; v++) wrr_fields |= AGD_WRR_WEIGHT_MASK(v);
  const std::vector<HeaderName> names = {
      {"ID", AGD_ID, AGD_ID_VALUE, none},
      {"CTRL", AGD_CTRL, kSmall ? AGD_CTRL_RESET_SMALL : AGD_CTRL_RESET,
       AGD_CTRL_STACK_ENABLE_MASK | AGD_CTRL_MAX_WIDTH_MASK | AGD_CTRL_LOOPBACK_MASK},
      {"CMD", AGD_CMD, none, AGD_CMD_RETRAIN | AGD_CMD_POISON | AGD_CMD_CLEAR_FAILED},
      {"STATUS", AGD_STATUS, AGD_STATUS_RESET,
       AGD_STATUS_TX_STATE_MASK | AGD_STATUS_RX_STATE_MASK | AGD_STATUS_LINK_UP_MASK | AGD_STATUS_DOWN_CAUSE_MASK |
           AGD_STATUS_TX_WIDTH_MASK | AGD_STATUS_RX_WIDTH_MASK | AGD_STATUS_TX_EPOCH_MASK | AGD_STATUS_RX_EPOCH_MASK |
           AGD_STATUS_CFG_EPOCH_MASK},
      {"IRQ_STATUS", AGD_IRQ_STATUS, AGD_IRQ_STATUS_RESET, AGD_IRQ_ALL},
      {"IRQ_ENABLE", AGD_IRQ_ENABLE, AGD_IRQ_ENABLE_RESET, AGD_IRQ_ALL},
      {"REPLAY_CFG", AGD_REPLAY_CFG, AGD_REPLAY_CFG_RESET,
       AGD_REPLAY_CFG_TIMEOUT_MASK | AGD_REPLAY_CFG_ESCALATE_MASK | AGD_REPLAY_CFG_CRC_FAIL_RETRAIN_MASK},
      {"TRAIN_CFG", AGD_TRAIN_CFG, AGD_TRAIN_CFG_RESET,
       AGD_TRAIN_CFG_PRBS_CLOCKS_MASK | AGD_TRAIN_CFG_LANE_THRESHOLD_MASK},
      {"WRR", AGD_WRR, AGD_WRR_RESET, wrr_fields},
      {"FAST_CAP", AGD_FAST_CAP, AGD_FAST_CAP_RESET, AGD_FAST_CAP_MASK},
      {"SB_CFG", AGD_SB_CFG, AGD_SB_CFG_RESET, AGD_SB_CFG_TIMEOUT_MASK | AGD_SB_CFG_RETRY_MAX_MASK},
      {"LANE_DISABLE_LO", AGD_LANE_DISABLE_LO, none, kSmall ? AGD_LANE_LO_MASK_SMALL : AGD_LANE_LO_MASK},
      {"LANE_DISABLE_HI", AGD_LANE_DISABLE_HI, none, kSmall ? AGD_LANE_HI_MASK_SMALL : AGD_LANE_HI_MASK},
      {"LANE_FAILED_LO", AGD_LANE_FAILED_LO, none, kSmall ? AGD_LANE_LO_MASK_SMALL : AGD_LANE_LO_MASK},
      {"LANE_FAILED_HI", AGD_LANE_FAILED_HI, none, kSmall ? AGD_LANE_HI_MASK_SMALL : AGD_LANE_HI_MASK},
      {"TX_MAP_LO", AGD_TX_MAP_LO, none, none},
      {"TX_MAP_HI", AGD_TX_MAP_HI, none, AGD_MAP_HI_MASK_MASK | AGD_MAP_HI_WIDTH_MASK | AGD_MAP_HI_EPOCH_MASK},
      {"RX_MAP_LO", AGD_RX_MAP_LO, none, none},
      {"RX_MAP_HI", AGD_RX_MAP_HI, none, AGD_MAP_HI_MASK_MASK | AGD_MAP_HI_WIDTH_MASK | AGD_MAP_HI_EPOCH_MASK},
      {"CRC_ERRORS", AGD_CRC_ERRORS, none, AGD_COUNTER_MAX},
      {"NAKS", AGD_NAKS, none, AGD_COUNTER_MAX},
      {"REPLAYS", AGD_REPLAYS, none, AGD_COUNTER_MAX},
      {"DUPLICATES", AGD_DUPLICATES, none, AGD_COUNTER_MAX},
      {"RETRAINS", AGD_RETRAINS, none, AGD_COUNTER_MAX},
      {"LOST_FLITS", AGD_LOST_FLITS, none, AGD_COUNTER_MAX},
      {"ACK_OUT_OF_WINDOW", AGD_ACK_OUT_OF_WINDOW, none, AGD_COUNTER_MAX},
      {"OVERRUNS", AGD_OVERRUNS, none, AGD_COUNTER_MAX},
      {"ERRLOG_PTR", AGD_ERRLOG_PTR, none, AGD_ERRLOG_PTR_NEXT_MASK | AGD_ERRLOG_PTR_WRAPPED_MASK},
      {"SHADOW_CTRL", AGD_SHADOW_CTRL, AGD_SHADOW_CTRL_RESET, AGD_SHADOW_CTRL_STACK_ENABLE_MASK},
      {"COMMIT", AGD_COMMIT, none, AGD_COMMIT_GO},
      {"CFG_STATUS", AGD_CFG_STATUS, none,
       AGD_CFG_STATUS_PENDING_MASK | AGD_CFG_STATUS_EPOCH_MASK | AGD_CFG_STATUS_SWITCH_SEQ_MASK},
      {"DRAIN_CFG", AGD_DRAIN_CFG, AGD_DRAIN_CFG_RESET, AGD_DRAIN_CFG_TIMEOUT_MASK},
  };
  for (const HeaderName& header : names) {
    const RegSpec* spec = spec_register(header.name);
    if (!spec || spec->address != header.address || (header.reset != none && spec->reset != header.reset) ||
        (header.fields != none && spec->fields != header.fields)) {
      bench.report().error(0, "header %s: address 0x%03x, reset 0x%08x, fields 0x%08x disagree with the table",
                           header.name, header.address, header.reset, header.fields);
    }
  }
  for (int v = 0; v < kNumVcs; v++) {
    if (AGD_CREDIT(v) != 0x080u + 4u * v) bench.report().error(0, "header CREDIT(%d) at 0x%03x", v, AGD_CREDIT(v));
  }
  if ((kSmall ? AGD_CREDIT_RESET_SMALL : AGD_CREDIT_RESET) != static_cast<uint32_t>(kRxBufDepth)) {
    bench.report().error(0, "header CREDIT reset disagrees with the receive buffer depth");
  }
  if ((kSmall ? AGD_PHYS_LANES_SMALL : AGD_PHYS_LANES) != static_cast<uint32_t>(kPhysLanes)) {
    bench.report().error(0, "header physical lane count disagrees with the build");
  }
  for (int i = 0; i < static_cast<int>(AGD_ERRLOG_ENTRIES); i++) {
    if (AGD_ERRLOG_CODE(i) != 0x200u + 8u * i || AGD_ERRLOG_TIME(i) != 0x204u + 8u * i) {
      bench.report().error(0, "header ERRLOG entry %d at 0x%03x and 0x%03x", i, AGD_ERRLOG_CODE(i), AGD_ERRLOG_TIME(i));
    }
  }
  if (AGD_LANE_ERR(33) != 0x184u || AGD_REMOTE(0x24) != 0x824u || AGD_ERRLOG_ENTRIES != 16u) {
    bench.report().error(0, "header LANE_ERR, REMOTE or ERRLOG_ENTRIES wrong");
  }
  if (AGD_IRQ_RETRAIN != kIrqRetrain || AGD_IRQ_LOST_FLITS != kIrqLostFlits || AGD_IRQ_DRAIN_TIMEOUT != kIrqDrainTimeout ||
      AGD_IRQ_LANE_FAILED != kIrqLaneFailed || AGD_IRQ_REMOTE_TIMEOUT != kIrqRemoteTimeout ||
      AGD_ERR_RETRAIN != kLogRetrain || AGD_ERR_DRAIN_TIMEOUT != kLogDrainTimeout ||
      AGD_ERR_REMOTE_TIMEOUT != kLogRemoteTimeout || AGD_CMD_RETRAIN != kCmdRetrain ||
      AGD_CMD_CLEAR_FAILED != kCmdClearFailed || AGD_STACK_STREAM != kStackStream || AGD_ID_VALUE != kIdValue) {
    bench.report().error(0, "header field values disagree with the specification");
  }
}

int test_reg_map(BenchOptions& options) {
  Bench bench(options);
  bench.loopback_allowed = true;
  all_sources(bench, true, 0.7);
  ApbPair apb(bench);
  check_header(bench);
  bench.reset_both(20);

  // Reset values, read before bring-up has moved anything but the link state
  for (int end = 0; end < kEnds; end++) {
    for (const RegSpec& spec : spec_registers()) {
      if (spec.access == RegAccess::kWO) continue;
      ApbResult read = apb[end].read(spec.address);
      if (!read.ok()) {
        bench.report().error(bench.time(), "end %d %s (0x%03x) read after reset ended with %s", end, spec.name,
                             spec.address, apb_status_name(read.status));
        if (spec.address == reg::kId) return result(bench, "reg_map");
        continue;
      }
      if (read.data & ~spec.fields) {
        bench.report().error(bench.time(), "end %d %s reads 0x%08x with bits set outside its fields", end, spec.name,
                             read.data);
      }
      if (spec.address != reg::kStatus) check_value(bench, end, spec, read.data, spec.reset, "after reset");
    }
  }
  if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "reg_map");
  bench.run(2000);

  for (int end = 0; end < kEnds; end++) {
    ApbPort& port = apb[end];
    for (const RegSpec& spec : spec_registers()) {
      switch (spec.access) {
        case RegAccess::kRW: {
          const Pattern* pattern = pattern_of(spec.name);
          if (!pattern) {
            bench.report().error(bench.time(), "setup: no pattern for RW register %s", spec.name);
            break;
          }
          for (uint32_t value : {pattern->first, pattern->second}) {
            port.write_ok(spec.address, value);
            check_value(bench, end, spec, port.read_ok(spec.address), written_value(spec, value), "after a write");
          }
          port.write_ok(spec.address, spec.reset);
          check_value(bench, end, spec, port.read_ok(spec.address), spec.reset, "after restoring");
          break;
        }
        case RegAccess::kRO:
        case RegAccess::kRC: {
          if (!steady(spec)) {
            port.write_error(spec.address, 0xffffffffu);
            break;
          }
          // A clearing read first, so a counter holds 0 on a clean link
          uint32_t before = port.read_ok(spec.address);
          if (spec.access == RegAccess::kRC) before = port.read_ok(spec.address);
          port.write_error(spec.address, ~before);
          uint32_t after = port.read_ok(spec.address);
          check_value(bench, end, spec, after, before, "after a refused write");
          if (spec.access == RegAccess::kRC) check_value(bench, end, spec, after, 0, "on a clean link");
          break;
        }
        case RegAccess::kWO:
          check_value(bench, end, spec, port.read_ok(spec.address), 0, "when read");
          break;
        case RegAccess::kW1C:
          port.write_ok(spec.address, 0);
          break;
      }
    }

    // Byte strobes, and a write of 3 to CTRL.max_width
    const RegSpec& wrr = *spec_register("WRR");
    port.write_ok(reg::kWrr, 0xffffffffu, 0x1);
    check_value(bench, end, wrr, port.read_ok(reg::kWrr), 0x555555ffu, "after a write with PSTRB 0x1");
    port.write_ok(reg::kWrr, 0x00000000u, 0x0);
    check_value(bench, end, wrr, port.read_ok(reg::kWrr), 0x555555ffu, "after a write with PSTRB 0");
    port.write_ok(reg::kWrr, 0x55555555u);
    const RegSpec& ctrl = *spec_register("CTRL");
    port.write_ok(reg::kCtrl, ctrl.reset | kMaxWidthMask);
    check_value(bench, end, ctrl, port.read_ok(reg::kCtrl), ctrl.reset, "after writing max_width 3");

    // Address bits 1:0 are ignored
    check_value(bench, end, *spec_register("ID"), port.read_ok(reg::kId | 3u), kIdValue, "at address 0x003");

    // Unmapped addresses, the LANE_ERR slots past the physical lanes among them
    std::vector<uint32_t> unmapped = {0x03Cu, 0x050u, 0x05Cu, 0x0A0u, 0x0FCu, 0x1FCu, 0x284u,
                                      0x2FCu, 0x310u, 0x7FCu, 0x1000u, 0xFFFCu};
    unmapped.push_back(reg::kLaneErr0 + 4u * kPhysLanes);
    for (uint32_t address : unmapped) {
      port.read_error(address);
      port.write_error(address, 0xffffffffu);
    }
  }

  bench.run(3000);
  return result(bench, "reg_map");
}

// INTERRUPTS
int test_irq(BenchOptions& options) {
  Bench bench(options);
  all_sources(bench, true, 0.2);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "irq");
  bench.run(2000);

  for (int end = 0; end < kEnds; end++) {
    apb[end].write_ok(reg::kIrqStatus, kIrqAll);
    uint32_t status = apb[end].read_ok(reg::kIrqStatus);
    if (status) bench.report().error(bench.time(), "end %d IRQ_STATUS 0x%02x after clearing all", end, status);
  }

  // A software retrain sets the retrain bit; irq follows IRQ_ENABLE only
  apb[0].write_ok(reg::kCmd, kCmdRetrain);
  bench.run_until([&] { return !bench.monitor(1).carrying_flits(); }, 5000);
  if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "irq");
  uint32_t status = apb[0].read_ok(reg::kIrqStatus);
  if (!(status & kIrqRetrain)) bench.report().error(bench.time(), "end 0 IRQ_STATUS 0x%02x lacks retrain", status);
  if (bench.irq(0)) bench.report().error(bench.time(), "end 0 irq high with IRQ_ENABLE 0");
  apb[0].write_ok(reg::kIrqEnable, kIrqAll & ~kIrqRetrain);
  if (bench.irq(0) && !(status & ~kIrqRetrain)) {
    bench.report().error(bench.time(), "end 0 irq high with the retrain bit disabled");
  }
  apb[0].write_ok(reg::kIrqEnable, kIrqRetrain);
  bench.run(2);
  if (!bench.irq(0)) bench.report().error(bench.time(), "end 0 irq low with retrain pending and enabled");

  // Writing zeros clears nothing, writing the bit clears it
  apb[0].write_ok(reg::kIrqStatus, 0);
  bench.run(2);
  if (!(apb[0].read_ok(reg::kIrqStatus) & kIrqRetrain) || !bench.irq(0)) {
    bench.report().error(bench.time(), "end 0 retrain status or irq cleared by a write of zero");
  }
  apb[0].write_ok(reg::kIrqStatus, kIrqRetrain);
  bench.run(2);
  if (apb[0].read_ok(reg::kIrqStatus) & kIrqRetrain) {
    bench.report().error(bench.time(), "end 0 retrain status survives its W1C write");
  }
  if (bench.irq(0)) bench.report().error(bench.time(), "end 0 irq still high after clearing");

  // Unacknowledged flits dropped at a link reset set lost_flits at the surviving end
  all_sources(bench, true, 0.0);
  bench.run(3000);
  apb[0].write_ok(reg::kIrqStatus, kIrqAll);
  apb[0].read_ok(reg::kLostFlits);
  apb[0].write_ok(reg::kIrqEnable, kIrqLostFlits);
  bench.set_reset(1, true);
  bench.run(40);
  bench.set_reset(1, false);
  if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "irq");
  status = apb[0].read_ok(reg::kIrqStatus);
  uint32_t lost = apb[0].read_ok(reg::kLostFlits);
  if (!(status & kIrqLostFlits) || lost == 0) {
    bench.report().error(bench.time(), "end 0 after the far reset under load: IRQ_STATUS 0x%02x, LOST_FLITS %u", status,
                         lost);
  }
  if (!bench.irq(0)) bench.report().error(bench.time(), "end 0 irq low with lost_flits pending and enabled");
  apb[0].write_ok(reg::kIrqStatus, kIrqLostFlits);
  bench.run(2);
  if (bench.irq(0)) bench.report().error(bench.time(), "end 0 irq high after lost_flits was cleared");
  std::printf("lost flits counted at end 0: %u\n", lost);

  all_sources(bench, true, 0.3);
  bench.run(3000);
  return result(bench, "irq");
}

// COUNTERS
int test_counters(BenchOptions& options) {
  options.delay = {40, 40};
  Bench bench(options);
  all_sources(bench, true, 0.1);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "counters");
  bench.run(1000);
  for (int end = 0; end < kEnds; end++) {
    for (uint32_t address = reg::kCrcErrors; address <= 0x07Cu; address += 4) apb[end].read_ok(address);
  }

  // Bit errors one way: CRC errors and NAKs at end 1, replays at end 0
  uint64_t naks_before = bench.checker().stats(0).nak_episodes;
  bench.channel(0).set_ber(1e-5);
  bench.run(20000);
  bench.channel(0).set_ber(0.0);
  bench.run(3000);
  uint64_t hits = bench.channel(0).bit_errors();
  uint64_t episodes = bench.checker().stats(0).nak_episodes - naks_before;
  apb[1].write_error(reg::kCrcErrors, 0);
  uint32_t crc = apb[1].read_ok(reg::kCrcErrors);
  uint32_t naks = apb[1].read_ok(reg::kNaks);
  uint32_t replays = apb[0].read_ok(reg::kReplays);
  std::printf("bit errors %llu, NAK episodes at the pins %llu; CRC_ERRORS %u, NAKS %u, REPLAYS %u\n",
              static_cast<unsigned long long>(hits), static_cast<unsigned long long>(episodes), crc, naks, replays);
  if (crc == 0 || crc > hits) bench.report().error(bench.time(), "CRC_ERRORS %u for %llu bit errors", crc,
                                                   static_cast<unsigned long long>(hits));
  if (naks != episodes) {
    bench.report().error(bench.time(), "NAKS %u, the pins show %llu NAK episodes", naks,
                         static_cast<unsigned long long>(episodes));
  }
  if (replays == 0) bench.report().error(bench.time(), "REPLAYS 0 after %u NAKs", naks);
  for (uint32_t address : {reg::kCrcErrors, reg::kNaks}) {
    uint32_t again = apb[1].read_ok(address);
    if (again) bench.report().error(bench.time(), "end 1 counter 0x%03x reads %u after a clearing read", address, again);
  }
  if (apb[0].read_ok(reg::kReplays)) bench.report().error(bench.time(), "end 0 REPLAYS not cleared by its read");

  // A stuck spare unlocks its PRBS checker after 8 errored words and then stops counting, so its
  // counter gains at most 8 and the spare is never marked failed by it
  const int spare = kPhysLanes - 1;
  const uint32_t spare_failed = spare < 32 ? reg::kLaneFailedLo : reg::kLaneFailedHi;
  apb[1].write_ok(reg::kIrqStatus, kIrqAll);
  apb[1].read_ok(reg::kLaneErr0 + 4u * spare);
  bench.channel(0).lane(spare).set_fault(LaneFault::kStuck, 0);
  bench.run(20000);
  uint32_t stuck = apb[1].read_ok(reg::kLaneErr0 + 4u * spare);
  bench.run(5000);
  uint32_t stopped = apb[1].read_ok(reg::kLaneErr0 + 4u * spare);
  uint32_t failed = apb[1].read_ok(spare_failed);
  uint32_t status = apb[1].read_ok(reg::kIrqStatus);
  std::printf("stuck spare %d: LANE_ERR %u, then %u; LANE_FAILED 0x%08x, IRQ_STATUS 0x%02x\n", spare, stuck, stopped,
              failed, status);
  if (stuck == 0 || stuck > 8) {
    bench.report().error(bench.time(), "stuck spare %d counted %u errors, expected 1 to 8", spare, stuck);
  }
  if (stopped) bench.report().error(bench.time(), "stuck spare %d still counting, %u more errors", spare, stopped);
  if (((failed >> (spare % 32)) & 1u) || (status & kIrqLaneFailed)) {
    bench.report().error(bench.time(), "stuck spare %d marked failed: LANE_FAILED 0x%08x, IRQ_STATUS 0x%02x", spare,
                         failed, status);
  }
  bench.channel(0).lane(spare).set_fault(LaneFault::kNone);
  bench.run(2000);

  // A lane of the map whose marker words arrive with a bit error counts a marker error per marker
  // row. Each error brings a marker request and so another run, and past the threshold of 64 the
  // lane is marked failed and its direction retrains without it.
  const int lane = kSmall ? 3 : 11;
  const uint32_t lane_failed = lane < 32 ? reg::kLaneFailedLo : reg::kLaneFailedHi;
  int hit_markers = 0;
  bool aiming = true;
  bench.monitor(0).on_marker.push_back([&](const MarkerRow& row) {
    if (!aiming || !row.consistent || !row.map.contains(lane) || !bench.monitor(0).carrying_flits()) return;
    bench.channel(0).flip[lane] ^= 1u;  // sync bit 0
    hit_markers++;
  });
  apb[1].read_ok(reg::kLaneErr0 + 4u * lane);
  bool out = bench.run_until(
      [&] { return !bench.monitor(0).map().contains(lane) && bench.monitor(0).carrying_flits(); }, 300000);
  aiming = false;
  uint32_t count = apb[1].read_ok(reg::kLaneErr0 + 4u * lane);
  failed = apb[1].read_ok(lane_failed);
  status = apb[1].read_ok(reg::kIrqStatus);
  std::printf("lane %d: %d marker words hit, LANE_ERR %u, LANE_FAILED 0x%08x, IRQ_STATUS 0x%02x\n", lane,
              hit_markers, count, failed, status);
  if (!out) {
    bench.report().error(bench.time(), "lane %d still in the map after %d marker words hit", lane, hit_markers);
  } else {
    check_map(bench, 0, kNumLanes, {lane});
  }
  if (count <= 64 || count > static_cast<uint32_t>(hit_markers)) {
    bench.report().error(bench.time(), "lane %d LANE_ERR %u for %d marker words hit, expected 65 to %d", lane, count,
                         hit_markers, hit_markers);
  }
  if (!((failed >> (lane % 32)) & 1u) || !(status & kIrqLaneFailed)) {
    bench.report().error(bench.time(), "lane %d not marked failed: LANE_FAILED 0x%08x, IRQ_STATUS 0x%02x", lane, failed,
                         status);
  }
  apb[1].write_ok(reg::kCmd, kCmdClearFailed);
  failed = apb[1].read_ok(lane_failed);
  if (failed) bench.report().error(bench.time(), "LANE_FAILED 0x%08x after CMD.clear_failed", failed);
  bench.run(3000);
  return result(bench, "counters");
}

// ERROR LOG
// Every software retrain is logged with code 4 and cause 4, so seventeen of them wrap the sixteen
// entries
int test_errlog_wrap(BenchOptions& options) {
  Bench bench(options);
  all_sources(bench, true, 0.3);
  ApbPair apb(bench);
  bench.reset_both(20);
  uint64_t released = bench.time();
  if (!bench.wait_link_up(kBringUpCycles) || !registers_answer(bench, apb)) return result(bench, "errlog_wrap");
  bench.run(1000);

  uint32_t pointer = apb[1].read_ok(reg::kErrlogPtr);
  int first = pointer & 0xf;
  if (pointer != 0) bench.report().error(bench.time(), "ERRLOG_PTR 0x%03x after a clean bring-up", pointer);
  const int rounds = 17;
  std::vector<uint64_t> issued;
  for (int round = 0; round < rounds; round++) {
    apb[1].write_ok(reg::kCmd, kCmdRetrain);
    issued.push_back(bench.time() - released);
    bench.run_until([&] { return !bench.monitor(0).carrying_flits(); }, 5000);
    if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "errlog_wrap");
    bench.run(200);
  }

  pointer = apb[1].read_ok(reg::kErrlogPtr);
  int next = pointer & 0xf;
  bool wrapped = (pointer >> 8) & 1u;
  std::printf("ERRLOG_PTR from %d to %d, wrapped %d\n", first, next, wrapped);
  if (!wrapped || next != (first + rounds) % 16) {
    bench.report().error(bench.time(), "ERRLOG_PTR 0x%03x after %d retrains from entry %d", pointer, rounds, first);
  }

  // Oldest first, entry k holds retrain k + 1, stamped by the cycle counter that started at the reset
  for (int i = 0; i < 16; i++) {
    int entry = (next + i) % 16;
    uint32_t info = apb[1].read_ok(reg::kErrlog0 + 8u * entry);
    uint32_t stamp = apb[1].read_ok(reg::kErrlog0 + 8u * entry + 4u);
    uint64_t command = issued[rounds - 16 + i];
    // A software retrain logs cause 4 in the detail field
    uint32_t expected = kLogRetrain | (4u << AGD_ERRLOG_DETAIL_SHIFT);
    if (info != expected) {
      bench.report().error(bench.time(), "ERRLOG %d word 0 0x%08x, expected 0x%08x", entry, info, expected);
    }
    if (stamp + 4 < command || stamp > command + 400) {
      bench.report().error(bench.time(), "ERRLOG %d stamped %u, its retrain was commanded at counter value %llu",
                           entry, stamp, static_cast<unsigned long long>(command));
    }
  }
  bench.run(2000);
  return result(bench, "errlog_wrap");
}

// STACK RECONFIGURATION STALL
// Stall: the longest run of cycles in which a saturated stack other than the one reconfigured
// delivers nothing at the far end, from the COMMIT write to 1,000 cycles after both ends switched,
// less the longest such run over a window of the same run without a reconfiguration.
int test_reconfig_stall(BenchOptions& options) {
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "reconfig_stall");
  bench.run(3000);

  // Watches per receiving end and stack; the bench carries no AXI traffic
  std::vector<std::unique_ptr<GapWatch>> watch;
  for (int end = 0; end < kEnds; end++) {
    for (int stack = 1; stack < 3; stack++) watch.push_back(std::make_unique<GapWatch>(bench, end, 1u << stack));
  }
  auto watch_of = [&](int end, int stack) -> GapWatch& { return *watch[end * 2 + stack - 1]; };

  std::array<std::array<uint64_t, 3>, kEnds> baseline{};
  for (auto& one : watch) one->restart();
  bench.run(6000);
  for (int end = 0; end < kEnds; end++) {
    for (int stack = 1; stack < 3; stack++) baseline[end][stack] = watch_of(end, stack).longest();
  }
  std::printf("longest delivery gap without reconfiguration: coh %llu and %llu, stream %llu and %llu cycles\n",
              static_cast<unsigned long long>(baseline[0][1]), static_cast<unsigned long long>(baseline[1][1]),
              static_cast<unsigned long long>(baseline[0][2]), static_cast<unsigned long long>(baseline[1][2]));

  for (int stack = 0; stack < 3; stack++) {
    for (bool enable : {false, true}) {
      uint32_t mask = enable ? kStacksAll : (kStacksAll & ~(1u << stack));
      for (auto& one : watch) one->restart();
      bool done = commit_and_wait(bench, apb, tracker, 0, mask);
      bench.run(1000);

      int64_t stall = 0;
      for (int end = 0; end < kEnds; end++) {
        for (int other = 1; other < 3; other++) {
          if (other == stack) continue;
          GapWatch& gap = watch_of(end, other);
          int64_t excess = static_cast<int64_t>(gap.longest()) - static_cast<int64_t>(baseline[end][other]);
          if (excess > stall) stall = excess;
          bench.report().note(bench.time(), "%s %s: end %d %s longest gap %llu cycles from %llu",
                              enable ? "enable" : "disable", kStackNames[stack], end, kStackNames[other],
                              static_cast<unsigned long long>(gap.longest()),
                              static_cast<unsigned long long>(gap.longest_start()));
        }
      }
      std::string label = std::string("stall_") + (enable ? "enable_" : "disable_") + kStackNames[stack];
      bench.report().measure(label.c_str(), done ? static_cast<double>(stall) : 1e9, "cycles", "<= 64",
                             done && stall <= kStallTarget);
    }
  }
  bench.run(2000);
  return result(bench, "reconfig_stall");
}

// DRAIN
// Fills the far stream buffer with the far sink held, then disables the stream stack at end 0
struct DrainSetup {
  uint64_t beats = 0;
  uint64_t delivered_before = 0;
  uint64_t commit_time = 0;
};

DrainSetup fill_far_stream(Bench& bench, ApbPair& apb, StackTracker& tracker) {
  DrainSetup setup;
  all_sources(bench, false, 1.0);
  bench.run_until(
      [&] {
        for (int end = 0; end < kEnds; end++) {
          for (int port = 0; port < kPortVcs; port++) {
            if (bench.source(end, port).valid) return false;
          }
        }
        return bench.model().pending_total() == 0;
      },
      20000);

  bench.sink(1, kStream).hold = true;
  uint64_t accepted_before = bench.model().accepted[0][kVcStream];
  setup.delivered_before = bench.model().delivered[1][kVcStream];
  uint64_t target = std::min(100, kRxBufDepth);
  bench.source(0, kStream).enabled = true;
  bench.source(0, kStream).gap = 0.0;
  bench.run_until([&] { return bench.model().accepted[0][kVcStream] - accepted_before >= target; }, 20000);
  bench.source(0, kStream).enabled = false;
  bench.run(2000);
  setup.beats = bench.model().accepted[0][kVcStream] - accepted_before;
  uint64_t delivered = bench.model().delivered[1][kVcStream] - setup.delivered_before;
  if (delivered != 0 || setup.beats < target) {
    bench.report().error(bench.time(), "setup: %llu stream beats taken, %llu delivered with the sink held",
                         static_cast<unsigned long long>(setup.beats), static_cast<unsigned long long>(delivered));
  }
  setup.commit_time = bench.time();
  commit(apb, tracker, 0, kStackAxi | kStackCoh);
  return setup;
}

int test_drain_far_buffer(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "drain_far_buffer");
  bench.run(1000);

  uint64_t last_delivery = 0;
  bench.model().on_deliver = [&](uint64_t time, int end, const Message& message, uint64_t) {
    if (end == 1 && message.vc == kVcStream) last_delivery = time;
  };
  DrainSetup setup = fill_far_stream(bench, apb, tracker);

  // Held far sink: the proposer must not switch. The far end may, once its own side has drained.
  bench.run(4000);
  CfgStatus status = cfg_status(apb[0]);
  if (!status.pending || tracker.switches(0)) {
    bench.report().error(bench.time(), "end 0 switched its stream disable (pending %d) with %llu beats held in the far "
                         "buffer", status.pending, static_cast<unsigned long long>(setup.beats));
  }

  bench.sink(1, kStream).hold = false;
  bench.run_until([&] { return tracker.switches(0) && tracker.switches(1); }, kSwitchTimeout);
  uint64_t delivered = bench.model().delivered[1][kVcStream] - setup.delivered_before;
  std::printf("%llu beats delivered, the last at cycle %llu; switches at %llu and %llu\n",
              static_cast<unsigned long long>(delivered), static_cast<unsigned long long>(last_delivery),
              static_cast<unsigned long long>(tracker.switch_time(0)),
              static_cast<unsigned long long>(tracker.switch_time(1)));
  if (delivered != setup.beats) {
    bench.report().error(bench.time(), "%llu of %llu stream beats delivered", static_cast<unsigned long long>(delivered),
                         static_cast<unsigned long long>(setup.beats));
  }
  if (!tracker.switches(0) || !tracker.switches(1) || tracker.switch_time(0) < last_delivery) {
    bench.report().error(bench.time(), "end 0 switched at cycle %llu (%llu switches), the far buffer drained at %llu",
                         static_cast<unsigned long long>(tracker.switch_time(0)),
                         static_cast<unsigned long long>(tracker.switches(0)),
                         static_cast<unsigned long long>(last_delivery));
  }
  if (!wait_switched(bench, apb, kSwitchTimeout)) bench.report().error(bench.time(), "CFG_STATUS still pending");

  // Stream back on, traffic everywhere
  commit_and_wait(bench, apb, tracker, 0, kStacksAll);
  all_sources(bench, true, 0.3);
  bench.run(3000);
  return result(bench, "drain_far_buffer");
}

// The far sink never drains: the timeout raises its interrupt and the disable stays pending
int test_drain_timeout(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "drain_timeout");
  bench.run(1000);
  const uint32_t timeout = 10000;
  apb[0].write_ok(reg::kDrainCfg, timeout);
  apb[0].write_ok(reg::kIrqStatus, kIrqAll);
  apb[0].write_ok(reg::kIrqEnable, kIrqDrainTimeout);

  DrainSetup setup = fill_far_stream(bench, apb, tracker);
  uint64_t committed = bench.time();
  bool raised = bench.run_until([&] { return bench.irq(0); }, 4 * timeout);
  uint64_t after = bench.time() - committed;
  std::printf("drain timeout interrupt %s %llu cycles after the COMMIT write\n", raised ? "raised" : "not raised",
              static_cast<unsigned long long>(after));

  // The proposer's own beats stay in the far buffer, so it never sends CFG propose. It times that
  // wait from the commit, and the interrupt follows a few cycles after the event.
  if (raised && (after < timeout || after > timeout + 8)) {
    bench.report().error(bench.time(), "drain timeout raised %llu cycles after the commit, DRAIN_CFG %u",
                         static_cast<unsigned long long>(after), timeout);
  }
  uint32_t irq_status = apb[0].read_ok(reg::kIrqStatus);
  CfgStatus status = cfg_status(apb[0]);
  if (cfg_status(apb[1]).pending) {
    bench.report().error(bench.time(), "end 1 pending, so end 0 sent CFG propose with its beats in the far buffer");
  }
  if (!raised || !(irq_status & kIrqDrainTimeout)) {
    bench.report().error(bench.time(), "no drain timeout interrupt (IRQ_STATUS 0x%02x)", irq_status);
  }
  if (!status.pending || tracker.switches(0)) {
    bench.report().error(bench.time(), "end 0 no longer pending after the drain timeout (pending %d, %llu switches)",
                         status.pending, static_cast<unsigned long long>(tracker.switches(0)));
  }
  if (bench.model().delivered[1][kVcStream] != setup.delivered_before) {
    bench.report().error(bench.time(), "beats left a held sink");
  }
  bool logged = false;
  for (int entry = 0; entry < 16; entry++) logged = logged || (apb[0].read_ok(reg::kErrlog0 + 8u * entry) & 0xff) == kLogDrainTimeout;
  if (!logged) bench.report().error(bench.time(), "no drain timeout entry in the error log");

  // Raised once: cleared, it stays clear while the disable keeps waiting
  apb[0].write_ok(reg::kIrqStatus, kIrqDrainTimeout);
  bench.run(2 * timeout);
  if (apb[0].read_ok(reg::kIrqStatus) & kIrqDrainTimeout) {
    bench.report().error(bench.time(), "drain timeout raised again by the same disable");
  }

  // Once the sink lets go the pending disable completes
  bench.sink(1, kStream).hold = false;
  bool done = bench.run_until([&] { return tracker.switches(0) && tracker.switches(1); }, kSwitchTimeout);
  if (!done || !wait_switched(bench, apb, kSwitchTimeout)) {
    bench.report().error(bench.time(), "the pending disable did not complete after the far sink drained");
  }
  commit_and_wait(bench, apb, tracker, 0, kStacksAll);
  all_sources(bench, true, 0.3);
  bench.run(3000);
  return result(bench, "drain_timeout");
}

// SWITCHES
// With nothing to send, every switch must ride a sequenced empty flit
int test_enable_idle_link(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  all_sources(bench, false, 1.0);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "enable_idle_link");
  bench.run(2000);

  int expected_epoch = 0;
  for (int stack = 0; stack < 3; stack++) {
    for (uint32_t mask : {kStacksAll & ~(1u << stack), kStacksAll}) {
      std::array<uint64_t, kEnds> seq_empty{};
      for (int end = 0; end < kEnds; end++) seq_empty[end] = bench.checker().stats(end).empty_flits;
      if (!commit_and_wait(bench, apb, tracker, 0, mask)) continue;
      expected_epoch = (expected_epoch + 1) % 4;
      for (int end = 0; end < kEnds; end++) {
        if (!tracker.switch_empty(end) || bench.checker().stats(end).empty_flits == seq_empty[end]) {
          bench.report().error(bench.time(), "end %d switched to stacks %x at seq %d without a sequenced empty flit",
                               end, mask, tracker.switch_seq(end));
        }
        CfgStatus status = cfg_status(apb[end]);
        if (status.epoch != expected_epoch || tracker.epoch(end) != expected_epoch) {
          bench.report().error(bench.time(), "end %d CFG_STATUS epoch %d, pins %d, expected %d", end, status.epoch,
                               tracker.epoch(end), expected_epoch);
        }
        if (status.switch_seq != tracker.switch_seq(1 - end)) {
          bench.report().error(bench.time(), "end %d CFG_STATUS switch_seq %d, the far switch flit carries seq %d", end,
                               status.switch_seq, tracker.switch_seq(1 - end));
        }
        uint32_t applied = apb[end].read_ok(reg::kCtrl) & kCtrlStackEnable;
        if (applied != mask) bench.report().error(bench.time(), "end %d CTRL.stack_enable %x, expected %x", end, applied, mask);
      }
      bench.run(500);
    }
  }

  // The enabled stacks carry traffic again
  all_sources(bench, true, 0.5);
  bench.run(3000);
  return result(bench, "enable_idle_link");
}

// Commits written back to back never let an epoch number come round while in use. A commit
// while one is in flight is held, and a further one while one is held changes nothing.
int test_commit_back_to_back(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  all_sources(bench, true, 0.3);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "commit_back_to_back");
  bench.run(1000);

  // Same enables every time, so the epochs alone change: three at end 0 give two switches, then one
  // at each end, which cross and give two more
  struct Round {
    std::vector<int> ends;
    size_t switches;
  };
  const Round rounds[] = {{{0, 0, 0}, 2}, {{0, 1}, 4}};
  for (const Round& round : rounds) {
    for (int end : round.ends) {
      ApbResult write = apb[end].write(reg::kCommit, 1);
      if (!write.ok()) bench.report().error(bench.time(), "COMMIT at end %d ended with %s", end,
                                            apb_status_name(write.status));
    }
    while (tracker.commits() < round.switches) tracker.expect_commit(kStacksAll);
    bool done = bench.run_until(
        [&] { return tracker.switches(0) >= round.switches && tracker.switches(1) >= round.switches; },
        4 * kSwitchTimeout);
    if (!done || !wait_switched(bench, apb, kSwitchTimeout)) {
      bench.report().error(bench.time(), "commits gave %llu and %llu switches, expected %zu",
                           static_cast<unsigned long long>(tracker.switches(0)),
                           static_cast<unsigned long long>(tracker.switches(1)), round.switches);
    }
    bench.run(3000);
    for (int end = 0; end < kEnds; end++) {
      CfgStatus status = cfg_status(apb[end]);
      if (tracker.switches(end) != round.switches || status.epoch != static_cast<int>(round.switches % 4)) {
        bench.report().error(bench.time(), "end %d at epoch %d after %llu switches, expected %zu", end, status.epoch,
                             static_cast<unsigned long long>(tracker.switches(end)), round.switches);
      }
    }
  }
  if (tracker.epoch_errors()) bench.report().error(bench.time(), "epoch order broken at the pins");
  bench.run(2000);
  return result(bench, "commit_back_to_back");
}

// Both ends commit in the same cycle. Neither commit disables a stack, so both propose at once,
// the proposal of die 0 goes first and die 1 commits again once idle.
int test_commit_both_ends(BenchOptions& options) {
  Bench bench(options);
  ApbPair apb(bench);
  StackTracker tracker(bench);
  all_sources(bench, true, 0.3);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "commit_both_ends");
  bench.run(1000);

  uint32_t start = kStackAxi;
  uint32_t first = kStackAxi | kStackCoh;
  uint32_t second = kStackAxi | kStackStream;
  stack_sources(bench, start);
  commit_and_wait(bench, apb, tracker, 0, start);
  bench.run(1000);

  apb[0].write_ok(reg::kShadowCtrl, first);
  apb[1].write_ok(reg::kShadowCtrl, second);
  tracker.expect_commit(first);
  tracker.expect_commit(second);
  apb[0].start(reg::kCommit, true, 1);
  apb[1].start(reg::kCommit, true, 1);
  if (!apb_both(bench, apb[0], apb[1])) bench.report().error(bench.time(), "a COMMIT write failed");
  if (apb[0].result().end != apb[1].result().end) {
    bench.report().error(bench.time(), "setup: COMMIT writes completed in cycles %llu and %llu",
                         static_cast<unsigned long long>(apb[0].result().end),
                         static_cast<unsigned long long>(apb[1].result().end));
  }
  bool first_seen = bench.run_until([&] { return tracker.switches(0) >= 2 && tracker.switches(1) >= 2; },
                                    2 * kSwitchTimeout);
  if (first_seen) stack_sources(bench, first);
  bool done = first_seen && bench.run_until([&] { return tracker.switches(0) >= 3 && tracker.switches(1) >= 3; },
                                            2 * kSwitchTimeout);
  if (!done || !wait_switched(bench, apb, kSwitchTimeout)) {
    bench.report().error(bench.time(), "two crossing commits gave %llu and %llu switches after the first",
                         static_cast<unsigned long long>(tracker.switches(0) - 1),
                         static_cast<unsigned long long>(tracker.switches(1) - 1));
  }
  for (int end = 0; end < kEnds; end++) {
    CfgStatus status = cfg_status(apb[end]);
    uint32_t applied = apb[end].read_ok(reg::kCtrl) & kCtrlStackEnable;
    if (status.epoch != 3 || applied != second) {
      bench.report().error(bench.time(), "end %d ends at epoch %d with stacks %x, expected epoch 3 with %x", end,
                           status.epoch, applied, second);
    }
  }
  stack_sources(bench, second);
  bench.run(3000);

  commit_and_wait(bench, apb, tracker, 1, kStacksAll);
  stack_sources(bench, kStacksAll);
  bench.run(2000);
  return result(bench, "commit_both_ends");
}

// LANES AND WIDTH
int test_lane_disable_both(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  ApbPair apb(bench);
  all_sources(bench, true, 0.2);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "lane_disable_both");
  bench.run(2000);

  // Every map leaves out the lanes either end disables. The small build has one spare, so both
  // ends disable the same lane there.
  int lane_a = 5;
  int lane_b = kSmall ? 5 : 9;
  int epoch[2] = {bench.monitor(0).map().epoch, bench.monitor(1).map().epoch};
  apb[0].start(reg::kLaneDisableLo, true, 1u << lane_a);
  apb[1].start(reg::kLaneDisableLo, true, 1u << lane_b);
  if (!apb_both(bench, apb[0], apb[1])) bench.report().error(bench.time(), "a LANE_DISABLE write failed");
  apb[0].start(reg::kCmd, true, kCmdRetrain);
  apb[1].start(reg::kCmd, true, kCmdRetrain);
  if (!apb_both(bench, apb[0], apb[1])) bench.report().error(bench.time(), "a CMD write failed");

  bool done = bench.run_until(
      [&] {
        return bench.monitor(0).carrying_flits() && bench.monitor(1).carrying_flits() &&
               bench.monitor(0).map().epoch != epoch[0] && bench.monitor(1).map().epoch != epoch[1] &&
               !bench.monitor(0).map().contains(lane_a) && !bench.monitor(0).map().contains(lane_b) &&
               !bench.monitor(1).map().contains(lane_a) && !bench.monitor(1).map().contains(lane_b);
      },
      40000);
  if (!done) bench.report().error(bench.time(), "maps still carry the disabled lanes after the retrain");
  check_map(bench, 0, kNumLanes, {lane_a, lane_b});
  check_map(bench, 1, kNumLanes, {lane_a, lane_b});
  bench.run(5000);
  return result(bench, "lane_disable_both");
}

// x32, x16, x8 and back to x32 in both directions under saturated traffic
int test_width_cycle(BenchOptions& options) {
  if (kSmall) {
    std::printf("TEST NOT APPLICABLE: width_cycle needs the x32 build\n");
    return 1;
  }
  options.max_skew = 2;
  Bench bench(options);
  bench.saturate(0);
  bench.saturate(1);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "width_cycle");
  bench.run(2000);

  for (int code : {1, 0, 2}) {
    int width = static_cast<int>(kWidthCode[code]);
    for (int end = 0; end < kEnds; end++) {
      uint32_t ctrl = apb[end].read_ok(reg::kCtrl);
      apb[end].write_ok(reg::kCtrl, (ctrl & ~kMaxWidthMask) | (static_cast<uint32_t>(code) << kMaxWidthShift));
      apb[end].write_ok(reg::kCmd, kCmdRetrain);
    }
    uint64_t start = bench.time();
    bool done = bench.run_until(
        [&] {
          return bench.monitor(0).carrying_flits() && bench.monitor(1).carrying_flits() &&
                 bench.monitor(0).map().width == width && bench.monitor(1).map().width == width;
        },
        40000);
    if (!done) bench.report().error(bench.time(), "maps not at x%d 40000 cycles after the retrain", width);
    std::printf("x%d on both directions %llu cycles after the retrain\n", width,
                static_cast<unsigned long long>(bench.time() - start));
    check_map(bench, 0, width, {});
    check_map(bench, 1, width, {});
    bench.run(4000);
  }
  return result(bench, "width_cycle");
}

// REMOTE ACCESS
// Called before every remote access of a round, so a test can aim an error at it
using AccessHook = std::function<void()>;

ApbResult remote_read(ApbPort& near, uint32_t address, const AccessHook& hook) {
  if (hook) hook();
  return near.read(kRemoteBase + address);
}

ApbResult remote_write(ApbPort& near, uint32_t address, uint32_t data, const AccessHook& hook, uint32_t strobe = 0xf) {
  if (hook) hook();
  return near.write(kRemoteBase + address, data, strobe);
}

void expect_remote(Bench& bench, int end, const char* what, const ApbResult& result, bool error, uint32_t data) {
  bool good = error ? result.error() : (result.ok() && result.data == data);
  if (good) return;
  bench.report().error(bench.time(), "end %d remote %s ended with %s, 0x%08x; expected %s, 0x%08x", end, what,
                       apb_status_name(result.status), result.data, error ? "PSLVERR" : "OKAY", data);
}

void remote_round(Bench& bench, ApbPair& apb, const AccessHook& hook = nullptr) {
  for (int end = 0; end < kEnds; end++) {
    ApbPort& near = apb[end];
    ApbPort& far = apb[1 - end];
    near.set_limit(ApbPort::kRemoteLimit);

    ApbResult id = remote_read(near, reg::kId, hook);
    expect_remote(bench, end, "ID read", id, false, kIdValue);
    std::printf("end %d remote read in %llu cycles\n", end, static_cast<unsigned long long>(id.end - id.start));

    uint32_t value = end ? 0x3u : 0x6u;
    expect_remote(bench, end, "FAST_CAP write", remote_write(near, reg::kFastCap, value, hook), false, 0);
    uint32_t local = far.read_ok(reg::kFastCap);
    if (local != value) bench.report().error(bench.time(), "end %d remote write of FAST_CAP %u, far end reads %u", end, value, local);
    expect_remote(bench, end, "FAST_CAP read", remote_read(near, reg::kFastCap, hook), false, value);
    far.write_ok(reg::kWrr, 0x12345678u);
    expect_remote(bench, end, "WRR read", remote_read(near, reg::kWrr, hook), false, 0x12345678u);
    far.write_ok(reg::kWrr, 0x55555555u);
    expect_remote(bench, end, "FAST_CAP restore", remote_write(near, reg::kFastCap, 4, hook), false, 0);

    // A far clearing read clears at the far end
    far.read_ok(reg::kRetrains);
    expect_remote(bench, end, "RETRAINS read", remote_read(near, reg::kRetrains, hook), false, 0);

    // Errors: unmapped, read-only, the far end's own window, and a partial write that is never sent
    expect_remote(bench, end, "unmapped read", remote_read(near, 0x03C, hook), true, 0);
    expect_remote(bench, end, "unmapped write", remote_write(near, 0x03C, 1, hook), true, 0);
    expect_remote(bench, end, "ID write", remote_write(near, reg::kId, 0, hook), true, 0);
    expect_remote(bench, end, "REMOTE read", remote_read(near, kRemoteBase, hook), true, 0);
    expect_remote(bench, end, "write with PSTRB 0x1", near.write(kRemoteBase + reg::kFastCap, 0x9, 0x1), true, 0);
    if (far.read_ok(reg::kFastCap) != 4) bench.report().error(bench.time(), "end %d partial remote write took effect", end);
    near.set_limit(ApbPort::kLocalLimit);
  }
}

int test_remote_access(BenchOptions& options) {
  Bench bench(options);
  all_sources(bench, true, 0.3);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "remote_access");
  bench.run(1000);
  remote_round(bench, apb);
  for (int end = 0; end < kEnds; end++) {
    if (apb[end].read_ok(reg::kIrqStatus) & kIrqRemoteTimeout) {
      bench.report().error(bench.time(), "end %d remote_timeout set without a timeout", end);
    }
  }
  bench.run(2000);
  return result(bench, "remote_access");
}

// One bit flipped on one sideband wire during every remote access. One retransmission costs at
// most a sideband timeout and a frame, well inside the remote timeout, so every access must succeed.
int test_remote_sideband_errors(BenchOptions& options) {
  Bench bench(options);
  all_sources(bench, true, 0.3);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "remote_sideband_errors");
  bench.run(1000);

  uint64_t flip_at = 0;
  int wire = 0;
  bench.on_cycle.push_back([&] {
    if (flip_at == 0 || bench.time() < flip_at) return;
    bench.sideband(wire).flip_next();
    flip_at = 0;
  });
  uint64_t aimed = 0;
  remote_round(bench, apb, [&] {
    wire = static_cast<int>(bench.rng()() & 1);
    flip_at = bench.time() + 20 + bench.rng()() % 1400;
    aimed++;
  });
  flip_at = 0;
  uint64_t flips = bench.sideband(0).flips + bench.sideband(1).flips;
  std::printf("%llu remote accesses, sideband bit flips %llu\n", static_cast<unsigned long long>(aimed),
              static_cast<unsigned long long>(flips));
  if (flips < aimed / 2) {
    bench.report().error(bench.time(), "setup: %llu flips for %llu accesses", static_cast<unsigned long long>(flips),
                         static_cast<unsigned long long>(aimed));
  }
  bench.run(2000);
  return result(bench, "remote_sideband_errors");
}

// The far end stays in reset until the access has ended with PSLVERR
int test_remote_far_reset(BenchOptions& options) {
  Bench bench(options);
  all_sources(bench, true, 0.3);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "remote_far_reset");
  bench.run(1000);
  apb[0].write_ok(reg::kIrqStatus, kIrqAll);

  bench.set_reset(1, true);
  bench.run(10);
  apb[0].set_limit(ApbPort::kRemoteLimit);
  ApbResult read = apb[0].read(kRemoteBase + reg::kId);
  apb[0].set_limit(ApbPort::kLocalLimit);
  uint64_t cycles = read.end - read.start;
  std::printf("remote read with the far end in reset ended with %s after %llu cycles\n", apb_status_name(read.status),
              static_cast<unsigned long long>(cycles));
  if (!read.error()) {
    bench.report().error(bench.time(), "remote read of a far end in reset ended with %s", apb_status_name(read.status));
  } else if (cycles < kRemoteTimeout || cycles > kRemoteTimeout + 8) {
    bench.report().error(bench.time(), "remote read ended %llu cycles after its setup phase, the timeout is %u",
                         static_cast<unsigned long long>(cycles), kRemoteTimeout);
  }
  uint32_t status = apb[0].read_ok(reg::kIrqStatus);
  if (!(status & kIrqRemoteTimeout)) bench.report().error(bench.time(), "IRQ_STATUS 0x%02x lacks remote_timeout", status);
  bool logged = false;
  for (int entry = 0; entry < 16; entry++) logged = logged || (apb[0].read_ok(reg::kErrlog0 + 8u * entry) & 0xff) == kLogRemoteTimeout;
  if (!logged) bench.report().error(bench.time(), "no remote timeout entry in the error log");

  // End 0 may have gone to LINK_DOWN with no far lanes, which only a reset leaves
  bench.reset_both(20);
  if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "remote_far_reset");
  remote_round(bench, apb);
  return result(bench, "remote_far_reset");
}

// One adapter reset while a remote read is on the sideband, once as the request goes out and once
// while the answer is due
int test_reset_remote_pending(BenchOptions& options) {
  Bench bench(options);
  all_sources(bench, true, 0.3);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "reset_remote_pending");
  bench.run(1000);

  for (int reset_end : {0, 1}) {
    for (uint64_t delay : {300u, 1000u}) {
      apb[0].write_ok(reg::kIrqStatus, kIrqAll);
      apb[0].set_limit(ApbPort::kRemoteLimit);
      apb[0].start(kRemoteBase + reg::kId, false);
      bench.run(delay);
      if (!apb[0].busy()) {
        bench.report().note(bench.time(), "remote read answered within %llu cycles", static_cast<unsigned long long>(delay));
      }
      bench.set_reset(reset_end, true);
      if (reset_end == 0) apb[0].abandon();
      bench.run(50);
      bench.set_reset(reset_end, false);

      // A far reset reaches end 0 as a link reset, which cancels the access without a timeout
      if (reset_end == 1) {
        bench.run_until([&] { return !apb[0].busy(); }, ApbPort::kRemoteLimit + 10);
        const ApbResult& read = apb[0].result();
        std::printf("remote read across a reset of end 1 after %llu cycles ended with %s, 0x%08x, %llu cycles after "
                    "its setup\n", static_cast<unsigned long long>(delay), apb_status_name(read.status), read.data,
                    static_cast<unsigned long long>(read.end - read.start));
        if (read.status == ApbStatus::kTimeout || (read.ok() && read.data != kIdValue)) {
          bench.report().error(bench.time(), "remote read across a far reset ended with %s, 0x%08x",
                               apb_status_name(read.status), read.data);
        }
        if (read.error() && read.end - read.start >= kRemoteTimeout) {
          bench.report().error(bench.time(), "remote read across a far reset ran into the remote timeout");
        }
      }
      if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "reset_remote_pending");
      bench.run(1000);

      // A fresh read of another register gets its own answer, never the old one
      ApbResult fresh = apb[0].read(kRemoteBase + reg::kFastCap);
      expect_remote(bench, 0, "FAST_CAP read after a reset", fresh, false, 0x4);
      if (reset_end == 1 && (apb[0].read_ok(reg::kIrqStatus) & kIrqRemoteTimeout)) {
        bench.report().error(bench.time(), "remote_timeout raised by an access a link reset cancelled");
      }
      apb[0].set_limit(ApbPort::kLocalLimit);
    }
  }
  bench.run(2000);
  return result(bench, "reset_remote_pending");
}

// RESET
// Runs one access with its setup phase in the given cycle relative to the release of rst_n: -1 puts
// the setup phase in the last cycle with rst_n low. The port checks the cycle PREADY comes in.
ApbResult access_around_reset(Bench& bench, ApbPort& port, int end, int setup_cycle, uint32_t address, bool write,
                              uint32_t data) {
  bench.set_reset(end, true);
  bench.run(30);
  if (setup_cycle < 0) {
    port.start(address, write, data);
    bench.run(static_cast<uint64_t>(-setup_cycle));
    bench.set_reset(end, false);
  } else {
    bench.set_reset(end, false);
    bench.run(static_cast<uint64_t>(setup_cycle));
    port.start(address, write, data);
  }
  bench.run_until([&] { return !port.busy(); }, 100);
  return port.result();
}

int test_apb_after_reset(BenchOptions& options) {
  Bench bench(options);
  all_sources(bench, true, 0.3);
  ApbPair apb(bench);
  if (!bring_up(bench) || !registers_answer(bench, apb)) return result(bench, "apb_after_reset");
  bench.run(1000);

  for (int end = 0; end < kEnds; end++) {
    ApbPort& port = apb[end];
    for (int setup_cycle : {-1, 0, 1, 2}) {
      ApbResult read = access_around_reset(bench, port, end, setup_cycle, reg::kId, false, 0);
      if (!read.ok() || read.data != kIdValue) {
        bench.report().error(bench.time(), "end %d ID read, setup in cycle %d after reset: %s, 0x%08x", end,
                             setup_cycle, apb_status_name(read.status), read.data);
      }
      ApbResult write = access_around_reset(bench, port, end, setup_cycle, reg::kIrqEnable, true, 0x81);
      uint32_t enable = port.read_ok(reg::kIrqEnable);
      if (!write.ok() || enable != 0x81) {
        bench.report().error(bench.time(), "end %d IRQ_ENABLE write, setup in cycle %d after reset: %s, reads 0x%02x",
                             end, setup_cycle, apb_status_name(write.status), enable);
      }
    }

    // Held through the reset, the access is taken once the adapter is out of reset and reads the reset value
    bench.set_reset(end, true);
    bench.run(10);
    port.start(reg::kIrqEnable, false);
    bench.run(20);
    if (!port.busy()) bench.report().error(bench.time(), "end %d APB access completed in reset", end);
    bench.set_reset(end, false);
    bench.run_until([&] { return !port.busy(); }, 100);
    const ApbResult& held = port.result();
    if (!held.ok() || held.data != 0) {
      bench.report().error(bench.time(), "end %d read held through reset: %s, 0x%08x", end,
                           apb_status_name(held.status), held.data);
    }
    if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "apb_after_reset");
    bench.run(1000);
  }

  // Both ends at once
  bench.reset_both(30);
  apb[0].start(reg::kId, false);
  apb[1].start(reg::kId, false);
  apb_both(bench, apb[0], apb[1]);
  for (int end = 0; end < kEnds; end++) {
    if (!apb[end].result().ok() || apb[end].result().data != kIdValue) {
      bench.report().error(bench.time(), "end %d ID read after the reset of both: %s, 0x%08x", end,
                           apb_status_name(apb[end].result().status), apb[end].result().data);
    }
  }
  if (!bench.wait_link_up(kBringUpCycles)) return result(bench, "apb_after_reset");
  bench.run(2000);
  return result(bench, "apb_after_reset");
}

LinkTestEntry reg_map_entry("reg_map", test_reg_map);
LinkTestEntry irq_entry("irq", test_irq);
LinkTestEntry counters_entry("counters", test_counters);
LinkTestEntry errlog_entry("errlog_wrap", test_errlog_wrap);
LinkTestEntry stall_entry("reconfig_stall", test_reconfig_stall);
LinkTestEntry drain_entry("drain_far_buffer", test_drain_far_buffer);
LinkTestEntry drain_timeout_entry("drain_timeout", test_drain_timeout);
LinkTestEntry idle_entry("enable_idle_link", test_enable_idle_link);
LinkTestEntry back_to_back_entry("commit_back_to_back", test_commit_back_to_back);
LinkTestEntry both_ends_entry("commit_both_ends", test_commit_both_ends);
LinkTestEntry lane_disable_entry("lane_disable_both", test_lane_disable_both);
LinkTestEntry width_entry("width_cycle", test_width_cycle);
LinkTestEntry remote_entry("remote_access", test_remote_access);
LinkTestEntry remote_errors_entry("remote_sideband_errors", test_remote_sideband_errors);
LinkTestEntry remote_reset_entry("remote_far_reset", test_remote_far_reset);
LinkTestEntry remote_pending_entry("reset_remote_pending", test_reset_remote_pending);
LinkTestEntry apb_reset_entry("apb_after_reset", test_apb_after_reset);

}  // namespace
