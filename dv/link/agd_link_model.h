#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>

#include "agd_link_format.h"
#include "agd_link_report.h"

namespace agd {

// A message as its slots carry it: stream header keep, user, last then TDATA; coherence header then data
struct Message {
  int vc = 0;
  std::array<uint32_t, 20> words{};

  int slots() const { return vc_slots(vc); }
  bool operator==(const Message& other) const;
  uint32_t index() const;
  int source() const;
};

struct LatencyStats {
  uint64_t count = 0;
  uint64_t total = 0;
  uint64_t min = ~0ull;
  uint64_t max = 0;
  uint64_t max_time = 0;  // delivery cycle of the slowest message
  uint64_t over_40 = 0;   // messages slower than the 40-cycle latency target
  void add(uint64_t cycles, uint64_t time);
  double mean() const { return count ? static_cast<double>(total) / count : 0.0; }
};

// Transaction-level model of the link: what each receive port must deliver, in order, exactly once
class RefModel {
 public:
  explicit RefModel(Report& report) : report_(report) {}

  void accept(uint64_t time, int end, const Message& message);
  void deliver(uint64_t time, int end, const Message& message);

  // A reset of one end: what is in flight in either direction may be lost, and so is what the
  // surviving end accepts until the new session carries flits both ways.
  void reset_event(uint64_t time, int end, bool both);
  void session_up(uint64_t time);
  // Messages the far end acknowledged in the session a reset ends sit in its receive buffer and
  // must still arrive. Older ones still listed were lost at an earlier reset and stay lossy.
  void must_deliver(int source, int vc, int64_t from_index, int64_t up_to_index);
  // Messages of a disabled stack are dropped at the far end, so what a source still has queued on
  // that VC may be lost
  void may_lose(int source, int vc);
  bool loss_window_open() const { return loss_window_[0] || loss_window_[1]; }

  void final_check(uint64_t time);

  // Called for every message matched at a receive port, with the cycle its source took it
  std::function<void(uint64_t time, int end, const Message& message, uint64_t accept_time)> on_deliver;

  uint64_t pending(int source) const;
  uint64_t pending_total() const { return pending(0) + pending(1); }
  uint64_t delivered_total(int end) const;

  // COUNTERS, by receiving end
  std::array<std::array<uint64_t, kNumVcs>, 2> delivered{};
  std::array<uint64_t, 2> delivered_slots{};
  std::array<uint64_t, 2> lost{};
  std::array<std::array<LatencyStats, kNumVcs>, 2> latency{};
  std::array<std::array<uint64_t, kNumVcs>, 2> accepted{};

 private:
  struct Expected {
    Message message;
    uint64_t accept_time = 0;
    bool lossy = false;
  };

  Report& report_;
  std::array<std::array<std::deque<Expected>, kNumVcs>, 2> queue_;  // by source end
  std::array<bool, 2> loss_window_{};
  std::array<std::array<bool, kNumVcs>, 2> failed_{};
};

const char* vc_name(int vc);

}  // namespace agd
