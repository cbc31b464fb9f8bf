#include "agd_link_monitor.h"

namespace agd {

LaneMonitor::LaneMonitor(int end, int phys_lanes, int num_lanes, Report& report)
    : end_(end),
      phys_lanes_(phys_lanes),
      num_lanes_(num_lanes),
      report_(report),
      previous_(phys_lanes, 0),
      previous_live_(phys_lanes, 0) {}

void LaneMonitor::step(uint64_t time, const uint32_t* data, const uint8_t* valid, const uint8_t* lane_en) {
  std::vector<uint8_t> live(phys_lanes_);
  std::vector<int> active;
  for (int p = 0; p < phys_lanes_; p++) {
    live[p] = valid[p] && lane_en[p];
    if (live[p]) active.push_back(p);
  }

  bool all_markers = active.size() >= 8;
  for (int p : active) all_markers = all_markers && marker_ok(data[p]);

  // A retrain row: most lanes carry retrain words, and the transmitter leaves the map for TRAIN
  size_t retrain_words = 0;
  int cause = -1;
  for (int p : active) {
    if (!retrain_word_ok(data[p])) continue;
    retrain_words++;
    cause = retrain_word_cause(data[p]);
  }
  bool retrain_row = active.size() >= 8 && 2 * retrain_words > active.size();

  if (active.empty()) {
    if (state_ == State::kMapped) enter_unmapped(time);
  } else if (retrain_row) {
    retrain_rows++;
    last_retrain_cause = cause;
    if (locked_ && row_in_flit_ != 0) report_.error(time, "end %d retrain row inside a flit (row %d)", end_, row_in_flit_);
    if (state_ == State::kMapped) enter_unmapped(time);
  } else if (all_markers) {
    marker_row(time, data, active);
  } else if (state_ == State::kMapped) {
    data_row(time, data, live.data());
  }
  marker_run_ = !active.empty() && all_markers ? marker_run_ + 1 : 0;

  for (int p = 0; p < phys_lanes_; p++) {
    previous_[p] = data[p];
    previous_live_[p] = live[p];
  }
}

// MARKER ROWS
void LaneMonitor::marker_row(uint64_t time, const uint32_t* data, const std::vector<int>& active) {
  marker_rows++;
  MarkerRow row;
  row.time = time;
  row.end = end_;

  // Map from the logical numbers, checked against the ascending-lane rule
  LaneMap map;
  bool consistent = true;
  bool first = true;
  Marker reference = Marker::decode(data[active.front()]);
  for (int p : active) {
    Marker marker = Marker::decode(data[p]);
    if (marker.rx_epoch != reference.rx_epoch || marker.rx_ready != reference.rx_ready) {
      report_.error(time, "end %d marker row: receiver status differs between lanes (lane %d)", end_, p);
      consistent = false;
    }
    if (marker.spare) {
      if (marker.lane != p) {
        report_.error(time, "end %d spare marker on physical lane %d names lane %d", end_, p, marker.lane);
        consistent = false;
      }
      continue;
    }
    if (marker.lane != map.width) {
      report_.error(time, "end %d marker on physical lane %d names logical lane %d, expected %d", end_, p,
                    marker.lane, map.width);
      consistent = false;
    }
    if (first) {
      map.epoch = marker.tx_epoch;
      first = false;
    } else if (marker.tx_epoch != map.epoch) {
      report_.error(time, "end %d marker row mixes map epochs %d and %d (lane %d)", end_, map.epoch,
                    marker.tx_epoch, p);
      consistent = false;
    }
    if (map.width < 32) map.phys[map.width] = p;
    map.mask |= 1ull << p;
    map.width++;
  }
  if (map.width != 8 && map.width != 16 && map.width != 32) {
    report_.error(time, "end %d marker row carries %d map lanes", end_, map.width);
    consistent = false;
  } else if (map.width > num_lanes_) {
    report_.error(time, "end %d marker row is wider (%d) than the data lanes", end_, map.width);
    consistent = false;
  }

  if (!window_.empty()) {
    for (const auto& pending : window_) {
      bool zero = true;
      for (uint32_t word : pending) zero = zero && word == 0;
      if (!zero) {
        report_.error(time, "end %d data rows before a marker row form no flit", end_);
        break;
      }
    }
    window_.clear();
  }
  if (state_ == State::kMapped && locked_ && row_in_flit_ != 0) {
    report_.error(time, "end %d marker row inside a flit (row %d)", end_, row_in_flit_);
    locked_ = false;
  }

  row.consistent = consistent;
  row.map = map;
  row.rx_epoch = reference.rx_epoch;
  row.rx_ready = reference.rx_ready;
  if (consistent) {
    row.new_map = !have_map_ || !map.same(map_);
    if (have_map_ && map.epoch != map_.epoch) epoch_steps += static_cast<uint64_t>((map.epoch - map_.epoch) & 0xf);
    if (row.new_map) {
      map_changes++;
      locked_ = false;
      report_.note(time, "end %d lanes: map x%d epoch %d mask %010llx", end_, map.width, map.epoch,
                   static_cast<unsigned long long>(map.mask));
    }
    map_ = map;
    have_map_ = true;
    state_ = State::kMapped;
    rows_per_flit_ = kFlitWords / map.width;
    row_in_flit_ = 0;
    for (int l = 0; l < map.width; l++) scrambler_[l].load(prbs_seed(l));
  } else if (state_ == State::kMapped) {
    enter_unmapped(time);
  }
  for (auto& listener : on_marker) listener(row);
}

// DATA ROWS
void LaneMonitor::data_row(uint64_t time, const uint32_t* data, const uint8_t* live) {
  int width = map_.width;
  std::vector<uint32_t> row(width);
  bool zero = true;
  bool continues = true;
  for (int l = 0; l < width; l++) {
    int p = map_.phys[l];
    if (!live[p]) {
      enter_unmapped(time);
      return;
    }
    row[l] = data[p] ^ scrambler_[l].next_word();
    zero = zero && row[l] == 0;
    continues = continues && previous_live_[p] && prbs_continues(previous_[p], data[p]);
  }

  // A nonzero row that continues the PRBS on every lane means the transmitter went back to TRAIN
  if (!zero && continues) {
    enter_unmapped(time);
    return;
  }

  if (locked_) {
    for (int l = 0; l < width; l++) flit_[row_in_flit_ * width + l] = row[l];
    if (++row_in_flit_ == rows_per_flit_) {
      row_in_flit_ = 0;
      complete_flit(time, flit_);
    }
    return;
  }

  // Unframed: slide a flit-sized window until it holds a flit with a good CRC. A poisoned flit
  // that the test expects is framed too when it starts right after a marker run, because it can
  // be the first flit after a retrain.
  if (window_.empty()) window_after_run_ = marker_run_ >= 2;
  window_.push_back(row);
  if (static_cast<int>(window_.size()) < rows_per_flit_) return;
  Flit candidate{};
  bool candidate_zero = true;
  for (int r = 0; r < rows_per_flit_; r++) {
    for (int l = 0; l < width; l++) {
      candidate[r * width + l] = window_[r][l];
      candidate_zero = candidate_zero && window_[r][l] == 0;
    }
  }
  if (!candidate_zero && (flit_crc_ok(candidate) || flit_repeat_ok(candidate) ||
                          (window_after_run_ && bad_crc_allowed > 0))) {
    window_.clear();
    locked_ = true;
    report_.note(time, "end %d lanes carry flits under epoch %d", end_, map_.epoch);
    row_in_flit_ = 0;
    complete_flit(time, candidate);
    return;
  }
  bool dropped_zero = true;
  for (uint32_t word : window_.front()) dropped_zero = dropped_zero && word == 0;
  if (!dropped_zero) report_.error(time, "end %d data row forms no flit with a good CRC", end_);
  window_.pop_front();
  window_after_run_ = false;
}

void LaneMonitor::complete_flit(uint64_t time, const Flit& flit) {
  bool zero = true;
  for (uint32_t word : flit) zero = zero && word == 0;
  if (zero) {
    locked_ = false;
    return;
  }

  FlitSeen seen;
  seen.time = time;
  seen.end = end_;
  seen.flit = flit;
  seen.trailer = Trailer::decode(flit);
  seen.crc_ok = flit_crc_ok(flit);
  seen.crc_xor = flit[kFlitWords - 1] ^ flit_crc(flit);
  seen.repeat = !seen.crc_ok && flit_repeat_ok(flit);
  seen.map = map_;
  seen.rows = rows_per_flit_;
  flits++;
  repeats += seen.repeat;
  if (!seen.crc_ok && !seen.repeat) {
    crc_errors++;
    if (bad_crc_allowed > 0) {
      bad_crc_allowed--;
      seen.poisoned = true;
    } else {
      report_.error(time, "end %d flit at the transmit pins has CRC %08x, expected %08x", end_, flit[63],
                    flit_crc(flit));
    }
  }
  for (auto& listener : on_flit) listener(seen);
}

void LaneMonitor::enter_unmapped(uint64_t time) {
  if (locked_ && row_in_flit_ != 0) partial_flits++;
  report_.note(time, "end %d lanes leave the map (%s)", end_, locked_ ? "were carrying flits" : "no flits");
  state_ = State::kNoMap;
  locked_ = false;
  row_in_flit_ = 0;
  window_.clear();
  unmapped_events++;
  for (auto& listener : on_unmapped) listener(time);
}

}  // namespace agd
