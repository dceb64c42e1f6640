// AXI4 write-only memory with protocol checks
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <unordered_map>
#include <vector>

#include "env.h"

struct AxiBurst {
  uint64_t index = 0;
  uint64_t addr = 0;
  int beats = 0;
  int received = 0;
  uint8_t resp = 0;
  uint64_t aw_cycle = 0;
  uint64_t last_w_cycle = 0;
  uint64_t b_cycle = 0;
};

struct AxiErrorRule {
  uint64_t addr_lo = 0;
  uint64_t addr_hi = 0;   // exclusive; a burst touching the range fails
  int64_t burst = -1;     // burst number instead of an address range
  uint8_t resp = 2;       // SLVERR
};

class AxiMemory : public Agent {
 public:
  AxiMemory(Env& env, uint64_t seed) : env_(env), rng_(seed) {}

  // Settings
  int latency = 200;
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  // Raise awready and wready, each at its percent chance, only in a cycle whose valid is high
  bool ready_after_valid = false;
  std::vector<AxiErrorRule> errors;

  // Host view of memory, 8-byte words
  uint64_t read64(uint64_t addr) const;
  void write64(uint64_t addr, uint64_t data) { words_[addr >> 3] = data; }
  void fill(uint64_t addr, uint64_t bytes, uint64_t pattern);

  // Called at every write response
  std::function<void(const AxiBurst&)> on_response;

  int outstanding() const { return outstanding_; }
  int max_outstanding_seen() const { return max_outstanding_; }
  uint64_t bursts() const { return next_index_; }
  uint64_t beats() const { return beats_; }
  uint64_t aw_stall_cycles() const { return aw_stall_cycles_; }
  uint64_t w_stall_cycles() const { return w_stall_cycles_; }

  // Drop everything in flight, as a reset of the interconnect does
  void reset();

  void drive(Pins& pins, uint64_t cycle) override;
  bool respond(Pins& pins, uint64_t cycle) override;
  void sample(const Pins& pins, uint64_t cycle) override;

 private:
  Env& env_;
  std::mt19937_64 rng_;
  std::unordered_map<uint64_t, uint64_t> words_;
  std::deque<AxiBurst> awaiting_data_;
  std::deque<AxiBurst> awaiting_response_;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool b_valid_ = false;
  int outstanding_ = 0;
  int max_outstanding_ = 0;
  uint64_t next_index_ = 0;
  uint64_t beats_ = 0;
  uint64_t aw_stall_cycles_ = 0;
  uint64_t w_stall_cycles_ = 0;
  bool aw_valid_answered_ = false;
  bool w_valid_answered_ = false;

  // Previous cycle, for the stability checks
  bool aw_stalled_ = false;
  bool w_stalled_ = false;
  Pins last_;

  uint8_t response_for(const AxiBurst& burst) const;
  bool draw(int percent);
};
