// Dump queue to the loop engine

module olt_dump_queue
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Lane dumps, all lanes on one slot in a cycle
    input logic      [ NumLanes-1:0] lane_valid_i,
    input logic      [SlotWidth-1:0] lane_slot_i,
    input olt_dump_t [ NumLanes-1:0] lane_dump_i,

    // Stream to the loop engine
    output logic      dump_valid_o,
    input  logic      dump_ready_i,
    output olt_dump_t dump_o,

    // A channel dumped while its previous dump was still queued
    output logic overflow_o
);

  `include "olt_assert.svh"

  localparam int unsigned OrderDepth = NumChannels;
  localparam int unsigned OrderPtrWidth = $clog2(OrderDepth);

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [NumLanes-1:0]  lanes;
  } order_t;

  // Channels with a dump in the queue
  logic [NumLanes-1:0][NumSlots-1:0] queued_q;
  logic [NumLanes-1:0] accept;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      accept[l] = lane_valid_i[l] && !queued_q[l][lane_slot_i];
    end
  end

  assign overflow_o = (lane_valid_i & ~accept) != '0;

  // Per-lane dump stores
  logic [NumLanes-1:0] store_re;
  logic [SlotWidth-1:0] store_raddr;
  olt_dump_t [NumLanes-1:0] store_rdata;

  for (genvar l = 0; l < NumLanes; l++) begin : g_store
    olt_bank_ram #(
        .Width($bits(olt_dump_t))
    ) u_store (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (accept[l]),
        .waddr_i(lane_slot_i),
        .wdata_i(lane_dump_i[l]),
        .re_i   (store_re[l]),
        .raddr_i(store_raddr),
        .rdata_o(store_rdata[l])
    );
  end

  // Dump order, one entry per cycle that dumped
  logic order_push;
  logic order_fetch;
  logic [OrderPtrWidth-1:0] order_wr_q;
  logic [OrderPtrWidth-1:0] order_rd_q;
  logic [OrderPtrWidth:0] order_count_q;
  order_t order_rdata;

  assign order_push = accept != '0;

  olt_bank_ram #(
      .Width($bits(order_t)),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (order_push),
      .waddr_i(order_wr_q),
      .wdata_i({lane_slot_i, accept}),
      .re_i   (order_fetch),
      .raddr_i(order_rd_q),
      .rdata_o(order_rdata)
  );

  // Head entry and the lane it serves next
  logic head_valid_q;
  logic fetch_q;
  order_t head_q;
  logic issue;
  logic [LaneWidth-1:0] issue_lane;
  logic [NumLanes-1:0] head_lanes;
  logic out_valid_q;
  logic [LaneWidth-1:0] out_lane_q;

  always_comb begin
    head_lanes = fetch_q ? order_rdata.lanes : head_q.lanes;
    issue_lane = '0;
    for (int l = NumLanes - 1; l >= 0; l--) begin
      if (head_lanes[l]) begin
        issue_lane = LaneWidth'(l);
      end
    end
  end

  assign issue = (head_valid_q || fetch_q) && (!out_valid_q || dump_ready_i);
  assign store_raddr = fetch_q ? order_rdata.slot : head_q.slot;
  assign store_re = issue ? NumLanes'(1) << issue_lane : '0;
  assign order_fetch = order_count_q != '0 && !head_valid_q && !fetch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
      order_count_q <= '0;
      head_valid_q <= 1'b0;
      fetch_q <= 1'b0;
      head_q <= '0;
      out_valid_q <= 1'b0;
      out_lane_q <= '0;
      queued_q <= '0;
    end else if (flush_i) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
      order_count_q <= '0;
      head_valid_q <= 1'b0;
      fetch_q <= 1'b0;
      out_valid_q <= 1'b0;
      queued_q <= '0;
    end else begin
      if (order_push) begin
        order_wr_q <= order_wr_q == OrderPtrWidth'(OrderDepth - 1) ?
            '0 : order_wr_q + OrderPtrWidth'(1);
      end
      if (order_fetch) begin
        order_rd_q <= order_rd_q == OrderPtrWidth'(OrderDepth - 1) ?
            '0 : order_rd_q + OrderPtrWidth'(1);
      end
      order_count_q <= order_count_q + (OrderPtrWidth + 1)'(order_push) -
          (OrderPtrWidth + 1)'(order_fetch);
      fetch_q <= order_fetch;

      // Take the fetched entry and clear each lane as it is served
      if (fetch_q || head_valid_q) begin
        head_q.slot  <= store_raddr;
        head_q.lanes <= issue ? head_lanes & ~(NumLanes'(1) << issue_lane) : head_lanes;
        head_valid_q <= issue ? (head_lanes & ~(NumLanes'(1) << issue_lane)) != '0 : 1'b1;
      end

      if (issue) begin
        out_valid_q <= 1'b1;
        out_lane_q  <= issue_lane;
      end else if (dump_ready_i) begin
        out_valid_q <= 1'b0;
      end

      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (accept[l]) begin
          queued_q[l][lane_slot_i] <= 1'b1;
        end
      end
      if (issue) begin
        queued_q[issue_lane][store_raddr] <= 1'b0;
      end
    end
  end

  assign dump_valid_o = out_valid_q;
  assign dump_o = store_rdata[out_lane_q];

  `OLT_ASSERT_NEVER(overflow_a, overflow_o, clk_i, rst_ni)
  `OLT_ASSERT(order_bound_a, order_count_q <= (OrderPtrWidth + 1)'(OrderDepth), clk_i, rst_ni)
  `OLT_ASSERT_STABLE_VALID(dump_stable_a, dump_valid_o, dump_ready_i, dump_o, clk_i, rst_ni)
  `OLT_ASSERT(head_lanes_a, !head_valid_q || head_q.lanes != '0, clk_i, rst_ni)

endmodule
