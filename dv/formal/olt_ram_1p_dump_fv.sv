// One-port RAM, dump stores reduced to their marks

module olt_ram_1p
  import olt_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    parameter bit Macro = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Keep, per entry, whether it holds one of the two marked dumps and its channel; every
  // other field reads back as zero and an unmarked count reads back as the harness's
  // free count, which differs from both marks
  typedef enum logic [1:0] {
    MarkNone,
    MarkFirst,
    MarkSecond
  } mark_e;

  olt_dump_t write_dump;
  olt_dump_t read_dump;
  mark_e mark_q[Depth];
  logic [ChannelWidth-1:0] channel_q[Depth];
  mark_e read_mark_q;
  logic [ChannelWidth-1:0] read_channel_q;

  assign write_dump = olt_dump_t'(wdata_i);

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      if (write_dump.count == olt_dump_queue_fv.first_tag_q) begin
        mark_q[addr_i] <= MarkFirst;
      end else if (write_dump.count == olt_dump_queue_fv.second_tag_q) begin
        mark_q[addr_i] <= MarkSecond;
      end else begin
        mark_q[addr_i] <= MarkNone;
      end
      channel_q[addr_i] <= write_dump.channel;
    end
    if (en_i && !we_i) begin
      read_mark_q    <= mark_q[addr_i];
      read_channel_q <= channel_q[addr_i];
    end
  end

  always_comb begin
    read_dump = '0;
    read_dump.channel = read_channel_q;
    unique case (read_mark_q)
      MarkFirst: read_dump.count = olt_dump_queue_fv.first_tag_q;
      MarkSecond: read_dump.count = olt_dump_queue_fv.second_tag_q;
      default: read_dump.count = olt_dump_queue_fv.free_count_i;
    endcase
  end

  assign rdata_o = Width'(read_dump);

  logic unused_macro;
  assign unused_macro = Macro;

endmodule
