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

AcqResampler::Output AcqResampler::step(uint64_t count, uint64_t arrival, const Sample& sample,
                                        const AcqConfig& config) {
  Output out;
  if (!open_) {
    open_ = true;
    first_count_ = count;
    first_arrival_ = arrival;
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
    out.last_count = count;
    out.first_arrival = first_arrival_;
    out.last_arrival = arrival;
    out.first_frac = first_frac_;
    index_ = (index_ + carries) % config.half_chips();
    open_ = false;
  }
  return out;
}

bool AcqCaptureBuilder::add(const AcqResampler::Output& out) {
  if (!out.valid || capture_.samples.size() >= length_) return capture_.samples.size() >= length_;
  if (!started_) {
    if (out.index != 0 || out.first_arrival < first_frame_) return false;
    started_ = true;
    capture_.count = out.first_count;
    capture_.frac = out.first_frac;
    capture_.first_arrival = out.first_arrival;
  }
  capture_.samples.push_back(out.sample);
  capture_.last = out.last_count;
  capture_.last_arrival = out.last_arrival;
  return capture_.samples.size() >= length_;
}

int acq_run_captures(const AcqConfig& config) {
  int per_capture = config.periods_per_capture();
  if (config.ncoh <= per_capture) return 1;
  int passes = (config.half_chips() + 1023) / 1024;
  int per_dwell = (config.ncoh + per_capture - 1) / per_capture;
  return (passes * config.num_bins + 5) * per_dwell;
}

std::vector<AcqCapture> acq_take_captures(const AcqConfig& config, const std::vector<AcqResampler::Output>& outputs,
                                          uint64_t first_frame) {
  std::vector<AcqCapture> captures;
  int wanted = acq_run_captures(config);
  size_t next = 0;
  while (int(captures.size()) < wanted) {
    AcqCaptureBuilder builder(config, first_frame);
    bool complete = false;
    for (; next < outputs.size() && !complete; ++next) complete = builder.add(outputs[next]);
    if (!complete) break;
    captures.push_back(builder.capture());
    first_frame = builder.capture().last_arrival + kAcqCaptureGap;
  }
  return captures;
}

int acq_boc_step_replays(const AcqConfig& config) {
  if (config.ncoh > config.periods_per_capture()) return 1;
  int passes = (config.half_chips() + 1023) / 1024;
  return passes * config.num_bins + 2;
}

uint64_t acq_boc_step_frame(const AcqConfig& config, uint64_t run0_last) {
  return run0_last + uint64_t(acq_boc_step_replays(config)) * kAcqCaptureGap;
}

// Restart of the time base

void AcqRestartWatch::start(uint64_t first_count) {
  *this = AcqRestartWatch();
  first_count_ = first_count;
}

void AcqRestartWatch::frame(uint64_t count, uint64_t arrival) {
  if (count == first_count_ && seen_ && !restart_) {
    restart_ = true;
    restart_arrival_ = arrival;
  }
  seen_ = true;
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

std::vector<uint32_t> acq_pass_captures(const AcqConfig& config, const std::vector<int8_t>& replica,
                                        const std::vector<const AcqCapture*>& captures, int pass, int u) {
  const int period = config.coherent_samples();
  const int span = 2 * config.code_len;
  uint32_t rate = static_cast<uint32_t>(config.bin_centre) +
                  static_cast<uint32_t>((static_cast<int64_t>(u) * config.bin_step) >> 1);

  // Wipe off the bin's carrier from phase zero at snapshot sample 0 of each capture
  std::vector<int32_t> z_i;
  std::vector<int32_t> z_q;
  std::vector<int64_t> period_base;
  for (const AcqCapture* capture : captures) {
    size_t periods = std::min<size_t>(capture->samples.size() / size_t(period), size_t(config.ncoh) - period_base.size());
    size_t offset = z_i.size();
    uint32_t theta = 0;
    for (size_t k = 0; k < periods * size_t(period); ++k) {
      Sample s;
      s.i = capture->samples[k].i;
      s.q = capture->samples[k].q;
      int y_i, y_q;
      mix(s, theta, &y_i, &y_q);
      z_i.push_back(y_i);
      z_q.push_back(y_q);
      theta += rate;
    }
    for (size_t m = 0; m < periods; ++m) period_base.push_back(int64_t(offset + m * size_t(period)));
    if (int(period_base.size()) == config.ncoh) break;
  }
  if (int(period_base.size()) < config.ncoh) throw std::invalid_argument("captures shorter than the dwell");

  // Repeat the replica so a period reads it without a modulo
  std::vector<int8_t> extended(span + period);
  for (size_t j = 0; j < extended.size(); ++j) extended[j] = replica[j % span];

  std::vector<uint32_t> sums(1024, 0);
  for (int c = 0; c < 1024; ++c) {
    int64_t p = 1024LL * pass + c;
    uint64_t total = 0;
    for (int m = 0; m < config.ncoh; ++m) {
      // A period is whole code periods long, so its replica starts at -p whatever its place
      int64_t base = period_base[m];
      int64_t start = ((-p) % span + span) % span;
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

std::vector<uint32_t> acq_pass(const AcqConfig& config, const std::vector<int8_t>& replica, const AcqCapture& capture,
                               int pass, int u) {
  return acq_pass_captures(config, replica, {&capture}, pass, u);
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
  if (acq_run_captures(config) != 1) throw std::logic_error("a multi-capture dwell needs acq_search_run");
  return acq_search_run(config, {capture}, memory);
}

AcqResult acq_search_run(const AcqConfig& config, const std::vector<AcqCapture>& captures, const CodeMemory* memory) {
  if (config.refused()) throw std::invalid_argument("search configuration is refused");
  int wanted = acq_run_captures(config);
  if (int(captures.size()) != wanted) throw std::invalid_argument("wrong number of captures for the run");
  bool multi = config.ncoh > config.periods_per_capture();
  int per_dwell = multi ? (config.ncoh + config.periods_per_capture() - 1) / config.periods_per_capture() : 1;
  size_t next = 0;
  auto dwell_captures = [&]() {
    std::vector<const AcqCapture*> list;
    if (!multi) return std::vector<const AcqCapture*>{&captures[0]};
    for (int k = 0; k < per_dwell; ++k) list.push_back(&captures[next++]);
    return list;
  };

  std::vector<int8_t> replica = acq_replica(config, memory);
  const int span = 2 * config.code_len;
  const int passes = (span + 1023) / 1024;

  // Grid, cell streams and the floor sum
  std::array<std::vector<AcqPeak>, 4> streams;
  uint64_t total = 0;
  for (int pass = 0; pass < passes; ++pass) {
    for (int b = 0; b < config.num_bins; ++b) {
      int u = 2 * b - (config.num_bins - 1);
      std::vector<uint32_t> sums = acq_pass_captures(config, replica, dwell_captures(), pass, u);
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
  result.capture_count = captures[0].count;
  result.capture_frac = captures[0].frac;
  if (result.peaks.empty()) return result;

  // Refine peak 0: half steps on the same capture, or five fresh replays after a multi-capture grid
  AcqPeak grid_peak = result.peaks[0];
  int pass = static_cast<int>(grid_peak.p / 1024);
  std::vector<int> steps = multi ? std::vector<int>{-2, -1, 0, 1, 2} : std::vector<int>{-1, 1};
  bool first = true;
  for (int du : steps) {
    int u = grid_peak.u + du;
    size_t first_capture = multi ? next : 0;
    std::vector<uint32_t> sums = acq_pass_captures(config, replica, dwell_captures(), pass, u);
    int best = -1;
    for (int c = 0; c < 1024; ++c) {
      if (1024 * pass + c >= span) break;
      if (best < 0 || sums[c] > sums[best]) best = c;
    }
    if (best < 0) continue;
    if ((multi && first) || sums[best] > result.peaks[0].mag) {
      result.peaks[0].p = static_cast<uint32_t>(1024 * pass + best);
      result.peaks[0].u = u;
      result.peaks[0].mag = sums[best];
      result.capture_count = captures[first_capture].count;
      result.capture_frac = captures[first_capture].frac;
    }
    first = false;
  }
  // Require energy in peak 0 as well, so an empty grid (0 >= 0) does not detect (Acquisition, Refinement)
  result.detect = result.peaks[0].mag > 0 &&
                  uint64_t(result.peaks[0].mag) * 16 >= uint64_t(config.thresh) * result.floor;
  return result;
}

const AcqResult& acq_pick_run(const AcqResult& first, const AcqResult& second, int* run) {
  uint32_t a = first.peaks.empty() ? 0 : first.peaks[0].mag;
  uint32_t b = second.peaks.empty() ? 0 : second.peaks[0].mag;
  if (run) *run = b > a ? 1 : 0;
  return b > a ? second : first;
}

}  // namespace olt_model
