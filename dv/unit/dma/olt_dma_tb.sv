// DMA unit testbench wrapper

module olt_dma_tb
  import olt_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [1:0] srst_req_i,
    output logic [1:0] srst_busy_o,
    output logic [31:0] engine_edges_o,

    // Dump record fields
    input  logic              rec_valid_i,
    output logic              rec_ready_o,
    input  logic [63:0]       rec_count_i,
    input  logic [ 6:0]       rec_channel_i,
    input  logic              rec_saturated_i,
    input  logic [ 2:0]       rec_lock_i,
    input  logic              rec_zero_power_i,
    input  logic [ 3:0]       rec_carr_gen_i,
    input  logic [ 3:0]       rec_code_gen_i,
    input  logic [ 4:0]       rec_int_len_i,
    input  logic              rec_carr_mode_i,
    input  logic              rec_code_mode_i,
    input  logic [15:0]       rec_cn0_i,
    input  logic [ 4:0][23:0] rec_corr_i_i,
    input  logic [ 4:0][23:0] rec_corr_q_i,
    input  logic [15:0]       rec_phase_disc_i,
    input  logic [15:0]       rec_freq_disc_i,
    input  logic [15:0]       rec_code_disc_i,
    input  logic [31:0]       rec_carr_rate_i,
    input  logic [31:0]       rec_code_rate_i,

    // Measurement latch fields
    input  logic        meas_valid_i,
    input  logic [63:0] hdr_count_i,
    input  logic [31:0] hdr_seq_i,
    input  logic [31:0] hdr_dropped_i,
    input  logic [95:0] hdr_valid_i,
    output logic        meas_rd_en_o,
    output logic [ 6:0] meas_rd_idx_o,
    input  logic [31:0] ent_code_frac_i,
    input  logic [13:0] ent_chip_i,
    input  logic [ 4:0] ent_epoch_i,
    input  logic [31:0] ent_carr_phase_i,
    input  logic [31:0] ent_carr_cycles_i,
    input  logic [ 9:0] ent_sec_i,
    input  logic [ 6:0] ent_channel_i,
    input  logic        ent_valid_i,
    input  logic [ 2:0] ent_lock_i,
    input  logic [15:0] ent_cn0_i,
    input  logic [ 3:0] ent_carr_gen_i,
    input  logic [ 3:0] ent_code_gen_i,
    input  logic [31:0] ent_carr_rate_i,
    input  logic [31:0] ent_code_rate_i,
    output logic        meas_release_o,

    // Register port
    input  logic        csr_valid_i,
    input  logic        csr_write_i,
    input  logic [19:0] csr_addr_i,
    input  logic [31:0] csr_wdata_i,
    output logic        csr_ready_o,
    output logic        csr_err_o,
    output logic [31:0] csr_rdata_o,

    output logic dump_irq_o,
    output logic meas_irq_o,
    output logic dump_error_o,
    output logic meas_error_o,

    // AXI4 write manager
    output logic [ 3:0] m_axi_awid_o,
    output logic [39:0] m_axi_awaddr_o,
    output logic [ 7:0] m_axi_awlen_o,
    output logic [ 2:0] m_axi_awsize_o,
    output logic [ 1:0] m_axi_awburst_o,
    output logic        m_axi_awlock_o,
    output logic [ 3:0] m_axi_awcache_o,
    output logic [ 2:0] m_axi_awprot_o,
    output logic [ 3:0] m_axi_awqos_o,
    output logic        m_axi_awvalid_o,
    input  logic        m_axi_awready_i,
    output logic [63:0] m_axi_wdata_o,
    output logic [ 7:0] m_axi_wstrb_o,
    output logic        m_axi_wlast_o,
    output logic        m_axi_wvalid_o,
    input  logic        m_axi_wready_i,
    input  logic [ 3:0] m_axi_bid_i,
    input  logic [ 1:0] m_axi_bresp_i,
    input  logic        m_axi_bvalid_i,
    output logic        m_axi_bready_o
);

  olt_dump_rec_t   rec;
  olt_meas_hdr_t   hdr;
  olt_meas_entry_t entry;
  olt_csr_req_t    csr_req;
  olt_csr_rsp_t    csr_rsp;

  // Pack the records by field name
  always_comb begin
    rec            = '0;
    rec.count      = rec_count_i;
    rec.channel    = rec_channel_i;
    rec.saturated  = rec_saturated_i;
    rec.lock.phase = rec_lock_i[0];
    rec.lock.freq  = rec_lock_i[1];
    rec.lock.code  = rec_lock_i[2];
    rec.zero_power = rec_zero_power_i;
    rec.carr_gen   = rec_carr_gen_i;
    rec.code_gen   = rec_code_gen_i;
    rec.int_len    = rec_int_len_i;
    rec.carr_mode  = olt_loop_mode_e'(rec_carr_mode_i);
    rec.code_mode  = olt_loop_mode_e'(rec_code_mode_i);
    rec.cn0        = rec_cn0_i;
    for (int t = 0; t < NumTaps; t++) begin
      rec.corr[t].i = rec_corr_i_i[t];
      rec.corr[t].q = rec_corr_q_i[t];
    end
    rec.phase_disc = rec_phase_disc_i;
    rec.freq_disc  = rec_freq_disc_i;
    rec.code_disc  = rec_code_disc_i;
    rec.carr_rate  = rec_carr_rate_i;
    rec.code_rate  = rec_code_rate_i;
  end

  always_comb begin
    hdr            = '0;
    hdr.count      = hdr_count_i;
    hdr.seq_number = hdr_seq_i;
    hdr.dropped    = hdr_dropped_i;
    hdr.valid      = hdr_valid_i;
  end

  always_comb begin
    entry             = '0;
    entry.code_frac   = ent_code_frac_i;
    entry.chip        = ent_chip_i;
    entry.epoch_count = ent_epoch_i;
    entry.carr_phase  = ent_carr_phase_i;
    entry.carr_cycles = ent_carr_cycles_i;
    entry.sec_index   = ent_sec_i;
    entry.channel     = ent_channel_i;
    entry.valid       = ent_valid_i;
    entry.lock.phase  = ent_lock_i[0];
    entry.lock.freq   = ent_lock_i[1];
    entry.lock.code   = ent_lock_i[2];
    entry.cn0         = ent_cn0_i;
    entry.carr_gen    = ent_carr_gen_i;
    entry.code_gen    = ent_code_gen_i;
    entry.carr_rate   = ent_carr_rate_i;
    entry.code_rate   = ent_code_rate_i;
  end

  assign csr_req.valid = csr_valid_i;
  assign csr_req.write = csr_write_i;
  assign csr_req.addr  = csr_addr_i;
  assign csr_req.wdata = csr_wdata_i;
  assign csr_ready_o   = csr_rsp.ready;
  assign csr_err_o     = csr_rsp.err;
  assign csr_rdata_o   = csr_rsp.rdata;

  olt_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .srst_req_i     (srst_req_i),
      .srst_busy_o    (srst_busy_o),
      .rec_valid_i    (rec_valid_i),
      .rec_ready_o    (rec_ready_o),
      .rec_i          (rec),
      .meas_valid_i   (meas_valid_i),
      .meas_hdr_i     (hdr),
      .meas_rd_en_o   (meas_rd_en_o),
      .meas_rd_idx_o  (meas_rd_idx_o),
      .meas_rd_data_i (entry),
      .meas_release_o (meas_release_o),
      .csr_req_i      (csr_req),
      .csr_rsp_o      (csr_rsp),
      .dump_irq_o     (dump_irq_o),
      .meas_irq_o     (meas_irq_o),
      .dump_error_o   (dump_error_o),
      .meas_error_o   (meas_error_o),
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
      .m_axi_arid_o   (),
      .m_axi_araddr_o (),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arlock_o (),
      .m_axi_arcache_o(),
      .m_axi_arprot_o (),
      .m_axi_arqos_o  (),
      .m_axi_arvalid_o(),
      .m_axi_arready_i(1'b0),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o ()
  );

  // Count the edges of the gated engine clock
  logic [31:0] engine_edges_q;

  always_ff @(posedge u_dma.engine_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_edges_q <= '0;
    end else begin
      engine_edges_q <= engine_edges_q + 32'd1;
    end
  end

  assign engine_edges_o = engine_edges_q;

endmodule
