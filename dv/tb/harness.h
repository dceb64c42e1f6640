// Top-level harness: design, firmware and reference model in step
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "apb_driver.h"
#include "axi_memory.h"
#include "env.h"
#include "olt_model.h"
#include "sample_source.h"

struct ProbeEvent {
  int channel = 0;
  uint64_t count = 0;
  uint64_t cycle = 0;
  bool used = false;
};

class MergeProbe : public Agent {
 public:
  std::array<std::deque<ProbeEvent>, olt_model::kNumChannels> events;
  uint64_t total = 0;
  void sample(const Pins& pins, uint64_t cycle) override {
    if (!pins.rst_n || !pins.merge_valid) return;
    if (pins.merge_channel >= olt_model::kNumChannels) return;
    events[pins.merge_channel].push_back({pins.merge_channel, pins.merge_count, cycle, false});
    total++;
  }
};

// Dump-to-update latency histogram in frames
struct LatencyStats {
  std::map<uint64_t, uint64_t> frames;
  uint64_t worst = 0;
  uint64_t samples = 0;
  void add(uint64_t value) {
    frames[value]++;
    samples++;
    if (value > worst) worst = value;
  }
  void print(const char* title) const;
};

struct RingConfig {
  uint64_t base = 0;
  uint32_t size = 0;
  uint32_t record_bytes = 0;
  uint32_t reg = 0;
  uint32_t read_index = 0;
  uint64_t received = 0;
};

// Last samples of the first `count` integrations of a channel with a constant code rate
std::vector<uint64_t> predict_dumps(uint64_t start, int chip, uint32_t frac, uint32_t rate, int code_len,
                                    int start_epoch, int int_len, int count);

class Harness {
 public:
  Harness(Bench& bench, Log& log, uint64_t seed, const olt_model::GeneratorConfig& generator);

  Log& log;
  Env env;
  ApbDriver apb;
  AxiMemory axi;
  olt_model::SignalGenerator generator;
  SampleSource source;
  MergeProbe probe;

  // Reference model, run behind the design by model_lag frames
  olt_model::Options options;
  olt_model::CodeMemory code_memory;
  std::vector<olt_model::Channel> channels;
  olt_model::LoopEngine loop;
  std::array<olt_model::FrontEnd, 2> front_end{olt_model::FrontEnd(0), olt_model::FrontEnd(1)};
  uint64_t model_lag = 120;
  uint64_t model_frame = 0;

  // Start-up
  void hard_reset(int cycles = 16);
  void enable_time_base();
  // Clear CTRL.ENABLE with the write completing `delay` cycles (1 to 11) after a band-0 strobe, whose frame
  // is cut. The model takes the frames of the run that ends, and enable_time_base starts the next run at
  // the build's first count. Every channel must be idle.
  void stop_time_base(int delay = 8);
  bool time_base_on() const { return time_on_; }
  uint64_t frame0_cycle() const { return frame0_cycle_; }
  // Count of frame 0, the CountStart parameter of the build; frames are named by their counts
  uint64_t count_start() const { return count_start_; }
  uint64_t read_stage(uint64_t frame, int slot) const { return frame0_cycle_ + 12 * (frame - count_start_) + 24 + slot; }
  uint64_t first_frame_at_or_after(uint64_t cycle, int slot) const;
  uint64_t current_frame() const;
  void set_epoch(uint64_t start, uint32_t period);
  // Epoch frames whose decision finds the latch held by the test's stalled memory
  std::set<uint64_t> held_epochs;

  // Rings
  RingConfig dump_ring;
  RingConfig meas_ring;
  void configure_rings(uint64_t dump_base, uint32_t dump_size, uint64_t meas_base, uint32_t meas_size);
  // Read and compare the published records; with release clear, RD_IDX is left for the test to write
  void drain_rings(bool release = true);
  uint64_t drain_interval = 4096;
  bool drain_paused = false;

  // Called once for every frame the sample source has sent, in order, ahead of the model
  std::vector<std::function<void(const SampleSource::Frame&)>> frame_listeners;

  // Front-end register write, mirrored into the model from the first frame it applies to
  void write_front_end(int band, uint32_t offset, uint32_t value);

  // Code SRAM, written through the APB window and into the model
  void load_memory_code(int slot, const std::vector<uint8_t>& chips);
  void load_secondary_code(int slot, const std::vector<uint8_t>& bits);

  // Firmware channel control
  void write_descriptor(int c, const olt_model::Descriptor& desc);
  void write_update_group(int c, const olt_model::UpdateGroup& update);
  bool go(int c);
  bool go_recorded(int c, uint64_t done);
  void arm_recorded(int c, uint64_t done);
  uint64_t last_go_frame = 0;
  void arm(int c, const olt_model::UpdateGroup& update);
  void stop(int c);
  void stop_recorded(int c, uint64_t done);
  olt_model::Descriptor shadow[olt_model::kNumChannels];

  // Running
  void run_cycles(uint64_t cycles);
  void run_frames(uint64_t frames) { run_cycles(12 * frames); }
  void settle_and_check(uint64_t cycles = 8000);

  // Results
  LatencyStats latency;
  std::array<std::deque<olt_model::DumpRecord>, olt_model::kNumChannels> expected_dumps;
  std::array<std::deque<olt_model::DumpRecord>, olt_model::kNumChannels> received_dumps;
  std::array<std::vector<olt_model::DumpRecord>, olt_model::kNumChannels> matched_dumps;
  std::deque<olt_model::MeasRecord> expected_meas;
  std::deque<olt_model::MeasRecord> received_meas;
  std::vector<olt_model::MeasRecord> matched_meas;
  std::vector<uint64_t> meas_latency;   // cycles from the epoch strobe to the last response
  uint64_t dump_matches = 0;
  uint64_t meas_matches = 0;

  // Dumps near a reset may be discarded; those in this frame window are not required
  uint64_t discard_lo = 1;
  uint64_t discard_hi = 0;
  // Dumps of these frames produce records but may meet a stopped channel, so their update never merges
  uint64_t no_merge_lo = 1;
  uint64_t no_merge_hi = 0;
  uint64_t discarded = 0;
  void prune_discarded();

  // Bring the model back to its reset state after a hard reset of the design
  void restart_model();
  void stop_model_channels(uint64_t cycle);

 private:
  struct Control {
    enum Kind { kStart, kStop, kArm } kind;
    olt_model::Descriptor desc;
    uint64_t start_sample = 0;
  };
  std::array<std::multimap<uint64_t, Control>, olt_model::kNumChannels> control_;
  static constexpr uint64_t kNoFrame = ~0ull;
  uint64_t loop_reset_frame_ = kNoFrame;
  bool time_on_ = false;
  uint64_t frame0_cycle_ = 0;
  uint64_t count_start_ = 0;
  bool epoch_on_ = false;
  uint64_t epoch_start_ = 0;
  uint64_t epoch_period_ = 40000000;
  uint32_t epoch_sequence_ = 0;
  uint32_t epoch_drops_ = 0;
  uint64_t last_drain_ = 0;
  std::map<uint64_t, uint64_t> meas_last_response_;  // record index to cycle
  std::array<std::multimap<uint64_t, std::pair<uint32_t, uint32_t>>, 2> front_end_writes_;

  uint64_t frames_notified_ = 0;
  void background_turn();
  void notify_frames();
  void advance_model(uint64_t up_to_frame);
  void model_frame_step(uint64_t count);
  uint64_t merge_frame_for(int c, uint64_t dump_count);
  void compare_dumps(int c);
  void compare_meas();
};
