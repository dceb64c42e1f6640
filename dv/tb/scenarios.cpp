// Harness scenarios

#include <cmath>
#include <cstdio>
#include <random>

#include "regmap.h"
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
  loop.cn0_on = 35 * 256;
  loop.cn0_off = 30 * 256;
  loop.cn0_window = 20;
  loop.lock_count = 10;
  return loop;
}

namespace {

constexpr uint64_t kFramesPerMs = 40000;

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
  uint64_t epoch = start + frames / 2;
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

  // Per-channel report against truth
  std::printf("\n%4s %4s %8s %9s %11s %11s %7s %5s\n", "ch", "prn", "cn0", "doppler", "prompt dB", "code err", "carr err",
              "lock");
  const olt_model::MeasRecord* record = harness.matched_meas.empty() ? nullptr : &harness.matched_meas.front();
  for (int k = 0; k < options.sats; k++) {
    const SatelliteConfig& sat = harness.generator.satellite(sats[k]);
    double power = 0;
    int dumps = 0;
    for (const olt_model::DumpRecord& dump : harness.matched_dumps[k]) {
      double i = dump.corr[2][0];
      double q = dump.corr[2][1];
      power += i * i + q * q;
      dumps++;
    }
    double power_db = dumps ? 10.0 * std::log10(power / dumps + 1e-9) : 0.0;
    double code_error = NAN;
    double carrier_error = NAN;
    int lock = 0;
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
      lock = entry.lock.phase * 4 + entry.lock.freq * 2 + entry.lock.code;
    }
    std::printf("%4d %4d %8.1f %9.1f %11.1f %11.4f %7.3f %5d\n", k, sat.id, sat.cn0_dbhz, sat.doppler_hz, power_db,
                code_error, carrier_error, lock);
  }
  std::printf("\n");
  harness.latency.print("dump-to-NCO latency to the merge");
  if (harness.latency.worst * 12 > 1200) harness.log.error("latency above 1,200 cycles");
  if (harness.dump_matches == 0) harness.log.error("no dump record matched the model");
  for (uint64_t value : harness.meas_latency) {
    std::printf("measurement record in memory %llu cycles after the epoch\n", (unsigned long long)value);
    if (value > 4800) harness.log.error("measurement record later than 4,800 cycles");
  }
}

void scenario_unavailable(Harness& harness, const char* name, const char* reason) {
  std::printf("olt_sim: scenario %s is not available: %s\n", name, reason);
  harness.log.error("scenario %s cannot run", name);
}

}  // namespace

void register_scenarios(std::vector<TestCase>& scenarios) {
  scenarios.push_back({"open_sky", 20000000, scenario_open_sky,
                       "GPS C/A sky on band 0, one channel per satellite, report against truth"});
  scenarios.push_back({"acq_cold", 1000,
                       [](Harness& harness, const RunOptions&) {
                         scenario_unavailable(harness, "acq_cold", "acquisition and hand-off are not in the harness yet");
                       },
                       "cold search and hand-off (not available)"});
  scenarios.push_back({"jammer", 1000,
                       [](Harness& harness, const RunOptions&) {
                         scenario_unavailable(harness, "jammer", "the front end's notches and blanker are not in the harness yet");
                       },
                       "CW and pulsed interference (not available)"});
}
