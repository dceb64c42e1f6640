// Model self-test main

#include <cstring>

#include "model_test.h"

namespace model_test {

std::vector<Case>& registry() {
  static std::vector<Case> cases;
  return cases;
}

int& failures() {
  static int count = 0;
  return count;
}

void fail(const char* file, int line, const std::string& what) {
  ++failures();
  std::printf("    FAIL %s:%d %s\n", file, line, what.c_str());
}

}  // namespace model_test

int main(int argc, char** argv) {
  const char* filter = argc > 1 ? argv[1] : nullptr;
  int run = 0;
  int failed = 0;
  for (const auto& c : model_test::registry()) {
    if (filter && !std::strstr(c.name, filter)) continue;
    std::printf("model_test: %s\n", c.name);
    std::fflush(stdout);
    int before = model_test::failures();
    try {
      c.body();
    } catch (const std::exception& e) {
      model_test::fail(__FILE__, __LINE__, std::string("exception: ") + e.what());
    }
    bool ok = model_test::failures() == before;
    std::printf("  %s %s\n", ok ? "pass" : "FAIL", c.name);
    ++run;
    if (!ok) ++failed;
  }
  std::printf("model_test: %d run, %d failed\n", run, failed);
  if (run == 0) {
    std::printf("model_test: no test matched\n");
    return 1;
  }
  return failed ? 1 : 0;
}
