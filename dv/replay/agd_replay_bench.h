namespace BENCH_NAMESPACE {

// CONFIGURATION
constexpr int kLanes = AGD_SMALL ? 8 : 32;
constexpr int kBeatWords = kLanes;
constexpr int kFlitWords = 64;
constexpr int kFlitBeats = kFlitWords / kBeatWords;
constexpr int kScale = kFlitBeats / 2;  // run lengths grow with the cycles per flit
constexpr int kMessageWords = 60;       // slots 0 to 14
constexpr int kTrailerBit = 1920;
constexpr int kVcs = 8;
constexpr int kCountWords = 3;  // slot 0 of an idle flit: 8 counts of 12 bits, then zero
constexpr uint32_t kSeqMask = 1023;
constexpr uint64_t kWindow = 128;
constexpr int kHistory = 256;
constexpr uint64_t kReplayLag = 64;  // start of a replayed flit to its first beat taken, at most
constexpr uint32_t kCauseCrc = 0;
constexpr uint32_t kCauseReplay = 1;
constexpr uint64_t kNever = UINT64_MAX;
constexpr uint64_t kDrainLimit = 40000;

using Flit = std::array<uint32_t, kFlitWords>;
using Beat = std::array<uint32_t, kBeatWords>;

void set_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    words[bit / 32] = (words[bit / 32] & ~(1u << (bit % 32))) | (((value >> i) & 1u) << (bit % 32));
  }
}

uint32_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return uint32_t(value);
}

// TRAILER
struct Trailer {
  uint32_t used, vc[15], seq, ack, nak, credit_vc, credit_count, cfg_epoch;
  uint32_t rx_ready, rx_map_epoch, marker_req, seq_empty, reserved, crc;
  bool sequenced() const { return used != 0 || seq_empty != 0; }
};

Trailer decode_trailer(const uint32_t* words, int base) {
  Trailer t;
  t.used = get_bits(words, base + 0, 4);
  for (int k = 0; k < 15; k++) t.vc[k] = get_bits(words, base + 4 + 3 * k, 3);
  t.seq = get_bits(words, base + 49, 10);
  t.ack = get_bits(words, base + 59, 10);
  t.nak = get_bits(words, base + 69, 1);
  t.credit_vc = get_bits(words, base + 70, 3);
  t.credit_count = get_bits(words, base + 73, 12);
  t.cfg_epoch = get_bits(words, base + 85, 2);
  t.rx_ready = get_bits(words, base + 87, 1);
  t.rx_map_epoch = get_bits(words, base + 88, 4);
  t.marker_req = get_bits(words, base + 92, 1);
  t.seq_empty = get_bits(words, base + 93, 1);
  t.reserved = get_bits(words, base + 94, 2);
  t.crc = get_bits(words, base + 96, 32);
  return t;
}

Trailer flit_trailer(const Flit& flit) { return decode_trailer(flit.data(), kTrailerBit); }

// RANDOM
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed * 0x9E3779B97F4A7C15ull + 0x2545F4914F6CDD1Dull) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  uint32_t word() { return uint32_t(next() >> 16); }
  uint32_t below(uint32_t n) { return uint32_t(next() % n); }
  bool chance(double p) { return double(next() >> 11) * (1.0 / 9007199254740992.0) < p; }
};

uint32_t pattern_word(uint64_t id, int word) {
  uint64_t x = id * 0x9E3779B97F4A7C15ull + uint64_t(word) * 0xC2B2AE3D27D4EB4Full + 0x165667B1ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return uint32_t(x ^ (x >> 31));
}

// BENCH STATE
// A sequenced flit as the transmitter took it, indexed by its count since the session began
struct Record {
  uint64_t id;
  bool empty;
  uint32_t used;
  uint32_t vc[15];
  uint32_t epoch;
  Flit words;
};

// CRC checker verdict carried with the last beat of a flit
enum class Code { kGood, kBad, kPoison, kRepeat, kCut };

struct ChannelBeat {
  uint64_t due;
  Beat words;
  bool last;
  Code code;
  int index;
  bool echo = false;
};

struct Policy {
  int delay = 100;
  double p_bad = 0.0;
  double p_drop = 0.0;
  double p_cut = 0.0;  // flits whose framing is lost at the receiver
  uint64_t cut_from = kNever;  // flits started in [cut_from, cut_to) are lost
  uint64_t cut_to = 0;
  int bad_next = 0;            // the next N flits are corrupted
  std::set<uint64_t> bad_first;  // first transmission of these records is corrupted
  std::function<bool(uint32_t&, uint32_t&)> forge;  // may rewrite ack_seq and nak of good flits
  int echo = 0;             // copies of each good last beat, one per cycle after it
  double echo_nak = 0.0;    // chance that a copy carries a NAK
};

struct Prediction {
  bool valid = false;
  bool accept = false;
  bool far_valid = false;
  bool crc_error = false;
  bool nak = false;
  bool dup = false;
  bool retrain_crc = false;
  uint32_t accept_seq = 0;
  uint32_t accept_epoch = 0;
  Trailer stamp{};
};

struct StampState {
  uint32_t ack;
  bool nak;
};

struct Inputs {
  uint32_t credit_vc, credit_count, rx_ready, rx_map_epoch, marker_req;
  std::array<uint32_t, kVcs> counts;
};

uint32_t count_of(const uint32_t* words, int vc) { return get_bits(words, 12 * vc, 12); }

enum class Kind { Idle, New, Replay, Bad };

struct Side {
  std::unique_ptr<BENCH_MODEL> m;
  const char* name = "";
  int index = 0;

  // Controls set by the tests
  bool tx_enable = true;
  bool link_active = true;
  bool resume = false;
  bool poison = false;
  bool sw_retrain = false;  // CMD.retrain at this end, a pulse
  bool drop_outside = false;  // beats taken with tx_enable low are dropped, as in the distributor
  bool traffic = true;
  double load = 0.9;
  int ready_period = 1;
  double ready_chance = 1.0;
  double seq_empty_rate = 0.0;
  double marker_rate = 0.002;

  // Packer stand-in
  bool offering = false;
  int offer_beat = 0;
  Record offer{};
  uint64_t next_id = 1;

  // Sequenced empty requests
  bool se_req = false;
  uint32_t epoch = 0;

  // Transmit model
  std::vector<Record> recs;
  uint64_t first_tx = 0;
  int64_t last_seq_tx = -1;
  uint64_t oldest = 0;
  std::array<uint64_t, kHistory> oldest_hist{};
  std::array<uint64_t, kHistory> next_hist{};
  Flit tx_flit{};
  int tx_beat = 0;
  bool tx_drop = false;
  uint64_t tx_start = 0;
  bool prev_hold = false;
  bool first_held = false;  // the first beat of this flit waited at the output after start-up
  std::array<uint32_t, kVcs> slot0_expected{};  // counts when beat 0 was loaded
  std::deque<uint64_t> window_due;
  std::deque<std::pair<uint64_t, uint64_t>> new_due;  // cycle of the new-flit pulse, record
  bool lost_expected = false;
  uint32_t lost_count_expected = 0;
  int enable_run = 0;

  // Stamp inputs and history
  Inputs in{};
  std::array<Inputs, kHistory> in_hist{};
  std::array<bool, kHistory> pend_hist{};
  bool credit_change = false;
  double count_rate = 0.1;  // chance per cycle and VC that its freed count moves on

  // Receive model
  uint64_t expected = 0;
  bool episode = false;
  uint32_t fail = 0;
  bool poison_valid = false;  // seq of the last poisoned flit counted
  uint32_t poison_seq = 0;
  std::array<StampState, kHistory> stamp_hist{};
  Flit rx_flit{};
  Prediction pred{};

  // Counters
  uint64_t accepted = 0, naks = 0, crc_errors = 0, dups = 0, replays = 0;
  uint64_t retrain_crc = 0, retrain_replay = 0, out_of_window = 0, lost = 0;
  uint64_t poisoned = 0, poison_pulses = 0, idle_tx = 0, new_tx = 0, replay_tx = 0;
  uint64_t repeats = 0, cuts = 0, repeats_taken = 0;
  uint64_t poison_drops = 0;  // poisoned flits dropped outside ACTIVE and handed back
  uint64_t idle_held = 0;
  uint64_t echoes = 0, late_reads = 0;
  bool far_valid_prev = false;
  bool spaced = true;  // no two far trailers in consecutive cycles since reset
  uint64_t idle_bad = 0, counts_passed = 0, counts_good_idle = 0;
  uint64_t empty_recs = 0, se_requests = 0, se_acks = 0;
  uint64_t recs_total = 0, new_pulses = 0;
  std::vector<uint64_t> replay_cycles;
  std::vector<uint64_t> retrain_replay_cycles;
};

class Bench {
 public:
  uint32_t timeout = 1024;
  uint32_t escalate = 4;
  uint32_t crc_limit = 8;
  bool flush_next = false;

  Bench(VerilatedContext* ctx, uint64_t seed) : ctx_(ctx), rng_(seed) {
    for (int i = 0; i < 2; i++) {
      side_[i].m = std::make_unique<BENCH_MODEL>(ctx, i == 0 ? "a" : "b");
      side_[i].name = i == 0 ? "A" : "B";
      side_[i].index = i;
    }
  }

  Side& side(int i) { return side_[i]; }
  Rng& rng() { return rng_; }
  uint64_t forged() const { return forged_; }
  Policy& policy(int from) { return policy_[from]; }
  uint64_t now() const { return now_; }
  int errors() const { return errors_; }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    errors_++;
    if (errors_ <= 20) {
      va_list args;
      va_start(args, fmt);
      std::printf("ERROR cycle %" PRIu64 ": ", now_);
      std::vprintf(fmt, args);
      std::printf("\n");
      va_end(args);
    }
  }

  void cut(int from, uint64_t start, uint64_t end) {
    policy_[from].cut_from = start;
    policy_[from].cut_to = end;
  }

  void clean_channel() {
    for (auto& p : policy_) {
      p.p_bad = 0;
      p.p_drop = 0;
      p.p_cut = 0;
      p.bad_next = 0;
      p.bad_first.clear();
      p.forge = nullptr;
      if (p.cut_to > now_) p.cut_to = now_;
    }
  }

  void reset() {
    for (auto& s : side_) {
      drive_reset(s);
      s.m->rst_n = 0;
      s.m->clk = 0;
      s.m->eval();
    }
    for (int i = 0; i < 4; i++) {
      for (auto& s : side_) {
        s.m->clk = 1;
        s.m->eval();
      }
      for (auto& s : side_) {
        s.m->clk = 0;
        s.m->eval();
      }
    }
    for (auto& s : side_) {
      s.m->rst_n = 1;
      s.m->eval();
      s.in = Inputs{0, 0, 1, 0, 0, {}};
      for (int v = 0; v < kVcs; v++) s.in.counts[v] = rng_.below(4096);
      s.in_hist.fill(s.in);
      for (auto& h : s.stamp_hist) h = StampState{kSeqMask, false};
    }
  }

  void step(const std::function<void(uint64_t)>& script) {
    if (script) script(now_);
    bool flush = flush_next;
    flush_next = false;

    // A cut loses whole flits. A flit whose first beats have already arrived is delivered whole,
    // as the receive side sees only whole flits between flushes.
    for (int i = 0; i < 2; i++) {
      auto& ch = channel_[i];
      if (flush) {
        ch.clear();
        side_[i].tx_drop = true;
      } else if (now_ == policy_[i].cut_from) {
        size_t tail = 0;
        while (tail < ch.size() && ch[tail].index != 0) tail++;
        if (tail < ch.size()) side_[i].tx_drop = true;
        ch.erase(ch.begin() + long(tail), ch.end());
      }
    }

    for (auto& s : side_) drive(s, flush);
    ctx_->timeInc(1);
    for (auto& s : side_) {
      s.m->clk = 0;
      s.m->eval();
    }
    for (auto& s : side_) observe(s, flush);
    ctx_->timeInc(1);
    for (auto& s : side_) {
      s.m->clk = 1;
      s.m->eval();
    }
    for (auto& s : side_) {
      s.resume = false;
      s.poison = false;
      s.sw_retrain = false;
    }
    if (flush) restart_session();
    now_++;
  }

  bool drained() const {
    for (int i = 0; i < 2; i++) {
      const Side& s = side_[i];
      const Side& far = side_[1 - i];
      if (far.expected != s.recs.size() || !s.m->all_acked || s.offering || s.se_req) return false;
    }
    return true;
  }

  void final_checks() {
    for (int i = 0; i < 2; i++) {
      Side& s = side_[i];
      Side& far = side_[1 - i];
      if (far.expected != s.recs.size()) {
        error("%s took %zu sequenced flits, %s accepted %" PRIu64, s.name, s.recs.size(),
              far.name, far.expected);
      }
      if (!s.m->all_acked) error("%s all_acked low after the drain", s.name);
      if (!s.window_due.empty()) error("%s ack_out_of_window missing", s.name);
      if (s.new_pulses != s.recs_total) {
        error("%s %" PRIu64 " new-flit pulses for %" PRIu64 " sequenced flits taken", s.name,
              s.new_pulses, s.recs_total);
      }
      if (s.poisoned != s.poison_pulses + s.poison_drops) {
        error("%s %" PRIu64 " poison pulses and %" PRIu64 " dropped, %" PRIu64
              " poisoned transmissions", s.name, s.poison_pulses, s.poison_drops, s.poisoned);
      }
    }
  }

  void report() const {
    for (const auto& s : side_) {
      std::printf("%s: took %zu new %" PRIu64 " replayed %" PRIu64 " idle %" PRIu64
                  " empty %" PRIu64 "; accepted %" PRIu64 " crc %" PRIu64 " nak %" PRIu64
                  " dup %" PRIu64 "; replays %" PRIu64 " retrain crc %" PRIu64
                  " replay %" PRIu64 "; out of window %" PRIu64 " lost %" PRIu64
                  " poisoned %" PRIu64 "\n",
                  s.name, s.recs.size(), s.new_tx, s.replay_tx, s.idle_tx, s.empty_recs,
                  s.accepted, s.crc_errors, s.naks, s.dups, s.replays, s.retrain_crc,
                  s.retrain_replay, s.out_of_window, s.lost, s.poisoned);
    }
  }

 private:
  VerilatedContext* ctx_;
  Side side_[2];
  Policy policy_[2];
  std::deque<ChannelBeat> channel_[2];  // index: sending end
  Rng rng_;
  uint64_t now_ = 0;
  int errors_ = 0;
  uint64_t flush_cycle_ = kNever;
  uint64_t forged_ = 0;

  static int slot(uint64_t cycle) { return int(cycle % kHistory); }
  bool settled() const { return flush_cycle_ == kNever || now_ >= flush_cycle_ + 4; }
  bool after_flush(uint64_t cycle) const { return flush_cycle_ == kNever || cycle > flush_cycle_; }

  void drive_reset(Side& s) {
    auto* m = s.m.get();
    m->replay_timeout = 0;
    m->replay_escalate = 0;
    m->crc_fail_retrain = 0;
    m->poison = 0;
    m->poison_retry = 0;
    m->sw_retrain = 0;
    m->tx_enable = 0;
    m->link_active = 0;
    m->flush = 0;
    m->resume = 0;
    m->cfg_epoch = 0;
    m->seq_empty_req = 0;
    m->pk_valid = 0;
    m->pk_last = 0;
    m->pk_used_slots = 0;
    m->pk_slot_vc = 0;
    m->tx_ready = 0;
    m->take_wait = 0;
    m->beat_rows = 1;
    m->credit_vc = 0;
    m->credit_count = 0;
    m->rx_ready = 0;
    m->rx_map_epoch = 0;
    m->marker_req = 0;
    m->rx_valid = 0;
    m->rx_last = 0;
    m->rx_crc_ok = 0;
    m->rx_crc_poison = 0;
    m->rx_crc_repeat = 0;
    m->rx_cut = 0;
    for (int w = 0; w < kBeatWords; w++) {
      m->pk_data[w] = 0;
      m->rx_data[w] = 0;
    }
  }

  void new_offer(Side& s) {
    Record& r = s.offer;
    r.id = s.next_id++;
    r.empty = false;
    r.used = 1 + rng_.below(15);
    for (int k = 0; k < 15; k++) r.vc[k] = k < int(r.used) ? rng_.below(8) : 0;
    for (int w = 0; w < kMessageWords; w++) {
      r.words[w] = w < int(r.used) * 4 ? pattern_word(r.id * 2 + uint64_t(s.index), w) : 0;
    }
    // The packer beat holds garbage where the trailer goes, which the engine must replace.
    for (int w = kMessageWords; w < kFlitWords; w++) r.words[w] = rng_.word();
    s.offering = true;
    s.offer_beat = 0;
  }

  void drive(Side& s, bool flush) {
    auto* m = s.m.get();
    m->replay_timeout = timeout;
    m->replay_escalate = escalate;
    m->crc_fail_retrain = crc_limit;
    m->poison = s.poison;
    if (s.poison) s.poison_pulses++;
    m->sw_retrain = s.sw_retrain;
    m->tx_enable = s.tx_enable;
    m->link_active = s.link_active;
    m->flush = flush;
    m->resume = s.resume;

    // Each sequenced empty request comes with an epoch change.
    if (!s.se_req && s.seq_empty_rate > 0 && rng_.chance(s.seq_empty_rate)) {
      s.se_req = true;
      s.epoch = (s.epoch + 1) & 3u;
      s.se_requests++;
    }
    m->cfg_epoch = s.epoch;
    m->seq_empty_req = s.se_req;

    // Packer stand-in
    if (!s.offering && s.traffic && !flush && rng_.chance(s.load)) new_offer(s);
    m->pk_valid = s.offering;
    if (s.offering) {
      const uint32_t* beat = &s.offer.words[s.offer_beat * kBeatWords];
      for (int w = 0; w < kBeatWords; w++) m->pk_data[w] = beat[w];
      m->pk_last = s.offer_beat == kFlitBeats - 1;
      m->pk_used_slots = s.offer.used;
      uint64_t vc = 0;
      for (int k = 0; k < 15; k++) vc |= uint64_t(s.offer.vc[k]) << (3 * k);
      m->pk_slot_vc = vc;
    } else {
      for (int w = 0; w < kBeatWords; w++) m->pk_data[w] = rng_.word();
      m->pk_last = rng_.below(2);
      m->pk_used_slots = rng_.below(16);
      m->pk_slot_vc = ((uint64_t(rng_.word()) << 32) | rng_.word()) & ((1ull << 45) - 1);
    }

    // Distributor readiness: whole beats at a time, one cycle in ready_period. The lookahead
    // names the next planned ready cycle, and a random refusal only delays the take.
    uint64_t period = uint64_t(s.ready_period);
    uint64_t wait = (uint64_t(s.index) % period + period - now_ % period) % period;
    bool ready = wait == 0;
    if (s.ready_chance < 1.0) ready = ready && rng_.chance(s.ready_chance);
    m->tx_ready = ready;
    m->take_wait = uint32_t(wait);

    // A poisoned flit dropped outside ACTIVE goes back to the engine as a request.
    m->poison_retry = s.drop_outside && !s.tx_enable && !flush && ready && m->tx_valid &&
                      m->tx_last && m->tx_poison;
    m->beat_rows = uint32_t(period);

    // The credit count moves on after each stamp, as the credit unit does.
    if (s.credit_change) {
      s.in.credit_vc = rng_.below(8);
      s.in.credit_count = rng_.below(4096);
      s.credit_change = false;
    }
    if (rng_.chance(0.01)) s.in.rx_ready = rng_.below(2);
    if (rng_.chance(0.005)) s.in.rx_map_epoch = rng_.below(16);
    s.in.marker_req = rng_.chance(s.marker_rate);
    for (int v = 0; v < kVcs; v++) {
      if (rng_.chance(s.count_rate)) s.in.counts[v] = (s.in.counts[v] + 1 + rng_.below(3)) & 4095u;
    }
    m->credit_vc = s.in.credit_vc;
    m->credit_count = s.in.credit_count;
    uint32_t count_words[kCountWords] = {};
    for (int v = 0; v < kVcs; v++) set_bits(count_words, 12 * v, 12, s.in.counts[v]);
    for (int w = 0; w < kCountWords; w++) m->credit_counts[w] = count_words[w];
    m->rx_ready = s.in.rx_ready;
    m->rx_map_epoch = s.in.rx_map_epoch;
    m->marker_req = s.in.marker_req;

    // Channel delivery into this end. The CRC flag is random away from a last beat.
    auto& ch = channel_[1 - s.index];
    m->rx_valid = 0;
    m->rx_last = 0;
    m->rx_crc_ok = rng_.below(2);
    m->rx_crc_poison = rng_.below(2);
    m->rx_crc_repeat = rng_.below(2);
    m->rx_cut = rng_.below(2);
    for (int w = 0; w < kBeatWords; w++) m->rx_data[w] = rng_.word();
    if (!ch.empty() && ch.front().due == now_) {
      const ChannelBeat& b = ch.front();
      m->rx_valid = 1;
      m->rx_last = b.last;
      if (b.last) {
        m->rx_crc_ok = b.code == Code::kGood;
        m->rx_crc_poison = b.code == Code::kPoison;
        m->rx_crc_repeat = b.code == Code::kRepeat;
        m->rx_cut = b.code == Code::kCut;
      }
      for (int w = 0; w < kBeatWords; w++) m->rx_data[w] = b.words[w];
    }
  }

  void restart_session() {
    flush_cycle_ = now_;
    for (auto& s : side_) {
      s.recs.clear();
      s.first_tx = 0;
      s.last_seq_tx = -1;
      s.oldest = 0;
      s.tx_beat = 0;
      s.tx_drop = false;
      s.offering = false;
      s.expected = 0;
      s.episode = false;
      s.fail = 0;
      s.poison_valid = false;
      s.window_due.clear();
      s.new_due.clear();
      s.stamp_hist[slot(now_)] = StampState{kSeqMask, false};
      // A flush drops a pending marker request and a pending poison.
      s.pend_hist[slot(now_)] = false;
      s.in_hist[slot(now_)].marker_req = 0;
      s.poison_pulses = s.poisoned - s.poison_drops;
    }
  }

  // The record a seq names among the last 1,024
  bool record_of(const Side& s, uint32_t seq, uint64_t& n) const {
    if (s.recs.empty()) return false;
    uint64_t last = s.recs.size() - 1;
    uint64_t back = (last - seq) & kSeqMask;
    if (back > last) return false;
    n = last - back;
    return true;
  }

  // Trailer burst: the flit carries an ACK lagging by p.echo and its copies catch up one a
  // cycle. A real receiver spaces trailers by a flit, but the transmitter must take any timing.
  void echo_trailer(Side& s, const Policy& p, std::deque<ChannelBeat>& ch) {
    int base = kBeatWords * 32 - 128;
    ChannelBeat& flit = ch.back();
    uint32_t ack = get_bits(flit.words.data(), base + 59, 10);
    uint32_t lagged = (ack - uint32_t(p.echo)) & kSeqMask;
    set_bits(flit.words.data(), base + 59, 10, lagged);
    ChannelBeat copy = flit;
    copy.echo = true;
    for (int n = 1; n <= p.echo; n++) {
      copy.due = flit.due + uint64_t(n);
      set_bits(copy.words.data(), base + 59, 10, (lagged + uint32_t(n)) & kSeqMask);
      if (rng_.chance(p.echo_nak)) set_bits(copy.words.data(), base + 69, 1, 1);
      ch.push_back(copy);
      s.echoes++;
    }
  }

  void check_message(const Side& s, const Flit& flit, const Record& r, const char* where) {
    for (int w = 0; w < kMessageWords; w++) {
      if (flit[w] != r.words[w]) {
        error("%s %s: flit %" PRIu64 " word %d is %08x, expected %08x", s.name, where, r.id, w,
              flit[w], r.words[w]);
        return;
      }
    }
    Trailer t = flit_trailer(flit);
    bool vc_ok = true;
    for (int k = 0; k < 15; k++) vc_ok = vc_ok && t.vc[k] == r.vc[k];
    if (t.used != r.used || !vc_ok || t.seq_empty != uint32_t(r.empty) || t.cfg_epoch != r.epoch) {
      error("%s %s: fixed trailer fields differ (used %u/%u empty %u/%d epoch %u/%u)", s.name,
            where, t.used, r.used, t.seq_empty, int(r.empty), t.cfg_epoch, r.epoch);
    }
  }

  // A whole flit has left the transmitter.
  Kind check_tx_flit(Side& s, bool poisoned, uint64_t& n) {
    Trailer t = flit_trailer(s.tx_flit);
    if (t.reserved != 0 || t.crc != 0) error("%s reserved or CRC field not zero", s.name);
    if (!t.sequenced()) {
      s.idle_tx++;
      for (int v = 0; v < kVcs; v++) {
        uint32_t count = count_of(s.tx_flit.data(), v);
        if (count != s.slot0_expected[v]) {
          error("%s idle flit count of VC %d is %u, the input was %u when beat 0 was loaded",
                s.name, v, count, s.slot0_expected[v]);
          break;
        }
      }
      for (int w = kCountWords; w < kMessageWords; w++) {
        if (s.tx_flit[w] != 0) {
          error("%s idle flit word %d not zero", s.name, w);
          break;
        }
      }
      bool vc_zero = true;
      for (int k = 0; k < 15; k++) vc_zero = vc_zero && t.vc[k] == 0;
      if (t.seq != 0 || !vc_zero) error("%s idle flit with a seq or slot VCs", s.name);
      if (poisoned) error("%s poison on an idle flit", s.name);
      return Kind::Idle;
    }

    if (!record_of(s, t.seq, n)) {
      error("%s sent seq %u with no record", s.name, t.seq);
      return Kind::Bad;
    }
    check_message(s, s.tx_flit, s.recs[n], "transmit");
    if (poisoned) s.poisoned++;
    Kind kind = Kind::Bad;
    if (n == s.first_tx) {
      // New flits wait until a replay has reached the newest entry or everything is acked.
      if (s.last_seq_tx != int64_t(n) - 1 && s.oldest < n) {
        error("%s new flit %" PRIu64 " after %" PRId64 " with %" PRIu64 " the oldest", s.name, n,
              s.last_seq_tx, s.oldest);
      }
      s.first_tx++;
      s.new_tx++;
      kind = Kind::New;
    } else if (n < s.first_tx) {
      s.replay_tx++;
      // The entry may be freed while its replay starts, but not long before.
      if (s.tx_start >= kReplayLag && after_flush(s.tx_start - kReplayLag)) {
        uint64_t oldest = s.oldest_hist[slot(s.tx_start - kReplayLag)];
        if (n + 1 < oldest) {
          error("%s replayed %" PRIu64 ", freed long before (oldest %" PRIu64 ")", s.name, n,
                oldest);
        }
      }
      kind = Kind::Replay;
    } else {
      error("%s first transmission of %" PRIu64 " before %" PRIu64, s.name, n, s.first_tx);
    }
    s.last_seq_tx = int64_t(n);
    return kind;
  }

  bool decide_bad(Side& s, bool poisoned, Kind kind, uint64_t n) {
    Policy& p = policy_[s.index];
    bool bad = poisoned;
    if (p.bad_next > 0) {
      p.bad_next--;
      bad = true;
    }
    if (p.p_bad > 0 && rng_.chance(p.p_bad)) bad = true;
    if (kind == Kind::New && p.bad_first.erase(n) > 0) bad = true;
    return bad;
  }

  void observe(Side& s, bool flush) {
    auto* m = s.m.get();
    Side& far = side_[1 - s.index];
    Policy& p = policy_[s.index];

    // NEW-FLIT PULSE
    // A sequenced flit taken in one cycle has its first beat at the output in the next.
    bool new_expected = !s.new_due.empty() && s.new_due.front().first == now_;
    if (bool(m->tx_new_valid) != new_expected) {
      error("%s tx_new_valid %d, model %d", s.name, int(m->tx_new_valid), int(new_expected));
    }
    if (new_expected) {
      uint64_t n = s.new_due.front().second;
      s.new_due.pop_front();
      if (m->tx_new_valid) {
        s.new_pulses++;
        if (m->tx_new_seq != (n & kSeqMask) || m->tx_new_epoch != s.recs[n].epoch) {
          error("%s new flit seq %u epoch %u, model %u %u", s.name, uint32_t(m->tx_new_seq),
                uint32_t(m->tx_new_epoch), uint32_t(n & kSeqMask), s.recs[n].epoch);
        }
      }
    }

    // PACKER AND EMPTY-FLIT HANDSHAKES
    bool pk_start = false;
    if (m->pk_valid && m->pk_ready) {
      if (flush) error("%s pk_ready during flush", s.name);
      if (s.offer_beat == 0) {
        pk_start = true;
        Record r = s.offer;
        r.epoch = s.epoch;
        s.recs.push_back(r);
        s.recs_total++;
        s.new_due.emplace_back(now_ + 1, s.recs.size() - 1);
      }
      s.offer_beat++;
      if (s.offer_beat == kFlitBeats) s.offering = false;
    }
    if (m->seq_empty_ack) {
      s.se_acks++;
      if (!s.se_req) error("%s seq_empty_ack without a request", s.name);
      if (!pk_start) {
        Record r{};
        r.empty = true;
        r.epoch = s.epoch;
        s.recs.push_back(r);
        s.empty_recs++;
        s.recs_total++;
        s.new_due.emplace_back(now_ + 1, s.recs.size() - 1);
      }
      s.se_req = false;
    } else if (pk_start && s.se_req) {
      error("%s payload flit started without acknowledging the empty-flit request", s.name);
    }

    // STAMPS
    // A last beat shown for the first time was loaded, and stamped, in the cycle before.
    bool fresh_last = m->tx_valid && !s.prev_hold && m->tx_last;
    if (bool(m->credit_stamped) != fresh_last) {
      error("%s credit_stamped %d, fresh last beat %d", s.name, int(m->credit_stamped),
            int(fresh_last));
    }
    uint64_t load = now_ - 1;
    bool expect_marker = s.pend_hist[slot(load)] || s.in_hist[slot(load)].marker_req;
    if (fresh_last) {
      Beat beat;
      for (int w = 0; w < kBeatWords; w++) beat[w] = m->tx_data[w];
      Trailer t = decode_trailer(beat.data(), kBeatWords * 32 - 128);
      const Inputs& in = s.in_hist[slot(load)];
      const StampState& st = s.stamp_hist[slot(now_ - 2)];
      if (t.ack != st.ack || t.nak != uint32_t(st.nak)) {
        error("%s stamped ack %u nak %u, its receiver had %u %d", s.name, t.ack, t.nak, st.ack,
              int(st.nak));
      }
      if (t.credit_vc != in.credit_vc || t.credit_count != in.credit_count ||
          t.rx_ready != in.rx_ready || t.rx_map_epoch != in.rx_map_epoch) {
        error("%s stamped credit or status fields differ from the inputs", s.name);
      }
      if (t.marker_req != uint32_t(expect_marker)) {
        error("%s stamped marker_req %u, expected %d", s.name, t.marker_req, int(expect_marker));
      }
      s.credit_change = true;
    }
    s.pend_hist[slot(now_)] = expect_marker && !fresh_last;
    if (m->tx_valid && !s.prev_hold && s.tx_beat == 0) {
      s.slot0_expected = s.in_hist[slot(load)].counts;
    }
    s.in_hist[slot(now_)] = s.in;

    // TRANSMIT HANDSHAKE
    if (m->tx_valid && m->tx_poison && !m->tx_last) error("%s tx_poison on a middle beat", s.name);
    if (m->tx_valid && m->tx_repeat && !m->tx_last) error("%s tx_repeat on a middle beat", s.name);
    if (m->tx_valid && m->tx_repeat && m->tx_poison) error("%s tx_repeat with tx_poison", s.name);
    if (m->tx_valid && m->tx_ready && !flush) {
      if (s.tx_beat == 0) {
        s.tx_drop = (now_ >= p.cut_from && now_ < p.cut_to) || rng_.chance(p.p_drop);
        s.tx_start = now_;
        s.first_held = s.prev_hold && s.enable_run > 8;
      }
      if (bool(m->tx_last) != (s.tx_beat == kFlitBeats - 1)) {
        error("%s tx_last on beat %d", s.name, s.tx_beat);
      }
      ChannelBeat cb;
      cb.due = now_ + uint64_t(p.delay);
      for (int w = 0; w < kBeatWords; w++) {
        cb.words[w] = m->tx_data[w];
        s.tx_flit[s.tx_beat * kBeatWords + w] = m->tx_data[w];
      }
      cb.last = m->tx_last;
      cb.code = Code::kGood;
      cb.index = s.tx_beat;
      if (m->tx_last) {
        bool poisoned = m->tx_poison;
        uint64_t n = 0;
        Kind kind = check_tx_flit(s, poisoned, n);
        if (kind == Kind::Idle && s.first_held) s.idle_held++;
        if (m->tx_repeat) {
          s.repeats++;
          if (kind != Kind::Replay) error("%s repeat on a flit that is not replayed", s.name);
        }
        bool hit = decide_bad(s, false, kind, n);
        // The receiver sees a flit cut at the drop as a cut flit.
        bool dropped = s.drop_outside && !s.tx_enable;
        if (dropped && poisoned) s.poison_drops++;
        bool cut = dropped || rng_.chance(p.p_cut);
        bool bad = hit || cut || poisoned;
        if (kind == Kind::Idle && bad) s.idle_bad++;
        cb.code = cut ? Code::kCut : hit ? Code::kBad : poisoned ? Code::kPoison
                  : m->tx_repeat ? Code::kRepeat : Code::kGood;
        if (cut) s.cuts++;
        // A bad or cut flit also carries a garbled trailer, which the receiver must not use.
        if (hit || cut) {
          for (int w = kBeatWords - 4; w < kBeatWords; w++) cb.words[w] ^= rng_.word() | 1u;
        } else if (p.forge) {
          int base = kBeatWords * 32 - 128;
          uint32_t ack = get_bits(cb.words.data(), base + 59, 10);
          uint32_t nak = get_bits(cb.words.data(), base + 69, 1);
          if (p.forge(ack, nak)) {
            set_bits(cb.words.data(), base + 59, 10, ack);
            set_bits(cb.words.data(), base + 69, 1, nak);
            forged_++;
          }
        }
      }
      if (!s.tx_drop) {
        auto& ch = channel_[s.index];
        while (!ch.empty() && ch.back().echo && ch.back().due >= cb.due) ch.pop_back();
        ch.push_back(cb);
        if (cb.last && cb.code == Code::kGood && p.echo > 0 && flit_trailer(s.tx_flit).sequenced()) {
          echo_trailer(s, p, ch);
        }
      }
      s.tx_beat = (s.tx_beat + 1) % kFlitBeats;
    }
    s.prev_hold = m->tx_valid && !m->tx_ready && !flush;

    // VERDICT OF THE FLIT THAT ENDED LAST CYCLE
    Prediction& pr = s.pred;
    if (bool(m->rx_flit_done) != pr.valid || bool(m->rx_accept) != pr.accept ||
        bool(m->far_valid) != pr.far_valid || bool(m->crc_error) != pr.crc_error ||
        bool(m->nak_sent) != pr.nak || bool(m->duplicate) != pr.dup) {
      error("%s verdict done %d accept %d far %d crc %d nak %d dup %d, model %d %d %d %d %d %d",
            s.name, int(m->rx_flit_done), int(m->rx_accept), int(m->far_valid),
            int(m->crc_error), int(m->nak_sent), int(m->duplicate), int(pr.valid),
            int(pr.accept), int(pr.far_valid), int(pr.crc_error), int(pr.nak), int(pr.dup));
    }
    bool counts_due = pr.far_valid && !pr.stamp.sequenced();
    if (bool(m->far_counts_valid) != counts_due) {
      error("%s far_counts_valid %d, model %d", s.name, int(m->far_counts_valid), int(counts_due));
    }
    if (counts_due && m->far_counts_valid) {
      s.counts_passed++;
      for (int v = 0; v < kVcs; v++) {
        uint32_t got = get_bits(&m->far_counts[0], 12 * v, 12);
        uint32_t sent = count_of(s.rx_flit.data(), v);
        if (got != sent) {
          error("%s far count of VC %d is %u, the idle flit carried %u", s.name, v, got, sent);
          break;
        }
      }
    }
    if (pr.accept && m->rx_accept &&
        (m->rx_accept_seq != pr.accept_seq || m->rx_accept_epoch != pr.accept_epoch)) {
      error("%s accepted seq %u epoch %u, model %u %u", s.name, uint32_t(m->rx_accept_seq),
            uint32_t(m->rx_accept_epoch), pr.accept_seq, pr.accept_epoch);
    }
    if (pr.far_valid && m->far_valid) {
      const Trailer& t = pr.stamp;
      if (m->far_ack_seq != t.ack || m->far_nak != t.nak || m->far_credit_vc != t.credit_vc ||
          m->far_credit_count != t.credit_count || m->far_rx_ready != t.rx_ready ||
          m->far_rx_map_epoch != t.rx_map_epoch || m->far_marker_req != t.marker_req ||
          m->far_cfg_epoch != t.cfg_epoch || m->far_seq_empty != t.seq_empty) {
        error("%s far stamp differs from the received trailer", s.name);
      }
    }
    bool crc_retrain = m->retrain_req && m->retrain_cause == kCauseCrc;
    bool replay_retrain = m->retrain_req && m->retrain_cause == kCauseReplay;
    if (m->retrain_req && !crc_retrain && !replay_retrain) {
      error("%s retrain cause %u", s.name, uint32_t(m->retrain_cause));
    }
    if (crc_retrain != pr.retrain_crc) {
      error("%s CRC retrain %d, model %d", s.name, int(crc_retrain), int(pr.retrain_crc));
    }
    s.accepted += m->rx_accept;
    s.naks += m->nak_sent;
    s.crc_errors += m->crc_error;
    s.dups += m->duplicate;
    s.late_reads += m->late_read;
    if (m->late_read && s.spaced) error("%s planned read late with trailers a flit apart", s.name);
    s.spaced = s.spaced && !(m->far_valid && s.far_valid_prev);
    s.far_valid_prev = m->far_valid;
    s.retrain_crc += crc_retrain;
    if (replay_retrain) {
      s.retrain_replay++;
      s.retrain_replay_cycles.push_back(now_);
    }
    if (m->replay_started) {
      s.replays++;
      s.replay_cycles.push_back(now_);
    }
    pr = Prediction{};

    // RECEIVE MODEL
    StampState state = s.stamp_hist[slot(now_ - 1)];
    auto& ch = channel_[1 - s.index];
    if (m->rx_valid && !ch.empty() && ch.front().due == now_) {
      int base = ch.front().index * kBeatWords;
      ch.pop_front();
      for (int w = 0; w < kBeatWords; w++) s.rx_flit[base + w] = m->rx_data[w];
      if (m->rx_last && !flush) {
        pr.valid = true;
        Code code = m->rx_cut ? Code::kCut : m->rx_crc_ok ? Code::kGood : m->rx_crc_poison ? Code::kPoison
                    : m->rx_crc_repeat ? Code::kRepeat : Code::kBad;
        bool readable = code == Code::kGood || code == Code::kPoison || code == Code::kRepeat;
        Trailer seen = flit_trailer(s.rx_flit);
        uint32_t seen_distance = (seen.seq - uint32_t(s.expected)) & kSeqMask;
        bool seen_behind = seen.sequenced() && seen_distance >= 512;
        bool good = code == Code::kGood ||
                    (code == Code::kRepeat && seen.sequenced() &&
                     ((s.poison_valid && seen.seq == s.poison_seq) || seen_behind));
        if (code == Code::kRepeat && good) s.repeats_taken++;
        if (readable && !good && seen.sequenced() && !seen_behind) {
          s.poison_valid = true;
          s.poison_seq = seen.seq;
        }
        if (code == Code::kCut) {
          // dropped unchecked, nothing counted
        } else if (!good) {
          pr.crc_error = true;
          if (s.fail + 1 >= crc_limit) {
            pr.retrain_crc = true;
            s.fail = 0;
          } else {
            s.fail++;
          }
          if (!s.episode) {
            s.episode = true;
            pr.nak = true;
          }
        } else {
          s.fail = 0;
          pr.far_valid = true;
          Trailer t = flit_trailer(s.rx_flit);
          pr.stamp = t;
          if (!t.sequenced()) s.counts_good_idle++;
          if (t.sequenced()) {
            uint32_t distance = (t.seq - uint32_t(s.expected)) & kSeqMask;
            if (distance == 0) {
              pr.accept = true;
              pr.accept_seq = uint32_t(s.expected & kSeqMask);
              if (s.poison_valid && s.poison_seq == pr.accept_seq) s.poison_valid = false;
              if (s.expected < far.recs.size()) {
                pr.accept_epoch = far.recs[s.expected].epoch;
                check_message(s, s.rx_flit, far.recs[s.expected], "accept");
              } else {
                error("%s accepted flit %" PRIu64 " that %s never took", s.name, s.expected,
                      far.name);
              }
              s.expected++;
              s.episode = false;
            } else if (distance < 512) {
              if (!s.episode) {
                s.episode = true;
                pr.nak = true;
              }
            } else {
              pr.dup = true;
            }
          }
        }
        state = StampState{uint32_t((s.expected - 1) & kSeqMask), s.episode};
      }
    }
    s.stamp_hist[slot(now_)] = state;

    // FAR ACK MODEL
    if (m->far_valid && !flush) {
      uint32_t ack = m->far_ack_seq;
      uint64_t unacked = s.recs.size() - s.oldest;
      uint64_t freed = (uint64_t(ack) + 1 - s.oldest) & kSeqMask;
      if (freed <= unacked) {
        s.oldest += freed;
      } else {
        s.window_due.push_back(now_ + 2);
      }
    }
    if (m->ack_out_of_window) {
      s.out_of_window++;
      if (s.window_due.empty() || s.window_due.front() != now_) {
        error("%s unexpected ack_out_of_window", s.name);
      } else {
        s.window_due.pop_front();
      }
    }
    if (!s.window_due.empty() && s.window_due.front() < now_) {
      error("%s missed ack_out_of_window", s.name);
      s.window_due.pop_front();
    }

    // WINDOW POINTERS
    // The engine frees two cycles after far_valid, and counts a flit one cycle after it starts.
    if (settled() && now_ >= 2) {
      uint32_t model_oldest = uint32_t(s.oldest_hist[slot(now_ - 2)]) & kSeqMask;
      uint32_t model_next = uint32_t(s.next_hist[slot(now_ - 1)]) & kSeqMask;
      uint32_t model_unacked = (model_next - model_oldest) & kSeqMask;
      if (m->tx_oldest_seq != model_oldest) {
        error("%s oldest unacknowledged %u, model %u", s.name, uint32_t(m->tx_oldest_seq),
              model_oldest);
      }
      if (m->tx_unacked != model_unacked) {
        error("%s unacknowledged count %u, model %u", s.name, uint32_t(m->tx_unacked),
              model_unacked);
      }
      uint32_t behind_far = (uint32_t(far.expected) - m->tx_oldest_seq) & kSeqMask;
      if (behind_far > kWindow) {
        error("%s freed past the far receiver (oldest %u, far expected %" PRIu64 ")", s.name,
              uint32_t(m->tx_oldest_seq), far.expected);
      }
    }
    if (s.recs.size() - s.oldest > kWindow) error("%s more than 128 unacknowledged", s.name);
    s.oldest_hist[slot(now_)] = s.oldest;
    s.next_hist[slot(now_)] = s.recs.size();

    // FLUSH
    if (m->lost_flits) {
      s.lost++;
      if (now_ != flush_cycle_ + 1 || !s.lost_expected) error("%s unexpected lost_flits", s.name);
      if (m->lost_count != s.lost_count_expected) {
        error("%s lost_count %u, model %u", s.name, uint32_t(m->lost_count),
              s.lost_count_expected);
      }
    } else if (now_ == flush_cycle_ + 1 && s.lost_expected) {
      error("%s lost_flits missing", s.name);
    }
    if (flush) {
      s.lost_expected = s.next_hist[slot(now_ - 1)] != s.oldest_hist[slot(now_ - 2)];
      s.lost_count_expected =
          uint32_t(s.next_hist[slot(now_ - 1)] - s.oldest_hist[slot(now_ - 2)]);
    }

    // CONTINUOUS BEATS
    s.enable_run = (s.tx_enable && !flush) ? s.enable_run + 1 : 0;
    if (s.enable_run > 4 && m->tx_ready && !m->tx_valid) {
      error("%s no beat for a ready distributor while enabled", s.name);
    }
  }
};

// TESTS
struct Test {
  const char* name;
  uint64_t cycles;
  std::function<void(Bench&)> setup;
  std::function<void(Bench&, uint64_t)> script;
  std::function<void(Bench&)> check;
};

void expect(Bench& b, bool condition, const char* what) {
  if (!condition) b.error("check failed: %s", what);
}

uint64_t count_between(const std::vector<uint64_t>& cycles, uint64_t from, uint64_t to) {
  uint64_t n = 0;
  for (uint64_t c : cycles) n += c >= from && c < to;
  return n;
}

uint64_t first_after(const std::vector<uint64_t>& cycles, uint64_t from) {
  for (uint64_t c : cycles) {
    if (c >= from) return c;
  }
  return kNever;
}

std::vector<Test> make_tests() {
  std::vector<Test> tests;

  // Clean channel, traffic both ways past several seq wraps, sequenced empty flits
  tests.push_back({"basic", 6000 * kScale,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) b.side(i).seq_empty_rate = 0.002;
                   },
                   nullptr,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) {
                       Side& s = b.side(i);
                       expect(b, s.naks == 0 && s.crc_errors == 0 && s.replays == 0,
                              "no error events on a clean channel");
                       expect(b, s.se_requests > 0 && s.se_acks == s.se_requests,
                              "every empty-flit request acknowledged");
                       expect(b, s.new_tx > 2100, "traffic ran past two seq wraps");
                       expect(b, s.out_of_window == 0, "no ACK out of window");
                     }
                   }});

  // Quiet link: idle flits carry the ACKs, empty flits carry epoch switches
  tests.push_back({"quiet", 8000 * kScale,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) {
                       b.side(i).load = 0.01;
                       b.side(i).seq_empty_rate = 0.01;
                     }
                   },
                   nullptr,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) {
                       Side& s = b.side(i);
                       expect(b, s.empty_recs > 20, "sequenced empty flits sent");
                       expect(b, s.se_acks == s.se_requests,
                              "every empty-flit request acknowledged");
                       expect(b, s.idle_tx > s.new_tx, "idle flits between payload flits");
                       expect(b, s.replays == 0 && s.naks == 0, "no replay on a clean channel");
                     }
                   }});

  // A slow distributor: an idle flit starts just in time for its boundary, never early enough
  // to wait at the output, so a payload flit offered meanwhile takes that boundary.
  tests.push_back({"idle_timing", 8000 * kScale,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) {
                       b.side(i).load = 0.02;
                       b.side(i).ready_period = 2 + 2 * i;
                     }
                   },
                   nullptr,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) {
                       Side& s = b.side(i);
                       expect(b, s.idle_tx > 500 && s.new_tx > 20, "idle and payload flits sent");
                       expect(b, s.idle_held == 0, "no idle flit waited at the output");
                     }
                   }});

  // Idle flits carry the freed counts in slot 0, and only CRC-good ones hand them on
  tests.push_back({"idle_counts", 8000 * kScale,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) {
                       b.policy(i).p_bad = 0.05;
                       b.side(i).load = 0.05;
                       b.side(i).count_rate = 0.3;
                       b.side(i).ready_period = 1 + 3 * i;
                     }
                   },
                   nullptr,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) {
                       Side& s = b.side(i);
                       Side& far = b.side(1 - i);
                       expect(b, far.idle_tx > 200 && far.idle_bad > 5,
                              "good and corrupted idle flits sent");
                       // A verdict predicted in the last cycle is never compared
                       uint64_t pending = s.pred.far_valid && !s.pred.stamp.sequenced();
                       std::printf("%s: counts handed on %" PRIu64 ", good idle flits %" PRIu64
                                   ", %" PRIu64 " still to come\n",
                                   s.name, s.counts_passed, s.counts_good_idle, pending);
                       expect(b, s.counts_passed + pending == s.counts_good_idle && s.counts_passed > 200,
                              "counts handed on once per CRC-good idle flit");
                     }
                   }});

  // Random CRC errors and lost flits both ways, with poison and resumes
  auto random_errors = [](int period, double chance) {
    return [period, chance](Bench& b) {
      for (int i = 0; i < 2; i++) {
        b.policy(i).p_bad = 0.02;
        b.policy(i).p_drop = 0.005;
        b.side(i).seq_empty_rate = 0.001;
        b.side(i).ready_period = period;
        b.side(i).ready_chance = chance;
      }
    };
  };
  auto random_script = [](Bench& b, uint64_t now) {
    // No poison in the drain, where no new flit may follow to carry it. A request waits for a
    // new flit, which a long replay can hold back for more than 1,300 cycles at 8 lanes, so none
    // is sent while one is held, because it would merge with it.
    Side& a = b.side(0);
    bool held = a.poison_pulses + a.poison_drops > a.poisoned;
    if (now % 1500 == 700 && a.traffic && !held) a.poison = true;
    if (now % 5000 == 4000) {
      b.side(0).resume = true;
      b.side(1).resume = true;
    }
  };
  auto random_check = [](Bench& b) {
    for (int i = 0; i < 2; i++) {
      Side& s = b.side(i);
      expect(b, s.crc_errors > 0 && s.naks > 0 && s.replays > 0 && s.dups > 0,
             "errors, NAKs, replays and duplicates seen");
    }
  };
  tests.push_back({"random_errors", 20000 * kScale, random_errors(1, 1.0), random_script,
                   random_check});
  tests.push_back({"random_slow", 40000 * kScale, random_errors(4, 0.9), random_script,
                   random_check});

  // Random errors with flits cut short at the receiver, which count nothing
  tests.push_back({"random_cut", 20000 * kScale,
                   [random_errors](Bench& b) {
                     random_errors(1, 1.0)(b);
                     for (int i = 0; i < 2; i++) b.policy(i).p_cut = 0.01;
                   },
                   random_script,
                   [random_check](Bench& b) {
                     random_check(b);
                     for (int i = 0; i < 2; i++) expect(b, b.side(i).cuts > 0, "cut flits sent");
                   }});

  // Random delays, rates, readiness, retrains of one or both directions, poison and a flush
  tests.push_back({"random_mix", 60000 * kScale,
                   [](Bench& b) {
                     Rng& r = b.rng();
                     for (int i = 0; i < 2; i++) {
                       b.policy(i).delay = 1 + int(r.below(100));
                       b.policy(i).p_bad = 0.03 * double(r.below(100)) / 100.0;
                       b.policy(i).p_drop = 0.01 * double(r.below(100)) / 100.0;
                       b.side(i).load = 0.05 + 0.95 * double(r.below(100)) / 100.0;
                       b.side(i).ready_period = int(1u << r.below(3));
                       b.side(i).ready_chance = r.below(2) ? 1.0 : 0.8;
                       b.side(i).seq_empty_rate = 0.001 + 0.004 * double(r.below(100)) / 100.0;
                     }
                     std::printf("delays %d %d, errors %.3f %.3f, loads %.2f %.2f, "
                                 "ready 1/%d 1/%d\n",
                                 b.policy(0).delay, b.policy(1).delay, b.policy(0).p_bad,
                                 b.policy(1).p_bad, b.side(0).load, b.side(1).load,
                                 b.side(0).ready_period, b.side(1).ready_period);
                   },
                   [](Bench& b, uint64_t now) {
                     static uint64_t next_event = 3000, retrain_end = kNever;
                     static bool flushed = false;
                     static int directions = 0;
                     if (!b.side(0).traffic) return;
                     Rng& r = b.rng();
                     if (now == retrain_end) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = true;
                         if (directions & (1 << i)) {
                           b.side(i).tx_enable = true;
                           b.side(i).resume = true;
                         }
                       }
                       retrain_end = kNever;
                     }
                     if (now != next_event) return;
                     next_event = now + 2000 + r.below(4000);
                     uint32_t pick = r.below(10);
                     if (pick < 4 && retrain_end == kNever) {
                       // Retrain of one or both directions: the lanes lose everything in flight.
                       directions = 1 + int(r.below(3));
                       uint64_t length = 200 + r.below(600);
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = false;
                         if (directions & (1 << i)) {
                           b.side(i).tx_enable = false;
                           b.cut(i, now, now + length);
                         }
                       }
                       retrain_end = now + length;
                     } else if (pick < 8) {
                       b.side(r.below(2)).poison = true;
                     } else if (!flushed && retrain_end == kNever) {
                       b.flush_next = true;
                       flushed = true;
                     }
                   },
                   nullptr});

  // Far trailers in bursts of consecutive cycles, some with a NAK, while A replays at full rate
  tests.push_back({"late_read", 20000 * kScale,
                   [](Bench& b) {
                     b.policy(0).p_bad = 0.02;
                     b.policy(1).echo = 3;
                     b.policy(1).echo_nak = 0.2;
                     b.side(1).ready_period = 4;
                   },
                   [](Bench& b, uint64_t now) {
                     // A resume replays from an oldest entry that the bursts keep moving
                     if (b.side(0).traffic && b.rng().below(40) == 0) b.side(0).resume = true;
                   },
                   [](Bench& b) {
                     Side& a = b.side(0);
                     std::printf("A: %" PRIu64 " trailer copies, %" PRIu64 " late reads, %" PRIu64
                                 " replays\n", b.side(1).echoes, a.late_reads, a.replays);
                     expect(b, b.side(1).echoes > 1000 && a.replays > 20, "trailer bursts and replays");
                   }});

  // NAKs at the seq wrap
  tests.push_back({"nak_wrap", 6000 * kScale,
                   [](Bench& b) {
                     b.policy(0).bad_first = {1023, 1024, 1800, 2048};
                     b.policy(1).bad_first = {1023, 2048};
                   },
                   nullptr,
                   [](Bench& b) {
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     expect(b, b.policy(0).bad_first.empty() && b.policy(1).bad_first.empty(),
                            "every chosen flit was corrupted");
                     // 1023 and 1024 fail in one episode, so B sends three NAKs for four errors.
                     expect(b, far.crc_errors == 4 && far.naks == 3, "one NAK per episode at B");
                     expect(b, a.crc_errors == 2 && a.naks == 2, "one NAK per episode at A");
                     expect(b, a.replays == 3 && far.replays == 2, "one replay per NAK");
                     expect(b, far.dups == 0 && a.dups == 0, "no duplicates");
                   }});

  // Lost NAKs and lost ACKs, recovered by the replay timer
  tests.push_back({"timer", 9000,
                   nullptr,
                   [](Bench& b, uint64_t now) {
                     if (now == 2000) {
                       b.policy(0).bad_next = 1;
                       b.cut(1, 2000, 3500);
                     }
                     if (now == 6000) b.cut(1, 6000, 7500);
                   },
                   [](Bench& b) {
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     expect(b, far.crc_errors == 1 && far.naks == 1, "one NAK for one error");
                     expect(b, count_between(a.replay_cycles, 2000, 3500) >= 1,
                            "timer replay while the NAK was lost");
                     uint64_t expiry = first_after(a.replay_cycles, 6000);
                     expect(b, expiry >= 6000 + b.timeout - 20 && expiry <= 6000 + b.timeout + 10,
                            "timer expiry one timeout after the last ACK");
                     expect(b, far.dups > 0, "replayed duplicates dropped silently");
                   }});

  // 128 unacknowledged flits stop new flits while idle flits go on
  tests.push_back({"window", 7000 * kScale,
                   [](Bench& b) {
                     b.timeout = 65535;
                     b.side(0).load = 1.0;
                   },
                   [](Bench& b, uint64_t now) {
                     Side& a = b.side(0);
                     static uint64_t idle_before;
                     uint64_t stall = 1000 * kScale;
                     uint64_t stall_end = 5000 * kScale;
                     if (now == stall) {
                       b.side(1).tx_enable = false;
                     }
                     if (now == stall + 2000 * kScale) idle_before = a.idle_tx;
                     if (now == stall_end - 10) {
                       expect(b, a.recs.size() - a.oldest == kWindow, "window full at 128");
                       expect(b, a.m->tx_unacked == kWindow, "engine window full at 128");
                       expect(b, !a.m->pk_ready, "no new flit while full");
                       expect(b, a.idle_tx > idle_before + 100, "idle flits while full");
                     }
                     if (now == stall_end) b.side(1).tx_enable = true;
                   },
                   [](Bench& b) {
                     expect(b, b.side(0).replays == 0, "no replay without a timeout");
                   }});

  // ACKs and NAKs just outside the window are ignored and counted
  tests.push_back({"ack_window", 8000 * kScale,
                   [](Bench& b) { b.timeout = 65535; },
                   [](Bench& b, uint64_t now) {
                     Side& a = b.side(0);
                     uint64_t start = 3000 * kScale;
                     static uint64_t oldest, next;
                     if (now == start) {
                       a.traffic = false;
                       b.cut(0, start, start + 3000 * kScale);
                     }
                     if (now == start + 600) {
                       oldest = a.oldest;
                       next = a.recs.size();
                       expect(b, next - oldest > 5, "unacknowledged flits held by the cut");
                       // Rotate through oldest-2, newest+1 and a far value, with and without NAK.
                       uint32_t oldest_seq = uint32_t(oldest);
                       uint32_t next_seq = uint32_t(next);
                       b.policy(1).forge = [oldest_seq, next_seq](uint32_t& ack, uint32_t& nak) {
                         static int turn;
                         const uint32_t values[3] = {oldest_seq - 2, next_seq, oldest_seq + 600};
                         ack = values[turn % 3] & kSeqMask;
                         nak = (turn / 3) & 1u;
                         turn++;
                         return true;
                       };
                     }
                     if (now == start + 1500 * kScale) b.policy(1).forge = nullptr;
                     if (now == start + 1500 * kScale + 400) {
                       expect(b, a.oldest == oldest && a.recs.size() == next,
                              "window unchanged by forged ACKs");
                       expect(b, b.forged() > 20 && a.out_of_window == b.forged(),
                              "every forged ACK counted out of window");
                       expect(b, a.replays == 0, "no replay from a forged NAK");
                       b.timeout = 1024;
                     }
                   },
                   [](Bench& b) {
                     expect(b, b.side(1).out_of_window == 0, "no out-of-window ACK at B");
                   }});

  // Resume after a retrain with about 50 flits accepted but unacknowledged
  tests.push_back({"resume_dup", 6000 * kScale,
                   nullptr,
                   [](Bench& b, uint64_t now) {
                     static uint64_t unacked[2], dups[2];
                     uint64_t start = 3000 * kScale;
                     if (now == start) {
                       for (int i = 0; i < 2; i++) {
                         b.cut(i, start, start + 400);
                         b.side(i).tx_enable = false;
                         b.side(i).link_active = false;
                       }
                     }
                     if (now == start + 10) {
                       for (int i = 0; i < 2; i++) {
                         unacked[i] = b.side(1 - i).expected - b.side(i).oldest;
                         dups[i] = b.side(1 - i).dups;
                         std::printf("%s: %" PRIu64 " flits accepted but unacknowledged\n",
                                     b.side(i).name, unacked[i]);
                       }
                       expect(b, unacked[0] >= (AGD_SMALL ? 8u : 40u),
                              "flits accepted but unacknowledged at the retrain");
                     }
                     if (now == start + 400) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).tx_enable = true;
                         b.side(i).link_active = true;
                         b.side(i).resume = true;
                       }
                     }
                     if (now == start + 3000) {
                       for (int i = 0; i < 2; i++) {
                         expect(b, b.side(1 - i).dups - dups[i] == unacked[i],
                                "each accepted flit came back once as a duplicate");
                       }
                     }
                   },
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) {
                       expect(b, b.side(i).naks == 0 && b.side(i).crc_errors == 0,
                              "no NAK without a real error");
                       expect(b, b.side(i).replays == 1, "one replay from the resume");
                     }
                   }});

  // Escalation after replay_escalate replays without progress
  tests.push_back({"escalate", 9000,
                   [](Bench& b) { b.timeout = 300; },
                   [](Bench& b, uint64_t now) {
                     if (now == 2000) b.cut(0, 2000, 6000);
                   },
                   [](Bench& b) {
                     Side& a = b.side(0);
                     uint64_t retrain = first_after(a.retrain_replay_cycles, 2000);
                     expect(b, retrain != kNever, "escalation requested a retrain");
                     expect(b, count_between(a.replay_cycles, 2000, retrain) == b.escalate,
                            "retrain after exactly replay_escalate replays");
                     uint64_t previous = kNever;
                     for (uint64_t c : a.replay_cycles) {
                       if (c < 2000 || c > retrain) continue;
                       if (previous != kNever) {
                         expect(b, c - previous == b.timeout + 1, "expiries one timeout apart");
                       }
                       previous = c;
                     }
                     expect(b, previous != kNever, "timer replays seen");
                     expect(b, count_between(a.retrain_replay_cycles, 0, 2000) == 0,
                            "no retrain before the cut");
                   }});

  // Timer held and escalation cleared while link_active is low
  tests.push_back({"link_hold", 14000,
                   [](Bench& b) { b.timeout = 300; },
                   [](Bench& b, uint64_t now) {
                     static uint64_t low = kNever;
                     Side& a = b.side(0);
                     if (now == 2000) b.cut(0, 2000, 9000);
                     if (low == kNever && count_between(a.replay_cycles, 2000, now) == 3) {
                       low = now + 50;
                     }
                     if (now == low) {
                       b.side(0).link_active = false;
                       b.side(1).link_active = false;
                     }
                     if (low != kNever && now == low + 2000) {
                       b.side(0).link_active = true;
                       b.side(1).link_active = true;
                     }
                     if (low != kNever && now == low + 2000 + 2000) {
                       uint64_t rise = low + 2000;
                       expect(b, count_between(a.replay_cycles, low, rise + 1) == 0,
                              "no expiry while link_active is low");
                       expect(b, first_after(a.replay_cycles, rise) == rise + b.timeout + 1,
                              "timer restarts when link_active rises");
                       expect(b, count_between(a.retrain_replay_cycles, 2000, rise) == 0,
                              "no retrain after three replays");
                       uint64_t retrain = first_after(a.retrain_replay_cycles, rise);
                       expect(b, retrain != kNever &&
                                     count_between(a.replay_cycles, rise, retrain) == b.escalate,
                              "escalation count restarted at the rise");
                     }
                   },
                   nullptr});

  // Consecutive CRC failures
  tests.push_back({"crc_retrain", 8000 * kScale,
                   nullptr,
                   [](Bench& b, uint64_t now) {
                     if (now == 2000 * kScale) b.policy(0).bad_next = 8;
                     if (now == 4000 * kScale) b.policy(0).bad_next = 7;
                     if (now == 6000 * kScale) b.policy(0).bad_next = 16;
                   },
                   [](Bench& b) {
                     Side& far = b.side(1);
                     expect(b, far.crc_errors == 31, "31 corrupted flits");
                     expect(b, far.retrain_crc == 3, "retrain at 8, none at 7, two at 16");
                     expect(b, far.naks == 3, "one NAK per run of failures");
                   }});

  // Poison gives one CRC failure and no loss
  tests.push_back({"poison", 12000 * kScale,
                   nullptr,
                   [](Bench& b, uint64_t now) {
                     if (now >= 1000 && now % (1000 * kScale) == 0 && now < 11000u * kScale) {
                       b.side(0).poison = true;
                     }
                   },
                   [](Bench& b) {
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     expect(b, a.poison_pulses >= 10, "poison pulses sent");
                     expect(b, far.crc_errors == a.poison_pulses, "one CRC failure per poison");
                     expect(b, far.naks == a.poison_pulses, "one NAK per poison");
                     expect(b, far.retrain_crc == 0, "no retrain");
                   }});

  // Poison with a retrain of both directions inside the round trip. Early retrains drop the
  // poisoned flit before B sees it, late ones drop B's NAK, and either way A sends a repeat
  // after the retrain. B must count one CRC error per poison.
  tests.push_back({"poison_retrain", 40000 * kScale,
                   nullptr,
                   [](Bench& b, uint64_t now) {
                     static uint64_t retrain_at = kNever, retrain_end = kNever;
                     static int round = 0;
                     const uint64_t kPeriod = 3000 * kScale;
                     if (now == retrain_end) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = true;
                         b.side(i).tx_enable = true;
                         b.side(i).resume = true;
                       }
                       retrain_end = kNever;
                     }
                     if (now == retrain_at) {
                       uint64_t length = 300;
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = false;
                         b.side(i).tx_enable = false;
                         b.cut(i, now, now + length);
                       }
                       retrain_end = now + length;
                       retrain_at = kNever;
                     }
                     if (now >= 1000 && now % kPeriod == 0 && now < 37000u * kScale) {
                       b.side(0).poison = true;
                       retrain_at = now + 10 + uint64_t(round % 12) * 25;
                       round++;
                     }
                   },
                   [](Bench& b) {
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     std::printf("poisons %" PRIu64 ", repeats sent %" PRIu64 ", taken as good %" PRIu64
                                 ", far CRC errors %" PRIu64 "\n",
                                 a.poison_pulses, a.repeats, far.repeats_taken, far.crc_errors);
                     expect(b, a.poison_pulses >= 10, "poison pulses sent");
                     expect(b, far.crc_errors == a.poison_pulses, "one CRC error per poison");
                     expect(b, far.repeats_taken > 0, "a repeat of a counted poison taken as good");
                     expect(b, a.repeats > far.repeats_taken, "a repeat of an unchecked poison counted");
                   }});

  // Poison with both ends retraining at once. B's receiver leaves ACTIVE while the poisoned flit
  // is on its way, so the flit is dropped unchecked, and CMD.retrain at A comes while A still
  // transmits. B never checks the poisoned copy, so the copy A sends after the retrain must count
  // the one CRC error of the request.
  tests.push_back({"poison_both_retrain", 40000 * kScale,
                   nullptr,
                   [](Bench& b, uint64_t now) {
                     static uint64_t retrain_end = kNever, poisoned_before = 0;
                     static bool armed = false;
                     const uint64_t kPeriod = 3000 * kScale;
                     const uint64_t kLength = 300;
                     Side& a = b.side(0);
                     if (now == retrain_end) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = true;
                         b.side(i).tx_enable = true;
                         b.side(i).resume = true;
                       }
                       retrain_end = kNever;
                     } else if (now == retrain_end - kLength + 1) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = false;
                         b.side(i).tx_enable = false;
                       }
                     }

                     // The poisoned flit has left A and is on the wire
                     if (armed && a.poisoned > poisoned_before) {
                       a.sw_retrain = true;
                       for (int i = 0; i < 2; i++) b.cut(i, now, now + kLength);
                       retrain_end = now + kLength;
                       armed = false;
                     }
                     if (now >= 1000 && now % kPeriod == 0 && now < 37000u * kScale) {
                       a.poison = true;
                       poisoned_before = a.poisoned;
                       armed = true;
                     }
                   },
                   [](Bench& b) {
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     std::printf("poisons %" PRIu64 ", repeats sent %" PRIu64 ", far CRC errors %" PRIu64 "\n",
                                 a.poison_pulses, a.repeats, far.crc_errors);
                     expect(b, a.poison_pulses >= 10, "poison pulses sent");
                     expect(b, far.crc_errors == a.poison_pulses, "one CRC error per poison");
                   }});

  // CMD.poison and CMD.retrain in one write. The retrain of both directions starts 0 to 4 cycles
  // later, so in some rounds the distributor drops the poisoned last beat of the flit in progress
  // and hands the request back, and in others the poisoned flit is cut on the wire.
  tests.push_back({"poison_retrain_write", 40000 * kScale,
                   [](Bench& b) {
                     for (int i = 0; i < 2; i++) b.side(i).drop_outside = true;
                   },
                   [](Bench& b, uint64_t now) {
                     static uint64_t retrain_at = kNever, retrain_end = kNever;
                     static int round = 0;
                     const uint64_t kPeriod = 3000 * kScale;
                     const uint64_t kLength = 300;
                     Side& a = b.side(0);
                     if (now == retrain_end) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = true;
                         b.side(i).tx_enable = true;
                         b.side(i).resume = true;
                       }
                       retrain_end = kNever;
                     }
                     if (now == retrain_at) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = false;
                         b.side(i).tx_enable = false;
                         b.cut(i, now, now + kLength);
                       }
                       retrain_end = now + kLength;
                       retrain_at = kNever;
                     }
                     if (a.m->poison_retry) {
                       std::printf("cycle %" PRIu64 ": poisoned flit dropped, request handed back\n", now - 1);
                     }
                     if (now >= 1000 && now % kPeriod == 0 && now < 37000u * kScale) {
                       a.poison = true;
                       a.sw_retrain = true;
                       retrain_at = now + uint64_t(round % 5);
                       round++;
                     }
                   },
                   [](Bench& b) {
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     std::printf("poisons %" PRIu64 ", poisoned flits dropped %" PRIu64 ", repeats sent %" PRIu64
                                 ", far CRC errors %" PRIu64 "\n",
                                 a.poison_pulses, a.poison_drops, a.repeats, far.crc_errors);
                     expect(b, a.poison_pulses >= 10, "poison pulses sent");
                     expect(b, a.poison_drops > 0, "setup: a poisoned flit dropped by the distributor");
                     expect(b, far.crc_errors == a.poison_pulses, "one CRC error per poison");
                   }});

  // A second poison on the replayed copy of a poisoned seq, then a retrain of both directions
  // with that copy on the wire. B NAKed the seq before it for the first copy and repeats the
  // NAK until it accepts the seq, so NAKs sent before the second copy reached B arrive after it
  // left A. B never checks the second copy, and each poisoned flit must still count one CRC
  // error.
  auto stale_naks = std::make_shared<int>(0);
  tests.push_back({"poison_same_seq", 40000 * kScale,
                   nullptr,
                   [stale_naks](Bench& b, uint64_t now) {
                     static uint64_t retrain_at = kNever, retrain_end = kNever;
                     static int stage = 0;  // 1 first copy awaited, 2 replay awaited, 3 second copy awaited
                     static uint32_t seq = 0;
                     static int same = 0;
                     static bool resend_due = false;
                     const uint64_t kPeriod = 3000 * kScale;
                     const uint64_t kLength = 300;
                     Side& a = b.side(0);
                     auto* m = a.m.get();
                     bool poisoned_last = m->tx_valid && m->tx_last && m->tx_poison;
                     uint32_t tx_seq = get_bits(&m->tx_data[0], kBeatWords * 32 - 128 + 49, 10);

                     if (now == retrain_end) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = true;
                         b.side(i).tx_enable = true;
                         b.side(i).resume = true;
                       }
                       retrain_end = kNever;
                       resend_due = true;
                     }
                     if (now == retrain_at) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = false;
                         b.side(i).tx_enable = false;
                         b.cut(i, now, now + kLength);
                       }
                       retrain_end = now + kLength;
                       retrain_at = kNever;
                     }
                     if (resend_due && m->tx_valid && m->tx_last && tx_seq == seq) {
                       std::printf("cycle %" PRIu64 ": seq %u sent again after the retrain%s\n", now, seq,
                                   m->tx_repeat ? " as a repeat" : m->tx_poison ? " poisoned" : " with its good CRC");
                       resend_due = false;
                     }

                     // A NAK of the seq before it, taken after the second copy left A
                     if (retrain_at != kNever && m->far_valid && m->far_nak &&
                         m->far_ack_seq == ((seq - 1) & kSeqMask)) {
                       std::printf("cycle %" PRIu64 ": A takes NAK %u sent before B saw the second copy\n", now,
                                   uint32_t(m->far_ack_seq));
                       (*stale_naks)++;
                     }

                     if (stage == 1 && poisoned_last) {
                       seq = tx_seq;
                       stage = 2;
                     } else if (stage == 2 && m->replay_started) {
                       a.poison = true;
                       stage = 3;
                     } else if (stage == 3 && poisoned_last) {
                       if (tx_seq == seq) same++;
                       std::printf("cycle %" PRIu64 ": second poisoned copy of seq %u, first was %u (%d on the same seq)\n",
                                   now, tx_seq, seq, same);
                       retrain_at = now + 20;
                       stage = 0;
                     }
                     if (now >= 1000 && now % kPeriod == 0 && now < 37000u * kScale) {
                       a.poison = true;
                       stage = 1;
                     }
                   },
                   [stale_naks](Bench& b) {
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     std::printf("poisons %" PRIu64 ", repeats sent %" PRIu64 ", far CRC errors %" PRIu64
                                 ", NAKs taken after a second copy %d\n",
                                 a.poison_pulses, a.repeats, far.crc_errors, *stale_naks);
                     expect(b, a.poison_pulses >= 20, "poison pulses sent");
                     expect(b, *stale_naks > 0, "setup: a NAK taken after the second copy left A");
                     expect(b, far.crc_errors == a.poison_pulses, "one CRC error per poisoned flit");
                   }});

  // A poison taken at a resume lands on the replayed copy of the oldest entry, which B has
  // already accepted. A second retrain cuts that copy before B checks it, and the repeat sent
  // after it is behind B's expected seq. The poisoned flit must still count one CRC error.
  tests.push_back({"poison_duplicate", 40000 * kScale,
                   nullptr,
                   [](Bench& b, uint64_t now) {
                     static uint64_t retrain_at = kNever, retrain_end = kNever;
                     static int stage = 0;  // 1 poisoned copy awaited
                     static int behind = 0;
                     static uint32_t seq = 0;
                     static bool resend_due = false;
                     const uint64_t kPeriod = 3000 * kScale;
                     const uint64_t kLength = 300;
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     auto* m = a.m.get();

                     if (now == retrain_end) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = true;
                         b.side(i).tx_enable = true;
                         b.side(i).resume = true;
                       }
                       if (stage == 0 && retrain_at == kNever) {
                         a.poison = true;
                         stage = 1;
                       }
                       resend_due = stage == 2;
                       retrain_end = kNever;
                     }
                     if (now == retrain_at) {
                       for (int i = 0; i < 2; i++) {
                         b.side(i).link_active = false;
                         b.side(i).tx_enable = false;
                         b.cut(i, now, now + kLength);
                       }
                       retrain_end = now + kLength;
                       retrain_at = kNever;
                     }
                     uint32_t tx_seq = get_bits(&m->tx_data[0], kBeatWords * 32 - 128 + 49, 10);
                     if (resend_due && m->tx_valid && m->tx_last && tx_seq == seq) {
                       std::printf("cycle %" PRIu64 ": seq %u sent again after the second retrain%s\n", now, seq,
                                   m->tx_repeat ? " as a repeat" : m->tx_poison ? " poisoned" : " with its good CRC");
                       resend_due = false;
                     }
                     if (stage == 1 && m->tx_valid && m->tx_last && m->tx_poison) {
                       seq = tx_seq;
                       bool taken = ((uint32_t(far.expected) - seq - 1) & kSeqMask) < 512;
                       behind += taken;
                       std::printf("cycle %" PRIu64 ": poisoned copy of seq %u, %s at B\n", now, seq,
                                   taken ? "already accepted" : "not yet accepted");
                       retrain_at = now + 20;
                       stage = 2;
                     }
                     if (now >= 1000 && now % kPeriod == 0 && now < 37000u * kScale) {
                       retrain_at = now + 1;
                       stage = 0;
                     }
                     if (now + 1 == 40000 * kScale) {
                       std::printf("%d poisoned copies of seqs B had accepted\n", behind);
                     }
                   },
                   [](Bench& b) {
                     Side& a = b.side(0);
                     Side& far = b.side(1);
                     std::printf("poisons %" PRIu64 ", repeats sent %" PRIu64 ", far CRC errors %" PRIu64 "\n",
                                 a.poison_pulses, a.repeats, far.crc_errors);
                     expect(b, a.poison_pulses >= 10, "poison pulses sent");
                     expect(b, far.crc_errors == a.poison_pulses, "one CRC error per poisoned flit");
                   }});

  // Link reset under traffic and on a quiet link
  tests.push_back({"flush", 12000 * kScale,
                   [](Bench& b) { b.side(0).seq_empty_rate = 0.002; },
                   [](Bench& b, uint64_t now) {
                     if (now == 3000 * kScale) b.flush_next = true;
                     if (now == 6000 * kScale) {
                       b.side(0).traffic = false;
                       b.side(1).traffic = false;
                       b.side(0).seq_empty_rate = 0;
                     }
                     if (now == 9000 * kScale) b.flush_next = true;
                     if (now == 9500 * kScale) {
                       b.side(0).traffic = true;
                       b.side(1).traffic = true;
                     }
                   },
                   [](Bench& b) {
                     expect(b, b.side(0).lost == 1 && b.side(1).lost == 1,
                            "lost_flits at the busy flush only");
                     expect(b, b.side(0).new_tx > 1000, "traffic after the flushes");
                   }});

  return tests;
}

// Returns -1 when the test is not known at this configuration.
int run(VerilatedContext* ctx, const std::string& test_name, uint64_t seed) {
  std::vector<Test> tests = make_tests();
  const Test* test = nullptr;
  for (const auto& t : tests) {
    if (test_name == t.name) test = &t;
  }
  if (test == nullptr) return -1;
  std::printf("test %s seed %" PRIu64 " lanes %d\n", test->name, seed, kLanes);

  Bench bench(ctx, seed);
  if (test->setup) test->setup(bench);
  bench.reset();

  std::function<void(uint64_t)> script;
  if (test->script) script = [&](uint64_t now) { test->script(bench, now); };
  for (uint64_t c = 0; c < test->cycles && !ctx->gotError() && !ctx->gotFinish(); c++) {
    bench.step(script);
  }

  // Drain on a clean channel
  bench.clean_channel();
  for (int i = 0; i < 2; i++) {
    bench.side(i).traffic = false;
    bench.side(i).seq_empty_rate = 0;
    bench.side(i).tx_enable = true;
    bench.side(i).link_active = true;
  }
  uint64_t drain = 0;
  while (!bench.drained() && drain < kDrainLimit && !ctx->gotError() && !ctx->gotFinish()) {
    bench.step(script);
    drain++;
  }
  if (!bench.drained()) bench.error("not drained after %" PRIu64 " cycles", drain);
  for (int c = 0; c < 300 && !ctx->gotError(); c++) bench.step(script);

  bench.final_checks();
  if (test->check) test->check(bench);
  bench.report();

  if (ctx->gotError()) std::printf("assertion failed in cycle %" PRIu64 "\n", bench.now() - 1);
  bool pass = bench.errors() == 0 && !ctx->gotError();
  std::printf("%s after %" PRIu64 " cycles, %d errors\n", pass ? "TEST PASSED" : "TEST FAILED",
              bench.now(), bench.errors());
  agd_coverage_save(ctx);
  return pass ? 0 : 1;
}

}  // namespace BENCH_NAMESPACE
