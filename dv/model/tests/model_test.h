// Model self-test runner

#pragma once

#include <cmath>
#include <cstdio>
#include <functional>
#include <sstream>
#include <string>
#include <vector>

namespace model_test {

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
