// Dump queue proof harness

module olt_dump_queue_fv
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic      [       NumLanes-1:0] lane_valid_i,
    input logic      [      SlotWidth-1:0] lane_slot_i,
    input olt_dump_t [       NumLanes-1:0] lane_dump_i,
    input logic                            dump_ready_i,
    input logic      [      LaneWidth-1:0] first_lane_i,
    input logic      [      LaneWidth-1:0] second_lane_i,
    input logic      [     CountWidth-1:0] first_tag_i,
    input logic      [     CountWidth-1:0] second_tag_i,
    input logic                            mark_first_i,
    input logic                            mark_second_i,
    input logic      [     CountWidth-1:0] free_count_i
);

  localparam int unsigned ReadyGap = 8;
  localparam int unsigned ActiveLanes = 2;
`ifdef DQ_SMALL
  localparam int unsigned ActiveSlots = 2;
`else
  localparam int unsigned ActiveSlots = NumSlots;
`endif

  logic dump_valid;
  olt_dump_t dump;
  logic overflow;

  olt_dump_queue u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_valid_i(lane_valid_i),
      .lane_slot_i (lane_slot_i),
      .lane_dump_i (lane_dump_i),
      .dump_valid_o(dump_valid),
      .dump_ready_i(dump_ready_i),
      .dump_o      (dump),
      .overflow_o  (overflow)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Lanes dump on the slot of the cycle, which counts 0 to 11, or 0 to 1 in the small queue
  logic [SlotWidth-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= (slot_q == SlotWidth'(ActiveSlots - 1)) ? '0 : slot_q + 1'b1;
    end
  end

  // Reduce the size: only the first two lanes dump, and in the small queue on two slots
  always_comb begin
    assume (lane_slot_i == slot_q);
    for (int l = ActiveLanes; l < NumLanes; l++) begin
      assume (!lane_valid_i[l]);
    end
    assume (first_lane_i < LaneWidth'(ActiveLanes) && second_lane_i < LaneWidth'(ActiveLanes));
  end

  // Hold the solver's choices
  logic [LaneWidth-1:0] first_lane_q;
  logic [LaneWidth-1:0] second_lane_q;
  logic [CountWidth-1:0] first_tag_q;
  logic [CountWidth-1:0] second_tag_q;

  always_ff @(posedge clk_i) begin
    first_lane_q  <= first_lane_i;
    second_lane_q <= second_lane_i;
    first_tag_q   <= first_tag_i;
    second_tag_q  <= second_tag_i;
  end

  always_comb begin
    if (!first_q) begin
      assume (first_lane_i == first_lane_q && second_lane_i == second_lane_q);
      assume (first_tag_i == first_tag_q && second_tag_i == second_tag_q);
    end
    assume (first_tag_i != second_tag_i);
    assume (free_count_i != first_tag_q && free_count_i != second_tag_q);
`ifdef DQ_SMALL
    // The queue never looks at a count, so fixed tags lose nothing and keep the deeper proof short
    assume (first_tag_i == CountWidth'(1) && second_tag_i == CountWidth'(2));
    for (int l = 0; l < NumLanes; l++) begin
      assume (lane_dump_i[l].count < CountWidth'(3));
    end
`endif
  end

  // The loop engine takes a dump at least every 8 cycles
  logic [3:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else begin
      idle_q <= (dump_valid && !dump_ready_i) ? idle_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (idle_q < 4'(ReadyGap - 1) || dump_ready_i);
  end

  // Mark two accepted dumps in arrival order; every other dump carries neither tag
  logic first_in;
  logic second_in;
  logic first_seen_q;
  logic second_seen_q;
  logic first_out_q;
  logic second_out_q;
  logic [ChannelWidth-1:0] first_channel_q;
  logic [ChannelWidth-1:0] second_channel_q;

  assign first_in = mark_first_i && !first_seen_q && lane_valid_i[first_lane_q]
      && !overflow && lane_dump_i[first_lane_q].count == first_tag_q;
  assign second_in = mark_second_i && (first_seen_q || (first_in
      && second_lane_q > first_lane_q)) && !second_seen_q && lane_valid_i[second_lane_q]
      && !overflow && lane_dump_i[second_lane_q].count == second_tag_q;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_valid_i[l] && !(first_in && LaneWidth'(l) == first_lane_q)) begin
        assume (lane_dump_i[l].count != first_tag_q);
      end
      if (lane_valid_i[l] && !(second_in && LaneWidth'(l) == second_lane_q)) begin
        assume (lane_dump_i[l].count != second_tag_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q  <= 1'b0;
      second_seen_q <= 1'b0;
      first_out_q   <= 1'b0;
      second_out_q  <= 1'b0;
    end else begin
      if (first_in) begin
        first_seen_q    <= 1'b1;
        first_channel_q <= lane_dump_i[first_lane_q].channel;
      end
      if (second_in) begin
        second_seen_q    <= 1'b1;
        second_channel_q <= lane_dump_i[second_lane_q].channel;
      end
      if (dump_valid && dump_ready_i && dump.count == first_tag_q) begin
        first_out_q <= 1'b1;
      end
      if (dump_valid && dump_ready_i && dump.count == second_tag_q) begin
        second_out_q <= 1'b1;
      end
    end
  end

  logic take;

  assign take = dump_valid && dump_ready_i;

  // Nothing duplicated or made up: a marked dump leaves once, after it arrived, unchanged
  dq_first_once_a :
  assert property (@(posedge clk_i) !rst_ni || !take || dump.count != first_tag_q
      || (first_seen_q && !first_out_q && dump.channel == first_channel_q));

  dq_second_once_a :
  assert property (@(posedge clk_i) !rst_ni || !take || dump.count != second_tag_q
      || (second_seen_q && !second_out_q && dump.channel == second_channel_q));

  // Arrival order
  dq_order_a :
  assert property (@(posedge clk_i) !rst_ni || !take || dump.count != second_tag_q
      || first_out_q);

  // Track a fill of every channel that dumps, a refusal while full and the drain after it
  logic full;
  logic empty;
  logic refused_q;

  always_comb begin
    full = 1'b1;
    for (int l = 0; l < ActiveLanes; l++) begin
      full &= u_dut.queued_q[l][ActiveSlots-1:0] == '1;
    end
  end

  assign empty = u_dut.queued_q == '0 && !u_dut.head_valid_q && !dump_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (full && overflow) begin
      refused_q <= 1'b1;
    end
  end

  // Nothing lost: once the small queue has drained, both marked dumps that arrived have left
`ifdef DQ_SMALL
  dq_first_kept_a :
  assert property (@(posedge clk_i) !rst_ni || !empty || !first_seen_q || first_out_q);

  dq_second_kept_a :
  assert property (@(posedge clk_i) !rst_ni || !empty || !second_seen_q || second_out_q);
`endif

  dq_fill_c :
  cover property (@(posedge clk_i) rst_ni && full);

  dq_refuse_c :
  cover property (@(posedge clk_i) rst_ni && full && overflow);

  dq_drain_c :
  cover property (@(posedge clk_i) rst_ni && refused_q && empty);

endmodule
