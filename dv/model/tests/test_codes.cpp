// Code generator tests

#include "model_test.h"
#include "olt_model.h"

using namespace olt_model;

namespace {

int first_ten_octal(const std::vector<uint8_t>& code) {
  int v = 0;
  for (int k = 0; k < 10; ++k) v = (v << 1) | code[k];
  return v;
}

// Textbook G1/G2 generator with stage arrays and the phase selector
std::vector<uint8_t> ca_by_phase_selector(int tap_a, int tap_b) {
  int g1[11], g2[11];
  for (int k = 1; k <= 10; ++k) g1[k] = g2[k] = 1;
  std::vector<uint8_t> code(1023);
  for (int n = 0; n < 1023; ++n) {
    code[n] = static_cast<uint8_t>(g1[10] ^ g2[tap_a] ^ g2[tap_b]);
    int f1 = g1[3] ^ g1[10];
    int f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
    for (int k = 10; k > 1; --k) {
      g1[k] = g1[k - 1];
      g2[k] = g2[k - 1];
    }
    g1[1] = f1;
    g2[1] = f2;
  }
  return code;
}

// L5 XA with stage arrays, reset to all ones at chip 8190
std::vector<uint8_t> l5_xa(int length) {
  int s[14];
  for (int k = 1; k <= 13; ++k) s[k] = 1;
  std::vector<uint8_t> out(length);
  for (int n = 0; n < length; ++n) {
    if (n == 8190) {
      for (int k = 1; k <= 13; ++k) s[k] = 1;
    }
    out[n] = static_cast<uint8_t>(s[13]);
    int f = s[9] ^ s[10] ^ s[12] ^ s[13];
    for (int k = 13; k > 1; --k) s[k] = s[k - 1];
    s[1] = f;
  }
  return out;
}

// N-stage LFSR chips with stage arrays on the low N bits, from the state of chip `first`
std::vector<uint8_t> lfsr_reference(const LfsrConfig& cfg, int code_len, int first, int count) {
  int n = cfg.stages;
  std::vector<int> stage(n), taps(n), init(n);
  for (int k = 0; k < n; ++k) {
    stage[k] = (cfg.state >> k) & 1;
    taps[k] = (cfg.taps >> k) & 1;
    init[k] = (cfg.init >> k) & 1;
  }
  std::vector<uint8_t> out(count);
  int chip = first;
  for (int m = 0; m < count; ++m) {
    out[m] = static_cast<uint8_t>(stage[n - 1]);
    int f = 0;
    for (int k = 0; k < n; ++k) f ^= stage[k] & taps[k];
    for (int k = n - 1; k > 0; --k) stage[k] = stage[k - 1];
    stage[0] = f;
    chip = (chip + 1) % code_len;
    if (chip == 0 || (cfg.reset_chip != 0 && chip == cfg.reset_chip)) stage = init;
  }
  return out;
}

// Newest history chip after each chip advance, for `count` chips past the start's 21-chip lead
std::vector<uint8_t> channel_chips(const Descriptor& d, const CodeMemory* memory, int count) {
  Channel ch(0, memory);
  ch.start(d, 0);
  ch.step(0, Sample(), false);
  std::vector<uint8_t> out;
  for (int off = -21; off <= 21; ++off) out.push_back(static_cast<uint8_t>(ch.history_chip(off)));
  int chip = ch.chip();
  for (uint64_t n = 1; int(out.size()) < count; ++n) {
    ch.step(n, Sample(), false);
    if (ch.chip() != chip) out.push_back(static_cast<uint8_t>(ch.history_chip(21)));
    chip = ch.chip();
  }
  return out;
}

}  // namespace

MODEL_TEST(ca_first_chips_octal) {
  static const int kOctal[32] = {01440, 01620, 01710, 01744, 01133, 01455, 01131, 01454, 01626, 01504, 01642,
                                 01750, 01764, 01772, 01775, 01776, 01156, 01467, 01633, 01715, 01746, 01763,
                                 01063, 01706, 01743, 01761, 01770, 01774, 01127, 01453, 01625, 01712};
  CHECK_EQ(first_ten_octal(ca_code(1)), 01440);
  CHECK_EQ(first_ten_octal(ca_code(2)), 01620);
  for (int prn = 1; prn <= 32; ++prn) CHECK_EQ(first_ten_octal(ca_code(prn)), kOctal[prn - 1]);
}

MODEL_TEST(ca_matches_phase_selector) {
  CHECK(ca_code(1) == ca_by_phase_selector(2, 6));
  CHECK(ca_code(2) == ca_by_phase_selector(3, 7));
  CHECK(ca_code(5) == ca_by_phase_selector(1, 9));
}

MODEL_TEST(ca_gold_correlation_values) {
  std::vector<uint8_t> a = ca_code(1);
  std::vector<uint8_t> b = ca_code(7);
  int peak = 0;
  for (int lag = 0; lag < kCaLength; ++lag) {
    int auto_sum = 0;
    int cross_sum = 0;
    for (int k = 0; k < kCaLength; ++k) {
      int x = a[k] ? -1 : 1;
      auto_sum += x * (a[(k + lag) % kCaLength] ? -1 : 1);
      cross_sum += x * (b[(k + lag) % kCaLength] ? -1 : 1);
    }
    if (lag == 0) {
      peak = auto_sum;
    } else {
      CHECK(auto_sum == -1 || auto_sum == 63 || auto_sum == -65);
    }
    CHECK(cross_sum == -1 || cross_sum == 63 || cross_sum == -65);
  }
  CHECK_EQ(peak, 1023);
}

MODEL_TEST(ca_states_at_chip) {
  std::vector<uint8_t> code = ca_code(17);
  for (int chip : {0, 1, 21, 500, 1001, 1022}) {
    CaStates st = ca_states_at(17, chip);
    CHECK_EQ(int(lfsr_output(st.g1, 10) ^ lfsr_output(st.g2, 10)), int(code[chip]));
  }
  CHECK_EQ(ca_states_at(3, 0).g1, 0x3FF);
  CHECK_EQ(ca_states_at(3, 1023).g2, ca_states_at(3, 0).g2);
  std::array<LfsrConfig, 2> cfg = ca_lfsr_config(4, 10);
  CaStates pre = ca_states_at(4, 10 - 21 + 1023);
  CHECK_EQ(cfg[0].state, pre.g1);
  CHECK_EQ(cfg[1].state, pre.g2);
}

MODEL_TEST(lfsr_short_cycle_l5_xa) {
  LfsrConfig xa;
  xa.taps = 0x1B00;
  xa.stages = 13;
  xa.init = 0x1FFF;
  xa.reset_chip = 8190;
  CHECK_EQ(lfsr_state_at(xa, 10230, 8190), 0x1FFF);
  CHECK(lfsr_step(lfsr_state_at(xa, 10230, 8189), xa.taps, 13) != 0x1FFF);
  CHECK_EQ(lfsr_state_at(xa, 10230, 8191), lfsr_state_at(xa, 10230, 1));

  // Run a channel over the reset chip and the code epoch
  std::vector<uint8_t> expect = l5_xa(10230);
  Descriptor d;
  d.start.code_len = 10230;
  d.start.lfsr[0] = xa;
  d.start.lfsr[1].stages = 1;
  d.start.start_chip = 8185;
  d.start.lfsr[0].state = lfsr_state_at(xa, 10230, 8185 - 21);
  d.update.code_rate = 0x40000000u;
  d.update.int_len = 1;
  d.update.spacing = 1;
  Channel ch(0);
  ch.start(d, 10);
  Sample zero;
  ch.step(10, zero, false);
  for (int off = -21; off <= 21; ++off) CHECK_EQ(ch.history_chip(off), int(expect[8185 + off]));

  // Advance to chip 10225 and check across the wrap into chip 0
  for (uint64_t n = 11; ch.chip() != 10225; ++n) ch.step(n, zero, false);
  for (int off = -21; off <= 21; ++off) CHECK_EQ(ch.history_chip(off), int(expect[(10225 + off) % 10230]));
}

MODEL_TEST(memory_code_and_secondary) {
  CodeMemory mem;
  std::vector<uint8_t> primary = SignalGenerator::memory_code(9, 4092);
  std::vector<uint8_t> secondary = {1, 0, 1, 1};
  mem.load_primary(3, primary);
  mem.load_secondary(2, secondary);
  for (int k : {0, 31, 32, 1000, 4091}) CHECK_EQ(mem.primary_chip(3, k), int(primary[k]));
  CHECK_EQ(mem.read(320 * 3) & 1u, uint32_t(primary[0]));
  CHECK_EQ(mem.secondary_bit(2, 2), 1);
  CHECK_EQ(mem.read(15360 + 64) & 0xFu, 0xDu);

  // Channel history spans the code epoch into the next secondary bit
  Descriptor d;
  d.start.code_memory = true;
  d.start.mem_slot = 3;
  d.start.sec_slot = 2;
  d.start.code_len = 4092;
  d.start.sec_len = 4;
  d.start.start_chip = 5;
  d.start.start_sec = 1;
  d.update.code_rate = 0x10000000u;
  d.update.int_len = 1;
  d.update.spacing = 1;
  Channel ch(0, &mem);
  ch.start(d, 0);
  ch.step(0, Sample(), false);
  for (int off = -21; off <= 21; ++off) {
    int k = 5 + off;
    int period = k < 0 ? 0 : 1;
    int chip = (k + 4092) % 4092;
    CHECK_EQ(ch.history_chip(off), int(primary[chip] ^ secondary[period]));
  }
}

MODEL_TEST(handoff_descriptor_propagates_phase) {
  GeneratorConfig cfg;
  cfg.noise = false;
  SatelliteConfig sat;
  sat.id = 11;
  sat.doppler_hz = -1500;
  SignalGenerator gen(cfg);
  gen.add_satellite(sat);

  // Put the signal at 100.5 chips on the capture's first sample
  uint64_t capture = 1000;
  double rate_chips = gen.chip_rate_hz(0) / kSampleRate;
  SatelliteConfig shifted = sat;
  shifted.code_phase_chips = 100.5 - capture * rate_chips;
  while (shifted.code_phase_chips < 0) shifted.code_phase_chips += kCaLength;
  SignalGenerator truth(cfg);
  truth.add_satellite(shifted);

  HandoffInput in;
  in.search.code_len = kCaLength;
  in.search.lfsr = ca_lfsr_config(11, 0);
  in.p = 2 * kCaLength - 201;
  in.u = 0;
  in.compute_count = 50000;
  in.capture_count = capture;
  in.capture_frac = 0;
  in.code_rate = truth.code_rate_word(0);
  in.carr_rate = truth.carrier_rate_word(0);
  in.update.int_len = 1;
  in.update.spacing = 20;
  Descriptor d = handoff_descriptor(in);
  CHECK_EQ(d.start.start_count, 54096u);
  CHECK(d.start.start_at_count);
  SignalGenerator::CodePhase at = truth.code_phase(0, 54096);
  double got = d.start.start_chip + d.start.start_frac / 4294967296.0;
  CHECK_NEAR(got, at.chip + at.fraction, 1e-4);
  CaStates st = ca_states_at(11, d.start.start_chip - 21);
  CHECK_EQ(d.start.lfsr[0].state, st.g1);
  CHECK_EQ(d.start.lfsr[1].state, st.g2);
  CHECK(d.update.load_carr && d.update.load_code);
  CHECK_EQ(d.update.code_rate, in.code_rate);

  // Frequency index u moves the rates by half steps
  in.u = -3;
  in.code_step = 10;
  in.carr_step = 1000;
  Descriptor e = handoff_descriptor(in);
  CHECK_EQ(e.update.code_rate, in.code_rate - 15);
  CHECK_EQ(e.update.carr_rate, static_cast<int32_t>(in.carr_rate - 1500));
}

MODEL_TEST(secondary_index_wraps) {
  CodeMemory mem;
  std::vector<uint8_t> secondary(1024);
  for (int j = 0; j < 1024; ++j) secondary[j] = static_cast<uint8_t>((j * 7 + j / 3) & 1);
  mem.load_secondary(5, secondary);
  mem.load_primary(0, std::vector<uint8_t>(5, 0));

  // A five-chip code: the pre-roll reaches back five periods from index 0
  Descriptor d;
  d.start.code_memory = true;
  d.start.code_len = 5;
  d.start.sec_slot = 5;
  d.start.sec_len = 4;
  d.start.start_chip = 2;
  d.start.start_sec = 0;
  d.update.code_rate = 0x80000000u;
  d.update.int_len = 1;
  d.update.spacing = 1;
  Channel ch(0, &mem);
  ch.start(d, 0);
  ch.step(0, Sample(), false);
  for (int off = -21; off <= 21; ++off) {
    int position = 2 + off;
    int period = position >= 0 ? position / 5 : -((4 - position) / 5);
    int index = ((period % 4) + 4) % 4;
    CHECK_EQ(ch.history_chip(off), int(secondary[index]));
  }

  // START_SEC at or above SEC_LEN counts to 1,023, then wraps
  d.start.start_sec = 1022;
  d.start.start_chip = 4;
  Channel high(0, &mem);
  high.start(d, 0);
  std::vector<int> seen;
  for (uint64_t n = 0; seen.size() < 4; ++n) {
    if (high.step(n, Sample(), false).dumped) seen.push_back(high.sec_index());
  }
  CHECK((seen == std::vector<int>{1023, 0, 1, 2}));

  // No secondary code: free-running over 1,024
  d.start.sec_len = 0;
  d.start.start_sec = 1023;
  Channel free_running(0, &mem);
  free_running.start(d, 0);
  for (uint64_t n = 0; n < 2; ++n) free_running.step(n, Sample(), false);
  CHECK_EQ(free_running.sec_index(), 0);
}

MODEL_TEST(lfsr_bits_above_stages) {
  // Two stages hold state 1 and taps 2 of 0x24A9 and 0x1292, so the chips alternate from 0
  CHECK_EQ(int(lfsr_step(0x24A9, 0x1292, 2)), 2);
  CHECK_EQ(int(lfsr_step(0x0002, 0x1292, 2)), 1);
  CHECK_EQ(int(lfsr_step(0x3FFF, 0x3FFF, 14)), 0x3FFE);
  std::mt19937 rng(5);
  for (int trial = 0; trial < 2000; ++trial) {
    int n = 1 + trial % 14;
    uint16_t mask = static_cast<uint16_t>((1u << n) - 1);
    uint16_t state = static_cast<uint16_t>(rng() & 0x3FFF);
    uint16_t taps = static_cast<uint16_t>(rng() & 0x3FFF);
    CHECK_EQ(lfsr_step(state, taps, n), lfsr_step(state & mask, taps & mask, n));
  }

  // Start with the state fields 21 chips before chip 50 of L 100
  Descriptor d;
  d.start.code_len = 100;
  d.start.lfsr[0] = LfsrConfig{0x1292, 2, 0x0003, 0, 0x24A9};
  d.start.start_chip = 50;
  d.update.code_rate = 0x33333333u;
  d.update.int_len = 1;
  d.update.spacing = 3;
  std::vector<uint8_t> chips = channel_chips(d, nullptr, 120);
  for (int k = 0; k < 71; ++k) CHECK_EQ(int(chips[k]), k % 2);
  // INIT 3 at chip 0 stays at 3, so every later chip is 1
  for (int k = 71; k < 120; ++k) CHECK_EQ(int(chips[k]), 1);

  // Upper bits of taps, INIT and state on both LFSRs through chip 0 and RESET_CHIP
  Descriptor e;
  e.start.code_len = 60;
  e.start.start_chip = 50;
  e.start.lfsr[0] = LfsrConfig{0x1252, 5, 0x005F, 37, 0};
  e.start.lfsr[1] = LfsrConfig{0x3009, 4, 0x3205, 0, 0};
  e.update.code_rate = 0x80000000u;
  e.update.int_len = 1;
  e.update.spacing = 1;
  std::vector<uint8_t> want(200, 0);
  for (int k = 0; k < 2; ++k) {
    LfsrConfig low = e.start.lfsr[k];
    uint16_t mask = static_cast<uint16_t>((1u << low.stages) - 1);
    low.taps &= mask;
    low.init &= mask;
    low.state = lfsr_state_at(low, 60, 29);
    e.start.lfsr[k].state = static_cast<uint16_t>(low.state | (0x3FFF & ~mask & (k ? 0x2A50 : 0x15A0)));
    std::vector<uint8_t> part = lfsr_reference(low, 60, 29, 200);
    for (int m = 0; m < 200; ++m) want[m] ^= part[m];
  }
  CHECK(channel_chips(e, nullptr, 200) == want);
}

MODEL_TEST(lfsr_zero_stages_output_zero) {
  CHECK_EQ(lfsr_output(0x3FFF, 0), 0);
  CHECK_EQ(lfsr_output(0x7FFF, 15), 0);
  CHECK_EQ(int(lfsr_step(0x3FFF, 0x3FFF, 0)), 0);

  // LFSR 2 with 0 or 15 stages leaves LFSR 1's code
  Descriptor d;
  d.start.code_len = 31;
  d.start.start_chip = 10;
  d.start.lfsr[0] = LfsrConfig{0x12, 5, 0x1F, 0, 0};
  d.start.lfsr[0].state = lfsr_state_at(d.start.lfsr[0], 31, 20);
  d.update.code_rate = 0x80000000u;
  d.update.int_len = 1;
  d.update.spacing = 1;
  std::vector<uint8_t> want = lfsr_reference(d.start.lfsr[0], 31, 20, 100);
  for (int stages : {0, 15}) {
    d.start.lfsr[1] = LfsrConfig{0x3FFF, static_cast<uint8_t>(stages), 0x3FFF, 0, 0x3FFF};
    CHECK(channel_chips(d, nullptr, 100) == want);
  }
}

MODEL_TEST(secondary_high_start_words) {
  CodeMemory mem;
  std::mt19937 rng(12);
  std::vector<uint8_t> secondary(1024);
  for (auto& bit : secondary) bit = static_cast<uint8_t>(rng() & 1);
  mem.load_secondary(7, secondary);
  mem.load_primary(0, std::vector<uint8_t>(5, 0));

  // Indices from START_SEC through 1,023 and 0 to SEC_LEN - 1, each from its own word
  const std::vector<std::pair<int, int>> cases = {{15, 689}, {40, 900}, {40, 40}};
  for (const auto& [length, first] : cases) {
    // Index of each code period, counted from the start's period, with ten earlier periods
    constexpr int kBefore = 10;
    std::vector<int> index_of(kBefore + 1200);
    index_of[kBefore] = first;
    for (int p = kBefore + 1; p < int(index_of.size()); ++p) {
      int next = index_of[p - 1] + 1;
      index_of[p] = next == length || next == 1024 ? 0 : next;
    }
    for (int p = kBefore - 1; p >= 0; --p) index_of[p] = index_of[p + 1] > 0 ? index_of[p + 1] - 1 : length - 1;

    Descriptor d;
    d.start.code_memory = true;
    d.start.code_len = 5;
    d.start.sec_slot = 7;
    d.start.sec_len = static_cast<uint16_t>(length);
    d.start.start_sec = static_cast<uint16_t>(first);
    d.update.code_rate = 0x80000000u;
    d.update.int_len = 4;
    d.update.spacing = 1;
    Channel ch(0, &mem);
    ch.start(d, 0);
    int periods = 0;
    int chip = d.start.start_chip;
    for (uint64_t n = 0; periods < 1024 - first + 2 * length; ++n) {
      ch.step(n, Sample(), false);
      if (ch.chip() < chip) periods++;
      chip = ch.chip();
      CHECK_EQ(ch.sec_index(), index_of[kBefore + periods]);
      for (int off = -21; off <= 21; off += 3) {
        int position = chip + off;
        int back = position >= 0 ? position / 5 : -((4 - position) / 5);
        CHECK_EQ(ch.history_chip(off), int(secondary[index_of[kBefore + periods + back]]));
      }
    }
  }
}
