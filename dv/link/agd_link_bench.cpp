#include "agd_link_bench.h"

#include <cstdio>
#include <cstdlib>
#include <type_traits>

#include "Vagd_link_tb.h"
#include "agd_link_axi.h"
#include "verilated.h"
#include "../coverage/agd_coverage.h"

namespace agd {

namespace {

constexpr int kStreamPort = 4;
constexpr int kCohDataPort = 3;

}  // namespace

std::map<std::string, LinkTest>& extra_tests() {
  static std::map<std::string, LinkTest> table;
  return table;
}

Bench::Bench(const BenchOptions& options) : options_(options), rng_(options.seed * 0x9E3779B97F4A7C15ull + 12345) {
  report_.quiet = !options.verbose;
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(options.argc, options.argv);
  if (options.design_asserts_off) context_->assertOn(false);
  context_->fatalOnError(false);
  dut_ = std::make_unique<Vagd_link_tb>(context_.get());

  for (int end = 0; end < kEnds; end++) {
    channel_[end] = std::make_unique<PhyChannel>(kPhysLanes, options.delay[end], options.seed * 2 + end);
    if (options.max_skew > 0) {
      std::uniform_int_distribution<int> skew(0, options.max_skew);
      for (int l = 0; l < kPhysLanes; l++) channel_[end]->lane(l).reset(options.delay[end] + skew(rng_), options.seed * 77 + end * 131 + l);
    }
    sideband_[end] = std::make_unique<SidebandWire>(options.sideband_delay);
    monitor_[end] = std::make_unique<LaneMonitor>(end, kPhysLanes, kNumLanes, report_);
  }
  checker_ = std::make_unique<LinkChecker>(report_, kRxBufDepth, kBeatSlots, kReplayTimeout);
  checker_->channel_intact = [this](int transmitter) {
    const LaneMap& map = monitor_[transmitter]->map();
    for (int l = 0; l < map.width; l++) {
      if (channel_[transmitter]->lane(map.phys[l]).fault() != LaneFault::kNone) return false;
    }
    return true;
  };
  for (int end = 0; end < kEnds; end++) {
    checker_->attach(*monitor_[end]);
    checker_->set_delay(end, options.delay[end]);
  }
  model_ = std::make_unique<RefModel>(report_);
  axi_ = std::make_unique<AxiTraffic>(*this, *dut_);

  for (int end = 0; end < kEnds; end++) {
    dut_->rst_n[end] = 0;
    dut_->psel[end] = 0;
    dut_->penable[end] = 0;
    dut_->pwrite[end] = 0;
    dut_->paddr[end] = 0;
    dut_->pwdata[end] = 0;
    dut_->pstrb[end] = 0;
    dut_->quiesce_ack[end] = 0;
    dut_->sb_rx[end] = 1;
    in_reset_[end] = true;
  }

  // The asynchronous reset acts on its falling edge, so rst_n starts high for one evaluation
  dut_->clk = 0;
  for (int end = 0; end < kEnds; end++) dut_->rst_n[end] = 1;
  dut_->eval();
  for (int end = 0; end < kEnds; end++) dut_->rst_n[end] = 0;
  dut_->eval();

  // The synchronized reset inside each end shows no falling edge when it starts at 0, so its flops
  // clear only at a clock edge. One edge in reset comes before the PHY model first samples the lanes,
  // otherwise a random valid word travels down the channel and arrives after reset.
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  check_config();
}

// Lane arrays are sized on the C++ side, so a binary built against RTL of another configuration stops here
void Bench::check_config() {
  if (dut_->cfg_num_lanes == kConfig.num_lanes && dut_->cfg_num_spares == kConfig.num_spares &&
      dut_->cfg_rx_buf_depth == kConfig.rx_buf_depth) {
    return;
  }
  std::printf("ERROR bench compiled for the %s configuration (%d lanes, %d spares, %d entries), RTL built with "
              "%d lanes, %d spares, %d entries\n",
              kConfig.name, kConfig.num_lanes, kConfig.num_spares, kConfig.rx_buf_depth, dut_->cfg_num_lanes,
              dut_->cfg_num_spares, dut_->cfg_rx_buf_depth);
  std::exit(1);
}

Bench::~Bench() {
  dut_->final();
  agd_coverage_save(context_.get());
}

// RUNNING
void Bench::step() {
  for (int end = 0; end < kEnds; end++) {
    Pulse& pulse = pulse_[end];
    if (pulse.cycles == 0) continue;
    if (time_ == pulse.at) set_reset(end, true);
    if (time_ == pulse.at + pulse.cycles) {
      set_reset(end, false);
      pulse.cycles = 0;
    }
  }

  dut_->clk = 0;
  drive_phy();
  drive_ports();
  axi_->drive();
  for (int end = 0; end < kEnds; end++) dut_->rst_n[end] = in_reset_[end] ? 0 : 1;
  dut_->eval();

  sample_ports();
  axi_->sample();
  checker_->tick(time_);
  if (model_->loss_window_open() && checker_->session_fresh(0) && checker_->session_fresh(1) &&
      monitor_[0]->carrying_flits() && monitor_[1]->carrying_flits()) {
    model_->session_up(time_);
  }

  // Time runs in picoseconds, one cycle a nanosecond, so messages of the design print the cycle
  dut_->clk = 1;
  context_->time(time_ * 1000);
  dut_->eval();
  if (context_->gotError() && !design_error_) {
    design_error_ = true;
    report_.error(time_, "a design assertion failed (message above)");
  }
  time_++;
  for (int end = 0; end < kEnds; end++) reset_cycles_[end]++;
  for (auto& hook : on_cycle) hook();
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t timeout) {
  for (uint64_t i = 0; i < timeout; i++) {
    if (done()) return true;
    step();
  }
  return done();
}

bool Bench::link_up() const {
  return ready_seen_[0] && ready_seen_[1] && monitor_[0]->carrying_flits() && monitor_[1]->carrying_flits();
}

bool Bench::wait_link_up(uint64_t timeout) {
  uint64_t start = time_;
  if (!run_until([this] { return link_up(); }, timeout)) {
    report_.error(time_, "link not up %llu cycles after cycle %llu (ports ready %d %d, flits %d %d)",
                  static_cast<unsigned long long>(timeout), static_cast<unsigned long long>(start), ready_seen_[0],
                  ready_seen_[1], monitor_[0]->carrying_flits(), monitor_[1]->carrying_flits());
    return false;
  }
  report_.note(time_, "link up, x%d and x%d", monitor_[0]->map().width, monitor_[1]->map().width);
  return true;
}

bool Bench::drain(uint64_t timeout) {
  traffic(false);
  axi_->traffic(false);
  for (int end = 0; end < kEnds; end++) sinks_open(end);
  bool done = run_until(
      [this] {
        for (const auto& sources : source_) {
          for (const auto& source : sources) {
            if (source.valid) return false;
          }
        }
        return model_->pending_total() == 0 && axi_->idle();
      },
      timeout);
  if (!done) {
    int presenting = 0;
    for (const auto& sources : source_) {
      for (const auto& source : sources) presenting += source.valid;
    }
    report_.error(time_, "drain: %llu messages undelivered and %d sources never taken after %llu cycles%s",
                  static_cast<unsigned long long>(model_->pending_total()), presenting,
                  static_cast<unsigned long long>(timeout), axi_->idle() ? "" : ", AXI transactions left");
  }
  run(500);
  return done;
}

void Bench::set_reset(int end, bool asserted) {
  if (asserted && !in_reset_[end]) {
    model_->reset_event(time_, end, false);
    for (int vc = 0; vc < kNumVcs; vc++) {
      model_->must_deliver(end, vc, checker_->first_acked_index(end, vc), checker_->acked_index(end, vc));
    }
    checker_->reset_event(time_, end, false);
    axi_->reset(end, true, false);

    // From here the model decides what may be lost. A message still held by a source of the reset
    // end is recorded again when the end leaves reset.
    std::vector<FirstAccess> kept;
    for (const auto& access : first_access_) {
      if (access.delivered || (!access.accepted && access.end != end)) kept.push_back(access);
    }
    first_access_.swap(kept);
  }
  if (!asserted && in_reset_[end]) {
    release(end);
    axi_->reset(end, false, false);
  }
  in_reset_[end] = asserted;
  if (asserted) {
    reset_cycles_[end] = 0;
    ready_seen_[end] = false;
    for (auto& sink : sink_[end]) sink.was_waiting = false;
  }
}

void Bench::reset_both(int cycles) {
  if (!in_reset_[0] || !in_reset_[1]) {
    checker_->reset_event(time_, 0, true);
    model_->reset_event(time_, 0, true);
  }
  std::vector<FirstAccess> kept;
  for (const auto& access : first_access_) {
    if (access.delivered) kept.push_back(access);
  }
  first_access_.swap(kept);
  for (int end = 0; end < kEnds; end++) {
    axi_->reset(end, true, true);
    in_reset_[end] = true;
    reset_cycles_[end] = 0;
    ready_seen_[end] = false;
    for (auto& sink : sink_[end]) sink.was_waiting = false;
  }
  run(cycles);
  for (int end = 0; end < kEnds; end++) {
    release(end);
    axi_->reset(end, false, true);
    in_reset_[end] = false;
  }
}

void Bench::reset_pulse(int end, uint64_t at, uint64_t cycles) {
  if (cycles == 0 || at < time_) {
    report_.error(time_, "setup: reset pulse of end %d for %llu cycles from cycle %llu", end,
                  static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(at));
    return;
  }
  pulse_[end] = {at, cycles};
}

void Bench::release(int end) {
  released_[end] = true;
  released_at_[end] = time_;
  resets_released_++;
}

int Bench::finish(const char* test) {
  if (link_up()) {
    drain(60000);
  } else {
    report_.error(time_, "link down at the end of the test, nothing drained");
  }
  model_->final_check(time_);
  axi_->final_check();
  axi_->summary();

  uint64_t taken_at_once = 0;
  for (const auto& access : first_access_) {
    taken_at_once += access.taken_at_once;
    if (!access.delivered) {
      report_.error(time_, "end %d %s message %u, presented in the first cycle after reset, never arrived (%s)",
                    access.end, vc_name(port_vc(access.port)), access.message.index(),
                    access.accepted ? "accepted" : "never accepted");
    }
  }
  std::printf("first cycle after reset: %llu releases, %zu messages presented, %llu taken at once\n",
              static_cast<unsigned long long>(resets_released_), first_access_.size(),
              static_cast<unsigned long long>(taken_at_once));

  for (int end = 0; end < kEnds; end++) {
    const DirectionStats& stats = checker_->stats(end);
    std::printf("end %d to %d: x%d, %llu new, %llu replayed, %llu idle flits, %llu NAK episodes, %llu bit errors "
                "injected, %llu messages delivered, %llu lost to resets\n",
                end, 1 - end, monitor_[end]->map().width, static_cast<unsigned long long>(stats.new_flits),
                static_cast<unsigned long long>(stats.replayed_flits), static_cast<unsigned long long>(stats.idle_flits),
                static_cast<unsigned long long>(stats.nak_episodes),
                static_cast<unsigned long long>(channel_[end]->bit_errors()),
                static_cast<unsigned long long>(model_->delivered_total(1 - end)),
                static_cast<unsigned long long>(model_->lost[1 - end]));
  }
  bool pass = report_.errors() == 0;
  std::printf("%s %s (%llu errors, %llu cycles)\n", pass ? "PASS" : "FAIL", test,
              static_cast<unsigned long long>(report_.errors()), static_cast<unsigned long long>(time_));
  return pass ? 0 : 1;
}

// TRAFFIC
void Bench::traffic(bool on) { traffic_on_ = on; }

void Bench::saturate(int end) {
  for (auto& source : source_[end]) source.gap = 0.0;
  sinks_open(1 - end);
}

void Bench::backpressure(int end, double ready_chance, double stall_chance) {
  for (auto& sink : sink_[end]) {
    sink.ready_chance = ready_chance;
    sink.stall_chance = stall_chance;
  }
}

void Bench::sinks_open(int end) {
  for (auto& sink : sink_[end]) {
    sink.ready_chance = 1.0;
    sink.stall_chance = 0.0;
    sink.stall_left = 0;
    sink.hold = false;
  }
}

void Bench::hold_sinks(int end, bool hold) {
  for (auto& sink : sink_[end]) sink.hold = hold;
}

Message Bench::make_message(int end, int port) {
  Source& source = source_[end][port];
  Message message;
  message.vc = port_vc(port);
  uint32_t index = source.next_index++;
  uint32_t tag = (static_cast<uint32_t>(end) << 31) | (static_cast<uint32_t>(message.vc) << 28) |
                 (static_cast<uint32_t>(rng_()) & 0x0fffffffu);
  for (auto& word : message.words) word = static_cast<uint32_t>(rng_());

  if (port == kStreamPort) {
    std::uniform_real_distribution<double> pick(0.0, 1.0);
    double shape = pick(rng_);
    uint64_t keep = ~0ull;
    if (shape >= 0.6 && shape < 0.8) {
      keep = rng_();
    } else if (shape >= 0.8) {
      int bytes = 1 + static_cast<int>(rng_() % 64);
      keep = bytes == 64 ? ~0ull : ((1ull << bytes) - 1);
    }
    message.words[0] = static_cast<uint32_t>(keep);
    message.words[1] = static_cast<uint32_t>(keep >> 32);
    message.words[3] = pick(rng_) < 0.25 ? 1u : 0u;
    message.words[4] = index;
    message.words[5] = tag;
  } else {
    message.words[0] = index;
    message.words[1] = tag;
    if (port != kCohDataPort) {
      for (int i = 4; i < 20; i++) message.words[i] = 0;
    }
  }
  return message;
}

void Bench::write_tx(int end, int port) {
  const Source& source = source_[end][port];
  const Message& message = source.message;
  if (port == kStreamPort) {
    for (int i = 0; i < 16; i++) dut_->str_tx_tdata[end][i] = message.words[4 + i];
    dut_->str_tx_tkeep[end] = (static_cast<uint64_t>(message.words[1]) << 32) | message.words[0];
    dut_->str_tx_tuser[end] = message.words[2];
    dut_->str_tx_tlast[end] = message.words[3] & 1u;
    dut_->str_tx_tvalid[end] = source.valid;
    return;
  }
  for (int i = 0; i < 4; i++) dut_->coh_tx_hdr[end][port][i] = message.words[i];
  if (port == kCohDataPort) {
    for (int i = 0; i < 16; i++) dut_->coh_tx_data[end][i] = message.words[4 + i];
  }
  uint32_t valid = dut_->coh_tx_valid[end];
  valid = source.valid ? (valid | (1u << port)) : (valid & ~(1u << port));
  dut_->coh_tx_valid[end] = valid;
}

Message Bench::read_rx(int end, int port) const {
  Message message;
  message.vc = port_vc(port);
  if (port == kStreamPort) {
    uint64_t keep = dut_->str_rx_tkeep[end];
    message.words[0] = static_cast<uint32_t>(keep);
    message.words[1] = static_cast<uint32_t>(keep >> 32);
    message.words[2] = dut_->str_rx_tuser[end];
    message.words[3] = dut_->str_rx_tlast[end] & 1u;
    for (int i = 0; i < 16; i++) message.words[4 + i] = dut_->str_rx_tdata[end][i];
    return message;
  }
  for (int i = 0; i < 4; i++) message.words[i] = dut_->coh_rx_hdr[end][port][i];
  if (port == kCohDataPort) {
    for (int i = 0; i < 16; i++) message.words[4 + i] = dut_->coh_rx_data[end][i];
  }
  return message;
}

bool Bench::tx_ready(int end, int port) const {
  if (port == kStreamPort) return dut_->str_tx_tready[end] & 1u;
  return (dut_->coh_tx_ready[end] >> port) & 1u;
}

bool Bench::rx_valid(int end, int port) const {
  if (port == kStreamPort) return dut_->str_rx_tvalid[end] & 1u;
  return (dut_->coh_rx_valid[end] >> port) & 1u;
}

void Bench::drive_ports() {
  std::uniform_real_distribution<double> pick(0.0, 1.0);
  for (int end = 0; end < kEnds; end++) {
    uint32_t stream_ready = 0;
    uint32_t coh_ready = 0;
    for (int port = 0; port < kPortVcs; port++) {
      Source& source = source_[end][port];
      if (!source.valid && traffic_on_ && source.enabled &&
          (released_[end] || source.present_once || pick(rng_) >= source.gap)) {
        source.message = make_message(end, port);
        source.valid = true;
        source.present_once = false;
      }
      write_tx(end, port);

      Sink& sink = sink_[end][port];
      if (sink.hold) {
        sink.ready = false;
      } else if (sink.stall_left > 0) {
        sink.stall_left--;
        sink.ready = false;
      } else if (sink.stall_chance > 0.0 && pick(rng_) < sink.stall_chance) {
        std::uniform_int_distribution<int> length(sink.stall_min, sink.stall_max);
        sink.stall_left = length(rng_);
        sink.ready = false;
      } else {
        sink.ready = pick(rng_) < sink.ready_chance;
      }
      if (port == kStreamPort) {
        stream_ready = sink.ready;
      } else if (sink.ready) {
        coh_ready |= 1u << port;
      }
    }
    dut_->str_rx_tready[end] = stream_ready;
    dut_->coh_rx_ready[end] = coh_ready;

    // Stacks acknowledge a quiesce request one cycle later
    dut_->quiesce_ack[end] = quiesce_delay_[end] & ~quiesce_ack_hold[end];
    quiesce_delay_[end] = dut_->quiesce_req[end];

    dut_->psel[end] = apb_[end].select;
    dut_->penable[end] = apb_[end].enable;
    dut_->pwrite[end] = apb_[end].write;
    dut_->paddr[end] = apb_[end].address;
    dut_->pwdata[end] = apb_[end].data;
    dut_->pstrb[end] = apb_[end].write ? apb_[end].strobe : 0;
  }
}

void Bench::sample_ports() {
  for (int end = 0; end < kEnds; end++) {
    if (in_reset_[end]) {
      check_in_reset(end);
      continue;
    }
    if (released_[end]) first_cycle_after_reset(end);
    if (check_release_cycles && time_ < released_at_[end] + 2) check_in_reset(end);
    if (dut_->phy_loopback[end] && !loopback_allowed) report_.error(time_, "end %d asks the PHY for loopback", end);

    for (int port = 0; port < kPortVcs; port++) {
      Source& source = source_[end][port];
      bool ready = tx_ready(end, port);
      if (ready) ready_seen_[end] = true;
      if (source.valid && ready) {
        model_->accept(time_, end, source.message);
        for (auto& access : first_access_) {
          if (access.end == end && access.port == port && !access.accepted) access.accepted = true;
        }
        source.valid = false;
      }

      // The adapter's own valid must stay up, with its payload, until taken
      Sink& sink = sink_[end][port];
      bool valid = rx_valid(end, port);
      Message message;
      if (valid) message = read_rx(end, port);
      if (sink.was_waiting) {
        if (!valid) {
          report_.error(time_, "end %d %s valid dropped before ready", end, vc_name(port_vc(port)));
        } else if (!(message == sink.waiting)) {
          report_.error(time_, "end %d %s payload changed while waiting for ready", end, vc_name(port_vc(port)));
        }
      }
      sink.was_waiting = valid && !sink.ready;
      if (sink.was_waiting) sink.waiting = message;
      if (valid && sink.ready) {
        model_->deliver(time_, end, message);
        for (auto& access : first_access_) {
          if (access.end != end && access.port == port && access.accepted && !access.delivered &&
              access.message == message) {
            access.delivered = true;
          }
        }
      }
    }

    Apb& apb = apb_[end];
    if (apb.select && apb.enable && dut_->pready[end]) {
      apb.done = true;
      apb.error = dut_->pslverr[end];
      apb.read_data = dut_->prdata[end];
    }
  }
}

// Checked from the first sampled cycle of a reset, because the clock edge that would complete a
// transfer already finds the adapter in reset. Cycle 0 of the run is skipped. An internal reset net
// can start at 0 from random initial state, so the simulator sees no falling edge on it and its
// asynchronous-reset flops clear only at the first clock edge.
void Bench::check_in_reset(int end) {
  if (time_ == 0) return;
  for (int port = 0; port < kPortVcs; port++) {
    if (tx_ready(end, port)) report_.error(time_, "end %d %s ready during reset", end, vc_name(port_vc(port)));
    if (rx_valid(end, port)) report_.error(time_, "end %d %s valid during reset", end, vc_name(port_vc(port)));
  }
  if (dut_->axi_ready[end]) report_.error(time_, "end %d AXI readies %02x during reset", end, dut_->axi_ready[end]);
  if (dut_->axi_valid[end]) report_.error(time_, "end %d AXI valids %02x during reset", end, dut_->axi_valid[end]);
  if (apb_[end].select && apb_[end].enable && dut_->pready[end]) {
    report_.error(time_, "end %d APB transfer completed during reset", end);
  }
}

void Bench::first_cycle_after_reset(int end) {
  released_[end] = false;
  int presented = 0;
  bool any_enabled = false;
  for (int port = 0; port < kPortVcs; port++) {
    const Source& source = source_[end][port];
    any_enabled = any_enabled || source.enabled;
    if (!source.valid) continue;
    FirstAccess access;
    access.end = end;
    access.port = port;
    access.message = source.message;
    access.taken_at_once = tx_ready(end, port);
    first_access_.push_back(access);
    presented++;
  }
  if (presented == 0 && any_enabled && traffic_on_) {
    report_.error(time_, "setup: end %d presented nothing in the first cycle after reset", end);
  }
  report_.note(time_, "end %d first cycle after reset: %d messages presented", end, presented);
}

void Bench::drive_phy() {
  for (int end = 0; end < kEnds; end++) {
    uint32_t tx_data[kPhysLanes];
    uint8_t tx_valid[kPhysLanes];
    uint8_t tx_lane_en[kPhysLanes];
    uint64_t valid = dut_->phy_tx_valid[end];
    uint64_t lane_en = dut_->phy_tx_lane_en[end];
    if (!dut_->rst_n[end] && valid != 0) {
      report_.error(time_, "end %d drives lane valid 0x%llx in reset", end, static_cast<unsigned long long>(valid));
    }
    for (int l = 0; l < kPhysLanes; l++) {
      tx_data[l] = dut_->phy_tx_data[end][l];
      tx_valid[l] = (valid >> l) & 1u;
      tx_lane_en[l] = (lane_en >> l) & 1u;
    }
    monitor_[end]->step(time_, tx_data, tx_valid, tx_lane_en);

    uint32_t rx_data[kPhysLanes];
    uint8_t rx_valid[kPhysLanes];
    channel_[end]->step(tx_data, tx_valid, tx_lane_en, rx_data, rx_valid);
    int receiver = 1 - end;
    uint64_t rx_valid_mask = 0;
    for (int l = 0; l < kPhysLanes; l++) {
      dut_->phy_rx_data[receiver][l] = rx_data[l];
      rx_valid_mask |= static_cast<uint64_t>(rx_valid[l]) << l;
    }
    using ValidWord = std::decay_t<decltype(dut_->phy_rx_valid[receiver])>;
    dut_->phy_rx_valid[receiver] = static_cast<ValidWord>(rx_valid_mask);
  }
  uint8_t sideband_a = dut_->sb_tx[0];
  uint8_t sideband_b = dut_->sb_tx[1];
  dut_->sb_rx[1] = sideband_[0]->step(sideband_a);
  dut_->sb_rx[0] = sideband_[1]->step(sideband_b);
}

// APB
bool Bench::apb_transfer(int end, uint32_t address, bool write, uint32_t data, uint32_t& read_data) {
  Apb& apb = apb_[end];
  apb.address = address;
  apb.write = write;
  apb.data = data;
  apb.select = true;
  apb.enable = false;
  apb.done = false;
  step();
  apb.enable = true;
  bool done = run_until([&apb] { return apb.done; }, 20000);
  apb.select = false;
  apb.enable = false;
  read_data = apb.read_data;
  return done && !apb.error;
}

bool Bench::apb_write(int end, uint32_t address, uint32_t data) {
  uint32_t unused = 0;
  return apb_transfer(end, address, true, data, unused);
}

bool Bench::irq(int end) const { return dut_->irq[end] & 1u; }

uint32_t Bench::axi_readies(int end) const { return dut_->axi_ready[end]; }

uint32_t Bench::quiesce_req(int end) const { return dut_->quiesce_req[end]; }

uint8_t Bench::sideband_tx(int end) const { return dut_->sb_tx[end] & 1u; }

uint8_t Bench::sideband_rx(int end) const { return dut_->sb_rx[end] & 1u; }

uint64_t Bench::tx_lane_enable(int end) const { return dut_->phy_tx_lane_en[end]; }

uint64_t Bench::tx_valid(int end) const { return dut_->phy_tx_valid[end]; }

bool Bench::loopback(int end) const { return dut_->phy_loopback[end] & 1u; }

bool Bench::apb_read(int end, uint32_t address, uint32_t& data) { return apb_transfer(end, address, false, 0, data); }

// MEASUREMENTS
double Bench::payload_fraction(uint64_t slots, uint64_t cycles) const {
  double capacity = static_cast<double>(cycles) * kNumLanes * kWordBits / (kSlotWords * kWordBits);
  return capacity > 0 ? static_cast<double>(slots) / capacity : 0.0;
}

}  // namespace agd
