// Model self-test runner

#pragma once

#include <cmath>
#include <cstdio>
#include <functional>
#include <sstream>
#include <string>
#include <vector>

#include "olt_model.h"

namespace model_test {

// Block stepping shared by the block tests
constexpr uint64_t kFrame0 = 100;

inline void run_frames(olt_model::Block& b, uint64_t from, uint64_t to) {
  std::array<olt_model::Sample, olt_model::kNumBands> s{};
  s[0].i = 1;
  s[1].q = -1;
  for (uint64_t n = from; n < to; ++n) b.process_samples(n, s);
}

inline uint64_t read_cycle(int c, uint64_t frame) { return kFrame0 + 12 * frame + 24 + c % 12; }

struct Case {
  const char* name;
  std::function<void()> body;
};

std::vector<Case>& registry();
void fail(const char* file, int line, const std::string& what);
int& failures();

struct Register {
  Register(const char* name, std::function<void()> body) { registry().push_back({name, std::move(body)}); }
};

}  // namespace model_test

#define MODEL_TEST(name)                                                       \
  static void name();                                                          \
  static model_test::Register name##_register(#name, name);                    \
  static void name()

#define CHECK(cond)                                                            \
  do {                                                                         \
    if (!(cond)) model_test::fail(__FILE__, __LINE__, "CHECK(" #cond ")");     \
  } while (0)

#define CHECK_EQ(a, b)                                                         \
  do {                                                                         \
    auto va_ = (a);                                                            \
    auto vb_ = (b);                                                            \
    if (!(va_ == vb_)) {                                                       \
      std::ostringstream os_;                                                  \
      os_ << #a " == " #b " (" << va_ << " vs " << vb_ << ")";                 \
      model_test::fail(__FILE__, __LINE__, os_.str());                         \
    }                                                                          \
  } while (0)

#define CHECK_NEAR(a, b, tol)                                                  \
  do {                                                                         \
    double va_ = (a);                                                          \
    double vb_ = (b);                                                          \
    if (!(std::fabs(va_ - vb_) <= (tol))) {                                    \
      std::ostringstream os_;                                                  \
      os_ << #a " ~ " #b " (" << va_ << " vs " << vb_ << ", tol " << (tol) << ")"; \
      model_test::fail(__FILE__, __LINE__, os_.str());                         \
    }                                                                          \
  } while (0)
