// PPS and time-mark tests against the model time base

#include <cstdio>

#include "regmap.h"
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

  void drive(Pins& pins, uint64_t cycle) override { pins.time_mark = cycle >= mark_from && cycle < mark_to; }
  void sample(const Pins& pins, uint64_t cycle) override {
    bool want = model_.pps_high(cycle);
    if (pins.pps != want && pps_mismatches++ == 0) first_mismatch = cycle;
    if (pins.pps && !pps_) pps_rises++;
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

}  // namespace

void register_time_tests(std::vector<TestCase>& tests) {
  tests.push_back({"top_pps_mark", 400000, test_top_pps_mark, "PPS and time mark exact to the cycle against the model"});
  tests.push_back({"top_time_stop_phase", 200000, test_stop_phase,
                   "CTRL.ENABLE cleared at every cycle of a frame and set again"});
}
