// Jammer C/N0 budget

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "jammer_scenario.h"
#include "moment_cn0.h"
#include "olt_model.h"

using namespace olt_model;
using namespace jammer_scenario;

namespace {

using Complex = std::complex<double>;

// Stages, each correlated with the true code and carrier
enum Stage {
  kAnalogClean,
  kAnalogExcised,
  kAnalogNotched,
  kInputMasked,
  kBlanker,
  kBlankerCoasting,
  kNotches,
  kRequantized,
  kStages
};

const char* kStageNames[kStages] = {
    "generator, no interference",
    "generator, pulses zeroed, CWs subtracted",
    "generator, pulses zeroed, ideal notches",
    "4-bit input, pulses zeroed, ideal notches",
    "4-bit input, blanker, ideal notches",
    "4-bit input, blanker, ideal notches coasting",
    "4-bit input, blanker, notch cascade",
    "3-bit output (requantized)",
};

// Stage against which each stage's step is taken
const int kStageBase[kStages] = {kAnalogClean, kAnalogClean, kAnalogExcised, kAnalogNotched, kInputMasked,
                                 kBlanker,     kBlanker,     kNotches};

struct BudgetOptions {
  uint64_t seed = 1;
  int ms = 1000;
  bool clean = false;
  int thresh = 896;
  int holdoff = 4;
  uint32_t req = 32u | 96u << 10 | 160u << 20;
  int window = 8;
  bool open_loop = false;
  bool fll = true;
  int rho_shift = 5;
};

void usage() {
  std::fprintf(stderr,
               "usage: jammer_budget [--seed N] [--ms N] [--clean 0|1] [--thresh Q6] [--holdoff N] "
               "[--req T1,T2,T3] [--window N] [--open-loop 0|1] [--fll 0|1] [--rho-shift R]\n");
  std::exit(2);
}

// Fixed complex one-pole, one-zero notch in double precision, with the design's pole radius
struct IdealNotch {
  Complex zero;
  double rho = 1.0 - 1.0 / 32.0;
  Complex x1 = 0.0;
  Complex y1 = 0.0;
  Complex step(Complex x, bool coast = false) {
    Complex k = rho * zero * y1 - zero * x1;
    if (coast) x = -k;
    Complex y = x + k;
    x1 = x;
    y1 = y;
    return y;
  }
};

double mean_of(const std::vector<double>& v) {
  double s = 0.0;
  for (double x : v) s += x;
  return v.empty() ? NAN : s / double(v.size());
}

double spread_of(const std::vector<double>& v) {
  if (v.size() < 2) return NAN;
  double m = mean_of(v);
  double s = 0.0;
  for (double x : v) s += (x - m) * (x - m);
  return std::sqrt(s / double(v.size() - 1));
}

}  // namespace

int main(int argc, char** argv) {
  BudgetOptions opt;
  for (int k = 1; k < argc; k++) {
    if (k + 1 >= argc) usage();
    std::string name = argv[k];
    const char* value = argv[++k];
    if (name == "--seed") {
      opt.seed = std::strtoull(value, nullptr, 10);
    } else if (name == "--ms") {
      opt.ms = std::atoi(value);
    } else if (name == "--clean") {
      opt.clean = std::atoi(value) != 0;
    } else if (name == "--thresh") {
      opt.thresh = std::atoi(value);
    } else if (name == "--holdoff") {
      opt.holdoff = std::atoi(value);
    } else if (name == "--window") {
      opt.window = std::atoi(value);
    } else if (name == "--rho-shift") {
      opt.rho_shift = std::atoi(value);
    } else if (name == "--fll") {
      opt.fll = std::atoi(value) != 0;
    } else if (name == "--open-loop") {
      opt.open_loop = std::atoi(value) != 0;
    } else if (name == "--req") {
      int t[3];
      if (std::sscanf(value, "%d,%d,%d", &t[0], &t[1], &t[2]) != 3) usage();
      opt.req = uint32_t(t[0]) | uint32_t(t[1]) << 10 | uint32_t(t[2]) << 20;
    } else {
      usage();
    }
  }
  if (opt.ms < 20 || opt.rho_shift < 1 || opt.rho_shift > 8) usage();

  // Band-1 jammer scenario of the top-level test
  SignalGenerator generator(generator_config(opt.seed));
  const Interference interference{!opt.clean, !opt.clean};
  const double tone_amplitude = opt.clean ? 0.0 : 2.0 * kScale;
  int sats[kSats];
  add_signals(generator, opt.seed, interference, sats);

  // Front end as the test's firmware sets it, or at reset values without interference
  FrontEnd front_end(kBand);
  FrontEndSettings settings;
  settings.req = opt.req;
  settings.rho_shift = opt.rho_shift;
  settings.thresh = opt.thresh;
  settings.holdoff = opt.holdoff;
  if (!configure_front_end(front_end, interference, settings)) {
    std::fprintf(stderr, "jammer_budget: a front-end register write was refused\n");
    return 1;
  }

  // Ideal notches at the tones, one set on the analog path and one on the 4-bit paths
  std::vector<std::array<IdealNotch, 2>> ideal(4);
  for (auto& set : ideal) {
    for (int k = 0; k < 2; k++) {
      set[k].zero = std::polar(1.0, 2.0 * M_PI * tone_hz(opt.seed, k) / kSampleRate);
      set[k].rho = 1.0 - std::ldexp(1.0, -opt.rho_shift);
    }
  }

  // Channels from the test's start, with the test's loop settings
  CodeMemory memory;
  std::vector<Channel> channels;
  LoopEngine loop_engine;
  const LoopConfig loop = loop_config(opt.fll, opt.window);
  const uint64_t start = 2000;
  for (int k = 0; k < kSats; k++) {
    generator.load_code_memory(sats[k], &memory, k, 0);
    channels.emplace_back(k, &memory);
  }
  for (int k = 0; k < kSats; k++) {
    Descriptor desc = generator.descriptor_for(sats[k], start, k);
    desc.update.int_len = 1;
    desc.update.loop = loop;
    desc.update.carr_mode = opt.open_loop;
    desc.update.code_mode = opt.open_loop;
    channels[k].start(desc, start);
  }
  std::printf("# seed %llu, %d ms, %s, BLANK THRESH %d HOLDOFF %d, RHO_SHIFT %d, REQ_THRESH 0x%08x, C/N0 window %d, "
              "%s loops%s\n",
              (unsigned long long)opt.seed, opt.ms, opt.clean ? "no interference" : "two CWs and 5 % pulses",
              opt.thresh, opt.holdoff, opt.rho_shift, opt.req, opt.window, opt.open_loop ? "open" : "closed",
              opt.fll ? "" : " without FLL");

  // Run the samples through every stage
  std::vector<std::vector<std::array<Complex, kStages>>> prompts(kSats);
  std::array<std::array<Complex, kStages>, kSats> sums{};
  std::vector<std::vector<Complex>> channel_prompts(kSats);
  std::vector<std::vector<double>> estimates(kSats);
  std::vector<std::vector<double>> first_estimates(kSats);
  uint64_t blanked = 0;
  uint64_t pulse_samples = 0;
  uint64_t clipped = 0;
  std::array<std::array<uint64_t, 17>, 2> magnitude{};
  double notch_power = 0.0;
  double output_power = 0.0;
  const uint64_t total = uint64_t(opt.ms) * kSamplesPerMs + start;
  for (uint64_t n = 0; n < total; n++) {
    RawSample raw = generator.next()[kBand];
    const SignalGenerator::AnalogParts& part = generator.last_analog(kBand);
    bool pulse = generator.pulse_active(kBand, n);
    pulse_samples += pulse;
    clipped += (raw.i == 7 || raw.i == -8) + (raw.q == 7 || raw.q == -8);
    ++magnitude[pulse][std::abs(raw.i) + std::abs(raw.q)];

    Complex clean(part.clean[0], part.clean[1]);
    Complex cw(part.cw[0], part.cw[1]);
    Complex impulse(part.pulse[0], part.pulse[1]);
    Complex input(raw.i, raw.q);
    std::array<Complex, kStages> value{};
    value[kAnalogClean] = clean;
    value[kAnalogExcised] = pulse ? 0.0 : clean;
    Complex analog = pulse ? 0.0 : clean + cw + impulse;
    value[kAnalogNotched] = ideal[0][1].step(ideal[0][0].step(analog));
    if (pulse) value[kAnalogNotched] = 0.0;
    Complex masked = ideal[1][1].step(ideal[1][0].step(pulse ? 0.0 : input));
    value[kInputMasked] = pulse ? 0.0 : masked;

    Sample out = front_end.process(raw, true, n);
    bool blank = front_end.blanked();
    blanked += blank;
    Complex blanked_input = blank ? 0.0 : input;
    Complex notched = ideal[2][1].step(ideal[2][0].step(blanked_input));
    value[kBlanker] = blank ? 0.0 : notched;
    Complex coasting = ideal[3][1].step(ideal[3][0].step(blanked_input, blank), blank);
    value[kBlankerCoasting] = blank ? 0.0 : coasting;
    std::array<int32_t, 2> y = front_end.last_notch_output(1);
    value[kNotches] = blank ? 0.0 : Complex(y[0] / 64.0, y[1] / 64.0);
    value[kRequantized] = Complex(out.i, out.q);
    notch_power += std::norm(value[kNotches]);
    output_power += std::norm(value[kRequantized]);

    // Correlate each stage with the true replica, over the channel's own integrations
    for (int k = 0; k < kSats; k++) {
      SignalGenerator::CodePhase code = generator.code_phase(sats[k], n);
      double chip = generator.chip_value(sats[k], code.chip, code.periods) ? -1.0 : 1.0;
      double cycles = generator.carrier_phase(sats[k], n);
      Complex replica = chip * std::polar(1.0, -2.0 * M_PI * (cycles - std::floor(cycles)));
      for (int s = 0; s < kStages; s++) sums[k][s] += value[s] * replica;
    }
    // Channels and the loop engine, updates merged 99 frames after the dump
    for (int k = 0; k < kSats; k++) {
      if (n < start) continue;
      Channel::Result r = channels[k].step(n, out, false);
      if (!r.dumped) continue;
      if (n > start + 10 * kSamplesPerMs) prompts[k].push_back(sums[k]);
      sums[k] = {};
      LoopOutput result = loop_engine.process(r.dump);
      channels[k].post_update(result.update, n + 99);
      const LoopState& st = loop_engine.state(k);
      if (st.wcnt == 0 && !r.dump.first) {
        double estimate = result.record.cn0 / 256.0;
        if (first_estimates[k].empty()) first_estimates[k].push_back(estimate);
        estimates[k].push_back(estimate);
      }
      if (n > start + 10 * kSamplesPerMs) channel_prompts[k].push_back(Complex(r.dump.corr[2][0], r.dump.corr[2][1]));
    }
    if ((n + 1) % (100 * kSamplesPerMs) == 0) {
      std::fprintf(stderr, "jammer_budget: %llu of %d ms\n", (unsigned long long)((n + 1) / kSamplesPerMs), opt.ms);
    }
  }

  // Front-end counts
  const double samples = double(total);
  std::printf("blanked %.4f of samples, pulses %.4f, 4-bit components at full scale %.4f\n", blanked / samples,
              pulse_samples / samples, clipped / (2.0 * samples));
  std::printf("power per component at the notch output %.3f steps^2, 3-bit output %.3f levels^2\n",
              notch_power / (2.0 * samples), output_power / (2.0 * samples));
  if (tone_amplitude > 0) std::printf("CW amplitude %.2f steps per tone\n", tone_amplitude);

  // Share of raw samples with |I| + |Q| at or above each level, outside and inside pulses
  std::printf("\n%-8s %14s %14s\n", "|I|+|Q|", "outside", "in pulses");
  for (int level = 8; level <= 16; level++) {
    std::array<double, 2> share{};
    for (int p = 0; p < 2; p++) {
      uint64_t above = 0;
      uint64_t all = 0;
      for (int m = 0; m <= 16; m++) {
        all += magnitude[p][m];
        if (m >= level) above += magnitude[p][m];
      }
      share[p] = all ? double(above) / double(all) : NAN;
    }
    std::printf("%-8d %14.2e %14.4f\n", level, share[0], share[1]);
  }

  // C/N0 of every stage over the channels' integrations from 10 ms on
  std::printf("\n%-44s", "stage (C/N0 in dB-Hz)");
  for (int k = 0; k < kSats; k++) std::printf("  sat %d (%2.0f)", k, generator.satellite(sats[k]).cn0_dbhz);
  std::printf("   mean step\n");
  std::array<std::array<double, kSats>, kStages> cn0{};
  for (int s = 0; s < kStages; s++) {
    std::printf("%-44s", kStageNames[s]);
    double step = 0.0;
    for (int k = 0; k < kSats; k++) {
      std::vector<Complex> series;
      for (const auto& p : prompts[k]) series.push_back(p[s]);
      cn0[s][k] = moment_cn0(series);
      std::printf("  %11.2f", cn0[s][k]);
      step += (cn0[s][k] - cn0[kStageBase[s]][k]) / kSats;
    }
    std::printf("   %+6.2f\n", step);
  }
  std::printf("%-44s", "correlator dumps (channel model)");
  double step = 0.0;
  std::array<double, kSats> correlator{};
  for (int k = 0; k < kSats; k++) {
    correlator[k] = moment_cn0(channel_prompts[k]);
    std::printf("  %11.2f", correlator[k]);
    step += (correlator[k] - cn0[kRequantized][k]) / kSats;
  }
  std::printf("   %+6.2f\n", step);

  // Refuse to report without a completed window on every channel
  for (int k = 0; k < kSats; k++) {
    if (estimates[k].size() < 2 || channel_prompts[k].size() < 16) {
      std::fprintf(stderr, "jammer_budget: channel %d completed too few dumps or C/N0 windows\n", k);
      return 1;
    }
  }

  // Estimator against the dumps' own C/N0 and against truth
  std::printf("\n%-44s", "estimator, window mean (dB-Hz)");
  for (int k = 0; k < kSats; k++) std::printf("  %11.2f", mean_of(estimates[k]));
  std::printf("\n%-44s", "estimator, bias against the dumps (dB)");
  for (int k = 0; k < kSats; k++) std::printf("  %+11.2f", mean_of(estimates[k]) - correlator[k]);
  std::printf("\n%-44s", "estimator, spread of one window (dB rms)");
  for (int k = 0; k < kSats; k++) std::printf("  %11.2f", spread_of(estimates[k]));
  std::printf("\n%-44s", "estimator, windows below truth - 3 dB");
  for (int k = 0; k < kSats; k++) {
    int low = 0;
    for (double e : estimates[k]) low += e < generator.satellite(sats[k]).cn0_dbhz - 3.0;
    std::printf("  %5d of %3zu", low, estimates[k].size());
  }
  std::printf("\n%-44s", "first full window (dB-Hz)");
  for (int k = 0; k < kSats; k++) std::printf("  %11.2f", first_estimates[k].empty() ? NAN : first_estimates[k][0]);
  std::printf("\n");
  return 0;
}
