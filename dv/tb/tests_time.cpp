// PPS and time-mark tests against the model time base

#include <algorithm>
#include <cstdio>
#include <random>

#include "regmap.h"
#include "scenario_acq.h"
#include "tests.h"

using namespace regmap;

namespace {

// Drives time_mark_i and compares pps_o with the model in every cycle
class TimeProbe : public Agent {
 public:
  explicit TimeProbe(olt_model::TimeBase& model) : model_(model) {}
  uint64_t mark_from = ~0ull;
  uint64_t mark_to = 0;
  uint64_t pps_mismatches = 0;
  uint64_t first_mismatch = 0;
  uint64_t pps_rises = 0;
  uint64_t pps_high_cycles = 0;
  uint64_t irq_rise = 0;
  uint64_t first_rise = 0;

  void drive(Pins& pins, uint64_t cycle) override { pins.time_mark = cycle >= mark_from && cycle < mark_to; }
  void sample(const Pins& pins, uint64_t cycle) override {
    bool want = model_.pps_high(cycle);
    if (pins.pps != want && pps_mismatches++ == 0) first_mismatch = cycle;
    if (pins.pps && !pps_ && pps_rises++ == 0) first_rise = cycle;
    pps_high_cycles += pins.pps;
    pps_ = pins.pps;
    if (pins.irq && !irq_) irq_rise = cycle;
    irq_ = pins.irq;
  }

 private:
  olt_model::TimeBase& model_;
  bool pps_ = false;
  bool irq_ = false;
};

struct PpsCase {
  int start_from_c;  // PPS_START relative to the frame c of the enable write
  uint32_t period;
  uint32_t width;
  int slot;
};

void expect_mark(Harness& harness, const olt_model::TimeBase& model, const char* when) {
  const olt_model::TimeBase::TimeMark& mark = model.time_mark();
  uint32_t status = harness.apb.read(kTmStatus);
  uint32_t want = (mark.valid ? 1u : 0u) | (mark.overrun ? 2u : 0u) | (mark.valid ? uint32_t(mark.slot) << 8 : 0u);
  char what[96];
  std::snprintf(what, sizeof what, "TM_STATUS %s", when);
  if (mark.valid) {
    expect_eq(harness, status, want, what);
    std::snprintf(what, sizeof what, "TM_COUNT_LO %s", when);
    expect_eq(harness, harness.apb.read(kTmCountLo), uint32_t(mark.frame), what);
  } else {
    expect_eq(harness, status & 3, want & 3, what);
  }
}

// Read TM_COUNT_HI, which releases the capture at the end of its first access cycle
void release_mark(Harness& harness, olt_model::TimeBase& model, uint64_t edge_with_release = 0) {
  harness.apb.start(false, kTmCountHi, 0);
  while (harness.apb.busy()) harness.env.tick();
  const olt_model::TimeBase::TimeMark before = model.time_mark();
  model.time_mark_release(harness.apb.result().setup_cycle + 1);
  if (edge_with_release) model.time_mark_edge(edge_with_release);
  expect_eq(harness, harness.apb.result().rdata, uint32_t(before.frame >> 32), "TM_COUNT_HI");
}

void test_top_pps_mark(Harness& harness, const RunOptions& options) {
  bring_up(harness, false);
  ApbDriver& apb = harness.apb;
  apb.write(kIrqEnable, kIrqTimeMark);
  harness.enable_time_base();
  olt_model::TimeBase model;
  model.set_frame0_cycle(harness.frame0_cycle());
  TimeProbe probe(model);
  harness.env.add(probe);

  // PPS sequences on both sides of the c + 8 rule, a one-cycle width and a width that keeps pps_o high
  const PpsCase cases[] = {{8 - 5, 5, 17, 0}, {7, 3, 1, 11}, {8, 2, 30, 6}, {40, 7, 5, 3}};
  for (const PpsCase& pps : cases) {
    uint64_t rises = probe.pps_rises;
    uint64_t c = model.frame_of(harness.env.cycle() + 4 * 3 + 1);
    uint64_t start = c + pps.start_from_c;
    apb.write(kPpsStartLo, uint32_t(start));
    apb.write(kPpsStartHi, uint32_t(start >> 32));
    apb.write(kPpsPeriod, pps.period);
    apb.write(kPpsWidth, pps.width);
    model.set_pps_sequence(start, pps.period, pps.width, pps.slot);
    apb.write(kPpsCtrl, 1u | uint32_t(pps.slot) << 8);
    uint64_t enable_frame = model.frame_of(apb.result().setup_cycle + 1);
    model.write_pps_enable(apb.result().done_cycle, true);
    harness.log.info("PPS start %llu (enable in frame %llu), period %u, width %u, slot %d",
                     (unsigned long long)start, (unsigned long long)enable_frame, pps.period, pps.width, pps.slot);
    if (enable_frame != c) harness.log.info("enable landed in frame %llu, not %llu", (unsigned long long)enable_frame,
                                            (unsigned long long)c);
    harness.env.run(12 * (pps.start_from_c + 8 * pps.period) + pps.width);
    apb.write(kPpsCtrl, uint32_t(pps.slot) << 8);
    model.write_pps_enable(apb.result().done_cycle, false);
    harness.env.run(40);
    if (probe.pps_rises == rises) harness.log.error("no PPS edge for slot %d", pps.slot);
  }
  std::printf("PPS: %llu edges, %llu high cycles, %llu cycles differ from the model\n",
              (unsigned long long)probe.pps_rises, (unsigned long long)probe.pps_high_cycles,
              (unsigned long long)probe.pps_mismatches);
  if (probe.pps_mismatches) {
    harness.log.error("pps_o differs from the model in %llu cycles, first at %llu",
                      (unsigned long long)probe.pps_mismatches, (unsigned long long)probe.first_mismatch);
  }

  // Time mark in every slot, with an overrun on odd slots
  for (int slot = 0; slot < 12; slot++) {
    uint64_t k = harness.env.cycle() + 20;
    while (model.slot_of(k) != slot) k++;
    probe.mark_from = k;
    probe.mark_to = k + 3;
    harness.env.run(k + 10 - harness.env.cycle());
    model.time_mark_edge(k);
    // Status bit from k + 4, registered irq_o from k + 5
    expect_eq(harness, probe.irq_rise, k + 5, "irq_o rise after the time mark");
    if (slot % 2) {
      uint64_t second = harness.env.cycle() + 5;
      probe.mark_from = second;
      probe.mark_to = second + 3;
      harness.env.run(12);
      model.time_mark_edge(second);
    }
    char when[48];
    std::snprintf(when, sizeof when, "for an edge in slot %d", slot);
    expect_mark(harness, model, when);
    release_mark(harness, model);
    expect_mark(harness, model, "after the release");
    apb.write(kIrqStatus, kIrqTimeMark);
    harness.env.tick();
    expect_true(harness, !harness.env.pins.irq, "irq_o high in the cycle after the TIME_MARK clear");
  }

  // An edge detected in the release cycle is captured as a new mark
  uint64_t held = harness.env.cycle() + 5;
  probe.mark_from = held;
  probe.mark_to = held + 3;
  harness.env.run(20);
  model.time_mark_edge(held);
  uint64_t setup = harness.env.cycle() + 8;
  uint64_t edge = setup - 1;
  probe.mark_from = edge;
  probe.mark_to = edge + 3;
  harness.env.run(setup - harness.env.cycle());
  release_mark(harness, model, edge);
  harness.env.run(10);
  expect_mark(harness, model, "for an edge detected in the release cycle");
  expect_true(harness, model.time_mark().valid, "model holds no capture after the release-cycle edge");
  std::printf("time marks: 12 slots checked, release-cycle edge at cycle %llu\n", (unsigned long long)edge);
}

// Stop the time base with CTRL.ENABLE cleared 1 to 11 cycles after a strobe, and start it again each time
void test_stop_phase(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  for (int delay = 1; delay <= 11; delay++) {
    harness.enable_time_base();
    harness.run_frames(300);
    harness.log.info("stopping %d cycles after a strobe", delay);
    harness.stop_time_base(delay);
    harness.run_cycles(200);
    uint32_t stopped = harness.apb.read(kCountLo);
    harness.run_cycles(200);
    expect_eq(harness, harness.apb.read(kCountLo), stopped, "COUNT_LO moving while the time base is stopped");
  }
  harness.enable_time_base();
  harness.run_frames(100);
  uint32_t count = harness.apb.read(kCountLo);
  std::printf("time base stopped at 11 phases of the frame, COUNT_LO %u after the last start\n", count);
  expect_true(harness, count >= 100 && count < 200, "COUNT_LO after the last start");
}


// Time base carry into COUNT_HI, on the build whose count starts 60,000 frames before it

constexpr uint64_t kCarry = 1ull << 32;
constexpr uint64_t kCarryLead = 60000;

struct FrameRead {
  uint32_t value = 0;
  uint64_t frame = 0;
};

// Read a register at once and give the frame of its first access cycle, whose value a time base register
// returns. The test places every read inside one frame, so it checks that as well.
FrameRead read_in_frame(Harness& harness, const olt_model::TimeBase& model, uint32_t addr) {
  ApbResult result = harness.apb.transfer(false, addr, 0);
  if (result.slverr) harness.log.error("read 0x%03x got PSLVERR", addr);
  FrameRead read{result.rdata, model.frame_of(result.setup_cycle + 1)};
  if (model.frame_of(result.done_cycle) != read.frame) {
    harness.log.error("read 0x%03x spans frames %llu to %llu, the test lost its place", addr,
                      (unsigned long long)read.frame, (unsigned long long)model.frame_of(result.done_cycle));
  }
  return read;
}

class CarryTest {
 public:
  CarryTest(Harness& harness, const olt_model::TimeBase& model) : harness_(harness), model_(model) {}

  // Cycle of a slot of a frame at the sample inputs
  uint64_t cycle_of(uint64_t frame, int slot) const {
    return harness_.frame0_cycle() + 12 * (frame - harness_.count_start()) + uint64_t(slot);
  }

  // Run with the background turns up to shortly before a cycle, then step to it exactly
  void reach(uint64_t cycle) {
    while (harness_.env.cycle() + 400 < cycle) {
      harness_.run_cycles(std::min<uint64_t>(cycle - 400 - harness_.env.cycle(), 4096));
    }
    if (harness_.env.cycle() > cycle) {
      harness_.log.error("test behind its schedule: cycle %llu, aimed at %llu", (unsigned long long)harness_.env.cycle(),
                         (unsigned long long)cycle);
    }
    while (harness_.env.cycle() < cycle) harness_.env.tick();
  }

  // COUNT_LO in frame `frame`, capturing the upper half for COUNT_HI
  void count_lo(uint64_t frame, int slot) {
    reach(cycle_of(frame, slot));
    FrameRead read = read_in_frame(harness_, model_, kCountLo);
    expect_frame(read, frame, "COUNT_LO");
    char what[64];
    std::snprintf(what, sizeof what, "COUNT_LO in frame 0x%llx", (unsigned long long)read.frame);
    expect_eq(harness_, read.value, uint32_t(read.frame), what);
    captured_hi_ = uint32_t(read.frame >> 32);
    lo_frame_ = read.frame;
  }

  // COUNT_HI, which returns the upper half captured by the last COUNT_LO read
  void count_hi(uint64_t frame, int slot) {
    reach(cycle_of(frame, slot));
    FrameRead read = read_in_frame(harness_, model_, kCountHi);
    expect_frame(read, frame, "COUNT_HI");
    char what[96];
    std::snprintf(what, sizeof what, "COUNT_HI in frame 0x%llx after COUNT_LO in frame 0x%llx",
                  (unsigned long long)read.frame, (unsigned long long)lo_frame_);
    expect_eq(harness_, read.value, captured_hi_, what);
    std::printf("COUNT pair: LO in frame 0x%llx, HI in frame 0x%llx, HI %u\n", (unsigned long long)lo_frame_,
                (unsigned long long)read.frame, read.value);
    pairs_++;
  }

  int pairs() const { return pairs_; }

 private:
  void expect_frame(const FrameRead& read, uint64_t frame, const char* what) {
    if (read.frame != frame) {
      harness_.log.error("%s read in frame 0x%llx, the test aimed at 0x%llx", what, (unsigned long long)read.frame,
                         (unsigned long long)frame);
    }
  }

  Harness& harness_;
  const olt_model::TimeBase& model_;
  uint32_t captured_hi_ = 0;
  uint64_t lo_frame_ = 0;
  int pairs_ = 0;
};

// Descriptor of a 1 ms C/A channel whose code epoch falls on `epoch_sample`, `lead` samples after the start
olt_model::Descriptor epoch_descriptor(Harness& harness, int prn, uint32_t rate, uint64_t epoch_sample, uint64_t lead) {
  constexpr uint64_t kLength = 1023;
  olt_model::Descriptor desc;
  unsigned __int128 phase = (static_cast<unsigned __int128>(kLength) << 32) - static_cast<unsigned __int128>(lead + 1) * rate;
  int chip = int(uint64_t(phase >> 32));
  desc.start = olt_model::lfsr_start_group(olt_model::ca_lfsr_config(prn, 0), int(kLength), chip, uint32_t(phase),
                                           0, epoch_sample - lead);
  desc.start.start_at_count = true;
  desc.update.code_rate = rate;
  desc.update.carr_rate = 0x0100'0000;
  desc.update.int_len = 1;
  desc.update.spacing = 4;
  desc.update.loop = default_loop_config();
  // Hold the code rate, so the integration boundaries stay where they were placed
  desc.update.code_mode = true;
  return desc;
}

// Search with hand-off for a 511-chip memory code at 10.23 Mcps: three bins of 1 kHz, 0.5 ms coherent and two
// sums, and a 0.05 ms integration on the channel it loads
AcqSearch carry_search(int slot) {
  constexpr int kLength = 511;
  constexpr double kRate = 10.23e6;
  AcqSearch search;
  olt_model::AcqConfig& config = search.config;
  config.code_memory = true;
  config.mem_slot = uint8_t(slot);
  config.code_len = kLength;
  config.shift = 1;
  config.resample_rate = rate_word(2.0 * kRate / olt_model::kSampleRate);
  config.num_bins = 3;
  config.coh_len = 10;
  config.ncoh = 2;
  config.thresh = 2 << 4;
  config.excl = 2;
  config.handoff = true;
  search.chip_rate = kRate;
  search.bin_hz = 1000.0;
  search.update.int_len = 1;
  search.update.spacing = 2;
  search.update.loop = default_loop_config();
  search.update.loop.aid_ratio = 27230;
  return search;
}

bool has_dump(Harness& harness, int c, uint64_t count) {
  for (const olt_model::DumpRecord& record : harness.matched_dumps[c]) {
    if (record.count == count) return true;
  }
  return false;
}

void test_count_carry(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  ApbDriver& apb = harness.apb;
  uint64_t first = harness.count_start();
  std::printf("count of frame 0 from the build: 0x%016llx\n", (unsigned long long)first);
  if (first >= kCarry || kCarry - first < 40000 || kCarry - first > 100000) {
    harness.log.error("the build's first count 0x%llx does not place the carry 40,000 to 100,000 frames ahead; "
                      "run this test through make top_count_carry", (unsigned long long)first);
    return;
  }
  const uint64_t carry = kCarry;
  apb.write(kIrqEnable, kIrqTimeMark);

  // Memory-code satellite for the search, whose hand-off goes to pool channel 17
  olt_model::SatelliteConfig short_sat;
  short_sat.id = 21;
  short_sat.kind = olt_model::CodeKind::kMemory;
  short_sat.code_len = 511;
  short_sat.chip_rate = 10.23e6;
  short_sat.memory_seed = 21;
  short_sat.cn0_dbhz = 48.0;
  short_sat.doppler_hz = 400.0;
  short_sat.code_phase_chips = double(rng() % 511000) / 1000.0;
  short_sat.carrier_phase_cycles = 0.3;
  int sat_search = harness.generator.add_satellite(short_sat);
  harness.load_memory_code(3, harness.generator.primary_code(sat_search));
  AcqBench bench(harness, carry_search(3));
  bench.write_capture_config();
  const int ch_handoff = 17;

  harness.enable_time_base();
  apb.write(kChPool, 1u << ch_handoff);
  olt_model::TimeBase model;
  model.set_count_start(first);
  model.set_frame0_cycle(harness.frame0_cycle());
  TimeProbe probe(model);
  harness.env.add(probe);
  CarryTest carry_test(harness, model);
  carry_test.count_lo(first + 2, 2);
  carry_test.count_hi(first + 3, 2);

  // Epoch sequence that starts below the first count and has its term on the carry
  harness.set_epoch(carry - 3 * 400000, 400000);

  // Signals, and four channels whose samples or starts cross the carry
  int sat_a = add_ca(harness, 3, 1500.0, 45.0, rng);
  int sat_b = add_ca(harness, 7, -2200.0, 45.0, rng);
  uint32_t rate_a = harness.generator.code_rate_word(sat_a);
  uint32_t rate_b = harness.generator.code_rate_word(sat_b);
  const int ch_a = 0, ch_b = 13, ch_c = 38, ch_d = 95;

  // Channel A: an integration ends on frame 2^32 - 1
  olt_model::Descriptor a = epoch_descriptor(harness, 3, rate_a, carry - 1, 30000);
  // Channel B: an integration runs from 35,000 frames before the carry to about 5,000 after it
  olt_model::Descriptor b = epoch_descriptor(harness, 7, rate_b, carry - 35000, 999);
  std::vector<uint64_t> dumps_a = predict_dumps(a.start.start_count, a.start.start_chip, a.start.start_frac, rate_a,
                                                1023, 0, 1, 2);
  std::vector<uint64_t> dumps_b = predict_dumps(b.start.start_count, b.start.start_chip, b.start.start_frac, rate_b,
                                                1023, 0, 1, 2);
  std::printf("channel %d: start 0x%llx, dumps at 0x%llx and 0x%llx\n", ch_a, (unsigned long long)a.start.start_count,
              (unsigned long long)dumps_a[0], (unsigned long long)dumps_a[1]);
  std::printf("channel %d: start 0x%llx, dumps at 0x%llx and 0x%llx\n", ch_b, (unsigned long long)b.start.start_count,
              (unsigned long long)dumps_b[0], (unsigned long long)dumps_b[1]);
  expect_eq(harness, dumps_a[0], carry - 1, "channel A's first integration end");
  expect_true(harness, dumps_b[0] < carry - 1 && dumps_b[1] >= carry, "channel B's second integration spans the carry");
  harness.write_descriptor(ch_a, a);
  expect_true(harness, harness.go(ch_a), "channel A's go refused");
  harness.write_descriptor(ch_b, b);
  expect_true(harness, harness.go(ch_b), "channel B's go refused");

  // Search whose capture comes before the carry and whose hand-off start comes after it. The search
  // takes about 50,700 frames from the command to the hand-off computation.
  carry_test.reach(carry_test.cycle_of(carry - 48000, 0));
  bench.start(carry_search(3));

  // Channel C waits across the carry for a start sample with START_COUNT_HI = 1
  carry_test.reach(carry_test.cycle_of(carry - 3000, 0));
  olt_model::Descriptor c = epoch_descriptor(harness, 3, rate_a, carry + 1000 + 900, 900);
  expect_eq(harness, c.start.start_count >> 32, 1, "channel C's START_COUNT_HI");
  harness.write_descriptor(ch_c, c);
  expect_true(harness, harness.go(ch_c), "channel C's go refused");

  // PPS whose first term at least 8 frames after the enable is 3 frames past the carry
  carry_test.reach(carry_test.cycle_of(carry - 1000, 0));
  const uint64_t pps_start = carry + 3 - 100 * 1000;
  const uint32_t pps_period = 1000, pps_width = 6000;
  const int pps_slot = 5;
  apb.write(kPpsStartLo, uint32_t(pps_start));
  apb.write(kPpsStartHi, uint32_t(pps_start >> 32));
  apb.write(kPpsPeriod, pps_period);
  apb.write(kPpsWidth, pps_width);
  model.set_pps_sequence(pps_start, pps_period, pps_width, pps_slot);
  apb.write(kPpsCtrl, 1u | uint32_t(pps_slot) << 8);
  model.write_pps_enable(apb.result().done_cycle, true);
  uint64_t pps_edge = harness.frame0_cycle() + pps_slot + 1 + 12 * (carry + 3 - first);
  harness.log.info("PPS start 0x%llx, period %u, enabled in frame 0x%llx, first edge expected at cycle %llu",
                   (unsigned long long)pps_start, pps_period,
                   (unsigned long long)model.frame_of(apb.result().setup_cycle + 1), (unsigned long long)pps_edge);

  // Channel D: a go without START_AT_COUNT whose start sample S0 is past the carry
  carry_test.reach(carry_test.cycle_of(carry - 100, 0));
  olt_model::Descriptor d = epoch_descriptor(harness, 7, rate_b, carry + 500, 400);
  d.start.start_at_count = false;
  d.start.start_count = 0;
  harness.write_descriptor(ch_d, d);
  expect_true(harness, harness.go(ch_d), "channel D's go refused");
  std::printf("channel %d: go taken in frame 0x%llx, start sample 0x%llx\n", ch_d,
              (unsigned long long)harness.last_go_frame, (unsigned long long)(harness.last_go_frame + 128));
  expect_true(harness, harness.last_go_frame < carry && harness.last_go_frame + 128 >= carry,
              "channel D's take before the carry and start after it");

  // COUNT pairs and time marks in the frames around the carry
  carry_test.count_lo(carry - 2, 1);
  carry_test.count_hi(carry - 2, 5);
  uint64_t mark_before = carry_test.cycle_of(carry - 1, 0);
  probe.mark_from = mark_before;
  probe.mark_to = mark_before + 3;
  carry_test.count_lo(carry - 1, 1);
  model.time_mark_edge(mark_before);
  carry_test.reach(carry_test.cycle_of(carry - 1, 6));
  expect_eq(harness, read_in_frame(harness, model, kTmCountLo).value, uint32_t(model.time_mark().frame),
            "TM_COUNT_LO of the mark in frame 2^32 - 1");
  expect_eq(harness, model.time_mark().frame, carry - 1, "model's mark frame");

  // The pair whose COUNT_LO came before the carry reads its COUNT_HI after it
  carry_test.count_hi(carry, 1);
  release_mark(harness, model);
  uint64_t mark_after = carry_test.cycle_of(carry, 8);
  probe.mark_from = mark_after;
  probe.mark_to = mark_after + 3;
  carry_test.count_lo(carry, 9);
  model.time_mark_edge(mark_after);
  carry_test.count_hi(carry + 1, 1);
  expect_mark(harness, model, "for the mark in frame 2^32");
  expect_eq(harness, model.time_mark().frame, carry, "model's mark frame");
  release_mark(harness, model);
  carry_test.count_lo(carry + 3, 1);
  carry_test.count_hi(carry + 3, 5);

  // Hand-off, then let channel B end its integration across the carry and the PPS pulse five more times
  AcqOutcome outcome = bench.wait(1000000);
  bench.check(outcome);
  expect_eq(harness, outcome.channel, ch_handoff, "HO_CHANNEL");
  const olt_model::Descriptor& handoff = outcome.descriptor;
  uint64_t handoff_start = handoff.start.start_count;
  std::printf("hand-off: capture 0x%llx, start 0x%llx, %llu frames apart\n",
              (unsigned long long)outcome.model.capture_count, (unsigned long long)handoff_start,
              (unsigned long long)(handoff_start - outcome.model.capture_count));
  expect_true(harness, outcome.model_valid && outcome.model.capture_count < carry && handoff_start >= carry,
              "hand-off capture before the carry and start after it");
  carry_test.reach(carry_test.cycle_of(std::max(dumps_b[1], handoff_start + 3 * 2000) + 500, 0));
  apb.write(kPpsCtrl, uint32_t(pps_slot) << 8);
  model.write_pps_enable(apb.result().done_cycle, false);
  harness.settle_and_check();

  // Records on both sides of the carry
  expect_true(harness, has_dump(harness, ch_a, carry - 1), "channel A's dump record of frame 2^32 - 1");
  expect_true(harness, has_dump(harness, ch_b, dumps_b[1]), "channel B's dump record spanning the carry");
  expect_true(harness, has_dump(harness, ch_c, carry + 1000 + 900), "channel C's first dump record");
  expect_true(harness, !harness.matched_dumps[ch_d].empty() && harness.matched_dumps[ch_d].front().count > carry,
              "channel D's first dump record");
  expect_true(harness, harness.matched_dumps[ch_handoff].size() >= 2, "two dump records of the hand-off channel");
  for (int ch : {ch_a, ch_b, ch_c, ch_d, ch_handoff}) {
    std::printf("channel %d: %zu dump records match, last at 0x%llx\n", ch, harness.matched_dumps[ch].size(),
                harness.matched_dumps[ch].empty() ? 0ull : (unsigned long long)harness.matched_dumps[ch].back().count);
  }
  expect_eq(harness, harness.meas_matches, 1, "measurement records matching the model");
  if (!harness.matched_meas.empty()) {
    expect_eq(harness, harness.matched_meas.front().header.count, carry, "epoch of the measurement record");
  }

  // PPS against the model in every cycle
  std::printf("PPS: %llu edges, first at cycle %llu, %llu high cycles, %llu cycles differ from the model\n",
              (unsigned long long)probe.pps_rises, (unsigned long long)probe.first_rise,
              (unsigned long long)probe.pps_high_cycles, (unsigned long long)probe.pps_mismatches);
  expect_eq(harness, probe.first_rise, pps_edge, "first PPS edge, on frame 2^32 + 3");
  expect_true(harness, probe.pps_rises >= 5, "five PPS edges past the carry");
  if (probe.pps_mismatches) {
    harness.log.error("pps_o differs from the model in %llu cycles, first at %llu",
                      (unsigned long long)probe.pps_mismatches, (unsigned long long)probe.first_mismatch);
  }
  std::printf("carry: %d COUNT pairs, %llu dump records and %llu measurement records checked\n", carry_test.pairs(),
              (unsigned long long)harness.dump_matches, (unsigned long long)harness.meas_matches);
}


// GO to idle channels while the time base is stopped

// A 31-chip LFSR code at a quarter chip per sample, so an integration lasts 124 frames
constexpr int kStoppedCodeLength = 31;
constexpr uint32_t kStoppedCodeRate = 0x4000'0000u;
constexpr uint64_t kStartMark = 0xA5A5'0000'0000'0000ull;
constexpr uint32_t kGoWaiting = kGo | 0x10;
constexpr uint32_t kGoActive = kGo | 0x20;

olt_model::Descriptor stopped_descriptor(int c, uint64_t start) {
  std::array<olt_model::LfsrConfig, 2> lfsr{};
  lfsr[0] = olt_model::LfsrConfig{0x12, 5, 0x1F, 0, 0};
  lfsr[1] = olt_model::LfsrConfig{0x9, 4, uint16_t(1 + c % 15), 0, 0};
  olt_model::Descriptor desc;
  desc.start = olt_model::lfsr_start_group(lfsr, kStoppedCodeLength, 0, 0, uint32_t(c) << 26, start);
  desc.update.carr_rate = 0x0100'0000 + 0x2000 * c;
  desc.update.code_rate = kStoppedCodeRate;
  desc.update.int_len = 1;
  desc.update.spacing = uint8_t(2 + c % 5);
  desc.update.loop = default_loop_config();
  // Hold the code rate, so the dumps fall on predicted samples
  desc.update.code_mode = true;
  return desc;
}

std::vector<uint64_t> stopped_dumps(uint64_t start) {
  return predict_dumps(start, 0, 0, kStoppedCodeRate, kStoppedCodeLength, 0, 1, 2);
}

void run_to(Harness& harness, uint64_t frame) {
  while (harness.current_frame() < frame) harness.run_frames(std::min<uint64_t>(100, frame - harness.current_frame()));
}

uint64_t start_count(Harness& harness, int c) {
  return harness.apb.read(regmap::desc(c, 0x34)) | uint64_t(harness.apb.read(regmap::desc(c, 0x38))) << 32;
}

// Check GO, the waiting state and the untouched START_COUNT of a channel whose start has no read stage yet
void expect_pending(Harness& harness, int c, uint64_t mark, const char* when) {
  char what[120];
  std::snprintf(what, sizeof what, "channel %d CH_CTRL %s", c, when);
  expect_eq(harness, harness.apb.read(regmap::desc(c, kChCtrl)), kGoWaiting, what);
  std::snprintf(what, sizeof what, "channel %d START_COUNT %s, written back with no read stage", c, when);
  expect_eq(harness, start_count(harness, c), mark, what);
}

// One stop of the time base with GO written to every channel while it is stopped
struct StoppedGo {
  int delay;       // CTRL.ENABLE cleared this many cycles after a strobe
  int wait;        // cycles from the stop's completion to the first GO's, or -1 for the next access
  int first;       // channel written first, in lane 0
  bool cancel;     // the last channel is cancelled and started again while stopped
};

void test_top_go_stopped(Harness& harness, const RunOptions& options) {
  std::mt19937_64 rng(options.seed);
  bring_up(harness);
  add_ca(harness, 9, 1200.0, 45.0, rng);
  const uint64_t first = harness.count_start();

  // Use slots 0, 1 and 2 together in lane 0, and each alone in lanes 3 to 5 where the build has them
  std::vector<int> channels = {0, 1, 2};
  if (harness.options.channels >= 72) channels.insert(channels.end(), {36, 49, 62});
  harness.log.info("%zu channels in slots 0 to 2, build with %d channels", channels.size(), harness.options.channels);

  // Place an epoch 300 frames into every run of the time base
  harness.set_epoch(first + 300, 400000);
  harness.enable_time_base();

  // Start on the running time base
  uint64_t start = first + 250;
  for (int c : channels) {
    harness.write_descriptor(c, stopped_descriptor(c, start));
    expect_true(harness, harness.go(c), "go refused");
  }
  std::vector<uint64_t> want_counts;

  // The first stop writes GO 54 cycles after its completion. The later ones write the first GO in the next
  // access, whose take point falls one cycle after the last read stage of its channel, so the GO misses that
  // frame and is taken after the restart.
  const StoppedGo stops[] = {{8, 54, 0, false}, {8, -1, 0, false}, {9, -1, 1, false}, {10, -1, 2, true}};
  int run = 0;
  for (const StoppedGo& stop : stops) {
    run++;

    // Run two integrations, stop every channel halfway to its third and read the records
    std::vector<uint64_t> dumps = stopped_dumps(start);
    want_counts.insert(want_counts.end(), dumps.begin(), dumps.end());
    run_to(harness, dumps[1] + 105);
    for (int c : channels) harness.stop(c);
    harness.run_cycles(1500);
    harness.drain_rings();
    harness.log.info("run %d: channels stopped, dump records at %llu and %llu read", run,
                     (unsigned long long)dumps[0], (unsigned long long)dumps[1]);

    // Give every channel a start without START_AT_COUNT and a START_COUNT that only a load changes
    uint64_t mark = kStartMark + uint64_t(run);
    for (int c : channels) {
      olt_model::Descriptor desc = harness.shadow[c];
      desc.start.start_at_count = false;
      desc.start.start_count = mark;
      harness.write_descriptor(c, desc);
    }

    // Stop the time base and write GO while it is stopped
    harness.stop_time_base(stop.delay);
    uint64_t stop_done = harness.apb.result().done_cycle;
    uint64_t last_frame = harness.model_frame - 1;
    for (int c : channels) {
      if (harness.matched_dumps[c].size() != want_counts.size()) {
        harness.log.error("channel %d: %zu dump records matched before the restart, expected %zu", c,
                          harness.matched_dumps[c].size(), want_counts.size());
      }
    }
    while (stop.wait > 0 && harness.env.cycle() + 2 < stop_done + uint64_t(stop.wait)) harness.run_cycles(1);
    std::vector<int> order = {stop.first};
    for (int c : channels) {
      if (c != stop.first) order.push_back(c);
    }
    std::map<int, uint64_t> go_done;
    for (int c : order) {
      ApbResult write = harness.apb.transfer(true, regmap::desc(c, kChCtrl), kGo);
      if (write.slverr) harness.log.error("channel %d: GO refused while the time base is stopped", c);
      go_done[c] = write.done_cycle;
      uint64_t last_stage = harness.read_stage(last_frame, c % 12);
      if (write.done_cycle + olt_model::kCtrlLatency <= last_stage) {
        harness.log.error("channel %d: GO done in cycle %llu reaches the read stage %llu of frame %llu before the stop",
                          c, (unsigned long long)write.done_cycle, (unsigned long long)last_stage,
                          (unsigned long long)last_frame);
      }
    }
    uint64_t first_go = go_done[stop.first];
    int64_t past = int64_t(first_go + olt_model::kCtrlLatency) - int64_t(harness.read_stage(last_frame, stop.first % 12));
    harness.log.info("run %d: time base stopped in cycle %llu, %d cycles after a strobe; GO to channel %d done in cycle "
                     "%llu, its take point %lld cycles after its last read stage", run, (unsigned long long)stop_done,
                     stop.delay, stop.first, (unsigned long long)first_go, (long long)past);
    if (stop.wait < 0 && past != 1) harness.log.error("first GO placed %lld cycles after its last read stage, not 1", (long long)past);

    // Cancel one start and write GO again, all with the time base stopped
    if (stop.cancel) {
      int c = channels.back();
      harness.apb.write(regmap::desc(c, kChCtrl), 0);
      harness.apb.write(regmap::desc(c, kChCtrl), kGo);
      go_done[c] = harness.apb.result().done_cycle;
      harness.log.info("channel %d: GO written 0 and 1 again while the time base is stopped", c);
    }

    // Check that nothing is taken or loaded while the time base is stopped
    for (int c : channels) expect_pending(harness, c, mark, "after GO with the time base stopped");
    harness.run_cycles(600);
    for (int c : channels) expect_pending(harness, c, mark, "600 cycles later");

    // Start the time base again, where every start must be taken in frame 0 and load S = first + 128
    harness.enable_time_base();
    for (int c : channels) expect_true(harness, harness.go_recorded(c, go_done[c]), "start after the restart refused");
    start = first + olt_model::kStartLeadMin;
    run_to(harness, start + 2);
    for (int c : channels) {
      char what[80];
      std::snprintf(what, sizeof what, "channel %d CH_CTRL after its start sample", c);
      expect_eq(harness, harness.apb.read(regmap::desc(c, kChCtrl)), kGoActive, what);
    }
    harness.log.info("run %d: time base started again, %zu channels active from sample %llu", run + 1, channels.size(),
                     (unsigned long long)start);
  }

  // Run the last two integrations, stop and compare everything with the model
  std::vector<uint64_t> dumps = stopped_dumps(start);
  want_counts.insert(want_counts.end(), dumps.begin(), dumps.end());
  run_to(harness, dumps[1] + 105);
  for (int c : channels) harness.stop(c);
  harness.settle_and_check();

  // Expect two dumps per channel and run on the predicted samples, and one epoch record per run
  for (int c : channels) {
    std::vector<uint64_t> got;
    for (const olt_model::DumpRecord& record : harness.matched_dumps[c]) got.push_back(record.count);
    if (got != want_counts) {
      std::string text;
      for (uint64_t count : got) text += " " + std::to_string(count);
      harness.log.error("channel %d: dump samples%s, expected two per run from samples %llu and %llu", c, text.c_str(),
                        (unsigned long long)want_counts[0], (unsigned long long)want_counts[2]);
    }
  }
  expect_eq(harness, harness.dump_matches, channels.size() * want_counts.size(), "dump records matching the model");
  expect_eq(harness, harness.meas_matches, uint64_t(run + 1), "measurement records matching the model");
  std::printf("GO while stopped: %d restarts, %llu dump records and %llu measurement records match\n", run,
              (unsigned long long)harness.dump_matches, (unsigned long long)harness.meas_matches);
}

}  // namespace

void register_time_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_pps_mark", 400000, test_top_pps_mark, "PPS and time mark exact to the cycle against the model"});
  tests.push_back({"top_time_stop_phase", 200000, test_stop_phase,
                   "CTRL.ENABLE cleared at every cycle of a frame and set again"});
  tests.push_back({"top_count_carry", 1200000, test_count_carry,
                   "COUNT pairs, records, starts, hand-off, epoch, PPS and time marks across the carry into COUNT_HI"});
  tests.push_back({"top_go_stopped", 200000, test_top_go_stopped,
                   "GO to channels in slots 0 to 2 while the time base is stopped, taken after four restarts"});
}
