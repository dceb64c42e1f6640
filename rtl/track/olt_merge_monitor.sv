// Dump-to-merge latency and merge probe

module olt_merge_monitor
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic kill_i,

    // Latencies of the lanes' merges
    input  logic [       Lanes-1:0]                   latency_valid_i,
    input  logic [       Lanes-1:0][LatencyWidth-1:0] latency_i,
    input  logic                                      latency_read_i,
    output logic [LatencyWidth-1:0]                   latency_max_o,

    // Merges, all lanes on one slot in a cycle
    input  logic             [     Lanes-1:0] merge_valid_i,
    input  logic             [ SlotWidth-1:0] merge_slot_i,
    input  logic             [CountWidth-1:0] merge_count_i,
    output olt_merge_probe_t                  merge_probe_o
);

  `include "olt_assert.svh"

  localparam int unsigned ProbeDepth = 16;
  localparam int unsigned ProbePtrWidth = $clog2(ProbeDepth);

  // Largest dump-to-merge latency since the last read
  logic [1:0] latency_pair_valid_q;
  logic [1:0][LatencyWidth-1:0] latency_pair_q;

  logic [1:0] half_valid;
  logic [1:0][LatencyWidth-1:0] half_max;
  logic [LatencyWidth-1:0] latency_sample;
  logic latency_sample_valid;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      half_valid[h] = 1'b0;
      half_max[h]   = '0;
      for (int unsigned l = h * Lanes / 2; l < (h + 1) * Lanes / 2; l++) begin
        if (latency_valid_i[l] && (!half_valid[h] || latency_i[l] > half_max[h])) begin
          half_max[h] = latency_i[l];
        end
        half_valid[h] = half_valid[h] || latency_valid_i[l];
      end
    end
    latency_sample_valid = latency_pair_valid_q != '0;
    latency_sample = (latency_pair_valid_q[1] && latency_pair_q[1] > latency_pair_q[0]) ||
        !latency_pair_valid_q[0] ? latency_pair_q[1] : latency_pair_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_pair_valid_q <= '0;
      latency_pair_q <= '0;
      latency_max_o <= '0;
    end else begin
      latency_pair_valid_q <= kill_i ? '0 : half_valid;
      latency_pair_q <= half_max;
      if (latency_read_i) begin
        latency_max_o <= latency_sample_valid ? latency_sample : '0;
      end else if (latency_sample_valid && latency_sample > latency_max_o) begin
        latency_max_o <= latency_sample;
      end
    end
  end

  // Merge probe for the testbench, one merge per cycle
  typedef struct packed {
    logic [Lanes-1:0] lanes;
    logic [SlotWidth-1:0] slot;
    logic [CountWidth-1:0] count;
  } probe_entry_t;

  probe_entry_t [ProbeDepth-1:0] probe_fifo_q;
  logic [ProbePtrWidth-1:0] probe_wr_q;
  logic [ProbePtrWidth-1:0] probe_rd_q;
  logic [ProbePtrWidth:0] probe_count_q;
  logic [Lanes-1:0] probe_left_q;
  logic probe_push;
  logic probe_head;
  logic [LaneWidth-1:0] probe_lane;
  logic [Lanes-1:0] probe_lanes;

  assign probe_push  = merge_valid_i != '0;
  assign probe_head  = probe_count_q != '0;
  assign probe_lanes = probe_left_q == '0 ? probe_fifo_q[probe_rd_q].lanes : probe_left_q;

  always_comb begin
    probe_lane = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (probe_lanes[l]) begin
        probe_lane = LaneWidth'(l);
      end
    end
  end

  logic [Lanes-1:0] probe_rest;

  assign probe_rest = probe_lanes & ~(Lanes'(1) << probe_lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_wr_q <= '0;
      probe_rd_q <= '0;
      probe_count_q <= '0;
      probe_left_q <= '0;
      merge_probe_o <= '0;
    end else begin
      merge_probe_o <= '0;
      if (probe_head) begin
        merge_probe_o <= '{
            valid: 1'b1,
            channel: lane_channel(probe_lane, probe_fifo_q[probe_rd_q].slot),
            count: probe_fifo_q[probe_rd_q].count
        };
        probe_left_q <= probe_rest;
        if (probe_rest == '0) begin
          probe_rd_q <= probe_rd_q + 1'b1;
        end
      end
      if (probe_push) begin
        probe_wr_q <= probe_wr_q + 1'b1;
      end
      probe_count_q <= probe_count_q + (ProbePtrWidth + 1)'(probe_push) -
          (ProbePtrWidth + 1)'(probe_head && probe_rest == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_push) begin
      probe_fifo_q[probe_wr_q] <= '{
          lanes: merge_valid_i,
          slot: merge_slot_i,
          count: merge_count_i
      };
    end
  end

  `OLT_ASSERT(probe_bound_a, probe_count_q < (ProbePtrWidth + 1)'(ProbeDepth), clk_i, rst_ni)

endmodule
