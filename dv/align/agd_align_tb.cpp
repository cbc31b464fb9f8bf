#include <verilated.h>
#include <zlib.h>

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vagd_align_default.h"
#include "Vagd_align_small.h"
#include "lane_model.h"
#include "../coverage/agd_coverage.h"

using namespace lane_model;

namespace {

enum TxMode { kTxOff = 0, kTxPrbs = 1, kTxAlign = 2, kTxActive = 3 };
enum RxMode { kRxOff = 0, kRxTrain = 1, kRxAlign = 2, kRxActive = 3 };
enum WidthCode { kWidth8 = 0, kWidth16 = 1, kWidth32 = 2 };

constexpr int kAlignMarkerRows = 32;
constexpr int kMarkerRows = 4096;
constexpr int kSkewMax = 8;
constexpr unsigned kRetrainSoftware = 4;

int width_code(int lanes) { return lanes == 32 ? kWidth32 : lanes == 16 ? kWidth16 : kWidth8; }

struct Config {
  const char* name;
  int lanes;
  int phys;
  int flit_beats;
};

const Config kDefaultCfg{"default", 32, 34, 2};
const Config kSmallCfg{"small", 8, 9, 8};

int g_errors = 0;
uint64_t g_cycle = 0;

void error(const char* format, ...) {
  ++g_errors;
  if (g_errors > 30) return;
  va_list args;
  va_start(args, format);
  std::printf("ERROR: cycle %llu: ", (unsigned long long)g_cycle);
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

void check(bool condition, const char* format, ...) {
  if (condition) return;
  ++g_errors;
  if (g_errors > 30) return;
  va_list args;
  va_start(args, format);
  std::printf("ERROR: cycle %llu: ", (unsigned long long)g_cycle);
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

// FLITS
// Word 0 is a serial number and word 63 the zlib CRC-32 of bytes 0 to 251, little-endian.
uint32_t flit_crc(const Flit& flit) {
  uint8_t bytes[252];
  for (int k = 0; k < 252; ++k) bytes[k] = (flit[k / 4] >> (8 * (k % 4))) & 0xFF;
  return crc32(0L, bytes, 252);
}

Flit make_flit(uint32_t id, std::mt19937_64& rng) {
  Flit flit(kFlitWords);
  for (auto& word : flit) word = static_cast<uint32_t>(rng());
  flit[0] = id;
  flit[63] = flit_crc(flit);
  return flit;
}

bool flit_crc_ok(const Flit& flit) { return flit[63] == flit_crc(flit); }

// PORT ACCESS
template <class T>
void set_bits(T& port, uint64_t value) {
  port = static_cast<T>(value);
}
template <class T>
bool get_bit(const T& port, int index) {
  return (static_cast<uint64_t>(port) >> index) & 1;
}
template <std::size_t N>
void set_word(VlWide<N>& port, int index, uint32_t value) {
  port[index] = value;
}
template <std::size_t N>
uint32_t get_word(const VlWide<N>& port, int index) {
  return port[index];
}

// ROW SOURCE
// Rows as a transmitter sends them, written from the lane format alone.
enum class RowType { kPrbs, kMarker, kFiller, kData, kRetrain };

struct RowInfo {
  RowType type = RowType::kPrbs;
  uint32_t flit_id = 0;
  int flit_row = 0;
  uint64_t number = 0;
};

class RowSource {
 public:
  explicit RowSource(const Config& cfg) : model(cfg.phys, cfg.lanes) {}

  void force_markers() { force_marker = true; }

  // Two retrain rows after the flit in progress, as on leaving ACTIVE for RETRAIN
  void send_retrain_rows() { retrain_rows = 2; }
  bool retrain_pending() const { return retrain_rows > 0; }

  void set_mode(int new_mode) {
    if (new_mode != mode && (new_mode == kTxAlign || new_mode == kTxActive)) force_marker = true;
    mode = new_mode;
  }

  Row next() {
    Row row;
    info.number++;
    const int rows_per_flit = kFlitWords / model.width();
    if (retrain_rows > 0 && flit_row < 0) {
      retrain_rows--;
      row = model.retrain_row(kRetrainSoftware);
      info.type = RowType::kRetrain;
      rows_since++;
      run = 0;
    } else if (mode == kTxPrbs) {
      row = model.prbs_row();
      info.type = RowType::kPrbs;
    } else if (mode == kTxAlign) {
      if (force_marker || rows_since >= kAlignMarkerRows - 1) {
        row = marker();
      } else {
        row = model.data_row(nullptr);
        info.type = RowType::kFiller;
        rows_since++;
        run = 0;
      }
    } else if (flit_row >= 0) {
      row = data();
      if (++flit_row == rows_per_flit) flit_row = -1;
    } else if (force_marker || run == 1 || rows_since >= active_marker_rows || pending.empty()) {
      row = marker();
    } else {
      current = pending.front();
      pending.pop_front();
      sent.push_back(current);
      flit_row = 0;
      row = data();
      if (++flit_row == rows_per_flit) flit_row = -1;
    }
    return row;
  }

  TxModel model;
  int mode = kTxPrbs;
  int active_marker_rows = 64;
  std::deque<Flit> pending;
  std::vector<Flit> sent;
  RowInfo info;

 private:
  Row marker() {
    force_marker = false;
    rows_since = 0;
    run = run < 2 ? run + 1 : 2;
    info.type = RowType::kMarker;
    return model.marker_row();
  }

  Row data() {
    const int width = model.width();
    info.type = RowType::kData;
    info.flit_id = current[0];
    info.flit_row = flit_row;
    rows_since++;
    run = 0;
    return model.data_row(&current[width * flit_row]);
  }

  bool force_marker = true;
  int retrain_rows = 0;
  int rows_since = 0;
  int run = 0;
  int flit_row = -1;
  Flit current;
};

// TRANSMIT MONITOR
// Checks every row the distributor sends against the lane format.
struct MapInfo {
  int width = 8;
  std::vector<int> lanes;
  std::vector<int> logical;
};

class TxMonitor {
 public:
  explicit TxMonitor(const Config& cfg)
      : cfg_(cfg), scrambler_(cfg.lanes), last_prbs_(cfg.phys), prbs_known_(cfg.phys, false),
        prbs_from_seed_(cfg.phys, true) {}

  void add_map(unsigned epoch, uint64_t mask, int width) {
    MapInfo info;
    info.width = width;
    info.lanes = map_lanes(mask, width, cfg_.phys);
    info.logical = logical_of(info.lanes, cfg_.phys);
    maps_[epoch] = info;
  }

  // A flush cuts the flit in progress, but a marker run on the wire carries on across it.
  void flush() {
    expect.clear();
    flit_row_ = -1;
    align_counting_ = false;
    std::fill(prbs_known_.begin(), prbs_known_.end(), false);
    rows_since_ = 0;
  }

  void row(int mode, unsigned epoch, const Row& row) {
    rows++;
    // Lanes join and leave the map, so PRBS is followed afresh after any change.
    if (mode != last_mode_ || epoch != last_epoch_) {
      align_counting_ = false;
      last_mode_ = mode;
      last_epoch_ = epoch;
      std::fill(prbs_known_.begin(), prbs_known_.end(), false);
    }
    if (mode == kTxOff) {
      for (int p = 0; p < cfg_.phys; ++p) check(!row.valid[p], "monitor: lane %d valid in TxOff", p);
      return;
    }
    for (int p = 0; p < cfg_.phys; ++p) check(row.valid[p], "monitor: lane %d not valid", p);
    if (mode == kTxPrbs) {
      for (int p = 0; p < cfg_.phys; ++p) prbs(p, row.word[p]);
      return;
    }
    const MapInfo& map = maps_.at(epoch);
    int marker_lanes = 0;
    for (int i = 0; i < int(map.lanes.size()); ++i) {
      Marker m;
      m.lane = i;
      m.tx_map_epoch = epoch;
      m.rx_map_epoch = rx_map_epoch;
      m.rx_ready = rx_ready;
      if (row.word[map.lanes[i]] == marker_word(m)) marker_lanes++;
    }
    if (marker_lanes == int(map.lanes.size())) {
      marker_rows++;
      for (int p = 0; p < cfg_.phys; ++p) {
        if (map.logical[p] >= 0) continue;
        Marker m;
        m.lane = p;
        m.spare = true;
        m.tx_map_epoch = epoch;
        m.rx_map_epoch = rx_map_epoch;
        m.rx_ready = rx_ready;
        check(row.word[p] == marker_word(m), "monitor: row %llu lane %d spare marker %08x",
              (unsigned long long)rows, p, row.word[p]);
      }
      if (mode == kTxAlign && align_counting_ && run_ == 0) {
        check(rows_since_ == kAlignMarkerRows - 1, "monitor: ALIGN marker after %d rows",
              rows_since_);
      }
      if (mode == kTxActive) {
        check(flit_row_ < 0, "monitor: marker row inside a flit");
        if (run_ == 0 && active_started_) {
          check(rows_since_ <= kMarkerRows + kFlitWords / map.width,
                "monitor: %d rows without a marker row", rows_since_);
          if (rows_since_ >= kMarkerRows) periodic_markers++;
        }
        if (marker_req_pending) {
          check(int(rows - marker_req_row) <= kFlitWords / map.width + 3,
                "monitor: marker request answered after %llu rows",
                (unsigned long long)(rows - marker_req_row));
          marker_req_pending = false;
        }
      }
      if (mode == kTxAlign) align_counting_ = true;
      run_ = run_ < 2 ? run_ + 1 : 2;
      rows_since_ = 0;
      for (int i = 0; i < cfg_.lanes; ++i) scrambler_[i].load(prbs_seed(i));
      scrambler_known_ = true;
      return;
    }
    check(marker_lanes == 0, "monitor: row %llu has %d marker words", (unsigned long long)rows,
          marker_lanes);
    for (int p = 0; p < cfg_.phys; ++p)
      if (map.logical[p] < 0) prbs(p, row.word[p]);
    if (!scrambler_known_) {
      error("monitor: data before any marker row");
      return;
    }
    std::vector<uint32_t> data(map.width);
    for (int i = 0; i < map.width; ++i) data[i] = row.word[map.lanes[i]] ^ scrambler_[i].next();
    rows_since_++;
    if (mode == kTxAlign) {
      for (int i = 0; i < map.width; ++i)
        check(data[i] == 0, "monitor: ALIGN filler lane %d descrambles to %08x", i, data[i]);
      run_ = 0;
      return;
    }
    if (flit_row_ < 0) {
      check(run_ != 1, "monitor: flit after a lone marker row in ACTIVE");
      if (expect.empty()) {
        error("monitor: flit rows with no flit accepted");
        run_ = 0;
        return;
      }
      current_ = expect.front();
      expect.pop_front();
      flit_row_ = 0;
      active_started_ = true;
    }
    run_ = 0;
    for (int i = 0; i < map.width; ++i) {
      const uint32_t want = current_[map.width * flit_row_ + i];
      check(data[i] == want, "monitor: flit %u row %d lane %d %08x, expected %08x", current_[0],
            flit_row_, i, data[i], want);
    }
    if (++flit_row_ == kFlitWords / map.width) {
      flit_row_ = -1;
      flits++;
    }
  }

  std::deque<Flit> expect;
  bool rx_ready = false;
  unsigned rx_map_epoch = 0;
  uint64_t rows = 0;
  uint64_t flits = 0;
  uint64_t marker_rows = 0;
  uint64_t periodic_markers = 0;
  bool marker_req_pending = false;
  uint64_t marker_req_row = 0;

 private:
  void prbs(int p, uint32_t word) {
    uint32_t want;
    if (prbs_known_[p]) {
      want = Prbs31(last_prbs_[p] >> 1).next();
    } else if (prbs_from_seed_[p]) {
      want = Prbs31(prbs_seed(p)).peek();
      prbs_from_seed_[p] = false;
    } else {
      want = word;
    }
    check(word == want, "monitor: lane %d PRBS %08x, expected %08x", p, word, want);
    last_prbs_[p] = word;
    prbs_known_[p] = true;
  }

  const Config& cfg_;
  std::map<unsigned, MapInfo> maps_;
  std::vector<Prbs31> scrambler_;
  bool scrambler_known_ = false;
  std::vector<uint32_t> last_prbs_;
  std::vector<bool> prbs_known_;
  std::vector<bool> prbs_from_seed_;
  int last_mode_ = -1;
  unsigned last_epoch_ = 0;
  bool align_counting_ = false;
  bool active_started_ = false;
  int run_ = 0;
  int rows_since_ = 0;
  int flit_row_ = -1;
  Flit current_;
};

// BENCH
template <class Top>
class Bench {
 public:
  Bench(const Config& cfg, uint64_t seed, VerilatedContext* context)
      : cfg(cfg), rng(seed), source(cfg), monitor(cfg), top(new Top{context}),
        queue_(cfg.phys), delay_(cfg.phys, 0), insert_(cfg.phys, 0), remove_(cfg.phys, 0),
        drop_valid_(cfg.phys, 0), last_out_(cfg.phys, 0), marker_err(cfg.phys, 0),
        prbs_err(cfg.phys, 0), valid_drops(cfg.phys, 0), dist_row_(cfg.phys),
        upstream_rng_(seed * 7 + 1) {
    std::fill(dist_row_.valid.begin(), dist_row_.valid.end(), 0);
    top->clk = 0;
    top->rst_n = 0;
    set_bits(top->lane_en, all_lanes());
    top->tx_mode = kTxOff;
    top->rx_mode = kRxOff;
    set_bits(top->tx_mask, 0);
    set_bits(top->rx_mask, 0);
    top->tx_width = 0;
    top->rx_width = 0;
    top->tx_epoch = 0;
    top->rx_epoch = 0;
    top->rx_ready = 0;
    top->rx_map_epoch = 0;
    top->marker_req = 0;
    top->tx_flush = 0;
    top->rx_flush = 0;
    top->in_valid = 0;
    top->in_last = 0;
    for (int w = 0; w < cfg.lanes; ++w) set_word(top->in_data, w, 0);
    for (int p = 0; p < cfg.phys; ++p) set_word(top->phy_rx_data, p, 0);
    set_bits(top->phy_rx_valid, 0);
    top->eval();
    for (int k = 0; k < 4; ++k) tick();
    top->rst_n = 1;
    tick();
  }

  ~Bench() {
    top->final();
    agd_coverage_save(top->contextp());
  }

  uint64_t all_lanes() const { return (cfg.phys == 64) ? ~0ull : ((1ull << cfg.phys) - 1); }

  // Lane maps
  void set_tx_map(uint64_t mask, int width, unsigned epoch) {
    set_bits(top->tx_mask, mask);
    top->tx_width = width_code(width);
    top->tx_epoch = epoch;
    monitor.add_map(epoch, mask, width);
  }
  void set_rx_map(uint64_t mask, int width, unsigned epoch) {
    set_bits(top->rx_mask, mask);
    top->rx_width = width_code(width);
    top->rx_epoch = epoch;
    rx_width = width;
    rx_lanes = 0;
    for (int p : map_lanes(mask, width, cfg.phys)) rx_lanes |= 1ull << p;
  }
  void set_source_map(uint64_t mask, int width, unsigned epoch) {
    source.model.set_map(mask, width, epoch);
  }

  // Channel skew in words per physical lane. Words beyond the new delay are dropped.
  void set_skew(const std::vector<int>& skew) {
    for (int p = 0; p < cfg.phys; ++p) {
      delay_[p] = skew[p];
      while (int(queue_[p].size()) > delay_[p]) queue_[p].pop_front();
    }
  }
  void insert_word(int lane) { insert_[lane] = 1; }
  void remove_word(int lane) { remove_[lane] = 1; }
  void drop_valid(int lane) { drop_valid_[lane] = 1; }

  void tick() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }

  void cycle() {
    // Lane words into the channel
    Row tx;
    if (loopback) {
      tx = dist_row_;
    } else {
      tx = source.next();
      if (hook) hook(tx, source.info);
    }
    Row rx = channel(tx);
    for (int p = 0; p < cfg.phys; ++p) set_word(top->phy_rx_data, p, rx.word[p]);
    uint64_t valid = 0;
    for (int p = 0; p < cfg.phys; ++p) valid |= uint64_t(rx.valid[p]) << p;
    set_bits(top->phy_rx_valid, valid);
    if (watch_first_data && !loopback && source.info.type == RowType::kData &&
        first_data_cycle == 0 && delay_max() == 0) {
      first_data_cycle = cycles;
    }

    // Upstream beats
    if (loopback) drive_upstream();
    top->eval();
    const bool handshake = top->in_valid && top->in_ready;
    const bool dropped = handshake && top->tx_mode_applied != kTxActive;

    top->clk = 1;
    top->eval();
    cycles++;
    g_cycle = cycles;
    if (loopback) upstream_accepted(handshake, dropped);
    sample();
    top->clk = 0;
    top->eval();
  }

  void run(int count) {
    for (int k = 0; k < count; ++k) cycle();
  }

  bool run_until(const std::function<bool()>& done, int limit) {
    for (int k = 0; k < limit; ++k) {
      if (done()) return true;
      cycle();
    }
    return done();
  }

  void pulse_rx_flush() {
    top->rx_flush = 1;
    cycle();
    top->rx_flush = 0;
  }

  // Sent flits may be lost from here on, for example after a flush or a slip
  void allow_loss() {
    for (auto& entry : sent_)
      if (!delivered_.count(entry.first)) may_lose_.insert(entry.first);
  }

  void record_sent(const Flit& flit) { sent_[flit[0]] = flit; }
  void may_lose(uint32_t id) { may_lose_.insert(id); }

  // Every flit sent is delivered once, in order and bit-exact, unless marked as possibly lost
  void check_all_delivered() {
    for (auto& entry : sent_) {
      if (!delivered_.count(entry.first) && !may_lose_.count(entry.first))
        error("flit %u sent but never delivered", entry.first);
    }
  }

  const Config& cfg;
  std::mt19937_64 rng;
  RowSource source;
  TxMonitor monitor;
  std::unique_ptr<Top> top;
  std::function<void(Row&, const RowInfo&)> hook;
  bool loopback = false;
  bool allow_corrupt = false;  // flits with a bad CRC are expected
  int rx_width = 32;
  uint64_t rx_lanes = 0;  // physical lanes of the receive map
  uint64_t cycles = 0;

  // Counters of output pulses
  int overflows = 0;
  std::vector<uint64_t> overflow_names;  // lanes named by each overflow
  int misaligns = 0;
  int markers_seen = 0;
  int beats = 0;
  int flits_ok = 0;
  int flits_bad_crc = 0;
  int dropped_flits = 0;
  std::vector<int> marker_err;
  std::vector<int> prbs_err;
  std::vector<int> valid_drops;
  uint64_t last_far_ready = 0;
  uint64_t last_far_epoch = 0;
  bool watch_first_data = false;
  uint64_t first_data_cycle = 0;
  uint64_t first_beat_cycle = 0;
  uint64_t aligned_cycles = 0;

  // Upstream source of flits for the distributor
  int gap_max = 3;
  bool upstream_enable = false;
  uint32_t next_id = 1;

 private:
  int delay_max() const {
    int m = 0;
    for (int d : delay_) m = std::max(m, d);
    return m;
  }

  Row channel(const Row& tx) {
    Row out(cfg.phys);
    for (int p = 0; p < cfg.phys; ++p) {
      auto& q = queue_[p];
      q.push_back({tx.word[p], tx.valid[p]});
      if (insert_[p]) {
        insert_[p] = 0;
        delay_[p]++;
        out.word[p] = last_out_[p];
        out.valid[p] = 1;
        continue;
      }
      if (remove_[p] && delay_[p] > 0) {
        delay_[p]--;
        q.pop_front();
      }
      remove_[p] = 0;
      if (int(q.size()) > delay_[p]) {
        out.word[p] = q.front().first;
        out.valid[p] = q.front().second;
        q.pop_front();
      } else {
        out.word[p] = 0;
        out.valid[p] = 0;
      }
      if (drop_valid_[p]) {
        drop_valid_[p] = 0;
        out.valid[p] = 0;
      }
      last_out_[p] = out.word[p];
    }
    return out;
  }

  void drive_upstream() {
    if (!up_active_ && upstream_enable) {
      if (up_gap_ > 0) {
        up_gap_--;
      } else {
        up_flit_ = make_flit(next_id++, upstream_rng_);
        up_beat_ = 0;
        up_active_ = true;
      }
    }
    top->in_valid = up_active_;
    top->in_last = up_active_ && up_beat_ == cfg.flit_beats - 1;
    const int beat_words = cfg.lanes;
    for (int w = 0; w < beat_words; ++w)
      set_word(top->in_data, w, up_active_ ? up_flit_[beat_words * up_beat_ + w] : 0);
  }

  // The monitor expects a flit from its first beat on, because at x16 and x8 its first rows
  // leave before its last beat is taken.
  // A flush drops the flit in progress upstream as well, as the replay engine and CRC
  // generator do. Outside ACTIVE the distributor takes and drops whole flits, which must never
  // reach the lanes.
  void upstream_accepted(bool handshake, bool dropped) {
    if (top->tx_flush) {
      up_active_ = false;
      return;
    }
    if (!handshake) return;
    if (up_beat_ == 0) {
      up_dropped_ = dropped;
      if (!dropped) monitor.expect.push_back(up_flit_);
    }
    check(dropped == up_dropped_, "flit %u dropped in part", up_flit_[0]);
    if (++up_beat_ == cfg.flit_beats) {
      up_active_ = false;
      up_gap_ = std::uniform_int_distribution<int>(0, gap_max)(upstream_rng_);
      if (up_dropped_) {
        dropped_flits++;
      } else {
        record_sent(up_flit_);
      }
    }
  }

  void sample() {
    // Every overflow names map lanes in the cycle after it, and nothing else names any
    const uint64_t named = static_cast<uint64_t>(top->overflow_lanes);
    check((named != 0) == overflow_prev_, "overflow lanes %llx, overflow in the cycle before %d",
          (unsigned long long)named, int(overflow_prev_));
    check((named & ~rx_lanes) == 0, "overflow names lanes %llx outside the map",
          (unsigned long long)(named & ~rx_lanes));
    if (named != 0) overflow_names.push_back(named);
    overflow_prev_ = top->overflow;
    if (top->overflow) overflows++;
    if (top->misaligned) misaligns++;
    if (top->marker_seen) markers_seen++;
    if (top->aligned) aligned_cycles++;
    for (int p = 0; p < cfg.phys; ++p) {
      if (get_bit(top->lane_marker_err, p)) marker_err[p]++;
      if (get_bit(top->lane_prbs_err, p)) prbs_err[p]++;
      if (get_bit(top->lane_valid_drop, p)) valid_drops[p]++;
    }
    if (top->out_valid) {
      check(top->aligned, "beat out while not aligned");
      if (first_beat_cycle == 0) first_beat_cycle = cycles;
      for (int w = 0; w < cfg.lanes; ++w) rx_flit_.push_back(get_word(top->out_data, w));
      beats++;
      if (top->out_last) {
        check(int(rx_flit_.size()) == kFlitWords, "flit of %d words", int(rx_flit_.size()));
        if (int(rx_flit_.size()) == kFlitWords) check_flit(rx_flit_);
        rx_flit_.clear();
      } else {
        check(int(rx_flit_.size()) < kFlitWords, "no last on beat %d of a flit", cfg.flit_beats);
        if (int(rx_flit_.size()) >= kFlitWords) rx_flit_.clear();
      }
    }
    if (loopback) {
      Row row(cfg.phys);
      for (int p = 0; p < cfg.phys; ++p) {
        row.word[p] = get_word(top->phy_tx_data, p);
        row.valid[p] = get_bit(top->phy_tx_valid, p);
      }
      dist_row_ = row;
      monitor.row(last_mode_, last_epoch_, row);
      last_mode_ = top->tx_mode_applied;
      last_epoch_ = top->tx_epoch_applied;
    }
  }

  void check_flit(const Flit& flit) {
    if (!flit_crc_ok(flit)) {
      flits_bad_crc++;
      check(allow_corrupt, "flit with a bad CRC delivered (first word %08x)", flit[0]);
      return;
    }
    const uint32_t id = flit[0];
    auto it = sent_.find(id);
    if (it == sent_.end()) {
      error("flit %u delivered but never sent", id);
      return;
    }
    check(it->second == flit, "flit %u delivered with good CRC and wrong content", id);
    check(id > last_id_, "flit %u delivered after flit %u", id, last_id_);
    for (uint32_t skipped = last_id_ + 1; skipped < id; ++skipped) {
      if (sent_.count(skipped) && !may_lose_.count(skipped))
        error("flit %u skipped before flit %u", skipped, id);
    }
    last_id_ = id;
    delivered_.insert(id);
    flits_ok++;
  }

  std::vector<std::deque<std::pair<uint32_t, uint8_t>>> queue_;
  std::vector<int> delay_;
  std::vector<uint8_t> insert_;
  std::vector<uint8_t> remove_;
  std::vector<uint8_t> drop_valid_;
  std::vector<uint32_t> last_out_;
  std::vector<uint32_t> rx_flit_;
  std::map<uint32_t, Flit> sent_;
  std::set<uint32_t> delivered_;
  std::set<uint32_t> may_lose_;
  uint32_t last_id_ = 0;
  Row dist_row_;
  int last_mode_ = kTxOff;
  unsigned last_epoch_ = 0;
  bool overflow_prev_ = false;

  std::mt19937_64 upstream_rng_;
  Flit up_flit_;
  int up_beat_ = 0;
  bool up_active_ = false;
  bool up_dropped_ = false;
  int up_gap_ = 0;
};

// SCENARIO HELPERS
uint64_t lowest_lanes(int count) { return (count >= 64) ? ~0ull : ((1ull << count) - 1); }

std::vector<int> random_skew(int lanes, std::mt19937_64& rng, int max_skew) {
  std::vector<int> skew(lanes);
  for (auto& s : skew) s = std::uniform_int_distribution<int>(0, max_skew)(rng);
  return skew;
}

// Queue flits at the source and remember them as sent
template <class Top>
void queue_flits(Bench<Top>& bench, int count) {
  for (int k = 0; k < count; ++k) {
    Flit flit = make_flit(bench.next_id++, bench.rng);
    bench.source.pending.push_back(flit);
    bench.record_sent(flit);
  }
}

// Source in ALIGN until the deskew is aligned, false on a timeout
template <class Top>
bool source_align(Bench<Top>& bench, int limit = 600) {
  bench.source.set_mode(kTxAlign);
  return bench.run_until([&] { return bool(bench.top->aligned); }, limit);
}

// Source in ACTIVE with flits until all are sent and delivered
template <class Top>
void source_active(Bench<Top>& bench, int flits) {
  queue_flits(bench, flits);
  bench.source.set_mode(kTxActive);
  const int rows_per_flit = kFlitWords / bench.source.model.width();
  bench.run_until([&] { return bench.source.pending.empty(); }, flits * (rows_per_flit + 4) + 200);
  bench.run(60);
}

// Full bring-up of the deskew from the source: PRBS, ALIGN, ACTIVE with flits.
template <class Top>
bool deskew_traffic(Bench<Top>& bench, uint64_t mask, int width, unsigned epoch,
                    const std::vector<int>& skew, int flits, const char* what) {
  bench.set_source_map(mask, width, epoch);
  bench.set_rx_map(mask, width, epoch);
  bench.source.set_mode(kTxPrbs);
  bench.set_skew(skew);
  bench.run(10);
  bench.top->rx_mode = kRxAlign;
  bench.run(20 + int(bench.rng() % 40));
  const int overflows = bench.overflows;
  if (!source_align(bench)) {
    error("%s: no alignment", what);
    return false;
  }
  check(bench.overflows == overflows, "%s: overflow while aligning", what);
  bench.top->rx_mode = kRxActive;
  bench.run(int(bench.rng() % 40));
  const int ok_before = bench.flits_ok;
  source_active(bench, flits);
  check(bench.flits_ok - ok_before == flits, "%s: %d of %d flits delivered", what,
        bench.flits_ok - ok_before, flits);
  return true;
}

// Back to a clean state between scenarios
template <class Top>
void deskew_reset(Bench<Top>& bench) {
  bench.top->rx_mode = kRxOff;
  bench.source.set_mode(kTxPrbs);
  bench.run(30);
}

// TESTS, DESKEW DRIVEN FROM THE MODEL
template <class Top>
void test_skew_sweep(Bench<Top>& bench, int width) {
  const int phys = bench.cfg.phys;
  std::vector<std::vector<int>> patterns;
  patterns.push_back(std::vector<int>(phys, 0));
  patterns.push_back(std::vector<int>(phys, kSkewMax));
  std::vector<int> alternate(phys), staircase(phys), reverse(phys);
  for (int p = 0; p < phys; ++p) {
    alternate[p] = (p % 2) ? kSkewMax : 0;
    staircase[p] = p % (kSkewMax + 1);
    reverse[p] = kSkewMax - p % (kSkewMax + 1);
  }
  patterns.push_back(alternate);
  patterns.push_back(staircase);
  patterns.push_back(reverse);
  for (int lane : {0, width - 1, phys - 1}) {
    std::vector<int> late(phys, 0), early(phys, kSkewMax);
    late[lane] = kSkewMax;
    early[lane] = 0;
    patterns.push_back(late);
    patterns.push_back(early);
  }
  for (int k = 0; k < 12; ++k) patterns.push_back(random_skew(phys, bench.rng, kSkewMax));

  int index = 0;
  for (const auto& skew : patterns) {
    const unsigned epoch = unsigned(bench.rng() % 16);
    bench.source.model.set_status(true, unsigned(bench.rng() % 16));
    char what[64];
    std::snprintf(what, sizeof what, "skew pattern %d", index++);
    deskew_traffic(bench, lowest_lanes(phys), width, epoch, skew, 12, what);
    check(bench.misaligns == 0, "%s: misaligned", what);
    deskew_reset(bench);
  }
  check(bench.overflows == 0, "overflow in skew sweep (%d)", bench.overflows);
  check(bench.markers_seen > 0, "no marker row recognized");
  for (int p = 0; p < phys; ++p) {
    check(bench.marker_err[p] == 0, "lane %d marker errors %d", p, bench.marker_err[p]);
    check(bench.prbs_err[p] == 0, "lane %d PRBS errors %d", p, bench.prbs_err[p]);
  }
  bench.check_all_delivered();
  std::printf("skew patterns %zu, flits delivered %d\n", patterns.size(), bench.flits_ok);
}

template <class Top>
void test_skew_overflow(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  for (int k = 0; k < 6; ++k) {
    std::vector<int> skew = random_skew(phys, bench.rng, kSkewMax + 1);
    const int early = int(bench.rng() % width);
    int late = int(bench.rng() % width);
    if (late == early) late = (early + 1) % width;
    skew[early] = 0;
    skew[late] = kSkewMax + 1;
    bench.set_source_map(lowest_lanes(phys), width, 3);
    bench.set_rx_map(lowest_lanes(phys), width, 3);
    bench.set_skew(skew);
    bench.source.set_mode(kTxPrbs);
    bench.top->rx_mode = kRxAlign;
    bench.run(30);
    const int overflows = bench.overflows;
    bench.aligned_cycles = 0;
    bench.source.set_mode(kTxAlign);
    bench.top->rx_mode = kRxActive;
    bench.run(40 * kAlignMarkerRows);
    check(bench.aligned_cycles == 0, "skew 9 (lanes %d, %d): aligned for %llu cycles", early, late,
          (unsigned long long)bench.aligned_cycles);
    check(bench.overflows - overflows >= 30, "skew 9 (lanes %d, %d): %d overflows in 40 marker rows",
          early, late, bench.overflows - overflows);
    deskew_reset(bench);
  }
  check(bench.beats == 0, "%d beats out with a skew of 9", bench.beats);
  std::printf("overflow pulses %d\n", bench.overflows);
}

// Every overflow names the smaller of two lane groups on either side of the skew bound
template <class Top>
void test_overflow_blame(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  const int half = width / 2;
  const int hole = int(bench.rng() % width);
  const uint64_t mask = lowest_lanes(phys) & ~(1ull << hole);
  const std::vector<int> lanes = map_lanes(mask, width, phys);
  uint64_t map_bits = 0;
  for (int p : lanes) map_bits |= 1ull << p;

  std::vector<int> order(width);
  for (int i = 0; i < width; ++i) order[i] = i;
  std::shuffle(order.begin(), order.end(), bench.rng);
  auto first = [&](int count) { return std::vector<int>(order.begin(), order.begin() + count); };

  // Each case delays a group of map lanes by the gap against the other map lanes
  struct Case {
    const char* what;
    std::vector<int> group;
    int gap;
    bool spread;  // up to 2 words of skew inside each group
    bool group_named;  // otherwise the other map lanes are named
    bool either;  // equal halves, either group may be named
  };
  const std::vector<Case> cases = {
      {"one lane 12 late", {width - 1}, 12, true, true, false},
      {"one lane 9 late", first(1), kSkewMax + 1, false, true, false},
      {"one lane early", first(1), -12, true, true, false},
      {"less than half late", first(half - 1), 12, true, true, false},
      {"more than half late", first(half + 1), 12, true, false, false},
      {"half late", first(half), 12, true, false, true},
  };

  for (const Case& c : cases) {
    uint64_t group_bits = 0;
    for (int i : c.group) group_bits |= 1ull << lanes[i];
    const uint64_t others = map_bits & ~group_bits;
    const uint64_t expected = c.group_named ? group_bits : others;
    const int base = c.gap < 0 ? -c.gap : 0;
    std::vector<int> skew(phys);
    for (int p = 0; p < phys; ++p) {
      const int jitter = c.spread ? int(bench.rng() % 3) : 0;
      if (!((map_bits >> p) & 1)) skew[p] = 20 - jitter;  // outside the map, never named
      else if ((group_bits >> p) & 1) skew[p] = base + c.gap + jitter;
      else skew[p] = base + jitter;
    }

    bench.set_source_map(mask, width, 3);
    bench.set_rx_map(mask, width, 3);
    bench.set_skew(skew);
    bench.source.set_mode(kTxPrbs);
    bench.top->rx_mode = kRxAlign;
    bench.run(30);
    const size_t names_before = bench.overflow_names.size();
    bench.aligned_cycles = 0;
    bench.source.set_mode(kTxAlign);
    bench.run(20 * kAlignMarkerRows);
    check(bench.aligned_cycles == 0, "%s: aligned for %llu cycles", c.what,
          (unsigned long long)bench.aligned_cycles);
    const size_t names = bench.overflow_names.size() - names_before;
    check(names >= 10, "%s: %zu overflows in 20 marker periods", c.what, names);
    int wrong = 0;
    for (size_t k = names_before; k < bench.overflow_names.size(); ++k) {
      const uint64_t named = bench.overflow_names[k];
      const bool ok = named == expected || (c.either && named == (map_bits & ~expected));
      if (!ok && wrong++ == 0)
        error("%s: overflow named lanes %llx, expected %llx", c.what, (unsigned long long)named,
              (unsigned long long)expected);
    }
    check(wrong == 0, "%s: %d of %zu overflows named the wrong lanes", c.what, wrong, names);
    std::printf("%s: %zu overflows, group %llx\n", c.what, names, (unsigned long long)group_bits);
    deskew_reset(bench);
  }
  check(bench.beats == 0, "%d beats out beyond the skew bound", bench.beats);
}

// A word inserted or removed on one map lane in ACTIVE
template <class Top>
void test_slip(Bench<Top>& bench, int kind) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  bench.allow_corrupt = true;
  for (int k = 0; k < 6; ++k) {
    std::vector<int> skew = random_skew(phys, bench.rng, kSkewMax - 1);
    const int lane = int(bench.rng() % width);
    if (kind == 1) skew[lane] = std::max(skew[lane], 1);
    deskew_traffic(bench, lowest_lanes(phys), width, 5, skew, 6, "before slip");
    const int misaligns = bench.misaligns;
    const int drops = bench.valid_drops[lane];
    queue_flits(bench, 40);
    bench.run(int(bench.rng() % 60) + 10);
    if (kind == 0) bench.insert_word(lane);
    if (kind == 1) bench.remove_word(lane);
    if (kind == 2) bench.drop_valid(lane);
    queue_flits(bench, 40);
    bench.run_until([&] { return bench.misaligns > misaligns; }, 400);
    check(bench.misaligns > misaligns, "slip %d on lane %d: no misaligned", kind, lane);
    if (kind == 2) check(bench.valid_drops[lane] > drops, "lane %d: no valid drop", lane);
    bool dropped = false;
    for (int c = 0; c < 12 && !dropped; ++c) {
      bench.cycle();
      dropped = !bench.top->aligned;
    }
    check(dropped, "slip %d on lane %d: alignment kept", kind, lane);

    // Realign the way the link manager does
    bench.allow_loss();
    bench.source.pending.clear();
    bench.pulse_rx_flush();
    const int ok_before = bench.flits_ok;
    if (!source_align(bench)) error("slip %d: no realignment", kind);
    bench.run(10);
    source_active(bench, 8);
    check(bench.flits_ok - ok_before == 8, "slip %d: %d of 8 flits after realignment", kind,
          bench.flits_ok - ok_before);
    deskew_reset(bench);
  }
  bench.check_all_delivered();
  std::printf("misaligned %d, flits with a bad CRC %d, flits exact %d\n", bench.misaligns,
              bench.flits_bad_crc, bench.flits_ok);
}

// One lane's marker corrupted in some ACTIVE marker rows
template <class Top>
void test_marker_error(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  const int lane = int(bench.rng() % width);
  int corrupted = 0;
  int markers_sent = 0;
  deskew_traffic(bench, lowest_lanes(phys), width, 9, random_skew(phys, bench.rng, kSkewMax), 4,
                 "bring-up");
  const int seen = bench.markers_seen;

  // Corruption stops with the last flit, so every corrupted row has been seen at the end.
  bench.hook = [&](Row& row, const RowInfo& info) {
    if (info.type != RowType::kMarker) return;
    markers_sent++;
    if (!bench.source.pending.empty() && bench.rng() % 2) {
      row.word[lane] ^= 1u << (bench.rng() % 32);
      corrupted++;
    }
  };
  bench.source.active_marker_rows = 24;
  source_active(bench, 200);
  bench.hook = nullptr;
  check(corrupted > 0, "no marker corrupted");
  check(bench.marker_err[lane] == corrupted, "lane %d: %d marker errors for %d corrupted", lane,
        bench.marker_err[lane], corrupted);
  for (int p = 0; p < phys; ++p)
    if (p != lane) check(bench.marker_err[p] == 0, "lane %d: %d marker errors", p, bench.marker_err[p]);
  // Marker rows still in the pipeline at either end of the window are within 16 rows.
  check(std::abs(bench.markers_seen - seen - markers_sent) <= 16, "%d marker rows seen of %d",
        bench.markers_seen - seen, markers_sent);
  check(bench.misaligns == 0, "misaligned on a marker bit error");
  bench.check_all_delivered();
  std::printf("markers %d, corrupted on lane %d: %d\n", markers_sent, lane, corrupted);
}

// Marker rows with exactly half plus one and exactly half of the map lanes valid
template <class Top>
void test_majority(Bench<Top>& bench, int width) {
  const int phys = bench.cfg.phys;
  deskew_traffic(bench, lowest_lanes(phys), width, 2, random_skew(phys, bench.rng, kSkewMax), 4,
                 "bring-up");

  // Half plus one valid in ACTIVE: the row counts, the others report marker errors
  std::vector<int> order(width);
  for (int i = 0; i < width; ++i) order[i] = i;
  std::shuffle(order.begin(), order.end(), bench.rng);
  const std::vector<int> bad(order.begin(), order.begin() + (width / 2 - 1));
  int rows_hit = 0;
  bench.hook = [&](Row& row, const RowInfo& info) {
    if (info.type != RowType::kMarker || rows_hit >= 4) return;
    for (int lane : bad) row.word[lane] ^= 0x100;  // wrong lane number
    rows_hit++;
  };
  source_active(bench, 30);
  bench.hook = nullptr;
  for (int lane : bad)
    check(bench.marker_err[lane] == rows_hit, "lane %d: %d marker errors for %d rows", lane,
          bench.marker_err[lane], rows_hit);
  int others = 0;
  for (int p = 0; p < phys; ++p)
    if (std::find(bad.begin(), bad.end(), p) == bad.end()) others += bench.marker_err[p];
  check(others == 0, "%d marker errors on good lanes", others);
  check(bench.misaligns == 0, "misaligned with a majority of markers");

  // Exactly half valid in ALIGN: the row is not a marker row. The window opens and closes
  // half a marker period after a marker row, when no marker row is in the pipeline.
  bench.top->rx_mode = kRxAlign;
  bench.source.set_mode(kTxAlign);
  bench.run(2 * kAlignMarkerRows);
  bench.run_until([&] { return bench.source.info.type == RowType::kMarker; }, 2 * kAlignMarkerRows);
  bench.run(kAlignMarkerRows / 2);
  const std::vector<int> half(order.begin(), order.begin() + width / 2);
  const std::vector<int> errors_before = bench.marker_err;
  int align_markers = 0;
  int dropped = 0;
  const int seen_align = bench.markers_seen;
  bench.hook = [&](Row& row, const RowInfo& info) {
    if (info.type != RowType::kMarker) return;
    align_markers++;
    if (align_markers % 2 == 0) {
      for (int lane : half) row.word[lane] ^= 0x80000000u;  // CRC broken
      dropped++;
    }
  };
  bench.run(8 * kAlignMarkerRows);
  bench.hook = nullptr;
  check(align_markers == 8, "%d ALIGN marker rows in 8 periods", align_markers);
  check(bench.markers_seen - seen_align == align_markers - dropped,
        "half valid: %d marker rows seen, %d sent, %d at half", bench.markers_seen - seen_align,
        align_markers, dropped);
  for (int p = 0; p < phys; ++p)
    check(bench.marker_err[p] == errors_before[p], "lane %d counted a row at half", p);
  check(bench.top->aligned, "alignment lost on a row at half");
  bench.check_all_delivered();
  std::printf("rows at half plus one %d, rows at half %d\n", rows_hit, dropped);
}

// PRBS on every lane in TRAIN, errors counted per lane
template <class Top>
void test_prbs_train(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  bench.set_skew(random_skew(phys, bench.rng, kSkewMax));
  bench.source.set_mode(kTxPrbs);
  bench.top->rx_mode = kRxTrain;
  bench.run(100);
  for (int p = 0; p < phys; ++p) check(get_bit(bench.top->prbs_locked, p), "lane %d not locked", p);
  std::vector<int> base = bench.prbs_err;
  bench.run(300);
  for (int p = 0; p < phys; ++p)
    check(bench.prbs_err[p] == base[p], "lane %d: %d PRBS errors on a clean lane", p,
          bench.prbs_err[p] - base[p]);

  std::vector<int> injected(phys, 0);
  base = bench.prbs_err;
  int row = 0;
  bench.hook = [&](Row& r, const RowInfo&) {
    row++;
    if (row % 50 != 0) return;
    const int lane = int(bench.rng() % phys);
    if (lane % 3 == 0) return;  // every third lane stays clean
    r.word[lane] ^= 1u << (bench.rng() % 32);
    injected[lane]++;
  };
  bench.run(50 * 60);
  bench.hook = nullptr;
  bench.run(100);
  for (int p = 0; p < phys; ++p) {
    const int counted = bench.prbs_err[p] - base[p];
    check(counted >= injected[p] && counted <= 3 * injected[p],
          "lane %d: %d PRBS errors for %d bit errors", p, counted, injected[p]);
    check(get_bit(bench.top->prbs_locked, p), "lane %d lost lock", p);
  }
  bench.run(10);
}

// Lanes outside the map checked in ACTIVE, spare marker words skipped
template <class Top>
void test_hot_redundant(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  // One hole below the spares puts a spare into the map and the hole outside it
  const int hole = int(bench.rng() % width);
  const uint64_t mask = lowest_lanes(phys) & ~(1ull << hole);
  bench.source.active_marker_rows = 16;
  deskew_traffic(bench, mask, width, 7, random_skew(phys, bench.rng, kSkewMax), 30, "hot redundant");
  std::vector<int> outside;
  for (int p = 0; p < phys; ++p)
    if (bench.source.model.logical()[p] < 0) outside.push_back(p);
  check(!outside.empty(), "no lane outside the map");
  for (int p : outside) check(get_bit(bench.top->prbs_locked, p), "lane %d outside the map not locked", p);
  for (int p = 0; p < phys; ++p) check(bench.prbs_err[p] == 0, "lane %d: %d PRBS errors", p, bench.prbs_err[p]);

  // Errors on one lane outside the map and on one map lane
  const int spare = outside[bench.rng() % outside.size()];
  const int data_lane = bench.source.model.lanes()[bench.rng() % width];
  int injected = 0;
  bench.allow_corrupt = true;
  bench.hook = [&](Row& row, const RowInfo& info) {
    if (info.number % 37 != 0) return;
    if (info.type == RowType::kData) {
      row.word[data_lane] ^= 4;
      bench.may_lose(info.flit_id);
    }
    if (info.type == RowType::kMarker) return;
    row.word[spare] ^= 1u << (bench.rng() % 32);
    injected++;
  };
  source_active(bench, 60);
  bench.hook = nullptr;
  bench.run(50);
  for (int p = 0; p < phys; ++p) {
    if (p == spare) {
      check(bench.prbs_err[p] >= injected && bench.prbs_err[p] <= 3 * injected,
            "spare lane %d: %d PRBS errors for %d bit errors", p, bench.prbs_err[p], injected);
    } else {
      check(bench.prbs_err[p] == 0, "lane %d: %d PRBS errors", p, bench.prbs_err[p]);
    }
  }
  std::printf("lane %d: %d bit errors, %d counted\n", spare, injected, bench.prbs_err[spare]);
}

// Spare marker words skipped and real errors counted on the lanes outside the map, in each
// receive mode. The far end in ACTIVE while this end is in TRAIN is the start of a retrain.
template <class Top>
void test_spare_skip(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  const uint64_t mask = lowest_lanes(phys);
  bench.set_source_map(mask, width, 5);
  bench.set_rx_map(mask, width, 5);
  bench.source.active_marker_rows = 16;
  bench.set_skew(random_skew(phys, bench.rng, kSkewMax));
  std::vector<int> outside;
  for (int p = 0; p < phys; ++p)
    if (bench.source.model.logical()[p] < 0) outside.push_back(p);
  check(!outside.empty(), "no lane outside the map");

  // Lock on PRBS
  bench.source.set_mode(kTxPrbs);
  bench.top->rx_mode = kRxTrain;
  bench.run(100);
  for (int p : outside) check(get_bit(bench.top->prbs_locked, p), "spare lane %d not locked", p);

  // Each phase runs clean, then with single bit errors on spare PRBS words
  auto phase = [&](const char* what, int rx_mode, const std::function<void()>& drive) {
    bench.top->rx_mode = rx_mode;
    for (int pass = 0; pass < 2; ++pass) {
      const bool inject = pass == 1;
      std::vector<int> injected(phys, 0);
      int injected_all = 0;
      int marker_rows = 0;
      int retrain_rows = 0;
      const std::vector<int> base = bench.prbs_err;
      bench.hook = [&](Row& row, const RowInfo& info) {
        if (info.type == RowType::kMarker) marker_rows++;
        if (info.type == RowType::kRetrain) retrain_rows++;
        if (info.type == RowType::kMarker || info.type == RowType::kRetrain) return;
        if (!inject || info.number % 11 != 0) return;
        const int lane = outside[bench.rng() % outside.size()];
        row.word[lane] ^= 1u << (bench.rng() % 32);
        injected[lane]++;
        injected_all++;
      };
      drive();
      bench.hook = nullptr;
      bench.run(2 * kSkewMax);

      check(marker_rows + retrain_rows > 0, "%s: no marker or retrain row", what);
      if (inject) check(injected_all > 0, "%s: no bit error injected", what);
      int counted_all = 0;
      for (int p : outside) {
        const int counted = bench.prbs_err[p] - base[p];
        counted_all += counted;
        check(counted >= injected[p] && counted <= 3 * injected[p],
              "%s: spare lane %d: %d PRBS errors for %d bit errors over %d marker and %d retrain rows",
              what, p, counted, injected[p], marker_rows, retrain_rows);
        check(get_bit(bench.top->prbs_locked, p), "%s: spare lane %d lost lock", what, p);
      }
      std::printf("%s: %d marker rows, %d retrain rows, %d bit errors, %d counted\n", what,
                  marker_rows, retrain_rows, injected_all, counted_all);
    }
  };

  // TRAIN while the far end sends flits, marker runs and retrain rows, then PRBS
  phase("train, far end active", kRxTrain, [&] {
    for (int k = 0; k < 20; ++k) bench.source.pending.push_back(make_flit(0, bench.rng));
    bench.source.set_mode(kTxActive);
    bench.run_until([&] { return bench.source.pending.empty(); }, 400);
    bench.source.send_retrain_rows();
    bench.run_until([&] { return !bench.source.retrain_pending(); }, 40);
    bench.source.set_mode(kTxPrbs);
    bench.run(40);
  });

  // TRAIN while the far end is already in ALIGN
  phase("train, far end align", kRxTrain, [&] {
    bench.source.set_mode(kTxAlign);
    bench.run(8 * kAlignMarkerRows);
  });

  phase("align", kRxAlign, [&] {
    bench.source.set_mode(kTxAlign);
    bench.run(8 * kAlignMarkerRows);
    check(bench.top->aligned, "align: not aligned");
  });

  phase("active", kRxActive, [&] {
    const int ok_before = bench.flits_ok;
    source_active(bench, 20);
    check(bench.flits_ok - ok_before == 20, "active: %d of 20 flits delivered", bench.flits_ok - ok_before);
  });

  // A retrain row reaching a receiver still in ACTIVE
  phase("active, retrain rows", kRxActive, [&] {
    bench.source.send_retrain_rows();
    bench.run_until([&] { return !bench.source.retrain_pending(); }, 40);
    bench.source.set_mode(kTxPrbs);
    bench.run(40);
  });
}

// A spare stuck on one of its own spare marker words, as a stuck PHY lane holds the word it
// carried. It counts no error in ACTIVE, and in TRAIN it must lose its lock so that it fails the
// PRBS test. A clean spare that meets a long run of marker rows in TRAIN locks again on PRBS.
template <class Top>
void test_spare_stuck(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  const uint64_t mask = lowest_lanes(phys);
  bench.source.active_marker_rows = 16;
  deskew_traffic(bench, mask, width, 6, random_skew(phys, bench.rng, kSkewMax), 10, "stuck spare");
  std::vector<int> outside;
  for (int p = 0; p < phys; ++p)
    if (bench.source.model.logical()[p] < 0) outside.push_back(p);
  check(!outside.empty(), "no lane outside the map");
  for (int p : outside) check(get_bit(bench.top->prbs_locked, p), "spare lane %d not locked", p);
  const int stuck = outside[bench.rng() % outside.size()];

  // Stuck from a marker row on, in ACTIVE
  bool is_stuck = false;
  uint32_t stuck_word = 0;
  bench.hook = [&](Row& row, const RowInfo& info) {
    if (!is_stuck && info.type == RowType::kMarker) {
      is_stuck = true;
      stuck_word = row.word[stuck];
    }
    if (is_stuck) row.word[stuck] = stuck_word;
  };
  const std::vector<int> base = bench.prbs_err;
  const int ok_before = bench.flits_ok;
  source_active(bench, 20);
  check(is_stuck, "spare lane %d never stuck", stuck);
  check(bench.flits_ok - ok_before == 20, "active: %d of 20 flits delivered", bench.flits_ok - ok_before);

  // Retrain rows, then the PRBS test with the receiver in TRAIN
  bench.source.send_retrain_rows();
  bench.run_until([&] { return !bench.source.retrain_pending(); }, 40);
  bench.source.set_mode(kTxPrbs);
  bench.top->rx_mode = kRxTrain;
  int locked_rows = 0;
  for (int k = 0; k < 300; ++k) {
    bench.cycle();
    if (k >= 2 * kSkewMax + 12 && get_bit(bench.top->prbs_locked, stuck)) locked_rows++;
  }
  check(locked_rows == 0, "stuck spare lane %d locked in %d rows of the PRBS test", stuck, locked_rows);
  check(!get_bit(bench.top->prbs_locked, stuck), "stuck spare lane %d locked at the end of the PRBS test",
        stuck);
  for (int p : outside) {
    check(bench.prbs_err[p] == base[p], "spare lane %d: %d PRBS errors", p, bench.prbs_err[p] - base[p]);
    if (p != stuck) check(get_bit(bench.top->prbs_locked, p), "clean spare lane %d not locked", p);
  }
  std::printf("stuck spare lane %d on %08x: locked in %d rows of the PRBS test\n", stuck, stuck_word,
              locked_rows);

  // A long marker run from a far end still in ACTIVE, then PRBS
  bench.hook = nullptr;
  bench.source.set_mode(kTxAlign);
  bench.run(2 * kAlignMarkerRows);
  bench.source.set_mode(kTxActive);
  bench.run(40);
  bench.source.set_mode(kTxPrbs);
  bench.run(2 * kSkewMax + 20);
  for (int p : outside) {
    check(get_bit(bench.top->prbs_locked, p), "spare lane %d not locked after a marker run", p);
    check(bench.prbs_err[p] == base[p], "spare lane %d: %d PRBS errors after a marker run", p,
          bench.prbs_err[p] - base[p]);
  }
}

// A clean PRBS word on a spare that is also a valid spare marker word of that lane. The spare
// generators are placed so that such a word comes a few hundred words after the checkers lock,
// once with the far end in PRBS and the receiver in TRAIN, and twice from ALIGN into ACTIVE,
// the second time with single bit errors.
template <class Top>
void test_spare_lookalike(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  const uint64_t mask = lowest_lanes(phys);
  bench.set_source_map(mask, width, 3);
  bench.set_rx_map(mask, width, 3);
  bench.source.active_marker_rows = 16;
  bench.set_skew(random_skew(phys, bench.rng, kSkewMax));
  std::vector<int> outside;
  for (int p = 0; p < phys; ++p)
    if (bench.source.model.logical()[p] < 0) outside.push_back(p);
  check(!outside.empty(), "no lane outside the map");

  // Spare marker words of each spare that the PRBS31 recurrence allows (bit 31 = bit 0 ^ bit 3)
  std::vector<uint32_t> lookalike(phys, 0);
  for (int p : outside) {
    for (unsigned fields = 0; fields < 512 && lookalike[p] == 0; ++fields) {
      Marker m;
      m.lane = unsigned(p);
      m.spare = true;
      m.tx_map_epoch = fields & 0xF;
      m.rx_map_epoch = (fields >> 4) & 0xF;
      m.rx_ready = (fields >> 8) & 1;
      const uint32_t word = marker_word(m);
      if (((word >> 31) & 1) == ((word ^ (word >> 3)) & 1)) lookalike[p] = word;
    }
    check(lookalike[p] != 0, "spare lane %d: no spare marker word fits the PRBS31 recurrence", p);
  }

  // Word `position` from here on each spare is its lookalike
  auto place = [&](int position) {
    for (int p : outside) {
      Prbs31 generator(lookalike[p] >> 1);
      generator.rewind(position + 1);
      Prbs31 forward = generator;
      for (int k = 0; k < position; ++k) forward.next();
      check(forward.next() == lookalike[p], "spare lane %d: lookalike not placed", p);
      bench.source.model.load_prbs(p, generator.state());
    }
  };

  auto phase = [&](const char* what, int position, bool inject, bool markers,
                   const std::function<void()>& drive) {
    int words = 0;
    int marker_rows = 0;
    int retrain_rows = 0;
    int seen_mode = -1;
    std::vector<int> injected(phys, 0);
    int injected_all = 0;
    const std::vector<int> base = bench.prbs_err;
    bench.hook = [&](Row& row, const RowInfo& info) {
      if (info.type == RowType::kMarker) marker_rows++;
      if (info.type == RowType::kRetrain) retrain_rows++;
      if (info.type == RowType::kMarker || info.type == RowType::kRetrain) return;
      const int index = words++;
      if (index == position) {
        for (int p : outside)
          check(row.word[p] == lookalike[p], "%s: spare lane %d sends %08x, not its lookalike %08x", what,
                p, row.word[p], lookalike[p]);
        seen_mode = bench.top->rx_mode;
      }
      if (!inject || index % 11 != 0 || std::abs(index - position) <= 2) return;
      const int lane = outside[bench.rng() % outside.size()];
      row.word[lane] ^= 1u << (bench.rng() % 32);
      injected[lane]++;
      injected_all++;
    };
    drive();
    bench.run_until([&] { return words > position + 2 * kSkewMax + 20; }, 4 * position + 1000);
    bench.hook = nullptr;
    bench.run(2 * kSkewMax);

    check(seen_mode >= 0, "%s: lookalike words never sent", what);
    if (markers) check(marker_rows > 0, "%s: no marker row", what);
    if (inject) check(injected_all > 0, "%s: no bit error injected", what);
    int counted_all = 0;
    for (int p : outside) {
      const int counted = bench.prbs_err[p] - base[p];
      counted_all += counted;
      check(counted >= injected[p] && counted <= 3 * injected[p],
            "%s: spare lane %d: %d PRBS errors for %d bit errors", what, p, counted, injected[p]);
      check(get_bit(bench.top->prbs_locked, p), "%s: spare lane %d lost lock", what, p);
    }
    std::printf("%s: lookalike in receive mode %d, %d marker rows, %d retrain rows, %d bit errors, %d counted\n",
                what, seen_mode, marker_rows, retrain_rows, injected_all, counted_all);
    return seen_mode;
  };

  // TRAIN with the far end sending the PRBS pattern
  place(600);
  bench.source.set_mode(kTxPrbs);
  bench.top->rx_mode = kRxTrain;
  bench.run(100);
  for (int p : outside) check(get_bit(bench.top->prbs_locked, p), "spare lane %d not locked", p);
  phase("train", 500, false, false, [] {});

  // ALIGN, then ACTIVE with flits and marker runs. The generators are placed with the receiver
  // off, where no error is reported, because the jump is a break in the pattern.
  for (int pass = 0; pass < 2; ++pass) {
    const bool inject = pass == 1;
    const int settle = 30;
    deskew_reset(bench);
    place(400);
    bench.run(settle);
    bench.top->rx_mode = kRxAlign;
    const int seen_mode = phase(inject ? "active, bit errors" : "active", 400 - settle, inject, true, [&] {
      check(source_align(bench), "no alignment");
      bench.top->rx_mode = kRxActive;
      const int rows_per_flit = kFlitWords / width;
      const int ok_before = bench.flits_ok;
      const int flits = 500 / rows_per_flit;
      source_active(bench, flits);
      check(bench.flits_ok - ok_before == flits, "%d of %d flits delivered", bench.flits_ok - ok_before, flits);
    });
    check(seen_mode == kRxActive, "lookalike sent in receive mode %d, not in ACTIVE", seen_mode);
  }
}

// A map that uses a spare at each width
template <class Top>
void test_map_spare(Bench<Top>& bench, int width) {
  const int phys = bench.cfg.phys;
  for (int k = 0; k < 4; ++k) {
    uint64_t mask = lowest_lanes(phys);
    const int holes = 1 + int(bench.rng() % std::min(2, phys - width));
    for (int h = 0; h < holes; ++h) mask &= ~(1ull << (bench.rng() % width));
    const auto lanes = map_lanes(mask, width, phys);
    check(int(lanes.size()) == width, "mask %llx has too few lanes", (unsigned long long)mask);
    bench.source.model.set_status(bool(k % 2), unsigned(k + 3));
    deskew_traffic(bench, mask, width, unsigned(k), random_skew(phys, bench.rng, kSkewMax), 16,
                   "spare in map");
    check(bench.top->far_rx_ready == bool(k % 2), "far rx ready %d", int(bench.top->far_rx_ready));
    check(bench.top->far_rx_epoch == unsigned(k + 3), "far rx epoch %d", int(bench.top->far_rx_epoch));
    deskew_reset(bench);
  }
  for (int p = 0; p < phys; ++p) {
    check(bench.prbs_err[p] == 0, "lane %d: %d PRBS errors", p, bench.prbs_err[p]);
    check(bench.marker_err[p] == 0, "lane %d: %d marker errors", p, bench.marker_err[p]);
  }
  bench.check_all_delivered();
}

// Markers of the old epoch never lock the deskew
template <class Top>
void test_epoch_change(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  const int width = bench.cfg.lanes;
  deskew_traffic(bench, lowest_lanes(phys), width, 4, random_skew(phys, bench.rng, kSkewMax), 6,
                 "epoch 4");

  // Flits after marker runs of another epoch are not delivered
  const int beats_before = bench.beats;
  bench.source.model.set_map(lowest_lanes(phys), width, 7);
  bench.source.force_markers();
  queue_flits(bench, 10);
  for (const auto& flit : bench.source.pending) bench.may_lose(flit[0]);
  bench.run_until([&] { return bench.source.pending.empty(); }, 400);
  bench.run(60);
  check(bench.beats == beats_before, "%d beats delivered under epoch 7", bench.beats - beats_before);
  check(bench.top->aligned, "alignment lost on markers of epoch 7");
  bench.source.model.set_map(lowest_lanes(phys), width, 4);
  bench.source.force_markers();
  const int ok_stale = bench.flits_ok;
  source_active(bench, 6);
  check(bench.flits_ok - ok_stale == 6, "%d of 6 flits back on epoch 4", bench.flits_ok - ok_stale);

  // The receiver moves to epoch 5 while the transmitter still sends epoch 4
  bench.top->rx_mode = kRxAlign;
  bench.set_rx_map(lowest_lanes(phys), width, 5);
  bench.source.set_mode(kTxAlign);
  bench.aligned_cycles = 0;
  bench.run(5);
  bench.aligned_cycles = 0;
  bench.run(20 * kAlignMarkerRows);
  check(bench.aligned_cycles == 0, "aligned on markers of the old epoch");
  check(bench.overflows == 0, "overflow on old-epoch markers");

  // Then the transmitter switches to a map with the spare in it
  const uint64_t mask = lowest_lanes(phys) & ~(1ull << (width / 2));
  bench.set_rx_map(mask, width, 5);
  bench.source.model.set_map(mask, width, 5);
  bench.source.set_mode(kTxAlign);
  check(source_align(bench), "no alignment on the new epoch");
  bench.top->rx_mode = kRxActive;
  bench.run(10);
  const int ok_before = bench.flits_ok;
  source_active(bench, 10);
  check(bench.flits_ok - ok_before == 10, "%d of 10 flits on the new epoch", bench.flits_ok - ok_before);
  bench.check_all_delivered();
}

// PHY pins to the first beat of a flit at zero skew
template <class Top>
void test_latency(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  bench.set_source_map(lowest_lanes(phys), bench.cfg.lanes, 1);
  bench.set_rx_map(lowest_lanes(phys), bench.cfg.lanes, 1);
  bench.set_skew(std::vector<int>(phys, 0));
  bench.top->rx_mode = kRxActive;
  check(source_align(bench), "no alignment");
  bench.run(40);
  bench.watch_first_data = true;
  bench.first_beat_cycle = 0;
  source_active(bench, 4);
  const long latency = long(bench.first_beat_cycle) - long(bench.first_data_cycle);
  std::printf("pins to first beat: %ld cycles\n", latency);
  check(latency == 4, "latency %ld cycles, budget 4", latency);
  bench.check_all_delivered();
}

// TESTS, DISTRIBUTOR INTO DESKEW
// After a flush, a flit the distributor took before the receiver realigned may be lost.
template <class Top>
bool loop_bring_up(Bench<Top>& bench, uint64_t mask, int width, unsigned epoch, bool train,
                   bool after_flush = false) {
  bench.set_tx_map(mask, width, epoch);
  bench.set_rx_map(mask, width, epoch);
  bench.run(4);
  if (train) {
    bench.top->tx_mode = kTxPrbs;
    bench.top->rx_mode = kRxTrain;
    bench.run(120);
    for (int p = 0; p < bench.cfg.phys; ++p)
      check(get_bit(bench.top->prbs_locked, p), "lane %d not locked in TRAIN", p);
    const std::vector<int> base = bench.prbs_err;
    bench.run(200);
    for (int p = 0; p < bench.cfg.phys; ++p)
      check(bench.prbs_err[p] == base[p], "lane %d: PRBS errors in TRAIN", p);
  }
  bench.top->tx_mode = kTxAlign;
  bench.top->rx_mode = kRxAlign;
  bench.run(4);
  if (!bench.run_until([&] { return bool(bench.top->aligned); }, 600)) {
    error("loopback: no alignment at width %d", width);
    return false;
  }
  check(bench.top->tx_epoch_applied == epoch, "epoch %d applied", int(bench.top->tx_epoch_applied));
  if (after_flush) bench.allow_loss();
  bench.top->rx_mode = kRxActive;
  bench.run(int(bench.rng() % 50));
  bench.top->tx_mode = kTxActive;
  bench.run(4);
  check(bench.top->tx_mode_applied == kTxActive, "ACTIVE not applied");
  return true;
}

template <class Top>
void loop_traffic(Bench<Top>& bench, int cycles, int marker_requests) {
  const int start_ok = bench.flits_ok;
  for (int k = 0; k < marker_requests; ++k) {
    bench.run(cycles / (marker_requests + 1));
    const int seen = bench.markers_seen;
    bench.top->marker_req = 1;
    bench.monitor.marker_req_pending = true;
    bench.monitor.marker_req_row = bench.monitor.rows;
    bench.cycle();
    bench.top->marker_req = 0;
    bench.run(40);
    check(bench.markers_seen > seen, "marker request: no marker row seen");
    check(!bench.monitor.marker_req_pending, "marker request: no marker row sent");
  }
  bench.run(cycles / (marker_requests + 1));
  check(bench.flits_ok > start_ok, "no flits delivered");
}

template <class Top>
void test_loopback(Bench<Top>& bench, int width) {
  const int phys = bench.cfg.phys;
  bench.loopback = true;
  bench.monitor.rx_ready = true;
  bench.monitor.rx_map_epoch = 6;
  bench.top->rx_ready = 1;
  bench.top->rx_map_epoch = 6;
  bench.set_skew(random_skew(phys, bench.rng, kSkewMax));
  uint64_t mask = lowest_lanes(phys);
  if (width < bench.cfg.lanes || bench.cfg.lanes == 8) mask &= ~(1ull << (bench.rng() % width));
  unsigned epoch = 1;
  loop_bring_up(bench, mask, width, epoch, true);
  bench.upstream_enable = true;
  loop_traffic(bench, 1500, 3);

  // Flush in mid-flit at both ends, then realign
  bench.run_until([&] { return bench.top->in_valid && bench.top->in_ready && !bench.top->in_last; }, 50);
  // The flit cut at the receiver is completed with zero beats, so it fails its CRC.
  bench.top->tx_flush = 1;
  bench.top->rx_flush = 1;
  bench.upstream_enable = false;
  bench.allow_corrupt = true;
  bench.allow_loss();
  bench.cycle();
  bench.top->tx_flush = 0;
  bench.top->rx_flush = 0;
  bench.monitor.flush();
  bench.set_skew(random_skew(phys, bench.rng, kSkewMax));
  loop_bring_up(bench, mask, width, ++epoch, false, true);

  // The flush restarts the PRBS outside the map, which the checkers see as a jump.
  std::fill(bench.prbs_err.begin(), bench.prbs_err.end(), 0);
  check(bench.flits_bad_crc <= 1, "%d flits with a bad CRC at the flush", bench.flits_bad_crc);
  bench.allow_corrupt = false;
  bench.upstream_enable = true;
  loop_traffic(bench, 1500, 2);

  // Width changes through ALIGN with a new epoch
  for (int next : {32, 16, 8}) {
    if (next > bench.cfg.lanes || next == width) continue;
    bench.upstream_enable = false;
    bench.run(60);
    uint64_t next_mask = lowest_lanes(phys) & ~(1ull << (bench.rng() % next));
    loop_bring_up(bench, next_mask, next, ++epoch, false);
    bench.upstream_enable = true;
    loop_traffic(bench, 800, 1);
  }

  // Long run past a periodic marker row at full load
  bench.gap_max = 0;
  bench.run(kMarkerRows + 600);
  bench.upstream_enable = false;
  bench.run(100);
  check(bench.monitor.periodic_markers > 0, "no periodic marker row in %llu rows",
        (unsigned long long)bench.monitor.rows);
  check(bench.misaligns == 0, "misaligned in loopback");
  check(bench.overflows == 0, "overflow in loopback");
  for (int p = 0; p < phys; ++p) {
    check(bench.prbs_err[p] == 0, "lane %d: %d PRBS errors", p, bench.prbs_err[p]);
    check(bench.marker_err[p] == 0, "lane %d: %d marker errors", p, bench.marker_err[p]);
  }
  bench.check_all_delivered();
  std::printf("flits exact %d, monitor rows %llu, marker rows %llu, periodic %llu\n",
              bench.flits_ok, (unsigned long long)bench.monitor.rows,
              (unsigned long long)bench.monitor.marker_rows,
              (unsigned long long)bench.monitor.periodic_markers);
}

// Leaving ACTIVE under full load: the flits offered meanwhile are dropped, never striped,
// and traffic resumes with whole flits on the return to ACTIVE. As the replay engine does,
// the source finishes its flit and stops before the distributor is back in ACTIVE.
template <class Top>
void test_drop_outside_active(Bench<Top>& bench) {
  const int phys = bench.cfg.phys;
  bench.loopback = true;
  bench.monitor.rx_ready = true;
  bench.monitor.rx_map_epoch = 3;
  bench.top->rx_ready = 1;
  bench.top->rx_map_epoch = 3;
  bench.set_skew(random_skew(phys, bench.rng, kSkewMax));
  loop_bring_up(bench, lowest_lanes(phys), bench.cfg.lanes, 1, true);
  bench.gap_max = 0;
  bench.upstream_enable = true;

  int delivered = bench.flits_ok;
  for (int round = 0; round < 4; ++round) {
    bench.run(200 + int(bench.rng() % 100));
    check(bench.flits_ok > delivered, "round %d: no flits delivered in ACTIVE", round);
    bench.top->tx_mode = kTxAlign;
    bench.run(100 + int(bench.rng() % 100));
    bench.upstream_enable = false;
    bench.run(20);
    delivered = bench.flits_ok;
    bench.top->tx_mode = kTxActive;
    bench.run(4);
    bench.upstream_enable = true;
  }
  bench.run(300);
  bench.upstream_enable = false;
  bench.run(100);

  std::printf("flits delivered %d, dropped %d\n", bench.flits_ok, bench.dropped_flits);
  check(bench.dropped_flits >= 4, "%d flits dropped outside ACTIVE", bench.dropped_flits);
  check(bench.misaligns == 0 && bench.overflows == 0, "misaligned or overflow");
  for (int p = 0; p < phys; ++p)
    check(bench.marker_err[p] == 0, "lane %d: %d marker errors", p, bench.marker_err[p]);
  bench.check_all_delivered();
}

// DISPATCH
template <class Top>
bool run_test(const std::string& name, const Config& cfg, uint64_t seed, VerilatedContext* context) {
  Bench<Top> bench(cfg, seed, context);
  const int full = cfg.lanes;
  if (name == "skew_sweep") test_skew_sweep(bench, full);
  else if (name == "skew_sweep_x16") test_skew_sweep(bench, 16);
  else if (name == "skew_sweep_x8") test_skew_sweep(bench, 8);
  else if (name == "skew_overflow") test_skew_overflow(bench);
  else if (name == "overflow_blame") test_overflow_blame(bench);
  else if (name == "slip_insert") test_slip(bench, 0);
  else if (name == "slip_delete") test_slip(bench, 1);
  else if (name == "slip_valid_drop") test_slip(bench, 2);
  else if (name == "marker_error") test_marker_error(bench);
  else if (name == "majority") test_majority(bench, full);
  else if (name == "majority_x8") test_majority(bench, 8);
  else if (name == "prbs_train") test_prbs_train(bench);
  else if (name == "hot_redundant") test_hot_redundant(bench);
  else if (name == "spare_skip") test_spare_skip(bench);
  else if (name == "spare_lookalike") test_spare_lookalike(bench);
  else if (name == "spare_stuck") test_spare_stuck(bench);
  else if (name == "map_spare") test_map_spare(bench, full);
  else if (name == "map_spare_x16") test_map_spare(bench, 16);
  else if (name == "map_spare_x8") test_map_spare(bench, 8);
  else if (name == "epoch_change") test_epoch_change(bench);
  else if (name == "latency") test_latency(bench);
  else if (name == "loop") test_loopback(bench, full);
  else if (name == "loop_x16") test_loopback(bench, 16);
  else if (name == "loop_x8") test_loopback(bench, 8);
  else if (name == "drop_outside_active") test_drop_outside_active(bench);
  else return false;
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 1;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  bool small = false;
  const std::string suffix = "_small";
  if (test.size() > suffix.size() && test.compare(test.size() - suffix.size(), suffix.size(), suffix) == 0) {
    small = true;
    test = test.substr(0, test.size() - suffix.size());
  }
  if (small && (test.find("x16") != std::string::npos || test.find("x8") != std::string::npos)) {
    std::printf("ERROR: width variants run at the default configuration only\n");
    return 1;
  }
  std::printf("test %s%s seed %llu\n", test.c_str(), small ? "_small" : "", (unsigned long long)seed);
  const bool known = small ? run_test<Vagd_align_small>(test, kSmallCfg, seed, context.get())
                           : run_test<Vagd_align_default>(test, kDefaultCfg, seed, context.get());
  if (!known) {
    std::printf("ERROR: unknown test %s\n", test.c_str());
    return 1;
  }
  if (g_errors != 0) {
    std::printf("TEST FAILED: %d errors\n", g_errors);
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
