// Acquisition bench and the cold-search scenario

#include "scenario_acq.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <set>
#include <sstream>
#include <string>

#include <unistd.h>

#include "regmap.h"

using namespace olt_model;
using namespace regmap;

namespace {

constexpr double kTwo32 = 4294967296.0;
constexpr uint64_t kFramesPerMs = 40000;

uint32_t cfg_word(const AcqConfig& config) {
  return uint32_t(config.band) | uint32_t(config.code_memory) << 1 | uint32_t(config.boc) << 2 |
         uint32_t(config.handoff) << 3 | uint32_t(config.shift & 7) << 4 | uint32_t(config.mem_slot & 0x3F) << 8;
}

}  // namespace

uint32_t rate_word(double per_frame) { return uint32_t(std::llround(per_frame * kTwo32)); }
int32_t signed_rate_word(double per_frame) { return int32_t(std::llround(per_frame * kTwo32)); }

AcqSearch ca_search(int prn) {
  AcqSearch search;
  AcqConfig& config = search.config;
  config.code_len = kCaLength;
  config.lfsr = ca_lfsr_config(prn, 0);
  for (LfsrConfig& lfsr : config.lfsr) lfsr.state = 0;
  config.resample_rate = 0x0D182A99u;
  config.num_bins = 41;
  config.coh_len = 1;
  config.ncoh = 10;
  config.thresh = 2 << 4;
  config.excl = 2;
  config.shift = 3;
  search.update.int_len = 1;
  search.update.spacing = 20;
  search.update.loop = default_loop_config();
  return search;
}

AcqBench::AcqBench(Harness& harness, const AcqSearch& capture)
    : harness_(harness), capture_(capture), search_(capture), front_end_(capture.config.band ? 1 : 0) {
  harness_.frame_listeners.push_back([this](const SampleSource::Frame& frame) { observe(frame); });
}

void AcqBench::observe(const SampleSource::Frame& frame) {
  // A restart of the time base counts again from the first count, and the capture path goes on
  uint64_t first = harness_.count_start();
  if (next_frame_ == 0) next_frame_ = first;
  if (frame.count == first && next_frame_ != first) {
    run_starts_.push_back(arrivals_);
    harness_.log.info("acquisition bench: time base restarted after %llu frames", (unsigned long long)arrivals_);
  } else if (frame.count != next_frame_) {
    harness_.log.error("acquisition bench: frame %llu follows %llu", (unsigned long long)frame.count,
                       (unsigned long long)next_frame_);
  }
  if (frame.count == first) drawn_run_start_ = drawn_;
  drawn_++;
  int band = capture_.config.band ? 1 : 0;
  Sample sample = front_end_.process(frame.raw[band], frame.present[band], frame.count);
  front_end_samples_.push_back(int8_t(sample.i));
  front_end_samples_.push_back(int8_t(sample.q));
  next_frame_ = frame.count + 1;
  if (!frame.reaches_engine) {
    harness_.log.info("acquisition bench: frame %llu passes the front end but reaches the engine after the stop",
                      (unsigned long long)frame.count);
    return;
  }
  uint64_t arrival = arrivals_++;
  if (step_frame_ && arrival == step_frame_) {
    resampler_.quarter_step();
    harness_.log.info("BOC: quarter-chip step in the advance of frame %llu", (unsigned long long)frame.count);
  }
  AcqResampler::Output out = resampler_.step(frame.count, arrival, sample, capture_.config);
  if (recording_ && out.valid) outputs_.push_back(out);

  // A capture ends on the last half-chip of a code period, so look for the step frame only there
  if (boc_pending_ && !step_frame_ && out.valid && out.index == capture_.config.half_chips() - 1) find_step_frame();
}

uint64_t AcqBench::count_of(uint64_t arrival) const {
  uint64_t start = 0;
  for (uint64_t run_start : run_starts_) {
    if (run_start <= arrival) start = run_start;
  }
  return harness_.count_start() + arrival - start;
}

// The step frame follows the first run's last capture by the replays of that capture
void AcqBench::find_step_frame() {
  std::vector<AcqCapture> first = first_run_captures();
  if (int(first.size()) != acq_run_captures(search_.config)) return;
  step_frame_ = acq_boc_step_frame(search_.config, first.back().last_arrival);
  harness_.log.info("BOC: first run's captures end at frame %llu, step frame %llu (%d replays)",
                    (unsigned long long)first.back().last, (unsigned long long)count_of(step_frame_),
                    acq_boc_step_replays(search_.config));
}

void AcqBench::write_capture_config() {
  if (harness_.time_base_on()) harness_.log.error("capture registers written after the time base started");
  harness_.apb.write(kAcqCfg, cfg_word(capture_.config));
  harness_.apb.write(kPrewipeRate, uint32_t(capture_.config.prewipe_rate));
  harness_.apb.write(kResampleRate, capture_.config.resample_rate);
}

uint32_t AcqBench::bin_step_word(const AcqSearch& search) const {
  double snapshot_rate = search.config.resample_rate / kTwo32 * kSampleRate;
  return uint32_t(signed_rate_word(search.bin_hz / snapshot_rate));
}

void AcqBench::write_search(const AcqSearch& search) {
  const AcqConfig& config = search.config;
  if (config.band != capture_.config.band || config.shift != capture_.config.shift ||
      config.code_len != capture_.config.code_len ||
      config.resample_rate != capture_.config.resample_rate || config.prewipe_rate != capture_.config.prewipe_rate) {
    harness_.log.error("acquisition bench: a search may not change the capture path (band, shift, rates or L)");
  }
  search_ = search;
  double snapshot_rate = config.resample_rate / kTwo32 * kSampleRate;
  search_.config.bin_centre = signed_rate_word(search.centre_hz / snapshot_rate);
  search_.config.bin_step = signed_rate_word(search.bin_hz / snapshot_rate);
  double code_per_hz = search.chip_rate / search.carrier;

  // Search registers
  ApbDriver& apb = harness_.apb;
  apb.write(kAcqCfg, cfg_word(config));
  apb.write(0x508, config.code_len);
  for (int k = 0; k < 2; k++) {
    const LfsrConfig& lfsr = config.lfsr[k];
    apb.write(0x50C + 8 * k, uint32_t(lfsr.taps & 0x3FFF) | uint32_t(lfsr.stages & 0xF) << 16);
    apb.write(0x510 + 8 * k, uint32_t(lfsr.init & 0x3FFF) | uint32_t(lfsr.reset_chip & 0x3FFF) << 16);
  }
  apb.write(0x524, uint32_t(search_.config.bin_centre));
  apb.write(0x528, uint32_t(search_.config.bin_step));
  apb.write(0x52C, uint32_t(config.num_bins & 0xFF) | uint32_t(config.coh_len & 0xF) << 8 |
                       uint32_t(config.ncoh & 0x1F) << 16);
  apb.write(0x530, uint32_t(config.thresh) | uint32_t(config.excl & 0x7F) << 16);

  // Hand-off registers
  const UpdateGroup& update = search.update;
  apb.write(0x534, uint32_t(search.disc_four_quadrant));
  apb.write(0x538, uint32_t(update.int_len & 0x1F) << 8 | uint32_t(update.spacing & 0x3F) << 16 |
                       uint32_t(update.carr_mode) << 24 | uint32_t(update.code_mode) << 25 |
                       uint32_t(update.code_ms & 0x1F) << 27);
  apb.write(0x53C, uint32_t(signed_rate_word(search.centre_hz / kSampleRate)));
  apb.write(0x540, uint32_t(signed_rate_word(search.bin_hz / kSampleRate)));
  apb.write(0x544, rate_word(search.chip_rate * (1.0 + search.centre_hz / search.carrier) / kSampleRate));
  apb.write(0x548, uint32_t(signed_rate_word(search.bin_hz * code_per_hz / kSampleRate)));
  Descriptor loop_words;
  loop_words.update = update;
  std::array<uint32_t, 32> words = loop_words.words();
  for (int k = 0; k < 7; k++) apb.write(0x54C + 4 * k, words[0x4C / 4 + k]);
}

// Where a reported capture frame lies on the model's time line, to help explain a mismatch
void AcqBench::report_line_position(uint64_t count) {
  for (const AcqResampler::Output& out : outputs_) {
    if (out.first_count != count) continue;
    harness_.log.info("frame %llu opens an output sample of index %d", (unsigned long long)count, out.index);
    return;
  }
  harness_.log.info("frame %llu opens no output sample of the model's time line", (unsigned long long)count);
}

uint64_t AcqBench::next_period_start(uint64_t frame) const {
  AcqResampler ahead = resampler_;
  for (uint64_t count = next_frame_;; count++) {
    AcqResampler::Output out = ahead.step(count, Sample{}, capture_.config);
    if (out.valid && out.index == 0 && out.first_count >= frame) return out.first_count;
  }
}

void AcqBench::start(const AcqSearch& search, uint64_t done_at) {
  write_search(search);
  int access = 0;
  if (done_at) {
    ApbResult calibration = harness_.apb.transfer(true, kAcqCfg, cfg_word(search.config));
    access = int(calibration.done_cycle - calibration.setup_cycle);
    if (harness_.env.cycle() + access + 1 >= done_at) harness_.log.error("acquisition bench: command time already past");
  }

  // Keep the outputs from shortly before the command on
  uint64_t now = arrivals_;
  auto prune = [now](std::vector<AcqResampler::Output>& outputs) {
    std::vector<AcqResampler::Output> kept;
    for (const AcqResampler::Output& out : outputs) {
      if (out.first_arrival + 2000 >= now) kept.push_back(out);
    }
    outputs.swap(kept);
  };
  prune(outputs_);
  recording_ = true;
  if (boc_pending_) harness_.log.error("acquisition bench: search started before the BOC search's second run");

  ApbResult result;
  if (done_at) {
    while (harness_.env.cycle() < done_at - access) harness_.env.run(1);
    harness_.apb.start(true, kAcqCmd, 1);
    while (harness_.apb.busy()) harness_.env.tick();
    result = harness_.apb.result();
    if (result.done_cycle != done_at) {
      harness_.log.error("CMD.START completed in cycle %llu, aimed at %llu", (unsigned long long)result.done_cycle,
                         (unsigned long long)done_at);
    }
  } else {
    result = harness_.apb.transfer(true, kAcqCmd, 1);
  }
  if (result.slverr) harness_.log.error("CMD.START got PSLVERR");
  start_frame_ = harness_.current_frame();

  // The command applies from the first frame whose raw sample reaches the front end at or after its completion
  static Block timing;
  timing.set_frame0_cycle(harness_.frame0_cycle());
  timing.set_count_start(harness_.count_start());
  command_frame_ = timing.front_end_frame(result.done_cycle);
  command_arrival_ = arrival_of(command_frame_);

  // BUSY is set in the cycle after the command at the latest, and a frame reaches the engine 12 cycles after
  // the front end, so the frame before the command frame can be the first one that the search sees
  busy_arrival_ = arrival_of(timing.front_end_frame(result.done_cycle > 11 ? result.done_cycle - 11 : 0));
  boc_pending_ = search.config.boc;
  step_frame_ = 0;
  harness_.log.info("search started at frame %llu (command frame %llu): L %d, %d bins, %d x %d periods, BOC %d, HO_EN %d",
                    (unsigned long long)start_frame_, (unsigned long long)command_frame_, search.config.code_len,
                    search.config.num_bins, search.config.coh_len, search.config.ncoh, search.config.boc,
                    search.config.handoff);
}

std::vector<AcqCapture> AcqBench::first_run_captures() const {
  return acq_take_captures(search_.config, outputs_, command_arrival_);
}

uint64_t AcqBench::capture_end_frame() const {
  std::vector<AcqCapture> captures = first_run_captures();
  if (int(captures.size()) != acq_run_captures(search_.config)) return 0;
  return captures.back().last;
}

AcqOutcome AcqBench::wait(uint64_t max_cycles) {
  AcqOutcome outcome;
  uint64_t begin = harness_.env.cycle();
  uint64_t next_report = begin + 1000000;
  while (harness_.env.cycle() - begin < max_cycles) {
    harness_.run_cycles(1000);
    outcome.status = harness_.apb.read(kAcqStatus);
    // A refused start sets REFUSED without DONE
    if (!(outcome.status & 1) && (outcome.status & 0xA)) {
      outcome.done = true;
      break;
    }
    if (harness_.env.cycle() >= next_report) {
      harness_.log.info("search busy, status 0x%04x", outcome.status);
      next_report += 1000000;
    }
  }
  outcome.done_cycle = harness_.env.cycle();
  if (!outcome.done) harness_.log.error("search not done within %llu cycles", (unsigned long long)max_cycles);
  return outcome;
}

void AcqBench::check(AcqOutcome& outcome) {
  ApbDriver& apb = harness_.apb;
  const AcqConfig& config = search_.config;
  if (!outcome.done) return;
  if (config.refused()) {
    if (!(outcome.status & 8)) harness_.log.error("refused configuration: STATUS 0x%04x without REFUSED", outcome.status);
    return;
  }
  if (outcome.status & 8) {
    harness_.log.error("search refused, STATUS 0x%04x", outcome.status);
    return;
  }

  // Frames that had reached the engine when the search was seen done; a stopped time base sends none
  uint64_t done_arrival = arrivals_ - 1;
  uint64_t frame0 = harness_.frame0_cycle();
  if (harness_.time_base_on() && outcome.done_cycle >= frame0 + 24) {
    done_arrival = std::min(done_arrival, arrival_of(harness_.count_start() + (outcome.done_cycle - frame0 - 24) / 12));
  }

  // Restart of the time base while the search was busy
  AcqRestartWatch watch;
  watch.start(harness_.count_start());
  for (uint64_t arrival = busy_arrival_; arrival <= done_arrival; arrival++) watch.frame(count_of(arrival), arrival);
  outcome.restart = watch.restart();
  if (outcome.restart) {
    harness_.log.info("time base restart seen by the search at frame %llu after the command",
                      (unsigned long long)(watch.arrival() - command_arrival_));
  }
  expect_eq(harness_, (outcome.status & kStatusRestart) != 0, outcome.restart, "STATUS.RESTART");

  // Captures of the first run from the command on, by the capture rules
  std::vector<AcqCapture> first = first_run_captures();
  if (int(first.size()) != acq_run_captures(config) || first.back().last_arrival > done_arrival) {
    uint64_t count = apb.read(kCaptureCountLo) | uint64_t(apb.read(kCaptureCountHi)) << 32;
    harness_.log.error("search done at frame %llu before the model's %d captures were complete (%zu taken, CAPTURE_COUNT "
                       "%llu)", (unsigned long long)count_of(done_arrival), acq_run_captures(config), first.size(),
                       (unsigned long long)count);
    for (const AcqCapture& capture : first) {
      harness_.log.info("model capture frames %llu to %llu", (unsigned long long)capture.count,
                        (unsigned long long)capture.last);
    }
    report_line_position(count);
    return;
  }
  harness_.log.info("model capture at frame %llu fraction 0x%08x, %llu frames after the command frame, %zu capture(s)",
                    (unsigned long long)first[0].count, first[0].frac,
                    (unsigned long long)(first[0].first_arrival - command_arrival_), first.size());

  // Model search, and for BOC the second run on its own captures
  uint32_t design_run = (outcome.status >> 7) & 1;
  uint64_t c0 = apb.read(kCaptureCountLo);
  c0 |= uint64_t(apb.read(kCaptureCountHi)) << 32;
  uint32_t f0 = apb.read(kCaptureFrac);
  try {
    AcqResult run0 = acq_search_run(config, first, &harness_.code_memory);
    outcome.model = run0;
    outcome.captures = first;
    outcome.model_run = 0;
    outcome.runs = {run0};
    outcome.run_captures = {first};
    if (config.boc && !take_second_run(outcome, done_arrival)) return;
    outcome.model_valid = true;
  } catch (const std::exception& error) {
    harness_.log.error("model search: %s", error.what());
    return;
  }
  const AcqResult& model = outcome.model;
  expect_eq(harness_, (outcome.status >> 4) & 1, model.detect, "STATUS.DETECT");
  expect_eq(harness_, design_run, outcome.model_run, "STATUS.RUN");
  expect_eq(harness_, apb.read(kNoiseFloor), model.floor, "NOISE_FLOOR");
  if (c0 != model.capture_count || f0 != model.capture_frac) {
    harness_.log.error("CAPTURE_COUNT %llu CAPTURE_FRAC 0x%08x, model %llu 0x%08x", (unsigned long long)c0, f0,
                       (unsigned long long)model.capture_count, model.capture_frac);
    report_line_position(c0);
  }
  for (int k = 0; k < 4; k++) {
    AcqPeak want;
    if (k < int(model.peaks.size())) want = model.peaks[k];
    uint32_t pos = apb.read(kPeakBase + 0x10 * k);
    int32_t freq = int32_t(apb.read(kPeakBase + 0x10 * k + 4));
    uint32_t mag = apb.read(kPeakBase + 0x10 * k + 8);
    uint32_t want_pos = want.p | uint32_t(want.b) << 16;
    if (pos != want_pos || freq != want.u || mag != want.mag) {
      harness_.log.error("peak %d: p %u b %u u %d N %u, model p %u b %d u %d N %u", k, pos & 0x7FFF,
                         (pos >> 16) & 0x7F, freq, mag, want.p, want.b, want.u, want.mag);
    }
  }
  if (!model.peaks.empty()) {
    harness_.log.info("peak 0 p %u u %d N %u, floor %u, detect %d", model.peaks[0].p, model.peaks[0].u,
                      model.peaks[0].mag, model.floor, model.detect);
  }

  // Interrupt, then the hand-off
  uint32_t irq = apb.read(kIrqStatus);
  expect_true(harness_, irq & kIrqAcqDone, "IRQ_STATUS.ACQ_DONE not set at the end of the search");
  apb.write(kIrqStatus, kIrqAcqDone);
  bool handoff_expected = handoff_runs(config.handoff, model.detect, outcome.restart);
  expect_eq(harness_, (outcome.status >> 5) & 1, handoff_expected, "STATUS.HO_DONE");
  if (outcome.restart) {
    expect_eq(harness_, outcome.status & kStatusHoOk, 0, "STATUS.HO_OK after a restart");
    expect_eq(harness_, irq & kIrqHandoffFail, 0, "IRQ_STATUS.HANDOFF_FAIL after a restart");
  }
  if (handoff_expected && (outcome.status & (1u << 6))) check_handoff(outcome);
}

// Run 1 by the capture rules after the step frame, and the run the search keeps
bool AcqBench::take_second_run(AcqOutcome& outcome, uint64_t done_arrival) {
  const AcqConfig& config = search_.config;
  boc_pending_ = false;
  if (!step_frame_ || step_frame_ >= done_arrival) {
    harness_.log.error("BOC: search done at frame %llu, before the step frame %llu",
                       (unsigned long long)count_of(done_arrival), (unsigned long long)count_of(step_frame_));
    return false;
  }
  std::vector<AcqCapture> second = acq_take_captures(config, outputs_, step_frame_ + 1);
  if (int(second.size()) != acq_run_captures(config) || second.back().last_arrival > done_arrival) {
    uint64_t opens = 0;
    for (const AcqResampler::Output& out : outputs_) {
      if (out.index == 0 && out.first_arrival > step_frame_) {
        opens = out.first_count;
        break;
      }
    }
    harness_.log.error("BOC: search done at frame %llu before the model's second run was captured (%zu of %d "
                       "captures complete, the first opening at frame %llu after step frame %llu)",
                       (unsigned long long)count_of(done_arrival), second.size(), acq_run_captures(config),
                       (unsigned long long)opens, (unsigned long long)count_of(step_frame_));
    uint64_t count = harness_.apb.read(kCaptureCountLo) | uint64_t(harness_.apb.read(kCaptureCountHi)) << 32;
    harness_.log.info("CAPTURE_COUNT %llu, STATUS.RUN %u", (unsigned long long)count, (outcome.status >> 7) & 1);
    report_line_position(count);
    return false;
  }
  AcqResult run1 = acq_search_run(config, second, &harness_.code_memory);
  outcome.runs.push_back(run1);
  outcome.run_captures.push_back(second);

  // Log both runs, then keep the stronger
  for (int run = 0; run < 2; run++) {
    const AcqResult& result = outcome.runs[run];
    const AcqCapture& capture = outcome.run_captures[run][0];
    harness_.log.info("BOC: model run %d captured at frame %llu fraction 0x%08x, peak 0 N %u, floor %u", run,
                      (unsigned long long)capture.count, capture.frac,
                      result.peaks.empty() ? 0u : result.peaks[0].mag, result.floor);
  }
  int kept = 0;
  outcome.model = acq_pick_run(outcome.runs[0], outcome.runs[1], &kept);
  outcome.model_run = kept;
  outcome.captures = outcome.run_captures[kept];
  return true;
}

void AcqBench::numpy_check(const AcqOutcome& outcome, const std::vector<uint8_t>& chips) {
  if (!outcome.model_valid) {
    harness_.log.error("NumPy check: no model result to take the captures from");
    return;
  }
  if (run_starts_.size() > 1) {
    harness_.log.error("NumPy check: its sample file is indexed by count, which a time base restart breaks");
    return;
  }
  const AcqConfig& config = search_.config;
  ApbDriver& apb = harness_.apb;
  char samples_path[] = "/tmp/olt_acq_samples_XXXXXX";
  char params_path[] = "/tmp/olt_acq_params_XXXXXX";
  int samples_fd = mkstemp(samples_path);
  int params_fd = mkstemp(params_path);
  if (samples_fd < 0 || params_fd < 0) {
    harness_.log.error("NumPy check: cannot create its files in /tmp");
    return;
  }
  close(samples_fd);
  close(params_fd);

  // Front-end samples from frame 0, as int8 I/Q pairs
  FILE* samples = std::fopen(samples_path, "wb");
  if (!samples) {
    harness_.log.error("NumPy check: cannot write %s", samples_path);
    return;
  }
  std::fwrite(front_end_samples_.data(), 1, front_end_samples_.size(), samples);
  std::fclose(samples);

  // Search settings, each run's captures and model result, and the result registers
  FILE* params = std::fopen(params_path, "w");
  if (!params) {
    harness_.log.error("NumPy check: cannot write %s", params_path);
    return;
  }
  std::fprintf(params, "samples %s\n", samples_path);
  std::fprintf(params, "search %d %d %d %d %d %d %d %d %d %u %d %u\n", config.code_len, config.boc, config.coh_len,
               config.ncoh, config.num_bins, config.bin_centre, config.bin_step, config.excl, config.shift,
               config.resample_rate, config.prewipe_rate, config.thresh);
  std::fprintf(params, "chips ");
  for (uint8_t chip : chips) std::fputc(chip ? '1' : '0', params);
  std::fprintf(params, "\n");
  for (size_t run = 0; run < outcome.runs.size(); run++) {
    for (const AcqCapture& capture : outcome.run_captures[run]) {
      std::fprintf(params, "capture %zu %llu %u\n", run, (unsigned long long)capture.count, capture.frac);
    }
    const AcqResult& result = outcome.runs[run];
    std::fprintf(params, "model %zu %d %u %llu %u\n", run, int(result.detect), result.floor,
                 (unsigned long long)result.capture_count, result.capture_frac);
    for (int k = 0; k < 4; k++) {
      AcqPeak peak;
      if (k < int(result.peaks.size())) peak = result.peaks[k];
      std::fprintf(params, "model_peak %zu %u %d %d %u\n", run, peak.p, peak.b, peak.u, peak.mag);
    }
  }
  uint32_t status = apb.read(kAcqStatus);
  uint64_t count = apb.read(kCaptureCountLo) | uint64_t(apb.read(kCaptureCountHi)) << 32;
  std::fprintf(params, "result %u %u %llu %u %u\n", (status >> 4) & 1, apb.read(kNoiseFloor), (unsigned long long)count,
               apb.read(kCaptureFrac), (status >> 7) & 1);
  for (int k = 0; k < 4; k++) {
    uint32_t pos = apb.read(kPeakBase + 0x10 * k);
    std::fprintf(params, "peak %u %u %d %u\n", pos & 0x7FFF, (pos >> 16) & 0x7F,
                 int32_t(apb.read(kPeakBase + 0x10 * k + 4)), apb.read(kPeakBase + 0x10 * k + 8));
  }
  std::fclose(params);

  // The harness runs from the repository root unless OLT_ROOT names it
  const char* root = std::getenv("OLT_ROOT");
  std::string command = std::string("python3 ") + (root ? root : ".") + "/dv/tb/acq_grid.py " + std::string(params_path);
  std::printf("running %s\n", command.c_str());
  std::fflush(stdout);
  int result = std::system(command.c_str());
  if (result != 0) harness_.log.error("NumPy grid check failed (exit status %d)", result);
  std::remove(samples_path);
  std::remove(params_path);
}

void AcqBench::check_handoff(AcqOutcome& outcome) {
  ApbDriver& apb = harness_.apb;
  const AcqConfig& config = search_.config;
  int c = int((outcome.status >> 8) & 0x7F);
  outcome.channel = c;
  if (c >= kNumChannels) {
    harness_.log.error("HO_CHANNEL %d", c);
    return;
  }
  expect_eq(harness_, (apb.read(kChPool + 4 * (c / 32)) >> (c % 32)) & 1, 0, "CH_POOL bit after hand-off");

  // Read the channel's descriptor back
  std::array<uint32_t, 32> got{};
  for (uint32_t offset = 0x04; offset <= 0x64; offset += 4) {
    if (offset != 0x3C) got[offset / 4] = apb.read(desc(c, offset));
  }
  uint64_t start = uint64_t(got[0x34 / 4]) | uint64_t(got[0x38 / 4]) << 32;
  uint64_t compute = start - kHandoffLead;
  if (start < kHandoffLead || compute < outcome.model.capture_count || compute > harness_.current_frame()) {
    harness_.log.error("hand-off START_COUNT %llu: computation frame outside the search", (unsigned long long)start);
  }

  // Model descriptor from the model's peak and the design's computation frame
  HandoffInput in;
  in.search.band = config.band;
  in.search.code_memory = config.code_memory;
  in.search.boc = config.boc;
  in.search.mem_slot = config.mem_slot;
  in.search.code_len = config.code_len;
  in.search.lfsr = config.lfsr;
  in.disc_four_quadrant = search_.disc_four_quadrant;
  in.p = outcome.model.peaks[0].p;
  in.u = outcome.model.peaks[0].u;
  in.compute_count = compute;
  in.capture_count = outcome.model.capture_count;
  in.capture_frac = outcome.model.capture_frac;
  in.code_rate = apb.read(0x544);
  in.code_step = apb.read(0x548);
  in.carr_rate = apb.read(0x53C);
  in.carr_step = apb.read(0x540);
  in.update = search_.update;
  outcome.descriptor = handoff_descriptor(in);
  std::array<uint32_t, 32> want = outcome.descriptor.words();
  for (uint32_t offset = 0x04; offset <= 0x64; offset += 4) {
    if (offset == 0x3C || got[offset / 4] == want[offset / 4]) continue;
    harness_.log.error("channel %d descriptor word 0x%02x: 0x%08x, model 0x%08x", c, offset, got[offset / 4],
                       want[offset / 4]);
  }
  harness_.log.info("hand-off to channel %d: start %llu, chip %u frac 0x%08x", c, (unsigned long long)start,
                    outcome.descriptor.start.start_chip, outcome.descriptor.start.start_frac);

  // Start the model's channel on the model's descriptor
  harness_.shadow[c] = outcome.descriptor;
  if (!harness_.go_recorded(c, outcome.done_cycle)) harness_.log.error("model channel %d could not start", c);
}

// Scenario: cold searches of GPS C/A PRNs with hand-off

namespace {

std::vector<int> parse_prns(const std::string& text, bool* ok) {
  std::vector<int> prns;
  *ok = true;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    size_t dash = item.find('-');
    int low = 0;
    int high = 0;
    if (std::sscanf(item.c_str(), "%d", &low) != 1) *ok = false;
    high = low;
    if (dash != std::string::npos && std::sscanf(item.c_str() + dash + 1, "%d", &high) != 1) *ok = false;
    if (low < 1 || high > 32 || high < low) *ok = false;
    for (int prn = low; *ok && prn <= high; prn++) prns.push_back(prn);
  }
  if (prns.empty() || prns.size() > 32) *ok = false;
  return prns;
}

double wrap(double value, double period) { return value - period * std::round(value / period); }

}  // namespace

void scenario_acq_cold(Harness& harness, const RunOptions& options) {
  bool ok = false;
  std::vector<int> prns = parse_prns(options.prn, &ok);
  if (!ok) {
    harness.log.error("acq_cold takes --prn as N, A-B or a comma list within 1 to 32, got %s", options.prn.c_str());
    return;
  }
  int count = int(prns.size());
  harness.env.set_limit(uint64_t(count) * 9000000 + 4000000);

  // Sky with seeded Doppler and code phase
  std::mt19937_64 rng(options.seed);
  std::vector<int> sats;
  for (int prn : prns) {
    double doppler = std::uniform_real_distribution<double>(-4000.0, 4000.0)(rng);
    sats.push_back(add_ca(harness, prn, doppler, options.cn0, rng));
  }

  bring_up(harness);
  AcqBench bench(harness, ca_search(prns[0]));
  bench.write_capture_config();
  harness.enable_time_base();

  // Pool one channel per PRN
  for (int word = 0; word < 3; word++) {
    uint32_t bits = 0;
    for (int c = 32 * word; c < std::min(count, 32 * word + 32); c++) bits |= 1u << (c % 32);
    harness.apb.write(kChPool + 4 * word, bits);
  }

  struct Row {
    int prn = 0;
    bool found = false;
    double code_error = NAN;
    double found_hz = NAN;
    double truth_hz = NAN;
    uint32_t search_cycles = 0;
    int channel = -1;
  };
  std::vector<Row> rows(count);
  uint64_t last_start = harness.current_frame();
  for (int k = 0; k < count; k++) {
    AcqSearch search = ca_search(prns[k]);
    search.config.handoff = true;
    bench.start(search);
    AcqOutcome outcome = bench.wait(8500000);
    bench.check(outcome);
    Row& row = rows[k];
    row.prn = prns[k];
    row.search_cycles = harness.apb.read(0x584);
    const SatelliteConfig& sat = harness.generator.satellite(sats[k]);
    row.truth_hz = sat.doppler_hz;
    if (outcome.model_valid && !outcome.model.peaks.empty()) {
      const AcqPeak& peak = outcome.model.peaks[0];
      auto truth = harness.generator.code_phase(sats[k], outcome.model.capture_count);
      double snapshot_chip = double(2 * kCaLength - peak.p) / 2.0 + outcome.model.capture_frac / kTwo32 / 2.0;
      row.code_error = wrap(snapshot_chip - (truth.chip + truth.fraction), kCaLength);
      row.found_hz = search.centre_hz + peak.u * search.bin_hz / 2.0;
      row.found = std::fabs(row.code_error) <= 0.5 && std::fabs(row.found_hz - row.truth_hz) <= 250.0;
    }
    row.channel = outcome.channel;
    if (outcome.channel >= 0) last_start = outcome.descriptor.start.start_count;
    std::printf("PRN %2d: phase error %+.3f chips, Doppler %.0f Hz (truth %.1f Hz), %u search cycles, channel %d\n",
                row.prn, row.code_error, row.found_hz, row.truth_hz, row.search_cycles, row.channel);
    std::fflush(stdout);
  }

  // Track for a while, with one measurement epoch
  uint64_t epoch = std::max(last_start, harness.current_frame() + 1000) + 2 * kFramesPerMs;
  harness.set_epoch(epoch, 400000);
  harness.log.info("tracking to the epoch at %llu", (unsigned long long)epoch);
  while (harness.current_frame() < epoch + 2000) harness.run_frames(1000);
  harness.settle_and_check();

  // Report against truth
  const MeasRecord* record = harness.matched_meas.empty() ? nullptr : &harness.matched_meas.front();
  std::printf("\n%4s %8s %10s %10s %10s %4s %10s %10s %9s %5s\n", "prn", "found", "code err", "doppler", "truth", "ch",
              "prompt dB", "code err", "carr err", "lock");
  int found = 0;
  for (int k = 0; k < count; k++) {
    const Row& row = rows[k];
    found += row.found;
    double power_db = NAN;
    double code_error = NAN;
    double carrier_error = NAN;
    int lock = 0;
    int c = row.channel;
    if (c >= 0) {
      double power = 0;
      int dumps = 0;
      for (const DumpRecord& dump : harness.matched_dumps[c]) {
        power += double(dump.corr[2][0]) * dump.corr[2][0] + double(dump.corr[2][1]) * dump.corr[2][1];
        dumps++;
      }
      if (dumps) power_db = 10.0 * std::log10(power / dumps + 1e-9);
      if (record && record->entries[c].valid) {
        const MeasEntry& entry = record->entries[c];
        auto truth = harness.generator.code_phase(sats[k], record->header.count);
        code_error = wrap(entry.chip + entry.code_frac / kTwo32 - (truth.chip + truth.fraction), kCaLength);

        // The hand-off starts the carrier at phase 0, so compare absolute phase, modulo half a cycle for Costas
        double nco = entry.carr_cycles + entry.carr_phase / kTwo32;
        carrier_error = wrap(nco - harness.generator.carrier_phase(sats[k], record->header.count), 0.5);
        lock = entry.lock.phase * 4 + entry.lock.freq * 2 + entry.lock.code;
      }
    }
    std::printf("%4d %8s %10.3f %10.0f %10.1f %4d %10.1f %10.4f %9.3f %5d\n", row.prn, row.found ? "yes" : "no",
                row.code_error, row.found_hz, row.truth_hz, c, power_db, code_error, carrier_error, lock);
    if (c < 0) harness.log.error("PRN %d: no hand-off", row.prn);
  }
  std::printf("\nfound %d of %d within half a chip and 250 Hz\n", found, count);
  if (harness.dump_matches == 0) harness.log.error("no dump record matched the model");
}
