#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "agd_link_format.h"
#include "agd_link_monitor.h"
#include "agd_link_report.h"

class Vagd_link_tb;

namespace agd {

class Bench;
struct BenchOptions;

constexpr int kAxiIds = 16;
constexpr int kAxiTags = 64;
constexpr int kAxiBusBytes = 64;
constexpr int kAxiBusWords = 16;

enum AxiResp { kRespOkay = 0, kRespExOkay = 1, kRespSlvErr = 2, kRespDecErr = 3 };
enum AxiBurst { kBurstFixed = 0, kBurstIncr = 1, kBurstWrap = 2 };
enum AxiKind { kWrite = 0, kRead = 1 };

// ADDRESS MAP OF THE BENCH MEMORIES
// Bits 29:28 pick the response: 1 SLVERR, 2 DECERR, otherwise memory (EXOKAY when locked)
int region_resp(uint64_t address, bool lock);
bool region_is_memory(uint64_t address);
uint8_t initial_byte(uint64_t address);
uint8_t filler_byte(uint64_t beat_address, int lane);  // byte lanes a beat does not carry

struct AxiAx {
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  int burst = kBurstIncr;
  bool lock = false;
  int cache = 0;
  int prot = 0;
  int qos = 0;
  int region = 0;
  uint32_t user = 0;

  bool operator==(const AxiAx& other) const;
  int beats() const { return len + 1; }
  uint64_t beat_address(int beat) const;
  void lanes(int beat, int& low, int& high) const;  // byte lanes the beat carries
  void span(uint64_t& low, uint64_t& high) const;   // every byte address the burst can touch
};

struct AxiBeat {
  std::array<uint32_t, kAxiBusWords> data{};
  uint64_t strb = 0;
  bool last = false;
  int id = 0;
  int resp = 0;

  uint8_t byte(int lane) const { return static_cast<uint8_t>(data[lane / 4] >> (8 * (lane % 4))); }
  void set_byte(int lane, uint8_t value);
  bool same_w(const AxiBeat& other) const { return data == other.data && strb == other.strb && last == other.last; }
  bool same_r(const AxiBeat& other) const {
    return data == other.data && id == other.id && resp == other.resp && last == other.last;
  }
};

// Random ready with stalls, or held low by a test
struct AxiReady {
  double chance = 0.8;
  double stall_chance = 0.002;
  int stall_min = 20;
  int stall_max = 300;
  bool hold = false;
  int stall_left = 0;
  bool value = false;

  bool next(std::mt19937_64& rng);
  void open() {
    chance = 1.0;
    stall_chance = 0.0;
    stall_left = 0;
    hold = false;
  }
};

// One transaction of the manager driver, from generation to completion
struct AxiTxn {
  uint64_t serial = 0;
  int end = 0;
  int kind = kWrite;
  AxiAx ax;
  std::vector<AxiBeat> w;
  bool early_w = false;       // W may go before AW is taken
  bool w_with_aw = false;     // first W beat presented together with AW
  int aw_held = 0;            // cycles the first W beat waited with AW held
  bool aw_shown = false;      // AWVALID asserted, so it stays until taken
  bool drain_wait = false;    // AW held while two or more older bursts drain their W beats
  bool ax_taken = false;
  uint64_t ax_time = 0;       // cycle the subordinate took AW or AR
  int w_taken = 0;
  int r_taken = 0;
  bool flagged = false;       // caught by a reset or LINK_DOWN: SLVERR allowed
  bool zombie = false;        // taken before LINK_DOWN: keeps its tag until its real response goes by
  bool closing = false;       // WSTRB 0 closing beats have started on the link
  int tag = -1;               // seen at the transmit pins
  int link_w = 0;             // W messages seen at the transmit pins
  int link_responses = 0;     // R or B messages seen at the transmit pins
  int w_tag = -1;             // tag of W messages seen before the request
  int responses_due() const { return kind == kWrite ? 1 : ax.beats(); }
  bool awaiting_response() const { return zombie && tag >= 0 && link_responses < responses_due(); }
  uint64_t low = 0;
  uint64_t high = 0;
};

struct AxiStats {
  std::array<uint64_t, 2> taken{};
  std::array<uint64_t, 2> completed{};
  std::array<uint64_t, 2> flagged_errors{};
  std::array<std::array<uint64_t, 4>, 2> resp{};
  std::array<uint64_t, 3> bursts{};
  uint64_t w_beats = 0;
  uint64_t r_beats = 0;
  uint64_t early_w = 0;
  uint64_t narrow = 0;
  uint64_t locked = 0;
  std::array<bool, kAxiIds> ids{};
  uint64_t max_len = 0;
  std::array<int, 2> max_outstanding{};
  uint64_t interleaved_r = 0;  // R beats whose ID differs from the beat before, mid-burst
  uint64_t closing_w = 0;
  uint64_t zombies_released = 0;
  uint64_t held_cycles = 0;  // a request presented while a zombie's response was still due
};

// Pins of one end as the bench drives and samples them
struct AxiPortIn {
  std::array<AxiAx, 2> sub_ax;  // AW, AR
  std::array<bool, 2> sub_ax_valid{};
  AxiBeat sub_w;
  bool sub_w_valid = false;
  bool sub_b_ready = false;
  bool sub_r_ready = false;
  bool mgr_aw_ready = false;
  bool mgr_w_ready = false;
  bool mgr_ar_ready = false;
  AxiBeat mgr_b;
  bool mgr_b_valid = false;
  AxiBeat mgr_r;
  bool mgr_r_valid = false;
};

struct AxiPortOut {
  bool sub_aw_ready = false;
  bool sub_w_ready = false;
  bool sub_ar_ready = false;
  AxiBeat sub_b;
  bool sub_b_valid = false;
  AxiBeat sub_r;
  bool sub_r_valid = false;
  std::array<AxiAx, 2> mgr_ax;
  std::array<bool, 2> mgr_ax_valid{};
  AxiBeat mgr_w;
  bool mgr_w_valid = false;
  bool mgr_b_ready = false;
  bool mgr_r_ready = false;
};

// Memory subordinate behind the remote manager of one end
class AxiMemory {
 public:
  AxiMemory(int end, Report& report, std::mt19937_64& rng) : end_(end), report_(report), rng_(rng) {}

  void drive(AxiPortIn& in, uint64_t time);
  void sample(const AxiPortOut& out, uint64_t time);
  void reset();

  std::array<AxiReady, 3> ready;  // AW, W, AR
  int delay_min = 2;
  int delay_max = 60;
  double interleave = 0.5;  // chance of switching to another ready read between beats
  bool hold_responses = false;

  // Called on every manager handshake, for the scoreboard
  std::function<void(int kind, const AxiAx&)> on_request;
  std::function<void(const AxiBeat&)> on_w;

  uint64_t outstanding() const { return writes_.size() + reads_.size(); }
  const AxiPortOut& pins() const { return previous_; }  // manager outputs in the last cycle
  std::array<uint64_t, 2> seen{};
  uint64_t reordered = 0;  // responses sent ahead of an older transaction

 private:
  struct Pending {
    uint64_t order = 0;
    AxiAx ax;
    int beats = 0;  // W beats in, or R beats out
    uint64_t due = 0;
    bool data_done = false;
  };

  void apply_write(const Pending& write, const std::vector<AxiBeat>& beats);
  void take_w(uint64_t time);
  AxiBeat read_beat(const Pending& read) const;
  bool head_of_id(const std::deque<Pending>& list, size_t index) const;

  int end_;
  Report& report_;
  std::mt19937_64& rng_;
  std::unordered_map<uint64_t, uint8_t> bytes_;
  std::deque<Pending> writes_;
  std::deque<std::vector<AxiBeat>> write_data_;
  std::deque<AxiBeat> early_w_;
  std::deque<Pending> reads_;
  uint64_t order_ = 0;
  bool b_valid_ = false;
  AxiBeat b_;
  size_t b_index_ = 0;
  bool r_valid_ = false;
  AxiBeat r_;
  uint64_t r_order_ = 0;
  AxiPortOut previous_{};
  bool previous_valid_ = false;
  std::array<bool, 3> previous_ready_{};
};

// Manager driver on the local subordinate of one end, with its shadow of the far memory
class AxiDriver {
 public:
  AxiDriver(int end, Report& report, std::mt19937_64& rng, AxiStats& stats)
      : end_(end), report_(report), rng_(rng), stats_(stats) {}

  void drive(AxiPortIn& in, bool traffic);
  void sample(const AxiPortOut& out, uint64_t time);

  void drop_all(uint64_t time);          // own end reset: its fabric forgets everything
  void flag_outstanding(uint64_t time, bool zombie);  // far reset or LINK_DOWN
  bool error_window = false;             // transactions taken now may end in SLVERR
  bool zombie_window = false;            // transactions taken now may hold a tag through LINK_DOWN
  bool hold_check = false;               // no AW or AR may be taken while a zombie waits
  int waiting_zombies() const;
  void release(uint64_t serial);
  void forget_zombies() { retired_.clear(); }
  bool retired(uint64_t serial) const { return retired_.count(serial) != 0; }
  bool idle() const { return txns_.empty(); }
  int outstanding(int kind) const { return outstanding_[kind]; }
  bool mid_write() const { return !w_queue_.empty() && w_queue_.front()->w_taken > 0; }
  bool presenting() const { return !aw_queue_.empty() || !ar_queue_.empty(); }
  void final_check(uint64_t time);

  // SETTINGS
  double gap = 0.5;           // chance of presenting nothing new in a cycle
  double write_share = 0.5;
  double early_w_chance = 0.2;
  std::array<int, 2> max_outstanding{{64, 64}};
  int max_len = 255;
  int max_size = 6;
  std::array<double, 3> burst_weight{{0.15, 0.6, 0.25}};
  double error_region_chance = 0.1;
  double lock_chance = 0.05;
  double full_length_chance = 0.02;  // INCR of max_len + 1 beats at a size that fits the 4 KB page
  uint64_t address_window = 1ull << 22;
  std::array<AxiReady, 2> ready;  // B, R
  std::function<void(AxiTxn&)> shape;  // test hook on each new transaction
  bool hold_aw = false;                // AWVALID kept low by the test
  const AxiPortIn& driven() const { return driven_; }  // pins driven in the last cycle

  // Called when the subordinate takes a request, and for every R beat and B it returns
  std::function<void(AxiTxn&)> on_taken;
  std::function<void(const AxiTxn&, bool is_b)> on_response;

  AxiTxn* find(uint64_t serial);
  std::deque<uint64_t>& taken_order(int kind) { return taken_order_[kind]; }
  uint64_t first_cycle_presented = 0;
  bool released = false;

  // AW with its first W beat and AR, all in the first cycle after reset, when set
  bool first_cycle_all = false;
  uint32_t first_cycle_channels = 0;  // AW, W, AR presented in the last first cycle, bits 0 to 2
  std::vector<uint64_t> first_cycle_serials;
  uint64_t first_cycle_completed = 0;

 private:
  bool generate();
  bool conflicts(const AxiTxn& txn) const;
  void complete(AxiTxn& txn, uint64_t time);
  void check_r(AxiTxn& txn, const AxiBeat& beat, uint64_t time);
  void shadow_write(const AxiTxn& txn, bool unknown);
  int shadow_byte(uint64_t address) const;

  int end_;
  Report& report_;
  std::mt19937_64& rng_;
  AxiStats& stats_;
  std::map<uint64_t, std::unique_ptr<AxiTxn>> txns_;
  std::map<uint64_t, std::unique_ptr<AxiTxn>> retired_;  // completed with SLVERR, response still due
  std::deque<AxiTxn*> aw_queue_;
  std::deque<AxiTxn*> w_queue_;
  std::deque<AxiTxn*> ar_queue_;
  std::array<std::array<std::deque<AxiTxn*>, kAxiIds>, 2> by_id_;
  std::array<std::deque<uint64_t>, 2> taken_order_;  // requests in the order the subordinate took them
  std::array<int, 2> outstanding_{};
  std::unordered_map<uint64_t, int16_t> shadow_;  // -1: unknown after a cut write
  uint64_t serial_ = 0;
  static constexpr uint64_t kDrainWaitSpacing = 2 * kAxiTags;
  uint64_t aws_since_drain_wait_ = kDrainWaitSpacing;
  AxiPortOut previous_{};
  bool previous_valid_ = false;
  std::array<bool, 2> previous_ready_{};
  AxiPortIn driven_{};
  int last_r_id_ = -1;
  bool last_r_mid_ = false;
};

// Stand-in for the two bridges, for checking the drivers, memories and scoreboard on their own
class AxiIdealBridge {
 public:
  enum class Fault { kNone, kRData, kBResp, kAddress, kWStrb, kRLast };

  AxiIdealBridge(std::mt19937_64& rng) : rng_(rng) {}
  void outputs(int end, AxiPortOut& out, uint64_t time);
  void update(const std::array<AxiPortIn, 2>& in, const std::array<AxiPortOut, 2>& out, uint64_t time);

  Fault fault = Fault::kNone;
  uint64_t fault_after = 200;  // transfers of the faulted kind before the fault

 private:
  template <typename T>
  struct Timed {
    T value;
    uint64_t due = 0;
  };

  std::mt19937_64& rng_;
  std::array<std::array<std::deque<Timed<AxiAx>>, 2>, 2> requests_;  // by manager end and kind
  std::array<std::deque<Timed<AxiBeat>>, 2> w_;                       // by manager end
  std::array<int, 2> w_allowed_{};                                    // W beats of issued AWs not yet sent
  std::array<std::deque<Timed<AxiBeat>>, 2> b_;                       // by subordinate end
  std::array<std::deque<Timed<AxiBeat>>, 2> r_;
  std::array<std::array<int, 2>, 2> outstanding_{};                   // by subordinate end and kind
  std::array<std::array<bool, 5>, 2> ready_{};
  uint64_t transfers_ = 0;
};

// Both ends: drivers, memories, scoreboard of requests at the far manager, and the message layer
class AxiTraffic {
 public:
  AxiTraffic(Bench& bench, Vagd_link_tb& dut);

  void drive();
  void sample();
  void reset(int end, bool asserted, bool both);
  void link_down(bool down);  // test-controlled window of LINK_DOWN
  bool idle() const;
  void final_check();
  void summary() const;

  void enable(bool on) { enabled_ = on; }
  bool enabled() const { return enabled_; }
  void traffic(bool on) { traffic_ = on; }
  void saturate();
  void abandon();  // drops every transaction, after a failure that ends the test

  AxiDriver& driver(int end) { return *driver_[end]; }
  AxiMemory& memory(int end) { return *memory_[end]; }
  const AxiStats& stats() const { return stats_; }
  bool used() const { return used_; }
  void use_ideal_bridge(AxiIdealBridge::Fault fault);

  std::array<uint64_t, 2> delivered_slots{};  // AXI message slots delivered at each end's ports

 private:
  struct Issued {
    int source = 0;
    uint64_t serial = 0;
    AxiAx ax;
    bool lossy = false;
  };
  struct MgrWrite {
    int source = 0;
    uint64_t serial = 0;
    int beats = 0;
    int len = 0;
    bool lossy = false;
  };
  struct Assembly {
    std::vector<uint32_t> words;
    int length = 0;
  };

  void read_pins(int end, AxiPortOut& out) const;
  void write_pins(int end, const AxiPortIn& in);
  void mgr_request(int end, int kind, const AxiAx& ax);
  void mgr_w(int end, const AxiBeat& beat);
  void sequenced(const FlitSeen& seen, bool first);
  void link_message(int transmitter, int vc, const std::vector<uint32_t>& words, uint64_t time);
  void mark_lossy(int destination);
  void response_order(int end, const AxiTxn& txn, bool is_b);

  Bench& bench_;
  Vagd_link_tb& dut_;
  Report& report_;
  AxiStats stats_;
  std::array<std::unique_ptr<AxiDriver>, 2> driver_;
  std::array<std::unique_ptr<AxiMemory>, 2> memory_;
  std::array<std::array<std::deque<Issued>, 2>, 2> expected_;  // by destination end and kind
  std::array<std::deque<MgrWrite>, 2> mgr_writes_;
  std::array<std::array<Assembly, 3>, 2> assembly_;           // by transmitter and AXI VC
  std::array<std::array<size_t, 2>, 2> link_next_{};          // next request of each kind to meet on VC 0
  std::array<size_t, 2> link_w_next_{};                       // write whose W messages come next on VC 1
  std::array<std::array<std::array<uint64_t, kAxiTags>, 2>, 2> tag_owner_{};  // serial + 1 by end and kind
  std::array<std::array<std::deque<uint64_t>, 2>, 2> arrivals_;                // R and B on VC 2, by receiving end
  std::array<AxiPortIn, 2> last_in_{};
  std::array<AxiPortOut, 2> last_out_{};
  std::unique_ptr<AxiIdealBridge> ideal_;
  std::array<bool, 2> session_restart_{{true, true}};
  std::array<uint64_t, 2> fresh_flits_{};  // first cycle each end's pins carry flits of the new session
  std::array<bool, 2> in_reset_{{true, true}};
  std::array<bool, 2> survivor_window_{};
  bool link_down_ = false;
  bool enabled_ = false;
  bool traffic_ = true;
  bool used_ = false;
};

using LinkTest = std::function<int(BenchOptions&)>;
const std::map<std::string, LinkTest>& axi_tests();

}  // namespace agd
