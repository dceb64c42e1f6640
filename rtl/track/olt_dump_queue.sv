// Dump queue to the loop engine

module olt_dump_queue
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    input logic rst_ni,

    // Lane dumps, all lanes on one slot in a cycle
    input logic      [    Lanes-1:0] lane_valid_i,
    input logic      [SlotWidth-1:0] lane_slot_i,
    input olt_dump_t [    Lanes-1:0] lane_dump_i,

    // Stream to the loop engine
    output logic      dump_valid_o,
    input  logic      dump_ready_i,
    output olt_dump_t dump_o,

    // A channel dumped while its previous dump was still queued
    output logic overflow_o
);

  `include "olt_assert.svh"

  localparam int unsigned Channels = Lanes * NumSlots;

  localparam int unsigned OrderDepth = Channels;
  localparam int unsigned OrderPtrWidth = $clog2(OrderDepth);
  localparam int unsigned DumpWidth = $bits(olt_dump_t);

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [Lanes-1:0] lanes;
  } order_t;

  // Channels with a dump in the queue
  logic [Lanes-1:0][NumSlots-1:0] queued_q;
  logic [Lanes-1:0] accept;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      accept[l] = lane_valid_i[l] && !queued_q[l][lane_slot_i];
    end
  end

  assign overflow_o = (lane_valid_i & ~accept) != '0;

  // Head entry and the lane it serves next
  logic head_valid_q;
  order_t head_q;
  logic [LaneWidth-1:0] issue_lane;
  logic issue_want;
  logic issue;
  logic out_valid_q;
  logic [LaneWidth-1:0] out_lane_q;

  always_comb begin
    issue_lane = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (head_q.lanes[l]) begin
        issue_lane = LaneWidth'(l);
      end
    end
  end

  // Hold the read back while the lane writes the same store, and repeat it next cycle
  assign issue_want = head_valid_q && (!out_valid_q || dump_ready_i);
  assign issue = issue_want && !accept[issue_lane];

  // Per-lane dump stores, one port each, lane writes first
  logic [Lanes-1:0] store_en;
  logic [Lanes-1:0][SlotWidth-1:0] store_addr;
  olt_dump_t [Lanes-1:0] store_rdata;

  for (genvar l = 0; l < Lanes; l++) begin : g_store
    logic read;

    assign read = issue && issue_lane == LaneWidth'(l);
    assign store_en[l] = accept[l] || read;
    assign store_addr[l] = accept[l] ? lane_slot_i : head_q.slot;

    olt_ram_1p #(
        .Width(DumpWidth),
        .Depth(NumSlots),
        .Macro(1'b1)
    ) u_store (
        .clk_i  (clk_i),
        .en_i   (store_en[l]),
        .we_i   (accept[l]),
        .addr_i (store_addr[l]),
        .wdata_i(lane_dump_i[l]),
        .rdata_o(store_rdata[l])
    );
  end

  // Dump order, one entry per cycle that dumped
  order_t [OrderDepth-1:0] order_q;
  logic [OrderPtrWidth-1:0] order_wr_q;
  logic [OrderPtrWidth-1:0] order_rd_q;
  logic [OrderPtrWidth:0] order_count_q;
  logic push;
  logic head_free;
  logic head_load;
  logic bypass;
  logic order_push;
  logic order_pop;
  logic [Lanes-1:0] head_left;

  assign push = accept != '0;
  assign head_left = head_q.lanes & ~(Lanes'(1) << issue_lane);
  assign head_free = !head_valid_q || (issue && head_left == '0);
  assign head_load = head_free && (order_count_q != '0 || push);

  // A push into an empty order FIFO goes straight to a free head
  assign bypass = head_free && order_count_q == '0 && push;
  assign order_push = push && !bypass;
  assign order_pop = head_load && order_count_q != '0;

  always_ff @(posedge clk_i) begin
    if (order_push) begin
      order_q[order_wr_q] <= {lane_slot_i, accept};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
      order_count_q <= '0;
      head_valid_q <= 1'b0;
      head_q <= '0;
      out_valid_q <= 1'b0;
      out_lane_q <= '0;
      queued_q <= '0;
    end else begin
      if (order_push) begin
        order_wr_q <= order_wr_q == OrderPtrWidth'(OrderDepth - 1) ?
            '0 : order_wr_q + OrderPtrWidth'(1);
      end
      if (order_pop) begin
        order_rd_q <= order_rd_q == OrderPtrWidth'(OrderDepth - 1) ?
            '0 : order_rd_q + OrderPtrWidth'(1);
      end
      order_count_q <= order_count_q + (OrderPtrWidth + 1)'(order_push) -
          (OrderPtrWidth + 1)'(order_pop);

      // Clear each lane of the head as it is read, then load the next entry
      if (head_load) begin
        head_valid_q <= 1'b1;
        head_q <= bypass ? {lane_slot_i, accept} : order_q[order_rd_q];
      end else if (head_free) begin
        head_valid_q <= 1'b0;
      end else if (issue) begin
        head_q.lanes <= head_left;
      end

      // Present the read entry in the next cycle
      if (issue) begin
        out_valid_q <= 1'b1;
        out_lane_q  <= issue_lane;
      end else if (dump_ready_i) begin
        out_valid_q <= 1'b0;
      end

      for (int unsigned l = 0; l < Lanes; l++) begin
        if (accept[l]) begin
          queued_q[l][lane_slot_i] <= 1'b1;
        end
      end
      if (issue) begin
        queued_q[issue_lane][head_q.slot] <= 1'b0;
      end
    end
  end

  assign dump_valid_o = out_valid_q;
  assign dump_o = store_rdata[out_lane_q];

  // Each lane writes its store at most twelve cycles in a row, so a read waits at most as long
  logic [SlotWidth:0] read_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= '0;
    end else if (!issue_want || issue) begin
      read_wait_q <= '0;
    end else begin
      read_wait_q <= read_wait_q + (SlotWidth + 1)'(1);
    end
  end

  `OLT_ASSERT_NEVER(overflow_a, overflow_o, clk_i, rst_ni)
  `OLT_ASSERT(order_bound_a, order_count_q <= (OrderPtrWidth + 1)'(OrderDepth), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(order_full_push_a,
                    order_push && !order_pop && order_count_q == (OrderPtrWidth + 1)'(OrderDepth),
                    clk_i, rst_ni)
  `OLT_ASSERT_STABLE_VALID(dump_stable_a, dump_valid_o, dump_ready_i, dump_o, clk_i, rst_ni)
  `OLT_ASSERT(head_lanes_a, !head_valid_q || head_q.lanes != '0, clk_i, rst_ni)
  `OLT_ASSERT(issue_queued_a, !issue || queued_q[issue_lane][head_q.slot], clk_i, rst_ni)
  `OLT_ASSERT(read_wait_a, read_wait_q <= (SlotWidth + 1)'(NumSlots), clk_i, rst_ni)

endmodule
