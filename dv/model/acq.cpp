// Acquisition capture, grid and peaks

#include <algorithm>
#include <cstdlib>
#include <stdexcept>

#include "olt_model.h"

namespace olt_model {

bool AcqConfig::refused() const {
  if (code_len < 256 || (code_memory && code_len > 10230)) return true;
  if (coh_len < 1 || coh_len > 10 || coherent_samples() > 20480) return true;
  if (ncoh < 1 || ncoh > 16 || num_bins < 1 || num_bins > 128) return true;
  return false;
}

// Resampler

void AcqResampler::reset() { *this = AcqResampler(); }

AcqResampler::Output AcqResampler::step(uint64_t count, const Sample& sample, const AcqConfig& config) {
  Output out;
  if (!open_) {
    open_ = true;
    first_count_ = count;
    first_frac_ = phi_;
    sum_i_ = 0;
    sum_q_ = 0;
  }

  // Pre-wipe and integrate
  int y_i = 0;
  int y_q = 0;
  mix(sample, theta_, &y_i, &y_q);
  sum_i_ += y_i;
  sum_q_ += y_q;
  theta_ += static_cast<uint32_t>(config.prewipe_rate);

  // Advance the half-chip fraction and close the output sample on a carry
  uint64_t total = uint64_t(phi_) + config.resample_rate + (quarter_pending_ ? (uint64_t(1) << 31) : 0);
  quarter_pending_ = false;
  int carries = static_cast<int>(total >> 32);
  phi_ = static_cast<uint32_t>(total);
  if (carries > 0) {
    auto requantize = [&](int64_t s) {
      int64_t v = config.shift > 0 ? (s + (int64_t(1) << (config.shift - 1))) >> config.shift : s;
      return static_cast<int8_t>(std::clamp<int64_t>(v, -7, 7));
    };
    out.valid = true;
    out.index = index_;
    out.sample.i = requantize(sum_i_);
    out.sample.q = requantize(sum_q_);
    out.first_count = first_count_;
    out.first_frac = first_frac_;
    index_ = (index_ + carries) % config.half_chips();
    open_ = false;
  }
  return out;
}

bool AcqCaptureBuilder::add(const AcqResampler::Output& out) {
  if (!out.valid || capture_.samples.size() >= length_) return capture_.samples.size() >= length_;
  if (!started_) {
    if (out.index != 0) return false;
    started_ = true;
    capture_.count = out.first_count;
    capture_.frac = out.first_frac;
  }
  capture_.samples.push_back(out.sample);
  return capture_.samples.size() >= length_;
}

// Grid

std::vector<int8_t> acq_replica(const AcqConfig& config, const CodeMemory* memory) {
  int length = config.code_len;
  std::vector<int8_t> replica(2 * length);
  std::array<uint16_t, 2> state{config.lfsr[0].init, config.lfsr[1].init};
  for (int chip = 0; chip < length; ++chip) {
    int bit;
    if (config.code_memory) {
      if (!memory) throw std::logic_error("memory-code search without code memory");
      bit = memory->primary_chip(config.mem_slot, chip);
    } else {
      if (chip > 0) {
        for (int k = 0; k < 2; ++k) {
          const LfsrConfig& l = config.lfsr[k];
          bool reload = l.reset_chip != 0 && chip == l.reset_chip;
          state[k] = reload ? l.init : lfsr_step(state[k], l.taps, l.stages);
        }
      }
      bit = lfsr_output(state[0], config.lfsr[0].stages) ^ lfsr_output(state[1], config.lfsr[1].stages);
    }
    for (int half = 0; half < 2; ++half) {
      int8_t value = bit ? -1 : 1;
      if (config.boc && half == 1) value = static_cast<int8_t>(-value);
      replica[2 * chip + half] = value;
    }
  }
  return replica;
}

std::vector<uint32_t> acq_pass(const AcqConfig& config, const std::vector<int8_t>& replica, const AcqCapture& capture,
                               int pass, int u) {
  const int period = config.coherent_samples();
  const int span = 2 * config.code_len;
  const size_t needed = size_t(config.ncoh) * size_t(period);
  if (capture.samples.size() < needed) throw std::invalid_argument("capture shorter than the dwell");

  // Wipe off the bin's carrier from phase zero at snapshot sample 0
  uint32_t rate = static_cast<uint32_t>(config.bin_centre) +
                  static_cast<uint32_t>((static_cast<int64_t>(u) * config.bin_step) >> 1);
  std::vector<int32_t> z_i(needed);
  std::vector<int32_t> z_q(needed);
  uint32_t theta = 0;
  for (size_t k = 0; k < needed; ++k) {
    Sample s;
    s.i = capture.samples[k].i;
    s.q = capture.samples[k].q;
    int y_i, y_q;
    mix(s, theta, &y_i, &y_q);
    z_i[k] = y_i;
    z_q[k] = y_q;
    theta += rate;
  }

  // Repeat the replica so a period reads it without a modulo
  std::vector<int8_t> extended(span + period);
  for (size_t j = 0; j < extended.size(); ++j) extended[j] = replica[j % span];

  std::vector<uint32_t> sums(1024, 0);
  for (int c = 0; c < 1024; ++c) {
    int64_t p = 1024LL * pass + c;
    uint64_t total = 0;
    for (int m = 0; m < config.ncoh; ++m) {
      int64_t base = int64_t(m) * period;
      int64_t start = ((base - p) % span + span) % span;
      const int8_t* r = extended.data() + start;
      const int32_t* zi = z_i.data() + base;
      const int32_t* zq = z_q.data() + base;
      int64_t sum_i = 0;
      int64_t sum_q = 0;
      for (int j = 0; j < period; ++j) {
        sum_i += r[j] * zi[j];
        sum_q += r[j] * zq[j];
      }
      int64_t a = std::llabs(sum_i);
      int64_t b = std::llabs(sum_q);
      total += static_cast<uint64_t>(std::max(a, b) + std::min(a, b) / 2);
    }
    sums[c] = static_cast<uint32_t>(total);
  }
  return sums;
}

bool acq_near(const AcqConfig& config, const AcqPeak& a, const AcqPeak& b) {
  int64_t span = 2 * config.code_len;
  int64_t d = std::llabs(int64_t(a.p) - int64_t(b.p));
  int64_t circular = std::min(d, span - d);
  return circular <= config.excl && std::abs(a.b - b.b) <= 1;
}

void acq_insert(const AcqConfig& config, std::vector<AcqPeak>* list, const AcqPeak& cell) {
  for (const AcqPeak& e : *list) {
    if (acq_near(config, e, cell) && e.mag >= cell.mag) return;
  }
  list->erase(std::remove_if(list->begin(), list->end(),
                             [&](const AcqPeak& e) { return acq_near(config, e, cell); }),
              list->end());
  auto at = std::find_if(list->begin(), list->end(), [&](const AcqPeak& e) { return e.mag < cell.mag; });
  list->insert(at, cell);
  if (list->size() > 4) list->resize(4);
}

AcqResult acq_search(const AcqConfig& config, const AcqCapture& capture, const CodeMemory* memory) {
  if (config.refused()) throw std::invalid_argument("search configuration is refused");
  if (config.ncoh > config.periods_per_capture()) {
    throw std::logic_error("dwells over several captures are not modelled");
  }
  std::vector<int8_t> replica = acq_replica(config, memory);
  const int span = 2 * config.code_len;
  const int passes = (span + 1023) / 1024;

  // Grid, cell streams and the floor sum
  std::array<std::vector<AcqPeak>, 4> streams;
  uint64_t total = 0;
  for (int pass = 0; pass < passes; ++pass) {
    for (int b = 0; b < config.num_bins; ++b) {
      int u = 2 * b - (config.num_bins - 1);
      std::vector<uint32_t> sums = acq_pass(config, replica, capture, pass, u);
      for (int c = 0; c < 1024; ++c) {
        uint32_t p = static_cast<uint32_t>(1024 * pass + c);
        if (p >= uint32_t(span)) continue;
        total += sums[c];
        acq_insert(config, &streams[c >> 8], AcqPeak{p, b, u, sums[c]});
      }
    }
  }

  AcqResult result;
  for (const auto& stream : streams) {
    for (const AcqPeak& e : stream) acq_insert(config, &result.peaks, e);
  }
  unsigned __int128 recip = (static_cast<unsigned __int128>(1) << 40) / (uint64_t(span) * config.num_bins);
  unsigned __int128 floor = (static_cast<unsigned __int128>(total) * recip) >> 40;
  result.floor = floor > 0xFFFFFFFFu ? 0xFFFFFFFFu : static_cast<uint32_t>(floor);
  result.capture_count = capture.count;
  result.capture_frac = capture.frac;

  // Refine peak 0 at the half steps either side
  if (!result.peaks.empty()) {
    AcqPeak grid_peak = result.peaks[0];
    int pass = static_cast<int>(grid_peak.p / 1024);
    for (int du : {-1, 1}) {
      int u = grid_peak.u + du;
      std::vector<uint32_t> sums = acq_pass(config, replica, capture, pass, u);
      int best = -1;
      for (int c = 0; c < 1024; ++c) {
        if (1024 * pass + c >= span) break;
        if (best < 0 || sums[c] > sums[best]) best = c;
      }
      if (best >= 0 && sums[best] > result.peaks[0].mag) {
        result.peaks[0].p = static_cast<uint32_t>(1024 * pass + best);
        result.peaks[0].u = u;
        result.peaks[0].mag = sums[best];
      }
    }
    result.detect = uint64_t(result.peaks[0].mag) * 16 >= uint64_t(config.thresh) * result.floor;
  }
  return result;
}

const AcqResult& acq_pick_run(const AcqResult& first, const AcqResult& second, int* run) {
  uint32_t a = first.peaks.empty() ? 0 : first.peaks[0].mag;
  uint32_t b = second.peaks.empty() ? 0 : second.peaks[0].mag;
  if (run) *run = b > a ? 1 : 0;
  return b > a ? second : first;
}

}  // namespace olt_model
