// Short-integration refusals

#include <cstdio>

#include "regmap.h"
#include "tests.h"

using namespace regmap;
using olt_model::Descriptor;
using olt_model::DumpRecord;
using olt_model::LfsrConfig;
using olt_model::UpdateGroup;

namespace {

// LFSR code of length L on a C/A carrier, both loops in firmware so the dump times stay fixed
Descriptor short_descriptor(Harness& harness, int sat, uint64_t start, int code_len, int int_len) {
  Descriptor desc = track_descriptor(harness, sat, start, int_len, 4);
  std::array<LfsrConfig, 2> lfsr{};
  lfsr[0] = LfsrConfig{0x3, 2, 0x1, 0, 0};
  lfsr[1] = LfsrConfig{0x9, 4, 0x5, 0, 0};
  uint32_t frac = desc.start.start_frac;
  uint32_t phase = desc.start.start_phase;
  desc.start = olt_model::lfsr_start_group(lfsr, code_len, code_len - 1, frac, phase, start);
  desc.update.carr_mode = true;
  desc.update.code_mode = true;
  return desc;
}

uint32_t channel_bit(int c) { return 1u << (c % 32); }
uint32_t vector_word(uint32_t base, int c) { return base + 4u * uint32_t(c / 32); }

// Write GO and return the read stage cycle of the take; the state must read waiting at once
uint64_t go_raw(Harness& harness, int c) {
  harness.apb.write(regmap::desc(c, kChCtrl), kGo);
  uint64_t done = harness.apb.result().done_cycle;
  uint64_t take = harness.read_stage(harness.first_frame_at_or_after(done + olt_model::kCtrlLatency, c % 12), c % 12);
  uint32_t ctrl = harness.apb.read(regmap::desc(c, kChCtrl));
  char what[64];
  std::snprintf(what, sizeof what, "channel %d CH_CTRL GO and state just after GO", c);
  expect_eq(harness, ctrl & 0x31, 0x11, what);
  return take;
}

// The start was refused by the read 200 cycles after its take
void check_refused(Harness& harness, int c, uint64_t take, bool late) {
  while (harness.env.cycle() < take + olt_model::kStartLoadCycles) harness.env.tick();
  char what[80];
  std::snprintf(what, sizeof what, "channel %d CH_CTRL after a refused start", c);
  expect_eq(harness, harness.apb.read(regmap::desc(c, kChCtrl)) & 0x33, 0, what);
  std::snprintf(what, sizeof what, "channel %d CH_ACTIVE after a refused start", c);
  expect_eq(harness, harness.apb.read(vector_word(kChActive, c)) & channel_bit(c), 0, what);
  std::snprintf(what, sizeof what, "channel %d CH_REFUSED", c);
  expect_eq(harness, harness.apb.read(vector_word(kChRefused, c)) & channel_bit(c), channel_bit(c), what);
  std::snprintf(what, sizeof what, "channel %d CH_LATE", c);
  expect_eq(harness, harness.apb.read(vector_word(kChLate, c)) & channel_bit(c), late ? channel_bit(c) : 0, what);
  uint32_t status = harness.apb.read(kIrqStatus);
  std::snprintf(what, sizeof what, "channel %d IRQ_STATUS.REFUSED", c);
  expect_eq(harness, status & kIrqRefused, kIrqRefused, what);
  if (late) expect_eq(harness, status & kIrqLateStart, kIrqLateStart, "IRQ_STATUS.LATE_START");
  harness.log.info("channel %d refused: status 0x%x read %llu cycles after the take", c, status,
                   (unsigned long long)(harness.apb.result().done_cycle - take));
}

uint64_t count_dumps(Harness& harness, int c, int int_len) {
  uint64_t number = 0;
  for (const DumpRecord& record : harness.matched_dumps[c]) {
    if (record.int_len == int_len) number++;
  }
  return number;
}

void test_short_refused(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.apb.write(kIrqEnable, kIrqRefused);
  harness.enable_time_base();
  int sat = add_ca(harness, 9, 700.0, 45.0, rng);

  // L 19 and INT_LEN 1, at a start sample far enough ahead
  uint64_t start = harness.current_frame() + 600;
  harness.write_descriptor(3, short_descriptor(harness, sat, start, 19, 1));
  harness.log.info("channel 3: L 19, INT_LEN 1");
  check_refused(harness, 3, go_raw(harness, 3), false);
  expect_true(harness, harness.env.pins.irq, "irq_o low with REFUSED set and enabled");

  // Late and short, each refusal seen on a cleared status
  harness.apb.write(kIrqStatus, kIrqRefused);
  Descriptor late = short_descriptor(harness, sat, harness.current_frame() + 20, 7, 2);
  harness.write_descriptor(40, late);
  harness.log.info("channel 40: L 7, INT_LEN 2, START_COUNT 20 frames ahead");
  check_refused(harness, 40, go_raw(harness, 40), true);

  // L 1 and INT_LEN 19 with the start sample chosen by the block, which still writes START_COUNT
  harness.apb.write(kIrqStatus, kIrqRefused | kIrqLateStart);
  Descriptor own = short_descriptor(harness, sat, 0, 1, 19);
  own.start.start_at_count = false;
  harness.write_descriptor(95, own);
  harness.log.info("channel 95: L 1, INT_LEN 19, START_AT_COUNT clear");
  uint64_t take = go_raw(harness, 95);
  uint64_t take_frame = harness.first_frame_at_or_after(take, 95 % 12);
  check_refused(harness, 95, take, false);
  uint64_t start_count = harness.apb.read(regmap::desc(95, 0x34));
  start_count |= uint64_t(harness.apb.read(regmap::desc(95, 0x38))) << 32;
  expect_eq(harness, start_count, take_frame + olt_model::kStartLeadMin, "channel 95 START_COUNT after a short refusal");

  // One bit in each word of the vector and no other
  expect_eq(harness, harness.apb.read(kChRefused), channel_bit(3), "CH_REFUSED word 0");
  expect_eq(harness, harness.apb.read(kChRefused + 4), channel_bit(40), "CH_REFUSED word 1");
  expect_eq(harness, harness.apb.read(kChRefused + 8), channel_bit(95), "CH_REFUSED word 2");
  expect_eq(harness, harness.apb.read(kChLate), 0, "CH_LATE word 0");
  expect_eq(harness, harness.apb.read(kChLate + 8), 0, "CH_LATE word 2");

  // The tracking soft reset keeps both vectors
  harness.log.info("tracking soft reset");
  harness.apb.write(kSoftReset, kSrstTrack);
  harness.apb.max_access_cycles = 100000;
  expect_eq(harness, harness.apb.read(kChRefused + 4), channel_bit(40), "CH_REFUSED word 1 after the tracking soft reset");
  harness.apb.max_access_cycles = 66;
  expect_eq(harness, harness.apb.read(kChRefused), channel_bit(3), "CH_REFUSED word 0 after the tracking soft reset");
  expect_eq(harness, harness.apb.read(kChRefused + 8), channel_bit(95), "CH_REFUSED word 2 after the tracking soft reset");
  expect_eq(harness, harness.apb.read(kChLate + 4), channel_bit(40), "CH_LATE word 1 after the tracking soft reset");

  // Clear by writing ones
  harness.log.info("W1C clearing");
  harness.apb.write(kChRefused, channel_bit(3));
  harness.apb.write(kChRefused + 4, ~channel_bit(40));
  expect_eq(harness, harness.apb.read(kChRefused), 0, "CH_REFUSED word 0 after clearing bit 3");
  expect_eq(harness, harness.apb.read(kChRefused + 4), channel_bit(40), "CH_REFUSED word 1 after writing zero to bit 8");
  expect_eq(harness, harness.apb.read(kChRefused + 8), channel_bit(95), "CH_REFUSED word 2 after clearing word 0");
  harness.apb.write(kChRefused + 4, channel_bit(40));
  harness.apb.write(kChRefused + 8, 0xFFFFFFFF);
  expect_eq(harness, harness.apb.read(kChRefused + 4), 0, "CH_REFUSED word 1 after clearing");
  expect_eq(harness, harness.apb.read(kChRefused + 8), 0, "CH_REFUSED word 2 after clearing");
  expect_eq(harness, harness.apb.read(kChLate + 4), channel_bit(40), "CH_LATE kept by a CH_REFUSED write");
  harness.apb.write(kChLate + 4, channel_bit(40));
  harness.apb.write(kIrqStatus, kIrqLateStart);
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqRefused, kIrqRefused, "REFUSED kept by a LATE_START write");
  harness.apb.write(kIrqStatus, kIrqRefused);
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqRefused, 0, "REFUSED after clearing");
  harness.run_cycles(2);
  expect_true(harness, !harness.env.pins.irq, "irq_o high after REFUSED cleared");

  // INT_LEN 0 from reset, reached by writing only the start group, is taken as 1
  harness.log.info("channels 70 and 71: INT_LEN 0 from reset, L 19 and L 20");
  for (int c : {70, 71}) {
    Descriptor zero = short_descriptor(harness, sat, harness.current_frame() + 900, c == 70 ? 19 : 20, 1);
    std::array<uint32_t, 32> words = zero.words();
    for (uint32_t offset = 0x04; offset <= 0x38; offset += 4) harness.apb.write(regmap::desc(c, offset), words[offset / 4]);
    expect_eq(harness, (harness.apb.read(regmap::desc(c, kUpdCtrl)) >> 8) & 0x1F, 0, "INT_LEN from reset");
  }
  check_refused(harness, 70, go_raw(harness, 70), false);
  harness.apb.write(kIrqStatus, kIrqRefused);
  uint64_t take_71 = go_raw(harness, 71);
  while (harness.env.cycle() < take_71 + olt_model::kStartLoadCycles) harness.env.tick();
  expect_eq(harness, harness.apb.read(regmap::desc(71, kChCtrl)) & 0x33, 0x11, "channel 71 CH_CTRL waiting after its load");
  expect_eq(harness, harness.apb.read(vector_word(kChRefused, 71)) & channel_bit(71), 0, "channel 71 CH_REFUSED");
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqRefused, 0, "REFUSED after the INT_LEN 0 start of L 20");

  // Stop it before its start sample, because its SPACING is also 0 from reset
  harness.apb.write(regmap::desc(71, kChCtrl), 0);
  harness.run_cycles(40);
  expect_eq(harness, harness.apb.read(regmap::desc(71, kChCtrl)) & 0x33, 0, "channel 71 CH_CTRL after the stop");
  harness.apb.write(kChRefused + 8, channel_bit(70));

  // The refused channel starts again with INT_LEN 2, and the others stay idle
  start = harness.current_frame() + 600;
  harness.write_descriptor(3, short_descriptor(harness, sat, start, 19, 2));
  harness.log.info("channel 3 again: L 19, INT_LEN 2");
  expect_true(harness, harness.go(3), "go refused");
  harness.run_frames(600 + 6000);
  harness.settle_and_check();
  uint64_t dumps = count_dumps(harness, 3, 2);
  std::printf("channel 3: %llu dumps of 38 chips matched\n", (unsigned long long)dumps);
  if (dumps < 3) harness.log.error("channel 3: %llu dumps matched, expected at least 3", (unsigned long long)dumps);
  expect_eq(harness, harness.matched_dumps[40].size() + harness.matched_dumps[95].size(), 0, "dumps of refused channels");
  expect_eq(harness, harness.matched_dumps[70].size() + harness.matched_dumps[71].size(), 0, "dumps of channels 70 and 71");
  for (int word = 0; word < 3; word++) expect_eq(harness, harness.apb.read(kChRefused + 4 * word), 0, "CH_REFUSED after the valid start");
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqRefused, 0, "REFUSED after the valid start");
}

void test_short_boundary(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 12, -1300.0, 45.0, rng);

  // Twenty chips per integration four ways, and 21 chips with a code of 7
  struct Case {
    int channel;
    int code_len;
    int int_len;
  };
  const Case cases[] = {{0, 20, 1}, {13, 1, 20}, {26, 2, 10}, {39, 4, 5}, {52, 7, 3}};
  uint64_t start = harness.current_frame() + 600;
  for (const Case& item : cases) {
    harness.write_descriptor(item.channel, short_descriptor(harness, sat, start, item.code_len, item.int_len));
    harness.log.info("channel %d: L %d, INT_LEN %d", item.channel, item.code_len, item.int_len);
    expect_true(harness, harness.go(item.channel), "go refused");
  }
  harness.run_frames(600 + 7000);
  harness.settle_and_check();

  for (const Case& item : cases) {
    uint64_t dumps = count_dumps(harness, item.channel, item.int_len);
    std::printf("channel %d: %llu dumps of %d chips matched\n", item.channel, (unsigned long long)dumps,
                item.code_len * item.int_len);
    if (dumps < 7 || dumps != harness.matched_dumps[item.channel].size()) {
      harness.log.error("channel %d: %llu dumps with INT_LEN %d of %zu matched, expected at least 7", item.channel,
                        (unsigned long long)dumps, item.int_len, harness.matched_dumps[item.channel].size());
    }
  }
  for (int word = 0; word < 3; word++) expect_eq(harness, harness.apb.read(kChRefused + 4 * word), 0, "CH_REFUSED");
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqRefused, 0, "IRQ_STATUS.REFUSED");
}

void test_short_arm(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 21, 400.0, 45.0, rng);

  // Running L 2 channel refuses an ARM to INT_LEN 9
  uint64_t start = harness.current_frame() + 600;
  harness.write_descriptor(5, short_descriptor(harness, sat, start, 2, 10));
  expect_true(harness, harness.go(5), "go refused");
  harness.run_frames(600 + 1000);
  UpdateGroup update = harness.shadow[5].update;
  update.int_len = 9;
  harness.write_update_group(5, update);
  harness.log.info("channel 5: ARM to INT_LEN 9 on L 2");
  harness.apb.write_refused(regmap::desc(5, kChCtrl), kGo | kArm);
  uint64_t refused_frame = harness.current_frame();
  expect_eq(harness, harness.apb.read(regmap::desc(5, kChCtrl)) & 0x33, 0x21, "CH_CTRL after the refused ARM");
  expect_eq(harness, harness.apb.read(kChRefused) & channel_bit(5), 0, "CH_REFUSED after a refused ARM");
  harness.run_frames(3000);

  // INT_LEN 12 is taken
  update.int_len = 12;
  harness.log.info("channel 5: ARM to INT_LEN 12");
  harness.arm(5, update);
  uint64_t armed_frame = harness.current_frame();
  harness.run_frames(3600);

  // An ARM before the load makes the pending start short
  harness.write_descriptor(17, short_descriptor(harness, sat, harness.current_frame() + 600, 2, 10));
  harness.log.info("channel 17: L 2, INT_LEN 10, then INT_LEN 9 armed before the load");
  uint64_t take = go_raw(harness, 17);
  UpdateGroup pending = harness.shadow[17].update;
  pending.int_len = 9;
  Descriptor words = harness.shadow[17];
  words.update = pending;
  harness.apb.write(regmap::desc(17, kUpdCtrl), words.words()[kUpdCtrl / 4]);
  ApbResult arm_result = harness.apb.transfer(true, regmap::desc(17, kChCtrl), kGo | kArm);
  uint64_t arm_done = arm_result.done_cycle;
  harness.log.info("ARM done %lld cycles after the take", (long long)arm_done - (long long)take);
  if (arm_done + olt_model::kCtrlLatency > take + 12) harness.log.error("ARM not placed before the earliest load");

  // The ARM is checked once, at the load or at its own write. Checked at the load it refuses the
  // start. Refused at its write, the start may still take INT_LEN 9 from the descriptor written after
  // GO and be refused as short, or load INT_LEN 10 and run, so it is stopped without a dump check.
  if (!arm_result.slverr) {
    harness.log.info("channel 17: ARM accepted, checked at the load");
    check_refused(harness, 17, take, false);
  } else {
    while (harness.env.cycle() < take + olt_model::kStartLoadCycles) harness.env.tick();
    uint32_t ctrl = harness.apb.read(regmap::desc(17, kChCtrl));
    bool refused = harness.apb.read(kChRefused) & channel_bit(17);
    harness.log.info("channel 17: ARM refused at its write, CH_CTRL 0x%x, CH_REFUSED %d", ctrl, refused);
    expect_eq(harness, ctrl & 0x2, 0, "channel 17 ARM after its refused write");
    if (refused) {
      expect_eq(harness, ctrl & 0x31, 0, "channel 17 CH_CTRL with CH_REFUSED set");
    } else {
      expect_eq(harness, ctrl & 0x31, 0x11, "channel 17 CH_CTRL waiting after its load");
      harness.apb.write(regmap::desc(17, kChCtrl), 0);
    }
  }

  harness.run_frames(500);
  harness.settle_and_check();
  uint64_t old_after = 0;
  uint64_t bad = 0;
  for (const DumpRecord& record : harness.matched_dumps[5]) {
    if (record.count > refused_frame && record.count < armed_frame && record.int_len == 10) old_after++;
    if (record.int_len != 10 && record.int_len != 12) bad++;
  }
  uint64_t new_dumps = count_dumps(harness, 5, 12);
  std::printf("channel 5: %llu dumps with INT_LEN 10 after the refused ARM, %llu with INT_LEN 12\n",
              (unsigned long long)old_after, (unsigned long long)new_dumps);
  if (old_after < 3) harness.log.error("channel 5: too few INT_LEN 10 dumps after the refused ARM");
  if (new_dumps < 3) harness.log.error("channel 5: too few INT_LEN 12 dumps after the taken ARM");
  expect_eq(harness, bad, 0, "channel 5 dumps with another INT_LEN");
  expect_eq(harness, harness.matched_dumps[17].size(), 0, "dumps of channel 17");
}

}  // namespace

void register_refusal_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_short_refused", 1500000, test_short_refused,
                   "short starts refused at the load, CH_REFUSED and REFUSED set and cleared"});
  tests.push_back({"top_short_boundary", 1500000, test_short_boundary, "20-chip integrations start and track, bit-exact against the model"});
  tests.push_back({"top_short_arm", 1500000, test_short_arm,
                   "short ARM refused on a loaded channel, and checked at the load on a pending one"});
}
