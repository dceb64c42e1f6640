// Acquisition tests

#include <cmath>

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;

MODEL_TEST(acq_refusal_rules) {
  AcqConfig c;
  CHECK(!c.refused());
  c.code_len = 255;
  CHECK(c.refused());
  c.code_len = 10230;
  c.code_memory = true;
  CHECK(!c.refused());
  c.coh_len = 2;
  CHECK(c.refused());
  c.code_len = 1023;
  c.coh_len = 10;
  CHECK(!c.refused());
  c.coh_len = 11;
  CHECK(c.refused());
  c.coh_len = 1;
  c.ncoh = 17;
  CHECK(c.refused());
  c.ncoh = 16;
  c.num_bins = 129;
  CHECK(c.refused());
  CHECK_EQ(uint32_t(std::llround(2.046e6 / 40e6 * 4294967296.0)), 0x0D182A99u);
}

MODEL_TEST(acq_peak_list_rule) {
  AcqConfig c;
  c.code_len = 1023;
  c.excl = 2;
  std::vector<AcqPeak> list;
  acq_insert(c, &list, AcqPeak{100, 5, 0, 50});
  acq_insert(c, &list, AcqPeak{102, 6, 0, 50});
  CHECK_EQ(list.size(), size_t(1));
  acq_insert(c, &list, AcqPeak{2045, 4, 0, 60});
  CHECK_EQ(list.size(), size_t(2));
  acq_insert(c, &list, AcqPeak{1, 5, 0, 70});
  CHECK_EQ(list.size(), size_t(2));
  CHECK_EQ(list[0].p, 1u);
  CHECK_EQ(list[1].p, 100u);
  acq_insert(c, &list, AcqPeak{500, 5, 0, 50});
  acq_insert(c, &list, AcqPeak{700, 5, 0, 50});
  acq_insert(c, &list, AcqPeak{900, 5, 0, 40});
  CHECK_EQ(list.size(), size_t(4));
  CHECK_EQ(list[1].p, 100u);
  CHECK_EQ(list[2].p, 500u);
  CHECK_EQ(list[3].p, 700u);
  acq_insert(c, &list, AcqPeak{98, 3, 0, 55});
  CHECK_EQ(list.size(), size_t(4));
  CHECK_EQ(list[1].p, 98u);
}

MODEL_TEST(acq_finds_and_hands_off_ca) {
  GeneratorConfig g;
  g.seed = 31;
  SatelliteConfig sat;
  sat.id = 7;
  sat.cn0_dbhz = 48;
  sat.doppler_hz = 1000;
  sat.code_phase_chips = 300.25;
  SignalGenerator gen(g);
  gen.add_satellite(sat);

  AcqConfig c;
  c.code_len = kCaLength;
  c.lfsr = ca_lfsr_config(7, 0);
  c.num_bins = 9;
  c.coh_len = 1;
  c.ncoh = 2;
  c.bin_step = static_cast<int32_t>(std::llround(500.0 / 2.046e6 * 4294967296.0));
  c.thresh = 16 * 3;
  c.excl = 2;
  FrontEnd fe(0);
  AcqResampler resampler;
  AcqCaptureBuilder builder(c);
  uint64_t n = 0;
  for (; n < 1000000; ++n) {
    std::array<RawSample, kNumBands> raw = gen.next();
    if (builder.add(resampler.step(n, fe.process(raw[0], true, n), c))) break;
  }
  const AcqCapture& capture = builder.capture();
  CHECK_EQ(capture.samples.size(), size_t(20460));
  AcqResult result = acq_search(c, capture, nullptr);
  CHECK(!result.peaks.empty());
  if (result.peaks.empty()) return;
  const AcqPeak& peak = result.peaks[0];

  // Truth at the capture start: phase x half-chips shows as p = 2L - x
  SignalGenerator::CodePhase at = gen.code_phase(0, capture.count);
  double truth_half = 2.0 * (at.chip + at.fraction);
  double found_half = std::fmod(2.0 * kCaLength - peak.p, 2.0 * kCaLength);
  double error = std::remainder(found_half - truth_half, 2.0 * kCaLength);
  std::printf("    peak p %u u %d mag %u floor %u, phase error %.2f half-chips\n", peak.p, peak.u, peak.mag,
              result.floor, error);
  CHECK(std::fabs(error) <= 1.0);
  CHECK_EQ(peak.u, 4);
  CHECK(result.detect);
  CHECK(result.peaks.size() >= 2 && result.peaks[1].mag < peak.mag / 2);

  // Hand the result to a channel and compare with truth at the start sample
  HandoffInput in;
  in.search.code_len = kCaLength;
  in.search.lfsr = c.lfsr;
  in.p = peak.p;
  in.u = peak.u;
  in.compute_count = n + 10;
  in.capture_count = capture.count;
  in.capture_frac = capture.frac;
  in.code_rate = static_cast<uint32_t>(std::llround(1.023e6 / kSampleRate * 4294967296.0));
  in.code_step = static_cast<uint32_t>(std::llround(500.0 * 1.023e6 / kCarrierL1 / kSampleRate * 4294967296.0));
  in.carr_rate = 0;
  in.carr_step = static_cast<uint32_t>(std::llround(500.0 / kSampleRate * 4294967296.0));
  in.update.int_len = 4;
  in.update.spacing = 20;
  in.update.code_ms = 5;
  in.update.loop.pli_thresh = 3277;
  in.update.loop.fli_thresh = 9000;
  Descriptor d = handoff_descriptor(in);

  // HO_UPD and HO_LOOP_CFG6 travel whole
  CHECK_EQ(d.update.int_len, 4);
  CHECK_EQ(d.update.code_ms, 5);
  CHECK_EQ(d.update.loop.fli_thresh, 9000);
  CHECK_EQ(d.words()[0x48 / 4] >> 27, 5u);
  CHECK_EQ(d.words()[0x64 / 4], 9000u);
  SignalGenerator::CodePhase start = gen.code_phase(0, d.start.start_count);
  double chip_error = std::remainder(d.start.start_chip + d.start.start_frac / 4294967296.0 -
                                         (start.chip + start.fraction), double(kCaLength));
  double hz = d.update.carr_rate * kSampleRate / 4294967296.0;
  std::printf("    hand-off chip error %.3f, carrier %.1f Hz\n", chip_error, hz);
  CHECK(std::fabs(chip_error) < 0.5);
  CHECK(std::fabs(hz - 1000.0) <= 250.0);
}

MODEL_TEST(acq_capture_rules) {
  AcqConfig c;
  c.code_len = 342;
  c.resample_rate = 0xE6666666u;
  c.num_bins = 1;
  c.coh_len = 10;
  c.ncoh = 3;
  CHECK_EQ(acq_run_captures(c), 12);

  // Output samples of a noise-free line
  AcqResampler resampler;
  std::vector<AcqResampler::Output> outputs;
  for (uint64_t n = 0; n < 300000; ++n) {
    AcqResampler::Output out = resampler.step(n, Sample{}, c);
    if (out.valid) outputs.push_back(out);
  }

  // First capture from the first index-0 output sample that opens at or after the frame
  uint64_t command = 5000;
  std::vector<AcqCapture> captures = acq_take_captures(c, outputs, command);
  CHECK_EQ(captures.size(), size_t(12));
  if (captures.size() != 12) return;
  uint64_t expected = 0;
  for (const AcqResampler::Output& out : outputs) {
    if (out.index == 0 && out.first_count >= command) {
      expected = out.first_count;
      break;
    }
  }
  CHECK_EQ(captures[0].count, expected);
  CHECK(expected >= command);

  // Later captures on the first index-0 sample at least the gap after the previous one's last frame
  for (size_t k = 1; k < captures.size(); ++k) {
    uint64_t earliest = captures[k - 1].last + kAcqCaptureGap;
    uint64_t want = 0;
    for (const AcqResampler::Output& out : outputs) {
      if (out.index == 0 && out.first_count >= earliest) {
        want = out.first_count;
        break;
      }
    }
    CHECK_EQ(captures[k].count, want);
    CHECK_EQ(captures[k].samples.size(), size_t(13680));
  }
}

MODEL_TEST(acq_boc_step_rule) {
  // Check one capture for the run: passes times bins plus the two refinement replays
  AcqConfig c;
  c.code_len = 511;
  c.num_bins = 3;
  c.coh_len = 10;
  c.ncoh = 2;
  CHECK_EQ(acq_boc_step_replays(c), 5);
  CHECK_EQ(acq_boc_step_frame(c, 41000), uint64_t(41000 + 20480));

  // Check two passes of a 1,023-chip code
  c.code_len = 1023;
  c.coh_len = 1;
  c.ncoh = 10;
  c.num_bins = 41;
  CHECK_EQ(acq_boc_step_replays(c), 2 * 41 + 2);

  // Check captures of their own per (pass, bin): one replay of the last capture
  c.code_len = 342;
  c.num_bins = 1;
  c.coh_len = 10;
  c.ncoh = 3;
  CHECK_EQ(acq_boc_step_replays(c), 1);
  CHECK_EQ(acq_boc_step_frame(c, 100), uint64_t(100 + 4096));
}

MODEL_TEST(acq_restart_watch) {
  // A frame of count 0 after another frame of the search is a restart
  AcqRestartWatch watch;
  watch.start();
  for (uint64_t n = 700; n < 705; ++n) watch.frame(n, n);
  CHECK(!watch.restart());
  watch.frame(0, 705);
  watch.frame(1, 706);
  watch.frame(0, 900);
  CHECK(watch.restart());
  CHECK_EQ(watch.arrival(), uint64_t(705));

  // A search started while the time base is stopped sees count 0 first, which is no restart
  watch.start();
  CHECK(!watch.restart());
  for (uint64_t n = 0; n < 5; ++n) watch.frame(n, 1000 + n);
  CHECK(!watch.restart());

  // No hand-off after a restart, whatever HO_EN and DETECT say
  CHECK(handoff_runs(true, true, false));
  CHECK(!handoff_runs(true, true, true));
  CHECK(!handoff_runs(false, true, false));
  CHECK(!handoff_runs(true, false, false));
}

MODEL_TEST(acq_captures_across_restart) {
  AcqConfig c;
  c.code_len = 342;
  c.resample_rate = 0xE6666666u;
  c.num_bins = 1;
  c.coh_len = 10;
  c.ncoh = 3;

  // One sample sequence, fed once with an unbroken count and once with the count restarted at frame 30,000
  const uint64_t restart = 30000;
  const uint64_t command = 5000;
  AcqResampler plain;
  AcqResampler broken;
  std::vector<AcqResampler::Output> plain_outputs;
  std::vector<AcqResampler::Output> broken_outputs;
  for (uint64_t n = 0; n < 300000; ++n) {
    Sample s;
    uint64_t hash = n * 0x9E3779B97F4A7C15ull;
    s.i = static_cast<int8_t>(int((hash >> 40) % 7) - 3);
    s.q = static_cast<int8_t>(int((hash >> 50) % 7) - 3);
    AcqResampler::Output a = plain.step(n, s, c);
    AcqResampler::Output b = broken.step(n < restart ? n : n - restart, n, s, c);
    if (a.valid) plain_outputs.push_back(a);
    if (b.valid) broken_outputs.push_back(b);
  }
  std::vector<AcqCapture> want = acq_take_captures(c, plain_outputs, command);
  std::vector<AcqCapture> got = acq_take_captures(c, broken_outputs, command);
  CHECK_EQ(want.size(), size_t(12));
  CHECK_EQ(got.size(), want.size());
  if (got.size() != want.size()) return;

  // The gaps are counted in arrivals, so every capture takes the same samples; only counts of the new run move
  int spanning = 0;
  for (size_t k = 0; k < got.size(); ++k) {
    CHECK_EQ(got[k].first_arrival, want[k].count);
    CHECK_EQ(got[k].last_arrival, want[k].last);
    CHECK_EQ(got[k].frac, want[k].frac);
    CHECK_EQ(got[k].count, want[k].count < restart ? want[k].count : want[k].count - restart);
    bool same = got[k].samples.size() == want[k].samples.size();
    for (size_t j = 0; same && j < got[k].samples.size(); ++j) {
      same = got[k].samples[j].i == want[k].samples[j].i && got[k].samples[j].q == want[k].samples[j].q;
    }
    CHECK(same);
    if (want[k].count < restart && want[k].last >= restart) spanning++;
  }

  // The restart falls inside one capture or one gap, and later captures open at new-run counts
  CHECK(spanning <= 1);
  CHECK(got.back().count < got.back().first_arrival);
}

MODEL_TEST(acq_empty_grid_no_detect) {
  // Every snapshot sample zero: every N and the floor are 0, which the threshold alone would pass
  AcqConfig c;
  c.code_len = 511;
  c.lfsr[0] = LfsrConfig{0x110, 9, 0x1FF, 0, 0};
  c.lfsr[1] = LfsrConfig{0, 1, 0, 0, 0};
  c.num_bins = 3;
  c.coh_len = 1;
  c.ncoh = 2;
  c.thresh = 2 << 4;
  AcqCapture capture;
  capture.samples.assign(size_t(c.periods_per_capture() * c.coherent_samples()), AcqSample{});
  AcqResult result = acq_search(c, capture, nullptr);
  CHECK(!result.peaks.empty());
  if (result.peaks.empty()) return;
  CHECK_EQ(result.peaks[0].mag, 0u);
  CHECK_EQ(result.floor, 0u);
  CHECK(!result.detect);

  // One nonzero sample gives energy, and a threshold of 0 then detects
  capture.samples[7].i = 1;
  c.thresh = 0;
  result = acq_search(c, capture, nullptr);
  CHECK(result.peaks[0].mag > 0);
  CHECK(result.detect);
}

MODEL_TEST(acq_replica_bits_above_stages) {
  // Taps and INIT bits above nine stages, with INIT & taps odd there, leave the replica alone
  AcqConfig clean;
  clean.code_len = 511;
  clean.lfsr[0] = LfsrConfig{0x110, 9, 0x1FF, 0, 0};
  clean.lfsr[1] = LfsrConfig{0x1, 1, 0x1, 0, 0};
  AcqConfig upper = clean;
  upper.lfsr[0].taps = 0x2B10;
  upper.lfsr[0].init = 0x07FF;
  upper.lfsr[1].taps = 0x1293;
  upper.lfsr[1].init = 0x2481;
  std::vector<int8_t> want = acq_replica(clean, nullptr);
  std::vector<int8_t> got = acq_replica(upper, nullptr);
  CHECK(got == want);

  // The one-stage LFSR holds 1, so the hand-off state of any chip after chip 0 is 1
  for (int chip : {1, 2, 200, 510}) CHECK_EQ(int(lfsr_state_at(upper.lfsr[1], 511, chip)), 1);
}
