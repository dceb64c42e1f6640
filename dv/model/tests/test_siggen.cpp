// Signal generator tests

#include <cmath>

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;

MODEL_TEST(generator_doppler_and_truth) {
  GeneratorConfig cfg;
  cfg.noise = false;
  cfg.noise_free_amplitude = 1.0;
  cfg.if_hz = {{1000.0, -500.0}};
  SatelliteConfig l1;
  l1.id = 3;
  l1.doppler_hz = 3000;
  l1.code_phase_chips = 10.25;
  SatelliteConfig l5;
  l5.kind = CodeKind::kMemory;
  l5.band = 1;
  l5.code_len = 10230;
  l5.chip_rate = 10.23e6;
  l5.memory_seed = 4;
  l5.doppler_hz = 3000 * kCarrierL5 / kCarrierL1;
  l5.boc = true;
  SignalGenerator gen(cfg);
  gen.add_satellite(l1);
  gen.add_satellite(l5);

  // Code Doppler is carrier Doppler times chip rate over carrier frequency
  CHECK_NEAR(gen.chip_rate_hz(0) - 1.023e6, 3000 * 1.023e6 / kCarrierL1, 1e-6);
  CHECK_NEAR(gen.chip_rate_hz(1) - 10.23e6, 3000 * 10.23e6 / kCarrierL1, 1e-6);
  CHECK_NEAR(gen.carrier_hz(0), 4000.0, 1e-9);
  CHECK_EQ(gen.code_rate_word(0), uint32_t(std::llround(gen.chip_rate_hz(0) / kSampleRate * 4294967296.0)));
  CHECK_EQ(gen.carrier_rate_word(0), uint32_t(std::llround(4000.0 / kSampleRate * 4294967296.0)));

  SignalGenerator::CodePhase p = gen.code_phase(0, 40000);
  double chips = 10.25 + 40000 * gen.chip_rate_hz(0) / kSampleRate;
  CHECK_EQ(p.chip, int64_t(std::floor(chips)) % 1023);
  CHECK_NEAR(p.fraction, chips - std::floor(chips), 1e-9);
  CHECK_NEAR(gen.carrier_phase(0, 40000), 40000 * 4000.0 / kSampleRate, 1e-12);

  // Raw samples follow the truth with the chip sign and the BOC half-chip sign
  for (uint64_t n = 0; n < 3000; ++n) {
    std::array<RawSample, kNumBands> raw = gen.next();
    for (int k = 0; k < 2; ++k) {
      SignalGenerator::CodePhase cp = gen.code_phase(k, n);
      int bit = gen.chip_value(k, cp.chip, cp.periods);
      if (k == 1 && cp.fraction >= 0.5) bit ^= 1;
      double angle = 2 * M_PI * gen.carrier_phase(k, n);
      double a = (bit ? -1.0 : 1.0) * cfg.scale;
      CHECK_EQ(int(raw[k].i), int(std::lround(a * std::cos(angle))));
      CHECK_EQ(int(raw[k].q), int(std::lround(a * std::sin(angle))));
    }
  }
}

MODEL_TEST(generator_noise_and_interference) {
  GeneratorConfig cfg;
  cfg.seed = 8;
  cfg.scale = 2.0;
  SignalGenerator quiet(cfg);
  SignalGenerator jammed(cfg);
  jammed.add_cw(CwTone{0, 2.3e6, 6.0});
  PulseConfig pulse;
  pulse.band = 1;
  pulse.period_samples = 1000;
  pulse.duty = 0.05;
  pulse.power_db = 20;
  jammed.add_pulse(pulse);
  CHECK(jammed.pulse_active(1, 2049));
  CHECK(!jammed.pulse_active(1, 2050));
  CHECK(!jammed.pulse_active(0, 2000));

  double quiet_power = 0;
  double cw_power = 0;
  double pulse_power = 0;
  double gap_power = 0;
  int pulses = 0;
  for (uint64_t n = 0; n < 100000; ++n) {
    std::array<RawSample, kNumBands> q = quiet.next();
    std::array<RawSample, kNumBands> j = jammed.next();
    quiet_power += q[0].i * q[0].i + q[0].q * q[0].q;
    cw_power += j[0].i * j[0].i + j[0].q * j[0].q;
    double p1 = j[1].i * j[1].i + j[1].q * j[1].q;
    if (jammed.pulse_active(1, n)) {
      pulse_power += p1;
      ++pulses;
    } else {
      gap_power += p1;
    }
  }
  quiet_power /= 100000;
  cw_power /= 100000;
  pulse_power /= pulses;
  gap_power /= 100000 - pulses;
  std::printf("    noise %.2f, with CW %.2f, in pulses %.2f, between %.2f (LSB^2)\n", quiet_power, cw_power,
              pulse_power, gap_power);
  CHECK_NEAR(quiet_power, 2 * 4.0 + 2 / 12.0, 0.3);
  CHECK(cw_power > 2.0 * quiet_power);
  CHECK(pulse_power > 5.0 * gap_power);
  CHECK_EQ(pulses, 5000);
}
