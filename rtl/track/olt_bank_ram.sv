// Slot store in RAM banks

module olt_bank_ram
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = NumSlots,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  `include "olt_assert.svh"

  localparam int unsigned BankWidthMax = 4096 / Depth;
  localparam int unsigned NumBanks = (Width + BankWidthMax - 1) / BankWidthMax;
  localparam int unsigned BankWidth = (Width + NumBanks - 1) / NumBanks;
  localparam int unsigned PaddedWidth = NumBanks * BankWidth;

  logic [PaddedWidth-1:0] wdata_padded;
  logic [PaddedWidth-1:0] rdata_padded;
  logic we;
  logic re;

  // Keep the enables off for addresses past the depth, which only flops that have
  // not yet seen reset can present
  assign we = we_i && int'(waddr_i) < Depth;
  assign re = re_i && int'(raddr_i) < Depth;
  assign wdata_padded = PaddedWidth'(wdata_i);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    olt_ram_1r1w #(
        .Width(BankWidth),
        .Depth(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (we),
        .waddr_i(waddr_i),
        .wdata_i(wdata_padded[b*BankWidth+:BankWidth]),
        .re_i   (re),
        .raddr_i(raddr_i),
        .rdata_o(rdata_padded[b*BankWidth+:BankWidth])
    );
  end

  assign rdata_o = rdata_padded[Width-1:0];

  if (PaddedWidth > Width) begin : g_pad_unused
    logic unused_pad;
    assign unused_pad = ^rdata_padded[PaddedWidth-1:Width];
  end

  `OLT_ASSERT_NEVER(bank_too_wide_a, BankWidth * Depth > 4096, clk_i, 1'b1)
  `OLT_ASSERT(waddr_range_a, !we_i || int'(waddr_i) < Depth, clk_i, rst_ni)
  `OLT_ASSERT(raddr_range_a, !re_i || int'(raddr_i) < Depth, clk_i, rst_ni)

endmodule
