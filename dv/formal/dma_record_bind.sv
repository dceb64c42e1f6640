// Concurrent assertions for the DMA record sources

`include "olt_assert.svh"

module olt_dma_sva
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input olt_dma_cfg_t   [      NumRings-1:0] cfg,
    input logic           [      NumRings-1:0] size_write,
    input logic           [      NumRings-1:0] flush,
    input logic           [      NumRings-1:0] alloc,
    input logic           [      NumRings-1:0] grant,
    input olt_dma_burst_t [      NumRings-1:0] req,
    input logic           [      NumRings-1:0] halted,
    input logic           [      NumRings-1:0] busy
);

  localparam int unsigned SentWidth = MeasBeatWidth + 1;

  olt_dma_cfg_t meas_cfg;
  olt_dma_burst_t meas_req;

  assign meas_cfg = cfg[RingMeas];
  assign meas_req = req[RingMeas];

  // Count measurement slots from zero, the way firmware numbers them
  logic [IdxWidth-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (size_write[RingMeas] || flush[RingMeas]) begin
      slot_q <= '0;
    end else if (alloc[RingMeas]) begin
      slot_q <= (slot_q + 1'b1 >= meas_cfg.size) ? '0 : slot_q + 1'b1;
    end
  end

  // Follow the open measurement record
  logic [AxiAddrWidth-1:0] record_start_q;
  logic [SentWidth-1:0] sent_q;
  logic open_q;
  logic [SentWidth-1:0] sent_after;

  assign sent_after = sent_q + SentWidth'(meas_req.len) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_start_q <= '0;
      sent_q         <= '0;
      open_q         <= 1'b0;
    end else if (alloc[RingMeas]) begin
      record_start_q <= {meas_cfg.base, {BlockShift{1'b0}}}
          + AxiAddrWidth'(slot_q) * AxiAddrWidth'(MeasRecordBytes);
      sent_q <= '0;
      open_q <= 1'b1;
    end else if (halted[RingMeas] || busy[RingMeas]) begin
      open_q <= 1'b0;
    end else if (grant[RingMeas]) begin
      sent_q <= sent_after;
      if (meas_req.last) begin
        open_q <= 1'b0;
      end
    end
  end

  `OLT_ASSERT(
      dma_meas_split_a,
      grant[RingMeas] |-> open_q && meas_req.addr == record_start_q + AxiAddrWidth'({sent_q, {BeatShift{1'b0}}}) && sent_after <= SentWidth'(MeasBeats) && meas_req.last == (sent_after == SentWidth'(MeasBeats)),
      clk_i, rst_ni)
  `OLT_ASSERT(dma_no_dump_in_meas_a,
              grant[RingDump] && open_q |-> halted[RingMeas] || busy[RingMeas], clk_i, rst_ni)

endmodule

bind olt_dma olt_dma_sva u_dma_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cfg       (cfg),
    .size_write(size_write),
    .flush     (flush),
    .alloc     (alloc),
    .grant     (grant),
    .req       (req),
    .halted    (halted),
    .busy      (busy)
);
