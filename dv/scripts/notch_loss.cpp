// Notch loss on the model's front end

#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "olt_model.h"

using namespace olt_model;

namespace {

constexpr uint32_t kNotch0Ctrl = 0x20;
constexpr uint32_t kNotch0Phase = 0x28;
constexpr uint32_t kNotchStride = 0x10;
constexpr uint64_t kSamplesPerDump = 40000;

struct Section {
  int index = 0;
  uint32_t phase = 0;
};

void usage() {
  std::fprintf(stderr,
               "usage: notch_loss --seed N --dumps N --cn0 DBHZ --test SECTIONS [--reference SECTIONS] "
               "[--tone HZ]\n"
               "  SECTIONS: bypass, or a comma list of section:phase (0:0x000000,1:0xF9999A)\n");
  std::exit(2);
}

// Parse a list of adapting sections, or bypass for none
bool parse_sections(const std::string& text, std::vector<Section>& sections) {
  sections.clear();
  if (text == "bypass") return true;
  size_t start = 0;
  while (start <= text.size()) {
    size_t end = text.find(',', start);
    if (end == std::string::npos) end = text.size();
    std::string item = text.substr(start, end - start);
    size_t colon = item.find(':');
    if (colon == std::string::npos) return false;
    Section section;
    section.index = std::atoi(item.substr(0, colon).c_str());
    section.phase = uint32_t(std::strtoul(item.substr(colon + 1).c_str(), nullptr, 0)) & 0xFFFFFF;
    if (section.index != 0 && section.index != 1) return false;
    for (const Section& other : sections) {
      if (other.index == section.index) return false;
    }
    sections.push_back(section);
    start = end + 1;
  }
  return !sections.empty();
}

// Enable each listed section adapting from its phase with RHO_SHIFT 5 and the reset STEP
bool configure(FrontEnd& front_end, const std::vector<Section>& sections) {
  for (const Section& section : sections) {
    uint32_t ctrl = 1u | 2u | 5u << 8;
    if (!front_end.write_reg(kNotch0Phase + kNotchStride * section.index, section.phase) ||
        !front_end.write_reg(kNotch0Ctrl + kNotchStride * section.index, ctrl)) {
      std::fprintf(stderr, "notch_loss: NOTCH%d register write refused\n", section.index);
      return false;
    }
  }
  return true;
}

std::string describe(const std::vector<Section>& sections) {
  if (sections.empty()) return "bypass";
  std::string text;
  for (const Section& section : sections) {
    char item[32];
    std::snprintf(item, sizeof item, "%s%d:0x%06x", text.empty() ? "" : ",", section.index, section.phase);
    text += item;
  }
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int dumps = 1000;
  double cn0 = 45.0;
  double tone_hz = 0.0;
  bool tone = false;
  std::vector<Section> test;
  std::vector<Section> reference;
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
    } else if (name == "--test") {
      if (!parse_sections(value, test)) usage();
    } else if (name == "--reference") {
      if (!parse_sections(value, reference)) usage();
    } else if (name == "--tone") {
      tone = true;
      tone_hz = std::atof(value);
    } else {
      usage();
    }
  }
  if (dumps < 1 || test.empty()) usage();

  // One GPS C/A satellite in noise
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

  // Add a CW of twice the noise amplitude, as in the specification's single-tone case
  if (tone) {
    CwTone cw;
    cw.band = 0;
    cw.offset_hz = tone_hz;
    cw.power_db = 20.0 * std::log10(2.0);
    generator.add_cw(cw);
  }

  // Run the same raw samples through a bypassed front end, the reference and the front end under test
  FrontEnd bypass(0);
  FrontEnd base(0);
  FrontEnd notch(0);
  if (!configure(base, reference) || !configure(notch, test)) return 1;
  std::string tone_text = tone ? std::to_string(std::lround(tone_hz)) + " Hz" : "none";
  std::printf("# seed %llu, C/N0 %.1f dB-Hz, CW %s, reference %s, test %s, RHO_SHIFT 5, STEP 64, %d dumps of 1 ms\n",
              (unsigned long long)seed, cn0, tone_text.c_str(), describe(reference).c_str(), describe(test).c_str(),
              dumps);
  std::printf("# dump bypass_i bypass_q reference_i reference_q test_i test_q test_phase0 test_phase1\n");

  // Correlate the prompt with the true code and carrier
  uint64_t n = 0;
  for (int dump = 0; dump < dumps; dump++) {
    std::complex<double> prompt_bypass = 0.0;
    std::complex<double> prompt_base = 0.0;
    std::complex<double> prompt_notch = 0.0;
    for (uint64_t k = 0; k < kSamplesPerDump; k++, n++) {
      RawSample raw = generator.next()[0];
      Sample a = bypass.process(raw, true, n);
      Sample b = base.process(raw, true, n);
      Sample c = notch.process(raw, true, n);
      SignalGenerator::CodePhase code = generator.code_phase(index, n);
      double chip = generator.chip_value(index, code.chip, code.periods) ? -1.0 : 1.0;
      double cycles = generator.carrier_phase(index, n);
      double angle = -2.0 * M_PI * (cycles - std::floor(cycles));
      std::complex<double> replica = chip * std::complex<double>(std::cos(angle), std::sin(angle));
      prompt_bypass += std::complex<double>(a.i, a.q) * replica;
      prompt_base += std::complex<double>(b.i, b.q) * replica;
      prompt_notch += std::complex<double>(c.i, c.q) * replica;
    }
    std::printf("%d %.1f %.1f %.1f %.1f %.1f %.1f %u %u\n", dump, prompt_bypass.real(), prompt_bypass.imag(),
                prompt_base.real(), prompt_base.imag(), prompt_notch.real(), prompt_notch.imag(),
                notch.notch_phase(0), notch.notch_phase(1));
    if (dump % 100 == 99) {
      std::fprintf(stderr, "notch_loss: %d of %d dumps\n", dump + 1, dumps);
      std::fflush(stdout);
    }
  }
  return 0;
}
