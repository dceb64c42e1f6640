// Register file, time base and code SRAM testbench

`timescale 1ns / 100ps

module olt_platform_tb;
  import olt_pkg::*;

  localparam real Half = 1.0;
  localparam real Drive = 0.2;
  localparam int unsigned EpochPeriod = 400_000;

  // Lane answer bounds from the offer: the code SRAM's stated bound, and the arbiter's worst wait plus the read
  localparam int LaneAnswerBound = 128;
  localparam int LaneAnswerWorst = 13;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  int errors = 0;

  always #(Half) clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cyc, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endtask

  // Wait for the start of the next cycle and let the edge settle
  task automatic next_cycle();
    @(posedge clk);
    #(Drive);
  endtask

  // APB pins
  logic psel = 0, penable = 0, pwrite = 0;
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready, pslverr;
  logic [31:0] prdata;

  // Unit ports
  olt_csr_req_t time_req, dma_req, ctx_req, loop_req, code_req;
  olt_csr_rsp_t time_rsp, dma_rsp, ctx_rsp, loop_rsp, code_rsp;
  olt_csr_req_t [NumBands-1:0] dfe_req;
  olt_csr_rsp_t [NumBands-1:0] dfe_rsp;
  logic time_enable;
  logic [NumSrst-1:0] srst_req;
  logic [NumSrst-1:0] srst_busy = '0;
  logic [NumIrq-1:0] irq_event = '0;
  logic irq;

  // Time base pins
  logic [NumBands-1:0] band_valid = '0;
  olt_raw_sample_t [NumBands-1:0] band_sample = '0;
  logic raw_valid;
  olt_raw_sample_t [NumBands-1:0] raw_sample;
  logic [NumBands-1:0] dfe_valid = '0;
  olt_sample_t [NumBands-1:0] dfe_sample = '0;
  olt_frame_t frame;
  logic [SlotWidth-1:0] slot;
  logic slip, time_mark = 1'b0, time_mark_event, pps;

  // Code SRAM ports
  olt_code_req_t [NumLanes-1:0] lane_req = '0;
  logic [NumLanes-1:0] lane_ready;
  olt_code_rsp_t [NumLanes-1:0] lane_rsp;
  olt_code_req_t acq_req = '0;
  logic acq_ready;
  olt_code_rsp_t acq_rsp;

  olt_regs u_regs (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (3'b0),
    .pready_o       (pready),
    .prdata_o       (prdata),
    .pslverr_o      (pslverr),
    .time_csr_req_o (time_req),
    .time_csr_rsp_i (time_rsp),
    .dma_csr_req_o  (dma_req),
    .dma_csr_rsp_i  (dma_rsp),
    .dfe_csr_req_o  (dfe_req),
    .dfe_csr_rsp_i  (dfe_rsp),
    .ctx_csr_req_o  (ctx_req),
    .ctx_csr_rsp_i  (ctx_rsp),
    .loop_csr_req_o (loop_req),
    .loop_csr_rsp_i (loop_rsp),
    .code_csr_req_o (code_req),
    .code_csr_rsp_i (code_rsp),
    .acq_csr_req_o  (),
    .acq_csr_rsp_i  ('{ready: 1'b1, err: 1'b1, rdata: 32'h0}),
    .time_enable_o  (time_enable),
    .srst_req_o     (srst_req),
    .srst_busy_i    (srst_busy),
    .irq_event_i    (irq_event),
    .irq_o          (irq)
  );

  olt_time u_time (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .rst_no        (),
    .enable_i      (time_enable),
    .band_valid_i  (band_valid),
    .band_sample_i (band_sample),
    .raw_valid_o   (raw_valid),
    .raw_sample_o  (raw_sample),
    .dfe_valid_i   (dfe_valid),
    .dfe_sample_i  (dfe_sample),
    .frame_o       (frame),
    .slot_o        (slot),
    .csr_req_i     (time_req),
    .csr_rsp_o     (time_rsp),
    .slip_o        (slip),
    .time_mark_i   (time_mark),
    .time_mark_o   (time_mark_event),
    .pps_o         (pps)
  );

  olt_codemem u_codemem (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .lane_req_i   (lane_req),
    .lane_ready_o (lane_ready),
    .lane_rsp_o   (lane_rsp),
    .acq_req_i    (acq_req),
    .acq_ready_o  (acq_ready),
    .acq_rsp_o    (acq_rsp),
    .csr_req_i    (code_req),
    .csr_rsp_o    (code_rsp)
  );

  // Stand-in units: answer after a unit-specific delay, refuse offset 0xFC
  function automatic logic [31:0] unit_data(logic [ApbAddrWidth-1:0] addr);
    return {12'h5A5, addr};
  endfunction

  olt_csr_req_t [4:0] stand_req;
  olt_csr_rsp_t [4:0] stand_rsp;
  int stand_delay[5] = '{1, 1, 1, 6, 2};
  int stand_count[5];
  int stand_writes[5];

  assign stand_req = {loop_req, ctx_req, dfe_req[1], dfe_req[0], dma_req};
  assign {loop_rsp, ctx_rsp, dfe_rsp[1], dfe_rsp[0], dma_rsp} = stand_rsp;

  for (genvar u = 0; u < 5; u++) begin : g_stand
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stand_count[u] <= 0;
        stand_rsp[u] <= '0;
        stand_writes[u] <= 0;
      end else if (stand_req[u].valid && !stand_rsp[u].ready) begin
        if (stand_count[u] + 1 >= stand_delay[u]) begin
          stand_rsp[u].ready <= 1'b1;
          stand_rsp[u].err <= stand_req[u].addr[7:0] == 8'hFC;
          stand_rsp[u].rdata <= stand_req[u].addr[7:0] == 8'hFC ? '0 :
              unit_data(stand_req[u].addr);
          if (stand_req[u].write && stand_req[u].addr[7:0] != 8'hFC) begin
            stand_writes[u] <= stand_writes[u] + 1;
          end
          stand_count[u] <= 0;
        end else begin
          stand_count[u] <= stand_count[u] + 1;
        end
      end else begin
        stand_rsp[u] <= '0;
      end
    end
  end

  // APB transfer
  longint apb_setup;
  int apb_cycles;

  task automatic apb(input bit write, input logic [ApbAddrWidth-1:0] addr,
                     input logic [31:0] data, input logic [3:0] strb,
                     output logic [31:0] rdata, output bit err);
    next_cycle();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    apb_setup = cyc;
    next_cycle();
    penable = 1'b1;
    apb_cycles = 1;
    @(negedge clk);
    if (pready) fail($sformatf("pready high in the first access cycle at 0x%05x", addr));
    while (!pready) begin
      next_cycle();
      apb_cycles++;
      @(negedge clk);
      if (apb_cycles > 200) begin
        fail($sformatf("APB access to 0x%05x hangs", addr));
        $finish;
      end
    end
    rdata = prdata;
    err = pslverr;
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write 0x%05x = 0x%08x refused", addr, data));
  endtask

  task automatic apb_read(input logic [ApbAddrWidth-1:0] addr, output logic [31:0] rdata);
    bit err;
    apb(1'b0, addr, '0, 4'h0, rdata, err);
    if (err) fail($sformatf("read 0x%05x refused", addr));
  endtask

  task automatic expect_read(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    if (rdata !== expected) begin
      fail($sformatf("%s: read 0x%05x = 0x%08x, expected 0x%08x", what, addr, rdata, expected));
    end
  endtask

  task automatic expect_refused(input bit write, input logic [ApbAddrWidth-1:0] addr,
                                input logic [31:0] data, input logic [3:0] strb,
                                input string what);
    logic [31:0] rdata;
    bit err;
    apb(write, addr, data, strb, rdata, err);
    if (!err) fail($sformatf("%s: 0x%05x not refused", what, addr));
    if (rdata != 0) fail($sformatf("%s: refused access returned 0x%08x", what, rdata));
  endtask

  // Register file checks
  task automatic test_regs();
    logic [31:0] rdata;
    bit err;
    $display("[%0d] regs: identification, decode and refusals", cyc);
    expect_read(20'h00000, 32'h4F4C5401, "ID");
    if (apb_cycles != 2) fail($sformatf("ID read took %0d access cycles", apb_cycles));
    expect_refused(1, 20'h00000, 32'h1, 4'hF, "ID write");
    expect_refused(0, 20'h00014, 0, 0, "global hole");
    expect_refused(0, 20'h00500, 0, 0, "acquisition range");
    expect_refused(1, 20'h00800, 1, 4'hF, "hole 0x800");
    expect_refused(0, 20'h04000, 0, 0, "past the descriptors");
    expect_refused(0, 20'h20000, 0, 0, "past the code window");
    expect_refused(1, 20'h00004, 32'h1, 4'h7, "strobe low");
    expect_read(20'h00004, 32'h0, "CTRL after refused write");
    expect_refused(1, 20'h00204, 32'h1, 4'hE, "unit write with strobe low");
    if (stand_writes[0] != 0) fail("refused write reached the DMA");

    $display("[%0d] regs: unit ports", cyc);
    expect_read(20'h00208, unit_data(20'h00208), "DMA read");
    if (apb_cycles != 2) fail($sformatf("DMA read took %0d access cycles", apb_cycles));
    expect_read(20'h00300, unit_data(20'h00300), "DFE0 read");
    expect_read(20'h00410, unit_data(20'h00410), "DFE1 read");
    expect_read(20'h00604, unit_data(20'h00604), "ctx register read");
    expect_read(20'h01000, unit_data(20'h01000), "descriptor 0");
    expect_read(20'h03FFC - 20'h4, unit_data(20'h03FF8), "descriptor 95");
    expect_read(20'h00700, unit_data(20'h00700), "loop read");
    expect_refused(1, 20'h002FC, 32'h5, 4'hF, "unit refusal");
    apb_write(20'h00210, 32'h7);
    if (stand_writes[0] != 1) fail("DMA write not seen once");

    $display("[%0d] regs: interrupt status and enable", cyc);
    apb_write(20'h00010, 32'h1FFF);
    expect_read(20'h00010, 32'h1FFF, "IRQ_ENABLE");
    next_cycle();
    irq_event = 13'h0801;
    next_cycle();
    irq_event = '0;
    repeat (2) next_cycle();
    if (!irq) fail("irq_o low with an enabled status bit");
    expect_read(20'h0000C, 32'h0801, "IRQ_STATUS");

    // Clear bit 0 while bit 0 fires again in the clearing cycle
    fork
      apb_write(20'h0000C, 32'h0801);
      begin
        // The write takes effect at the end of the first access cycle
        @(posedge clk iff (psel && !penable));
        #(Drive);
        irq_event = 13'h0001;
        next_cycle();
        irq_event = '0;
      end
    join
    expect_read(20'h0000C, 32'h0001, "IRQ_STATUS after clear with an event");
    apb_write(20'h0000C, 32'h0001);
    expect_read(20'h0000C, 32'h0000, "IRQ_STATUS after clear");
    repeat (2) next_cycle();
    if (irq) fail("irq_o high with no status");

    $display("[%0d] regs: soft resets", cyc);
    fork
      apb_write(20'h00008, 32'h1);
      begin
        @(posedge clk iff srst_req[SrstTrack]);
        if (srst_req != 4'b0001) fail("soft reset pulse on the wrong bits");
        #(Drive);
        srst_busy[SrstTrack] = 1'b1;
      end
    join
    expect_read(20'h00008, 32'h1, "SOFT_RESET while busy");
    fork
      begin
        apb(0, 20'h01080, 0, 0, rdata, err);
        if (apb_cycles < 20) fail("descriptor access did not stall during the tracking reset");
        if (err || rdata != unit_data(20'h01080)) fail("stalled descriptor read wrong");
      end
      begin
        repeat (20) next_cycle();
        if (ctx_req.valid) fail("ctx request offered during the tracking reset");
        srst_busy[SrstTrack] = 1'b0;
      end
    join
    expect_read(20'h00208, unit_data(20'h00208), "DMA read during no reset");
    apb_write(20'h00008, 32'h2);
    expect_read(20'h00008, 32'h0, "ACQ soft reset completes at once");
    fork
      apb_write(20'h00008, 32'h8);
      begin
        @(posedge clk iff srst_req[SrstMeasRing]);
        #(Drive);
        srst_busy[SrstMeasRing] = 1'b1;
      end
    join
    expect_read(20'h00200, unit_data(20'h00200), "dump ring during a measurement ring reset");
    fork
      begin
        apb(0, 20'h00240, 0, 0, rdata, err);
        if (apb_cycles < 10) fail("measurement ring access did not stall");
      end
      begin
        repeat (10) next_cycle();
        srst_busy[SrstMeasRing] = 1'b0;
      end
    join
  endtask

  // Code SRAM model and checks
  logic [31:0] code_model[CodeWords];
  bit code_written[CodeWords];

  task automatic test_code_apb();
    logic [31:0] rdata;
    $display("[%0d] codemem: APB window", cyc);
    for (int i = 0; i < 400; i++) begin
      int word = (i < 200) ? i * 81 : $urandom_range(CodeWords - 1);
      logic [31:0] value = $urandom;
      apb_write(CodeRamBase + 20'(word * 4), value);
      code_model[word] = value;
      code_written[word] = 1'b1;
    end
    for (int i = 0; i < 200 * 81; i += 81) begin
      expect_read(CodeRamBase + 20'(i * 4), code_model[i], "code word");
    end
    expect_refused(1, CodeRamBase + 20'h8, 32'h1, 4'h3, "code write with strobe low");
    expect_read(CodeRamBase + 20'h8, code_model[2], "code word after refused write");
  endtask

  // Lane traffic: every lane queues twelve requests at once
  typedef struct {
    int word;
    int tag;
    longint grant;
    longint load;
    longint offer;
  } lane_item_t;

  lane_item_t lane_queue[NumLanes][$];
  lane_item_t lane_pending[NumLanes][$];
  lane_item_t acq_pending[$];
  int lane_words[NumLanes][$];
  longint lane_done_cycle;
  longint lane_first_offer;
  bit offer_positions[4];
  int lane_longest_offer;
  int lane_longest_load;
  int lane_responses;
  int acq_responses;
  int acq_mode;
  bit acq_hold;

  function automatic int pick_word();
    int word;
    do word = $urandom_range(CodeWords - 1); while (!code_written[word]);
    return word;
  endfunction

  // Drive the lane and acquisition requests
  always @(posedge clk) begin
    #(Drive);
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_queue[l].size() != 0) begin
        lane_req[l].valid = 1'b1;
        lane_req[l].tag = SlotWidth'(lane_queue[l][0].tag);
        lane_req[l].addr = CodeAddrWidth'(lane_queue[l][0].word);
      end else begin
        lane_req[l] = '0;
      end
    end
    // Acquisition requests in every cycle, or one cycle in sixteen
    acq_req.valid = (acq_mode == 1) || (acq_mode == 2 && cyc % 16 == 0) ||
        acq_hold;
    acq_req.tag = 4'hA;
    acq_req.addr = 14'h0;
  end

  // Record grants and check responses two cycles later
  always @(negedge clk) begin
    lane_item_t item;
    for (int l = 0; l < NumLanes; l++) begin
      // Note the first cycle in which each request is offered
      if (lane_req[l].valid && lane_queue[l].size() != 0 && lane_queue[l][0].offer < 0) begin
        lane_queue[l][0].offer = cyc;
        if (lane_first_offer < 0) lane_first_offer = cyc;
      end
      if (lane_req[l].valid && lane_ready[l]) begin
        item = lane_queue[l].pop_front();
        item.grant = cyc;
        lane_pending[l].push_back(item);
      end
      if (lane_rsp[l].valid) begin
        if (lane_pending[l].size() == 0) begin
          fail($sformatf("lane %0d response without request", l));
        end else begin
          item = lane_pending[l].pop_front();
          if (cyc != item.grant + 2) fail($sformatf("lane %0d latency %0d", l, cyc - item.grant));
          if (cyc - item.offer > LaneAnswerBound) begin
            fail($sformatf("lane %0d slot %0d answered %0d cycles after its offer, above %0d", l,
                           item.tag, cyc - item.offer, LaneAnswerBound));
          end
          if (cyc - item.offer > LaneAnswerWorst) begin
            fail($sformatf("lane %0d slot %0d answered %0d cycles after its offer, above the arbiter's %0d",
                           l, item.tag, cyc - item.offer, LaneAnswerWorst));
          end
          if (int'(cyc - item.offer) > lane_longest_offer) lane_longest_offer = int'(cyc - item.offer);
          if (int'(cyc - item.load) > lane_longest_load) lane_longest_load = int'(cyc - item.load);
          if (lane_rsp[l].tag != SlotWidth'(item.tag)) fail($sformatf("lane %0d tag", l));
          if (lane_rsp[l].data != code_model[item.word]) begin
            fail($sformatf("lane %0d word %0d data 0x%08x", l, item.word, lane_rsp[l].data));
          end
          lane_responses++;
          lane_done_cycle = cyc;
        end
      end
    end
    acq_hold = acq_req.valid && !acq_ready;
    if (acq_req.valid && acq_ready) acq_pending.push_back('{0, 10, cyc, cyc, cyc});
    if (acq_rsp.valid) begin
      item = acq_pending.pop_front();
      if (cyc != item.grant + 2 || acq_rsp.tag != 4'hA || acq_rsp.data != code_model[0]) begin
        fail("acquisition response wrong");
      end
      acq_responses++;
    end
  end

  // Load every slot of every lane at once, the first offer at the given cycle of a group of four
  task automatic test_code_lanes(input int with_acq, input bit with_apb, input int position);
    longint start;
    logic [31:0] rdata;
    lane_responses = 0;
    lane_first_offer = -1;
    lane_longest_offer = 0;
    lane_longest_load = 0;
    acq_mode = with_acq;
    next_cycle();
    while (cyc % 4 != (position + 3) % 4) next_cycle();
    start = cyc;
    for (int l = 0; l < NumLanes; l++) begin
      for (int s = 0; s < NumSlots; s++) lane_queue[l].push_back('{pick_word(), s, 0, start, -1});
    end
    if (with_apb) begin
      repeat (3) next_cycle();
      // Read twice, so the second read meets acquisition's turn of the fourth cycle
      for (int r = 0; r < 2; r++) begin
        expect_read(CodeRamBase + 20'((81 + r) * 4), code_model[81+r], "code word under lane load");
        $display("[%0d] codemem: APB read under load took %0d access cycles", cyc, apb_cycles);
        if (apb_cycles > 11) begin
          fail($sformatf("APB read took %0d access cycles, above 11", apb_cycles));
        end
      end
    end
    while (lane_responses < NumChannels) begin
      next_cycle();
      if (cyc - start > 400) begin
        fail("lane requests not answered");
        break;
      end
    end
    acq_mode = 0;
    $display("[%0d] codemem: acq %0d, APB %0d, offer at %0d of 4: longest %0d, last %0d after load",
             cyc, with_acq, with_apb, lane_first_offer % 4, lane_longest_offer, lane_longest_load);
    offer_positions[lane_first_offer % 4] = 1'b1;
    repeat (4) next_cycle();
  endtask

  task automatic test_code_lane_positions();
    $display("[%0d] codemem: 96 lane requests at each position of the group", cyc);
    for (int mode = 0; mode < 3; mode++) begin
      offer_positions = '{default: 1'b0};
      for (int position = 0; position < 4; position++) begin
        test_code_lanes(mode, mode == 2, position);
      end
      foreach (offer_positions[k]) begin
        if (!offer_positions[k]) fail($sformatf("no load offered first at cycle %0d of 4", k));
      end
    end
  endtask

  // APB reads against lanes and acquisition that request in every cycle
  task automatic test_code_apb_turns();
    longint start;
    int longest;
    $display("[%0d] codemem: APB reads beside 96 lane requests and acquisition in every cycle",
             cyc);
    lane_responses = 0;
    acq_responses = 0;
    longest = 0;
    acq_mode = 1;
    next_cycle();
    start = cyc + 1;
    for (int l = 0; l < NumLanes; l++) begin
      for (int s = 0; s < NumSlots; s++) lane_queue[l].push_back('{pick_word(), s, 0, start, -1});
    end
    for (int r = 0; r < 8; r++) begin
      expect_read(CodeRamBase + 20'((81 * r) * 4), code_model[81*r], "code word beside acquisition");
      if (apb_cycles > longest) longest = apb_cycles;
      if (apb_cycles > 11) begin
        fail($sformatf("APB read %0d took %0d access cycles, above 11", r, apb_cycles));
      end
    end
    $display("[%0d] codemem: longest of 8 APB reads %0d access cycles", cyc, longest);
    while (lane_responses < NumChannels) begin
      next_cycle();
      if (cyc - start > 400) begin
        fail("lane requests not answered");
        break;
      end
    end
    acq_mode = 0;
    if (acq_responses == 0) fail("acquisition never answered");
    repeat (4) next_cycle();
  endtask

  // Sample stream generator
  longint t0 = -1;
  longint enable_cycle = -1;
  localparam int unsigned Band0Slot = 0;
  localparam int unsigned Band1Slot = 5;

  function automatic bit drop(int b, longint n);
    return (b == 0 && n == 40) || (b == 1 && (n == 30 || n == 31));
  endfunction

  function automatic bit extra(int b, longint n);
    return (b == 0 && n == 50) || (b == 1 && n == 60);
  endfunction

  function automatic olt_raw_sample_t sample_of(int b, longint n);
    return olt_raw_sample_t'(8'((n * 37 + b * 101 + 13) ^ (n >> 3)));
  endfunction

  function automatic olt_raw_sample_t expect_raw(int b, longint n);
    return drop(b, n) ? '0 : sample_of(b, n);
  endfunction

  // Front-end stand-in: halve the sample
  function automatic olt_sample_t dfe_of(olt_raw_sample_t raw);
    olt_sample_t out;
    out.i = 3'(raw.i >>> 1);
    out.q = 3'(raw.q >>> 1);
    return out;
  endfunction

  always @(posedge clk) begin
    #(Drive);
    band_valid = '0;
    band_sample = '0;
    if (t0 < 0) begin
      // Regular strobes until frame 0 is known
      if (cyc % 12 == 3) begin
        band_valid[0] = 1'b1;
        band_sample[0] = 8'h11;
      end
      if (enable_cycle >= 0 && cyc >= enable_cycle && cyc % 12 == 3) t0 = cyc;
    end
    if (t0 >= 0 && cyc >= t0) begin
      longint n;
      int s;
      int home;
      n = (cyc - t0) / 12;
      s = int'((cyc - t0) % 12);
      for (int b = 0; b < NumBands; b++) begin
        home = (b == 0) ? Band0Slot : Band1Slot;
        if (s == home && !drop(b, n)) begin
          band_valid[b] = 1'b1;
          band_sample[b] = sample_of(b, n);
        end
        if (s == home + 6 && extra(b, n)) begin
          band_valid[b] = 1'b1;
          band_sample[b] = 8'h77;
        end
      end
    end
  end

  // Front-end stand-in answering after 1 to 10 cycles
  olt_raw_sample_t [NumBands-1:0] dfe_raw;
  longint dfe_due[NumBands] = '{-1, -1};

  always @(negedge clk) begin
    longint n;
    if (raw_valid) begin
      n = (cyc - t0 - 12) / 12;
      if ((cyc - t0 - 12) % 12 != 0) fail("raw_valid off the frame grid");
      for (int b = 0; b < NumBands; b++) begin
        if (raw_sample[b] !== expect_raw(b, n)) begin
          fail($sformatf("raw sample band %0d frame %0d: 0x%02x expected 0x%02x", b, n,
                         raw_sample[b], expect_raw(b, n)));
        end
        dfe_raw[b] = raw_sample[b];
        dfe_due[b] = cyc + 1 + ((n + 7 * b) % 10);
      end
    end
  end

  always @(posedge clk) begin
    #(Drive);
    for (int b = 0; b < NumBands; b++) begin
      dfe_valid[b] = (cyc == dfe_due[b]);
      dfe_sample[b] = dfe_of(dfe_raw[b]);
    end
  end

  // Epoch model: a list of epoch frames, checked on every presented frame
  longint epoch_frames[$];
  longint frames_seen = 0;
  longint epochs_seen = 0;
  longint slips_seen = 0;

  function automatic bit is_epoch(longint n);
    foreach (epoch_frames[i]) if (epoch_frames[i] == n) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (slip) slips_seen++;
    if (t0 >= 0 && cyc >= t0 + FrameLatency) begin
      longint n;
      int s;
      n = (cyc - t0 - FrameLatency) / 12;
      s = int'((cyc - t0 - FrameLatency) % 12);
      if (!frame.valid) fail("frame not valid");
      if (frame.count != 64'(n)) fail($sformatf("frame count %0d expected %0d", frame.count, n));
      if (slot != SlotWidth'(s)) fail($sformatf("slot %0d expected %0d", slot, s));
      for (int b = 0; b < NumBands; b++) begin
        if (frame.band[b] !== dfe_of(expect_raw(b, n))) begin
          fail($sformatf("frame %0d band %0d sample", n, b));
        end
      end
      if (frame.epoch != is_epoch(n)) begin
        fail($sformatf("frame %0d epoch flag %0d", n, frame.epoch));
      end
      if (s == 0) begin
        frames_seen++;
        if (frame.epoch) epochs_seen++;
      end
    end else if (frame.valid) begin
      fail("frame valid before frame 0 is due");
    end
  end

  // PPS model
  longint pps_first = -1;
  longint pps_period_cycles = 0;
  longint pps_width = 0;
  longint pps_check_end = -1;
  longint pps_edges = 0;

  always @(negedge clk) begin
    if (pps_first >= 0 && cyc <= pps_check_end) begin
      bit expected;
      expected = 1'b0;
      if (cyc >= pps_first) expected = ((cyc - pps_first) % pps_period_cycles) < pps_width;
      if (pps !== expected) fail($sformatf("pps_o %0d expected %0d", pps, expected));
      if (pps && cyc == pps_first + ((cyc - pps_first) / pps_period_cycles) * pps_period_cycles) begin
        pps_edges++;
      end
    end
  end

  function automatic longint frame_of(longint c);
    return (c - t0) / 12;
  endfunction

  // First term of start + m * period at or after frame limit
  function automatic longint first_term(longint start, longint period, longint limit);
    if (start >= limit) return start;
    return start + ((limit - start + period - 1) / period) * period;
  endfunction

  task automatic test_pps(input longint start, input int slot_sel, input int period,
                          input int width);
    longint access_frame;
    longint first_frame;
    $display("[%0d] pps: start %0d slot %0d period %0d width %0d", cyc, start, slot_sel, period,
             width);
    apb_write(TimeBase + 20'h30, 32'h0);
    pps_first = -1;
    apb_write(TimeBase + 20'h20, 32'(start));
    apb_write(TimeBase + 20'h24, 32'(start >> 32));
    apb_write(TimeBase + 20'h28, 32'(period));
    apb_write(TimeBase + 20'h2C, 32'(width));
    apb_write(TimeBase + 20'h30, 32'h1 | (slot_sel << 8));
    access_frame = frame_of(apb_setup + 1);
    first_frame = first_term(start, period, access_frame + 8);
    pps_first = t0 + 12 * first_frame + slot_sel + 1;
    pps_period_cycles = 12 * longint'(period);
    pps_width = width;
    pps_edges = 0;
    pps_check_end = pps_first + 3 * pps_period_cycles + width + 20;
    expect_refused(1, TimeBase + 20'h28, 32'd5, 4'hF, "PPS_PERIOD while enabled");
    expect_refused(1, TimeBase + 20'h30, 32'h301, 4'hF, "PPS slot change while enabled");
    while (cyc < pps_check_end) next_cycle();
    if (pps_edges < 3) fail($sformatf("only %0d PPS edges seen", pps_edges));
    apb_write(TimeBase + 20'h30, 32'h0);
    pps_first = -1;
  endtask

  // Time-mark captures
  longint tm_event_cycle = -1;

  always @(negedge clk) begin
    if (time_mark_event) tm_event_cycle = cyc;
  end

  task automatic test_time_mark(input int slot_sel, input bit twice);
    longint mark_cycle;
    logic [31:0] rdata;
    longint expected_frame;
    while (((cyc + 1 - t0) % 12) != slot_sel) next_cycle();
    next_cycle();
    mark_cycle = cyc;
    time_mark = 1'b1;
    repeat (3) next_cycle();
    time_mark = 1'b0;
    if (twice) begin
      repeat (4) next_cycle();
      time_mark = 1'b1;
      repeat (2) next_cycle();
      time_mark = 1'b0;
    end
    repeat (4) next_cycle();
    expected_frame = frame_of(mark_cycle);
    if (tm_event_cycle != mark_cycle + 3) begin
      fail($sformatf("time-mark event in cycle %0d, mark in cycle %0d", tm_event_cycle,
                     mark_cycle));
    end
    expect_read(TimeBase + 20'h34, 32'h1 | (twice << 1) | (slot_sel << 8), "TM_STATUS");
    expect_read(TimeBase + 20'h38, 32'(expected_frame), "TM_COUNT_LO");
    expect_read(TimeBase + 20'h3C, 32'(expected_frame >> 32), "TM_COUNT_HI");
    apb_read(TimeBase + 20'h34, rdata);
    if (rdata[1:0] != 2'b00) fail("TM_STATUS flags after release");
  endtask

  task automatic test_time();
    logic [31:0] rdata;
    longint access_frame;
    $display("[%0d] time: epoch before enable, then frame lock", cyc);
    expect_refused(1, TimeBase + 20'h18, 32'd399_999, 4'hF, "EPOCH_PERIOD too short");
    expect_refused(1, TimeBase + 20'h18, 32'd40_000_001, 4'hF, "EPOCH_PERIOD too long");
    expect_read(TimeBase + 20'h18, 32'd40_000_000, "EPOCH_PERIOD reset value");
    apb_write(TimeBase + 20'h10, 32'd2);
    apb_write(TimeBase + 20'h18, EpochPeriod);
    apb_write(TimeBase + 20'h1C, 32'h1);
    expect_refused(1, TimeBase + 20'h10, 32'd9, 4'hF, "EPOCH_START while enabled");
    expect_refused(1, TimeBase + 20'h100 - 20'h4, 32'd9, 4'hF, "time hole");
    expect_refused(1, TimeBase + 20'h00, 32'd9, 4'hF, "COUNT_LO write");
    epoch_frames.push_back(2);
    // The setup cycle is the next one and ENABLE acts from the completion cycle
    enable_cycle = cyc + 3;
    apb_write(20'h00004, 32'h1);
    wait (t0 >= 0);
    $display("[%0d] time: frame 0 at cycle %0d", cyc, t0);
    while (cyc < t0 + 12 * 100) next_cycle();

    $display("[%0d] time: slips", cyc);
    expect_read(TimeBase + 20'h08, {16'd3, 16'd2}, "SLIP_COUNT");
    if (slips_seen != 5) fail($sformatf("%0d slip pulses, expected 5", slips_seen));

    $display("[%0d] time: count read", cyc);
    apb_read(TimeBase + 20'h00, rdata);
    if (rdata != 32'(frame_of(apb_setup + 1))) fail("COUNT_LO not the frame of the access");
    expect_read(TimeBase + 20'h04, 32'h0, "COUNT_HI");

    for (int s = 0; s < NumSlots; s++) begin
      $display("[%0d] time mark: slot %0d", cyc, s);
      test_time_mark(s, 1'b0);
    end
    $display("[%0d] time mark: overrun", cyc);
    test_time_mark(7, 1'b1);

    test_pps(3, 7, 5, 9);
    test_pps(frame_of(cyc) + 40, 0, 2, 30);
    test_pps(frame_of(cyc) + 40, 11, 1, 5);

    $display("[%0d] time: epoch enabled while running", cyc);
    apb_write(TimeBase + 20'h1C, 32'h0);
    apb_write(TimeBase + 20'h10, 32'd5);
    apb_write(TimeBase + 20'h1C, 32'h1);
    access_frame = frame_of(apb_setup + 1);
    epoch_frames.push_back(first_term(5, EpochPeriod, access_frame + 8));
    $display("[%0d] time: next epoch expected on frame %0d", cyc, epoch_frames[1]);
    while (frame_of(cyc) < epoch_frames[1] + 10) next_cycle();
    if (epochs_seen != 2) fail($sformatf("%0d epochs seen, expected 2", epochs_seen));
  endtask

  initial begin
    $display("[0] platform testbench: start");
    repeat (5) next_cycle();
    if (pready) fail("pready high in reset");
    rst_n = 1'b1;
    test_regs();
    test_code_apb();
    test_code_lane_positions();
    test_code_apb_turns();
    test_time();
    $display("[%0d] frames checked %0d, epochs %0d", cyc, frames_seen, epochs_seen);
    if (errors == 0) begin
      $display("PASS: platform testbench");
    end else begin
      $display("FAIL: platform testbench, %0d errors", errors);
    end
    $finish;
  end

endmodule
