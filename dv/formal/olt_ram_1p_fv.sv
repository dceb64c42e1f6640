// One-port RAM, one tracked row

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

  // Keep one bit of the one row that the harness picks; every other bit reads back free
  logic [AddrWidth-1:0] tracked_row;
  logic [$clog2(Width)-1:0] tracked_bit;
  logic [Width-1:0] other_data;
  logic [Width-1:0] bit_mask;

  assign tracked_row = olt_codemem_fv.tracked_addr_i[AddrWidth-1:0];
  assign tracked_bit = olt_codemem_fv.tracked_bit_i;
  assign other_data  = olt_codemem_fv.free_data_i;
  assign bit_mask    = Width'(1) << tracked_bit;

  logic written_q = 1'b0;
  logic stored_q;
  logic rdata_bit_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i && addr_i == tracked_row) begin
      written_q <= 1'b1;
      stored_q  <= wdata_i[tracked_bit];
    end
    if (en_i && !we_i) begin
      rdata_bit_q <= (addr_i == tracked_row && written_q) ? stored_q : other_data[0];
    end
  end

  assign rdata_o = (other_data & ~bit_mask) | (rdata_bit_q ? bit_mask : '0);

endmodule
