// Random-stimulus bench for the formal properties

module olt_formal_tb
  import olt_pkg::*;
  import olt_regs_pkg::*;
  import olt_dfe_pkg::*;
  import olt_dma_pkg::*;
();

  localparam int unsigned ReportEvery = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles = 200000;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  // Chance in percent
  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Reset at the start and twice in mid-run
  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    $display("tb: %0d cycles", cycles);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == cycles / 3 || cycle == 2 * cycles / 3) begin
      $display("tb: reset at cycle %0d", cycle);
      rst_n <= 1'b0;
    end else if (!rst_n && cycle > 3) begin
      rst_n <= 1'b1;
    end
    if (cycle % ReportEvery == 0 && cycle != 0) begin
      $display("tb: cycle %0d", cycle);
    end
    if (cycle == cycles) begin
      report();
      $display("tb: done %0d cycles", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Code SRAM and its arbiter

  olt_code_req_t [NumLanes-1:0] lane_req;
  logic [NumLanes-1:0] lane_ready;
  olt_code_rsp_t [NumLanes-1:0] lane_rsp;
  olt_code_req_t acq_req;
  logic acq_ready;
  olt_code_rsp_t acq_rsp;
  olt_csr_req_t code_csr_req;
  olt_csr_rsp_t code_csr_rsp;
  int unsigned lane_load;
  int unsigned acq_load;

  olt_codemem u_codemem (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .lane_req_i  (lane_req),
      .lane_ready_o(lane_ready),
      .lane_rsp_o  (lane_rsp),
      .acq_req_i   (acq_req),
      .acq_ready_o (acq_ready),
      .acq_rsp_o   (acq_rsp),
      .csr_req_i   (code_csr_req),
      .csr_rsp_o   (code_csr_rsp)
  );

  // Pick a code word from a small set so that reads meet writes
  function automatic logic [CodeAddrWidth-1:0] code_word();
    return {3'($urandom), 9'd0, 2'($urandom)};
  endfunction

  function automatic olt_code_req_t code_request(int unsigned percent);
    olt_code_req_t req;
    req.valid = chance(percent);
    req.tag   = SlotWidth'($urandom);
    req.addr  = code_word();
    return req;
  endfunction

  // Change the lane load every few thousand cycles, up to every lane asking every cycle
  always_ff @(posedge clk) begin
    if (cycle % 4096 == 0) begin
      lane_load <= (($urandom % 4) == 0) ? 100 : $urandom % 60;
      acq_load  <= (($urandom % 2) == 0) ? 100 : 3;
    end
  end

  int unsigned code_taken;
  int unsigned code_answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_req     <= '0;
      acq_req      <= '0;
      code_csr_req <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (!lane_req[l].valid || lane_ready[l]) begin
          lane_req[l] <= code_request(lane_load);
        end
      end
      if (!acq_req.valid || acq_ready) begin
        acq_req <= code_request(acq_load);
      end
      if (code_csr_req.valid && code_csr_rsp.ready) begin
        code_csr_req.valid <= 1'b0;
      end else if (!code_csr_req.valid && chance(20)) begin
        code_csr_req <= '{
            valid: 1'b1,
            write: chance(50),
            addr: {4'h1, code_word(), 2'b00},
            wdata: $urandom
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    code_taken    <= code_taken + $countones(lane_req_valid() & lane_ready);
    code_answered <= code_answered + $countones(lane_rsp_valid());
  end

  function automatic logic [NumLanes-1:0] lane_req_valid();
    for (int l = 0; l < NumLanes; l++) begin
      lane_req_valid[l] = lane_req[l].valid;
    end
  endfunction

  function automatic logic [NumLanes-1:0] lane_rsp_valid();
    for (int l = 0; l < NumLanes; l++) begin
      lane_rsp_valid[l] = lane_rsp[l].valid;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register file

  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  olt_csr_req_t [NumUnits-1:0] unit_req;
  olt_csr_rsp_t [NumUnits-1:0] unit_rsp;
  logic time_enable;
  logic [NumSrst-1:0] srst_req;
  logic [NumSrst-1:0] srst_busy;
  logic [NumIrq-1:0] irq_event;
  logic irq;

  olt_regs u_regs (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       ('0),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .time_csr_req_o(unit_req[UnitTime]),
      .time_csr_rsp_i(unit_rsp[UnitTime]),
      .dma_csr_req_o (unit_req[UnitDma]),
      .dma_csr_rsp_i (unit_rsp[UnitDma]),
      .dfe_csr_req_o ({unit_req[UnitDfe1], unit_req[UnitDfe0]}),
      .dfe_csr_rsp_i ({unit_rsp[UnitDfe1], unit_rsp[UnitDfe0]}),
      .ctx_csr_req_o (unit_req[UnitCtx]),
      .ctx_csr_rsp_i (unit_rsp[UnitCtx]),
      .loop_csr_req_o(unit_req[UnitLoop]),
      .loop_csr_rsp_i(unit_rsp[UnitLoop]),
      .code_csr_req_o(unit_req[UnitCode]),
      .code_csr_rsp_i(unit_rsp[UnitCode]),
      .acq_csr_req_o (unit_req[UnitAcq]),
      .acq_csr_rsp_i (unit_rsp[UnitAcq]),
      .time_enable_o (time_enable),
      .srst_req_o    (srst_req),
      .srst_busy_i   (srst_busy),
      .irq_event_i   (irq_event),
      .irq_o         (irq)
  );

  localparam int unsigned NumAddresses = 16;
  localparam logic [NumAddresses-1:0][ApbAddrWidth-1:0] Addresses = {
    20'h0_0000,
    20'h0_0004,
    20'h0_0008,
    20'h0_000C,
    20'h0_0010,
    20'h0_0014,
    20'h0_0100,
    20'h0_0200,
    20'h0_0244,
    20'h0_0280,
    20'h0_0300,
    20'h0_0500,
    20'h0_0604,
    20'h0_0700,
    20'h0_1018,
    20'h1_0040
  };

  int unsigned apb_done;
  int unsigned apb_refused;
  int unsigned apb_stalled;

  // Drive APB transfers: setup, access held until ready, then an idle cycle or the next setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= '0;
      pwdata  <= '0;
      pstrb   <= '0;
    end else if (psel && !penable) begin
      penable <= 1'b1;
    end else if (psel && penable && !pready) begin
      penable <= 1'b1;
    end else if (chance(60)) begin
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= chance(60);
      paddr   <= Addresses[$urandom % NumAddresses];
      pwdata  <= chance(50) ? $urandom : (32'h1 << ($urandom % 14));
      pstrb   <= chance(80) ? 4'hF : 4'($urandom);
    end else begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    apb_done    <= apb_done + 32'(pready);
    apb_refused <= apb_refused + 32'(pslverr);
    apb_stalled <= apb_stalled + 32'(psel && penable && !pready && (|srst_busy));
  end

  // Units answer after one to four cycles, sometimes with an error
  logic [NumUnits-1:0][2:0] unit_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_rsp    <= '0;
      unit_wait_q <= '0;
    end else begin
      for (int u = 0; u < NumUnits; u++) begin
        unit_rsp[u] <= '0;
        if (!unit_req[u].valid || unit_rsp[u].ready) begin
          unit_wait_q[u] <= 3'($urandom % 4);
        end else if (unit_wait_q[u] != '0) begin
          unit_wait_q[u] <= unit_wait_q[u] - 1'b1;
        end else begin
          unit_rsp[u] <= '{ready: 1'b1, err: chance(15), rdata: $urandom};
        end
      end
    end
  end

  // Soft resets run for a random time after their request; events arrive at random
  logic [NumSrst-1:0][5:0] srst_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_busy   <= '0;
      srst_left_q <= '0;
      irq_event   <= '0;
    end else begin
      irq_event <= chance(20) ? NumIrq'(1 << ($urandom % NumIrq)) : '0;
      for (int k = 0; k < NumSrst; k++) begin
        if (srst_req[k]) begin
          srst_busy[k]   <= 1'b1;
          srst_left_q[k] <= 6'($urandom % 40 + 2);
        end else if (srst_left_q[k] != '0) begin
          srst_left_q[k] <= srst_left_q[k] - 1'b1;
        end else begin
          srst_busy[k] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Front-end requantizer

  logic requant_valid;
  olt_dfe_sample_t requant_sample;
  logic requant_blank;
  logic [NumReqThresh-1:0][ReqThreshWidth-1:0] requant_thresh;
  logic requant_valid_out;
  olt_sample_t requant_out;

  olt_dfe_requant u_requant (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (requant_valid),
      .sample_i(requant_sample),
      .blank_i (requant_blank),
      .thresh_i(requant_thresh),
      .valid_o (requant_valid_out),
      .sample_o(requant_out)
  );

  always_ff @(posedge clk) begin
    requant_valid  <= chance(50);
    requant_sample <= '{q: SampleWidth'($urandom), i: SampleWidth'($urandom)};
    requant_blank  <= chance(20);
    if (cycle % 1000 == 0) begin
      for (int k = 0; k < NumReqThresh; k++) begin
        requant_thresh[k] <= chance(10) ? '0 : ReqThreshWidth'($urandom);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DMA ring, driven by a firmware model and a one-burst-per-record scheduler

  olt_dma_cfg_t ring_cfg;
  logic ring_layout_write;
  logic ring_size_write;
  olt_dma_status_t ring_status;
  logic ring_srst_req;
  logic ring_busy;
  logic ring_idle;
  logic ring_flush;
  logic ring_accept;
  logic ring_refuse;
  logic ring_halted;
  logic [AxiAddrWidth-1:0] ring_addr;
  logic ring_alloc;
  logic ring_drop;
  olt_dma_resp_t ring_resp;
  logic ring_irq;
  logic ring_error;

  olt_dma_ring #(
      .RecordBlocks(DumpBlocks)
  ) u_ring (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (ring_cfg),
      .layout_write_i(ring_layout_write),
      .size_write_i  (ring_size_write),
      .status_o      (ring_status),
      .srst_req_i    (ring_srst_req),
      .srst_busy_o   (ring_busy),
      .idle_i        (ring_idle),
      .flush_o       (ring_flush),
      .accept_o      (ring_accept),
      .refuse_o      (ring_refuse),
      .halted_o      (ring_halted),
      .addr_o        (ring_addr),
      .alloc_i       (ring_alloc),
      .drop_i        (ring_drop),
      .resp_i        (ring_resp),
      .irq_o         (ring_irq),
      .error_o       (ring_error)
  );

  // Records in flight answer in order after a random delay
  logic [2:0][6:0] ring_roll_q;
  logic [3:0] ring_in_flight_q;
  logic [5:0] ring_delay_q;
  int unsigned ring_placed;
  int unsigned ring_dropped;
  int unsigned ring_wraps;

  assign ring_idle  = (ring_in_flight_q == '0);
  assign ring_alloc = ring_accept && ring_in_flight_q < 4'd8 && ring_roll_q[0] < 7'd50;
  assign ring_drop  = ring_refuse && ring_roll_q[1] < 7'd30;

  // Draw this cycle's dice for the scheduler and firmware
  always_ff @(posedge clk) begin
    for (int k = 0; k < 3; k++) begin
      ring_roll_q[k] <= 7'($urandom % 100);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_in_flight_q <= '0;
      ring_delay_q     <= '0;
      ring_resp        <= '0;
    end else begin
      ring_resp <= '0;
      if (ring_delay_q != '0) begin
        ring_delay_q <= ring_delay_q - 1'b1;
      end else if (ring_in_flight_q != '0 && !ring_resp.valid) begin
        ring_resp    <= '{valid: 1'b1, last: 1'b1, resp: chance(2) ? 2'b10 : 2'b00};
        ring_delay_q <= 6'($urandom % 20);
      end
      ring_in_flight_q <= ring_in_flight_q + 4'(ring_alloc) - 4'(ring_resp.valid);
    end
  end

  // Firmware: size and enable the ring, read what it publishes, and start over, after an error
  // through a ring soft reset, otherwise by disabling the ring and writing a new SIZE
  typedef enum logic [2:0] {
    FirmwareReset,
    FirmwareWait,
    FirmwareDrain,
    FirmwareSize,
    FirmwareRun
  } firmware_e;

  firmware_e firmware_q;
  logic ring_unread;
  logic ring_read_one;
  logic [IdxWidth-1:0] ring_next_size;
  logic [AxiAddrWidth-1:BlockShift] ring_next_base;

  // Read one published record now and then, never in the cycle of a SIZE write or flush
  assign ring_unread   = ring_cfg.rd_idx != ring_status.wr_idx;
  assign ring_read_one = !ring_flush && !ring_size_write && ring_unread && ring_roll_q[2] < 7'd10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_cfg          <= '0;
      ring_layout_write <= 1'b0;
      ring_size_write   <= 1'b0;
      ring_srst_req     <= 1'b0;
      firmware_q        <= FirmwareSize;
    end else begin
      ring_layout_write <= 1'b0;
      ring_size_write   <= 1'b0;
      ring_srst_req     <= 1'b0;
      if (ring_flush || ring_size_write) begin
        ring_cfg.rd_idx <= '0;
      end

      // Take a register write at the edge after its strobe, as the register file does
      if (ring_size_write) begin
        ring_cfg.size <= ring_next_size;
        ring_cfg.base <= ring_next_base;
      end
      unique case (firmware_q)
        FirmwareReset: begin
          ring_cfg.enable <= 1'b0;
          ring_srst_req   <= 1'b1;
          firmware_q      <= FirmwareWait;
        end
        FirmwareWait: begin
          if (!ring_busy && !ring_srst_req) begin
            firmware_q <= FirmwareSize;
          end
        end
        FirmwareDrain: begin
          ring_cfg.enable <= 1'b0;
          if (!ring_cfg.enable && ring_idle && !ring_alloc) begin
            firmware_q <= FirmwareSize;
          end
        end
        FirmwareSize: begin
          ring_next_size     <= IdxWidth'($urandom % 6 + 2);
          ring_next_base     <= (AxiAddrWidth - BlockShift)'($urandom);
          ring_layout_write  <= 1'b1;
          ring_size_write    <= 1'b1;
          ring_cfg.irq_count <= 8'($urandom % 4);
          firmware_q         <= FirmwareRun;
        end
        FirmwareRun: begin
          if (!ring_layout_write && !ring_size_write) begin
            ring_cfg.enable <= 1'b1;
          end
          if (ring_halted || cycle % 5000 == 0) begin
            firmware_q <= FirmwareReset;
          end else if (cycle % 5000 == 2500) begin
            firmware_q <= FirmwareDrain;
          end else if (ring_read_one) begin
            ring_cfg.rd_idx <= (ring_cfg.rd_idx + 1'b1 >= ring_cfg.size) ? '0 :
                ring_cfg.rd_idx + 1'b1;
          end
        end
        default: firmware_q <= FirmwareReset;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    ring_placed  <= ring_placed + 32'(ring_alloc);
    ring_dropped <= ring_dropped + 32'(ring_drop);
    ring_wraps   <= ring_wraps + 32'(ring_alloc && u_ring.alloc_next_q == '0);
  end

  // ---------------------------------------------------------------------------------------------
  // DMA AXI write manager

  olt_dma_burst_t [NumRings-1:0] axi_req;
  logic [NumRings-1:0] axi_grant;
  logic [NumRings-1:0] axi_beat_valid;
  logic [NumRings-1:0][BeatWidth-1:0] axi_beat;
  logic [NumRings-1:0] axi_beat_pop;
  olt_dma_resp_t [NumRings-1:0] axi_resp;
  logic [NumRings-1:0] axi_idle;
  logic [AxiIdWidth-1:0] awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiDataWidth/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  olt_dma_axi u_axi (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .req_i          (axi_req),
      .grant_o        (axi_grant),
      .beat_valid_i   (axi_beat_valid),
      .beat_i         (axi_beat),
      .beat_pop_o     (axi_beat_pop),
      .resp_o         (axi_resp),
      .idle_o         (axi_idle),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awqos_o  (awqos),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready)
  );

  // Offer bursts that stay inside their 4 KB page
  function automatic olt_dma_burst_t axi_burst(int unsigned percent);
    olt_dma_burst_t burst;
    logic [8:0] offset;
    burst.valid = chance(percent);
    burst.len = LenWidth'($urandom);
    offset = 9'($urandom % (512 - int'(burst.len)));
    burst.addr = {28'($urandom), offset, 3'd0};
    burst.last = chance(50);
    return burst;
  endfunction

  logic [4:0] axi_data_done_q;
  int unsigned axi_bursts;
  int unsigned axi_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_req         <= '0;
      axi_beat_valid  <= '0;
      awready         <= 1'b0;
      wready          <= 1'b0;
      bvalid          <= 1'b0;
      bresp           <= '0;
      axi_data_done_q <= '0;
    end else begin
      axi_req[RingDump] <= axi_burst(60);
      axi_req[RingMeas] <= axi_burst(cycle % 2000 < 300 ? 90 : 5);
      axi_beat_valid    <= {chance(80), chance(80)};
      axi_beat          <= {64'($urandom), 64'($urandom)};
      awready           <= chance(60);
      wready            <= chance(70);
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end else if (!bvalid && (axi_data_done_q != '0) && chance(30)) begin
        bvalid <= 1'b1;
        bresp  <= chance(5) ? 2'b10 : 2'b00;
      end
      axi_data_done_q <= axi_data_done_q + 5'(wvalid && wready && wlast) - 5'(bvalid && bready);
    end
  end

  always_ff @(posedge clk) begin
    axi_bursts <= axi_bursts + 32'(awvalid && awready);
    axi_beats  <= axi_beats + 32'(wvalid && wready);
  end

  // ---------------------------------------------------------------------------------------------
  // Dump queue

  localparam int unsigned DumpBits = $bits(olt_dump_t);
  localparam int unsigned ReadyGap = 8;

  logic [NumLanes-1:0] dq_lane_valid;
  logic [SlotWidth-1:0] dq_slot;
  olt_dump_t [NumLanes-1:0] dq_lane_dump;
  logic dq_valid;
  logic dq_ready;
  olt_dump_t dq_dump;
  logic dq_overflow;

  olt_dump_queue u_dump_queue (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .lane_valid_i(dq_lane_valid),
      .lane_slot_i (dq_slot),
      .lane_dump_i (dq_lane_dump),
      .dump_valid_o(dq_valid),
      .dump_ready_i(dq_ready),
      .dump_o      (dq_dump),
      .overflow_o  (dq_overflow)
  );

  // Change the dump load every few thousand cycles, up to all 96 channels at once
  int unsigned dq_load;

  always_ff @(posedge clk) begin
    if (cycle % 3000 == 0) begin
      dq_load <= (($urandom % 3) == 0) ? 100 : $urandom % 20;
    end
  end

  // Fill a dump with random fields around its channel and a running count
  function automatic olt_dump_t random_dump(int unsigned channel, longint unsigned count);
    logic [DumpBits-1:0] bits;
    olt_dump_t dump;
    for (int b = 0; b < DumpBits; b += 32) begin
      bits[b+:32] = $urandom;
    end
    dump = olt_dump_t'(bits);
    dump.channel = ChannelWidth'(channel);
    dump.count = count;
    return dump;
  endfunction

  // Slots count 0 to 11, a channel dumps only after its last dump was taken, and the loop
  // engine takes a dump at least every 8 cycles
  logic [NumLanes-1:0][NumSlots-1:0] dq_pending_q;
  logic [2:0] dq_idle_q;
  longint unsigned dq_count_q;
  int unsigned dq_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_slot <= '0;
      dq_lane_valid <= '0;
      dq_pending_q <= '0;
      dq_idle_q <= '0;
      dq_ready <= 1'b0;
      dq_count_q <= 0;
    end else begin
      logic [SlotWidth-1:0] slot;
      logic [NumLanes-1:0][NumSlots-1:0] pending;
      logic [2:0] idle;
      pending = dq_pending_q;
      if (dq_valid && dq_ready) begin
        pending[dq_dump.channel/NumSlots][dq_dump.channel%NumSlots] = 1'b0;
      end
      slot = (dq_slot == SlotWidth'(NumSlots - 1)) ? '0 : dq_slot + 1'b1;
      dq_slot <= slot;
      for (int l = 0; l < NumLanes; l++) begin
        dq_lane_valid[l] <= 1'b0;
        if (!pending[l][slot] && chance(dq_load)) begin
          dq_lane_valid[l] <= 1'b1;
          dq_lane_dump[l] <= random_dump(l * NumSlots + int'(slot), dq_count_q + 64'(l));
          pending[l][slot] = 1'b1;
        end
      end
      dq_count_q <= dq_count_q + NumLanes;
      dq_pending_q <= pending;
      idle = (dq_valid && !dq_ready) ? dq_idle_q + 1'b1 : '0;
      dq_idle_q <= idle;
      dq_ready <= chance(30) || idle >= 3'(ReadyGap - 2);
    end
  end

  always_ff @(posedge clk) begin
    dq_taken <= dq_taken + 32'(dq_valid && dq_ready);
  end

  // ---------------------------------------------------------------------------------------------
  // Report what the stimulus reached

  task automatic report();
    $display("tb: code SRAM lane requests taken %0d, answered %0d", code_taken, code_answered);
    $display("tb: APB transfers %0d, refused %0d, stalled cycles in soft reset %0d", apb_done,
             apb_refused, apb_stalled);
    $display("tb: ring records placed %0d, dropped %0d, wraps %0d", ring_placed, ring_dropped,
             ring_wraps);
    $display("tb: AXI bursts %0d, beats %0d", axi_bursts, axi_beats);
    $display("tb: dumps taken %0d", dq_taken);
    $display("tb: dump queue filled %0d times, drained after a fill %0d times",
             u_dump_queue.u_dump_queue_sva.fills_q, u_dump_queue.u_dump_queue_sva.drains_q);
  endtask

endmodule
