#include "agd_link_regs.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "agd_regs.h"

namespace agd {

const char* apb_status_name(ApbStatus status) {
  switch (status) {
    case ApbStatus::kOkay:
      return "OKAY";
    case ApbStatus::kError:
      return "PSLVERR";
    default:
      return "no PREADY";
  }
}

// APB4 DRIVER
// The hook keeps this pointer, so a port is never copied or moved
ApbPort::ApbPort(Bench& bench, int end, uint64_t limit)
    : bench_(bench), end_(end), limit_(limit), was_in_reset_(bench.in_reset(end)) {
  bench.on_cycle.push_back([this] {
    track_reset();
    phase();
  });
}

void ApbPort::track_reset() {
  bool in_reset = bench_.in_reset(end_);
  if (was_in_reset_ && !in_reset) released_at_ = bench_.time() - 1;
  was_in_reset_ = in_reset;
}

void ApbPort::start(uint32_t address, bool write, uint32_t data, uint32_t strobe) {
  Bench::Apb& pins = bench_.apb(end_);
  pins.address = address;
  pins.write = write;
  pins.data = write ? data : 0;
  pins.strobe = strobe;
  pins.select = true;
  pins.enable = false;
  pins.done = false;
  pins.error = false;
  active_ = true;
  setup_done_ = false;
  access_cycles_ = 0;
  result_ = ApbResult();
  result_.start = bench_.time();
}

// Runs after every clock edge: setup phase for one cycle, then access until PREADY
void ApbPort::phase() {
  if (!active_) return;
  Bench::Apb& pins = bench_.apb(end_);
  if (!setup_done_) {
    setup_done_ = true;
    pins.enable = true;
    return;
  }
  if (pins.done) {
    result_.status = pins.error ? ApbStatus::kError : ApbStatus::kOkay;
    result_.data = pins.read_data;
    result_.end = bench_.time() - 1;
    pins.select = false;
    pins.enable = false;
    pins.strobe = 0xf;
    active_ = false;
    check(pins);
    return;
  }
  if (++access_cycles_ > limit_) {
    result_.status = ApbStatus::kTimeout;
    result_.end = bench_.time();
    abandon();
  }
}

// Two wait states on every local access, and PRDATA 0 unless a read completes without error. The
// adapter leaves reset on the second clock edge with rst_n high, and an access phase that starts
// before the cycle after that edge is taken in it, so PREADY comes four cycles after the release.
void ApbPort::check(const Bench::Apb& pins) {
  if ((pins.write || pins.error) && result_.data != 0) {
    bench_.report().error(bench_.time(), "end %d APB %s of 0x%03x ended with PRDATA 0x%08x", end_,
                          pins.write ? "write" : "error read", pins.address, result_.data);
  }
  if (pins.address >= kRemoteBase) return;
  uint64_t expected = std::max(result_.start + 3, released_at_ + 4);
  if (result_.end != expected) {
    bench_.report().error(bench_.time(), "end %d APB access to 0x%03x with setup in cycle %llu ended in cycle %llu, "
                          "expected %llu (rst_n released in cycle %llu)", end_, pins.address,
                          static_cast<unsigned long long>(result_.start), static_cast<unsigned long long>(result_.end),
                          static_cast<unsigned long long>(expected), static_cast<unsigned long long>(released_at_));
  }
}

// Drops the transfer from the pins, for a bound that ran out or a requester put in reset
void ApbPort::abandon() {
  Bench::Apb& pins = bench_.apb(end_);
  pins.select = false;
  pins.enable = false;
  pins.strobe = 0xf;
  active_ = false;
}

bool ApbPort::poll() { return !active_; }

ApbResult ApbPort::wait() {
  bench_.run_until([this] { return !active_; }, limit_ + 4);
  if (active_) {
    result_.status = ApbStatus::kTimeout;
    abandon();
  }
  return result_;
}

ApbResult ApbPort::read(uint32_t address) {
  start(address, false);
  return wait();
}

ApbResult ApbPort::write(uint32_t address, uint32_t data, uint32_t strobe) {
  start(address, true, data, strobe);
  return wait();
}

uint32_t ApbPort::read_ok(uint32_t address) {
  ApbResult result = read(address);
  if (!result.ok()) {
    bench_.report().error(bench_.time(), "end %d APB read of 0x%03x ended with %s", end_, address,
                          apb_status_name(result.status));
  }
  return result.data;
}

void ApbPort::write_ok(uint32_t address, uint32_t data, uint32_t strobe) {
  ApbResult result = write(address, data, strobe);
  if (!result.ok()) {
    bench_.report().error(bench_.time(), "end %d APB write of 0x%08x to 0x%03x ended with %s", end_, data, address,
                          apb_status_name(result.status));
  }
}

void ApbPort::read_error(uint32_t address) {
  ApbResult result = read(address);
  if (!result.error()) {
    bench_.report().error(bench_.time(), "end %d APB read of 0x%03x ended with %s, expected PSLVERR", end_, address,
                          apb_status_name(result.status));
  }
}

void ApbPort::write_error(uint32_t address, uint32_t data) {
  ApbResult result = write(address, data);
  if (!result.error()) {
    bench_.report().error(bench_.time(), "end %d APB write to 0x%03x ended with %s, expected PSLVERR", end_, address,
                          apb_status_name(result.status));
  }
}

bool apb_both(Bench& bench, ApbPort& first, ApbPort& second) {
  uint64_t limit = std::max(first.limit(), second.limit()) + 4;
  bench.run_until([&] { return !first.busy() && !second.busy(); }, limit);
  if (first.busy()) first.abandon();
  if (second.busy()) second.abandon();
  return first.result().ok() && second.result().ok();
}

// REGISTER MAP
const char* access_name(RegAccess access) {
  static const char* const names[] = {"RO", "RW", "WO", "W1C", "RC"};
  return names[static_cast<int>(access)];
}

const std::vector<RegSpec>& spec_registers() {
  using A = RegAccess;
  static const std::vector<RegSpec> table = [] {
    constexpr bool small = kNumLanes == kSmallConfig.num_lanes;
    constexpr uint32_t lanes_lo = kPhysLanes >= 32 ? 0xffffffffu : (1u << kPhysLanes) - 1;
    constexpr uint32_t lanes_hi = kPhysLanes > 32 ? (1u << (kPhysLanes - 32)) - 1 : 0;
    std::vector<RegSpec> regs = {
        {"ID", 0x000, A::kRO, kIdValue, 0xffffffffu, false},
        {"CTRL", 0x004, A::kRW, small ? 0x07u : 0x27u, 0x00000137u, false},
        {"CMD", 0x008, A::kWO, 0, 0x7, false},
        {"STATUS", 0x00C, A::kRO, 0, 0x3ffff177u, true},
        {"IRQ_STATUS", 0x010, A::kW1C, 0, 0xff, true},
        {"IRQ_ENABLE", 0x014, A::kRW, 0, 0xff, false},
        {"REPLAY_CFG", 0x018, A::kRW, 0x00840400u, 0x00ffffffu, false},
        {"TRAIN_CFG", 0x01C, A::kRW, 0x00400200u, 0xffffffffu, false},
        {"WRR", 0x020, A::kRW, 0x55555555u, 0xffffffffu, false},
        {"FAST_CAP", 0x024, A::kRW, 0x4, 0xf, false},
        {"SB_CFG", 0x028, A::kRW, 0x00080640u, 0x000fffffu, false},
        {"LANE_DISABLE_LO", 0x02C, A::kRW, 0, lanes_lo, false},
        {"LANE_DISABLE_HI", 0x030, A::kRW, 0, lanes_hi, false},
        {"LANE_FAILED_LO", 0x034, A::kRO, 0, lanes_lo, true},
        {"LANE_FAILED_HI", 0x038, A::kRO, 0, lanes_hi, true},
        {"TX_MAP_LO", 0x040, A::kRO, 0, 0xffffffffu, true},
        {"TX_MAP_HI", 0x044, A::kRO, 0, 0x00f300ffu, true},
        {"RX_MAP_LO", 0x048, A::kRO, 0, 0xffffffffu, true},
        {"RX_MAP_HI", 0x04C, A::kRO, 0, 0x00f300ffu, true},
        {"CRC_ERRORS", 0x060, A::kRC, 0, 0xffffffffu, true},
        {"NAKS", 0x064, A::kRC, 0, 0xffffffffu, true},
        {"REPLAYS", 0x068, A::kRC, 0, 0xffffffffu, true},
        {"DUPLICATES", 0x06C, A::kRC, 0, 0xffffffffu, true},
        {"RETRAINS", 0x070, A::kRC, 0, 0xffffffffu, true},
        {"LOST_FLITS", 0x074, A::kRC, 0, 0xffffffffu, true},
        {"ACK_OUT_OF_WINDOW", 0x078, A::kRC, 0, 0xffffffffu, true},
        {"OVERRUNS", 0x07C, A::kRC, 0, 0xffffffffu, true},
        {"ERRLOG_PTR", 0x280, A::kRO, 0, 0x10f, false},
        {"SHADOW_CTRL", 0x300, A::kRW, 0x7, 0x7, false},
        {"COMMIT", 0x304, A::kWO, 0, 0x1, false},
        {"CFG_STATUS", 0x308, A::kRO, 0, 0x03ff0031u, true},
        {"DRAIN_CFG", 0x30C, A::kRW, 0x00010000u, 0x00ffffffu, false},
    };
    static char names[8 + 40 + 32][16];
    int n = 0;
    for (int v = 0; v < kNumVcs; v++, n++) {
      std::snprintf(names[n], sizeof names[n], "CREDIT_%d", v);
      regs.push_back({names[n], 0x080u + 4u * v, A::kRO, static_cast<uint32_t>(kRxBufDepth), 0x0fff0fffu, true});
    }
    for (int p = 0; p < kPhysLanes; p++, n++) {
      std::snprintf(names[n], sizeof names[n], "LANE_ERR_%d", p);
      regs.push_back({names[n], 0x100u + 4u * p, A::kRC, 0, 0xffffu, true});
    }
    for (int i = 0; i < 16; i++) {
      std::snprintf(names[n], sizeof names[n], "ERRLOG_%d_0", i);
      regs.push_back({names[n++], 0x200u + 8u * i, A::kRO, 0, 0xff3f07ffu, true});
      std::snprintf(names[n], sizeof names[n], "ERRLOG_%d_1", i);
      regs.push_back({names[n++], 0x204u + 8u * i, A::kRO, 0, 0xffffffffu, true});
    }
    return regs;
  }();
  return table;
}

const RegSpec* spec_register(const char* name) {
  for (const RegSpec& reg : spec_registers()) {
    if (std::strcmp(reg.name, name) == 0) return &reg;
  }
  return nullptr;
}

CfgStatus CfgStatus::decode(uint32_t value) {
  CfgStatus status;
  status.pending = value & 1u;
  status.epoch = (value >> 4) & 3;
  status.switch_seq = (value >> 16) & 0x3ff;
  return status;
}

// STACK TRACKER
std::string hex_list(const std::vector<uint32_t>& words) {
  std::string list;
  for (uint32_t word : words) {
    char text[16];
    std::snprintf(text, sizeof text, " %08x", word);
    list += text;
  }
  return list.empty() ? " nothing" : list;
}

int stack_of_vc(int vc) {
  if (vc <= kVcAxiRsp) return 0;
  if (vc <= kVcCohData) return 1;
  return 2;
}

StackTracker::StackTracker(Bench& bench) : bench_(bench) {
  commits_.push_back(kStacksAll);
  // First transmissions only, because a replay of a flit packed before the switch carries the old epoch
  bench.checker().on_sequenced = [this, previous = bench.checker().on_sequenced](const FlitSeen& seen, bool first) {
    if (previous) previous(seen, first);
    if (first) flit(seen);
  };
  bench.on_cycle.push_back([this] { ports(); });
}

void StackTracker::expect_commit(uint32_t enable) { commits_.push_back(enable & kStacksAll); }

void StackTracker::link_reset() {
  commits_.assign(1, kStacksAll);
  count_.fill(0);
  epoch_.fill(0);
  enable_.fill(kStacksAll);
  opened_early_.fill(0);
}

void StackTracker::flit(const FlitSeen& seen) {
  if ((!seen.crc_ok && !seen.poisoned) || !seen.trailer.sequenced()) return;
  int end = seen.end;
  int epoch = seen.trailer.cfg_epoch;
  if (epoch != epoch_[end]) {
    int other = 1 - end;
    size_t next = count_[end] + 1;
    if (epoch != static_cast<int>(next % 4)) {
      epoch_errors_++;
      bench_.report().error(seen.time, "end %d flit seq %d carries epoch %d after epoch %d", end, seen.trailer.seq,
                            epoch, epoch_[end]);
    } else if (next >= commits_.size()) {
      epoch_errors_++;
      bench_.report().error(seen.time, "end %d switched to epoch %d with no commit outstanding", end, epoch);
    } else if (count_[other] + 1 < next || count_[other] > next) {
      // Live epochs never differ by more than one step
      epoch_errors_++;
      bench_.report().error(seen.time, "end %d switched to epoch %d while end %d sends epoch %d", end, epoch, other,
                            epoch_[other]);
    }
    count_[end] = next;
    epoch_[end] = epoch;
    enable_[end] = next < commits_.size() ? commits_[next] : kStacksAll;
    switch_time_[end] = seen.time;
    switch_seq_[end] = seen.trailer.seq;
    switch_empty_[end] = seen.trailer.seq_empty && seen.trailer.used_slots == 0;
    for (int stack = 0; stack < 3; stack++) {
      uint32_t bit = 1u << stack;
      if ((enable_[end] & bit) && opened_early_[end] & bit) {
        if (seen.time > first_open_[end][stack] + kOpenSlack) {
          bench_.report().error(seen.time, "end %d stack %d port took messages from cycle %llu, %llu cycles before "
                                "its transmitter switched", end, stack,
                                static_cast<unsigned long long>(first_open_[end][stack]),
                                static_cast<unsigned long long>(seen.time - first_open_[end][stack]));
        }
      }
    }
    opened_early_[end] = 0;
    bench_.report().note(seen.time, "end %d switched to epoch %d at seq %d%s, stacks %x", end, epoch, seen.trailer.seq,
                         switch_empty_[end] ? " (sequenced empty flit)" : "", enable_[end]);
    for (auto& listener : on_switch) listener(end, epoch, seen);
  }

  // Messages of a stack the epoch disables are dropped at the far receiver
  uint32_t enable = enable_[end];
  for (int slot = 0; slot < seen.trailer.used_slots && slot < kMsgSlots; slot++) {
    int vc = seen.trailer.slot_vc[slot];
    if (enable & (1u << stack_of_vc(vc))) continue;
    disabled_messages_[end]++;
    bench_.model().may_lose(end, vc);
    if (disabled_messages_[end] > 1) continue;
    bench_.report().error(seen.time, "end %d flit seq %d epoch %d carries %s, whose stack the epoch disables, so the far "
                          "end drops it", end, seen.trailer.seq, epoch, vc_name(vc));
  }
}

// A port opens only after its own transmitter has switched, seen at the pins a pipeline later
void StackTracker::ports() {
  for (int end = 0; end < kEnds; end++) {
    if (bench_.in_reset(end)) continue;
    for (int port = 0; port < kPortVcs; port++) {
      int stack = stack_of_vc(port_vc(port));
      uint32_t bit = 1u << stack;
      if (enable_[end] & bit) continue;
      if (!bench_.tx_ready(end, port)) continue;
      bool enabling = count_[end] + 1 < commits_.size() && (commits_[count_[end] + 1] & bit);
      if (!enabling) {
        if (!reported_[end]) {
          reported_[end] = true;
          bench_.report().error(bench_.time(), "end %d %s ready high while its stack is disabled", end,
                                vc_name(port_vc(port)));
        }
        continue;
      }
      if (!(opened_early_[end] & bit)) {
        opened_early_[end] |= bit;
        first_open_[end][stack] = bench_.time();
      } else if (bench_.time() > first_open_[end][stack] + kOpenSlack && !reported_[end]) {
        reported_[end] = true;
        bench_.report().error(bench_.time(), "end %d %s ready high for %llu cycles while its stack is disabled", end,
                              vc_name(port_vc(port)),
                              static_cast<unsigned long long>(bench_.time() - first_open_[end][stack]));
      }
    }
  }
}

// DELIVERY GAPS
GapWatch::GapWatch(Bench& bench, int end, uint32_t stack) : bench_(bench), end_(end), stack_(stack) {
  bench.on_cycle.push_back([this] { cycle(); });
  restart();
}

void GapWatch::restart() {
  last_ = bench_.time();
  longest_ = 0;
  longest_start_ = last_;
  deliveries_ = 0;
  seen_ = 0;
  for (int vc = 0; vc < kNumVcs; vc++) {
    if (stack_ & (1u << stack_of_vc(vc))) seen_ += bench_.model().delivered[end_][vc];
  }
}

void GapWatch::cycle() {
  uint64_t total = 0;
  for (int vc = 0; vc < kNumVcs; vc++) {
    if (stack_ & (1u << stack_of_vc(vc))) total += bench_.model().delivered[end_][vc];
  }
  if (total == seen_) return;
  deliveries_ += total - seen_;
  seen_ = total;
  uint64_t now = bench_.time() - 1;
  uint64_t gap = now - last_;
  if (gap > longest_) {
    longest_ = gap;
    longest_start_ = last_;
  }
  last_ = now;
}

uint64_t GapWatch::longest() const {
  uint64_t open = bench_.time() - 1 - last_;
  return open > longest_ ? open : longest_;
}

bool registers_answer(Bench& bench, ApbPair& apb) {
  for (int end = 0; end < kEnds; end++) {
    ApbResult id = apb[end].read(AGD_ID);
    if (id.ok() && id.data == kIdValue) continue;
    bench.report().error(bench.time(), "end %d ID read ended with %s, 0x%08x: no register file", end,
                         apb_status_name(id.status), id.data);
    return false;
  }
  return true;
}

}  // namespace agd
