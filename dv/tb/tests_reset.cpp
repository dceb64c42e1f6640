// Hard and soft resets under traffic

#include <algorithm>
#include <cstdio>
#include <random>

#include "regmap.h"
#include "tests.h"

using namespace regmap;
using olt_model::Descriptor;
using olt_model::SatelliteConfig;

namespace {

constexpr uint64_t kFramesPerMs = 40000;

// Start channels 0 to count-1 on C/A satellites, with staggered code phases
void start_traffic(Harness& harness, int count, uint64_t seed) {
  std::mt19937_64 rng(seed);
  uint64_t start = harness.current_frame() + 600;
  for (int c = 0; c < count; c++) {
    SatelliteConfig sat;
    sat.id = 1 + c % 32;
    sat.cn0_dbhz = 46.0;
    sat.doppler_hz = -3000.0 + 250.0 * c;
    sat.code_phase_chips = double(rng() % 1023);
    int index = harness.generator.add_satellite(sat);
    Descriptor desc = harness.generator.descriptor_for(index, start);
    desc.start.start_at_count = true;
    desc.update.int_len = 1;
    desc.update.spacing = 8;
    desc.update.loop = default_loop_config();
    harness.write_descriptor(c, desc);
    if (!harness.go(c)) harness.log.error("channel %d: go refused", c);
  }
}

// Run until a write burst is outstanding, so the reset lands in mid-traffic
void wait_for_bursts(Harness& harness) {
  bool busy = harness.env.run_until([&] { return harness.axi.outstanding() > 0; }, 2 * 12 * kFramesPerMs);
  if (!busy) harness.log.error("no write traffic to reset into");
}

// Run until the dump records that a check counts have matched, within the frames allowed
void run_until_matched(Harness& harness, uint64_t count, uint64_t frames) {
  uint64_t end = harness.current_frame() + frames;
  while (harness.dump_matches < count && harness.current_frame() < end) {
    harness.run_frames(std::min<uint64_t>(1000, end - harness.current_frame()));
  }
  harness.log.info("%llu dump records matched at frame %llu", (unsigned long long)harness.dump_matches,
                   (unsigned long long)harness.current_frame());
}

void expect_quiet_outputs(Harness& harness, const char* when) {
  const Pins& pins = harness.env.pins;
  if (pins.pready || pins.awvalid || pins.wvalid || pins.bready || pins.irq || pins.pps) {
    harness.log.error("%s: pready %d awvalid %d wvalid %d bready %d irq %d pps %d, all must be low", when,
                      pins.pready, pins.awvalid, pins.wvalid, pins.bready, pins.irq, pins.pps);
  }
}

void test_reset_hard(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  harness.apb.write(kPpsPeriod, 1234);
  harness.apb.write(kChPool + 8, 1u << 31);
  harness.apb.write(kEpochStartLo, 0x5000);
  harness.enable_time_base();
  start_traffic(harness, 12, options.seed);
  harness.run_frames(1200);
  wait_for_bursts(harness);

  // Assert the reset in mid-traffic and watch the outputs
  harness.log.info("hard reset with %d bursts outstanding", harness.axi.outstanding());
  harness.env.pins.rst_n = false;
  for (int i = 0; i < 9; i++) {
    harness.env.tick();
    if (i > 0) expect_quiet_outputs(harness, "in reset");
  }
  harness.env.pins.rst_n = true;

  // Start a read in the first cycle after the reset ends
  harness.apb.start(false, kId, 0);
  for (int i = 0; i < 2; i++) {
    harness.env.tick();
    expect_quiet_outputs(harness, "in the reset release cycles");
  }
  while (harness.apb.busy()) harness.env.tick();
  expect_eq(harness, harness.apb.result().rdata, kIdValue, "ID read in the first cycle after reset");
  expect_true(harness, !harness.apb.result().slverr, "ID read after reset got PSLVERR");

  // Everything back at reset values
  expect_eq(harness, harness.apb.read(kCtrl), 0, "CTRL after reset");
  expect_eq(harness, harness.apb.read(kChActive), 0, "CH_ACTIVE after reset");
  expect_eq(harness, harness.apb.read(kDumpRing + kRingWrIdx), 0, "dump WR_IDX after reset");
  expect_eq(harness, harness.apb.read(kIrqStatus), 0, "IRQ_STATUS after reset");
  expect_eq(harness, harness.apb.read(kIrqEnable), 0, "IRQ_ENABLE after reset");
  expect_eq(harness, harness.apb.read(kSoftReset), 0, "SOFT_RESET after reset");
  expect_eq(harness, harness.apb.read(kEpochStartLo), 0, "EPOCH_START_LO after reset");
  expect_eq(harness, harness.apb.read(kPpsPeriod), 40000000, "PPS_PERIOD after reset");
  expect_eq(harness, harness.apb.read(kLoopDropCount), 0, "LOOP_DROP_COUNT after reset");
  for (int word = 0; word < 3; word++) {
    expect_eq(harness, harness.apb.read(kChActive + 4 * word), 0, "CH_ACTIVE after reset");
    expect_eq(harness, harness.apb.read(kChPool + 4 * word), 0, "CH_POOL after reset");
    expect_eq(harness, harness.apb.read(kChLate + 4 * word), 0, "CH_LATE after reset");
  }
  for (uint32_t ring : {kDumpRing, kMeasRing}) {
    expect_eq(harness, harness.apb.read(ring + kRingWrIdx), 0, "ring WR_IDX after reset");
    expect_eq(harness, harness.apb.read(ring + kRingRdIdx), 0, "ring RD_IDX after reset");
    expect_eq(harness, harness.apb.read(ring + kRingCtrl) & 1, 0, "ring ENABLE after reset");
    expect_eq(harness, harness.apb.read(ring + kRingStatus), 0, "ring STATUS after reset");
    expect_eq(harness, harness.apb.read(ring + kRingDropCount), 0, "ring DROP_COUNT after reset");
  }
  for (int c = 0; c < 12; c++) expect_eq(harness, harness.apb.read(desc(c, kChCtrl)), 0, "CH_CTRL after reset");

  // Descriptor RAM is not reset; it must still take a write after the reset
  harness.apb.write(desc(3, 0x2C), 0x0BADF00D);
  expect_eq(harness, harness.apb.read(desc(3, 0x2C)), 0x0BADF00D, "descriptor written after reset");

  // Track again from scratch against a fresh model
  harness.log.info("restart after the hard reset");
  uint64_t matched_before = harness.dump_matches;
  harness.restart_model();
  harness.configure_rings(0x8000'0000ull, 256, 0x9000'0000ull, 8);
  harness.enable_time_base();
  start_traffic(harness, 2, options.seed + 1);
  run_until_matched(harness, matched_before + 3, 2 * kFramesPerMs + 2000);
  harness.settle_and_check();
  if (harness.dump_matches < matched_before + 3) harness.log.error("too few dumps matched after the hard reset");
}

void test_reset_soft_track(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  harness.enable_time_base();
  start_traffic(harness, 12, options.seed);
  harness.run_frames(kFramesPerMs + 1200);
  wait_for_bursts(harness);

  // Reset the tracking engine and access a descriptor in the next cycle
  harness.log.info("tracking soft reset");
  uint32_t frac = uint32_t(harness.shadow[3].start.start_frac);
  harness.apb.write(kSoftReset, kSrstTrack);
  uint64_t reset_cycle = harness.apb.result().done_cycle;
  harness.apb.max_access_cycles = 100000;
  uint32_t readback = harness.apb.read(desc(3, 0x2C));
  harness.apb.max_access_cycles = 66;
  expect_eq(harness, readback, frac, "descriptor kept through the tracking soft reset");
  expect_eq(harness, harness.apb.read(kSoftReset), 0, "SOFT_RESET after the access");
  for (int word = 0; word < 3; word++) expect_eq(harness, harness.apb.read(kChActive + 4 * word), 0, "CH_ACTIVE");
  expect_eq(harness, harness.apb.read(desc(3, kChCtrl)) & 3, 0, "CH_CTRL after the soft reset");

  // Every dump before the reset's kill produces its record, and its update finds the channel stopped
  uint64_t reset_frame = harness.first_frame_at_or_after(reset_cycle, 0);
  harness.stop_model_channels(reset_cycle);
  harness.no_merge_lo = reset_frame > 100 ? reset_frame - 100 : 0;
  harness.no_merge_hi = reset_frame;
  harness.run_frames(400);
  harness.drain_rings();
  harness.run_frames(200);

  // Restart two channels and track them
  harness.log.info("restart after the tracking soft reset");
  uint64_t matched = harness.dump_matches;
  start_traffic(harness, 2, options.seed + 5);
  run_until_matched(harness, matched + 3, 2 * kFramesPerMs + 2000);
  harness.settle_and_check();
  if (harness.discarded != 0) harness.log.error("%llu dumps discarded", (unsigned long long)harness.discarded);
  if (harness.dump_matches < matched + 3) harness.log.error("too few dumps matched after the soft reset");
}

// Place the tracking soft reset so that slots 0 to last_kept end an integration at or before W - 5 and
// the later slots of the same frame at W - 4 or after
void test_reset_soft_track_edge(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  harness.enable_time_base();
  uint64_t start = harness.current_frame() + 600;
  start_aligned(harness, 12, start, 1);
  uint32_t rate = harness.generator.code_rate_word(0);
  uint64_t dump = predict_dumps(start, 1000, 0x8000'0000u, rate, 1023, 0, 1, 1).front();
  int last_kept = int(options.seed * 5 % 11);
  uint64_t target = harness.read_stage(dump, 0) + olt_model::kSoftResetKeep + last_kept;
  harness.log.info("dump in frame %llu, soft reset to complete in cycle %llu, slots 0 to %d keep their dump",
                   (unsigned long long)dump, (unsigned long long)target, last_kept);

  // Time the write with a global register access, with ring draining held off
  harness.drain_paused = true;
  ApbResult calibration = harness.apb.transfer(true, kIrqEnable, kIrqAll);
  uint64_t access = calibration.done_cycle - calibration.setup_cycle;
  while (harness.env.cycle() < target - access) harness.env.run(1);
  harness.apb.start(true, kSoftReset, kSrstTrack);
  while (harness.apb.busy()) harness.env.tick();
  uint64_t reset_cycle = harness.apb.result().done_cycle;
  if (reset_cycle != target) {
    harness.log.error("soft reset completed in cycle %llu, wanted %llu", (unsigned long long)reset_cycle,
                      (unsigned long long)target);
  }
  harness.drain_paused = false;

  // The model stops every slot whose read stage is at or after W - 4
  harness.stop_model_channels(reset_cycle);
  harness.no_merge_lo = dump - 1;
  harness.no_merge_hi = dump;
  harness.run_frames(400);
  harness.settle_and_check();
  for (int c = 0; c < 12; c++) {
    size_t want = c <= last_kept ? 1 : 0;
    char what[64];
    std::snprintf(what, sizeof what, "channel %d dump records around the soft reset", c);
    expect_eq(harness, harness.matched_dumps[c].size() + harness.received_dumps[c].size(), want, what);
  }
  if (harness.discarded != 0) harness.log.error("%llu dumps discarded", (unsigned long long)harness.discarded);
}

void test_reset_soft_ring(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  harness.enable_time_base();
  start_traffic(harness, 12, options.seed);
  harness.run_frames(1200);
  wait_for_bursts(harness);

  // Reset the dump ring with bursts in flight
  harness.log.info("dump ring soft reset with %d bursts outstanding", harness.axi.outstanding());
  harness.apb.write(kSoftReset, kSrstDumpRing);
  uint64_t reset_cycle = harness.apb.result().done_cycle;
  harness.apb.max_access_cycles = 100000;
  uint32_t write_index = harness.apb.read(kDumpRing + kRingWrIdx);
  harness.apb.max_access_cycles = 66;
  expect_eq(harness, write_index, 0, "WR_IDX in the first access after the ring reset");
  expect_eq(harness, harness.apb.read(kSoftReset), 0, "SOFT_RESET after the access");
  expect_eq(harness, harness.apb.read(kDumpRing + kRingRdIdx), 0, "RD_IDX after the ring reset");
  expect_eq(harness, harness.apb.read(kDumpRing + kRingStatus), 0, "STATUS after the ring reset");

  // Records staged or in flight at the reset are gone; later ones must match
  uint64_t reset_frame = harness.first_frame_at_or_after(reset_cycle, 0);
  harness.discard_lo = reset_frame > 400 ? reset_frame - 400 : 0;
  harness.discard_hi = reset_frame + 20;
  harness.dump_ring.read_index = 0;
  for (int c = 0; c < olt_model::kNumChannels; c++) harness.received_dumps[c].clear();
  harness.run_frames(300);
  harness.prune_discarded();

  // The measurement ring runs on through the reset
  uint64_t matched = harness.dump_matches;
  run_until_matched(harness, matched + 12, 2 * kFramesPerMs);
  harness.settle_and_check();
  if (harness.dump_matches < matched + 12) harness.log.error("too few dumps matched after the ring reset");
}

void test_reset_soft_acq(Harness& harness, const RunOptions& options) {
  bring_up(harness);
  harness.apb.write(0x508, 1023);
  harness.enable_time_base();
  start_traffic(harness, 4, options.seed);
  harness.run_frames(1200);

  // Reset acquisition while tracking runs; tracking must not notice
  harness.apb.write(kSoftReset, kSrstAcq);
  harness.apb.max_access_cycles = 100000;
  expect_eq(harness, harness.apb.read(0x508), 1023, "ACQ_CODE_LEN kept through the acquisition soft reset");
  harness.apb.max_access_cycles = 66;
  expect_eq(harness, harness.apb.read(kSoftReset), 0, "SOFT_RESET after the access");
  run_until_matched(harness, 6, 2 * kFramesPerMs);
  harness.settle_and_check();
  if (harness.dump_matches < 6) harness.log.error("too few dumps matched around the acquisition reset");
}

}  // namespace

void register_reset_tests(std::vector<TestCase>& tests) {
  tests.push_back({"reset_hard", 6000000, test_reset_hard, "hard reset under traffic, access in the first cycle after"});
  tests.push_back({"reset_soft_track", 6000000, test_reset_soft_track,
                   "tracking soft reset under traffic, descriptor access right after, restart"});
  tests.push_back({"reset_soft_track_edge", 400000, test_reset_soft_track_edge,
                   "tracking soft reset between two slots' dumps of one frame, W - 5 kept and W - 4 dropped"});
  tests.push_back({"reset_soft_ring", 6000000, test_reset_soft_ring,
                   "dump ring soft reset with bursts in flight, access right after"});
  tests.push_back({"reset_soft_acq", 6000000, test_reset_soft_acq,
                   "acquisition soft reset while tracking runs, access right after"});
}
