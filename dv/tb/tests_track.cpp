// Tracking tests with the reference model

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "regmap.h"
#include "tests.h"

using namespace regmap;
using olt_model::Descriptor;
using olt_model::SatelliteConfig;

// Add a C/A satellite with seeded code phase and carrier phase
int add_ca(Harness& harness, int prn, double doppler, double cn0, std::mt19937_64& rng, double code_phase) {
  SatelliteConfig sat;
  sat.id = prn;
  sat.band = 0;
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = doppler;
  sat.code_phase_chips = code_phase >= 0 ? code_phase : double(rng() % 1023000) / 1000.0;
  sat.carrier_phase_cycles = double(rng() % 1000) / 1000.0;
  return harness.generator.add_satellite(sat);
}

Descriptor track_descriptor(Harness& harness, int sat, uint64_t start, int int_len, int spacing) {
  Descriptor desc = harness.generator.descriptor_for(sat, start);
  desc.start.start_at_count = true;
  desc.update.int_len = uint8_t(int_len);
  desc.update.spacing = uint8_t(spacing);
  desc.update.loop = default_loop_config();
  return desc;
}

// All channels on one sample: same start sample, chip and rate
void start_aligned(Harness& harness, int channels, uint64_t start, int int_len) {
  std::mt19937_64 rng(99);
  for (int c = 0; c < channels; c++) {
    int sat = add_ca(harness, 1 + c % 32, -4000.0 + 83.0 * c, 44.0, rng);
    Descriptor desc = track_descriptor(harness, sat, start, int_len, 2 + c % 7);
    desc.start.start_chip = 1000;
    desc.start.start_frac = 0x8000'0000u;
    desc.start.lfsr = olt_model::ca_lfsr_config(1 + c % 32, 1000);
    desc.update.code_rate = harness.generator.code_rate_word(0);

    // Hold the code rate, so every integration ends on the same sample
    desc.update.code_mode = true;
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");
  }
}


namespace {

constexpr uint64_t kFramesPerMs = 40000;

// Check the dump-to-update latency against 1,200 cycles and the LATENCY_MAX register
void check_latency(Harness& harness, const char* title) {
  harness.latency.print(title);
  if (harness.latency.samples == 0) harness.log.error("no merged update seen");
  if (harness.latency.worst * 12 > 1200) {
    harness.log.error("dump-to-update latency %llu cycles exceeds 1,200", (unsigned long long)(12 * harness.latency.worst));
  }
  uint32_t reg = harness.apb.read(kLatencyMax);
  std::printf("LATENCY_MAX register: %u frames\n", reg);
  // The register also covers updates after the last one the model has checked
  if (reg < harness.latency.worst || reg * 12 > 1200) {
    harness.log.error("LATENCY_MAX %u frames, probe and model give at least %llu and the limit is 100", reg,
                      (unsigned long long)harness.latency.worst);
  }
}

void check_meas_latency(Harness& harness, uint64_t expected_records) {
  uint64_t worst = 0;
  for (uint64_t value : harness.meas_latency) worst = std::max(worst, value);
  std::printf("measurement records: %zu, worst epoch-to-memory %llu cycles at %d cycles write latency\n",
              harness.meas_latency.size(), (unsigned long long)worst, harness.axi.latency);
  if (harness.meas_latency.size() < expected_records) harness.log.error("measurement records missing");
  if (worst > 4800) harness.log.error("measurement record took %llu cycles, limit 4,800", (unsigned long long)worst);
}

void test_top_track(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 5, 1234.5, 45.0, rng);
  uint64_t start = harness.current_frame() + 400;
  harness.set_epoch(start + 2 * kFramesPerMs + 5555, 400000);
  Descriptor desc = track_descriptor(harness, sat, start, 1, 4);
  harness.log.info("channel 0 on PRN 5, start sample %llu", (unsigned long long)start);
  harness.write_descriptor(0, desc);
  expect_true(harness, harness.go(0), "go refused");
  // The channel waits for its start sample from the read stage that took the go
  uint32_t early = harness.apb.read(kChActive) & 1;
  uint32_t state = (harness.apb.read(regmap::desc(0, kChCtrl)) >> 4) & 3;
  harness.run_frames(100);
  uint32_t later = harness.apb.read(kChActive) & 1;
  if (!early || !later || state != 1) {
    harness.log.error("while waiting: CH_ACTIVE bit 0 reads %u just after the go and %u 100 frames later, "
                      "CH_CTRL state %u, expected 1, 1 and 1", early, later, state);
  }

  harness.run_frames(400 + 3 * kFramesPerMs);
  harness.settle_and_check();

  if (harness.dump_matches < 2) harness.log.error("only %llu dump records matched", (unsigned long long)harness.dump_matches);
  if (harness.meas_matches != 1) harness.log.error("%llu measurement records matched, expected 1",
                                                   (unsigned long long)harness.meas_matches);
  check_latency(harness, "dump-to-update latency");
  check_meas_latency(harness, 1);

  // The measured phase must sit on the signal
  if (!harness.matched_meas.empty()) {
    const olt_model::MeasRecord& record = harness.matched_meas.front();
    const olt_model::MeasEntry& entry = record.entries[0];
    auto truth = harness.generator.code_phase(sat, record.header.count);
    double error = entry.chip + entry.code_frac / 4294967296.0 - (truth.chip + truth.fraction);
    error -= 1023.0 * std::round(error / 1023.0);
    std::printf("channel 0 code error at the epoch: %.4f chips\n", error);
    if (!entry.valid || std::fabs(error) > 0.5) harness.log.error("channel 0 off the signal at the epoch");
  }
}

void test_top_all96(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 3000;
  start_aligned(harness, 96, start, 1);
  harness.run_frames(start - harness.current_frame() + 3 * kFramesPerMs);
  harness.settle_and_check();

  // Every channel dumps on the same samples
  bool aligned = true;
  for (int c = 1; c < 96; c++) {
    if (harness.matched_dumps[c].empty() || harness.matched_dumps[0].empty() ||
        harness.matched_dumps[c].front().count != harness.matched_dumps[0].front().count) aligned = false;
  }
  expect_true(harness, aligned, "channels do not dump on one sample");
  if (harness.dump_matches < 96 * 2) harness.log.error("only %llu dump records matched", (unsigned long long)harness.dump_matches);
  check_latency(harness, "dump-to-update latency, 96 channels dumping on one sample");
  std::printf("latency_target: worst %llu cycles (limit 1,200)\n", (unsigned long long)(12 * harness.latency.worst));
}

void test_top_meas_latency(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 3000;
  // Place the epoch two frames after a dump of every channel, so dump bursts compete with it
  harness.set_epoch(start + 2 * kFramesPerMs + 881, 400000);
  start_aligned(harness, 96, start, 1);

  harness.run_frames(start - harness.current_frame() + 2 * kFramesPerMs + 2000);
  harness.settle_and_check();
  check_meas_latency(harness, 1);
  std::printf("meas_target: worst %llu cycles (limit 4,800)\n",
              (unsigned long long)(harness.meas_latency.empty() ? 0 : harness.meas_latency.front()));
}

}  // namespace

// Run until the channels have processed a frame. Ring draining ticks the clock in the background,
// so a fixed cycle count would overrun the frame on long runs.
static void run_to_frame(Harness& harness, uint64_t frame) {
  while (harness.current_frame() < frame) harness.run_frames(std::min<uint64_t>(1000, frame - harness.current_frame()));
}

// Epochs at 100 Hz while the memory holds the first record past the second epoch
void test_top_meas_hold(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 600;
  for (int c = 0; c < 2; c++) {
    int sat = add_ca(harness, 3 + 7 * c, -1500.0 + 2100.0 * c, 46.0, rng);
    harness.write_descriptor(c, track_descriptor(harness, sat, start, 1, 4));
    expect_true(harness, harness.go(c), "go refused");
  }
  const uint64_t period = 400000;
  uint64_t first = start + 3000;
  uint64_t second = first + period;
  harness.set_epoch(first, period);
  harness.held_epochs.insert(second);
  harness.apb.write(kIrqStatus, kIrqAll);

  // Stall every write address from just before the first epoch to just after the second
  run_to_frame(harness, first - 200);
  harness.log.info("memory stalled from frame %llu", (unsigned long long)harness.current_frame());
  harness.axi.aw_ready_percent = 0;
  run_to_frame(harness, second - 100);
  harness.log.info("EPOCH_DROP read at frame %llu, 100 frames before the second epoch",
                   (unsigned long long)harness.current_frame());
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqEpochDrop, 0, "EPOCH_DROP before the second epoch");

  // Find the frame in which the drop shows: the decision is taken in the epoch frame's slot 0 read stage
  uint64_t seen = 0;
  while (!seen && harness.current_frame() < second + 200) {
    ApbResult read = harness.apb.transfer(false, kIrqStatus, 0);
    if (read.rdata & kIrqEpochDrop) {
      seen = read.setup_cycle;
      uint64_t decision = harness.read_stage(second, 0);
      harness.log.info("EPOCH_DROP first read set %lld cycles after the second epoch's decision",
                       (long long)read.done_cycle - (long long)decision);
      if (read.done_cycle < decision) harness.log.error("EPOCH_DROP set before the second epoch's decision");
    }
  }
  if (!seen) harness.log.error("EPOCH_DROP not set within 200 frames of the second epoch");
  run_to_frame(harness, second + 200);
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqEpochDrop, kIrqEpochDrop, "EPOCH_DROP after the second epoch");
  harness.drain_rings();
  if (harness.meas_matches + harness.received_meas.size() != 0) {
    harness.log.error("a measurement record reached memory while every write address was stalled");
  }
  harness.log.info("memory released at frame %llu", (unsigned long long)harness.current_frame());
  harness.axi.aw_ready_percent = 100;

  // Third epoch is taken again, with the drop counted in its header
  harness.apb.write(kIrqStatus, kIrqEpochDrop);
  run_to_frame(harness, first + 2 * period + 2000);
  harness.settle_and_check();
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqEpochDrop, 0, "EPOCH_DROP after the third epoch");
  expect_eq(harness, harness.meas_matches, 2, "measurement records matched");
  for (const olt_model::MeasRecord& record : harness.matched_meas) {
    std::printf("epoch %llu: sequence %u, dropped %u\n", (unsigned long long)record.header.count,
                record.header.sequence, record.header.dropped);
  }
  if (harness.dump_matches < 2 * 18) harness.log.error("only %llu dump records matched", (unsigned long long)harness.dump_matches);
}

namespace {

constexpr double kFastChipRate = 10.23e6;
constexpr uint64_t kPathMergeFrames = 100;

struct PathChannel {
  int channel;
  int sat;  // -1 for the LFSR channel, which sees noise only
  Descriptor desc;
  std::vector<uint64_t> dumps;
};

// Memory-code satellite at 10.23 Mcps, strong enough to show in integrations of a few microseconds
SatelliteConfig fast_memory_sat(int band, int length, uint64_t seed, double doppler, std::mt19937_64& rng) {
  SatelliteConfig sat;
  sat.id = int(seed);
  sat.band = band;
  sat.kind = olt_model::CodeKind::kMemory;
  sat.code_len = length;
  sat.chip_rate = kFastChipRate;
  sat.memory_seed = seed;
  sat.cn0_dbhz = 60.0;
  sat.doppler_hz = doppler + double(rng() % 1000) / 10.0;
  sat.code_phase_chips = double(rng() % uint64_t(length * 1000)) / 1000.0;
  sat.carrier_phase_cycles = double(rng() % 1000) / 1000.0;
  return sat;
}

// Code aiding ratio of a 10.23 Mcps code on a carrier, times 2^22
uint16_t fast_aid_ratio(double carrier_hz) { return uint16_t(std::lround(kFastChipRate / carrier_hz * 4194304.0)); }

}  // namespace

// The path of top_track in under 2,000 frames, short enough for the gate-level netlist: three channels of
// lane 0 on codes of 31 to 82 chips, hardware loops, dumps through the ring and one epoch
void test_top_gate_path(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);

  // Load the codes: 63 chips with BOC(1,1) on band 0, 41 chips and a 10-bit secondary on band 1
  SatelliteConfig boc = fast_memory_sat(0, 63, 500 + options.seed, 1800.0, rng);
  boc.boc = true;
  SatelliteConfig overlay = fast_memory_sat(1, 41, 600 + options.seed, -2600.0, rng);
  overlay.secondary = {0, 0, 0, 0, 1, 1, 0, 1, 0, 1};
  int boc_sat = harness.generator.add_satellite(boc);
  int overlay_sat = harness.generator.add_satellite(overlay);
  harness.load_memory_code(0, harness.generator.primary_code(boc_sat));
  harness.load_memory_code(1, harness.generator.primary_code(overlay_sat));
  harness.load_secondary_code(0, overlay.secondary);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 300;

  // Describe the channels, each ending its first integration at its first code epoch
  std::vector<PathChannel> path;
  path.push_back({0, boc_sat, harness.generator.descriptor_for(boc_sat, start, 0), {}});
  path.back().desc.update.spacing = 1;
  path.back().desc.update.loop = default_loop_config();
  path.back().desc.update.loop.aid_ratio = fast_aid_ratio(olt_model::kCarrierL1);

  path.push_back({5, overlay_sat, harness.generator.descriptor_for(overlay_sat, start, 1, 0), {}});
  path.back().desc.update.int_len = 2;
  path.back().desc.update.spacing = 2;
  path.back().desc.update.loop = default_loop_config();
  path.back().desc.update.loop.aid_ratio = fast_aid_ratio(olt_model::kCarrierL5);

  std::array<olt_model::LfsrConfig, 2> lfsr{};
  lfsr[0] = olt_model::LfsrConfig{0x12, 5, 0x1F, 0, 0};
  lfsr[1] = olt_model::LfsrConfig{0x9, 4, 0x5, 0, 0};
  Descriptor noise;
  noise.start = olt_model::lfsr_start_group(lfsr, 31, int(rng() % 31), uint32_t(rng()), uint32_t(rng()), start);
  noise.update.carr_rate = int32_t(std::lround(-850.0 * 4294967296.0 / olt_model::kSampleRate));
  noise.update.code_rate = uint32_t(std::llround(kFastChipRate / olt_model::kSampleRate * 4294967296.0));
  noise.update.int_len = 3;
  noise.update.spacing = 3;
  noise.update.loop = default_loop_config();
  noise.update.loop.aid_ratio = fast_aid_ratio(olt_model::kCarrierL1);
  path.push_back({11, -1, noise, {}});

  for (PathChannel& item : path) {
    Descriptor& desc = item.desc;
    desc.start.start_epoch = uint8_t(desc.update.int_len - 1);
    item.dumps = predict_dumps(start, desc.start.start_chip, desc.start.start_frac, desc.update.code_rate,
                               desc.start.code_len, desc.start.start_epoch, desc.update.int_len, 4);
  }

  // Place the epoch after every channel's second dump has merged, the first one the loops act on
  uint64_t epoch = 0;
  uint64_t end = 0;
  for (const PathChannel& item : path) {
    epoch = std::max(epoch, item.dumps[1] + kPathMergeFrames + 10);
    end = std::max(end, item.dumps[3] + 130);
  }
  end = std::max(end, epoch + 410);
  harness.set_epoch(epoch, 400000);

  // Start the channels
  for (const PathChannel& item : path) {
    harness.write_descriptor(item.channel, item.desc);
    expect_true(harness, harness.go(item.channel), "go refused");
    harness.log.info("channel %d: L %d, INT_LEN %d, %s, dumps expected at %llu, %llu, %llu and %llu", item.channel,
                     item.desc.start.code_len, item.desc.update.int_len,
                     item.sat < 0 ? "LFSR on noise" : item.desc.start.band ? "band 1 memory code" : "band 0 memory code",
                     (unsigned long long)item.dumps[0], (unsigned long long)item.dumps[1],
                     (unsigned long long)item.dumps[2], (unsigned long long)item.dumps[3]);
  }
  harness.log.info("start sample %llu, epoch %llu, run to frame %llu", (unsigned long long)start,
                   (unsigned long long)epoch, (unsigned long long)end);

  // Hand both loops to firmware between the second and third dumps without loading a rate. The fourth dump then
  // reports the NCO words it ran on, which the third dump's update set, because loop updates of a few hertz
  // change no correlation of these short integrations.
  std::vector<const PathChannel*> order;
  for (const PathChannel& item : path) order.push_back(&item);
  std::sort(order.begin(), order.end(), [](const PathChannel* a, const PathChannel* b) { return a->dumps[1] < b->dumps[1]; });
  for (const PathChannel* item : order) {
    run_to_frame(harness, item->dumps[1] + 10);
    olt_model::UpdateGroup update = harness.shadow[item->channel].update;
    update.carr_mode = true;
    update.code_mode = true;
    harness.arm(item->channel, update);
    harness.log.info("channel %d: both loops armed to firmware", item->channel);
  }

  run_to_frame(harness, end);
  harness.settle_and_check(2400);

  // Four dumps of each channel in memory, the first one out of the loops and the fourth in firmware mode
  for (const PathChannel& item : path) {
    const auto& dumps = harness.matched_dumps[item.channel];
    if (dumps.size() < 4) {
      harness.log.error("channel %d: %zu dump records, expected at least 4", item.channel, dumps.size());
      continue;
    }
    bool first_ok = dumps[0].first && !dumps[1].first && !dumps[2].first && !dumps[3].first;
    bool mode_ok = !dumps[2].carr_mode && !dumps[2].code_mode && dumps[3].carr_mode && dumps[3].code_mode;
    if (!first_ok || !mode_ok) {
      harness.log.error("channel %d: first bits %d %d %d %d and loop modes %d%d then %d%d, expected 1 0 0 0, 00 then 11",
                        item.channel, int(dumps[0].first), int(dumps[1].first), int(dumps[2].first),
                        int(dumps[3].first), int(dumps[2].carr_mode), int(dumps[2].code_mode),
                        int(dumps[3].carr_mode), int(dumps[3].code_mode));
    }
    std::printf("channel %d: rates %d and %u from the third dump's update, %d and %u in the fourth dump\n",
                item.channel, dumps[2].carr_rate, dumps[2].code_rate, dumps[3].carr_rate, dumps[3].code_rate);
    if (dumps[3].carr_rate != dumps[2].carr_rate || dumps[3].code_rate != dumps[2].code_rate) {
      harness.log.error("channel %d: the fourth dump ran on rates other than those of the third dump's update",
                        item.channel);
    }
    if (dumps[2].carr_rate == item.desc.update.carr_rate && dumps[2].code_rate == item.desc.update.code_rate) {
      harness.log.error("channel %d: the loops left both NCO words at their start values", item.channel);
    }
  }
  if (harness.meas_matches != 1) {
    harness.log.error("%llu measurement records matched, expected 1", (unsigned long long)harness.meas_matches);
  }
  check_latency(harness, "dump-to-update latency");
  check_meas_latency(harness, 1);
  expect_eq(harness, harness.apb.read(kDumpRing + kRingDropCount), 0, "dump ring DROP_COUNT");
  expect_eq(harness, harness.apb.read(kMeasRing + kRingDropCount), 0, "measurement ring DROP_COUNT");
  expect_eq(harness, harness.apb.read(kLoopDropCount), 0, "LOOP_DROP_COUNT");
  if (harness.matched_meas.empty()) return;

  // The epoch entry runs on the words of the last update merged by then
  const olt_model::MeasRecord& record = harness.matched_meas.front();
  for (const PathChannel& item : path) {
    const olt_model::MeasEntry& entry = record.entries[item.channel];
    const auto& dumps = harness.matched_dumps[item.channel];
    size_t merged = 0;
    for (const ProbeEvent& event : harness.probe.events[item.channel]) {
      if (event.count <= record.header.count) merged++;
    }
    if (!entry.valid || merged < 2 || merged > dumps.size()) {
      harness.log.error("channel %d: entry valid %d with %zu updates merged by the epoch and %zu dumps",
                        item.channel, int(entry.valid), merged, dumps.size());
      continue;
    }
    const olt_model::DumpRecord& dump = dumps[merged - 1];
    std::printf("channel %d at the epoch: update of dump %llu, carrier rate %d (start %d), code rate %u (start %u)\n",
                item.channel, (unsigned long long)dump.count, entry.carr_rate, item.desc.update.carr_rate,
                entry.code_rate, item.desc.update.code_rate);
    if (entry.carr_rate != dump.carr_rate || entry.code_rate != dump.code_rate) {
      harness.log.error("channel %d: epoch rates %d and %u, the update of dump %llu carried %d and %u",
                        item.channel, entry.carr_rate, entry.code_rate, (unsigned long long)dump.count,
                        dump.carr_rate, dump.code_rate);
    }

    // The measured code phase sits on the signal
    if (item.sat < 0) continue;
    int length = item.desc.start.code_len;
    auto truth = harness.generator.code_phase(item.sat, record.header.count);
    double error = entry.chip + entry.code_frac / 4294967296.0 - (truth.chip + truth.fraction);
    error -= length * std::round(error / length);
    std::printf("channel %d code error at the epoch: %.4f chips\n", item.channel, error);
    if (std::fabs(error) > 0.5) harness.log.error("channel %d off the signal at the epoch", item.channel);
  }
}

// The gate path against a memory that raises awready and wready only beside their valid
void test_axi_ready_after_valid(Harness& harness, const RunOptions& options) {
  harness.axi.ready_after_valid = true;
  harness.axi.aw_ready_percent = 50;
  harness.axi.w_ready_percent = 70;
  test_top_gate_path(harness, options);
  std::printf("bursts %llu, beats %llu, most outstanding %d, valid waiting for its ready in %llu AW and %llu W cycles\n",
              (unsigned long long)harness.axi.bursts(), (unsigned long long)harness.axi.beats(),
              harness.axi.max_outstanding_seen(), (unsigned long long)harness.axi.aw_stall_cycles(),
              (unsigned long long)harness.axi.w_stall_cycles());
  if (harness.axi.aw_stall_cycles() == 0 || harness.axi.w_stall_cycles() == 0) {
    harness.log.error("no AW or no W transfer waited for its ready");
  }
}

namespace {

constexpr uint32_t kFifthChipRate = 0x33333333u;

struct HighBitsChannel {
  const char* what;
  int code_len;
  int start_chip;
  std::array<olt_model::LfsrConfig, 2> lfsr;
  // Bits ORed into each state field above the stage count after the matching state is found
  std::array<uint16_t, 2> state_high;
};

// Each channel sets bits above the stage count whose AND with the taps' upper bits has odd parity in
// the fields named and even parity (or none) in the others, so that each case shows on its own.
const HighBitsChannel kHighBits[] = {
    {"state fields", 100, 50, {{{0x1292, 2, 0x0003, 0, 0x24A9}, {0, 0, 0, 0, 0}}}, {{0, 0}}},
    {"INIT at chip 0", 63, 10, {{{0x2A52, 5, 0x225F, 0, 0}, {0, 0, 0, 0, 0}}}, {{0x1100, 0}}},
    {"LFSR 2 INIT at chip 0 and RESET_CHIP 40", 63, 30,
     {{{0x0012, 5, 0x001F, 0, 0}, {0x1561, 6, 0x056B, 40, 0}}}, {{0, 0x2000}}},
    {"every field of both LFSRs, RESET_CHIP 50", 90, 70,
     {{{0x3B00, 13, 0x3FFF, 50, 0}, {0x3FFE, 3, 0x000D, 60, 0}}}, {{0x2000, 0x0010}}},
};

void test_lfsr_high_bits(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();

  // Start every channel on a running time base, channel 0 at the frame the go reaches
  uint64_t start = harness.current_frame() + 400;
  int count = int(sizeof(kHighBits) / sizeof(kHighBits[0]));
  for (int c = 0; c < count; c++) {
    const HighBitsChannel& item = kHighBits[c];
    Descriptor desc;
    desc.start.code_len = uint16_t(item.code_len);
    desc.start.lfsr = item.lfsr;
    desc.start.start_chip = uint16_t(item.start_chip);
    desc.start.start_phase = uint32_t(rng());
    if (c > 0) {
      int first = (item.start_chip - olt_model::kCodeLead + item.code_len) % item.code_len;
      for (int k = 0; k < 2; k++) {
        olt_model::LfsrConfig& lfsr = desc.start.lfsr[k];
        uint16_t mask = uint16_t((1u << lfsr.stages) - 1);
        olt_model::LfsrConfig low = lfsr;
        low.taps &= mask;
        low.init &= mask;
        lfsr.state = lfsr.stages ? uint16_t(olt_model::lfsr_state_at(low, item.code_len, first) | item.state_high[k]) : 0;
      }
      desc.start.start_at_count = true;
      desc.start.start_count = start;
    }
    desc.update.carr_rate = int32_t(std::lround((700.0 + 450.0 * c) * 4294967296.0 / olt_model::kSampleRate));
    desc.update.code_rate = kFifthChipRate;
    desc.update.int_len = 1;
    desc.update.spacing = 3;
    desc.update.carr_mode = true;
    desc.update.code_mode = true;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");
    harness.log.info("channel %d: %s, L %d, START_CHIP %d, LFSR 1 taps 0x%04x INIT 0x%04x state 0x%04x, LFSR 2 "
                     "taps 0x%04x INIT 0x%04x state 0x%04x", c, item.what, item.code_len, item.start_chip,
                     desc.start.lfsr[0].taps, desc.start.lfsr[0].init, desc.start.lfsr[0].state,
                     desc.start.lfsr[1].taps, desc.start.lfsr[1].init, desc.start.lfsr[1].state);
  }

  // Run four integrations of the longest code after the last start
  uint64_t end = std::max(start, harness.last_go_frame + olt_model::kStartLeadMin) + 4 * 500 + 200;
  run_to_frame(harness, end);
  harness.settle_and_check();

  // Check that every channel dumped across chip 0 at least twice
  for (int c = 0; c < count; c++) {
    size_t want = size_t(2000 / (5 * kHighBits[c].code_len));
    std::printf("channel %d (%s): %zu dump records\n", c, kHighBits[c].what, harness.matched_dumps[c].size());
    if (harness.matched_dumps[c].size() < want) {
      harness.log.error("channel %d: %zu dump records, expected at least %zu", c, harness.matched_dumps[c].size(), want);
    }
  }
  std::printf("LFSR bits above the stage count: %llu dump records matched\n", (unsigned long long)harness.dump_matches);
}

}  // namespace

void register_refusal_tests(std::vector<TestCase>& tests);
void register_memcode_tests(std::vector<TestCase>& tests);

void register_track_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_track", 4000000, test_top_track,
                   "one channel end to end, dumps and measurements against the model"});
  tests.push_back({"top_all96", 2500000, test_top_all96, "all 96 channels dump in one sample, latency to the merge"});
  tests.push_back({"top_meas_latency", 2500000, test_top_meas_latency,
                   "measurement record in memory within 4,800 cycles of the epoch"});
  tests.push_back({"top_meas_hold", 11000000, test_top_meas_hold,
                   "epochs at 100 Hz with the latch held by a stalled memory, dropped epoch counted"});
  tests.push_back({"top_gate_path", 200000, test_top_gate_path,
                   "three short-code channels through dumps, loop updates, a commit, rings and one epoch"});
  tests.push_back({"axi_ready_after_valid", 200000, test_axi_ready_after_valid,
                   "top_gate_path against a memory whose awready and wready wait for their valid"});
  tests.push_back({"top_lfsr_high_bits", 200000, test_lfsr_high_bits,
                   "LFSR taps, INIT and state fields with bits above the stage count, dumps against the model"});
  register_refusal_tests(tests);
  register_memcode_tests(tests);
}
