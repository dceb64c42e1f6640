// Verilated design behind the bench interface

#include "dut_bench.h"

DutBench::DutBench(uint64_t seed) : context_(new VerilatedContext) {
  // Start every register and memory from seeded random values
  context_->randReset(2);
  context_->randSeed(int(seed & 0x7fffffff));
  context_->fatalOnError(false);
  context_->assertOn(false);
  top_.reset(new Vtb_top(context_.get(), "tb_top"));
  // Drive a falling reset edge, because the random start value gives the asynchronous resets none
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  top_->rst_ni = 0;
  top_->eval();
}

DutBench::~DutBench() { top_->final(); }

void DutBench::eval_pre(Pins& pins) {
  Vtb_top& top = *top_;

  // Check assertions from the fourth cycle after reset release; before that the state is random
  released_ = pins.rst_n ? released_ + 1 : 0;
  bool checking = released_ > 4;
  if (checking != checking_) {
    context_->assertOn(checking);
    checking_ = checking;
  }

  // Lower the clock together with the new inputs
  apply_inputs(pins);
  top.eval();
  read_outputs(pins);
}

void DutBench::settle(Pins& pins) {
  apply_inputs(pins);
  top_->eval();
  read_outputs(pins);
}

void DutBench::apply_inputs(const Pins& pins) {
  Vtb_top& top = *top_;
  top.clk_i = 0;
  top.rst_ni = pins.rst_n;
  top.band0_valid_i = pins.band_valid[0];
  top.band0_i_i = pins.band_i[0] & 0xF;
  top.band0_q_i = pins.band_q[0] & 0xF;
  top.band1_valid_i = pins.band_valid[1];
  top.band1_i_i = pins.band_i[1] & 0xF;
  top.band1_q_i = pins.band_q[1] & 0xF;
  top.psel_i = pins.psel;
  top.penable_i = pins.penable;
  top.pwrite_i = pins.pwrite;
  top.paddr_i = pins.paddr & 0xFFFFF;
  top.pwdata_i = pins.pwdata;
  top.pstrb_i = pins.pstrb;
  top.pprot_i = pins.pprot;
  top.m_axi_awready_i = pins.awready;
  top.m_axi_wready_i = pins.wready;
  top.m_axi_bid_i = pins.bid;
  top.m_axi_bresp_i = pins.bresp;
  top.m_axi_bvalid_i = pins.bvalid;
  top.time_mark_i = pins.time_mark;
}

// Nothing in the design acts on the falling edge, so the clock falls in the next eval_pre instead of in an
// evaluation of its own, which would cost a third of the assertion sampling
void DutBench::edge(Pins& pins) {
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(2);
}

void DutBench::read_outputs(Pins& pins) {
  const Vtb_top& top = *top_;
  pins.pready = top.pready_o;
  pins.pslverr = top.pslverr_o;
  pins.prdata = top.prdata_o;
  pins.awid = top.m_axi_awid_o;
  pins.awaddr = top.m_axi_awaddr_o;
  pins.awlen = top.m_axi_awlen_o;
  pins.awsize = top.m_axi_awsize_o;
  pins.awburst = top.m_axi_awburst_o;
  pins.awlock = top.m_axi_awlock_o;
  pins.awcache = top.m_axi_awcache_o;
  pins.awprot = top.m_axi_awprot_o;
  pins.awqos = top.m_axi_awqos_o;
  pins.awvalid = top.m_axi_awvalid_o;
  pins.wdata = top.m_axi_wdata_o;
  pins.wstrb = top.m_axi_wstrb_o;
  pins.wlast = top.m_axi_wlast_o;
  pins.wvalid = top.m_axi_wvalid_o;
  pins.bready = top.m_axi_bready_o;
  pins.araddr = top.m_axi_araddr_o;
  pins.arvalid = top.m_axi_arvalid_o;
  pins.rready = top.m_axi_rready_o;
  pins.ar_zero = top.m_axi_ar_zero_o;
  pins.irq = top.irq_o;
  pins.pps = top.pps_o;
  pins.lanes = top.lanes_o;
  pins.count_start = top.count_start_o;
  pins.merge_valid = top.merge_valid_o;
  pins.merge_channel = top.merge_channel_o;
  pins.merge_count = top.merge_count_o;
}

bool DutBench::design_failed(std::string& message) {
  if (context_->gotError() || context_->gotFinish()) {
    message = context_->gotError() ? "assertion or $error in the design" : "$finish in the design";
    return true;
  }
  return false;
}
