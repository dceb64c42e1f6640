// Harness scenarios

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>

#include "lock_check.h"
#include "regmap.h"
#include "scenario_acq.h"
#include "tests.h"

using olt_model::Descriptor;
using olt_model::SatelliteConfig;

olt_model::LoopConfig default_loop_config() {
  // Third-order PLL near 15 Hz, FLL near 10 Hz and DLL near 1 Hz at 1 ms
  olt_model::LoopConfig loop;
  loop.pll_k1 = 0x0133;
  loop.pll_k2 = 0x402B;
  loop.pll_k3 = 0x000C;
  loop.fll_k1 = 0x00B3;
  loop.fll_k2 = 0x0265;
  loop.dll_k1 = 0x0048;
  loop.dll_k2 = 0xFC49;
  loop.aid_ratio = 2723;
  loop.pli_thresh = 3277;
  loop.fli_thresh = 3277;
  loop.cn0_on = 35 * 256;
  loop.cn0_off = 30 * 256;
  loop.cn0_window = 20;
  loop.lock_count = 10;
  return loop;
}

namespace {

constexpr uint64_t kFramesPerMs = 40000;

// Frames from the epoch to the end of a run, more than the 4,800 cycles that its record may take
constexpr uint64_t kEpochMarginFrames = 1000;

void scenario_open_sky(Harness& harness, const RunOptions& options) {
  if (options.sats < 1 || options.sats > 32) {
    harness.log.error("open_sky takes 1 to 32 GPS C/A satellites, got %d", options.sats);
    return;
  }
  uint64_t frames = uint64_t(options.ms * kFramesPerMs);
  harness.env.set_limit(12 * frames + 400000);

  // Draw the sky
  std::mt19937_64 rng(options.seed);
  std::uniform_real_distribution<double> doppler(-4000.0, 4000.0);
  std::uniform_real_distribution<double> cn0(38.0, 50.0);
  std::vector<int> sats;
  for (int k = 0; k < options.sats; k++) {
    SatelliteConfig sat;
    sat.id = 1 + k;
    sat.band = 0;
    sat.cn0_dbhz = cn0(rng);
    sat.doppler_hz = doppler(rng);
    sat.code_phase_chips = std::uniform_real_distribution<double>(0.0, 1023.0)(rng);
    sat.carrier_phase_cycles = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
    sats.push_back(harness.generator.add_satellite(sat));
  }

  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 2000;

  // Place the epoch late enough to see the end of the run and early enough for its record to reach memory
  if (frames < 2 * kEpochMarginFrames) {
    harness.log.error("open_sky needs at least %.2f ms", 2.0 * kEpochMarginFrames / kFramesPerMs);
    return;
  }
  uint64_t epoch = start + frames - kEpochMarginFrames;
  harness.set_epoch(epoch, 400000);

  // One channel per satellite, both loops in hardware
  for (int k = 0; k < options.sats; k++) {
    Descriptor desc = harness.generator.descriptor_for(sats[k], start);
    desc.start.start_at_count = true;
    desc.update.int_len = 1;
    desc.update.spacing = 10;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(k, desc);
    if (!harness.go(k)) harness.log.error("channel %d: go refused", k);
  }
  harness.log.info("%d channels started at sample %llu, epoch at %llu", options.sats, (unsigned long long)start,
                   (unsigned long long)epoch);

  harness.run_frames(start + frames - harness.current_frame());
  harness.settle_and_check();
  const olt_model::MeasRecord* record = harness.matched_meas.empty() ? nullptr : &harness.matched_meas.front();
  if (!record) harness.log.error("no measurement record matched");

  // Dumps that each lock detector needs, from the loop settings
  const olt_model::LoopConfig& loop = harness.shadow[0].update.loop;
  LockWindows windows = lock_windows(loop);
  harness.log.info("%.1f ms to the epoch at 1 ms a dump; after the first dump, phase lock needs %d dumps in phase, "
                   "frequency lock %d and code lock and C/N0 a window of %d",
                   double(epoch - start) / kFramesPerMs, windows.phase, windows.freq, windows.code);

  // Per-channel report against truth at the epoch
  std::printf("\n%4s %4s %6s %8s %9s %9s %8s %5s %7s %6s %8s\n", "ch", "prn", "cn0", "doppler", "prompt dB", "code err",
              "carr err", "dumps", "allowed", "lock", "C/N0 est");
  int phase_locked = 0;
  for (int k = 0; k < options.sats; k++) {
    const SatelliteConfig& sat = harness.generator.satellite(sats[k]);
    double power = 0;
    for (const olt_model::DumpRecord& dump : harness.matched_dumps[k]) {
      double i = dump.corr[2][0];
      double q = dump.corr[2][1];
      power += i * i + q * q;
    }
    size_t dumps = harness.matched_dumps[k].size();
    double power_db = dumps ? 10.0 * std::log10(power / double(dumps) + 1e-9) : 0.0;

    // Lock bits of every record against the detector rules, then those the epoch may hold
    std::vector<LockStep> steps = replay_lock(harness, k, harness.shadow[k].update.loop, harness.matched_dumps[k]);
    std::vector<const LockStep*> candidates = lock_at_epoch(steps, epoch);
    const LockStep* last = candidates.back();
    std::string allowed;
    allowed += last->phase_dumps >= windows.phase ? "P" : "-";
    allowed += last->freq_dumps >= windows.freq - 1 ? "F" : "-";
    allowed += last->window_dumps >= windows.code ? "C" : "-";

    double code_error = NAN;
    double carrier_error = NAN;
    std::string lock = "none";
    std::string cn0 = "-";
    if (record && record->entries[k].valid) {
      const olt_model::MeasEntry& entry = record->entries[k];
      auto truth = harness.generator.code_phase(sats[k], record->header.count);
      code_error = entry.chip + entry.code_frac / 4294967296.0 - (truth.chip + truth.fraction);
      code_error -= 1023.0 * std::round(code_error / 1023.0);
      double nco = entry.carr_cycles + (double(entry.carr_phase) - double(harness.shadow[k].start.start_phase)) / 4294967296.0;
      double truth_cycles = harness.generator.carrier_phase(sats[k], record->header.count) -
                            harness.generator.carrier_phase(sats[k], start);
      carrier_error = nco - truth_cycles;
      carrier_error -= std::round(carrier_error);
      lock = std::string(entry.lock.phase ? "P" : "-") + (entry.lock.freq ? "F" : "-") + (entry.lock.code ? "C" : "-");
      if (last->windows > 0) {
        char text[16];
        std::snprintf(text, sizeof text, "%.1f", entry.cn0 / 256.0);
        cn0 = text;
      }
      phase_locked += entry.lock.phase;

      // The epoch holds the lock state and C/N0 after a dump whose update may have merged by then
      bool found = false;
      for (const LockStep* step : candidates) found |= step->lock == entry.lock && step->cn0 == entry.cn0;
      if (!found) harness.log.error("channel %d: lock %s and C/N0 %u at the epoch follow no dump before it", k,
                                    lock.c_str(), entry.cn0);
      if ((entry.lock.phase && allowed[0] == '-') || (entry.lock.freq && allowed[1] == '-') ||
          (entry.lock.code && allowed[2] == '-')) {
        harness.log.error("channel %d: lock %s at the epoch before its detector window allows it", k, lock.c_str());
      }
      if (std::fabs(code_error) > 0.1 || std::fabs(carrier_error) > 0.1) {
        harness.log.error("channel %d: more than 0.1 chip or 0.1 cycle from truth at the epoch", k);
      }
    } else {
      harness.log.error("channel %d: no valid entry at the epoch", k);
    }
    std::printf("%4d %4d %6.1f %8.1f %9.1f %9.4f %8.3f %5d %7s %6s %8s\n", k, sat.id, sat.cn0_dbhz, sat.doppler_hz,
                power_db, code_error, carrier_error, last->phase_dumps, allowed.c_str(), lock.c_str(), cn0.c_str());
  }
  std::printf("\n%d of %d channels in phase lock at the epoch\n", phase_locked, options.sats);
  harness.latency.print("dump-to-NCO latency to the merge");
  if (harness.latency.worst * 12 > 1200) harness.log.error("latency above 1,200 cycles");
  if (harness.dump_matches == 0) harness.log.error("no dump record matched the model");
  for (uint64_t value : harness.meas_latency) {
    std::printf("measurement record in memory %llu cycles after the epoch\n", (unsigned long long)value);
    if (value > 4800) harness.log.error("measurement record later than 4,800 cycles");
  }
}

// Front-end registers used by the jammer scenario, offsets from the band base
constexpr uint32_t kBlankCtrl = 0x10;
constexpr uint32_t kBlankHoldoff = 0x14;
constexpr uint32_t kBlankCount = 0x18;
constexpr uint32_t kNotch0Ctrl = 0x20;
constexpr uint32_t kNotch0Phase = 0x28;

double notch_hz(uint32_t phase) {
  int32_t signed_phase = int32_t(phase << 8) >> 8;
  return signed_phase * 40e6 / 16777216.0;
}

void scenario_jammer(Harness& harness, const RunOptions& options) {
  const int count = 4;
  uint64_t frames = uint64_t(options.ms * kFramesPerMs);
  harness.env.set_limit(12 * frames + 600000);

  // Satellites, a CW at the given offset and pulses of the given duty on band 0
  std::mt19937_64 rng(options.seed);
  std::vector<int> sats;
  for (int k = 0; k < count; k++) {
    SatelliteConfig sat;
    sat.id = 1 + k;
    sat.cn0_dbhz = 46.0 + k;
    sat.doppler_hz = -2500.0 + 1700.0 * k;
    sat.code_phase_chips = std::uniform_real_distribution<double>(0.0, 1023.0)(rng);
    sat.carrier_phase_cycles = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
    sats.push_back(harness.generator.add_satellite(sat));
  }
  olt_model::CwTone tone;
  tone.offset_hz = options.cw_offset;
  tone.power_db = 3.5;
  harness.generator.add_cw(tone);
  olt_model::PulseConfig pulse;
  pulse.duty = options.pulse_duty;
  harness.generator.add_pulse(pulse);
  harness.log.info("CW at %.0f Hz, pulses with duty %.3f every %llu samples", tone.offset_hz, pulse.duty,
                   (unsigned long long)pulse.period_samples);

  // Notch 0 adapting, blanker above 13 input steps with a hold-off of 4 samples
  bring_up(harness);
  harness.enable_time_base();
  harness.write_front_end(0, kNotch0Ctrl, 1u | 2u | 5u << 8);
  harness.write_front_end(0, kBlankHoldoff, 4);
  harness.write_front_end(0, kBlankCtrl, 1u | 832u << 16);
  uint64_t enabled = harness.current_frame();

  uint64_t start = harness.current_frame() + 2000;
  uint64_t epoch = start + frames * 9 / 10;
  harness.set_epoch(epoch, 400000);
  for (int k = 0; k < count; k++) {
    Descriptor desc = harness.generator.descriptor_for(sats[k], start);
    desc.start.start_at_count = true;
    desc.update.int_len = 1;
    desc.update.spacing = 10;
    desc.update.loop = default_loop_config();

    // Short lock counts, so that lock can be reached and held within a few milliseconds
    desc.update.loop.lock_count = 4;
    desc.update.loop.cn0_window = 4;
    harness.write_descriptor(k, desc);
    if (!harness.go(k)) harness.log.error("channel %d: go refused", k);
  }

  // Watch the notch converge; readings from 48,000 samples after the enable on count towards the median
  std::printf("\n%10s %14s\n", "frame", "notch 0 (Hz)");
  std::vector<double> tracked;
  while (harness.current_frame() < start + frames) {
    harness.run_frames(std::min<uint64_t>(kFramesPerMs / 2, start + frames - harness.current_frame()));
    double hz = notch_hz(harness.apb.read(0x300 + kNotch0Phase));
    if (harness.current_frame() >= enabled + 48000) tracked.push_back(hz);
    std::printf("%10llu %14.0f\n", (unsigned long long)harness.current_frame(), hz);
  }
  if (tracked.empty()) {
    harness.log.error("no notch reading after convergence, run longer");
    return;
  }
  std::sort(tracked.begin(), tracked.end());
  double median = tracked[tracked.size() / 2];

  // Freeze the notch phase and the blank counter, then compare both with the model
  harness.write_front_end(0, kNotch0Ctrl, 1u | 5u << 8);
  harness.write_front_end(0, kBlankCtrl, 832u << 16);
  uint64_t frozen = harness.current_frame();
  harness.settle_and_check();
  uint32_t phase = harness.apb.read(0x300 + kNotch0Phase);
  uint32_t blanked = harness.apb.read(0x300 + kBlankCount);
  const olt_model::FrontEnd& model = harness.front_end[0];
  expect_eq(harness, phase, model.read_reg(kNotch0Phase), "NOTCH0_PHASE");
  expect_eq(harness, blanked, model.read_reg(kBlankCount), "BLANK_COUNT");
  uint64_t pulse_samples = 0;
  for (uint64_t n = enabled; n < frozen; n++) pulse_samples += harness.generator.pulse_active(0, n);
  std::printf("notch 0 median %.0f Hz over %zu readings, frozen at %.0f Hz, for a CW at %.0f Hz\n", median,
              tracked.size(), notch_hz(phase), options.cw_offset);
  std::printf("%u samples blanked, %llu pulse samples\n", blanked, (unsigned long long)pulse_samples);
  if (options.cw_offset != 0.0 && std::fabs(median - options.cw_offset) > 5000.0) {
    harness.log.error("median notch frequency is %.0f Hz away from the CW, limit 5 kHz", median - options.cw_offset);
  }
  if (blanked < 0.9 * pulse_samples) harness.log.error("fewer samples blanked than 90 %% of the pulse samples");

  // Channels on their signals at the epoch
  const olt_model::MeasRecord* record = harness.matched_meas.empty() ? nullptr : &harness.matched_meas.front();
  if (!record) harness.log.error("no measurement record matched");
  std::printf("\n%4s %4s %11s %9s %5s\n", "ch", "prn", "code err", "carr err", "lock");
  for (int k = 0; record && k < count; k++) {
    const olt_model::MeasEntry& entry = record->entries[k];
    auto truth = harness.generator.code_phase(sats[k], record->header.count);
    double code_error = entry.chip + entry.code_frac / 4294967296.0 - (truth.chip + truth.fraction);
    code_error -= 1023.0 * std::round(code_error / 1023.0);
    double nco = entry.carr_cycles + (double(entry.carr_phase) - double(harness.shadow[k].start.start_phase)) / 4294967296.0;
    double carrier_error = nco - (harness.generator.carrier_phase(sats[k], record->header.count) -
                                  harness.generator.carrier_phase(sats[k], start));
    carrier_error -= std::round(carrier_error);
    int lock = entry.lock.phase * 4 + entry.lock.freq * 2 + entry.lock.code;
    std::printf("%4d %4d %11.4f %9.3f %5d\n", k, harness.generator.satellite(sats[k]).id, code_error, carrier_error, lock);
    if (!entry.valid || std::fabs(code_error) > 0.1 || std::fabs(carrier_error) > 0.1) {
      harness.log.error("channel %d lost its signal under interference", k);
    }
    if (!entry.lock.phase || !entry.lock.code) harness.log.error("channel %d without phase and code lock", k);
  }
  if (harness.dump_matches < uint64_t(count) * uint64_t(options.ms - 1)) harness.log.error("too few dump records matched");
}

}  // namespace

void register_scenarios(std::vector<TestCase>& scenarios) {
  scenarios.push_back({"open_sky", 20000000, scenario_open_sky,
                       "GPS C/A sky on band 0, one channel per satellite, report against truth"});
  scenarios.push_back({"acq_cold", 80000000, scenario_acq_cold,
                       "cold searches of GPS C/A PRNs with hand-off, report against truth"});
  scenarios.push_back({"jammer", 20000000, scenario_jammer,
                       "CW and pulsed interference on band 0 with notch 0 and the blanker, against the model"});
}
