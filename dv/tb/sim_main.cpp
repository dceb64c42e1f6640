// olt_sim: top-level harness entry

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#ifdef OLT_MODEL_BENCH
#include "model_bench.h"
#else
#include "dut_bench.h"
#if defined(VM_COVERAGE) && VM_COVERAGE
#include "verilated_cov.h"
#endif
#endif
#include "tests.h"

namespace {

void usage() {
  std::printf("usage: olt_sim --test NAME [--seed N]\n");
  std::printf("       olt_sim --scenario NAME [--sats N] [--ms T] [--seed N] [--prn A-B] [--cn0 DB]\n");
  std::printf("               [--cw-offset HZ] [--pulse-duty D] [--latency CYCLES] [--stop-on-error]\n");
  std::printf("       olt_sim ... [--coverage FILE]   (coverage build only)\n");
  std::printf("       olt_sim --list\n");
}

}  // namespace

int main(int argc, char** argv) {
  RunOptions options;
  std::string test;
  std::string coverage_file;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::printf("olt_sim: %s needs a value\n", arg.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--test") test = value();
    else if (arg == "--scenario") options.scenario = value();
    else if (arg == "--seed") options.seed = std::strtoull(value().c_str(), nullptr, 0);
    else if (arg == "--sats") options.sats = std::atoi(value().c_str());
    else if (arg == "--ms") options.ms = std::atof(value().c_str());
    else if (arg == "--prn") options.prn = value();
    else if (arg == "--cn0") options.cn0 = std::atof(value().c_str());
    else if (arg == "--cw-offset") options.cw_offset = std::atof(value().c_str());
    else if (arg == "--pulse-duty") options.pulse_duty = std::atof(value().c_str());
    else if (arg == "--latency") options.latency = std::atoi(value().c_str());
    else if (arg == "--list") list = true;
    else if (arg == "--max-errors") options.max_errors = std::atoi(value().c_str());
    else if (arg == "--stop-on-error") options.stop_on_error = true;
    else if (arg == "--coverage") coverage_file = value();
    else if (arg.rfind("+verilator", 0) == 0) continue;
    else {
      std::printf("olt_sim: unknown argument %s\n", arg.c_str());
      usage();
      return 2;
    }
  }

  if (list) {
    for (const TestCase& t : all_tests())
      std::printf("test     %-24s %9llu  %s\n", t.name.c_str(), (unsigned long long)t.cycle_limit, t.summary.c_str());
    for (const TestCase& t : all_scenarios())
      std::printf("scenario %-24s %9llu  %s\n", t.name.c_str(), (unsigned long long)t.cycle_limit, t.summary.c_str());
    return 0;
  }

  // Find the test or scenario
  const TestCase* selected = nullptr;
  const std::vector<TestCase>& table = test.empty() ? all_scenarios() : all_tests();
  std::string name = test.empty() ? options.scenario : test;
  if (name.empty()) {
    usage();
    return 2;
  }
  for (const TestCase& t : table) {
    if (t.name == name) selected = &t;
  }
  if (!selected) {
    std::printf("olt_sim: no %s named %s\n", test.empty() ? "scenario" : "test", name.c_str());
    return 2;
  }

  std::printf("olt_sim: %s %s, seed %llu, cycle limit %llu\n", test.empty() ? "scenario" : "test", name.c_str(),
              (unsigned long long)options.seed, (unsigned long long)selected->cycle_limit);
  auto begin = std::chrono::steady_clock::now();

  Log log;
  log.max_printed = options.max_errors;
#ifdef OLT_MODEL_BENCH
  ModelBench bench;
  std::printf("olt_sim: reference model behind the pins, not the design\n");
#else
  DutBench bench(options.seed);
#endif
  olt_model::GeneratorConfig generator;
  generator.seed = options.seed;
  Harness harness(bench, log, options.seed, generator);
  harness.env.set_limit(selected->cycle_limit);
  harness.env.progress_label = name;
  harness.axi.latency = options.latency;
  harness.env.stop_on_error = options.stop_on_error;

  bool completed = false;
  try {
    selected->body(harness, options);
    completed = true;
  } catch (const WatchdogExpired& stop) {
    std::printf("olt_sim: stopped: %s\n", stop.what());
  } catch (const std::exception& error) {
    log.error("exception: %s", error.what());
  }

  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  bool pass = completed && log.errors() == 0;
  std::printf("olt_sim: %llu cycles in %.1f s (%.0f cycles/s)\n", (unsigned long long)harness.env.cycle(),
              seconds, harness.env.cycle() / (seconds > 0 ? seconds : 1));
#if defined(VM_COVERAGE) && VM_COVERAGE && !defined(OLT_MODEL_BENCH)
  // Write the design's coverage counters, passed or failed, for make coverage
  if (!coverage_file.empty()) {
    Verilated::threadContextp()->coveragep()->write(coverage_file.c_str());
    std::printf("olt_sim: coverage written to %s\n", coverage_file.c_str());
  }
#else
  if (!coverage_file.empty()) {
    std::printf("olt_sim: --coverage needs the coverage build (make coverage)\n");
    pass = false;
  }
#endif
  std::printf("RESULT %s %s (%d errors)\n", name.c_str(), pass ? "PASS" : "FAIL", log.errors());
  return pass ? 0 : 1;
}
