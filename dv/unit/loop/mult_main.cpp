// Loop multiplier against the exact product

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "Vtb_loop_mult.h"
#include "verilated.h"

namespace {

constexpr int kWidth = 18;
constexpr int kProductWidth = 2 * kWidth;
constexpr int kCopies = 64;
constexpr int64_t kMin = -(int64_t(1) << (kWidth - 1));
constexpr int64_t kMax = (int64_t(1) << (kWidth - 1)) - 1;
constexpr int64_t kSpan = int64_t(1) << kWidth;
constexpr uint64_t kProductMask = (uint64_t(1) << kProductWidth) - 1;
constexpr int kLatency = 2;

// Write a field of up to 36 bits into a packed port
void put(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width;) {
    int index = (lsb + bit) / 32;
    int offset = (lsb + bit) % 32;
    int take = 32 - offset < width - bit ? 32 - offset : width - bit;
    uint32_t mask = (take == 32 ? 0xFFFFFFFFu : ((1u << take) - 1)) << offset;
    words[index] = (words[index] & ~mask) | (uint32_t(value >> bit) << offset & mask);
    bit += take;
  }
}

// Read a field of up to 36 bits from a packed port
uint64_t get(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width;) {
    int index = (lsb + bit) / 32;
    int offset = (lsb + bit) % 32;
    int take = 32 - offset < width - bit ? 32 - offset : width - bit;
    uint64_t field = (words[index] >> offset) & (take == 32 ? 0xFFFFFFFFu : ((1u << take) - 1));
    value |= field << bit;
    bit += take;
  }
  return value;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int64_t a_first = kMin;
  int64_t a_last = kMax;
  for (int i = 1; i + 1 < argc; i++) {
    if (!std::strcmp(argv[i], "--a-first")) a_first = std::atoll(argv[i + 1]);
    if (!std::strcmp(argv[i], "--a-last")) a_last = std::atoll(argv[i + 1]);
  }
  if (a_first < kMin || a_last > kMax || a_first > a_last) {
    std::fprintf(stderr, "mult: bad range %lld to %lld\n", (long long)a_first, (long long)a_last);
    return 2;
  }
  std::printf("mult: sweeping a from %lld to %lld against every b on %d copies\n",
              (long long)a_first, (long long)a_last, kCopies);
  std::fflush(stdout);

  std::unique_ptr<Vtb_loop_mult> top(new Vtb_loop_mult);
  top->clk_i = 0;
  top->eval();

  // Keep the operands in flight for the two-cycle latency. Copy i takes b = first + i.
  int64_t pipe_a[kLatency + 1] = {};
  int64_t pipe_b[kLatency + 1] = {};
  uint64_t cycle = 0;
  uint64_t checked = 0;
  uint64_t errors = 0;

  auto step = [&](int64_t a, int64_t b_first) {
    for (int i = 0; i < kCopies; i++) {
      put(top->a_i.data(), i * kWidth, kWidth, uint64_t(a));
      put(top->b_i.data(), i * kWidth, kWidth, uint64_t(b_first + i));
    }
    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
    for (int k = kLatency; k > 0; k--) {
      pipe_a[k] = pipe_a[k - 1];
      pipe_b[k] = pipe_b[k - 1];
    }
    pipe_a[0] = a;
    pipe_b[0] = b_first;
    cycle++;
    if (cycle < kLatency) return;
    for (int i = 0; i < kCopies; i++) {
      int64_t a_in = pipe_a[kLatency - 1];
      int64_t b_in = pipe_b[kLatency - 1] + i;
      uint64_t expected = uint64_t(a_in * b_in) & kProductMask;
      uint64_t actual = get(top->product_o.data(), i * kProductWidth, kProductWidth);
      checked++;
      if (actual != expected && errors++ < 10) {
        std::printf("mult: FAIL a=%lld b=%lld product=0x%09llx expected=0x%09llx\n",
                    (long long)a_in, (long long)b_in, (unsigned long long)actual,
                    (unsigned long long)expected);
      }
    }
  };

  // Sweep b for each a, one pair a copy and cycle
  for (int64_t a = a_first; a <= a_last; a++) {
    for (int64_t b = kMin; b <= kMax; b += kCopies) step(a, b);
    if (((a - a_first) & 0x3FF) == 0x3FF) {
      std::printf("mult: a=%lld done, %llu products checked\n", (long long)a,
                  (unsigned long long)checked);
      std::fflush(stdout);
    }
  }

  // Flush the last pairs out of the pipeline
  step(0, kMin);

  // Count the checks so that a short sweep cannot pass
  uint64_t expected_count = uint64_t(a_last - a_first + 1) * uint64_t(kSpan);
  std::printf("mult: %llu products checked of %llu, %llu mismatches\n",
              (unsigned long long)checked, (unsigned long long)expected_count,
              (unsigned long long)errors);
  top->final();
  bool pass = errors == 0 && checked == expected_count;
  std::printf("mult: %s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
