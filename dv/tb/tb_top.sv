// Top-level testbench wrapper

module tb_top
  import olt_pkg::*;
#(
  parameter int unsigned Lanes = NumLanes,
  parameter int unsigned Cells = olt_acq_pkg::NumCells,
  parameter logic [CountWidth-1:0] CountStart = '0
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  input  logic                      band0_valid_i,
  input  logic [3:0]                band0_i_i,
  input  logic [3:0]                band0_q_i,
  input  logic                      band1_valid_i,
  input  logic [3:0]                band1_i_i,
  input  logic [3:0]                band1_q_i,

  input  logic                      psel_i,
  input  logic                      penable_i,
  input  logic                      pwrite_i,
  input  logic [ApbAddrWidth-1:0]   paddr_i,
  input  logic [31:0]               pwdata_i,
  input  logic [3:0]                pstrb_i,
  input  logic [2:0]                pprot_i,
  output logic                      pready_o,
  output logic [31:0]               prdata_o,
  output logic                      pslverr_o,

  output logic [AxiIdWidth-1:0]     m_axi_awid_o,
  output logic [AxiAddrWidth-1:0]   m_axi_awaddr_o,
  output logic [7:0]                m_axi_awlen_o,
  output logic [2:0]                m_axi_awsize_o,
  output logic [1:0]                m_axi_awburst_o,
  output logic                      m_axi_awlock_o,
  output logic [3:0]                m_axi_awcache_o,
  output logic [2:0]                m_axi_awprot_o,
  output logic [3:0]                m_axi_awqos_o,
  output logic                      m_axi_awvalid_o,
  input  logic                      m_axi_awready_i,
  output logic [AxiDataWidth-1:0]   m_axi_wdata_o,
  output logic [AxiDataWidth/8-1:0] m_axi_wstrb_o,
  output logic                      m_axi_wlast_o,
  output logic                      m_axi_wvalid_o,
  input  logic                      m_axi_wready_i,
  input  logic [AxiIdWidth-1:0]     m_axi_bid_i,
  input  logic [1:0]                m_axi_bresp_i,
  input  logic                      m_axi_bvalid_i,
  output logic                      m_axi_bready_o,

  output logic [AxiAddrWidth-1:0]   m_axi_araddr_o,
  output logic                      m_axi_arvalid_o,
  output logic                      m_axi_rready_o,
  output logic                      m_axi_ar_zero_o,

  output logic                      irq_o,
  output logic                      pps_o,
  input  logic                      time_mark_i,

  // Size and first count of the design, and its merge probe
  output logic [3:0]                lanes_o,
  output logic [CountWidth-1:0]     count_start_o,
  output logic                      merge_valid_o,
  output logic [ChannelWidth-1:0]   merge_channel_o,
  output logic [CountWidth-1:0]     merge_count_o
);

  // Read channel outputs folded into one check
  logic [AxiIdWidth-1:0] arid;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic [3:0]            arqos;

  // Netlists of the whole top take their sizes from synthesis
`ifdef OLT_GATES_TOP
  olt_top u_dut (
`else
  olt_top #(
    .Lanes     (Lanes),
    .Cells     (Cells),
    .CountStart(CountStart)
  ) u_dut (
`endif
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .band0_valid_i   (band0_valid_i),
    .band0_i_i       (band0_i_i),
    .band0_q_i       (band0_q_i),
    .band1_valid_i   (band1_valid_i),
    .band1_i_i       (band1_i_i),
    .band1_q_i       (band1_q_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .paddr_i         (paddr_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .pready_o        (pready_o),
    .prdata_o        (prdata_o),
    .pslverr_o       (pslverr_o),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awlock_o  (m_axi_awlock_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_awqos_o   (m_axi_awqos_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_arid_o    (arid),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (arlen),
    .m_axi_arsize_o  (arsize),
    .m_axi_arburst_o (arburst),
    .m_axi_arlock_o  (arlock),
    .m_axi_arcache_o (arcache),
    .m_axi_arprot_o  (arprot),
    .m_axi_arqos_o   (arqos),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (1'b0),
    .m_axi_rid_i     ('0),
    .m_axi_rdata_i   ('0),
    .m_axi_rresp_i   ('0),
    .m_axi_rlast_i   (1'b0),
    .m_axi_rvalid_i  (1'b0),
    .m_axi_rready_o  (m_axi_rready_o),
    .irq_o           (irq_o),
    .pps_o           (pps_o),
    .time_mark_i     (time_mark_i)
  );

  // Other read outputs must be zero
  assign m_axi_ar_zero_o = ~|{arid, arlen, arsize, arburst, arlock, arcache, arprot, arqos};

  assign lanes_o = 4'(Lanes);
  assign count_start_o = CountStart;

  // Read the merge probe through its hierarchical name, bit by bit in a netlist
  olt_merge_probe_t merge_probe;

`ifdef OLT_GATES_TOP
  `include "olt_gates_probe.svh"
`else
  assign merge_probe     = u_dut.u_ctx.u_shared.merge_probe;
`endif
  assign merge_valid_o   = merge_probe.valid;
  assign merge_channel_o = merge_probe.channel;
  assign merge_count_o   = merge_probe.count;

endmodule
