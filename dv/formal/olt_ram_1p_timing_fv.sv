// One-port RAM without contents

module olt_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Timing proofs read no data, so every read returns zero
  logic unused_inputs;

  assign unused_inputs = ^{clk_i, en_i, we_i, addr_i, wdata_i};
  assign rdata_o = '0;

endmodule
