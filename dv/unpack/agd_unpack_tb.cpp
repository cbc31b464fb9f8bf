// Unit bench of the unpacker and the credit manager.

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vagd_unpack_default.h"
#include "Vagd_unpack_small.h"
#include "verilated.h"
#include "../coverage/agd_coverage.h"

namespace {

// CONFIGURATIONS
struct DefaultCfg {
  using Model = Vagd_unpack_default;
  static constexpr const char* kName = "default";
  static constexpr int kLanes = 32;
  static constexpr int kDepth = 256;
};

struct SmallCfg {
  using Model = Vagd_unpack_small;
  static constexpr const char* kName = "small";
  static constexpr int kLanes = 8;
  static constexpr int kDepth = 64;
};

constexpr int kVcs = 8;
constexpr int kStacks = 3;
constexpr int kMsgSlots = 15;
constexpr int kMaxLen = 5;
constexpr int kSlotWords = 4;
constexpr int kMsgWords = kMaxLen * kSlotWords;
constexpr int kCountMask = 4095;
constexpr int kAvailMax = 16;

struct Slot {
  uint32_t w[kSlotWords];
};

bool same_slot(const Slot& a, const Slot& b) { return std::memcmp(a.w, b.w, sizeof(a.w)) == 0; }

uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

int stack_of(int vc) { return vc <= 2 ? 0 : (vc <= 6 ? 1 : 2); }

// Count of VC v in a port of eight 12-bit counts
template <typename Wide>
int count_field(const Wide& words, int vc) {
  int value = 0;
  for (int i = 0; i < 12; i++) {
    int bit = 12 * vc + i;
    value |= static_cast<int>(words[bit / 32] >> (bit % 32) & 1u) << i;
  }
  return value;
}

// Message length in slots, from the VC and bit 0 of the header (B response on VC 2)
int msg_len(int vc, const Slot& header) {
  switch (vc) {
    case 0:
    case 3:
    case 4:
    case 5:
      return 1;
    case 2:
      return (header.w[0] & 1u) ? 1 : 5;
    default:
      return 5;
  }
}

struct Message {
  int vc;
  int len;
  Slot slot[kMaxLen];
  int64_t verdict_cycle;
  int64_t land_cycle;  // cycle of the write into the receive buffer
  int end_beat;
  bool timed;  // entered an empty buffer, so its latency is fixed
};

struct GenState {
  uint64_t msg = 0;  // message being placed
  int slot = 0;      // slots of it already placed
};

struct Flit {
  uint64_t id = 0;
  int used = 0;
  Slot slot[16];
  int vc[kMsgSlots];
  std::array<GenState, kVcs> after;
};

// Test mix
struct Options {
  int phases = 60;
  double flush_rate = -1.0;    // flushes per flit boundary, negative for a random mix
  double overrun_rate = 0.15;  // share of phases that overfill one buffer
  double toggle_rate = 0.3;    // stack enable changes per quiet point
  double reset_rate = 0.0;     // resets per flit boundary
  bool slow_ports = false;
  double vector_rate = 0.1;  // far idle flits, each with a count for every VC
};

// BENCH
template <typename Cfg>
class Bench {
 public:
  using Model = typename Cfg::Model;
  static constexpr int kLanes = Cfg::kLanes;
  static constexpr int kDepth = Cfg::kDepth;
  static constexpr int kBeatSlots = kLanes * 32 / 128;
  static constexpr int kFlitBeats = 16 / kBeatSlots;
  static constexpr int kRestartCycles = kFlitBeats + 8;
  static constexpr int kSettleCycles = kFlitBeats + 4;
  static constexpr int kOpeningCycles = 5;
  static constexpr int kOpeningTake = 4;

  Bench(uint64_t seed, const Options& options, VerilatedContext* ctx)
      : rng_(seed), salt_(mix64(seed)), options_(options), ctx_(ctx) {
    dut_ = std::make_unique<Model>(ctx_);
  }

  int run();

 private:
  // random helpers
  uint64_t rnd() { return rng_(); }
  int rint(int lo, int hi) { return lo + static_cast<int>(rnd() % static_cast<uint64_t>(hi - lo + 1)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

  // message contents
  Slot message_slot(int vc, uint64_t index, int j) const;

  // transmitter model
  int started(int vc) const { return static_cast<int>(gen_[vc].msg) + (gen_[vc].slot > 0 ? 1 : 0); }
  bool credit_ok(int vc) const;
  Flit build_flit(bool no_new_start);
  void start_next_flit();
  void drive_beat();

  // receiver model
  void accept_flit(const Flit& flit);
  void apply_flush();
  void reset_in_traffic();
  int held(int vc) const { return static_cast<int>(expected_[vc].size()) - unlanded_[vc]; }
  bool write_on_full(int vc) const;
  void land_messages();

  // credit model
  int vector_value(int vc);
  void drive_opening();
  void drive_credit();
  void draw_credit();
  int noise_count(int vc);
  void check_credit();
  void update_credit();

  // cycle
  void cycle();
  bool reset_due();
  void new_phase();
  void boundary_policy();
  void check_outputs();

  std::mt19937_64 rng_;
  uint64_t salt_;
  Options options_;
  VerilatedContext* ctx_;
  std::unique_ptr<Model> dut_;
  int64_t t_ = 0;
  int errors_ = 0;

  // transmitter
  std::array<GenState, kVcs> gen_{};
  std::array<GenState, kVcs> accepted_gen_{};
  std::deque<Flit> unacked_;
  size_t send_index_ = 0;
  int rewind_countdown_ = -1;
  uint64_t next_flit_id_ = 1;
  int b_percent_ = 30;

  // flit in flight
  bool active_ = false;
  Flit current_{};
  int beat_ = 0;
  bool current_idle_ = false;
  bool current_corrupt_ = false;
  bool current_force_drop_ = false;
  bool current_cut_ = false;  // a flush came before its last beat
  bool verdict_due_ = false;
  bool verdict_cut_ = false;
  bool verdict_accept_ = false;
  Flit verdict_flit_{};
  int gap_ = 0;

  // phase control
  enum class Phase { Run, FinishOverrun, Drain, Quiet, Final };
  Phase phase_ = Phase::Quiet;
  int phase_count_ = 0;
  int phase_flits_ = 0;
  int flits_built_ = 0;
  int quiet_left_ = 20;
  int overrun_vc_ = -1;
  int overrun_target_ = 0;
  int overrun_phases_ = 0;
  bool full_popped_ = false;
  enum class OverrunReset { None, Held, Taken };
  OverrunReset overrun_reset_ = OverrunReset::None;
  std::array<int, kVcs> weight_{};
  double p_stop_ = 0.05;
  double p_sticky_ = 0.3;
  double p_drop_ = 0.05;
  double p_corrupt_ = 0.02;
  double p_gap_ = 0.05;
  double p_idle_ = 0.05;
  double p_flush_ = 0.0;
  std::array<double, kVcs> p_ready_{};
  std::array<bool, kVcs> hold_ready_{};
  std::array<bool, kVcs> ignore_credit_{};
  int last_vc_ = -1;

  // flush
  int64_t flush_at_ = -1;
  int64_t hold_until_ = 0;
  int64_t restart_end_ = -1;  // last cycle of the credit restart window

  // receiver model
  std::array<std::vector<Slot>, kVcs> partial_{};
  std::array<std::deque<Message>, kVcs> expected_{};
  std::array<int, kVcs> unlanded_{};  // messages at the back of expected_ not yet written
  std::array<int64_t, kVcs> popped_{};
  std::array<int64_t, kVcs> dropped_{};
  std::array<int64_t, kVcs> expect_overrun_{};
  std::array<int64_t, kVcs> expect_disabled_{};
  std::array<int64_t, kVcs> seen_overrun_{};
  std::array<int64_t, kVcs> seen_disabled_{};
  std::array<int64_t, kVcs> delivered_{};
  std::deque<Message> expected_b_;  // B responses, which bypass the VC 2 buffer
  int64_t delivered_b_ = 0;
  int64_t axi_window_end_ = -1;  // last cycle in which the AXI VCs must still look empty
  uint8_t stack_enable_ = 0x7;
  int64_t last_activity_ = 0;

  // credit receive model
  std::array<int, kVcs> count_{};
  std::array<bool, kVcs> changed_{};
  bool counts_valid_ = true;
  int prev_adv_vc_ = -1;
  bool prev_taken_ = false;
  int prev_taken_vc_ = 0;  // VC on display when the taken trailer was stamped
  int shown_prev_ = 0;     // adv_taken comes one cycle after the stamp
  std::array<bool, kVcs> pop_prev_{};
  bool prev_changed_shown_ = false;
  bool adv_taken_ = false;

  // credit transmit model
  std::array<int, kVcs> limit_{};
  std::array<bool, kVcs> limit_valid_{};
  std::array<int, kVcs> consumed_{};
  std::array<int, kVcs> take_{};
  std::array<int, kVcs> far_held_{};
  std::array<int, kVcs> far_count_{};
  std::array<std::deque<int>, kVcs> far_history_{};
  bool far_valid_ = false;
  int far_vc_ = 0;
  int far_value_ = 0;
  bool far_counts_valid_ = false;
  std::array<int, kVcs> far_counts_{};
  bool expect_overgrant_ = false;
  int opening_vc_ = 0;

  // statistics
  int64_t stat_accepted_ = 0;
  int64_t stat_dropped_ = 0;
  int64_t stat_idle_ = 0;
  int64_t stat_flush_between_ = 0;
  int64_t stat_flush_mid_ = 0;
  int64_t stat_cut_accepted_ = 0;
  int64_t stat_enable_toggles_ = 0;
  int64_t stat_far_loaded_ = 0;
  int64_t stat_far_ignored_ = 0;
  int64_t stat_overgrant_ = 0;
  int64_t stat_vector_newer_ = 0;
  int64_t stat_vector_stale_ = 0;
  int64_t stat_vector_overgrant_ = 0;
  int64_t stat_vector_mixed_ = 0;  // vectors holding newer, stale and over-grant counts at once
  int64_t stat_meet_trailer_ = 0;  // trailer and vector count of one VC both load, trailer newer
  int64_t stat_meet_vector_ = 0;   // the same, vector newer
  int64_t stat_returned_ = 0;
  int64_t stat_takes_ = 0;
  int64_t stat_adv_changed_ = 0;
  int64_t stat_restart_checks_ = 0;
  int64_t stat_axi_emptied_ = 0;
  int64_t stat_axi_window_checks_ = 0;
  int64_t stat_timed_ = 0;
  int64_t stat_resets_ = 0;
  int64_t stat_full_resets_ = 0;  // resets with the buffer of an overrun phase full
  int64_t stat_full_pops_ = 0;    // pops of a full buffer in the cycle of a write to it
  int64_t stat_streamed_ = 0;
  int stat_min_free_ = 1 << 16;
  int64_t stat_latency_max_ = 0;
};

template <typename Cfg>
void Bench<Cfg>::fail(const char* fmt, ...) {
  va_list args;
  va_start(args, fmt);
  std::fprintf(stderr, "ERROR cycle %" PRId64 ": ", t_);
  std::vfprintf(stderr, fmt, args);
  std::fprintf(stderr, "\n");
  va_end(args);
  if (++errors_ >= 10) {
    std::fprintf(stderr, "too many errors\n");
    std::exit(1);
  }
}

// MESSAGE CONTENTS
template <typename Cfg>
Slot Bench<Cfg>::message_slot(int vc, uint64_t index, int j) const {
  Slot s;
  for (int k = 0; k < kSlotWords; k++) {
    s.w[k] = static_cast<uint32_t>(
        mix64(salt_ ^ (static_cast<uint64_t>(vc) << 56) ^ (index << 8) ^ (static_cast<uint64_t>(j) << 4) ^
              static_cast<uint64_t>(k)));
  }
  if (j == 0 && vc == 2) {
    bool is_b = (mix64(salt_ ^ 0x5151ull ^ index) % 100) < static_cast<uint64_t>(b_percent_);
    s.w[0] = (s.w[0] & ~1u) | (is_b ? 1u : 0u);
  }
  return s;
}

// TRANSMITTER MODEL
template <typename Cfg>
bool Bench<Cfg>::credit_ok(int vc) const {
  if (ignore_credit_[vc]) return true;
  return started(vc) - popped_[vc] - dropped_[vc] < kDepth;
}

template <typename Cfg>
Flit Bench<Cfg>::build_flit(bool no_new_start) {
  Flit f{};
  f.id = next_flit_id_++;
  std::array<int, kVcs> ended_beat;
  ended_beat.fill(-1);
  for (int g = 0; g < kMsgSlots; g++) {
    if (g > 0 && chance(p_stop_)) break;
    int beat = g / kBeatSlots;
    std::array<bool, kVcs> ok{};
    int total = 0;
    for (int v = 0; v < kVcs; v++) {
      if (weight_[v] == 0) continue;
      const GenState& st = gen_[v];
      bool starting = st.slot == 0;
      if (starting && (no_new_start || !credit_ok(v))) continue;
      int len = msg_len(v, message_slot(v, st.msg, 0));
      bool ends = st.slot + 1 == len;
      if (ends && ended_beat[v] == beat) continue;
      ok[v] = true;
      total += weight_[v];
    }
    if (total == 0) break;
    int pick = -1;
    if (last_vc_ >= 0 && ok[last_vc_] && chance(p_sticky_)) {
      pick = last_vc_;
    } else {
      int r = rint(0, total - 1);
      for (int v = 0; v < kVcs; v++) {
        if (!ok[v]) continue;
        if (r < weight_[v]) {
          pick = v;
          break;
        }
        r -= weight_[v];
      }
    }
    GenState& st = gen_[pick];
    int len = msg_len(pick, message_slot(pick, st.msg, 0));
    f.slot[g] = message_slot(pick, st.msg, st.slot);
    f.vc[g] = pick;
    st.slot++;
    if (st.slot == len) {
      st.msg++;
      st.slot = 0;
      ended_beat[pick] = beat;
    }
    f.used = g + 1;
    last_vc_ = pick;
  }

  // trailer: used_slots and slot_vc are real, every other field is noise
  Slot& tr = f.slot[15];
  for (int k = 0; k < kSlotWords; k++) tr.w[k] = static_cast<uint32_t>(rnd());
  auto put = [&tr](int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; i++) {
      int bit = lsb + i;
      uint32_t mask = 1u << (bit % 32);
      tr.w[bit / 32] = (value >> i & 1u) ? (tr.w[bit / 32] | mask) : (tr.w[bit / 32] & ~mask);
    }
  };
  put(0, 4, static_cast<uint32_t>(f.used));
  for (int g = 0; g < kMsgSlots; g++) {
    put(4 + 3 * g, 3, g < f.used ? static_cast<uint32_t>(f.vc[g]) : static_cast<uint32_t>(rint(0, 7)));
  }
  f.after = gen_;
  return f;
}

template <typename Cfg>
void Bench<Cfg>::start_next_flit() {
  if (rewind_countdown_ == 0) {
    send_index_ = 0;
    rewind_countdown_ = -1;
  } else if (rewind_countdown_ > 0) {
    rewind_countdown_--;
  }

  current_idle_ = false;
  current_corrupt_ = false;
  current_force_drop_ = false;
  current_cut_ = false;
  if (send_index_ < unacked_.size()) {
    current_ = unacked_[send_index_++];
  } else {
    bool build = phase_ == Phase::Run || phase_ == Phase::FinishOverrun;
    Flit f{};
    if (build && !chance(p_idle_)) {
      f = build_flit(phase_ == Phase::FinishOverrun);
      flits_built_++;
    }
    if (f.used > 0) {
      unacked_.push_back(f);
      send_index_ = unacked_.size();
      current_ = f;
    } else {
      current_ = Flit{};
      Slot& tr = current_.slot[15];
      for (int k = 0; k < kSlotWords; k++) tr.w[k] = static_cast<uint32_t>(rnd());
      tr.w[0] &= ~0xFu;
      current_idle_ = true;
    }
  }
  current_corrupt_ = chance(p_corrupt_);
  active_ = true;
  beat_ = 0;
}

template <typename Cfg>
void Bench<Cfg>::drive_beat() {
  dut_->in_valid = 1;
  dut_->in_last = beat_ == kFlitBeats - 1;
  for (int s = 0; s < kBeatSlots; s++) {
    const Slot& slot = current_.slot[beat_ * kBeatSlots + s];
    for (int k = 0; k < kSlotWords; k++) {
      uint32_t word = slot.w[k];
      if (current_corrupt_ && chance(0.2)) word ^= static_cast<uint32_t>(rnd());
      dut_->in_data[s * kSlotWords + k] = word;
    }
  }
}

// RECEIVER MODEL
template <typename Cfg>
void Bench<Cfg>::accept_flit(const Flit& flit) {
  stat_accepted_++;
  accepted_gen_ = flit.after;
  for (int g = 0; g < flit.used; g++) {
    int vc = flit.vc[g];
    std::vector<Slot>& part = partial_[vc];
    part.push_back(flit.slot[g]);
    if (static_cast<int>(part.size()) < msg_len(vc, part[0])) continue;
    Message m{};
    m.vc = vc;
    m.len = static_cast<int>(part.size());
    m.verdict_cycle = t_;
    m.end_beat = g / kBeatSlots;
    m.land_cycle = t_ + 1 + m.end_beat;
    for (int j = 0; j < m.len; j++) m.slot[j] = part[j];
    part.clear();
    bool is_b = vc == 2 && (m.slot[0].w[0] & 1u);
    if (!(stack_enable_ >> stack_of(vc) & 1)) {
      expect_disabled_[vc]++;
      dropped_[vc]++;
    } else if (is_b) {
      // no receive entry and no freed count
      m.timed = true;
      expected_b_.push_back(m);
      dropped_[vc]++;
    } else {
      // whether it overruns is decided when it is written
      m.timed = expected_[vc].empty();
      expected_[vc].push_back(m);
      unlanded_[vc]++;
    }
  }
}

// A message written to a buffer with no free entry is an overrun, even if a message leaves in
// the same cycle, so the pops of this cycle are not yet out of the model queue.
template <typename Cfg>
void Bench<Cfg>::land_messages() {
  for (int v = 0; v < kVcs; v++) {
    // an AXI message written in a flush cycle is dropped with the rest of the buffer
    if (dut_->flush && stack_of(v) == 0) continue;
    while (unlanded_[v] > 0) {
      size_t index = expected_[v].size() - static_cast<size_t>(unlanded_[v]);
      const Message& m = expected_[v][index];
      if (m.land_cycle > t_) break;
      if (m.land_cycle < t_) fail("VC %d message was not written in its cycle", v);
      bool full = held(v) >= kDepth;
      unlanded_[v]--;
      if (!full) continue;
      if ((dut_->msg_valid >> v & 1) && (dut_->msg_ready >> v & 1)) stat_full_pops_++;
      expect_overrun_[v]++;
      dropped_[v]++;
      expected_[v].erase(expected_[v].begin() + static_cast<std::ptrdiff_t>(index));
    }
  }
}

template <typename Cfg>
bool Bench<Cfg>::write_on_full(int vc) const {
  if (unlanded_[vc] == 0 || held(vc) < kDepth) return false;
  size_t index = expected_[vc].size() - static_cast<size_t>(unlanded_[vc]);
  return expected_[vc][index].land_cycle == t_;
}

template <typename Cfg>
void Bench<Cfg>::apply_flush() {
  unacked_.clear();
  send_index_ = 0;
  rewind_countdown_ = -1;
  gen_ = accepted_gen_;
  for (int v = 0; v < kVcs; v++) {
    gen_[v].slot = 0;
    partial_[v].clear();
  }
  if (active_) current_force_drop_ = true;
  if (active_ && beat_ < kFlitBeats - 1) current_cut_ = true;

  // credit: restart window, transmit side without credit, far end restarts at its free entries
  restart_end_ = t_ + kRestartCycles;
  counts_valid_ = false;
  for (int v = 0; v < kVcs; v++) {
    far_count_[v] = (kDepth - far_held_[v]) & kCountMask;
    far_history_[v].clear();
  }
}

// Reset of the bench's side alone, in the middle of traffic, with noise on the inputs. Both the
// bench's transmitter and the far end then start a new session, as after a link reset.
template <typename Cfg>
void Bench<Cfg>::reset_in_traffic() {
  dut_->rst_n = 0;
  int cycles = rint(1, 3);
  for (int i = 0; i < cycles; i++) {
    dut_->in_valid = rnd() & 1;
    dut_->in_last = rnd() & 1;
    dut_->in_flit_done = rnd() & 1;
    dut_->in_accept = rnd() & 1;
    dut_->flush = rnd() & 1;
    dut_->msg_ready = static_cast<uint8_t>(rnd());
    dut_->adv_taken = rnd() & 1;
    dut_->far_valid = rnd() & 1;
    dut_->far_counts_valid = rnd() & 1;
    dut_->take = static_cast<uint32_t>(rnd());
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    ctx_->timeInc(1);
    t_++;
  }
  dut_->clk = 0;
  dut_->eval();
  dut_->rst_n = 1;
  dut_->eval();

  active_ = false;
  verdict_due_ = false;
  flush_at_ = -1;
  hold_until_ = 0;
  gap_ = 0;
  unacked_.clear();
  send_index_ = 0;
  rewind_countdown_ = -1;
  for (int v = 0; v < kVcs; v++) {
    gen_[v].slot = 0;
    partial_[v].clear();
    expected_[v].clear();
    unlanded_[v] = 0;
    expected_b_.clear();
    popped_[v] = started(v);
    dropped_[v] = 0;
    expect_overrun_[v] = seen_overrun_[v];
    expect_disabled_[v] = seen_disabled_[v];
    limit_[v] = 0;
    limit_valid_[v] = false;
    consumed_[v] = 0;
    far_count_[v] = (kDepth - far_held_[v]) & kCountMask;
    far_history_[v].clear();
  }
  accepted_gen_ = gen_;
  count_.fill(kDepth);
  changed_.fill(true);
  counts_valid_ = true;
  prev_adv_vc_ = -1;
  shown_prev_ = 0;
  pop_prev_.fill(false);
  restart_end_ = -1;
  axi_window_end_ = -1;
  expect_overgrant_ = false;
  last_activity_ = t_;
  stat_resets_++;
}

// CREDIT MODEL
// The first cycles return every credit, then bring a trailer and an idle flit count of one VC
// that both load, once with the idle flit count newer and once with the trailer count newer.
template <typename Cfg>
void Bench<Cfg>::drive_opening() {
  take_.fill(0);
  far_valid_ = false;
  far_counts_valid_ = false;
  for (int v = 0; v < kVcs; v++) far_counts_[v] = limit_[v];
  int vc = opening_vc_;
  switch (t_) {
    case 0:
      far_counts_valid_ = true;
      far_counts_ = far_count_;
      break;
    case 1:
      take_.fill(kOpeningTake);
      break;
    case kOpeningCycles - 2:
      far_valid_ = true;
      far_vc_ = vc;
      far_value_ = (limit_[vc] + 1) & kCountMask;
      far_counts_valid_ = true;
      far_counts_[vc] = (limit_[vc] + 2) & kCountMask;
      break;
    case kOpeningCycles - 1:
      vc = (vc + 1) % kVcs;
      far_valid_ = true;
      far_vc_ = vc;
      far_value_ = (limit_[vc] + 2) & kCountMask;
      far_counts_valid_ = true;
      far_counts_[vc] = (limit_[vc] + 1) & kCountMask;
      break;
    default:
      break;
  }
}

template <typename Cfg>
void Bench<Cfg>::drive_credit() {
  if (t_ < kOpeningCycles) {
    drive_opening();
  } else {
    draw_credit();
  }

  uint32_t take_word = 0;
  for (int v = 0; v < kVcs; v++) take_word |= static_cast<uint32_t>(take_[v]) << (4 * v);
  dut_->take = take_word;
  adv_taken_ = chance(1.0 / kFlitBeats);
  dut_->adv_taken = adv_taken_;
  dut_->far_valid = far_valid_;
  dut_->far_vc = static_cast<uint8_t>(far_vc_);
  dut_->far_count = static_cast<uint16_t>(far_value_);
  uint32_t words[3] = {0, 0, 0};
  for (int v = 0; v < kVcs; v++) {
    for (int i = 0; i < 12; i++) {
      int bit = 12 * v + i;
      words[bit / 32] |= static_cast<uint32_t>(far_counts_[v] >> i & 1) << (bit % 32);
    }
  }
  dut_->far_counts_valid = far_counts_valid_;
  for (int w = 0; w < 3; w++) dut_->far_counts[w] = words[w];
}

template <typename Cfg>
void Bench<Cfg>::draw_credit() {
  for (int v = 0; v < kVcs; v++) {
    int avail = limit_valid_[v] ? std::min((limit_[v] - consumed_[v]) & kCountMask, kAvailMax) : 0;
    take_[v] = 0;
    if (avail > 0 && chance(0.3)) take_[v] = rint(1, std::min(avail, 15));
  }

  far_valid_ = chance(0.25);
  far_vc_ = rint(0, kVcs - 1);
  int v = far_vc_;
  int kind = rint(0, 99);
  if (kind < 70 || far_history_[v].empty()) {
    far_value_ = far_count_[v];
  } else if (kind < 80) {
    far_value_ = far_history_[v][std::min<size_t>(rint(0, 8), far_history_[v].size() - 1)];
  } else if (kind < 88) {
    far_value_ = far_history_[v][rnd() % far_history_[v].size()];
  } else if (kind < 95) {
    far_value_ = (consumed_[v] + kDepth + 1 + rint(0, 200)) & kCountMask;
  } else {
    far_value_ = noise_count(v);
  }

  // Counts of a far idle flit: the newest, recent or old ones, over-grants and noise per VC
  far_counts_valid_ = chance(options_.vector_rate);
  for (int v = 0; v < kVcs; v++) far_counts_[v] = vector_value(v);

  // Half the time the trailer and the idle flit bring two different counts of one VC, both
  // newer than the limit and both freed at the far end.
  if (far_valid_ && far_counts_valid_ && limit_valid_[v] && chance(0.5)) {
    int room = (far_count_[v] - limit_[v]) & kCountMask;
    if (room >= 2 && room < 2048) {
      int first = rint(1, room);
      int second = rint(1, room - 1);
      if (second >= first) second++;
      far_value_ = (limit_[v] + first) & kCountMask;
      far_counts_[v] = (limit_[v] + second) & kCountMask;
    }
  }
}

// A random count that would grant entries the far end still holds is drawn again. Such a
// grant is taken like a real one, and the far end's counts would then trail the limit for the
// rest of the session, so that almost no real count loads again.
template <typename Cfg>
int Bench<Cfg>::noise_count(int vc) {
  int value = rint(0, kCountMask);
  while (far_held_[vc] > 0 && ((value - far_count_[vc]) & kCountMask) >= 1 &&
         ((value - far_count_[vc]) & kCountMask) <= far_held_[vc]) {
    value = rint(0, kCountMask);
  }
  return value;
}

template <typename Cfg>
int Bench<Cfg>::vector_value(int vc) {
  const std::deque<int>& history = far_history_[vc];
  int kind = rint(0, 99);
  if (kind < 40 || history.empty()) return far_count_[vc];
  if (kind < 60) return history[std::min<size_t>(rint(0, 8), history.size() - 1)];
  if (kind < 75) return history[rnd() % history.size()];
  if (kind < 90) return (consumed_[vc] + kDepth + 1 + rint(0, 200)) & kCountMask;
  return noise_count(vc);
}

template <typename Cfg>
void Bench<Cfg>::check_credit() {
  // receive side: count on display, changed counts first, round-robin
  int adv_vc = dut_->adv_vc;
  int adv_count = dut_->adv_count;
  if (counts_valid_ && adv_count != count_[adv_vc]) {
    fail("adv_count %d for VC %d, model %d", adv_count, adv_vc, count_[adv_vc]);
  }
  bool any_changed = std::any_of(changed_.begin(), changed_.end(), [](bool c) { return c; });
  if (any_changed && !changed_[adv_vc]) fail("VC %d shown while a changed count waits", adv_vc);
  if (prev_adv_vc_ >= 0) {
    if (prev_taken_) {
      int expect = (prev_taken_vc_ + 1) % kVcs;
      if (any_changed) {
        for (int step = 1; step <= kVcs; step++) {
          int c = (prev_taken_vc_ + step) % kVcs;
          if (changed_[c]) {
            expect = c;
            break;
          }
        }
      }
      if (adv_vc != expect) fail("after VC %d was taken VC %d is shown, expected %d", prev_taken_vc_, adv_vc, expect);
    } else if (prev_changed_shown_ && adv_vc != prev_adv_vc_) {
      fail("changed VC %d left the display before a trailer took it", prev_adv_vc_);
    }
  }
  if (adv_taken_ && changed_[adv_vc]) stat_adv_changed_++;

  // every count for the idle flit
  if (counts_valid_) {
    for (int v = 0; v < kVcs; v++) {
      int got = count_field(dut_->adv_counts, v);
      if (got != count_[v]) fail("adv_counts VC %d is %d, model %d", v, got, count_[v]);
    }
  }

  // transmit side
  for (int v = 0; v < kVcs; v++) {
    bool got_valid = dut_->peek_limit_valid >> v & 1;
    int got = count_field(dut_->peek_limit, v);
    if (got_valid != limit_valid_[v] || (limit_valid_[v] && got != limit_[v])) {
      fail("VC %d limit %d valid %d, model %d valid %d", v, got, got_valid, limit_[v], limit_valid_[v]);
    }
  }
  uint64_t avail_word = dut_->avail;
  for (int v = 0; v < kVcs; v++) {
    int gap = (limit_[v] - consumed_[v]) & kCountMask;
    int expect = limit_valid_[v] ? std::min(gap, kAvailMax) : 0;
    int got = static_cast<int>(avail_word >> (5 * v) & 0x1F);
    if (got != expect) fail("avail[%d] %d, model %d", v, got, expect);
    bool ret = limit_valid_[v] && gap == kDepth;
    bool got_ret = dut_->returned >> v & 1;
    if (got_ret != ret) fail("returned[%d] %d, model %d", v, got_ret, ret);
    if (ret) stat_returned_++;
  }
  if (static_cast<bool>(dut_->tx_overgrant) != expect_overgrant_) {
    fail("tx_overgrant %d, model %d", dut_->tx_overgrant, expect_overgrant_);
  }
}

template <typename Cfg>
void Bench<Cfg>::update_credit() {
  bool flush = dut_->flush;
  bool restarting = restart_end_ >= 0 && t_ <= restart_end_;

  // receive side
  int adv_vc = dut_->adv_vc;
  int taken_vc = shown_prev_;
  prev_changed_shown_ = changed_[adv_vc] && !adv_taken_;

  // A pop in the stamp cycle is not in the stamped count, so it stays changed
  for (int v = 0; v < kVcs; v++) {
    bool pop = (dut_->msg_valid >> v & 1) && (dut_->msg_ready >> v & 1);
    changed_[v] = restarting || pop || pop_prev_[v] || (changed_[v] && !(adv_taken_ && taken_vc == v));
    pop_prev_[v] = pop;
    if (pop) count_[v] = (count_[v] + 1) & kCountMask;
  }
  prev_adv_vc_ = adv_vc;
  prev_taken_ = adv_taken_;
  prev_taken_vc_ = taken_vc;
  shown_prev_ = adv_vc;
  if (restarting && t_ == restart_end_) {
    // last reload: the free entries once this cycle's pops are done (already out of the model queue)
    for (int v = 0; v < kVcs; v++) count_[v] = kDepth - static_cast<int>(expected_[v].size());
    counts_valid_ = true;
    stat_restart_checks_++;
  }

  // transmit side
  // Each count is judged against the limit held at the start of the cycle. Where the trailer
  // and the idle flit both bring a count that loads, the newer of the two wins.
  expect_overgrant_ = false;
  int kinds = 0;
  for (int v = 0; v < kVcs && !restarting; v++) {
    bool loaded[2] = {false, false};
    int value[2] = {far_value_, far_counts_[v]};
    bool offered[2] = {far_valid_ && far_vc_ == v, far_counts_valid_};
    for (int source = 0; source < 2; source++) {
      if (!offered[source]) continue;
      int advance = (value[source] - limit_[v]) & kCountMask;
      bool newer = !limit_valid_[v] || (advance != 0 && advance < 2048);
      bool in_range = ((value[source] - consumed_[v]) & kCountMask) <= kDepth;
      loaded[source] = newer && in_range;
      if (source == 0) {
        if (loaded[source]) {
          stat_far_loaded_++;
        } else {
          stat_far_ignored_++;
        }
      } else {
        kinds |= !newer ? 1 : (in_range ? 2 : 4);
        stat_vector_stale_ += !newer;
        stat_vector_newer_ += newer && in_range;
        stat_vector_overgrant_ += newer && !in_range;
      }
      if (newer && !in_range) {
        expect_overgrant_ = true;
        stat_overgrant_++;
      }
    }
    int pick = loaded[1] ? 1 : 0;
    if (loaded[0] && loaded[1]) {
      int lead = (value[1] - value[0]) & kCountMask;
      bool vector_newer = lead != 0 && lead < 2048;
      pick = vector_newer ? 1 : 0;
      if (lead != 0) (vector_newer ? stat_meet_vector_ : stat_meet_trailer_)++;
    }
    if (loaded[0] || loaded[1]) {
      limit_[v] = value[pick];
      limit_valid_[v] = true;
    }
  }
  if (kinds == 7) stat_vector_mixed_++;
  // messages started in a flush cycle never reach the far end
  for (int v = 0; v < kVcs; v++) {
    consumed_[v] = (consumed_[v] + take_[v]) & kCountMask;
    if (!flush) far_held_[v] += take_[v];
    stat_takes_ += take_[v];
  }
  if (flush) {
    for (int v = 0; v < kVcs; v++) {
      consumed_[v] = 0;
      limit_valid_[v] = false;
    }
  }

  // far receiver frees its entries and keeps a short history of its counts
  for (int v = 0; v < kVcs; v++) {
    if (far_held_[v] > 0 && (t_ < kOpeningCycles || chance(0.2))) {
      far_held_[v]--;
      far_count_[v] = (far_count_[v] + 1) & kCountMask;
    }
    far_history_[v].push_front(far_count_[v]);
    if (far_history_[v].size() > 64) far_history_[v].pop_back();
    if (((far_count_[v] - consumed_[v]) & kCountMask) != kDepth - far_held_[v]) {
      fail("bench far end out of step on VC %d: count %d, consumed %d, held %d", v, far_count_[v], consumed_[v],
           far_held_[v]);
    }
  }
}

// OUTPUT CHECKS
template <typename Cfg>
void Bench<Cfg>::check_outputs() {
  bool settled = t_ - last_activity_ >= kSettleCycles;

  // B responses: in order, no backpressure, none held once the traffic has settled
  if (dut_->b_valid) {
    Slot got;
    for (int k = 0; k < kSlotWords; k++) got.w[k] = dut_->b_hdr[k];
    if (expected_b_.empty()) {
      fail("B response %08x%08x%08x%08x was never sent or was dropped", got.w[3], got.w[2], got.w[1], got.w[0]);
    } else {
      const Message& m = expected_b_.front();
      if (!same_slot(got, m.slot[0])) {
        fail("B response %" PRId64 ": got %08x%08x%08x%08x expected %08x%08x%08x%08x", delivered_b_, got.w[3],
             got.w[2], got.w[1], got.w[0], m.slot[0].w[3], m.slot[0].w[2], m.slot[0].w[1], m.slot[0].w[0]);
      }
      // verdict, one cycle per beat up to the slot, assembly register
      int64_t latency = t_ - m.verdict_cycle;
      if (latency != 1 + m.end_beat) {
        fail("B response latency %" PRId64 " cycles, expected %d", latency, 1 + m.end_beat);
      }
      expected_b_.pop_front();
      delivered_b_++;
    }
  }
  if (settled && !expected_b_.empty()) fail("%zu B responses not delivered", expected_b_.size());

  // After a flush the AXI VCs stay empty through the credit reload window
  if (axi_window_end_ >= t_) {
    if (dut_->b_valid) fail("B response in the reload window after a flush");
    for (int v = 0; v < kVcs; v++) {
      if (stack_of(v) != 0) continue;
      int free_entries = static_cast<int>(dut_->free_entries[v / 2] >> (16 * (v % 2)) & 0xFFFF);
      if (free_entries != kDepth || (dut_->msg_valid >> v & 1)) {
        fail("VC %d after a flush: %d free entries, valid %d", v, free_entries, dut_->msg_valid >> v & 1);
      }
    }
    stat_axi_window_checks_++;
  }
  for (int v = 0; v < kVcs; v++) {
    bool valid = dut_->msg_valid >> v & 1;
    bool ready = dut_->msg_ready >> v & 1;
    bool freed = dut_->freed >> v & 1;
    if (freed != (valid && ready)) fail("freed[%d] %d with valid %d ready %d", v, freed, valid, ready);

    int free_entries = static_cast<int>(dut_->free_entries[v / 2] >> (16 * (v % 2)) & 0xFFFF);
    int model_free = kDepth - static_cast<int>(expected_[v].size());
    if (free_entries > kDepth || free_entries < model_free) {
      fail("free_entries[%d] %d outside [%d, %d]", v, free_entries, model_free, kDepth);
    }
    if (settled && free_entries != model_free) fail("free_entries[%d] %d, model %d", v, free_entries, model_free);
    stat_min_free_ = std::min(stat_min_free_, free_entries);

    // with every port ready and no traffic, a buffer must stream one message per cycle
    if (phase_ == Phase::Final && settled && !expected_[v].empty()) {
      if (!valid) fail("VC %d holds %zu messages but shows none while its port is ready", v, expected_[v].size());
      stat_streamed_++;
    }

    if (dut_->overrun >> v & 1) seen_overrun_[v]++;
    if (dut_->disabled_drop >> v & 1) seen_disabled_[v]++;
    if (seen_overrun_[v] > expect_overrun_[v]) fail("unexpected overrun on VC %d", v);
    if (seen_disabled_[v] > expect_disabled_[v]) fail("unexpected disabled drop on VC %d", v);
    if (settled && seen_overrun_[v] != expect_overrun_[v]) {
      fail("VC %d: %" PRId64 " overruns, model %" PRId64, v, seen_overrun_[v], expect_overrun_[v]);
    }
    if (settled && seen_disabled_[v] != expect_disabled_[v]) {
      fail("VC %d: %" PRId64 " disabled drops, model %" PRId64, v, seen_disabled_[v], expect_disabled_[v]);
    }

    if (!valid) continue;
    if (expected_[v].empty()) {
      fail("VC %d presents a message that was never sent or was already delivered", v);
      continue;
    }
    Message& m = expected_[v].front();
    if (m.timed) {
      // verdict, one cycle per beat up to the last slot of the message, write stage, output register
      int64_t latency = t_ - m.verdict_cycle;
      if (latency != 2 + m.end_beat) {
        fail("VC %d message latency %" PRId64 " cycles, expected %d", v, latency, 2 + m.end_beat);
      }
      stat_latency_max_ = std::max(stat_latency_max_, latency);
      stat_timed_++;
      m.timed = false;
    }
    if (!ready) continue;
    for (int j = 0; j < m.len; j++) {
      Slot got;
      for (int k = 0; k < kSlotWords; k++) got.w[k] = dut_->msg[v * kMsgWords + j * kSlotWords + k];
      if (!same_slot(got, m.slot[j])) {
        fail("VC %d message %" PRId64 " slot %d: got %08x%08x%08x%08x expected %08x%08x%08x%08x", v,
             delivered_[v], j, got.w[3], got.w[2], got.w[1], got.w[0], m.slot[j].w[3], m.slot[j].w[2],
             m.slot[j].w[1], m.slot[j].w[0]);
        break;
      }
    }
    for (int j = m.len; j < kMaxLen; j++) {
      for (int k = 0; k < kSlotWords; k++) {
        if (dut_->msg[v * kMsgWords + j * kSlotWords + k] != 0) {
          fail("VC %d message %" PRId64 " slot %d past its length is not zero", v, delivered_[v], j);
          break;
        }
      }
    }
    expected_[v].pop_front();
    popped_[v]++;
    delivered_[v]++;
  }
}

// PHASES
template <typename Cfg>
void Bench<Cfg>::new_phase() {
  phase_count_++;
  for (int v = 0; v < kVcs; v++) {
    weight_[v] = chance(0.2) ? 0 : rint(1, 8);
    p_ready_[v] = chance(0.2) ? 1.0 : (chance(0.3) ? 0.05 : 0.3 + 0.7 * (rnd() % 100) / 100.0);
    if (options_.slow_ports) p_ready_[v] = 0.02 + 0.2 * (rnd() % 100) / 100.0;
    hold_ready_[v] = false;
    ignore_credit_[v] = false;
  }
  if (std::all_of(weight_.begin(), weight_.end(), [](int w) { return w == 0; })) weight_[rint(0, 7)] = 4;
  p_stop_ = chance(0.5) ? 0.0 : 0.1 * (rnd() % 100) / 100.0;
  p_sticky_ = 0.8 * (rnd() % 100) / 100.0;
  p_drop_ = chance(0.3) ? 0.0 : 0.15 * (rnd() % 100) / 100.0;
  p_corrupt_ = chance(0.5) ? 0.0 : 0.05;
  p_gap_ = chance(0.5) ? 0.0 : 0.2 * (rnd() % 100) / 100.0;
  p_idle_ = chance(0.5) ? 0.0 : 0.1;
  p_flush_ = options_.flush_rate >= 0.0 ? options_.flush_rate : (chance(0.6) ? 0.0 : 0.02);
  phase_flits_ = rint(20, 300);
  flits_built_ = 0;
  overrun_vc_ = -1;
  overrun_reset_ = OverrunReset::None;
  full_popped_ = false;

  // The last phase overfills a buffer if no earlier phase did.
  bool last_chance = phase_count_ == options_.phases && overrun_phases_ == 0;
  if (phase_count_ > 2 && (chance(options_.overrun_rate) || last_chance)) {
    overrun_phases_++;
    overrun_vc_ = rint(0, kVcs - 1);
    weight_[overrun_vc_] = 12;
    hold_ready_[overrun_vc_] = true;
    ignore_credit_[overrun_vc_] = true;
    overrun_target_ = static_cast<int>(expect_overrun_[overrun_vc_]) + rint(1, 6);
    if (!(stack_enable_ >> stack_of(overrun_vc_) & 1)) {
      stack_enable_ |= static_cast<uint8_t>(1u << stack_of(overrun_vc_));
      stat_enable_toggles_++;
    }
    // a flush empties the AXI buffer this phase is filling
    if (stack_of(overrun_vc_) == 0) p_flush_ = 0.0;
  }
  phase_ = Phase::Run;
}

template <typename Cfg>
void Bench<Cfg>::boundary_policy() {
  switch (phase_) {
    case Phase::Run: {
      bool done = flits_built_ >= phase_flits_;
      if (overrun_vc_ >= 0) {
        done = expect_overrun_[overrun_vc_] >= overrun_target_ || flits_built_ >= 4000;
        if (done && expect_overrun_[overrun_vc_] < overrun_target_) fail("overrun phase never filled VC %d", overrun_vc_);
      }
      if (done) phase_ = overrun_vc_ >= 0 ? Phase::FinishOverrun : Phase::Drain;
      break;
    }
    case Phase::FinishOverrun:
      if (gen_[overrun_vc_].slot == 0) {
        ignore_credit_[overrun_vc_] = false;
        phase_ = Phase::Drain;
      }
      break;
    case Phase::Drain:
      if (unacked_.empty() && !verdict_due_) {
        phase_ = Phase::Quiet;
        quiet_left_ = kSettleCycles + 4;
      }
      break;
    default:
      break;
  }
}

// A reset drawn while an overrun phase fills its buffer waits until the buffer is full, because a
// refill takes longer than the mean time between resets. Such a phase takes one reset at most.
template <typename Cfg>
bool Bench<Cfg>::reset_due() {
  bool drawn = chance(options_.reset_rate);
  if (overrun_vc_ < 0) return drawn;
  if (overrun_reset_ == OverrunReset::Taken) return false;
  if (drawn) overrun_reset_ = OverrunReset::Held;
  bool full = held(overrun_vc_) >= kDepth;
  if (overrun_reset_ != OverrunReset::Held || !full) return false;
  overrun_reset_ = OverrunReset::Taken;
  stat_full_resets_++;
  return true;
}

// CYCLE
template <typename Cfg>
void Bench<Cfg>::cycle() {
  // inputs
  dut_->in_flit_done = verdict_due_;
  dut_->in_accept = verdict_due_ && verdict_accept_;
  dut_->in_valid = 0;
  dut_->in_last = 0;

  bool busy = active_ || flush_at_ >= t_ || t_ < hold_until_;
  if (!active_ && !busy && phase_ != Phase::Quiet && phase_ != Phase::Final) {
    boundary_policy();
    bool may_send = phase_ == Phase::Run || phase_ == Phase::FinishOverrun ||
                    (phase_ == Phase::Drain && !unacked_.empty());
    if (may_send) {
      if (gap_ > 0) {
        gap_--;
      } else if (chance(p_gap_)) {
        gap_ = rint(0, 5);
      } else if (phase_ == Phase::Run && reset_due()) {
        reset_in_traffic();
        return;
      } else if (phase_ == Phase::Run && chance(p_flush_)) {
        if (chance(0.5)) {
          flush_at_ = t_ + rint(0, kFlitBeats + 1);
          hold_until_ = flush_at_ + kRestartCycles + 2;
          stat_flush_between_++;
        } else {
          start_next_flit();
          flush_at_ = t_ + rint(0, kFlitBeats - 1);
          hold_until_ = flush_at_ + kRestartCycles + 2;
          stat_flush_mid_++;
        }
      } else {
        start_next_flit();
      }
    }
  }
  if (active_) drive_beat();
  dut_->flush = flush_at_ == t_;

  // A held port pops its full buffer in the cycle of a write, once per overrun phase and then at random
  uint8_t ready = 0;
  for (int v = 0; v < kVcs; v++) {
    bool r = phase_ == Phase::Final ? true : (!hold_ready_[v] && chance(p_ready_[v]));
    if (hold_ready_[v] && write_on_full(v) && (!full_popped_ || chance(0.25))) {
      r = true;
      full_popped_ = true;
    }
    ready |= static_cast<uint8_t>(r) << v;
  }
  dut_->msg_ready = ready;
  dut_->stack_enable = stack_enable_;
  drive_credit();

  dut_->clk = 0;
  dut_->eval();

  // verdict effect on the model, then a flush in the same cycle
  if (verdict_due_) {
    last_activity_ = t_;
    if (verdict_accept_ && !verdict_cut_) {
      if (verdict_flit_.used > 0) {
        if (unacked_.empty() || unacked_.front().id != verdict_flit_.id) fail("bench accepted a flit out of order");
        accept_flit(verdict_flit_);
        unacked_.pop_front();
        if (send_index_ > 0) send_index_--;
      }
    } else {
      stat_dropped_++;
    }
  }
  if (dut_->flush) {
    last_activity_ = t_;
    apply_flush();
  }

  land_messages();
  check_outputs();
  check_credit();
  update_credit();

  // The AXI VCs are emptied at the clock edge that ends the flush cycle, messages still on
  // their way from flits accepted before it included.
  if (dut_->flush) {
    for (int v = 0; v < kVcs; v++) {
      if (stack_of(v) != 0) continue;
      stat_axi_emptied_ += static_cast<int64_t>(expected_[v].size());
      dropped_[v] += static_cast<int64_t>(expected_[v].size());
      expected_[v].clear();
      unlanded_[v] = 0;
    }
    stat_axi_emptied_ += static_cast<int64_t>(expected_b_.size());
    expected_b_.clear();
    axi_window_end_ = t_ + kRestartCycles;
  }

  dut_->clk = 1;
  dut_->eval();
  ctx_->timeInc(1);

  // advance the flit in flight
  verdict_due_ = false;
  if (active_) {
    last_activity_ = t_;
    if (beat_ == kFlitBeats - 1) {
      active_ = false;
      verdict_due_ = true;
      verdict_flit_ = current_;
      verdict_cut_ = current_cut_;
      bool front = !unacked_.empty() && unacked_.front().id == current_.id && !current_idle_;
      if (current_idle_) {
        verdict_accept_ = !current_force_drop_ && !current_corrupt_ && chance(0.5);
        stat_idle_++;
      } else {
        verdict_accept_ = front && !current_corrupt_ && !current_force_drop_ && !chance(p_drop_);
        if (front && !verdict_accept_ && rewind_countdown_ < 0) rewind_countdown_ = rint(0, 3);
      }
      // A flit cut by a flush must never be routed, even if the verdict accepts it.
      if (current_cut_) {
        verdict_accept_ = chance(0.5);
        if (verdict_accept_) stat_cut_accepted_++;
      }
    } else {
      beat_++;
    }
  }

  if (phase_ == Phase::Quiet && t_ - last_activity_ > kSettleCycles && flush_at_ < t_ && t_ >= hold_until_) {
    if (--quiet_left_ <= 0) {
      if (phase_count_ >= options_.phases) {
        phase_ = Phase::Final;
      } else {
        if (chance(options_.toggle_rate)) {
          stack_enable_ ^= static_cast<uint8_t>(1u << rint(0, kStacks - 1));
          stat_enable_toggles_++;
        }
        if (phase_count_ % 5 == 4) stack_enable_ = 0x7;
        new_phase();
      }
    }
  }
  t_++;
}

template <typename Cfg>
int Bench<Cfg>::run() {
  // reset with every input quiet
  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->stack_enable = 0x7;
  dut_->flush = 0;
  dut_->in_valid = 0;
  dut_->in_last = 0;
  dut_->in_flit_done = 0;
  dut_->in_accept = 0;
  dut_->msg_ready = 0;
  dut_->adv_taken = 0;
  dut_->far_valid = 0;
  dut_->far_counts_valid = 0;
  dut_->take = 0;
  for (int i = 0; i < 4; i++) {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    ctx_->timeInc(1);
  }
  dut_->clk = 0;
  dut_->eval();
  dut_->rst_n = 1;
  dut_->eval();

  count_.fill(kDepth);
  changed_.fill(true);
  shown_prev_ = 0;
  pop_prev_.fill(false);
  far_count_.fill(kDepth);
  opening_vc_ = rint(0, kVcs - 1);

  int64_t limit = 4000000;
  while (phase_ != Phase::Final && t_ < limit) cycle();
  if (phase_ != Phase::Final) fail("phases did not complete");

  // final drain: every port ready until every expected message is out
  int64_t drain_end = t_ + 4 * kDepth + 200;
  auto pending = [this]() {
    for (int v = 0; v < kVcs; v++)
      if (!expected_[v].empty()) return true;
    return false;
  };
  while ((pending() || !expected_b_.empty() || t_ - last_activity_ < 4 * kSettleCycles) && t_ < drain_end) cycle();
  if (pending()) fail("messages left undelivered after the final drain");
  for (int v = 0; v < kVcs; v++) {
    int free_entries = static_cast<int>(dut_->free_entries[v / 2] >> (16 * (v % 2)) & 0xFFFF);
    if (free_entries != kDepth) fail("VC %d: %d free entries after the drain, expected %d", v, free_entries, kDepth);
    if (delivered_[v] == 0) fail("VC %d never delivered a message", v);
  }

  int64_t overruns = 0;
  int64_t disabled = 0;
  int64_t delivered = 0;
  for (int v = 0; v < kVcs; v++) {
    overruns += seen_overrun_[v];
    disabled += seen_disabled_[v];
    delivered += delivered_[v];
  }
  std::printf("config %s, %d phases, %" PRId64 " cycles\n", Cfg::kName, phase_count_, t_);
  std::printf("  flits accepted %" PRId64 ", dropped %" PRId64 ", idle %" PRId64 "\n", stat_accepted_, stat_dropped_,
              stat_idle_);
  std::printf("  messages delivered %" PRId64 " (per VC:", delivered);
  for (int v = 0; v < kVcs; v++) std::printf(" %" PRId64, delivered_[v]);
  std::printf(")\n");
  std::printf("  overruns %" PRId64 ", disabled drops %" PRId64 ", stack toggles %" PRId64 "\n", overruns, disabled,
              stat_enable_toggles_);
  std::printf("  flushes between flits %" PRId64 ", inside a flit %" PRId64 " (cut flits accepted %" PRId64
              "), restart checks %" PRId64 "\n",
              stat_flush_between_, stat_flush_mid_, stat_cut_accepted_, stat_restart_checks_);
  std::printf("  far counts loaded %" PRId64 ", ignored %" PRId64 ", overgrants %" PRId64 ", credits taken %" PRId64
              ", returned cycles %" PRId64 ", changed counts taken %" PRId64 "\n",
              stat_far_loaded_, stat_far_ignored_, stat_overgrant_, stat_takes_, stat_returned_, stat_adv_changed_);
  std::printf("  idle flit counts newer %" PRId64 ", stale %" PRId64 ", over-grant %" PRId64
              ", vectors with all three %" PRId64 ", trailer and idle count loading together %" PRId64
              " + %" PRId64 "\n",
              stat_vector_newer_, stat_vector_stale_, stat_vector_overgrant_, stat_vector_mixed_, stat_meet_trailer_,
              stat_meet_vector_);
  std::printf("  B responses %" PRId64 ", AXI messages emptied by a flush %" PRId64 ", window checks %" PRId64
              "\n",
              delivered_b_, stat_axi_emptied_, stat_axi_window_checks_);
  std::printf("  resets in traffic %" PRId64 " (%" PRId64 " with an overrun buffer full), fewest free entries %d,"
              " back-to-back pops in the drain %" PRId64 ", full buffers popped in a write cycle %" PRId64 "\n",
              stat_resets_, stat_full_resets_, stat_min_free_, stat_streamed_, stat_full_pops_);
  std::printf("  latency from verdict to msg_valid into an empty buffer: %" PRId64 " messages, at most %" PRId64
              " cycles\n",
              stat_timed_, stat_latency_max_);
  if (overruns == 0) fail("no overrun was exercised");
  if (disabled == 0) fail("no disabled drop was exercised");
  if (stat_flush_between_ + stat_flush_mid_ == 0) fail("no flush was exercised");
  if (stat_overgrant_ == 0 || stat_returned_ == 0) fail("credit corner cases were not exercised");
  if (stat_vector_mixed_ == 0 || stat_meet_trailer_ == 0 || stat_meet_vector_ == 0) {
    fail("idle flit count cases were not exercised");
  }
  if (options_.reset_rate > 0.0 && stat_resets_ == 0) fail("no reset was exercised");
  if (stat_full_pops_ == 0) fail("no full buffer was popped in the cycle of a write");
  if (delivered_b_ == 0) fail("no B response was exercised");
  if (options_.flush_rate > 0.0 && stat_axi_emptied_ == 0) fail("no flush found an AXI message to empty");

  dut_->final();
  agd_coverage_save(ctx_);
  std::printf("%d errors\n", errors_);
  return errors_ > 0 ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);

  std::string test = "random";
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }

  bool small = false;
  std::string base = test;
  const std::string suffix = "_small";
  if (base.size() > suffix.size() && base.compare(base.size() - suffix.size(), suffix.size(), suffix) == 0) {
    small = true;
    base.resize(base.size() - suffix.size());
  }

  Options options;
  if (base == "random") {
  } else if (base == "flush") {
    options.flush_rate = 0.03;
    options.phases = 40;
  } else if (base == "overrun") {
    options.overrun_rate = 0.5;
    options.phases = 30;
  } else if (base == "disable") {
    options.toggle_rate = 1.0;
    options.phases = 40;
  } else if (base == "backpressure") {
    options.slow_ports = true;
    options.phases = 40;
  } else if (base == "counts") {
    options.vector_rate = 0.5;
    options.phases = 30;
  } else if (base == "reset") {
    options.reset_rate = 0.003;
    options.phases = 40;
  } else {
    std::printf("unknown test %s\nTEST FAILED\n", test.c_str());
    return 1;
  }

  std::printf("test %s seed %" PRIu64 "\n", test.c_str(), seed);
  int result = small ? Bench<SmallCfg>(seed, options, ctx.get()).run()
                     : Bench<DefaultCfg>(seed, options, ctx.get()).run();
  std::printf(result == 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return result;
}
