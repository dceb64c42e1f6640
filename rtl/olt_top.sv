// Olot-GNSS baseband top level

module olt_top
  import olt_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Cells = olt_acq_pkg::NumCells,
    // Preset the count of frame 0 at every enable (verification only, zero in a product build)
    parameter logic [CountWidth-1:0] CountStart = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Sample streams
    input logic       band0_valid_i,
    input logic [3:0] band0_i_i,
    input logic [3:0] band0_q_i,
    input logic       band1_valid_i,
    input logic [3:0] band1_i_i,
    input logic [3:0] band1_q_i,

    // APB4 subordinate
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [            31:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [            31:0] prdata_o,
    output logic                    pslverr_o,

    // AXI4 write manager
    output logic [    AxiIdWidth-1:0] m_axi_awid_o,
    output logic [  AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [               7:0] m_axi_awlen_o,
    output logic [               2:0] m_axi_awsize_o,
    output logic [               1:0] m_axi_awburst_o,
    output logic                      m_axi_awlock_o,
    output logic [               3:0] m_axi_awcache_o,
    output logic [               2:0] m_axi_awprot_o,
    output logic [               3:0] m_axi_awqos_o,
    output logic                      m_axi_awvalid_o,
    input  logic                      m_axi_awready_i,
    output logic [  AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiDataWidth/8-1:0] m_axi_wstrb_o,
    output logic                      m_axi_wlast_o,
    output logic                      m_axi_wvalid_o,
    input  logic                      m_axi_wready_i,
    input  logic [    AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [               1:0] m_axi_bresp_i,
    input  logic                      m_axi_bvalid_i,
    output logic                      m_axi_bready_o,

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
    output logic                    m_axi_rready_o,

    // Interrupt, PPS and time mark
    output logic irq_o,
    output logic pps_o,
    input  logic time_mark_i
);

  `include "olt_assert.svh"

  // Reset released by the time base
  logic                                 rst_n;

  // Register access
  olt_csr_req_t                         time_csr_req;
  olt_csr_rsp_t                         time_csr_rsp;
  olt_csr_req_t                         dma_csr_req;
  olt_csr_rsp_t                         dma_csr_rsp;
  olt_csr_req_t      [    NumBands-1:0] dfe_csr_req;
  olt_csr_rsp_t      [    NumBands-1:0] dfe_csr_rsp;
  olt_csr_req_t                         ctx_csr_req;
  olt_csr_rsp_t                         ctx_csr_rsp;
  olt_csr_req_t                         loop_csr_req;
  olt_csr_rsp_t                         loop_csr_rsp;
  olt_csr_req_t                         code_csr_req;
  olt_csr_rsp_t                         code_csr_rsp;
  olt_csr_req_t                         acq_csr_req;
  olt_csr_rsp_t                         acq_csr_rsp;

  logic                                 time_enable;
  logic              [     NumSrst-1:0] srst_req;
  logic              [     NumSrst-1:0] srst_busy;
  logic              [      NumIrq-1:0] irq_event;

  // Frame
  logic                                 raw_valid;
  olt_raw_sample_t   [    NumBands-1:0] raw_sample;
  logic              [    NumBands-1:0] dfe_valid;
  olt_sample_t       [    NumBands-1:0] dfe_sample;
  olt_frame_t                           frame;
  logic              [   SlotWidth-1:0] slot;

  // Tracking engine links
  olt_code_req_t     [    NumLanes-1:0] lane_code_req;
  logic              [    NumLanes-1:0] lane_code_ready;
  olt_code_rsp_t     [    NumLanes-1:0] lane_code_rsp;
  logic                                 dump_valid;
  logic                                 dump_ready;
  olt_dump_t                            dump;
  logic                                 update_valid;
  olt_update_t                          update;
  olt_cfg_write_t                       cfg_write;
  olt_commit_taken_t                    commit_taken;
  logic                                 rec_valid;
  logic                                 rec_ready;
  olt_dump_rec_t                        rec;
  logic                                 meas_valid;
  olt_meas_hdr_t                        meas_hdr;
  logic                                 meas_rd_en;
  logic              [ChannelWidth-1:0] meas_rd_idx;
  olt_meas_entry_t                      meas_rd_data;
  logic                                 meas_release;

  // Acquisition links
  olt_code_req_t                        acq_code_req;
  logic                                 acq_code_ready;
  olt_code_rsp_t                        acq_code_rsp;
  olt_handoff_req_t                     handoff_req;
  olt_handoff_rsp_t                     handoff_rsp;

  // Register file and interrupt
  olt_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .time_csr_req_o(time_csr_req),
      .time_csr_rsp_i(time_csr_rsp),
      .dma_csr_req_o (dma_csr_req),
      .dma_csr_rsp_i (dma_csr_rsp),
      .dfe_csr_req_o (dfe_csr_req),
      .dfe_csr_rsp_i (dfe_csr_rsp),
      .ctx_csr_req_o (ctx_csr_req),
      .ctx_csr_rsp_i (ctx_csr_rsp),
      .loop_csr_req_o(loop_csr_req),
      .loop_csr_rsp_i(loop_csr_rsp),
      .code_csr_req_o(code_csr_req),
      .code_csr_rsp_i(code_csr_rsp),
      .acq_csr_req_o (acq_csr_req),
      .acq_csr_rsp_i (acq_csr_rsp),
      .time_enable_o (time_enable),
      .srst_req_o    (srst_req),
      .srst_busy_i   (srst_busy),
      .irq_event_i   (irq_event),
      .irq_o         (irq_o)
  );

  // Time base and reset release
  olt_time #(
      .CountStart(CountStart)
  ) u_time (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rst_no       (rst_n),
      .enable_i     (time_enable),
      .band_valid_i ({band1_valid_i, band0_valid_i}),
      .band_sample_i({{band1_q_i, band1_i_i}, {band0_q_i, band0_i_i}}),
      .raw_valid_o  (raw_valid),
      .raw_sample_o (raw_sample),
      .dfe_valid_i  (dfe_valid),
      .dfe_sample_i (dfe_sample),
      .frame_o      (frame),
      .slot_o       (slot),
      .csr_req_i    (time_csr_req),
      .csr_rsp_o    (time_csr_rsp),
      .slip_o       (irq_event[IrqSlip]),
      .time_mark_i  (time_mark_i),
      .time_mark_o  (irq_event[IrqTimeMark]),
      .pps_o        (pps_o)
  );

  // Front ends
  for (genvar b = 0; b < NumBands; b++) begin : g_dfe
    olt_dfe u_dfe (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .raw_valid_i   (raw_valid),
        .raw_sample_i  (raw_sample[b]),
        .sample_valid_o(dfe_valid[b]),
        .sample_o      (dfe_sample[b]),
        .csr_req_i     (dfe_csr_req[b]),
        .csr_rsp_o     (dfe_csr_rsp[b]),
        .hist_o        (irq_event[IrqHist0+b])
    );
  end

  // Code SRAM and its arbiter
  olt_codemem u_codemem (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .lane_req_i  (lane_code_req),
      .lane_ready_o(lane_code_ready),
      .lane_rsp_o  (lane_code_rsp),
      .acq_req_i   (acq_code_req),
      .acq_ready_o (acq_code_ready),
      .acq_rsp_o   (acq_code_rsp),
      .csr_req_i   (code_csr_req),
      .csr_rsp_o   (code_csr_rsp)
  );

  // Channels
  olt_ctx #(
      .Lanes(Lanes)
  ) u_ctx (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .srst_req_i    (srst_req[SrstTrack]),
      .srst_busy_o   (srst_busy[SrstTrack]),
      .frame_i       (frame),
      .slot_i        (slot),
      .csr_req_i     (ctx_csr_req),
      .csr_rsp_o     (ctx_csr_rsp),
      .code_req_o    (lane_code_req[Lanes-1:0]),
      .code_ready_i  (lane_code_ready[Lanes-1:0]),
      .code_rsp_i    (lane_code_rsp[Lanes-1:0]),
      .dump_valid_o  (dump_valid),
      .dump_ready_i  (dump_ready),
      .dump_o        (dump),
      .update_valid_i(update_valid),
      .update_i      (update),
      .cfg_write_o   (cfg_write),
      .commit_taken_i(commit_taken),
      .meas_valid_o  (meas_valid),
      .meas_hdr_o    (meas_hdr),
      .meas_rd_en_i  (meas_rd_en),
      .meas_rd_idx_i (meas_rd_idx),
      .meas_rd_data_o(meas_rd_data),
      .meas_release_i(meas_release),
      .handoff_req_i (handoff_req),
      .handoff_rsp_o (handoff_rsp),
      .late_start_o  (irq_event[IrqLateStart]),
      .refused_o     (irq_event[IrqRefused]),
      .epoch_drop_o  (irq_event[IrqEpochDrop])
  );

  // Code ports of the lanes left out of a reduced tracking engine stay idle
  if (Lanes < NumLanes) begin : g_idle_lanes
    logic unused_lanes;

    assign lane_code_req[NumLanes-1:Lanes] = '0;
    assign unused_lanes = ^{lane_code_ready[NumLanes-1:Lanes], lane_code_rsp[NumLanes-1:Lanes]};
  end

  // Loop engine
  olt_loop u_loop (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .srst_req_i    (srst_req[SrstTrack]),
      .dump_valid_i  (dump_valid),
      .dump_ready_o  (dump_ready),
      .dump_i        (dump),
      .cfg_write_i   (cfg_write),
      .commit_taken_o(commit_taken),
      .update_valid_o(update_valid),
      .update_o      (update),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready),
      .rec_o         (rec),
      .csr_req_i     (loop_csr_req),
      .csr_rsp_o     (loop_csr_rsp),
      .drop_o        (irq_event[IrqDumpDrop])
  );

  // DMA rings
  olt_dma #(
      .Channels(Lanes * NumSlots)
  ) u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .srst_req_i     (srst_req[SrstMeasRing:SrstDumpRing]),
      .srst_busy_o    (srst_busy[SrstMeasRing:SrstDumpRing]),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .meas_valid_i   (meas_valid),
      .meas_hdr_i     (meas_hdr),
      .meas_rd_en_o   (meas_rd_en),
      .meas_rd_idx_o  (meas_rd_idx),
      .meas_rd_data_i (meas_rd_data),
      .meas_release_o (meas_release),
      .csr_req_i      (dma_csr_req),
      .csr_rsp_o      (dma_csr_rsp),
      .dump_irq_o     (irq_event[IrqDumpRing]),
      .meas_irq_o     (irq_event[IrqMeasRing]),
      .dump_error_o   (irq_event[IrqDumpError]),
      .meas_error_o   (irq_event[IrqMeasError]),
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
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arqos_o  (m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // Acquisition engine
  olt_acq #(
      .Cells(Cells)
  ) u_acq (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .frame_i       (frame),
      .slot_i        (slot),
      .csr_req_i     (acq_csr_req),
      .csr_rsp_o     (acq_csr_rsp),
      .srst_req_i    (srst_req[SrstAcq]),
      .srst_busy_o   (srst_busy[SrstAcq]),
      .code_req_o    (acq_code_req),
      .code_ready_i  (acq_code_ready),
      .code_rsp_i    (acq_code_rsp),
      .handoff_req_o (handoff_req),
      .handoff_rsp_i (handoff_rsp),
      .done_o        (irq_event[IrqAcqDone]),
      .handoff_fail_o(irq_event[IrqHandoffFail])
  );

endmodule
