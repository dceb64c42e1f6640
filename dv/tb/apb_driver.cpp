// APB4 driver

#include "apb_driver.h"

void ApbDriver::start(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
  if (busy()) {
    env_.log().error("apb: transfer started while another is in flight");
    return;
  }
  pending_ = true;
  write_ = write;
  addr_ = addr;
  data_ = data;
  strb_ = strb;
  result_ = ApbResult();
}

void ApbDriver::drive(Pins& pins, uint64_t cycle) {
  // Enter setup in the cycle after the request
  if (state_ == State::Idle && pending_) {
    pending_ = false;
    state_ = State::Setup;
    result_.setup_cycle = cycle;
  }

  pins.psel = state_ != State::Idle;
  pins.penable = state_ == State::Access;
  pins.pwrite = state_ != State::Idle && write_;
  pins.paddr = state_ != State::Idle ? addr_ : 0;
  pins.pwdata = state_ != State::Idle && write_ ? data_ : 0;
  pins.pstrb = state_ != State::Idle && write_ ? strb_ : 0;
  pins.pprot = 0;
}

void ApbDriver::sample(const Pins& pins, uint64_t cycle) {
  if (state_ == State::Setup) {
    state_ = State::Access;
    return;
  }
  if (state_ != State::Access) return;

  result_.access_cycles++;

  // Check the mandatory wait state
  if (result_.access_cycles == 1 && pins.pready) {
    env_.log().error("apb: pready high in the first access cycle (addr 0x%05x)", addr_);
  }

  if (pins.pready) {
    result_.rdata = pins.prdata;
    result_.slverr = pins.pslverr;
    result_.done_cycle = cycle;
    state_ = State::Idle;
    return;
  }

  if (result_.access_cycles > max_access_cycles) {
    env_.log().error("apb: %s 0x%05x stalled past %d cycles", write_ ? "write" : "read", addr_,
                     max_access_cycles);
    throw WatchdogExpired("apb stall");
  }
}

ApbResult ApbDriver::transfer(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
  start(write, addr, data, strb);
  while (busy()) env_.tick();
  return result_;
}

uint32_t ApbDriver::read(uint32_t addr) {
  ApbResult result = transfer(false, addr, 0);
  if (result.slverr) env_.log().error("apb: read 0x%05x got PSLVERR", addr);
  return result.rdata;
}

void ApbDriver::write(uint32_t addr, uint32_t data) {
  ApbResult result = transfer(true, addr, data);
  if (result.slverr) env_.log().error("apb: write 0x%05x = 0x%08x got PSLVERR", addr, data);
}

void ApbDriver::write_refused(uint32_t addr, uint32_t data, uint8_t strb) {
  ApbResult result = transfer(true, addr, data, strb);
  if (!result.slverr) {
    env_.log().error("apb: write 0x%05x = 0x%08x strb 0x%x accepted, expected PSLVERR", addr,
                     data, strb);
  }
}

void ApbDriver::read_refused(uint32_t addr) {
  ApbResult result = transfer(false, addr, 0);
  if (!result.slverr) env_.log().error("apb: read 0x%05x accepted, expected PSLVERR", addr);
  if (result.rdata != 0) {
    env_.log().error("apb: refused read 0x%05x returned 0x%08x, expected 0", addr, result.rdata);
  }
}
