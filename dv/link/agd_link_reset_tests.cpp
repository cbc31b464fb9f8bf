#include <array>
#include <cstdio>
#include <vector>

#include "agd_link_axi.h"
#include "agd_link_bench.h"
#include "agd_link_regs.h"
#include "agd_regs.h"

namespace agd {

namespace {

constexpr int kStream = 4;
constexpr uint64_t kBringUpCycles = 60000;
constexpr uint32_t kMaxWidthShift = 4;
constexpr uint32_t kMaxWidthMask = 0x3u << kMaxWidthShift;
constexpr uint32_t kMaxWidthX16 = 1;
constexpr uint32_t kMaxWidthX32 = 2;

// Readies are polled after the clock edge, and the monitor may lock a few cycles after the last row
// of the far end's first flit, so the bound is loosened by a few cycles. A port opened on ACTIVE
// alone would still be early by about two channel delays.
constexpr uint64_t kPollSlack = 8;

bool bring_up(Bench& bench) {
  bench.reset_both(20);
  return bench.wait_link_up(kBringUpCycles);
}

bool registers_answer(Bench& bench, ApbPort& port) {
  ApbResult id = port.read(AGD_ID);
  if (id.ok() && id.data == kIdValue) return true;
  bench.report().error(bench.time(), "end %d ID read ended with %s, 0x%08x: no register file", port.end(),
                       apb_status_name(id.status), id.data);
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
    driver.gap = 0.5;
    driver.max_len = 31;
    driver.full_length_chance = 0.0;
  }
}

// Ports of an end stay closed until the new session: a credit count can reach them only in a flit
// that the far end sent after its own link reset, one channel delay earlier
class OpenWatch {
 public:
  // The hook keeps this pointer, so a watch is never copied or moved
  OpenWatch(Bench& bench, int end) : bench_(bench), end_(end) {
    bench.on_cycle.push_back([this] { cycle(); });
  }
  OpenWatch(const OpenWatch&) = delete;
  OpenWatch& operator=(const OpenWatch&) = delete;

  void arm() {
    armed_ = true;
    far_flits_ = 0;
    coh_stream_open_ = 0;
    axi_open_ = 0;
  }

  void check(const char* label) {
    int far = 1 - end_;
    uint64_t bound = far_flits_ + static_cast<uint64_t>(bench_.options().delay[far]);
    std::printf("%s: end %d released in cycle %llu, far flits of the new session from %llu, coherence and stream "
                "ready in %llu, AXI ready in %llu\n", label, end_,
                static_cast<unsigned long long>(bench_.released_at(end_)),
                static_cast<unsigned long long>(far_flits_), static_cast<unsigned long long>(coh_stream_open_),
                static_cast<unsigned long long>(axi_open_));
    if (!far_flits_) {
      bench_.report().error(bench_.time(), "%s: end %d saw no flit of the new session", label, far);
      return;
    }
    if (coh_stream_open_ && coh_stream_open_ + kPollSlack < bound) {
      bench_.report().error(bench_.time(), "%s: end %d coherence or stream ready in cycle %llu, before any credit of "
                            "the new session could arrive (cycle %llu)", label, end_,
                            static_cast<unsigned long long>(coh_stream_open_), static_cast<unsigned long long>(bound));
    }
    if (axi_open_ && axi_open_ + kPollSlack < bound) {
      bench_.report().error(bench_.time(), "%s: end %d AXI subordinate ready in cycle %llu, before any credit of the "
                            "new session could arrive (cycle %llu)", label, end_,
                            static_cast<unsigned long long>(axi_open_), static_cast<unsigned long long>(bound));
    }
    armed_ = false;
  }

 private:
  void cycle() {
    if (!armed_ || bench_.in_reset(end_)) return;
    uint64_t now = bench_.time() - 1;
    int far = 1 - end_;
    if (!far_flits_ && bench_.monitor(far).carrying_flits() && bench_.checker().session_fresh(far)) far_flits_ = now;
    if (!coh_stream_open_) {
      for (int port = 0; port < kPortVcs; port++) {
        if (bench_.tx_ready(end_, port)) coh_stream_open_ = now;
      }
    }
    if (!axi_open_ && (bench_.axi_readies(end_) & 0x7u)) axi_open_ = now;
  }

  Bench& bench_;
  int end_;
  bool armed_ = false;
  uint64_t far_flits_ = 0;
  uint64_t coh_stream_open_ = 0;
  uint64_t axi_open_ = 0;
};

// TESTS
// One end reset in mid-traffic on every stack. In its first cycle with rst_n high it presents a beat
// on the stream, a message on each coherence VC, AW with its first W beat and AR, and the APB setup
// phase whose access phase falls in the first cycle after the adapter leaves reset.
int test_reset_first_cycle_all(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.check_release_cycles = true;
  light_traffic(bench, true);
  for (int end = 0; end < kEnds; end++) bench.axi().driver(end).first_cycle_all = true;
  std::array<ApbPort, kEnds> apb{ApbPort(bench, 0), ApbPort(bench, 1)};
  std::array<OpenWatch, kEnds> watch{OpenWatch(bench, 0), OpenWatch(bench, 1)};
  if (!bring_up(bench) || !registers_answer(bench, apb[0])) return bench.finish("reset_first_cycle_all");

  int first = static_cast<int>(bench.rng()() % 2);
  for (int reset_end : {first, 1 - first}) {
    AxiDriver& driver = bench.axi().driver(reset_end);
    bench.run(1500 + bench.rng()() % 2000);
    bool busy = bench.run_until([&] { return driver.mid_write() && driver.outstanding(kRead) > 0; }, 20000);
    if (!busy) bench.report().error(bench.time(), "setup: end %d has no write burst in progress", reset_end);

    // Reset
    driver.first_cycle_serials.clear();
    driver.first_cycle_completed = 0;
    watch[reset_end].arm();
    bench.set_reset(reset_end, true);
    bench.run(20 + bench.rng()() % 40);

    // First cycle with rst_n high
    bench.set_reset(reset_end, false);
    bench.run(1);
    uint32_t ports = 0;
    for (const auto& access : bench.first_accesses()) {
      if (access.end == reset_end) ports |= 1u << access.port;
    }
    if (ports != (1u << kPortVcs) - 1) {
      bench.report().error(bench.time(), "setup: end %d presented on ports %02x in its first cycle, not on all five",
                           reset_end, ports);
    }
    if (driver.first_cycle_channels != 0x7u) {
      bench.report().error(bench.time(), "setup: end %d presented AXI channels %x in its first cycle, not AW, W and AR",
                           reset_end, driver.first_cycle_channels);
    }

    // APB access phase in the cycle after the second edge, PREADY two cycles later
    uint32_t enable = reset_end ? 0x41u : 0x81u;
    apb[reset_end].start(AGD_IRQ_ENABLE, true, enable);
    bench.run_until([&] { return !apb[reset_end].busy(); }, 100);
    const ApbResult& write = apb[reset_end].result();
    uint64_t expected_end = bench.released_at(reset_end) + 4;
    std::printf("end %d APB write with setup in cycle %llu ended with %s in cycle %llu, expected %llu\n", reset_end,
                static_cast<unsigned long long>(write.start), apb_status_name(write.status),
                static_cast<unsigned long long>(write.end), static_cast<unsigned long long>(expected_end));
    if (!write.ok() || write.end != expected_end) {
      bench.report().error(bench.time(), "end %d IRQ_ENABLE write in the first cycle after reset: %s in cycle %llu, "
                           "expected OKAY in %llu", reset_end, apb_status_name(write.status),
                           static_cast<unsigned long long>(write.end), static_cast<unsigned long long>(expected_end));
    }
    uint32_t readback = apb[reset_end].read_ok(AGD_IRQ_ENABLE);
    if (readback != enable) {
      bench.report().error(bench.time(), "end %d IRQ_ENABLE reads 0x%02x after the first-cycle write of 0x%02x",
                           reset_end, readback, enable);
    }
    apb[reset_end].write_ok(AGD_IRQ_ENABLE, 0);

    // Ports open with the new session, and the first-cycle transactions complete normally
    if (!bench.wait_link_up(kBringUpCycles)) break;
    watch[reset_end].check(reset_end ? "reset of B" : "reset of A");
    bench.run(6000);
    std::printf("end %d: %zu AXI transactions presented in the first cycle, %llu completed\n", reset_end,
                driver.first_cycle_serials.size(), static_cast<unsigned long long>(driver.first_cycle_completed));
    if (driver.first_cycle_completed != driver.first_cycle_serials.size()) {
      bench.report().error(bench.time(), "end %d: %llu of %zu AXI transactions presented in the first cycle after "
                           "reset completed within 6000 cycles of link up", reset_end,
                           static_cast<unsigned long long>(driver.first_cycle_completed),
                           driver.first_cycle_serials.size());
    }
  }
  return bench.finish("reset_first_cycle_all");
}

// A flit of A is hit on the wire and its replay starts; one end is reset at a random cycle of it
int test_reset_during_replay(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.check_release_cycles = true;
  light_traffic(bench, true);
  for (int end = 0; end < kEnds; end++) {
    for (int port = 0; port < kPortVcs; port++) bench.source(end, port).gap = 0.05;
  }

  bool armed = false;
  bool corrupted = false;
  uint64_t replay_start = 0;
  uint64_t last_replay = 0;
  bench.checker().on_sequenced = [&, previous = bench.checker().on_sequenced](const FlitSeen& seen, bool first) {
    if (previous) previous(seen, first);
    if (seen.end != 0 || !armed) return;
    if (first && !corrupted) {
      bench.channel(0).flip[seen.map.phys[seen.map.width / 2]] ^= 1u << 9;
      corrupted = true;
    } else if (corrupted && !first) {
      if (!replay_start) replay_start = seen.time;
      last_replay = seen.time;
    }
  };
  if (!bring_up(bench)) return bench.finish("reset_during_replay");

  for (int round = 0; round < 4; round++) {
    int reset_end = static_cast<int>(bench.rng()() % 2);
    bench.run(1000 + bench.rng()() % 2000);
    replay_start = 0;
    armed = true;

    // A hit that lands in an idle flit or a marker row starts no replay, so the next flit is hit
    for (int attempt = 0; attempt < 4 && !replay_start; attempt++) {
      corrupted = false;
      bench.run_until([&] { return replay_start != 0; }, 2000);
    }
    if (!replay_start) {
      bench.report().error(bench.time(), "round %d: no replay after four hit flits", round);
      break;
    }
    bench.run(bench.rng()() % 100);
    armed = false;
    uint64_t reset_time = bench.time();
    bench.set_reset(reset_end, true);
    bench.run(20 + bench.rng()() % 60);
    bench.set_reset(reset_end, false);
    std::printf("round %d: replay from cycle %llu, end %d reset in cycle %llu, last replayed flit at %llu\n", round,
                static_cast<unsigned long long>(replay_start), reset_end, static_cast<unsigned long long>(reset_time),
                static_cast<unsigned long long>(last_replay));
    if (!bench.wait_link_up(kBringUpCycles)) break;
    bench.run(3000);
  }
  return bench.finish("reset_during_replay");
}

// B lowers max_width and its receive direction retrains; one end is reset at a random cycle of the
// retrain. A reset of A leaves B's limit in force for the new bring-up, a reset of B restores x32.
int test_reset_during_width_change(BenchOptions& options) {
  if (kNumLanes != kDefaultConfig.num_lanes) {
    std::printf("TEST NOT APPLICABLE: reset_during_width_change needs x16, this bench is built at %s\n", kConfig.name);
    return 1;
  }
  options.max_skew = 2;
  Bench bench(options);
  bench.check_release_cycles = true;
  light_traffic(bench, true);
  std::array<ApbPort, kEnds> apb{ApbPort(bench, 0), ApbPort(bench, 1)};
  if (!bring_up(bench) || !registers_answer(bench, apb[1])) return bench.finish("reset_during_width_change");

  int first = static_cast<int>(bench.rng()() % 2);
  for (int reset_end : {first, 1 - first}) {
    bench.run(1000 + bench.rng()() % 2000);
    uint32_t ctrl = apb[1].read_ok(AGD_CTRL);
    apb[1].write_ok(AGD_CTRL, (ctrl & ~kMaxWidthMask) | (kMaxWidthX16 << kMaxWidthShift));
    if (!bench.run_until([&] { return !bench.monitor(0).carrying_flits(); }, 5000)) {
      bench.report().error(bench.time(), "A kept sending flits for 5000 cycles after B lowered max_width");
    }
    bench.run(bench.rng()() % 1500);
    bool switched = bench.monitor(0).carrying_flits() && bench.monitor(0).map().width == 16;
    uint64_t reset_time = bench.time();
    bench.set_reset(reset_end, true);
    bench.run(20 + bench.rng()() % 60);
    bench.set_reset(reset_end, false);
    std::printf("end %d reset in cycle %llu, %s\n", reset_end, static_cast<unsigned long long>(reset_time),
                switched ? "after A had resumed at x16" : "before A resumed at x16");
    if (!bench.wait_link_up(kBringUpCycles)) break;

    int expected = reset_end == 0 ? 16 : 32;
    for (int transmitter = 0; transmitter < kEnds; transmitter++) {
      int width = bench.monitor(transmitter).map().width;
      int want = transmitter == 0 ? expected : 32;
      if (width != want) {
        bench.report().error(bench.time(), "after the reset of end %d, end %d transmits at x%d, expected x%d",
                             reset_end, transmitter, width, want);
      }
    }
    uint32_t limit = (apb[1].read_ok(AGD_CTRL) & kMaxWidthMask) >> kMaxWidthShift;
    uint32_t want_limit = reset_end == 0 ? kMaxWidthX16 : kMaxWidthX32;
    if (limit != want_limit) {
      bench.report().error(bench.time(), "B CTRL max_width %u after the reset of end %d, expected %u", limit,
                           reset_end, want_limit);
    }
    bench.run(3000);

    // Back to x32 before the next round
    if (reset_end == 0) {
      ctrl = apb[1].read_ok(AGD_CTRL);
      apb[1].write_ok(AGD_CTRL, (ctrl & ~kMaxWidthMask) | (kMaxWidthX32 << kMaxWidthShift));
      bool restored = bench.run_until(
          [&] { return bench.monitor(0).carrying_flits() && bench.monitor(0).map().width == 32; }, 30000);
      if (!restored) bench.report().error(bench.time(), "A not back at x32 after B raised max_width");
      bench.run(2000);
    }
  }
  return bench.finish("reset_during_width_change");
}

// A disables its stream while B's stream sink is held, so the drain cannot end; one end is reset at
// a random cycle of the drain. The link reset drops the reconfiguration and enables every stack.
int test_reset_during_drain(BenchOptions& options) {
  options.max_skew = 2;
  Bench bench(options);
  bench.check_release_cycles = true;
  light_traffic(bench, true);
  std::array<ApbPort, kEnds> apb{ApbPort(bench, 0), ApbPort(bench, 1)};
  if (!bring_up(bench) || !registers_answer(bench, apb[0])) return bench.finish("reset_during_drain");

  int first = static_cast<int>(bench.rng()() % 2);
  for (int reset_end : {first, 1 - first}) {
    bench.run(1000 + bench.rng()() % 2000);

    // Fill B's stream buffer, then ask for the stream off
    bench.sink(1, kStream).hold = true;
    bench.source(0, kStream).gap = 0.0;
    bench.run(3000);
    apb[0].write_ok(AGD_SHADOW_CTRL, AGD_STACK_AXI | AGD_STACK_COH);
    apb[0].write_ok(AGD_COMMIT, 1);
    bench.run(bench.rng()() % 3000);
    CfgStatus before = CfgStatus::decode(apb[0].read_ok(AGD_CFG_STATUS));
    if (!before.pending) {
      bench.report().error(bench.time(), "setup: the stream disable is not pending at A with B's sink held");
    }

    uint64_t reset_time = bench.time();
    bench.set_reset(reset_end, true);
    bench.run(20 + bench.rng()() % 60);
    bench.set_reset(reset_end, false);
    bench.sink(1, kStream).hold = false;
    bench.source(0, kStream).gap = 0.3;
    std::printf("end %d reset in cycle %llu during the drain, quiesce_req %x and %x\n", reset_end,
                static_cast<unsigned long long>(reset_time), bench.quiesce_req(0), bench.quiesce_req(1));
    if (!bench.wait_link_up(kBringUpCycles)) break;
    bench.run(500);

    // Epoch 0, nothing pending, no stack asked to quiesce, and the stream runs both ways
    for (int end = 0; end < kEnds; end++) {
      CfgStatus status = CfgStatus::decode(apb[end].read_ok(AGD_CFG_STATUS));
      if (status.pending || status.epoch != 0) {
        bench.report().error(bench.time(), "end %d CFG_STATUS pending %d epoch %d after the link reset", end,
                             status.pending, status.epoch);
      }
      if (bench.quiesce_req(end)) {
        bench.report().error(bench.time(), "end %d quiesce_req %x after the link reset", end, bench.quiesce_req(end));
      }
    }
    std::array<uint64_t, kEnds> delivered{bench.model().delivered[0][kVcStream], bench.model().delivered[1][kVcStream]};
    bench.run(3000);
    for (int end = 0; end < kEnds; end++) {
      if (bench.model().delivered[end][kVcStream] == delivered[end]) {
        bench.report().error(bench.time(), "end %d received no stream beat in 3000 cycles after the link reset", end);
      }
    }
  }
  return bench.finish("reset_during_drain");
}

LinkTestEntry first_cycle_entry("reset_first_cycle_all", test_reset_first_cycle_all);
LinkTestEntry replay_entry("reset_during_replay", test_reset_during_replay);
LinkTestEntry width_entry("reset_during_width_change", test_reset_during_width_change);
LinkTestEntry drain_entry("reset_during_drain", test_reset_during_drain);

}  // namespace

}  // namespace agd
