#include "agd_link_check.h"

#include <bitset>

namespace agd {

LinkChecker::LinkChecker(Report& report, int rx_buf_depth, int beat_slots, int replay_timeout)
    : report_(report), rx_buf_depth_(rx_buf_depth), beat_slots_(beat_slots), replay_timeout_(replay_timeout) {}

void LinkChecker::attach(LaneMonitor& monitor) {
  int end = monitor.end();
  monitor_[end] = &monitor;
  monitor.on_flit.push_back([this](const FlitSeen& seen) { flit(seen); });
  monitor.on_marker.push_back(
      [this](const MarkerRow& row) { far_status(row.time, row.end, row.rx_ready, row.rx_epoch); });
  monitor.on_unmapped.push_back([this, end](uint64_t) { fresh_[end] = true; });
}

void LinkChecker::clear(Direction& direction) {
  direction.last_new = -1;
  direction.acked = kSeqMod - 1;
  for (auto& stored : direction.store) stored.valid = false;
  direction.remaining.fill(0);
  direction.consumed.fill(0);
  direction.advertised.fill(0);
  direction.advertised_valid.fill(false);
  direction.nak_open = false;
  direction.resend_pending = false;
  direction.quiet_cycles = 0;
  direction.first_acked_index.fill(-1);
  direction.acked_index.fill(-1);
  direction.completed.clear();
}

int LinkChecker::credit_left(int end, int vc) const {
  const Direction& direction = direction_[end];
  if (!direction.advertised_valid[vc]) return 0;
  return credit_diff(direction.advertised[vc], static_cast<int>(direction.consumed[vc]));
}

// A reset of one end starts a new session in both directions. What either end sends counts again
// only after its lanes have gone dark or back to PRBS: at once for the reset end, at its link reset
// for the other.
void LinkChecker::reset_event(uint64_t time, int end, bool both) {
  int other = 1 - end;
  for (int e = 0; e < 2; e++) fresh_[e] = monitor_[e] == nullptr || monitor_[e]->state() == LaneMonitor::State::kNoMap;
  clear(direction_[0]);
  clear(direction_[1]);
  direction_[other].far_reset = true;
  direction_[end].far_reset = both;
  direction_[other].ready_epoch = -1;
  direction_[end].ready_epoch = -1;
  report_.note(time, "%s reset: both directions start a new session", both ? "both ends" : end ? "end 1" : "end 0");
}

// STATUS OF A RECEIVER
void LinkChecker::far_status(uint64_t time, int receiver_end, bool rx_ready, int rx_epoch) {
  if (!fresh_[receiver_end]) return;
  Direction& direction = direction_[1 - receiver_end];
  if (rx_ready != direction.reported_ready || rx_epoch != direction.reported_epoch) {
    report_.note(time, "end %d receiver reports ready %d epoch %d", receiver_end, rx_ready, rx_epoch);
    direction.reported_ready = rx_ready;
    direction.reported_epoch = rx_epoch;
  }
  if (rx_epoch == direction.ready_epoch) {
    if (rx_ready) direction.far_reset = false;
    return;
  }
  int behind = (direction.ready_epoch - rx_epoch) & 0xf;
  if (direction.ready_epoch >= 0 && behind >= 1 && behind <= 7) {
    report_.error(time, "end %d reports receiver epoch %d after reporting ready on epoch %d", receiver_end, rx_epoch,
                  direction.ready_epoch);
    return;
  }
  direction.ready_epoch = rx_ready ? rx_epoch : -1;
  if (rx_ready) direction.far_reset = false;
}

// FLITS
void LinkChecker::flit(const FlitSeen& seen) {
  // A poisoned flit still takes its seq, but the far end never sees its trailer
  if (seen.poisoned) transmitted(seen, direction_[seen.end]);
  if (!seen.crc_ok && !seen.repeat) return;
  int end = seen.end;
  far_status(seen.time, end, seen.trailer.rx_ready, seen.trailer.rx_epoch);
  if (fresh_[end]) far_trailer(seen, direction_[1 - end]);
  transmitted(seen, direction_[end]);
}

void LinkChecker::transmitted(const FlitSeen& seen, Direction& direction) {
  const Trailer& trailer = seen.trailer;
  int end = seen.end;

  // Format
  bool idle = !trailer.sequenced();
  if (trailer.reserved != 0) report_.error(seen.time, "end %d trailer reserved bits %d", end, trailer.reserved);
  for (int k = trailer.used_slots; k < kMsgSlots; k++) {
    bool counts_slot = idle && k == 0;
    if (trailer.slot_vc[k] != 0 || (!counts_slot && !slot_zero(seen.flit, k))) {
      report_.error(seen.time, "end %d flit with %d used slots has slot %d not zero", end, trailer.used_slots, k);
      break;
    }
  }
  if (idle && !idle_slot_top_zero(seen.flit)) {
    report_.error(seen.time, "end %d idle flit has %08x in slot 0 bits 127:96, expected zero", end, seen.flit[3]);
  }
  if (idle && trailer.seq != 0) report_.error(seen.time, "end %d idle flit carries seq %d", end, trailer.seq);

  if (!fresh_[end]) {
    direction.stats.old_session_flits++;
    return;
  }

  // Map agreement with the far receiver
  if (direction.far_reset) {
    direction.stats.exempt_flits++;
  } else if (direction.ready_epoch != seen.map.epoch) {
    report_.error(seen.time, "end %d sent a flit under map epoch %d while the far receiver reports %s", end,
                  seen.map.epoch, direction.ready_epoch < 0 ? "no ready epoch" : "another epoch");
  }

  if (!trailer.sequenced()) {
    direction.stats.idle_flits++;
    return;
  }
  if (trailer.seq_empty) direction.stats.empty_flits++;

  int expected = seq_add(direction.last_new, 1);
  bool first = false;
  if (trailer.seq == expected) {
    first = true;
    new_flit(seen, direction);
  } else if (direction.last_new >= 0 && seq_diff(direction.last_new, trailer.seq) < kSeqWindow &&
             direction.store[trailer.seq].valid) {
    direction.stats.replayed_flits++;
    const Stored& stored = direction.store[trailer.seq];
    bool same = stored.used_slots == static_cast<uint32_t>(trailer.used_slots) && stored.slot_vc == trailer.slot_vc &&
                stored.cfg_epoch == trailer.cfg_epoch && stored.seq_empty == trailer.seq_empty;
    for (int j = 0; j < 60 && same; j++) same = stored.words[j] == seen.flit[j];
    if (!same) report_.error(seen.time, "end %d replayed seq %d differs from its first transmission", end, trailer.seq);
  } else {
    report_.error(seen.time, "end %d sent seq %d, expected new seq %d or a replay within the window", end, trailer.seq,
                  expected);
  }

  if (trailer.seq == seq_add(direction.acked, 1)) direction.quiet_cycles = 0;
  if (direction.resend_pending && trailer.seq == direction.resend_seq) direction.resend_pending = false;
  if (on_sequenced) on_sequenced(seen, first);
  for (auto& listener : sequenced_listeners) listener(seen, first);
}

void LinkChecker::new_flit(const FlitSeen& seen, Direction& direction) {
  const Trailer& trailer = seen.trailer;
  int end = seen.end;
  direction.last_new = trailer.seq;
  Stored& stored = direction.store[trailer.seq];
  stored.valid = true;
  stored.used_slots = trailer.used_slots;
  stored.slot_vc = trailer.slot_vc;
  stored.cfg_epoch = trailer.cfg_epoch;
  stored.seq_empty = trailer.seq_empty;
  for (int j = 0; j < 60; j++) stored.words[j] = seen.flit[j];
  direction.stats.new_flits++;
  direction.stats.new_slots += trailer.used_slots;

  // Message boundaries per VC, and the slot rules of each beat
  std::array<int, kNumVcs> starts{};
  int beats = (kFlitSlots + beat_slots_ - 1) / beat_slots_;
  std::vector<uint32_t> beat_vcs(beats, 0);
  std::vector<std::array<int, kNumVcs>> beat_ends(beats);
  for (int k = 0; k < trailer.used_slots; k++) {
    int vc = trailer.slot_vc[k];
    int beat = k / beat_slots_;
    int length = direction.remaining[vc] == 0 ? msg_len(vc, flit_slot(seen.flit, k)) : 0;
    if (length) {
      direction.remaining[vc] = length;

      // An AXI B response (one slot on VC 2) takes no credit
      if (vc != kVcAxiRsp || length != 1) starts[vc]++;
    }

    // The bench puts a message's index in the first word of its header, or of TDATA for the stream
    int offset = (vc == kVcStream ? 5 : vc_slots(vc)) - direction.remaining[vc];
    if (offset == (vc == kVcStream ? 1 : 0)) direction.message_index[vc] = flit_slot(seen.flit, k)[0];

    if (--direction.remaining[vc] == 0) {
      direction.completed.push_back({trailer.seq, vc, direction.message_index[vc]});
      if (++beat_ends[beat][vc] == 2) {
        report_.error(seen.time, "end %d seq %d: two messages of VC %d end in beat %d", end, trailer.seq, vc, beat);
      }
    }
    beat_vcs[beat] |= 1u << vc;
  }
  for (int beat = 0; beat < beats; beat++) {
    int count = static_cast<int>(std::bitset<32>(beat_vcs[beat]).count());
    if (count > 5) report_.error(seen.time, "end %d seq %d: %d VCs in beat %d", end, trailer.seq, count, beat);
  }

  // Credits: every message started must be covered by the far end's count
  for (int vc = 0; vc < kNumVcs; vc++) {
    if (starts[vc] == 0) continue;
    direction.stats.messages[vc] += starts[vc];
    direction.consumed[vc] = (direction.consumed[vc] + starts[vc]) % kCreditMod;
    if (!direction.advertised_valid[vc]) {
      report_.error(seen.time, "end %d seq %d starts VC %d messages before any credit count of the session", end,
                    trailer.seq, vc);
    } else if (credit_diff(direction.advertised[vc], direction.consumed[vc]) >= kCreditMod / 2) {
      report_.error(seen.time, "end %d seq %d: VC %d consumed %u passes the advertised count %d", end, trailer.seq, vc,
                    direction.consumed[vc], direction.advertised[vc]);
    }
  }
}

// ACK, NAK and credit fields sent back by the receiver of a direction
void LinkChecker::far_trailer(const FlitSeen& seen, Direction& direction) {
  const Trailer& trailer = seen.trailer;
  int receiver = seen.end;
  int ack = trailer.ack_seq;
  int last_sent = direction.last_new >= 0 ? direction.last_new : kSeqMod - 1;
  int span = seq_diff(last_sent, direction.acked);
  int step = seq_diff(ack, direction.acked);
  bool in_window = step <= span;
  if (in_window && step > 0) {
    if (direction.resend_pending && seq_diff(direction.resend_seq, direction.acked) <= step) direction.resend_pending = false;
    direction.acked = ack;
    direction.quiet_cycles = 0;
    while (!direction.completed.empty() &&
           seq_diff(ack, static_cast<int>(direction.completed.front()[0])) <= kSeqWindow) {
      int vc = static_cast<int>(direction.completed.front()[1]);
      if (direction.first_acked_index[vc] < 0) direction.first_acked_index[vc] = direction.completed.front()[2];
      direction.acked_index[vc] = direction.completed.front()[2];
      direction.completed.pop_front();
    }
  } else if (!in_window) {
    if (seq_diff(direction.acked, ack) < kSeqWindow) {
      report_.error(seen.time, "end %d acknowledged %d behind its earlier ACK %d", receiver, ack, direction.acked);
    } else {
      report_.error(seen.time, "end %d acknowledged %d, newest seq sent to it is %d", receiver, ack, last_sent);
    }
  }

  if (trailer.nak && !direction.nak_open) {
    direction.stats.nak_episodes++;
    if (in_window && ack != last_sent) {
      direction.resend_pending = true;
      direction.resend_seq = seq_add(ack, 1);
      direction.resend_budget = delay_[receiver] + 400;
    }
  }
  direction.nak_open = trailer.nak;

  // Slot 0 of an idle flit and the trailer may be stamped in different cycles of one transmission,
  // so both are judged against the counts held before the flit and the newer one is kept.
  CreditCounts before = direction.advertised;
  std::array<bool, kNumVcs> held = direction.advertised_valid;
  if (!trailer.sequenced()) {
    CreditCounts counts = idle_counts(seen.flit);
    for (int vc = 0; vc < kNumVcs; vc++) take_count(seen, direction, vc, counts[vc], before[vc], held[vc], "idle flit");
  }
  int vc = trailer.credit_vc;
  take_count(seen, direction, vc, trailer.credit_count, before[vc], held[vc], "trailer");
}

void LinkChecker::take_count(const FlitSeen& seen, Direction& direction, int vc, int count, int before, bool held,
                             const char* where) {
  int receiver = seen.end;
  if (held && credit_diff(count, before) >= kCreditMod / 2) {
    report_.error(seen.time, "end %d %s credit count of VC %d went back from %d to %d", receiver, where, vc, before,
                  count);
  } else if (!direction.advertised_valid[vc]) {
    direction.advertised[vc] = count;
    direction.advertised_valid[vc] = true;
  } else {
    int forward = credit_diff(count, direction.advertised[vc]);
    if (forward != 0 && forward < kCreditMod / 2) direction.advertised[vc] = count;
  }

  int grant = credit_diff(count, static_cast<int>(direction.consumed[vc]));
  if (grant > rx_buf_depth_ && grant < kCreditMod / 2) {
    report_.error(seen.time, "end %d %s advertises VC %d count %d, more than %d past the %u consumed", receiver, where,
                  vc, count, rx_buf_depth_, direction.consumed[vc]);
  }
}

// TIMERS
void LinkChecker::tick(uint64_t time) {
  for (int end = 0; end < 2; end++) {
    Direction& direction = direction_[end];
    bool sending = monitor_[end] && monitor_[end]->carrying_flits();
    bool flowing = sending && monitor_[1 - end] && monitor_[1 - end]->carrying_flits();

    // A NAK is owed a resend only while it can reach the transmitter, whose own receiver must be
    // aligned to take the trailer that carries it
    bool nak_path = flowing && direction_[1 - end].reported_ready && (!channel_intact || channel_intact(1 - end));
    if (direction.resend_pending && nak_path && --direction.resend_budget < 0) {
      report_.error(time, "end %d did not resend seq %d after the far end's NAK", end, direction.resend_seq);
      direction.resend_pending = false;
    }

    bool outstanding = fresh_[0] && fresh_[1] && direction.last_new >= 0 &&
                       seq_diff(direction.last_new, direction.acked) > 0 &&
                       seq_diff(direction.last_new, direction.acked) <= kSeqWindow;
    // The replay timer runs only while both directions are ACTIVE, which each receiver reports in
    // the trailers and markers at its own pins
    bool timing = flowing && direction.reported_ready && direction_[1 - end].reported_ready;
    if (outstanding && timing) {
      uint64_t limit = static_cast<uint64_t>(replay_timeout_ + delay_[0] + delay_[1] + 600);
      if (++direction.quiet_cycles == limit) {
        report_.error(time, "end %d seq %d neither acknowledged nor resent within the replay timeout", end,
                      seq_add(direction.acked, 1));
      }
    } else {
      direction.quiet_cycles = 0;
    }
  }
}

}  // namespace agd
