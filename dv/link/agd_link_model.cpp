#include "agd_link_model.h"

namespace agd {

const char* vc_name(int vc) {
  static const char* const names[kNumVcs] = {"axi_req", "axi_wr", "axi_rsp", "coh_req",
                                             "coh_snp", "coh_rsp", "coh_data", "stream"};
  return names[vc & 7];
}

// MESSAGE
bool Message::operator==(const Message& other) const {
  if (vc != other.vc) return false;
  int words_used = slots() * kSlotWords;
  for (int i = 0; i < words_used; i++) {
    if (words[i] != other.words[i]) return false;
  }
  return true;
}

// The index and source end sit in the first payload word of every message the bench makes
uint32_t Message::index() const { return vc == kVcStream ? words[4] : words[0]; }

int Message::source() const { return ((vc == kVcStream ? words[5] : words[1]) >> 31) & 1; }

void LatencyStats::add(uint64_t cycles, uint64_t time) {
  count++;
  total += cycles;
  if (cycles < min) min = cycles;
  if (cycles > max) {
    max = cycles;
    max_time = time;
  }
  if (cycles > 40) over_40++;
}

// MODEL
void RefModel::accept(uint64_t time, int end, const Message& message) {
  Expected expected;
  expected.message = message;
  expected.accept_time = time;
  expected.lossy = loss_window_[end];
  queue_[end][message.vc].push_back(expected);
  accepted[end][message.vc]++;
}

void RefModel::deliver(uint64_t time, int end, const Message& message) {
  int source = 1 - end;
  int vc = message.vc;
  auto& queue = queue_[source][vc];

  // Skip over messages allowed to be lost, but only to a match
  size_t match = 0;
  bool found = false;
  for (; match < queue.size(); match++) {
    if (queue[match].message == message) {
      found = true;
      break;
    }
    if (!queue[match].lossy) break;
  }

  if (!found) {
    if (failed_[end][vc]) return;
    failed_[end][vc] = true;
    if (queue.empty()) {
      report_.error(time, "end %d %s: delivered message %u with none expected (duplicate or invented)", end,
                    vc_name(vc), message.index());
    } else {
      const Expected& head = queue.front();
      const char* kind = message.index() < head.message.index() ? "duplicate" : "lost or reordered";
      report_.error(time, "end %d %s: expected message %u, delivered message %u (%s)", end, vc_name(vc),
                    head.message.index(), message.index(),
                    message.index() == head.message.index() ? "content differs" : kind);
    }
    return;
  }

  lost[end] += match;
  for (size_t i = 0; i < match; i++) queue.pop_front();
  latency[end][vc].add(time - queue.front().accept_time, time);
  if (on_deliver) on_deliver(time, end, message, queue.front().accept_time);
  queue.pop_front();
  delivered[end][vc]++;
  delivered_slots[end] += message.slots();
}

void RefModel::reset_event(uint64_t time, int end, bool both) {
  for (int source = 0; source < 2; source++) {
    for (auto& queue : queue_[source]) {
      for (auto& expected : queue) expected.lossy = true;
    }
  }
  if (!both) loss_window_[1 - end] = true;
  report_.note(time, "model: messages in flight marked as possibly lost");
}

void RefModel::session_up(uint64_t time) {
  if (loss_window_[0] || loss_window_[1]) report_.note(time, "model: new session carries flits both ways");
  loss_window_.fill(false);
}

void RefModel::must_deliver(int source, int vc, int64_t from_index, int64_t up_to_index) {
  for (auto& expected : queue_[source][vc]) {
    int64_t index = static_cast<int64_t>(expected.message.index());
    if (index >= from_index && index <= up_to_index) expected.lossy = false;
  }
}

void RefModel::may_lose(int source, int vc) {
  for (auto& expected : queue_[source][vc]) expected.lossy = true;
}

uint64_t RefModel::delivered_total(int end) const {
  uint64_t total = 0;
  for (uint64_t count : delivered[end]) total += count;
  return total;
}

uint64_t RefModel::pending(int source) const {
  uint64_t total = 0;
  for (const auto& queue : queue_[source]) {
    for (const auto& expected : queue) total += expected.lossy ? 0 : 1;
  }
  return total;
}

void RefModel::final_check(uint64_t time) {
  for (int source = 0; source < 2; source++) {
    for (int vc = 0; vc < kNumVcs; vc++) {
      for (const auto& expected : queue_[source][vc]) {
        if (expected.lossy) continue;
        report_.error(time, "end %d %s: message %u accepted at cycle %llu never delivered", 1 - source, vc_name(vc),
                      expected.message.index(), static_cast<unsigned long long>(expected.accept_time));
        break;
      }
    }
  }
}

}  // namespace agd
