// Acquisition replay wipe-off

module olt_acq_replay
  import olt_pkg::*;
  import olt_acq_pkg::*;
#(
    parameter int unsigned Cells = NumCells
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  olt_acq_types#(Cells)::issue_t        issue_i,
    input  logic                          [31:0] rd_data_i,
    output olt_acq_types#(Cells)::item_t         item_o,
    output logic                                 idle_o
);

  `include "olt_assert.svh"

  typedef olt_acq_types#(Cells)::issue_t issue_t;
  typedef olt_acq_types#(Cells)::item_t item_t;

  // Stages A, M and R: read request registered, snapshot read, read word registered
  issue_t a_q;
  issue_t m_q;
  issue_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      m_q <= '0;
      r_q <= '0;
    end else begin
      a_q <= issue_i;
      m_q <= a_q;
      r_q <= m_q;
    end
  end

  // Stage B: wipe-off
  logic [7:0] b_byte;
  logic signed [SampleWidth-1:0] b_i;
  logic signed [SampleWidth-1:0] b_q;
  logic signed [2:0] b_cos;
  logic signed [2:0] b_sin;
  item_t item_q;

  assign b_byte = rd_data_i[8*r_q.select+:8];
  assign b_i = b_byte[3:0];
  assign b_q = b_byte[7:4];
  assign b_cos = carrier_cos(r_q.phase);
  assign b_sin = carrier_sin(r_q.phase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_q <= '0;
    end else begin
      item_q.valid <= r_q.valid;
      item_q.shift <= r_q.shift;
      item_q.clear <= r_q.clear;
      item_q.last <= r_q.last;
      item_q.rep <= r_q.rep;
      item_q.zi <= WipeWidth'(b_i * b_cos) + WipeWidth'(b_q * b_sin);
      item_q.zq <= WipeWidth'(b_q * b_cos) - WipeWidth'(b_i * b_sin);
      item_q.tag <= r_q.tag;
    end
  end

  assign item_o = item_q;
  assign idle_o = !(a_q.valid || a_q.shift || a_q.clear || m_q.valid || m_q.shift || m_q.clear ||
                    r_q.valid || r_q.shift || r_q.clear || item_q.valid || item_q.shift ||
                    item_q.clear);

  `OLT_ASSERT_NEVER(last_without_valid_a, a_q.last && !a_q.valid, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(late_last_without_valid_a, r_q.last && !r_q.valid, clk_i, rst_ni)

endmodule
