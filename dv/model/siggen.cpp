// Signal generator

#include <cmath>
#include <stdexcept>

#include "olt_model.h"

namespace olt_model {

namespace {

constexpr long double kTwoPi = 6.283185307179586476925286766559L;
constexpr long double kTwo32 = 4294967296.0L;

int quantize4(double x) {
  long v = std::lround(x);
  if (v > 7) v = 7;
  if (v < -8) v = -8;
  return static_cast<int>(v);
}

}  // namespace

SignalGenerator::SignalGenerator(const GeneratorConfig& config) : config_(config), rng_(config.seed) {}

std::vector<uint8_t> SignalGenerator::memory_code(uint64_t seed, int length) {
  std::mt19937_64 rng(seed * 0x9E3779B97F4A7C15ull + 0x5851F42D4C957F2Dull);
  std::vector<uint8_t> code(length);
  for (int k = 0; k < length; ++k) code[k] = static_cast<uint8_t>(rng() >> 63);
  return code;
}

int SignalGenerator::add_satellite(const SatelliteConfig& sat) {
  SatelliteConfig s = sat;
  if (s.band < 0 || s.band >= kNumBands) throw std::out_of_range("satellite band");
  if (s.kind == CodeKind::kGpsCa) {
    s.code_len = kCaLength;
    s.chip_rate = 1.023e6;
    codes_.push_back(ca_code(s.id));
  } else {
    if (s.code_len < 1 || s.code_len > 10230) throw std::out_of_range("memory code length");
    if (!s.chips.empty() && int(s.chips.size()) != s.code_len) throw std::invalid_argument("primary code length");
    codes_.push_back(s.chips.empty() ? memory_code(s.memory_seed, s.code_len) : s.chips);
  }
  sats_.push_back(s);
  return static_cast<int>(sats_.size()) - 1;
}

void SignalGenerator::add_cw(const CwTone& tone) { tones_.push_back(tone); }
void SignalGenerator::add_pulse(const PulseConfig& pulse) { pulses_.push_back(pulse); }

double SignalGenerator::carrier_hz(int index) const {
  const SatelliteConfig& s = sats_.at(index);
  return config_.if_hz[s.band] + s.doppler_hz;
}

double SignalGenerator::chip_rate_hz(int index) const {
  const SatelliteConfig& s = sats_.at(index);
  return s.chip_rate * (1.0 + s.doppler_hz / config_.carrier_hz[s.band]);
}

double SignalGenerator::amplitude(int index) const {
  const SatelliteConfig& s = sats_.at(index);
  if (!config_.noise && config_.noise_free_amplitude > 0) return config_.noise_free_amplitude;
  return std::sqrt(2.0 * std::pow(10.0, s.cn0_dbhz / 10.0) / kSampleRate);
}

SignalGenerator::CodePhase SignalGenerator::code_phase(int index, uint64_t count) const {
  const SatelliteConfig& s = sats_.at(index);
  uint64_t n = count - count_start_;
  long double phase = static_cast<long double>(s.code_phase_chips) +
                      static_cast<long double>(n) * chip_rate_hz(index) / kSampleRate;
  long double whole = std::floor(phase);
  CodePhase p;
  int64_t chips = static_cast<int64_t>(whole);
  p.periods = chips / s.code_len;
  p.chip = chips % s.code_len;
  if (p.chip < 0) {
    p.chip += s.code_len;
    p.periods -= 1;
  }
  p.fraction = static_cast<double>(phase - whole);
  return p;
}

double SignalGenerator::carrier_phase(int index, uint64_t count) const {
  const SatelliteConfig& s = sats_.at(index);
  uint64_t n = count - count_start_;
  long double phase = static_cast<long double>(s.carrier_phase_cycles) +
                      static_cast<long double>(n) * carrier_hz(index) / kSampleRate;
  return static_cast<double>(phase);
}

int SignalGenerator::chip_value(int index, int64_t chip_in_period, int64_t period) const {
  const SatelliteConfig& s = sats_.at(index);
  int v = codes_.at(index).at(chip_in_period);
  if (!s.secondary.empty()) {
    int64_t len = static_cast<int64_t>(s.secondary.size());
    v ^= s.secondary[((period % len) + len) % len];
  }
  return v;
}

bool SignalGenerator::pulse_active(int band, uint64_t count) const {
  uint64_t n = count - count_start_;
  for (const PulseConfig& p : pulses_) {
    if (p.band != band || p.period_samples == 0) continue;
    if (static_cast<double>(n % p.period_samples) < p.duty * static_cast<double>(p.period_samples)) return true;
  }
  return false;
}

std::array<RawSample, kNumBands> SignalGenerator::next() {
  uint64_t n = count_++;
  std::array<double, kNumBands> re{};
  std::array<double, kNumBands> im{};

  // Sum satellites
  for (int k = 0; k < num_satellites(); ++k) {
    const SatelliteConfig& s = sats_[k];
    if (!s.enabled) continue;
    CodePhase p = code_phase(k, count_start_ + n);
    int bit = chip_value(k, p.chip, p.periods);
    if (s.boc && p.fraction >= 0.5) bit ^= 1;
    double a = amplitude(k) * (bit ? -1.0 : 1.0);
    long double cycles = static_cast<long double>(s.carrier_phase_cycles) +
                         static_cast<long double>(n) * carrier_hz(k) / kSampleRate;
    long double frac = cycles - std::floor(cycles);
    double angle = static_cast<double>(kTwoPi * frac);
    re[s.band] += a * std::cos(angle);
    im[s.band] += a * std::sin(angle);
  }

  // Add CW tones
  std::array<double, kNumBands> satellites_re = re;
  std::array<double, kNumBands> satellites_im = im;
  std::array<double, kNumBands> cw_re{};
  std::array<double, kNumBands> cw_im{};
  for (const CwTone& t : tones_) {
    long double cycles = static_cast<long double>(n) * t.offset_hz / kSampleRate;
    double angle = static_cast<double>(kTwoPi * (cycles - std::floor(cycles)));
    double a = std::sqrt(std::pow(10.0, t.power_db / 10.0));
    re[t.band] += a * std::cos(angle);
    im[t.band] += a * std::sin(angle);
    cw_re[t.band] += a * std::cos(angle);
    cw_im[t.band] += a * std::sin(angle);
  }

  // Add thermal noise and pulses
  std::array<RawSample, kNumBands> out{};
  for (int b = 0; b < kNumBands; ++b) {
    double noise_re = 0.0;
    double noise_im = 0.0;
    if (config_.noise) {
      noise_re = normal_(rng_);
      noise_im = normal_(rng_);
      re[b] += noise_re;
      im[b] += noise_im;
    }
    double pulse_re = 0.0;
    double pulse_im = 0.0;
    for (const PulseConfig& p : pulses_) {
      if (p.band != b || p.period_samples == 0) continue;
      if (static_cast<double>(n % p.period_samples) < p.duty * static_cast<double>(p.period_samples)) {
        double sigma = std::sqrt(std::pow(10.0, p.power_db / 10.0));
        double pr = sigma * normal_(rng_);
        double pi = sigma * normal_(rng_);
        re[b] += pr;
        im[b] += pi;
        pulse_re += pr;
        pulse_im += pi;
      }
    }
    double scale = config_.scale;
    analog_[b].clean = {(satellites_re[b] + noise_re) * scale, (satellites_im[b] + noise_im) * scale};
    analog_[b].cw = {cw_re[b] * scale, cw_im[b] * scale};
    analog_[b].pulse = {pulse_re * scale, pulse_im * scale};
    out[b].i = static_cast<int8_t>(quantize4(re[b] * config_.scale));
    out[b].q = static_cast<int8_t>(quantize4(im[b] * config_.scale));
  }
  return out;
}

uint32_t SignalGenerator::carrier_rate_word(int index) const {
  long double rate = static_cast<long double>(carrier_hz(index)) / kSampleRate * kTwo32;
  return static_cast<uint32_t>(static_cast<int32_t>(std::llround(rate)));
}

uint32_t SignalGenerator::code_rate_word(int index) const {
  long double rate = static_cast<long double>(chip_rate_hz(index)) / kSampleRate * kTwo32;
  return static_cast<uint32_t>(std::llround(rate));
}

void SignalGenerator::load_code_memory(int index, CodeMemory* memory, int mem_slot, int sec_slot) const {
  const SatelliteConfig& sat = sats_.at(index);
  if (sat.kind == CodeKind::kMemory) memory->load_primary(mem_slot, codes_.at(index));
  if (!sat.secondary.empty()) memory->load_secondary(sec_slot, sat.secondary);
}

Descriptor SignalGenerator::descriptor_for(int index, uint64_t start_count, int mem_slot, int sec_slot) const {
  const SatelliteConfig& sat = sats_.at(index);
  CodePhase p = code_phase(index, start_count);
  double carrier = carrier_phase(index, start_count);
  uint32_t frac = static_cast<uint32_t>(std::floor(static_cast<long double>(p.fraction) * kTwo32));
  uint32_t phase =
      static_cast<uint32_t>(std::floor(static_cast<long double>(carrier - std::floor(carrier)) * kTwo32));

  Descriptor d;
  if (sat.kind == CodeKind::kGpsCa) {
    d.start = lfsr_start_group(ca_lfsr_config(sat.id, 0), kCaLength, static_cast<int>(p.chip), frac, phase,
                               start_count);
  } else {
    d.start.code_memory = true;
    d.start.mem_slot = static_cast<uint8_t>(mem_slot);
    d.start.code_len = static_cast<uint16_t>(sat.code_len);
    d.start.start_chip = static_cast<uint16_t>(p.chip);
    d.start.start_frac = frac;
    d.start.start_phase = phase;
    d.start.start_count = start_count;
    d.start.start_at_count = true;
  }
  d.start.band = sat.band != 0;
  d.start.boc = sat.boc;
  if (!sat.secondary.empty()) {
    int64_t len = static_cast<int64_t>(sat.secondary.size());
    d.start.sec_slot = static_cast<uint8_t>(sec_slot);
    d.start.sec_len = static_cast<uint16_t>(len);
    d.start.start_sec = static_cast<uint16_t>(((p.periods % len) + len) % len);
    d.start.disc_four_quadrant = true;
  }

  d.update.carr_rate = static_cast<int32_t>(carrier_rate_word(index));
  d.update.code_rate = code_rate_word(index);
  d.update.int_len = 1;
  double chips_per_sample = chip_rate_hz(index) / kSampleRate;
  int spacing = static_cast<int>(std::lround(0.5 / chips_per_sample));
  if (spacing < 1) spacing = 1;
  if (spacing > kMaxSpacing) spacing = kMaxSpacing;
  d.update.spacing = static_cast<uint8_t>(spacing);
  return d;
}

}  // namespace olt_model
