// Front-end tests at the top level

#include <unistd.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <random>
#include <set>

#include "lock_check.h"
#include "regmap.h"
#include "tests.h"

using namespace regmap;
using olt_model::Descriptor;
using olt_model::SatelliteConfig;
using olt_model::DumpRecord;

namespace {

constexpr uint64_t kFramesPerMs = 40000;
constexpr uint32_t kBlankCtrl = 0x10;
constexpr uint32_t kBlankCount = 0x18;
constexpr uint32_t kHistCtrl = 0x50;
constexpr uint32_t kHistSeq = 0x54;
constexpr uint32_t kHistBin = 0x60;

// Wait so that a front-end write completes a few cycles before the raw sample of `frame` reaches the front end
void run_to_front_end_frame(Harness& harness, uint64_t frame) {
  uint64_t cycle = harness.frame0_cycle() + 12 * (frame + 1) - 4;
  harness.env.run_until([&] { return harness.env.cycle() >= cycle - 3; }, 12 * (frame + 10) * 2);
}

// Blank every sample of one integration with THRESH 0 and check the zero-power record
void test_blank_integration(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 11, 1800.0, 47.0, rng);
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = track_descriptor(harness, sat, start, 1, 4);
  desc.update.code_mode = true;

  // Lock from the first dumps, so that the zero-power dump has a lock to clear. With LOCK_COUNT 1 and a window
  // of two, dump 2 is the first with phase, frequency and code lock, so the fourth integration is blanked.
  desc.update.loop.lock_count = 1;
  desc.update.loop.pli_thresh = 0x7FFF;
  desc.update.loop.fli_thresh = 0x7FFF;
  desc.update.loop.cn0_window = 2;
  desc.update.loop.cn0_on = 20 * 256;
  desc.update.loop.cn0_off = 15 * 256;
  std::vector<uint64_t> dumps = predict_dumps(start, desc.start.start_chip, desc.start.start_frac,
                                              desc.update.code_rate, 1023, 0, 1, 5);
  harness.write_descriptor(0, desc);
  expect_true(harness, harness.go(0), "go refused");

  // Blanker on for the whole fourth integration and off again after it
  uint64_t first = dumps[2] + 1;
  uint64_t last = dumps[3];
  harness.log.info("blanking frames %llu to %llu", (unsigned long long)first, (unsigned long long)last);
  run_to_front_end_frame(harness, first);
  harness.write_front_end(0, kBlankCtrl, 1);
  run_to_front_end_frame(harness, last + 1);
  harness.write_front_end(0, kBlankCtrl, 0xFFFu << 16);
  harness.run_frames(dumps[4] + 2000 - harness.current_frame());
  harness.settle_and_check();

  // Counter against the model front end
  uint32_t count = harness.apb.read(0x300 + kBlankCount);
  std::printf("BLANK_COUNT %u, model %u, integration of %llu samples\n", count, harness.front_end[0].read_reg(kBlankCount),
              (unsigned long long)(last - first + 1));
  expect_eq(harness, count, harness.front_end[0].read_reg(kBlankCount), "BLANK_COUNT");

  // The blanked integration's record and its neighbours
  const std::vector<DumpRecord>& records = harness.matched_dumps[0];
  size_t blanked = records.size();
  for (size_t k = 0; k < records.size(); k++) {
    if (records[k].count == last) blanked = k;
  }
  if (blanked == records.size() || blanked == 0 || blanked + 1 >= records.size()) {
    harness.log.error("no matched record of the blanked integration with neighbours on both sides");
    return;
  }
  const DumpRecord& before = records[blanked - 1];
  const DumpRecord& zero = records[blanked];
  const DumpRecord& after = records[blanked + 1];
  std::printf("before: %s\nblanked: %s\nafter: %s\n", before.to_string().c_str(), zero.to_string().c_str(),
              after.to_string().c_str());
  bool all_zero = true;
  for (auto& tap : zero.corr) all_zero &= tap[0] == 0 && tap[1] == 0;
  expect_true(harness, all_zero, "correlations of the blanked integration are not zero");
  expect_true(harness, zero.zero_power && !before.zero_power && !after.zero_power, "zero-power bits");
  expect_true(harness, zero.phase_disc == 0 && zero.freq_disc == 0 && zero.code_disc == 0,
              "discriminators of the blanked integration are not zero");
  expect_true(harness, !zero.lock.phase && !zero.lock.freq && !zero.lock.code, "lock kept through a blanked integration");
  expect_true(harness, before.lock.phase && before.lock.freq, "no phase and frequency lock before the blanked integration");

  // A record's rates are those sent in its update, so the zero-power update resends the rates it ran under
  expect_eq(harness, zero.carr_rate, before.carr_rate, "carrier rate sent after the blanked integration");
  expect_eq(harness, zero.code_rate, before.code_rate, "code rate sent after the blanked integration");
}

// Histogram windows of both bands against the model front ends
void test_histogram(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness, false);
  harness.apb.write(kIrqStatus, kIrqAll);
  harness.enable_time_base();
  add_ca(harness, 4, 900.0, 48.0, rng);
  harness.run_frames(300);
  harness.write_front_end(0, kHistCtrl, 1);
  harness.run_frames(777);
  harness.write_front_end(1, kHistCtrl, 1);
  uint64_t enabled = harness.current_frame();

  // Leave out three band-0 strobes in the first window; each frame without a strobe is a zero sample
  for (uint64_t frame : {enabled + 5000, enabled + 5001, enabled + 9000}) harness.source.missing.insert({0, frame});

  // Read both bands in the middle of three windows
  for (int window = 0; window < 3; window++) {
    harness.run_frames(enabled + 40000 * window + 20000 - harness.current_frame());
    for (int band = 0; band < 2; band++) {
      uint32_t base = 0x300 + 0x100 * band;
      uint32_t seq = harness.apb.read(base + kHistSeq);
      std::array<uint32_t, 8> bins;
      for (int b = 0; b < 8; b++) bins[b] = harness.apb.read(base + kHistBin + 4 * b);
      expect_eq(harness, harness.apb.read(base + kHistSeq), seq, "HIST_SEQ changed while reading");

      // Let the model reach the read frame, still inside the same window
      harness.run_frames(harness.model_lag + 200);
      const olt_model::FrontEnd& model = harness.front_end[band];
      std::printf("band %d window %d: HIST_SEQ %u, model %u, bin 0 0x%08x, bin 7 0x%08x\n", band, window, seq,
                  model.read_reg(kHistSeq), bins[0], bins[7]);
      expect_eq(harness, seq, model.read_reg(kHistSeq), "HIST_SEQ");
      for (int b = 0; b < 8; b++) {
        char what[48];
        std::snprintf(what, sizeof what, "band %d HIST_BIN%d", band, b);
        expect_eq(harness, bins[b], model.read_reg(kHistBin + 4 * b), what);
      }
    }
  }
  uint32_t status = harness.apb.read(kIrqStatus);
  expect_eq(harness, status & (3u << 9), 3u << 9, "IRQ_STATUS HIST0 and HIST1");
}

// Notch sections of both bands on a CW each, coefficients checked by SciPy and frozen state against the model
constexpr uint32_t kNotchCtrl[2] = {0x20, 0x30};
constexpr uint32_t kNotchStep[2] = {0x24, 0x34};
constexpr uint32_t kNotchPhase[2] = {0x28, 0x38};
constexpr uint32_t kNotchCoef[2] = {0x2C, 0x3C};
constexpr uint32_t kRhoShift = 5;
constexpr uint32_t kStep = 64;

void test_notch_sections(Harness& harness, const RunOptions& options) {
  // CW of amplitude 3 input steps in noise of 1.5 steps per component, as the specification's limits assume
  olt_model::GeneratorConfig config;
  config.seed = options.seed;
  config.scale = 1.5;
  harness.generator = olt_model::SignalGenerator(config);
  const double tone_hz[2] = {2.3e6, -1.5e6 - 0.25e6 * double(options.seed % 8)};
  for (int band = 0; band < 2; band++) {
    olt_model::CwTone tone;
    tone.band = band;
    tone.offset_hz = tone_hz[band];
    tone.power_db = 20.0 * std::log10(2.0);
    harness.generator.add_cw(tone);
  }
  bring_up(harness, false);
  harness.enable_time_base();
  harness.log.info("CW at %.0f Hz on band 0 and %.0f Hz on band 1", tone_hz[0], tone_hz[1]);

  char path[] = "/tmp/olt_notch_XXXXXX";
  int fd = mkstemp(path);
  FILE* reads = fd >= 0 ? fdopen(fd, "w") : nullptr;
  if (!reads) {
    harness.log.error("cannot open a file for the notch readings");
    return;
  }

  // Each band runs one section at a time, the other disabled: first band 0 section 1 with band 1 section 0
  for (int pass = 0; pass < 2; pass++) {
    int section[2] = {1 - pass, pass};
    harness.log.info("pass %d: band 0 section %d, band 1 section %d", pass, section[0], section[1]);
    for (int band = 0; band < 2; band++) {
      for (int k = 0; k < 2; k++) harness.write_front_end(band, kNotchCtrl[k], kRhoShift << 8);
    }
    harness.run_frames(4);
    for (int band = 0; band < 2; band++) {
      int k = section[band];
      harness.write_front_end(band, kNotchPhase[k], 0);
      harness.write_front_end(band, kNotchStep[k], kStep);
    }
    uint64_t enabled = harness.current_frame();
    for (int band = 0; band < 2; band++) {
      harness.write_front_end(band, kNotchCtrl[section[band]], 3u | kRhoShift << 8);
    }

    // Sixteen readings 1,000 samples apart from 48,000 samples after the enable on
    for (int read = 0; read < 16; read++) {
      harness.run_frames(enabled + 48000 + 1000 * read - harness.current_frame());
      for (int band = 0; band < 2; band++) {
        uint32_t base = 0x300 + 0x100 * band;
        int k = section[band];
        uint32_t coef = harness.apb.read(base + kNotchCoef[k]);
        uint32_t phase = harness.apb.read(base + kNotchPhase[k]);
        std::fprintf(reads, "%d %d %d %u 0x%08x 0x%06x %.1f\n", band, k, read, kRhoShift, coef, phase, tone_hz[band]);
      }
    }

    // Stop adapting, then the frozen phase and coefficient must equal the model's
    for (int band = 0; band < 2; band++) {
      harness.write_front_end(band, kNotchCtrl[section[band]], 1u | kRhoShift << 8);
    }
    harness.run_frames(harness.model_lag + 100);
    for (int band = 0; band < 2; band++) {
      uint32_t base = 0x300 + 0x100 * band;
      int k = section[band];
      const olt_model::FrontEnd& model = harness.front_end[band];
      uint32_t phase = harness.apb.read(base + kNotchPhase[k]);
      uint32_t coef = harness.apb.read(base + kNotchCoef[k]);
      double hz = double(int32_t(phase << 8) >> 8) * 40e6 / 16777216.0;
      std::printf("band %d section %d frozen at %.0f Hz (CW %.0f Hz), model phase 0x%06x\n", band, k, hz,
                  tone_hz[band], model.read_reg(kNotchPhase[k]));
      char what[64];
      std::snprintf(what, sizeof what, "band %d NOTCH%d_PHASE", band, k);
      expect_eq(harness, phase, model.read_reg(kNotchPhase[k]), what);
      std::snprintf(what, sizeof what, "band %d NOTCH%d_COEF", band, k);
      expect_eq(harness, coef, model.read_reg(kNotchCoef[k]), what);
    }
  }
  std::fclose(reads);

  // Response of every reading against the specification's limits, computed by SciPy
  // The harness runs from the repository root unless OLT_ROOT names it
  const char* root = std::getenv("OLT_ROOT");
  std::string command = std::string("python3 ") + (root ? root : ".") + "/dv/tb/notch_response.py " + path;
  std::printf("running %s\n", command.c_str());
  std::fflush(stdout);
  int status = std::system(command.c_str());
  if (status != 0) harness.log.error("notch response check failed (exit status %d)", status);
  std::remove(path);
}

// Two CWs on one band: sections read together from this sample after the enable on, as the specification's
// two-tone limits assume
constexpr uint64_t kTwoToneSettle = 320000;
constexpr uint32_t kTwoToneStart[2] = {0x066666, 0xF9999A};
constexpr uint32_t kBlankHoldoff = 0x14;
constexpr uint32_t kJammerBlankThresh = 896;
constexpr uint32_t kAidRatioL5 = 36472;
constexpr double kCn0Tolerance = 3.0;
constexpr int kCn0Windows = 4;

double phase_hz(uint32_t phase) { return double(int32_t(phase << 8) >> 8) * 40e6 / 16777216.0; }

// Run to each of the sixteen readings of both sections of the given bands and write them for the SciPy check
void read_two_tones(Harness& harness, const std::vector<int>& bands, uint64_t enabled,
                    const std::array<std::array<double, 2>, 2>& tones, FILE* reads) {
  std::printf("\n%10s", "frame");
  for (int band : bands) std::printf("   band %d sec 0 (Hz)   band %d sec 1 (Hz)", band, band);
  std::printf("\n");
  for (int read = 0; read < 16; read++) {
    // Run to the frame itself, because ring service inside run_frames adds its own cycles to the count
    uint64_t frame = enabled + kTwoToneSettle + 1000 * read;
    if (harness.current_frame() > frame) {
      harness.log.error("reading %d due at frame %llu, already at %llu", read, (unsigned long long)frame,
                        (unsigned long long)harness.current_frame());
    }
    harness.env.run_until([&] { return harness.current_frame() >= frame; }, 12 * (kTwoToneSettle + 1000 * 16));
    std::printf("%10llu", (unsigned long long)harness.current_frame());
    for (int band : bands) {
      uint32_t base = 0x300 + 0x100 * band;
      for (int k = 0; k < 2; k++) {
        uint32_t coef = harness.apb.read(base + kNotchCoef[k]);
        uint32_t phase = harness.apb.read(base + kNotchPhase[k]);
        std::fprintf(reads, "%d %d %d %u 0x%08x 0x%06x %.1f,%.1f\n", band, k, read, kRhoShift, coef, phase,
                     tones[band][0], tones[band][1]);
        std::printf(" %20.0f", phase_hz(phase));
      }
    }
    std::printf("\n");
  }
}

// Stop adapting, then the frozen phases and coefficients of both sections must equal the model's
void check_frozen_sections(Harness& harness, int band) {
  uint32_t base = 0x300 + 0x100 * band;
  const olt_model::FrontEnd& model = harness.front_end[band];
  for (int k = 0; k < 2; k++) {
    uint32_t phase = harness.apb.read(base + kNotchPhase[k]);
    uint32_t coef = harness.apb.read(base + kNotchCoef[k]);
    std::printf("band %d section %d frozen at %.0f Hz, model phase 0x%06x\n", band, k, phase_hz(phase),
                model.read_reg(kNotchPhase[k]));
    char what[48];
    std::snprintf(what, sizeof what, "band %d NOTCH%d_PHASE", band, k);
    expect_eq(harness, phase, model.read_reg(kNotchPhase[k]), what);
    std::snprintf(what, sizeof what, "band %d NOTCH%d_COEF", band, k);
    expect_eq(harness, coef, model.read_reg(kNotchCoef[k]), what);
  }
}

// Run the SciPy check of the readings
void run_notch_response(Harness& harness, const char* path, const char* sections) {
  const char* root = std::getenv("OLT_ROOT");
  std::string command = std::string("python3 ") + (root ? root : ".") + "/dv/tb/notch_response.py --sections " +
                        sections + " " + path;
  std::printf("running %s\n", command.c_str());
  std::fflush(stdout);
  int status = std::system(command.c_str());
  if (status != 0) harness.log.error("notch response check failed (exit status %d)", status);
}

// Two CWs, pulses and three channels on band 1. The C/N0 check against truth, over four windows, is applied only
// when asked for.
void run_jammer_band1(Harness& harness, const RunOptions& options, bool check_cn0) {
  const int band = 1;
  const uint32_t base = 0x300 + 0x100 * band;
  const int count = 3;

  // CWs of amplitude 3 input steps in noise of 1.5 steps per component, as the specification's limits assume
  olt_model::GeneratorConfig config;
  config.seed = options.seed;
  config.scale = 1.5;
  harness.generator = olt_model::SignalGenerator(config);
  const double tone_hz[2] = {2.3e6, -3.1e6 - 0.2e6 * double(options.seed % 4)};
  for (int k = 0; k < 2; k++) {
    olt_model::CwTone tone;
    tone.band = band;
    tone.offset_hz = tone_hz[k];
    tone.power_db = 20.0 * std::log10(2.0);
    harness.generator.add_cw(tone);
  }
  olt_model::PulseConfig pulse;
  pulse.band = band;
  pulse.duty = 0.05;
  harness.generator.add_pulse(pulse);

  // 10.23 Mcps memory codes of one period per millisecond
  std::mt19937_64 rng(options.seed);
  std::vector<int> sats;
  for (int k = 0; k < count; k++) {
    SatelliteConfig sat;
    sat.id = 40 + k;
    sat.band = band;
    sat.kind = olt_model::CodeKind::kMemory;
    sat.code_len = 10230;
    sat.chip_rate = 10.23e6;
    sat.memory_seed = 40 + k + 10 * options.seed;
    sat.cn0_dbhz = 47.0 + k;
    sat.doppler_hz = -1800.0 + 1900.0 * k;
    sat.code_phase_chips = std::uniform_real_distribution<double>(0.0, 10230.0)(rng);
    sat.carrier_phase_cycles = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
    sats.push_back(harness.generator.add_satellite(sat));
  }
  harness.log.info("band 1: CWs at %.0f Hz and %.0f Hz, pulses with duty %.3f every %llu samples", tone_hz[0],
                   tone_hz[1], pulse.duty, (unsigned long long)pulse.period_samples);

  bring_up(harness);
  for (int k = 0; k < count; k++) harness.load_memory_code(k, harness.generator.primary_code(sats[k]));
  harness.enable_time_base();

  // Both sections adapt together from +1 MHz and -1 MHz
  for (int k = 0; k < 2; k++) {
    harness.write_front_end(band, kNotchPhase[k], kTwoToneStart[k]);
    harness.write_front_end(band, kNotchStep[k], kStep);
  }
  for (int k = 0; k < 2; k++) harness.write_front_end(band, kNotchCtrl[k], 3u | kRhoShift << 8);
  // Blank above 14 input steps, which samples between pulses reach less than once in 1,000
  harness.write_front_end(band, kBlankHoldoff, 4);
  harness.write_front_end(band, kBlankCtrl, 1u | kJammerBlankThresh << 16);
  uint64_t enabled = harness.current_frame();
  harness.log.info("sections adapting from %.0f Hz and %.0f Hz at frame %llu", phase_hz(kTwoToneStart[0]),
                   phase_hz(kTwoToneStart[1]), (unsigned long long)enabled);

  // Loops in hardware with 1 ms integrations. A window of eight dumps is needed because a window of four
  // spreads the estimate by about 4 dB either way.
  olt_model::LoopConfig loop = default_loop_config();
  loop.aid_ratio = kAidRatioL5;
  loop.lock_count = 4;
  loop.cn0_window = 8;
  const uint64_t period = kFramesPerMs;

  // End after the first, short dump and one full C/N0 window of counted dumps, or four for the C/N0 check,
  // with 0.1 ms for the last update and its record
  LockWindows windows = lock_windows(loop);
  const int counted = std::max(windows.phase, windows.code * (check_cn0 ? kCn0Windows : 1));
  const uint64_t frames = uint64_t(1 + counted) * period + period / 10;

  // Place the epoch half a dump before the window can complete. It then follows at least counted - 1 dumps
  // after the first, three more than phase lock needs.
  uint64_t start = harness.current_frame() + 2000;
  uint64_t epoch = start + uint64_t(1 + counted) * period - period / 2;
  if (counted - 1 < windows.phase + 3) harness.log.error("the epoch leaves too few counted dumps for phase lock");
  harness.set_epoch(epoch, 400000);
  harness.log.info("channels from frame %llu to %llu, epoch at %llu, %d counted dumps for code lock",
                   (unsigned long long)start, (unsigned long long)(start + frames), (unsigned long long)epoch,
                   counted);
  for (int k = 0; k < count; k++) {
    Descriptor desc = harness.generator.descriptor_for(sats[k], start, k);
    desc.start.start_at_count = true;
    desc.update.int_len = 1;
    desc.update.loop = loop;
    harness.write_descriptor(k, desc);
    expect_true(harness, harness.go(k), "go refused");
  }

  char path[] = "/tmp/olt_jammer_XXXXXX";
  int fd = mkstemp(path);
  FILE* reads = fd >= 0 ? fdopen(fd, "w") : nullptr;
  if (!reads) {
    harness.log.error("cannot open a file for the notch readings");
    return;
  }

  // Sixteen readings of both sections from the settling time on
  read_two_tones(harness, {band}, enabled, {{{{0.0, 0.0}}, {{tone_hz[0], tone_hz[1]}}}}, reads);
  std::fclose(reads);
  if (harness.current_frame() < start + frames) harness.run_frames(start + frames - harness.current_frame());

  // Freeze both sections and the blank counter, then compare them with the model
  for (int k = 0; k < 2; k++) harness.write_front_end(band, kNotchCtrl[k], 1u | kRhoShift << 8);
  harness.write_front_end(band, kBlankCtrl, kJammerBlankThresh << 16);
  uint64_t frozen = harness.current_frame();
  harness.settle_and_check();
  const olt_model::FrontEnd& model = harness.front_end[band];
  check_frozen_sections(harness, band);
  uint32_t blanked = harness.apb.read(base + kBlankCount);
  expect_eq(harness, blanked, model.read_reg(kBlankCount), "band 1 BLANK_COUNT");
  uint64_t pulse_samples = 0;
  for (uint64_t n = enabled; n < frozen; n++) pulse_samples += harness.generator.pulse_active(band, n);
  std::printf("%u samples blanked, %llu pulse samples\n", blanked, (unsigned long long)pulse_samples);
  if (blanked < 0.9 * pulse_samples) harness.log.error("fewer samples blanked than 90 %% of the pulse samples");
  expect_eq(harness, harness.apb.read(0x300 + kBlankCount), 0, "band 0 BLANK_COUNT");

  // Channels on their signals at the epoch, with the lock state that the detector rules give by then
  const olt_model::MeasRecord* record = harness.matched_meas.empty() ? nullptr : &harness.matched_meas.front();
  if (!record) harness.log.error("no measurement record matched");
  std::printf("\n%4s %6s %11s %9s %5s %s\n", "ch", "cn0", "code err", "carr err", "lock", "C/N0 of each window");
  for (int k = 0; k < count; k++) {
    const SatelliteConfig& sat = harness.generator.satellite(sats[k]);
    const olt_model::LoopConfig& loop = harness.shadow[k].update.loop;
    const std::vector<DumpRecord>& dumps = harness.matched_dumps[k];
    std::vector<LockStep> steps = replay_lock(harness, k, loop, dumps);
    double code_error = NAN;
    double carrier_error = NAN;
    std::string lock = "none";
    if (record) {
      const olt_model::MeasEntry& entry = record->entries[k];
      auto truth = harness.generator.code_phase(sats[k], record->header.count);
      code_error = entry.chip + entry.code_frac / 4294967296.0 - (truth.chip + truth.fraction);
      code_error -= 10230.0 * std::round(code_error / 10230.0);
      double nco = entry.carr_cycles + (double(entry.carr_phase) - double(harness.shadow[k].start.start_phase)) / 4294967296.0;
      carrier_error = nco - (harness.generator.carrier_phase(sats[k], record->header.count) -
                             harness.generator.carrier_phase(sats[k], start));
      carrier_error -= std::round(carrier_error);
      lock = std::string(entry.lock.phase ? "P" : "-") + (entry.lock.freq ? "F" : "-") + (entry.lock.code ? "C" : "-");
      if (!entry.valid || std::fabs(code_error) > 0.1 || std::fabs(carrier_error) > 0.1) {
        harness.log.error("channel %d lost its signal under interference", k);
      }
      if (!entry.lock.phase) harness.log.error("channel %d without phase lock", k);
      bool found = false;
      for (const LockStep* step : lock_at_epoch(steps, record->header.count)) {
        found |= step->lock == entry.lock && step->cn0 == entry.cn0;
      }
      if (!found) harness.log.error("channel %d: lock %s and C/N0 %u at the epoch follow no dump before it", k,
                                    lock.c_str(), entry.cn0);
    }

    // Code lock from the first full window on, and C/N0 within 3 dB of truth where asked for
    std::string estimates;
    std::vector<double> window_cn0;
    int last_windows = 0;
    for (size_t i = 0; i < steps.size(); i++) {
      if (steps[i].windows == 0) continue;
      if (!dumps[i].lock.code) {
        harness.log.error("channel %d: no code lock in the dump at %llu, after its first full C/N0 window", k,
                          (unsigned long long)dumps[i].count);
      }
      if (steps[i].windows == last_windows) continue;
      last_windows = steps[i].windows;
      double estimate = dumps[i].cn0 / 256.0;
      window_cn0.push_back(estimate);
      char text[16];
      std::snprintf(text, sizeof text, " %.1f", estimate);
      estimates += text;
    }
    if (last_windows == 0) harness.log.error("channel %d: no C/N0 window completed", k);

    // Take the mean in dB of the first four windows, because one window of eight dumps spreads by about 1.7 dB
    double mean_cn0 = NAN;
    if (check_cn0 && int(window_cn0.size()) >= kCn0Windows) {
      mean_cn0 = 0;
      for (int w = 0; w < kCn0Windows; w++) mean_cn0 += window_cn0[w] / kCn0Windows;
      char text[32];
      std::snprintf(text, sizeof text, ", mean %.2f", mean_cn0);
      estimates += text;
    }
    std::printf("%4d %6.1f %11.4f %9.3f %5s%s\n", k, sat.cn0_dbhz, code_error, carrier_error, lock.c_str(),
                estimates.c_str());
    if (check_cn0 && int(window_cn0.size()) < kCn0Windows) {
      harness.log.error("channel %d: %zu C/N0 windows completed, %d needed", k, window_cn0.size(), kCn0Windows);
    } else if (check_cn0 && std::fabs(mean_cn0 - sat.cn0_dbhz) > kCn0Tolerance) {
      harness.log.error("channel %d: mean C/N0 %.2f dB-Hz over %d windows, truth %.1f dB-Hz", k, mean_cn0,
                        kCn0Windows, sat.cn0_dbhz);
    }
  }
  std::printf("%llu dump records matched\n", (unsigned long long)harness.dump_matches);
  if (harness.dump_matches < uint64_t(count) * uint64_t(1 + counted)) {
    harness.log.error("too few dump records matched");
  }

  // Each section on a different tone and the cascade's depth at both, computed by SciPy
  run_notch_response(harness, path, "1:0,1:1");
  std::remove(path);
}

void test_jammer_band1(Harness& harness, const RunOptions& options) { run_jammer_band1(harness, options, false); }

void test_jammer_cn0(Harness& harness, const RunOptions& options) { run_jammer_band1(harness, options, true); }

// Two CWs 6 dB apart on each band at the ends of the specification's two-tone limits: the stronger above and
// 6 MHz away on band 0, the stronger below and 1 MHz away on band 1
void test_notch_two_tone(Harness& harness, const RunOptions& options) {
  olt_model::GeneratorConfig config;
  config.seed = options.seed;
  config.scale = 1.5;
  harness.generator = olt_model::SignalGenerator(config);
  const double spacings[2] = {6.0e6, 1.0e6};
  std::array<std::array<double, 2>, 2> tones{};
  for (int band = 0; band < 2; band++) {
    tones[band] = {2.3e6, 2.3e6 - spacings[band]};

    // Amplitudes of 3 and 1.5 input steps in noise of 1.5 steps
    for (int k = 0; k < 2; k++) {
      olt_model::CwTone tone;
      tone.band = band;
      tone.offset_hz = tones[band][k];
      tone.power_db = k == band ? 20.0 * std::log10(2.0) : 0.0;
      harness.generator.add_cw(tone);
    }
    harness.log.info("band %d: CW of 3 steps at %.0f Hz and of 1.5 steps at %.0f Hz", band, tones[band][band],
                     tones[band][1 - band]);
  }
  bring_up(harness, false);
  harness.enable_time_base();

  // Both sections of both bands adapt from +1 MHz and -1 MHz
  for (int band = 0; band < 2; band++) {
    for (int k = 0; k < 2; k++) {
      harness.write_front_end(band, kNotchPhase[k], kTwoToneStart[k]);
      harness.write_front_end(band, kNotchStep[k], kStep);
    }
  }
  for (int band = 0; band < 2; band++) {
    for (int k = 0; k < 2; k++) harness.write_front_end(band, kNotchCtrl[k], 3u | kRhoShift << 8);
  }
  uint64_t enabled = harness.current_frame();

  char path[] = "/tmp/olt_two_tone_XXXXXX";
  int fd = mkstemp(path);
  FILE* reads = fd >= 0 ? fdopen(fd, "w") : nullptr;
  if (!reads) {
    harness.log.error("cannot open a file for the notch readings");
    return;
  }
  read_two_tones(harness, {0, 1}, enabled, tones, reads);
  std::fclose(reads);

  // Freeze every section and compare with the model
  for (int band = 0; band < 2; band++) {
    for (int k = 0; k < 2; k++) harness.write_front_end(band, kNotchCtrl[k], 1u | kRhoShift << 8);
  }
  harness.run_frames(harness.model_lag + 100);
  for (int band = 0; band < 2; band++) check_frozen_sections(harness, band);

  run_notch_response(harness, path, "0:0,0:1,1:0,1:1");
  std::remove(path);
}

// Doubled strobes on both bands. The second strobe of a frame is dropped and counted as a slip, so the
// histograms and dumps must equal the model's, which sees each frame's first sample only.
void test_strobe_doubled(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.apb.write(kIrqStatus, kIrqAll);

  // One C/A channel on band 0 and one 1,023-chip memory code on band 1
  int sat0 = add_ca(harness, 9, -1300.0, 47.0, rng);
  SatelliteConfig config;
  config.id = 33;
  config.band = 1;
  config.kind = olt_model::CodeKind::kMemory;
  config.code_len = 1023;
  config.chip_rate = 1.023e6;
  config.memory_seed = 33 + options.seed;
  config.cn0_dbhz = 48.0;
  config.doppler_hz = 700.0;
  config.code_phase_chips = double(rng() % 1023000) / 1000.0;
  int sat1 = harness.generator.add_satellite(config);
  harness.load_memory_code(5, harness.generator.primary_code(sat1));
  harness.enable_time_base();

  uint64_t start = harness.current_frame() + 600;
  for (int k = 0; k < 2; k++) {
    Descriptor desc = harness.generator.descriptor_for(k == 0 ? sat0 : sat1, start, 5);
    desc.start.start_at_count = true;
    desc.update.int_len = 1;
    desc.update.spacing = 10;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(k, desc);
    expect_true(harness, harness.go(k), "go refused");
  }
  std::vector<uint64_t> dumps = predict_dumps(start, harness.shadow[0].start.start_chip,
                                              harness.shadow[0].start.start_frac, harness.shadow[0].update.code_rate,
                                              1023, 0, 1, 2);
  harness.write_front_end(0, kHistCtrl, 1);
  harness.write_front_end(1, kHistCtrl, 1);
  uint64_t enabled = harness.current_frame();

  // Double strobes across the first histogram window and the first integrations, one band-0 strobe on the
  // first dump's last sample and some frames on both bands
  std::set<uint64_t> frames[2];
  for (int k = 0; k < 60; k++) frames[0].insert(enabled + 1000 + 397 * k);
  for (int k = 0; k < 25; k++) frames[1].insert(enabled + 1500 + 911 * k);
  frames[0].insert(dumps[0]);
  for (int k = 0; k < 3; k++) frames[1].insert(enabled + 1000 + 397 * 10 * k);
  for (int band = 0; band < 2; band++) {
    for (uint64_t frame : frames[band]) harness.source.doubled.insert({band, frame});
  }
  harness.log.info("%zu band-0 and %zu band-1 strobes doubled, first dump at %llu", frames[0].size(), frames[1].size(),
                   (unsigned long long)dumps[0]);

  // Histograms of the first window, read in the middle of the second
  harness.run_frames(enabled + 60000 - harness.current_frame());
  std::array<std::array<uint32_t, 8>, 2> bins;
  std::array<uint32_t, 2> seq;
  for (int band = 0; band < 2; band++) {
    uint32_t base = 0x300 + 0x100 * band;
    seq[band] = harness.apb.read(base + kHistSeq);
    for (int b = 0; b < 8; b++) bins[band][b] = harness.apb.read(base + kHistBin + 4 * b);
  }
  harness.run_frames(harness.model_lag + 200);
  for (int band = 0; band < 2; band++) {
    const olt_model::FrontEnd& model = harness.front_end[band];
    uint32_t total = 0;
    for (int b = 0; b < 8; b++) total += (bins[band][b] & 0xFFFF) + (bins[band][b] >> 16);
    std::printf("band %d: HIST_SEQ %u, model %u, %u components counted\n", band, seq[band], model.read_reg(kHistSeq),
                total);
    expect_eq(harness, seq[band], model.read_reg(kHistSeq), "HIST_SEQ");
    for (int b = 0; b < 8; b++) {
      char what[48];
      std::snprintf(what, sizeof what, "band %d HIST_BIN%d", band, b);
      expect_eq(harness, bins[band][b], model.read_reg(kHistBin + 4 * b), what);
    }
  }

  // One slip per doubled frame and band
  uint32_t slips = harness.apb.read(kSlipCount);
  std::printf("SLIP_COUNT 0x%08x, %zu and %zu doubled frames\n", slips, frames[0].size(), frames[1].size());
  expect_eq(harness, slips & 0xFFFF, frames[0].size(), "band-0 slip count");
  expect_eq(harness, slips >> 16, frames[1].size(), "band-1 slip count");
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqSlip, kIrqSlip, "IRQ_STATUS SLIP");

  // Dumps of both channels against the model
  harness.run_frames(start + 3 * kFramesPerMs - harness.current_frame());
  harness.settle_and_check();
  std::printf("%zu and %zu dump records matched\n", harness.matched_dumps[0].size(), harness.matched_dumps[1].size());
  if (harness.matched_dumps[0].size() < 2 || harness.matched_dumps[1].size() < 2) {
    harness.log.error("fewer than two dump records matched on a channel");
  }
}

}  // namespace

void register_frontend_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_blank_int", 4500000, test_blank_integration,
                   "blanker over one whole integration, zero-power record against the model"});
  tests.push_back({"top_notch", 2500000, test_notch_sections,
                   "both notch sections on both bands, SciPy response check and frozen state against the model"});
  tests.push_back({"top_jammer_band1", 5500000, test_jammer_band1,
                   "two CWs, pulses and tracking on band 1, both notch sections adapting, against SciPy and the model"});
  tests.push_back({"top_jammer_cn0", 17500000, test_jammer_cn0,
                   "band-1 jammer scenario run for four C/N0 windows, their mean within 3 dB of the generator's"});
  tests.push_back({"top_notch_two_tone", 4500000, test_notch_two_tone,
                   "two CWs 6 dB apart on each band, both sections adapting, against SciPy and the model"});
  tests.push_back({"top_strobe_doubled", 2000000, test_strobe_doubled,
                   "doubled strobes on both bands: slips counted, histograms and dumps against the model"});
  tests.push_back({"top_histogram", 2000000, test_histogram, "front-end histogram windows of both bands against the model"});
}
