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
  // fourth cycles among the next eleven.
  localparam int unsigned LaneWaitMax = 10;

  // Worst wait of an acquisition or APB request with every lane requesting: one lost
  // turn of the fourth cycle, then its own turn four cycles later.
  localparam int unsigned TurnWaitMax = 7;

  logic [CyclePhaseWidth-1:0] phase_q;
  logic [LaneWidth-1:0] pointer_q;
  logic apb_turn_q;
  logic apb_first;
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

  // Acquisition and APB take turns in the fourth cycle when both wait
  assign apb_first = apb_valid_i && (apb_turn_q || !acq_valid_i);

  // Lanes own three cycles in four, acquisition and APB share the fourth
  always_comb begin
    lane_grant_o = '0;
    acq_grant_o  = 1'b0;
    apb_grant_o  = 1'b0;
    if (lane_phase) begin
      // An idle lane cycle goes to APB first, since acquisition has its turns in the fourth cycle
      if (lane_any) begin
        lane_grant_o = lane_pick;
      end else if (apb_valid_i) begin
        apb_grant_o = 1'b1;
      end else begin
        acq_grant_o = acq_valid_i;
      end
    end else begin
      if (apb_first) begin
        apb_grant_o = 1'b1;
      end else if (acq_valid_i) begin
        acq_grant_o = 1'b1;
      end else begin
        lane_grant_o = lane_pick;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= '0;
      pointer_q  <= '0;
      apb_turn_q <= 1'b0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (|lane_grant_o) begin
        pointer_q <= lane_index + 1'b1;
      end

      // Hand the next fourth cycle to the other requester
      if (!lane_phase && (acq_grant_o || apb_grant_o)) begin
        apb_turn_q <= acq_grant_o;
      end
    end
  end

`ifndef SYNTHESIS
  // Wait counters
  int unsigned lane_wait_q[NumLanes];
  int unsigned acq_wait_q;
  int unsigned apb_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_wait_q[l] <= 0;
      end
      acq_wait_q <= 0;
      apb_wait_q <= 0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        lane_wait_q[l] <= (lane_valid_i[l] && !lane_grant_o[l]) ? lane_wait_q[l] + 1 : 0;
      end
      acq_wait_q <= (acq_valid_i && !acq_grant_o) ? acq_wait_q + 1 : 0;
      apb_wait_q <= (apb_valid_i && !apb_grant_o) ? apb_wait_q + 1 : 0;
    end
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_check
    `OLT_ASSERT(lane_wait_bound_a, lane_wait_q[l] <= LaneWaitMax, clk_i, rst_ni)
  end
  `OLT_ASSERT(acq_wait_bound_a, acq_wait_q <= TurnWaitMax, clk_i, rst_ni)
  `OLT_ASSERT(apb_wait_bound_a, apb_wait_q <= TurnWaitMax, clk_i, rst_ni)
`endif

  `OLT_ASSERT_NEVER(grant_onehot_a, !$onehot0({lane_grant_o, acq_grant_o, apb_grant_o}), clk_i,
                    rst_ni)
  `OLT_ASSERT_NEVER(lane_cycle_lost_a, lane_phase && lane_any && !(|lane_grant_o), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(grant_without_request_a, |(lane_grant_o & ~lane_valid_i), clk_i, rst_ni)

endmodule
