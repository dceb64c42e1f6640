// Sample strobes for both bands
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <set>

#include "env.h"
#include "olt_model.h"

class SampleSource : public Agent {
 public:
  SampleSource(olt_model::SignalGenerator& generator) : generator_(generator) {}

  // Strobe every 12 cycles at this phase of the cycle count
  int phase = 0;
  bool running = true;
  // Count of frame 0
  uint64_t count_start = 0;

  // Frame 0 starts at this cycle; earlier strobes carry zero samples
  void start_frames(uint64_t frame0_cycle) {
    frame0_cycle_ = frame0_cycle;
    started_ = true;
    stop_cycle_ = ~0ull;
  }
  // Strobes from this cycle on carry zero samples and draw no frame, for a time base that stops after the
  // strobe of this cycle and before the next one. The frame drawn 12 cycles earlier still passes the front
  // end but reaches the engines after the stop.
  void stop_frames(uint64_t cycle) { stop_cycle_ = cycle; }
  bool started() const { return started_; }
  void reset_frames() { started_ = false; next_count_ = count_start; }
  uint64_t frame0_cycle() const { return frame0_cycle_; }

  // Next strobe cycle at or after `cycle`
  uint64_t next_strobe(uint64_t cycle) const;

  // Frame counts whose band strobe is left out or doubled
  std::set<std::pair<int, uint64_t>> missing;
  std::set<std::pair<int, uint64_t>> doubled;

  // Raw samples of frames not yet taken by the model
  struct Frame {
    uint64_t count = 0;
    std::array<olt_model::RawSample, olt_model::kNumBands> raw{};
    std::array<bool, olt_model::kNumBands> present{};
    bool reaches_engine = true;
  };
  std::deque<Frame> frames;
  uint64_t frames_sent() const { return next_count_; }

  void drive(Pins& pins, uint64_t cycle) override;

 private:
  olt_model::SignalGenerator& generator_;
  uint64_t frame0_cycle_ = 0;
  bool started_ = false;
  uint64_t stop_cycle_ = ~0ull;
  uint64_t next_count_ = 0;
  Frame current_;
};
