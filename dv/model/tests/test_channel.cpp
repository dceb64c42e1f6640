// Channel tests

#include <cmath>
#include <cstdlib>

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;

namespace {

struct Run {
  std::vector<Dump> dumps;
  std::vector<double> magnitude_sums;  // sum of |y| over each integration
};

// Correlate a noise-free satellite through a DC-free front end
Run correlate(SignalGenerator& gen, Channel& ch, uint64_t samples) {
  FrontEnd fe(0);
  fe.write_reg(0x00, 16u << 8);
  Run run;
  double sum = 0;
  for (uint64_t n = 0; n < samples; ++n) {
    std::array<RawSample, kNumBands> raw = gen.next();
    Sample s = fe.process(raw[0], true, n);
    bool correlates = ch.state() == ChannelState::kActive ||
                      (ch.state() == ChannelState::kWaiting && n == ch.start_sample());
    if (correlates) {
      int y_i, y_q;
      mix(s, ch.theta(), &y_i, &y_q);
      sum += std::hypot(double(y_i), double(y_q));
    }
    Channel::Result r = ch.step(n, s, false);
    if (r.dumped) {
      run.dumps.push_back(r.dump);
      run.magnitude_sums.push_back(sum);
      sum = 0;
    }
  }
  return run;
}

double magnitude(const Dump& d, int tap) { return std::hypot(double(d.corr[tap][0]), double(d.corr[tap][1])); }

Descriptor fast_lfsr_descriptor() {
  Descriptor d;
  d.start = lfsr_start_group(ca_lfsr_config(3, 0), kCaLength, 100, 0x40000000u, 0, 0);
  d.update.carr_rate = 0x01000000;
  d.update.code_rate = 0x40000000u;
  d.update.int_len = 1;
  d.update.spacing = 2;
  return d;
}

}  // namespace

MODEL_TEST(carrier_table_and_mixer_bound) {
  int largest = 0;
  for (int p = 0; p < 8; ++p) {
    uint32_t theta = uint32_t(p) << 29;
    double angle = (p + 0.5) * M_PI / 4;
    CHECK_EQ(carrier_cos(theta), int(std::lround(2 * std::cos(angle))));
    CHECK_EQ(carrier_sin(theta), int(std::lround(2 * std::sin(angle))));
    CHECK_EQ(carrier_cos(theta | 0x1FFFFFFFu), carrier_cos(theta));
    for (int i = -3; i <= 3; ++i) {
      for (int q = -3; q <= 3; ++q) {
        Sample s;
        s.i = static_cast<int8_t>(i);
        s.q = static_cast<int8_t>(q);
        int y_i, y_q;
        mix(s, theta, &y_i, &y_q);
        CHECK(std::abs(y_i) <= 9 && std::abs(y_q) <= 9);
        CHECK_EQ(y_i, i * carrier_cos(theta) + q * carrier_sin(theta));
        CHECK_EQ(y_q, q * carrier_cos(theta) - i * carrier_sin(theta));
        largest = std::max({largest, std::abs(y_i), std::abs(y_q)});
      }
    }
  }
  CHECK_EQ(largest, 9);
  CHECK(9 * 800000 < (1 << 23));
}

MODEL_TEST(saturation_rule) {
  bool flag = false;
  CHECK_EQ(saturating_add(100, 5, &flag), 105);
  CHECK(!flag);
  CHECK_EQ(saturating_add(kAccMax - 3, 9, &flag), kAccMax);
  CHECK(flag);
  flag = false;
  CHECK_EQ(saturating_add(kAccMin + 2, -9, &flag), kAccMin);
  CHECK(flag);

  // A one-chip code whose epoch lasts a million samples saturates prompt I
  CodeMemory mem;
  Descriptor d;
  d.start.code_memory = true;
  d.start.code_len = 1;
  d.update.code_rate = 4295;
  d.update.int_len = 1;
  d.update.spacing = 1;
  Channel ch(0, &mem);
  ch.start(d, 0);
  Sample s;
  s.i = 3;
  s.q = 3;
  std::vector<Dump> dumps;
  for (uint64_t n = 0; n < 2100000 && dumps.size() < 2; ++n) {
    Channel::Result r = ch.step(n, s, false);
    if (r.dumped) dumps.push_back(r.dump);
  }
  CHECK_EQ(dumps.size(), size_t(2));
  if (dumps.size() == 2) {
    uint64_t first_len = dumps[0].count + 1;
    CHECK(first_len > 932068);
    CHECK(dumps[0].saturated);
    CHECK_EQ(dumps[0].corr[2][0], kAccMax);
    CHECK_EQ(dumps[0].corr[2][1], int32_t(3 * first_len));
    CHECK(dumps[1].saturated);
  }

  // The flag clears with the accumulators
  Channel short_ch(0, &mem);
  d.update.code_rate = 0x10000000u;
  short_ch.start(d, 0);
  for (uint64_t n = 0; n < 64; ++n) {
    Channel::Result r = short_ch.step(n, s, false);
    if (r.dumped) {
      CHECK(!r.dump.saturated);
      CHECK_EQ(r.dump.corr[2][0], 9 * 16);
    }
  }
}

MODEL_TEST(tap_chip_selection) {
  Descriptor d = fast_lfsr_descriptor();
  d.start.start_frac = 0x80000000u;
  d.update.code_rate = kMaxCodeRate;
  d.update.spacing = 40;
  d.start.boc = true;
  Channel ch(0);
  ch.start(d, 0);
  ch.step(0, Sample(), false);
  for (int t = 0; t < kNumTaps; ++t) {
    long double s = ch.frac() / 4294967296.0L + (2 - t) * 40.0L * ch.code_rate() / 4294967296.0L;
    int offset = static_cast<int>(std::floor(s));
    int boc = (s - std::floor(s)) >= 0.5L ? 1 : 0;
    CHECK_EQ(ch.tap_chip_offset(t), offset);
    CHECK_EQ(ch.replica_bit(t), ch.history_chip(offset) ^ boc);
  }
  CHECK(ch.tap_chip_offset(0) <= kCodeLead);
  CHECK(ch.tap_chip_offset(4) >= -kCodeLead);

  // Widest spacing at the highest rate reaches both ends of the history
  Channel edge(0);
  d.start.start_frac = 0xFFFFFFFFu;
  edge.start(d, 0);
  edge.step(0, Sample(), false);
  CHECK_EQ(edge.tap_chip_offset(0), 21);
  Channel low(0);
  d.start.start_frac = 0;
  low.start(d, 0);
  low.step(0, Sample(), false);
  CHECK_EQ(low.tap_chip_offset(4), -21);
}

MODEL_TEST(channel_correlates_generated_satellite) {
  GeneratorConfig cfg;
  cfg.noise = false;
  cfg.noise_free_amplitude = 1.5;
  SatelliteConfig sat;
  sat.id = 5;
  sat.doppler_hz = 1250;
  sat.code_phase_chips = 300.3;
  sat.carrier_phase_cycles = 0.1;
  SignalGenerator gen(cfg);
  gen.add_satellite(sat);
  Descriptor d = gen.descriptor_for(0, 1000);
  CHECK_EQ(d.update.spacing, 20);
  Channel ch(0);
  ch.start(d, 1000);
  Run run = correlate(gen, ch, 1000 + 3 * 40000);
  CHECK_EQ(run.dumps.size(), size_t(3));
  if (run.dumps.size() < 3) return;

  // Truth: the dump sample is the last of a code period
  for (const Dump& dump : run.dumps) {
    CHECK_EQ(gen.code_phase(0, dump.count).chip, 1022);
    CHECK_EQ(gen.code_phase(0, dump.count + 1).chip, 0);
  }
  uint64_t length = run.dumps[2].count - run.dumps[1].count;
  CHECK(length == 39999 || length == 40000);

  // Prompt power near the coherent maximum, early and late balanced
  const Dump& full = run.dumps[1];
  double prompt = magnitude(full, 2);
  double early = magnitude(full, 1);
  double late = magnitude(full, 3);
  std::printf("    prompt %.0f of %.0f, early %.0f, late %.0f, very early %.0f\n", prompt,
              run.magnitude_sums[1], early, late, magnitude(full, 0));
  CHECK(prompt > 0.9 * run.magnitude_sums[1]);
  CHECK(std::fabs(early - late) < 0.03 * prompt);
  CHECK(early > 0.4 * prompt && early < 0.6 * prompt);
  CHECK(magnitude(full, 0) < 0.1 * prompt);
  CHECK(!full.saturated);

  // Five chips off, the prompt has no power
  SignalGenerator gen2(cfg);
  gen2.add_satellite(sat);
  Descriptor off = gen2.descriptor_for(0, 1000);
  off.start = lfsr_start_group(ca_lfsr_config(5, 0), kCaLength, (off.start.start_chip + 5) % kCaLength,
                               off.start.start_frac, off.start.start_phase, 1000);
  Channel ch2(0);
  ch2.start(off, 1000);
  Run run2 = correlate(gen2, ch2, 1000 + 3 * 40000);
  CHECK(run2.dumps.size() >= 2);
  if (run2.dumps.size() >= 2) CHECK(magnitude(run2.dumps[1], 2) < 0.1 * run2.magnitude_sums[1]);

  // A prompt a quarter chip behind the signal puts the early tap closer
  SignalGenerator gen3(cfg);
  gen3.add_satellite(sat);
  Descriptor behind = gen3.descriptor_for(0, 1000);
  uint32_t quarter = 0x40000000u;
  int chip = behind.start.start_chip;
  if (behind.start.start_frac < quarter) chip = (chip + kCaLength - 1) % kCaLength;
  behind.start = lfsr_start_group(ca_lfsr_config(5, 0), kCaLength, chip, behind.start.start_frac - quarter,
                                  behind.start.start_phase, 1000);
  Channel ch3(0);
  ch3.start(behind, 1000);
  Run run3 = correlate(gen3, ch3, 1000 + 3 * 40000);
  CHECK(run3.dumps.size() >= 2);
  if (run3.dumps.size() >= 2) {
    const Dump& q = run3.dumps[1];
    std::printf("    quarter chip behind: early %.0f, prompt %.0f, late %.0f\n", magnitude(q, 1), magnitude(q, 2),
                magnitude(q, 3));
    CHECK(magnitude(q, 1) > 2.5 * magnitude(q, 3));
    CHECK_NEAR(magnitude(q, 2) / run3.magnitude_sums[1], 0.75, 0.06);
  }
}

MODEL_TEST(commit_timing_at_boundary) {
  Descriptor d = fast_lfsr_descriptor();
  Channel ch(0);
  ch.start(d, 0);
  UpdateGroup u = d.update;
  u.load_carr = true;
  u.carr_rate = 0x02000000;
  u.int_len = 2;
  u.spacing = 3;
  ch.arm(u, 0);
  std::vector<Dump> dumps;
  std::vector<uint32_t> theta;
  uint64_t boundary = 0;
  for (uint64_t n = 0; n < 30000 && dumps.size() < 3; ++n) {
    theta.push_back(ch.theta());
    Channel::Result r = ch.step(n, Sample(), false);
    if (r.dumped) {
      dumps.push_back(r.dump);
      if (r.commit) boundary = n;
    }
  }
  CHECK_EQ(dumps.size(), size_t(3));
  CHECK_EQ(boundary, dumps[0].count);
  CHECK_EQ(dumps[0].int_len, 1);
  CHECK_EQ(dumps[0].carr_gen, 1);
  CHECK_EQ(dumps[1].carr_gen, 2);
  CHECK_EQ(dumps[1].code_gen, 1);
  CHECK_EQ(dumps[1].int_len, 2);
  CHECK_EQ(dumps[1].count - dumps[0].count, uint64_t(2 * 4092));

  // The advance that produced the boundary used the old rate
  uint64_t b = boundary;
  CHECK_EQ(theta[b + 1] - theta[b], 0x01000000u);
  CHECK_EQ(theta[b + 2] - theta[b + 1], 0x02000000u);

  // An arm after the boundary frame waits for the next one
  Channel late(0);
  late.start(d, 0);
  late.arm(u, dumps[0].count + 1);
  int commits = 0;
  uint64_t commit_at = 0;
  for (uint64_t n = 0; n < 9000; ++n) {
    Channel::Result r = late.step(n, Sample(), false);
    if (r.commit) {
      ++commits;
      commit_at = n;
    }
  }
  CHECK_EQ(commits, 1);
  CHECK_EQ(commit_at, dumps[0].count + 4092);
}

MODEL_TEST(update_merge_timing_and_generations) {
  Descriptor d = fast_lfsr_descriptor();
  Channel ch(0);
  ch.start(d, 0);
  Update u;
  u.carr_apply = true;
  u.carr_rate = 0x00400000;
  u.carr_gen = 1;
  u.code_apply = true;
  u.code_rate = 0x30000000u;
  u.code_gen = 1;
  u.lock.phase = true;
  u.cn0 = 0x2A00;
  ch.post_update(u, 500);

  Update stale = u;
  stale.carr_gen = 0;
  stale.code_gen = 7;
  stale.carr_rate = 0x7FFFFFFF;
  stale.code_rate = 0x01000000u;
  stale.lock.phase = false;
  stale.lock.code = true;
  stale.cn0 = 0x1000;
  ch.post_update(stale, 700);

  std::vector<uint32_t> theta;
  std::vector<uint32_t> frac;
  int taps_at_merge = 0;
  for (uint64_t n = 0; n < 800; ++n) {
    theta.push_back(ch.theta());
    frac.push_back(ch.frac());
    Channel::Result r = ch.step(n, Sample(), false);
    if (n == 500) {
      CHECK(r.merged);
      CHECK(ch.lock().phase);
      CHECK_EQ(ch.cn0(), 0x2A00);
      taps_at_merge = 1;
    }
    if (n == 700) {
      CHECK(r.merged);
      CHECK_EQ(ch.carr_rate(), 0x00400000);
      CHECK_EQ(ch.code_rate(), 0x30000000u);
      CHECK(ch.lock().code);
      CHECK(!ch.lock().phase);
      CHECK_EQ(ch.cn0(), 0x1000);
    }
  }
  CHECK_EQ(taps_at_merge, 1);
  CHECK_EQ(theta[500] - theta[499], 0x01000000u);
  CHECK_EQ(theta[501] - theta[500], 0x00400000u);
  CHECK_EQ(frac[501] - frac[500], 0x30000000u);
  CHECK_EQ(frac[500] - frac[499], 0x40000000u);
}

MODEL_TEST(stop_discards_partial_integration) {
  Descriptor d = fast_lfsr_descriptor();
  Channel ch(0);
  ch.start(d, 0);
  UpdateGroup u = d.update;
  ch.arm(u, 0);
  Sample s;
  s.i = 1;
  int dumps = 0;
  for (uint64_t n = 0; n < 3000; ++n) dumps += ch.step(n, s, false).dumped;
  ch.stop();
  CHECK(!ch.armed());
  for (uint64_t n = 3000; n < 10000; ++n) {
    Channel::Result r = ch.step(n, s, n == 5000);
    CHECK(!r.correlated);
    CHECK(!r.measured);
    dumps += r.dumped;
  }
  CHECK_EQ(dumps, 0);
  CHECK(ch.state() == ChannelState::kIdle);
}

MODEL_TEST(carrier_cycle_count) {
  Descriptor d = fast_lfsr_descriptor();
  d.start.start_phase = 0xF0000000u;
  d.update.carr_rate = 0x20000000;
  Channel up(0);
  up.start(d, 0);
  for (uint64_t n = 0; n < 3; ++n) up.step(n, Sample(), false);
  CHECK_EQ(up.carr_cycles(), 1);
  CHECK_EQ(up.theta(), 0x50000000u);

  d.start.start_phase = 0x10000000u;
  d.update.carr_rate = -0x20000000;
  Channel down(0);
  down.start(d, 0);
  for (uint64_t n = 0; n < 3; ++n) down.step(n, Sample(), false);
  CHECK_EQ(down.carr_cycles(), -1);
  CHECK_EQ(down.theta(), 0xB0000000u);
}

MODEL_TEST(channel_tracks_boc_memory_code_with_secondary) {
  GeneratorConfig cfg;
  cfg.noise = false;
  cfg.noise_free_amplitude = 1.5;
  SatelliteConfig sat;
  sat.kind = CodeKind::kMemory;
  sat.band = 1;
  sat.code_len = 10230;
  sat.chip_rate = 10.23e6;
  sat.memory_seed = 77;
  sat.boc = true;
  sat.secondary = {0, 0, 0, 0, 1, 1, 0, 1, 0, 1};
  sat.doppler_hz = 700;
  sat.code_phase_chips = 4321.7;
  SignalGenerator gen(cfg);
  gen.add_satellite(sat);
  CodeMemory mem;
  gen.load_code_memory(0, &mem, 12, 3);
  Descriptor d = gen.descriptor_for(0, 500, 12, 3);
  d.update.spacing = 1;
  CHECK_EQ(d.start.sec_len, 10);
  Channel ch(0, &mem);
  ch.start(d, 500);

  FrontEnd fe(1);
  fe.write_reg(0x00, 16u << 8);
  std::vector<Dump> dumps;
  std::vector<double> sums;
  double sum = 0;
  for (uint64_t n = 0; n < 500 + 5 * 40000; ++n) {
    std::array<RawSample, kNumBands> raw = gen.next();
    Sample s = fe.process(raw[1], true, n);
    bool correlates = ch.state() == ChannelState::kActive || n == ch.start_sample();
    if (correlates) {
      int y_i, y_q;
      mix(s, ch.theta(), &y_i, &y_q);
      sum += std::hypot(double(y_i), double(y_q));
    }
    Channel::Result r = ch.step(n, s, false);
    if (r.dumped) {
      dumps.push_back(r.dump);
      sums.push_back(sum);
      sum = 0;
      CHECK_EQ(gen.code_phase(0, n).chip, 10229);
    }
  }
  CHECK(dumps.size() >= 4);
  for (size_t k = 1; k < dumps.size(); ++k) {
    double prompt = magnitude(dumps[k], 2);
    CHECK(prompt > 0.85 * sums[k]);
    CHECK(std::fabs(magnitude(dumps[k], 1) - magnitude(dumps[k], 3)) < 0.05 * prompt);
    if (k == 1) {
      std::printf("    BOC prompt %.0f of %.0f, early %.0f, late %.0f, sec index %d\n", prompt, sums[k],
                  magnitude(dumps[k], 1), magnitude(dumps[k], 3), ch.sec_index());
    }
  }

  // The replica wipes the secondary code off, so the prompt keeps its sign
  // across the periods where the secondary bit changes
  int flips = 0;
  for (size_t k = 1; k + 1 < dumps.size(); ++k) {
    SignalGenerator::CodePhase p = gen.code_phase(0, dumps[k].count);
    SignalGenerator::CodePhase q = gen.code_phase(0, dumps[k + 1].count);
    flips += sat.secondary[p.periods % 10] != sat.secondary[q.periods % 10];
    double dot = double(dumps[k].corr[2][0]) * dumps[k + 1].corr[2][0] +
                 double(dumps[k].corr[2][1]) * dumps[k + 1].corr[2][1];
    CHECK(dot > 0);
  }
  CHECK(flips >= 1);
}
