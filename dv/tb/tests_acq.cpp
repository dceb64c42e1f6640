// Acquisition and hand-off tests

#include <cmath>
#include <cstdio>

#include "regmap.h"
#include "scenario_acq.h"
#include "tests.h"

using namespace regmap;
using namespace olt_model;

namespace {

constexpr uint64_t kFramesPerMs = 40000;
constexpr int kShortLength = 511;
constexpr double kShortRate = 10.23e6;

// A 511-chip memory code at 10.23 Mcps on band 0, so that one capture takes 1 ms
int add_short_code(Harness& harness, uint64_t seed, double doppler, double cn0, double phase, int length = kShortLength,
                   double chip_rate = kShortRate, bool boc = false) {
  SatelliteConfig sat;
  sat.id = int(seed);
  sat.band = 0;
  sat.kind = CodeKind::kMemory;
  sat.code_len = length;
  sat.chip_rate = chip_rate;
  sat.boc = boc;
  sat.memory_seed = seed;
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = doppler;
  sat.code_phase_chips = phase;
  sat.carrier_phase_cycles = 0.3;
  return harness.generator.add_satellite(sat);
}

// Three bins of 1 kHz around zero, 0.5 ms coherent and two sums
AcqSearch short_search(int slot) {
  AcqSearch search;
  AcqConfig& config = search.config;
  config.code_memory = true;
  config.mem_slot = uint8_t(slot);
  config.code_len = kShortLength;
  config.shift = 1;
  config.resample_rate = rate_word(2.0 * kShortRate / kSampleRate);
  config.num_bins = 3;
  config.coh_len = 10;
  config.ncoh = 2;
  config.thresh = 2 << 4;
  config.excl = 2;
  search.chip_rate = kShortRate;
  search.bin_hz = 1000.0;
  search.update.int_len = 20;
  search.update.spacing = 2;
  search.update.loop = default_loop_config();
  search.update.loop.aid_ratio = 27230;
  return search;
}

void require_dumps(Harness& harness, int c, size_t count) {
  if (harness.matched_dumps[c].size() < count) {
    harness.log.error("channel %d: %zu dump records matched, expected at least %zu", c, harness.matched_dumps[c].size(),
                      count);
  }
}

// Truth code error of a descriptor's start phase, in chips
double start_error(Harness& harness, int sat, const Descriptor& desc) {
  auto truth = harness.generator.code_phase(sat, desc.start.start_count);
  double error = desc.start.start_chip + desc.start.start_frac / 4294967296.0 - (truth.chip + truth.fraction);
  return error - kShortLength * std::round(error / kShortLength);
}

void run_until_frame(Harness& harness, uint64_t frame) {
  while (harness.current_frame() < frame) harness.run_frames(std::min<uint64_t>(1000, frame - harness.current_frame()));
}

// Snapshot phase in the code's last chip, so the propagated phase wraps past L at once
void test_handoff_wrap(Harness& harness, const RunOptions& options) {
  int sat = add_short_code(harness, 21, 400.0, 48.0, kShortLength - 0.55);
  bring_up(harness);
  harness.load_memory_code(3, harness.generator.primary_code(sat));
  AcqSearch search = short_search(3);
  search.config.handoff = true;
  search.update.code_ms = 1;
  search.update.loop.fli_thresh = 12000;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  harness.apb.write(kChPool, 1u << 17);

  bench.start(search);
  AcqOutcome outcome = bench.wait(1500000);
  bench.check(outcome);
  expect_eq(harness, outcome.channel, 17, "HO_CHANNEL");
  if (outcome.channel != 17 || !outcome.model_valid) return;

  // The corner: snapshot phase within the last chip, start chip wrapped below it
  uint32_t p = outcome.model.peaks[0].p;
  uint32_t snapshot_half = (2 * kShortLength - p) % (2 * kShortLength);
  const Descriptor& desc = outcome.descriptor;
  harness.log.info("snapshot phase %u half-chips, start chip %u", snapshot_half, desc.start.start_chip);
  expect_true(harness, snapshot_half >= 2 * kShortLength - 2, "snapshot phase not in the last chip of the code");
  double error = start_error(harness, sat, desc);
  std::printf("start phase error against truth: %+.3f chips\n", error);
  expect_true(harness, std::fabs(error) < 0.5, "hand-off start phase more than half a chip from truth");

  // First dumps against the model, prompt above the outer taps
  run_until_frame(harness, desc.start.start_count + 3 * kFramesPerMs + 500);
  harness.settle_and_check();
  require_dumps(harness, 17, 2);
  for (size_t k = 0; k < harness.matched_dumps[17].size() && k < 3; k++) {
    const DumpRecord& dump = harness.matched_dumps[17][k];
    auto power = [&](int tap) { return std::hypot(double(dump.corr[tap][0]), double(dump.corr[tap][1])); };
    std::printf("dump %zu: very early %.0f, prompt %.0f, very late %.0f\n", k, power(0), power(2), power(4));
    expect_true(harness, power(2) > 2.0 * power(0) && power(2) > 2.0 * power(4), "prompt not on the peak");
  }
}

// Hand-off with spacings 1, 20 and 40 into pool channels 5, 6 and 7
void test_handoff_spacing(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  const int spacings[3] = {1, 20, 40};
  const double dopplers[3] = {-700.0, 300.0, 900.0};
  int sats[3];
  for (int k = 0; k < 3; k++) {
    sats[k] = add_short_code(harness, 31 + k, dopplers[k], 48.0, double(rng() % 511000) / 1000.0);
  }
  bring_up(harness);
  for (int k = 0; k < 3; k++) harness.load_memory_code(k, harness.generator.primary_code(sats[k]));
  AcqBench bench(harness, short_search(0));
  bench.write_capture_config();
  harness.enable_time_base();
  harness.apb.write(kChPool, 0x7u << 5);

  // The carrier loop runs in hardware; the code rate is held, because spacing 40 puts the
  // early and late taps 10 chips out, where the DLL has nothing to track
  uint64_t third_dump = 0;
  for (int k = 0; k < 3; k++) {
    AcqSearch search = short_search(k);
    search.config.handoff = true;
    search.update.spacing = uint8_t(spacings[k]);
    search.update.code_mode = true;

    // Carry CODE_MS and a frequency lock threshold apart from PLI_THRESH, so that either one
    // lost on the way changes the lock flags and discriminators in the dumps
    search.update.int_len = uint8_t(k == 1 ? 10 : 20);
    search.update.code_ms = uint8_t(k == 1 ? 2 : 1);
    search.update.loop.fli_thresh = uint16_t(9000 + 1000 * k);
    search.update.loop.lock_count = 2;
    bench.start(search);
    AcqOutcome outcome = bench.wait(1500000);
    bench.check(outcome);
    expect_eq(harness, outcome.channel, 5 + k, "HO_CHANNEL");
    if (outcome.channel < 0) continue;
    const Descriptor& desc = outcome.descriptor;
    std::vector<uint64_t> dumps = predict_dumps(desc.start.start_count, desc.start.start_chip, desc.start.start_frac,
                                                desc.update.code_rate, kShortLength, desc.start.start_epoch,
                                                desc.update.int_len, 3);
    third_dump = std::max(third_dump, dumps[2]);
    double error = start_error(harness, sats[k], outcome.descriptor);
    harness.log.info("spacing %d: channel %d, start error %+.3f chips", spacings[k], outcome.channel, error);
    expect_true(harness, std::fabs(error) < 0.5, "hand-off start phase more than half a chip from truth");
  }

  // Track to an epoch just after the third dump of the last channel, which holds its code rate
  uint64_t epoch = std::max(third_dump, harness.current_frame()) + 333;
  harness.set_epoch(epoch, 400000);
  run_until_frame(harness, epoch + 2000);
  harness.settle_and_check();
  expect_eq(harness, harness.meas_matches, 1, "measurement records matched");
  for (int k = 0; k < 3; k++) {
    int c = 5 + k;
    require_dumps(harness, c, 3);
    if (harness.matched_meas.empty()) continue;
    const MeasRecord& record = harness.matched_meas.front();
    const MeasEntry& entry = record.entries[c];
    auto truth = harness.generator.code_phase(sats[k], record.header.count);
    double error = entry.chip + entry.code_frac / 4294967296.0 - (truth.chip + truth.fraction);
    error -= kShortLength * std::round(error / kShortLength);
    std::printf("spacing %2d, channel %d: code error at the epoch %+.4f chips, lock %d%d%d\n", spacings[k], c, error,
                entry.lock.phase, entry.lock.freq, entry.lock.code);
    expect_true(harness, entry.valid && std::fabs(error) < 0.5, "channel off the signal at the epoch");
  }
}

// The only pooled channel is busy tracking, so the hand-off fails and the result stays
void test_no_free_channel(Harness& harness, const RunOptions& options) {
  int sat = add_short_code(harness, 41, -300.0, 48.0, 123.4);
  bring_up(harness);
  harness.load_memory_code(4, harness.generator.primary_code(sat));
  AcqSearch search = short_search(4);
  search.config.handoff = true;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();

  // Channel 9 tracks, then joins the pool
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = harness.generator.descriptor_for(sat, start, 4);
  desc.update.int_len = 20;
  desc.update.spacing = 2;
  desc.update.loop = search.update.loop;
  harness.write_descriptor(9, desc);
  expect_true(harness, harness.go(9), "go refused");
  harness.apb.write(kChPool, 1u << 9);

  bench.start(search);
  AcqOutcome outcome = bench.wait(1500000);
  uint32_t irq = harness.apb.read(kIrqStatus);
  bench.check(outcome);
  expect_true(harness, outcome.model_valid && outcome.model.detect, "model search did not detect the signal");
  expect_eq(harness, outcome.status & (kStatusHoDone | kStatusHoOk), kStatusHoDone, "STATUS HO_DONE and HO_OK");
  expect_true(harness, irq & kIrqHandoffFail, "IRQ_STATUS.HANDOFF_FAIL not set");
  expect_true(harness, irq & kIrqAcqDone, "IRQ_STATUS.ACQ_DONE not set");
  expect_true(harness, harness.env.pins.irq, "irq_o low with HANDOFF_FAIL enabled");
  harness.apb.write(kIrqStatus, kIrqHandoffFail);
  expect_eq(harness, harness.apb.read(kChPool), 1u << 9, "CH_POOL after the failed hand-off");
  expect_eq(harness, harness.apb.read(kChActive), 1u << 9, "CH_ACTIVE after the failed hand-off");

  // Result registers are kept: a second check reads the same values
  AcqOutcome again = outcome;
  again.status = harness.apb.read(kAcqStatus);
  expect_eq(harness, again.status, outcome.status, "ACQ_STATUS read again");
  harness.apb.write(kIrqStatus, kIrqAcqDone);
  harness.run_frames(kFramesPerMs + 2000);
  harness.settle_and_check();
  require_dumps(harness, 9, 2);
}

// A memory-code search beside 96 memory-code channels sharing the code SRAM
void test_memcode_beside_96(Harness& harness, const RunOptions& options) {
  std::vector<int> sats;
  for (int slot = 0; slot < 47; slot++) {
    SatelliteConfig sat;
    sat.id = 100 + slot;
    sat.band = 1;
    sat.kind = CodeKind::kMemory;
    sat.code_len = 10230;
    sat.chip_rate = 10.23e6;
    sat.memory_seed = 100 + slot;
    sat.cn0_dbhz = 45.0;
    sat.code_phase_chips = 10.0 * slot;
    sats.push_back(harness.generator.add_satellite(sat));
  }
  int target = add_short_code(harness, 51, 250.0, 48.0, 300.7);
  bring_up(harness);
  for (int slot = 0; slot < 47; slot++) harness.load_memory_code(slot, harness.generator.primary_code(sats[slot]));
  harness.load_memory_code(47, harness.generator.primary_code(target));
  AcqSearch search = short_search(47);
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();

  // Every channel enters a new code word on the same frame
  // Writing 96 descriptors takes about 970 frames
  uint64_t start = harness.current_frame() + 1600;
  for (int c = 0; c < 96; c++) {
    Descriptor desc = harness.generator.descriptor_for(sats[c % 47], start, c % 47);
    desc.start.start_chip = 31;
    desc.start.start_frac = 0xF000'0000u;
    desc.update.int_len = 1;
    desc.update.spacing = uint8_t(1 + c % 40);
    desc.update.code_mode = true;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");
  }
  harness.log.info("96 memory-code channels start at %llu", (unsigned long long)start);

  bench.start(search);
  AcqOutcome outcome = bench.wait(1500000);
  bench.check(outcome);
  expect_true(harness, outcome.model_valid && outcome.model.detect, "model search did not detect the signal");
  run_until_frame(harness, std::max(harness.current_frame(), start + 2 * kFramesPerMs) + 300);
  harness.settle_and_check();
  for (int c = 0; c < 96; c++) require_dumps(harness, c, 2);
}

// CMD.START while busy is ignored with ERROR, register writes are refused
void test_busy(Harness& harness, const RunOptions& options) {
  int sat = add_short_code(harness, 61, 0.0, 48.0, 77.7);
  bring_up(harness);
  harness.load_memory_code(5, harness.generator.primary_code(sat));
  AcqSearch search = short_search(5);
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();

  // A refused configuration first; L stays, because the resampler's half-chip index wraps at 2L
  AcqSearch refused = search;
  refused.config.num_bins = 0;
  bench.start(refused);
  AcqOutcome first = bench.wait(20000);
  bench.check(first);
  expect_eq(harness, first.status & (kStatusRefused | kStatusBusy), kStatusRefused, "STATUS after a refused start");
  expect_true(harness, harness.apb.read(kIrqStatus) & kIrqAcqDone, "ACQ_DONE after a refused start");
  harness.apb.write(kIrqStatus, kIrqAcqDone);

  // Start, then command and write while busy
  bench.start(search);
  harness.run_frames(100);
  uint32_t dwell = harness.apb.read(0x52C);
  expect_true(harness, harness.apb.read(kAcqStatus) & kStatusBusy, "BUSY after CMD.START");
  ApbResult again = harness.apb.transfer(true, 0x500, 1);
  expect_true(harness, !again.slverr, "CMD.START while busy got PSLVERR");
  uint32_t status = harness.apb.read(kAcqStatus);
  harness.log.info("status after the second command: 0x%04x", status);
  expect_eq(harness, status & (kStatusBusy | kStatusError | kStatusRefused), kStatusBusy | kStatusError,
            "BUSY and ERROR after CMD.START while busy");
  harness.apb.write_refused(0x52C, 0x00010101);
  expect_eq(harness, harness.apb.read(0x52C), dwell, "ACQ_DWELL after a refused write");

  // The search in progress is not disturbed
  AcqOutcome outcome = bench.wait(1500000);
  bench.check(outcome);
  expect_true(harness, outcome.status & kStatusError, "ERROR cleared before the next start");
  expect_true(harness, harness.apb.read(0x584) > 0, "SEARCH_CYCLES zero");

  // An accepted start clears ERROR
  bench.start(search);
  status = harness.apb.read(kAcqStatus);
  expect_eq(harness, status & (kStatusBusy | kStatusError | 2), kStatusBusy, "BUSY alone after an accepted start");
}

// A fast memory code on band 0: its captures take about half the frames of a 10.23 Mcps code
AcqSearch fast_search(int slot, int length, double chip_rate) {
  AcqSearch search = short_search(slot);
  search.config.code_len = uint16_t(length);
  search.config.resample_rate = rate_word(2.0 * chip_rate / kSampleRate);
  search.chip_rate = chip_rate;
  return search;
}

// CMD.START completing in the raw-sample cycle of a period's first frame, one cycle later and one frame later
// At 6 Mcps an output sample spans three or four frames, so the last two commands land inside the open sample
void test_capture_start(Harness& harness, const RunOptions& options) {
  const double rate = 6e6;
  int sat = add_short_code(harness, 71, 0.0, 48.0, 200.3, kShortLength, rate);
  bring_up(harness);
  harness.load_memory_code(6, harness.generator.primary_code(sat));
  AcqSearch search = fast_search(6, kShortLength, rate);
  search.config.num_bins = 1;
  search.config.coh_len = 1;
  search.config.ncoh = 1;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  harness.run_frames(500);

  // Offsets of the completion from the raw-sample cycle of the period's first frame
  const int offsets[3] = {0, 1, 12 + 5};
  for (int k = 0; k < 3; k++) {
    uint64_t period = bench.next_period_start(harness.current_frame() + 400);
    uint64_t done_at = bench.raw_valid_cycle(period) + offsets[k];
    harness.log.info("command to complete %d cycles after the raw sample of period start %llu", offsets[k],
                     (unsigned long long)period);
    bench.start(search, done_at);
    uint64_t expected = offsets[k] == 0 ? period : bench.next_period_start(period + 1);
    expect_eq(harness, bench.command_frame(), period + (offsets[k] + 11) / 12, "command frame");
    AcqOutcome outcome = bench.wait(1500000);
    bench.check(outcome);
    expect_true(harness, outcome.model_valid, "no model result");
    if (!outcome.model_valid) continue;
    std::printf("offset %2d cycles: capture at frame %llu, period start %llu\n", offsets[k],
                (unsigned long long)outcome.model.capture_count, (unsigned long long)period);
    expect_eq(harness, outcome.model.capture_count, expected, "model capture frame against the test's expectation");
    expect_true(harness, outcome.model.detect, "model search did not detect the signal");
  }
}

// BOC search: both runs against the model and NumPy, each on the captures of the specification
void test_boc(Harness& harness, const RunOptions& options) {
  // Odd seeds put the chip edges a quarter chip from run 0's output boundaries, so run 1 should win
  std::mt19937_64 rng(options.seed);
  double phase = double(rng() % 400 + 50) + (options.seed % 2 ? 0.25 : 0.0);
  int sat = add_short_code(harness, 81, 500.0, 50.0, phase, kShortLength, kShortRate, true);
  bring_up(harness);
  harness.load_memory_code(7, harness.generator.primary_code(sat));
  AcqSearch search = short_search(7);
  search.config.boc = true;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  harness.run_frames(300);

  bench.start(search);
  AcqOutcome outcome = bench.wait(2500000);
  bench.check(outcome);
  expect_true(harness, outcome.model_valid, "no model result");
  if (!outcome.model_valid) return;
  const AcqPeak& peak = outcome.model.peaks[0];
  std::printf("BOC: code phase %.2f chips, kept run %d, peak 0 p %u u %d N %u, floor %u\n", phase, outcome.model_run,
              peak.p, peak.u, peak.mag, outcome.model.floor);
  expect_true(harness, outcome.model.detect, "model search did not detect the signal");
  std::printf("BOC: refinement %s peak 0\n", peak.u % 2 ? "moved" : "kept");
  bench.numpy_check(outcome, harness.generator.primary_code(sat));

  // The quarter-chip step stays, so a later search captures on the stepped line
  AcqSearch plain = search;
  plain.config.boc = false;
  bench.start(plain);
  AcqOutcome after = bench.wait(1500000);
  bench.check(after);
  expect_true(harness, after.model_valid, "no model result for the search after the BOC search");
}

// Three periods in two captures per (pass, bin), refinement on fresh captures
void test_multi_dwell(Harness& harness, const RunOptions& options) {
  const double rate = 18e6;
  const int length = 342;
  std::mt19937_64 rng(options.seed);
  int sat = add_short_code(harness, 91, 2000.0, 50.0, double(rng() % 300000) / 1000.0, length, rate);
  bring_up(harness);
  harness.load_memory_code(8, harness.generator.primary_code(sat));
  AcqSearch search = fast_search(8, length, rate);
  search.config.num_bins = 1;
  search.config.coh_len = 10;
  search.config.ncoh = 3;
  search.bin_hz = 4000.0;
  search.config.handoff = true;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  harness.apb.write(kChPool, 1u << 11);
  harness.run_frames(300);

  bench.start(search);
  AcqOutcome outcome = bench.wait(4500000);
  bench.check(outcome);
  expect_true(harness, outcome.model_valid, "no model result");
  if (!outcome.model_valid) return;
  const AcqPeak& peak = outcome.model.peaks[0];
  std::printf("multi-capture dwell: %zu captures, peak 0 p %u u %d N %u, capture %llu\n", outcome.captures.size(),
              peak.p, peak.u, peak.mag, (unsigned long long)outcome.model.capture_count);
  expect_eq(harness, outcome.captures.size(), 12, "captures of the run");
  expect_true(harness, outcome.model.detect, "model search did not detect the signal");
  expect_eq(harness, outcome.channel, 11, "HO_CHANNEL");
  bench.numpy_check(outcome, harness.generator.primary_code(sat));
  if (outcome.channel != 11) return;

  // Track until the second dump's record is read, at most 1.5 ms from the start. The code loop runs in
  // hardware and moves the rate from the first update on, so the second boundary is not predicted.
  uint64_t limit = outcome.descriptor.start.start_count + 3 * kFramesPerMs / 2;
  while (harness.current_frame() < limit &&
         harness.matched_dumps[11].size() + harness.received_dumps[11].size() < 2) {
    harness.run_frames(1000);
  }
  harness.log.info("second record of channel 11 read by frame %llu", (unsigned long long)harness.current_frame());
  harness.settle_and_check();
  require_dumps(harness, 11, 2);
}

// Stop the time base for a while and start it again, checking STATUS on either side
void restart_time_base(Harness& harness, const char* when) {
  uint32_t before = harness.apb.read(kAcqStatus);
  expect_eq(harness, before & (kStatusBusy | kStatusRestart), kStatusBusy, "STATUS BUSY and RESTART before the restart");
  harness.stop_time_base();
  harness.run_cycles(1000);
  harness.enable_time_base();
  harness.run_frames(100);
  uint32_t after = harness.apb.read(kAcqStatus);
  harness.log.info("time base restarted %s: STATUS 0x%04x before, 0x%04x after", when, before, after);
  expect_eq(harness, after & (kStatusBusy | kStatusRestart), kStatusBusy | kStatusRestart,
            "STATUS BUSY and RESTART after the restart");
}

// Start a channel from the result registers as firmware would, at the running count, and hold its code
// phase and carrier against truth. Valid only when the named capture began in the running time base.
void check_placement(Harness& harness, const AcqBench& bench, int sat, int length, double doppler) {
  HandoffInput in;
  in.search.code_len = uint16_t(length);
  in.p = harness.apb.read(0x590) & 0x7FFF;
  in.u = int32_t(harness.apb.read(0x594));
  in.capture_count = harness.apb.read(0x578) | uint64_t(harness.apb.read(0x57C)) << 32;
  in.capture_frac = harness.apb.read(0x580);
  in.compute_count = harness.current_frame();
  in.code_rate = harness.apb.read(0x544);
  in.code_step = harness.apb.read(0x548);
  in.carr_rate = harness.apb.read(0x53C);
  in.carr_step = harness.apb.read(0x540);
  Descriptor desc = handoff_descriptor(in);
  auto truth = harness.generator.code_phase(sat, bench.sample_index(desc.start.start_count));
  double error = desc.start.start_chip + desc.start.start_frac / 4294967296.0 - (truth.chip + truth.fraction);
  error -= length * std::round(error / length);
  double hz = desc.update.carr_rate * kSampleRate / 4294967296.0;
  std::printf("from CAPTURE_COUNT %llu: code error %+.3f chips at count %llu, carrier %.0f Hz (signal %.0f Hz)\n",
              (unsigned long long)in.capture_count, error, (unsigned long long)desc.start.start_count, hz, doppler);
  expect_true(harness, std::fabs(error) < 0.5, "result registers more than half a chip from truth");
  expect_true(harness, std::fabs(hz - doppler) <= 250.0, "result registers more than 250 Hz from truth");
}

// A time base restart while a search waits for its capture, then one while it replays the capture. Neither
// search hands off. The first capture lies in the new run, so its result registers still place the signal.
void test_restart_search(Harness& harness, const RunOptions& options) {
  const double rate = 18e6;
  const int c = 12;
  std::mt19937_64 rng(options.seed);
  int sat = add_short_code(harness, 95, 300.0, 50.0, double(rng() % 500000) / 1000.0, kShortLength, rate);
  bring_up(harness);
  harness.load_memory_code(9, harness.generator.primary_code(sat));
  AcqSearch search = fast_search(9, kShortLength, rate);
  search.config.num_bins = 1;
  search.config.handoff = true;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  harness.apb.write(kChPool, 1u << c);
  harness.run_frames(300);

  // Restart before the capture: the command lands inside a period's first output sample, so the capture
  // waits a whole code period, and the time base stops 300 frames into that wait
  uint64_t period = bench.next_period_start(harness.current_frame() + 400);
  bench.start(search, bench.raw_valid_cycle(period) + 17);
  run_until_frame(harness, period + 300);
  restart_time_base(harness, "before the capture");
  AcqOutcome before = bench.wait(1500000);
  bench.check(before);
  expect_true(harness, before.restart, "model saw no restart in the first search");
  expect_true(harness, before.model_valid && before.model.detect, "model search did not detect the signal");
  if (!before.model_valid || before.captures.empty()) return;
  expect_true(harness, before.captures[0].first_arrival >= bench.run_start(), "first capture opened before the restart");
  expect_eq(harness, harness.apb.read(kChPool), 1u << c, "CH_POOL after the first search");
  expect_eq(harness, harness.apb.read(kChActive), 0, "CH_ACTIVE after the first search");
  harness.apb.write(kIrqStatus, kIrqAcqDone);

  // The capture began after the restart, so the result registers place the signal in the running time base
  check_placement(harness, bench, sat, kShortLength, 300.0);

  // Restart after the capture, while the grid replays it: the capture count is one of the old run
  bench.start(search);
  expect_eq(harness, harness.apb.read(kAcqStatus) & (kStatusBusy | kStatusRestart), kStatusBusy,
            "STATUS BUSY and RESTART after CMD.START");
  uint64_t capture_end = 0;
  while (capture_end == 0 && harness.current_frame() < bench.start_frame() + 40000) {
    harness.run_frames(50);
    capture_end = bench.capture_end_frame();
  }
  if (capture_end == 0) {
    harness.log.error("second search: capture not closed in time");
    return;
  }
  harness.log.info("second search: capture closed at frame %llu, restart at frame %llu",
                   (unsigned long long)capture_end, (unsigned long long)harness.current_frame());
  restart_time_base(harness, "after the capture");
  AcqOutcome after = bench.wait(1500000);
  bench.check(after);
  expect_true(harness, after.restart, "model saw no restart in the second search");
  expect_true(harness, after.model_valid && after.model.detect, "model search did not detect the signal");
  if (!after.model_valid || after.captures.empty()) return;
  expect_true(harness, after.captures.back().last_arrival < bench.run_start(), "capture not closed before the restart");
  expect_eq(harness, harness.apb.read(kChPool), 1u << c, "CH_POOL after the second search");
  expect_eq(harness, harness.apb.read(kChActive), 0, "CH_ACTIVE after the second search");
  std::printf("restart searches: capture counts %llu (new run) and %llu (old run), peak 0 p %u and %u\n",
              (unsigned long long)before.model.capture_count, (unsigned long long)after.model.capture_count,
              before.model.peaks[0].p, after.model.peaks[0].p);
}

// Multi-capture dwell with the time base restarted in the gap between the grid dwell's two captures. The
// gap is counted in frames that reach the engine, so the second capture opens on the first period at least
// 4,096 arrivals after the first closed, across both runs. The search runs to its end without a hand-off,
// and the refinement's captures lie in the new run, so the result registers still place the signal.
void test_restart_dwell(Harness& harness, const RunOptions& options) {
  const double rate = 18e6;
  const int length = 342;
  const double doppler = 2000.0;
  const int c = 14;
  std::mt19937_64 rng(options.seed);
  int sat = add_short_code(harness, 97, doppler, 50.0, double(rng() % 300000) / 1000.0, length, rate);
  bring_up(harness);
  harness.load_memory_code(10, harness.generator.primary_code(sat));
  AcqSearch search = fast_search(10, length, rate);
  search.config.num_bins = 1;
  search.config.coh_len = 10;
  search.config.ncoh = 3;
  search.bin_hz = 4000.0;
  search.config.handoff = true;
  const int per_dwell = (search.config.ncoh + search.config.periods_per_capture() - 1) /
                        search.config.periods_per_capture();
  harness.log.info("%d periods per capture, %d captures per dwell, %d captures in the search",
                   search.config.periods_per_capture(), per_dwell, acq_run_captures(search.config));
  if (per_dwell < 2) harness.log.error("the dwell takes a single capture");
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  harness.apb.write(kChPool, 1u << c);
  harness.run_frames(300 + rng() % 700);

  // Wait for the dwell's first capture to close
  bench.start(search);
  std::vector<AcqCapture> taken;
  while (taken.empty() && harness.current_frame() < bench.start_frame() + 60000) {
    harness.run_frames(50);
    taken = bench.first_run_captures();
  }
  if (taken.size() != 1) {
    harness.log.error("%zu captures taken before the restart, expected 1", taken.size());
    return;
  }

  // Restart more than a code period into the gap, so that a gap counted from the restart or by sample count
  // opens the second capture on a later period than the gap counted in arrivals
  uint64_t restart_frame = taken[0].last + 1000 + rng() % 2000;
  run_until_frame(harness, restart_frame);
  harness.log.info("first capture frames %llu to %llu, restart at frame %llu", (unsigned long long)taken[0].count,
                   (unsigned long long)taken[0].last, (unsigned long long)harness.current_frame());
  restart_time_base(harness, "between the dwell's captures");

  AcqOutcome outcome = bench.wait(4500000);
  bench.check(outcome);
  expect_true(harness, outcome.restart, "model saw no restart");
  expect_true(harness, outcome.model_valid && outcome.model.detect, "model search did not detect the signal");
  if (!outcome.model_valid) return;
  expect_eq(harness, outcome.captures.size(), acq_run_captures(search.config), "captures of the run");
  if (outcome.captures.size() < 2) return;

  // The restart lies in the gap between the dwell's first and second capture
  const AcqCapture& first = outcome.captures[0];
  const AcqCapture& second = outcome.captures[1];
  uint64_t restart = bench.run_start();
  std::printf("dwell captures at count %llu (old run) and %llu (new run), arrivals %llu-%llu and %llu, restart at "
              "arrival %llu\n",
              (unsigned long long)first.count, (unsigned long long)second.count,
              (unsigned long long)first.first_arrival, (unsigned long long)first.last_arrival,
              (unsigned long long)second.first_arrival, (unsigned long long)restart);
  expect_true(harness, first.last_arrival < restart && restart <= second.first_arrival,
              "restart not between the dwell's two captures");
  expect_true(harness, restart - first.last_arrival < kAcqCaptureGap, "restart after the gap had passed");

  // No hand-off, the pooled channel stays idle
  expect_eq(harness, outcome.status & (kStatusHoDone | kStatusHoOk), 0, "STATUS HO_DONE and HO_OK");
  expect_eq(harness, harness.apb.read(kChPool), 1u << c, "CH_POOL after the search");
  expect_eq(harness, harness.apb.read(kChActive), 0, "CH_ACTIVE after the search");
  const AcqPeak& peak = outcome.model.peaks[0];
  std::printf("restart in a multi-capture dwell: STATUS 0x%04x, peak 0 p %u u %d N %u, floor %u, capture %llu\n",
              outcome.status, peak.p, peak.u, peak.mag, outcome.model.floor,
              (unsigned long long)outcome.model.capture_count);

  // CAPTURE_COUNT names the first capture of the winning refinement frequency, which began after the restart
  bool named = false;
  for (size_t k = per_dwell; k < outcome.captures.size(); k += per_dwell) {
    const AcqCapture& capture = outcome.captures[k];
    named |= capture.count == outcome.model.capture_count && capture.frac == outcome.model.capture_frac &&
             capture.first_arrival >= restart;
  }
  expect_true(harness, named, "CAPTURE_COUNT names no refinement capture of the new run");
  if (named) check_placement(harness, bench, sat, length, doppler);
}

// One APB write of the race loop and its outcome
struct RaceWrite {
  uint32_t offset;
  ApbResult result;
};

// Descriptor the hand-off would write for a made-up peak, used as the channel's own descriptor
Descriptor decoy_descriptor(Harness& harness, const AcqSearch& search, uint32_t p, int32_t u, uint64_t start) {
  HandoffInput in;
  in.search.band = search.config.band;
  in.search.code_memory = search.config.code_memory;
  in.search.boc = search.config.boc;
  in.search.mem_slot = search.config.mem_slot;
  in.search.code_len = search.config.code_len;
  in.search.lfsr = search.config.lfsr;
  in.disc_four_quadrant = search.disc_four_quadrant;
  in.p = p;
  in.u = u;
  in.compute_count = start - kHandoffLead;
  in.capture_count = in.compute_count - 3000;
  in.capture_frac = 0x1357'9BDFu * (p + 1);
  in.code_rate = harness.apb.read(0x544);
  in.code_step = harness.apb.read(0x548);
  in.carr_rate = harness.apb.read(0x53C);
  in.carr_step = harness.apb.read(0x540);
  in.update = search.update;
  return handoff_descriptor(in);
}

// Hand-off to pooled channel k while APB clears k's pool bit and writes GO and descriptor words to k back to
// back. The writes start at a sweep of offsets from the cycle in which STATUS.HO_DONE first reads 1, which
// is measured once, from the frame that closes the search's capture.
void test_handoff_apb_race(Harness& harness, const RunOptions& options) {
  int sat = add_short_code(harness, 41, 600.0, 58.0, 123.4);
  bring_up(harness);
  harness.load_memory_code(3, harness.generator.primary_code(sat));
  AcqSearch search = short_search(3);
  search.config.handoff = true;
  search.config.coh_len = 1;
  search.config.ncoh = 1;
  search.update.int_len = 1;
  search.update.code_ms = 1;
  search.update.loop.fli_thresh = 12000;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  bench.write_search(search);

  // Descriptor words that every hand-off of this search writes with the same value; an APB write of
  // one of them changes no start, so a start's consequences show only the GO writes
  Descriptor one = decoy_descriptor(harness, search, 17, -1, 100000);
  Descriptor two = decoy_descriptor(harness, search, 900, 1, 200000);
  std::vector<uint32_t> fixed_words;
  for (uint32_t offset = 0x04; offset <= 0x64; offset += 4) {
    if (offset != 0x3C && one.words()[offset / 4] == two.words()[offset / 4]) fixed_words.push_back(offset);
  }
  harness.log.info("%zu descriptor words are the same in every hand-off of this search", fixed_words.size());
  if (fixed_words.size() < 8) harness.log.error("too few fixed descriptor words");

  // Offsets of the CH_POOL write from the predicted first HO_DONE read; the first run measures it
  const int offsets[] = {0, -20, -9, -8};
  const int runs = int(sizeof offsets / sizeof offsets[0]);
  const int k = 40;
  const uint32_t bit = 1u << (k - 32);
  const uint64_t window = 150;
  int64_t ho_delay = -1;
  int starts = 0;
  int refused_runs = 0;
  int won_runs = 0;
  int failed_runs = 0;
  uint64_t previous_start = 0;
  size_t previous_dumps = 0;

  // Two dumps of the previous run's start against the model, then stop the channel
  auto finish_previous = [&]() {
    run_until_frame(harness, previous_start + 4500);
    harness.settle_and_check();
    if (harness.matched_dumps[k].size() < previous_dumps + 2) {
      harness.log.error("channel %d: %zu dump records matched for the start at %llu, expected at least 2", k,
                        harness.matched_dumps[k].size() - previous_dumps, (unsigned long long)previous_start);
    }
    previous_dumps = harness.matched_dumps[k].size();
    harness.stop(k);
    harness.run_cycles(200);
  };

  for (int run = 0; run < runs; run++) {
    // CMD.START at one phase of the capture line
    uint64_t period = bench.next_period_start(harness.current_frame() + 300);
    uint64_t done_at = bench.raw_valid_cycle(period) - 3;
    uint64_t own_start = period + 44000;
    Descriptor own = decoy_descriptor(harness, search, 300 + 40 * run, run % 3 - 1, own_start);
    if (run == 0) {
      harness.write_descriptor(k, own);
      harness.apb.write(kChPool + 4, bit);
    }
    bench.start(search, done_at);

    // The previous start runs to its second dump during the capture; then the channel gets its own
    // descriptor, which starts about 3,000 frames after the race, so an APB start is told apart by its dumps
    if (run > 0) {
      finish_previous();
      harness.write_descriptor(k, own);
      harness.apb.write(kChPool + 4, bit);
    }

    // Wait for the end of the capture, from which the hand-off's timing is fixed
    uint64_t capture_end = 0;
    while (capture_end == 0 && harness.env.cycle() < done_at + 1000000) {
      harness.run_frames(100);
      capture_end = bench.capture_end_frame();
    }
    uint64_t capture_cycle = harness.frame0_cycle() + 12 * capture_end;
    if (capture_end == 0 || harness.env.cycle() > capture_cycle + 4000) {
      harness.log.error("run %d: capture end not found in time", run);
      return;
    }

    std::vector<RaceWrite> writes;
    uint64_t predicted = 0;
    if (run == 0) {
      // Poll STATUS back to back for the first read of HO_DONE
      uint64_t before = 0;
      while (true) {
        ApbResult read = harness.apb.transfer(false, kAcqStatus, 0);
        if (read.rdata & kStatusHoDone) {
          ho_delay = int64_t(read.done_cycle - capture_cycle);
          harness.log.info("HO_DONE first read %lld cycles after the capture's last frame, not yet %lld cycles after",
                           (long long)ho_delay, (long long)(before - capture_cycle));
          break;
        }
        before = read.done_cycle;
        if (!(read.rdata & kStatusBusy) || read.done_cycle > capture_cycle + 200000) {
          harness.log.error("calibration search ended without HO_DONE, STATUS 0x%04x", read.rdata);
          return;
        }
      }
    } else {
      // Clear the pool bit, then GO and fixed descriptor words alternately, back to back
      predicted = capture_cycle + uint64_t(ho_delay);
      uint64_t clear_at = predicted + offsets[run];
      while (harness.env.cycle() + 300 < clear_at) harness.env.run(1);
      while (harness.env.cycle() + 2 < clear_at) harness.env.tick();
      writes.push_back({kChPool + 4, harness.apb.transfer(true, kChPool + 4, 0)});
      for (size_t n = 0; harness.env.cycle() < predicted + window; n++) {
        uint32_t offset = n % 2 == 0 ? 0u : fixed_words[(n / 2) % fixed_words.size()];
        uint32_t value = offset == 0 ? kGo : own.words()[offset / 4];
        writes.push_back({offset, harness.apb.transfer(true, regmap::desc(k, offset), value)});
      }
      if (writes[0].result.slverr) harness.log.error("run %d: CH_POOL write refused", run);
    }

    AcqOutcome outcome = bench.wait(1500000);
    if (!outcome.done) return;
    bool ok = outcome.status & kStatusHoOk;
    int channel = int((outcome.status >> 8) & 0x7F);
    harness.log.info("run %d, channel %d, CH_POOL write done %lld cycles from the predicted HO_DONE read: STATUS 0x%04x",
                     run, k, run == 0 ? 0ll : (long long)writes[0].result.done_cycle - (long long)predicted,
                     outcome.status);

    // Refused writes run from the first loop write to the last refused one; the rest are taken
    int first_refused = -1;
    int last_refused = -1;
    int first_go = -1;
    for (int n = 1; n < int(writes.size()); n++) {
      if (writes[n].result.slverr) {
        if (first_refused < 0) first_refused = n;
        last_refused = n;
      } else if (writes[n].offset == 0 && first_go < 0) {
        first_go = n;
      }
    }
    if (writes.size() > 1) {
      auto relative = [&](int n) { return n < 0 ? 0ll : (long long)writes[n].result.done_cycle - (long long)predicted; };
      harness.log.info("run %d: %zu writes to channel %d, %s from %lld to %lld cycles, first GO taken at %lld", run,
                       writes.size() - 1, k, first_refused < 0 ? "none refused" : "refused", relative(first_refused),
                       relative(last_refused), relative(first_go));
    }
    for (int n = 0; n < int(writes.size()) && n < 6; n++) {
      harness.log.info("run %d: write %d word 0x%03x done %lld, %d access cycles, PSLVERR %d", run, n, writes[n].offset,
                       (long long)writes[n].result.done_cycle - (long long)predicted, writes[n].result.access_cycles,
                       int(writes[n].result.slverr));
    }
    for (int n = 1; n <= last_refused; n++) {
      if (!writes[n].result.slverr) {
        harness.log.error("run %d: write to channel %d word 0x%02x taken %lld cycles from the predicted HO_DONE read, "
                          "before a refused write",
                          run, k, writes[n].offset, (long long)writes[n].result.done_cycle - (long long)predicted);
        break;
      }
    }

    // Hand-off wins: its start is the only one. Hand-off fails: the first GO starts the channel's own descriptor.
    bench.check(outcome);
    if (ok) {
      expect_eq(harness, channel, k, "HO_CHANNEL");
      if (outcome.channel == k) {
        starts++;
        previous_start = outcome.descriptor.start.start_count;
      }
      if (writes.size() > 1 && last_refused >= 0) refused_runs++;
      if (writes.size() > 1 && writes[0].result.done_cycle < predicted) won_runs++;
    } else {
      failed_runs++;
      if (run == 0) harness.log.error("calibration hand-off failed");
      expect_true(harness, harness.apb.read(kIrqStatus) & kIrqHandoffFail, "HANDOFF_FAIL not set by a failed hand-off");
      harness.apb.write(kIrqStatus, kIrqHandoffFail);
      if (last_refused >= 0) harness.log.error("run %d: writes refused although the hand-off failed", run);
      if (first_go < 0) {
        harness.log.error("run %d: no GO taken", run);
      } else {
        harness.log.info("run %d: hand-off failed, channel %d started by its GO", run, k);
        harness.shadow[k] = own;
        if (harness.go_recorded(k, writes[first_go].result.done_cycle)) starts++;
        previous_start = own_start;
      }
    }
    expect_eq(harness, harness.apb.read(kChPool + 4), 0, "CH_POOL word 1 after the run");
    expect_eq(harness, harness.apb.read(regmap::desc(k, kChCtrl)) & 0x33, 0x11, "CH_CTRL waiting after the run");
    harness.apb.write(kIrqStatus, kIrqAcqDone);
  }
  finish_previous();

  // A write may also wait out the hand-off and complete after its GO, so refusals are counted but not required
  std::printf("%d races: hand-off won %d times with the pool write done before HO_DONE read 1, with writes refused in "
              "%d of them, and failed %d times; %d starts, %llu dump records matched\n",
              runs - 1, won_runs, refused_runs, failed_runs, starts, (unsigned long long)harness.dump_matches);
  expect_eq(harness, starts, runs, "starts of the raced channel");
  expect_true(harness, won_runs > 0, "no race placed the pool write between the hand-off's take and HO_DONE");
  expect_true(harness, failed_runs > 0, "no race placed the pool write before the hand-off took the free channels");
}

// Chips of an LFSR code by the rule of the interface specification, stepping the low N bits only
std::vector<uint8_t> lfsr_code(const std::array<LfsrConfig, 2>& lfsr, int length) {
  std::array<uint32_t, 2> state{lfsr[0].init, lfsr[1].init};
  std::vector<uint8_t> chips(length);
  for (int k = 0; k < length; k++) {
    int chip = 0;
    for (int j = 0; j < 2; j++) {
      const LfsrConfig& l = lfsr[j];
      uint32_t mask = (1u << l.stages) - 1;
      if (k > 0 && l.reset_chip != 0 && k == l.reset_chip) {
        state[j] = l.init;
      } else if (k > 0) {
        state[j] = ((state[j] << 1) | uint32_t(__builtin_parity(state[j] & l.taps & mask))) & mask;
      }
      chip ^= int(state[j] >> (l.stages - 1)) & 1;
    }
    chips[k] = uint8_t(chip);
  }
  return chips;
}

// The 511-chip code of a 9-stage LFSR, 1 + x^5 + x^9 from all ones, beside a second LFSR of one stage
std::array<LfsrConfig, 2> short_lfsr(uint16_t second_taps, uint16_t second_init) {
  std::array<LfsrConfig, 2> lfsr{};
  lfsr[0].taps = 0x110;
  lfsr[0].stages = 9;
  lfsr[0].init = 0x1FF;
  lfsr[1].taps = second_taps;
  lfsr[1].stages = 1;
  lfsr[1].init = second_init;
  return lfsr;
}

// A signal of the given chips at 10.23 Mcps on band 0, as a memory code of the generator
int add_chips_signal(Harness& harness, const std::vector<uint8_t>& chips, double doppler, double cn0, double phase) {
  SatelliteConfig sat;
  sat.id = 101;
  sat.band = 0;
  sat.kind = CodeKind::kMemory;
  sat.code_len = int(chips.size());
  sat.chip_rate = kShortRate;
  sat.chips = chips;
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = doppler;
  sat.code_phase_chips = phase;
  sat.carrier_phase_cycles = 0.3;
  return harness.generator.add_satellite(sat);
}

// Every output sample requantizes to zero, so the grid is empty: no detection and no hand-off
void test_empty_grid(Harness& harness, const RunOptions& options) {
  std::array<LfsrConfig, 2> lfsr = short_lfsr(0, 0);
  std::vector<uint8_t> chips = lfsr_code(lfsr, kShortLength);
  add_chips_signal(harness, chips, 300.0, 55.0, 321.7);
  bring_up(harness);
  AcqSearch search;
  AcqConfig& config = search.config;
  config.code_len = kShortLength;
  config.lfsr = lfsr;
  config.handoff = true;
  config.shift = 7;

  // Two frames per output sample, each at most 9 after the mixer, so (s + 64) >> 7 is 0
  config.resample_rate = 0x80000000u;
  config.num_bins = 3;
  config.coh_len = 1;
  config.ncoh = 2;
  config.thresh = 2 << 4;
  config.excl = 2;
  search.chip_rate = kShortRate;
  search.bin_hz = 1000.0;
  search.update.int_len = 1;
  search.update.spacing = 2;
  search.update.code_ms = 1;
  search.update.loop = default_loop_config();
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  const int c = 5;
  harness.apb.write(kChPool, 1u << c);

  bench.start(search);
  AcqOutcome outcome = bench.wait(1500000);
  bench.check(outcome);
  expect_true(harness, outcome.model_valid, "no model result");
  if (!outcome.model_valid) return;
  const AcqPeak& peak = outcome.model.peaks[0];
  std::printf("empty grid: STATUS 0x%04x, model peak 0 p %u N %u, floor %u, detect %d\n", outcome.status, peak.p,
              peak.mag, outcome.model.floor, int(outcome.model.detect));
  expect_true(harness, peak.mag == 0 && outcome.model.floor == 0, "model grid not empty, the case tests nothing");
  expect_true(harness, !outcome.model.detect, "model detects on an empty grid");

  // Expect DONE alone and the pooled channel idle in the pool
  expect_eq(harness, outcome.status & 0x7F, 0x02, "ACQ_STATUS bits 6:0, DONE without DETECT, HO_DONE or HO_OK");
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqHandoffFail, 0, "IRQ_STATUS.HANDOFF_FAIL");
  expect_eq(harness, harness.apb.read(kChPool), 1u << c, "CH_POOL after the search");
  expect_eq(harness, harness.apb.read(kChActive), 0, "CH_ACTIVE after the search");
  expect_eq(harness, harness.apb.read(regmap::desc(c, kChCtrl)), 0, "CH_CTRL of the pooled channel");
  bench.numpy_check(outcome, chips);

  // Run past the first dump of a channel that the search might have started, a code period after its start
  harness.run_frames(9000);
  harness.settle_and_check();
  expect_eq(harness, harness.received_dumps[c].size() + harness.matched_dumps[c].size(), 0,
            "dump records of the pooled channel");
}

// A one-stage LFSR 2 whose taps and INIT carry bits above its stage, with an odd parity of INIT & taps there.
// Its state is 1 at every chip, so the code is LFSR 1 inverted, and the hand-off must give LFSR2_STATE 1.
void test_lfsr_upper_handoff(Harness& harness, const RunOptions& options) {
  std::array<LfsrConfig, 2> lfsr = short_lfsr(0x1293, 0x2481);
  std::vector<uint8_t> chips = lfsr_code(lfsr, kShortLength);
  std::vector<uint8_t> first = lfsr_code(short_lfsr(0, 0), kShortLength);
  int inverted = 0;
  for (int k = 0; k < kShortLength; k++) inverted += chips[k] != first[k];
  expect_eq(harness, inverted, kShortLength, "chips of the code inverted from LFSR 1 alone");
  std::mt19937_64 rng(options.seed);
  double phase = double(rng() % 480000) / 1000.0 + 15.0;
  int sat = add_chips_signal(harness, chips, -400.0, 54.0, phase);
  bring_up(harness);
  AcqSearch search = short_search(0);
  search.config.code_memory = false;
  search.config.lfsr = lfsr;
  search.config.handoff = true;
  search.update.int_len = 4;
  search.update.code_ms = 1;
  search.update.code_mode = true;
  search.update.loop.fli_thresh = 12000;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  const int c = 23;
  harness.apb.write(kChPool, 1u << c);

  bench.start(search);
  AcqOutcome outcome = bench.wait(1500000);
  bench.check(outcome);
  expect_true(harness, outcome.model_valid && outcome.model.detect, "model search did not detect the signal");
  bench.numpy_check(outcome, chips);
  expect_eq(harness, outcome.channel, c, "HO_CHANNEL");
  if (outcome.channel != c) return;

  // Compare the LFSR state words of the started channel with the model and the one-stage rule
  const Descriptor& desc = outcome.descriptor;
  int preroll = (desc.start.start_chip + kShortLength - 21) % kShortLength;
  uint32_t state1 = harness.apb.read(regmap::desc(c, 0x14));
  uint32_t state2 = harness.apb.read(regmap::desc(c, 0x20));
  harness.log.info("start chip %u, state chip %d: LFSR1_STATE 0x%04x, LFSR2_STATE 0x%04x, model 0x%04x 0x%04x",
                   desc.start.start_chip, preroll, state1, state2, desc.start.lfsr[0].state, desc.start.lfsr[1].state);
  if (preroll == 0) harness.log.error("state chip 0 takes INIT whole, choose another code phase");
  expect_eq(harness, desc.start.lfsr[1].state, 1, "model LFSR 2 state of a one-stage LFSR holding 1");
  expect_eq(harness, state1, desc.start.lfsr[0].state, "LFSR1_STATE of the started channel");
  expect_eq(harness, state2, desc.start.lfsr[1].state, "LFSR2_STATE of the started channel");
  double error = start_error(harness, sat, desc);
  std::printf("start phase error against truth: %+.3f chips\n", error);
  expect_true(harness, std::fabs(error) < 0.5, "hand-off start phase more than half a chip from truth");

  // Track three dumps with the code rate held, against the model, prompt above the outer taps
  std::vector<uint64_t> dumps = predict_dumps(desc.start.start_count, desc.start.start_chip, desc.start.start_frac,
                                              desc.update.code_rate, kShortLength, 0, desc.update.int_len, 3);
  run_until_frame(harness, dumps[2] + 500);
  harness.settle_and_check();
  require_dumps(harness, c, 3);
  std::array<double, 5> power{};
  for (size_t k = 0; k < harness.matched_dumps[c].size() && k < 3; k++) {
    const DumpRecord& dump = harness.matched_dumps[c][k];
    for (int tap = 0; tap < 5; tap++) power[tap] += std::hypot(double(dump.corr[tap][0]), double(dump.corr[tap][1]));
  }
  std::printf("three dumps: very early %.0f, prompt %.0f, very late %.0f\n", power[0], power[2], power[4]);
  expect_true(harness, power[2] > 2.0 * power[0] && power[2] > 2.0 * power[4], "prompt not on the peak");
}


}  // namespace

void register_acq_tests(std::vector<TestCase>& tests) {
  tests.push_back({"acq_handoff_apb_race", 2600000, test_handoff_apb_race,
                   "CH_POOL cleared and GO and descriptor writes to the chosen channel around the hand-off"});
  tests.push_back({"acq_handoff_wrap", 3000000, test_handoff_wrap,
                   "hand-off whose code phase wraps between snapshot and start, first dumps against the model"});
  tests.push_back({"acq_handoff_spacing", 5000000, test_handoff_spacing, "hand-off at spacings 1, 20 and 40"});
  tests.push_back({"acq_no_free_channel", 3000000, test_no_free_channel,
                   "hand-off with no idle pooled channel: failure status and interrupt, result kept"});
  tests.push_back({"acq_memcode_beside_96", 4000000, test_memcode_beside_96,
                   "memory-code search beside 96 memory-code channels, result against the model"});
  tests.push_back({"acq_busy", 2500000, test_busy, "refused start, CMD.START while busy ignored with ERROR"});
  tests.push_back({"acq_capture_start", 3500000, test_capture_start,
                   "capture start frame for commands at, after and inside a period's first output sample"});
  tests.push_back({"acq_boc", 4000000, test_boc, "BOC search with its quarter-chip rerun against the model and NumPy"});
  tests.push_back({"acq_restart_search", 2500000, test_restart_search,
                   "time base restart before and after the capture of a search: RESTART set, no hand-off"});
  tests.push_back({"acq_restart_dwell", 6000000, test_restart_dwell,
                   "time base restart between the captures of a multi-capture dwell: RESTART set, no hand-off"});
  tests.push_back({"acq_multi_dwell", 6000000, test_multi_dwell,
                   "multi-capture dwell and refinement on fresh captures against the model and NumPy, hand-off"});
  tests.push_back({"acq_empty_grid", 1500000, test_empty_grid,
                   "signal requantized to an empty grid: no DETECT, no hand-off, the pooled channel stays idle"});
  tests.push_back({"acq_lfsr_upper", 3000000, test_lfsr_upper_handoff,
                   "LFSR taps and INIT above the stage count: grid, hand-off LFSR states and tracked dumps"});
}
