#include "agd_link_axi.h"

#include <algorithm>
#include <cstdio>
#include <string>

#include "Vagd_link_tb.h"
#include "agd_link_bench.h"

namespace agd {

namespace {

// Cycles by which the start of a new session at an end's pins precedes the monitor's lock on it
constexpr uint64_t kSessionMargin = 200;

uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7FB5D329728EA185ull;
  x ^= x >> 27;
  x *= 0x81DADEF4BC2DD44Dull;
  x ^= x >> 33;
  return x;
}

uint64_t field(const uint32_t* words, int low, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = low + b;
    value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

const char* resp_name(int resp) {
  static const char* const names[4] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

}  // namespace

// ADDRESS MAP
int region_resp(uint64_t address, bool lock) {
  switch ((address >> 28) & 3u) {
    case 1:
      return kRespSlvErr;
    case 2:
      return kRespDecErr;
    default:
      return lock ? kRespExOkay : kRespOkay;
  }
}

bool region_is_memory(uint64_t address) {
  uint64_t region = (address >> 28) & 3u;
  return region == 0 || region == 3;
}

uint8_t initial_byte(uint64_t address) { return static_cast<uint8_t>(mix(address + 0x51ED2701ull) >> 24); }

uint8_t filler_byte(uint64_t beat_address, int lane) {
  return static_cast<uint8_t>(mix((beat_address >> 6) * 131 + static_cast<uint64_t>(lane) + 0xF1110000ull) >> 40);
}

// BURSTS
bool AxiAx::operator==(const AxiAx& other) const {
  return id == other.id && addr == other.addr && len == other.len && size == other.size && burst == other.burst &&
         lock == other.lock && cache == other.cache && prot == other.prot && qos == other.qos &&
         region == other.region && user == other.user;
}

uint64_t AxiAx::beat_address(int beat) const {
  uint64_t bytes = 1ull << size;
  uint64_t aligned = addr & ~(bytes - 1);
  if (beat == 0 || burst == kBurstFixed) return addr;
  uint64_t next = aligned + static_cast<uint64_t>(beat) * bytes;
  if (burst == kBurstWrap) {
    uint64_t total = bytes * static_cast<uint64_t>(beats());
    uint64_t base = addr / total * total;
    if (next >= base + total) next -= total;
  }
  return next;
}

void AxiAx::lanes(int beat, int& low, int& high) const {
  uint64_t bytes = 1ull << size;
  uint64_t address = beat_address(beat);
  low = static_cast<int>(address % kAxiBusBytes);
  high = static_cast<int>((address & ~(bytes - 1)) % kAxiBusBytes + bytes - 1);
}

void AxiAx::span(uint64_t& low, uint64_t& high) const {
  uint64_t bytes = 1ull << size;
  uint64_t aligned = addr & ~(bytes - 1);
  if (burst == kBurstFixed) {
    low = addr;
    high = aligned + bytes - 1;
  } else if (burst == kBurstWrap) {
    uint64_t total = bytes * static_cast<uint64_t>(beats());
    low = addr / total * total;
    high = low + total - 1;
  } else {
    low = addr;
    high = aligned + bytes * static_cast<uint64_t>(beats()) - 1;
  }
}

void AxiBeat::set_byte(int lane, uint8_t value) {
  uint32_t& word = data[lane / 4];
  int shift = 8 * (lane % 4);
  word = (word & ~(0xffu << shift)) | (static_cast<uint32_t>(value) << shift);
}

bool AxiReady::next(std::mt19937_64& rng) {
  std::uniform_real_distribution<double> pick(0.0, 1.0);
  if (hold) {
    value = false;
  } else if (stall_left > 0) {
    stall_left--;
    value = false;
  } else if (stall_chance > 0.0 && pick(rng) < stall_chance) {
    stall_left = std::uniform_int_distribution<int>(stall_min, stall_max)(rng);
    value = false;
  } else {
    value = chance >= 1.0 || pick(rng) < chance;
  }
  return value;
}

// MEMORY
void AxiMemory::reset() {
  writes_.clear();
  write_data_.clear();
  early_w_.clear();
  reads_.clear();
  b_valid_ = false;
  r_valid_ = false;
  previous_valid_ = false;
}

bool AxiMemory::head_of_id(const std::deque<Pending>& list, size_t index) const {
  for (size_t i = 0; i < index; i++) {
    if (list[i].ax.id == list[index].ax.id) return false;
  }
  return true;
}

void AxiMemory::apply_write(const Pending& write, const std::vector<AxiBeat>& beats) {
  if (!region_is_memory(write.ax.addr)) return;
  for (int beat = 0; beat < static_cast<int>(beats.size()); beat++) {
    int low = 0;
    int high = 0;
    write.ax.lanes(beat, low, high);
    uint64_t block = write.ax.beat_address(beat) & ~static_cast<uint64_t>(kAxiBusBytes - 1);
    for (int lane = low; lane <= high; lane++) {
      if ((beats[beat].strb >> lane) & 1u) bytes_[block + lane] = beats[beat].byte(lane);
    }
  }
}

AxiBeat AxiMemory::read_beat(const Pending& read) const {
  AxiBeat beat;
  int index = read.beats;
  uint64_t address = read.ax.beat_address(index);
  uint64_t block = address & ~static_cast<uint64_t>(kAxiBusBytes - 1);
  int low = 0;
  int high = 0;
  read.ax.lanes(index, low, high);
  bool memory = region_is_memory(read.ax.addr);
  for (int lane = 0; lane < kAxiBusBytes; lane++) {
    uint8_t value = filler_byte(address, lane);
    if (memory && lane >= low && lane <= high) {
      auto found = bytes_.find(block + lane);
      value = found != bytes_.end() ? found->second : initial_byte(block + lane);
    }
    beat.set_byte(lane, value);
  }
  beat.id = read.ax.id;
  beat.resp = region_resp(read.ax.addr, read.ax.lock);
  beat.last = index == read.ax.len;
  return beat;
}

void AxiMemory::drive(AxiPortIn& in, uint64_t time) {
  in.mgr_aw_ready = ready[0].next(rng_);
  in.mgr_w_ready = ready[1].next(rng_);
  in.mgr_ar_ready = ready[2].next(rng_);

  // Write responses, oldest of their ID first
  if (!b_valid_ && !hold_responses) {
    std::vector<size_t> ready_writes;
    for (size_t i = 0; i < writes_.size(); i++) {
      if (writes_[i].data_done && writes_[i].due <= time && head_of_id(writes_, i)) ready_writes.push_back(i);
    }
    if (!ready_writes.empty()) {
      size_t pick = ready_writes[rng_() % ready_writes.size()];
      b_ = AxiBeat();
      b_.id = writes_[pick].ax.id;
      b_.resp = region_resp(writes_[pick].ax.addr, writes_[pick].ax.lock);
      b_index_ = writes_[pick].order;
      b_valid_ = true;
    }
  }

  // Read data, interleaving reads of different IDs
  if (!r_valid_ && !hold_responses) {
    std::vector<size_t> ready_reads;
    size_t current = reads_.size();
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].due > time || !head_of_id(reads_, i)) continue;
      ready_reads.push_back(i);
      if (reads_[i].order == r_order_ && reads_[i].beats > 0) current = i;
    }
    if (!ready_reads.empty()) {
      std::uniform_real_distribution<double> pick(0.0, 1.0);
      size_t chosen = current < reads_.size() && pick(rng_) >= interleave ? current
                                                                          : ready_reads[rng_() % ready_reads.size()];
      r_ = read_beat(reads_[chosen]);
      r_order_ = reads_[chosen].order;
      r_valid_ = true;
    }
  }

  in.mgr_b = b_;
  in.mgr_b_valid = b_valid_;
  in.mgr_r = r_;
  in.mgr_r_valid = r_valid_;
}

// W beats wait for their AW, which the manager may present in the same cycle or later
void AxiMemory::take_w(uint64_t time) {
  while (!early_w_.empty()) {
    size_t index = 0;
    while (index < writes_.size() && writes_[index].data_done) index++;
    if (index == writes_.size()) return;
    AxiBeat beat = early_w_.front();
    early_w_.pop_front();
    Pending& write = writes_[index];
    write_data_[index].push_back(beat);
    write.beats++;
    bool last = write.beats == write.ax.beats();
    if (beat.last != last) {
      report_.error(time, "end %d manager WLAST %d on beat %d of a %d-beat burst (ID %d)", end_, beat.last,
                    write.beats, write.ax.beats(), write.ax.id);
    }
    if (last) {
      write.data_done = true;
      write.due = time + std::uniform_int_distribution<int>(delay_min, delay_max)(rng_);
      apply_write(write, write_data_[index]);
    }
    if (on_w) on_w(beat);
  }
}

void AxiMemory::sample(const AxiPortOut& out, uint64_t time) {
  // The manager must hold valid and payload until ready
  if (previous_valid_) {
    const char* names[3] = {"AW", "AR", "W"};
    for (int c = 0; c < 2; c++) {
      bool waiting = previous_.mgr_ax_valid[c] && !previous_ready_[c == 0 ? 0 : 2];
      if (waiting && (!out.mgr_ax_valid[c] || !(out.mgr_ax[c] == previous_.mgr_ax[c]))) {
        report_.error(time, "end %d manager %s dropped or changed before ready", end_, names[c]);
      }
    }
    if (previous_.mgr_w_valid && !previous_ready_[1] && (!out.mgr_w_valid || !out.mgr_w.same_w(previous_.mgr_w))) {
      report_.error(time, "end %d manager W dropped or changed before ready", end_);
    }
  }

  if (out.mgr_ax_valid[0] && ready[0].value) {
    Pending write;
    write.order = order_++;
    write.ax = out.mgr_ax[0];
    writes_.push_back(write);
    write_data_.emplace_back();
    seen[kWrite]++;
    if (on_request) on_request(kWrite, write.ax);
  }
  if (out.mgr_w_valid && ready[1].value) early_w_.push_back(out.mgr_w);
  take_w(time);
  if (out.mgr_ax_valid[1] && ready[2].value) {
    Pending read;
    read.order = order_++;
    read.ax = out.mgr_ax[1];
    read.due = time + std::uniform_int_distribution<int>(delay_min, delay_max)(rng_);
    reads_.push_back(read);
    seen[kRead]++;
    if (on_request) on_request(kRead, read.ax);
  }

  if (b_valid_ && out.mgr_b_ready) {
    for (size_t i = 0; i < writes_.size(); i++) {
      if (writes_[i].order != b_index_) continue;
      if (i > 0) reordered++;
      writes_.erase(writes_.begin() + static_cast<long>(i));
      write_data_.erase(write_data_.begin() + static_cast<long>(i));
      break;
    }
    b_valid_ = false;
  }
  if (r_valid_ && out.mgr_r_ready) {
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].order != r_order_) continue;
      if (reads_[i].beats == 0 && i > 0) reordered++;
      if (++reads_[i].beats == reads_[i].ax.beats()) reads_.erase(reads_.begin() + static_cast<long>(i));
      break;
    }
    r_valid_ = false;
  }

  previous_ = out;
  previous_valid_ = true;
  for (int c = 0; c < 3; c++) previous_ready_[c] = ready[c].value;
}

// DRIVER
AxiTxn* AxiDriver::find(uint64_t serial) {
  auto found = txns_.find(serial);
  if (found != txns_.end()) return found->second.get();
  auto retired = retired_.find(serial);
  return retired == retired_.end() ? nullptr : retired->second.get();
}

int AxiDriver::waiting_zombies() const {
  int count = 0;
  for (const auto& entry : txns_) count += entry.second->awaiting_response();
  for (const auto& entry : retired_) count += entry.second->awaiting_response();
  return count;
}

void AxiDriver::release(uint64_t serial) {
  if (retired_.erase(serial)) stats_.zombies_released++;
}

bool AxiDriver::conflicts(const AxiTxn& txn) const {
  for (const auto& entry : txns_) {
    const AxiTxn& other = *entry.second;
    if (txn.kind == kRead && other.kind == kRead) continue;
    if (txn.low <= other.high && other.low <= txn.high) return true;
  }
  return false;
}

bool AxiDriver::generate() {
  std::uniform_real_distribution<double> pick(0.0, 1.0);
  std::array<int, 2> present{};
  for (const auto& entry : txns_) present[entry.second->kind]++;
  int kind = pick(rng_) < write_share ? kWrite : kRead;
  if (present[kind] >= max_outstanding[kind]) kind = 1 - kind;
  if (present[kind] >= max_outstanding[kind]) return false;

  auto txn = std::make_unique<AxiTxn>();
  txn->serial = serial_++;
  txn->end = end_;
  txn->kind = kind;
  AxiAx& ax = txn->ax;
  ax.id = static_cast<int>(rng_() % kAxiIds);
  double burst_pick = pick(rng_);
  ax.burst = burst_pick < burst_weight[0] ? kBurstFixed
             : burst_pick < burst_weight[0] + burst_weight[1] ? kBurstIncr
                                                               : kBurstWrap;
  ax.size = static_cast<int>(rng_() % (max_size + 1));
  uint64_t bytes = 1ull << ax.size;
  if (ax.burst == kBurstFixed) {
    ax.len = static_cast<int>(rng_() % (std::min(max_len, 15) + 1));
  } else if (ax.burst == kBurstWrap) {
    static const int kWrapLens[4] = {1, 3, 7, 15};
    int choices = 0;
    while (choices < 4 && kWrapLens[choices] <= max_len) choices++;
    if (choices == 0) {
      ax.burst = kBurstIncr;
    } else {
      ax.len = kWrapLens[rng_() % choices];
    }
  }
  if (ax.burst == kBurstIncr) {
    double shape = pick(rng_);
    int limit = shape < 0.4 ? 3 : shape < 0.7 ? 31 : max_len;
    ax.len = static_cast<int>(rng_() % (std::min(limit, max_len) + 1));
    if (pick(rng_) < full_length_chance) {
      ax.len = max_len;
      ax.size = std::min(ax.size, 4);
      bytes = 1ull << ax.size;
    }
    int page_beats = static_cast<int>(4096 / bytes);
    if (ax.len + 1 > page_beats) ax.len = page_beats - 1;
  }

  // Address: a region, one of a few upper halves, an offset in the window
  static const uint64_t kUpper[3] = {0, 0x0000000100000000ull, 0xFFFFFFF000000000ull};
  uint64_t region = pick(rng_) < error_region_chance ? 1 + rng_() % 2 : (rng_() % 2) * 3;
  for (int attempt = 0; attempt < 4; attempt++) {
    uint64_t base = kUpper[rng_() % 3] | (region << 28);
    uint64_t offset = rng_() % address_window;
    if (ax.burst == kBurstIncr) {
      uint64_t total = bytes * static_cast<uint64_t>(ax.beats());
      uint64_t page = offset & ~0xfffull;
      uint64_t room = 4096 - total;
      offset = page + (room ? (rng_() % (room + 1)) & ~(bytes - 1) : 0);
      if (ax.size > 0 && pick(rng_) < 0.3) offset += rng_() % bytes;
    } else if (ax.burst == kBurstWrap) {
      offset &= ~(bytes - 1);
    } else if (pick(rng_) < 0.7) {
      offset &= ~(bytes - 1);
    }
    ax.addr = base + offset;
    ax.span(txn->low, txn->high);
    if (!conflicts(*txn)) break;
    if (attempt == 3) return false;
  }

  ax.lock = ax.len < 16 && bytes * static_cast<uint64_t>(ax.beats()) <= 128 && pick(rng_) < lock_chance;
  ax.cache = static_cast<int>(rng_() % 16);
  ax.prot = static_cast<int>(rng_() % 8);
  ax.qos = static_cast<int>(rng_() % 16);
  ax.region = static_cast<int>(rng_() % 16);
  ax.user = static_cast<uint32_t>(rng_() & 0xffffffu);

  if (kind == kWrite) {
    txn->early_w = pick(rng_) < early_w_chance;
    bool narrow = pick(rng_) < 0.3;
    for (int beat = 0; beat < ax.beats(); beat++) {
      AxiBeat w;
      for (auto& word : w.data) word = static_cast<uint32_t>(rng_());
      int low = 0;
      int high = 0;
      ax.lanes(beat, low, high);
      uint64_t mask = (high - low == 63) ? ~0ull : (((1ull << (high - low + 1)) - 1) << low);
      w.strb = narrow ? (rng_() & mask) : mask;
      w.last = beat == ax.len;
      txn->w.push_back(w);
    }
    if (narrow) stats_.narrow++;
  }
  if (shape) shape(*txn);
  ax.span(txn->low, txn->high);
  if (conflicts(*txn)) return false;

  AxiTxn* raw = txn.get();
  txns_[raw->serial] = std::move(txn);
  if (kind == kWrite) {
    aw_queue_.push_back(raw);
    w_queue_.push_back(raw);
  } else {
    ar_queue_.push_back(raw);
  }
  return true;
}

void AxiDriver::drive(AxiPortIn& in, bool traffic) {
  std::uniform_real_distribution<double> pick(0.0, 1.0);
  bool first = released;
  if (traffic && (first || pick(rng_) >= gap)) generate();
  if (first && traffic && first_cycle_all) {
    for (int attempt = 0; attempt < 16 && (aw_queue_.empty() || ar_queue_.empty()); attempt++) generate();
    if (!aw_queue_.empty()) {
      aw_queue_.front()->early_w = false;
      aw_queue_.front()->w_with_aw = true;
    }
  }
  if (first) {
    first_cycle_presented += !aw_queue_.empty() + !ar_queue_.empty();
    released = false;
  }

  // An early-W write holds its AW until its first W beat is taken, or for 32 cycles of that beat
  // presented at most. The count waits while one older burst drains its W beats. Behind two or
  // more bursts the write waits for them to drain only if 128 AWs have gone since the last such
  // wait, so W ahead of AW also occurs while the W channel is saturated. Waiting every time would
  // tie the AW channel to the W channel and cap the writes outstanding far below 64.
  if (!aw_queue_.empty() && !hold_aw) {
    AxiTxn* txn = aw_queue_.front();
    bool w_presented = !w_queue_.empty() && w_queue_.front() == txn;
    bool w_next = w_queue_.size() > 1 && w_queue_[1] == txn;
    if (txn->early_w && !txn->aw_shown && !txn->drain_wait && !w_presented && !w_next &&
        aws_since_drain_wait_ >= kDrainWaitSpacing) {
      txn->drain_wait = true;
      aws_since_drain_wait_ = 0;
    }
    bool waiting = w_presented || w_next || txn->drain_wait;
    bool hold = !txn->aw_shown && txn->early_w && txn->w_taken == 0 && waiting &&
                (!w_presented || txn->aw_held++ < 32);
    if (!hold) {
      in.sub_ax[0] = txn->ax;
      in.sub_ax_valid[0] = true;
      txn->aw_shown = true;
    }
  }
  if (!ar_queue_.empty()) {
    in.sub_ax[1] = ar_queue_.front()->ax;
    in.sub_ax_valid[1] = true;
  }
  if (!w_queue_.empty()) {
    AxiTxn* txn = w_queue_.front();
    if (txn->ax_taken || txn->early_w || txn->w_with_aw) {
      in.sub_w = txn->w[txn->w_taken];
      in.sub_w_valid = true;
    }
  }
  in.sub_b_ready = ready[0].next(rng_);
  in.sub_r_ready = ready[1].next(rng_);
  driven_ = in;

  if (first && first_cycle_all) {
    first_cycle_channels = (in.sub_ax_valid[0] ? 1u : 0u) | (in.sub_w_valid ? 2u : 0u) | (in.sub_ax_valid[1] ? 4u : 0u);
    if (in.sub_ax_valid[0]) first_cycle_serials.push_back(aw_queue_.front()->serial);
    if (in.sub_ax_valid[1]) first_cycle_serials.push_back(ar_queue_.front()->serial);
  }
}

void AxiDriver::sample(const AxiPortOut& out, uint64_t time) {
  // The subordinate must hold B and R until ready
  if (previous_valid_) {
    if (previous_.sub_b_valid && !previous_ready_[0] &&
        (!out.sub_b_valid || out.sub_b.id != previous_.sub_b.id || out.sub_b.resp != previous_.sub_b.resp)) {
      report_.error(time, "end %d subordinate B dropped or changed before ready", end_);
    }
    if (previous_.sub_r_valid && !previous_ready_[1] && (!out.sub_r_valid || !out.sub_r.same_r(previous_.sub_r))) {
      report_.error(time, "end %d subordinate R dropped or changed before ready", end_);
    }
  }
  previous_ = out;
  previous_valid_ = true;
  previous_ready_ = {ready[0].value, ready[1].value};

  // Requests held back by zombies
  bool presented = driven_.sub_ax_valid[0] || driven_.sub_ax_valid[1];
  if (hold_check && presented && waiting_zombies() > 0) stats_.held_cycles++;

  // Requests and write data taken
  for (int kind : {kWrite, kRead}) {
    auto& queue = kind == kWrite ? aw_queue_ : ar_queue_;
    bool ready_now = kind == kWrite ? out.sub_aw_ready : out.sub_ar_ready;
    if (!driven_.sub_ax_valid[kind == kWrite ? 0 : 1] || !ready_now) continue;
    if (hold_check) {
      int waiting = waiting_zombies();
      if (waiting > 0) {
        report_.error(time, "end %d subordinate took %s ID %d while %d transactions from before LINK_DOWN still await "
                      "their response", end_, kind == kWrite ? "AW" : "AR", queue.front()->ax.id, waiting);
      }
    }
    AxiTxn* txn = queue.front();
    queue.pop_front();
    if (kind == kWrite) aws_since_drain_wait_++;
    txn->ax_taken = true;
    txn->ax_time = time;
    txn->flagged = txn->flagged || error_window;
    txn->zombie = txn->zombie || zombie_window;
    by_id_[kind][txn->ax.id].push_back(txn);
    taken_order_[kind].push_back(txn->serial);
    outstanding_[kind]++;
    stats_.max_outstanding[kind] = std::max(stats_.max_outstanding[kind], outstanding_[kind]);
    stats_.taken[kind]++;
    stats_.bursts[txn->ax.burst]++;
    stats_.ids[txn->ax.id] = true;
    stats_.max_len = std::max<uint64_t>(stats_.max_len, txn->ax.len);
    stats_.locked += txn->ax.lock;
    if (on_taken) on_taken(*txn);
  }
  if (driven_.sub_w_valid && out.sub_w_ready) {
    AxiTxn* txn = w_queue_.front();
    if (!txn->ax_taken && txn->w_taken == 0) stats_.early_w++;
    txn->w_taken++;
    txn->flagged = txn->flagged || error_window;
    stats_.w_beats++;
    if (txn->w_taken == txn->ax.beats()) w_queue_.pop_front();
  }

  // Write responses
  if (out.sub_b_valid && ready[0].value) {
    auto& list = by_id_[kWrite][out.sub_b.id];
    if (list.empty()) {
      report_.error(time, "end %d B with ID %d and no write of that ID outstanding", end_, out.sub_b.id);
    } else {
      AxiTxn* txn = list.front();
      list.pop_front();
      int expected = region_resp(txn->ax.addr, txn->ax.lock);
      if (txn->w_taken != txn->ax.beats()) {
        report_.error(time, "end %d B for write ID %d after %d of its %d W beats", end_, txn->ax.id, txn->w_taken,
                      txn->ax.beats());
      }
      if (out.sub_b.resp != expected && !(txn->flagged && out.sub_b.resp == kRespSlvErr)) {
        report_.error(time, "end %d write ID %d at %016llx: B %s, expected %s%s", end_, txn->ax.id,
                      static_cast<unsigned long long>(txn->ax.addr), resp_name(out.sub_b.resp), resp_name(expected),
                      txn->flagged ? " or SLVERR" : "");
      }
      if (on_response) on_response(*txn, true);
      stats_.resp[kWrite][out.sub_b.resp & 3]++;
      if (txn->flagged && out.sub_b.resp != expected) stats_.flagged_errors[kWrite]++;
      bool applied = !txn->flagged && out.sub_b.resp == expected;
      shadow_write(*txn, !applied);
      complete(*txn, time);
    }
  }

  // Read data
  if (out.sub_r_valid && ready[1].value) {
    stats_.r_beats++;
    auto& list = by_id_[kRead][out.sub_r.id];
    if (last_r_mid_ && out.sub_r.id != last_r_id_) stats_.interleaved_r++;
    last_r_id_ = out.sub_r.id;
    if (list.empty()) {
      report_.error(time, "end %d R with ID %d and no read of that ID outstanding", end_, out.sub_r.id);
      last_r_mid_ = false;
    } else {
      AxiTxn* txn = list.front();
      if (on_response) on_response(*txn, false);
      check_r(*txn, out.sub_r, time);
      txn->r_taken++;
      last_r_mid_ = txn->r_taken < txn->ax.beats();
      if (txn->r_taken == txn->ax.beats()) {
        list.pop_front();
        complete(*txn, time);
      }
    }
  }
}

int AxiDriver::shadow_byte(uint64_t address) const {
  auto found = shadow_.find(address);
  return found == shadow_.end() ? initial_byte(address) : found->second;
}

void AxiDriver::shadow_write(const AxiTxn& txn, bool unknown) {
  if (!region_is_memory(txn.ax.addr)) return;
  for (int beat = 0; beat < static_cast<int>(txn.w.size()); beat++) {
    int low = 0;
    int high = 0;
    txn.ax.lanes(beat, low, high);
    uint64_t block = txn.ax.beat_address(beat) & ~static_cast<uint64_t>(kAxiBusBytes - 1);
    for (int lane = low; lane <= high; lane++) {
      if (!((txn.w[beat].strb >> lane) & 1u)) continue;
      shadow_[block + lane] = unknown ? int16_t{-1} : int16_t{txn.w[beat].byte(lane)};
    }
  }
}

void AxiDriver::check_r(AxiTxn& txn, const AxiBeat& beat, uint64_t time) {
  int index = txn.r_taken;
  bool last = index == txn.ax.len;
  if (beat.last != last) {
    report_.error(time, "end %d read ID %d: RLAST %d on beat %d of %d", end_, txn.ax.id, beat.last, index + 1,
                  txn.ax.beats());
  }
  int expected = region_resp(txn.ax.addr, txn.ax.lock);
  stats_.resp[kRead][beat.resp & 3]++;

  // A cut read ends in SLVERR beats with any data, in an SLVERR region too
  if (txn.flagged && beat.resp == kRespSlvErr) {
    if (last) stats_.flagged_errors[kRead]++;
    return;
  }
  if (beat.resp != expected) {
    report_.error(time, "end %d read ID %d at %016llx beat %d: %s, expected %s%s", end_, txn.ax.id,
                  static_cast<unsigned long long>(txn.ax.addr), index, resp_name(beat.resp), resp_name(expected),
                  txn.flagged ? " or SLVERR" : "");
    return;
  }

  uint64_t address = txn.ax.beat_address(index);
  uint64_t block = address & ~static_cast<uint64_t>(kAxiBusBytes - 1);
  int low = 0;
  int high = 0;
  txn.ax.lanes(index, low, high);
  bool memory = region_is_memory(txn.ax.addr);
  for (int lane = 0; lane < kAxiBusBytes; lane++) {
    int want = filler_byte(address, lane);
    if (memory && lane >= low && lane <= high) want = shadow_byte(block + lane);
    if (want < 0 || beat.byte(lane) == want) continue;
    report_.error(time, "end %d read ID %d at %016llx (%s, size %d, %d beats) beat %d lane %d: %02x, expected %02x",
                  end_, txn.ax.id, static_cast<unsigned long long>(txn.ax.addr),
                  txn.ax.burst == kBurstFixed ? "FIXED" : txn.ax.burst == kBurstIncr ? "INCR" : "WRAP", txn.ax.size,
                  txn.ax.beats(), index, lane, beat.byte(lane), want);
    return;
  }
}

void AxiDriver::complete(AxiTxn& txn, uint64_t time) {
  (void)time;
  outstanding_[txn.kind]--;
  stats_.completed[txn.kind]++;
  for (uint64_t serial : first_cycle_serials) first_cycle_completed += serial == txn.serial;

  // A request still queued has no tag yet, so it may carry one after the retrain
  bool response_due = txn.link_responses < txn.responses_due();
  if (txn.zombie && response_due) {
    auto found = txns_.find(txn.serial);
    retired_[txn.serial] = std::move(found->second);
    txns_.erase(found);
    return;
  }
  txns_.erase(txn.serial);
}

void AxiDriver::drop_all(uint64_t time) {
  (void)time;
  for (auto& entry : txns_) {
    AxiTxn& txn = *entry.second;
    if (txn.kind == kWrite && (txn.ax_taken || txn.w_taken > 0)) shadow_write(txn, true);
  }
  txns_.clear();
  retired_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  ar_queue_.clear();
  for (auto& kind : by_id_) {
    for (auto& list : kind) list.clear();
  }
  for (auto& order : taken_order_) order.clear();
  outstanding_.fill(0);
  driven_ = AxiPortIn();
  previous_valid_ = false;
  last_r_mid_ = false;
}

void AxiDriver::flag_outstanding(uint64_t time, bool zombie) {
  (void)time;
  for (auto& entry : txns_) {
    AxiTxn& txn = *entry.second;
    if (txn.ax_taken || txn.w_taken > 0) txn.flagged = true;
    if (txn.ax_taken && zombie) txn.zombie = true;
  }
}

void AxiDriver::final_check(uint64_t time) {
  int shown = 0;
  for (const auto& entry : txns_) {
    const AxiTxn& txn = *entry.second;
    if (shown++ == 3) break;
    report_.error(time, "end %d %s ID %d at %016llx %s", end_, txn.kind == kWrite ? "write" : "read", txn.ax.id,
                  static_cast<unsigned long long>(txn.ax.addr),
                  txn.ax_taken ? "taken but never completed" : "never taken by the subordinate");
  }
  for (const auto& entry : retired_) {
    const AxiTxn& txn = *entry.second;
    if (!txn.awaiting_response()) continue;
    if (shown++ == 6) break;
    report_.error(time, "end %d %s ID %d at %016llx from before LINK_DOWN: %d of %d responses went by on the link", end_,
                  txn.kind == kWrite ? "write" : "read", txn.ax.id, static_cast<unsigned long long>(txn.ax.addr),
                  txn.link_responses, txn.responses_due());
  }
}

// IDEAL BRIDGE
// Outputs depend on state only, so they are fixed before the drivers and memories sample them
void AxiIdealBridge::outputs(int end, AxiPortOut& out, uint64_t time) {
  std::uniform_real_distribution<double> pick(0.0, 1.0);
  auto& ready = ready_[end];
  for (bool& value : ready) value = pick(rng_) < 0.8;
  out.sub_aw_ready = ready[0] && outstanding_[end][kWrite] < kAxiTags;
  out.sub_w_ready = ready[1];
  out.sub_ar_ready = ready[2] && outstanding_[end][kRead] < kAxiTags;
  out.mgr_b_ready = ready[3];
  out.mgr_r_ready = ready[4];

  for (int kind = 0; kind < 2; kind++) {
    auto& list = requests_[end][kind];
    if (list.empty() || list.front().due > time) continue;
    out.mgr_ax[kind == kWrite ? 0 : 1] = list.front().value;
    out.mgr_ax_valid[kind == kWrite ? 0 : 1] = true;
  }
  if (!w_[end].empty() && w_[end].front().due <= time && w_allowed_[end] > 0) {
    out.mgr_w = w_[end].front().value;
    out.mgr_w_valid = true;
  }
  if (!b_[end].empty() && b_[end].front().due <= time) {
    out.sub_b = b_[end].front().value;
    out.sub_b_valid = true;
  }
  if (!r_[end].empty() && r_[end].front().due <= time) {
    out.sub_r = r_[end].front().value;
    out.sub_r_valid = true;
  }
}

void AxiIdealBridge::update(const std::array<AxiPortIn, 2>& in, const std::array<AxiPortOut, 2>& out,
                            uint64_t time) {
  for (int end = 0; end < 2; end++) {
    int far = 1 - end;
    uint64_t due = time + 20 + rng_() % 40;
    const AxiPortIn& pins = in[end];
    const AxiPortOut& given = out[end];

    // Subordinate side
    for (int kind = 0; kind < 2; kind++) {
      int channel = kind == kWrite ? 0 : 1;
      bool ready = kind == kWrite ? given.sub_aw_ready : given.sub_ar_ready;
      if (!pins.sub_ax_valid[channel] || !ready) continue;
      AxiAx ax = pins.sub_ax[channel];
      if (fault == Fault::kAddress && ++transfers_ == fault_after) ax.addr ^= 0x40;
      requests_[far][kind].push_back({ax, due});
      outstanding_[end][kind]++;
    }
    if (pins.sub_w_valid && given.sub_w_ready) {
      AxiBeat beat = pins.sub_w;
      if (fault == Fault::kWStrb && ++transfers_ == fault_after) beat.strb ^= 1;
      w_[far].push_back({beat, due});
    }
    if (given.sub_b_valid && pins.sub_b_ready) {
      b_[end].pop_front();
      outstanding_[end][kWrite]--;
    }
    if (given.sub_r_valid && pins.sub_r_ready) {
      if (r_[end].front().value.last) outstanding_[end][kRead]--;
      r_[end].pop_front();
    }

    // Manager side
    if (given.mgr_ax_valid[0] && pins.mgr_aw_ready) {
      w_allowed_[end] += requests_[end][kWrite].front().value.beats();
      requests_[end][kWrite].pop_front();
    }
    if (given.mgr_ax_valid[1] && pins.mgr_ar_ready) requests_[end][kRead].pop_front();
    if (given.mgr_w_valid && pins.mgr_w_ready) {
      w_[end].pop_front();
      w_allowed_[end]--;
    }
    if (pins.mgr_b_valid && given.mgr_b_ready) {
      AxiBeat beat = pins.mgr_b;
      if (fault == Fault::kBResp && ++transfers_ == fault_after) beat.resp ^= 2;
      b_[far].push_back({beat, due});
    }
    if (pins.mgr_r_valid && given.mgr_r_ready) {
      AxiBeat beat = pins.mgr_r;
      if (fault == Fault::kRData && ++transfers_ == fault_after) beat.data[3] ^= 0x100;
      if (fault == Fault::kRLast && ++transfers_ == fault_after) beat.last = !beat.last;
      r_[far].push_back({beat, due});
    }
  }
}

// BOTH ENDS
AxiTraffic::AxiTraffic(Bench& bench, Vagd_link_tb& dut) : bench_(bench), dut_(dut), report_(bench.report()) {
  for (int end = 0; end < 2; end++) {
    driver_[end] = std::make_unique<AxiDriver>(end, report_, bench.rng(), stats_);
    memory_[end] = std::make_unique<AxiMemory>(end, report_, bench.rng());
    driver_[end]->on_taken = [this, end](AxiTxn& txn) {
      Issued issued;
      issued.source = end;
      issued.serial = txn.serial;
      issued.ax = txn.ax;
      issued.lossy = txn.flagged;
      expected_[1 - end][txn.kind].push_back(issued);
    };
    driver_[end]->on_response = [this, end](const AxiTxn& txn, bool is_b) { response_order(end, txn, is_b); };
    memory_[end]->on_request = [this, end](int kind, const AxiAx& ax) { mgr_request(end, kind, ax); };
    memory_[end]->on_w = [this, end](const AxiBeat& beat) { mgr_w(end, beat); };
  }
  bench.checker().sequenced_listeners.push_back([this](const FlitSeen& seen, bool first) { sequenced(seen, first); });
}

void AxiTraffic::saturate() {
  enabled_ = true;
  for (int end = 0; end < 2; end++) {
    AxiDriver& driver = *driver_[end];
    driver.gap = 0.0;
    driver.error_region_chance = 0.0;
    driver.ready[0].open();
    driver.ready[1].open();
    AxiMemory& memory = *memory_[end];
    for (auto& ready : memory.ready) ready.open();
    memory.delay_min = 1;
    memory.delay_max = 8;
  }
}

void AxiTraffic::abandon() {
  enabled_ = false;
  for (int end = 0; end < 2; end++) driver_[end]->drop_all(bench_.time());
}

void AxiTraffic::read_pins(int end, AxiPortOut& out) const {
  uint32_t ready = dut_.axi_ready[end];
  uint32_t valid = dut_.axi_valid[end];
  out.sub_aw_ready = ready & 1u;
  out.sub_w_ready = (ready >> 1) & 1u;
  out.sub_ar_ready = (ready >> 2) & 1u;
  out.mgr_b_ready = (ready >> 3) & 1u;
  out.mgr_r_ready = (ready >> 4) & 1u;
  out.sub_b_valid = valid & 1u;
  out.sub_r_valid = (valid >> 1) & 1u;
  out.mgr_ax_valid[0] = (valid >> 2) & 1u;
  out.mgr_w_valid = (valid >> 3) & 1u;
  out.mgr_ax_valid[1] = (valid >> 4) & 1u;

  out.sub_b.id = dut_.axi_sub_b_id[end];
  out.sub_b.resp = dut_.axi_sub_b_resp[end];
  out.sub_r.id = dut_.axi_sub_r_id[end];
  out.sub_r.resp = dut_.axi_sub_r_resp[end];
  out.sub_r.last = dut_.axi_sub_r_last[end];
  for (int i = 0; i < kAxiBusWords; i++) out.sub_r.data[i] = dut_.axi_sub_r_data[end][i];

  for (int c = 0; c < 2; c++) {
    AxiAx& ax = out.mgr_ax[c];
    ax.id = dut_.axi_mgr_ax_id[end][c];
    ax.addr = dut_.axi_mgr_ax_addr[end][c];
    ax.len = dut_.axi_mgr_ax_len[end][c];
    ax.size = dut_.axi_mgr_ax_size[end][c];
    ax.burst = dut_.axi_mgr_ax_burst[end][c];
    ax.lock = dut_.axi_mgr_ax_lock[end][c];
    ax.cache = dut_.axi_mgr_ax_cache[end][c];
    ax.prot = dut_.axi_mgr_ax_prot[end][c];
    ax.qos = dut_.axi_mgr_ax_qos[end][c];
    ax.region = dut_.axi_mgr_ax_region[end][c];
    ax.user = dut_.axi_mgr_ax_user[end][c];
  }
  for (int i = 0; i < kAxiBusWords; i++) out.mgr_w.data[i] = dut_.axi_mgr_w_data[end][i];
  out.mgr_w.strb = dut_.axi_mgr_w_strb[end];
  out.mgr_w.last = dut_.axi_mgr_w_last[end];
}

void AxiTraffic::write_pins(int end, const AxiPortIn& in) {
  dut_.axi_valid_in[end] = static_cast<uint8_t>(in.sub_ax_valid[0] | (in.sub_w_valid << 1) |
                                                (in.sub_ax_valid[1] << 2) | (in.mgr_b_valid << 3) |
                                                (in.mgr_r_valid << 4));
  dut_.axi_ready_in[end] = static_cast<uint8_t>(in.sub_b_ready | (in.sub_r_ready << 1) | (in.mgr_aw_ready << 2) |
                                                (in.mgr_w_ready << 3) | (in.mgr_ar_ready << 4));
  for (int c = 0; c < 2; c++) {
    const AxiAx& ax = in.sub_ax[c];
    dut_.axi_sub_ax_id[end][c] = static_cast<uint8_t>(ax.id);
    dut_.axi_sub_ax_addr[end][c] = ax.addr;
    dut_.axi_sub_ax_len[end][c] = static_cast<uint8_t>(ax.len);
    dut_.axi_sub_ax_size[end][c] = static_cast<uint8_t>(ax.size);
    dut_.axi_sub_ax_burst[end][c] = static_cast<uint8_t>(ax.burst);
    dut_.axi_sub_ax_lock[end][c] = ax.lock;
    dut_.axi_sub_ax_cache[end][c] = static_cast<uint8_t>(ax.cache);
    dut_.axi_sub_ax_prot[end][c] = static_cast<uint8_t>(ax.prot);
    dut_.axi_sub_ax_qos[end][c] = static_cast<uint8_t>(ax.qos);
    dut_.axi_sub_ax_region[end][c] = static_cast<uint8_t>(ax.region);
    dut_.axi_sub_ax_user[end][c] = ax.user;
  }
  for (int i = 0; i < kAxiBusWords; i++) dut_.axi_sub_w_data[end][i] = in.sub_w.data[i];
  dut_.axi_sub_w_strb[end] = in.sub_w.strb;
  dut_.axi_sub_w_last[end] = in.sub_w.last;

  dut_.axi_mgr_b_id[end] = static_cast<uint8_t>(in.mgr_b.id);
  dut_.axi_mgr_b_resp[end] = static_cast<uint8_t>(in.mgr_b.resp);
  dut_.axi_mgr_r_id[end] = static_cast<uint8_t>(in.mgr_r.id);
  dut_.axi_mgr_r_resp[end] = static_cast<uint8_t>(in.mgr_r.resp);
  dut_.axi_mgr_r_last[end] = in.mgr_r.last;
  for (int i = 0; i < kAxiBusWords; i++) dut_.axi_mgr_r_data[end][i] = in.mgr_r.data[i];
}

void AxiTraffic::use_ideal_bridge(AxiIdealBridge::Fault fault) {
  ideal_ = std::make_unique<AxiIdealBridge>(bench_.rng());
  ideal_->fault = fault;
  in_reset_.fill(false);
  enabled_ = true;
}

void AxiTraffic::drive() {
  uint64_t time = bench_.time();
  for (int end = 0; end < 2; end++) {
    AxiPortIn in;
    if (!in_reset_[end]) {
      driver_[end]->drive(in, enabled_ && traffic_);
      memory_[end]->drive(in, time);
    }
    last_in_[end] = in;
    if (ideal_) {
      last_out_[end] = AxiPortOut();
      ideal_->outputs(end, last_out_[end], time);
      in = AxiPortIn();
    }
    write_pins(end, in);
  }
  used_ = used_ || enabled_;
}

void AxiTraffic::sample() {
  uint64_t time = bench_.time();
  for (int end = 0; end < 2; end++) {
    if (survivor_window_[end] && !bench_.model().loss_window_open()) {
      survivor_window_[end] = false;
      driver_[end]->error_window = link_down_;
    }
    driver_[end]->hold_check = !link_down_;
    if (session_restart_[end] && !fresh_flits_[end] && bench_.monitor(end).carrying_flits() &&
        bench_.checker().session_fresh(end)) {
      fresh_flits_[end] = time;
    }
    if (in_reset_[end]) continue;
    AxiPortOut out = last_out_[end];
    if (!ideal_) read_pins(end, out);
    last_out_[end] = out;
    const AxiPortIn& in = last_in_[end];
    if (out.sub_r_valid && in.sub_r_ready) delivered_slots[end] += 5;
    if (out.sub_b_valid && in.sub_b_ready) delivered_slots[end] += 1;
    driver_[end]->sample(out, time);
    memory_[end]->sample(out, time);
  }
  if (ideal_) ideal_->update(last_in_, last_out_, time);
}

void AxiTraffic::mark_lossy(int destination) {
  for (auto& list : expected_[destination]) {
    for (auto& issued : list) issued.lossy = true;
  }
  for (auto& write : mgr_writes_[destination]) write.lossy = true;
}

void AxiTraffic::reset(int end, bool asserted, bool both) {
  uint64_t time = bench_.time();
  if (!asserted) {
    if (in_reset_[end]) driver_[end]->released = true;
    in_reset_[end] = false;
    return;
  }
  if (in_reset_[end]) return;
  in_reset_[end] = true;
  driver_[end]->drop_all(time);
  memory_[end]->reset();
  mgr_writes_[end].clear();
  mark_lossy(0);
  mark_lossy(1);
  link_next_[end].fill(0);
  link_w_next_[end] = 0;
  session_restart_.fill(true);
  fresh_flits_.fill(0);

  // A link reset frees every tag, so no zombie survives it
  for (int side = 0; side < 2; side++) {
    driver_[side]->forget_zombies();
    driver_[side]->zombie_window = false;
  }
  if (!both) {
    int survivor = 1 - end;
    driver_[survivor]->flag_outstanding(time, false);
    driver_[survivor]->error_window = true;
    survivor_window_[survivor] = true;
  }
}

void AxiTraffic::link_down(bool down) {
  link_down_ = down;
  for (int end = 0; end < 2; end++) {
    if (down) {
      driver_[end]->flag_outstanding(bench_.time(), true);
      mark_lossy(end);
    }
    driver_[end]->error_window = down || survivor_window_[end];
    driver_[end]->zombie_window = down;
  }
}

bool AxiTraffic::idle() const { return driver_[0]->idle() && driver_[1]->idle(); }

// REQUESTS AT THE FAR MANAGER
// They must arrive in the order the subordinate took them, with every field unchanged. A request
// caught by a reset or LINK_DOWN may be missing.
void AxiTraffic::mgr_request(int end, int kind, const AxiAx& ax) {
  delivered_slots[end] += 1;
  auto& list = expected_[end][kind];
  while (!list.empty() && list.front().lossy && !(list.front().ax == ax)) list.pop_front();
  if (list.empty()) {
    report_.error(bench_.time(), "end %d manager issued %s ID %d at %016llx with no such request taken at the far end",
                  end, kind == kWrite ? "AW" : "AR", ax.id, static_cast<unsigned long long>(ax.addr));
    return;
  }
  Issued issued = list.front();
  list.pop_front();
  if (!(issued.ax == ax)) {
    report_.error(bench_.time(),
                  "end %d manager %s ID %d addr %016llx len %d size %d burst %d, expected ID %d addr %016llx len %d "
                  "size %d burst %d (or another field differs)",
                  end, kind == kWrite ? "AW" : "AR", ax.id, static_cast<unsigned long long>(ax.addr), ax.len, ax.size,
                  ax.burst, issued.ax.id, static_cast<unsigned long long>(issued.ax.addr), issued.ax.len,
                  issued.ax.size, issued.ax.burst);
  }
  if (kind == kWrite) {
    MgrWrite write;
    write.source = issued.source;
    write.serial = issued.serial;
    write.len = ax.len;
    write.lossy = issued.lossy;
    mgr_writes_[end].push_back(write);
  }
}

void AxiTraffic::mgr_w(int end, const AxiBeat& beat) {
  delivered_slots[end] += 5;
  auto& list = mgr_writes_[end];
  if (list.empty()) return;
  MgrWrite& write = list.front();
  int index = write.beats++;
  AxiTxn* txn = driver_[write.source]->find(write.serial);
  bool cut = write.lossy || txn == nullptr || txn->flagged;
  bool closing = beat.strb == 0;
  if (txn && index < static_cast<int>(txn->w.size()) && !beat.same_w(txn->w[index]) && !(cut && closing)) {
    report_.error(bench_.time(), "end %d manager W beat %d of write ID %d differs from the beat taken at end %d%s", end,
                  index, txn->ax.id, write.source, cut ? " and is not a WSTRB 0 closing beat" : "");
  }
  if (write.beats == write.len + 1) list.pop_front();
}

// MESSAGE LAYER AT THE TRANSMIT PINS
void AxiTraffic::sequenced(const FlitSeen& seen, bool first) {
  if (!first) return;
  int transmitter = seen.end;
  if (session_restart_[transmitter] && seen.trailer.seq == 0) {
    session_restart_[transmitter] = false;
    for (auto& assembly : assembly_[transmitter]) assembly.words.clear();
    for (auto& owners : tag_owner_[transmitter]) owners.fill(0);

    // The link reset emptied the AXI queues, so no W message of a cut write follows. A write whose AW
    // was taken once the new session ran is not cut, even when its early W beats made it flagged.
    // The subordinate opens at link up, a marker run and a flit before the monitor locks on the new
    // session, and takes nothing in the bring-up before that, so the boundary moves back by a margin
    // that lies inside the bring-up.
    AxiDriver& source = *driver_[transmitter];
    uint64_t fresh = fresh_flits_[transmitter];
    for (uint64_t serial : source.taken_order(kWrite)) {
      AxiTxn* txn = source.find(serial);
      bool cut = txn && txn->flagged && (fresh == 0 || txn->ax_time + kSessionMargin < fresh);
      if (cut) txn->link_w = txn->ax.beats();
    }
  }
  for (int k = 0; k < seen.trailer.used_slots; k++) {
    int vc = seen.trailer.slot_vc[k];
    if (vc > kVcAxiRsp) continue;
    Assembly& assembly = assembly_[transmitter][vc];
    const uint32_t* slot = flit_slot(seen.flit, k);
    if (assembly.words.empty()) assembly.length = msg_len(vc, slot);
    assembly.words.insert(assembly.words.end(), slot, slot + kSlotWords);
    if (static_cast<int>(assembly.words.size()) == assembly.length * kSlotWords) {
      link_message(transmitter, vc, assembly.words, seen.time);
      assembly.words.clear();
    }
  }
}

void AxiTraffic::link_message(int transmitter, int vc, const std::vector<uint32_t>& words, uint64_t time) {
  const uint32_t* header = words.data();
  bool lenient = link_down_ || survivor_window_[0] || survivor_window_[1];
  AxiDriver& source = *driver_[transmitter];

  if (vc == kVcAxiReq) {
    AxiAx ax;
    int kind = field(header, 0, 1) ? kWrite : kRead;
    int tag = static_cast<int>(field(header, 1, 6));
    ax.id = static_cast<int>(field(header, 7, 4));
    ax.addr = field(header, 11, 64);
    ax.len = static_cast<int>(field(header, 75, 8));
    ax.size = static_cast<int>(field(header, 83, 3));
    ax.burst = static_cast<int>(field(header, 86, 2));
    ax.lock = field(header, 88, 1);
    ax.cache = static_cast<int>(field(header, 89, 4));
    ax.prot = static_cast<int>(field(header, 93, 3));
    ax.qos = static_cast<int>(field(header, 96, 4));
    ax.region = static_cast<int>(field(header, 100, 4));
    ax.user = static_cast<uint32_t>(field(header, 104, 24));

    auto& order = source.taken_order(kind);
    size_t& next = link_next_[transmitter][kind];
    AxiTxn* txn = nullptr;
    while (next < order.size()) {
      AxiTxn* candidate = source.find(order[next]);
      next++;
      if (candidate && candidate->ax == ax) {
        txn = candidate;
        break;
      }
      if (candidate && !candidate->flagged) {
        report_.error(time, "end %d VC 0 %s request ID %d at %016llx, expected ID %d at %016llx next", transmitter,
                      kind == kWrite ? "write" : "read", ax.id, static_cast<unsigned long long>(ax.addr),
                      candidate->ax.id, static_cast<unsigned long long>(candidate->ax.addr));
        return;
      }
    }
    if (!txn) {
      if (!lenient) {
        report_.error(time, "end %d VC 0 request ID %d at %016llx was never taken at its subordinate", transmitter,
                      ax.id, static_cast<unsigned long long>(ax.addr));
      }
      return;
    }
    uint64_t owner = tag_owner_[transmitter][kind][tag];
    AxiTxn* holder = owner ? source.find(owner - 1) : nullptr;
    if (holder && holder != txn && holder->awaiting_response()) {
      report_.error(time, "end %d VC 0 request ID %d reuses %s tag %d before the response of ID %d from before "
                    "LINK_DOWN went by", transmitter, ax.id, kind == kWrite ? "write" : "read", tag, holder->ax.id);
    } else if (holder && holder != txn && !holder->flagged) {
      report_.error(time, "end %d VC 0 request uses %s tag %d, still held by ID %d at %016llx", transmitter,
                    kind == kWrite ? "write" : "read", tag, holder->ax.id,
                    static_cast<unsigned long long>(holder->ax.addr));
    }
    tag_owner_[transmitter][kind][tag] = txn->serial + 1;
    if (kind == kWrite && txn->w_tag >= 0 && txn->w_tag != tag) {
      report_.error(time, "end %d W messages carried tag %d, their request tag %d", transmitter, txn->w_tag, tag);
    }
    txn->tag = tag;
    return;
  }

  if (vc == kVcAxiWr) {
    int tag = static_cast<int>(field(header, 0, 6));
    AxiBeat beat;
    beat.last = field(header, 6, 1);
    beat.strb = field(header, 7, 64);
    for (int i = 0; i < kAxiBusWords; i++) beat.data[i] = words[kSlotWords + i];
    auto& order = source.taken_order(kWrite);
    size_t& next = link_w_next_[transmitter];
    while (next < order.size()) {
      AxiTxn* txn = source.find(order[next]);
      bool abandoned = txn && txn->flagged && txn->tag >= 0 && txn->tag != tag;

      // A write taken in LINK_DOWN completes without a tag and sends nothing
      bool silent = txn && txn->zombie && txn->tag < 0 && txn->ax_taken && txn->w_taken == txn->ax.beats() &&
                    txn->link_w == 0 && source.retired(order[next]);
      if (txn && txn->link_w < txn->ax.beats() && !abandoned && !silent) break;
      next++;
    }
    if (next == order.size()) {
      if (!lenient) report_.error(time, "end %d VC 1 W message with tag %d and no write taken for it", transmitter, tag);
      return;
    }
    AxiTxn& txn = *source.find(order[next]);
    int index = txn.link_w++;
    if (txn.tag < 0) txn.w_tag = tag;

    // A burst cut by LINK_DOWN goes on with its own beats, then WSTRB 0 beats up to its full length
    if (txn.zombie) {
      bool own = index < static_cast<int>(txn.w.size()) && beat.same_w(txn.w[index]);
      bool blank = beat.strb == 0 && beat.data == AxiBeat().data;
      if (blank && !own) txn.closing = true;
      if (blank) stats_.closing_w += !own;
      if (txn.tag >= 0 && txn.tag != tag) {
        report_.error(time, "end %d VC 1 W beat %d of cut write ID %d carries tag %d, its request tag %d", transmitter,
                      index, txn.ax.id, tag, txn.tag);
      }
      if (beat.last != (index == txn.ax.len)) {
        report_.error(time, "end %d VC 1 W beat %d of cut write ID %d (%d beats) has WLAST %d", transmitter, index,
                      txn.ax.id, txn.ax.beats(), beat.last);
      } else if (txn.closing && !blank) {
        report_.error(time, "end %d VC 1 W beat %d of cut write ID %d follows its closing beats and is not WSTRB 0",
                      transmitter, index, txn.ax.id);
      } else if (!own && !blank) {
        report_.error(time, "end %d VC 1 W beat %d of cut write ID %d is neither its own beat nor a WSTRB 0 beat",
                      transmitter, index, txn.ax.id);
      }
      return;
    }

    // Around a reset a beat may belong to a cut burst, closed with WSTRB 0
    if (lenient || txn.flagged) {
      if (!lenient && beat.strb != 0 && index < txn.w_taken && !beat.same_w(txn.w[index])) {
        report_.error(time, "end %d VC 1 W beat %d of write ID %d carries data it was never given", transmitter, index,
                      txn.ax.id);
      }
      return;
    }
    if (txn.tag >= 0 && txn.tag != tag) {
      report_.error(time, "end %d VC 1 W beat %d of write ID %d carries tag %d, its request tag %d", transmitter, index,
                    txn.ax.id, tag, txn.tag);
    }
    if (index < txn.w_taken && !beat.same_w(txn.w[index])) {
      report_.error(time, "end %d VC 1 W beat %d of write ID %d differs from the beat taken at the port", transmitter,
                    index, txn.ax.id);
    } else if (index >= txn.w_taken) {
      report_.error(time, "end %d VC 1 W beat %d of write ID %d sent before the port took it", transmitter, index,
                    txn.ax.id);
    }
    return;
  }

  // Responses from the manager of this end, for tags of the far subordinate
  bool is_b = header[0] & 1u;
  int tag = static_cast<int>(field(header, 1, 6));
  int resp = static_cast<int>(field(header, 7, 2));
  int receiver = 1 - transmitter;
  int kind = is_b ? kWrite : kRead;
  uint64_t owner = tag_owner_[receiver][kind][tag];
  AxiTxn* txn = owner ? driver_[receiver]->find(owner - 1) : nullptr;
  if (!txn) {
    if (!lenient && !owner) {
      report_.error(time, "end %d VC 2 %s for %s tag %d, which holds no transaction", transmitter, is_b ? "B" : "R",
                    is_b ? "write" : "read", tag);
    }
    return;
  }
  arrivals_[receiver][is_b].push_back(txn->serial);
  int count = ++txn->link_responses;
  int expected = region_resp(txn->ax.addr, txn->ax.lock);
  if (resp != expected && !txn->flagged) {
    report_.error(time, "end %d VC 2 %s for tag %d carries %s, expected %s", transmitter, is_b ? "B" : "R", tag,
                  resp_name(resp), resp_name(expected));
  }
  if (is_b && txn->zombie && txn->link_w != txn->ax.beats()) {
    report_.error(time, "end %d VC 2 B for cut write tag %d after %d of its %d W messages", transmitter, tag,
                  txn->link_w, txn->ax.beats());
  }
  if (is_b) {
    if (count > 1) report_.error(time, "end %d second VC 2 B for write tag %d", transmitter, tag);
    if (field(header, 9, 119) != 0) report_.error(time, "end %d VC 2 B for tag %d has bits set above 8", transmitter, tag);
  } else {
    bool last = field(header, 9, 1);
    if (count > txn->ax.beats()) {
      report_.error(time, "end %d VC 2 R beat %d for read tag %d of %d beats", transmitter, count, tag,
                    txn->ax.beats());
    } else if (last != (count == txn->ax.beats())) {
      report_.error(time, "end %d VC 2 R for tag %d: last %d on beat %d of %d", transmitter, tag, last, count,
                    txn->ax.beats());
    }
  }
  if (txn->zombie && count == txn->responses_due()) driver_[receiver]->release(txn->serial);
}

// R beats and B responses leave the subordinate in the order they arrived on VC 2
void AxiTraffic::response_order(int end, const AxiTxn& txn, bool is_b) {
  if (ideal_ || txn.flagged || link_down_ || survivor_window_[0] || survivor_window_[1]) return;
  auto& list = arrivals_[end][is_b];
  while (!list.empty()) {
    AxiTxn* front = driver_[end]->find(list.front());
    if (front && !front->flagged) break;
    list.pop_front();
  }
  if (!list.empty() && list.front() == txn.serial) {
    list.pop_front();
    return;
  }
  const AxiTxn* expected = list.empty() ? nullptr : driver_[end]->find(list.front());
  report_.error(bench_.time(), "end %d %s for ID %d at %016llx out of its arrival order%s%s", end, is_b ? "B" : "R beat",
                txn.ax.id, static_cast<unsigned long long>(txn.ax.addr), expected ? ", expected ID " : " (none arrived)",
                expected ? std::to_string(expected->ax.id).c_str() : "");
}

// RESULTS
void AxiTraffic::final_check() {
  if (!used_) return;
  for (int end = 0; end < 2; end++) driver_[end]->final_check(bench_.time());
}

void AxiTraffic::summary() const {
  if (!used_) return;
  int ids = 0;
  for (bool seen : stats_.ids) ids += seen;
  std::printf("AXI: %llu writes and %llu reads taken, %llu and %llu completed; W beats %llu, R beats %llu\n",
              static_cast<unsigned long long>(stats_.taken[kWrite]), static_cast<unsigned long long>(stats_.taken[kRead]),
              static_cast<unsigned long long>(stats_.completed[kWrite]),
              static_cast<unsigned long long>(stats_.completed[kRead]), static_cast<unsigned long long>(stats_.w_beats),
              static_cast<unsigned long long>(stats_.r_beats));
  std::printf("AXI: bursts FIXED %llu INCR %llu WRAP %llu, longest %llu beats, %d IDs, %llu narrow, %llu locked, "
              "%llu W before AW, %llu interleaved R beats, %llu responses reordered at the memories\n",
              static_cast<unsigned long long>(stats_.bursts[0]), static_cast<unsigned long long>(stats_.bursts[1]),
              static_cast<unsigned long long>(stats_.bursts[2]), static_cast<unsigned long long>(stats_.max_len + 1),
              ids, static_cast<unsigned long long>(stats_.narrow), static_cast<unsigned long long>(stats_.locked),
              static_cast<unsigned long long>(stats_.early_w), static_cast<unsigned long long>(stats_.interleaved_r),
              static_cast<unsigned long long>(memory_[0]->reordered + memory_[1]->reordered));
  std::printf("AXI: B OKAY %llu EXOKAY %llu SLVERR %llu DECERR %llu; R beats OKAY %llu EXOKAY %llu SLVERR %llu "
              "DECERR %llu; %llu writes and %llu reads ended in SLVERR after a reset or LINK_DOWN; most outstanding "
              "%d writes, %d reads\n",
              static_cast<unsigned long long>(stats_.resp[kWrite][0]),
              static_cast<unsigned long long>(stats_.resp[kWrite][1]),
              static_cast<unsigned long long>(stats_.resp[kWrite][2]),
              static_cast<unsigned long long>(stats_.resp[kWrite][3]),
              static_cast<unsigned long long>(stats_.resp[kRead][0]),
              static_cast<unsigned long long>(stats_.resp[kRead][1]),
              static_cast<unsigned long long>(stats_.resp[kRead][2]),
              static_cast<unsigned long long>(stats_.resp[kRead][3]),
              static_cast<unsigned long long>(stats_.flagged_errors[kWrite]),
              static_cast<unsigned long long>(stats_.flagged_errors[kRead]), stats_.max_outstanding[kWrite],
              stats_.max_outstanding[kRead]);
}

}  // namespace agd
