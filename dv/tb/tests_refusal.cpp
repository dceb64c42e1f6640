// Short-integration refusals

#include <algorithm>
#include <cstdio>
#include <memory>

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

// Register-level model beside the design. Every write to the channels under test goes through it,
// and its answer is the expected PSLVERR.
class RegisterCheck {
 public:
  explicit RegisterCheck(Harness& harness) : harness_(harness), model_(new olt_model::Block) {
    model_->set_frame0_cycle(harness.frame0_cycle());
  }
  olt_model::Block& model() { return *model_; }

  // Write and compare PSLVERR with the model, unless the specification leaves it free
  ApbResult write(uint32_t addr, uint32_t data, const char* what, bool free_outcome = false) {
    ApbResult result = harness_.apb.transfer(true, addr, data);
    bool accepted = model_->apb_write(result.done_cycle, addr, data);
    if (free_outcome) {
      harness_.log.info("%s: PSLVERR %d (either is allowed)", what, int(result.slverr));
    } else if (result.slverr == accepted) {
      harness_.log.error("%s: PSLVERR %d, model %d", what, int(result.slverr), int(!accepted));
    }
    return result;
  }

  void words(int c, const Descriptor& desc, uint32_t first, uint32_t last) {
    std::array<uint32_t, 32> values = desc.words();
    for (uint32_t offset = first; offset <= last; offset += 4) {
      if (offset == 0x3C) continue;
      char what[64];
      std::snprintf(what, sizeof what, "channel %d descriptor word 0x%02x", c, offset);
      write(regmap::desc(c, offset), values[offset / 4], what);
    }
  }
  void descriptor(int c, const Descriptor& desc) {
    words(c, desc, 0x04, 0x64);
    harness_.shadow[c] = desc;
  }
  void start_group(int c, const olt_model::StartGroup& start) {
    Descriptor desc = harness_.shadow[c];
    desc.start = start;
    words(c, desc, 0x04, 0x38);
    harness_.shadow[c] = desc;
  }
  void update_group(int c, const UpdateGroup& update) {
    Descriptor desc = harness_.shadow[c];
    desc.update = update;
    words(c, desc, 0x40, 0x64);
    harness_.shadow[c] = desc;
  }

  // GO; the harness model runs the start when `runs` is set. Returns the read stage of the take.
  uint64_t go(int c, bool runs) {
    char what[48];
    std::snprintf(what, sizeof what, "channel %d GO", c);
    ApbResult result = write(regmap::desc(c, kChCtrl), kGo, what);
    uint64_t take = harness_.read_stage(harness_.first_frame_at_or_after(result.done_cycle + olt_model::kCtrlLatency, c % 12),
                                        c % 12);
    if (runs && !harness_.go_recorded(c, result.done_cycle)) harness_.log.error("channel %d: model start refused", c);
    return take;
  }

  // ARM; the harness model commits it when the design took it
  ApbResult arm(int c, const char* what, bool free_outcome = false) {
    ApbResult result = write(regmap::desc(c, kChCtrl), kGo | kArm, what, free_outcome);
    return result;
  }

  void stop(int c) {
    char what[48];
    std::snprintf(what, sizeof what, "channel %d stop", c);
    ApbResult result = write(regmap::desc(c, kChCtrl), 0, what);
    harness_.stop_recorded(c, result.done_cycle);
  }

  // CH_LATE and CH_REFUSED bits of channel c against the model
  void check_status(int c) {
    char what[64];
    uint32_t bit = 1u << (c % 32);
    std::snprintf(what, sizeof what, "channel %d CH_LATE against the model", c);
    expect_eq(harness_, harness_.apb.read(kChLate + 4 * uint32_t(c / 32)) & bit, model_->late[c] ? bit : 0, what);
    std::snprintf(what, sizeof what, "channel %d CH_REFUSED against the model", c);
    expect_eq(harness_, harness_.apb.read(kChRefused + 4 * uint32_t(c / 32)) & bit, model_->refused[c] ? bit : 0, what);
  }

 private:
  Harness& harness_;
  std::unique_ptr<olt_model::Block> model_;
};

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


// Channel state field and control bits as CH_CTRL reads them
uint32_t channel_control(Harness& harness, int c) { return harness.apb.read(regmap::desc(c, kChCtrl)) & 0x33; }

// Integration lengths of a channel's matched dumps, as a count per INT_LEN
std::map<int, uint64_t> int_lengths(Harness& harness, int c) {
  std::map<int, uint64_t> lengths;
  for (const DumpRecord& record : harness.matched_dumps[c]) lengths[record.int_len]++;
  return lengths;
}

void require_lengths(Harness& harness, int c, const std::map<int, uint64_t>& minimum) {
  std::map<int, uint64_t> seen = int_lengths(harness, c);
  for (auto [int_len, count] : seen) {
    std::printf("channel %d: %llu dumps of INT_LEN %d matched\n", c, (unsigned long long)count, int_len);
    if (!minimum.count(int_len)) harness.log.error("channel %d: %llu dumps of INT_LEN %d", c, (unsigned long long)count, int_len);
  }
  for (auto [int_len, count] : minimum) {
    if (seen[int_len] < count) {
      harness.log.error("channel %d: %llu dumps of INT_LEN %d matched, expected at least %llu", c,
                        (unsigned long long)seen[int_len], int_len, (unsigned long long)count);
    }
  }
}

// ARM of a running channel checked against its running L after CODE_LEN was rewritten for the next start
void test_arm_running_len(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  RegisterCheck regs(harness);
  int sat = add_ca(harness, 14, -900.0, 45.0, rng);
  const int first = 5;
  const int second = 18;

  // Channel 5 runs L 2 x INT_LEN 12 and channel 18 runs L 4 x INT_LEN 5
  uint64_t start = harness.current_frame() + 600 + rng() % 50;
  regs.descriptor(first, short_descriptor(harness, sat, start, 2, 12));
  regs.descriptor(second, short_descriptor(harness, sat, start + 37, 4, 5));
  harness.log.info("channel %d: L 2, INT_LEN 12; channel %d: L 4, INT_LEN 5", first, second);
  regs.go(first, true);
  regs.go(second, true);
  harness.run_frames(600 + 1700);
  expect_eq(harness, channel_control(harness, first), 0x21, "channel 5 CH_CTRL while running");
  expect_eq(harness, channel_control(harness, second), 0x21, "channel 18 CH_CTRL while running");

  // Rewrite both start groups for the next start: L 1 on channel 5 and L 5 on channel 18
  regs.start_group(first, short_descriptor(harness, sat, 0, 1, 10).start);
  regs.start_group(second, short_descriptor(harness, sat, 0, 5, 5).start);
  expect_eq(harness, harness.apb.read(regmap::desc(first, 0x08)) & 0x3FFF, 1, "channel 5 CODE_LEN read back");
  expect_eq(harness, harness.apb.read(regmap::desc(second, 0x08)) & 0x3FFF, 5, "channel 18 CODE_LEN read back");

  // INT_LEN 10 on the running L 2 spans exactly 20 chips and is taken, although 10 x 1 would be short
  UpdateGroup update = harness.shadow[first].update;
  update.int_len = 10;
  regs.update_group(first, update);
  harness.log.info("channel %d: ARM to INT_LEN 10 with CODE_LEN 1 written", first);
  ApbResult taken = regs.arm(first, "channel 5 ARM to INT_LEN 10 on the running L 2");
  if (!taken.slverr) harness.arm_recorded(first, taken.done_cycle);
  expect_eq(harness, channel_control(harness, first), 0x23, "channel 5 CH_CTRL just after its ARM");

  // INT_LEN 4 on the running L 4 spans 16 chips and is refused, although 4 x 5 would be exactly 20
  update = harness.shadow[second].update;
  update.int_len = 4;
  regs.update_group(second, update);
  harness.log.info("channel %d: ARM to INT_LEN 4 with CODE_LEN 5 written", second);
  ApbResult refused = regs.arm(second, "channel 18 ARM to INT_LEN 4 on the running L 4");
  if (!refused.slverr) harness.arm_recorded(second, refused.done_cycle);
  expect_eq(harness, channel_control(harness, second), 0x21, "channel 18 CH_CTRL just after its ARM");
  regs.check_status(first);
  regs.check_status(second);
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqRefused, 0, "IRQ_STATUS.REFUSED after the two ARMs");

  // The commit clears ARM; then both channels are stopped and started on their new start groups
  harness.run_frames(3000);
  expect_eq(harness, channel_control(harness, first), 0x21, "channel 5 CH_CTRL after the commit");
  regs.stop(first);
  regs.stop(second);
  harness.run_cycles(40);
  uint64_t restart = harness.current_frame() + 600;
  for (int c : {first, second}) {
    Descriptor desc = harness.shadow[c];
    desc.start.start_count = restart + (c == second ? 29 : 0);
    regs.start_group(c, desc.start);
  }

  // Channel 5 loads L 1 with the committed INT_LEN 10 and is refused; channel 18 loads L 5 x 4
  harness.log.info("restart: channel %d L 1 x INT_LEN 10, channel %d L 5 x INT_LEN 4", first, second);
  uint64_t take = regs.go(first, false);
  check_refused(harness, first, take, false);
  harness.apb.write(kIrqStatus, kIrqRefused);
  regs.go(second, true);
  harness.run_frames(600 + 3600);
  harness.settle_and_check();
  regs.check_status(first);
  regs.check_status(second);
  expect_eq(harness, harness.apb.read(kIrqStatus) & kIrqRefused, 0, "IRQ_STATUS.REFUSED after channel 18's restart");

  // Integration lengths of the matched dumps
  require_lengths(harness, first, {{12, 2}, {10, 2}});
  require_lengths(harness, second, {{5, 4}, {4, 3}});
  uint64_t last_twelve = 0;
  uint64_t first_ten = ~0ull;
  for (const DumpRecord& record : harness.matched_dumps[first]) {
    if (record.int_len == 12) last_twelve = std::max<uint64_t>(last_twelve, record.count);
    if (record.int_len == 10) first_ten = std::min<uint64_t>(first_ten, record.count);
  }
  expect_true(harness, last_twelve < first_ten, "channel 5 dumps of INT_LEN 12 after those of 10");
}

// Late starts refused at their load while an ARM is pending, alone and together with a short start
void test_late_arm(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  RegisterCheck regs(harness);
  int sat = add_ca(harness, 27, 1100.0, 45.0, rng);

  struct Case {
    int channel;
    int code_len;
    int int_len;
    bool short_start;
  };
  const Case cases[] = {{7, 2, 12, false}, {30, 1, 10, true}};
  for (const Case& item : cases) {
    int c = item.channel;
    harness.run_cycles(rng() % 12);

    // START_COUNT below S0 with an ARM written right after GO, before the earliest load
    Descriptor late = short_descriptor(harness, sat, harness.current_frame() + 20 + rng() % 80, item.code_len, item.int_len);
    regs.descriptor(c, late);
    harness.log.info("channel %d: L %d x INT_LEN %d, START_COUNT below S0, ARM after GO", c, item.code_len, item.int_len);
    uint64_t take = regs.go(c, false);
    ApbResult arm = regs.arm(c, "ARM of a late start before its load", item.short_start);
    if (arm.done_cycle + olt_model::kCtrlLatency >= take + 12) harness.log.error("ARM not placed before the earliest load");
    ApbResult state = harness.apb.transfer(false, regmap::desc(c, kChCtrl), 0);
    harness.log.info("channel %d: ARM done %lld cycles after the take, CH_CTRL 0x%02x read %lld cycles after it", c,
                     (long long)arm.done_cycle - (long long)take, state.rdata, (long long)state.done_cycle - (long long)take);
    if (state.done_cycle < take + 12) {
      expect_eq(harness, state.rdata & 0x33, arm.slverr ? 0x11u : 0x13u, "CH_CTRL between the ARM and the earliest load");
    }

    // Refused at the load: idle, ARM clear, CH_LATE and LATE_START set, and CH_REFUSED with REFUSED if short
    while (harness.env.cycle() < take + olt_model::kStartLoadCycles) harness.env.tick();
    expect_eq(harness, channel_control(harness, c), 0, "CH_CTRL after the late start");
    expect_eq(harness, harness.apb.read(kChActive + 4 * uint32_t(c / 32)) >> (c % 32) & 1, 0, "CH_ACTIVE after the late start");
    regs.check_status(c);
    uint32_t status = harness.apb.read(kIrqStatus);
    expect_eq(harness, status & kIrqLateStart, kIrqLateStart, "IRQ_STATUS.LATE_START");
    expect_eq(harness, status & kIrqRefused, item.short_start ? kIrqRefused : 0, "IRQ_STATUS.REFUSED");
    harness.apb.write(kIrqStatus, kIrqLateStart | kIrqRefused);

    // The next start runs the descriptor: a valid L, another INT_LEN, and no commit of the discarded group
    Descriptor next = short_descriptor(harness, sat, harness.current_frame() + 600 + rng() % 100, 2, 11);
    regs.descriptor(c, next);
    harness.log.info("channel %d: started again with L 2 x INT_LEN 11", c);
    regs.go(c, true);
  }
  harness.run_frames(700 + 4500);
  harness.settle_and_check();
  for (const Case& item : cases) {
    regs.check_status(item.channel);
    require_lengths(harness, item.channel, {{11, 3}});
  }
  expect_eq(harness, harness.apb.read(kIrqStatus) & (kIrqLateStart | kIrqRefused), 0, "LATE_START and REFUSED after the restarts");
}

// Tracking soft reset swept over the load of a refused start. A load whose read stage is at or before
// W - 6 completes with its status bits, interrupt and START_COUNT write-back; a later one is dropped
// and leaves no trace. The threshold check assumes that every repeat of one start on an otherwise idle
// block loads at the same read stage after its take.
void test_reset_refused_load(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  harness.enable_time_base();
  int sat = add_ca(harness, 5, 200.0, 45.0, rng);
  const int c = 6 + int(options.seed % 6);
  const uint32_t bit = channel_bit(c);
  const uint64_t marker = 0x0ABC'0123'4567ull;
  const uint64_t late_count = 5;
  const int first_offset = -6;
  const int last_offset = 214;

  struct Kind {
    const char* name;
    int code_len;
    bool late;
    bool short_start;
  };
  const Kind kinds[] = {{"late", 2, true, false}, {"short", 1, false, true}, {"late and short", 1, true, true}};
  harness.drain_paused = true;
  ApbResult calibration = harness.apb.transfer(true, kIrqEnable, kIrqAll);
  uint64_t access = calibration.done_cycle - calibration.setup_cycle;

  for (const Kind& kind : kinds) {
    Descriptor desc = short_descriptor(harness, sat, kind.late ? late_count : marker, kind.code_len, 10);
    desc.start.start_at_count = kind.late;
    harness.write_descriptor(c, desc);
    harness.log.info("channel %d, %s start: soft reset from %d to %d cycles after the take", c, kind.name, first_offset,
                     last_offset);
    std::map<int, bool> completed;
    int partial = 0;
    for (int offset = first_offset; offset <= last_offset; offset++) {
      harness.apb.write(vector_word(kChLate, c), bit);
      harness.apb.write(vector_word(kChRefused, c), bit);
      harness.apb.write(kIrqStatus, kIrqLateStart | kIrqRefused);
      if (!kind.late) {
        harness.apb.write(regmap::desc(c, 0x34), uint32_t(marker));
        harness.apb.write(regmap::desc(c, 0x38), uint32_t(marker >> 32));
      }
      harness.run_cycles(rng() % 12);

      // GO, then the soft reset's write completing `offset` cycles after the take
      ApbResult go = harness.apb.transfer(true, regmap::desc(c, kChCtrl), kGo);
      uint64_t take_frame = harness.first_frame_at_or_after(go.done_cycle + olt_model::kCtrlLatency, c % 12);
      uint64_t take = harness.read_stage(take_frame, c % 12);
      int64_t target = int64_t(take) + offset;
      if (target < int64_t(harness.env.cycle() + access + 1)) {
        harness.run_cycles(olt_model::kStartLoadCycles + 20);
        continue;
      }
      while (int64_t(harness.env.cycle()) < target - int64_t(access)) harness.env.run(1);
      harness.apb.start(true, kSoftReset, kSrstTrack);
      while (harness.apb.busy()) harness.env.tick();
      uint64_t reset_cycle = harness.apb.result().done_cycle;
      if (int64_t(reset_cycle) != target) {
        harness.log.error("soft reset completed in cycle %llu, wanted %lld", (unsigned long long)reset_cycle,
                          (long long)target);
        continue;
      }

      // Everything reads back from the end of the reset, and nothing changes after the load bound
      harness.apb.max_access_cycles = 100000;
      uint32_t ctrl = harness.apb.read(regmap::desc(c, kChCtrl)) & 0x33;
      harness.apb.max_access_cycles = 66;
      auto status = [&]() {
        std::array<uint64_t, 4> values;
        values[0] = harness.apb.read(vector_word(kChLate, c)) & bit;
        values[1] = harness.apb.read(vector_word(kChRefused, c)) & bit;
        values[2] = harness.apb.read(kIrqStatus) & (kIrqLateStart | kIrqRefused);
        values[3] = harness.apb.read(regmap::desc(c, 0x34)) | uint64_t(harness.apb.read(regmap::desc(c, 0x38))) << 32;
        return values;
      };
      std::array<uint64_t, 4> after = status();
      uint32_t active = harness.apb.read(vector_word(kChActive, c)) & bit;
      while (harness.env.cycle() < take + olt_model::kStartLoadCycles + 24) harness.env.run(1);
      std::array<uint64_t, 4> later = status();

      // The rule's two outcomes
      std::array<uint64_t, 4> done_values = {kind.late ? bit : 0, kind.short_start ? bit : 0,
                                              (kind.late ? kIrqLateStart : 0) | (kind.short_start ? kIrqRefused : 0),
                                              kind.late ? late_count : take_frame + olt_model::kStartLeadMin};
      std::array<uint64_t, 4> dropped_values = {0, 0, 0, kind.late ? late_count : marker};
      bool is_done = after == done_values;
      bool is_dropped = after == dropped_values;
      if (ctrl != 0 || active != 0) {
        harness.log.error("%s, offset %d: CH_CTRL 0x%02x, CH_ACTIVE bit %u after the reset", kind.name, offset, ctrl,
                          active ? 1 : 0);
      }
      if (!is_done && !is_dropped) {
        if (partial++ < 8) {
          harness.log.error("%s, offset %d: partial outcome CH_LATE %llu CH_REFUSED %llu IRQ 0x%llx START_COUNT 0x%llx; "
                            "completed load 0x%llx 0x%llx, dropped load START_COUNT 0x%llx",
                            kind.name, offset, (unsigned long long)(after[0] != 0), (unsigned long long)(after[1] != 0),
                            (unsigned long long)after[2], (unsigned long long)after[3],
                            (unsigned long long)done_values[2], (unsigned long long)done_values[3],
                            (unsigned long long)dropped_values[3]);
        }
        continue;
      }
      if (later != after) harness.log.error("%s, offset %d: status changed after the end of the reset", kind.name, offset);
      completed[offset] = is_done;

      // The load is a read stage of the channel after the take and within 200 cycles of it
      if (is_done && offset < 12 + 6) harness.log.error("%s, offset %d: load completed before any load could be read", kind.name, offset);
      if (!is_done && offset >= 192 + 6) harness.log.error("%s, offset %d: load dropped past the load bound", kind.name, offset);
    }

    // One cut, 6 cycles after a read stage of the channel
    int cut = -1;
    int inversions = 0;
    for (auto [offset, done] : completed) {
      if (done && cut < 0) cut = offset;
      if (!done && cut >= 0) inversions++;
    }
    std::printf("%s start: %zu placements, first completed load at offset %d, %d dropped after it\n", kind.name,
                completed.size(), cut, inversions);
    if (completed.size() < 200) harness.log.error("%s: only %zu placements decided", kind.name, completed.size());
    if (cut < 0) harness.log.error("%s: no completed load", kind.name);
    if (inversions) harness.log.error("%s: %d dropped loads after the first completed one", kind.name, inversions);
    if (cut >= 0 && (cut - 6) % 12 != 0) {
      harness.log.error("%s: the cut at offset %d is not 6 cycles after a read stage of the channel", kind.name, cut);
    }
  }
  harness.drain_paused = false;
  harness.settle_and_check();
  expect_eq(harness, harness.dump_matches, 0, "dump records");
}

}  // namespace

void register_refusal_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_short_refused", 1500000, test_short_refused,
                   "short starts refused at the load, CH_REFUSED and REFUSED set and cleared"});
  tests.push_back({"top_short_boundary", 1500000, test_short_boundary, "20-chip integrations start and track, bit-exact against the model"});
  tests.push_back({"top_short_arm", 1500000, test_short_arm,
                   "short ARM refused on a loaded channel, and checked at the load on a pending one"});
  tests.push_back({"top_arm_running_len", 400000, test_arm_running_len,
                   "ARM checked against the running L after CODE_LEN was rewritten for the next start"});
  tests.push_back({"top_late_arm", 300000, test_late_arm,
                   "late starts refused with an ARM pending, alone and also short, then started on the descriptor"});
  tests.push_back({"reset_soft_track_load", 600000, test_reset_refused_load,
                   "tracking soft reset swept over the load of late, short, and late and short starts"});
}
