// Acquisition searches in the top-level harness
#pragma once

#include <cstdint>
#include <vector>

#include "tests.h"

// One search as firmware programs it, with the rates in hertz and chips per second
struct AcqSearch {
  olt_model::AcqConfig config;
  double chip_rate = 1.023e6;
  double carrier = olt_model::kCarrierL1;
  double centre_hz = 0.0;
  double bin_hz = 500.0;

  // Hand-off fields
  bool disc_four_quadrant = false;
  olt_model::UpdateGroup update;
};

// Search outcome as read from the registers
struct AcqOutcome {
  uint32_t status = 0;
  bool done = false;
  olt_model::AcqResult model;
  bool model_valid = false;
  int channel = -1;
  olt_model::Descriptor descriptor;
  uint64_t done_cycle = 0;
};

// Runs its own front end and capture path beside the design, from frame 0
class AcqBench {
 public:
  AcqBench(Harness& harness, const AcqSearch& capture);

  // Capture-path registers; write them before the time base starts, so frame 0 sees them
  void write_capture_config();

  // Grid, detection and hand-off registers; refused while a search is busy
  void write_search(const AcqSearch& search);
  void start(const AcqSearch& search);
  AcqOutcome wait(uint64_t max_cycles);

  // Compare the result registers and the hand-off with the model
  void check(AcqOutcome& outcome);

  uint64_t start_frame() const { return start_frame_; }
  uint32_t bin_step_word(const AcqSearch& search) const;

 private:
  Harness& harness_;
  AcqSearch capture_;
  AcqSearch search_;
  olt_model::FrontEnd front_end_;
  olt_model::AcqResampler resampler_;
  uint64_t next_frame_ = 0;
  bool recording_ = false;
  std::vector<olt_model::AcqResampler::Output> outputs_;
  uint64_t start_frame_ = 0;

  void observe(const SampleSource::Frame& frame);
  void check_handoff(AcqOutcome& outcome);
};

// Rate words
uint32_t rate_word(double per_frame);
int32_t signed_rate_word(double per_frame);

// Search set-up for a GPS C/A PRN over 41 bins of 500 Hz, 1 ms x 10
AcqSearch ca_search(int prn);

void scenario_acq_cold(Harness& harness, const RunOptions& options);
