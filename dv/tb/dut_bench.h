// Verilated design behind the bench interface
#pragma once

#include <memory>

#include "Vtb_top.h"
#include "env.h"
#include "verilated.h"

class DutBench : public Bench {
 public:
  DutBench(uint64_t seed);
  ~DutBench() override;

  void eval_pre(Pins& pins) override;
  void settle(Pins& pins) override;
  void edge(Pins& pins) override;
  bool design_failed(std::string& message) override;

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_top> top_;
  uint64_t released_ = 0;
  bool checking_ = false;
  void apply_inputs(const Pins& pins);
  void read_outputs(Pins& pins);
};
