// Loop engine unit bench

#pragma once

#include <cstdint>
#include <array>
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
  uint8_t cfg_select = 0;
  bool commit = false;
  uint64_t accept_cycle = 0;
};

// A configuration write, or a dump with the entry it names
struct Item {
  bool write = false;
  uint8_t channel = 0;
  uint8_t select = 0;
  olt_model::LoopConfig cfg;
  uint8_t code_ms = 0;
  olt_model::Dump dump;
  bool commit = false;
};

// Configuration entries of one channel as the bench last wrote them
struct Entries {
  static constexpr int kCount = 3;
  bool used = false;
  uint8_t select = 0;
  bool valid[kCount] = {false, false, false};
  olt_model::LoopConfig cfg[kCount];
  uint8_t code_ms[kCount] = {0, 0, 0};
};

class Bench {
 public:
  explicit Bench(const std::string& name);
  ~Bench();

  void reset();
  void step();
  void soft_reset();
  void idle(int cycles);

  // Queue dumps; they are offered in order, one held until accepted. A dump whose
  // configuration is not in the channel's current entry is preceded by a write of the next
  // entry in turn, which the dump then names. That entry is never the one of the dump taken
  // just before, whose read follows its accept by a cycle.
  void push(const olt_model::Dump& dump, bool commit = false);
  bool busy() const { return !queue_.empty() || !inflight_.empty() || !scribble_queue_.empty(); }
  // Run until every queued dump has its update, with a cycle watchdog
  bool drain(uint64_t max_cycles);

  // Register access, returns false when the watchdog fires
  bool csr(bool write, uint32_t addr, uint32_t wdata, uint32_t* rdata, bool* err);

  // Overwrite each accepted dump's entry with random words this many cycles after the accept
  // (0: never, at least 2 otherwise), on a second write stream beside the queue
  void set_scribble(int delay) { scribble_delay_ = delay; }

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
  uint64_t cfg_writes = 0;
  uint64_t scribbles = 0;
  uint64_t commits_sent = 0;
  uint64_t commits_seen = 0;
  bool check_reference = true;
  olt_model::LoopEngine reference;

 private:
  void drive();
  void sample();

  std::unique_ptr<Vtb_loop> top_;
  std::deque<Item> queue_;
  Entries entries_[olt_model::kNumChannels];
  int scribble_delay_ = 0;
  // Scribble writes waiting: cycle due, channel, entry
  std::deque<std::array<uint64_t, 3>> scribble_queue_;
  bool scribble_now_ = false;
  std::mt19937_64 scribble_rng_{777};
  std::deque<Sent> inflight_;
  double rec_ready_rate_ = 1.0;
  std::mt19937_64 ready_rng_{12345};
  std::string name_;
  bool rec_ready_now_ = true;
};

// Words of a configuration entry: LOOP_CFG0 to LOOP_CFG5, then FLI_THRESH and CODE_MS
constexpr int kCfgWords = 7;
void pack_config(const olt_model::LoopConfig& cfg, uint8_t code_ms, uint32_t words[kCfgWords]);

}  // namespace loop_tb
