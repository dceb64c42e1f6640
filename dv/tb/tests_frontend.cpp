// Front-end tests at the top level

#include <unistd.h>

#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <random>

#include "regmap.h"
#include "tests.h"

using namespace regmap;
using olt_model::Descriptor;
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

  // Lock from the first dumps, so that the zero-power dump has a lock to clear
  desc.update.loop.lock_count = 1;
  desc.update.loop.pli_thresh = 0x7FFF;
  desc.update.loop.fli_thresh = 0x7FFF;
  desc.update.loop.cn0_window = 2;
  desc.update.loop.cn0_on = 20 * 256;
  desc.update.loop.cn0_off = 15 * 256;
  std::vector<uint64_t> dumps = predict_dumps(start, desc.start.start_chip, desc.start.start_frac,
                                              desc.update.code_rate, 1023, 0, 1, 6);
  harness.write_descriptor(0, desc);
  expect_true(harness, harness.go(0), "go refused");

  // Blanker on for the whole fifth integration and off again after it
  uint64_t first = dumps[3] + 1;
  uint64_t last = dumps[4];
  harness.log.info("blanking frames %llu to %llu", (unsigned long long)first, (unsigned long long)last);
  run_to_front_end_frame(harness, first);
  harness.write_front_end(0, kBlankCtrl, 1);
  run_to_front_end_frame(harness, last + 1);
  harness.write_front_end(0, kBlankCtrl, 0xFFFu << 16);
  harness.run_frames(dumps[5] + 2000 - harness.current_frame());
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

}  // namespace

void register_frontend_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_blank_int", 4500000, test_blank_integration,
                   "blanker over one whole integration, zero-power record against the model"});
  tests.push_back({"top_notch", 2500000, test_notch_sections,
                   "both notch sections on both bands, SciPy response check and frozen state against the model"});
  tests.push_back({"top_histogram", 2000000, test_histogram, "front-end histogram windows of both bands against the model"});
}
