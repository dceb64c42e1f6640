// One-read one-write RAM tiled from ASAP7 register-file macros

module olt_ram_1r1w_macro #(
  parameter int unsigned Width = 32,
  parameter int unsigned Depth = 32,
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

  // Macro shape by array shape
  localparam int unsigned Kind = (Depth <= 32) ? 0 : (Depth <= 64) ? 1 : 2;
  localparam int unsigned MacroWidth = (Kind == 0) ? 46 : 64;
  localparam int unsigned MacroDepth = (Kind == 0) ? 32 : (Kind == 1) ? 64 : 128;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  logic [RowWidth-1:0]       write_row;
  logic [RowWidth-1:0]       read_row;
  logic [MacroAddrWidth-1:0] macro_waddr;
  logic [MacroAddrWidth-1:0] macro_raddr;
  logic [PadWidth-1:0]       wdata_pad;
  logic [PadWidth-1:0]       rdata_row [Rows];
  logic [RowWidth-1:0]       read_row_q;
  logic                      read_q;
  logic [Width-1:0]          held_q;
  logic [Width-1:0]          read_data;

  // Split the addresses into row and macro address
  if (Rows > 1) begin : g_rows
    assign write_row = waddr_i[AddrWidth-1:MacroAddrWidth];
    assign read_row  = raddr_i[AddrWidth-1:MacroAddrWidth];
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
  end
  assign macro_waddr = MacroAddrWidth'(waddr_i);
  assign macro_raddr = MacroAddrWidth'(raddr_i);
  assign wdata_pad   = PadWidth'(wdata_i);

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic wen;
    logic ren;
    assign wen = we_i && (write_row == RowWidth'(r));
    assign ren = re_i && (read_row == RowWidth'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [MacroWidth-1:0] rd;
      if (Kind == 0) begin : g_32x46
        fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (ren),
          .raddr_in (macro_raddr),
          .rdata_out(rd),
          .wen_in   (wen),
          .waddr_in (macro_waddr),
          .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
        );
      end else if (Kind == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (ren),
          .raddr_in (macro_raddr),
          .rdata_out(rd),
          .wen_in   (wen),
          .waddr_in (macro_waddr),
          .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (ren),
          .raddr_in (macro_raddr),
          .rdata_out(rd),
          .wen_in   (wen),
          .waddr_in (macro_waddr),
          .wdata_in (wdata_pad[c*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
        );
      end
      assign rdata_row[r][c*MacroWidth+:MacroWidth] = rd;
    end
  end

  // Hold the last read word, because the macros drive unknown data when idle
  always_ff @(posedge clk_i) begin
    read_q <= re_i;
    if (re_i) begin
      read_row_q <= read_row;
    end
    if (read_q) begin
      held_q <= read_data;
    end
  end

  assign read_data = rdata_row[read_row_q][Width-1:0];
  assign rdata_o   = read_q ? read_data : held_q;

endmodule
