// PLL phase-error target, fixed point against double precision

#include <cmath>
#include <cstdio>
#include <random>
#include <vector>

#include "loop_bench.h"

namespace loop_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kSampleRate = 40.0e6;
constexpr double kTwo32 = 4294967296.0;

struct Noise {
  double v[6];
  int data;
};

// Phase error of one loop, in cycles, and its NCO rate
struct LoopTrack {
  double phase_error = 0.0;
  double rate = 0.0;  // cycles per sample
  std::vector<double> errors;
};

olt_model::Dump make_dump(const LoopTrack& loop, double true_advance, double amplitude, const Noise& n,
                          uint64_t count, int32_t rate_word, const olt_model::LoopConfig& cfg) {
  double samples = kSampleRate * 1e-3;
  double freq_error_hz = (true_advance - loop.rate * samples) / 1e-3;
  double mid_error = loop.phase_error + 0.5 * (true_advance - loop.rate * samples);
  double x = kPi * freq_error_hz * 1e-3;
  double gain = std::abs(x) < 1e-12 ? 1.0 : std::sin(x) / x;
  olt_model::Dump d;
  d.channel = 3;
  d.count = count;
  const double shape[5] = {0.0, 0.5, 1.0, 0.5, 0.0};
  int noise_index = 0;
  for (int t = 0; t < 5; t++) {
    double i = amplitude * gain * shape[t] * n.data * std::cos(2 * kPi * mid_error);
    double q = amplitude * gain * shape[t] * n.data * std::sin(2 * kPi * mid_error);
    if (t >= 1 && t <= 3) {
      i += n.v[noise_index++];
      q += n.v[noise_index++];
    }
    d.corr[t][0] = int32_t(std::lround(i));
    d.corr[t][1] = int32_t(std::lround(q));
  }
  d.carr_rate = rate_word;
  d.code_rate = 0x06BE2F13;
  d.int_len = 1;
  d.carr_mode = false;
  d.code_mode = true;
  d.loop = cfg;
  return d;
}

// Costas error folded into [-1/4, 1/4)
double fold(double cycles) { return cycles - std::floor(cycles * 2.0 + 0.5) / 2.0; }

double deviation(const std::vector<double>& v) {
  double mean = 0.0;
  for (double x : v) mean += x;
  mean /= v.size();
  double sum = 0.0;
  for (double x : v) sum += (x - mean) * (x - mean);
  return std::sqrt(sum / v.size());
}

}  // namespace

bool run_pll_case(uint64_t seed, bool with_fll) {
  const double cn0_dbhz = 35.0;
  const double sigma = 1000.0;
  const double amplitude = sigma * std::sqrt(2.0 * std::pow(10.0, cn0_dbhz / 10.0) * 1e-3);
  const int settle = 1000;
  const int measure = 30000;
  const double accel_hz_per_s = 5.0;
  const int32_t start_word = 0x0C000000;
  const double base = start_word / kTwo32;

  olt_model::LoopConfig cfg;
  cfg.pll_k1 = (3 << 12) | 2464;
  cfg.pll_k2 = (10 << 12) | 2763;
  cfg.pll_k3 = (8 << 12) | 3074;
  cfg.fll_k1 = (6 << 12) | 2289;
  cfg.fll_k2 = (7 << 12) | 3127;
  if (!with_fll) cfg.fll_k1 = cfg.fll_k2 = 0;
  cfg.pli_thresh = 4096;
  cfg.fli_thresh = 4096;
  cfg.cn0_on = 30 * 256;
  cfg.cn0_off = 25 * 256;
  cfg.cn0_window = 32;
  cfg.lock_count = 8;

  std::printf("pll case: C/N0 %.1f dB-Hz, 1 ms integrations, 15 Hz third-order PLL%s\n", cn0_dbhz,
              with_fll ? " with 2 Hz FLL assist" : "");
  std::printf("  amplitude %.1f, noise %.1f per component, %d settling and %d measured dumps, seed %lu\n",
              amplitude, sigma, settle, measure, (unsigned long)seed);

  // Draw one noise and data sequence for both loops
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, sigma);
  std::vector<Noise> noise(settle + measure);
  int data = 1;
  for (size_t k = 0; k < noise.size(); k++) {
    if (k % 20 == 0) data = (rng() & 1) ? 1 : -1;
    for (double& v : noise[k].v) v = gauss(rng);
    noise[k].data = data;
  }

  Bench bench("pll");
  bench.reset();
  olt_model::LoopDouble ideal;
  LoopTrack fixed;
  LoopTrack floating;
  fixed.rate = base;
  floating.rate = base;
  int32_t fixed_word = start_word;

  for (int k = 0; k < settle + measure; k++) {
    double t = k * 1e-3;
    double true_advance = base * kSampleRate * 1e-3 + accel_hz_per_s * (t * 1e-3 + 0.5e-6);

    // Run the RTL loop
    olt_model::Dump d = make_dump(fixed, true_advance, amplitude, noise[k], k, fixed_word, cfg);
    bench.push(d);
    if (!bench.drain(100000)) return false;
    double mid = fold(fixed.phase_error + 0.5 * (true_advance - fixed.rate * kSampleRate * 1e-3));
    if (k >= settle) fixed.errors.push_back(mid);
    fixed.phase_error += true_advance - fixed.rate * kSampleRate * 1e-3;
    fixed_word = bench.results.back().update.carr_rate;
    fixed.rate = fixed_word / kTwo32;

    // Run the double-precision loop on its own correlations
    olt_model::Dump e = make_dump(floating, true_advance, amplitude, noise[k], k,
                                  int32_t(std::lround(floating.rate * kTwo32)), cfg);
    olt_model::LoopDoubleOutput out = ideal.process(e);
    mid = fold(floating.phase_error + 0.5 * (true_advance - floating.rate * kSampleRate * 1e-3));
    if (k >= settle) floating.errors.push_back(mid);
    floating.phase_error += true_advance - floating.rate * kSampleRate * 1e-3;
    floating.rate = out.carr_rate;

    if ((k + 1) % 5000 == 0) std::printf("  %d dumps run\n", k + 1);
  }

  double sigma_fixed = deviation(fixed.errors) * 360.0;
  double sigma_double = deviation(floating.errors) * 360.0;
  double ratio = sigma_fixed / sigma_double;
  std::printf("  fixed-point phase-error deviation  %.4f deg\n", sigma_fixed);
  std::printf("  double-precision phase-error deviation %.4f deg\n", sigma_double);
  std::printf("  ratio %.4f (target within 5%%: 0.95 to 1.05)\n", ratio);
  std::printf("  RTL updates against the fixed-point model: %lu compared, %lu mismatches\n",
              (unsigned long)bench.compared, (unsigned long)bench.mismatches);
  bool ok = std::isfinite(ratio) && std::abs(ratio - 1.0) <= 0.05 && bench.mismatches == 0;
  std::printf("  case %s\n", ok ? "met" : "missed");
  return ok;
}

int run_pll_target(uint64_t seed) {
  bool plain = run_pll_case(seed, false);
  bool assisted = run_pll_case(seed, true);
  bool ok = plain && assisted;
  std::printf("loop_pll_target: %s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}

}  // namespace loop_tb
