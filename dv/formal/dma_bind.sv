// Concurrent assertions for the DMA ring and AXI write manager

`include "olt_assert.svh"

module olt_dma_ring_sva
  import olt_pkg::*;
  import olt_dma_pkg::*;
#(
    parameter int unsigned RecordBlocks = DumpBlocks
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input olt_dma_cfg_t                   cfg_i,
    input olt_dma_status_t                status_o,
    input logic                           flush_o,
    input logic                           size_write_i,
    input logic                           alloc_i,
    input logic            [IdxWidth-1:0] alloc_q,
    input olt_dma_resp_t                  resp_i,
    input logic                           busy_q,
    input logic                           halted_q,
    input logic            [AxiAddrWidth-1:0] addr_o,
    input logic                               accept_o,
    input logic                               refuse_o
);

  // Distance from one index forward to another around the ring
  function automatic logic [IdxWidth-1:0] ahead(logic [IdxWidth-1:0] from, logic [IdxWidth-1:0] to,
                                                logic [IdxWidth-1:0] size);
    return (to >= from) ? to - from : to + size - from;
  endfunction

  // Count records placed and not yet read
  logic [IdxWidth-1:0] unread_q;
  logic [IdxWidth-1:0] rd_seen_q;
  logic [IdxWidth-1:0] size_q;
  logic flush_q;
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q  <= '0;
      rd_seen_q <= '0;
      size_q    <= '0;
      flush_q   <= 1'b0;
      live_q    <= 1'b0;
    end else begin
      flush_q   <= flush_o;
      live_q    <= 1'b1;
      size_q    <= cfg_i.size;
      rd_seen_q <= (flush_o || size_write_i) ? '0 : cfg_i.rd_idx;
      if (flush_o || size_write_i) begin
        unread_q <= '0;
      end else if (flush_q || cfg_i.size != size_q) begin
        unread_q <= unread_q + IdxWidth'(alloc_i);
      end else begin
        unread_q <= unread_q + IdxWidth'(alloc_i) - ahead(rd_seen_q, cfg_i.rd_idx, cfg_i.size);
      end
    end
  end

  logic [IdxWidth-1:0] alloc_ahead;
  logic [IdxWidth-1:0] wr_ahead;

  assign alloc_ahead = ahead(rd_seen_q, alloc_q, cfg_i.size);
  assign wr_ahead = ahead(rd_seen_q, status_o.wr_idx, cfg_i.size);

  // The index checks need firmware that moves RD_IDX forward over published records only.
  // A testbench that writes RD_IDX out of that rule on purpose suspends them until the ring
  // is emptied by a soft reset or a SIZE write.
  logic rule_kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_kept_q <= 1'b1;
    end else if (flush_o || size_write_i) begin
      rule_kept_q <= 1'b1;
    end else if (!flush_q && cfg_i.size == size_q
                 && ahead(rd_seen_q, cfg_i.rd_idx, cfg_i.size) > wr_ahead) begin
      rule_kept_q <= 1'b0;
    end
  end

  `OLT_ASSERT(
      dma_idx_below_size_a,
      (alloc_q < cfg_i.size && status_o.wr_idx < cfg_i.size) || (alloc_q == '0 && status_o.wr_idx == '0),
      clk_i, rst_ni)
  `OLT_ASSERT(dma_wr_behind_alloc_a, cfg_i.size >= 16'd2 && rule_kept_q |-> wr_ahead <= alloc_ahead,
              clk_i, rst_ni)
  `OLT_ASSERT(
      dma_full_check_a,
      cfg_i.size >= 16'd2 && live_q && rule_kept_q |-> unread_q < cfg_i.size && alloc_ahead == unread_q,
      clk_i, rst_ni)

  // A record is placed at BASE + index x record size, for every index below SIZE
  `OLT_ASSERT(
      dma_record_addr_a,
      alloc_i |-> addr_o == {cfg_i.base, {BlockShift{1'b0}}} + AxiAddrWidth'(alloc_q) * AxiAddrWidth'(RecordBlocks << BlockShift),
      clk_i, rst_ni)

  // Note an error response anywhere in the record being answered
  logic record_error_q;
  logic good_end;

  assign good_end = resp_i.valid && resp_i.last && !resp_i.resp[1] && !record_error_q
      && !halted_q && !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_error_q <= 1'b0;
    end else if (flush_o || (resp_i.valid && resp_i.last)) begin
      record_error_q <= 1'b0;
    end else if (resp_i.valid && resp_i.resp[1]) begin
      record_error_q <= 1'b1;
    end
  end

  // Step an index with wrap at SIZE
  function automatic logic [IdxWidth-1:0] step(logic [IdxWidth-1:0] idx, logic [IdxWidth-1:0] size);
    return (idx + 1'b1 >= size) ? '0 : idx + 1'b1;
  endfunction

  // A decision at an open ring sees RD_IDX as it stood one cycle earlier
  `OLT_ASSERT(
      dma_room_rule_a,
      (accept_o || refuse_o) && cfg_i.enable && !halted_q && !busy_q && cfg_i.size >= 16'd2 |-> accept_o == (step(alloc_q, cfg_i.size) != $past(cfg_i.rd_idx)),
      clk_i, rst_ni)

  `OLT_ASSERT(
      dma_publish_on_last_a,
      live_q && !$past(flush_o) && !$past(size_write_i) && status_o.wr_idx != $past(status_o.wr_idx) |-> $past(good_end) && status_o.wr_idx == step($past(status_o.wr_idx), cfg_i.size),
      clk_i, rst_ni)

endmodule

module olt_dma_axi_sva
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input olt_dma_burst_t [      NumRings-1:0] req_i,
    input logic           [      NumRings-1:0] grant_o,
    input logic           [      NumRings-1:0] beat_valid_i,
    input logic           [      NumRings-1:0] beat_pop_o,
    input olt_dma_resp_t  [      NumRings-1:0] resp_o,
    input logic           [    AxiIdWidth-1:0] m_axi_awid_o,
    input logic           [  AxiAddrWidth-1:0] m_axi_awaddr_o,
    input logic           [               7:0] m_axi_awlen_o,
    input logic           [               2:0] m_axi_awsize_o,
    input logic           [               1:0] m_axi_awburst_o,
    input logic                                m_axi_awlock_o,
    input logic           [               3:0] m_axi_awcache_o,
    input logic           [               2:0] m_axi_awprot_o,
    input logic           [               3:0] m_axi_awqos_o,
    input logic                                m_axi_awvalid_o,
    input logic                                m_axi_awready_i,
    input logic           [AxiDataWidth/8-1:0] m_axi_wstrb_o,
    input logic                                m_axi_wlast_o,
    input logic                                m_axi_wvalid_o,
    input logic                                m_axi_wready_i,
    input logic           [               1:0] m_axi_bresp_i,
    input logic                                m_axi_bvalid_i,
    input logic                                m_axi_bready_o
);

  localparam int unsigned TallyWidth = 5;
  localparam int unsigned Slots = 16;
  localparam int unsigned QueueIdxWidth = 4;
  localparam int unsigned PageBeats = 512;

  logic aw_take;
  logic w_take;
  logic b_take;
  logic grant_ring;

  assign aw_take = m_axi_awvalid_o && m_axi_awready_i;
  assign w_take = m_axi_wvalid_o && m_axi_wready_i;
  assign b_take = m_axi_bvalid_i && m_axi_bready_o;
  assign grant_ring = grant_o[RingMeas];

  logic [AxiAddrWidth-1:0] granted_addr;
  logic [LenWidth-1:0] granted_len;

  assign granted_addr = req_i[grant_ring].addr;
  assign granted_len  = req_i[grant_ring].len;

  // Count grants, addresses, data bursts, beats taken from the rings and responses
  logic [TallyWidth-1:0] grant_count_q;
  logic [TallyWidth-1:0] aw_count_q;
  logic [TallyWidth-1:0] w_count_q;
  logic [TallyWidth-1:0] b_count_q;
  logic [TallyWidth-1:0] pop_count_q;
  logic [3:0] beat_q;
  logic [3:0] pop_beat_q;
  logic [Slots-1:0] ring_q;
  logic [Slots-1:0] last_q;
  logic [Slots-1:0][LenWidth-1:0] len_q;
  logic [QueueIdxWidth-1:0] w_slot;
  logic [QueueIdxWidth-1:0] b_slot;
  logic [QueueIdxWidth-1:0] pop_slot;

  assign w_slot   = w_count_q[QueueIdxWidth-1:0];
  assign b_slot   = b_count_q[QueueIdxWidth-1:0];
  assign pop_slot = pop_count_q[QueueIdxWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_count_q <= '0;
      aw_count_q    <= '0;
      w_count_q     <= '0;
      b_count_q     <= '0;
      pop_count_q   <= '0;
      beat_q        <= '0;
      pop_beat_q    <= '0;
    end else begin
      grant_count_q <= grant_count_q + TallyWidth'(|grant_o);
      aw_count_q    <= aw_count_q + TallyWidth'(aw_take);
      w_count_q     <= w_count_q + TallyWidth'(w_take && m_axi_wlast_o);
      b_count_q     <= b_count_q + TallyWidth'(b_take);
      if (w_take) begin
        beat_q <= m_axi_wlast_o ? '0 : beat_q + 1'b1;
      end
      if (|beat_pop_o) begin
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
    if (|grant_o) begin
      ring_q[grant_count_q[QueueIdxWidth-1:0]] <= grant_ring;
      last_q[grant_count_q[QueueIdxWidth-1:0]] <= req_i[grant_ring].last;
      len_q[grant_count_q[QueueIdxWidth-1:0]]  <= req_i[grant_ring].len;
    end
  end

  logic [TallyWidth-1:0] in_flight;
  logic [TallyWidth-1:0] addr_ahead;
  logic [TallyWidth-1:0] pop_ahead;

  assign in_flight  = aw_count_q - b_count_q;
  assign addr_ahead = aw_count_q - w_count_q;
  assign pop_ahead  = aw_count_q - pop_count_q;

  `OLT_ASSERT(dma_w_after_aw_a, m_axi_wvalid_o |-> addr_ahead != '0, clk_i, rst_ni)
  `OLT_ASSERT(dma_w_beats_a,
              w_take |-> m_axi_wlast_o == (beat_q == len_q[w_slot]) && beat_q <= len_q[w_slot],
              clk_i, rst_ni)
  `OLT_ASSERT(
      dma_w_source_a,
      |beat_pop_o |-> pop_ahead != '0 && pop_ahead <= TallyWidth'(AxiMaxOutstanding) && beat_pop_o[ring_q[pop_slot]] && !beat_pop_o[!ring_q[pop_slot]] && beat_valid_i[ring_q[pop_slot]],
      clk_i, rst_ni)
  `OLT_ASSERT(
      dma_outstanding_a,
      in_flight <= TallyWidth'(AxiMaxOutstanding) && (grant_count_q - b_count_q) <= TallyWidth'(AxiMaxOutstanding),
      clk_i, rst_ni)
  `OLT_ASSERT(
      dma_aw_fixed_a,
      m_axi_awvalid_o |-> m_axi_awid_o == '0 && m_axi_awsize_o == 3'(BeatShift) && m_axi_awburst_o == 2'b01 && !m_axi_awlock_o && m_axi_awcache_o == 4'b0011 && m_axi_awprot_o == '0 && m_axi_awqos_o == '0 && m_axi_wstrb_o == '1,
      clk_i, rst_ni)
  `OLT_ASSERT(
      dma_aw_in_page_a,
      m_axi_awvalid_o |-> (10'(m_axi_awaddr_o[11:BeatShift]) + 10'(m_axi_awlen_o)) < 10'(PageBeats),
      clk_i, rst_ni)
  `OLT_ASSERT(dma_aw_as_granted_a, |grant_o |=> m_axi_awvalid_o && m_axi_awaddr_o == $past
                                   (granted_addr) && m_axi_awlen_o == 8'($past(granted_len)),
              clk_i, rst_ni)
  `OLT_ASSERT(dma_meas_first_a, grant_o[RingDump] |-> !req_i[RingMeas].valid && !grant_o[RingMeas],
              clk_i, rst_ni)
  `OLT_ASSERT(dma_resp_routed_a, (resp_o[0].valid || resp_o[1].valid) == b_take, clk_i, rst_ni)
  `OLT_ASSERT(
      dma_resp_ring_a,
      b_take |-> resp_o[ring_q[b_slot]].valid && resp_o[ring_q[b_slot]].last == last_q[b_slot] && resp_o[ring_q[b_slot]].resp == m_axi_bresp_i,
      clk_i, rst_ni)

endmodule

bind olt_dma_ring olt_dma_ring_sva #(
    .RecordBlocks(RecordBlocks)
) u_ring_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .status_o    (status_o),
    .flush_o     (flush_o),
    .size_write_i(size_write_i),
    .alloc_i     (alloc_i),
    .alloc_q     (alloc_q),
    .resp_i      (resp_i),
    .busy_q      (busy_q),
    .halted_q    (halted_q),
    .addr_o      (addr_o),
    .accept_o    (accept_o),
    .refuse_o    (refuse_o)
);

bind olt_dma_axi olt_dma_axi_sva u_axi_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (req_i),
    .grant_o        (grant_o),
    .beat_valid_i   (beat_valid_i),
    .beat_pop_o     (beat_pop_o),
    .resp_o         (resp_o),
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
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o)
);
