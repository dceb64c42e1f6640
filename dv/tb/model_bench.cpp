// Reference model behind the pins, for checking the harness without the design

#include "model_bench.h"

#include "regmap.h"

using namespace olt_model;

ModelBench::ModelBench() { reset(); }

void ModelBench::reset() {
  channels_.clear();
  for (int c = 0; c < kNumChannels; c++) channels_.emplace_back(c, &memory_, &options_);
  loop_.reset();
  front_end_ = {FrontEnd(0), FrontEnd(1)};
  enable_ = false;
  irq_status_ = 0;
  irq_enable_ = 0;
  epoch_start_ = 0;
  epoch_period_ = 40000000;
  epoch_enable_ = false;
  epoch_sequence_ = 0;
  for (auto& words : desc_) words.fill(0);
  ch_ctrl_.fill(0);
  ch_late_.fill(0);
  ch_refused_.fill(0);
  loaded_len_.fill(0);
  for (auto& queue : control_) queue.clear();
  for (auto& queue : updates_) queue.clear();
  latency_max_ = 0;
  access_ = 0;
  locked_ = false;
  frames_.clear();
  loop_queue_.clear();
  probe_queue_.clear();
  last_take_ = 0;
  rings_ = {};
  rings_[1].record_bytes = 3136;
  bursts_.clear();
  in_flight_.clear();
  beat_ = 0;
  aw_sent_ = false;
  outstanding_ = 0;
  meas_ = MeasRecord();
  meas_decisions_.clear();
}

void ModelBench::apb_access(const Pins& pins, uint32_t* rdata, bool* error, bool apply) {
  uint32_t addr = pins.paddr & 0xFFFFC;
  bool check = pins.pwrite;
  bool write = pins.pwrite && apply;
  uint32_t data = pins.pwdata;
  *rdata = 0;
  *error = write && pins.pstrb != 0xF;
  if (*error) return;

  auto ring_reg = [&](Ring& ring, uint32_t offset) {
    switch (offset) {
      case 0x00: if (write) ring.base = (ring.base & ~0xFFFFFFFFull) | (data & ~63u); else *rdata = uint32_t(ring.base); return;
      case 0x04: if (write) ring.base = (ring.base & 0xFFFFFFFFull) | uint64_t(data & 0xFF) << 32; else *rdata = uint32_t(ring.base >> 32); return;
      case 0x08: if (write) ring.size = data; else *rdata = ring.size; return;
      case 0x0C: if (check) *error = true; else *rdata = ring.published; return;
      case 0x10: if (check && data >= ring.size) *error = true; else if (write) ring.rd = data; else if (!check) *rdata = ring.rd; return;
      case 0x14: if (write) ring.enable = data & 1; else *rdata = ring.enable; return;
      case 0x18: return;
      case 0x1C: if (check) *error = true; else *rdata = ring.status; return;
      case 0x20: if (check) *error = true; else *rdata = ring.drops; return;
      default: *error = true; return;
    }
  };

  if (addr == regmap::kId) { if (check) *error = true; else *rdata = regmap::kIdValue; return; }
  if (addr == regmap::kCtrl) { if (write) enable_ = data & 1; else *rdata = enable_; return; }
  if (addr == regmap::kIrqStatus) { if (write) irq_status_ &= ~data; else *rdata = irq_status_; return; }
  if (addr == regmap::kIrqEnable) { if (write) irq_enable_ = data & regmap::kIrqAll; else *rdata = irq_enable_; return; }
  if (addr == regmap::kEpochStartLo) { if (write) epoch_start_ = (epoch_start_ & ~0xFFFFFFFFull) | data; else *rdata = uint32_t(epoch_start_); return; }
  if (addr == regmap::kEpochStartHi) { if (write) epoch_start_ = (epoch_start_ & 0xFFFFFFFFull) | uint64_t(data) << 32; else *rdata = uint32_t(epoch_start_ >> 32); return; }
  if (addr == regmap::kEpochPeriod) { if (write) epoch_period_ = data; else *rdata = epoch_period_; return; }
  if (addr == regmap::kEpochCtrl) { if (write) epoch_enable_ = data & 1; else *rdata = epoch_enable_; return; }
  if (addr == regmap::kLoopDropCount) { if (check) *error = true; return; }
  if (addr == regmap::kSoftReset) {
    if (!write) return;
    if (data & regmap::kSrstTrack) {
      for (int c = 0; c < kNumChannels; c++) {
        ch_ctrl_[c] = 0;
        control_[c].push_back({cycle_ + kCtrlLatency, 1});
        updates_[c].clear();
      }
      loop_queue_.clear();
      loop_.reset();
    }
    for (int r = 0; r < 2; r++) {
      if (!(data & (regmap::kSrstDumpRing << r))) continue;
      Ring& ring = rings_[r];
      ring.wr = ring.rd = ring.published = 0;
      ring.status = 0;
      ring.generation++;
      std::deque<Burst> keep;
      for (size_t i = 0; i < bursts_.size(); i++) {
        if (bursts_[i].meas != (r == 1) || (i == 0 && aw_sent_)) keep.push_back(bursts_[i]);
      }
      bursts_ = keep;
    }
    return;
  }
  if (addr == regmap::kLatencyMax) { if (check) *error = true; else { *rdata = latency_max_; latency_max_ = 0; } return; }
  if (addr >= regmap::kChLate && addr < regmap::kChLate + 12) {
    int word = (addr - regmap::kChLate) / 4;
    if (write) ch_late_[word] &= ~data; else if (!check) *rdata = ch_late_[word];
    return;
  }
  if (addr >= regmap::kChRefused && addr < regmap::kChRefused + 12) {
    int word = (addr - regmap::kChRefused) / 4;
    if (write) ch_refused_[word] &= ~data; else if (!check) *rdata = ch_refused_[word];
    return;
  }
  if (addr >= regmap::kChActive && addr < regmap::kChActive + 12) {
    if (check) { *error = true; return; }
    int word = (addr - regmap::kChActive) / 4;
    for (int bit = 0; bit < 32; bit++) {
      int c = 32 * word + bit;
      if (c < kNumChannels && (ch_ctrl_[c] & 1)) *rdata |= 1u << bit;
    }
    return;
  }
  if (addr >= regmap::kDumpRing && addr < regmap::kDumpRing + 0x24) { ring_reg(rings_[0], addr - regmap::kDumpRing); return; }
  if (addr >= regmap::kMeasRing && addr < regmap::kMeasRing + 0x24) { ring_reg(rings_[1], addr - regmap::kMeasRing); return; }
  if (addr >= regmap::kCodeRam && addr < regmap::kCodeRam + 4 * kCodeWords) {
    int word = (addr - regmap::kCodeRam) / 4;
    if (write) memory_.write(word, data); else if (!check) *rdata = memory_.read(word);
    return;
  }
  if (addr >= regmap::kDescBase && addr < regmap::kDescBase + kNumChannels * regmap::kDescStride) {
    int c = (addr - regmap::kDescBase) / regmap::kDescStride;
    uint32_t offset = (addr - regmap::kDescBase) % regmap::kDescStride;
    if (offset == 0) {
      if (!check) {
        uint32_t state = !(ch_ctrl_[c] & 1) ? 0 : channels_[c].state() == ChannelState::kActive ? 2 : 1;
        *rdata = ch_ctrl_[c] | state << 4;
        return;
      }
      bool active = ch_ctrl_[c] & 1;
      if ((data & 2) && !active) { *error = true; return; }

      // A loaded channel refuses an ARM whose INT_LEN is short for its running L
      int arm_len = (desc_[c][0x48 / 4] >> 8) & 0x1F;
      bool loaded = channels_[c].state() != ChannelState::kIdle;
      if ((data & 3) == 3 && active && loaded && short_integration(arm_len, loaded_len_[c])) { *error = true; return; }
      if (!apply) return;
      if ((data & 1) && !active) { ch_ctrl_[c] |= 1; control_[c].push_back({cycle_ + kCtrlLatency, 0}); }
      else if (!(data & 1) && active) { ch_ctrl_[c] = 0; control_[c].push_back({cycle_ + kCtrlLatency, 1}); }
      else if ((data & 2) && active) { ch_ctrl_[c] |= 2; control_[c].push_back({cycle_ + kCtrlLatency, 2}); }
      return;
    }
    if (offset > 0x64 || offset == 0x3C) { *error = true; return; }
    if (check && offset == 0x48 && !olt_model::upd_ctrl_allowed(data)) { *error = true; return; }
    if (check && offset >= 0x40 && (ch_ctrl_[c] & 2)) { *error = true; return; }
    if (write) desc_[c][offset / 4] = data; else if (!check) *rdata = desc_[c][offset / 4];
    return;
  }
  *error = true;
}

void ModelBench::eval_pre(Pins& pins) {
  pins.pready = rst_n_ && release_ >= 2 && pins.psel && pins.penable && access_ >= 1;
  pins.pslverr = false;
  pins.prdata = 0;
  if (pins.pready) {
    bool error = false;
    uint32_t rdata = 0;
    // Decode without side effects here: the edge applies the access
    apb_access(pins, &rdata, &error, false);
    pins.prdata = error ? 0 : rdata;
    pins.pslverr = error;
  }

  // AXI manager
  pins.awvalid = false;
  pins.wvalid = false;
  if (!bursts_.empty()) {
    const Burst& burst = bursts_.front();
    if (!aw_sent_ && outstanding_ < 8) {
      pins.awvalid = true;
      pins.awaddr = burst.addr;
      pins.awlen = uint8_t(burst.data.size() - 1);
      pins.awsize = 3;
      pins.awburst = 1;
      pins.awcache = 3;
    }
    if (aw_sent_) {
      pins.wvalid = true;
      pins.wdata = burst.data[beat_];
      pins.wstrb = 0xFF;
      pins.wlast = beat_ + 1 == burst.data.size();
    }
  }
  pins.bready = rst_n_ && release_ >= 2;
  pins.irq = (irq_status_ & irq_enable_) != 0;
  pins.merge_valid = probe_valid_;
  pins.merge_channel = uint8_t(probe_channel_);
  pins.merge_count = probe_count_;
}

void ModelBench::queue_record(bool meas, const std::vector<uint64_t>& words) {
  Ring& ring = rings_[meas ? 1 : 0];
  if (!ring.enable || ring.status || ring.size < 2 || (ring.wr + 1) % ring.size == ring.rd) {
    ring.drops++;
    return;
  }
  uint64_t addr = ring.base + uint64_t(ring.wr) * ring.record_bytes;
  ring.wr = (ring.wr + 1) % ring.size;  // reserved now, published at the last response
  size_t index = 0;
  while (index < words.size()) {
    size_t room = (0x1000 - (addr & 0xFFF)) / 8;
    size_t beats = std::min<size_t>({16, room, words.size() - index});
    Burst burst;
    burst.meas = meas;
    burst.addr = addr;
    burst.data.assign(words.begin() + index, words.begin() + index + beats);
    index += beats;
    addr += 8 * beats;
    burst.last_of_record = index == words.size();
    burst.generation = ring.generation;
    if (meas) {
      // Strict priority at burst granularity: ahead of every dump burst not yet started
      auto it = bursts_.begin();
      if (!bursts_.empty() && aw_sent_) ++it;
      while (it != bursts_.end() && it->meas) ++it;
      bursts_.insert(it, burst);
    } else {
      bursts_.push_back(burst);
    }
  }
}

void ModelBench::process_slot(uint64_t cycle) {
  if (!locked_ || frames_.empty()) return;
  int64_t offset = int64_t(cycle) - int64_t(frame0_) - 24;
  if (offset < 0) return;
  uint64_t count = uint64_t(offset) / 12;
  int slot = int(offset % 12);
  while (!frames_.empty() && frames_.front().count < count) frames_.pop_front();
  if (frames_.empty() || frames_.front().count != count) return;
  const Frame& frame = frames_.front();
  bool epoch = epoch_enable_ && count >= epoch_start_ && (count - epoch_start_) % epoch_period_ == 0;

  for (int lane = 0; lane < kNumLanes; lane++) {
    int c = lane * kNumSlots + slot;
    Channel& channel = channels_[c];

    // Firmware control that has reached the read stage
    while (!control_[c].empty() && control_[c].front().cycle <= cycle) {
      Control control = control_[c].front();
      control_[c].pop_front();
      Descriptor desc = Descriptor::from_words(desc_[c]);
      if (control.kind == 0 || control.kind == 3) {
        uint64_t take = control.kind == 3 ? control.take_count : count;
        uint64_t start = desc.start.start_at_count ? desc.start.start_count : take + kStartLeadMin;
        bool late = desc.start.start_at_count && start < take + kStartLeadMin;
        bool short_start = short_integration(desc.update.int_len, desc.start.code_len);

        // A refused start stays waiting until its load at the channel's next read stage
        if ((late || short_start) && control.kind == 0) {
          control_[c].push_front({cycle + kCyclesPerFrame, 3, count});
          break;
        }
        if (late) {
          ch_late_[c / 32] |= 1u << (c % 32);
          irq_status_ |= regmap::kIrqLateStart;
        }
        // A pending ARM read this same update group, which refuses writes while armed
        if (short_start) {
          ch_refused_[c / 32] |= 1u << (c % 32);
          irq_status_ |= regmap::kIrqRefused;
        }
        if (!desc.start.start_at_count) {
          desc_[c][0x34 / 4] = uint32_t(start);
          desc_[c][0x38 / 4] = uint32_t(start >> 32);
        }
        if (late || short_start) {
          ch_ctrl_[c] = 0;
          while (!control_[c].empty() && control_[c].front().kind == 2) control_[c].pop_front();
          continue;
        }
        loaded_len_[c] = desc.start.code_len;
        channel.start(desc, start);
      } else if (control.kind == 1) {
        channel.stop();
      } else {
        channel.arm(desc.update, count);
      }
    }

    // Merge an update that has arrived
    if (!updates_[c].empty() && updates_[c].front().cycle <= cycle) {
      channel.post_update(updates_[c].front().update, count);
      latency_max_ = std::max<uint32_t>(latency_max_, uint32_t(count + 1 - updates_[c].front().dump_count));
      updates_[c].pop_front();
    }

    Channel::Result result = channel.step(count, frame.samples[channel.band()], epoch);
    if (result.merged) probe_queue_.push_back({c, count});
    bool refusing = !control_[c].empty() && control_[c].front().kind == 3;
    if (result.commit || (channel.state() == ChannelState::kIdle && !refusing)) ch_ctrl_[c] &= ~2u;
    if (result.dumped) {
      // One dump taken every 8 cycles, each answered 100 cycles later
      last_take_ = std::max(cycle + 12, last_take_ + 8);
      loop_queue_.push_back({last_take_ + 100, loop_.process(result.dump), cycle});
    }
    if (epoch) {
      MeasEntry entry;
      entry.channel = uint8_t(c);
      if (result.measured) entry = result.entry;
      meas_.entries[c] = entry;
      meas_.header.valid[c] = entry.valid;
    }
  }
  if (epoch && slot == 11) {
    meas_.header.count = count;
    meas_.header.sequence = epoch_sequence_++;
    meas_decisions_.push_back({frame0_ + 12 * count + kMeasDecisionCycles, meas_});
  }
}

void ModelBench::edge(Pins& pins) {
  if (!pins.rst_n) {
    rst_n_ = false;
    release_ = 0;
    reset();
    cycle_++;
    return;
  }
  rst_n_ = true;
  if (release_ < 2) {
    release_++;
    cycle_++;
    return;
  }

  // APB
  if (pins.psel && pins.penable) {
    if (pins.pready) {
      if (pins.pwrite) {
        uint32_t rdata;
        bool error;
        apb_access(pins, &rdata, &error, true);
      }
      access_ = 0;
    } else {
      access_++;
    }
  }

  // Frames from band-0 strobes
  if (enable_ && pins.band_valid[0]) {
    if (!locked_) {
      locked_ = true;
      frame0_ = cycle_;
    }
    Frame frame;
    frame.count = (cycle_ - frame0_) / 12;
    frame.strobe_cycle = cycle_;
    for (int band = 0; band < 2; band++) {
      RawSample raw;
      raw.i = int8_t(int8_t(pins.band_i[band] << 4) >> 4);
      raw.q = int8_t(int8_t(pins.band_q[band] << 4) >> 4);
      frame.samples[band] = front_end_[band].process(raw, pins.band_valid[band], frame.count);
    }
    frames_.push_back(frame);
  }
  process_slot(cycle_);

  // Measurement records at their decision cycles
  while (!meas_decisions_.empty() && meas_decisions_.front().first <= cycle_) {
    queue_record(true, meas_decisions_.front().second.pack());
    meas_decisions_.pop_front();
  }

  // One probe event a cycle; lanes that merge together are reported in turn
  probe_valid_ = !probe_queue_.empty();
  if (probe_valid_) {
    probe_channel_ = probe_queue_.front().first;
    probe_count_ = probe_queue_.front().second;
    probe_queue_.pop_front();
  }

  // Loop engine output to the lanes and the DMA
  while (!loop_queue_.empty() && loop_queue_.front().ready <= cycle_) {
    Pending& pending = loop_queue_.front();
    updates_[pending.output.update.channel].push_back({pending.output.update, cycle_, pending.output.record.count});
    std::array<uint64_t, 8> words = pending.output.record.pack();
    queue_record(false, std::vector<uint64_t>(words.begin(), words.end()));
    loop_queue_.pop_front();
  }

  // AXI handshakes
  if (pins.awvalid && pins.awready) {
    aw_sent_ = true;
    outstanding_++;
  }
  if (pins.wvalid && pins.wready) {
    beat_++;
    if (beat_ == bursts_.front().data.size()) {
      in_flight_.push_back(bursts_.front());
      bursts_.pop_front();
      beat_ = 0;
      aw_sent_ = false;
    }
  }
  if (pins.bvalid && pins.bready) {
    outstanding_--;
    Burst burst = in_flight_.front();
    in_flight_.pop_front();
    Ring& ring = rings_[burst.meas ? 1 : 0];
    bool current = burst.generation == ring.generation;
    if (current && pins.bresp != 0 && !ring.status) {
      ring.status = 3 | uint32_t(pins.bresp) << 2;
      irq_status_ |= burst.meas ? regmap::kIrqMeasError : regmap::kIrqDumpError;
    }
    if (current && burst.last_of_record && !ring.status) {
      // Publication lags reservation; the ring full check above uses the reserved index
      ring.published = (ring.published + 1) % ring.size;
      irq_status_ |= burst.meas ? regmap::kIrqMeasRing : regmap::kIrqDumpRing;
    }
  }
  cycle_++;
}
