// Cold searches through the model's front end

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "olt_model.h"

using namespace olt_model;

namespace {

constexpr double kTwo32 = 4294967296.0;
constexpr double kBinHz = 500.0;

struct TrialOptions {
  int first = 1;
  int trials = 20;
  double cn0 = 40.0;
  uint32_t thresh = 32 | 96 << 10 | 160u << 20;
};

// Search settings of the top-level cold search
AcqConfig ca_config(int prn) {
  AcqConfig config;
  config.code_len = kCaLength;
  config.lfsr = ca_lfsr_config(prn, 0);
  for (LfsrConfig& lfsr : config.lfsr) lfsr.state = 0;
  config.num_bins = 41;
  config.coh_len = 1;
  config.ncoh = 10;
  config.thresh = 2 << 4;
  config.excl = 2;
  config.shift = 3;
  double snapshot_rate = config.resample_rate / kTwo32 * kSampleRate;
  config.bin_step = int32_t(std::llround(kBinHz / snapshot_rate * kTwo32));
  return config;
}

// Largest N of one pass at frequency index u
uint32_t pass_max(const AcqConfig& config, const std::vector<int8_t>& replica, const AcqCapture& capture, int pass,
                  int u) {
  std::vector<uint32_t> sums = acq_pass(config, replica, capture, pass, u);
  uint32_t best = 0;
  for (size_t c = 0; c < sums.size() && 1024 * size_t(pass) + c < size_t(config.half_chips()); c++) {
    best = std::max(best, sums[c]);
  }
  return best;
}

}  // namespace

int main(int argc, char** argv) {
  TrialOptions options;
  for (int k = 1; k + 1 < argc; k += 2) {
    std::string key = argv[k];
    if (key == "--first") {
      options.first = std::atoi(argv[k + 1]);
    } else if (key == "--trials") {
      options.trials = std::atoi(argv[k + 1]);
    } else if (key == "--cn0") {
      options.cn0 = std::atof(argv[k + 1]);
    } else if (key == "--thresh") {
      options.thresh = uint32_t(std::strtoul(argv[k + 1], nullptr, 0));
    } else {
      std::fprintf(stderr, "usage: acq_front_trials [--first N] [--trials N] [--cn0 DBHZ] [--thresh REQ_THRESH]\n");
      return 2;
    }
  }
  std::printf("acq_front_trials: seeds %d to %d at %.1f dB-Hz, REQ_THRESH 0x%08x\n", options.first,
              options.first + options.trials - 1, options.cn0, options.thresh);

  int found = 0;
  int phase_missed = 0;
  int step_off = 0;
  int not_nearest = 0;
  for (int seed = options.first; seed < options.first + options.trials; seed++) {
    // Draw the satellite
    std::mt19937_64 rng(1000 + seed);
    int prn = 1 + int(rng() % 32);
    double doppler = std::uniform_real_distribution<double>(-4000.0, 4000.0)(rng);
    GeneratorConfig generator_config;
    generator_config.seed = seed;
    SignalGenerator generator(generator_config);
    SatelliteConfig sat;
    sat.id = prn;
    sat.cn0_dbhz = options.cn0;
    sat.doppler_hz = doppler;
    sat.code_phase_chips = double(rng() % 1023000) / 1000.0;
    sat.carrier_phase_cycles = double(rng() % 1000) / 1000.0;
    int index = generator.add_satellite(sat);

    // Capture through the front end, with the other front-end registers at their reset values
    FrontEnd front_end(0);
    front_end.write_reg(0x40, options.thresh);
    AcqConfig config = ca_config(prn);
    AcqResampler resampler;
    AcqCaptureBuilder builder(config, 4000);
    for (uint64_t n = 0;; n++) {
      Sample sample = front_end.process(generator.next()[0], true, n);
      if (builder.add(resampler.step(n, sample, config))) break;
    }
    const AcqCapture& capture = builder.capture();

    // Search and compare with truth
    AcqResult result = acq_search(config, capture, nullptr);
    const AcqPeak& peak = result.peaks[0];
    int grid_u = 2 * peak.b - (config.num_bins - 1);
    auto truth = generator.code_phase(index, capture.count);
    double chip = double(2 * kCaLength - peak.p) / 2.0 + capture.frac / kTwo32 / 2.0;
    double code_error = chip - (truth.chip + truth.fraction);
    code_error -= kCaLength * std::round(code_error / kCaLength);
    double frequency_error = peak.u * kBinHz / 2.0 - doppler;
    int nearest_u = int(std::lround(doppler / (kBinHz / 2.0)));
    bool phase_ok = std::fabs(code_error) <= 0.5;
    bool ok = phase_ok && std::fabs(frequency_error) <= kBinHz / 2.0;
    found += ok;
    phase_missed += !phase_ok;
    step_off += phase_ok && !ok;
    not_nearest += phase_ok && peak.u != nearest_u;

    // Refinement candidates on the pass of peak 0
    std::vector<int8_t> replica = acq_replica(config, nullptr);
    int pass = int(peak.p >> 10);
    std::printf("seed %3d PRN %2d: truth %+7.1f Hz, grid u %+3d, refined u %+3d (%+6.0f Hz), error %+7.1f Hz, "
                "%+8.3f chip; N at u-1, u, u+1: %u %u %u; floor %u%s\n",
                seed, prn, doppler, grid_u, peak.u, peak.u * kBinHz / 2.0, frequency_error, code_error,
                pass_max(config, replica, capture, pass, grid_u - 1), pass_max(config, replica, capture, pass, grid_u),
                pass_max(config, replica, capture, pass, grid_u + 1), result.floor, ok ? "" : "  missed");
    std::fflush(stdout);
  }
  std::printf("acq_front_trials: %d of %d within half a chip and 250 Hz; %d with the phase missed; %d with the phase "
              "found and the frequency more than 250 Hz off; %d refined to a half step other than the nearest\n",
              found, options.trials, phase_missed, step_off, not_nearest);
  return 0;
}
