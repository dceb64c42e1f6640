// Notch loss without a tone

#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "olt_model.h"

using namespace olt_model;

namespace {

constexpr uint32_t kNotch0Ctrl = 0x20;
constexpr uint32_t kNotch0Phase = 0x28;
constexpr uint32_t kNotchStride = 0x10;
constexpr uint64_t kSamplesPerDump = 40000;

void usage() {
  std::fprintf(stderr, "usage: notch_loss --seed N --dumps N --cn0 DBHZ --section 0|1 --phase P\n");
  std::exit(2);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int dumps = 1000;
  double cn0 = 45.0;
  int section = 0;
  uint32_t start_phase = 0;
  for (int k = 1; k < argc; k++) {
    if (k + 1 >= argc) usage();
    std::string name = argv[k];
    const char* value = argv[++k];
    if (name == "--seed") {
      seed = std::strtoull(value, nullptr, 10);
    } else if (name == "--dumps") {
      dumps = std::atoi(value);
    } else if (name == "--cn0") {
      cn0 = std::atof(value);
    } else if (name == "--section") {
      section = std::atoi(value);
    } else if (name == "--phase") {
      start_phase = uint32_t(std::strtoul(value, nullptr, 0));
    } else {
      usage();
    }
  }
  if (dumps < 1 || (section != 0 && section != 1)) usage();

  // One GPS C/A satellite in noise, no tone
  GeneratorConfig config;
  config.seed = seed;
  SignalGenerator generator(config);
  SatelliteConfig sat;
  sat.id = 5;
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = 1234.5;
  sat.code_phase_chips = 100.25;
  sat.carrier_phase_cycles = 0.1;
  int index = generator.add_satellite(sat);

  // The same raw samples through a bypassed front end and one with an adapting section
  FrontEnd bypass(0);
  FrontEnd notch(0);
  uint32_t ctrl = 1u | 2u | 5u << 8;
  bool written = notch.write_reg(kNotch0Phase + kNotchStride * section, start_phase & 0xFFFFFF);
  written = written && notch.write_reg(kNotch0Ctrl + kNotchStride * section, ctrl);
  if (!written) {
    std::fprintf(stderr, "notch_loss: NOTCH%d register write refused\n", section);
    return 1;
  }
  std::printf("# seed %llu, C/N0 %.1f dB-Hz, section %d from phase 0x%06x, RHO_SHIFT 5, STEP 64, %d dumps of 1 ms\n",
              (unsigned long long)seed, cn0, section, start_phase, dumps);
  std::printf("# dump bypass_i bypass_q notch_i notch_q notch_phase\n");

  // Prompt correlation with the true code and carrier
  uint64_t n = 0;
  for (int dump = 0; dump < dumps; dump++) {
    std::complex<double> prompt_bypass = 0.0;
    std::complex<double> prompt_notch = 0.0;
    for (uint64_t k = 0; k < kSamplesPerDump; k++, n++) {
      RawSample raw = generator.next()[0];
      Sample a = bypass.process(raw, true, n);
      Sample b = notch.process(raw, true, n);
      SignalGenerator::CodePhase code = generator.code_phase(index, n);
      double chip = generator.chip_value(index, code.chip, code.periods) ? -1.0 : 1.0;
      double cycles = generator.carrier_phase(index, n);
      double angle = -2.0 * M_PI * (cycles - std::floor(cycles));
      std::complex<double> replica = chip * std::complex<double>(std::cos(angle), std::sin(angle));
      prompt_bypass += std::complex<double>(a.i, a.q) * replica;
      prompt_notch += std::complex<double>(b.i, b.q) * replica;
    }
    uint32_t phase = notch.notch_phase(section);
    std::printf("%d %.1f %.1f %.1f %.1f %u\n", dump, prompt_bypass.real(), prompt_bypass.imag(), prompt_notch.real(),
                prompt_notch.imag(), phase);
    if (dump % 100 == 99) {
      std::fprintf(stderr, "notch_loss: %d of %d dumps\n", dump + 1, dumps);
      std::fflush(stdout);
    }
  }
  return 0;
}
