// Testbench environment and clocking
#pragma once

#include <cstdarg>
#include <cstdint>
#include <functional>
#include <stdexcept>
#include <string>
#include <vector>

#include "pins.h"

// Failure log shared by every agent
class Log {
 public:
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void info(const char* format, ...) __attribute__((format(printf, 2, 3)));
  int errors() const { return errors_; }
  void set_cycle(const uint64_t* cycle) { cycle_ = cycle; }
  int max_printed = 50;

 private:
  int errors_ = 0;
  const uint64_t* cycle_ = nullptr;
};

// A device under test seen through its pins
class Bench {
 public:
  virtual ~Bench() = default;

  // Apply the inputs with the clock low and settle the outputs
  virtual void eval_pre(Pins& pins) = 0;

  // Apply inputs that an agent changed after eval_pre and settle the outputs again, the clock still low.
  // A bench whose eval_pre counts cycles must override this.
  virtual void settle(Pins& pins) { eval_pre(pins); }

  // Raise the clock
  virtual void edge(Pins& pins) = 0;

  // Report an assertion or $fatal raised inside the design
  virtual bool design_failed(std::string& message) { return false; }
};

// A testbench component: drive before the edge, sample what the edge takes
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive(Pins& pins, uint64_t cycle) {}
  // Answer outputs of the same cycle; return true after changing an input
  virtual bool respond(Pins& pins, uint64_t cycle) { return false; }
  virtual void sample(const Pins& pins, uint64_t cycle) {}
};

struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Env {
 public:
  Env(Bench& bench, Log& log) : bench_(bench), log_(log) { log_.set_cycle(&cycle_); }

  Pins pins;

  void add(Agent& agent) { agents_.push_back(&agent); }
  void set_limit(uint64_t cycles) { limit_ = cycles; }
  uint64_t limit() const { return limit_; }
  uint64_t cycle() const { return cycle_; }
  Log& log() { return log_; }

  // Advance one clock cycle
  void tick();

  // Advance, giving the background task a turn after every cycle
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles);

  // Background work such as ring draining, never re-entered, run from the cycle it asks for
  std::function<void()> background;
  uint64_t background_due = 0;
  uint64_t progress_interval = 200000;
  std::string progress_label;
  bool stop_on_error = false;

 private:
  Bench& bench_;
  Log& log_;
  std::vector<Agent*> agents_;
  uint64_t cycle_ = 0;
  uint64_t limit_ = 1000000;
  uint64_t next_progress_ = 0;
  bool in_background_ = false;
  std::string design_error_;
};
