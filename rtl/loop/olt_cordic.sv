// Pipelined CORDIC

module olt_cordic
  import olt_pkg::*;
  import olt_loop_pkg::*;
  import olt_loop_table_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            gate_en_i,
    input  olt_cordic_req_t req_i,
    output logic            rsp_valid_o,
    output olt_cordic_rsp_t rsp_o
);

  `include "olt_assert.svh"

  // Gate the pipeline clock
  logic pipe_clk;

  olt_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i (gate_en_i),
      .clk_o(pipe_clk)
  );

  localparam int unsigned NumIter = 16;
  localparam int unsigned ZWidth = QuotWidth;

  typedef struct packed {
    olt_cordic_mode_e mode;
    logic zero;
    logic signed [CordicWidth-1:0] x;
    logic signed [CordicWidth-1:0] y;
    logic signed [ZWidth-1:0] z;
  } cordic_stage_t;

  logic [NumIter:0] valid_q;
  cordic_stage_t [NumIter:0] stage_q;
  logic rsp_valid_q;
  olt_cordic_rsp_t rsp_q;

  always_ff @(posedge pipe_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[NumIter-1:0], req_i.valid};
      rsp_valid_q <= valid_q[NumIter];
    end
  end

  // Stage logic sits in the clocked block, so that a simulator evaluates it only on the edges
  // that the clock gate lets through
  always_ff @(posedge pipe_clk) begin : stage_step
    cordic_stage_t [NumIter:0] stage_d;
    olt_cordic_rsp_t rsp_d;
    logic signed [CordicWidth-1:0] x_shift;
    logic signed [CordicWidth-1:0] y_shift;
    logic signed [ZWidth-1:0] z_step;
    logic signed [ZWidth-1:0] z_round;

    // Prepare the operands
    stage_d[0].mode = req_i.mode;
    stage_d[0].zero = (req_i.x == '0) && (req_i.y == '0);
    stage_d[0].z = '0;
    if (req_i.mode == CordicLinear) begin
      stage_d[0].x = req_i.x;
      stage_d[0].y = req_i.y;
    end else begin
      stage_d[0].x = req_i.x <<< 2;
      stage_d[0].y = req_i.y <<< 2;
      if (req_i.x < 0) begin
        stage_d[0].x = -(req_i.x <<< 2);
        stage_d[0].y = -(req_i.y <<< 2);
        if (req_i.mode == CordicFourQuadrant) begin
          stage_d[0].z = -(ZWidth'(1) <<< 17);
        end
      end
    end

    // Rotate towards the x axis
    for (int unsigned i = 0; i < NumIter; i++) begin
      x_shift = stage_q[i].x >>> i;
      y_shift = stage_q[i].y >>> i;
      if (stage_q[i].mode == CordicLinear) begin
        z_step = ZWidth'(32'sd65536 >>> i);
      end else begin
        z_step = ZWidth'(cordic_atan(4'(i)));
      end
      stage_d[i+1] = stage_q[i];
      if (stage_q[i].y >= 0) begin
        if (stage_q[i].mode != CordicLinear) begin
          stage_d[i+1].x = stage_q[i].x + y_shift;
        end
        stage_d[i+1].y = stage_q[i].y - x_shift;
        stage_d[i+1].z = stage_q[i].z + z_step;
      end else begin
        if (stage_q[i].mode != CordicLinear) begin
          stage_d[i+1].x = stage_q[i].x - y_shift;
        end
        stage_d[i+1].y = stage_q[i].y + x_shift;
        stage_d[i+1].z = stage_q[i].z - z_step;
      end
    end

    // Round the angle and scale the magnitude
    z_round = stage_q[NumIter].z + ZWidth'(2);
    rsp_d.angle = stage_q[NumIter].zero ? '0 : z_round[17:2];
    rsp_d.magnitude = MagWidth'(stage_q[NumIter].x >>> 2);
    rsp_d.quotient = stage_q[NumIter].z;

    stage_q <= stage_d;
    rsp_q   <= rsp_d;
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Operand ranges
  logic circular_ok;
  logic linear_ok;

  assign circular_ok = (req_i.x >= -(1 <<< 15)) && (req_i.x < (1 <<< 15)) &&
      (req_i.y >= -(1 <<< 15)) && (req_i.y < (1 <<< 15));
  assign linear_ok = (req_i.x > 0) && (req_i.x < (1 <<< 18)) && (req_i.y <= req_i.x) &&
      (req_i.y >= -req_i.x);

  `OLT_ASSERT(circular_range_a, !req_i.valid || (req_i.mode == CordicLinear) || circular_ok,
              pipe_clk, rst_ni)
  `OLT_ASSERT(linear_range_a, !req_i.valid || (req_i.mode != CordicLinear) || linear_ok, pipe_clk,
              rst_ni)

endmodule
