// Code SRAM arbiter

module olt_code_arbiter
  import olt_pkg::*;
(
    input  logic                clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [NumLanes-1:0] lane_valid_i,
    input  logic                acq_valid_i,
    input  logic                apb_valid_i,
    output logic [NumLanes-1:0] lane_grant_o,
    output logic                acq_grant_o,
    output logic                apb_grant_o
);

  `include "olt_assert.svh"

  localparam int unsigned CyclePhaseWidth = 2;
  localparam logic [CyclePhaseWidth-1:0] AcqPhase = 2'd3;

  // Worst wait of an offered lane request: seven other lanes first, and at most three
  // acquisition cycles among the next eleven.
  localparam int unsigned LaneWaitMax = 10;

  logic [CyclePhaseWidth-1:0] phase_q;
  logic [LaneWidth-1:0] pointer_q;
  logic lane_phase;
  logic lane_any;
  logic [NumLanes-1:0] lane_pick;
  logic [LaneWidth-1:0] lane_index;

  assign lane_phase = phase_q != AcqPhase;
  assign lane_any   = |lane_valid_i;

  // Round robin from the pointer
  always_comb begin
    lane_pick  = '0;
    lane_index = pointer_q;
    for (int i = NumLanes - 1; i >= 0; i--) begin
      if (lane_valid_i[LaneWidth'(pointer_q+LaneWidth'(i))]) begin
        lane_index = LaneWidth'(pointer_q + LaneWidth'(i));
      end
    end
    lane_pick[lane_index] = lane_valid_i[lane_index];
  end

  // Lanes own three cycles in four, acquisition then APB own the fourth
  always_comb begin
    lane_grant_o = '0;
    acq_grant_o  = 1'b0;
    apb_grant_o  = 1'b0;
    if (lane_phase) begin
      // An idle lane cycle goes to APB first, since acquisition has its own cycle
      if (lane_any) begin
        lane_grant_o = lane_pick;
      end else if (apb_valid_i) begin
        apb_grant_o = 1'b1;
      end else begin
        acq_grant_o = acq_valid_i;
      end
    end else begin
      if (acq_valid_i) begin
        acq_grant_o = 1'b1;
      end else if (apb_valid_i) begin
        apb_grant_o = 1'b1;
      end else begin
        lane_grant_o = lane_pick;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= '0;
      pointer_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (|lane_grant_o) begin
        pointer_q <= lane_index + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Lane wait counters
  int unsigned lane_wait_q[NumLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_wait_q[l] <= 0;
      end
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_wait_q[l] <= (lane_valid_i[l] && !lane_grant_o[l]) ? lane_wait_q[l] + 1 : 0;
      end
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_check
    `OLT_ASSERT(lane_wait_bound_a, lane_wait_q[l] <= LaneWaitMax, clk_i, rst_ni)
  end
`endif

  `OLT_ASSERT_NEVER(grant_onehot_a, !$onehot0({lane_grant_o, acq_grant_o, apb_grant_o}), clk_i,
                    rst_ni)
  `OLT_ASSERT_NEVER(lane_cycle_lost_a, lane_phase && lane_any && !(|lane_grant_o), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(grant_without_request_a, |(lane_grant_o & ~lane_valid_i), clk_i, rst_ni)

endmodule
