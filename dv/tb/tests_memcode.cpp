// Memory-code starts around word boundaries

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "regmap.h"
#include "tests.h"

using namespace regmap;
using olt_model::Descriptor;
using olt_model::SatelliteConfig;

namespace {

// Spacing 40 at MaxCodeRate puts the outer taps 20.8 chips from the prompt, so with a start fraction
// below 0.8 chip the very late tap reads the first chip of the 21-chip rewind
constexpr uint32_t kRewindRate = olt_model::kMaxCodeRate;
constexpr int kRewindSpacing = 40;

struct RewindCase {
  int code_len;
  int start_chip;
  int sec_len;
};

// Rewinds that cross a 32-chip word, most of them into the previous code period. The first chip
// of the rewind and the next one sit in different words for L 40 at 12, L 100 at 16, L 64 at 20,
// L 33 at 19 and L 1023 at 20.
const std::vector<RewindCase> kFirstRound = {
    {1023, 0, 0},  {1023, 1, 0},  {1023, 5, 0},  {1023, 20, 0},  {1023, 21, 0}, {1023, 32, 0},
    {1023, 37, 0}, {1023, 52, 0}, {1023, 64, 0}, {1023, 84, 0},  {1023, 96, 0}, {1023, 1022, 0},
    {40, 3, 0},    {40, 12, 0},   {40, 33, 0},   {100, 16, 0},   {100, 96, 0},  {64, 0, 0},
    {64, 20, 0},   {10, 4, 0},    {4, 1, 0},     {1023, 7, 5},   {1023, 20, 5}, {33, 19, 0},
};
const std::vector<RewindCase> kSecondRound = {
    {1023, 2, 0},  {1023, 19, 0}, {1023, 31, 0}, {1023, 33, 0},  {1023, 53, 0},  {1023, 60, 0},
    {1023, 65, 0}, {1023, 85, 0}, {1023, 100, 0}, {1023, 992, 0}, {1023, 1000, 0}, {1023, 11, 0},
    {40, 0, 0},    {40, 8, 0},    {40, 39, 0},   {100, 99, 0},   {100, 0, 0},    {64, 32, 0},
    {64, 52, 0},   {10, 9, 0},    {4, 3, 0},     {1023, 0, 5},   {1023, 40, 5},  {33, 12, 0},
};

// Every start chip of L 1023 whose rewind starts on the last chip of a word
std::vector<RewindCase> word_edge_round() {
  std::vector<RewindCase> cases;
  for (int chip = 20; chip < 1023; chip += 32) cases.push_back({1023, chip, 0});
  return cases;
}

void start_round(Harness& harness, int sat, const std::vector<RewindCase>& cases, int slot, uint64_t start,
                 std::mt19937_64& rng) {
  for (int c = 0; c < int(cases.size()); c++) {
    const RewindCase& item = cases[c];
    Descriptor desc = harness.generator.descriptor_for(sat, start, slot);
    desc.start.code_len = uint16_t(item.code_len);
    desc.start.start_chip = uint16_t(item.start_chip);
    desc.start.start_frac = uint32_t(rng() >> 34);
    desc.start.start_epoch = 0;
    desc.start.sec_len = uint16_t(item.sec_len);
    desc.start.sec_slot = 2;
    desc.start.start_sec = 0;
    desc.update.code_rate = kRewindRate;
    // Span at least 20 chips, the shortest integration a start takes
    desc.update.int_len = uint8_t(std::max(1, (20 + item.code_len - 1) / item.code_len));
    desc.update.spacing = kRewindSpacing;
    desc.update.carr_mode = true;
    desc.update.code_mode = true;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");
  }
}

void test_memcode_rewind(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  SatelliteConfig sat;
  sat.id = 31;
  sat.band = 1;
  sat.kind = olt_model::CodeKind::kMemory;
  sat.code_len = 1023;
  sat.chip_rate = 1.023e6;
  sat.memory_seed = 31 + options.seed;
  sat.cn0_dbhz = 50.0;
  int index = harness.generator.add_satellite(sat);
  harness.load_memory_code(10, harness.generator.primary_code(index));
  harness.load_memory_code(11, olt_model::SignalGenerator::memory_code(77 + options.seed, 1023));
  harness.load_secondary_code(2, {1, 0, 0, 1, 1});
  harness.enable_time_base();

  // Three rounds on the same channels, each after a stop so that the lanes hold old words. The third
  // reuses the first round's slot with new contents.
  const std::vector<RewindCase> rounds[3] = {kFirstRound, kSecondRound, word_edge_round()};
  std::vector<uint64_t> round_start;
  for (int round = 0; round < 3; round++) {
    if (round == 2) harness.load_memory_code(10, olt_model::SignalGenerator::memory_code(91 + options.seed, 1023));
    // Writing 32 descriptors takes about 500 frames
    uint64_t start = harness.current_frame() + 900;
    round_start.push_back(start);
    int slot = round == 1 ? 11 : 10;
    harness.log.info("round %d: %zu memory-code starts in slot %d at sample %llu", round, rounds[round].size(), slot,
                     (unsigned long long)start);
    start_round(harness, index, rounds[round], slot, start, rng);
    harness.run_frames(start - harness.current_frame() + 4500);

    // Updates of the last dumps before the stop may meet an idle channel
    uint64_t stop_frame = harness.current_frame();
    harness.no_merge_lo = stop_frame - 120;
    harness.no_merge_hi = stop_frame + 20;
    for (int c = 0; c < int(rounds[round].size()); c++) harness.stop(c);
    harness.run_frames(200);
  }
  harness.settle_and_check();

  // Every channel dumped in every round it took part in
  for (int round = 0; round < 3; round++) {
    uint64_t end = round < 2 ? round_start[round + 1] : ~0ull;
    for (int c = 0; c < int(rounds[round].size()); c++) {
      int number = 0;
      for (const olt_model::DumpRecord& record : harness.matched_dumps[c]) {
        if (record.count >= round_start[round] && record.count < end) number++;
      }
      if (number == 0) harness.log.error("round %d channel %d: no dump matched", round, c);
    }
  }
  std::printf("memory-code rewind starts: %llu dump records matched\n", (unsigned long long)harness.dump_matches);
}

struct HighStartChannel {
  int sec_len;
  int sec_slot;
  int start_sec;
  int start_chip;
};

// The first channel counts 689 to 1,023 and 0 to 14. The second rewinds from 768 into 767, a word
// back, in the last secondary slot.
const HighStartChannel kHighStart[] = {{15, 7, 689, 10}, {40, 31, 768, 5}};
constexpr int kHighStartLength = 35;
constexpr uint32_t kHighStartRate = 0x33333333u;
constexpr int kHighStartSpacing = 27;

// Secondary index of code period `period` after the start, which counts through 1,023 above SEC_LEN
int high_start_index(const HighStartChannel& item, int period) {
  int index = item.start_sec;
  for (int p = 0; p < period; p++) index = index + 1 == item.sec_len || index + 1 == 1024 ? 0 : index + 1;
  return index;
}

void test_sec_high_start(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);

  // Fill all 32 words of both secondary slots
  std::mt19937 bits_rng(0x5EC + uint32_t(options.seed));
  for (int slot : {7, 31}) {
    std::vector<uint8_t> bits(1024);
    for (auto& bit : bits) bit = uint8_t(bits_rng() & 1);
    harness.load_secondary_code(slot, bits);
  }
  harness.enable_time_base();

  // Start both channels on one sample
  uint64_t start = harness.current_frame() + 400;
  std::array<olt_model::LfsrConfig, 2> lfsr{};
  lfsr[0] = olt_model::LfsrConfig{0x12, 5, 0x1F, 0, 0};
  int count = int(sizeof(kHighStart) / sizeof(kHighStart[0]));
  std::vector<std::vector<uint64_t>> dumps;
  for (int c = 0; c < count; c++) {
    const HighStartChannel& item = kHighStart[c];
    Descriptor desc;
    desc.start = olt_model::lfsr_start_group(lfsr, kHighStartLength, item.start_chip, 0, uint32_t(rng()), start);
    desc.start.sec_len = uint16_t(item.sec_len);
    desc.start.sec_slot = uint8_t(item.sec_slot);
    desc.start.start_sec = uint16_t(item.start_sec);
    desc.update.carr_rate = int32_t(std::lround((-1300.0 + 900.0 * c) * 4294967296.0 / olt_model::kSampleRate));
    desc.update.code_rate = kHighStartRate;
    desc.update.int_len = 1;
    desc.update.spacing = kHighStartSpacing;
    desc.update.carr_mode = true;
    desc.update.code_mode = true;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");
    dumps.push_back(predict_dumps(start, item.start_chip, 0, kHighStartRate, kHighStartLength, 0, 1, 400));
    harness.log.info("channel %d: SEC_LEN %d, SEC_SLOT %d, START_SEC %d, START_CHIP %d", c, item.sec_len,
                     item.sec_slot, item.start_sec, item.start_chip);
  }

  // Run each channel to its period at index 1 after the wrap at SEC_LEN, so that the dumps on both
  // sides of that wrap are compared
  uint64_t end = 0;
  for (int c = 0; c < count; c++) {
    int period = 1024 - kHighStart[c].start_sec + kHighStart[c].sec_len + 1;
    if (high_start_index(kHighStart[c], period) != 1) harness.log.error("channel %d: period %d is not at index 1", c, period);
    end = std::max(end, dumps[c][period] + 200);
  }
  std::vector<int> needed;
  for (int c = 0; c < count; c++) {
    needed.push_back(int(std::count_if(dumps[c].begin(), dumps[c].end(), [&](uint64_t dump) { return dump + 200 <= end; })));
  }

  // Take one epoch after the first channel's wrap at 1,024, to compare the secondary indices
  uint64_t epoch = dumps[0][1024 - kHighStart[0].start_sec + 4] + 60;
  harness.set_epoch(epoch, 400000);
  harness.log.info("start sample %llu, epoch %llu, run to frame %llu", (unsigned long long)start,
                   (unsigned long long)epoch, (unsigned long long)end);
  while (harness.current_frame() < end) {
    harness.run_frames(std::min<uint64_t>(10000, end - harness.current_frame()));
    harness.log.info("frame %llu: %llu dump records matched", (unsigned long long)harness.current_frame(),
                     (unsigned long long)harness.dump_matches);
  }
  harness.settle_and_check();

  // Check that every period up to the last needed one dumped
  for (int c = 0; c < count; c++) {
    size_t got = harness.matched_dumps[c].size();
    std::printf("channel %d: %zu dump records, %d expected, last at secondary index %d\n", c, got, needed[c],
                high_start_index(kHighStart[c], needed[c] - 1));
    if (got < size_t(needed[c])) harness.log.error("channel %d: %zu dump records, expected %d", c, got, needed[c]);
  }
  if (harness.meas_matches != 1) {
    harness.log.error("%llu measurement records matched, expected 1", (unsigned long long)harness.meas_matches);
  }
  for (const olt_model::MeasRecord& record : harness.matched_meas) {
    for (int c = 0; c < count; c++) {
      std::printf("epoch %llu: channel %d at secondary index %u\n", (unsigned long long)record.header.count, c,
                  record.entries[c].sec_index);
    }
  }
}

}  // namespace

struct AtLengthChannel {
  int code_len;
  int int_len;
  int sec_len;
  int start_sec;
  int start_chip;
  int sec_slot;
  bool fixed;  // fixed start fraction and carrier rate
  int spacing;
};

// Secondary slots. Slot 3 holds random bits. In the others, bit SEC_LEN + k is the inverse of bit k mod
// SEC_LEN, so a code period that takes an index SEC_LEN below the right one flips the sign of every
// correlation.
constexpr int kRandomSlot = 3;
struct PatternSlot {
  int slot;
  std::vector<uint8_t> low_bits;
};
const PatternSlot kPatternSlots[] = {
    {4, std::vector<uint8_t>(15, 0)}, {5, std::vector<uint8_t>(32, 0)}, {6, std::vector<uint8_t>(64, 0)},
    {8, {0}},                         {9, {0, 1}},                      {10, {0, 1, 1}},
};

// START_SEC at or just above SEC_LEN with a rewind into earlier periods, whose indices count up to
// START_SEC without wrapping at SEC_LEN. Channel 4 rewinds within its own period. Channels 5 to 11 run
// SEC_LEN 15, 32 and 64 on patterned slots, channels 12 and 13 a SEC_LEN of one or two words with
// random bits, and channels 14 to 16 rewind around a secondary code of 1 to 3 bits more than once.
const AtLengthChannel kAtLength[] = {
    {35, 1, 40, 40, 5, kRandomSlot, false, 27},  {10, 2, 15, 16, 3, kRandomSlot, false, 27},
    {20, 1, 1, 1, 0, kRandomSlot, false, 27},    {21, 1, 33, 34, 20, kRandomSlot, false, 27},
    {35, 1, 40, 40, 25, kRandomSlot, false, 27}, {100, 1, 15, 15, 2, 4, true, 17},
    {35, 1, 15, 15, 2, 4, true, 17},             {7, 3, 15, 15, 2, 4, true, 17},
    {100, 1, 32, 32, 2, 5, true, 17},            {100, 1, 64, 64, 2, 6, true, 17},
    {7, 3, 32, 32, 2, 5, true, 17},              {7, 3, 64, 64, 2, 6, true, 17},
    {10, 2, 64, 64, 3, kRandomSlot, false, 40},  {13, 2, 32, 32, 0, kRandomSlot, false, 40},
    {4, 5, 1, 1, 0, 8, true, 40},                {5, 4, 2, 2, 1, 9, true, 40},
    {2, 10, 3, 3, 0, 10, true, 40},
};
constexpr uint32_t kAtLengthFrac = 0x12345678u;
constexpr int32_t kAtLengthCarrier = 0x01234567;
constexpr uint64_t kAtLengthRun = 10 * 500 + 200;

void test_sec_start_at_len(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);

  // Load the random slot and the patterned slots
  std::mt19937 bits_rng(0xA7 + uint32_t(options.seed));
  std::vector<uint8_t> bits(1024);
  for (auto& bit : bits) bit = uint8_t(bits_rng() & 1);
  harness.load_secondary_code(kRandomSlot, bits);
  for (const PatternSlot& pattern : kPatternSlots) {
    int length = int(pattern.low_bits.size());
    for (int j = 0; j < 1024; j++) {
      bits[j] = j < length ? pattern.low_bits[j] : uint8_t(pattern.low_bits[(j - length) % length] ^ 1);
    }
    harness.load_secondary_code(pattern.slot, bits);
  }
  harness.enable_time_base();

  // Start every channel on one sample
  uint64_t start = harness.current_frame() + 400;
  uint64_t end = start + kAtLengthRun;
  std::array<olt_model::LfsrConfig, 2> lfsr{};
  lfsr[0] = olt_model::LfsrConfig{0x12, 5, 0x1F, 0, 0};
  int count = int(sizeof(kAtLength) / sizeof(kAtLength[0]));
  std::vector<size_t> needed;
  for (int c = 0; c < count; c++) {
    const AtLengthChannel& item = kAtLength[c];
    uint32_t frac = item.fixed ? kAtLengthFrac : 0;
    Descriptor desc;
    desc.start = olt_model::lfsr_start_group(lfsr, item.code_len, item.start_chip, frac, uint32_t(rng()), start);
    desc.start.sec_len = uint16_t(item.sec_len);
    desc.start.sec_slot = uint8_t(item.sec_slot);
    desc.start.start_sec = uint16_t(item.start_sec);
    desc.update.carr_rate = item.fixed ? kAtLengthCarrier
                                       : int32_t(std::lround((900.0 - 600.0 * c) * 4294967296.0 / olt_model::kSampleRate));
    desc.update.code_rate = kHighStartRate;
    desc.update.int_len = uint8_t(item.int_len);
    desc.update.spacing = uint8_t(item.spacing);
    desc.update.carr_mode = true;
    desc.update.code_mode = true;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(c, desc);
    expect_true(harness, harness.go(c), "go refused");

    // Count the dumps due well before the end of the run
    std::vector<uint64_t> dumps =
        predict_dumps(start, item.start_chip, frac, kHighStartRate, item.code_len, 0, item.int_len, 200);
    needed.push_back(size_t(std::count_if(dumps.begin(), dumps.end(), [&](uint64_t dump) { return dump + 200 <= end; })));
    harness.log.info("channel %d: L %d, INT_LEN %d, SEC_LEN %d, START_SEC %d, START_CHIP %d, SEC_SLOT %d, %s stimulus, "
                     "spacing %d, %zu dumps", c, item.code_len, item.int_len, item.sec_len, item.start_sec,
                     item.start_chip, item.sec_slot, item.fixed ? "fixed" : "drawn", item.spacing, needed.back());
  }

  // Run ten periods of the longest code
  harness.set_epoch(start + 10 * 175 + 33, 400000);
  while (harness.current_frame() < end) {
    harness.run_frames(std::min<uint64_t>(1000, end - harness.current_frame()));
    harness.log.info("frame %llu: %llu dump records matched", (unsigned long long)harness.current_frame(),
                     (unsigned long long)harness.dump_matches);
  }
  harness.settle_and_check();
  for (int c = 0; c < count; c++) {
    std::printf("channel %d: %zu dump records, %zu expected\n", c, harness.matched_dumps[c].size(), needed[c]);
    if (harness.matched_dumps[c].size() < needed[c]) {
      harness.log.error("channel %d: %zu dump records, expected at least %zu", c, harness.matched_dumps[c].size(),
                        needed[c]);
    }
  }
  expect_eq(harness, harness.meas_matches, 1, "measurement records matched");
}

void register_memcode_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_memcode_rewind", 1000000, test_memcode_rewind,
                   "memory-code starts whose 21-chip rewind crosses a code word or the code period"});
  tests.push_back({"top_sec_high_start", 1000000, test_sec_high_start,
                   "secondary index started at or above SEC_LEN, counted through 1,023 across every word"});
  tests.push_back({"top_sec_start_at_len", 200000, test_sec_start_at_len,
                   "START_SEC at SEC_LEN with the start's rewind in the periods before it"});
}
