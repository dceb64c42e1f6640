// One-port RAM

module olt_ram_1p #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 256,
  // Set where the store counted over all its copies passes 4,096 bits
  parameter bit Macro = 1'b0,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  `include "olt_assert.svh"

`ifdef OLT_ASAP7_MACROS
  localparam bit UseMacro = Macro || (Width * Depth) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    olt_ram_1p_macro #(
      .Width(Width),
      .Depth(Depth)
    ) u_macro (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Read before write on the single port
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  `OLT_ASSERT(addr_in_range_a, !en_i || (int'(addr_i) < Depth), clk_i, 1'b1)

endmodule
