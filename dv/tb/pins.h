// Port values of the testbench top
#pragma once

#include <cstdint>

struct Pins {
  // Driven by the testbench
  bool rst_n = false;
  bool band_valid[2] = {false, false};
  uint8_t band_i[2] = {0, 0};
  uint8_t band_q[2] = {0, 0};

  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;

  bool awready = false;
  bool wready = false;
  uint8_t bid = 0;
  uint8_t bresp = 0;
  bool bvalid = false;
  bool time_mark = false;

  // Driven by the design
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;

  uint8_t awid = 0;
  uint64_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  uint8_t awlock = 0;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  uint8_t awqos = 0;
  bool awvalid = false;
  uint64_t wdata = 0;
  uint8_t wstrb = 0;
  bool wlast = false;
  bool wvalid = false;
  bool bready = false;

  bool arvalid = false;
  bool rready = false;
  uint64_t araddr = 0;
  bool ar_zero = true;

  bool irq = false;
  bool pps = false;

  // Lanes and first count of the design, and its merge probe
  int lanes = 8;
  uint64_t count_start = 0;
  bool merge_valid = false;
  uint8_t merge_channel = 0;
  uint64_t merge_count = 0;
};
