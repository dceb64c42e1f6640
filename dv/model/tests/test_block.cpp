// Block, time base and closed-loop tests

#include <cmath>

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;
using model_test::kFrame0;
using model_test::read_cycle;
using model_test::run_frames;

namespace {

Descriptor fast_descriptor(bool at_count, uint64_t start) {
  Descriptor d;
  d.start = lfsr_start_group(ca_lfsr_config(9, 0), kCaLength, 400, 0, 0, start);
  d.start.start_at_count = at_count;
  d.update.carr_rate = 0x00100000;
  d.update.code_rate = 0x40000000u;
  d.update.int_len = 1;
  d.update.spacing = 2;
  return d;
}

}  // namespace

MODEL_TEST(block_go_timing_and_late_start) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  b.set_descriptor(5, fast_descriptor(false, 0));
  CHECK_EQ(b.control_frame(5, read_cycle(5, 10) - 2), 10u);
  CHECK_EQ(b.control_frame(5, read_cycle(5, 10) - 1), 11u);
  CHECK(b.go(5, read_cycle(5, 10) - 2) == Block::GoResult::kStarted);
  CHECK_EQ(b.descriptor(5).start.start_count, 138u);
  CHECK(b.go(5, read_cycle(5, 10)) == Block::GoResult::kIgnored);
  run_frames(b, 0, 138);
  CHECK(b.channel(5).state() == ChannelState::kWaiting);
  run_frames(b, 138, 139);
  CHECK(b.channel(5).state() == ChannelState::kActive);
  CHECK_EQ(b.channel(5).start_sample(), 138u);

  // START_AT_COUNT closer than 128 frames is refused
  b.set_descriptor(6, fast_descriptor(true, 200 + 127));
  uint64_t w = read_cycle(6, 200) - 2;
  CHECK(b.go(6, w) == Block::GoResult::kLate);
  CHECK(b.late[6]);
  b.set_descriptor(7, fast_descriptor(true, 200 + 128));
  CHECK(b.go(7, read_cycle(7, 200) - 2) == Block::GoResult::kStarted);

  // Through the descriptor registers
  Block r;
  r.set_frame0_cycle(kFrame0);
  CHECK(!r.apb_write(50, descriptor_address(3, 0), 2));
  CHECK(!r.apb_write(50, descriptor_address(3, 0), 3));
  std::array<uint32_t, 32> words = fast_descriptor(false, 0).words();
  for (int k = 1; k < 26; ++k) {
    if (k != 0x3C / 4) CHECK(r.apb_write(50, descriptor_address(3, k), words[k]));
  }
  CHECK(!r.apb_write(50, descriptor_address(3, 0x48 / 4), 21u << 8 | 1u << 16));
  CHECK(!r.apb_write(50, descriptor_address(3, 0x68 / 4), 0));
  CHECK(!r.apb_write(50, descriptor_address(3, 0x7C / 4), 0));

  // Integration time CODE_MS x INT_LEN up to 20 ms
  CHECK(r.apb_write(50, descriptor_address(3, 0x48 / 4), 4u << 27 | 5u << 8 | 1u << 16));
  CHECK(r.apb_write(50, descriptor_address(3, 0x48 / 4), 10u << 27 | 2u << 8 | 1u << 16));
  CHECK(r.apb_write(50, descriptor_address(3, 0x48 / 4), 0u << 27 | 20u << 8 | 1u << 16));
  CHECK(!r.apb_write(50, descriptor_address(3, 0x48 / 4), 7u << 27 | 3u << 8 | 1u << 16));
  CHECK(!r.apb_write(50, descriptor_address(3, 0x48 / 4), 21u << 27 | 1u << 8 | 1u << 16));
  CHECK(!r.apb_write(50, descriptor_address(3, 0x48 / 4), 31u << 27 | 1u << 8 | 1u << 16));
  CHECK_EQ(r.descriptor(3).update.code_ms, 0);
  CHECK_EQ(r.descriptor(3).update.int_len, 20);
  CHECK(r.apb_write(50, descriptor_address(3, 0x48 / 4), words[0x48 / 4]));
  CHECK(!r.apb_write(50, descriptor_address(3, 0x44 / 4), kMaxCodeRate + 1));
  CHECK(r.apb_write(50, descriptor_address(3, 0x44 / 4), words[0x44 / 4]));
  CHECK(r.apb_write(read_cycle(3, 4) - 2, descriptor_address(3, 0), 1));
  CHECK_EQ(r.descriptor(3).start.start_count, 4u + 128u);
}

MODEL_TEST(block_arm_lands_on_boundary) {
  Block ref;
  ref.set_frame0_cycle(kFrame0);
  ref.set_descriptor(5, fast_descriptor(true, 200));
  ref.go(5, read_cycle(5, 10));
  run_frames(ref, 0, 12000);
  CHECK(ref.dumps.size() >= 2);
  if (ref.dumps.size() < 2) return;
  uint64_t first = ref.dumps[0].count;
  CHECK_EQ(first, 200u + (1023 - 400) * 4 - 1);

  for (int late = 0; late < 2; ++late) {
    Block b;
    b.set_frame0_cycle(kFrame0);
    Descriptor d = fast_descriptor(true, 200);
    b.set_descriptor(5, d);
    b.go(5, read_cycle(5, 10));
    d.update.int_len = 2;
    b.set_descriptor(5, d);
    run_frames(b, 0, 150);
    CHECK(b.arm(5, read_cycle(5, first) - 2 + late));
    run_frames(b, 150, 20000);
    CHECK(b.dumps.size() >= 3);
    if (b.dumps.size() < 3) continue;
    CHECK_EQ(b.dumps[0].count, first);
    CHECK_EQ(b.dumps[0].int_len, 1);
    CHECK_EQ(b.dumps[1].int_len, late ? 1 : 2);
    CHECK_EQ(b.dumps[2].int_len, 2);
    CHECK_EQ(b.dumps[1].count - b.dumps[0].count, uint64_t(late ? 4092 : 8184));

    // The commit and the read deadline of its ARM clear
    uint64_t boundary = b.dumps[late].count;
    CHECK_EQ(b.channel(5).last_commit(), boundary);
    CHECK_EQ(b.arm_clear_deadline(5, boundary), read_cycle(5, boundary) + 800);
    CHECK_EQ(b.start_load_deadline(5, 10), read_cycle(5, 10) + 200);
  }
}

MODEL_TEST(block_measurement_from_one_sample) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  b.set_descriptor(5, fast_descriptor(true, 200));
  b.go(5, read_cycle(5, 10));
  uint64_t epoch = 5000;
  b.set_epoch(epoch, 400000, true);
  run_frames(b, 0, epoch);
  const Channel& ch = b.channel(5);
  MeasEntry expect;
  expect.code_frac = ch.frac();
  expect.chip = static_cast<uint16_t>(ch.chip());
  expect.epoch_count = static_cast<uint8_t>(ch.epoch_count());
  expect.carr_phase = ch.theta();
  expect.carr_cycles = ch.carr_cycles();
  expect.sec_index = static_cast<uint16_t>(ch.sec_index());
  expect.channel = 5;
  expect.valid = true;
  expect.lock = ch.lock();
  expect.cn0 = ch.cn0();
  expect.carr_gen = ch.carr_gen();
  expect.code_gen = ch.code_gen();
  expect.carr_rate = ch.carr_rate();
  expect.code_rate = ch.code_rate();
  run_frames(b, epoch, epoch + 1);
  CHECK_EQ(b.meas_records.size(), size_t(1));
  if (b.meas_records.empty()) return;
  const MeasRecord& rec = b.meas_records[0];
  CHECK_EQ(rec.header.count, epoch);
  CHECK_EQ(rec.header.sequence, 0u);
  CHECK(rec.entries[5] == expect);
  CHECK(rec.header.valid[5]);
  for (int c = 0; c < kNumChannels; ++c) {
    if (c == 5) continue;
    CHECK(!rec.header.valid[c]);
    MeasEntry invalid;
    invalid.channel = static_cast<uint8_t>(c);
    CHECK(rec.entries[c] == invalid);
  }

  // An epoch while the latch is held is dropped and counted
  b.set_latch_held(true);
  run_frames(b, epoch + 1, epoch + 400001);
  b.set_latch_held(false);
  run_frames(b, epoch + 400001, epoch + 800001);
  CHECK_EQ(b.meas_records.size(), size_t(2));
  CHECK_EQ(b.epoch_drops, 1u);
  if (b.meas_records.size() == 2) {
    CHECK_EQ(b.meas_records[1].header.sequence, 2u);
    CHECK_EQ(b.meas_records[1].header.dropped, 1u);
    CHECK_EQ(b.meas_records[1].header.count, epoch + 800000);
  }
}

MODEL_TEST(block_dump_to_update_latency) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  b.set_descriptor(5, fast_descriptor(true, 200));
  b.set_descriptor(17, fast_descriptor(true, 200));
  b.go(5, read_cycle(5, 10));
  b.go(17, read_cycle(17, 10));
  uint64_t first = 200u + (1023 - 400) * 4 - 1;
  b.set_merge_frame(17, first, first + 40);
  run_frames(b, 0, first + 4092 + 200);
  CHECK(b.latencies.size() >= 4);
  int seen5 = 0;
  int seen17 = 0;
  for (const LatencyEvent& e : b.latencies) {
    if (e.channel == 5) {
      CHECK_EQ(e.frames(), 100u);
      CHECK_EQ(e.cycles(), 1200u);
      ++seen5;
    }
    if (e.channel == 17 && e.dump_count == first) {
      CHECK_EQ(e.frames(), 41u);
      CHECK_EQ(e.cycles(), 492u);
      ++seen17;
    }
  }
  CHECK(seen5 >= 2);
  CHECK_EQ(seen17, 1);
  CHECK_EQ(b.merge_bound_violations, 0u);

  Block slow;
  slow.set_frame0_cycle(kFrame0);
  slow.set_descriptor(5, fast_descriptor(true, 200));
  slow.go(5, read_cycle(5, 10));
  slow.set_merge_frame(5, first, first + 100);
  run_frames(slow, 0, first + 200);
  CHECK_EQ(slow.merge_bound_violations, 1u);
}

MODEL_TEST(ring_full_and_drops) {
  Ring r(4);
  CHECK(r.offer());
  CHECK(r.offer());
  CHECK(r.offer());
  CHECK(r.full());
  CHECK(!r.offer());
  CHECK_EQ(r.drops(), 1u);
  CHECK_EQ(r.write_index(), 3u);
  r.set_read_index(2);
  CHECK(r.offer());
  CHECK_EQ(r.write_index(), 0u);
  CHECK(r.offer());
  CHECK(!r.offer());
  CHECK_EQ(r.drops(), 2u);
  r.configure(4, false);
  r.set_read_index(1);
  CHECK(!r.offer());
  CHECK_EQ(r.drops(), 3u);
}

MODEL_TEST(time_base_frames_and_slips) {
  TimeBase t;
  t.enable(0);
  std::array<RawSample, kNumBands> raw{};
  std::vector<TimeBase::Frame> frames;
  for (uint64_t cycle = 0; cycle < 12 * 10 + 20; ++cycle) {
    std::array<bool, kNumBands> valid{};
    bool strobe = cycle >= 7 && (cycle - 7) % 12 == 0;
    valid[0] = strobe;
    valid[1] = strobe && cycle != 7 + 12 * 3;
    if (cycle == 7 + 12 * 5 + 4) valid[0] = true;
    raw[0].i = static_cast<int8_t>((cycle / 12) % 7);
    TimeBase::Frame f;
    if (t.cycle(cycle, valid, raw, &f)) frames.push_back(f);
  }
  CHECK_EQ(t.frame0_cycle(), 7u);
  CHECK(frames.size() >= 9);
  for (size_t k = 0; k < frames.size(); ++k) CHECK_EQ(frames[k].count, uint64_t(k));
  CHECK(!frames[3].present[1]);
  CHECK_EQ(int(frames[3].raw[1].i), 0);
  CHECK_EQ(t.slips()[0], 1u);
  CHECK_EQ(t.slips()[1], 1u);
  CHECK_EQ(t.read_stage_cycle(2, 11), 7u + 24 + 24 + 11);
}

MODEL_TEST(closed_loop_tracks_generated_satellite) {
  GeneratorConfig cfg;
  cfg.seed = 21;
  SatelliteConfig sat;
  sat.id = 12;
  sat.cn0_dbhz = 45;
  sat.doppler_hz = -2000;
  sat.code_phase_chips = 512.6;
  SignalGenerator gen(cfg);
  gen.add_satellite(sat);

  // Start 0.5 Hz and 0.1 chip off, with a 15 Hz PLL and a 2 Hz DLL
  Descriptor d = gen.descriptor_for(0, 2000);
  d.update.carr_rate += static_cast<int32_t>(0.5 * 4294967296.0 / kSampleRate);
  d.start = lfsr_start_group(ca_lfsr_config(12, 0), kCaLength, d.start.start_chip,
                             d.start.start_frac + 429496730u, d.start.start_phase, 2000);
  if (d.start.start_frac < 429496730u) d.start.start_chip = (d.start.start_chip + 1) % kCaLength;
  d.start = lfsr_start_group(ca_lfsr_config(12, 0), kCaLength, d.start.start_chip, d.start.start_frac,
                             d.start.start_phase, 2000);
  d.update.loop.pll_k1 = 308;
  d.update.loop.pll_k2 = 0x8000 | 691;
  d.update.loop.pll_k3 = 0x7000 | 1537;
  d.update.loop.dll_k1 = 0x5000 | 2292;
  d.update.loop.dll_k2 = 0xE000 | 3133;
  d.update.loop.aid_ratio = 2723;
  d.update.loop.pli_thresh = 3000;
  d.update.loop.fli_thresh = 3000;
  d.update.loop.lock_count = 10;
  d.update.loop.cn0_window = 50;
  d.update.loop.cn0_on = 35 * 256;
  d.update.loop.cn0_off = 30 * 256;

  FrontEnd fe(0);
  Channel ch(0);
  LoopEngine loop;
  ch.start(d, 2000);
  std::vector<LoopOutput> outs;
  uint64_t total = 2000 + 40000ull * 160;
  for (uint64_t n = 0; n < total; ++n) {
    std::array<RawSample, kNumBands> raw = gen.next();
    Channel::Result r = ch.step(n, fe.process(raw[0], true, n), false);
    if (r.dumped) {
      LoopOutput out = loop.process(r.dump);
      ch.post_update(out.update, n + 99);
      outs.push_back(out);
    }
  }
  CHECK(outs.size() >= 150);
  if (outs.empty()) return;
  const LoopOutput& last = outs.back();
  int in_phase = 0;
  double pd_sum = 0;
  for (size_t k = outs.size() - 100; k < outs.size(); ++k) {
    in_phase += std::abs(outs[k].record.phase_disc) <= 3000;
    pd_sum += outs[k].record.phase_disc * double(outs[k].record.phase_disc);
  }
  std::printf("    last 100 dumps: %d within the phase threshold, rms PD %.0f units\n", in_phase, std::sqrt(pd_sum / 100));
  double carr_err_hz = (ch.carr_rate() - static_cast<int32_t>(gen.carrier_rate_word(0))) * kSampleRate / 4294967296.0;
  SignalGenerator::CodePhase truth = gen.code_phase(0, total);
  double code_err = (ch.chip() + ch.frac() / 4294967296.0) - (truth.chip + truth.fraction);
  if (code_err > kCaLength / 2.0) code_err -= kCaLength;
  if (code_err < -kCaLength / 2.0) code_err += kCaLength;
  std::printf("    carrier error %.2f Hz, code error %.4f chip, C/N0 %.1f dB-Hz, lock %d%d%d\n", carr_err_hz,
              code_err, last.update.cn0 / 256.0, last.update.lock.phase, last.update.lock.freq,
              last.update.lock.code);
  CHECK(std::fabs(carr_err_hz) < 2.0);
  CHECK(std::fabs(code_err) < 0.07);
  CHECK(in_phase >= 80);
  CHECK(last.update.lock.phase);
  CHECK(last.update.lock.code);
  CHECK_NEAR(last.update.cn0 / 256.0, 44.0, 3.0);
}

MODEL_TEST(block_rollover_dump_and_epoch_in_one_sample) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  Descriptor d = fast_descriptor(true, 200);
  d.update.int_len = 3;
  d.start.start_epoch = 1;
  b.set_descriptor(5, d);
  b.go(5, read_cycle(5, 10));
  uint64_t last = 200u + (1023 - 400) * 4 - 1 + 4092;
  b.set_epoch(last, 400000, true);
  run_frames(b, 0, last + 1);
  CHECK_EQ(b.dumps.size(), size_t(1));
  CHECK_EQ(b.meas_records.size(), size_t(1));
  if (b.dumps.empty() || b.meas_records.empty()) return;
  CHECK_EQ(b.dumps[0].count, last);
  const MeasEntry& e = b.meas_records[0].entries[5];
  CHECK(e.valid);
  CHECK_EQ(e.chip, 1022);
  CHECK_EQ(e.code_frac, 0xC0000000u);
  CHECK_EQ(e.epoch_count, 2);
  CHECK_EQ(b.channel(5).chip(), 0);
  CHECK_EQ(b.channel(5).epoch_count(), 0);
}

MODEL_TEST(block_stop_and_soft_reset) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  b.set_descriptor(5, fast_descriptor(true, 200));
  b.set_descriptor(6, fast_descriptor(true, 200));
  b.go(5, read_cycle(5, 10));
  b.go(6, read_cycle(6, 10));
  uint64_t first = 200u + (1023 - 400) * 4 - 1;

  // A stop in the boundary slot wins, so channel 5 never dumps
  CHECK(b.stop(5, read_cycle(5, first) - 2));
  CHECK(!b.arm(5, read_cycle(5, first)));
  b.set_epoch(first, 400000, true);
  run_frames(b, 0, first + 1);
  CHECK_EQ(b.dumps.size(), size_t(1));
  if (!b.dumps.empty()) CHECK_EQ(int(b.dumps[0].channel), 6);
  CHECK(!b.meas_records.empty() && !b.meas_records[0].entries[5].valid);
  CHECK(!b.meas_records.empty() && b.meas_records[0].entries[6].valid);

  // The soft reset drops channel 6's pending update and its loop state
  CHECK(b.loop().state(6).valid);
  b.track_soft_reset(read_cycle(6, first + 5));
  run_frames(b, first + 1, first + 300);
  CHECK(b.channel(6).state() == ChannelState::kIdle);
  CHECK(!b.loop().state(6).valid);
  CHECK(b.latencies.empty());
  CHECK(b.go(6, read_cycle(6, first + 300)) == Block::GoResult::kLate);
}

MODEL_TEST(block_update_dropped_while_waiting) {
  CodeMemory memory;
  Channel ch(4, &memory);
  ch.start(fast_descriptor(true, 200), 200);
  Update u;
  u.channel = 4;
  u.carr_rate = 0x00200000;
  u.carr_apply = true;
  u.carr_gen = 1;
  u.code_gen = 1;
  u.lock.phase = true;
  u.lock.code = true;
  u.cn0 = 0x2D00;

  // An update that meets the waiting channel leaves lock, C/N0 and rates alone
  ch.post_update(u, 150);
  Sample s{};
  for (uint64_t n = 0; n < 200; ++n) CHECK(!ch.step(n, s, false).merged);
  CHECK(ch.state() == ChannelState::kWaiting);
  CHECK_EQ(ch.cn0(), 0);
  CHECK(!ch.lock().phase);
  CHECK_EQ(ch.carr_rate(), 0x00100000);

  // Once active the next update merges whole
  ch.post_update(u, 210);
  for (uint64_t n = 200; n < 210; ++n) ch.step(n, s, false);
  CHECK_EQ(ch.cn0(), 0);
  CHECK(ch.step(210, s, false).merged);
  CHECK_EQ(ch.cn0(), 0x2D00);
  CHECK(ch.lock().phase);
  CHECK_EQ(ch.carr_rate(), 0x00200000);
}

MODEL_TEST(block_soft_reset_queued_dumps) {
  uint64_t first = 200u + (1023 - 400) * 4 - 1;
  struct Case {
    int64_t delta;  // reset write completion minus channel 6's read stage of the dump; channel 5's is one less
    size_t kept;
    size_t optional;
  };
  for (Case k : {Case{-1, 0, 0}, Case{0, 0, 0}, Case{4, 1, 0}, Case{5, 2, 0}, Case{950, 2, 0}}) {
    Block b;
    b.set_frame0_cycle(kFrame0);
    b.set_descriptor(5, fast_descriptor(true, 200));
    b.set_descriptor(6, fast_descriptor(true, 200));
    b.go(5, read_cycle(5, 10));
    b.go(6, read_cycle(6, 10));
    uint64_t reset = uint64_t(int64_t(read_cycle(6, first)) + k.delta);
    if (k.delta <= 0) {
      // Registered ahead of the frames
      b.track_soft_reset(reset);
      run_frames(b, 0, first + 200);
    } else {
      // Registered after the model has produced the records
      run_frames(b, 0, first + 1);
      b.track_soft_reset(reset);
      run_frames(b, first + 1, first + 200);
    }
    CHECK_EQ(b.dump_records.size(), k.kept);
    CHECK_EQ(b.optional_dump_records.size(), k.optional);
    CHECK(b.latencies.empty());
    CHECK(b.channel(6).state() == ChannelState::kIdle);
  }
}

MODEL_TEST(time_base_epoch_enable_timing) {
  Block b;
  CHECK(b.apb_write(10, 0x110, 1000));
  CHECK(b.apb_write(10, 0x118, 400000));
  CHECK(!b.apb_write(10, 0x118, 399999));
  CHECK(b.apb_write(20, 0x11C, 1));
  CHECK(!b.apb_write(30, 0x110, 5));
  CHECK(b.time_base().is_epoch(1000));
  CHECK(!b.time_base().is_epoch(1001));

  // Enabled while frames run: the first term is at or after frame c + 8
  TimeBase t;
  t.set_frame0_cycle(kFrame0);
  t.set_epoch_sequence(1000, 400000);
  t.write_epoch_enable(kFrame0 + 12 * 992 + 1, true);
  CHECK(t.is_epoch(1000));
  TimeBase u;
  u.set_frame0_cycle(kFrame0);
  u.set_epoch_sequence(1000, 400000);
  u.write_epoch_enable(kFrame0 + 12 * 993 + 1, true);
  CHECK(!u.is_epoch(1000));
  CHECK(u.is_epoch(401000));

  // Cleared: a frame is flagged only if ENABLE held in its first cycle
  u.write_epoch_enable(kFrame0 + 12 * 801000 + 1, false);
  CHECK(u.is_epoch(801000));
  CHECK(!u.is_epoch(1201000));
  TimeBase v;
  v.set_frame0_cycle(kFrame0);
  v.set_epoch_sequence(1000, 400000);
  v.write_epoch_enable(kFrame0 + 12 * 900, true);
  v.write_epoch_enable(kFrame0 + 12 * 401000, false);
  CHECK(v.is_epoch(1000));
  CHECK(!v.is_epoch(401000));
}

MODEL_TEST(time_base_pps_and_time_mark) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  CHECK(b.apb_write(101, 0x120, 20));
  CHECK(b.apb_write(101, 0x128, 50));
  CHECK(!b.apb_write(101, 0x12C, 0));
  CHECK(b.apb_write(101, 0x12C, 30));
  CHECK(!b.apb_write(101, 0x130, (12u << 8) | 1));
  CHECK(b.apb_write(101, 0x130, (5u << 8) | 1));
  CHECK(!b.apb_write(102, 0x130, (6u << 8) | 1));
  CHECK(!b.apb_write(102, 0x128, 60));
  CHECK(!b.apb_write(102, 0x134, 0));
  const TimeBase& t = b.time_base();
  uint64_t edge = kFrame0 + 12 * 20 + 5 + 1;
  CHECK(!t.pps_high(edge - 1));
  CHECK(t.pps_high(edge));
  CHECK(t.pps_high(edge + 29));
  CHECK(!t.pps_high(edge + 30));
  CHECK(t.pps_high(edge + 12 * 50));
  CHECK(b.apb_write(edge + 12 * 50 + 3, 0x130, 5u << 8));
  CHECK(t.pps_high(edge + 12 * 50 + 3));
  CHECK(!t.pps_high(edge + 12 * 50 + 4));

  // Time mark capture, overrun and release
  TimeBase m;
  m.set_frame0_cycle(kFrame0);
  m.time_mark_edge(kFrame0 - 1);
  CHECK(!m.time_mark().valid);
  m.time_mark_edge(kFrame0 + 12 * 7 + 3);
  CHECK(m.time_mark().valid);
  CHECK_EQ(m.time_mark().frame, 7u);
  CHECK_EQ(m.time_mark().slot, 3);
  m.time_mark_edge(kFrame0 + 12 * 9);
  CHECK(m.time_mark().overrun);
  CHECK_EQ(m.time_mark().frame, 7u);
  m.time_mark_release(kFrame0 + 12 * 10);
  m.time_mark_edge(kFrame0 + 12 * 11 + 11);
  CHECK(!m.time_mark().overrun);
  CHECK_EQ(m.time_mark().frame, 11u);
  CHECK_EQ(m.time_mark().slot, 11);
}

MODEL_TEST(block_all_channels_dump_into_full_ring) {
  Block b;
  b.set_frame0_cycle(kFrame0);
  b.dump_ring.configure(10, true);
  for (int c = 0; c < kNumChannels; ++c) {
    Descriptor d = fast_descriptor(true, 200);
    d.start.band = c % 2;
    b.set_descriptor(c, d);
    CHECK(b.go(c, read_cycle(c, 10)) == Block::GoResult::kStarted);
  }
  uint64_t first = 200u + (1023 - 400) * 4 - 1;
  run_frames(b, 0, first + 1);
  CHECK_EQ(b.dumps.size(), size_t(kNumChannels));
  for (size_t k = 0; k < b.dumps.size(); ++k) {
    CHECK_EQ(b.dumps[k].count, first);
    CHECK_EQ(int(b.dumps[k].channel), int(k));
    CHECK(b.dumps[k].corr == b.dumps[k % 2].corr);
  }
  CHECK(b.dumps[0].corr != b.dumps[1].corr);
  CHECK_EQ(b.dump_ring_written.size(), size_t(9));
  CHECK_EQ(b.dump_ring.drops(), uint32_t(kNumChannels - 9));
  run_frames(b, first + 1, first + 101);
  CHECK_EQ(b.latencies.size(), size_t(kNumChannels));
  for (const LatencyEvent& e : b.latencies) CHECK_EQ(e.cycles(), 1200u);
}

MODEL_TEST(time_base_count_start) {
  // Frame 0 counts from a preset five frames before the carry into bit 32
  constexpr uint64_t kStart = (1ull << 32) - 5;
  TimeBase t;
  t.set_count_start(kStart);
  t.enable(0);
  std::array<RawSample, kNumBands> raw{};
  std::vector<TimeBase::Frame> frames;
  for (uint64_t cycle = 0; cycle < 12 * 10 + 20; ++cycle) {
    std::array<bool, kNumBands> valid{};
    valid[0] = valid[1] = cycle >= 7 && (cycle - 7) % 12 == 0;
    TimeBase::Frame f;
    if (t.cycle(cycle, valid, raw, &f)) frames.push_back(f);
  }
  CHECK(frames.size() >= 9);
  for (size_t k = 0; k < frames.size(); ++k) CHECK_EQ(frames[k].count, kStart + k);
  CHECK_EQ(t.frame_of(7 + 12 * 5), 1ull << 32);
  CHECK_EQ(t.read_stage_cycle(kStart + 2, 11), 7u + 24 + 24 + 11);
  CHECK_EQ(t.first_frame_at_or_after(7 + 24 + 11, 11), kStart);
  CHECK_EQ(t.first_frame_at_or_after(7 + 24 + 11 + 12 * 5, 11), 1ull << 32);

  // Epoch terms below the first count are found past the carry, and a stop names a count
  TimeBase e;
  e.set_count_start(kStart);
  e.set_frame0_cycle(kFrame0);
  e.set_epoch_sequence(kStart - 400000 + 12, 400000);
  e.write_epoch_enable(kFrame0 + 12 * 2 + 1, true);
  CHECK(!e.is_epoch(kStart - 400000 + 12));
  CHECK(e.is_epoch(kStart + 12));
  e.write_epoch_enable(kFrame0 + 12 * 400012 + 1, false);
  CHECK(e.is_epoch(kStart + 400012));
  CHECK(!e.is_epoch(kStart + 800012));

  // PPS edge of count 2^32 + 20, and a time mark in frame 2^32 - 1
  Block b;
  b.set_count_start(kStart);
  b.set_frame0_cycle(kFrame0);
  uint64_t pps_start = (1ull << 32) + 20;
  CHECK(b.apb_write(101, 0x120, uint32_t(pps_start)));
  CHECK(b.apb_write(101, 0x124, uint32_t(pps_start >> 32)));
  CHECK(b.apb_write(101, 0x128, 50));
  CHECK(b.apb_write(101, 0x12C, 30));
  CHECK(b.apb_write(101, 0x130, (5u << 8) | 1));
  uint64_t edge = kFrame0 + 12 * 25 + 5 + 1;
  CHECK(!b.time_base().pps_high(edge - 1));
  CHECK(b.time_base().pps_high(edge));
  CHECK(!b.time_base().pps_high(edge + 30));
  CHECK(b.time_base().pps_high(edge + 12 * 50));
  TimeBase m;
  m.set_count_start(kStart);
  m.set_frame0_cycle(kFrame0);
  m.time_mark_edge(kFrame0 + 12 * 4 + 11);
  CHECK_EQ(m.time_mark().frame, (1ull << 32) - 1);
}
