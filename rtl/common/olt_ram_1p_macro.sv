// One-port RAM tiled from ASAP7 macros

module olt_ram_1p_macro #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 16384,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  // Macro shape by array shape
  localparam int unsigned Kind =
      (Depth <= 64 && Width > 64) ? 0 :
      (Depth <= 128) ? 1 :
      (Depth <= 256 && Width >= 128) ? 2 :
      (Depth <= 256) ? 3 : 4;
  localparam int unsigned MacroWidth =
      (Kind == 0) ? 256 : (Kind == 1) ? 64 : (Kind == 2) ? 256 : (Kind == 3) ? 32 : 39;
  localparam int unsigned MacroDepth =
      (Kind == 0) ? 64 : (Kind == 1) ? 128 : (Kind == 2) ? 256 : (Kind == 3) ? 256 : 2048;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  logic [RowWidth-1:0]       row;
  logic [MacroAddrWidth-1:0] macro_addr;
  logic [PadWidth-1:0]       wdata_pad;
  logic [PadWidth-1:0]       rdata_row [Rows];
  logic [RowWidth-1:0]       read_row_q;
  logic                      read_q;
  logic [Width-1:0]          held_q;
  logic [Width-1:0]          read_data;

  // Split the address into row and macro address
  if (Rows > 1) begin : g_rows
    assign row = addr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_one_row
    assign row = '0;
  end
  assign macro_addr = MacroAddrWidth'(addr_i);
  assign wdata_pad  = PadWidth'(wdata_i);

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic ce;
    assign ce = en_i && (row == RowWidth'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [MacroWidth-1:0] rd;
      if (Kind == 0) begin : g_64x256
        fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out (rd)
        );
      end else if (Kind == 1) begin : g_128x64
        fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out (rd)
        );
      end else if (Kind == 2) begin : g_256x256
        fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out (rd)
        );
      end else if (Kind == 3) begin : g_256x32
        fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out (rd)
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out (rd)
        );
      end
      assign rdata_row[r][c*MacroWidth+:MacroWidth] = rd;
    end
  end

  // Hold the last read word, because the macros drive unknown data when idle
  always_ff @(posedge clk_i) begin
    read_q <= en_i && !we_i;
    if (en_i && !we_i) begin
      read_row_q <= row;
    end
    if (read_q) begin
      held_q <= read_data;
    end
  end

  assign read_data = rdata_row[read_row_q][Width-1:0];
  assign rdata_o   = read_q ? read_data : held_q;

endmodule
