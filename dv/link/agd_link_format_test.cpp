#include <cstdio>
#include <cstring>
#include <functional>
#include <random>
#include <vector>
#include <zlib.h>

#include "../coverage/agd_coverage.h"
#include "Vagd_link_pkg_vectors.h"
#include "agd_link_check.h"
#include "agd_link_config.h"
#include "agd_link_format.h"
#include "agd_link_model.h"
#include "agd_link_monitor.h"
#include "agd_link_report.h"
#include "verilated.h"

using namespace agd;

namespace {

int failures = 0;

void expect(bool condition, const char* what) {
  if (!condition) {
    failures++;
    std::printf("FAIL %s\n", what);
  }
}

// Byte-wise CRC-8, polynomial 0x07, as a second implementation
uint8_t crc8_bytes(const uint8_t* data, size_t length) {
  uint8_t crc = 0;
  for (size_t i = 0; i < length; i++) {
    crc ^= data[i];
    for (int b = 0; b < 8; b++) crc = (crc & 0x80) ? static_cast<uint8_t>((crc << 1) ^ 0x07) : static_cast<uint8_t>(crc << 1);
  }
  return crc;
}

// LANE ENCODER
// Builds the words a transmitter puts on its pins, from the formats alone.
class Encoder {
 public:
  explicit Encoder(int lanes) : lanes_(lanes), pattern_(lanes) {
    for (int p = 0; p < lanes_; p++) pattern_[p].load(prbs_seed(p));
  }

  void set_map(uint64_t mask, int width, int epoch) {
    map_ = LaneMap{};
    map_.mask = 0;
    map_.width = width;
    map_.epoch = epoch;
    int logical = 0;
    for (int p = 0; p < lanes_ && logical < width; p++) {
      if ((mask >> p) & 1u) {
        map_.phys[logical++] = p;
        map_.mask |= 1ull << p;
      }
    }
  }

  void prbs_rows(int count) {
    for (int r = 0; r < count; r++) {
      std::vector<uint32_t> row(lanes_);
      for (int p = 0; p < lanes_; p++) row[p] = pattern_[p].next_word();
      rows.push_back(row);
    }
  }

  void marker_row(int rx_epoch, bool rx_ready, int bad_lane = -1, int bad_epoch = -1) {
    std::vector<uint32_t> row(lanes_);
    for (int p = 0; p < lanes_; p++) row[p] = Marker::encode(p, true, map_.epoch, rx_epoch, rx_ready);
    for (int l = 0; l < map_.width; l++) {
      int epoch = l == bad_lane ? bad_epoch : map_.epoch;
      row[map_.phys[l]] = Marker::encode(l, false, epoch, rx_epoch, rx_ready);
      scrambler_[l].load(prbs_seed(l));
    }
    rows.push_back(row);
  }

  void data_row(const uint32_t* words) {
    std::vector<uint32_t> row(lanes_);
    for (int p = 0; p < lanes_; p++) {
      if (!map_.contains(p)) row[p] = pattern_[p].next_word();
    }
    for (int l = 0; l < map_.width; l++) row[map_.phys[l]] = words[l] ^ scrambler_[l].next_word();
    rows.push_back(row);
  }

  void flit(const Flit& flit) {
    for (int r = 0; r < kFlitWords / map_.width; r++) data_row(&flit[r * map_.width]);
  }

  void align_rows(int count) {
    std::vector<uint32_t> zero(32, 0);
    for (int r = 0; r < count; r++) data_row(zero.data());
  }

  std::vector<std::vector<uint32_t>> rows;

 private:
  int lanes_;
  LaneMap map_;
  std::array<Prbs31, 32> scrambler_{};
  std::vector<Prbs31> pattern_;
};

Flit random_flit(std::mt19937_64& rng, int seq, bool idle) {
  Flit flit{};
  Trailer trailer;
  trailer.used_slots = idle ? 0 : 1 + static_cast<int>(rng() % 15);
  for (int k = 0; k < trailer.used_slots; k++) {
    trailer.slot_vc[k] = static_cast<int>(rng() % 8);
    for (int w = 0; w < 4; w++) flit[4 * k + w] = static_cast<uint32_t>(rng());
  }
  trailer.seq = idle ? 0 : seq;
  trailer.ack_seq = static_cast<int>(rng() % 1024);
  trailer.credit_vc = static_cast<int>(rng() % 8);
  trailer.credit_count = static_cast<int>(rng() % 4096);
  trailer.rx_ready = true;
  trailer.encode(flit);
  flit_seal(flit);
  return flit;
}

// CHECKS
void check_crc() {
  const char* text = "123456789";
  expect(crc32(0L, reinterpret_cast<const Bytef*>(text), 9) == 0xCBF43926u, "zlib crc32 check value");
  expect(crc8_bytes(reinterpret_cast<const uint8_t*>(text), 9) == 0xF4, "CRC-8 check value");

  std::mt19937_64 rng(7);
  for (int i = 0; i < 10000; i++) {
    uint32_t value = static_cast<uint32_t>(rng()) & 0x00ffffffu;
    uint8_t bytes[3] = {static_cast<uint8_t>(value >> 16), static_cast<uint8_t>(value >> 8), static_cast<uint8_t>(value)};
    if (crc8(value, 24) != crc8_bytes(bytes, 3)) {
      expect(false, "crc8 over 24 bits against the byte-wise CRC-8");
      break;
    }
  }
}

void check_prbs() {
  std::mt19937_64 rng(11);
  for (int trial = 0; trial < 64; trial++) {
    uint32_t seed = trial < 40 ? prbs_seed(trial) : static_cast<uint32_t>(rng()) & 0x7fffffffu;
    if (seed == 0) seed = 1;
    Prbs31 parallel;
    Prbs31 serial;
    parallel.load(seed);
    serial.load(seed);

    // The stream is the seed's 31 bits followed by the generated words
    std::vector<uint8_t> bits;
    for (int i = 0; i < 31; i++) bits.push_back((seed >> i) & 1u);
    uint32_t previous = 0;
    for (int w = 0; w < 200; w++) {
      uint32_t word = parallel.next_word();
      if (word != serial.next_word()) {
        expect(false, "word-parallel PRBS31 against bit-serial");
        return;
      }
      for (int i = 0; i < 32; i++) bits.push_back((word >> i) & 1u);
      if (w > 0 && !prbs_continues(previous, word)) {
        expect(false, "prbs_continues on consecutive words");
        return;
      }
      if (w > 0 && prbs_continues(previous, word ^ (1u << (rng() % 32)))) {
        expect(false, "prbs_continues misses a bit error");
        return;
      }
      previous = word;
    }
    for (size_t n = 31; n < bits.size(); n++) {
      if (bits[n] != (bits[n - 31] ^ bits[n - 28])) {
        expect(false, "b[n] = b[n-31] ^ b[n-28] over the generated stream");
        return;
      }
    }
  }
}

void check_package(VerilatedContext& context) {
  Vagd_link_pkg_vectors vectors(&context);
  std::mt19937_64 rng(13);

  for (int lane = 0; lane < 64; lane++) {
    vectors.lane = lane;
    vectors.eval();
    if (vectors.seed != prbs_seed(lane)) {
      std::printf("lane %d seed %08x package %08x\n", lane, prbs_seed(lane), vectors.seed);
      expect(false, "prbs_seed against agd_prbs_seed");
    }
  }

  for (int i = 0; i < 5000; i++) {
    int lane = static_cast<int>(rng() % 64);
    bool spare = rng() & 1u;
    int tx_epoch = static_cast<int>(rng() % 16);
    int rx_epoch = static_cast<int>(rng() % 16);
    bool rx_ready = rng() & 1u;
    uint32_t data = static_cast<uint32_t>(rng()) & 0x00ffffffu;
    uint32_t probe = (i % 3 == 0) ? static_cast<uint32_t>(rng())
                                  : Marker::encode(lane, spare, tx_epoch, rx_epoch, rx_ready) ^ (i % 3 == 1 ? 0 : 1u << (rng() % 32));
    vectors.lane = lane;
    vectors.spare = spare;
    vectors.tx_epoch = tx_epoch;
    vectors.rx_epoch = rx_epoch;
    vectors.rx_ready = rx_ready;
    vectors.crc_data = data;
    vectors.marker_in = probe;
    vectors.eval();
    if (vectors.crc != crc8(data, 24)) {
      expect(false, "crc8 against agd_crc8");
      break;
    }
    uint32_t word = Marker::encode(lane, spare, tx_epoch, rx_epoch, rx_ready);
    Marker decoded = Marker::decode(word);
    if (vectors.marker != word || !decoded.ok() || decoded.lane != lane || decoded.spare != spare ||
        decoded.tx_epoch != tx_epoch || decoded.rx_epoch != rx_epoch || decoded.rx_ready != rx_ready) {
      expect(false, "marker encode and decode against agd_marker_make");
      break;
    }
    if (static_cast<bool>(vectors.marker_good) != marker_ok(probe)) {
      expect(false, "marker_ok against agd_marker_ok");
      break;
    }
  }

  for (int i = 0; i < 2000; i++) {
    Flit flit{};
    for (auto& word : flit) word = static_cast<uint32_t>(rng());
    for (int w = 0; w < 4; w++) vectors.trailer_in[w] = flit[60 + w];
    vectors.eval();
    Trailer trailer = Trailer::decode(flit);
    uint64_t slot_vc = 0;
    for (int k = 0; k < kMsgSlots; k++) slot_vc |= static_cast<uint64_t>(trailer.slot_vc[k]) << (3 * k);
    uint32_t flags = (static_cast<uint32_t>(trailer.used_slots) << 24) | (static_cast<uint32_t>(trailer.credit_vc) << 20) |
                     (static_cast<uint32_t>(trailer.rx_epoch) << 16) | (static_cast<uint32_t>(trailer.cfg_epoch) << 12) |
                     (static_cast<uint32_t>(trailer.nak) << 4) | (static_cast<uint32_t>(trailer.rx_ready) << 3) |
                     (static_cast<uint32_t>(trailer.marker_req) << 2) | (static_cast<uint32_t>(trailer.seq_empty) << 1) |
                     static_cast<uint32_t>(trailer.reserved == 0);
    if (vectors.trailer_seq != static_cast<uint32_t>(trailer.seq) ||
        vectors.trailer_ack != static_cast<uint32_t>(trailer.ack_seq) ||
        vectors.trailer_credit != static_cast<uint32_t>(trailer.credit_count) || vectors.trailer_slot_vc != slot_vc ||
        vectors.trailer_flags != flags) {
      expect(false, "trailer decode against agd_trailer_t");
      break;
    }
    Flit copy{};
    trailer.encode(copy);
    for (int w = 60; w < 64; w++) {
      if (copy[w] != flit[w]) {
        expect(false, "trailer encode round trip");
        return;
      }
    }
  }
  vectors.final();
  agd_coverage_save(&context);
}

// Feeds encoded rows through a monitor and compares the flits it frames
void check_monitor(const LinkConfig& config, int width, uint64_t mask, const char* what) {
  const int lanes = config.phys_lanes();
  Report report;
  report.quiet = true;
  LaneMonitor monitor(0, lanes, config.num_lanes, report);
  std::vector<Flit> seen;
  int markers = 0;
  monitor.on_flit.push_back([&seen](const FlitSeen& flit) { seen.push_back(flit.flit); });
  monitor.on_marker.push_back([&markers](const MarkerRow&) { markers++; });

  std::mt19937_64 rng(width * 31 + 5);
  Encoder encoder(lanes);
  std::vector<Flit> sent;
  encoder.prbs_rows(300);

  for (int session = 0; session < 2; session++) {
    encoder.set_map(mask, width, 3 + session);
    for (int m = 0; m < 4; m++) {
      encoder.marker_row(1, session == 0);
      encoder.align_rows(31);
    }
    encoder.marker_row(1, true);
    encoder.align_rows(7);
    int seq = 0;
    for (int f = 0; f < 120; f++) {
      if (f % 37 == 36) encoder.marker_row(2, true);
      Flit flit = random_flit(rng, seq, rng() % 3 == 0);
      if (Trailer::decode(flit).used_slots) seq++;
      encoder.flit(flit);
      sent.push_back(flit);
    }
    encoder.prbs_rows(200);
  }

  std::vector<uint8_t> valid_lanes(lanes, 1);
  const uint8_t* valid = valid_lanes.data();
  for (size_t r = 0; r < encoder.rows.size(); r++) monitor.step(r, encoder.rows[r].data(), valid, valid);

  bool same = seen.size() == sent.size();
  for (size_t i = 0; same && i < sent.size(); i++) same = seen[i] == sent[i];
  if (!same || report.errors() != 0) {
    std::printf("%s: %zu flits sent, %zu framed, %llu errors\n", what, sent.size(), seen.size(),
                static_cast<unsigned long long>(report.errors()));
  }
  expect(same && report.errors() == 0, what);

  // One flit with a bad CRC must be reported once
  Report bad_report;
  bad_report.silent = true;
  LaneMonitor bad_monitor(0, lanes, config.num_lanes, bad_report);
  Encoder bad(lanes);
  bad.set_map(mask, width, 1);
  bad.marker_row(0, true);
  for (int f = 0; f < 10; f++) {
    Flit flit = random_flit(rng, f, false);
    if (f == 6) flit[5] ^= 0x100;
    bad.flit(flit);
  }
  for (size_t r = 0; r < bad.rows.size(); r++) bad_monitor.step(r, bad.rows[r].data(), valid, valid);
  expect(bad_report.errors() == 1 && bad_monitor.crc_errors == 1, "a bad CRC at the pins is reported once");

  // A marker row that mixes epochs breaks the map
  Report mixed_report;
  mixed_report.silent = true;
  LaneMonitor mixed_monitor(0, lanes, config.num_lanes, mixed_report);
  Encoder mixed(lanes);
  mixed.set_map(mask, width, 1);
  mixed.marker_row(0, true, width - 1, 2);
  mixed.flit(random_flit(rng, 0, false));
  for (size_t r = 0; r < mixed.rows.size(); r++) mixed_monitor.step(r, mixed.rows[r].data(), valid, valid);
  expect(mixed_report.errors() >= 1 && mixed_monitor.flits == 0, "a marker row that mixes epochs is reported");
}

// CHECKER AND MODEL
// Flits and marker rows handed to a checker's listeners directly, so every check is seen to fire once
class CheckerRig {
 public:
  explicit CheckerRig(const LinkConfig& config)
      : depth(config.rx_buf_depth),
        monitor_a_(0, config.phys_lanes(), config.num_lanes, report),
        monitor_b_(1, config.phys_lanes(), config.num_lanes, report),
        checker_(report, config.rx_buf_depth, config.beat_slots(), 1024) {
    report.silent = true;
    report.quiet = true;
    checker_.attach(monitor_a_);
    checker_.attach(monitor_b_);
    freed[0].fill(depth);
    freed[1].fill(depth);
  }

  void marker(int end, int tx_epoch, bool rx_ready, int rx_epoch) {
    MarkerRow row;
    row.time = ++time_;
    row.end = end;
    row.consistent = true;
    row.map.width = 32;
    row.map.epoch = tx_epoch;
    row.rx_ready = rx_ready;
    row.rx_epoch = rx_epoch;
    for (auto& listener : monitor(end).on_marker) listener(row);
  }

  // An idle flit carries the sender's freed counts in slot 0; edit changes the flit before it is sealed
  void send(int end, int epoch, Trailer trailer, const std::vector<int>& slot_vcs,
            const std::function<void(Flit&)>& edit = nullptr, bool crc_ok = true) {
    FlitSeen seen;
    seen.time = ++time_;
    seen.end = end;
    seen.map.width = 32;
    seen.map.epoch = epoch;
    trailer.used_slots = static_cast<int>(slot_vcs.size());
    for (size_t k = 0; k < slot_vcs.size(); k++) {
      trailer.slot_vc[k] = slot_vcs[k];
      seen.flit[4 * k] = static_cast<uint32_t>(k + 1);
    }
    trailer.encode(seen.flit);
    if (!trailer.sequenced()) set_idle_counts(seen.flit, freed[end]);
    if (edit) edit(seen.flit);
    flit_seal(seen.flit);
    seen.trailer = Trailer::decode(seen.flit);
    seen.crc_ok = crc_ok;
    for (auto& listener : monitor(end).on_flit) listener(seen);
  }

  static Trailer trailer(int end, int seq, int ack, int credit_vc, int credit_count) {
    Trailer t;
    t.seq = seq;
    t.ack_seq = ack;
    t.credit_vc = credit_vc;
    t.credit_count = credit_count;
    t.rx_ready = true;
    t.rx_epoch = end == 0 ? 2 : 1;
    return t;
  }

  uint64_t errors() const { return report.errors(); }

  Report report;
  const int depth;
  std::array<CreditCounts, 2> freed{};

 private:
  LaneMonitor& monitor(int end) { return end ? monitor_b_ : monitor_a_; }

  LaneMonitor monitor_a_;
  LaneMonitor monitor_b_;
  LinkChecker checker_;
  uint64_t time_ = 0;
};

void check_checker(const LinkConfig& config) {
  CheckerRig rig(config);
  const int depth = rig.depth;
  auto trailer = CheckerRig::trailer;
  std::vector<int> mixed = {kVcStream, kVcStream, kVcStream, kVcStream, kVcStream, kVcCohReq,
                            kVcStream, kVcStream, kVcStream, kVcStream, kVcStream, kVcCohSnp};

  rig.freed[1][kVcCohReq] = 1;
  rig.marker(1, 2, true, 1);
  rig.marker(0, 1, true, 2);
  rig.send(1, 2, trailer(1, 0, 1023, kVcStream, depth), {});
  rig.send(1, 2, trailer(1, 0, 1023, kVcCohReq, 1), {});
  rig.send(1, 2, trailer(1, 0, 1023, kVcCohSnp, depth), {});
  rig.send(0, 1, trailer(0, 0, 1023, kVcStream, depth), mixed);
  rig.send(1, 2, trailer(1, 0, 0, kVcStream, depth), {});
  expect(rig.errors() == 0, "checker passes a clean exchange");

  rig.send(0, 3, trailer(0, 1, 1023, kVcStream, depth), {kVcCohSnp});
  expect(rig.errors() == 1, "checker flags a flit under an epoch the far receiver does not hold");
  rig.send(1, 2, trailer(1, 0, 5, kVcStream, depth), {});
  expect(rig.errors() == 2, "checker flags an ACK beyond the newest seq sent");
  rig.send(0, 1, trailer(0, 2, 1023, kVcStream, depth), {kVcCohReq});
  expect(rig.errors() == 3, "checker flags messages past the advertised credit");
  rig.send(0, 1, trailer(0, 7, 1023, kVcStream, depth), {kVcCohSnp});
  expect(rig.errors() == 4, "checker flags a seq out of order");
  rig.send(0, 1, trailer(0, 1, 1023, kVcStream, depth), {kVcCohRsp});
  expect(rig.errors() == 5, "checker flags a replay that differs from the first transmission");
  rig.send(0, 1, trailer(0, 3, 1023, kVcStream, depth), {kVcCohSnp, kVcCohSnp});
  expect(rig.errors() == 6, "checker flags two messages of a VC ending in one beat");
  for (int vc : {kVcAxiReq, kVcAxiWr, kVcAxiRsp, kVcCohRsp, kVcCohData}) rig.send(1, 2, trailer(1, 0, 1, vc, depth), {});
  // A beat of two slots cannot hold six VCs, so the rule has nothing to catch at the small configuration
  rig.send(0, 1, trailer(0, 4, 1023, kVcStream, depth),
           {kVcCohSnp, kVcCohRsp, kVcAxiReq, kVcAxiRsp, kVcAxiWr, kVcCohData});
  uint64_t expected = config.beat_slots() >= 6 ? 7 : 6;
  expect(rig.errors() == expected, "checker flags six VCs in one beat, where a beat holds six slots");
  rig.send(0, 1, trailer(0, 5, 1023, kVcStream, depth), {});
  expect(rig.errors() == expected + 1, "checker flags an idle flit with a seq");
  rig.send(1, 2, trailer(1, 0, 1, kVcCohRsp, 4 + depth), {});
  expect(rig.errors() == expected + 2, "checker flags a count past consumed plus the buffer depth");
}

// Freed counts in slot 0 of idle flits
void check_idle_counts(const LinkConfig& config) {
  Flit layout{};
  CreditCounts counts{};
  counts[2] = 0xfff;
  counts[5] = 0x123;
  counts[7] = 0xabc;
  set_idle_counts(layout, counts);
  expect(layout[0] == 0xff000000u && layout[1] == 0x3000000fu && layout[2] == 0xabc00012u && layout[3] == 0 &&
             idle_counts(layout) == counts,
         "idle flit counts at bits [12v+11:12v] of slot 0");

  CheckerRig rig(config);
  const int depth = rig.depth;
  auto trailer = CheckerRig::trailer;
  int seq = 0;
  std::vector<int> two_streams = {kVcStream, kVcStream, kVcStream, kVcStream, kVcStream,
                                  kVcStream, kVcStream, kVcStream, kVcStream, kVcStream, kVcCohSnp};

  // The stream count of end 1 travels only in slot 0
  rig.freed[1][kVcCohRsp] = 1;
  rig.marker(1, 2, true, 1);
  rig.marker(0, 1, true, 2);
  rig.send(1, 2, trailer(1, 0, 1023, kVcCohReq, depth), {});
  rig.send(0, 1, trailer(0, seq++, 1023, kVcStream, depth), two_streams);
  expect(rig.errors() == 0, "checker takes the counts in slot 0 of an idle flit");

  rig.send(1, 2, trailer(1, 0, 1023, kVcCohReq, depth), {}, [](Flit& flit) { flit[3] = 0x10000u; });
  expect(rig.errors() == 1, "checker flags an idle flit with slot 0 bits 127:96 set");
  rig.send(1, 2, trailer(1, 0, 1023, kVcCohReq, depth), {}, [](Flit& flit) { flit[5] = 0x40u; });
  expect(rig.errors() == 2, "checker flags an idle flit with slot 1 not zero");
  Trailer empty = trailer(1, 0, 1023, kVcCohReq, depth);
  empty.seq_empty = true;
  rig.send(1, 2, empty, {}, [](Flit& flit) { flit[0] = 5u; });
  expect(rig.errors() == 3, "checker flags a sequenced empty flit with slot 0 not zero");

  // Counts of a flit with a bad CRC are never taken
  rig.send(0, 1, trailer(0, seq++, 1023, kVcStream, depth), {kVcCohRsp});
  rig.freed[1][kVcCohRsp] = 3;
  rig.send(1, 2, trailer(1, 0, 1023, kVcCohReq, depth), {}, nullptr, false);
  rig.send(0, 1, trailer(0, seq++, 1023, kVcStream, depth), {kVcCohRsp});
  expect(rig.errors() == 4, "checker ignores the idle counts of a flit with a bad CRC");
  rig.send(1, 2, trailer(1, 0, 1023, kVcCohReq, depth), {});
  rig.send(0, 1, trailer(0, seq++, 1023, kVcStream, depth), {kVcCohRsp});
  expect(rig.errors() == 4, "checker takes a later good idle count");

  // Slot 0 and the trailer of one flit: the newer count is kept, the older one is no error
  rig.freed[1][kVcStream] = depth + 2;
  rig.send(1, 2, trailer(1, 0, 1023, kVcStream, depth + 1), {});
  expect(rig.errors() == 4, "checker keeps the newer of the slot 0 and trailer counts of one flit");
  rig.freed[1][kVcStream] = depth + 1;
  rig.send(1, 2, trailer(1, 0, 1023, kVcCohReq, depth), {});
  expect(rig.errors() == 5, "checker flags an idle count that goes back");
  rig.freed[1][kVcStream] = depth + 2;

  rig.freed[1][kVcCohSnp] = 1 + depth + 1;
  rig.send(1, 2, trailer(1, 0, 1023, kVcCohReq, depth), {});
  expect(rig.errors() == 6, "checker flags an idle count past consumed plus the buffer depth");
}

void check_model() {
  auto message = [](uint32_t index) {
    Message m;
    m.vc = kVcCohReq;
    m.words[0] = index;
    m.words[1] = 0x30000000u;
    return m;
  };
  Report model_report;
  model_report.silent = true;
  RefModel model(model_report);
  for (uint32_t i = 0; i < 4; i++) model.accept(i, 0, message(i));
  model.deliver(10, 1, message(0));
  model.deliver(11, 1, message(1));
  expect(model_report.errors() == 0, "model passes in-order delivery");
  model.deliver(12, 1, message(1));
  expect(model_report.errors() == 1, "model flags a duplicate");

  Report loss_report;
  loss_report.silent = true;
  loss_report.quiet = true;
  RefModel lossy(loss_report);
  for (uint32_t i = 0; i < 3; i++) lossy.accept(i, 0, message(i));
  lossy.reset_event(5, 0, false);
  lossy.must_deliver(0, kVcCohReq, 0, 0);
  lossy.accept(6, 0, message(3));
  lossy.deliver(7, 1, message(0));
  lossy.deliver(8, 1, message(2));
  lossy.final_check(9);
  expect(loss_report.errors() == 1, "model allows loss across a reset but not after it");

  // A message lost at one reset is not revived by the acknowledgements of a later session
  Report stale_report;
  stale_report.silent = true;
  stale_report.quiet = true;
  RefModel stale(stale_report);
  for (uint32_t i = 0; i < 2; i++) stale.accept(i, 0, message(i));
  stale.reset_event(2, 0, false);
  stale.accept(3, 0, message(2));
  stale.session_up(4);
  stale.accept(5, 0, message(3));
  stale.reset_event(6, 1, false);
  stale.must_deliver(0, kVcCohReq, 2, 3);
  stale.deliver(7, 1, message(2));
  stale.final_check(8);
  expect(stale_report.errors() == 1, "model keeps a message lost at an earlier reset lossy");
  Report order_report;
  order_report.silent = true;
  RefModel ordered(order_report);
  for (uint32_t i = 0; i < 3; i++) ordered.accept(i, 0, message(i));
  ordered.deliver(4, 1, message(1));
  expect(order_report.errors() == 1, "model flags a lost message");
}

}  // namespace

int run_format_test(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);

  check_crc();
  check_prbs();
  check_package(context);
  check_monitor(kDefaultConfig, 32, 0x3ffffffffull, "monitor frames flits at x32");
  check_monitor(kDefaultConfig, 32, 0x3ffffffffull & ~(1ull << 5) & ~(1ull << 17),
                "monitor frames flits at x32 on the spares");
  check_monitor(kDefaultConfig, 16, 0x3ffffffffull & ~0x7ull, "monitor frames flits at x16");
  check_monitor(kDefaultConfig, 8, 0x0f0f0ull | (1ull << 33), "monitor frames flits at x8");
  check_monitor(kSmallConfig, 8, 0x0ffull, "monitor frames flits on the 9 lanes of the small configuration");
  check_monitor(kSmallConfig, 8, 0x1ffull & ~(1ull << 4), "monitor frames flits at x8 on the small spare");
  check_checker(kDefaultConfig);
  check_checker(kSmallConfig);
  check_idle_counts(kDefaultConfig);
  check_idle_counts(kSmallConfig);
  check_model();

  std::printf("%s format (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
