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
  int model_run = 0;
  std::vector<olt_model::AcqCapture> captures;  // the kept run's
  // Every run of the search by the model, two for BOC
  std::vector<olt_model::AcqResult> runs;
  std::vector<std::vector<olt_model::AcqCapture>> run_captures;
  int channel = -1;
  olt_model::Descriptor descriptor;
  uint64_t done_cycle = 0;
  // Time base restart while the search was busy, by the model
  bool restart = false;
};

// Runs its own front end and capture path beside the design, from frame 0
class AcqBench {
 public:
  AcqBench(Harness& harness, const AcqSearch& capture);

  // Capture-path registers; write them before the time base starts, so frame 0 sees them
  void write_capture_config();

  // Grid, detection and hand-off registers; refused while a search is busy
  void write_search(const AcqSearch& search);
  // Start a search; with done_at set, the CMD.START write completes in that cycle
  void start(const AcqSearch& search, uint64_t done_at = 0);
  // First frame at or after `frame` that opens an index-0 output sample of the design's time line
  uint64_t next_period_start(uint64_t frame) const;
  // Cycle in which a frame's raw sample reaches the front end
  uint64_t raw_valid_cycle(uint64_t frame) const { return harness_.frame0_cycle() + 12 * frame + 12; }
  AcqOutcome wait(uint64_t max_cycles);

  // Compare the result registers and the hand-off with the model
  void check(AcqOutcome& outcome);

  // Grid of the kept run computed again by NumPy FFT correlation, against the result registers
  void numpy_check(const AcqOutcome& outcome, const std::vector<uint8_t>& chips);

  // Frame that closed the last sample of the first run's captures, by the model; 0 while they are incomplete
  uint64_t capture_end_frame() const;
  // Captures of the first run of the search in progress, as far as the model has them
  std::vector<olt_model::AcqCapture> first_run_captures() const;

  uint64_t start_frame() const { return start_frame_; }
  uint64_t command_frame() const { return command_frame_; }
  // Frames that reached the engine since frame 0 of the first run, and the first of the running time base
  uint64_t arrivals() const { return arrivals_; }
  uint64_t run_start() const { return run_starts_.back(); }
  // Sample count that the signal generator gives to a count of the running time base
  uint64_t sample_index(uint64_t count) const { return drawn_run_start_ + count; }
  uint32_t bin_step_word(const AcqSearch& search) const;

 private:
  Harness& harness_;
  AcqSearch capture_;
  AcqSearch search_;
  olt_model::FrontEnd front_end_;
  // The design's time line, which takes a BOC search's quarter-chip step at the step frame
  olt_model::AcqResampler resampler_;
  bool boc_pending_ = false;
  uint64_t step_frame_ = 0;
  uint64_t next_frame_ = 0;
  bool recording_ = false;
  std::vector<olt_model::AcqResampler::Output> outputs_;
  std::vector<int8_t> front_end_samples_;
  uint64_t start_frame_ = 0;
  uint64_t command_frame_ = 0;

  // Arrival numbers count the frames of every run of the time base in order. Captures, their gaps and the
  // BOC step frame are placed by arrival, and each run's count starts at the build's first count.
  uint64_t arrivals_ = 0;
  std::vector<uint64_t> run_starts_{0};
  uint64_t command_arrival_ = 0;
  uint64_t busy_arrival_ = 0;
  uint64_t drawn_ = 0;
  uint64_t drawn_run_start_ = 0;
  uint64_t arrival_of(uint64_t count) const { return run_starts_.back() + count - harness_.count_start(); }
  uint64_t count_of(uint64_t arrival) const;

  void observe(const SampleSource::Frame& frame);
  void find_step_frame();
  void report_line_position(uint64_t count);
  bool take_second_run(AcqOutcome& outcome, uint64_t done_frame);
  void check_handoff(AcqOutcome& outcome);
};

// Rate words
uint32_t rate_word(double per_frame);
int32_t signed_rate_word(double per_frame);

// Search set-up for a GPS C/A PRN over 41 bins of 500 Hz, 1 ms x 10
AcqSearch ca_search(int prn);

void scenario_acq_cold(Harness& harness, const RunOptions& options);
