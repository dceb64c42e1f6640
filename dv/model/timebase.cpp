// Time base and rings

#include "olt_model.h"

namespace olt_model {

void TimeBase::reset() {
  enabled_ = false;
  locked_ = false;
  frame0_cycle_ = 0;
  next_count_ = 0;
  building_valid_ = false;
  slips_ = {};
  frame0_known_ = false;
  epoch_eras_.clear();
  epoch_start_ = 0;
  epoch_period_ = 40000000;
  pps_start_ = 0;
  pps_period_ = 40000000;
  pps_width_ = 480000;
  pps_slot_ = 0;
  pps_enable_ = false;
  pps_first_ = 0;
  pps_stop_cycle_ = ~0ull;
  mark_ = TimeMark();
}

void TimeBase::enable(uint64_t cycle) {
  (void)cycle;
  enabled_ = true;
  locked_ = false;
  next_count_ = count_start_;
  building_valid_ = false;
}

void TimeBase::disable() {
  enabled_ = false;
  locked_ = false;
  building_valid_ = false;
}

bool TimeBase::cycle(uint64_t cycle, const std::array<bool, kNumBands>& valid,
                     const std::array<RawSample, kNumBands>& raw, Frame* frame) {
  if (!enabled_) return false;

  // Lock the slot counter to the first band-0 strobe
  if (!locked_) {
    if (!valid[0]) return false;
    locked_ = true;
    frame0_known_ = true;
    frame0_cycle_ = cycle;
  }

  // Close the previous frame at slot 0
  bool done = false;
  uint64_t slot = (cycle - frame0_cycle_) % kCyclesPerFrame;
  if (slot == 0) {
    if (building_valid_) {
      for (int b = 0; b < kNumBands; ++b) {
        if (!building_.present[b]) {
          building_.raw[b] = RawSample();
          if (slips_[b] < 0xFFFF) ++slips_[b];
        }
      }
      building_.epoch = is_epoch(building_.count);
      if (frame) *frame = building_;
      done = true;
    }
    building_ = Frame();
    building_.count = next_count_++;
    building_.start_cycle = cycle;
    building_valid_ = true;
  }

  // Take the first strobe of each band and drop any second one
  for (int b = 0; b < kNumBands; ++b) {
    if (!valid[b]) continue;
    if (building_.present[b]) {
      if (slips_[b] < 0xFFFF) ++slips_[b];
    } else {
      building_.present[b] = true;
      building_.raw[b] = raw[b];
    }
  }
  return done;
}

void TimeBase::set_epoch(uint64_t start, uint64_t period, bool enable) {
  epoch_start_ = start;
  epoch_period_ = period;
  epoch_eras_.clear();
  if (enable) epoch_eras_.push_back(Era{start, period, start, ~0ull});
}

bool TimeBase::is_epoch(uint64_t count) const {
  for (const Era& e : epoch_eras_) {
    if (e.period == 0 || count < e.first || count >= e.stop || count < e.start) continue;
    if ((count - e.start) % e.period == 0) return true;
  }
  return false;
}

// First term at or after frame c + 8, c being the frame of the write's first access cycle
uint64_t TimeBase::first_term(uint64_t start, uint64_t period, uint64_t cycle) const {
  if (!frame0_known_ || cycle < frame0_cycle_ + 1) return start;
  uint64_t target = frame_of(cycle - 1) + 8;
  if (target <= start || period == 0) return start;
  return start + (target - start + period - 1) / period * period;
}

void TimeBase::set_epoch_sequence(uint64_t start, uint64_t period) {
  epoch_start_ = start;
  epoch_period_ = period;
}

void TimeBase::write_epoch_enable(uint64_t cycle, bool enable) {
  bool open = !epoch_eras_.empty() && epoch_eras_.back().stop == ~0ull;
  if (enable && !open) {
    epoch_eras_.push_back(Era{epoch_start_, epoch_period_, first_term(epoch_start_, epoch_period_, cycle), ~0ull});
  } else if (!enable && open) {
    uint64_t stop = 0;
    if (frame0_known_ && cycle > frame0_cycle_) {
      stop = count_start_ + (cycle - frame0_cycle_ + kCyclesPerFrame - 1) / kCyclesPerFrame;
    } else {
      stop = count_start_;
    }
    epoch_eras_.back().stop = stop;
  }
}

// PPS

void TimeBase::set_pps_sequence(uint64_t start, uint64_t period, uint32_t width, int slot) {
  pps_start_ = start;
  pps_period_ = period;
  pps_width_ = width;
  pps_slot_ = slot;
}

void TimeBase::write_pps_enable(uint64_t cycle, bool enable) {
  if (enable && !pps_enable_) {
    pps_first_ = first_term(pps_start_, pps_period_, cycle);
    pps_stop_cycle_ = ~0ull;
  } else if (!enable && pps_enable_) {
    pps_stop_cycle_ = cycle + 1;
  }
  pps_enable_ = enable;
}

bool TimeBase::pps_high(uint64_t cycle) const {
  if (!frame0_known_ || pps_period_ == 0 || cycle >= pps_stop_cycle_) return false;
  if (!pps_enable_ && pps_stop_cycle_ == ~0ull) return false;
  uint64_t lead = frame0_cycle_ + static_cast<uint64_t>(pps_slot_) + 1;
  if (cycle < lead) return false;
  uint64_t last_frame = count_start_ + (cycle - lead) / kCyclesPerFrame;
  if (last_frame < pps_first_ || last_frame < pps_start_) return false;
  uint64_t edge_frame = pps_start_ + (last_frame - pps_start_) / pps_period_ * pps_period_;
  if (edge_frame < pps_first_ || edge_frame < count_start_) return false;
  uint64_t edge = lead + kCyclesPerFrame * (edge_frame - count_start_);
  return cycle < edge + pps_width_;
}

// Time mark

void TimeBase::time_mark_edge(uint64_t k) {
  if (!frame0_known_ || k < frame0_cycle_) return;
  if (mark_.valid) {
    mark_.overrun = true;
    return;
  }
  mark_.valid = true;
  mark_.frame = frame_of(k);
  mark_.slot = slot_of(k);
}

void TimeBase::time_mark_release(uint64_t first_access_cycle) {
  (void)first_access_cycle;
  mark_.valid = false;
  mark_.overrun = false;
}

uint64_t TimeBase::read_stage_cycle(uint64_t count, int slot) const {
  return frame0_cycle_ + kCyclesPerFrame * (count - count_start_) + kFrameLatency + static_cast<uint64_t>(slot);
}

uint64_t TimeBase::first_frame_at_or_after(uint64_t cycle, int slot) const {
  uint64_t base = frame0_cycle_ + kFrameLatency + static_cast<uint64_t>(slot);
  if (cycle <= base) return count_start_;
  return count_start_ + (cycle - base + kCyclesPerFrame - 1) / kCyclesPerFrame;
}

}  // namespace olt_model
