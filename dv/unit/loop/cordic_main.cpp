// CORDIC accuracy against double precision

#include <cmath>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>

#include "Volt_cordic.h"
#include "verilated.h"

namespace {

constexpr double kPi = 3.14159265358979323846;

enum Mode { kTwoQuadrant = 0, kFourQuadrant = 1, kLinear = 2 };

struct Op {
  Mode mode;
  int64_t x;
  int64_t y;
};

struct Stats {
  const char* name;
  double bound_slack = 0.0;
  double worst = 0.0;
  long count = 0;
  long over = 0;
};

double gain16() {
  double k = 1.0;
  for (int i = 0; i < 16; i++) k *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
  return k;
}

uint64_t pack_request(const Op& op) {
  uint64_t x = uint64_t(op.x) & 0xFFFFF;
  uint64_t y = uint64_t(op.y) & 0xFFFFF;
  return (uint64_t(1) << 42) | (uint64_t(op.mode) << 40) | (x << 20) | y;
}

int64_t sign_extend(uint64_t v, int width) {
  uint64_t m = uint64_t(1) << (width - 1);
  v &= (uint64_t(1) << width) - 1;
  return int64_t(v ^ m) - int64_t(m);
}

void note(Stats& s, double error, double bound) {
  s.count++;
  if (error > s.worst) s.worst = error;
  if (error > bound) s.over++;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::unique_ptr<Volt_cordic> top(new Volt_cordic);
  const double k16 = gain16();

  // Build the operand list: random over the full range plus edges
  std::mt19937_64 rng(2024);
  std::uniform_int_distribution<int64_t> full(-32768, 32767);
  std::vector<Op> ops;
  for (int n = 0; n < 200000; n++) {
    Mode m = (n % 2) ? kFourQuadrant : kTwoQuadrant;
    ops.push_back({m, full(rng), full(rng)});
  }
  for (int shift = 0; shift < 16; shift++) {
    for (int n = 0; n < 2000; n++) {
      int64_t limit = int64_t(1) << shift;
      std::uniform_int_distribution<int64_t> small(-limit, limit - 1);
      ops.push_back({kFourQuadrant, small(rng), small(rng)});
    }
  }
  const int64_t edges[] = {-32768, -32767, -1, 0, 1, 32767};
  for (int64_t x : edges)
    for (int64_t y : edges) {
      ops.push_back({kFourQuadrant, x, y});
      ops.push_back({kTwoQuadrant, x, y});
    }
  std::uniform_int_distribution<int64_t> denominator(1, (int64_t(1) << 18) - 1);
  for (int n = 0; n < 200000; n++) {
    int64_t x = denominator(rng);
    std::uniform_int_distribution<int64_t> numerator(-x, x);
    ops.push_back({kLinear, x, numerator(rng)});
  }
  ops.push_back({kLinear, (int64_t(1) << 18) - 1, (int64_t(1) << 18) - 1});
  ops.push_back({kLinear, (int64_t(1) << 18) - 1, -((int64_t(1) << 18) - 1)});
  ops.push_back({kLinear, 1, 0});

  // Bounds: table and output rounding (3 LSB) plus up to 16 truncations of the guard-scaled vector
  Stats angle{"angle, LSB of 2^-16 cycle"};
  Stats magnitude{"magnitude, LSB"};
  Stats quotient{"linear quotient, LSB of 2^-16"};
  Stats angle_norm{"angle, max(|X|,|Y|) >= 2^14"};
  Stats quotient_norm{"linear quotient, x >= 2^16"};
  long bad_zero = 0;

  std::printf("cordic: %zu operations, one a cycle\n", ops.size());
  top->clk_i = 0;
  top->rst_ni = 0;
  top->gate_en_i = 1;
  top->eval();
  top->clk_i = 1;
  top->eval();
  top->rst_ni = 1;
  std::deque<Op> pending;
  size_t next = 0;
  long cycles = 0;
  while (next < ops.size() || !pending.empty()) {
    top->clk_i = 0;
    if (next < ops.size()) {
      top->req_i = pack_request(ops[next]);
      pending.push_back(ops[next]);
      next++;
    } else {
      top->req_i = 0;
    }
    top->eval();
    if (top->rsp_valid_o) {
      Op op = pending.front();
      pending.pop_front();
      uint64_t rsp = top->rsp_o;
      int64_t z = sign_extend(rsp, 19);
      int64_t mag = int64_t((rsp >> 19) & 0x1FFFF);
      int64_t ang = sign_extend(rsp >> 36, 16);
      if (op.mode == kLinear) {
        double exact = 65536.0 * double(op.y) / double(op.x);
        note(quotient, std::abs(double(z) - exact), 2.0 + 16.0 * 65536.0 / double(op.x));
        if (op.x >= 65536) note(quotient_norm, std::abs(double(z) - exact), 18.0);
      } else {
        double length = std::hypot(double(op.x), double(op.y));
        if (op.x == 0 && op.y == 0) {
          if (ang != 0 || mag != 0) bad_zero++;
        } else {
          double a = (op.mode == kFourQuadrant) ? std::atan2(double(op.y), double(op.x))
                                                : std::atan(double(op.y) / double(op.x));
          if (op.mode == kTwoQuadrant && op.x == 0) a = 0.5 * kPi * (op.y > 0 ? 1 : -1);
          double exact = a / (2 * kPi) * 65536.0;
          double diff = std::remainder(double(ang) - exact, 65536.0);
          if (op.mode == kTwoQuadrant && op.x == 0) diff = std::remainder(double(ang) - exact, 32768.0);
          double slack = 16.0 * 65536.0 / (2 * kPi * 4.0 * k16 * length);
          note(angle, std::abs(diff), 3.0 + slack);
          if (std::max(std::llabs(op.x), std::llabs(op.y)) >= 16384) note(angle_norm, std::abs(diff), 5.0);
          note(magnitude, std::abs(double(mag) - k16 * length), 6.0);
        }
      }
    }
    top->clk_i = 1;
    top->eval();
    cycles++;
    if (cycles > long(ops.size()) + 100) {
      std::printf("cordic: watchdog, %zu results missing\n", pending.size());
      return 1;
    }
  }

  int failures = 0;
  for (Stats* s : {&angle, &angle_norm, &magnitude, &quotient, &quotient_norm}) {
    std::printf("  %-32s max error %10.3f over %ld operations, %ld over the bound\n", s->name, s->worst,
                s->count, s->over);
    failures += s->over ? 1 : 0;
  }
  std::printf("  bounds: angle 3 + 16 x 2^16 / (2 pi x 4 x K x |v|), magnitude 6, quotient 2 + 16 x 2^16 / x\n");
  std::printf("  normalized operands: angle 5 LSB, quotient 18 LSB\n");
  if (bad_zero) {
    std::printf("  zero vector gave a non-zero result %ld times\n", bad_zero);
    failures++;
  }
  top->final();
  std::printf("loop_cordic: %s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
