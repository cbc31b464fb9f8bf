#include <cstdio>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr uint64_t kBringUpCycles = 60000;
constexpr int kExitNotRunnable = 2;
constexpr int kCutLane = 7;

constexpr uint32_t kAxiOff = AGD_STACK_COH | AGD_STACK_STREAM;

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

bool registers_present(Bench& bench) {
  uint32_t id = 0;
  bool ok = bench.apb_read(0, AGD_ID, id);
  if (!ok || id != AGD_ID_VALUE) {
    std::printf("TEST NOT RUNNABLE: the register file does not answer (ID read %s, %08x)\n", ok ? "ok" : "PSLVERR", id);
    return false;
  }
  return true;
}

// The subordinate must take a first request soon after link up, or nothing else in the test can run
bool axi_running(Bench& bench) {
  const AxiStats& stats = bench.axi().stats();
  bool taken = bench.run_until([&stats] { return stats.taken[kWrite] + stats.taken[kRead] > 0; }, 5000);
  if (!taken) {
    bench.report().error(bench.time(), "no AXI request taken within 5000 cycles of link up");
    bench.axi().abandon();
  }
  return taken;
}

void quiet_end(Bench& bench, int end) {
  bench.axi().driver(end).max_outstanding = {0, 0};
}

void short_bursts(AxiDriver& driver, int max_len) {
  driver.max_len = max_len;
  driver.full_length_chance = 0.0;
}

// TESTS
int test_axi_random(BenchOptions& options) {
  options.delay = {60, 60};
  options.max_skew = 2;
  Bench bench(options);
  for (int end = 0; end < kEnds; end++) bench.backpressure(end, 0.8, 0.0003);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  for (int end = 0; end < kEnds; end++) axi.driver(end).gap = 0.7;
  if (!bring_up(bench) || !axi_running(bench)) return bench.finish("axi_random");

  bench.run(20000);
  bench.channel(0).set_ber(1e-5);
  bench.channel(1).set_ber(1e-5);
  bench.run(15000);
  bench.channel(0).set_ber(0.0);
  bench.channel(1).set_ber(0.0);
  uint64_t naks = bench.checker().stats(0).nak_episodes + bench.checker().stats(1).nak_episodes;
  if (naks == 0) bench.report().error(bench.time(), "no NAK under bit errors");

  bench.channel(0).lane(kCutLane).set_fault(LaneFault::kCutLow);
  bool repaired = bench.run_until(
      [&bench] { return bench.monitor(0).carrying_flits() && !bench.monitor(0).map().contains(kCutLane); }, 30000);
  if (!repaired) bench.report().error(bench.time(), "lane %d cut and no flits without it within 30000 cycles", kCutLane);
  bench.run(15000);

  // Every burst type, every ID, the longest burst, every response code, W before AW, interleaved R
  const AxiStats& stats = axi.stats();
  int ids = 0;
  for (bool seen : stats.ids) ids += seen;
  bool covered = stats.bursts[kBurstFixed] && stats.bursts[kBurstIncr] && stats.bursts[kBurstWrap] &&
                 ids == kAxiIds && stats.max_len == 255 && stats.early_w && stats.narrow && stats.locked &&
                 stats.interleaved_r;
  for (int kind = 0; kind < 2; kind++) {
    for (int resp = 0; resp < 4; resp++) covered = covered && stats.resp[kind][resp] > 0;
  }
  if (!covered) bench.report().error(bench.time(), "random AXI traffic missed a case (see the AXI lines below)");
  return bench.finish("axi_random");
}

// 64 reads and 64 writes outstanding from A, with B's memory holding every response
int test_axi_outstanding(BenchOptions& options) {
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  quiet_end(bench, 1);
  AxiDriver& driver = axi.driver(0);
  driver.gap = 0.0;
  driver.max_outstanding = {kAxiTags + 1, kAxiTags + 1};
  driver.error_region_chance = 0.0;
  short_bursts(driver, 3);
  axi.memory(1).hold_responses = true;
  if (!bring_up(bench) || !axi_running(bench)) return bench.finish("axi_outstanding");

  bool full = bench.run_until(
      [&driver] { return driver.outstanding(kWrite) == kAxiTags && driver.outstanding(kRead) == kAxiTags; }, 30000);
  if (!full) {
    bench.report().error(bench.time(), "only %d writes and %d reads outstanding after 30000 cycles",
                         driver.outstanding(kWrite), driver.outstanding(kRead));
  }

  // With every tag taken, the next AW and AR wait
  bench.run(3000);
  const AxiStats& stats = axi.stats();
  if (!driver.presenting()) bench.report().error(bench.time(), "setup: no 65th request presented");
  if (stats.max_outstanding[kWrite] > kAxiTags || stats.max_outstanding[kRead] > kAxiTags) {
    bench.report().error(bench.time(), "subordinate took %d writes and %d reads at once, more than its %d tags",
                         stats.max_outstanding[kWrite], stats.max_outstanding[kRead], kAxiTags);
  }
  uint64_t at_memory = axi.memory(1).outstanding();
  std::printf("outstanding at A: %d writes, %d reads; at B's memory: %llu\n", driver.outstanding(kWrite),
              driver.outstanding(kRead), static_cast<unsigned long long>(at_memory));
  bench.report().measure("axi_outstanding_writes", driver.outstanding(kWrite), "txns", ">= 64",
                         driver.outstanding(kWrite) >= kAxiTags);
  bench.report().measure("axi_outstanding_reads", driver.outstanding(kRead), "txns", ">= 64",
                         driver.outstanding(kRead) >= kAxiTags);
  if (at_memory != 2 * kAxiTags) {
    bench.report().error(bench.time(), "B's memory holds %llu transactions, expected all %d",
                         static_cast<unsigned long long>(at_memory), 2 * kAxiTags);
  }

  axi.memory(1).hold_responses = false;
  bench.run(5000);
  return bench.finish("axi_outstanding");
}

// R held at A's port fills VC 2 at A, and B responses must still come back and free write tags
int test_axi_b_under_r_stall(BenchOptions& options) {
  constexpr int kReads = 4;
  constexpr int kWritesDone = 2 * kAxiTags;
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  quiet_end(bench, 1);
  AxiDriver& driver = axi.driver(0);
  driver.gap = 0.0;
  driver.error_region_chance = 0.0;
  driver.write_share = 0.0;
  driver.max_outstanding = {0, kReads};
  driver.ready[1].hold = true;
  driver.shape = [](AxiTxn& txn) {
    if (txn.kind != kRead) return;
    txn.ax.burst = kBurstIncr;
    txn.ax.size = 4;
    txn.ax.len = 255;
    txn.ax.lock = false;
    txn.ax.addr &= ~0xfffull;
  };
  if (!bring_up(bench) || !axi_running(bench)) return bench.finish("axi_b_under_r_stall");

  // 1,024 read beats requested, none taken
  bench.run_until([&driver] { return driver.outstanding(kRead) == kReads; }, 10000);
  bench.run(3000);
  if (driver.outstanding(kRead) != kReads) bench.report().error(bench.time(), "setup: only %d reads outstanding", driver.outstanding(kRead));

  driver.shape = nullptr;
  driver.write_share = 1.0;
  driver.max_outstanding = {kAxiTags, kReads};
  short_bursts(driver, 7);
  const AxiStats& stats = axi.stats();
  uint64_t before = stats.completed[kWrite];
  bool reached = bench.run_until([&driver] { return driver.outstanding(kWrite) == kAxiTags; }, 20000);
  if (!reached) bench.report().error(bench.time(), "64 writes never outstanding at once (%d)", driver.outstanding(kWrite));
  bool flowed = bench.run_until([&] { return stats.completed[kWrite] - before >= kWritesDone; }, 40000);
  std::printf("with RREADY low: %llu writes completed, %llu R beats taken, %d reads outstanding\n",
              static_cast<unsigned long long>(stats.completed[kWrite] - before),
              static_cast<unsigned long long>(stats.r_beats), driver.outstanding(kRead));
  if (!flowed) {
    bench.report().error(bench.time(), "only %llu writes completed with RREADY low, expected %d",
                         static_cast<unsigned long long>(stats.completed[kWrite] - before), kWritesDone);
  }
  if (stats.r_beats != 0) bench.report().error(bench.time(), "R beats taken while RREADY was low");

  driver.ready[1].hold = false;
  bench.run(3000);
  return bench.finish("axi_b_under_r_stall");
}

// B reset while A has a write burst half sent and reads outstanding
int test_axi_far_reset(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  for (int end = 0; end < kEnds; end++) axi.driver(end).gap = 0.3;
  axi.driver(0).full_length_chance = 0.2;
  if (!bring_up(bench) || !axi_running(bench)) return bench.finish("axi_far_reset");

  bench.run(2000);
  AxiDriver& driver = axi.driver(0);
  bool ready = bench.run_until([&driver] { return driver.mid_write() && driver.outstanding(kRead) > 0; }, 20000);
  if (!ready) bench.report().error(bench.time(), "setup: no write burst in progress with reads outstanding");
  std::printf("reset of B at cycle %llu with %d writes and %d reads outstanding at A\n",
              static_cast<unsigned long long>(bench.time()), driver.outstanding(kWrite), driver.outstanding(kRead));
  bench.set_reset(1, true);
  bench.run(50);
  bench.set_reset(1, false);
  if (bench.wait_link_up(kBringUpCycles)) bench.run(10000);

  const AxiStats& stats = axi.stats();
  if (stats.flagged_errors[kWrite] + stats.flagged_errors[kRead] == 0) {
    bench.report().error(bench.time(), "no transaction outstanding at the reset ended in SLVERR");
  }
  return bench.finish("axi_far_reset");
}

// A reset under traffic both ways, with a request presented in its first cycle after reset
int test_axi_reset_local(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  for (int end = 0; end < kEnds; end++) axi.driver(end).gap = 0.3;
  if (!bring_up(bench) || !axi_running(bench)) return bench.finish("axi_reset_local");

  bench.run(3000);
  bench.run_until([&axi] { return axi.driver(0).mid_write(); }, 20000);
  bench.set_reset(0, true);
  bench.run(40);
  bench.set_reset(0, false);
  bench.run(1);
  if (axi.driver(0).first_cycle_presented == 0) {
    bench.report().error(bench.time(), "setup: no AXI request presented in the first cycle after reset");
  }
  if (bench.wait_link_up(kBringUpCycles)) bench.run(10000);
  return bench.finish("axi_reset_local");
}

// Fewer than 8 usable lanes each way: LINK_DOWN at both ends, then a software retrain. The
// sideband stays up, because a failed sideband holds until reset and no retrain could follow it.
int test_axi_linkdown_retrain(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  quiet_end(bench, 1);
  axi.driver(0).gap = 0.3;
  axi.driver(0).full_length_chance = 0.2;
  if (!bring_up(bench)) return bench.finish("axi_linkdown_retrain");
  if (!registers_present(bench)) return kExitNotRunnable;
  if (!axi_running(bench)) return bench.finish("axi_linkdown_retrain");

  bench.run(2000);
  AxiDriver& driver = axi.driver(0);
  bench.run_until([&driver] { return driver.mid_write() && driver.outstanding(kRead) > 0; }, 20000);

  // Seven lanes left each way
  std::vector<int> cut;
  for (int lane = 7; lane < kPhysLanes; lane++) cut.push_back(lane);
  axi.link_down(true);
  for (int end = 0; end < kEnds; end++) {
    for (int lane : cut) bench.channel(end).lane(lane).set_fault(LaneFault::kCutLow);
  }
  uint32_t status[2] = {0, 0};
  bool down = bench.run_until(
      [&] {
        if (bench.time() % 500 != 0) return false;
        for (int end = 0; end < kEnds; end++) bench.apb_read(end, AGD_IRQ_STATUS, status[end]);
        return (status[0] & AGD_IRQ_LINK_DOWN) && (status[1] & AGD_IRQ_LINK_DOWN);
      },
      300000);
  if (!down) {
    bench.report().error(bench.time(), "no LINK_DOWN at both ends (IRQ_STATUS %08x and %08x)", status[0], status[1]);
    return bench.finish("axi_linkdown_retrain");
  }
  bench.run(3000);
  for (int end = 0; end < kEnds; end++) {
    uint32_t state = 0;
    bench.apb_read(end, AGD_STATUS, state);
    std::printf("end %d STATUS %08x in LINK_DOWN\n", end, state);
  }
  const AxiStats& stats = axi.stats();
  if (stats.flagged_errors[kWrite] + stats.flagged_errors[kRead] == 0) {
    bench.report().error(bench.time(), "no AXI transaction completed with SLVERR in LINK_DOWN");
  }

  // Lanes back, failed marks cleared, retrain from software at both ends
  for (int end = 0; end < kEnds; end++) {
    for (int lane : cut) bench.channel(end).lane(lane).set_fault(LaneFault::kNone);
  }
  for (int end = 0; end < kEnds; end++) {
    bench.apb_write(end, AGD_IRQ_STATUS, AGD_IRQ_LINK_DOWN);
    if (!bench.apb_write(end, AGD_CMD, AGD_CMD_CLEAR_FAILED | AGD_CMD_RETRAIN)) {
      bench.report().error(bench.time(), "end %d CMD retrain write failed", end);
    }
  }
  bool up = bench.wait_link_up(kBringUpCycles);
  for (int end = 0; end < kEnds; end++) {
    uint32_t state = 0;
    bench.apb_read(end, AGD_STATUS, state);
    std::printf("end %d STATUS %08x after the retrain\n", end, state);
  }
  if (!up) return bench.finish("axi_linkdown_retrain");
  axi.link_down(false);

  // AW and AR stay closed until every tag from before LINK_DOWN has had its response discarded.
  // At x8 the R beats of the cut reads can take longer than 15,000 cycles to come back, so new
  // requests are looked for only once none of those responses is still due.
  uint64_t link_up = bench.time();
  if (!bench.run_until([&driver] { return driver.waiting_zombies() == 0; }, 115000)) {
    bench.report().error(bench.time(), "%d transactions from before LINK_DOWN still await their response",
                         driver.waiting_zombies());
    return bench.finish("axi_linkdown_retrain");
  }
  uint64_t drained = bench.time() - link_up;
  std::printf("last response from before LINK_DOWN went by %llu cycles after link up\n",
              static_cast<unsigned long long>(drained));
  if (drained < 15000) bench.run(15000 - drained);
  std::printf("AXI: %llu transactions from before LINK_DOWN had their response discarded, %llu WSTRB 0 closing beats, "
              "%llu cycles with a request held back\n",
              static_cast<unsigned long long>(stats.zombies_released), static_cast<unsigned long long>(stats.closing_w),
              static_cast<unsigned long long>(stats.held_cycles));
  if (stats.zombies_released == 0) {
    bench.report().error(bench.time(), "no transaction from before LINK_DOWN had its response go by after the cut");
  }
  uint64_t taken = stats.taken[kWrite] + stats.taken[kRead];
  bench.run(5000);
  if (stats.taken[kWrite] + stats.taken[kRead] == taken) {
    bench.report().error(bench.time(), "no AXI request taken from %llu to %llu cycles after link up",
                         static_cast<unsigned long long>(bench.time() - link_up - 5000),
                         static_cast<unsigned long long>(bench.time() - link_up));
  }
  return bench.finish("axi_linkdown_retrain");
}

bool commit_stacks(Bench& bench, uint32_t enable, uint64_t timeout) {
  bench.apb_write(0, AGD_SHADOW_CTRL, enable);
  bench.apb_write(0, AGD_COMMIT, AGD_COMMIT_GO);
  uint32_t status = 1;
  return bench.run_until(
      [&] {
        if (bench.time() % 100 != 0) return false;
        bench.apb_read(0, AGD_CFG_STATUS, status);
        return (status & AGD_CFG_STATUS_PENDING_MASK) == 0;
      },
      timeout);
}

// AXI disabled with transactions outstanding both ways, then enabled again
int test_axi_stack_toggle(BenchOptions& options) {
  Bench bench(options);
  AxiTraffic& axi = bench.axi();
  axi.enable(true);
  for (int end = 0; end < kEnds; end++) axi.driver(end).gap = 0.2;
  if (!bring_up(bench)) return bench.finish("axi_stack_toggle");
  if (!registers_present(bench)) return kExitNotRunnable;
  if (!axi_running(bench)) return bench.finish("axi_stack_toggle");
  bench.run(3000);

  for (int round = 0; round < 2; round++) {
    axi.traffic(false);
    int outstanding = axi.driver(0).outstanding(kWrite) + axi.driver(0).outstanding(kRead);
    if (outstanding == 0) bench.report().error(bench.time(), "setup: nothing outstanding at the disable");
    if (!commit_stacks(bench, kAxiOff, 40000)) {
      bench.report().error(bench.time(), "AXI disable never switched (round %d)", round);
      break;
    }
    for (int end = 0; end < kEnds; end++) {
      if (axi.driver(end).outstanding(kWrite) + axi.driver(end).outstanding(kRead) != 0) {
        bench.report().error(bench.time(), "AXI disable switched with transactions of end %d outstanding", end);
      }
    }

    // Requests presented to a disabled stack wait
    axi.traffic(true);
    const AxiStats& stats = axi.stats();
    uint64_t taken = stats.taken[kWrite] + stats.taken[kRead];
    bench.run(3000);
    if (stats.taken[kWrite] + stats.taken[kRead] != taken) {
      bench.report().error(bench.time(), "AXI request taken while the stack was disabled");
    }
    if (!commit_stacks(bench, AGD_SHADOW_CTRL_RESET, 40000)) {
      bench.report().error(bench.time(), "AXI enable never switched (round %d)", round);
      break;
    }
    bench.run(5000);
  }
  return bench.finish("axi_stack_toggle");
}

// SCOREBOARD SELF-CHECK
// The drivers and memories run through a C++ stand-in for the bridges while both adapters stay in
// reset. Clean traffic must pass, and each fault the stand-in injects must be caught.
uint64_t run_ideal(BenchOptions& options, AxiIdealBridge::Fault fault, uint64_t cycles, bool quiet) {
  Bench bench(options);
  bench.report().silent = quiet;
  AxiTraffic& axi = bench.axi();
  axi.use_ideal_bridge(fault);
  for (int end = 0; end < kEnds; end++) axi.driver(end).gap = 0.3;
  bench.run(cycles);
  axi.traffic(false);
  if (!bench.run_until([&axi] { return axi.idle(); }, 40000)) {
    bench.report().error(bench.time(), "AXI traffic through the stand-in did not drain");
  }
  axi.final_check();
  if (!quiet) axi.summary();
  return bench.report().errors();
}

int test_axi_model(BenchOptions& options) {
  uint64_t errors = run_ideal(options, AxiIdealBridge::Fault::kNone, 40000, false);
  int failures = errors != 0;
  const std::pair<AxiIdealBridge::Fault, const char*> faults[] = {
      {AxiIdealBridge::Fault::kRData, "R data bit flipped"},
      {AxiIdealBridge::Fault::kBResp, "B response changed"},
      {AxiIdealBridge::Fault::kAddress, "request address changed"},
      {AxiIdealBridge::Fault::kWStrb, "W strobe changed"},
      {AxiIdealBridge::Fault::kRLast, "RLAST inverted"},
  };
  for (const auto& fault : faults) {
    uint64_t caught = run_ideal(options, fault.first, 8000, true);
    std::printf("fault %-24s %llu errors\n", fault.second, static_cast<unsigned long long>(caught));
    failures += caught == 0;
  }
  std::printf("%s axi_model (%llu errors on clean traffic, %d checks failed)\n", failures ? "FAIL" : "PASS",
              static_cast<unsigned long long>(errors), failures);
  return failures ? 1 : 0;
}

}  // namespace

const std::map<std::string, LinkTest>& axi_tests() {
  static const std::map<std::string, LinkTest> table = {
      {"axi_model", test_axi_model},
      {"axi_random", test_axi_random},
      {"axi_outstanding", test_axi_outstanding},
      {"axi_b_under_r_stall", test_axi_b_under_r_stall},
      {"axi_far_reset", test_axi_far_reset},
      {"axi_reset_local", test_axi_reset_local},
      {"axi_linkdown_retrain", test_axi_linkdown_retrain},
      {"axi_stack_toggle", test_axi_stack_toggle},
  };
  return table;
}

}  // namespace agd
