// Block at the frame level

#include <iterator>

#include "olt_model.h"

namespace olt_model {

Block::Block() {
  for (int b = 0; b < kNumBands; ++b) front_ends_.emplace_back(b);
  front_end_view_ = front_ends_;
  for (int c = 0; c < kNumChannels; ++c) channels_.emplace_back(c, &memory_, &options_);
}

void Block::reset() {
  time_.reset();
  for (auto& f : front_ends_) f.reset();
  for (auto& f : front_end_view_) f.reset();
  for (auto& q : front_end_writes_) q.clear();
  for (int c = 0; c < kNumChannels; ++c) channels_[c] = Channel(c, &memory_, &options_);
  loop_.reset();
  shadow_ = {};
  running_ = {};
  refusing_until_ = {};
  for (auto& q : control_) q.clear();
  merge_frames_.clear();
  for (auto& m : merge_to_dump_) m.clear();
  latch_held_ = false;
  track_resets_.clear();
  optional_dump_records.clear();
  epoch_start_reg_ = 0;
  epoch_period_reg_ = 40000000;
  epoch_enable_reg_ = false;
  pps_start_reg_ = 0;
  pps_period_reg_ = 40000000;
  pps_width_reg_ = 480000;
  pps_ctrl_reg_ = 0;
  dumps.clear();
  dump_records.clear();
  meas_records.clear();
  latencies.clear();
  epoch_sequence = 0;
  epoch_drops = 0;
  late = {};
  refused = {};
  refused_arms = 0;
  merge_bound_violations = 0;
  dump_ring = Ring();
  meas_ring = Ring();
  dump_ring_written.clear();
  meas_ring_written.clear();
}

void Block::set_frame0_cycle(uint64_t cycle) { time_.set_frame0_cycle(cycle); }

uint64_t Block::control_frame(int c, uint64_t cycle) const {
  return time_.first_frame_at_or_after(cycle + kCtrlLatency, c % kNumSlots);
}

uint64_t Block::read_stage_cycle(int c, uint64_t frame) const {
  return time_.read_stage_cycle(frame, c % kNumSlots);
}

// The frame's raw sample reaches the front end 12 cycles after its band-0
// strobe, and a write completing in that cycle or earlier applies to it.
uint64_t Block::front_end_frame(uint64_t cycle) const {
  uint64_t base = time_.frame0_cycle() + kCyclesPerFrame;
  if (cycle <= base) return time_.count_start();
  return time_.count_start() + (cycle - base + kCyclesPerFrame - 1) / kCyclesPerFrame;
}

// Channel control

Block::GoResult Block::go(int c, uint64_t cycle) {
  if (running_.at(c)) return GoResult::kIgnored;
  uint64_t frame = control_frame(c, cycle);
  Descriptor desc = shadow_[c];
  uint64_t start = desc.start.start_at_count ? desc.start.start_count : frame + kStartLeadMin;

  // Decide the late and short starts at the take; the register view follows at the load, within kStartLoadCycles
  bool short_start = short_integration(desc.update.int_len, desc.start.code_len);
  refusing_until_[c] = read_stage_cycle(c, frame) + kCyclesPerFrame;
  if (desc.start.start_at_count && start < frame + kStartLeadMin) {
    late[c] = true;
    refused[c] = refused[c] || short_start;
    return GoResult::kLate;
  }
  if (!desc.start.start_at_count) {
    shadow_[c].start.start_count = start;
    desc.start.start_count = start;
  }
  if (short_start) {
    refused[c] = true;
    return GoResult::kRefused;
  }
  refusing_until_[c] = 0;
  control_[c].emplace(frame, Control{0, desc, start});
  running_[c] = true;
  take_frame_[c] = frame;
  loaded_len_[c] = desc.start.code_len;
  return GoResult::kStarted;
}

Block::GoResult Block::handoff(int c, const Descriptor& desc, uint64_t cycle) {
  if (running_.at(c)) return GoResult::kIgnored;
  shadow_[c] = desc;
  return go(c, cycle);
}

bool Block::stop(int c, uint64_t cycle) {
  if (!running_.at(c)) return false;
  control_[c].emplace(control_frame(c, cycle), Control{1, Descriptor(), 0});
  running_[c] = false;
  return true;
}

// The load is at a read stage after the take and within 200 cycles of it, so an ARM that first
// reaches the frame after the take or earlier is checked at the load. A later one may be checked
// either way up to the load bound; the model checks it at its write, and tests keep out of that window.
//
// A start refused at its load leaves the channel waiting until then, so an ARM that completes before
// the earliest load is accepted and discarded with the start. Tests keep out of the cycles between
// the earliest load and the load bound, where the channel may already read idle.
bool Block::arm(int c, uint64_t cycle) {
  if (!running_.at(c)) return cycle < refusing_until_.at(c);
  uint64_t frame = control_frame(c, cycle);
  if (short_integration(shadow_[c].update.int_len, loaded_len_[c])) {
    if (frame > take_frame_[c] + 1) {
      ++refused_arms;
      return false;
    }

    // Refuse the start at its load, dropping it and the arms queued behind it
    auto& queue = control_[c];
    for (auto it = queue.lower_bound(take_frame_[c]); it != queue.end();) {
      it = (it->second.kind == 0 || it->second.kind == 2) ? queue.erase(it) : std::next(it);
    }
    running_[c] = false;
    refused[c] = true;
    return true;
  }
  control_[c].emplace(frame, Control{2, shadow_[c], 0});
  return true;
}

void Block::track_soft_reset(uint64_t cycle) {
  track_resets_.push_back(cycle);

  // Reclassify records already produced, for a model running behind the design
  std::deque<DumpRecord> kept;
  for (const DumpRecord& record : dump_records) {
    DumpFate fate = dump_fate(read_stage_cycle(record.channel, record.count));
    if (fate == DumpFate::kKept) kept.push_back(record);
    if (fate == DumpFate::kOptional) optional_dump_records.push_back(record);
  }
  dump_records.swap(kept);
  for (int c = 0; c < kNumChannels; ++c) {
    control_[c].emplace(control_frame(c, cycle), Control{3, Descriptor(), 0});
    running_[c] = false;
  }
}

bool Block::apb_write(uint64_t cycle, uint32_t addr, uint32_t data) {
  addr &= ~3u;

  // Time base epoch and PPS registers
  if (addr >= 0x110 && addr <= 0x11C) {
    if (addr != 0x11C && epoch_enable_reg_) return false;
    switch (addr) {
      case 0x110: epoch_start_reg_ = (epoch_start_reg_ & ~0xFFFFFFFFull) | data; break;
      case 0x114: epoch_start_reg_ = (epoch_start_reg_ & 0xFFFFFFFFull) | (uint64_t(data) << 32); break;
      case 0x118:
        if (data < 400000 || data > 40000000) return false;
        epoch_period_reg_ = data;
        break;
      default:
        epoch_enable_reg_ = data & 1;
        time_.write_epoch_enable(cycle, epoch_enable_reg_);
        return true;
    }
    time_.set_epoch_sequence(epoch_start_reg_, epoch_period_reg_);
    return true;
  }
  if (addr >= 0x120 && addr <= 0x13C) {
    bool pps_on = pps_ctrl_reg_ & 1;
    if (addr >= 0x134) return false;
    if (addr != 0x130 && pps_on) return false;
    switch (addr) {
      case 0x120: pps_start_reg_ = (pps_start_reg_ & ~0xFFFFFFFFull) | data; break;
      case 0x124: pps_start_reg_ = (pps_start_reg_ & 0xFFFFFFFFull) | (uint64_t(data) << 32); break;
      case 0x128:
        if (data == 0) return false;
        pps_period_reg_ = data;
        break;
      case 0x12C:
        if (data == 0) return false;
        pps_width_reg_ = data;
        break;
      default: {
        uint32_t slot = (data >> 8) & 0xF;
        if (slot > 11) return false;
        if (pps_on && (data & 1) && slot != ((pps_ctrl_reg_ >> 8) & 0xF)) return false;
        pps_ctrl_reg_ = data & 0xF01;
        time_.set_pps_sequence(pps_start_reg_, pps_period_reg_, pps_width_reg_, static_cast<int>(slot));
        time_.write_pps_enable(cycle, data & 1);
        return true;
      }
    }
    time_.set_pps_sequence(pps_start_reg_, pps_period_reg_, pps_width_reg_, static_cast<int>((pps_ctrl_reg_ >> 8) & 0xF));
    return true;
  }

  // Front ends, checked against the registers as written so far
  if (addr >= 0x300 && addr < 0x500) {
    int band = addr >= 0x400 ? 1 : 0;
    uint32_t offset = addr & 0xFF;
    if (!front_end_view_[band].write_reg(offset, data)) return false;
    front_end_writes_[band].emplace(front_end_frame(cycle), std::make_pair(offset, data));
    return true;
  }

  // Descriptors
  if (addr < kDescBase || addr >= kDescBase + kDescStride * kNumChannels) return true;
  int c = static_cast<int>((addr - kDescBase) / kDescStride);
  int word = static_cast<int>((addr - kDescBase) % kDescStride) / 4;
  if (word == 0) {
    bool go_bit = data & 1;
    bool arm_bit = data & 2;
    if (!running_[c]) {
      bool refusing = cycle < refusing_until_[c];
      if (arm_bit) return go_bit ? arm(c, cycle) : refusing;
      if (go_bit && !refusing) go(c, cycle);
      return true;
    }
    if (!go_bit) {
      stop(c, cycle);
    } else if (arm_bit) {
      return arm(c, cycle);
    }
    return true;
  }
  if (word == 0x3C / 4 || word > 0x64 / 4) return false;
  if (word == 0x44 / 4 && data > kMaxCodeRate) return false;
  if (word == 0x48 / 4 && !upd_ctrl_allowed(data)) return false;
  std::array<uint32_t, 32> words = shadow_[c].words();
  words[word] = data;
  shadow_[c] = Descriptor::from_words(words);
  return true;
}

// A tracking soft reset whose write completes in cycle W kills the read stages from W - 4 for its
// length, so a dump whose last sample's read stage is at or before W - kSoftResetKeep produces its
// record and a later one does not. No dump is left to chance.
Block::DumpFate Block::dump_fate(uint64_t read_stage) const {
  for (uint64_t reset : track_resets_) {
    if (read_stage + kSoftResetKeep > reset && read_stage <= reset + kSoftResetCycles) return DumpFate::kDiscarded;
  }
  return DumpFate::kKept;
}

// Updates of dumps handed over before a tracking soft reset, and those waiting in the channels,
// never merge after it
bool Block::update_discarded(uint64_t dump_stage, uint64_t merge_stage) const {
  for (uint64_t reset : track_resets_) {
    if (dump_stage < reset && reset <= merge_stage) return true;
  }
  return false;
}

void Block::set_merge_frame(int c, uint64_t dump_count, uint64_t merge_frame) {
  merge_frames_[{c, dump_count}] = merge_frame;
}

// Frame processing

void Block::process_frame(uint64_t count, const std::array<RawSample, kNumBands>& raw,
                          const std::array<bool, kNumBands>& present) {
  std::array<Sample, kNumBands> samples{};
  for (int b = 0; b < kNumBands; ++b) {
    auto& writes = front_end_writes_[b];
    auto due_end = writes.upper_bound(count);
    for (auto it = writes.begin(); it != due_end; ++it) front_ends_[b].write_reg(it->second.first, it->second.second);
    writes.erase(writes.begin(), due_end);
    samples[b] = front_ends_[b].process(raw[b], present[b], count);
  }
  process_samples(count, samples);
}

void Block::process_samples(uint64_t count, const std::array<Sample, kNumBands>& samples) {
  bool epoch = time_.is_epoch(count);
  MeasRecord meas;
  meas.header.count = count;

  for (int c = 0; c < kNumChannels; ++c) {
    Channel& ch = channels_[c];

    // Apply control writes that reach this frame
    auto& queue = control_[c];
    auto due_end = queue.upper_bound(count);
    for (auto it = queue.begin(); it != due_end; ++it) {
      const Control& ctl = it->second;
      if (ctl.kind == 0) {
        ch.start(ctl.desc, ctl.start_sample);
      } else if (ctl.kind == 1) {
        ch.stop();
      } else if (ctl.kind == 3) {
        ch.stop();
        ch.clear_pending();
        loop_.clear_channel(c);
        merge_to_dump_[c].clear();
      } else if (ch.state() == ChannelState::kIdle) {
        ++refused_arms;
      } else {
        ch.arm(ctl.desc.update, it->first);
      }
    }
    queue.erase(queue.begin(), due_end);

    Channel::Result r = ch.step(count, samples[ch.band()], epoch);

    // Record the dump-to-update latency of a merge
    auto& merges = merge_to_dump_[c];
    if (r.merged) {
      auto m = merges.find(count);
      if (m != merges.end()) latencies.push_back(LatencyEvent{c, m->second, count});
    }
    merges.erase(merges.begin(), merges.upper_bound(count));

    if (c < options_.channels) meas.entries[c].channel = static_cast<uint8_t>(c);
    if (r.measured) {
      meas.entries[c] = r.entry;
      meas.header.valid[c] = true;
    }

    // Run the loop engine and schedule the update
    uint64_t dump_stage = read_stage_cycle(c, count);
    DumpFate fate = r.dumped ? dump_fate(dump_stage) : DumpFate::kKept;
    if (r.dumped && fate != DumpFate::kDiscarded) {
      dumps.push_back(r.dump);
      LoopOutput out = loop_.process(r.dump);

      // Offer only records that are sure to be written to the ring
      if (fate == DumpFate::kOptional) {
        optional_dump_records.push_back(out.record);
      } else {
        dump_records.push_back(out.record);
        if (dump_ring.offer()) dump_ring_written.push_back(out.record);
      }
      uint64_t merge = count + static_cast<uint64_t>(options_.merge_delay_frames);
      auto probed = merge_frames_.find({c, r.dump.count});
      if (probed != merge_frames_.end()) {
        merge = probed->second;
        merge_frames_.erase(probed);
      }
      if (merge < count + 1 || kCyclesPerFrame * (merge + 1 - count) > 1200) ++merge_bound_violations;
      if (!update_discarded(dump_stage, read_stage_cycle(c, merge))) {
        merges[merge] = r.dump.count;
        ch.post_update(out.update, merge);
      }
    }
  }

  // Latch the measurement record
  if (epoch) {
    if (latch_held_) {
      if (epoch_drops != 0xFFFFFFFFu) ++epoch_drops;
    } else {
      meas.header.sequence = epoch_sequence;
      meas.header.dropped = epoch_drops;
      meas_records.push_back(meas);
      if (meas_ring.offer()) meas_ring_written.push_back(meas);
    }
    ++epoch_sequence;
  }
}

}  // namespace olt_model
