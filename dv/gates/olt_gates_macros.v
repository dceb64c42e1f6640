// ASAP7 RAM macros for gate-level simulation

// One-port RAM, read before write, output unknown in a cycle without a read
module olt_gates_ram_1p (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  parameter Width = 32;
  parameter Depth = 256;
  parameter AddrWidth = 8;
  input clk, ce_in, we_in;
  input [AddrWidth-1:0] addr_in;
  input [Width-1:0] wd_in;
  output reg [Width-1:0] rd_out;
  reg [Width-1:0] mem [0:Depth-1];
  integer k;

  // Lose every word on an unknown enable, write enable or address
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && (^{ce_in, we_in, addr_in} === 1'bx)) begin
      for (k = 0; k < Depth; k = k + 1) mem[k] <= {Width{1'bx}};
      rd_out <= {Width{1'bx}};
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {Width{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {Width{1'bx}};
    end
  end
endmodule

// One-read one-write register file, old word on a read of the address being written
module olt_gates_ram_1r1w (rclk, wclk, ren_in, raddr_in, rdata_out, wen_in, waddr_in, wdata_in, wmask_in);
  parameter Width = 64;
  parameter Depth = 128;
  parameter AddrWidth = 7;
  input rclk, wclk, ren_in, wen_in;
  input [AddrWidth-1:0] raddr_in, waddr_in;
  input [Width-1:0] wdata_in, wmask_in;
  output reg [Width-1:0] rdata_out;
  reg [Width-1:0] mem [0:Depth-1];
  integer k;

  // Write the masked bits, and lose every word on an unknown write enable or address
  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && (^{wen_in, waddr_in} === 1'bx)) begin
      for (k = 0; k < Depth; k = k + 1) mem[k] <= {Width{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) rdata_out <= mem[raddr_in];
    else rdata_out <= {Width{1'bx}};
  end
endmodule

module fakeram7_2048x39 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [10:0] addr_in;
  input [38:0] wd_in;
  output [38:0] rd_out;

  olt_gates_ram_1p #(.Width(39), .Depth(2048), .AddrWidth(11)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_256x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [7:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  olt_gates_ram_1p #(.Width(256), .Depth(256), .AddrWidth(8)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_256x32 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [7:0] addr_in;
  input [31:0] wd_in;
  output [31:0] rd_out;

  olt_gates_ram_1p #(.Width(32), .Depth(256), .AddrWidth(8)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_128x64 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [6:0] addr_in;
  input [63:0] wd_in;
  output [63:0] rd_out;

  olt_gates_ram_1p #(.Width(64), .Depth(128), .AddrWidth(7)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_64x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [5:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  olt_gates_ram_1p #(.Width(256), .Depth(64), .AddrWidth(6)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_64x21 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [5:0] addr_in;
  input [20:0] wd_in;
  output [20:0] rd_out;

  olt_gates_ram_1p #(.Width(21), .Depth(64), .AddrWidth(6)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_64x25 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [5:0] addr_in;
  input [24:0] wd_in;
  output [24:0] rd_out;

  olt_gates_ram_1p #(.Width(25), .Depth(64), .AddrWidth(6)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_64x28 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [5:0] addr_in;
  input [27:0] wd_in;
  output [27:0] rd_out;

  olt_gates_ram_1p #(.Width(28), .Depth(64), .AddrWidth(6)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_256x34 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk, ce_in, we_in;
  input [7:0] addr_in;
  input [33:0] wd_in;
  output [33:0] rd_out;

  olt_gates_ram_1p #(.Width(34), .Depth(256), .AddrWidth(8)) u_ram (
    .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeregfile_128x64 (rclk, wclk, ren_in, raddr_in, rdata_out, wen_in, waddr_in, wdata_in, wmask_in);
  input rclk, wclk, ren_in, wen_in;
  input [6:0] raddr_in, waddr_in;
  input [63:0] wdata_in, wmask_in;
  output [63:0] rdata_out;

  olt_gates_ram_1r1w #(.Width(64), .Depth(128), .AddrWidth(7)) u_ram (
    .rclk(rclk), .wclk(wclk), .ren_in(ren_in), .raddr_in(raddr_in), .rdata_out(rdata_out),
    .wen_in(wen_in), .waddr_in(waddr_in), .wdata_in(wdata_in), .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_64x64 (rclk, wclk, ren_in, raddr_in, rdata_out, wen_in, waddr_in, wdata_in, wmask_in);
  input rclk, wclk, ren_in, wen_in;
  input [5:0] raddr_in, waddr_in;
  input [63:0] wdata_in, wmask_in;
  output [63:0] rdata_out;

  olt_gates_ram_1r1w #(.Width(64), .Depth(64), .AddrWidth(6)) u_ram (
    .rclk(rclk), .wclk(wclk), .ren_in(ren_in), .raddr_in(raddr_in), .rdata_out(rdata_out),
    .wen_in(wen_in), .waddr_in(waddr_in), .wdata_in(wdata_in), .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_32x46 (rclk, wclk, ren_in, raddr_in, rdata_out, wen_in, waddr_in, wdata_in, wmask_in);
  input rclk, wclk, ren_in, wen_in;
  input [4:0] raddr_in, waddr_in;
  input [45:0] wdata_in, wmask_in;
  output [45:0] rdata_out;

  olt_gates_ram_1r1w #(.Width(46), .Depth(32), .AddrWidth(5)) u_ram (
    .rclk(rclk), .wclk(wclk), .ren_in(ren_in), .raddr_in(raddr_in), .rdata_out(rdata_out),
    .wen_in(wen_in), .waddr_in(waddr_in), .wdata_in(wdata_in), .wmask_in(wmask_in)
  );
endmodule
