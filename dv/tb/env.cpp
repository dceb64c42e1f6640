// Testbench environment and clocking

#include "env.h"

#include <cstdio>

void Log::error(const char* format, ...) {
  errors_++;
  if (errors_ > max_printed) {
    if (max_printed > 0 && errors_ == max_printed + 1) std::printf("ERROR further errors not printed\n");
    return;
  }
  std::printf("ERROR [%llu] ", (unsigned long long)(cycle_ ? *cycle_ : 0));
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void Log::info(const char* format, ...) {
  std::printf("[%llu] ", (unsigned long long)(cycle_ ? *cycle_ : 0));
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void Env::tick() {
  for (Agent* agent : agents_) agent->drive(pins, cycle_);
  bench_.eval_pre(pins);

  // Settle again when an agent answers an output in its own cycle
  bool answered = false;
  for (Agent* agent : agents_) answered |= agent->respond(pins, cycle_);
  if (answered) bench_.settle(pins);

  for (Agent* agent : agents_) agent->sample(pins, cycle_);
  bench_.edge(pins);
  cycle_++;

  // Stop at the first assertion inside the design
  if (bench_.design_failed(design_error_)) {
    log_.error("design assertion: %s", design_error_.c_str());
    throw WatchdogExpired("design assertion failed");
  }

  // End a mutant run at its first failed check
  if (stop_on_error && log_.errors() > 0) throw WatchdogExpired("first error");

  if (cycle_ >= limit_) {
    log_.error("watchdog expired after %llu cycles", (unsigned long long)limit_);
    throw WatchdogExpired("cycle limit reached");
  }

  if (progress_interval && cycle_ >= next_progress_) {
    if (cycle_ % progress_interval == 0) {
      std::printf("[%llu] progress %s\n", (unsigned long long)cycle_, progress_label.c_str());
      std::fflush(stdout);
    }
    next_progress_ = (cycle_ / progress_interval + 1) * progress_interval;
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) {
    tick();
    if (cycle_ >= background_due && background && !in_background_) {
      in_background_ = true;
      background();
      in_background_ = false;
    }
  }
}

bool Env::run_until(const std::function<bool()>& done, uint64_t max_cycles) {
  for (uint64_t i = 0; i < max_cycles; i++) {
    if (done()) return true;
    run(1);
  }
  return done();
}
