// Start, arm and commit tests with all 96 channels

#include <algorithm>
#include <cstdio>

#include "regmap.h"
#include "scenario_acq.h"
#include "tests.h"

using namespace regmap;
using olt_model::Descriptor;
using olt_model::DumpRecord;
using olt_model::UpdateGroup;

namespace {

// A quarter chip per sample, so a 1,023-chip period lasts 4,092 frames
constexpr uint32_t kFastRate = 0x40000000u;
constexpr uint64_t kFastPeriod = 4092;
constexpr uint32_t kStateMask = 0x30;
constexpr uint32_t kStateIdle = 0x00;
constexpr uint32_t kStateWaiting = 0x10;
constexpr uint32_t kStateActive = 0x20;

void run_to_frame(Harness& harness, uint64_t frame) {
  while (harness.current_frame() < frame) harness.run_frames(std::min<uint64_t>(1000, frame - harness.current_frame()));
}

// A channel on a C/A code at the fast code rate, with the code loop held so its dumps are predictable
Descriptor fast_descriptor(Harness& harness, int c, int sat, uint64_t start, int chip) {
  Descriptor desc = track_descriptor(harness, sat, start, 1, 2 + c % 7);
  desc.start.start_chip = uint16_t(chip);
  desc.start.start_frac = 0x8000'0000u;
  desc.start.lfsr = olt_model::ca_lfsr_config(1 + c % 32, chip);
  desc.update.code_rate = kFastRate;
  desc.update.code_mode = true;
  return desc;
}

uint64_t first_dump(const Descriptor& desc, uint64_t start) {
  return predict_dumps(start, desc.start.start_chip, desc.start.start_frac, desc.update.code_rate,
                       desc.start.code_len, desc.start.start_epoch, desc.update.int_len, 1)[0];
}

const char* state_name(uint32_t state) {
  switch (state & kStateMask) {
    case kStateIdle: return "idle";
    case kStateWaiting: return "waiting";
    case kStateActive: return "active";
    default: return "reserved";
  }
}

// The update group armed on channel c: every channel changes something at the boundary
UpdateGroup arm96_update(const UpdateGroup& old, int c) {
  UpdateGroup update = old;
  update.load_carr = false;
  update.load_code = false;
  if (c % 3 == 0) update.int_len = 2;
  if (c % 3 == 1) update.int_len = 3;
  update.spacing = uint8_t(1 + (old.spacing + 5 + c) % 40);
  if (c % 4 == 1) {
    update.load_carr = true;
    update.carr_rate = old.carr_rate + 1000 * (c - 48);
  }
  if (c % 4 == 2) {
    update.load_code = true;
    update.code_rate = kFastRate - 0x10000u * uint32_t(c);
  }
  if (c % 8 == 3) update.carr_mode = true;
  if (c % 5 == 0) update.loop.lock_count = uint8_t(old.loop.lock_count + 2);
  return update;
}

// All 96 channels armed in one integration and committed on one boundary
void test_top_arm96(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();

  // Start every channel on one sample with the same code phase
  uint64_t start = harness.current_frame() + 1500;
  const int chip = 1000;
  for (int c = 0; c < 96; c++) {
    int sat = add_ca(harness, 1 + c % 32, -4000.0 + 83.0 * c, 44.0, rng);
    harness.write_descriptor(c, fast_descriptor(harness, c, sat, start, chip));
    expect_true(harness, harness.go(c), "go refused");
  }
  std::vector<uint64_t> dumps = predict_dumps(start, chip, 0x8000'0000u, kFastRate, 1023, 0, 1, 2);
  uint64_t boundary = dumps[1];
  harness.log.info("96 channels started at %llu, first dump %llu, commit boundary %llu",
                   (unsigned long long)start, (unsigned long long)dumps[0], (unsigned long long)boundary);

  // Latch a measurement on the boundary sample, where every entry must show the rates from before the commit
  harness.set_epoch(boundary, 400000);

  // Arm every channel between the first and second boundary
  run_to_frame(harness, dumps[0] + 20);
  int access = 0;
  std::array<UpdateGroup, 96> old_update;
  std::array<uint64_t, 96> arm_done{};
  for (int c = 0; c < 96; c++) {
    old_update[c] = harness.shadow[c].update;
    harness.write_update_group(c, arm96_update(old_update[c], c));
    uint64_t done;
    if (c == 95) {
      // Complete the last arm exactly CtrlLatency cycles before its boundary read stage
      uint64_t target = harness.read_stage(boundary, 95 % 12) - olt_model::kCtrlLatency;
      run_to_frame(harness, boundary - 4);
      while (harness.env.cycle() < target - access) harness.env.tick();
      harness.apb.start(true, regmap::desc(95, kChCtrl), kGo | kArm);
      while (harness.apb.busy()) harness.env.tick();
      done = harness.apb.result().done_cycle;
      if (harness.apb.result().slverr) harness.log.error("channel 95: arm refused");
      harness.log.info("channel 95 arm done %lld cycles from its boundary read stage (wanted %d)",
                       (long long)done - (long long)harness.read_stage(boundary, 11), -olt_model::kCtrlLatency);
    } else {
      // Time the arm writes, so the last one can be placed
      harness.apb.write(regmap::desc(c, kChCtrl), kGo | kArm);
      done = harness.apb.result().done_cycle;
      access = int(done - harness.apb.result().setup_cycle);
    }
    harness.arm_recorded(c, done);
    arm_done[c] = done;

    // Update-group writes are refused while ARM is set
    if (c % 16 == 5) harness.apb.write_refused(regmap::desc(c, kUpdCtrl), (4u << 8) | (4u << 16));

    if (c == 94) {
      // Every armed channel reads ARM, GO and active before the boundary
      int wrong = 0;
      for (int k = 0; k < 95; k++) {
        uint32_t value = harness.apb.read(regmap::desc(k, kChCtrl));
        if (value != (kGo | kArm | kStateActive) && wrong++ < 8) {
          harness.log.error("channel %d: CH_CTRL reads 0x%02x before the boundary, expected 0x%02x", k, value,
                            kGo | kArm | kStateActive);
        }
      }
      harness.log.info("95 channels armed, CH_CTRL checked before the boundary");
    }
  }

  // Each arm lands on the boundary by the sampling rule
  std::array<uint64_t, 96> expected_commit{};
  for (int c = 0; c < 96; c++) {
    int slot = c % 12;
    bool after_previous = arm_done[c] + olt_model::kCtrlLatency > harness.read_stage(dumps[0], slot);
    bool before_boundary = arm_done[c] + olt_model::kCtrlLatency <= harness.read_stage(boundary, slot);
    expected_commit[c] = before_boundary ? boundary : 0;
    if (!after_previous) harness.log.error("channel %d: arm done before the first boundary", c);
    if (!before_boundary) harness.log.info("channel %d: arm placed after its boundary sampling, commits later", c);
  }

  // ARM clears after the boundary's read stage and within the bound
  std::array<uint64_t, 96> cleared{};
  int remaining = 96;
  uint64_t give_up = harness.read_stage(boundary, 11) + olt_model::kArmClearCycles + 600;
  while (remaining > 0 && harness.env.cycle() < give_up) {
    for (int c = 0; c < 96; c++) {
      if (cleared[c] || !expected_commit[c]) continue;
      ApbResult read = harness.apb.transfer(false, regmap::desc(c, kChCtrl), 0);
      uint64_t stage = harness.read_stage(boundary, c % 12);
      bool armed = read.rdata & kArm;
      if (!armed) {
        cleared[c] = read.done_cycle;
        remaining--;
        if (read.done_cycle < stage) {
          harness.log.error("channel %d: ARM reads zero at cycle %llu, before the boundary read stage %llu", c,
                            (unsigned long long)read.done_cycle, (unsigned long long)stage);
        }
      } else if (read.setup_cycle > stage + olt_model::kArmClearCycles) {
        harness.log.error("channel %d: ARM still reads one %llu cycles after the boundary read stage", c,
                          (unsigned long long)(read.setup_cycle - stage));
        cleared[c] = read.done_cycle;
        remaining--;
      }
    }
  }
  uint64_t worst = 0;
  for (int c = 0; c < 96; c++) {
    if (!expected_commit[c]) continue;
    if (!cleared[c]) harness.log.error("channel %d: ARM never read zero", c);
    else worst = std::max(worst, cleared[c] - harness.read_stage(boundary, c % 12));
  }
  std::printf("ARM clear: every channel read zero at most %llu cycles after its boundary read stage (bound %d)\n",
              (unsigned long long)worst, olt_model::kArmClearCycles);

  // Run until the longest new integration has dumped, then compare with the model
  run_to_frame(harness, boundary + 3 * kFastPeriod + 400);
  harness.settle_and_check();

  // The dump at the boundary ran the old group and the next one the new group
  int checked = 0;
  for (int c = 0; c < 96; c++) {
    if (!expected_commit[c]) continue;
    const auto& records = harness.matched_dumps[c];
    auto at = std::find_if(records.begin(), records.end(), [&](const DumpRecord& r) { return r.count == boundary; });
    if (at == records.end() || at + 1 == records.end()) {
      harness.log.error("channel %d: no dump at the boundary %llu and after it", c, (unsigned long long)boundary);
      continue;
    }
    UpdateGroup update = arm96_update(old_update[c], c);
    const DumpRecord& before = *at;
    const DumpRecord& after = *(at + 1);
    bool ok = before.int_len == old_update[c].int_len && after.int_len == update.int_len &&
              uint8_t((after.carr_gen - before.carr_gen) & 15) == (update.load_carr ? 1 : 0) &&
              uint8_t((after.code_gen - before.code_gen) & 15) == (update.load_code ? 1 : 0) &&
              after.carr_mode == update.carr_mode;
    if (!ok) {
      harness.log.error("channel %d: dumps at %llu and %llu do not show the commit at the boundary", c,
                        (unsigned long long)before.count, (unsigned long long)after.count);
    }
    if (harness.channels[c].last_commit() != boundary) {
      harness.log.error("channel %d: the model committed at %llu, expected %llu", c,
                        (unsigned long long)harness.channels[c].last_commit(), (unsigned long long)boundary);
    }
    checked++;
  }
  std::printf("commit at frame %llu checked on %d channels\n", (unsigned long long)boundary, checked);
  if (harness.dump_matches < 96 * 3) {
    harness.log.error("only %llu dump records matched", (unsigned long long)harness.dump_matches);
  }
  expect_eq(harness, harness.meas_matches, 1, "measurement records matched");
}

// GO to all 96 channels in consecutive writes, lane by lane
void test_top_go96(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);

  // Descriptor words read zero after reset, within the clearing time
  harness.log.info("reset");
  harness.hard_reset();
  uint64_t released = harness.env.cycle();
  ApbResult first = harness.apb.transfer(false, regmap::desc(95, 0x60), 0);
  harness.log.info("first descriptor read done %llu cycles after reset", (unsigned long long)(first.done_cycle - released));
  if (first.done_cycle > released + olt_model::kDescriptorClearCycles + 8) {
    harness.log.error("descriptor read waited %llu cycles after reset, the clear takes %d",
                      (unsigned long long)(first.done_cycle - released), olt_model::kDescriptorClearCycles);
  }
  expect_eq(harness, first.rdata, 0, "LOOP_CFG5 of channel 95 after reset");
  int nonzero = 0;
  for (int c = 0; c < 96; c++) {
    for (uint32_t offset = 0x00; offset <= 0x64; offset += 4) {
      if (offset == 0x3C) continue;
      uint32_t value = harness.apb.read(regmap::desc(c, offset));
      if (value != 0 && nonzero++ < 8) {
        harness.log.error("channel %d word 0x%02x reads 0x%08x after reset", c, offset, value);
      }
    }
  }
  harness.log.info("every descriptor word read after reset");
  harness.configure_rings(0x8000'0000ull, 256, 0x9000'0000ull, 8);
  harness.apb.write(kIrqEnable, kIrqAll);
  harness.enable_time_base();

  // Descriptors, with START_AT_COUNT on every third channel and a late start on channel 48
  std::array<Descriptor, 96> desc;
  for (int c = 0; c < 96; c++) {
    int sat = add_ca(harness, 1 + c % 32, -3000.0 + 61.0 * c, 44.0, rng);
    desc[c] = fast_descriptor(harness, c, sat, 0, int((37 * c + 100) % 1023));
    desc[c].start.start_at_count = c % 3 == 0;
    desc[c].start.start_count = 0;
    harness.write_descriptor(c, desc[c]);
  }

  // Set the counted starts relative to the expected GO takes
  const int write_cycles = 4;
  uint64_t go_begin = harness.env.cycle() + 2 * 32 * 2 * write_cycles + 40;
  auto predicted_take = [&](int c) {
    return harness.first_frame_at_or_after(go_begin + uint64_t(write_cycles) * (c + 1) + olt_model::kCtrlLatency, c % 12);
  };
  for (int c = 0; c < 96; c += 3) {
    uint64_t lead = c == 48 ? 60 : 128 + 64 + 20 * uint64_t(c % 7);
    desc[c].start.start_count = predicted_take(c) + lead;
    harness.shadow[c].start.start_count = desc[c].start.start_count;
    harness.apb.write(regmap::desc(c, 0x34), uint32_t(desc[c].start.start_count));
    harness.apb.write(regmap::desc(c, 0x38), uint32_t(desc[c].start.start_count >> 32));
  }

  // Latch a measurement while some channels wait and others are active
  uint64_t epoch = predicted_take(48) + olt_model::kStartLeadMin + 90;
  harness.set_epoch(epoch, 400000);
  harness.log.info("epoch at frame %llu", (unsigned long long)epoch);
  while (harness.env.cycle() + 1 < go_begin) harness.env.run(1);

  // Write GO to every channel, one write after the other
  harness.apb.write(kIrqStatus, kIrqAll);
  std::array<uint64_t, 96> go_done{};
  uint64_t go_start = harness.env.cycle();
  for (int c = 0; c < 96; c++) {
    ApbResult result = harness.apb.transfer(true, regmap::desc(c, kChCtrl), kGo);
    if (result.slverr) harness.log.error("channel %d: GO refused", c);
    go_done[c] = result.done_cycle;
  }
  harness.log.info("96 GO writes in %llu cycles", (unsigned long long)(go_done[95] - go_start));

  // State reads: waiting from the take, active from the start sample, and idle after a refused load
  std::array<bool, 96> started{};
  std::array<uint64_t, 96> start_sample{};
  std::array<uint64_t, 96> take{};
  for (int c = 0; c < 96; c++) {
    take[c] = harness.first_frame_at_or_after(go_done[c] + olt_model::kCtrlLatency, c % 12);
    start_sample[c] = desc[c].start.start_at_count ? desc[c].start.start_count : take[c] + olt_model::kStartLeadMin;
    started[c] = !desc[c].start.start_at_count || desc[c].start.start_count >= take[c] + olt_model::kStartLeadMin;
  }
  auto sweep = [&](const char* when) {
    int wrong = 0;
    int counts[3] = {0, 0, 0};
    for (int c = 0; c < 96; c++) {
      ApbResult read = harness.apb.transfer(false, regmap::desc(c, kChCtrl), 0);
      uint64_t taken = harness.read_stage(take[c], c % 12);
      uint64_t stage = harness.read_stage(start_sample[c], c % 12);
      uint32_t want;
      if (!started[c] && read.setup_cycle > taken + olt_model::kStartLoadCycles) {
        want = kStateIdle;
      } else if (started[c] && read.setup_cycle > taken + 2 && read.done_cycle < stage) {
        want = kGo | kStateWaiting;
      } else if (started[c] && read.setup_cycle > stage + 12) {
        want = kGo | kStateActive;
      } else {
        continue;
      }
      counts[(want & kStateMask) >> 4]++;
      if (read.rdata != want && wrong++ < 8) {
        harness.log.error("channel %d %s: CH_CTRL reads 0x%02x (%s), expected 0x%02x (%s); start sample %llu", c, when,
                          read.rdata, state_name(read.rdata), want, state_name(want),
                          (unsigned long long)start_sample[c]);
      }
    }
    harness.log.info("state sweep %s: %d idle, %d waiting and %d active expected", when, counts[0], counts[1],
                     counts[2]);
  };
  sweep("after the GO writes");

  // Record the starts once every load is due, so START_COUNT reads its final value
  uint64_t loads_due = 0;
  for (int c = 0; c < 96; c++) loads_due = std::max(loads_due, harness.read_stage(take[c], c % 12) + olt_model::kStartLoadCycles);
  while (harness.env.cycle() < loads_due) harness.env.run(1);

  // The last take's START_COUNT is written back within the load time
  if (!desc[95].start.start_at_count) {
    uint64_t low = harness.apb.read(regmap::desc(95, 0x34));
    uint64_t high = harness.apb.read(regmap::desc(95, 0x38));
    expect_eq(harness, low | high << 32, start_sample[95], "START_COUNT of channel 95 at its load deadline");
  }
  for (int c = 0; c < 96; c++) {
    if (harness.go_recorded(c, go_done[c]) != started[c]) harness.log.error("channel %d: harness and test differ on the start", c);
  }
  if (started[48]) harness.log.error("channel 48 was placed to start late and was not refused");
  harness.log.info("starts recorded, takes in frames %llu to %llu", (unsigned long long)take[0],
                   (unsigned long long)take[95]);
  sweep("after the loads");

  // START_COUNT, CH_LATE and LATE_START after the loads
  for (int c = 0; c < 96; c++) {
    uint64_t low = harness.apb.read(regmap::desc(c, 0x34));
    uint64_t high = harness.apb.read(regmap::desc(c, 0x38));
    uint64_t want = desc[c].start.start_at_count ? desc[c].start.start_count : start_sample[c];
    if ((low | high << 32) != want) {
      harness.log.error("channel %d: START_COUNT reads %llu, expected %llu", c, (unsigned long long)(low | high << 32),
                        (unsigned long long)want);
    }
  }
  for (int word = 0; word < 3; word++) {
    uint32_t want = 0;
    for (int bit = 0; bit < 32; bit++) want |= started[32 * word + bit] ? 0 : 1u << bit;
    expect_eq(harness, harness.apb.read(kChLate + 4 * word), want, "CH_LATE after the loads");
    uint32_t active = harness.apb.read(kChActive + 4 * word);
    expect_eq(harness, active, ~want, "CH_ACTIVE after the loads");
  }
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqLateStart, kIrqLateStart, "LATE_START after the late start");

  uint64_t earliest = ~0ull;
  uint64_t latest = 0;
  for (int c = 0; c < 96; c++) {
    if (!started[c]) continue;
    earliest = std::min(earliest, start_sample[c]);
    latest = std::max(latest, start_sample[c]);
  }
  run_to_frame(harness, (earliest + latest) / 2);
  sweep("between the start samples");
  run_to_frame(harness, latest + 2);
  sweep("after every start sample");

  // First dumps: on the sample the start gives, and equal to the model
  uint64_t last_first = 0;
  for (int c = 0; c < 96; c++) {
    if (started[c]) last_first = std::max(last_first, first_dump(desc[c], start_sample[c]));
  }
  run_to_frame(harness, last_first + 300);
  harness.settle_and_check();
  int checked = 0;
  for (int c = 0; c < 96; c++) {
    if (!started[c]) {
      if (!harness.matched_dumps[c].empty()) harness.log.error("channel %d: refused start dumped", c);
      continue;
    }
    uint64_t want = first_dump(desc[c], start_sample[c]);
    if (harness.matched_dumps[c].empty()) {
      harness.log.error("channel %d: no dump", c);
    } else if (harness.matched_dumps[c].front().count != want) {
      harness.log.error("channel %d: first dump at %llu, start sample %llu gives %llu", c,
                        (unsigned long long)harness.matched_dumps[c].front().count,
                        (unsigned long long)start_sample[c], (unsigned long long)want);
    } else {
      checked++;
    }
  }
  std::printf("first dumps on their predicted samples: %d of 95 started channels\n", checked);

  // The epoch entries are valid exactly for the channels that had started
  expect_eq(harness, harness.meas_matches, 1, "measurement records matched");
  if (!harness.matched_meas.empty()) {
    int valid = 0;
    for (int c = 0; c < 96; c++) {
      bool want = started[c] && start_sample[c] <= epoch;
      valid += want;
      if (harness.matched_meas.front().entries[c].valid != want) {
        harness.log.error("channel %d: measurement entry valid %d at epoch %llu, start sample %llu", c,
                          harness.matched_meas.front().entries[c].valid, (unsigned long long)epoch,
                          (unsigned long long)start_sample[c]);
      }
    }
    std::printf("epoch %llu: %d valid entries\n", (unsigned long long)epoch, valid);
  }
}


// Gains whose lock detectors set phase and code lock from the first dumps, varied per variant
olt_model::LoopConfig quick_lock_config(int variant) {
  olt_model::LoopConfig loop = default_loop_config();
  loop.pll_k1 = uint16_t(loop.pll_k1 + 0x21 * variant);
  loop.fll_k1 = uint16_t(loop.fll_k1 + 0x13 * variant);
  loop.dll_k1 = uint16_t(loop.dll_k1 + 0x05 * variant);
  loop.pli_thresh = 0xFFFF;
  loop.fli_thresh = 0xFFFF;
  loop.lock_count = 1;
  loop.cn0_window = 2;
  loop.cn0_on = 0;
  loop.cn0_off = 0;
  return loop;
}

// Write the start group alone; accepted on an active channel and taken at its next start
void write_start_group(Harness& harness, int c, const olt_model::StartGroup& start) {
  Descriptor desc = harness.shadow[c];
  desc.start = start;
  std::array<uint32_t, 32> words = desc.words();
  for (uint32_t offset = 0x04; offset <= 0x38; offset += 4) harness.apb.write(regmap::desc(c, offset), words[offset / 4]);
  harness.shadow[c].start = start;
}

// A start group at the fast rate that begins on a counted sample at a given chip
olt_model::StartGroup counted_start(const Descriptor& desc, int c, uint64_t start, int chip, int epoch) {
  olt_model::StartGroup group = desc.start;
  group.start_at_count = true;
  group.start_count = start;
  group.start_chip = uint16_t(chip);
  group.start_frac = 0;
  group.start_epoch = uint8_t(epoch);
  group.lfsr = olt_model::ca_lfsr_config(1 + c % 32, chip);
  return group;
}

uint32_t ch_ctrl(Harness& harness, int c) { return harness.apb.read(regmap::desc(c, kChCtrl)); }

// Channel 95 commits where all 96 dump, then is stopped, started and armed while its dump is queued
void test_top_restart95(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();

  // Start all 96 on one sample, with gains that lock from the first dumps
  uint64_t start = harness.current_frame() + 1500;
  const int chip = 1000;
  for (int c = 0; c < 96; c++) {
    int sat = add_ca(harness, 1 + c % 32, -4000.0 + 83.0 * c, 44.0, rng);
    Descriptor desc = fast_descriptor(harness, c, sat, start, chip);
    desc.update.loop = quick_lock_config(0);
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");
  }
  std::vector<uint64_t> dumps = predict_dumps(start, chip, 0x8000'0000u, kFastRate, 1023, 0, 1, 2);
  uint64_t boundary = dumps[1];
  uint64_t restart = boundary + 200;
  uint64_t new_boundary = predict_dumps(restart, 1016, 0, kFastRate, 1023, 1, 2, 1)[0];

  // Latch an epoch after the restart's start sample and before its first own update
  uint64_t epoch = restart + 5;
  harness.set_epoch(epoch, 400000);
  harness.log.info("96 channels from %llu, commit boundary %llu, restart %llu, epoch %llu, new boundary %llu",
                   (unsigned long long)start, (unsigned long long)boundary, (unsigned long long)restart,
                   (unsigned long long)epoch, (unsigned long long)new_boundary);

  // Arm channel 95 with the second configuration and stage the restart's start group
  run_to_frame(harness, dumps[0] + 20);
  UpdateGroup first = harness.shadow[95].update;
  UpdateGroup second = first;
  second.int_len = 2;
  second.spacing = 5;
  second.loop = quick_lock_config(1);
  harness.arm(95, second);
  write_start_group(harness, 95, counted_start(harness.shadow[95], 95, restart, 1016, 1));

  // The old run's update reaches a waiting channel, so no merge follows the boundary dump
  harness.discard_lo = boundary;
  harness.discard_hi = boundary;

  // Stop channel 95 right after the boundary read stage, while all 96 dumps are queued
  uint64_t stage = harness.read_stage(boundary, 11);
  run_to_frame(harness, boundary - 4);
  while (harness.env.cycle() < stage + 1) harness.env.tick();
  harness.stop(95);
  uint64_t stop_done = harness.apb.result().done_cycle;
  uint32_t value = 0;
  do {
    value = ch_ctrl(harness, 95);
  } while ((value & (kGo | kArm)) && harness.env.cycle() < stop_done + 40);
  harness.log.info("stop done %llu cycles after the boundary read stage, CH_CTRL 0x%02x %llu cycles later",
                   (unsigned long long)(stop_done - stage), value, (unsigned long long)(harness.env.cycle() - stop_done));
  if (value != kStateIdle) harness.log.error("channel 95: CH_CTRL reads 0x%02x after the stop, expected idle", value);

  // Start again on the second configuration, then arm the third once the start has loaded
  expect_true(harness, harness.go(95), "restart refused");
  uint64_t take = harness.last_go_frame;
  while (harness.env.cycle() < harness.read_stage(take, 11) + olt_model::kStartLoadCycles) harness.env.tick();
  UpdateGroup third = second;
  third.int_len = 1;
  third.spacing = 9;
  third.carr_mode = true;
  third.loop = quick_lock_config(2);
  harness.arm(95, third);
  uint64_t arm_done = harness.apb.result().done_cycle;
  harness.log.info("restart armed %llu cycles after the boundary read stage (96 queued dumps take about 770)",
                   (unsigned long long)(arm_done - stage));
  if (arm_done > stage + 700) harness.log.error("restart armed too late to meet the queued dump");

  // ARM stays set through the old commit's hand-over and up to the new boundary
  uint64_t new_stage = harness.read_stage(new_boundary, 11);
  uint64_t polls = 0;
  bool cleared_early = false;
  while (!cleared_early && harness.env.cycle() + 16 < new_stage) {
    ApbResult read = harness.apb.transfer(false, regmap::desc(95, kChCtrl), 0);
    polls++;
    if (!(read.rdata & kArm)) {
      harness.log.error("channel 95: ARM reads zero at cycle %llu, %llu cycles after the old boundary and before "
                        "the new boundary read stage %llu", (unsigned long long)read.done_cycle,
                        (unsigned long long)(read.done_cycle - stage), (unsigned long long)new_stage);
      cleared_early = true;
    }
    if (polls % 64 == 0) harness.run_cycles(1);
  }
  harness.log.info("ARM read set %llu times up to the new boundary", (unsigned long long)polls);

  // ARM clears within the bound after the new boundary
  uint64_t cleared = 0;
  while (!cleared && harness.env.cycle() < new_stage + olt_model::kArmClearCycles + 100) {
    ApbResult read = harness.apb.transfer(false, regmap::desc(95, kChCtrl), 0);
    if (!(read.rdata & kArm)) cleared = read.done_cycle;
  }
  if (!cleared || cleared > new_stage + olt_model::kArmClearCycles + 8) {
    harness.log.error("channel 95: ARM not clear within %d cycles of the new boundary", olt_model::kArmClearCycles);
  } else {
    std::printf("restart ARM cleared %lld cycles after its boundary read stage (bound %d)\n",
                (long long)cleared - (long long)new_stage, olt_model::kArmClearCycles);
  }

  run_to_frame(harness, new_boundary + 2 * kFastPeriod + 300);
  harness.settle_and_check();

  // Dumps of channel 95 name the configuration each integration ran under
  const auto& records = harness.matched_dumps[95];
  auto find = [&](uint64_t count) {
    return std::find_if(records.begin(), records.end(), [&](const DumpRecord& r) { return r.count == count; });
  };
  auto old_dump = find(boundary);
  auto new_dump = find(new_boundary);
  if (old_dump == records.end()) {
    harness.log.error("channel 95: no dump at the boundary %llu", (unsigned long long)boundary);
  } else {
    expect_eq(harness, old_dump->int_len, first.int_len, "INT_LEN of channel 95's boundary dump");
    // The first dump is left out of the lock and C/N0 state, so the second dump has phase lock
    // but not yet a C/N0 window of its own
    expect_true(harness, old_dump->lock.phase, "old run's boundary dump not locked");
  }
  if (new_dump == records.end() || new_dump + 1 == records.end()) {
    harness.log.error("channel 95: no dumps at and after the new boundary %llu", (unsigned long long)new_boundary);
  } else {
    expect_eq(harness, new_dump->int_len, second.int_len, "INT_LEN of the restart's first dump");
    expect_eq(harness, (new_dump + 1)->int_len, third.int_len, "INT_LEN after the restart's commit");
    expect_eq(harness, (new_dump + 1)->carr_mode, 1, "carrier mode after the restart's commit");
  }
  expect_eq(harness, harness.channels[95].last_commit(), new_boundary, "model commit of the restart");

  // The epoch entry of the new run carries no lock or C/N0 of the old run
  expect_eq(harness, harness.meas_matches, 1, "measurement records matched");
  if (!harness.matched_meas.empty()) {
    const olt_model::MeasEntry& entry = harness.matched_meas.front().entries[95];
    std::printf("channel 95 at epoch %llu: valid %d, lock %d%d%d, C/N0 0x%04x\n", (unsigned long long)epoch,
                entry.valid, entry.lock.phase, entry.lock.freq, entry.lock.code, entry.cn0);
    expect_true(harness, entry.valid, "channel 95 entry valid at the epoch");
    expect_true(harness, entry.lock == olt_model::Lock() && entry.cn0 == 0, "channel 95 entry shows the old run's lock");
  }
}

// Stop and GO written in consecutive accesses, at twelve placements against the read stage
void test_top_stop_go(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();

  // Lane 2 runs twelve channels, one per slot
  uint64_t start = harness.current_frame() + 600;
  for (int c = 24; c < 36; c++) {
    int sat = add_ca(harness, 1 + c % 32, 500.0 * (c - 30), 44.0, rng);
    Descriptor desc = fast_descriptor(harness, c, sat, start, 1000);
    desc.update.loop = quick_lock_config(c % 3);
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");
  }
  run_to_frame(harness, start + 200);

  // Each pair starts k cycles later in its frame, so the pair straddles the read stage or lands before it
  int same = 0;
  int restarted = 0;
  uint64_t restart = harness.current_frame() + 600;
  for (int k = 0; k < 12; k++) {
    int c = 24 + k;
    write_start_group(harness, c, counted_start(harness.shadow[c], c, restart + 7 * k, 1010, 0));
    uint64_t frame = harness.current_frame() + 3;
    uint64_t begin = harness.read_stage(frame, c % 12) - 12 + uint64_t(k);
    while (harness.env.cycle() < begin) harness.env.tick();
    harness.stop(c);
    uint64_t stop_done = harness.apb.result().done_cycle;
    bool started = harness.go(c);
    uint64_t go_done = harness.apb.result().done_cycle;
    uint64_t take = harness.last_go_frame;
    uint64_t stop_frame = harness.first_frame_at_or_after(stop_done + olt_model::kCtrlLatency, c % 12);
    same += stop_frame == take;
    ApbResult read = harness.apb.transfer(false, regmap::desc(c, kChCtrl), 0);
    uint32_t value = read.rdata;
    int64_t stage = int64_t(harness.read_stage(stop_frame, c % 12));
    harness.log.info("channel %d: stop done at %lld and GO done at %lld cycles from the stop's read stage (frame %llu), "
                     "GO frame %llu, CH_CTRL 0x%02x read at %lld", c, (long long)(int64_t(stop_done) - stage),
                     (long long)(int64_t(go_done) - stage), (unsigned long long)stop_frame, (unsigned long long)take,
                     value, (long long)(int64_t(read.done_cycle) - stage));
    uint64_t later_cycle = harness.env.cycle() + 36;
    while (harness.env.cycle() < later_cycle) harness.env.tick();
    uint32_t later = ch_ctrl(harness, c);
    if (!started || value != (kGo | kStateWaiting) || later != (kGo | kStateWaiting)) {
      harness.log.error("channel %d: not waiting after stop and GO (CH_CTRL 0x%02x, 0x%02x 36 cycles later)", c, value,
                        later);
    } else {
      restarted++;
    }
  }
  std::printf("stop and GO pairs: %d of 12 reached one read stage, %d restarted\n", same, restarted);
  if (same == 0) harness.log.error("no stop and GO pair reached the same read stage");

  // First dumps of the new runs, against the model
  uint64_t last = predict_dumps(restart + 77, 1010, 0, kFastRate, 1023, 0, 1, 1)[0];
  run_to_frame(harness, last + 300);
  harness.settle_and_check();
  for (int k = 0; k < 12; k++) {
    int c = 24 + k;
    uint64_t want = predict_dumps(restart + 7 * k, 1010, 0, kFastRate, 1023, 0, 1, 1)[0];
    const auto& records = harness.matched_dumps[c];
    bool found = std::any_of(records.begin(), records.end(), [&](const DumpRecord& r) { return r.count == want; });
    if (!found) harness.log.error("channel %d: no dump of the new run at %llu", c, (unsigned long long)want);
  }
  if (harness.dump_matches < 24) harness.log.error("only %llu dump records matched", (unsigned long long)harness.dump_matches);
}

// Epochs while most lanes have no active channel, one lane stopped between them
void test_top_epoch_idle(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();

  // Lane 0 runs throughout and lane 3 until after the first epoch
  uint64_t start = harness.current_frame() + 400;
  const std::array<int, 8> used = {0, 1, 2, 11, 36, 37, 40, 47};
  for (int c : used) {
    int sat = add_ca(harness, 1 + c % 32, 700.0 * (c % 5), 44.0, rng);
    Descriptor desc = fast_descriptor(harness, c, sat, start, 1000);
    desc.update.loop = quick_lock_config(c % 3);
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");
  }
  uint64_t first = start + 150;
  harness.set_epoch(first, 400000);
  harness.log.info("first epoch at %llu with lanes 0 and 3 active", (unsigned long long)first);
  run_to_frame(harness, first + 20);

  // Stop lane 3 and leave channel 60 waiting through the second epoch
  for (int c : {36, 37, 40, 47}) harness.stop(c);
  uint64_t second = harness.current_frame() + harness.model_lag + 300;
  {
    int sat = add_ca(harness, 29, 1500.0, 44.0, rng);
    harness.write_descriptor(60, fast_descriptor(harness, 60, sat, second + 400, 1000));
    expect_true(harness, harness.go(60), "go refused");
  }

  // Move the epoch once the model has passed the first one
  run_to_frame(harness, first + harness.model_lag + 20);
  harness.apb.write(kEpochCtrl, 0);
  harness.set_epoch(second, 400000);
  harness.log.info("second epoch at %llu with lane 0 active only", (unsigned long long)second);
  run_to_frame(harness, second + 300);
  harness.settle_and_check();
  expect_eq(harness, harness.meas_matches, 2, "measurement records matched");

  // Every entry outside lane 0 at the second epoch is invalid and zero but for the channel
  if (harness.matched_meas.size() == 2) {
    const olt_model::MeasRecord& record = harness.matched_meas[1];
    int wrong = 0;
    int valid = 0;
    for (int c = 0; c < 96; c++) {
      olt_model::MeasEntry empty;
      empty.channel = uint8_t(c);
      bool active = c < 12 && std::find(used.begin(), used.end(), c) != used.end();
      valid += record.entries[c].valid;
      if (!active && (record.entries[c] != empty || record.header.valid[c]) && wrong++ < 8) {
        harness.log.error("second epoch: entry %d not empty: %s", c, record.entries[c].to_string().c_str());
      }
      if (active && !record.entries[c].valid) harness.log.error("second epoch: entry %d invalid", c);
    }
    std::printf("second epoch: %d valid entries, %d entries of idle lanes checked empty\n", valid, 96 - valid);
    int first_valid = 0;
    for (int c = 0; c < 96; c++) first_valid += harness.matched_meas[0].entries[c].valid;
    std::printf("first epoch: %d valid entries\n", first_valid);
  }
}

// ARM fetches on bank 0 and start fetches on bank 1 in interleaved consecutive writes
void test_top_fetch_mix(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();

  // Lanes 0 to 3 run, lanes 4 to 7 hold descriptors for a counted start
  uint64_t start = harness.current_frame() + 1500;
  for (int c = 0; c < 96; c++) {
    int sat = add_ca(harness, 1 + c % 32, -4000.0 + 83.0 * c, 44.0, rng);
    Descriptor desc = fast_descriptor(harness, c, sat, start, 1000);
    desc.update.loop = quick_lock_config(c % 7);
    harness.write_descriptor(c, desc);
    if (c < 48) expect_true(harness, harness.go(c), "go refused");
  }
  std::vector<uint64_t> dumps = predict_dumps(start, 1000, 0x8000'0000u, kFastRate, 1023, 0, 1, 2);
  run_to_frame(harness, dumps[0] + 20);

  // New update groups for bank 0 and counted starts for bank 1
  uint64_t counted = harness.current_frame() + 900;
  for (int c = 0; c < 48; c++) {
    UpdateGroup update = harness.shadow[c].update;
    update.loop = quick_lock_config(7 + c % 11);
    update.spacing = uint8_t(1 + (c * 7) % 40);
    harness.write_update_group(c, update);
    write_start_group(harness, c + 48, counted_start(harness.shadow[c + 48], c + 48, counted + c % 12, 1016, 0));
  }

  // Interleave ARM of channel c and GO of channel c + 48
  std::array<uint64_t, 48> arm_done{};
  std::array<uint64_t, 48> go_done{};
  for (int c = 0; c < 48; c++) {
    ApbResult arm = harness.apb.transfer(true, regmap::desc(c, kChCtrl), kGo | kArm);
    ApbResult go = harness.apb.transfer(true, regmap::desc(c + 48, kChCtrl), kGo);
    if (arm.slverr || go.slverr) harness.log.error("channel %d or %d: write refused", c, c + 48);
    arm_done[c] = arm.done_cycle;
    go_done[c] = go.done_cycle;
  }
  harness.log.info("48 ARM and 48 GO writes interleaved in %llu cycles", (unsigned long long)(go_done[47] - arm_done[0]));
  for (int c = 0; c < 48; c++) {
    harness.arm_recorded(c, arm_done[c]);
    expect_true(harness, harness.go_recorded(c + 48, go_done[c]), "counted start refused");
  }

  // Two integrations under the new gains on both banks
  uint64_t last = std::max(dumps[1], predict_dumps(counted + 11, 1016, 0, kFastRate, 1023, 0, 1, 1)[0]) + kFastPeriod;
  run_to_frame(harness, last + 300);
  harness.settle_and_check();
  int committed = 0;
  for (int c = 0; c < 48; c++) committed += harness.channels[c].last_commit() == dumps[1];
  std::printf("%d of 48 armed channels committed at %llu; %llu dump records matched\n", committed,
              (unsigned long long)dumps[1], (unsigned long long)harness.dump_matches);
  expect_eq(harness, committed, 48, "channels committed at the second boundary");
  for (int c = 48; c < 96; c++) {
    if (harness.matched_dumps[c].size() < 2) harness.log.error("channel %d: %zu dumps matched", c, harness.matched_dumps[c].size());
  }
}

// A 511-chip memory code at 10.23 Mcps on band 0, so that one capture takes 1 ms
int add_short_code(Harness& harness, uint64_t seed, double doppler, double cn0, double phase) {
  olt_model::SatelliteConfig sat;
  sat.id = int(seed);
  sat.band = 0;
  sat.kind = olt_model::CodeKind::kMemory;
  sat.code_len = 511;
  sat.chip_rate = 10.23e6;
  sat.memory_seed = seed;
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = doppler;
  sat.code_phase_chips = phase;
  sat.carrier_phase_cycles = 0.3;
  return harness.generator.add_satellite(sat);
}

// Late starts churn lane 0's start fetches while a hand-off starts pooled channel 7 of the same lane
void test_top_handoff_go(Harness& harness, const RunOptions& options) {
  int sat = add_short_code(harness, 23, -300.0, 48.0, 200.25);
  bring_up(harness);
  harness.load_memory_code(3, harness.generator.primary_code(sat));

  AcqSearch search;
  olt_model::AcqConfig& config = search.config;
  config.code_memory = true;
  config.mem_slot = 3;
  config.code_len = 511;
  config.shift = 1;
  config.resample_rate = rate_word(2.0 * 10.23e6 / olt_model::kSampleRate);
  config.num_bins = 3;
  config.coh_len = 10;
  config.ncoh = 2;
  config.thresh = 2 << 4;
  config.excl = 2;
  config.handoff = true;
  search.chip_rate = 10.23e6;
  search.bin_hz = 1000.0;
  search.update.int_len = 2;
  search.update.spacing = 2;
  search.update.loop = default_loop_config();
  search.update.loop.aid_ratio = 27230;
  AcqBench bench(harness, search);
  bench.write_capture_config();
  harness.enable_time_base();
  harness.apb.write(kChPool, 1u << 7);

  // Channels 0 to 6 start on sample 0, which every take refuses at its load
  std::mt19937_64 rng(options.seed);
  for (int c = 0; c < 7; c++) {
    int ca = add_ca(harness, 1 + c, 400.0 * c, 30.0, rng);
    Descriptor desc = fast_descriptor(harness, c, ca, 0, 1000);
    desc.start.start_count = 0;
    harness.write_descriptor(c, desc);
  }
  bench.start(search);

  // Churn until the search is done: seven GOs back to back, then every start must end refused
  AcqOutcome outcome;
  uint64_t rounds = 0;
  uint64_t begin = harness.env.cycle();
  uint64_t last_clear = begin;
  uint64_t handoff_seen = 0;
  while (!outcome.done && harness.env.cycle() - begin < 1500000) {
    std::array<uint64_t, 7> done{};
    uint64_t burst = harness.env.cycle();
    for (int c = 0; c < 7; c++) {
      ApbResult go = harness.apb.transfer(true, regmap::desc(c, kChCtrl), kGo);
      if (go.slverr) harness.log.error("channel %d: GO refused", c);
      done[c] = go.done_cycle;
    }

    // Wait for every refusal, within the load bound; a refused start leaves nothing for the model to run
    for (int c = 0; c < 7; c++) {
      uint64_t take = harness.first_frame_at_or_after(done[c] + olt_model::kCtrlLatency, c);
      uint64_t deadline = harness.read_stage(take, c) + olt_model::kStartLoadCycles;
      ApbResult read;
      do {
        read = harness.apb.transfer(false, regmap::desc(c, kChCtrl), 0);
      } while (read.rdata != kStateIdle && read.setup_cycle <= deadline);
      if (read.rdata != kStateIdle) {
        harness.log.error("round %llu: channel %d reads CH_CTRL 0x%02x after its load deadline", (unsigned long long)rounds,
                          c, read.rdata);
      }
    }
    uint32_t late = harness.apb.read(kChLate) & 0x7F;
    if (late != 0x7F) harness.log.error("round %llu: CH_LATE reads 0x%02x for channels 0 to 6", (unsigned long long)rounds, late);
    harness.apb.write(kChLate, 0x7F);

    // Note when the hand-off's channel turns active, against this round's GO burst
    if (!handoff_seen && (harness.apb.read(kChActive) >> 7 & 1)) {
      handoff_seen = harness.env.cycle();
      harness.log.info("channel 7 first read active in round %llu, between cycles %llu and %llu; GO burst %llu to %llu",
                       (unsigned long long)rounds, (unsigned long long)last_clear, (unsigned long long)handoff_seen,
                       (unsigned long long)burst, (unsigned long long)done[6]);
    }
    last_clear = harness.env.cycle();
    harness.run_cycles(1);
    rounds++;
    if (rounds % 1000 == 0) harness.log.info("round %llu of late starts, frame %llu", (unsigned long long)rounds,
                                             (unsigned long long)harness.current_frame());
    outcome.status = harness.apb.read(0x570);
    if (!(outcome.status & 1) && (outcome.status & 0xA)) outcome.done = true;
  }
  outcome.done_cycle = harness.env.cycle();
  harness.log.info("search done after %llu rounds of seven late starts", (unsigned long long)rounds);
  if (!outcome.done) {
    harness.log.error("search not done");
    return;
  }
  bench.check(outcome);
  expect_eq(harness, outcome.channel, 7, "HO_CHANNEL");
  if (outcome.channel != 7) return;

  // Start channels 0 to 6 for real next to the handed-off channel, and compare their first dumps
  uint64_t counted = harness.current_frame() + 300;
  for (int c = 0; c < 7; c++) {
    write_start_group(harness, c, counted_start(harness.shadow[c], c, counted + c, 1016, 0));
    expect_true(harness, harness.go(c), "go refused");
  }
  run_to_frame(harness, std::max(outcome.descriptor.start.start_count + 3 * 4000, counted + 400));
  harness.settle_and_check();
  for (int c = 0; c < 8; c++) {
    if (harness.matched_dumps[c].empty()) harness.log.error("channel %d: no dump matched", c);
  }
  std::printf("hand-off to channel 7 and %llu late starts on lane 0: %llu dump records matched\n",
              (unsigned long long)(7 * rounds), (unsigned long long)harness.dump_matches);
}

}  // namespace

void register_storage_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_arm96", 800000, test_top_arm96,
                   "96 channels armed in one integration, commit on one boundary, ARM clear bound"});
  tests.push_back({"top_go96", 400000, test_top_go96,
                   "GO to 96 channels in consecutive writes, start samples, state and first dumps"});
  tests.push_back({"top_restart95", 600000, test_top_restart95,
                   "channel 95 committed, stopped, started and armed while its boundary dump is queued"});
  tests.push_back({"top_stop_go", 200000, test_top_stop_go, "stop and GO in consecutive writes at twelve placements"});
  tests.push_back({"top_epoch_idle", 200000, test_top_epoch_idle,
                   "epochs with lanes idle and one lane stopped between them, every entry checked"});
  tests.push_back({"top_fetch_mix", 600000, test_top_fetch_mix,
                   "ARM fetches on bank 0 interleaved with start fetches on bank 1"});
  tests.push_back({"top_handoff_go", 2500000, test_top_handoff_go,
                   "late-start churn on lane 0 while a hand-off starts pooled channel 7"});
}
