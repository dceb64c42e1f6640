// AXI4 write-only memory with protocol checks

#include "axi_memory.h"

uint64_t AxiMemory::read64(uint64_t addr) const {
  auto it = words_.find(addr >> 3);
  return it == words_.end() ? 0 : it->second;
}

void AxiMemory::fill(uint64_t addr, uint64_t bytes, uint64_t pattern) {
  for (uint64_t offset = 0; offset < bytes; offset += 8) write64(addr + offset, pattern);
}

void AxiMemory::reset() {
  awaiting_data_.clear();
  awaiting_response_.clear();
  outstanding_ = 0;
  b_valid_ = false;
  aw_stalled_ = false;
  w_stalled_ = false;
}

bool AxiMemory::draw(int percent) {
  if (percent >= 100) return true;
  return int(rng_() % 100) < percent;
}

uint8_t AxiMemory::response_for(const AxiBurst& burst) const {
  uint64_t end = burst.addr + uint64_t(burst.beats) * 8;
  for (const AxiErrorRule& rule : errors) {
    if (rule.burst >= 0 && uint64_t(rule.burst) == burst.index) return rule.resp;
    if (rule.burst < 0 && burst.addr < rule.addr_hi && end > rule.addr_lo) return rule.resp;
  }
  return 0;
}

void AxiMemory::drive(Pins& pins, uint64_t cycle) {
  aw_ready_ = draw(aw_ready_percent);
  w_ready_ = draw(w_ready_percent);

  // Present the oldest response once its latency has passed
  b_valid_ = !awaiting_response_.empty() &&
             cycle >= awaiting_response_.front().last_w_cycle + uint64_t(latency);

  pins.awready = aw_ready_ && !ready_after_valid;
  pins.wready = w_ready_ && !ready_after_valid;
  pins.bvalid = b_valid_;
  pins.bid = 0;
  pins.bresp = b_valid_ ? awaiting_response_.front().resp : 0;
}

// Keep each drawn ready only beside its valid. The draws are those of drive, so the mode changes no other
// random sequence of the test.
bool AxiMemory::respond(Pins& pins, uint64_t cycle) {
  if (!ready_after_valid) return false;
  aw_valid_answered_ = pins.awvalid;
  w_valid_answered_ = pins.wvalid;
  aw_ready_ = aw_ready_ && pins.awvalid;
  w_ready_ = w_ready_ && pins.wvalid;
  pins.awready = aw_ready_;
  pins.wready = w_ready_;
  return aw_ready_ || w_ready_;
}

void AxiMemory::sample(const Pins& pins, uint64_t cycle) {
  Log& log = env_.log();

  // Drop everything while the design is in reset
  if (!pins.rst_n) {
    reset();
    return;
  }

  // Check that no valid followed its ready within the cycle
  if (ready_after_valid && pins.awvalid != aw_valid_answered_) log.error("axi: awvalid changed as awready rose");
  if (ready_after_valid && pins.wvalid != w_valid_answered_) log.error("axi: wvalid changed as wready rose");

  // Check that a stalled transfer holds its payload
  if (aw_stalled_) {
    if (!pins.awvalid) log.error("axi: awvalid dropped before awready");
    else if (pins.awaddr != last_.awaddr || pins.awlen != last_.awlen)
      log.error("axi: AW payload changed while stalled");
  }
  if (w_stalled_) {
    if (!pins.wvalid) log.error("axi: wvalid dropped before wready");
    else if (pins.wdata != last_.wdata || pins.wlast != last_.wlast)
      log.error("axi: W payload changed while stalled");
  }

  // Check that the read channels stay idle
  if (pins.arvalid) log.error("axi: arvalid asserted");
  if (pins.rready) log.error("axi: rready asserted");
  if (pins.araddr != 0 || !pins.ar_zero) log.error("axi: read channel outputs not zero");

  // Take an address
  if (pins.awvalid && aw_ready_) {
    AxiBurst burst;
    burst.index = next_index_++;
    burst.addr = pins.awaddr;
    burst.beats = pins.awlen + 1;
    burst.aw_cycle = cycle;
    if (pins.awid != 0) log.error("axi: awid %u, expected 0", pins.awid);
    if (pins.awsize != 3) log.error("axi: awsize %u, expected 3", pins.awsize);
    if (pins.awburst != 1) log.error("axi: awburst %u, expected INCR", pins.awburst);
    if (pins.awcache != 3 || pins.awprot != 0 || pins.awlock != 0 || pins.awqos != 0)
      log.error("axi: awcache/awprot/awlock/awqos %u/%u/%u/%u, expected 3/0/0/0", pins.awcache,
                pins.awprot, pins.awlock, pins.awqos);
    if (burst.beats > 16) log.error("axi: burst of %d beats at 0x%llx", burst.beats,
                                    (unsigned long long)burst.addr);
    if (burst.addr & 7) log.error("axi: unaligned address 0x%llx", (unsigned long long)burst.addr);
    if ((burst.addr & 0xFFF) + uint64_t(burst.beats) * 8 > 0x1000)
      log.error("axi: burst at 0x%llx of %d beats crosses 4 KB", (unsigned long long)burst.addr,
                burst.beats);
    burst.resp = response_for(burst);
    awaiting_data_.push_back(burst);
    outstanding_++;
    if (outstanding_ > max_outstanding_) max_outstanding_ = outstanding_;
    if (outstanding_ > 8) log.error("axi: %d bursts outstanding", outstanding_);
  }

  // Take a data beat
  if (pins.wvalid && w_ready_) {
    beats_++;
    if (awaiting_data_.empty()) {
      log.error("axi: write data ahead of its address");
    } else {
      AxiBurst& burst = awaiting_data_.front();
      if (pins.wstrb != 0xFF) log.error("axi: wstrb 0x%02x, expected 0xff", pins.wstrb);
      bool last = burst.received + 1 == burst.beats;
      if (pins.wlast != last)
        log.error("axi: wlast %d on beat %d of %d", pins.wlast, burst.received + 1, burst.beats);
      write64(burst.addr + uint64_t(burst.received) * 8, pins.wdata);
      burst.received++;
      if (burst.received == burst.beats) {
        burst.last_w_cycle = cycle;
        awaiting_response_.push_back(burst);
        awaiting_data_.pop_front();
      }
    }
  }

  // Retire a response
  if (b_valid_ && pins.bready) {
    AxiBurst burst = awaiting_response_.front();
    awaiting_response_.pop_front();
    outstanding_--;
    burst.b_cycle = cycle;
    if (on_response) on_response(burst);
  }

  aw_stalled_ = pins.awvalid && !aw_ready_;
  w_stalled_ = pins.wvalid && !w_ready_;
  aw_stall_cycles_ += aw_stalled_;
  w_stall_cycles_ += w_stalled_;
  last_ = pins;
}
