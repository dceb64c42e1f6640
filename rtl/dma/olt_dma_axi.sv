// DMA AXI4 write manager

module olt_dma_axi
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  olt_dma_burst_t [      NumRings-1:0]                req_i,
    output logic           [      NumRings-1:0]                grant_o,
    input  logic           [      NumRings-1:0]                beat_valid_i,
    input  logic           [      NumRings-1:0][BeatWidth-1:0] beat_i,
    output logic           [      NumRings-1:0]                beat_pop_o,
    output olt_dma_resp_t  [      NumRings-1:0]                resp_o,
    output logic           [      NumRings-1:0]                idle_o,
    output logic           [    AxiIdWidth-1:0]                m_axi_awid_o,
    output logic           [  AxiAddrWidth-1:0]                m_axi_awaddr_o,
    output logic           [               7:0]                m_axi_awlen_o,
    output logic           [               2:0]                m_axi_awsize_o,
    output logic           [               1:0]                m_axi_awburst_o,
    output logic                                               m_axi_awlock_o,
    output logic           [               3:0]                m_axi_awcache_o,
    output logic           [               2:0]                m_axi_awprot_o,
    output logic           [               3:0]                m_axi_awqos_o,
    output logic                                               m_axi_awvalid_o,
    input  logic                                               m_axi_awready_i,
    output logic           [  AxiDataWidth-1:0]                m_axi_wdata_o,
    output logic           [AxiDataWidth/8-1:0]                m_axi_wstrb_o,
    output logic                                               m_axi_wlast_o,
    output logic                                               m_axi_wvalid_o,
    input  logic                                               m_axi_wready_i,
    input  logic           [    AxiIdWidth-1:0]                m_axi_bid_i,
    input  logic           [               1:0]                m_axi_bresp_i,
    input  logic                                               m_axi_bvalid_i,
    output logic                                               m_axi_bready_o
);

  `include "olt_assert.svh"

  localparam int unsigned QueueDepth = AxiMaxOutstanding;
  localparam int unsigned QueueIdxWidth = BurstPtrWidth - 1;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  // Bursts in flight, from grant to write response
  logic [QueueDepth-1:0] ring_q;
  logic [QueueDepth-1:0][LenWidth-1:0] len_q;
  logic [QueueDepth-1:0] last_q;
  logic [BurstPtrWidth-1:0] grant_ptr_q;
  logic [BurstPtrWidth-1:0] accept_ptr_q;
  logic [BurstPtrWidth-1:0] w_ptr_q;
  logic [BurstPtrWidth-1:0] b_ptr_q;
  logic queue_full;

  assign queue_full = (grant_ptr_q - b_ptr_q) == BurstPtrWidth'(QueueDepth);

  // Grant the measurement ring first
  logic aw_valid_q;
  logic [AxiAddrWidth-1:0] aw_addr_q;
  logic [LenWidth-1:0] aw_len_q;
  logic aw_free;
  logic aw_accept;
  logic grant_any;
  logic grant_ring;
  logic [AxiAddrWidth-1:0] granted_addr;
  logic [LenWidth-1:0] granted_len;
  logic granted_last;

  assign aw_free = !aw_valid_q || m_axi_awready_i;
  assign aw_accept = aw_valid_q && m_axi_awready_i;
  assign grant_o[RingMeas] = req_i[RingMeas].valid && aw_free && !queue_full;
  assign grant_o[RingDump] = req_i[RingDump].valid && !req_i[RingMeas].valid && aw_free
      && !queue_full;
  assign grant_any = |grant_o;
  assign grant_ring = grant_o[RingMeas];
  assign granted_addr = req_i[grant_ring].addr;
  assign granted_len = req_i[grant_ring].len;
  assign granted_last = req_i[grant_ring].last;

  always_ff @(posedge clk_i) begin
    if (grant_any) begin
      ring_q[grant_ptr_q[QueueIdxWidth-1:0]] <= grant_ring;
      len_q[grant_ptr_q[QueueIdxWidth-1:0]]  <= granted_len;
      last_q[grant_ptr_q[QueueIdxWidth-1:0]] <= granted_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (grant_any) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= granted_addr;
      aw_len_q   <= granted_len;
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  // Write data follows accepted addresses in order
  logic w_valid_q;
  logic [AxiDataWidth-1:0] w_data_q;
  logic w_last_q;
  logic [LenWidth-1:0] w_beat_q;
  logic w_burst;
  logic w_ring;
  logic w_end;
  logic w_load;

  assign w_burst = (w_ptr_q != accept_ptr_q);
  assign w_ring  = ring_q[w_ptr_q[QueueIdxWidth-1:0]];
  assign w_end   = (w_beat_q == len_q[w_ptr_q[QueueIdxWidth-1:0]]);
  assign w_load  = (!w_valid_q || m_axi_wready_i) && w_burst && beat_valid_i[w_ring];

  always_comb begin
    beat_pop_o = '0;
    beat_pop_o[w_ring] = w_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
      w_last_q  <= 1'b0;
      w_beat_q  <= '0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_data_q  <= beat_i[w_ring];
      w_last_q  <= w_end;
      w_beat_q  <= w_end ? '0 : w_beat_q + 1'b1;
    end else if (m_axi_wready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  // Write responses, in burst order
  logic bready_q;
  logic b_take;
  logic b_ring;

  assign b_take = m_axi_bvalid_i && bready_q;
  assign b_ring = ring_q[b_ptr_q[QueueIdxWidth-1:0]];

  for (genvar r = 0; r < NumRings; r++) begin : g_resp
    logic [BurstPtrWidth-1:0] count_q;

    assign resp_o[r].valid = b_take && (b_ring == 1'(r));
    assign resp_o[r].last  = last_q[b_ptr_q[QueueIdxWidth-1:0]];
    assign resp_o[r].resp  = m_axi_bresp_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + BurstPtrWidth'(grant_o[r]) - BurstPtrWidth'(resp_o[r].valid);
      end
    end

    assign idle_o[r] = (count_q == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_ptr_q  <= '0;
      accept_ptr_q <= '0;
      w_ptr_q      <= '0;
      b_ptr_q      <= '0;
      bready_q     <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (grant_any) begin
        grant_ptr_q <= grant_ptr_q + 1'b1;
      end
      if (aw_accept) begin
        accept_ptr_q <= accept_ptr_q + 1'b1;
      end
      if (w_load && w_end) begin
        w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (b_take) begin
        b_ptr_q <= b_ptr_q + 1'b1;
      end
    end
  end

  // Fixed write attributes
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = 8'(aw_len_q);
  assign m_axi_awsize_o = 3'(BeatShift);
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = CacheModifiable;
  assign m_axi_awprot_o = '0;
  assign m_axi_awqos_o = '0;
  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_wdata_o = w_data_q;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = w_last_q;
  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_bready_o = bready_q;

  // Interface rules
  `OLT_ASSERT_STABLE_VALID(aw_stable_a, m_axi_awvalid_o, m_axi_awready_i, {
                           m_axi_awaddr_o, m_axi_awlen_o}, clk_i, rst_ni)
  `OLT_ASSERT_STABLE_VALID(w_stable_a, m_axi_wvalid_o, m_axi_wready_i, {
                           m_axi_wdata_o, m_axi_wlast_o}, clk_i, rst_ni)
  `OLT_ASSERT(
      aw_in_page_a,
      !m_axi_awvalid_o || ((10'(m_axi_awaddr_o[11:BeatShift]) + 10'(m_axi_awlen_o)) < 10'd512),
      clk_i, rst_ni)
  `OLT_ASSERT(outstanding_bound_a, (grant_ptr_q - b_ptr_q) <= BurstPtrWidth'(QueueDepth), clk_i,
              rst_ni)
  `OLT_ASSERT(resp_after_data_a, !m_axi_bvalid_i || (b_ptr_q != w_ptr_q), clk_i, rst_ni)
  `OLT_ASSERT(resp_id_a, !m_axi_bvalid_i || (m_axi_bid_i == '0), clk_i, rst_ni)
  `OLT_ASSERT(grant_one_hot_a, !(grant_o[RingMeas] && grant_o[RingDump]), clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(bvalid_known_a, m_axi_bvalid_i, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(awready_known_a, m_axi_awready_i, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(wready_known_a, m_axi_wready_i, clk_i, rst_ni)

endmodule
