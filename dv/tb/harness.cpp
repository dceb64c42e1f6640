// Top-level harness: design, firmware and reference model in step

#include "harness.h"

#include <algorithm>
#include <cstdio>

#include "regmap.h"

using namespace olt_model;

void LatencyStats::print(const char* title) const {
  std::printf("%s: %llu updates, worst %llu frames (%llu cycles)\n", title, (unsigned long long)samples,
              (unsigned long long)worst, (unsigned long long)(12 * worst));
  std::printf("  %8s %8s %8s\n", "frames", "cycles", "updates");
  for (auto& [value, number] : frames) {
    std::printf("  %8llu %8llu %8llu\n", (unsigned long long)value, (unsigned long long)(12 * value),
                (unsigned long long)number);
  }
}

Harness::Harness(Bench& bench, Log& log_in, uint64_t seed, const GeneratorConfig& generator_config)
    : log(log_in),
      env(bench, log_in),
      apb(env),
      axi(env, seed * 7919 + 13),
      generator(generator_config),
      source(generator) {
  env.add(source);
  env.add(apb);
  env.add(axi);
  env.add(probe);
  for (int c = 0; c < kNumChannels; c++) channels.emplace_back(c, &code_memory, &options);
  env.background = [this] { background_turn(); };

  // Record when each measurement record's last response returns
  axi.on_response = [this](const AxiBurst& burst) {
    if (meas_ring.size == 0 || burst.addr < meas_ring.base) return;
    uint64_t index = (burst.addr - meas_ring.base) / meas_ring.record_bytes;
    if (index < meas_ring.size) meas_last_response_[index] = burst.b_cycle;
  };
}

void Harness::background_turn() {
  if (!drain_paused && env.cycle() - last_drain_ >= drain_interval) drain_rings();
  if (time_on_) {
    notify_frames();
    uint64_t frame = current_frame();
    if (frame > count_start_ + model_lag) advance_model(frame - model_lag);
  }

  // Come back with the next sample, or earlier when the drain falls due
  uint64_t due = env.cycle() + 12;
  if (!drain_paused) due = std::min(due, last_drain_ + drain_interval);
  env.background_due = due;
}

void Harness::notify_frames() {
  if (frame_listeners.empty()) {
    frames_notified_ = source.frames_sent();
    return;
  }
  auto& frames = source.frames;
  size_t first = frames.size();
  while (first > 0 && frames[first - 1].count >= frames_notified_) first--;
  for (size_t k = first; k < frames.size(); k++) {
    for (auto& listener : frame_listeners) listener(frames[k]);
    frames_notified_ = frames[k].count + 1;
  }
}

void Harness::hard_reset(int cycles) {
  env.pins.rst_n = false;
  for (int i = 0; i < cycles; i++) env.tick();
  env.pins.rst_n = true;
  env.tick();
  env.tick();

  // Take the channel count and the first count from the build
  options.channels = env.pins.lanes * kNumSlots;
  count_start_ = env.pins.count_start;
  source.count_start = count_start_;
  generator.set_count_start(count_start_);
  if (model_frame < count_start_) model_frame = count_start_;
}

uint64_t Harness::current_frame() const {
  if (!time_on_ || env.cycle() < frame0_cycle_ + 24) return count_start_;
  return count_start_ + (env.cycle() - frame0_cycle_ - 24) / 12;
}

uint64_t Harness::first_frame_at_or_after(uint64_t cycle, int slot) const {
  uint64_t first = read_stage(count_start_, slot);
  if (cycle <= first) return count_start_;
  return count_start_ + (cycle - first + 11) / 12;
}

void Harness::enable_time_base() {
  // Complete the write six cycles before a strobe, so frame 0 is that strobe
  uint64_t strobe = source.next_strobe(env.cycle() + 12);
  while (env.cycle() + 3 < strobe - 6) env.tick();
  apb.write(regmap::kCtrl, 1);
  uint64_t done = apb.result().done_cycle;
  frame0_cycle_ = source.next_strobe(done + 1);
  if (frame0_cycle_ - done < 3) log.error("time base enabled too close to a strobe");
  source.start_frames(frame0_cycle_);
  time_on_ = true;
  model_frame = count_start_;
  log.info("time base on, frame 0 at cycle %llu", (unsigned long long)frame0_cycle_);
}

void Harness::stop_time_base(int delay) {
  if (!time_on_) {
    log.error("time base stopped while it was not running");
    return;
  }
  for (int word = 0; word < 3; word++) {
    if (apb.read(regmap::kChActive + 4 * word)) log.error("time base stopped with channels active in word %d", word);
  }

  // The frame before the strobe has passed the front end and reaches the engines after the stop. With the
  // default delay of 8 its front-end sample is out two cycles before the stop.
  uint64_t strobe = source.next_strobe(env.cycle() + 13);
  source.stop_frames(strobe);
  while (env.cycle() + 2 < strobe + uint64_t(delay)) env.tick();
  apb.write(regmap::kCtrl, 0);
  uint64_t done = apb.result().done_cycle;
  if (done != strobe + uint64_t(delay)) {
    log.error("time base stopped in cycle %llu, %lld cycles after the strobe in cycle %llu, aimed at %d",
              (unsigned long long)done, (long long)(done - strobe), (unsigned long long)strobe, delay);
  }

  // Take the run's frames through the model, then count the next run from the first count again
  notify_frames();
  while (!source.frames.empty()) {
    model_frame_step(model_frame);
    model_frame++;
  }
  source.reset_frames();
  frames_notified_ = 0;
  time_on_ = false;
  log.info("time base stopped in cycle %llu after %llu frames", (unsigned long long)done,
           (unsigned long long)(model_frame - count_start_));
}

void Harness::set_epoch(uint64_t start, uint32_t period) {
  apb.write(regmap::kEpochStartLo, uint32_t(start));
  apb.write(regmap::kEpochStartHi, uint32_t(start >> 32));
  apb.write(regmap::kEpochPeriod, period);
  apb.write(regmap::kEpochCtrl, 1);
  epoch_on_ = true;
  epoch_start_ = start;
  epoch_period_ = period;
}

void Harness::configure_rings(uint64_t dump_base, uint32_t dump_size, uint64_t meas_base,
                              uint32_t meas_size) {
  dump_ring = {dump_base, dump_size, 64, regmap::kDumpRing, 0, 0};
  meas_ring = {meas_base, meas_size, 3136, regmap::kMeasRing, 0, 0};
  for (RingConfig* ring : {&dump_ring, &meas_ring}) {
    apb.write(ring->reg + regmap::kRingBaseLo, uint32_t(ring->base));
    apb.write(ring->reg + regmap::kRingBaseHi, uint32_t(ring->base >> 32));
    apb.write(ring->reg + regmap::kRingSize, ring->size);
    apb.write(ring->reg + regmap::kRingCtrl, 1 | (1 << 8));
  }
}

void Harness::drain_rings(bool release) {
  last_drain_ = env.cycle();
  for (RingConfig* ring : {&dump_ring, &meas_ring}) {
    if (ring->size == 0) continue;
    uint32_t write_index = apb.read(ring->reg + regmap::kRingWrIdx);
    if (write_index >= ring->size) {
      log.error("ring 0x%03x: WR_IDX %u beyond SIZE %u", ring->reg, write_index, ring->size);
      continue;
    }
    if (write_index == ring->read_index) continue;
    while (ring->read_index != write_index) {
      uint64_t addr = ring->base + uint64_t(ring->read_index) * ring->record_bytes;
      if (ring == &dump_ring) {
        std::array<uint64_t, 8> words;
        for (int w = 0; w < 8; w++) words[w] = axi.read64(addr + 8 * w);
        DumpRecord record = DumpRecord::unpack(words);
        if (record.channel >= kNumChannels) {
          log.error("dump record with channel %u", record.channel);
        } else {
          received_dumps[record.channel].push_back(record);
          compare_dumps(record.channel);
        }
      } else {
        std::vector<uint64_t> words(392);
        for (int w = 0; w < 392; w++) words[w] = axi.read64(addr + 8 * w);
        received_meas.push_back(MeasRecord::unpack(words));
        auto last = meas_last_response_.find(ring->read_index);
        uint64_t epoch = received_meas.back().header.count;
        if (last != meas_last_response_.end() && time_on_) {
          uint64_t epoch_cycle = frame0_cycle_ + 12 * (epoch - count_start_);
          meas_latency.push_back(last->second - epoch_cycle);
          meas_last_response_.erase(last);
        }
        compare_meas();
      }
      ring->read_index = (ring->read_index + 1) % ring->size;
      ring->received++;
    }
    if (release) apb.write(ring->reg + regmap::kRingRdIdx, ring->read_index);
  }
}

void Harness::write_descriptor(int c, const Descriptor& desc) {
  std::array<uint32_t, 32> words = desc.words();
  for (uint32_t offset = 0x04; offset <= 0x64; offset += 4) {
    if (offset == 0x3C) continue;
    apb.write(regmap::desc(c, offset), words[offset / 4]);
  }
  shadow[c] = desc;
}

void Harness::write_update_group(int c, const UpdateGroup& update) {
  Descriptor desc = shadow[c];
  desc.update = update;
  std::array<uint32_t, 32> words = desc.words();
  for (uint32_t offset = 0x40; offset <= 0x64; offset += 4) {
    apb.write(regmap::desc(c, offset), words[offset / 4]);
  }
  shadow[c] = desc;
}

bool Harness::go(int c) {
  apb.write(regmap::desc(c, regmap::kChCtrl), regmap::kGo);
  return go_recorded(c, apb.result().done_cycle);
}

bool Harness::go_recorded(int c, uint64_t done) {
  int slot = c % kNumSlots;
  uint64_t frame = first_frame_at_or_after(done + kCtrlLatency, slot);
  last_go_frame = frame;
  Control control{Control::kStart, shadow[c], 0};

  // Let the read stage take the go before anything reads the channel's state
  while (env.cycle() < read_stage(frame, slot) + 2) env.tick();
  bool short_start = short_integration(shadow[c].update.int_len, shadow[c].start.code_len);
  if (short_start) {
    log.info("channel %d: INT_LEN %d x L %d is short, start refused", c, shadow[c].update.int_len,
             shadow[c].start.code_len);
  }
  if (shadow[c].start.start_at_count) {
    control.start_sample = shadow[c].start.start_count;
    if (control.start_sample < frame + kStartLeadMin) {
      log.info("channel %d: start at %llu is late for go frame %llu", c,
               (unsigned long long)control.start_sample, (unsigned long long)frame);
      return false;
    }
    if (short_start) return false;
  } else {
    control.start_sample = frame + kStartLeadMin;
    // START_COUNT holds S once the start has loaded or been refused as short, within the load bound of the take
    while (env.cycle() < read_stage(frame, slot) + olt_model::kStartLoadCycles) env.tick();
    uint64_t low = apb.read(regmap::desc(c, 0x34));
    uint64_t high = apb.read(regmap::desc(c, 0x38));
    uint64_t readback = low | (high << 32);
    if (readback != control.start_sample) {
      log.error("channel %d: START_COUNT reads %llu, expected %llu (go done at cycle %llu)", c,
                (unsigned long long)readback, (unsigned long long)control.start_sample,
                (unsigned long long)done);
    }
    if (short_start) return false;
  }
  control_[c].emplace(frame, control);
  return true;
}

void Harness::arm(int c, const UpdateGroup& update) {
  write_update_group(c, update);
  apb.write(regmap::desc(c, regmap::kChCtrl), regmap::kGo | regmap::kArm);
  arm_recorded(c, apb.result().done_cycle);
}

void Harness::arm_recorded(int c, uint64_t done) {
  uint64_t frame = first_frame_at_or_after(done + kCtrlLatency, c % kNumSlots);
  Control control{Control::kArm, shadow[c], 0};
  control_[c].emplace(frame, control);
}

void Harness::stop(int c) {
  apb.write(regmap::desc(c, regmap::kChCtrl), 0);
  stop_recorded(c, apb.result().done_cycle);
}

void Harness::stop_recorded(int c, uint64_t done) {
  uint64_t frame = first_frame_at_or_after(done + kCtrlLatency, c % kNumSlots);
  control_[c].emplace(frame, Control{Control::kStop, shadow[c], 0});
}

void Harness::run_cycles(uint64_t cycles) { env.run(cycles); }

uint64_t Harness::merge_frame_for(int c, uint64_t dump_count) {
  // Take the first unused merge of this channel after the dump, within the lag window
  for (ProbeEvent& event : probe.events[c]) {
    if (event.used || event.count <= dump_count) continue;
    if (event.count > dump_count + model_lag - 4) break;
    event.used = true;
    return event.count;
  }
  return 0;
}

void Harness::model_frame_step(uint64_t count) {
  if (source.frames.empty() || source.frames.front().count != count) {
    log.error("model: no samples for frame %llu", (unsigned long long)count);
    throw WatchdogExpired("model out of step");
  }
  SampleSource::Frame frame = source.frames.front();
  source.frames.pop_front();

  std::array<Sample, 2> samples;
  for (int band = 0; band < 2; band++) {
    auto& writes = front_end_writes_[band];
    while (!writes.empty() && writes.begin()->first <= count) {
      auto [offset, value] = writes.begin()->second;
      if (!front_end[band].write_reg(offset, value)) {
        log.error("band %d front-end write 0x%x to 0x%02x taken by the design, refused by the model", band, value, offset);
      }
      writes.erase(writes.begin());
    }
    samples[band] = front_end[band].process(frame.raw[band], frame.present[band], count);
  }
  bool epoch = epoch_on_ && count >= epoch_start_ && (count - epoch_start_) % epoch_period_ == 0;

  // The tracking soft reset clears the loop engine's channel state
  if (count == loop_reset_frame_) loop.reset();

  MeasRecord record;
  for (int c = 0; c < kNumChannels; c++) {
    Channel& channel = channels[c];

    // Apply firmware control due in this frame
    auto& pending = control_[c];
    while (!pending.empty() && pending.begin()->first <= count) {
      const Control& control = pending.begin()->second;
      if (control.kind == Control::kStart) channel.start(control.desc, control.start_sample);
      if (control.kind == Control::kStop) channel.stop();
      if (control.kind == Control::kArm) channel.arm(control.desc.update, pending.begin()->first);
      pending.erase(pending.begin());
    }

    Channel::Result result = channel.step(count, samples[channel.band()], epoch);
    if (result.dumped) {
      LoopOutput output = loop.process(result.dump);
      expected_dumps[c].push_back(output.record);
      uint64_t merge = merge_frame_for(c, count);
      bool may_vanish = count >= discard_lo && count <= discard_hi;
      bool merge_optional = may_vanish || (count >= no_merge_lo && count <= no_merge_hi);
      if (merge == 0 && merge_optional) {
        merge = count + 100;
      } else if (merge == 0) {
        log.error("channel %d: no merge within %llu frames of the dump at %llu", c,
                  (unsigned long long)(model_lag - 4), (unsigned long long)count);
        merge = count + 100;
      }
      if (!merge_optional) latency.add(merge + 1 - count);
      channel.post_update(output.update, merge);
      compare_dumps(c);
    }
    if (epoch) {
      MeasEntry& entry = record.entries[c];
      // A channel that the build lacks has an all-zero entry
      if (result.measured) {
        entry = result.entry;
      } else {
        entry = MeasEntry();
        if (c < options.channels) entry.channel = uint8_t(c);
      }
      record.header.valid[c] = entry.valid;
    }
  }
  if (epoch && held_epochs.count(count)) {
    epoch_sequence_++;
    if (epoch_drops_ != 0xFFFFFFFFu) epoch_drops_++;
  } else if (epoch) {
    record.header.count = count;
    record.header.sequence = epoch_sequence_++;
    record.header.dropped = epoch_drops_;
    expected_meas.push_back(record);
    compare_meas();
  }
}

void Harness::advance_model(uint64_t up_to_frame) {
  notify_frames();
  while (model_frame <= up_to_frame && !source.frames.empty()) {
    model_frame_step(model_frame);
    model_frame++;
  }
}

void Harness::compare_dumps(int c) {
  auto& expected = expected_dumps[c];
  auto& received = received_dumps[c];
  while (!expected.empty() && !received.empty()) {
    const DumpRecord& want = expected.front();
    const DumpRecord& got = received.front();
    if (want.count >= discard_lo && want.count <= discard_hi && want.count != got.count) {
      discarded++;
      expected.pop_front();
      continue;
    }
    if (want != got) {
      log.error("channel %d dump mismatch\n  expected %s\n  received %s", c, want.to_string().c_str(),
                got.to_string().c_str());
    } else {
      dump_matches++;
    }
    matched_dumps[c].push_back(got);
    expected.pop_front();
    received.pop_front();
  }
}

void Harness::compare_meas() {
  while (!expected_meas.empty() && !received_meas.empty()) {
    const MeasRecord& want = expected_meas.front();
    const MeasRecord& got = received_meas.front();
    if (want.header != got.header) {
      log.error("measurement header mismatch\n  expected %s\n  received %s", want.header.to_string().c_str(),
                got.header.to_string().c_str());
    }
    int bad = 0;
    for (int c = 0; c < kNumChannels; c++) {
      if (want.entries[c] != got.entries[c] && bad++ < 4) {
        log.error("measurement entry %d mismatch\n  expected %s\n  received %s", c,
                  want.entries[c].to_string().c_str(), got.entries[c].to_string().c_str());
      }
    }
    if (want == got) meas_matches++;
    matched_meas.push_back(got);
    expected_meas.pop_front();
    received_meas.pop_front();
  }
}

void Harness::settle_and_check(uint64_t cycles) {
  // Let the loop engine and DMA finish, then bring the model up to the design
  run_cycles(cycles);
  drain_rings();
  uint64_t last = current_frame();
  advance_model(last > count_start_ + model_lag ? last - model_lag : count_start_);
  uint64_t checked_to = model_frame;

  for (int c = 0; c < kNumChannels; c++) {
    for (const DumpRecord& want : expected_dumps[c]) {
      if (want.count >= discard_lo && want.count <= discard_hi) continue;
      log.error("channel %d: expected dump at %llu never written", c, (unsigned long long)want.count);
    }
    for (const DumpRecord& got : received_dumps[c]) {
      if (got.count < checked_to) {
        log.error("channel %d: unexpected dump at %llu", c, (unsigned long long)got.count);
      }
    }
  }
  for (const MeasRecord& want : expected_meas) {
    log.error("measurement record of epoch %llu never written", (unsigned long long)want.header.count);
  }
  for (const MeasRecord& got : received_meas) {
    if (got.header.count < checked_to) {
      log.error("unexpected measurement record of epoch %llu", (unsigned long long)got.header.count);
    }
  }
  log.info("model checked to frame %llu: %llu dump records and %llu measurement records match",
           (unsigned long long)checked_to, (unsigned long long)dump_matches, (unsigned long long)meas_matches);
}

void Harness::prune_discarded() {
  for (int c = 0; c < kNumChannels; c++) {
    auto& expected = expected_dumps[c];
    while (!expected.empty() && expected.front().count >= discard_lo && expected.front().count <= discard_hi) {
      expected.pop_front();
      discarded++;
    }
  }
}

void Harness::stop_model_channels(uint64_t cycle) {
  // The reset kills every read stage from SoftResetKeep - 1 cycles before its write completes
  uint64_t first_killed = cycle - (kSoftResetKeep - 1);
  loop_reset_frame_ = first_frame_at_or_after(cycle + kCtrlLatency, 0);
  for (int c = 0; c < kNumChannels; c++) {
    uint64_t frame = first_frame_at_or_after(first_killed, c % kNumSlots);
    control_[c].emplace(frame, Control{Control::kStop, shadow[c], 0});
  }
}

void Harness::restart_model() {
  channels.clear();
  for (int c = 0; c < kNumChannels; c++) channels.emplace_back(c, &code_memory, &options);
  loop.reset();
  front_end = {FrontEnd(0), FrontEnd(1)};
  loop_reset_frame_ = kNoFrame;
  for (int c = 0; c < kNumChannels; c++) {
    control_[c].clear();
    expected_dumps[c].clear();
    received_dumps[c].clear();
    probe.events[c].clear();
    shadow[c] = Descriptor();
  }
  expected_meas.clear();
  received_meas.clear();
  meas_last_response_.clear();
  source.frames.clear();
  source.reset_frames();
  frames_notified_ = 0;
  time_on_ = false;
  epoch_on_ = false;
  epoch_sequence_ = 0;
  epoch_drops_ = 0;
  held_epochs.clear();
  for (auto& writes : front_end_writes_) writes.clear();
  model_frame = count_start_;
  dump_ring.read_index = 0;
  meas_ring.read_index = 0;
}

void Harness::write_front_end(int band, uint32_t offset, uint32_t value) {
  static olt_model::Block timing;
  apb.write(0x300 + 0x100 * band + offset, value);
  timing.set_frame0_cycle(frame0_cycle_);
  timing.set_count_start(count_start_);
  front_end_writes_[band].emplace(timing.front_end_frame(apb.result().done_cycle), std::make_pair(offset, value));
}

void Harness::load_memory_code(int slot, const std::vector<uint8_t>& chips) {
  code_memory.load_primary(slot, chips);
  for (size_t word = 0; word * 32 < chips.size(); word++) {
    uint32_t value = 0;
    for (size_t bit = 0; bit < 32 && word * 32 + bit < chips.size(); bit++) {
      value |= uint32_t(chips[word * 32 + bit] & 1) << bit;
    }
    apb.write(regmap::kCodeRam + 4 * uint32_t(kPrimarySlotWords * slot + word), value);
  }
}

void Harness::load_secondary_code(int slot, const std::vector<uint8_t>& bits) {
  code_memory.load_secondary(slot, bits);
  for (size_t word = 0; word * 32 < bits.size(); word++) {
    uint32_t value = 0;
    for (size_t bit = 0; bit < 32 && word * 32 + bit < bits.size(); bit++) value |= uint32_t(bits[word * 32 + bit] & 1) << bit;
    uint32_t index = kSecondaryBase + kSecondarySlotWords * slot + word;
    apb.write(regmap::kCodeRam + 4 * index, value);
  }
}

std::vector<uint64_t> predict_dumps(uint64_t start, int chip, uint32_t frac, uint32_t rate, int code_len,
                                    int start_epoch, int int_len, int count) {
  std::vector<uint64_t> dumps;
  int epoch = start_epoch;
  for (uint64_t n = start; int(dumps.size()) < count; n++) {
    uint64_t sum = uint64_t(frac) + rate;
    frac = uint32_t(sum);
    if (sum >> 32 && ++chip == code_len) {
      chip = 0;
      if (++epoch >= int_len) {
        dumps.push_back(n);
        epoch = 0;
      }
    }
  }
  return dumps;
}
