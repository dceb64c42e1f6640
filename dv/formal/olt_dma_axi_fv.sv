// DMA AXI write manager proof harness

module olt_dma_axi_fv
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input olt_dma_burst_t [NumRings-1:0]                req_i,
    input logic           [NumRings-1:0]                beat_valid_i,
    input logic           [NumRings-1:0][BeatWidth-1:0] beat_i,
    input logic                                         m_axi_awready_i,
    input logic                                         m_axi_wready_i,
    input logic                                         m_axi_bvalid_i,
    input logic           [         1:0]                m_axi_bresp_i
);

  localparam int unsigned TallyWidth = 4;
  localparam int unsigned Slots = 8;
  localparam int unsigned QueueIdxWidth = 3;
  localparam int unsigned PageBeats = 512;

  logic [NumRings-1:0] grant;
  logic [NumRings-1:0] beat_pop;
  olt_dma_resp_t [NumRings-1:0] resp;
  logic [NumRings-1:0] idle;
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
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiDataWidth/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  olt_dma_axi u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (req_i),
      .grant_o        (grant),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .beat_pop_o     (beat_pop),
      .resp_o         (resp),
      .idle_o         (idle),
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
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Count grants, addresses, data bursts and responses
  logic aw_take;
  logic w_take;
  logic b_take;
  logic [TallyWidth-1:0] grant_count_q;
  logic [TallyWidth-1:0] aw_count_q;
  logic [TallyWidth-1:0] w_count_q;
  logic [TallyWidth-1:0] b_count_q;
  logic [3:0] beat_q;
  logic [TallyWidth-1:0] pop_count_q;
  logic [3:0] pop_beat_q;
  logic [QueueIdxWidth-1:0] pop_slot;

  assign aw_take = awvalid && m_axi_awready_i;
  assign w_take  = wvalid && m_axi_wready_i;
  assign b_take  = m_axi_bvalid_i && bready;

  // Record each grant's ring, length and last flag in grant order
  logic [Slots-1:0] ring_q;
  logic [Slots-1:0] last_q;
  logic [Slots-1:0][LenWidth-1:0] len_q;
  logic [AxiAddrWidth-1:0] granted_addr_q;
  logic [LenWidth-1:0] granted_len_q;
  logic grant_ring;

  assign grant_ring = grant[RingMeas];
  assign pop_slot   = pop_count_q[QueueIdxWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_count_q <= '0;
      aw_count_q    <= '0;
      w_count_q     <= '0;
      b_count_q     <= '0;
      beat_q        <= '0;
      pop_count_q   <= '0;
      pop_beat_q    <= '0;
    end else begin
      grant_count_q <= grant_count_q + TallyWidth'(|grant);
      aw_count_q    <= aw_count_q + TallyWidth'(aw_take);
      w_count_q     <= w_count_q + TallyWidth'(w_take && wlast);
      b_count_q     <= b_count_q + TallyWidth'(b_take);
      if (w_take) begin
        beat_q <= wlast ? '0 : beat_q + 1'b1;
      end
      if (|beat_pop) begin
        if (pop_beat_q == len_q[pop_slot]) begin
          pop_beat_q  <= '0;
          pop_count_q <= pop_count_q + 1'b1;
        end else begin
          pop_beat_q <= pop_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      ring_q[grant_count_q[QueueIdxWidth-1:0]] <= grant_ring;
      last_q[grant_count_q[QueueIdxWidth-1:0]] <= req_i[grant_ring].last;
      len_q[grant_count_q[QueueIdxWidth-1:0]]  <= req_i[grant_ring].len;
      granted_addr_q                           <= req_i[grant_ring].addr;
      granted_len_q                            <= req_i[grant_ring].len;
    end
  end

  logic [TallyWidth-1:0] in_flight;
  logic [TallyWidth-1:0] addr_ahead;
  logic [TallyWidth-1:0] data_done;
  logic [QueueIdxWidth-1:0] w_slot;
  logic [QueueIdxWidth-1:0] b_slot;
  logic [TallyWidth-1:0] pop_ahead;

  assign in_flight  = aw_count_q - b_count_q;
  assign addr_ahead = aw_count_q - w_count_q;
  assign data_done  = w_count_q - b_count_q;
  assign w_slot     = w_count_q[QueueIdxWidth-1:0];
  assign b_slot     = b_count_q[QueueIdxWidth-1:0];
  assign pop_ahead  = aw_count_q - pop_count_q;

  // Sources offer bursts inside one 4 KB page; the subordinate answers only bursts whose data
  // it has taken
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      assume (!req_i[r].valid || (10'(req_i[r].addr[11:BeatShift]) + 10'(req_i[r].len))
          < 10'(PageBeats));
    end
    assume (!m_axi_bvalid_i || data_done != '0);
  end

`ifndef OLT_FV_ADDR
  // Auxiliary invariants: the tallies follow the manager's own pointers, and every slot in
  // flight holds what the manager recorded for it
  dma_tally_match_a :
  assert property (@(posedge clk_i) !rst_ni || (grant_count_q == u_dut.grant_ptr_q
      && aw_count_q == u_dut.accept_ptr_q && b_count_q == u_dut.b_ptr_q
      && pop_count_q == u_dut.w_ptr_q && pop_beat_q == u_dut.w_beat_q
      && grant_count_q - aw_count_q == TallyWidth'(u_dut.aw_valid_q)
      && (w_count_q - b_count_q) <= (aw_count_q - b_count_q)));

  for (genvar i = 0; i < Slots; i++) begin : g_slot
    logic [TallyWidth-1:0] age;

    assign age = TallyWidth'(QueueIdxWidth'(i) - b_count_q[QueueIdxWidth-1:0]);

    dma_slot_match_a :
    assert property (@(posedge clk_i) !rst_ni || age >= (grant_count_q - b_count_q)
        || (ring_q[i] == u_dut.ring_q[i] && last_q[i] == u_dut.last_q[i]
        && len_q[i] == u_dut.len_q[i]));
  end
`endif

`ifdef OLT_FV_WRITE
  // Write data never ahead of its address
  dma_w_after_aw_a :
  assert property (@(posedge clk_i) !rst_ni || !wvalid || addr_ahead != '0);

  // Every burst has exactly its length in beats
  dma_w_beats_a :
  assert property (@(posedge clk_i) !rst_ni || !w_take
      || (wlast == (beat_q == len_q[w_slot]) && beat_q <= len_q[w_slot]));

  // Beats come from the ring that owns the burst
  dma_w_source_a :
  assert property (@(posedge clk_i) !rst_ni || !(|beat_pop)
      || (pop_ahead != '0 && pop_ahead <= TallyWidth'(AxiMaxOutstanding)
      && beat_pop[ring_q[pop_slot]] && !beat_pop[!ring_q[pop_slot]]
      && beat_valid_i[ring_q[pop_slot]]));
`elsif OLT_FV_ADDR
  // One ID, fixed attributes and no burst across 4 KB
  dma_aw_fixed_a :
  assert property (@(posedge clk_i) !rst_ni || !awvalid || (awid == '0 && awsize == 3'(BeatShift)
      && awburst == 2'b01 && awlock == 1'b0 && awcache == 4'b0011 && awprot == '0
      && awqos == '0 && wstrb == '1));

  dma_aw_in_page_a :
  assert property (@(posedge clk_i) !rst_ni || !awvalid
      || (10'(awaddr[11:BeatShift]) + 10'(awlen)) < 10'(PageBeats));

  dma_aw_as_granted_a :
  assert property (@(posedge clk_i) !rst_ni || !awvalid
      || (awaddr == granted_addr_q && awlen == 8'(granted_len_q)));
`else
  // At most 8 bursts between address and response
  dma_outstanding_a :
  assert property (@(posedge clk_i) !rst_ni || (in_flight <= TallyWidth'(AxiMaxOutstanding)
      && (grant_count_q - b_count_q) <= TallyWidth'(AxiMaxOutstanding)));

  // The measurement ring wins every grant it asks for
  dma_meas_first_a :
  assert property (@(posedge clk_i) !rst_ni || (!grant[RingDump] || !req_i[RingMeas].valid)
      && !(grant[RingDump] && grant[RingMeas]) && (grant & ~{req_i[1].valid, req_i[0].valid}) == '0);

  // Each response goes to the ring of its burst with that burst's last flag
  dma_resp_routed_a :
  assert property (@(posedge clk_i) !rst_ni || (resp[0].valid || resp[1].valid) == b_take
      && (!b_take || (resp[ring_q[b_slot]].valid && !resp[!ring_q[b_slot]].valid
      && resp[ring_q[b_slot]].last == last_q[b_slot]
      && resp[ring_q[b_slot]].resp == m_axi_bresp_i)));
`endif

endmodule
