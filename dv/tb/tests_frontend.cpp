// Front-end tests at the top level

#include <array>
#include <cstdio>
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
  desc.update.loop.cn0_window = 2;
  desc.update.loop.cn0_on = 20 * 256;
  desc.update.loop.cn0_off = 15 * 256;
  std::vector<uint64_t> dumps = predict_dumps(start, desc.start.start_chip, desc.start.start_frac,
                                              desc.update.code_rate, 1023, 0, 1, 9);
  harness.write_descriptor(0, desc);
  expect_true(harness, harness.go(0), "go refused");

  // Blanker on for the whole seventh integration and off again after it
  uint64_t first = dumps[5] + 1;
  uint64_t last = dumps[6];
  harness.log.info("blanking frames %llu to %llu", (unsigned long long)first, (unsigned long long)last);
  run_to_front_end_frame(harness, first);
  harness.write_front_end(0, kBlankCtrl, 1);
  run_to_front_end_frame(harness, last + 1);
  harness.write_front_end(0, kBlankCtrl, 0xFFFu << 16);
  harness.run_frames(dumps[8] + 2000 - harness.current_frame());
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

}  // namespace

void register_frontend_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_blank_int", 7000000, test_blank_integration,
                   "blanker over one whole integration, zero-power record against the model"});
  tests.push_back({"top_histogram", 2000000, test_histogram, "front-end histogram windows of both bands against the model"});
}
