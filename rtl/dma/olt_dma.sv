// Dump and measurement rings

module olt_dma
  import olt_pkg::*;
  import olt_dma_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic            [               1:0] srst_req_i,
    output logic            [               1:0] srst_busy_o,
    input  logic                                 rec_valid_i,
    output logic                                 rec_ready_o,
    input  olt_dump_rec_t                        rec_i,
    input  logic                                 meas_valid_i,
    input  olt_meas_hdr_t                        meas_hdr_i,
    output logic                                 meas_rd_en_o,
    output logic            [  ChannelWidth-1:0] meas_rd_idx_o,
    input  olt_meas_entry_t                      meas_rd_data_i,
    output logic                                 meas_release_o,
    input  olt_csr_req_t                         csr_req_i,
    output olt_csr_rsp_t                         csr_rsp_o,
    output logic                                 dump_irq_o,
    output logic                                 meas_irq_o,
    output logic                                 dump_error_o,
    output logic                                 meas_error_o,
    output logic            [    AxiIdWidth-1:0] m_axi_awid_o,
    output logic            [  AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic            [               7:0] m_axi_awlen_o,
    output logic            [               2:0] m_axi_awsize_o,
    output logic            [               1:0] m_axi_awburst_o,
    output logic                                 m_axi_awlock_o,
    output logic            [               3:0] m_axi_awcache_o,
    output logic            [               2:0] m_axi_awprot_o,
    output logic            [               3:0] m_axi_awqos_o,
    output logic                                 m_axi_awvalid_o,
    input  logic                                 m_axi_awready_i,
    output logic            [  AxiDataWidth-1:0] m_axi_wdata_o,
    output logic            [AxiDataWidth/8-1:0] m_axi_wstrb_o,
    output logic                                 m_axi_wlast_o,
    output logic                                 m_axi_wvalid_o,
    input  logic                                 m_axi_wready_i,
    input  logic            [    AxiIdWidth-1:0] m_axi_bid_i,
    input  logic            [               1:0] m_axi_bresp_i,
    input  logic                                 m_axi_bvalid_i,
    output logic                                 m_axi_bready_o,

    // AXI4 read channels, held idle
    output logic [  AxiIdWidth-1:0] m_axi_arid_o,
    output logic [AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    output logic                    m_axi_arlock_o,
    output logic [             3:0] m_axi_arcache_o,
    output logic [             2:0] m_axi_arprot_o,
    output logic [             3:0] m_axi_arqos_o,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    input  logic [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o
);

  `include "olt_assert.svh"

  olt_dma_cfg_t    [NumRings-1:0]                   cfg;
  logic            [NumRings-1:0]                   layout_write;
  logic            [NumRings-1:0]                   size_write;
  logic            [NumRings-1:0]                   in_flight;
  logic                                             meas_active;
  olt_dma_status_t [NumRings-1:0]                   status;
  logic            [NumRings-1:0]                   busy;
  logic            [NumRings-1:0]                   flush;
  logic            [NumRings-1:0]                   idle;
  logic            [NumRings-1:0]                   accept;
  logic            [NumRings-1:0]                   refuse;
  logic            [NumRings-1:0]                   halted;
  logic            [NumRings-1:0][AxiAddrWidth-1:0] addr;
  logic            [NumRings-1:0]                   alloc;
  logic            [NumRings-1:0]                   drop;
  olt_dma_resp_t   [NumRings-1:0]                   resp;
  logic            [NumRings-1:0]                   irq;
  logic            [NumRings-1:0]                   error;
  olt_dma_burst_t  [NumRings-1:0]                   req;
  logic            [NumRings-1:0]                   grant;
  logic            [NumRings-1:0]                   beat_valid;
  logic            [NumRings-1:0][   BeatWidth-1:0] beat;
  logic            [NumRings-1:0]                   beat_pop;

  // Registers
  olt_dma_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .csr_req_i     (csr_req_i),
      .csr_rsp_o     (csr_rsp_o),
      .srst_busy_i   (busy),
      .flush_i       (flush),
      .status_i      (status),
      .cfg_o         (cfg),
      .in_flight_i   (in_flight),
      .layout_write_o(layout_write),
      .size_write_o  (size_write)
  );

  // Ring state
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    olt_dma_ring #(
        .RecordBlocks((r == RingMeas) ? MeasBlocks : DumpBlocks)
    ) u_ring (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cfg_i         (cfg[r]),
        .layout_write_i(layout_write[r]),
        .size_write_i  (size_write[r]),
        .status_o      (status[r]),
        .srst_req_i    (srst_req_i[r]),
        .srst_busy_o   (busy[r]),
        .idle_i        (idle[r]),
        .flush_o       (flush[r]),
        .accept_o      (accept[r]),
        .refuse_o      (refuse[r]),
        .halted_o      (halted[r]),
        .addr_o        (addr[r]),
        .alloc_i       (alloc[r]),
        .drop_i        (drop[r]),
        .resp_i        (resp[r]),
        .irq_o         (irq[r]),
        .error_o       (error[r])
    );
  end

  // Staging phase, on the free clock so that the write and read cycles keep their parity
  logic read_slot_q;
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= 1'b0;
      running_q   <= 1'b0;
    end else begin
      read_slot_q <= !read_slot_q;
      running_q   <= 1'b1;
    end
  end

  // Engine clock, stopped while both rings are idle
  logic staging_idle;
  logic meas_idle;
  logic engine_en;
  logic engine_clk;

  assign engine_en = !running_q || rec_valid_i || meas_valid_i || m_axi_bvalid_i || (|busy)
      || !staging_idle || !meas_idle || !(&idle);

  olt_clk_gate u_engine_gate (
      .clk_i(clk_i),
      .en_i (engine_en),
      .clk_o(engine_clk)
  );

  // Dump records: stage, then place each head record or drop it
  logic dump_head;
  logic dump_head_ready;

  olt_dma_staging u_staging (
      .clk_i       (engine_clk),
      .rst_ni      (rst_ni),
      .read_slot_i (read_slot_q),
      .running_i   (running_q),
      .rec_valid_i (rec_valid_i),
      .rec_i       (rec_i),
      .rec_ready_o (rec_ready_o),
      .hold_off_i  (busy[RingDump]),
      .flush_i     (flush[RingDump]),
      .head_valid_o(dump_head_ready),
      .decide_i    (alloc[RingDump] || drop[RingDump]),
      .accept_i    (alloc[RingDump]),
      .beat_valid_o(beat_valid[RingDump]),
      .beat_o      (beat[RingDump]),
      .beat_pop_i  (beat_pop[RingDump]),
      .idle_o      (staging_idle)
  );

  assign dump_head = dump_head_ready && !busy[RingDump];
  assign req[RingDump].valid = dump_head && accept[RingDump];
  assign req[RingDump].addr = addr[RingDump];
  assign req[RingDump].len = LenWidth'(DumpBeats - 1);
  assign req[RingDump].last = 1'b1;
  assign alloc[RingDump] = grant[RingDump];
  assign drop[RingDump] = dump_head && refuse[RingDump];

  // Measurement records
  olt_dma_meas #(
      .Channels(Channels)
  ) u_meas (
      .clk_i         (engine_clk),
      .rst_ni        (rst_ni),
      .meas_valid_i  (meas_valid_i),
      .meas_hdr_i    (meas_hdr_i),
      .meas_rd_en_o  (meas_rd_en_o),
      .meas_rd_idx_o (meas_rd_idx_o),
      .meas_rd_data_i(meas_rd_data_i),
      .meas_release_o(meas_release_o),
      .accept_i      (accept[RingMeas]),
      .addr_i        (addr[RingMeas]),
      .refuse_i      (refuse[RingMeas]),
      .halted_i      (halted[RingMeas]),
      .busy_i        (busy[RingMeas]),
      .idle_i        (idle[RingMeas]),
      .alloc_o       (alloc[RingMeas]),
      .drop_o        (drop[RingMeas]),
      .req_o         (req[RingMeas]),
      .grant_i       (grant[RingMeas]),
      .beat_valid_o  (beat_valid[RingMeas]),
      .beat_o        (beat[RingMeas]),
      .beat_pop_i    (beat_pop[RingMeas]),
      .active_o      (meas_active),
      .idle_o        (meas_idle)
  );

  // Records in flight hold the ring layout
  assign in_flight[RingDump] = !idle[RingDump];
  assign in_flight[RingMeas] = !idle[RingMeas] || meas_active;

  // AXI write manager
  olt_dma_axi u_axi (
      .clk_i          (engine_clk),
      .rst_ni         (rst_ni),
      .req_i          (req),
      .grant_o        (grant),
      .beat_valid_i   (beat_valid),
      .beat_i         (beat),
      .beat_pop_o     (beat_pop),
      .resp_o         (resp),
      .idle_o         (idle),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

  assign srst_busy_o  = busy;
  assign dump_irq_o   = irq[RingDump];
  assign meas_irq_o   = irq[RingMeas];
  assign dump_error_o = error[RingDump];
  assign meas_error_o = error[RingMeas];

  // Read channels held idle
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = '0;
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_arlock_o = 1'b0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o = '0;
  assign m_axi_arqos_o = '0;
  assign m_axi_arvalid_o = 1'b0;
  assign m_axi_rready_o = 1'b0;

  // Read responses never come, since no read is issued
  logic unused_read;
  assign unused_read = ^{m_axi_arready_i, m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i,
                         m_axi_rlast_i, m_axi_rvalid_i};

`ifndef SYNTHESIS
  // Nothing of the engines may move while their clock is stopped
  logic engine_event;

  assign engine_event = (rec_valid_i && rec_ready_o) || dump_head_ready || req[RingDump].valid
      || req[RingMeas].valid || (|grant) || (|alloc) || (|drop) || (|beat_valid) || (|beat_pop)
      || (|flush) || m_axi_awvalid_o || m_axi_wvalid_o || !m_axi_bready_o || m_axi_bvalid_i
      || meas_rd_en_o || meas_release_o || meas_active;

  `OLT_ASSERT(engine_quiet_a, !engine_en |-> !engine_event, clk_i, rst_ni)
  `OLT_ASSERT(engine_state_held_a, !engine_en |=> $stable({staging_idle, meas_idle, idle,
                                                           m_axi_awaddr_o, m_axi_awlen_o,
                                                           m_axi_wdata_o}), clk_i, rst_ni)
`endif

  `OLT_ASSERT(srst_ports_a, NumRings == 2, clk_i, rst_ni)
  `OLT_ASSERT(meas_release_held_a, !meas_release_o || meas_valid_i, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(srst_req_known_a, srst_req_i, clk_i, rst_ni)

endmodule
