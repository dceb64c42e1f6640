// Front-end tests

#include <algorithm>
#include <cmath>
#include <random>

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;

namespace {

RawSample raw(int i, int q) {
  RawSample r;
  r.i = static_cast<int8_t>(i);
  r.q = static_cast<int8_t>(q);
  return r;
}

}  // namespace

MODEL_TEST(frontend_reset_and_registers) {
  FrontEnd fe(0);
  CHECK_EQ(fe.read_reg(0x00), 0x1001u);
  CHECK_EQ(fe.read_reg(0x10), 0x0FFF0000u);
  CHECK_EQ(fe.read_reg(0x20), 0x500u);
  CHECK_EQ(fe.read_reg(0x24), 64u);
  CHECK_EQ(fe.read_reg(0x2C), 32767u);
  CHECK_EQ(fe.read_reg(0x40), 32u | (96u << 10) | (160u << 20));
  CHECK(!fe.write_reg(0x00, 25u << 8));
  CHECK(!fe.write_reg(0x20, 0));
  CHECK(!fe.write_reg(0x30, 9u << 8));
  CHECK(!fe.write_reg(0x04, 1));
  CHECK(!fe.write_reg(0x90, 1));
  CHECK(fe.write_reg(0x20, 0x501));
  CHECK(!fe.write_reg(0x28, 100));
  CHECK(fe.write_reg(0x38, 0x123456));
  CHECK_EQ(fe.read_reg(0x38), 0x123456u);
}

MODEL_TEST(frontend_notch_coefficient) {
  std::array<int32_t, 2> zero = notch_coefficient(0);
  CHECK_EQ(zero[0], 32767);
  CHECK_EQ(zero[1], 0);
  std::array<int32_t, 2> quarter = notch_coefficient(1u << 22);
  CHECK_EQ(quarter[0], 0);
  CHECK_EQ(quarter[1], 32767);
  std::array<int32_t, 2> half = notch_coefficient(1u << 23);
  CHECK_EQ(half[0], -32767);
  CHECK_EQ(std::lround(2.3e6 / 40e6 * 16777216.0), 964690L);
  for (uint32_t p = 0; p < (1u << 24); p += 77777) {
    std::array<int32_t, 2> cs = notch_coefficient(p);
    double phi = 2 * M_PI * p / 16777216.0;
    CHECK_NEAR(cs[0], 32767 * std::cos(phi), 3);
    CHECK_NEAR(cs[1], 32767 * std::sin(phi), 3);
  }
}

MODEL_TEST(frontend_dc_removal) {
  FrontEnd fe(0);
  fe.write_reg(0x00, (4u << 8) | 1);
  Sample first = fe.process(raw(3, -2), true, 0);
  CHECK_EQ(int(first.i), 3);
  CHECK_EQ(int(first.q), -2);
  CHECK_EQ(fe.read_reg(0x04), uint32_t(3 << 20));
  CHECK_EQ(fe.read_reg(0x08), uint32_t(-2 * (1 << 20)));
  Sample last;
  for (int n = 1; n < 400; ++n) last = fe.process(raw(3, -2), true, n);
  CHECK_EQ(int(last.i), 0);
  CHECK_EQ(int(last.q), 0);
  CHECK_NEAR(static_cast<int32_t>(fe.read_reg(0x04)), 3 << 24, 1 << 12);

  // Disabling clears the estimate
  fe.write_reg(0x00, 4u << 8);
  Sample off = fe.process(raw(2, 1), true, 400);
  CHECK_EQ(fe.read_reg(0x04), 0u);
  CHECK_EQ(int(off.i), 2);
  CHECK_EQ(int(off.q), 1);
}

MODEL_TEST(frontend_blanker_and_requantization) {
  FrontEnd fe(1);
  fe.write_reg(0x00, 16u << 8);
  fe.write_reg(0x10, (500u << 16) | 1);
  fe.write_reg(0x14, 3);
  fe.write_reg(0x40, 0);
  std::vector<int> blanked;
  for (int n = 0; n < 8; ++n) {
    RawSample r = n == 2 ? raw(7, -8) : raw(1, 1);
    Sample s = fe.process(r, true, n);
    blanked.push_back(fe.blanked());
    if (fe.blanked()) {
      CHECK_EQ(int(s.i), 0);
      CHECK_EQ(int(s.q), 0);
    } else {
      CHECK_EQ(int(s.i), 3);
    }
  }
  CHECK((blanked == std::vector<int>{0, 0, 1, 1, 1, 1, 0, 0}));
  CHECK_EQ(fe.read_reg(0x18), 4u);

  // A missing strobe is a zero raw sample, and -4 never leaves
  FrontEnd plain(0);
  plain.write_reg(0x00, 16u << 8);
  Sample missing = plain.process(raw(7, 7), false, 0);
  CHECK_EQ(int(missing.i), 0);
  for (int i = -8; i <= 7; ++i) {
    Sample s = plain.process(raw(i, -i - 1), true, 1);
    CHECK(s.i >= -3 && s.i <= 3 && s.q >= -3 && s.q <= 3);
    CHECK_EQ(int(s.i), i < 0 ? -std::min(-i, 3) : std::min(i, 3));
  }
}

MODEL_TEST(frontend_histogram_window) {
  FrontEnd fe(0);
  fe.write_reg(0x50, 1);
  for (int n = 0; n < 39999; ++n) fe.process(raw(7, n % 2 ? -8 : 0), true, n);
  CHECK_EQ(fe.read_reg(0x54), 0u);
  fe.process(raw(-1, 0), true, 39999);
  CHECK(fe.hist_event());
  CHECK_EQ(fe.read_reg(0x54), 1u);
  CHECK_EQ(fe.read_reg(0x7C), 39999u | (19999u << 16));
  CHECK_EQ(fe.read_reg(0x60), 1u | (20001u << 16));
  fe.write_reg(0x50, 0);
  fe.process(raw(0, 0), true, 40000);
  CHECK_EQ(fe.read_reg(0x54), 1u);
  CHECK_EQ(fe.read_reg(0x7C), 39999u | (19999u << 16));
}

MODEL_TEST(frontend_notch_tracks_cw) {
  FrontEnd fe(0);
  fe.write_reg(0x20, (5u << 8) | 3);
  fe.write_reg(0x24, 64);
  std::mt19937_64 rng(3);
  std::normal_distribution<double> noise(0.0, 1.5);
  std::vector<double> tracked;
  for (int n = 0; n < 64000; ++n) {
    double phase = 2 * M_PI * std::fmod(2.3e6 / 40e6 * n, 1.0);
    int i = std::clamp<int>(std::lround(3 * std::cos(phase) + noise(rng)), -8, 7);
    int q = std::clamp<int>(std::lround(3 * std::sin(phase) + noise(rng)), -8, 7);
    fe.process(raw(i, q), true, n);
    if (n >= 48000 && (n - 48000) % 1000 == 0) {
      int32_t p = static_cast<int32_t>(fe.read_reg(0x28) << 8) >> 8;
      tracked.push_back(p * 40e6 / 16777216.0);
    }
  }
  std::sort(tracked.begin(), tracked.end());
  double median = tracked[tracked.size() / 2];
  std::printf("    median tracked frequency %.0f Hz over %zu reads\n", median, tracked.size());
  CHECK_EQ(tracked.size(), size_t(16));
  CHECK_NEAR(median, 2.3e6, 5000.0);
}

MODEL_TEST(frontend_notch_two_tones) {
  // Equal CWs 3 MHz apart; both sections adapt from 0 Hz on the cascade output
  FrontEnd fe(0);
  for (uint32_t k = 0; k < 2; ++k) {
    fe.write_reg(0x24 + 16 * k, 64);
    fe.write_reg(0x20 + 16 * k, (5u << 8) | 3);
  }
  std::mt19937_64 rng(5);
  std::normal_distribution<double> noise(0.0, 1.5);
  const double tones[2] = {2.3e6, -0.7e6};
  std::vector<double> tracked[2];
  for (int n = 0; n < 336000; ++n) {
    double i = noise(rng);
    double q = noise(rng);
    for (double tone : tones) {
      double phase = 2 * M_PI * std::fmod(tone / 40e6 * n, 1.0);
      i += 3 * std::cos(phase);
      q += 3 * std::sin(phase);
    }
    fe.process(raw(std::clamp<int>(std::lround(i), -8, 7), std::clamp<int>(std::lround(q), -8, 7)), true, n);
    if (n >= 320000 && (n - 320000) % 1000 == 0) {
      for (uint32_t k = 0; k < 2; ++k) {
        int32_t p = static_cast<int32_t>(fe.read_reg(0x28 + 16 * k) << 8) >> 8;
        tracked[k].push_back(p * 40e6 / 16777216.0);
      }
    }
  }

  // Each section within 5 kHz of a different tone
  double median[2];
  for (int k = 0; k < 2; ++k) {
    std::sort(tracked[k].begin(), tracked[k].end());
    median[k] = tracked[k][tracked[k].size() / 2];
  }
  std::printf("    sections at %.0f Hz and %.0f Hz\n", median[0], median[1]);
  int first = std::fabs(median[0] - tones[0]) < std::fabs(median[0] - tones[1]) ? 0 : 1;
  CHECK_NEAR(median[0], tones[first], 5000.0);
  CHECK_NEAR(median[1], tones[1 - first], 5000.0);
}

MODEL_TEST(block_front_end_write_timing) {
  Block b;
  b.set_frame0_cycle(100);
  CHECK_EQ(b.front_end_frame(100 + 12 * 5 + 12), 5u);
  CHECK_EQ(b.front_end_frame(100 + 12 * 5 + 13), 6u);
  CHECK(!b.apb_write(100, 0x300, 25u << 8));
  CHECK(b.apb_write(100 + 12 * 3 + 12, 0x300, 16u << 8));
  CHECK(b.apb_write(100, 0x420, 0x501));
  CHECK(!b.apb_write(100, 0x428, 5));
  std::array<RawSample, kNumBands> raw{};
  raw[0].i = 2;
  std::array<bool, kNumBands> present{{true, true}};
  for (uint64_t n = 0; n < 3; ++n) b.process_frame(n, raw, present);
  CHECK(b.front_end(0).read_reg(0x04) != 0u);
  b.process_frame(3, raw, present);
  CHECK_EQ(b.front_end(0).read_reg(0x04), 0u);
  CHECK_EQ(b.front_end(0).read_reg(0x00), 16u << 8);
  CHECK_EQ(b.front_end(1).read_reg(0x20), 0x501u);
}
