// Closed-loop tracking loss

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "jammer_scenario.h"
#include "moment_cn0.h"
#include "olt_model.h"

using namespace olt_model;
using namespace jammer_scenario;

namespace {

using Complex = std::complex<double>;

constexpr uint64_t kStart = 2000;
constexpr int kMergeDelay = 99;
constexpr double kTwoPi = 6.283185307179586;
constexpr double kTwo32 = 4294967296.0;
constexpr double kCleanOffset = 0.01;  // chips, discriminator zero allowed without notches
constexpr int kShifts = 5;
constexpr double kShift[kShifts] = {-0.06, -0.03, 0.0, 0.03, 0.06};

// Open loop, closed loop, and open loop with the code replica kProbeChips early
enum Mode { kOpen, kClosed, kProbe, kModes };
constexpr double kProbeChips = 0.04;

struct LossOptions {
  uint64_t seed = 1;
  int ms = 1000;
  int settle = 300;
  bool cw = true;
  bool pulses = true;
  bool fll = true;
  int spacing = 0;
  bool blocks = false;
  double margin = 0.1;
};

void usage() {
  std::fprintf(stderr,
               "usage: loop_loss [--seed N] [--ms N] [--settle MS] [--cw 0|1] [--pulses 0|1] [--fll 0|1] [--spacing N]\n"
               "                 [--blocks 0|1] [--margin DB]\n");
  std::exit(2);
}

// Wrap to [-half, half)
double wrap(double x, double period) { return x - period * std::floor(x / period + 0.5); }

// Per-dump sums of one channel
struct DumpSums {
  Complex signal_table = 0.0;  // noise-free signal against the channel's code and 8-phase carrier table
  Complex truth = 0.0;         // 3-bit output against the true code and carrier
  Complex phasor = 0.0;        // NCO phase against the true phase
  std::array<Complex, kShifts> shifted{};  // 3-bit output against the true replica moved by kShift chips
  double code_error = 0.0;     // chips
  double amplitude = 0.0;      // noise-free correlation with the true replica
  int samples = 0;
};

struct DumpEntry {
  DumpSums sums;
  Complex prompt;
  double freq_error = 0.0;  // Hz, carrier rate of the integration against truth
  double cn0 = -1.0;        // loop engine's estimate when a window completed
  double code_disc = 0.0;   // (E - L) / (E + L)
};

// Gains of a loop in Hz (or chip/s) per cycle (or chip) of discriminator input
struct LoopGains {
  double k1 = 0.0;  // into the rate sent
  double k2 = 0.0;  // into the rate integrator, per dump
  double k3 = 0.0;  // into the acceleration integrator, per dump
  double f1 = 0.0;  // FLL into the rate integrator, per change of the input since the last dump
  double f2 = 0.0;  // FLL into the acceleration integrator
};

double gain_value(uint16_t k) { return double(k & 0xFFF) / std::ldexp(1.0, ((k >> 12) & 0xF) + 4); }

// Noise bandwidth in Hz of a loop that applies each rate from the next integration on. The impulse response of the
// replica phase at mid-integration to one dump's discriminator noise gives Bn = sum(h^2) / (2 T).
double noise_bandwidth(const LoopGains& g, double t) {
  double acc = 0.0;
  double vel = 0.0;
  double phase = 0.0;
  double previous_error = 0.0;
  double previous_rate = 0.0;
  double sum = 0.0;
  for (int n = 0; n < 20000; n++) {
    double error = (n == 0 ? 1.0 : 0.0) - phase;
    double change = error - previous_error;
    previous_error = error;
    acc += g.k3 * error + g.f2 * change;
    vel += acc + g.k2 * error + g.f1 * change;
    double rate = vel + g.k1 * error;
    phase += (previous_rate + rate) * t / 2.0;
    previous_rate = rate;
    sum += phase * phase;
  }
  return sum / (2.0 * t);
}

// Spread of a series within windows of eight, relative to the power of the window means
double window_spread(const std::vector<Complex>& series) {
  const int m = 8;
  double spread = 0.0;
  double power = 0.0;
  for (size_t w = 0; w + m <= series.size(); w += m) {
    Complex mean = 0.0;
    for (int k = 0; k < m; k++) mean += series[w + k];
    mean /= double(m);
    for (int k = 0; k < m; k++) spread += std::norm(series[w + k] - mean) / (m - 1);
    power += std::norm(mean);
  }
  return spread / power;
}

struct Figures {
  double phase_mean = 0.0;  // rad
  double phase_rms = 0.0;
  double code_mean = 0.0;   // chips
  double code_rms = 0.0;
  double freq_rms = 0.0;    // Hz
  double code_disc = 0.0;
  double loss_table = 0.0;  // dB, noise-free signal through the channel's replica against the true replica
  double cn0_dumps = 0.0;
  double cn0_derotated = 0.0;
  double cn0_truth = 0.0;
  double cn0_engine = 0.0;
  double window_spread = 0.0;
  std::array<double, kShifts> shifted{};  // dB against no shift
};

Figures summarize(const std::vector<DumpEntry>& entries) {
  Figures f;
  double count = double(entries.size());
  Complex mean_phasor = 0.0;
  for (const auto& d : entries) mean_phasor += d.sums.phasor / std::abs(d.sums.phasor);
  f.phase_mean = std::arg(mean_phasor);

  // Accumulate errors, signal and prompts
  double phase_sq = 0.0, code_sum = 0.0, code_sq = 0.0, freq_sum = 0.0, freq_sq = 0.0, disc = 0.0;
  double amplitude = 0.0, engine_sum = 0.0;
  int engine_count = 0;
  Complex signal = 0.0;
  std::array<Complex, kShifts> shifted{};
  std::vector<Complex> truth, prompts, derotated, noise_free;
  for (const auto& d : entries) {
    double phase = wrap(std::arg(d.sums.phasor) - f.phase_mean, kTwoPi);
    phase_sq += phase * phase;
    double tau = d.sums.code_error / d.sums.samples;
    code_sum += tau;
    code_sq += tau * tau;
    freq_sum += d.freq_error;
    freq_sq += d.freq_error * d.freq_error;
    disc += d.code_disc;
    signal += d.sums.signal_table;
    amplitude += d.sums.amplitude;
    for (int j = 0; j < kShifts; j++) shifted[j] += d.sums.shifted[j];
    if (d.cn0 >= 0.0) {
      engine_sum += d.cn0;
      engine_count++;
    }
    truth.push_back(d.sums.truth);
    prompts.push_back(d.prompt);
    derotated.push_back(d.prompt * std::polar(1.0, phase));
    noise_free.push_back(d.sums.signal_table);
  }

  // Reduce
  f.phase_rms = std::sqrt(phase_sq / count);
  f.code_mean = code_sum / count;
  f.code_rms = std::sqrt(std::max(0.0, code_sq / count - f.code_mean * f.code_mean));
  double freq_mean = freq_sum / count;
  f.freq_rms = std::sqrt(std::max(0.0, freq_sq / count - freq_mean * freq_mean));
  f.code_disc = disc / count;
  f.loss_table = -20.0 * std::log10(std::abs(signal) / amplitude);
  f.cn0_dumps = moment_cn0(prompts);
  f.cn0_derotated = moment_cn0(derotated);
  f.cn0_truth = moment_cn0(truth);
  f.cn0_engine = engine_count ? engine_sum / engine_count : NAN;
  f.window_spread = window_spread(noise_free);
  for (int j = 0; j < kShifts; j++) f.shifted[j] = 20.0 * std::log10(std::abs(shifted[j]) / std::abs(shifted[2]));
  return f;
}

// Loss at a code offset from the shifted correlations, by linear interpolation; NaN outside the points
double interpolate_loss(const std::array<double, kShifts>& shifted, double offset) {
  for (int j = 0; j + 1 < kShifts; j++) {
    if (offset < kShift[j] || offset > kShift[j + 1]) continue;
    double w = (offset - kShift[j]) / (kShift[j + 1] - kShift[j]);
    return -((1.0 - w) * shifted[j] + w * shifted[j + 1]);
  }
  return NAN;
}

}  // namespace

int main(int argc, char** argv) {
  LossOptions opt;
  for (int k = 1; k < argc; k++) {
    if (k + 1 >= argc) usage();
    std::string name = argv[k];
    const char* value = argv[++k];
    if (name == "--seed") {
      opt.seed = std::strtoull(value, nullptr, 10);
    } else if (name == "--ms") {
      opt.ms = std::atoi(value);
    } else if (name == "--settle") {
      opt.settle = std::atoi(value);
    } else if (name == "--cw") {
      opt.cw = std::atoi(value) != 0;
    } else if (name == "--pulses") {
      opt.pulses = std::atoi(value) != 0;
    } else if (name == "--fll") {
      opt.fll = std::atoi(value) != 0;
    } else if (name == "--blocks") {
      opt.blocks = std::atoi(value) != 0;
    } else if (name == "--spacing") {
      opt.spacing = std::atoi(value);
    } else if (name == "--margin") {
      opt.margin = std::atof(value);
    } else {
      usage();
    }
  }
  if (opt.ms < opt.settle + 64 || opt.settle < 2 || opt.spacing < 0 || opt.spacing > kMaxSpacing) usage();

  // Band-1 jammer scenario of the top-level test
  SignalGenerator generator(generator_config(opt.seed));
  const Interference interference{opt.cw, opt.pulses};
  int sats[kSats];
  add_signals(generator, opt.seed, interference, sats);

  // Front end as the test's firmware sets it
  FrontEnd front_end(kBand);
  if (!configure_front_end(front_end, interference, FrontEndSettings())) {
    std::fprintf(stderr, "loop_loss: a front-end register write was refused\n");
    return 1;
  }

  // Loop settings of the test
  const LoopConfig loop = loop_config(opt.fll, 8);

  // Open and closed channels on the same samples
  CodeMemory memory;
  for (int k = 0; k < kSats; k++) generator.load_code_memory(sats[k], &memory, k, 0);
  std::vector<Channel> channels;
  std::array<LoopEngine, kModes> engines;
  for (int mode = 0; mode < kModes; mode++) {
    for (int k = 0; k < kSats; k++) channels.emplace_back(k, &memory);
  }
  for (int mode = 0; mode < kModes; mode++) {
    for (int k = 0; k < kSats; k++) {
      Descriptor desc = generator.descriptor_for(sats[k], kStart, k);
      desc.update.int_len = 1;
      desc.update.loop = loop;
      desc.update.carr_mode = mode != kClosed;
      desc.update.code_mode = mode != kClosed;
      if (mode == kProbe) {
        uint64_t frac = uint64_t(desc.start.start_frac) + uint64_t(kProbeChips * kTwo32);
        if (frac >> 32) desc.start.start_chip = uint16_t((desc.start.start_chip + 1) % desc.start.code_len);
        desc.start.start_frac = uint32_t(frac);
      }
      if (opt.spacing > 0) desc.update.spacing = uint8_t(opt.spacing);
      channels[mode * kSats + k].start(desc, kStart);
    }
  }
  std::printf("loop_loss: seed %llu, %d ms from %d ms, %s, loops %s FLL\n", (unsigned long long)opt.seed, opt.ms,
              opt.settle, opt.cw ? (opt.pulses ? "two CWs and 5 % pulses" : "two CWs") : (opt.pulses ? "5 % pulses" : "no interference"), opt.fll ? "with" : "without");

  // Run the samples
  std::vector<std::vector<DumpEntry>> entries(kModes * kSats);
  std::vector<DumpSums> sums(kModes * kSats);
  const uint64_t total = uint64_t(opt.ms) * kSamplesPerMs + kStart;
  const uint64_t settled = kStart + uint64_t(opt.settle) * kSamplesPerMs;
  for (uint64_t n = 0; n < total; n++) {
    RawSample raw = generator.next()[kBand];
    Sample out = front_end.process(raw, true, n);
    Complex output(out.i, out.q);
    if (n < kStart) continue;

    // Truth of each satellite at this sample
    std::array<Complex, kSats> signal{};
    std::array<Complex, kSats> carrier{};
    std::array<double, kSats> code{};
    std::array<double, kSats> chip{};
    std::array<std::array<double, 5>, kSats> shifted_chip{};
    for (int k = 0; k < kSats; k++) {
      SignalGenerator::CodePhase phase = generator.code_phase(sats[k], n);
      chip[k] = generator.chip_value(sats[k], phase.chip, phase.periods) ? -1.0 : 1.0;
      double cycles = generator.carrier_phase(sats[k], n);
      carrier[k] = std::polar(1.0, kTwoPi * (cycles - std::floor(cycles)));
      code[k] = double(phase.chip) + phase.fraction;
      for (int j = 0; j < 5; j++) {
        double moved = std::floor(code[k] + kShift[j]);
        int64_t index = (int64_t(moved) % 10230 + 10230) % 10230;
        shifted_chip[k][j] = generator.chip_value(sats[k], index, 0) ? -1.0 : 1.0;
      }
      signal[k] = generator.amplitude(sats[k]) * chip[k] * carrier[k];
    }

    for (int mode = 0; mode < kModes; mode++) {
      for (int k = 0; k < kSats; k++) {
        Channel& channel = channels[mode * kSats + k];
        DumpSums& s = sums[mode * kSats + k];

        // Correlate the noise-free signal with the channel's own replica before it steps
        if (channel.state() == ChannelState::kActive) {
          double replica = channel.replica_bit(2) ? -1.0 : 1.0;
          uint32_t theta = channel.theta();
          Complex nco = std::polar(1.0, kTwoPi * double(theta) / kTwo32);
          Complex table(carrier_cos(theta), -carrier_sin(theta));
          s.signal_table += signal[k] * replica * table / std::sqrt(5.0);
          s.phasor += nco * std::conj(carrier[k]);
          double nco_code = double(channel.chip()) + double(channel.frac()) / kTwo32;
          s.code_error += wrap(nco_code - code[k], 10230.0);
          s.amplitude += generator.amplitude(sats[k]);
          s.truth += output * chip[k] * std::conj(carrier[k]);
          if (mode == kOpen) {
            for (int j = 0; j < 5; j++) s.shifted[j] += output * shifted_chip[k][j] * std::conj(carrier[k]);
          }
          s.samples++;
        }

        Channel::Result r = channel.step(n, out, false);
        if (!r.dumped) continue;
        LoopOutput result = engines[mode].process(r.dump);
        channel.post_update(result.update, n + kMergeDelay);
        DumpEntry entry;
        entry.sums = s;
        entry.prompt = Complex(r.dump.corr[2][0], r.dump.corr[2][1]);
        entry.freq_error = double(r.dump.carr_rate) * kSampleRate / kTwo32 - generator.carrier_hz(sats[k]);
        entry.code_disc = result.record.code_disc / 16384.0;
        const LoopState& state = engines[mode].state(k);
        if (state.wcnt == 0 && !r.dump.first) entry.cn0 = result.record.cn0 / 256.0;
        if (n >= settled && !r.dump.first && s.samples > 0) entries[mode * kSats + k].push_back(entry);
        s = DumpSums();
      }
    }
    if ((n + 1 - kStart) % (100 * kSamplesPerMs) == 0) {
      std::fprintf(stderr, "loop_loss: %llu of %d ms\n", (unsigned long long)((n + 1 - kStart) / kSamplesPerMs),
                   opt.ms);
    }
  }

  // Figures per channel and mode
  std::array<std::array<Figures, kModes>, kSats> figures;
  for (int k = 0; k < kSats; k++) {
    for (int mode = 0; mode < kModes; mode++) {
      const std::vector<DumpEntry>& e = entries[mode * kSats + k];
      if (e.size() < 64) {
        std::fprintf(stderr, "loop_loss: channel %d completed too few dumps\n", k);
        return 1;
      }
      figures[k][mode] = summarize(e);
    }
  }

  // Closed-loop errors in blocks of 100 dumps, to show the settling
  for (int k = 0; k < kSats && opt.blocks; k++) {
    const std::vector<DumpEntry>& e = entries[kClosed * kSats + k];
    std::printf("channel %d, closed, blocks of 100 dumps: code error (chips), phase error (deg)\n", k);
    for (size_t b = 0; b + 100 <= e.size(); b += 100) {
      double code = 0.0;
      Complex phasor = 0.0;
      for (size_t j = b; j < b + 100; j++) {
        code += e[j].sums.code_error / e[j].sums.samples / 100.0;
        phasor += e[j].sums.phasor;
      }
      std::printf("  %4zu  %+.4f  %+6.2f\n", b, code, std::arg(phasor) * 360.0 / kTwoPi);
    }
  }

  // Convert the gains for 1 ms dumps, where FD is the phase change of one dump, and find the expected loss
  const double t = 1e-3;
  const double rate_hz = kSampleRate / kTwo32;
  LoopGains carrier;
  carrier.k1 = gain_value(loop.pll_k1) * 65536.0 / 256.0 * rate_hz;
  carrier.k2 = gain_value(loop.pll_k2) * 65536.0 / 256.0 * rate_hz;
  carrier.k3 = gain_value(loop.pll_k3) * rate_hz;
  carrier.f1 = gain_value(loop.fll_k1) * 65536.0 / 256.0 * rate_hz;
  carrier.f2 = gain_value(loop.fll_k2) * rate_hz;
  const double carrier_bn = noise_bandwidth(carrier, t);
  std::printf("\ncarrier loop noise bandwidth %.2f Hz, spacing %d samples\n", carrier_bn,
              channels[kClosed * kSats].active_update().spacing);
  bool pass = true;
  for (int k = 0; k < kSats; k++) {
    const Figures& open = figures[k][kOpen];
    const Figures& closed = figures[k][kClosed];
    const Figures& probe = figures[k][kProbe];
    double chips_per_sample = generator.chip_rate_hz(sats[k]) / kSampleRate;
    double half_spacing = channels[kClosed * kSats + k].active_update().spacing * chips_per_sample;
    double slope = 1.0 / (1.0 - half_spacing);
    LoopGains code;
    code.k1 = gain_value(loop.dll_k1) * 16384.0 * slope / 256.0 * rate_hz;
    code.k2 = gain_value(loop.dll_k2) * 16384.0 * slope / 256.0 * rate_hz;
    double code_bn = noise_bandwidth(code, t);
    double cn0 = std::pow(10.0, open.cn0_dumps / 10.0);
    double phase_var = carrier_bn / cn0 * (1.0 + 1.0 / (2.0 * t * cn0));
    double spacing = 2.0 * half_spacing;
    double code_var = code_bn * spacing / (2.0 * cn0) * (1.0 + 2.0 / (t * cn0 * (2.0 - spacing)));
    double phase_loss = 10.0 * std::log10(1.0 / (1.0 - phase_var));
    double code_loss = -20.0 * std::log10(1.0 - std::sqrt(2.0 / M_PI * code_var));
    double offset = probe.code_disc != open.code_disc
                        ? -open.code_disc * (probe.code_mean - open.code_mean) / (probe.code_disc - open.code_disc) +
                              open.code_mean
                        : NAN;
    double offset_loss = interpolate_loss(open.shifted, offset) - interpolate_loss(open.shifted, open.code_mean);
    double expected = phase_loss + code_loss + offset_loss;
    double measured = closed.loss_table - open.loss_table;
    bool offset_pass = opt.cw || std::fabs(offset) <= kCleanOffset;
    if (!std::isfinite(offset)) offset_pass = false;
    bool channel_pass = offset_pass && std::isfinite(offset_loss) && measured <= expected + opt.margin;
    pass = pass && channel_pass;
    double snr = cn0 * t;
    double penalty_open = 10.0 * std::log10(1.0 + snr * open.window_spread);
    double penalty_closed = 10.0 * std::log10(1.0 + snr * closed.window_spread);

    std::printf("\nchannel %d, %.0f dB-Hz, %+.0f Hz, code loop noise bandwidth %.2f Hz\n", k,
                generator.satellite(sats[k]).cn0_dbhz, generator.satellite(sats[k]).doppler_hz, code_bn);
    std::printf("  C/N0 of the dumps (windows of 8): open %.2f, closed %.2f, step %+.2f dB; truth replica %.2f dB-Hz\n",
                open.cn0_dumps, closed.cn0_dumps, closed.cn0_dumps - open.cn0_dumps, open.cn0_truth);
    std::printf("  loop engine estimate: open %.2f, closed %.2f dB-Hz\n", open.cn0_engine, closed.cn0_engine);
    std::printf("  closed dumps turned back by the NCO phase error: %.2f dB-Hz, step %+.2f dB\n", closed.cn0_derotated,
                closed.cn0_derotated - open.cn0_dumps);
    std::printf("  phase error: mean %+.2f deg, rms %.2f deg (thermal %.2f deg), carrier rate rms %.2f Hz\n",
                closed.phase_mean * 360.0 / kTwoPi, closed.phase_rms * 360.0 / kTwoPi,
                std::sqrt(phase_var) * 360.0 / kTwoPi, closed.freq_rms);
    std::printf("  code error: mean %+.4f chips, rms %.4f chips (thermal %.4f)\n", closed.code_mean, closed.code_rms,
                std::sqrt(code_var));
    std::printf("  open-loop discriminator %+.4f at %+.4f chips, %+.4f at %+.4f chips, zero at %+.4f chips%s\n",
                open.code_disc, open.code_mean, probe.code_disc, probe.code_mean, offset,
                opt.cw ? "" : (offset_pass ? ", within 0.01 chips" : ", FAIL: beyond 0.01 chips without notches"));
    std::printf("  correlation of the 3-bit output, true code moved by");
    for (int j = 0; j < kShifts; j++) std::printf(" %+.2f: %+.3f", kShift[j], open.shifted[j]);
    std::printf(" dB\n");
    std::printf("  signal loss against open loop: %.3f dB measured, %.3f dB expected (phase %.3f, code %.3f, "
                "discriminator zero %.3f), margin %.2f dB: %s\n",
                measured, expected, phase_loss, code_loss, offset_loss, opt.margin, channel_pass ? "pass" : "FAIL");
    std::printf("  spread of the noise-free prompt within windows of 8 costs open %.2f, closed %.2f dB of C/N0\n",
                penalty_open, penalty_closed);
  }
  std::printf("\nloop_loss: %s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
