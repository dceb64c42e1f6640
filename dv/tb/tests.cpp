// Test and scenario tables

#include "tests.h"

void register_reg_tests(std::vector<TestCase>& tests);
void register_track_tests(std::vector<TestCase>& tests);
void register_reset_tests(std::vector<TestCase>& tests);
void register_corner_tests(std::vector<TestCase>& tests);
void register_frontend_tests(std::vector<TestCase>& tests);
void register_time_tests(std::vector<TestCase>& tests);
void register_acq_tests(std::vector<TestCase>& tests);
void register_loop_tests(std::vector<TestCase>& tests);
void register_scenarios(std::vector<TestCase>& scenarios);

const std::vector<TestCase>& all_tests() {
  static std::vector<TestCase> tests;
  if (tests.empty()) {
    register_reg_tests(tests);
    register_track_tests(tests);
    register_reset_tests(tests);
    register_corner_tests(tests);
    register_frontend_tests(tests);
    register_time_tests(tests);
    register_acq_tests(tests);
    register_storage_tests(tests);
    register_loop_tests(tests);
  }
  return tests;
}

const std::vector<TestCase>& all_scenarios() {
  static std::vector<TestCase> scenarios;
  if (scenarios.empty()) register_scenarios(scenarios);
  return scenarios;
}
