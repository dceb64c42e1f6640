// Reference model behind the pins, for checking the harness without the design
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "env.h"
#include "olt_model.h"

class ModelBench : public Bench {
 public:
  ModelBench();
  void eval_pre(Pins& pins) override;
  void edge(Pins& pins) override;

 private:
  struct Frame {
    uint64_t count = 0;
    uint64_t strobe_cycle = 0;
    std::array<olt_model::Sample, 2> samples{};
  };
  struct Control {
    uint64_t cycle;
    int kind;  // 0 go, 1 stop, 2 arm, 3 refusal at the load
    uint64_t take_count = 0;
  };
  struct Burst {
    bool meas = false;
    uint64_t addr = 0;
    std::vector<uint64_t> data;
    bool last_of_record = false;
    uint32_t generation = 0;
  };

  void reset();
  void apb_access(const Pins& pins, uint32_t* rdata, bool* error, bool apply);
  void process_slot(uint64_t cycle);
  void queue_record(bool meas, const std::vector<uint64_t>& words);

  olt_model::Options options_;
  olt_model::CodeMemory memory_;
  std::vector<olt_model::Channel> channels_;
  olt_model::LoopEngine loop_;
  std::array<olt_model::FrontEnd, 2> front_end_{olt_model::FrontEnd(0), olt_model::FrontEnd(1)};

  uint64_t cycle_ = 0;
  int release_ = 0;
  bool rst_n_ = false;

  // Registers
  bool enable_ = false;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint64_t epoch_start_ = 0;
  uint32_t epoch_period_ = 40000000;
  bool epoch_enable_ = false;
  uint32_t epoch_sequence_ = 0;
  std::array<std::array<uint32_t, 32>, olt_model::kNumChannels> desc_{};
  std::array<uint32_t, olt_model::kNumChannels> ch_ctrl_{};
  std::array<uint32_t, 3> ch_late_{};
  std::array<uint32_t, 3> ch_refused_{};
  std::array<int, olt_model::kNumChannels> loaded_len_{};
  std::array<std::deque<Control>, olt_model::kNumChannels> control_;
  uint32_t latency_max_ = 0;
  int access_ = 0;

  // Frames
  bool locked_ = false;
  uint64_t frame0_ = 0;
  std::deque<Frame> frames_;
  olt_model::MeasRecord meas_;
  std::deque<std::pair<uint64_t, olt_model::MeasRecord>> meas_decisions_;  // decision cycle, record

  // Loop engine queue: dump ready cycle and the update
  struct Pending {
    uint64_t ready;
    olt_model::LoopOutput output;
    uint64_t dump_cycle;
  };
  std::deque<Pending> loop_queue_;
  uint64_t last_take_ = 0;
  struct Arrival {
    olt_model::Update update;
    uint64_t cycle;
    uint64_t dump_count;
  };
  std::array<std::deque<Arrival>, olt_model::kNumChannels> updates_;
  std::deque<std::pair<int, uint64_t>> probe_queue_;
  bool probe_valid_ = false;
  int probe_channel_ = 0;
  uint64_t probe_count_ = 0;

  // Rings
  struct Ring {
    uint64_t base = 0;
    uint32_t size = 0;
    uint32_t wr = 0;
    uint32_t published = 0;
    uint32_t rd = 0;
    bool enable = false;
    uint32_t drops = 0;
    uint32_t record_bytes = 64;
    uint32_t status = 0;
    uint32_t generation = 0;
  };
  std::array<Ring, 2> rings_;
  std::deque<Burst> bursts_;
  std::deque<Burst> in_flight_;
  size_t beat_ = 0;
  bool aw_sent_ = false;
  int outstanding_ = 0;
};
