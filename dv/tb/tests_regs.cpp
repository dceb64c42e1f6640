// Register, refusal and interrupt status tests

#include <cstdio>
#include <random>

#include "regmap.h"
#include "tests.h"

using namespace regmap;

void expect_eq(Harness& harness, uint64_t got, uint64_t want, const char* what) {
  if (got != want) {
    harness.log.error("%s: got 0x%llx, expected 0x%llx", what, (unsigned long long)got, (unsigned long long)want);
  }
}

void expect_true(Harness& harness, bool condition, const char* what) {
  if (!condition) harness.log.error("%s", what);
}

void bring_up(Harness& harness, bool rings) {
  harness.log.info("reset");
  harness.hard_reset();
  expect_eq(harness, harness.apb.read(kId), kIdValue, "ID");
  if (rings) harness.configure_rings(0x8000'0000ull, 256, 0x9000'0000ull, 8);
  harness.apb.write(kIrqEnable, kIrqAll);
}

namespace {

// Legal random values for each descriptor word, with its field mask
struct DescField {
  uint32_t offset;
  uint32_t mask;
};

const DescField kDescFields[] = {
    {0x04, 0x001F3F1F}, {0x08, 0x07FF3FFF}, {0x0C, 0x000F3FFF}, {0x10, 0x3FFF3FFF}, {0x14, 0x00003FFF},
    {0x18, 0x000F3FFF}, {0x1C, 0x3FFF3FFF}, {0x20, 0x00003FFF}, {0x24, 0x001F3FFF}, {0x28, 0x000003FF},
    {0x2C, 0xFFFFFFFF}, {0x30, 0xFFFFFFFF}, {0x34, 0xFFFFFFFF}, {0x38, 0xFFFFFFFF}, {0x40, 0xFFFFFFFF},
    {0x44, 0xFFFFFFFF}, {0x48, 0xFB3F1F03}, {0x4C, 0xFFFFFFFF}, {0x50, 0xFFFFFFFF}, {0x54, 0xFFFFFFFF},
    {0x58, 0xFFFFFFFF}, {0x5C, 0xFFFFFFFF}, {0x60, 0xFFFFFFFF}, {0x64, 0x0000FFFF},
};

const uint32_t kFrontEnd[2] = {0x300, 0x400};
const uint32_t kFrontEndOffsets[] = {0x00, 0x04, 0x08, 0x10, 0x14, 0x18, 0x20, 0x24, 0x28, 0x2C, 0x30, 0x34,
                                     0x38, 0x3C, 0x40, 0x50, 0x54, 0x60, 0x64, 0x68, 0x6C, 0x70, 0x74, 0x78, 0x7C};

uint32_t legal_value(uint32_t offset, std::mt19937& rng) {
  uint32_t value = rng();
  switch (offset) {
    case 0x04:  // memory slot 0 to 47
      return (value & 0x001F001F) | ((value >> 8) % 48) << 8;
    case 0x08:  // L 1 to 16383, SEC_LEN 0 to 1024
      return (1 + value % 16383) | ((value >> 16) % 1025) << 16;
    case 0x0C:
    case 0x18:  // 1 to 14 stages
      return (value & 0x3FFF) | (1 + (value >> 16) % 14) << 16;
    case 0x44:  // code rate up to MaxCodeRate
      return value % (olt_model::kMaxCodeRate + 1);
    case 0x48: {  // INT_LEN 1 to 20, SPACING 1 to 40, CODE_MS x INT_LEN up to 20
      uint32_t int_len = 1 + (value >> 8) % 20;
      uint32_t code_ms = (value >> 27) % (20 / int_len + 1);
      return (value & 0x03000003) | int_len << 8 | (1 + (value >> 16) % 40) << 16 | code_ms << 27;
    }
    default:
      return value;
  }
}

void test_regs_reset(Harness& harness, const RunOptions& options) {
  harness.hard_reset();
  ApbDriver& apb = harness.apb;

  // Read every register after reset
  harness.log.info("reset values");
  expect_eq(harness, apb.read(kId), kIdValue, "ID");
  expect_eq(harness, apb.read(kId | 3), kIdValue, "ID with address bits 1:0 set");
  expect_eq(harness, apb.read(kCtrl), 0, "CTRL");
  expect_eq(harness, apb.read(kSoftReset), 0, "SOFT_RESET");
  expect_eq(harness, apb.read(kIrqStatus), 0, "IRQ_STATUS");
  expect_eq(harness, apb.read(kIrqEnable), 0, "IRQ_ENABLE");
  expect_eq(harness, apb.read(kEpochPeriod), 40000000, "EPOCH_PERIOD");
  expect_eq(harness, apb.read(kEpochCtrl), 0, "EPOCH_CTRL");
  for (uint32_t ring : {kDumpRing, kMeasRing}) {
    expect_eq(harness, apb.read(ring + kRingWrIdx), 0, "ring WR_IDX");
    expect_eq(harness, apb.read(ring + kRingRdIdx), 0, "ring RD_IDX");
    expect_eq(harness, apb.read(ring + kRingCtrl) & 1, 0, "ring ENABLE");
    expect_eq(harness, apb.read(ring + kRingStatus), 0, "ring STATUS");
    expect_eq(harness, apb.read(ring + kRingDropCount), 0, "ring DROP_COUNT");
  }
  for (int word = 0; word < 3; word++) {
    expect_eq(harness, apb.read(kChActive + 4 * word), 0, "CH_ACTIVE");
    expect_eq(harness, apb.read(kChPool + 4 * word), 0, "CH_POOL");
    expect_eq(harness, apb.read(kChLate + 4 * word), 0, "CH_LATE");
    expect_eq(harness, apb.read(kChRefused + 4 * word), 0, "CH_REFUSED");
  }
  expect_eq(harness, apb.read(kSlipCount), 0, "SLIP_COUNT");
  expect_eq(harness, apb.read(kEpochStartLo), 0, "EPOCH_START_LO");
  expect_eq(harness, apb.read(kEpochStartHi), 0, "EPOCH_START_HI");
  expect_eq(harness, apb.read(kLatencyMax), 0, "LATENCY_MAX");
  expect_eq(harness, apb.read(kLoopDropCount), 0, "LOOP_DROP_COUNT");

  // Every mapped descriptor word of every channel, cleared after the reset
  harness.log.info("descriptor words of %d channels", olt_model::kNumChannels);
  int descriptor_reads = 0;
  for (int c = 0; c < olt_model::kNumChannels; c++) {
    for (uint32_t offset = 0x00; offset <= 0x64; offset += 4) {
      if (offset == 0x3C) continue;
      char what[48];
      std::snprintf(what, sizeof what, "channel %d word 0x%02x", c, offset);
      expect_eq(harness, apb.read(desc(c, offset)), 0, what);
      descriptor_reads++;
    }
  }
  harness.log.info("%d descriptor words read", descriptor_reads);

  // PPS and time mark
  expect_eq(harness, apb.read(kPpsStartLo), 0, "PPS_START_LO");
  expect_eq(harness, apb.read(kPpsStartHi), 0, "PPS_START_HI");
  expect_eq(harness, apb.read(kPpsPeriod), 40000000, "PPS_PERIOD");
  expect_eq(harness, apb.read(kPpsWidth), 480000, "PPS_WIDTH");
  expect_eq(harness, apb.read(kPpsCtrl), 0, "PPS_CTRL");
  expect_eq(harness, apb.read(kTmStatus), 0, "TM_STATUS");

  // Front-end registers against a freshly reset model front end
  for (int band = 0; band < 2; band++) {
    olt_model::FrontEnd model_front_end(band);
    for (uint32_t offset : kFrontEndOffsets) {
      char what[48];
      std::snprintf(what, sizeof what, "band %d front-end register 0x%02x", band, offset);
      expect_eq(harness, apb.read(kFrontEnd[band] + offset), model_front_end.read_reg(offset), what);
    }
  }

  // Acquisition registers reset to zero except ACQ_CFG.SHIFT
  for (uint32_t addr = 0x500; addr <= 0x5C8; addr += 4) {
    bool mapped = addr <= 0x564 || (addr >= 0x570 && addr <= 0x584) || (addr >= 0x590 && (addr & 0xF) != 0xC);
    if (!mapped) continue;
    char what[48];
    std::snprintf(what, sizeof what, "acquisition register 0x%03x", addr);
    expect_eq(harness, apb.read(addr), addr == 0x504 ? 3u << 4 : 0u, what);
  }
  expect_true(harness, !harness.env.pins.irq && !harness.env.pins.pps, "irq_o and pps_o low after reset");

  // Write and read back the read-write registers
  harness.log.info("read-write registers");
  apb.write(kIrqEnable, 0xFFFFFFFF);
  expect_eq(harness, apb.read(kIrqEnable), kIrqAll, "IRQ_ENABLE reserved bits");
  apb.write(kIrqEnable, 0);
  apb.write(kEpochStartLo, 0x12345678);
  apb.write(kEpochStartHi, 0x9ABCDEF0);
  apb.write(kEpochPeriod, 400000);
  expect_eq(harness, apb.read(kEpochStartLo), 0x12345678, "EPOCH_START_LO");
  expect_eq(harness, apb.read(kEpochStartHi), 0x9ABCDEF0, "EPOCH_START_HI");
  expect_eq(harness, apb.read(kEpochPeriod), 400000, "EPOCH_PERIOD");
  apb.write(kDumpRing + kRingBaseLo, 0xFFFFFFFF);
  expect_eq(harness, apb.read(kDumpRing + kRingBaseLo), 0xFFFFFFC0, "BASE_LO bits 5:0");
  apb.write(kDumpRing + kRingBaseHi, 0xFFFFFFFF);
  expect_eq(harness, apb.read(kDumpRing + kRingBaseHi), 0xFF, "BASE_HI bits 39:32");
  apb.write(kMeasRing + kRingSize, 65535);
  expect_eq(harness, apb.read(kMeasRing + kRingSize), 65535, "SIZE");
  apb.write(kMeasRing + kRingIrqTimeout, 0xDEADBEEF);
  expect_eq(harness, apb.read(kMeasRing + kRingIrqTimeout), 0xDEADBEEF, "IRQ_TIMEOUT");
  apb.write(kChPool + 8, 0xFFFFFFFF);
  expect_eq(harness, apb.read(kChPool + 8), 0xFFFFFFFF, "CH_POOL word 2");
  apb.write(kChPool + 8, 0);

  // Fill descriptors with legal random values
  std::mt19937 rng(uint32_t(options.seed));
  for (int c : {1, 30, 95}) {
    std::map<uint32_t, uint32_t> written;
    for (const DescField& field : kDescFields) {
      uint32_t value = legal_value(field.offset, rng);
      apb.write(desc(c, field.offset), value);
      written[field.offset] = value & field.mask;
    }
    for (auto& [offset, value] : written) {
      char what[64];
      std::snprintf(what, sizeof what, "channel %d word 0x%02x", c, offset);
      expect_eq(harness, apb.read(desc(c, offset)), value, what);
    }
  }

  // Hand-off update and loop words with legal random values
  harness.log.info("hand-off registers");
  std::map<uint32_t, uint32_t> handoff;
  handoff[0x538] = legal_value(0x48, rng) & 0xFB3F1F00;
  for (int k = 0; k < 7; k++) handoff[0x54C + 4 * k] = rng() & (k == 6 ? 0x0000FFFF : 0xFFFFFFFF);
  for (auto& [addr, value] : handoff) apb.write(addr, value | (addr == 0x564 ? 0xFFFF0000 : 0));
  for (auto& [addr, value] : handoff) {
    char what[48];
    std::snprintf(what, sizeof what, "hand-off register 0x%03x", addr);
    expect_eq(harness, apb.read(addr), value, what);
  }

  // Code SRAM window
  harness.log.info("code SRAM window");
  std::map<uint32_t, uint32_t> code;
  for (int i = 0; i < 64; i++) {
    uint32_t word = rng() % 16384;
    code[word] = rng();
    apb.write(kCodeRam + 4 * word, code[word]);
  }
  for (auto& [word, value] : code) expect_eq(harness, apb.read(kCodeRam + 4 * word), value, "code SRAM word");
}

void test_regs_refused(Harness& harness, const RunOptions& options) {
  harness.hard_reset();
  ApbDriver& apb = harness.apb;

  // Unmapped addresses
  harness.log.info("unmapped addresses");
  for (uint32_t addr : {0x014u, 0x0FCu, 0x10Cu, 0x280u, 0x634u, 0x64Cu, 0x704u, 0x800u, 0x103Cu, 0x1068u,
                        0x107Cu, 0x2FE8u, 0x4000u, 0x8000u, 0xFFFFCu}) {
    apb.read_refused(addr);
    apb.write_refused(addr, 0xFFFFFFFF);
  }

  // Read-only registers keep their value
  harness.log.info("read-only registers");
  for (uint32_t addr : {kId, kCountLo, kCountHi, kSlipCount, kDumpRing + kRingWrIdx, kMeasRing + kRingWrIdx,
                        kDumpRing + kRingStatus, kDumpRing + kRingDropCount, kChActive, kChActive + 8,
                        kLatencyMax, kLoopDropCount}) {
    uint32_t before = apb.read(addr);
    apb.write_refused(addr, ~before);
    if (addr != kCountLo && addr != kLatencyMax) expect_eq(harness, apb.read(addr), before, "read-only register");
  }

  // A write with any strobe low
  harness.log.info("partial strobes");
  apb.write(desc(3, 0x2C), 0x13579BDF);
  for (uint8_t strb : {0x0, 0x7, 0xE, 0x1}) {
    apb.write_refused(kIrqEnable, 0xFFFFFFFF, strb);
    apb.write_refused(desc(3, 0x2C), 0xFFFFFFFF, strb);
  }
  expect_eq(harness, apb.read(kIrqEnable), 0, "IRQ_ENABLE after partial strobes");
  expect_eq(harness, apb.read(desc(3, 0x2C)), 0x13579BDF, "START_FRAC after partial strobes");

  // Epoch period range and the enable lock
  harness.log.info("epoch registers");
  for (uint32_t period : {0u, 1u, 399999u, 40000001u, 0xFFFFFFFFu}) apb.write_refused(kEpochPeriod, period);
  expect_eq(harness, apb.read(kEpochPeriod), 40000000, "EPOCH_PERIOD after refusals");
  apb.write(kEpochPeriod, 400000);
  apb.write(kEpochPeriod, 40000000);
  apb.write(kEpochStartLo, 5000);
  apb.write(kEpochCtrl, 1);
  apb.write_refused(kEpochStartLo, 6000);
  apb.write_refused(kEpochStartHi, 1);
  apb.write_refused(kEpochPeriod, 400000);
  expect_eq(harness, apb.read(kEpochStartLo), 5000, "EPOCH_START_LO while enabled");
  apb.write(kEpochCtrl, 0);
  apb.write(kEpochStartLo, 6000);

  // Ring registers
  harness.log.info("ring registers");
  apb.write(kDumpRing + kRingSize, 16);
  apb.write_refused(kDumpRing + kRingRdIdx, 16);
  apb.write_refused(kDumpRing + kRingRdIdx, 0xFFFF);
  apb.write(kDumpRing + kRingRdIdx, 15);
  expect_eq(harness, apb.read(kDumpRing + kRingRdIdx), 15, "RD_IDX");
  apb.write(kDumpRing + kRingRdIdx, 0);
  apb.write(kDumpRing + kRingBaseLo, 0x1000);
  apb.write(kDumpRing + kRingCtrl, 1);
  apb.write_refused(kDumpRing + kRingBaseLo, 0x2000);
  apb.write_refused(kDumpRing + kRingBaseHi, 1);
  apb.write_refused(kDumpRing + kRingSize, 32);
  expect_eq(harness, apb.read(kDumpRing + kRingBaseLo), 0x1000, "BASE_LO while enabled");
  expect_eq(harness, apb.read(kDumpRing + kRingSize), 16, "SIZE while enabled");
  apb.write(kDumpRing + kRingCtrl, 0);

  // Update group field ranges
  harness.log.info("descriptor ranges");
  uint32_t good = (20u << 8) | (40u << 16);
  apb.write(desc(7, kUpdCtrl), good);
  for (uint32_t bad : {(0u << 8) | (4u << 16), (21u << 8) | (4u << 16), (31u << 8) | (4u << 16),
                       (4u << 8) | (0u << 16), (4u << 8) | (41u << 16), (4u << 8) | (63u << 16)}) {
    apb.write_refused(desc(7, kUpdCtrl), bad);
  }
  expect_eq(harness, apb.read(desc(7, kUpdCtrl)), good, "UPD_CTRL after refusals");
  apb.write(desc(7, 0x44), olt_model::kMaxCodeRate);
  apb.write_refused(desc(7, 0x44), olt_model::kMaxCodeRate + 1);
  apb.write_refused(desc(7, 0x44), 0xFFFFFFFF);
  expect_eq(harness, apb.read(desc(7, 0x44)), olt_model::kMaxCodeRate, "CODE_RATE after refusals");

  // HO_UPD and UPD_CTRL take the same limits, as the model decides them
  auto upd = [](uint32_t int_len, uint32_t spacing, uint32_t code_ms) {
    return int_len << 8 | spacing << 16 | code_ms << 27 | 1u << 24;
  };
  const uint32_t upd_cases[] = {
      upd(20, 40, 1), upd(1, 1, 0),  upd(1, 1, 20), upd(5, 2, 4),  upd(4, 2, 5),  upd(10, 3, 2),
      upd(0, 4, 0),   upd(21, 4, 0), upd(31, 4, 0), upd(4, 0, 0),  upd(4, 41, 0), upd(4, 63, 0),
      upd(1, 1, 21),  upd(1, 1, 31), upd(7, 2, 3),  upd(3, 2, 7),  upd(11, 2, 2), upd(2, 2, 11),
      upd(20, 2, 2),  upd(0, 2, 21)};
  for (uint32_t addr : {0x538u, desc(7, kUpdCtrl)}) {
    harness.log.info("update control ranges at 0x%05x", addr);
    uint32_t held = addr == 0x538u ? 0 : good;
    int refusals = 0;
    for (uint32_t value : upd_cases) {
      if (olt_model::upd_ctrl_allowed(value)) {
        apb.write(addr, value);
        held = value;
      } else {
        apb.write_refused(addr, value);
        refusals++;
      }
      char what[64];
      std::snprintf(what, sizeof what, "0x%05x after writing 0x%08x", addr, value);
      expect_eq(harness, apb.read(addr), held, what);
    }
    if (refusals != 14) harness.log.error("update control cases: %d refusals by the model, expected 14", refusals);
  }

  // Arm on an idle channel
  harness.log.info("arm on idle channels");
  apb.write_refused(desc(7, kChCtrl), kArm);
  apb.write_refused(desc(7, kChCtrl), kGo | kArm);
  expect_eq(harness, apb.read(desc(7, kChCtrl)), 0, "CH_CTRL after refused arm");
  expect_eq(harness, apb.read(kChActive), 0, "CH_ACTIVE after refused arm");

  // Pooled channels refuse descriptor writes
  harness.log.info("pooled channels");
  uint32_t pooled_upd = (5u << 8) | (9u << 16);
  apb.write(desc(9, 0x2C), 0x2468ACE0);
  apb.write(desc(9, kUpdCtrl), pooled_upd);
  apb.write(kChPool, 1u << 9);
  apb.write_refused(desc(9, 0x2C), 0x55);
  apb.write_refused(desc(9, kUpdCtrl), good);
  apb.write_refused(desc(9, kChCtrl), kGo);
  apb.write(desc(10, 0x2C), 0x66);
  apb.write(kChPool, 0);
  expect_eq(harness, apb.read(desc(9, 0x2C)), 0x2468ACE0, "pooled channel START_FRAC");
  expect_eq(harness, apb.read(desc(9, kUpdCtrl)), pooled_upd, "pooled channel UPD_CTRL");
  expect_eq(harness, apb.read(desc(9, kChCtrl)), 0, "pooled channel CH_CTRL after refused go");
  expect_eq(harness, apb.read(desc(10, 0x2C)), 0x66, "START_FRAC of the channel next to the pooled one");
  expect_eq(harness, apb.read(kChActive), 0, "CH_ACTIVE after pooled go");
  apb.write(desc(9, 0x2C), 0x55);
  expect_eq(harness, apb.read(desc(9, 0x2C)), 0x55, "START_FRAC after the pool bit cleared");
  expect_eq(harness, apb.read(kIrqStatus), 0, "IRQ_STATUS after refusals");
}

// Clear SLIP with a write whose completion sweeps across a new slip event
void test_regs_w1c(Harness& harness, const RunOptions& options) {
  bring_up(harness, false);
  ApbDriver& apb = harness.apb;
  apb.write(kIrqEnable, kIrqSlip);
  harness.enable_time_base();
  harness.run_frames(20);
  apb.write(kIrqStatus, kIrqAll);
  expect_eq(harness, apb.read(kIrqStatus) & kIrqSlip, 0, "SLIP before the first slip");

  uint32_t slips = apb.read(kSlipCount) >> 16;
  enum Outcome { kDipSet, kHeldSet, kCleared, kOther };
  std::vector<Outcome> outcomes;
  const char* names[] = {"dip-set", "held-set", "cleared", "other"};
  for (int offset = 0; offset <= 72; offset++) {
    // Make sure the bit is set
    if (!(apb.read(kIrqStatus) & kIrqSlip)) {
      harness.source.missing.insert({1, harness.current_frame() + 4});
      harness.run_frames(12);
      slips++;
    }

    // Leave out one band-1 strobe and clear the bit near it
    uint64_t frame = harness.current_frame() + 8;
    harness.source.missing.insert({1, frame});
    uint64_t strobe = harness.frame0_cycle() + 12 * frame;
    uint64_t done = strobe + offset;
    while (harness.env.cycle() < done - 2) harness.env.tick();
    bool dip = false;
    apb.start(true, kIrqStatus, kIrqSlip);
    while (apb.busy()) {
      harness.env.tick();
      dip |= !harness.env.pins.irq;
    }
    if (apb.result().done_cycle != done) harness.log.error("clear completed at %llu, wanted %llu",
                                                          (unsigned long long)apb.result().done_cycle,
                                                          (unsigned long long)done);
    for (int i = 0; i < 120; i++) {
      harness.env.tick();
      dip |= !harness.env.pins.irq;
    }
    slips++;
    bool set = apb.read(kIrqStatus) & kIrqSlip;
    bool irq = harness.env.pins.irq;
    Outcome outcome = set && irq ? (dip ? kDipSet : kHeldSet) : (!set && !irq ? kCleared : kOther);
    outcomes.push_back(outcome);
    expect_eq(harness, apb.read(kSlipCount) >> 16, slips, "band-1 slip count");
  }

  // Expect dips while the clear leads, one held case, then clears
  std::string pattern;
  for (Outcome outcome : outcomes) pattern += "DHCX"[outcome];
  harness.log.info("outcomes by clear offset 0..72: %s", pattern.c_str());
  size_t held = pattern.find('H');
  bool shape = held != std::string::npos && pattern.find('X') == std::string::npos &&
               pattern.find_first_not_of('D') == held && held + 1 < pattern.size() &&
               pattern.find_first_not_of('C', held + 1) == std::string::npos;
  if (!shape) {
    harness.log.error("W1C sweep does not show exactly one clear in the event cycle that leaves SLIP set "
                      "(D: %s, H: %s, C: %s)", names[0], names[1], names[2]);
  }
}

// Every register of 0x000 to 0x7FF, read-only ones included, in the order of the register map
std::vector<uint32_t> low_registers() {
  std::vector<uint32_t> regs = {0x000, 0x004, 0x008, 0x00C, 0x010, 0x100, 0x104, 0x108, 0x110, 0x114, 0x118, 0x11C};
  for (uint32_t addr = 0x120; addr <= 0x13C; addr += 4) regs.push_back(addr);
  for (uint32_t ring : {kDumpRing, kMeasRing}) {
    for (uint32_t offset = 0x00; offset <= 0x20; offset += 4) regs.push_back(ring + offset);
  }
  for (uint32_t base : kFrontEnd) {
    for (uint32_t offset : kFrontEndOffsets) regs.push_back(base + offset);
  }
  for (uint32_t addr = 0x500; addr <= 0x5C8; addr += 4) {
    bool mapped = addr <= 0x564 || (addr >= 0x570 && addr <= 0x584) || (addr >= 0x590 && (addr & 0xF) != 0xC);
    if (mapped) regs.push_back(addr);
  }
  for (uint32_t vector : {kChActive, kChPool, kChLate, kChRefused}) {
    for (int word = 0; word < 3; word++) regs.push_back(vector + 4 * word);
  }
  regs.push_back(kLatencyMax);
  regs.push_back(kLoopDropCount);
  return regs;
}

// Read each register at bits 1:0 = 0, then 1, 2 and 3, with nothing running in between
int sweep_byte_offsets(Harness& harness, const char* when) {
  ApbDriver& apb = harness.apb;
  int nonzero = 0;
  for (uint32_t addr : low_registers()) {
    ApbResult aligned = apb.transfer(false, addr, 0);
    if (aligned.slverr) harness.log.error("%s: read 0x%03x refused", when, addr);
    nonzero += aligned.rdata != 0;
    for (uint32_t low = 1; low < 4; low++) {
      ApbResult other = apb.transfer(false, addr | low, 0);
      if (other.slverr || other.rdata != aligned.rdata) {
        harness.log.error("%s: read 0x%03x gave 0x%08x%s, read 0x%03x gave 0x%08x", when, addr | low, other.rdata,
                          other.slverr ? " with PSLVERR" : "", addr, aligned.rdata);
      }
    }
  }
  harness.log.info("%s: %zu registers read at four byte offsets, %d of them nonzero", when, low_registers().size(),
                   nonzero);
  return nonzero;
}

// Two legal values of a read-write register, told apart by what reads back
struct WriteCase {
  uint32_t addr;
  uint32_t first;
  uint32_t second;
};

std::vector<WriteCase> write_cases() {
  std::vector<WriteCase> cases = {
      {kIrqEnable, 0x1555, 0x2AAA},
      {kEpochStartLo, 0x12345678, 0x9ABCDEF0},
      {kEpochStartHi, 0x1, 0xFEDC},
      {kEpochPeriod, 400000, 40000000},
      {kPpsStartLo, 0x0BADCAFE, 0x7654321},
      {kPpsStartHi, 0x3, 0x80},
      {kPpsPeriod, 1234, 40000000},
      {kPpsWidth, 100, 480000},
  };
  for (uint32_t ring : {kDumpRing, kMeasRing}) {
    cases.push_back({ring + kRingBaseLo, 0x00001000, 0xFFFFFFC0});
    cases.push_back({ring + kRingBaseHi, 0x12, 0xFF});
    cases.push_back({ring + kRingSize, 65535, 16});
    cases.push_back({ring + kRingRdIdx, 3, 15});
    cases.push_back({ring + kRingCtrl, 0x0300, 0xFF00});
    cases.push_back({ring + kRingIrqTimeout, 0xDEADBEEF, 0x1234});
  }
  const uint32_t thresholds[2] = {40u | 100u << 10 | 170u << 20, 20u | 50u << 10 | 90u << 20};
  for (uint32_t base : kFrontEnd) {
    cases.push_back({base + 0x00, 0x0A01, 0x1800});
    cases.push_back({base + 0x10, 0x0ABC0000, 0x01230001});
    cases.push_back({base + 0x14, 0x1234, 0x00FF});
    for (uint32_t notch : {0x20u, 0x30u}) {
      cases.push_back({base + notch, 0x0302, 0x0800});
      cases.push_back({base + notch + 0x4, 0x00AB, 0x1234});
      cases.push_back({base + notch + 0x8, 0x123456, 0xFEDCBA});
    }
    cases.push_back({base + 0x40, thresholds[0], thresholds[1]});
    cases.push_back({base + 0x50, 1, 0});
  }
  std::vector<WriteCase> acquisition = {
      {0x504, 0x0530, 0x2F7F},
      {0x508, 511, 10230},
      {0x50C, 0x00090110, 0x000E3FFF},
      {0x510, 0x000501FF, 0x3FFF3FFF},
      {0x514, 0x00010000, 0x000D1B00},
      {0x518, 0x00000001, 0x1FFE1FFF},
      {0x51C, 0x01000000, 0xFF000000},
      {0x520, 0x0D182A99, 0x80000000},
      {0x524, 0x00000100, 0xFFFFFF00},
      {0x528, 0x00002000, 0xFFFFE000},
      {0x52C, 3u | 1u << 8 | 2u << 16, 128u | 10u << 8 | 16u << 16},
      {0x530, 0x30u | 3u << 16, 0xFFFFu | 0x7Fu << 16},
      {0x534, 1u | 15u << 4 | 3u << 16, 1024u << 4 | 31u << 16},
      {0x538, 1u << 8 | 2u << 16, 20u << 8 | 40u << 16 | 3u << 24 | 1u << 27},
  };
  cases.insert(cases.end(), acquisition.begin(), acquisition.end());
  for (uint32_t addr = 0x53C; addr <= 0x564; addr += 4) cases.push_back({addr, 0x13579BDF ^ addr, 0x2468ACE0 ^ addr});
  for (int word = 0; word < 3; word++) cases.push_back({kChPool + 4 * word, 0x00000003u << word, 0x80000000u >> word});
  return cases;
}

// Write at bits 1:0 = 1, 2 and 3 and read back where the aligned write of the same value reads back
void write_byte_offsets(Harness& harness) {
  ApbDriver& apb = harness.apb;
  int checked = 0;
  for (const WriteCase& item : write_cases()) {
    apb.write(item.addr, item.second);
    uint32_t second = apb.read(item.addr);
    apb.write(item.addr, item.first);
    uint32_t first = apb.read(item.addr);
    if (first == second) {
      harness.log.error("register 0x%03x reads 0x%08x after both of its values, the case cannot fail", item.addr,
                        first);
      continue;
    }
    for (uint32_t low = 1; low < 4; low++) {
      ApbResult write = apb.transfer(true, item.addr | low, item.second);
      uint32_t got = apb.read(item.addr);
      if (write.slverr || got != second) {
        harness.log.error("write 0x%03x = 0x%08x%s, then 0x%03x reads 0x%08x, expected 0x%08x", item.addr | low,
                          item.second, write.slverr ? " refused" : "", item.addr, got, second);
      }
      apb.write(item.addr, item.first);
      checked++;
    }
  }
  harness.log.info("%d writes at byte offsets 1 to 3 checked", checked);
}

// Descriptor words of one channel and two code SRAM words, beyond the registers, at the four byte offsets
void sweep_descriptor_and_code(Harness& harness, uint64_t seed) {
  ApbDriver& apb = harness.apb;
  std::mt19937 rng(static_cast<uint32_t>(seed));
  const int c = 7;
  std::vector<uint32_t> addrs;
  for (const DescField& field : kDescFields) {
    apb.write(desc(c, field.offset), legal_value(field.offset, rng));
    addrs.push_back(desc(c, field.offset));
  }
  addrs.push_back(desc(c, kChCtrl));
  for (uint32_t word : {0u, 16383u}) {
    apb.write(kCodeRam + 4 * word, rng());
    addrs.push_back(kCodeRam + 4 * word);
  }
  for (uint32_t addr : addrs) {
    uint32_t aligned = apb.read(addr);
    for (uint32_t low = 1; low < 4; low++) {
      ApbResult other = apb.transfer(false, addr | low, 0);
      if (other.slverr || other.rdata != aligned) {
        harness.log.error("read 0x%05x gave 0x%08x%s, read 0x%05x gave 0x%08x", addr | low, other.rdata,
                          other.slverr ? " with PSLVERR" : "", addr, aligned);
      }
    }
  }

  // Write START_FRAC and a code SRAM word at each byte offset
  for (uint32_t addr : {desc(c, 0x2C), kCodeRam + 4 * 16383}) {
    for (uint32_t low = 1; low < 4; low++) {
      uint32_t value = rng();
      ApbResult write = apb.transfer(true, addr | low, value);
      uint32_t got = apb.read(addr);
      if (write.slverr || got != value) {
        harness.log.error("write 0x%05x = 0x%08x%s, then 0x%05x reads 0x%08x", addr | low, value,
                          write.slverr ? " refused" : "", addr, got);
      }
    }
  }
  harness.log.info("%zu descriptor and code SRAM words read at four byte offsets", addrs.size());
}

// A memory code of 511 chips at 10.23 Mcps on band 0, so that a code period takes about 2,000 frames
int add_fast_memory_code(Harness& harness, uint64_t seed) {
  olt_model::SatelliteConfig sat;
  sat.id = int(seed);
  sat.band = 0;
  sat.kind = olt_model::CodeKind::kMemory;
  sat.code_len = 511;
  sat.chip_rate = 10.23e6;
  sat.memory_seed = seed;
  sat.cn0_dbhz = 50.0;
  sat.doppler_hz = 700.0;
  sat.code_phase_chips = 200.5;
  return harness.generator.add_satellite(sat);
}

// LATENCY_MAX and the rest of 0x000 to 0x7FF answer with paddr bits 1:0 ignored, read-clear included
void test_regs_byte_offsets(Harness& harness, const RunOptions& options) {
  harness.hard_reset();
  ApbDriver& apb = harness.apb;

  // Read every register after reset
  harness.log.info("reads after reset");
  sweep_byte_offsets(harness, "after reset");

  // Write the read-write registers at each byte offset, then read every register again with them set
  harness.log.info("writes at byte offsets");
  write_byte_offsets(harness);
  int nonzero = sweep_byte_offsets(harness, "with registers written");
  if (nonzero < int(write_cases().size())) {
    harness.log.error("only %d registers read nonzero after %zu were written nonzero", nonzero, write_cases().size());
  }

  sweep_descriptor_and_code(harness, options.seed);

  // Start one tracking channel, so that LATENCY_MAX holds a latency after each dump
  harness.log.info("LATENCY_MAX after dumps of a tracking channel");
  harness.restart_model();
  int sat = add_fast_memory_code(harness, 77);
  bring_up(harness);
  harness.load_memory_code(2, harness.generator.primary_code(sat));
  harness.enable_time_base();
  const int c = 14;
  uint64_t start = harness.current_frame() + 400;
  olt_model::Descriptor desc = harness.generator.descriptor_for(sat, start, 2);
  desc.update.int_len = 1;
  desc.update.spacing = 2;
  desc.update.code_mode = true;
  desc.update.loop = default_loop_config();
  harness.write_descriptor(c, desc);
  expect_true(harness, harness.go(c), "go refused");
  std::vector<uint64_t> dumps =
      predict_dumps(start, desc.start.start_chip, desc.start.start_frac, desc.update.code_rate, 511, 0, 1, 6);
  expect_eq(harness, apb.read(kLatencyMax | 3), 0, "LATENCY_MAX at 0x633 before the first dump");

  // Read each dump's latency at one byte offset, then again at the next, which the read has cleared
  for (size_t k = 0; k < dumps.size(); k++) {
    while (harness.current_frame() < dumps[k] + 200) harness.run_frames(50);
    uint64_t want = 0;
    for (const ProbeEvent& event : harness.probe.events[c]) {
      if (event.count > dumps[k] && event.count <= dumps[k] + 150) {
        want = event.count + 1 - dumps[k];
        break;
      }
    }
    if (want == 0) harness.log.error("no merge seen for the dump at %llu", (unsigned long long)dumps[k]);
    uint32_t low = uint32_t(k + 1) % 4;
    ApbResult read = apb.transfer(false, kLatencyMax | low, 0);
    ApbResult again = apb.transfer(false, kLatencyMax | ((low + 1) % 4), 0);
    harness.log.info("dump at %llu: merge latency %llu frames, 0x%03x read %u%s, 0x%03x read %u%s",
                     (unsigned long long)dumps[k], (unsigned long long)want, kLatencyMax | low, read.rdata,
                     read.slverr ? " with PSLVERR" : "", kLatencyMax | ((low + 1) % 4), again.rdata,
                     again.slverr ? " with PSLVERR" : "");
    if (read.slverr || read.rdata != want) {
      harness.log.error("LATENCY_MAX read at 0x%03x: 0x%x%s, expected %llu", kLatencyMax | low, read.rdata,
                        read.slverr ? " with PSLVERR" : "", (unsigned long long)want);
    }
    if (again.slverr || again.rdata != 0) {
      harness.log.error("LATENCY_MAX read again at 0x%03x: 0x%x%s, expected 0 after the read-clear",
                        kLatencyMax | ((low + 1) % 4), again.rdata, again.slverr ? " with PSLVERR" : "");
    }
  }
  harness.settle_and_check();
  if (harness.matched_dumps[c].size() < dumps.size()) {
    harness.log.error("channel %d: %zu dump records matched, expected %zu", c, harness.matched_dumps[c].size(),
                      dumps.size());
  }
}

}  // namespace

void register_reg_tests(std::vector<TestCase>& tests) {
  tests.push_back({"regs_reset", 400000, test_regs_reset, "reset values, read-write registers, code SRAM window"});
  tests.push_back({"regs_refused", 200000, test_regs_refused, "PSLVERR cases with no state change"});
  tests.push_back({"regs_w1c", 400000, test_regs_w1c, "SLIP cleared in the cycle of a new slip stays set"});
  tests.push_back({"regs_byte_offsets", 400000, test_regs_byte_offsets,
                   "paddr bits 1:0 ignored by every register of 0x000 to 0x7FF, LATENCY_MAX read-clear included"});
}
