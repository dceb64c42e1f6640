// Code SRAM arbiter proof harness

module olt_code_arbiter_fv
  import olt_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumLanes-1:0] lane_valid_i,
    input logic                acq_valid_i,
    input logic                apb_valid_i
);

  localparam int unsigned LaneWaitBound = 10;
  localparam int unsigned AcqWaitBound = 3;
  localparam int unsigned WaitWidth = 4;
  localparam logic [1:0] AcqCycle = 2'd3;
  localparam int unsigned ApbWaitBound = 31;
  localparam int unsigned ApbWaitWidth = 6;
  localparam int unsigned AcqBurst = 5;
  localparam int unsigned AcqRefill = 16;

  logic [NumLanes-1:0] lane_grant;
  logic acq_grant;
  logic apb_grant;

  olt_code_arbiter u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_valid_i(lane_valid_i),
      .acq_valid_i (acq_valid_i),
      .apb_valid_i (apb_valid_i),
      .lane_grant_o(lane_grant),
      .acq_grant_o (acq_grant),
      .apb_grant_o (apb_grant)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Count cycles since reset, four to a round
  logic [1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Count cycles each requester has waited
  logic [NumLanes-1:0][WaitWidth-1:0] lane_wait_q;
  logic [WaitWidth-1:0] acq_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_wait_q <= '0;
      acq_wait_q  <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_valid_i[l] && !lane_grant[l] && lane_wait_q[l] != '1) begin
          lane_wait_q[l] <= lane_wait_q[l] + 1'b1;
        end else if (!lane_valid_i[l] || lane_grant[l]) begin
          lane_wait_q[l] <= '0;
        end
      end
      if (acq_valid_i && !acq_grant && acq_wait_q != '1) begin
        acq_wait_q <= acq_wait_q + 1'b1;
      end else if (!acq_valid_i || acq_grant) begin
        acq_wait_q <= '0;
      end
    end
  end

  // One owner per SRAM cycle
  logic [NumLanes+1:0] owners;

  assign owners = {lane_grant, acq_grant, apb_grant};

`ifndef OLT_FV_APB
  arb_one_owner_a :
  assert property (@(posedge clk_i) !rst_ni || (owners & (owners - 1'b1)) == '0);

  arb_grant_requested_a :
  assert property (@(posedge clk_i) !rst_ni || ((lane_grant & ~lane_valid_i) == '0
      && (!acq_grant || acq_valid_i) && (!apb_grant || apb_valid_i)));

  // Three cycles in four belong to the lanes
  arb_lane_cycle_a :
  assert property (@(posedge clk_i) !rst_ni || cycle_q == AcqCycle || !(|lane_valid_i)
      || (|lane_grant));

  // The fourth cycle belongs to acquisition when it requests
  arb_acq_cycle_a :
  assert property (@(posedge clk_i) !rst_ni || cycle_q != AcqCycle || !acq_valid_i || acq_grant);

  // APB only takes a cycle its owner leaves unused
  arb_apb_unused_cycle_a :
  assert property (@(posedge clk_i) !rst_ni || !apb_grant
      || (cycle_q == AcqCycle ? !acq_valid_i : !(|lane_valid_i)));

  // Bounded waits
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_wait
    arb_lane_wait_a :
    assert property (@(posedge clk_i) !rst_ni || lane_wait_q[l] <= WaitWidth'(LaneWaitBound));
  end

  arb_acq_wait_a :
  assert property (@(posedge clk_i) !rst_ni || acq_wait_q <= WaitWidth'(AcqWaitBound));
`endif

  // The bounds are reached
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    arb_lane_wait_reached_c :
    cover property (@(posedge clk_i) rst_ni && lane_wait_q[l] == WaitWidth'(LaneWaitBound));
  end

`ifdef OLT_FV_APB
  // Acquisition rate: a burst of five requests, then one per 16 cycles
  logic [2:0] acq_tokens_q;
  logic [3:0] acq_refill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_tokens_q <= 3'(AcqBurst);
      acq_refill_q <= '0;
    end else begin
      acq_refill_q <= acq_refill_q + 1'b1;
      acq_tokens_q <= acq_tokens_q - 3'(acq_grant)
          + 3'(acq_refill_q == 4'(AcqRefill - 1) && acq_tokens_q != 3'(AcqBurst));
    end
  end

  // APB holds its request until granted
  logic apb_wait_q;
  logic [ApbWaitWidth-1:0] apb_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_wait_q  <= 1'b0;
      apb_stall_q <= '0;
    end else begin
      apb_wait_q <= apb_valid_i && !apb_grant;
      if (!apb_valid_i || apb_grant) begin
        apb_stall_q <= '0;
      end else if (apb_stall_q != '1) begin
        apb_stall_q <= apb_stall_q + 1'b1;
      end
    end
  end

  always_comb begin
    assume (!acq_valid_i || acq_tokens_q != '0);
    assume (!apb_wait_q || apb_valid_i);
  end

  arb_apb_wait_a :
  assert property (@(posedge clk_i) !rst_ni || apb_stall_q <= ApbWaitWidth'(ApbWaitBound));

  arb_apb_wait_reached_c :
  cover property (@(posedge clk_i) rst_ni && apb_stall_q == ApbWaitWidth'(ApbWaitBound));
`endif

  arb_acq_wait_reached_c :
  cover property (@(posedge clk_i) rst_ni && acq_wait_q == WaitWidth'(AcqWaitBound));

endmodule
