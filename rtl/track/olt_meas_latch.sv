// Measurement latch

module olt_meas_latch
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Epoch decision in the first cycle of an epoch frame
    input  logic                  epoch_i,
    input  logic [CountWidth-1:0] epoch_count_i,
    output logic                  take_o,
    output logic                  drop_o,

    // Lane entries, all lanes on one slot in a cycle
    input logic            [     Lanes-1:0] lane_we_i,
    input logic            [ SlotWidth-1:0] lane_slot_i,
    input logic            [CountWidth-1:0] lane_count_i,
    input olt_meas_entry_t [     Lanes-1:0] lane_entry_i,

    // Reader
    output logic                               meas_valid_o,
    output olt_meas_hdr_t                      meas_hdr_o,
    input  logic                               meas_rd_en_i,
    input  logic            [ChannelWidth-1:0] meas_rd_idx_i,
    output olt_meas_entry_t                    meas_rd_data_o,
    input  logic                               meas_release_i
);

  `include "olt_assert.svh"

  localparam int unsigned Channels = Lanes * NumSlots;

  // Held from the decision until the reader releases it
  logic valid_q;
  logic filling_q;
  logic held;

  assign held   = filling_q || (valid_q && !meas_release_i);
  assign take_o = epoch_i && !held;
  assign drop_o = epoch_i && held;

  // Header
  logic [CountWidth-1:0] count_q;
  logic [31:0] sequence_q;
  logic [31:0] sequence_taken_q;
  logic [31:0] dropped_q;
  logic [31:0] dropped_taken_q;
  logic [Lanes-1:0][NumSlots-1:0] valid_mask_q;
  logic epoch_q;
  logic drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      filling_q <= 1'b0;
      count_q <= '0;
      sequence_q <= '0;
      sequence_taken_q <= '0;
      dropped_q <= '0;
      dropped_taken_q <= '0;
      valid_mask_q <= '0;
      epoch_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      // Count an epoch and a drop one cycle later, so that the soft reset, which gates the
      // epoch, does not run through the carry chains. Epochs are at least a frame apart,
      // so a take still copies every earlier count.
      epoch_q <= epoch_i;
      drop_q  <= drop_o;
      if (epoch_q) begin
        sequence_q <= sequence_q + 32'd1;
      end
      if (drop_q && dropped_q != '1) begin
        dropped_q <= dropped_q + 32'd1;
      end
      if (flush_i) begin
        valid_q   <= 1'b0;
        filling_q <= 1'b0;
      end else begin
        if (meas_release_i) begin
          valid_q <= 1'b0;
        end
        if (take_o) begin
          filling_q <= 1'b1;
          count_q <= epoch_count_i;
          sequence_taken_q <= sequence_q;
          dropped_taken_q <= dropped_q;
          valid_mask_q <= '0;
        end
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (filling_q && lane_we_i[l]) begin
            valid_mask_q[l][lane_slot_i] <= lane_entry_i[l].valid;
          end
        end
        if (filling_q && lane_we_i[0] && lane_slot_i == SlotWidth'(NumSlots - 1)) begin
          filling_q <= 1'b0;
          valid_q   <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    meas_hdr_o = '0;
    meas_hdr_o.count = count_q;
    meas_hdr_o.seq_number = sequence_taken_q;
    // Keep the held record's header stable while later epochs are dropped
    meas_hdr_o.dropped = dropped_taken_q;
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        meas_hdr_o.valid[l*NumSlots+s] = valid_mask_q[l][s];
      end
    end
  end

  assign meas_valid_o = valid_q;

  // Entry stores, one port each, read by channel
  logic [LaneWidth-1:0] read_lane;
  logic [LaneWidth-1:0] read_lane_q;
  logic [SlotWidth-1:0] read_slot;
  olt_meas_entry_t [Lanes-1:0] store_rdata;
  logic [Lanes-1:0] store_we;

  assign read_lane = channel_lane(meas_rd_idx_i);
  assign read_slot = channel_slot(meas_rd_idx_i);

  // Writes come only while filling and reads only while held, so the port is never shared
  for (genvar l = 0; l < Lanes; l++) begin : g_store
    assign store_we[l] = filling_q && lane_we_i[l];

    olt_ram_1p #(
        .Width($bits(olt_meas_entry_t)),
        .Depth(NumSlots),
        .Macro(1'b1)
    ) u_store (
        .clk_i  (clk_i),
        .en_i   (store_we[l] || (meas_rd_en_i && read_lane == LaneWidth'(l))),
        .we_i   (store_we[l]),
        .addr_i (store_we[l] ? lane_slot_i : read_slot),
        .wdata_i(lane_entry_i[l]),
        .rdata_o(store_rdata[l])
    );
  end

  always_ff @(posedge clk_i) begin
    if (meas_rd_en_i) begin
      read_lane_q <= read_lane;
    end
  end

  assign meas_rd_data_o = store_rdata[read_lane_q];

`ifndef SYNTHESIS
  // Reduce the sample check to one bit, to avoid sampling the lane inputs on every evaluation.
  // The bit is public so that Verilator keeps it as a signal.
  logic entry_one_sample  /* verilator public_flat_rd */;

  assign entry_one_sample = !(filling_q && lane_we_i[0]) || lane_count_i == count_q;
`endif

  // Every entry of one record comes from the epoch frame's sample
  `OLT_ASSERT(entry_one_sample_a, entry_one_sample, clk_i, rst_ni)
  `OLT_ASSERT(lanes_together_a, lane_we_i == '0 || lane_we_i == '1, clk_i, rst_ni)
  `OLT_ASSERT(read_while_held_a, !meas_rd_en_i || valid_q, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(port_shared_a, meas_rd_en_i && store_we != '0, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(fill_and_hold_a, filling_q && valid_q, clk_i, rst_ni)
  `OLT_ASSERT(read_index_a, !meas_rd_en_i || meas_rd_idx_i < ChannelWidth'(Channels), clk_i, rst_ni)

endmodule
