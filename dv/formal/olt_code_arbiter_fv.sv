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
  localparam int unsigned TurnWaitBound = 7;
  localparam int unsigned WaitWidth = 4;
  localparam logic [1:0] SharedCycle = 2'd3;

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
  logic shared_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign shared_cycle = cycle_q == SharedCycle;

  // Remember which of acquisition and APB had the last fourth cycle either used
  logic apb_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_due_q <= 1'b0;
    end else if (shared_cycle && acq_grant) begin
      apb_due_q <= 1'b1;
    end else if (shared_cycle && apb_grant) begin
      apb_due_q <= 1'b0;
    end
  end

  // Count cycles each requester has waited
  logic [NumLanes-1:0][WaitWidth-1:0] lane_wait_q;
  logic [WaitWidth-1:0] acq_wait_q;
  logic [WaitWidth-1:0] apb_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_wait_q <= '0;
      acq_wait_q  <= '0;
      apb_wait_q  <= '0;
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
      if (apb_valid_i && !apb_grant && apb_wait_q != '1) begin
        apb_wait_q <= apb_wait_q + 1'b1;
      end else if (!apb_valid_i || apb_grant) begin
        apb_wait_q <= '0;
      end
    end
  end

  // One owner per SRAM cycle
  logic [NumLanes+1:0] owners;

  assign owners = {lane_grant, acq_grant, apb_grant};

  arb_one_owner_a :
  assert property (@(posedge clk_i) !rst_ni || (owners & (owners - 1'b1)) == '0);

  arb_grant_requested_a :
  assert property (@(posedge clk_i) !rst_ni || ((lane_grant & ~lane_valid_i) == '0
      && (!acq_grant || acq_valid_i) && (!apb_grant || apb_valid_i)));

  // Three cycles in four belong to the lanes
  arb_lane_cycle_a :
  assert property (@(posedge clk_i) !rst_ni || shared_cycle || !(|lane_valid_i)
      || (|lane_grant));

  // The fourth cycle goes to acquisition or APB whenever one of them requests
  arb_shared_cycle_a :
  assert property (@(posedge clk_i) !rst_ni || !shared_cycle || !(acq_valid_i || apb_valid_i)
      || acq_grant || apb_grant);

  // When both request there, it goes to the one that did not have the last such cycle
  arb_shared_turn_a :
  assert property (@(posedge clk_i) !rst_ni || !shared_cycle || !(acq_valid_i && apb_valid_i)
      || (apb_grant == apb_due_q && acq_grant == !apb_due_q));

  // Outside the fourth cycle, acquisition and APB only take a cycle no lane requests,
  // and APB comes first there
  arb_lane_cycle_unused_a :
  assert property (@(posedge clk_i) !rst_ni || shared_cycle || ((!apb_grant
      || !(|lane_valid_i)) && (!acq_grant || !(|lane_valid_i) && !apb_valid_i)));

  // Bounded waits
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_wait
    arb_lane_wait_a :
    assert property (@(posedge clk_i) !rst_ni || lane_wait_q[l] <= WaitWidth'(LaneWaitBound));
  end

  arb_acq_wait_a :
  assert property (@(posedge clk_i) !rst_ni || acq_wait_q <= WaitWidth'(TurnWaitBound));

  arb_apb_wait_a :
  assert property (@(posedge clk_i) !rst_ni || apb_wait_q <= WaitWidth'(TurnWaitBound));

  // The bounds are reached
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    arb_lane_wait_reached_c :
    cover property (@(posedge clk_i) rst_ni && lane_wait_q[l] == WaitWidth'(LaneWaitBound));
  end

  arb_acq_wait_reached_c :
  cover property (@(posedge clk_i) rst_ni && acq_wait_q == WaitWidth'(TurnWaitBound));

  arb_apb_wait_reached_c :
  cover property (@(posedge clk_i) rst_ni && apb_wait_q == WaitWidth'(TurnWaitBound));

endmodule
