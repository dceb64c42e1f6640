// One-read one-write RAM

module olt_ram_1r1w #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 16,
  // Set where the store counted over all its copies passes 4,096 bits
  parameter bit Macro = 1'b0,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [Width-1:0]     rdata_o
);

  `include "olt_assert.svh"

`ifdef OLT_ASAP7_MACROS
  localparam bit UseMacro = Macro;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    olt_ram_1r1w_macro #(
      .Width(Width),
      .Depth(Depth)
    ) u_macro (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem_q [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read the old word when both ports meet on one address
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `OLT_ASSERT(waddr_in_range_a, !we_i || (int'(waddr_i) < Depth), clk_i, 1'b1)
  `OLT_ASSERT(raddr_in_range_a, !re_i || (int'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
