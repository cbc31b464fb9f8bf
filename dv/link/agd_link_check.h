#pragma once

#include <array>
#include <deque>
#include <cstdint>
#include <functional>
#include <vector>

#include "agd_link_format.h"
#include "agd_link_monitor.h"
#include "agd_link_report.h"

namespace agd {

struct DirectionStats {
  uint64_t new_flits = 0;
  uint64_t replayed_flits = 0;
  uint64_t idle_flits = 0;
  uint64_t empty_flits = 0;
  uint64_t old_session_flits = 0;
  uint64_t exempt_flits = 0;
  uint64_t nak_episodes = 0;
  uint64_t new_slots = 0;
  std::array<uint64_t, kNumVcs> messages{};
};

// Flit-layer checks of both directions, from what the two monitors see at the transmit pins
class LinkChecker {
 public:
  LinkChecker(Report& report, int rx_buf_depth, int beat_slots, int replay_timeout);

  void attach(LaneMonitor& monitor);
  void set_delay(int end, int cycles) { delay_[end] = cycles; }
  void reset_event(uint64_t time, int end, bool both);
  void tick(uint64_t time);

  // True while every lane of a transmitter's map reaches the far end unharmed
  std::function<bool(int)> channel_intact;

  // Called for every sequenced flit of a current session, new or replayed
  std::function<void(const FlitSeen&, bool first)> on_sequenced;
  std::vector<std::function<void(const FlitSeen&, bool first)>> sequenced_listeners;

  const DirectionStats& stats(int end) const { return direction_[end].stats; }
  int credit_left(int end, int vc) const;
  // Oldest and newest message index of a VC whose flit the far end has acknowledged in this
  // session, or -1
  int64_t first_acked_index(int end, int vc) const { return direction_[end].first_acked_index[vc]; }
  int64_t acked_index(int end, int vc) const { return direction_[end].acked_index[vc]; }
  bool session_fresh(int end) const { return fresh_[end]; }
  int last_seq(int end) const { return direction_[end].last_new; }
  int acked_seq(int end) const { return direction_[end].acked; }  // newest ACK or NAK seq seen from the far end

 private:
  struct Stored {
    bool valid = false;
    uint32_t used_slots = 0;
    std::array<uint32_t, 60> words{};
    std::array<int, kMsgSlots> slot_vc{};
    int cfg_epoch = 0;
    bool seq_empty = false;
  };

  // Checks of one direction, indexed by its transmitting end
  struct Direction {
    int last_new = -1;
    int acked = kSeqMod - 1;
    std::vector<Stored> store = std::vector<Stored>(kSeqMod);
    std::array<int, kNumVcs> remaining{};
    std::array<uint32_t, kNumVcs> consumed{};
    CreditCounts advertised{};
    std::array<bool, kNumVcs> advertised_valid{};
    bool nak_open = false;
    bool resend_pending = false;
    int resend_seq = 0;
    int64_t resend_budget = 0;
    uint64_t quiet_cycles = 0;
    std::array<uint32_t, kNumVcs> message_index{};
    std::array<int64_t, kNumVcs> first_acked_index{};
    std::array<int64_t, kNumVcs> acked_index{};
    std::deque<std::array<int64_t, 3>> completed;  // seq, VC, message index
    int ready_epoch = -1;  // epoch the far receiver last reported ready on
    bool reported_ready = false;
    int reported_epoch = -1;
    bool far_reset = false;
    DirectionStats stats;
  };

  void flit(const FlitSeen& seen);
  void transmitted(const FlitSeen& seen, Direction& direction);
  void new_flit(const FlitSeen& seen, Direction& direction);
  void far_status(uint64_t time, int receiver_end, bool rx_ready, int rx_epoch);
  void far_trailer(const FlitSeen& seen, Direction& direction);
  void take_count(const FlitSeen& seen, Direction& direction, int vc, int count, int before, bool held,
                  const char* where);
  void clear(Direction& direction);

  Report& report_;
  int rx_buf_depth_;
  int beat_slots_;
  int replay_timeout_;
  std::array<int, 2> delay_{};
  std::array<bool, 2> fresh_{true, true};
  std::array<Direction, 2> direction_;
  std::array<LaneMonitor*, 2> monitor_{};
};

}  // namespace agd
