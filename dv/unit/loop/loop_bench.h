// Loop engine unit bench

#pragma once

#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vtb_loop.h"
#include "olt_model.h"

namespace loop_tb {

struct Result {
  olt_model::Update update;
  olt_model::DumpRecord record;
  uint64_t cycle = 0;
};

struct Sent {
  olt_model::Dump dump;
  uint64_t accept_cycle = 0;
};

class Bench {
 public:
  explicit Bench(const std::string& name);
  ~Bench();

  void reset();
  void step();
  void soft_reset();
  void idle(int cycles);

  // Queue dumps; they are offered in order, one held until accepted
  void push(const olt_model::Dump& dump) { queue_.push_back(dump); }
  bool busy() const { return !queue_.empty() || !inflight_.empty(); }
  // Run until every queued dump has its update, with a cycle watchdog
  bool drain(uint64_t max_cycles);

  // Register access, returns false when the watchdog fires
  bool csr(bool write, uint32_t addr, uint32_t wdata, uint32_t* rdata, bool* err);

  void set_rec_ready_rate(double rate, uint64_t seed = 12345) {
    rec_ready_rate_ = rate;
    ready_rng_.seed(seed);
  }

  // Results in update order
  std::deque<Result> results;
  std::deque<Sent> accepted;
  uint64_t cycle = 0;
  uint64_t mismatches = 0;
  uint64_t compared = 0;
  uint64_t max_latency = 0;
  uint64_t drops_seen = 0;
  uint64_t records_not_ready = 0;
  bool check_reference = true;
  olt_model::LoopEngine reference;

 private:
  void drive();
  void sample();

  std::unique_ptr<Vtb_loop> top_;
  std::deque<olt_model::Dump> queue_;
  std::deque<Sent> inflight_;
  double rec_ready_rate_ = 1.0;
  std::mt19937_64 ready_rng_{12345};
  std::string name_;
  bool rec_ready_now_ = true;
};

// Pack the configuration words LOOP_CFG0 to LOOP_CFG5
void pack_config(const olt_model::LoopConfig& cfg, uint32_t words[6]);

}  // namespace loop_tb
