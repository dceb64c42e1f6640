// Corner cases, AXI stress and design-review cases

#include <cmath>
#include <cstdio>
#include <limits>

#include "regmap.h"
#include "tests.h"

using namespace regmap;
using olt_model::Descriptor;
using olt_model::SatelliteConfig;
using olt_model::UpdateGroup;

namespace {

constexpr uint64_t kFramesPerMs = 40000;
constexpr uint64_t kForever = std::numeric_limits<uint64_t>::max();

void require_matches(Harness& harness, uint64_t dumps, uint64_t meas) {
  if (harness.dump_matches < dumps)
    harness.log.error("%llu dump records matched, expected at least %llu", (unsigned long long)harness.dump_matches,
                      (unsigned long long)dumps);
  if (harness.meas_matches < meas)
    harness.log.error("%llu measurement records matched, expected at least %llu",
                      (unsigned long long)harness.meas_matches, (unsigned long long)meas);
}

// Run until the design has passed a frame
void run_to_frame(Harness& harness, uint64_t frame) {
  while (harness.current_frame() < frame) harness.run_frames(std::min<uint64_t>(1000, frame - harness.current_frame()));
}

// Cycles from the start of an APB write to its completion, measured on a harmless write
int calibrate_write(Harness& harness, uint32_t addr, uint32_t value) {
  ApbResult result = harness.apb.transfer(true, addr, value);
  return int(result.done_cycle - result.setup_cycle);
}

// Start a write so that it completes at `done`, if the access time holds
uint64_t write_at(Harness& harness, uint64_t done, int access, uint32_t addr, uint32_t value) {
  while (harness.env.cycle() < done - access) harness.env.run(1);
  harness.apb.start(true, addr, value);
  while (harness.apb.busy()) harness.env.tick();
  if (harness.apb.result().slverr) harness.log.error("write 0x%05x refused", addr);
  return harness.apb.result().done_cycle;
}

// A memory-code satellite at 10.23 Mcps on band 1
int add_memory_sat(Harness& harness, uint64_t seed, double doppler, double cn0, double phase) {
  SatelliteConfig sat;
  sat.id = int(seed);
  sat.band = 1;
  sat.kind = olt_model::CodeKind::kMemory;
  sat.code_len = 10230;
  sat.chip_rate = 10.23e6;
  sat.memory_seed = seed;
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = doppler;
  sat.code_phase_chips = phase;
  return harness.generator.add_satellite(sat);
}

// Corner: a code rollover, a dump and an epoch on one sample
void test_corner_epoch_dump(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 7, 2100.0, 46.0, rng);
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = track_descriptor(harness, sat, start, 1, 6);
  desc.update.code_mode = true;
  std::vector<uint64_t> dumps = predict_dumps(start, desc.start.start_chip, desc.start.start_frac,
                                              desc.update.code_rate, 1023, 0, 1, 3);
  harness.log.info("dumps predicted at %llu, %llu, %llu; epoch on the second", (unsigned long long)dumps[0],
                   (unsigned long long)dumps[1], (unsigned long long)dumps[2]);
  harness.set_epoch(dumps[1], 400000);
  harness.write_descriptor(0, desc);
  harness.go(0);
  run_to_frame(harness, dumps[2] + 200);
  harness.settle_and_check();
  require_matches(harness, 3, 1);

  // The epoch entry sits on the last chip of the code period
  if (!harness.matched_meas.empty()) {
    const olt_model::MeasEntry& entry = harness.matched_meas.front().entries[0];
    expect_eq(harness, harness.matched_meas.front().header.count, dumps[1], "epoch frame");
    expect_eq(harness, entry.chip, 1022, "chip at the epoch");
  }
  bool found = false;
  for (const olt_model::DumpRecord& dump : harness.matched_dumps[0]) found |= dump.count == dumps[1];
  expect_true(harness, found, "no dump on the epoch sample");
}

// Corner: all 96 channels dump while the dump ring is full
void test_corner_ring_full(Harness& harness, const RunOptions& options) {
  harness.hard_reset();
  harness.configure_rings(0x8000'0000ull, 128, 0x9000'0000ull, 4);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 3000;
  start_aligned(harness, 96, start, 1);
  uint32_t rate = harness.shadow[0].update.code_rate;
  std::vector<uint64_t> dumps = predict_dumps(start, 1000, 0x8000'0000u, rate, 1023, 0, 1, 4);

  // Hold the ring: the second dumps fill it and the third find it full
  harness.drain_paused = true;
  harness.discard_lo = dumps[1];
  harness.discard_hi = dumps[2];
  run_to_frame(harness, dumps[1] + 300);
  expect_eq(harness, harness.apb.read(kDumpRing + kRingWrIdx), 127, "WR_IDX with the ring full");
  expect_eq(harness, harness.apb.read(kDumpRing + kRingDropCount), 2 * 96 - 127, "DROP_COUNT after two dumps");
  std::vector<uint64_t> snapshot;
  for (uint64_t addr = 0x8000'0000ull; addr < 0x8000'0000ull + 128 * 64; addr += 8) snapshot.push_back(harness.axi.read64(addr));
  run_to_frame(harness, dumps[2] + 300);
  expect_eq(harness, harness.apb.read(kDumpRing + kRingWrIdx), 127, "WR_IDX after dumps into a full ring");
  expect_eq(harness, harness.apb.read(kDumpRing + kRingDropCount), 3 * 96 - 127, "DROP_COUNT after three dumps");
  expect_eq(harness, harness.apb.read(kLoopDropCount), 0, "LOOP_DROP_COUNT");
  size_t changed = 0;
  for (size_t i = 0; i < snapshot.size(); i++) changed += harness.axi.read64(0x8000'0000ull + 8 * i) != snapshot[i];
  if (changed) harness.log.error("%zu words of unread records were overwritten", changed);

  // Resume; the held records and every later one must match
  harness.drain_paused = false;
  run_to_frame(harness, dumps[3] + 300);
  harness.settle_and_check();
  require_matches(harness, 127 + 96, 0);
}

// Corner: a full measurement ring freed by a RD_IDX write that completes one cycle after, in and one cycle
// before a record's decision cycle
void test_corner_room_rule(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  harness.hard_reset();
  harness.configure_rings(0x8000'0000ull, 16, 0x9000'0000ull, 2);
  harness.enable_time_base();
  harness.drain_paused = true;
  olt_model::Ring model(2);
  model.configure(2, true);

  // Measure the access time on a write of the value RD_IDX already holds
  uint32_t read_index_reg = kMeasRing + kRingRdIdx;
  int access = calibrate_write(harness, read_index_reg, 0);
  harness.log.info("RD_IDX write takes %d cycles", access);

  // Write completion minus decision cycle; the first record fills the ring and the last uses the late write
  struct Case {
    const char* name;
    bool write;
    int offset;
  };
  const Case cases[] = {{"fill the ring", false, 0},
                        {"decided in the write's cycle", true, 0},
                        {"decided one cycle after the write", true, -1},
                        {"decided one cycle before the write", true, 1},
                        {"decided after the late write", false, 0}};
  int hits = 0;
  for (const Case& one : cases) {
    // Move the epoch to a frame a few hundred frames ahead
    uint64_t epoch = harness.current_frame() + 300 + rng() % 200;
    harness.apb.write(kEpochCtrl, 0);
    harness.set_epoch(epoch, 400000);
    uint64_t decision = harness.frame0_cycle() + 12 * epoch + olt_model::kMeasDecisionCycles;

    // Free the slot of the record read last, timed against the decision
    uint64_t done = 0;
    if (one.write) {
      uint64_t target = decision + one.offset;
      done = write_at(harness, target, access, read_index_reg, harness.meas_ring.read_index);
      model.write_read_index(harness.meas_ring.read_index, done);
      if (done == target) {
        hits++;
      } else {
        harness.log.error("%s: RD_IDX write done at cycle %llu, wanted %llu", one.name, (unsigned long long)done,
                          (unsigned long long)target);
      }
    }
    bool placed = model.offer_at(decision);
    if (one.write) {
      harness.log.info("%s: epoch %llu decided in cycle %llu, RD_IDX write done %+lld cycles from it, model %s",
                       one.name, (unsigned long long)epoch, (unsigned long long)decision,
                       (long long)done - (long long)decision, placed ? "writes it" : "drops it");
    } else {
      harness.log.info("%s: epoch %llu decided in cycle %llu, model %s", one.name, (unsigned long long)epoch,
                       (unsigned long long)decision, placed ? "writes it" : "drops it");
    }

    // Let the record reach memory and the model pass the epoch, then read what was published
    run_to_frame(harness, epoch + harness.model_lag + 200);
    if (!placed) {
      for (auto it = harness.expected_meas.begin(); it != harness.expected_meas.end(); ++it) {
        if (it->header.count == epoch) {
          harness.expected_meas.erase(it);
          break;
        }
      }
    }
    harness.drain_rings(false);
    uint32_t write_index = harness.apb.read(kMeasRing + kRingWrIdx);
    uint32_t drops = harness.apb.read(kMeasRing + kRingDropCount);
    std::printf("%-36s WR_IDX %u DROP_COUNT %u, model %u and %u\n", one.name, write_index, drops, model.write_index(),
                model.drops());
    expect_eq(harness, write_index, model.write_index(), "measurement ring WR_IDX");
    expect_eq(harness, drops, model.drops(), "measurement ring DROP_COUNT");
  }
  if (hits != 3) harness.log.error("%d of 3 RD_IDX writes landed on their cycles", hits);
  expect_eq(harness, model.drops(), 1, "records the model drops");
  harness.drain_paused = false;
  harness.settle_and_check(2000);
  require_matches(harness, 0, 4);
}

// Corner: an arm write completing in the cycle that decides its boundary, and one cycle later
void test_corner_arm_boundary(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 600;
  std::vector<std::vector<uint64_t>> dumps(2);
  for (int c = 0; c < 2; c++) {
    // Half a code period apart, so each arm has time to be placed
    int sat = add_ca(harness, 11 + c, 500.0 * c, 46.0, rng, 100.0 + 500.0 * c);
    Descriptor desc = track_descriptor(harness, sat, start, 1, 4);
    desc.update.code_mode = true;
    harness.write_descriptor(c * 7, desc);
    harness.go(c * 7);
    dumps[c] = predict_dumps(start, desc.start.start_chip, desc.start.start_frac, desc.update.code_rate, 1023, 0, 1, 10);
  }

  // An ARM write reads the update group before it completes, so measure the access time on a real
  // ARM of channel 0 with its unchanged update group, which commits at its first boundary
  ApbResult calibration = harness.apb.transfer(true, regmap::desc(0, kChCtrl), kGo | kArm);
  harness.arm_recorded(0, calibration.done_cycle);
  int access = int(calibration.done_cycle - calibration.setup_cycle);
  harness.log.info("CH_CTRL write takes %d cycles", access);
  int hits[2] = {0, 0};
  for (int attempt = 0; attempt < 2; attempt++) {
    // Place the two arms in time order
    std::vector<int> order = {0, 1};
    if (dumps[1][1 + 2 * attempt] < dumps[0][1 + 2 * attempt]) order = {1, 0};
    for (int c : order) {
      int channel = c * 7;
      uint64_t boundary = dumps[c][1 + 2 * attempt];
      uint64_t read_stage = harness.read_stage(boundary, channel % 12);
      uint64_t target = read_stage - olt_model::kCtrlLatency + c;

      // Wait for the last arm to commit, then change the spacing only, so the predicted boundaries stay valid
      harness.env.run_until([&] { return !(harness.apb.read(regmap::desc(channel, kChCtrl)) & kArm); },
                            12 * kFramesPerMs);
      UpdateGroup update = harness.shadow[channel].update;
      update.spacing = uint8_t(3 + attempt);
      harness.write_update_group(channel, update);
      if (harness.env.cycle() + access + 4 >= target) {
        harness.log.error("no time left to place the arm before frame %llu", (unsigned long long)boundary);
        continue;
      }
      uint64_t done = write_at(harness, target, access, regmap::desc(channel, kChCtrl), kGo | kArm);
      harness.arm_recorded(channel, done);
      if (done == target) hits[c]++;
      harness.log.info("channel %d arm done %lld cycles from its read stage (wanted %lld)", channel,
                       (long long)done - (long long)read_stage, (long long)target - (long long)read_stage);
    }
    for (int c = 0; c < 2; c++) {
      // ARM clears once the loop engine has taken the boundary's dump
      run_to_frame(harness, dumps[c][1 + 2 * attempt] + 2 + (olt_model::kArmClearCycles + 11) / 12);
      expect_eq(harness, harness.apb.read(regmap::desc(c * 7, kChCtrl)) & kArm, c == 0 ? 0 : 2, "ARM after the boundary");
    }
  }
  if (!hits[0] || !hits[1]) harness.log.error("the arm writes never landed on the boundary cycles");
  harness.run_frames(kFramesPerMs);
  harness.settle_and_check();
  require_matches(harness, 8, 0);
}

// AXI: random AW and W backpressure
void test_axi_backpressure(Harness& harness, const RunOptions& options) {
  harness.axi.aw_ready_percent = 30;
  harness.axi.w_ready_percent = 50;
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 3000;
  harness.set_epoch(start + 1500, 400000);
  start_aligned(harness, 48, start, 1);
  harness.run_frames(start - harness.current_frame() + 2 * kFramesPerMs + 500);
  harness.settle_and_check();
  require_matches(harness, 48 * 2, 1);
  std::printf("bursts %llu, beats %llu, most outstanding %d\n", (unsigned long long)harness.axi.bursts(),
              (unsigned long long)harness.axi.beats(), harness.axi.max_outstanding_seen());
}

// AXI: an error response halts the dump ring only
void test_axi_error_dump(Harness& harness, const RunOptions& options) {
  harness.axi.errors.push_back({0x8000'0000ull + 5 * 64, 0x8000'0000ull + 6 * 64, -1, 2});
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 3000;
  harness.set_epoch(start + kFramesPerMs + 500, 400000);
  start_aligned(harness, 12, start, 1);
  harness.discard_lo = 0;
  harness.discard_hi = kForever;
  harness.run_frames(start - harness.current_frame() + 2 * kFramesPerMs);
  harness.drain_rings();

  // Record 5 failed: five published, the ring halted, later records dropped
  expect_eq(harness, harness.apb.read(kDumpRing + kRingWrIdx), 5, "dump WR_IDX after the error");
  expect_eq(harness, harness.apb.read(kDumpRing + kRingStatus), 0x3 | (2 << 2), "dump STATUS after SLVERR");
  expect_true(harness, harness.apb.read(kDumpRing + kRingDropCount) > 0, "no dump records dropped while halted");
  expect_true(harness, harness.apb.read(kIrqStatus) & kIrqDumpError, "DUMP_ERROR not set");
  expect_true(harness, harness.env.pins.irq, "irq_o low with DUMP_ERROR enabled");
  expect_eq(harness, harness.meas_ring.received, 1, "measurement records while the dump ring is halted");
  uint64_t before = harness.dump_ring.received;
  expect_eq(harness, before, 5, "dump records published before the error");

  // Reset the ring; records flow again
  harness.axi.errors.clear();
  harness.apb.write(kSoftReset, kSrstDumpRing);
  harness.apb.max_access_cycles = 100000;
  expect_eq(harness, harness.apb.read(kDumpRing + kRingStatus), 0, "dump STATUS after the ring reset");
  harness.apb.max_access_cycles = 66;
  harness.dump_ring.read_index = 0;
  harness.apb.write(kIrqStatus, kIrqDumpError);
  harness.run_frames(2 * kFramesPerMs);
  harness.settle_and_check();
  if (harness.dump_ring.received < before + 12) harness.log.error("dump ring did not resume after its reset");
  require_matches(harness, 5 + 12, 1);
}

// AXI: an error response halts the measurement ring only
void test_axi_error_meas(Harness& harness, const RunOptions& options) {
  harness.axi.errors.push_back({0x9000'0000ull + 8, 0x9000'0000ull + 16, -1, 3});
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 3000;
  harness.set_epoch(start + 1500, 400000);
  start_aligned(harness, 12, start, 1);
  harness.run_frames(start - harness.current_frame() + 2 * kFramesPerMs);
  harness.drain_rings();
  expect_eq(harness, harness.apb.read(kMeasRing + kRingWrIdx), 0, "measurement WR_IDX after DECERR");
  expect_eq(harness, harness.apb.read(kMeasRing + kRingStatus), 0x3 | (3 << 2), "measurement STATUS after DECERR");
  expect_true(harness, harness.apb.read(kIrqStatus) & kIrqMeasError, "MEAS_ERROR not set");
  harness.expected_meas.clear();
  harness.settle_and_check();
  require_matches(harness, 12 * 2, 0);
}

// Review: spacing 40, 1, 40 on a 10.23 Mcps memory code, prompt continuous. Dumps 1 and 2 run at spacing
// 40 and give the reference, then each spacing is armed in the integration before the one it applies to, so
// the run ends with dump 4.
void test_spacing(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  int sat = add_memory_sat(harness, 21, 1800.0, 50.0, 4321.25);
  harness.load_memory_code(3, harness.generator.primary_code(sat));
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = harness.generator.descriptor_for(sat, start, 3);
  desc.update.int_len = 1;
  desc.update.spacing = 40;
  desc.update.loop = default_loop_config();
  desc.update.loop.aid_ratio = 27230;
  harness.write_descriptor(20, desc);
  harness.go(20);

  // The code loop moves the boundaries by far less than the 200 frames allowed after each
  std::vector<uint64_t> boundaries = predict_dumps(start, desc.start.start_chip, desc.start.start_frac,
                                                   desc.update.code_rate, 10230, 0, 1, 5);
  const int spacings[2] = {1, 40};
  for (int k = 0; k < 2; k++) {
    run_to_frame(harness, boundaries[1 + k] + 200);
    UpdateGroup update = harness.shadow[20].update;
    update.spacing = uint8_t(spacings[k]);
    update.load_carr = false;
    update.load_code = false;
    harness.arm(20, update);
    harness.log.info("spacing %d armed for the integration after frame %llu", spacings[k],
                     (unsigned long long)boundaries[2 + k]);
  }
  run_to_frame(harness, boundaries[4] + 300);
  harness.settle_and_check();
  require_matches(harness, 5, 0);

  // Prompt power holds across the spacing changes
  const auto& dumps = harness.matched_dumps[20];
  double reference = 0;
  for (size_t k = 1; k < dumps.size() && k < 3; k++) reference += std::hypot(dumps[k].corr[2][0], dumps[k].corr[2][1]) / 2;
  for (size_t k = 1; k < dumps.size(); k++) {
    double prompt = std::hypot(dumps[k].corr[2][0], dumps[k].corr[2][1]);
    if (prompt < 0.5 * reference) {
      harness.log.error("prompt magnitude %.0f at dump %zu, reference %.0f", prompt, k, reference);
    }
  }
}

// Review: carrier loop in firmware committing every integration, code loop in hardware. Code lock is set when
// the first C/N0 window of four dumps completes with the fifth dump, and the run has at least seven.
void test_mixed_loops(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 9, -2500.0, 47.0, rng);
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = track_descriptor(harness, sat, start, 1, 6);
  desc.update.carr_mode = true;
  desc.update.loop.cn0_window = 4;
  harness.write_descriptor(33, desc);
  harness.go(33);
  int32_t rate = int32_t(harness.generator.carrier_rate_word(sat));

  // Commit on six boundaries in a row, from the first when it is at least 2,200 frames after the start, and
  // end with the dump of the integration that runs at the sixth rate. The code loop moves the boundaries by
  // far less than the 200 frames allowed after each.
  std::vector<uint64_t> boundaries = predict_dumps(start, desc.start.start_chip, desc.start.start_frac,
                                                   desc.update.code_rate, 1023, 0, 1, 8);
  int first = boundaries[0] >= start + 2200 ? 0 : 1;
  for (int k = 0; k < 6; k++) {
    run_to_frame(harness, k + first == 0 ? start + 200 : boundaries[k + first - 1] + 200);
    UpdateGroup update = harness.shadow[33].update;
    update.carr_rate = rate + int32_t(rng() % 201) - 100;
    update.load_carr = true;
    update.load_code = false;
    harness.arm(33, update);
  }
  harness.log.info("six rates armed for the boundaries from frame %llu", (unsigned long long)boundaries[first]);
  run_to_frame(harness, boundaries[first + 6] + 300);
  harness.settle_and_check();
  require_matches(harness, 6, 0);
  const auto& dumps = harness.matched_dumps[33];
  expect_true(harness, !dumps.empty() && dumps.back().lock.code, "code lock not held with mixed ownership");
}

// Review: stop, restart with another PRN and Doppler, hand the carrier loop back. The hand-back is followed
// by five integrations, so that a loop state lost in it would clear phase lock (three failing dumps with
// LOCK_COUNT 3) before the last dump.
void test_restart(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int first = add_ca(harness, 14, 3200.0, 47.0, rng);
  int second = add_ca(harness, 22, -1750.0, 47.0, rng);
  uint64_t start = harness.current_frame() + 600;
  Descriptor first_desc = track_descriptor(harness, first, start, 1, 5);
  harness.write_descriptor(40, first_desc);
  harness.go(40);

  // Stop in the second integration, once the first dump's update has merged
  uint64_t first_dump = predict_dumps(start, first_desc.start.start_chip, first_desc.start.start_frac,
                                      first_desc.update.code_rate, 1023, 0, 1, 1)[0];
  run_to_frame(harness, first_dump + 200);
  harness.stop(40);
  harness.log.info("stopped after the first dump at frame %llu", (unsigned long long)first_dump);
  expect_eq(harness, harness.apb.read(regmap::desc(40, kChCtrl)) & 3, 0, "CH_CTRL after stop");
  harness.run_frames(200);

  start = harness.current_frame() + 600;
  Descriptor desc = track_descriptor(harness, second, start, 1, 5);
  desc.update.loop.cn0_window = 4;
  desc.update.loop.lock_count = 3;
  desc.update.loop.pli_thresh = 4588;
  desc.update.loop.fli_thresh = 4588;
  harness.write_descriptor(40, desc);
  harness.go(40);
  harness.run_frames(600 + 2 * kFramesPerMs);

  // Take the carrier loop into firmware, then hand it back
  for (bool firmware : {true, false}) {
    UpdateGroup update = harness.shadow[40].update;
    update.carr_mode = firmware;
    update.load_carr = false;
    update.load_code = false;
    harness.arm(40, update);
    harness.run_frames((firmware ? 2 : 5) * kFramesPerMs);
  }
  harness.settle_and_check();
  require_matches(harness, 8, 0);
  const auto& dumps = harness.matched_dumps[40];
  double hz_per_unit = 40.0e6 / 4294967296.0;
  for (const olt_model::DumpRecord& dump : dumps) {
    if (dump.count > start && dump.count < start + kFramesPerMs + 100) {
      double rate_hz = dump.carr_rate * hz_per_unit;
      if (std::fabs(rate_hz - harness.generator.carrier_hz(second)) > 100.0)
        harness.log.error("first dump after restart runs at %.0f Hz, signal at %.0f Hz", rate_hz,
                          harness.generator.carrier_hz(second));
    }
  }
  expect_true(harness, !dumps.empty() && dumps.back().lock.phase, "phase lock not reached after the hand-back");
}

// Review: both loops in firmware, lock and C/N0 still reported. The first C/N0 window of four dumps
// completes with the fifth dump, so the epoch follows that dump's update and the run ends with the sixth.
void test_firmware_loops(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 17, 900.0, 48.0, rng);
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = track_descriptor(harness, sat, start, 1, 6);
  desc.update.carr_mode = true;
  desc.update.code_mode = true;
  desc.update.loop.cn0_window = 4;

  // Both rates are held, so the dumps fall where predicted
  std::vector<uint64_t> dumps = predict_dumps(start, desc.start.start_chip, desc.start.start_frac,
                                              desc.update.code_rate, 1023, 0, 1, 6);
  harness.set_epoch(dumps[4] + 333, 400000);
  harness.write_descriptor(55, desc);
  harness.go(55);
  harness.log.info("fifth dump at frame %llu, epoch 333 frames later, sixth dump at %llu",
                   (unsigned long long)dumps[4], (unsigned long long)dumps[5]);
  run_to_frame(harness, dumps[5] + 300);
  harness.settle_and_check();
  require_matches(harness, 6, 1);
  if (!harness.matched_meas.empty()) {
    const olt_model::MeasEntry& entry = harness.matched_meas.front().entries[55];
    expect_true(harness, entry.valid && entry.cn0 > 0, "C/N0 missing from the measurement with both loops in firmware");
  }
}

// Review: arm, stop before the boundary, rewrite the shadow and restart
void test_arm_stop(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 4, 1500.0, 46.0, rng);
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = track_descriptor(harness, sat, start, 2, 4);
  harness.write_descriptor(30, desc);
  harness.go(30);
  harness.run_frames(600 + kFramesPerMs + kFramesPerMs / 4);

  UpdateGroup update = harness.shadow[30].update;
  update.spacing = 9;
  harness.arm(30, update);
  expect_eq(harness, harness.apb.read(regmap::desc(30, kChCtrl)) & kArm, kArm, "ARM after arming");
  harness.apb.write_refused(regmap::desc(30, 0x48), (4u << 8) | (4u << 16));
  harness.stop(30);
  expect_eq(harness, harness.apb.read(regmap::desc(30, kChCtrl)) & 3, 0, "CH_CTRL after stopping an armed channel");

  // The shadow takes writes again and the channel restarts
  start = harness.current_frame() + 600;
  desc = track_descriptor(harness, sat, start, 1, 7);
  harness.write_descriptor(30, desc);
  harness.go(30);
  harness.run_frames(600 + 3 * kFramesPerMs);
  harness.settle_and_check();
  require_matches(harness, 3, 0);
}

// Review: memory-code start at the shortest lead, and with start-at-count off
void test_memcode_start(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  int sat = add_memory_sat(harness, 5, 600.0, 48.0, 777.5);
  harness.load_memory_code(10, harness.generator.primary_code(sat));
  harness.enable_time_base();
  int access = calibrate_write(harness, regmap::desc(5, 0x2C), 0);

  // A lead of 127 frames must be refused as late, and 128 must start
  for (uint64_t wanted : {127, 128}) {
    bool placed = false;
    for (int attempt = 0; attempt < 3 && !placed; attempt++) {
      uint64_t go_done = harness.env.cycle() + 400;
      uint64_t go_frame = harness.first_frame_at_or_after(go_done + olt_model::kCtrlLatency, 5);
      Descriptor desc = harness.generator.descriptor_for(sat, go_frame + wanted, 10);
      desc.update.int_len = 1;
      desc.update.spacing = 8;
      desc.update.loop = default_loop_config();
      desc.update.loop.aid_ratio = 27230;
      harness.write_descriptor(5, desc);
      uint64_t done = write_at(harness, go_done, access, regmap::desc(5, kChCtrl), kGo);
      harness.go_recorded(5, done);
      // The late decision is made at the load, within the load bound of the take
      harness.run_frames((olt_model::kStartLoadCycles + 11) / 12 + 1);
      uint64_t lead = desc.start.start_count - harness.last_go_frame;
      bool active = harness.apb.read(kChActive) & (1u << 5);
      bool late = harness.apb.read(kChLate) & (1u << 5);
      harness.log.info("go with a lead of %llu frames: active %d, late %d", (unsigned long long)lead, active, late);
      expect_true(harness, active == (lead >= 128) && late == (lead < 128), "late-start decision");
      placed = lead == wanted;
      if (late) {
        expect_true(harness, harness.apb.read(kIrqStatus) & kIrqLateStart, "LATE_START not set");
        harness.apb.write(kChLate, 1u << 5);
        harness.apb.write(kIrqStatus, kIrqLateStart);
      }
    }
    if (!placed) harness.log.error("go never landed %llu frames before its start", (unsigned long long)wanted);
  }

  // A second channel with start-at-count off
  int other = add_memory_sat(harness, 6, -900.0, 48.0, 4000.0);
  harness.load_memory_code(11, harness.generator.primary_code(other));
  Descriptor desc = harness.generator.descriptor_for(other, harness.current_frame() + 200, 11);
  desc.start.start_at_count = false;
  desc.update.int_len = 1;
  desc.update.spacing = 8;
  desc.update.loop = default_loop_config();
  harness.write_descriptor(6, desc);
  harness.go(6);
  harness.run_frames(2 * kFramesPerMs + 400);
  harness.settle_and_check();
  require_matches(harness, 3, 0);
}

// Review: 96 memory-code channels enter a new code word in one frame
void test_memcode_word96(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  std::vector<int> sats;
  for (int slot = 0; slot < 48; slot++) {
    sats.push_back(add_memory_sat(harness, 100 + slot, 0.0, 45.0, 10.0 * slot));
    harness.load_memory_code(slot, harness.generator.primary_code(sats.back()));
  }
  harness.enable_time_base();
  // Writing 96 descriptors takes about 970 frames
  uint64_t start = harness.current_frame() + 1600;
  for (int c = 0; c < 96; c++) {
    Descriptor desc = harness.generator.descriptor_for(sats[c % 48], start, c % 48);
    desc.start.start_chip = 31;
    desc.start.start_frac = 0xF000'0000u;
    desc.start.start_epoch = 0;
    desc.update.int_len = 1;
    desc.update.spacing = uint8_t(1 + c % 40);
    desc.update.code_mode = true;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(c, desc);
    harness.go(c);
  }
  harness.run_frames(start - harness.current_frame() + 2 * kFramesPerMs + 200);
  harness.settle_and_check();
  require_matches(harness, 96 * 2, 0);
}

// Review: 20 ms integrations of a strong clean signal never saturate
void test_int20(Harness& harness, const RunOptions& options) {
  olt_model::GeneratorConfig config;
  config.seed = options.seed;
  config.noise = false;
  config.noise_free_amplitude = 3.0;
  harness.generator = olt_model::SignalGenerator(config);
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 2, 0.0, 60.0, rng);

  // Start on a code-period boundary, so the first dump holds 20 whole periods (800,000 samples)
  uint64_t start = harness.current_frame() + 600;
  auto phase = harness.generator.code_phase(sat, start);
  double chips_left = 1023.0 - (phase.chip + phase.fraction);
  start += uint64_t(std::ceil(chips_left * kFramesPerMs / 1023.0)) % kFramesPerMs;
  Descriptor desc = track_descriptor(harness, sat, start, 20, 4);
  desc.update.carr_mode = true;
  desc.update.code_mode = true;
  harness.log.info("start at %llu on chip %u", (unsigned long long)start, desc.start.start_chip);
  harness.write_descriptor(0, desc);
  harness.go(0);
  run_to_frame(harness, start + 20 * kFramesPerMs + 300);
  harness.settle_and_check();
  require_matches(harness, 1, 0);
  double peak = 0;
  for (const olt_model::DumpRecord& dump : harness.matched_dumps[0]) {
    expect_true(harness, !dump.saturated, "saturation flag on a 20 ms dump");
    expect_eq(harness, dump.int_len, 20, "INT_LEN of the dump");
    peak = std::max(peak, std::hypot(dump.corr[2][0], dump.corr[2][1]));
  }
  std::printf("largest prompt magnitude %.0f of %d\n", peak, (1 << 23) - 1);
  expect_true(harness, peak > 2.0e6, "prompt too weak to test the accumulator range");
}

// Review: INT_LEN from 1 to 20 without loading rates. A 1,023-chip memory code at 10.23 Mcps gives
// 0.1 ms code periods, so 20 of them take 2 ms; the loop engine sees the same change of INT_LEN.
void test_int_change(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  SatelliteConfig sat_config;
  sat_config.id = 26;
  sat_config.band = 1;
  sat_config.kind = olt_model::CodeKind::kMemory;
  sat_config.code_len = 1023;
  sat_config.chip_rate = 10.23e6;
  sat_config.memory_seed = 26 + options.seed;
  sat_config.cn0_dbhz = 48.0;
  sat_config.doppler_hz = -600.0;
  sat_config.code_phase_chips = double(options.seed * 97 % 1023);
  int sat = harness.generator.add_satellite(sat_config);
  harness.load_memory_code(2, harness.generator.primary_code(sat));
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = harness.generator.descriptor_for(sat, start, 2);
  desc.update.int_len = 1;
  desc.update.spacing = 5;
  desc.update.loop = default_loop_config();
  desc.update.loop.aid_ratio = 27230;
  desc.update.loop.cn0_window = 4;
  harness.write_descriptor(61, desc);
  expect_true(harness, harness.go(61), "go refused");

  // Fill the lock and C/N0 windows at INT_LEN 1, then change to 20
  const uint64_t period = kFramesPerMs / 10;
  harness.run_frames(600 + 24 * period);
  UpdateGroup update = harness.shadow[61].update;
  update.int_len = 20;
  update.load_carr = false;
  update.load_code = false;
  harness.arm(61, update);
  harness.run_frames(43 * period);
  harness.settle_and_check();
  require_matches(harness, 20, 0);
  int long_dumps = 0;
  int short_dumps = 0;
  for (const olt_model::DumpRecord& dump : harness.matched_dumps[61]) {
    long_dumps += dump.int_len == 20;
    short_dumps += dump.int_len == 1;
  }
  harness.log.info("%d dumps at INT_LEN 1 and %d at INT_LEN 20 matched", short_dumps, long_dumps);
  if (long_dumps < 2) harness.log.error("%d dumps of 20 code periods matched, expected 2", long_dumps);
  if (short_dumps < 20) harness.log.error("%d dumps of one code period matched, expected 20", short_dumps);
}

// Review: INT_LEN from 1 to 20 on a C/A code, so the integrations grow from 1 ms to 20 ms
void test_int_change_ca(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 26, -600.0, 48.0, rng);
  uint64_t start = harness.current_frame() + 600;
  Descriptor desc = track_descriptor(harness, sat, start, 1, 5);
  desc.update.loop.cn0_window = 4;
  harness.write_descriptor(61, desc);
  harness.go(61);
  harness.run_frames(600 + 6 * kFramesPerMs);
  UpdateGroup update = harness.shadow[61].update;
  update.int_len = 20;
  update.load_carr = false;
  update.load_code = false;
  harness.arm(61, update);
  harness.run_frames(43 * kFramesPerMs);
  harness.settle_and_check();
  require_matches(harness, 7, 0);
  int long_dumps = 0;
  for (const olt_model::DumpRecord& dump : harness.matched_dumps[61]) long_dumps += dump.int_len == 20;
  if (long_dumps < 2) harness.log.error("%d dumps of 20 ms matched, expected 2", long_dumps);
}

// Review: the latency figure follows its definition, against LATENCY_MAX batch by batch
void test_latency_def(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 3000;
  start_aligned(harness, 96, start, 1);
  uint32_t rate = harness.shadow[0].update.code_rate;
  std::vector<uint64_t> dumps = predict_dumps(start, 1000, 0x8000'0000u, rate, 1023, 0, 1, 3);
  run_to_frame(harness, start);
  harness.apb.read(kLatencyMax);
  for (uint64_t dump : dumps) {
    run_to_frame(harness, dump + 200);
    uint32_t reg = harness.apb.read(kLatencyMax);

    // Merges of this batch, measured as the first sample with the new rates minus the last sample
    uint64_t worst = 0;
    int seen = 0;
    for (int c = 0; c < 96; c++) {
      for (const ProbeEvent& event : harness.probe.events[c]) {
        if (event.count > dump && event.count <= dump + 150) {
          worst = std::max(worst, event.count + 1 - dump);
          seen++;
        }
      }
    }
    harness.log.info("dumps at %llu: %d merges, worst %llu frames, LATENCY_MAX %u", (unsigned long long)dump, seen,
                     (unsigned long long)worst, reg);
    expect_eq(harness, seen, 96, "merges after one dump of every channel");
    expect_eq(harness, reg, worst, "LATENCY_MAX against the probe");
    expect_true(harness, worst * 12 <= 1200, "latency above 1,200 cycles");
  }
  harness.settle_and_check();
  require_matches(harness, 96 * 3, 0);
}

}  // namespace

void register_corner_tests(std::vector<TestCase>& tests) {
  tests.push_back({"corner_epoch_dump", 3000000, test_corner_epoch_dump, "code rollover, dump and epoch on one sample"});
  tests.push_back({"corner_ring_full", 5000000, test_corner_ring_full, "all 96 channels dump while the ring is full"});
  tests.push_back({"corner_room_rule", 200000, test_corner_room_rule,
                   "RD_IDX write frees a full measurement ring for decisions from its completion cycle"});
  tests.push_back({"corner_arm_boundary", 6000000, test_corner_arm_boundary,
                   "arm completing in the boundary's deciding cycle and one cycle later"});
  tests.push_back({"axi_backpressure", 3000000, test_axi_backpressure, "random AW and W backpressure"});
  tests.push_back({"axi_error_dump", 4000000, test_axi_error_dump, "SLVERR halts the dump ring, ring reset resumes"});
  tests.push_back({"axi_error_meas", 3000000, test_axi_error_meas, "DECERR halts the measurement ring only"});
  tests.push_back({"top_spacing", 6000000, test_spacing, "spacing 40, 1, 40 with the prompt continuous"});
  tests.push_back({"top_mixed_ownership", 8000000, test_mixed_loops, "carrier loop in firmware committing every ms"});
  tests.push_back({"top_restart", 12000000, test_restart, "stop, restart on another PRN, loop handed back"});
  tests.push_back({"top_fw_loops", 5000000, test_firmware_loops, "both loops in firmware, lock and C/N0"});
  tests.push_back({"top_arm_stop", 4000000, test_arm_stop, "arm, stop, rewrite and restart"});
  tests.push_back({"top_memcode_start", 3000000, test_memcode_start, "memory-code start at the shortest lead"});
  tests.push_back({"top_memcode_96", 3000000, test_memcode_word96, "96 memory-code channels enter a word at once"});
  tests.push_back({"top_int_change", 3500000, test_int_change,
                   "INT_LEN 1 to 20 without loading rates, on 0.1 ms code periods"});
  tests.push_back({"top_int_change_ca", 28000000, test_int_change_ca, "INT_LEN 1 to 20 on a C/A code, 1 ms to 20 ms"});
  tests.push_back({"top_latency_def", 3000000, test_latency_def, "latency per batch against LATENCY_MAX"});
  tests.push_back({"top_20ms", 11500000, test_int20, "20 ms integrations of a strong signal, no saturation"});
}
