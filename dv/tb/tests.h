// Top-level tests and scenarios
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "harness.h"

struct RunOptions {
  uint64_t seed = 1;
  std::string scenario;
  int sats = 24;
  double ms = 10.0;
  std::string prn = "1-8";
  double cn0 = 45.0;
  double cw_offset = 0.0;
  double pulse_duty = 0.0;
  int latency = 200;
  int max_errors = 50;
  bool stop_on_error = false;
};

struct TestCase {
  std::string name;
  uint64_t cycle_limit;
  std::function<void(Harness&, const RunOptions&)> body;
  std::string summary;
};

// Every named test and scenario
const std::vector<TestCase>& all_tests();
const std::vector<TestCase>& all_scenarios();
void register_storage_tests(std::vector<TestCase>& tests);

// Shared steps
void bring_up(Harness& harness, bool rings = true);
void expect_eq(Harness& harness, uint64_t got, uint64_t want, const char* what);
void expect_true(Harness& harness, bool condition, const char* what);

// Loop gains used by the tracking tests
olt_model::LoopConfig default_loop_config();

// Channel set-up shared by the tracking tests
int add_ca(Harness& harness, int prn, double doppler, double cn0, std::mt19937_64& rng, double code_phase = -1);
olt_model::Descriptor track_descriptor(Harness& harness, int sat, uint64_t start, int int_len, int spacing);
void start_aligned(Harness& harness, int channels, uint64_t start, int int_len);
