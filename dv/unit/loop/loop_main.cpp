// Loop engine unit tests

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "loop_bench.h"
#include "verilated.h"

using olt_model::Dump;
using olt_model::LoopConfig;
using loop_tb::Bench;

namespace loop_tb {
int run_pll_target(uint64_t seed);
}

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr uint64_t kWatchdog = 200000;

int failures = 0;

void check(bool ok, const char* what) {
  if (!ok) {
    std::printf("  FAIL: %s\n", what);
    failures++;
  }
}

// Gains of a 15 Hz third-order PLL, a 2 Hz FLL and a 1 Hz DLL at 1 ms
LoopConfig tracking_config() {
  LoopConfig c;
  c.pll_k1 = (3 << 12) | 2464;
  c.pll_k2 = (10 << 12) | 2763;
  c.pll_k3 = (8 << 12) | 3074;
  c.fll_k1 = (6 << 12) | 2289;
  c.fll_k2 = (7 << 12) | 3127;
  c.dll_k1 = (5 << 12) | 2293;
  c.dll_k2 = (15 << 12) | 3140;
  c.aid_ratio = 2723;
  c.pli_thresh = 4096;
  c.fli_thresh = 4096;
  c.cn0_on = 35 * 256;
  c.cn0_off = 30 * 256;
  c.cn0_window = 16;
  c.lock_count = 4;
  return c;
}

// A dump from a signal at a phase with Gaussian noise
Dump signal_dump(int channel, uint64_t count, double amplitude, double phase, double sigma, std::mt19937_64& rng) {
  std::normal_distribution<double> noise(0.0, sigma);
  Dump d;
  d.channel = channel;
  d.count = count;
  const double shape[5] = {0.0, 0.5, 1.0, 0.5, 0.0};
  for (int t = 0; t < 5; t++) {
    double i = amplitude * shape[t] * std::cos(2 * kPi * phase) + noise(rng);
    double q = amplitude * shape[t] * std::sin(2 * kPi * phase) + noise(rng);
    d.corr[t][0] = int32_t(std::lround(std::max(-8388608.0, std::min(8388607.0, i))));
    d.corr[t][1] = int32_t(std::lround(std::max(-8388608.0, std::min(8388607.0, q))));
  }
  d.carr_rate = 0x0C000000;
  d.code_rate = 0x06BE2F13;
  d.int_len = 1;
  d.loop = tracking_config();
  return d;
}

void report(Bench& b, const char* name) {
  std::printf("  %s: %lu updates compared, %lu mismatches, max latency %lu cycles\n", name,
              (unsigned long)b.compared, (unsigned long)b.mismatches, (unsigned long)b.max_latency);
  std::printf("  %s: %lu configuration writes, %lu overwrites after accept, %lu commits sent, %lu reported\n",
              name, (unsigned long)b.cfg_writes, (unsigned long)b.scribbles, (unsigned long)b.commits_sent,
              (unsigned long)b.commits_seen);
  check(b.mismatches == 0, "updates and records match the model");
  check(b.commits_seen == b.commits_sent, "every commit dump reported once on commit_taken_o");
}

// Run one channel through a list of dumps, one at a time
void run_sequence(Bench& b, const std::vector<Dump>& dumps) {
  for (const Dump& d : dumps) {
    b.push(d);
    check(b.drain(kWatchdog), "dump answered before the watchdog");
  }
}

void test_tracking() {
  std::printf("test tracking: one channel, signal and noise\n");
  Bench b("tracking");
  b.reset();
  std::mt19937_64 rng(1);
  std::vector<Dump> dumps;
  for (int k = 0; k < 300; k++) {
    double phase = 0.01 * std::sin(0.1 * k);
    dumps.push_back(signal_dump(5, 1000 + k, 20000, phase, 300, rng));
  }
  run_sequence(b, dumps);
  const auto& last = b.results.back();
  check(last.update.lock.phase && last.update.lock.code, "strong signal reaches phase and code lock");
  std::printf("  last C/N0 %.2f dB-Hz, locks %d%d%d\n", last.update.cn0 / 256.0, last.update.lock.phase,
              last.update.lock.freq, last.update.lock.code);
  report(b, "tracking");
}

void test_zero_power() {
  std::printf("test zero_power: blanked integration in mid-track\n");
  Bench b("zero_power");
  b.reset();
  std::mt19937_64 rng(2);
  std::vector<Dump> dumps;
  for (int k = 0; k < 40; k++) dumps.push_back(signal_dump(7, k, 20000, 0.05, 200, rng));
  Dump zero = dumps.back();
  zero.count = 40;
  for (auto& tap : zero.corr) tap = {0, 0};
  zero.carr_rate = 0x0C001234;
  zero.code_rate = 0x06BE0001;
  dumps.push_back(zero);
  for (int k = 41; k < 50; k++) dumps.push_back(signal_dump(7, k, 20000, 0.05, 200, rng));
  run_sequence(b, dumps);
  const auto& r = b.results[40];
  check(r.record.zero_power, "zero-power bit set");
  check(r.record.phase_disc == 0 && r.record.freq_disc == 0 && r.record.code_disc == 0, "discriminators zero");
  check(!r.update.carr_apply && !r.update.code_apply, "apply bits clear");
  check(r.update.carr_rate == zero.carr_rate && r.update.code_rate == zero.code_rate, "rates are the dump's");
  check(!r.update.lock.phase && !r.update.lock.freq && !r.update.lock.code, "lock dropped");
  check(r.update.cn0 == b.results[39].update.cn0, "C/N0 held");
  report(b, "zero_power");
}

void test_firmware() {
  std::printf("test firmware: carrier, code and both loops in firmware, then back\n");
  Bench b("firmware");
  b.reset();
  std::mt19937_64 rng(3);
  std::vector<Dump> dumps;
  for (int k = 0; k < 120; k++) {
    Dump d = signal_dump(11, k, 15000, 0.02 * std::sin(k * 0.1), 250, rng);
    d.carr_mode = (k >= 20 && k < 60) || (k >= 80 && k < 100);
    d.code_mode = (k >= 40 && k < 100);
    d.carr_rate = 0x0C000000 + k * 1000;
    d.code_rate = 0x06BE2F13 + k * 10;
    dumps.push_back(d);
  }
  run_sequence(b, dumps);
  for (int k = 0; k < 120; k++) {
    const auto& r = b.results[k];
    const Dump& d = dumps[k];
    if (d.carr_mode) check(!r.update.carr_apply && r.update.carr_rate == d.carr_rate, "firmware carrier passes the dump's rate");
    if (d.code_mode) check(!r.update.code_apply && r.update.code_rate == d.code_rate, "firmware code passes the dump's rate");
    if (!d.carr_mode) check(r.update.carr_apply, "hardware carrier applies");
    if (!d.code_mode) check(r.update.code_apply, "hardware code applies");
  }
  check(b.results[30].record.phase_disc != 0 || b.results[31].record.phase_disc != 0,
        "discriminators reported in firmware mode");
  report(b, "firmware");
}

void test_generation() {
  std::printf("test generation: carrier and code generation changes reseed\n");
  Bench b("generation");
  b.reset();
  std::mt19937_64 rng(4);
  std::vector<Dump> dumps;
  for (int k = 0; k < 90; k++) {
    Dump d = signal_dump(20, k, 18000, 0.03, 200, rng);
    d.carr_gen = k < 30 ? 1 : 2;
    d.code_gen = k < 60 ? 5 : 6;
    d.carr_rate = k < 30 ? 0x0C000000 : 0x0B000000;
    d.code_rate = k < 60 ? 0x06BE2F13 : 0x06BE0000;
    dumps.push_back(d);
  }
  run_sequence(b, dumps);
  check(!b.results[30].update.lock.phase && !b.results[30].update.lock.code, "reseed clears lock");
  check(b.results[30].update.cn0 == 0, "reseed clears C/N0");
  check(std::abs(int64_t(b.results[30].update.carr_rate) - 0x0B000000) < 4096, "carrier reseeded from the dump");
  check(b.results[60].update.cn0 == 0, "code reseed clears C/N0");
  check(std::abs(int64_t(b.results[60].update.code_rate) - 0x06BE0000) < 65536, "code reseeded from the dump");
  report(b, "generation");
}

void test_int_len() {
  std::printf("test int_len: integration length change keeps reported values\n");
  Bench b("int_len");
  b.reset();
  std::mt19937_64 rng(5);
  std::vector<Dump> dumps;
  for (int k = 0; k < 80; k++) {
    Dump d = signal_dump(33, k, 20000, 0.01, 200, rng);
    d.int_len = k < 40 ? 1 : 4;
    dumps.push_back(d);
  }
  run_sequence(b, dumps);
  check(b.results[40].update.cn0 == b.results[39].update.cn0, "C/N0 kept at the first dump of the new length");
  check(b.results[40].update.lock.code == b.results[39].update.lock.code, "code lock kept");
  check(b.results[40].record.freq_disc == 0, "FLL history cleared");
  report(b, "int_len");
}

void test_integration_time() {
  std::printf("test integration_time: CODE_MS x INT_LEN drives the FD scale and the change rule\n");
  Bench b("integration_time");
  b.reset();
  std::mt19937_64 rng(12);
  std::vector<Dump> dumps;
  for (int k = 0; k < 120; k++) {
    // A phase step of 0.002 cycle per dump, 131 units of 2^-16 cycle
    Dump d = signal_dump(34, k, 2000000, 0.002 * k, 10, rng);
    d.int_len = k < 40 ? 4 : k < 80 ? 1 : 4;
    d.code_ms = k < 40 ? 0 : k < 80 ? 4 : 2;
    dumps.push_back(d);
  }
  run_sequence(b, dumps);
  std::printf("  FD %d at 4 x 1 ms, %d at 1 x 4 ms, %d at 4 x 2 ms\n", b.results[30].record.freq_disc,
              b.results[60].record.freq_disc, b.results[100].record.freq_disc);
  check(b.results[40].record.freq_disc != 0, "FLL history kept when 4 x 1 ms becomes 1 x 4 ms");
  check(b.results[80].record.freq_disc == 0, "FLL history cleared when the time becomes 8 ms");
  check(b.results[80].update.cn0 == b.results[79].update.cn0, "C/N0 kept at the first dump of the new time");
  check(std::abs(b.results[60].record.freq_disc - 33) <= 2, "FD per ms at 4 ms");
  check(std::abs(b.results[100].record.freq_disc - 16) <= 2, "FD per ms at 8 ms");
  report(b, "integration_time");
}

void test_fli_thresh() {
  std::printf("test fli_thresh: frequency lock follows FLI_THRESH, not PLI_THRESH\n");
  Bench b("fli_thresh");
  b.reset();
  std::mt19937_64 rng(13);
  std::vector<Dump> dumps;
  for (int k = 0; k < 100; k++) {
    // FD near 131 per dump, inside PLI_THRESH and, from dump 50 on, inside FLI_THRESH
    Dump d = signal_dump(35, k, 2000000, 0.002 * k, 10, rng);
    d.loop.pli_thresh = 4096;
    d.loop.fli_thresh = k < 50 ? 100 : 200;
    dumps.push_back(d);
  }
  run_sequence(b, dumps);
  bool early = false;
  for (int k = 0; k < 50; k++) early = early || b.results[k].update.lock.freq;
  check(!early, "no frequency lock with FD above FLI_THRESH");
  check(b.results[60].update.lock.freq, "frequency lock once FD is within FLI_THRESH");
  report(b, "fli_thresh");
}

void test_weak() {
  std::printf("test weak: weak dumps are normalized up to full CORDIC precision\n");
  Bench b("weak");
  b.reset();
  std::vector<Dump> dumps;
  const double amplitudes[4] = {40, 300, 3000, 5000000};
  for (int k = 0; k < 40; k++) {
    Dump d;
    d.channel = 36;
    d.count = k;
    double phase = 0.137 + 0.071 * k;
    double a = amplitudes[k % 4];
    for (int t = 0; t < 5; t++) {
      d.corr[t][0] = int32_t(std::lround(a * std::cos(2 * kPi * phase)));
      d.corr[t][1] = int32_t(std::lround(a * std::sin(2 * kPi * phase)));
    }
    d.int_len = 1;
    d.disc_four_quadrant = true;
    d.loop = tracking_config();
    dumps.push_back(d);
  }
  run_sequence(b, dumps);
  double worst = 0;
  for (int k = 0; k < 40; k++) {
    const Dump& d = dumps[k];
    double truth = std::atan2(double(d.corr[2][1]), double(d.corr[2][0])) / (2 * kPi) * 65536.0;
    double error = std::remainder(b.results[k].record.phase_disc - truth, 65536.0);
    worst = std::max(worst, std::fabs(error));
  }
  std::printf("  largest PD error %.2f LSB of 2^-16 cycle over amplitudes 40 to 5,000,000\n", worst);
  check(worst <= 5.0, "PD within the 5 LSB bound of normalized operands");
  report(b, "weak");
}

void test_return_to_hardware() {
  std::printf("test reseed: carrier returns from firmware with a new rate\n");
  Bench b("reseed");
  b.reset();
  std::mt19937_64 rng(6);
  std::vector<Dump> dumps;
  for (int k = 0; k < 60; k++) {
    Dump d = signal_dump(40, k, 20000, 0.0, 200, rng);
    d.carr_mode = (k >= 20 && k < 30);
    d.carr_rate = k < 20 ? 0x0C000000 : 0x0D000000;
    dumps.push_back(d);
  }
  run_sequence(b, dumps);
  check(std::abs(int64_t(b.results[30].update.carr_rate) - 0x0D000000) < 4096, "carrier reseeded on return");
  check(b.results[30].update.cn0 == 0 && !b.results[30].update.lock.phase, "lock and C/N0 cleared on return");
  report(b, "reseed");
}

// A random dump for channel c
Dump random_dump(int channel, uint64_t count, std::mt19937_64& rng, std::map<int, Dump>& last) {
  std::uniform_int_distribution<int> pick(0, 99);
  std::uniform_int_distribution<uint32_t> word;
  Dump d;
  auto it = last.find(channel);
  bool have = it != last.end();
  uint8_t carr_gen = 0;
  uint8_t code_gen = 0;
  if (have) {
    d = it->second;
    carr_gen = d.carr_gen;
    code_gen = d.code_gen;
  } else {
    d.loop.pll_k1 = word(rng);
    d.loop.pll_k2 = word(rng);
    d.loop.pll_k3 = word(rng);
    d.loop.fll_k1 = word(rng);
    d.loop.fll_k2 = word(rng);
    d.loop.dll_k1 = word(rng);
    d.loop.dll_k2 = word(rng);
    d.loop.aid_ratio = word(rng);
    d.loop.pli_thresh = word(rng) & 0x3FFF;
    d.loop.fli_thresh = word(rng) & 0x3FFF;
    d.loop.cn0_on = word(rng) & 0x3FFF;
    d.loop.cn0_off = word(rng) & 0x3FFF;
    d.loop.cn0_window = word(rng);
    d.loop.lock_count = word(rng) & 0xF;
    d.int_len = 1 + word(rng) % 20;
    d.disc_four_quadrant = word(rng) & 1;
    d.carr_rate = int32_t(word(rng));
    d.code_rate = word(rng) % 0x428F5C28u;
  }
  d.channel = channel;
  d.count = count;
  if (pick(rng) < 3) d.int_len = word(rng) % 32;
  if (pick(rng) < 3) d.code_ms = word(rng) % 21;
  if (pick(rng) < 2) d.loop.fli_thresh = word(rng) & 0x3FFF;
  // Keep CODE_MS x INT_LEN within what UPD_CTRL accepts whenever CODE_MS is above 1
  if (olt_model::integration_ms(d.int_len, d.code_ms) > 20 && d.code_ms > 1) {
    d.code_ms = d.int_len > 20 ? 0 : uint8_t(20 / std::max<int>(d.int_len, 1));
  }
  if (pick(rng) < 3) d.carr_gen = word(rng) & 0xF;
  if (pick(rng) < 3) d.code_gen = word(rng) & 0xF;
  // A start advances both generation counts, and its first dump carries the first bit
  d.first = !have || (d.carr_gen != carr_gen && d.code_gen != code_gen);
  if (pick(rng) < 5) d.carr_mode = !d.carr_mode;
  if (pick(rng) < 5) d.code_mode = !d.code_mode;
  if (pick(rng) < 2) d.loop.cn0_window = word(rng);
  if (pick(rng) < 2) d.loop.pll_k1 = word(rng);
  if (pick(rng) < 10) d.carr_rate = int32_t(word(rng));
  if (pick(rng) < 10) d.code_rate = word(rng);
  d.saturated = pick(rng) < 2;
  int kind = pick(rng);
  if (kind < 3) {
    for (auto& tap : d.corr) tap = {0, 0};
  } else if (kind < 20) {
    std::uniform_int_distribution<int32_t> full(-8388608, 8388607);
    for (auto& tap : d.corr) tap = {full(rng), full(rng)};
  } else if (kind < 30) {
    std::uniform_int_distribution<int32_t> tiny(-3, 3);
    for (auto& tap : d.corr) tap = {tiny(rng), tiny(rng)};
  } else {
    double amplitude = std::exp(std::uniform_real_distribution<double>(2, 15.5)(rng));
    double sigma = amplitude * std::exp(std::uniform_real_distribution<double>(-5, 1)(rng));
    double phase = std::uniform_real_distribution<double>(0, 1)(rng);
    Dump s = signal_dump(channel, count, amplitude, phase, sigma, rng);
    d.corr = s.corr;
  }
  last[channel] = d;
  return d;
}

void test_first_dump() {
  std::printf("test first_dump: the first dump after a start stays out of lock and C/N0\n");
  Bench b("first_dump");
  b.reset();
  std::mt19937_64 rng(14);
  constexpr int kDumps = 70;

  // Run the same dumps on two channels after different first dumps: a short one off phase on
  // channel 40 and a full one on channel 41
  std::vector<Dump> rest;
  for (int k = 1; k < kDumps; k++) rest.push_back(signal_dump(0, k, 20000, 0.01, 200, rng));
  std::vector<Dump> short_start{signal_dump(40, 0, 2500, 0.2, 200, rng)};
  std::vector<Dump> full_start{signal_dump(41, 0, 20000, 0.01, 200, rng)};
  short_start[0].first = true;
  full_start[0].first = true;
  for (Dump d : rest) {
    d.channel = 40;
    short_start.push_back(d);
    d.channel = 41;
    full_start.push_back(d);
  }
  run_sequence(b, short_start);
  run_sequence(b, full_start);

  // Compare lock, C/N0 and FD after the first dump across the two channels
  bool same = true;
  for (int k = 1; k < kDumps; k++) {
    const auto& x = b.results[k];
    const auto& y = b.results[kDumps + k];
    same = same && x.update.cn0 == y.update.cn0 && x.update.lock.phase == y.update.lock.phase &&
           x.update.lock.freq == y.update.lock.freq && x.update.lock.code == y.update.lock.code &&
           x.record.freq_disc == y.record.freq_disc;
  }
  const auto& head = b.results[0];
  std::printf("  C/N0 %.2f dB-Hz after %d dumps on both channels, first records %d%d\n",
              b.results[kDumps - 1].update.cn0 / 256.0, kDumps, head.record.first, b.results[kDumps].record.first);
  check(same, "lock, C/N0 and FD after the first dump do not depend on it");
  check(head.record.first && !b.results[1].record.first, "only the first record carries the first bit");
  check(head.update.cn0 == 0 && !head.update.lock.phase && !head.update.lock.freq && !head.update.lock.code,
        "first update reports no lock and no C/N0");
  check(b.results[1].record.freq_disc == 0, "the first dump leaves no FLL history");
  check(b.results[15].update.cn0 == 0 && b.results[16].update.cn0 != 0,
        "a 16-dump window closes on the 16th dump after the first");
  report(b, "first_dump");
}

void test_config() {
  std::printf("test config: configuration entries switched at commits and overwritten after accept\n");
  Bench b("config");
  b.reset();
  b.set_scribble(2);
  std::mt19937_64 rng(11);
  std::vector<LoopConfig> configs(4, tracking_config());
  configs[1].pll_k1 = (4 << 12) | 3001;
  configs[1].pli_thresh = 2048;
  configs[2].pll_k3 = (9 << 12) | 1500;
  configs[2].cn0_window = 4;
  configs[2].lock_count = 2;
  configs[3].dll_k1 = (6 << 12) | 1000;
  configs[3].aid_ratio = 1361;
  configs[3].cn0_on = 30 * 256;
  std::vector<Dump> dumps;
  for (int k = 0; k < 60; k++) {
    Dump d = signal_dump(9, k, 20000, 0.02 * std::sin(0.2 * k), 200, rng);
    d.loop = configs[(k / 10) % 4];
    dumps.push_back(d);
  }
  int commits = 0;
  for (int k = 0; k < 60; k++) {
    bool commit = (k % 10 == 9) && k + 1 < 60;
    commits += commit;
    // Offer the dump in a different grid phase each time, so that some wait for the accept
    b.idle(k % 8);
    b.push(dumps[k], commit);
    check(b.drain(kWatchdog), "dump answered before the watchdog");
  }
  check(b.commits_sent == uint64_t(commits) && b.commits_seen == uint64_t(commits), "five commits reported");
  check(b.scribbles == 60, "every entry overwritten after its accept");
  check(b.accepted[10].cfg_select != b.accepted[9].cfg_select, "the dump after a commit names the other entry");
  report(b, "config");
}

void test_random(uint64_t seed, int count) {
  std::printf("test random: seed %lu, %d dumps over 96 channels, back to back\n", (unsigned long)seed, count);
  Bench b("random");
  b.reset();
  b.set_rec_ready_rate(0.9, seed);
  // Overwrite each entry 8 cycles after its accept, which meets the next accept
  b.set_scribble(8);
  std::mt19937_64 rng(seed);
  std::mt19937_64 commit_rng(seed + 100);
  std::map<int, Dump> last;
  std::vector<int> order(96);
  for (int c = 0; c < 96; c++) order[c] = c;
  int sent = 0;
  uint64_t frame = 0;
  while (sent < count) {
    std::shuffle(order.begin(), order.end(), rng);
    for (int c : order) {
      if (sent >= count) break;
      Dump d = random_dump(c, frame, rng, last);
      b.push(d, commit_rng() % 20 == 0);
      sent++;
    }
    frame += 40000;
    check(b.drain(kWatchdog), "random round drained before the watchdog");
  }
  b.idle(2);
  long zero = 0, clamp = 0, cn0_full = 0, cn0_set = 0, phase_lock = 0, freq_lock = 0, code_lock = 0;
  for (const auto& r : b.results) {
    zero += r.record.zero_power;
    clamp += (r.record.code_disc == 16384 || r.record.code_disc == -16384);
    cn0_full += (r.update.cn0 == 65535);
    cn0_set += (r.update.cn0 != 0 && r.update.cn0 != 65535);
    phase_lock += r.update.lock.phase;
    freq_lock += r.update.lock.freq;
    code_lock += r.update.lock.code;
  }
  std::printf("  seen: %ld zero power, %ld clamped code discriminators, C/N0 %ld in range and %ld full scale,\n"
              "        locks %ld phase, %ld frequency, %ld code\n",
              zero, clamp, cn0_set, cn0_full, phase_lock, freq_lock, code_lock);
  check(zero && clamp && cn0_set && phase_lock && freq_lock && code_lock, "random run reaches every result class");
  report(b, "random");
  std::printf("  records offered while not ready: %lu, drop pulses: %lu\n", (unsigned long)b.records_not_ready,
              (unsigned long)b.drops_seen);
  check(b.records_not_ready == b.drops_seen, "every refused record counted by a drop pulse");
  uint32_t value = 0;
  bool err = true;
  check(b.csr(false, 0x700, 0, &value, &err), "LOOP_DROP_COUNT read answered");
  check(!err && value == b.records_not_ready, "LOOP_DROP_COUNT equals the refused records");
  std::printf("  LOOP_DROP_COUNT %u\n", value);
}

void test_throughput() {
  std::printf("test throughput: 96 dumps queued at once\n");
  Bench b("throughput");
  b.reset();
  b.idle(3);
  std::mt19937_64 rng(7);
  for (int c = 0; c < 96; c++) b.push(signal_dump(c, 0, 10000 + 50 * c, 0.01 * c, 300, rng));
  check(b.drain(kWatchdog), "all 96 answered");
  uint64_t first = b.accepted.front().accept_cycle;
  uint64_t last_update = b.results.back().cycle;
  uint64_t max_gap = 0;
  for (size_t k = 1; k < b.accepted.size(); k++)
    max_gap = std::max<uint64_t>(max_gap, b.accepted[k].accept_cycle - b.accepted[k - 1].accept_cycle);
  std::printf("  acceptance interval at most %lu cycles, latency at most %lu cycles\n", (unsigned long)max_gap,
              (unsigned long)b.max_latency);
  std::printf("  last update %lu cycles after the first acceptance (bound %d)\n",
              (unsigned long)(last_update - first), 95 * 8 + 150);
  check(max_gap <= 8, "a dump accepted every 8 cycles");
  check(b.max_latency <= 150, "latency at most 150 cycles");
  check(last_update - first <= 95 * 8 + 150, "96 dumps done within 95 x 8 + 150 cycles");
  report(b, "throughput");
}

void test_soft_reset() {
  std::printf("test soft_reset: tracking soft reset with dumps in flight\n");
  Bench b("soft_reset");
  b.reset();
  std::mt19937_64 rng(8);
  for (int c = 0; c < 20; c++) b.push(signal_dump(c, 0, 10000, 0.1, 300, rng));
  b.idle(100);
  size_t before = b.results.size();
  size_t taken = b.accepted.size();
  b.soft_reset();
  check(b.drain(kWatchdog), "queue drained after the reset");
  std::printf("  %zu dumps taken and %zu answered before the reset, %zu answered in all\n", taken, before,
              b.results.size());
  check(taken > before, "the reset met dumps in flight");
  check(b.results.size() == 20, "every dump is answered across the reset");
  for (size_t k = 0; k < b.results.size(); k++)
    check(b.results[k].update.channel == b.accepted[k].dump.channel, "answers follow the dumps in order");

  // Channels dumping after the clear start from a reseed, as the model does after its reset
  b.idle(1100);
  b.reference.reset();
  for (int c = 0; c < 20; c++) b.push(signal_dump(c, 1, 12000, -0.2, 300, rng));
  check(b.drain(kWatchdog), "queue drained after the clear");
  check(b.results.size() == 40, "every dump after the clear is answered");
  report(b, "soft_reset");
}

void test_hard_reset() {
  std::printf("test hard_reset: reset with dumps in flight, then a dump in the first cycle after\n");
  Bench b("hard_reset");
  b.reset();
  std::mt19937_64 rng(10);
  for (int c = 0; c < 10; c++) b.push(signal_dump(c, 0, 10000, 0.1, 300, rng));
  b.idle(60);
  size_t before = b.results.size();
  b.reset();
  uint64_t reset_cycle = b.cycle;
  size_t taken = b.accepted.size();
  for (int c = 0; c < 10; c++) b.push(signal_dump(c, 1, 10000, 0.1, 300, rng));
  check(b.drain(kWatchdog), "dumps after the reset answered");
  std::printf("  %zu answered before the reset, %zu taken and %zu answered after\n", before,
              b.accepted.size() - taken, b.results.size() - before);
  check(b.accepted[taken].accept_cycle - reset_cycle <= 8, "first dump taken within 8 cycles of the reset");
  check(b.results.size() - before == 10, "only the new dumps are answered");
  report(b, "hard_reset");
}

void test_registers() {
  std::printf("test registers: LOOP_DROP_COUNT and refused accesses\n");
  Bench b("registers");
  b.reset();
  uint32_t first = 1;
  bool first_err = true;
  check(b.csr(false, 0x700, 0, &first, &first_err) && !first_err && first == 0,
        "read in the first cycle after reset returns zero");
  b.set_rec_ready_rate(0.0);
  std::mt19937_64 rng(9);
  for (int c = 0; c < 5; c++) b.push(signal_dump(c, 0, 10000, 0.1, 300, rng));
  check(b.drain(kWatchdog), "dumps answered");
  uint32_t value = 0;
  bool err = false;
  check(b.csr(false, 0x700, 0, &value, &err) && !err && value == 5, "drop count reads 5");
  check(b.csr(true, 0x700, 7, &value, &err) && err, "write to LOOP_DROP_COUNT refused");
  check(b.csr(false, 0x704, 0, &value, &err) && err, "unmapped read refused");
  check(b.csr(false, 0x7FC, 0, &value, &err) && err, "last address of the range refused");
  check(b.csr(false, 0x700, 0, &value, &err) && !err && value == 5, "drop count unchanged by the refused write");
  check(b.drops_seen == 5, "five drop pulses");
  std::printf("  LOOP_DROP_COUNT %u, drop pulses %lu\n", value, (unsigned long)b.drops_seen);
  report(b, "registers");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "all";
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) test = argv[++i];
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
  }
  std::map<std::string, std::function<void()>> tests = {
      {"tracking", test_tracking},
      {"zero_power", test_zero_power},
      {"firmware", test_firmware},
      {"generation", test_generation},
      {"int_len", test_int_len},
      {"integration_time", test_integration_time},
      {"fli_thresh", test_fli_thresh},
      {"weak", test_weak},
      {"reseed", test_return_to_hardware},
      {"first_dump", test_first_dump},
      {"config", test_config},
      {"throughput", test_throughput},
      {"soft_reset", test_soft_reset},
      {"registers", test_registers},
      {"hard_reset", test_hard_reset},
      {"random", [seed] { test_random(seed, 20000); }},
  };
  if (test == "pll") return loop_tb::run_pll_target(seed);
  if (test == "all") {
    for (auto& name : {"tracking", "zero_power", "firmware", "generation", "int_len", "integration_time",
                       "fli_thresh", "weak", "reseed", "first_dump", "config", "throughput", "soft_reset",
                       "hard_reset", "registers"})
      tests[name]();
    for (uint64_t s : {1, 2, 3}) test_random(s, 20000);
  } else if (tests.count(test)) {
    tests[test]();
  } else {
    std::printf("unknown test %s\n", test.c_str());
    return 2;
  }
  std::printf("loop_test: %s (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
