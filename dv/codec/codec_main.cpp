#include <zlib.h>

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vagd_codec_top.h"
#include "verilated.h"
#include "../coverage/agd_coverage.h"

namespace {

constexpr int kFlitBytes = 256;
constexpr int kCrcOffset = 252;

// CHECK COUNTING
int errors = 0;
long checks = 0;

void check(bool ok, const std::string& what) {
  ++checks;
  if (!ok) {
    ++errors;
    if (errors <= 20) std::printf("ERROR %s\n", what.c_str());
  }
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "%08x", value);
  return text;
}

// FLITS
struct Flit {
  uint8_t bytes[kFlitBytes];
  bool poison = false;
  bool repeat = false;  // poison repeat, the CRC XOR 0xFFFF0000
  int cut_from = -1;    // first beat the checker sees marked as cut
};

// Checker verdict on the last beat of a flit
enum class Verdict { kGood, kBad, kPoison, kRepeat, kCut };

const char* verdict_name(Verdict verdict) {
  switch (verdict) {
    case Verdict::kGood: return "good";
    case Verdict::kBad: return "bad";
    case Verdict::kPoison: return "poison";
    case Verdict::kRepeat: return "repeat";
    case Verdict::kCut: return "cut";
  }
  return "?";
}

uint32_t zlib_crc(const Flit& flit) {
  return static_cast<uint32_t>(crc32(0L, flit.bytes, kCrcOffset));
}

void put_crc(Flit& flit, uint32_t crc) {
  for (int i = 0; i < 4; ++i) flit.bytes[kCrcOffset + i] = static_cast<uint8_t>(crc >> (8 * i));
}

uint32_t get_crc(const Flit& flit) {
  uint32_t crc = 0;
  for (int i = 0; i < 4; ++i) crc |= static_cast<uint32_t>(flit.bytes[kCrcOffset + i]) << (8 * i);
  return crc;
}

Flit random_flit(std::mt19937_64& rng) {
  Flit flit;
  for (auto& byte : flit.bytes) byte = static_cast<uint8_t>(rng());
  return flit;
}

// Flit bit 8k+j is bit j of byte k, and beat b holds bits [BeatBits*b +: BeatBits].
void beat_to_words(const Flit& flit, int beat, int beat_words, uint32_t* words) {
  const uint8_t* base = flit.bytes + beat * beat_words * 4;
  for (int w = 0; w < beat_words; ++w) {
    words[w] = base[4 * w] | base[4 * w + 1] << 8 | base[4 * w + 2] << 16 |
               static_cast<uint32_t>(base[4 * w + 3]) << 24;
  }
}

void words_to_beat(const uint32_t* words, int beat, int beat_words, Flit& flit) {
  uint8_t* base = flit.bytes + beat * beat_words * 4;
  for (int w = 0; w < beat_words; ++w) {
    for (int i = 0; i < 4; ++i) base[4 * w + i] = static_cast<uint8_t>(words[w] >> (8 * i));
  }
}

// PRBS31 REFERENCE
// The sequence is b[n] = b[n-31] ^ b[n-28]. The state holds the last 31 bits with the
// oldest in bit 0, and a word takes the next 32 bits with the first in bit 0.
class Prbs31 {
 public:
  void load(uint32_t seed) {
    history_.clear();
    for (int i = 0; i < 31; ++i) history_.push_back((seed >> i) & 1);
  }

  uint32_t peek() const {
    std::deque<int> bits = history_;
    uint32_t word = 0;
    for (int k = 0; k < 32; ++k) {
      int bit = bits[bits.size() - 31] ^ bits[bits.size() - 28];
      bits.push_back(bit);
      word |= static_cast<uint32_t>(bit) << k;
    }
    return word;
  }

  uint32_t next() {
    uint32_t word = peek();
    for (int k = 0; k < 32; ++k) {
      history_.push_back((word >> k) & 1);
      history_.pop_front();
    }
    return word;
  }

 private:
  std::deque<int> history_;
};

uint32_t lane_seed_model(unsigned lane) {
  uint32_t seed = (0x2B5C3A17u ^ (lane * 0x01357B9Du)) & 0x7FFFFFFFu;
  return seed ? seed : 1;
}

// HARNESS
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), top_(new Vagd_codec_top{context}), rng_(seed) {}

  ~Bench() {
    top_->final();
    agd_coverage_save(context_);
  }

  Vagd_codec_top* top() { return top_.get(); }
  std::mt19937_64& rng() { return rng_; }
  uint64_t next() { return rng_(); }

  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  void settle() { top_->eval(); }

  // Inputs are set with the clock high; the next rising edge follows.
  void clock() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void reset() {
    Vagd_codec_top* t = top_.get();
    t->rst_n = 0;
    t->clk = 1;
    idle();
    for (int i = 0; i < 4; ++i) clock();
    t->rst_n = 1;
    clock();
  }

  void idle() {
    Vagd_codec_top* t = top_.get();
    t->gen_wide_flush = 0;
    t->gen_wide_in_valid = 0;
    t->gen_wide_in_poison = 0;
    t->gen_wide_in_repeat = 0;
    t->gen_wide_out_ready = 0;
    t->chk_wide_in_valid = 0;
    t->chk_wide_in_cut = 0;
    t->gen_narrow_flush = 0;
    t->gen_narrow_in_valid = 0;
    t->gen_narrow_in_poison = 0;
    t->gen_narrow_in_repeat = 0;
    t->gen_narrow_out_ready = 0;
    t->chk_narrow_in_valid = 0;
    t->chk_narrow_in_cut = 0;
    t->scr_load = 0;
    t->scr_advance = 0;
    t->lane_load = 0;
    t->lane_advance = 0;
    t->prbs_hold = 1;
    t->prbs_unlock = 0;
  }

  long cycle() const { return cycle_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vagd_codec_top> top_;
  std::mt19937_64 rng_;
  long cycle_ = 0;
};

// One CRC width: pointers to the generator and checker ports of that width
struct CrcPorts {
  const char* name;
  int beat_words;
  CData* gen_flush;
  CData* gen_in_valid;
  CData* gen_in_ready;
  uint32_t* gen_in_data;
  CData* gen_in_last;
  CData* gen_in_poison;
  CData* gen_in_repeat;
  CData* gen_out_valid;
  CData* gen_out_ready;
  uint32_t* gen_out_data;
  CData* gen_out_last;
  CData* gen_out_poison;
  CData* gen_held_beats;
  CData* chk_in_valid;
  uint32_t* chk_in_data;
  CData* chk_in_last;
  CData* chk_in_cut;
  CData* chk_out_valid;
  uint32_t* chk_out_data;
  CData* chk_out_last;
  CData* chk_out_crc_ok;
  CData* chk_out_crc_poison;
  CData* chk_out_crc_repeat;
  CData* chk_out_cut;

  int flit_beats() const { return kFlitBytes / (beat_words * 4); }
};

CrcPorts wide_ports(Vagd_codec_top* t) {
  return {"x32",
          32,
          &t->gen_wide_flush,
          &t->gen_wide_in_valid,
          &t->gen_wide_in_ready,
          t->gen_wide_in_data.data(),
          &t->gen_wide_in_last,
          &t->gen_wide_in_poison,
          &t->gen_wide_in_repeat,
          &t->gen_wide_out_valid,
          &t->gen_wide_out_ready,
          t->gen_wide_out_data.data(),
          &t->gen_wide_out_last,
          &t->gen_wide_out_poison,
          &t->gen_wide_held_beats,
          &t->chk_wide_in_valid,
          t->chk_wide_in_data.data(),
          &t->chk_wide_in_last,
          &t->chk_wide_in_cut,
          &t->chk_wide_out_valid,
          t->chk_wide_out_data.data(),
          &t->chk_wide_out_last,
          &t->chk_wide_out_crc_ok,
          &t->chk_wide_out_crc_poison,
          &t->chk_wide_out_crc_repeat,
          &t->chk_wide_out_cut};
}

CrcPorts narrow_ports(Vagd_codec_top* t) {
  return {"x8",
          8,
          &t->gen_narrow_flush,
          &t->gen_narrow_in_valid,
          &t->gen_narrow_in_ready,
          t->gen_narrow_in_data.data(),
          &t->gen_narrow_in_last,
          &t->gen_narrow_in_poison,
          &t->gen_narrow_in_repeat,
          &t->gen_narrow_out_valid,
          &t->gen_narrow_out_ready,
          t->gen_narrow_out_data.data(),
          &t->gen_narrow_out_last,
          &t->gen_narrow_out_poison,
          &t->gen_narrow_held_beats,
          &t->chk_narrow_in_valid,
          t->chk_narrow_in_data.data(),
          &t->chk_narrow_in_last,
          &t->chk_narrow_in_cut,
          &t->chk_narrow_out_valid,
          t->chk_narrow_out_data.data(),
          &t->chk_narrow_out_last,
          &t->chk_narrow_out_crc_ok,
          &t->chk_narrow_out_crc_poison,
          &t->chk_narrow_out_crc_repeat,
          &t->chk_narrow_out_cut};
}

// Receives checker output beats and compares them with the flits sent in
class CheckerMonitor {
 public:
  explicit CheckerMonitor(const CrcPorts& ports) : ports_(ports) {}

  void expect(const Flit& flit, bool ok) { expect(flit, ok ? Verdict::kGood : Verdict::kBad); }
  void expect(const Flit& flit, Verdict verdict) { expected_.push_back({flit, verdict}); }

  void sample() {
    const bool any_flag = *ports_.chk_out_crc_ok || *ports_.chk_out_crc_poison ||
                          *ports_.chk_out_crc_repeat || *ports_.chk_out_cut;
    if (!*ports_.chk_out_valid) {
      check(!any_flag, std::string(ports_.name) + " verdict without out_valid");
      return;
    }
    if (expected_.empty()) {
      check(false, std::string(ports_.name) + " checker beat without a flit");
      return;
    }
    const int beats = ports_.flit_beats();
    const bool last = beat_ == beats - 1;
    std::vector<uint32_t> words(ports_.beat_words);
    beat_to_words(expected_.front().flit, beat_, ports_.beat_words, words.data());
    check(std::memcmp(words.data(), ports_.chk_out_data, 4 * ports_.beat_words) == 0,
          std::string(ports_.name) + " checker data changed, flit " + std::to_string(flits_));
    check(*ports_.chk_out_last == last, std::string(ports_.name) + " checker out_last");
    if (last) {
      Verdict got = Verdict::kBad;
      int flags = *ports_.chk_out_crc_ok + *ports_.chk_out_crc_poison + *ports_.chk_out_crc_repeat +
                  *ports_.chk_out_cut;
      if (*ports_.chk_out_crc_ok) got = Verdict::kGood;
      if (*ports_.chk_out_crc_poison) got = Verdict::kPoison;
      if (*ports_.chk_out_crc_repeat) got = Verdict::kRepeat;
      if (*ports_.chk_out_cut) got = Verdict::kCut;
      check(flags <= 1 && got == expected_.front().verdict,
            std::string(ports_.name) + " verdict " + verdict_name(got) + " (" + std::to_string(flags) +
                " flags), expected " + verdict_name(expected_.front().verdict) + " on flit " +
                std::to_string(flits_) + " " + expected_.front().note);
      ++verdicts_[static_cast<int>(got)];
      if (got == Verdict::kGood) ++ok_count_;
      else ++bad_count_;
      expected_.pop_front();
      ++flits_;
      beat_ = 0;
    } else {
      check(!any_flag, std::string(ports_.name) + " verdict before the last beat");
      ++beat_;
    }
  }

  void set_note(const std::string& note) {
    if (!expected_.empty()) expected_.back().note = note;
  }

  bool empty() const { return expected_.empty(); }
  long ok_count() const { return ok_count_; }
  long bad_count() const { return bad_count_; }
  long verdicts(Verdict verdict) const { return verdicts_[static_cast<int>(verdict)]; }

 private:
  struct Expected {
    Flit flit;
    Verdict verdict;
    std::string note;
  };

  CrcPorts ports_;
  std::deque<Expected> expected_;
  int beat_ = 0;
  long flits_ = 0;
  long ok_count_ = 0;
  long bad_count_ = 0;
  long verdicts_[5] = {};
};

// TESTS: CRC GENERATOR
// Random flits go through the generator under random backpressure. Every output beat is
// compared with the input flit carrying zlib's CRC (inverted when poisoned, upper half inverted
// for a repeat), and the output is fed to the checker of the same width, some flits with their
// last beats marked as cut.
void test_crc_gen(Bench& bench, CrcPorts ports, int flit_count) {
  const int beats = ports.flit_beats();
  std::deque<Flit> to_send;
  std::deque<Flit> expected;
  CheckerMonitor monitor(ports);
  for (int i = 0; i < flit_count; ++i) {
    Flit flit = random_flit(bench.rng());
    flit.poison = bench.chance(10);
    flit.repeat = bench.chance(10);
    if (bench.chance(8)) flit.cut_from = static_cast<int>(bench.next() % static_cast<uint64_t>(beats));
    to_send.push_back(flit);
    Flit out = flit;
    uint32_t mask = flit.poison ? 0xFFFFFFFFu : flit.repeat ? 0xFFFF0000u : 0;
    put_crc(out, zlib_crc(flit) ^ mask);
    expected.push_back(out);
  }

  struct Phase {
    int in_percent;
    int out_percent;
  };
  const Phase phases[] = {{100, 100}, {80, 50}, {50, 90}, {100, 30}, {30, 100}, {90, 90}};
  int in_beat = 0;
  int out_beat = 0;
  int held = 0;  // beats taken in and not yet out
  long out_flits = 0;
  long poisoned = 0;
  long repeats = 0;
  long cuts = 0;
  long full_rate_cycles = 0;
  long full_rate_beats = 0;
  std::vector<uint32_t> words(ports.beat_words);

  for (long cycle = 0; (!expected.empty() || !monitor.empty()) && cycle < 200000; ++cycle) {
    const Phase& phase = phases[(cycle / 300) % 6];
    const bool full_rate = phase.in_percent == 100 && phase.out_percent == 100;

    // generator input
    bool in_valid = !to_send.empty() && bench.chance(phase.in_percent);
    *ports.gen_in_valid = in_valid;
    if (in_valid) {
      Flit junk = to_send.front();
      put_crc(junk, static_cast<uint32_t>(bench.next()));
      beat_to_words(junk, in_beat, ports.beat_words, ports.gen_in_data);
      *ports.gen_in_last = in_beat == beats - 1;
      *ports.gen_in_poison = to_send.front().poison;
      *ports.gen_in_repeat = to_send.front().repeat;
    }
    *ports.gen_out_ready = bench.chance(phase.out_percent);
    bench.settle();
    // Two stages: a beat is refused only while both are full and the output stalls.
    check(*ports.gen_held_beats == held, std::string(ports.name) + " held_beats " +
                                             std::to_string(*ports.gen_held_beats) + ", expected " +
                                             std::to_string(held));
    check(*ports.gen_in_ready == (held < 2 || *ports.gen_out_ready),
          std::string(ports.name) + " in_ready");

    // generator output
    bool out_fire = *ports.gen_out_valid && *ports.gen_out_ready;
    *ports.chk_in_valid = out_fire;
    if (out_fire) {
      check(!expected.empty(), std::string(ports.name) + " output beat without a flit");
      if (!expected.empty()) {
        beat_to_words(expected.front(), out_beat, ports.beat_words, words.data());
        bool same = std::memcmp(words.data(), ports.gen_out_data, 4 * ports.beat_words) == 0;
        std::string what = std::string(ports.name) + " flit " + std::to_string(out_flits) +
                           " beat " + std::to_string(out_beat);
        if (!same && out_beat == beats - 1) {
          Flit got = expected.front();
          words_to_beat(ports.gen_out_data, out_beat, ports.beat_words, got);
          what += " crc " + hex32(get_crc(got)) + ", zlib " + hex32(get_crc(expected.front()));
        }
        check(same, what);
        check(*ports.gen_out_last == (out_beat == beats - 1), what + " out_last");
        check(*ports.gen_out_poison == (out_beat == beats - 1 && expected.front().poison), what + " out_poison");
        std::memcpy(ports.chk_in_data, ports.gen_out_data, 4 * ports.beat_words);
        *ports.chk_in_last = *ports.gen_out_last;
        const Flit& sent = expected.front();
        *ports.chk_in_cut = sent.cut_from >= 0 && out_beat >= sent.cut_from;
        if (out_beat == 0) {
          Verdict verdict = sent.cut_from >= 0 ? Verdict::kCut
                            : sent.poison      ? Verdict::kPoison
                            : sent.repeat      ? Verdict::kRepeat
                                               : Verdict::kGood;
          monitor.expect(sent, verdict);
        }
        if (++out_beat == beats) {
          poisoned += sent.cut_from < 0 && sent.poison;
          repeats += sent.cut_from < 0 && !sent.poison && sent.repeat;
          cuts += sent.cut_from >= 0;
          expected.pop_front();
          out_beat = 0;
          ++out_flits;
        }
      }
    }
    if (full_rate && cycle % 300 >= 10 && to_send.size() > 2) {
      ++full_rate_cycles;
      full_rate_beats += out_fire;
    }
    monitor.sample();

    held += (in_valid && *ports.gen_in_ready) - out_fire;
    if (in_valid && *ports.gen_in_ready) {
      if (++in_beat == beats) {
        to_send.pop_front();
        in_beat = 0;
      }
    }
    bench.clock();
  }

  check(expected.empty() && monitor.empty(),
        std::string(ports.name) + " flits left: " + std::to_string(expected.size()));
  check(out_flits == flit_count && poisoned > 0,
        std::string(ports.name) + " flits out " + std::to_string(out_flits) + ", poisoned " +
            std::to_string(poisoned));
  check(monitor.verdicts(Verdict::kPoison) == poisoned && monitor.verdicts(Verdict::kRepeat) == repeats &&
            monitor.verdicts(Verdict::kCut) == cuts && monitor.verdicts(Verdict::kBad) == 0 &&
            repeats > 0 && cuts > 0,
        std::string(ports.name) + " checker saw " + std::to_string(monitor.verdicts(Verdict::kPoison)) +
            " poisoned, " + std::to_string(monitor.verdicts(Verdict::kRepeat)) + " repeats, " +
            std::to_string(monitor.verdicts(Verdict::kCut)) + " cut, sent " + std::to_string(poisoned) +
            ", " + std::to_string(repeats) + ", " + std::to_string(cuts));
  check(full_rate_cycles > 0 && full_rate_beats == full_rate_cycles,
        std::string(ports.name) + " full-rate phase moved " + std::to_string(full_rate_beats) +
            " beats in " + std::to_string(full_rate_cycles) + " cycles");
  *ports.chk_in_cut = 0;
  *ports.gen_in_repeat = 0;
  std::printf("%s: %ld flits, %ld poisoned, %ld repeats, %ld cut, %ld checks\n", ports.name, out_flits,
              poisoned, repeats, cuts, checks);
}

// TESTS: CRC GENERATOR FLUSH
// Some flits are cut after a random number of beats. The beats taken are let out and a flush
// follows, so the generator is empty but its running CRC is partway through a flit. Every flit
// sent whole must carry zlib's CRC of its own bytes, masked for a poison or a repeat.
void test_crc_gen_flush(Bench& bench, CrcPorts ports, int flit_count) {
  const int beats = ports.flit_beats();
  std::vector<uint32_t> words(ports.beat_words);
  long cuts = 0;
  long whole = 0;
  *ports.chk_in_valid = 0;

  for (int n = 0; n < flit_count; ++n) {
    Flit flit = random_flit(bench.rng());
    flit.poison = bench.chance(10);
    flit.repeat = bench.chance(10);
    const bool cut = bench.chance(40);
    const int send = cut ? 1 + static_cast<int>(bench.next() % (beats - 1)) : beats;
    Flit expected = flit;
    put_crc(expected, zlib_crc(flit) ^ (flit.poison ? 0xFFFFFFFFu : flit.repeat ? 0xFFFF0000u : 0));
    const std::string what = std::string(ports.name) + " flit " + std::to_string(n);

    int in_beat = 0;
    int out_beat = 0;
    for (int cycle = 0; out_beat < send && cycle < 1000; ++cycle) {
      bool in_valid = in_beat < send && bench.chance(70);
      *ports.gen_in_valid = in_valid;
      if (in_valid) {
        Flit junk = flit;
        put_crc(junk, static_cast<uint32_t>(bench.next()));
        beat_to_words(junk, in_beat, ports.beat_words, ports.gen_in_data);
        *ports.gen_in_last = in_beat == beats - 1;
        *ports.gen_in_poison = flit.poison;
        *ports.gen_in_repeat = flit.repeat;
      }
      *ports.gen_out_ready = bench.chance(70);
      bench.settle();
      if (*ports.gen_out_valid && *ports.gen_out_ready) {
        const bool last = out_beat == beats - 1;
        beat_to_words(expected, out_beat, ports.beat_words, words.data());
        std::string beat = what + " beat " + std::to_string(out_beat);
        if (std::memcmp(words.data(), ports.gen_out_data, 4 * ports.beat_words) != 0 && last) {
          Flit got = expected;
          words_to_beat(ports.gen_out_data, out_beat, ports.beat_words, got);
          beat += " crc " + hex32(get_crc(got)) + ", zlib " + hex32(get_crc(expected));
        }
        check(std::memcmp(words.data(), ports.gen_out_data, 4 * ports.beat_words) == 0, beat);
        check(*ports.gen_out_last == last, beat + " out_last");
        check(*ports.gen_out_poison == (last && flit.poison), beat + " out_poison");
        ++out_beat;
      }
      if (in_valid && *ports.gen_in_ready) ++in_beat;
      bench.clock();
    }
    check(out_beat == send, what + " sent " + std::to_string(out_beat) + " of " +
                                std::to_string(send) + " beats");

    if (cut) {
      *ports.gen_in_valid = 0;
      *ports.gen_out_ready = 0;
      *ports.gen_flush = 1;
      bench.clock();
      *ports.gen_flush = 0;
      bench.settle();
      check(!*ports.gen_out_valid, what + " out_valid after the flush");
      ++cuts;
    } else {
      ++whole;
    }
  }

  *ports.gen_in_valid = 0;
  check(cuts > 0 && whole > 0, std::string(ports.name) + " cut " + std::to_string(cuts) +
                                   " flits, sent " + std::to_string(whole) + " whole");
  std::printf("%s: %ld flits cut by a flush, %ld whole, %ld checks\n", ports.name, cuts, whole,
              checks);
}

// TESTS: RESET
// Both units see a valid beat in every cycle of a reset and in the first cycle after it. No
// output may be valid until the beat of that first cycle has passed the two stages.
void test_reset_valid(Bench& bench) {
  Vagd_codec_top* t = bench.top();
  std::vector<CrcPorts> all = {wide_ports(t), narrow_ports(t)};
  std::vector<int> beat(all.size(), 0);  // flit position, back to 0 by the reset

  auto drive = [&] {
    for (size_t k = 0; k < all.size(); ++k) {
      CrcPorts& ports = all[k];
      bool last = beat[k] == ports.flit_beats() - 1;
      *ports.gen_in_valid = 1;
      *ports.gen_in_last = last;
      *ports.gen_in_poison = 0;
      *ports.gen_out_ready = 1;
      *ports.chk_in_valid = 1;
      *ports.chk_in_last = last;
      for (int w = 0; w < ports.beat_words; ++w) {
        ports.gen_in_data[w] = static_cast<uint32_t>(bench.next());
        ports.chk_in_data[w] = static_cast<uint32_t>(bench.next());
      }
    }
  };
  auto step = [&] {
    bench.clock();
    for (size_t k = 0; k < all.size(); ++k) {
      if (t->rst_n) beat[k] = (beat[k] + 1) % all[k].flit_beats();
    }
  };
  auto expect_quiet = [&](const std::string& when) {
    bench.settle();
    for (const CrcPorts& ports : all) {
      check(!*ports.gen_out_valid, std::string(ports.name) + " generator out_valid " + when);
      check(!*ports.chk_out_valid, std::string(ports.name) + " checker out_valid " + when);
    }
  };
  auto expect_valid = [&](const std::string& what) {
    bench.settle();
    for (const CrcPorts& ports : all) {
      check(*ports.gen_out_valid && *ports.chk_out_valid, std::string(ports.name) + " " + what);
    }
  };

  // Beats flow before the reset, so every output register holds one.
  for (int i = 0; i < 4; ++i) {
    drive();
    step();
  }
  expect_valid("outputs not valid before the reset");

  t->rst_n = 0;
  std::fill(beat.begin(), beat.end(), 0);
  expect_quiet("as reset is asserted");
  for (int i = 0; i < 4; ++i) {
    drive();
    expect_quiet("in reset, cycle " + std::to_string(i));
    step();
  }

  t->rst_n = 1;
  drive();
  expect_quiet("in the first cycle after reset");
  step();
  drive();
  expect_quiet("after the first edge out of reset");
  step();
  expect_valid("beat of the first cycle after reset lost");
  bench.idle();
}

// TESTS: CRC CHECKER
// Good flits, flits with one bit flipped at every position of one flit, and flits with a
// random bit flipped, with random gaps between beats.
void test_crc_chk(Bench& bench, CrcPorts ports, int random_flits) {
  const int beats = ports.flit_beats();
  CheckerMonitor monitor(ports);
  std::deque<std::pair<Flit, std::string>> to_send;
  std::deque<bool> good;

  Flit base = random_flit(bench.rng());
  put_crc(base, zlib_crc(base));
  to_send.push_back({base, "good"});
  good.push_back(true);
  for (int bit = 0; bit < 8 * kFlitBytes; ++bit) {
    Flit flit = base;
    flit.bytes[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
    to_send.push_back({flit, "bit " + std::to_string(bit)});
    good.push_back(false);
  }
  for (int i = 0; i < random_flits; ++i) {
    Flit flit = random_flit(bench.rng());
    put_crc(flit, zlib_crc(flit));
    if (bench.chance(50)) {
      int bit = static_cast<int>(bench.next() % (8 * kFlitBytes));
      flit.bytes[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
      to_send.push_back({flit, "random bit " + std::to_string(bit)});
      good.push_back(false);
    } else {
      to_send.push_back({flit, "good"});
      good.push_back(true);
    }
  }
  const long total = static_cast<long>(to_send.size());
  long expected_good = 0;
  for (bool g : good) expected_good += g;

  int beat = 0;
  for (long cycle = 0; (!to_send.empty() || !monitor.empty()) && cycle < 500000; ++cycle) {
    bool valid = !to_send.empty() && bench.chance(85);
    *ports.chk_in_valid = valid;
    if (valid) {
      beat_to_words(to_send.front().first, beat, ports.beat_words, ports.chk_in_data);
      *ports.chk_in_last = beat == beats - 1;
    }
    if (valid && beat == 0) {
      monitor.expect(to_send.front().first, good.front());
      monitor.set_note(to_send.front().second);
    }
    bench.settle();
    monitor.sample();
    if (valid && ++beat == beats) {
      to_send.pop_front();
      good.pop_front();
      beat = 0;
    }
    bench.clock();
  }
  check(monitor.empty() && monitor.ok_count() + monitor.bad_count() == total,
        std::string(ports.name) + " checker flits " +
            std::to_string(monitor.ok_count() + monitor.bad_count()) + " of " +
            std::to_string(total));
  check(monitor.ok_count() == expected_good,
        std::string(ports.name) + " checker passed " + std::to_string(monitor.ok_count()) +
            ", expected " + std::to_string(expected_good));
  std::printf("%s: %ld flits, %ld good, %ld checks\n", ports.name, total, expected_good, checks);
}

// TESTS: WORKED EXAMPLES
struct Examples {
  std::vector<std::pair<Flit, uint32_t>> flits;
  struct Lane {
    unsigned lane;
    uint32_t seed;
    std::vector<uint32_t> words;
  };
  std::vector<Lane> lanes;
};

bool parse_hex_bytes(const std::string& text, uint8_t* bytes, int count) {
  if (static_cast<int>(text.size()) != 2 * count) return false;
  for (int i = 0; i < count; ++i) {
    bytes[i] = static_cast<uint8_t>(std::stoul(text.substr(2 * i, 2), nullptr, 16));
  }
  return true;
}

bool read_examples(const std::string& path, Examples& examples) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "flit") {
      std::string hex, label, crc;
      fields >> hex >> label >> crc;
      Flit flit;
      if (!parse_hex_bytes(hex, flit.bytes, kFlitBytes) || label != "crc") return false;
      examples.flits.push_back({flit, static_cast<uint32_t>(std::stoul(crc, nullptr, 16))});
    } else if (kind == "prbs") {
      Examples::Lane lane;
      std::string label, seed, word;
      fields >> lane.lane >> label >> seed;
      lane.seed = static_cast<uint32_t>(std::stoul(seed, nullptr, 16));
      fields >> label;
      while (fields >> word) lane.words.push_back(static_cast<uint32_t>(std::stoul(word, nullptr, 16)));
      examples.lanes.push_back(lane);
    } else {
      return false;
    }
  }
  return true;
}

void test_crc_examples(Bench& bench, const Examples& examples) {
  check(!examples.flits.empty(), "no example flits");
  for (const auto& [flit, crc] : examples.flits) {
    check(zlib_crc(flit) == crc, "example crc " + hex32(crc) + " is not zlib's " +
                                     hex32(zlib_crc(flit)));
    check(get_crc(flit) == crc, "example flit does not carry its crc " + hex32(crc));
  }

  for (auto make_ports : {wide_ports, narrow_ports}) {
    CrcPorts ports = make_ports(bench.top());
    const int beats = ports.flit_beats();
    CheckerMonitor monitor(ports);
    size_t in_flit = 0, out_flit = 0;
    int in_beat = 0, out_beat = 0;
    Flit got;
    for (long cycle = 0; (out_flit < examples.flits.size() || !monitor.empty()) && cycle < 1000;
         ++cycle) {
      bool valid = in_flit < examples.flits.size();
      *ports.gen_in_valid = valid;
      *ports.gen_out_ready = 1;
      if (valid) {
        Flit input = examples.flits[in_flit].first;
        put_crc(input, 0);
        input.poison = false;
        beat_to_words(input, in_beat, ports.beat_words, ports.gen_in_data);
        *ports.gen_in_last = in_beat == beats - 1;
        *ports.gen_in_poison = 0;
      }
      bench.settle();
      *ports.chk_in_valid = 0;
      if (*ports.gen_out_valid && out_flit < examples.flits.size()) {
        words_to_beat(ports.gen_out_data, out_beat, ports.beat_words, got);
        if (++out_beat == beats) {
          uint32_t crc = examples.flits[out_flit].second;
          check(get_crc(got) == crc, std::string(ports.name) + " example " +
                                         std::to_string(out_flit) + " crc " +
                                         hex32(get_crc(got)) + ", expected " + hex32(crc));
          ++out_flit;
          out_beat = 0;
        }
      }
      // checker runs on the example flits as given in the file
      if (in_flit < examples.flits.size() && valid) {
        *ports.chk_in_valid = 1;
        beat_to_words(examples.flits[in_flit].first, in_beat, ports.beat_words,
                      ports.chk_in_data);
        *ports.chk_in_last = in_beat == beats - 1;
        if (in_beat == 0) monitor.expect(examples.flits[in_flit].first, true);
      }
      bench.settle();
      monitor.sample();
      if (valid && *ports.gen_in_ready && ++in_beat == beats) {
        ++in_flit;
        in_beat = 0;
      }
      bench.clock();
    }
    *ports.gen_in_valid = 0;
    *ports.chk_in_valid = 0;
    check(out_flit == examples.flits.size() && monitor.ok_count() ==
                                                   static_cast<long>(examples.flits.size()),
          std::string(ports.name) + " examples done " + std::to_string(out_flit));
  }
}

// TESTS: SCRAMBLER
void test_scrambler_examples(Bench& bench, const Examples& examples) {
  Vagd_codec_top* t = bench.top();
  const unsigned lane_ids[] = {0, 1, 31};
  check(examples.lanes.size() == 3, "example file lists " + std::to_string(examples.lanes.size()) +
                                        " lanes");

  t->lane_load = 1;
  bench.settle();
  bench.clock();
  t->lane_load = 0;
  t->lane_advance = 1;
  std::vector<std::vector<uint32_t>> got(3);
  for (int w = 0; w < 4; ++w) {
    bench.settle();
    for (int l = 0; l < 3; ++l) got[l].push_back(t->lane_word[l]);
    bench.clock();
  }
  t->lane_advance = 0;

  for (const auto& lane : examples.lanes) {
    int index = -1;
    for (int l = 0; l < 3; ++l) {
      if (lane_ids[l] == lane.lane) index = l;
    }
    check(index >= 0, "example lane " + std::to_string(lane.lane) + " is not in the bench");
    if (index < 0) continue;
    // lane l of the packed seed port sits in bits [31*l +: 31]
    uint32_t rtl_seed = 0;
    for (int bit = 0; bit < 31; ++bit) {
      int position = 31 * index + bit;
      rtl_seed |= ((t->lane_seed[position / 32] >> (position % 32)) & 1u) << bit;
    }
    check(rtl_seed == lane.seed, "lane " + std::to_string(lane.lane) + " seed " +
                                     hex32(rtl_seed) + ", example " + hex32(lane.seed));
    check(lane_seed_model(lane.lane) == lane.seed,
          "lane " + std::to_string(lane.lane) + " model seed " +
              hex32(lane_seed_model(lane.lane)));
    Prbs31 model;
    model.load(lane.seed);
    for (size_t w = 0; w < lane.words.size(); ++w) {
      uint32_t expect = model.next();
      check(expect == lane.words[w], "lane " + std::to_string(lane.lane) + " model word " +
                                         std::to_string(w) + " " + hex32(expect) + ", example " +
                                         hex32(lane.words[w]));
      check(w < got[index].size() && got[index][w] == lane.words[w],
            "lane " + std::to_string(lane.lane) + " rtl word " + std::to_string(w) + " " +
                hex32(got[index][w]) + ", example " + hex32(lane.words[w]));
    }
  }
}

void test_scrambler_random(Bench& bench, long cycles) {
  Vagd_codec_top* t = bench.top();
  Prbs31 model;
  auto random_seed = [&]() {
    uint32_t seed = static_cast<uint32_t>(bench.next()) & 0x7FFFFFFFu;
    return seed ? seed : 1u;
  };

  uint32_t seed = random_seed();
  t->scr_load = 1;
  t->scr_seed = seed;
  t->scr_advance = 0;
  bench.settle();
  bench.clock();
  model.load(seed);

  long loads = 0, advances = 0;
  for (long cycle = 0; cycle < cycles; ++cycle) {
    bool load = bench.chance(3);
    bool advance = bench.chance(75);
    uint32_t data = static_cast<uint32_t>(bench.next());
    seed = random_seed();
    t->scr_load = load;
    t->scr_seed = seed;
    t->scr_advance = advance;
    t->scr_data_in = data;
    bench.settle();
    uint32_t expect = data ^ model.peek();
    check(t->scr_data_out == expect, "scrambler cycle " + std::to_string(cycle) + " out " +
                                         hex32(t->scr_data_out) + ", expected " + hex32(expect));
    if (load) {
      model.load(seed);
      ++loads;
    } else if (advance) {
      model.next();
      ++advances;
    }
    bench.clock();
  }
  check(loads > 10 && advances > 1000, "scrambler loads " + std::to_string(loads));
  std::printf("scrambler: %ld loads, %ld advances, %ld checks\n", loads, advances, checks);
}

// TESTS: PRBS CHECKER
// Outputs trail the input word by one cycle for the flag and by three for the count.
class PrbsDriver {
 public:
  explicit PrbsDriver(Bench& bench) : bench_(bench) {
    uint32_t seed = static_cast<uint32_t>(bench.next()) & 0x7FFFFFFFu;
    model_.load(seed ? seed : 1);
  }

  // send() takes the next stream word, with the bits of flip inverted
  void send(uint32_t flip = 0) { drive(model_.next() ^ flip, false); }
  void send_held(uint32_t word) { drive(word, true); }
  void send_raw(uint32_t word) { drive(word, false); }

  void flush(int cycles) {
    for (int i = 0; i < cycles; ++i) send_held(static_cast<uint32_t>(bench_.next()));
  }

  void unlock(bool on) { bench_.top()->prbs_unlock = on; }

  long error_words() const { return error_words_; }
  bool locked() { return bench_.top()->prbs_locked; }
  unsigned count() { return bench_.top()->prbs_error_count; }
  void clear_error_words() { error_words_ = 0; }

 private:
  void drive(uint32_t word, bool hold) {
    Vagd_codec_top* t = bench_.top();
    t->prbs_data = word;
    t->prbs_hold = hold;
    bench_.settle();
    error_words_ += t->prbs_error;
    bench_.clock();
  }

  Bench& bench_;
  Prbs31 model_;
  long error_words_ = 0;
};

void test_prbs_lock(Bench& bench) {
  PrbsDriver driver(bench);
  for (int i = 0; i < 100; ++i) driver.send_raw(static_cast<uint32_t>(bench.next()));
  check(!driver.locked(), "prbs checker locked on random data");

  int lock_words = -1;
  for (int i = 0; i < 40; ++i) {
    driver.send();
    if (lock_words < 0 && driver.locked()) lock_words = i + 1;
  }
  check(lock_words >= 8 && lock_words <= 11,
        "prbs checker locked after " + std::to_string(lock_words) + " words");

  driver.clear_error_words();
  for (int i = 0; i < 2000; ++i) {
    driver.send();
    if (!driver.locked()) {
      check(false, "prbs checker lost lock on a clean stream");
      break;
    }
  }
  driver.flush(4);
  check(driver.error_words() == 0 && driver.count() == 0,
        "clean stream gave " + std::to_string(driver.error_words()) + " error words, count " +
            std::to_string(driver.count()));

  int unlock_words = -1;
  for (int i = 0; i < 20; ++i) {
    driver.send_raw(static_cast<uint32_t>(bench.next()));
    if (unlock_words < 0 && !driver.locked()) unlock_words = i + 1;
  }
  check(unlock_words >= 8 && unlock_words <= 10,
        "prbs checker unlocked after " + std::to_string(unlock_words) + " bad words");
}

void test_prbs_errors(Bench& bench) {
  PrbsDriver driver(bench);
  for (int i = 0; i < 20; ++i) driver.send();
  check(driver.locked(), "prbs checker not locked");
  driver.clear_error_words();

  // isolated single-bit errors, at least two words apart, count three each
  long injected = 0;
  int quiet = 0;
  for (int i = 0; i < 3000; ++i) {
    if (quiet >= 2 && bench.chance(30)) {
      driver.send(1u << (bench.next() % 32));
      ++injected;
      quiet = 0;
    } else {
      driver.send();
      ++quiet;
    }
  }
  driver.flush(4);
  check(driver.locked(), "prbs checker lost lock on isolated errors");
  check(injected > 100 && driver.count() == 3 * injected,
        "prbs count " + std::to_string(driver.count()) + " for " + std::to_string(injected) +
            " injected bit errors");
  check(driver.error_words() >= injected && driver.error_words() <= 2 * injected,
        "prbs error words " + std::to_string(driver.error_words()) + " for " +
            std::to_string(injected) + " injected");

  // bursts until the count saturates
  for (int i = 0; i < 30000 && driver.count() != 0xFFFF; ++i) {
    driver.send(i % 3 == 0 ? static_cast<uint32_t>(bench.next()) : 0);
  }
  check(driver.count() == 0xFFFF, "prbs count did not saturate: " + std::to_string(driver.count()));
  for (int i = 0; i < 30; ++i) driver.send(i % 3 == 0 ? 0xFFFFFFFFu : 0);
  driver.flush(4);
  check(driver.count() == 0xFFFF, "prbs count wrapped: " + std::to_string(driver.count()));
}

void test_prbs_hold(Bench& bench) {
  PrbsDriver driver(bench);
  for (int i = 0; i < 20; ++i) driver.send();
  check(driver.locked(), "prbs checker not locked");
  driver.clear_error_words();

  long held = 0;
  for (int i = 0; i < 3000; ++i) {
    if (bench.chance(10)) {
      driver.send_held(static_cast<uint32_t>(bench.next()));
      ++held;
    } else {
      driver.send();
    }
  }
  driver.flush(4);
  check(held > 100 && driver.error_words() == 0 && driver.count() == 0 && driver.locked(),
        "held words gave " + std::to_string(driver.error_words()) + " error words, count " +
            std::to_string(driver.count()));

  // the same junk word without hold is an error
  driver.send_raw(0x12345678u ^ static_cast<uint32_t>(bench.next()));
  driver.flush(4);
  check(driver.error_words() > 0 && driver.count() > 0, "junk word without hold not flagged");
}

// Unlock drops the lock at once, with or without hold, and a clean stream locks again after
// exactly 8 words
void test_prbs_unlock(Bench& bench) {
  PrbsDriver driver(bench);
  for (int i = 0; i < 20; ++i) driver.send();
  check(driver.locked(), "prbs checker not locked");
  driver.clear_error_words();

  for (int round = 0; round < 40; ++round) {
    const int gap = 1 + static_cast<int>(bench.next() % 6);
    const bool held = bench.chance(50);
    driver.unlock(true);
    for (int i = 0; i < gap; ++i) {
      if (held) {
        driver.send_held(static_cast<uint32_t>(bench.next()));
      } else {
        driver.send();
      }
      check(!driver.locked(), "prbs checker locked during unlock, round " + std::to_string(round));
    }
    driver.unlock(false);

    int lock_words = -1;
    for (int i = 0; i < 20 && lock_words < 0; ++i) {
      driver.send();
      if (driver.locked()) lock_words = i + 1;
    }
    check(lock_words == 8, "prbs checker locked " + std::to_string(lock_words) +
                               " clean words after unlock, round " + std::to_string(round) +
                               (held ? " (held)" : ""));
    const int clean = static_cast<int>(bench.next() % 20);
    for (int i = 0; i < clean; ++i) driver.send();
  }
  driver.flush(4);
  check(driver.error_words() == 0 && driver.count() == 0,
        "clean stream with unlocks gave " + std::to_string(driver.error_words()) +
            " error words, count " + std::to_string(driver.count()));
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string test;
  const char* arg = context->commandArgsPlusMatch("test=");
  if (arg && *arg) test = std::string(arg).substr(std::strlen("+test="));
  uint64_t seed = 1;
  arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::stoull(std::string(arg).substr(std::strlen("+seed=")));
  std::string cases = "dv/tests/cases/crc_examples.txt";
  arg = context->commandArgsPlusMatch("cases=");
  if (arg && *arg) cases = std::string(arg).substr(std::strlen("+cases="));
  std::printf("test %s seed %llu\n", test.c_str(), static_cast<unsigned long long>(seed));

  Bench bench(context.get(), seed);
  bench.reset();

  Examples examples;
  bool need_examples = test == "crc_examples" || test == "scrambler_examples";
  if (need_examples && !read_examples(cases, examples)) {
    std::printf("ERROR cannot read %s\n", cases.c_str());
    ++errors;
  } else if (test == "crc_gen_x32") {
    test_crc_gen(bench, wide_ports(bench.top()), 1500);
  } else if (test == "crc_gen_x8") {
    test_crc_gen(bench, narrow_ports(bench.top()), 600);
  } else if (test == "crc_gen_flush_x32") {
    test_crc_gen_flush(bench, wide_ports(bench.top()), 400);
  } else if (test == "crc_gen_flush_x8") {
    test_crc_gen_flush(bench, narrow_ports(bench.top()), 200);
  } else if (test == "crc_chk_x32") {
    test_crc_chk(bench, wide_ports(bench.top()), 1000);
  } else if (test == "crc_chk_x8") {
    test_crc_chk(bench, narrow_ports(bench.top()), 400);
  } else if (test == "reset_valid") {
    test_reset_valid(bench);
  } else if (test == "crc_examples") {
    test_crc_examples(bench, examples);
  } else if (test == "scrambler_examples") {
    test_scrambler_examples(bench, examples);
  } else if (test == "scrambler_random") {
    test_scrambler_random(bench, 20000);
  } else if (test == "prbs_lock") {
    test_prbs_lock(bench);
  } else if (test == "prbs_errors") {
    test_prbs_errors(bench);
  } else if (test == "prbs_hold") {
    test_prbs_hold(bench);
  } else if (test == "prbs_unlock") {
    test_prbs_unlock(bench);
  } else {
    std::printf("ERROR unknown test '%s'\n", test.c_str());
    ++errors;
  }

  if (checks == 0 && errors == 0) {
    std::printf("ERROR no checks ran\n");
    ++errors;
  }
  if (errors == 0) {
    std::printf("TEST PASSED (%ld checks, %ld cycles)\n", checks, bench.cycle());
    return 0;
  }
  std::printf("TEST FAILED (%d errors in %ld checks)\n", errors, checks);
  return 1;
}
