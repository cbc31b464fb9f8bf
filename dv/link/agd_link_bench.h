#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "agd_link_check.h"
#include "agd_link_config.h"
#include "agd_link_format.h"
#include "agd_link_model.h"
#include "agd_link_monitor.h"
#include "agd_link_phy.h"
#include "agd_link_report.h"

class Vagd_link_tb;
class VerilatedContext;

namespace agd {

class AxiTraffic;

constexpr int kEnds = 2;
constexpr int kPortVcs = 5;  // coherence request, snoop, response, data, then stream
constexpr int kPhysLanes = kConfig.phys_lanes();
constexpr int kNumLanes = kConfig.num_lanes;
constexpr int kRxBufDepth = kConfig.rx_buf_depth;
constexpr int kBeatSlots = kConfig.beat_slots();
constexpr int kReplayTimeout = 1024;

inline int port_vc(int port) { return kVcCohReq + port; }

struct BenchOptions {
  uint64_t seed = 1;
  std::array<int, kEnds> delay{100, 100};  // channel delay by transmitting end, cycles
  int max_skew = 0;                        // random skew per lane, 0 to max_skew words
  int sideband_delay = 4;
  bool verbose = false;
  bool design_asserts_off = false;  // for looking past a failing design assertion, never in the suite
  int argc = 0;
  char** argv = nullptr;
};

// One transmit port of one end: presents messages with random gaps
struct Source {
  bool enabled = true;
  double gap = 0.3;  // chance of leaving valid low in a cycle with nothing presented
  bool present_once = false;  // one message at the next cycle, whatever the gap
  bool valid = false;
  Message message;
  uint32_t next_index = 0;
};

// One receive port of one end: random ready with long stalls
struct Sink {
  double ready_chance = 0.8;
  double stall_chance = 0.0005;
  int stall_min = 200;
  int stall_max = 2000;
  bool hold = false;  // ready held low by the test
  int stall_left = 0;
  bool ready = false;
  bool was_waiting = false;
  Message waiting;
};

// A message presented in the first cycle after an end leaves reset: it must be taken at once or
// later, and then arrive
struct FirstAccess {
  int end = 0;
  int port = 0;
  Message message;
  bool taken_at_once = false;
  bool accepted = false;
  bool delivered = false;
};

// Tests kept in files of their own add themselves to this table at static initialization
using LinkTest = std::function<int(BenchOptions&)>;
std::map<std::string, LinkTest>& extra_tests();

struct LinkTestEntry {
  LinkTestEntry(const char* name, LinkTest test) { extra_tests()[name] = std::move(test); }
};

class Bench {
 public:
  explicit Bench(const BenchOptions& options);
  ~Bench();

  // RUNNING
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t timeout);
  bool wait_link_up(uint64_t timeout);
  bool drain(uint64_t timeout);
  int finish(const char* test);

  void set_reset(int end, bool asserted);
  void reset_both(int cycles);
  void reset_pulse(int end, uint64_t at, uint64_t cycles);  // rst_n low in cycles at to at + cycles - 1
  bool pulse_pending(int end) const { return pulse_[end].cycles != 0; }
  uint64_t time() const { return time_; }

  // TRAFFIC
  void traffic(bool on);
  void saturate(int end);
  void backpressure(int end, double ready_chance, double stall_chance);
  void sinks_open(int end);
  void hold_sinks(int end, bool hold);
  Source& source(int end, int port) { return source_[end][port]; }
  Sink& sink(int end, int port) { return sink_[end][port]; }
  bool link_up() const;
  bool ports_ready(int end) const { return ready_seen_[end]; }
  bool tx_ready(int end, int port) const;
  const std::vector<FirstAccess>& first_accesses() const { return first_access_; }

  // Called once a cycle, after the clock edge
  std::vector<std::function<void()>> on_cycle;

  // APB
  struct Apb {
    bool select = false;
    bool enable = false;
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint32_t strobe = 0xf;
    bool done = false;
    bool error = false;
    uint32_t read_data = 0;
  };
  bool apb_write(int end, uint32_t address, uint32_t data);
  bool apb_read(int end, uint32_t address, uint32_t& data);
  Apb& apb(int end) { return apb_[end]; }
  bool in_reset(int end) const { return in_reset_[end]; }
  uint64_t released_at(int end) const { return released_at_[end]; }  // first cycle with rst_n high
  uint32_t axi_readies(int end) const;  // sub AW, W, AR, then mgr B, R
  uint32_t quiesce_req(int end) const;
  uint8_t sideband_tx(int end) const;
  uint8_t sideband_rx(int end) const;  // the value driven in cycle time() - 1
  uint64_t tx_lane_enable(int end) const;
  uint64_t tx_valid(int end) const;
  bool loopback(int end) const;

  // Stacks whose quiesce_ack the test holds low, by end
  std::array<uint32_t, kEnds> quiesce_ack_hold{};

  // The adapter stays in reset up to the second clock edge after rst_n rises, so the reset checks
  // also cover the first two cycles with rst_n high when this is set
  bool check_release_cycles = false;
  bool irq(int end) const;
  bool loopback_allowed = false;

  // MEASUREMENTS
  double payload_fraction(uint64_t slots, uint64_t cycles) const;

  PhyChannel& channel(int transmitter) { return *channel_[transmitter]; }
  SidebandWire& sideband(int transmitter) { return *sideband_[transmitter]; }
  LaneMonitor& monitor(int transmitter) { return *monitor_[transmitter]; }
  LinkChecker& checker() { return *checker_; }
  AxiTraffic& axi() { return *axi_; }
  RefModel& model() { return *model_; }
  Report& report() { return report_; }
  std::mt19937_64& rng() { return rng_; }
  const BenchOptions& options() const { return options_; }

 private:
  bool apb_transfer(int end, uint32_t address, bool write, uint32_t data, uint32_t& read_data);
  void drive_ports();
  void sample_ports();
  void drive_phy();
  void check_config();
  void check_in_reset(int end);
  void first_cycle_after_reset(int end);
  void release(int end);
  Message make_message(int end, int port);
  Message read_rx(int end, int port) const;
  void write_tx(int end, int port);
  bool rx_valid(int end, int port) const;

  BenchOptions options_;
  Report report_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vagd_link_tb> dut_;
  std::array<std::unique_ptr<PhyChannel>, kEnds> channel_;
  std::array<std::unique_ptr<SidebandWire>, kEnds> sideband_;
  std::array<std::unique_ptr<LaneMonitor>, kEnds> monitor_;
  std::unique_ptr<LinkChecker> checker_;
  std::unique_ptr<RefModel> model_;
  std::unique_ptr<AxiTraffic> axi_;
  std::array<std::array<Source, kPortVcs>, kEnds> source_;
  std::array<std::array<Sink, kPortVcs>, kEnds> sink_;
  std::array<bool, kEnds> in_reset_{};
  std::array<int, kEnds> reset_cycles_{};
  std::array<bool, kEnds> ready_seen_{};
  std::array<bool, kEnds> released_{};  // left reset, first cycle not yet sampled
  std::array<uint64_t, kEnds> released_at_{};
  struct Pulse {
    uint64_t at = 0;
    uint64_t cycles = 0;
  };
  std::array<Pulse, kEnds> pulse_{};
  std::vector<FirstAccess> first_access_;
  uint64_t resets_released_ = 0;
  std::array<uint32_t, kEnds> quiesce_delay_{};
  std::array<Apb, kEnds> apb_{};
  bool traffic_on_ = true;
  bool design_error_ = false;
  std::mt19937_64 rng_;
  uint64_t time_ = 0;
};

}  // namespace agd
