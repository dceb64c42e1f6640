// Top-level cover points

`include "olt_assert.svh"

module olt_top_cover
  import olt_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    band0_valid_i,
  input logic                    band1_valid_i,
  input logic                    psel_i,
  input logic                    penable_i,
  input logic                    pready_o,
  input logic                    pslverr_o,
  input logic                    m_axi_awvalid_o,
  input logic                    m_axi_awready_i,
  input logic [7:0]              m_axi_awlen_o,
  input logic                    m_axi_wvalid_o,
  input logic                    m_axi_wready_i,
  input logic                    m_axi_bvalid_i,
  input logic                    m_axi_bready_o,
  input logic [1:0]              m_axi_bresp_i,
  input logic                    irq_o,
  input logic                    pps_o,
  input logic                    time_mark_i
);

  localparam int unsigned GapWidth = 6;

  logic                aw_done;
  logic                b_done;
  logic [3:0]          outstanding_q;
  logic [GapWidth-1:0] band0_gap_q;
  logic [GapWidth-1:0] band1_gap_q;

  assign aw_done = m_axi_awvalid_o && m_axi_awready_i;
  assign b_done  = m_axi_bvalid_i && m_axi_bready_o;

  // Count write bursts between address and response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 4'(aw_done) - 4'(b_done);
    end
  end

  // Count cycles since each band's last strobe, saturating; start saturated so that the first strobe counts as neither
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band0_gap_q <= '1;
      band1_gap_q <= '1;
    end else begin
      band0_gap_q <= band0_valid_i ? '0 : (&band0_gap_q ? band0_gap_q : band0_gap_q + 1'b1);
      band1_gap_q <= band1_valid_i ? '0 : (&band1_gap_q ? band1_gap_q : band1_gap_q + 1'b1);
    end
  end

  // APB
  `OLT_COVER(cover_apb_refused, psel_i && penable_i && pready_o && pslverr_o, clk_i, rst_ni)
  `OLT_COVER(cover_apb_stall, psel_i && penable_i && !pready_o ##1 psel_i && penable_i && !pready_o ##1
             psel_i && penable_i && !pready_o, clk_i, rst_ni)

  // AXI writes
  `OLT_COVER(cover_aw_stall, m_axi_awvalid_o && !m_axi_awready_i, clk_i, rst_ni)
  `OLT_COVER(cover_w_stall, m_axi_wvalid_o && !m_axi_wready_i, clk_i, rst_ni)
  `OLT_COVER(cover_burst_16, aw_done && m_axi_awlen_o == 8'd15, clk_i, rst_ni)
  `OLT_COVER(cover_eight_outstanding, outstanding_q == 4'd8, clk_i, rst_ni)
  `OLT_COVER(cover_slverr, b_done && m_axi_bresp_i == 2'b10, clk_i, rst_ni)
  `OLT_COVER(cover_decerr, b_done && m_axi_bresp_i == 2'b11, clk_i, rst_ni)

  // Samples
  `OLT_COVER(cover_band_strobes_together, band0_valid_i && band1_valid_i, clk_i, rst_ni)
  `OLT_COVER(cover_band0_strobe_missing, band0_valid_i && band0_gap_q > 6'd12 && band0_gap_q < 6'd40,
             clk_i, rst_ni)
  `OLT_COVER(cover_band1_strobe_missing, band1_valid_i && band1_gap_q > 6'd12 && band1_gap_q < 6'd40,
             clk_i, rst_ni)
  `OLT_COVER(cover_band_strobe_doubled, (band0_valid_i && band0_gap_q < 6'd10) ||
             (band1_valid_i && band1_gap_q < 6'd10), clk_i, rst_ni)

  // Interrupt, PPS and time mark
  `OLT_COVER(cover_irq_rise, $rose(irq_o), clk_i, rst_ni)
  `OLT_COVER(cover_irq_fall, $fell(irq_o), clk_i, rst_ni)
  `OLT_COVER(cover_pps_rise, $rose(pps_o), clk_i, rst_ni)
  `OLT_COVER(cover_time_mark_edge, $rose(time_mark_i), clk_i, rst_ni)

endmodule

bind olt_top olt_top_cover u_top_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .band0_valid_i  (band0_valid_i),
  .band1_valid_i  (band1_valid_i),
  .psel_i         (psel_i),
  .penable_i      (penable_i),
  .pready_o       (pready_o),
  .pslverr_o      (pslverr_o),
  .m_axi_awvalid_o(m_axi_awvalid_o),
  .m_axi_awready_i(m_axi_awready_i),
  .m_axi_awlen_o  (m_axi_awlen_o),
  .m_axi_wvalid_o (m_axi_wvalid_o),
  .m_axi_wready_i (m_axi_wready_i),
  .m_axi_bvalid_i (m_axi_bvalid_i),
  .m_axi_bready_o (m_axi_bready_o),
  .m_axi_bresp_i  (m_axi_bresp_i),
  .irq_o          (irq_o),
  .pps_o          (pps_o),
  .time_mark_i    (time_mark_i)
);
