// APB4 driver
#pragma once

#include <cstdint>

#include "env.h"

struct ApbResult {
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t setup_cycle = 0;
  uint64_t done_cycle = 0;
  int access_cycles = 0;
};

class ApbDriver : public Agent {
 public:
  ApbDriver(Env& env) : env_(env) {}

  // Start one transfer; the driver holds one at a time
  void start(bool write, uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  bool busy() const { return state_ != State::Idle || pending_; }
  const ApbResult& result() const { return result_; }

  // Blocking transfers that fail the test on an unexpected PSLVERR
  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t data);
  ApbResult transfer(bool write, uint32_t addr, uint32_t data, uint8_t strb = 0xF);

  // Expect a refusal: PSLVERR, and zero read data on a read
  void write_refused(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void read_refused(uint32_t addr);

  // Access-phase bound; the register interface allows 64 stall cycles
  int max_access_cycles = 66;

  void drive(Pins& pins, uint64_t cycle) override;
  void sample(const Pins& pins, uint64_t cycle) override;

 private:
  enum class State { Idle, Setup, Access };

  Env& env_;
  State state_ = State::Idle;
  bool pending_ = false;
  bool write_ = false;
  uint32_t addr_ = 0;
  uint32_t data_ = 0;
  uint8_t strb_ = 0xF;
  ApbResult result_;
};
