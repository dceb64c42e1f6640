// Shadow descriptor store

module olt_shadow
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lane reads at start and commit
    input  logic            [NumLanes-1:0]                lane_re_i,
    input  logic            [NumLanes-1:0][SlotWidth-1:0] lane_slot_i,
    output olt_desc_words_t [NumLanes-1:0]                lane_words_o,

    // Start sample written back by the lanes
    input logic [NumLanes-1:0]                 count_we_i,
    input logic [NumLanes-1:0][ SlotWidth-1:0] count_slot_i,
    input logic [NumLanes-1:0][CountWidth-1:0] count_i,

    // Hand-off writes a whole descriptor
    input logic                            handoff_we_i,
    input logic            [LaneWidth-1:0] handoff_lane_i,
    input logic            [SlotWidth-1:0] handoff_slot_i,
    input olt_desc_words_t                 handoff_words_i,

    // Register access to one word
    input  logic                     csr_re_i,
    input  logic                     csr_we_i,
    input  logic [    LaneWidth-1:0] csr_lane_i,
    input  logic [    SlotWidth-1:0] csr_slot_i,
    input  logic [DescWordWidth-1:0] csr_word_i,
    input  logic [             31:0] csr_wdata_i,
    output logic [             31:0] csr_rdata_o,

    // Lanes whose write port is taken, and the end of the clear after reset
    output logic [NumLanes-1:0] write_busy_o,
    output logic                ready_o
);

  `include "olt_assert.svh"

  logic [LaneWidth-1:0] csr_lane_q;
  logic [DescWordWidth-1:0] csr_word_q;

  // Clear every descriptor after reset, one slot per cycle in all words at once
  logic [SlotWidth-1:0] clear_slot_q;
  logic clearing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_slot_q <= '0;
      clearing_q   <= 1'b1;
    end else if (clearing_q) begin
      clear_slot_q <= clear_slot_q + SlotWidth'(1);
      clearing_q   <= clear_slot_q != SlotWidth'(NumSlots - 1);
    end
  end

  assign ready_o = !clearing_q;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    logic lane_handoff;
    logic lane_csr_write;
    logic lane_csr_read;

    assign lane_handoff = handoff_we_i && handoff_lane_i == LaneWidth'(l);
    assign lane_csr_write = csr_we_i && csr_lane_i == LaneWidth'(l);
    assign lane_csr_read = csr_re_i && csr_lane_i == LaneWidth'(l);
    assign write_busy_o[l] = count_we_i[l] || lane_handoff || clearing_q;

    for (genvar w = 0; w < NumDescWords; w++) begin : g_word
      logic we;
      logic [SlotWidth-1:0] waddr;
      logic [31:0] wdata;
      logic count_word;

      assign count_word = (w == WordStartCountLo) || (w == WordStartCountHi);

      // Start count write-back first, then hand-off, then the register port
      always_comb begin
        we = 1'b0;
        waddr = csr_slot_i;
        wdata = csr_wdata_i;
        if (clearing_q) begin
          we = 1'b1;
          waddr = clear_slot_q;
          wdata = '0;
        end else if (count_word && count_we_i[l]) begin
          we = 1'b1;
          waddr = count_slot_i[l];
          wdata = (w == WordStartCountLo) ? count_i[l][31:0] : count_i[l][CountWidth-1:32];
        end else if (lane_handoff) begin
          we = 1'b1;
          waddr = handoff_slot_i;
          wdata = handoff_words_i[w] & desc_word_mask(w);
        end else if (lane_csr_write && csr_word_i == DescWordWidth'(w)) begin
          we = 1'b1;
          wdata = csr_wdata_i & desc_word_mask(w);
        end
      end

      olt_bank_ram #(
          .Width(32),
          .Depth(NumSlots)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata),
          .re_i   (lane_re_i[l] || lane_csr_read),
          .raddr_i(lane_re_i[l] ? lane_slot_i[l] : csr_slot_i),
          .rdata_o(lane_words_o[l][w])
      );
    end

    `OLT_ASSERT_NEVER(read_collision_a, lane_re_i[l] && lane_csr_read, clk_i, rst_ni)
    `OLT_ASSERT_NEVER(write_collision_a, lane_csr_write && write_busy_o[l], clk_i, rst_ni)
  end

  always_ff @(posedge clk_i) begin
    if (csr_re_i) begin
      csr_lane_q <= csr_lane_i;
      csr_word_q <= csr_word_i;
    end
  end

  assign csr_rdata_o = lane_words_o[csr_lane_q][csr_word_q];

  `OLT_ASSERT_NEVER(csr_read_write_a, csr_re_i && csr_we_i, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(clear_collision_a, clearing_q && (handoff_we_i || count_we_i != '0), clk_i,
                    rst_ni)

endmodule
