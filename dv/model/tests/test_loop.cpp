// Loop engine tests

#include <cmath>
#include <random>

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;

namespace {

Dump prompt_dump(double i, double q, double el_ratio = 1.0) {
  Dump d;
  d.channel = 7;
  d.int_len = 1;
  d.carr_rate = 134218;
  d.code_rate = 0x01A30000u;
  d.carr_gen = 1;
  d.code_gen = 1;
  d.corr[2] = {int32_t(std::lround(i)), int32_t(std::lround(q))};
  d.corr[1] = {int32_t(std::lround(0.5 * i * el_ratio)), int32_t(std::lround(0.5 * q * el_ratio))};
  d.corr[3] = {int32_t(std::lround(0.5 * i)), int32_t(std::lround(0.5 * q))};
  d.corr[0] = {1, 0};
  d.corr[4] = {0, 1};
  d.loop.pll_k1 = 0x0800 | 2000;
  d.loop.pll_k2 = 0x2000 | 1500;
  d.loop.pll_k3 = 0x5000 | 1000;
  d.loop.fll_k1 = 0x2000 | 600;
  d.loop.fll_k2 = 0x6000 | 500;
  d.loop.dll_k1 = 0x3000 | 1200;
  d.loop.dll_k2 = 0x7000 | 400;
  d.loop.aid_ratio = 2723;
  d.loop.pli_thresh = 2000;
  d.loop.fli_thresh = 2000;
  d.loop.cn0_on = 35 * 256;
  d.loop.cn0_off = 30 * 256;
  d.loop.cn0_window = 20;
  d.loop.lock_count = 3;
  return d;
}

}  // namespace

MODEL_TEST(cordic_tables_and_accuracy) {
  // Angle table from its definition
  CordicResult unit = cordic_vector(30000, 0, true);
  CHECK_NEAR(unit.angle, 0, 2);
  int64_t total = 0;
  for (int i = 0; i < 16; ++i) total += std::llround(std::ldexp(1.0, 18) * std::atan(std::ldexp(1.0, -i)) / (2 * M_PI));
  CordicResult diag = cordic_vector(1000, 1000, true);
  CHECK_NEAR(diag.angle, 8192, 3);
  CHECK(total > 0);

  // Angles and magnitudes over the circle
  double worst_angle = 0;
  double worst_gain = 0;
  for (int k = 0; k < 360; k += 7) {
    double a = k * M_PI / 180.0;
    int32_t x = static_cast<int32_t>(std::lround(30000 * std::cos(a)));
    int32_t y = static_cast<int32_t>(std::lround(30000 * std::sin(a)));
    CordicResult four = cordic_vector(x, y, true);
    double expect = std::atan2(double(y), double(x)) / (2 * M_PI) * 65536.0;
    if (expect >= 32768) expect -= 65536;
    double err = std::fabs(four.angle - expect);
    if (err > 32768) err = 65536 - err;
    worst_angle = std::max(worst_angle, err);
    worst_gain = std::max(worst_gain, std::fabs(four.magnitude / std::hypot(double(x), double(y)) - 1.6468));
    CordicResult two = cordic_vector(x, y, false);
    double expect_two = x == 0 ? 0 : std::atan(double(y) / x) / (2 * M_PI) * 65536.0;
    if (x != 0) CHECK_NEAR(two.angle, expect_two, 3);
    CHECK(two.angle >= -16384 && two.angle <= 16384);
  }
  std::printf("    worst angle error %.2f units, worst gain error %.5f\n", worst_angle, worst_gain);
  CHECK(worst_angle <= 3);
  CHECK(worst_gain < 0.002);
  CHECK_EQ(cordic_vector(0, 0, true).angle, 0);
  CHECK(std::abs(cordic_vector(-30000, 0, true).angle) >= 32765);
  CHECK_NEAR(cordic_vector(-30000, 0, false).angle, 0, 2);

  // Linear vectoring
  CHECK_NEAR(cordic_linear(1000, 500), 32768, 4);
  CHECK_NEAR(cordic_linear(200000, -150000), -49152, 4);
}

MODEL_TEST(loop_log_and_tables) {
  // Six fraction bits truncate, so LOG is below the true value by at most 2560 log10(65 / 64)
  for (uint64_t v = 1; v < (1u << 24); v = v * 3 + 1) {
    double exact = 2560.0 * std::log10(double(v));
    CHECK(loop_log(v) <= exact + 0.5);
    CHECK(loop_log(v) >= exact - 2560.0 * std::log10(65.0 / 64.0) - 0.5);
  }
  CHECK_EQ(loop_log(65), loop_log(64) + 17);
  CHECK_EQ(loop_log(1), 0);
  CHECK_EQ(loop_log(2), 771);
  CHECK_EQ(loop_cn0_offset(1), 7680);
  CHECK_EQ(loop_cn0_offset(0), 7680);
  CHECK_EQ(loop_cn0_offset(20), 4349);
  CHECK_EQ(loop_gain(0x1000 | 100, 1600), 1600 * 100 / 32);
  CHECK_EQ(loop_gain(0x0000 | 3, -5), -1);
}

MODEL_TEST(loop_first_dump_reseeds_from_rates) {
  LoopEngine engine;
  LoopDouble reference;
  Dump d = prompt_dump(20000, 0);
  LoopOutput out = engine.process(d);
  CHECK_EQ(out.record.phase_disc, 0);
  CHECK_EQ(out.record.freq_disc, 0);
  // Equal early and late leave the linear CORDIC's residual z = 2, so CD = 1
  CHECK_EQ(out.record.code_disc, 1);
  CHECK(out.update.carr_apply && out.update.code_apply);
  CHECK_EQ(out.update.carr_rate, d.carr_rate);
  CHECK_EQ(out.update.code_rate, d.code_rate);
  CHECK_EQ(out.update.carr_gen, 1);
  CHECK(engine.state(7).valid);
  CHECK(engine.state(7).hvalid);
  LoopDoubleOutput ref = reference.process(d);
  CHECK_NEAR(ref.carr_rate * 4294967296.0, d.carr_rate, 1e-6);

  // Firmware mode carries the dump's rates with apply clear
  Dump fw = prompt_dump(20000, 3000);
  fw.carr_mode = true;
  fw.code_mode = true;
  fw.carr_rate = 999;
  fw.code_rate = 12345;
  LoopOutput out_fw = engine.process(fw);
  CHECK(!out_fw.update.carr_apply && !out_fw.update.code_apply);
  CHECK_EQ(out_fw.record.carr_rate, 999);
  CHECK_EQ(out_fw.record.code_rate, 12345u);
  CHECK(out_fw.record.phase_disc != 0);
}

MODEL_TEST(loop_zero_power_rule) {
  LoopEngine engine;
  Dump d = prompt_dump(20000, 0);
  for (int k = 0; k < 25; ++k) engine.process(d);
  LoopState before = engine.state(7);
  CHECK(before.lock.phase);
  CHECK(before.cn0 > 0);

  Dump zero = d;
  for (auto& tap : zero.corr) tap = {0, 0};
  zero.carr_rate = 111111;
  zero.code_rate = 222222;
  LoopOutput out = engine.process(zero);
  CHECK(out.record.zero_power);
  CHECK_EQ(out.record.phase_disc, 0);
  CHECK_EQ(out.record.freq_disc, 0);
  CHECK_EQ(out.record.code_disc, 0);
  CHECK(!out.update.carr_apply && !out.update.code_apply);
  CHECK_EQ(out.update.carr_rate, 111111);
  CHECK_EQ(out.update.code_rate, 222222u);
  CHECK(!out.update.lock.phase && !out.update.lock.freq && !out.update.lock.code);
  CHECK_EQ(out.update.cn0, before.cn0);
  LoopState after = engine.state(7);
  CHECK_EQ(after.vel, before.vel);
  CHECK_EQ(after.acc, before.acc);
  CHECK_EQ(after.cint, before.cint);
  CHECK(!after.hvalid);
  CHECK_EQ(after.wcnt, before.wcnt);

  LoopDouble reference;
  LoopDoubleOutput ref = reference.process(zero);
  CHECK(ref.zero_power && !ref.carr_apply && ref.phase_disc == 0);
}

MODEL_TEST(loop_first_dump_left_out) {
  // A short, weak first dump reports its discriminators but holds the loops and leaves lock and C/N0 clear
  LoopEngine engine;
  Dump first = prompt_dump(3000, 2500, 0.6);
  first.first = true;
  first.disc_four_quadrant = true;
  LoopOutput out = engine.process(first);
  CHECK(out.record.first);
  CHECK(out.record.phase_disc != 0);
  CHECK_EQ(out.record.freq_disc, 0);
  CHECK(out.record.code_disc != 0);
  CHECK(!out.update.carr_apply && !out.update.code_apply);
  CHECK_EQ(out.update.carr_rate, first.carr_rate);
  CHECK_EQ(out.update.code_rate, first.code_rate);
  CHECK_EQ(out.record.carr_rate, first.carr_rate);
  CHECK_EQ(out.record.code_rate, first.code_rate);
  CHECK(!out.update.lock.phase && !out.update.lock.freq && !out.update.lock.code);
  CHECK_EQ(out.update.cn0, 0);
  LoopState st = engine.state(7);
  CHECK(!st.hvalid);
  CHECK_EQ(st.pcnt, 0);
  CHECK_EQ(st.fcnt, 0);
  CHECK_EQ(st.wcnt, 0);
  CHECK_EQ(st.sum_w, 0u);

  // Integrators hold the reseed from the dump's rates
  CHECK_EQ(st.vel, int64_t(first.carr_rate) * 256);
  CHECK_EQ(st.acc, 0);
  CHECK_EQ(st.cint, int64_t(first.code_rate) * 256);
  CHECK_EQ(st.cref, first.carr_rate);

  // The next dump opens the window and counts phase lock, with FD taken as zero
  Dump second = prompt_dump(20000, 0);
  second.disc_four_quadrant = true;
  out = engine.process(second);
  CHECK(!out.record.first);
  CHECK_EQ(out.record.freq_disc, 0);
  CHECK(out.update.carr_apply && out.update.code_apply);
  CHECK_EQ(engine.state(7).pcnt, 1);
  CHECK_EQ(engine.state(7).fcnt, 0);
  CHECK_EQ(engine.state(7).wcnt, 1);
  CHECK_EQ(engine.state(7).wshift, bitlen(20000) - 12);
  CHECK(engine.state(7).hvalid);

  // After the first dump the loops run as on a channel whose first dump was the second
  {
    LoopEngine fresh;
    Dump alone = second;
    LoopOutput ref = fresh.process(alone);
    CHECK_EQ(out.update.carr_rate, ref.update.carr_rate);
    CHECK_EQ(out.update.code_rate, ref.update.code_rate);
    CHECK_EQ(engine.state(7).vel, fresh.state(7).vel);
    CHECK_EQ(engine.state(7).acc, fresh.state(7).acc);
    CHECK_EQ(engine.state(7).cint, fresh.state(7).cint);
  }

  // A first dump on a running channel clears lock and C/N0 whatever the loop modes
  for (int k = 0; k < 40; ++k) engine.process(second);
  CHECK(engine.state(7).lock.phase && engine.state(7).cn0 > 0);
  Dump again = second;
  again.first = true;
  again.carr_mode = again.code_mode = true;
  out = engine.process(again);
  CHECK(!out.update.carr_apply && !out.update.code_apply);
  CHECK(!out.update.lock.phase && !out.update.lock.code);
  CHECK_EQ(out.update.cn0, 0);

  // A first dump in hardware mode with unchanged generations holds every integrator
  for (int k = 0; k < 10; ++k) engine.process(second);
  LoopState running = engine.state(7);
  Dump held = prompt_dump(9000, 14000, 0.5);
  held.first = true;
  held.disc_four_quadrant = true;
  held.carr_rate = 140000;
  held.code_rate = 0x01A30100u;
  out = engine.process(held);
  CHECK(!out.update.carr_apply && !out.update.code_apply);
  CHECK_EQ(out.update.carr_rate, 140000);
  CHECK_EQ(out.update.code_rate, 0x01A30100u);
  CHECK(out.record.phase_disc != 0 && out.record.code_disc != 0);
  CHECK_EQ(engine.state(7).vel, running.vel);
  CHECK_EQ(engine.state(7).acc, running.acc);
  CHECK_EQ(engine.state(7).cint, running.cint);
  CHECK_EQ(engine.state(7).cref, running.cref);
  CHECK(!out.update.lock.phase && !out.update.lock.code);
  CHECK_EQ(out.update.cn0, 0);

  // A first dump with new generations reseeds from its rates and holds there
  Dump moved = held;
  moved.carr_gen = 2;
  moved.code_gen = 2;
  out = engine.process(moved);
  CHECK(!out.update.carr_apply && !out.update.code_apply);
  CHECK_EQ(engine.state(7).vel, int64_t(140000) * 256);
  CHECK_EQ(engine.state(7).acc, 0);
  CHECK_EQ(engine.state(7).cint, int64_t(0x01A30100u) * 256);
  CHECK_EQ(engine.state(7).cref, 140000);

  // A zero-power first dump leaves the same state
  Dump zero = second;
  zero.first = true;
  for (auto& tap : zero.corr) tap = {0, 0};
  out = engine.process(zero);
  CHECK(out.record.zero_power && out.record.first);
  CHECK_EQ(out.update.cn0, 0);
  CHECK_EQ(engine.state(7).wcnt, 0);

  // The record carries the bit in word 1, bit 27
  DumpRecord record;
  record.first = true;
  CHECK_EQ(record.pack()[1], uint64_t(1) << 27);
  CHECK(DumpRecord::unpack(record.pack()).first);
}

MODEL_TEST(loop_lock_counters) {
  LoopEngine engine;
  Dump in_phase = prompt_dump(20000, 0);
  Dump out_phase = prompt_dump(0, 20000);
  in_phase.disc_four_quadrant = out_phase.disc_four_quadrant = true;
  engine.process(in_phase);
  CHECK(!engine.state(7).lock.phase);
  engine.process(in_phase);
  CHECK(!engine.state(7).lock.phase);
  engine.process(in_phase);
  CHECK(engine.state(7).lock.phase);
  engine.process(out_phase);
  CHECK(engine.state(7).lock.phase);
  CHECK_EQ(engine.state(7).pcnt, 2);
  engine.process(out_phase);
  engine.process(out_phase);
  CHECK(!engine.state(7).lock.phase);
  CHECK_EQ(engine.state(7).pcnt, 0);
}

MODEL_TEST(loop_cn0_fixed_double_and_truth) {
  LoopEngine engine;
  LoopDouble reference;
  std::mt19937_64 rng(11);
  std::normal_distribution<double> noise(0.0, 1000.0);
  double amplitude = std::sqrt(2.0 * 1e6 * 1e-3 * 1e4);
  double sum = 0;
  int windows = 0;
  for (int k = 0; k < 16 * 40; ++k) {
    Dump d = prompt_dump(amplitude + noise(rng), noise(rng));
    d.loop.cn0_window = 16;
    LoopOutput out = engine.process(d);
    LoopDoubleOutput ref = reference.process(d);
    if (k % 16 == 15) {
      CHECK_NEAR(out.update.cn0 / 256.0, ref.cn0_dbhz, 0.3);
      sum += ref.cn0_dbhz;
      ++windows;
    }
  }
  std::printf("    mean C/N0 %.2f dB-Hz over %d windows (truth 40)\n", sum / windows, windows);
  CHECK_NEAR(sum / windows, 40.0, 1.0);
  CHECK(engine.state(7).lock.code);

  // A clean prompt saturates the estimate
  LoopEngine clean;
  for (int k = 0; k < 16; ++k) clean.process(prompt_dump(8000, 0));
  CHECK_EQ(clean.state(7).cn0, 65535);
}

MODEL_TEST(loop_fixed_tracks_double) {
  LoopEngine engine;
  LoopDouble reference;
  std::mt19937_64 rng(5);
  std::normal_distribution<double> noise(0.0, 300.0);
  double phase = 0.05;
  double worst_carr = 0;
  double worst_code = 0;
  double moved = 0;
  for (int k = 0; k < 300; ++k) {
    phase += 0.002;
    Dump d = prompt_dump(20000 * std::cos(2 * M_PI * phase) + noise(rng),
                         20000 * std::sin(2 * M_PI * phase) + noise(rng), 1.2);
    d.disc_four_quadrant = true;
    LoopOutput out = engine.process(d);
    LoopDoubleOutput ref = reference.process(d);
    worst_carr = std::max(worst_carr, std::fabs(out.update.carr_rate - ref.carr_rate * 4294967296.0));
    worst_code = std::max(worst_code, std::fabs(double(out.update.code_rate) - ref.code_rate * 4294967296.0));
    moved = std::max(moved, std::fabs(out.update.carr_rate - double(d.carr_rate)));
    CHECK_NEAR(out.record.phase_disc / 65536.0, ref.phase_disc, 4.0 / 65536);
    CHECK_NEAR(out.record.code_disc / 16384.0, ref.code_disc, 4.0 / 16384);
  }
  std::printf("    carrier rate moved %.0f, worst fixed-double gap %.1f (carrier) %.1f (code)\n", moved,
              worst_carr, worst_code);
  CHECK(moved > 1000);
  CHECK(worst_carr < 0.01 * moved + 20);
  CHECK(worst_code < 0.01 * moved + 20);
}

MODEL_TEST(loop_normalization_two_way) {
  // Small values shift left, so the largest magnitude lands in [2^14, 2^15)
  int64_t x = 3;
  int64_t y = -5;
  normalize_pair(&x, &y);
  CHECK_EQ(x, 3 << 12);
  CHECK_EQ(y, -5 * 4096);
  x = 1;
  y = 0;
  normalize_pair(&x, &y);
  CHECK_EQ(x, 1 << 14);
  x = -(int64_t(1) << 20);
  y = 12345;
  normalize_pair(&x, &y);
  CHECK_EQ(x, -(1 << 14));
  CHECK_EQ(y, 12345 >> 6);
  x = 0;
  y = 0;
  normalize_pair(&x, &y);
  CHECK(x == 0 && y == 0);

  // A weak prompt gives the same discriminators as the same prompt scaled up by a power of two
  LoopEngine weak;
  LoopEngine strong;
  double phase = 0.0;
  for (int k = 0; k < 12; ++k) {
    phase += 0.011;
    Dump d = prompt_dump(37 * std::cos(2 * M_PI * phase), 37 * std::sin(2 * M_PI * phase), 1.3);
    d.disc_four_quadrant = true;
    Dump big = d;
    for (auto& tap : big.corr) tap = {tap[0] * 256, tap[1] * 256};
    LoopOutput a = weak.process(d);
    LoopOutput b = strong.process(big);
    CHECK_EQ(a.record.phase_disc, b.record.phase_disc);
    CHECK_EQ(a.record.freq_disc, b.record.freq_disc);
    CHECK_EQ(a.record.code_disc, b.record.code_disc);
  }
}

MODEL_TEST(loop_integration_time) {
  // CODE_MS x INT_LEN, either 0 taken as 1
  CHECK_EQ(integration_ms(0, 0), 1);
  CHECK_EQ(integration_ms(1, 4), 4);
  CHECK_EQ(integration_ms(2, 4), 8);
  CHECK_EQ(integration_ms(5, 0), 5);
  CHECK_EQ(loop_cn0_offset(4), 6139);
  CHECK_EQ(loop_cn0_offset(8), 5368);
  CHECK(upd_ctrl_allowed(4u << 27 | 5u << 8 | 1u << 16));
  CHECK(!upd_ctrl_allowed(7u << 27 | 3u << 8 | 1u << 16));
  CHECK(!upd_ctrl_allowed(0u << 27 | 21u << 8 | 1u << 16));

  // FD is per ms: one dump of 4 ms with CODE_MS 4 gives the same FD as INT_LEN 4 with 1 ms codes
  for (int variant = 0; variant < 2; ++variant) {
    LoopEngine engine;
    double step = 0.02;
    Dump first = prompt_dump(20000, 0);
    Dump second = prompt_dump(20000 * std::cos(2 * M_PI * step), 20000 * std::sin(2 * M_PI * step));
    for (Dump* d : {&first, &second}) {
      d->int_len = variant ? 4 : 1;
      d->code_ms = variant ? 0 : 4;
      d->disc_four_quadrant = true;
    }
    engine.process(first);
    LoopOutput out = engine.process(second);
    CHECK_NEAR(out.record.freq_disc, 0.02 * 65536 / 4, 2);
  }

  // A change of INT_LEN that keeps t restarts nothing, a change of t restarts the windows
  LoopEngine engine;
  Dump d = prompt_dump(20000, 0);
  d.int_len = 1;
  d.code_ms = 4;
  engine.process(d);
  engine.process(d);
  CHECK_EQ(engine.state(7).ilen, 4);
  CHECK_EQ(engine.state(7).wcnt, 2);
  d.int_len = 4;
  d.code_ms = 1;
  engine.process(d);
  CHECK_EQ(engine.state(7).wcnt, 3);
  CHECK(engine.state(7).hvalid);
  d.int_len = 2;
  d.code_ms = 4;
  engine.process(d);
  CHECK_EQ(engine.state(7).wcnt, 1);
  CHECK_EQ(engine.state(7).ilen, 8);
  CHECK_EQ(engine.state(7).fcnt, 0);
}

MODEL_TEST(loop_frequency_lock_threshold) {
  // A steady 2.5 Hz offset passes FLI_THRESH 300 and fails 100, while PLI_THRESH stays wide open
  for (int fli : {300, 100}) {
    LoopEngine engine;
    double phase = 0;
    for (int k = 0; k < 6; ++k) {
      Dump d = prompt_dump(20000 * std::cos(2 * M_PI * phase), 20000 * std::sin(2 * M_PI * phase));
      d.disc_four_quadrant = true;
      d.carr_mode = true;
      d.loop.pli_thresh = 0xFFFF;
      d.loop.fli_thresh = uint16_t(fli);
      engine.process(d);
      phase += 0.0025;
    }
    CHECK(engine.state(7).lock.phase);
    CHECK_EQ(engine.state(7).lock.freq, fli == 300);
  }
}
