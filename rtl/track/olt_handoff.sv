// Acquisition hand-off to a pooled channel

module olt_handoff
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    localparam int unsigned Channels = Lanes * NumSlots
) (
    input logic clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic kill_i,

    // Request from acquisition
    input  olt_handoff_req_t handoff_req_i,
    output olt_handoff_rsp_t handoff_rsp_o,

    // Channels free for a hand-off
    input logic [Channels-1:0] free_i,

    // Row write on the shadow port, and the start
    output logic                               req_o,
    input  logic                               grant_i,
    output logic                               we_o,
    output logic                               own_o,
    output logic            [ChannelWidth-1:0] channel_o,
    output logic            [   LaneWidth-1:0] lane_o,
    output logic            [   SlotWidth-1:0] slot_o,
    output olt_desc_words_t                    words_o
);

  `include "olt_assert.svh"

  typedef enum logic [1:0] {
    HandoffIdle,
    HandoffPick,
    HandoffWrite,
    HandoffDone
  } handoff_state_e;

  handoff_state_e handoff_state_q;
  logic [Channels-1:0] handoff_free_q;
  logic handoff_found_q;
  logic handoff_found;
  logic [ChannelWidth-1:0] handoff_channel;
  logic handoff_done_q;
  logic handoff_ok_q;

  always_comb begin
    handoff_found   = 1'b0;
    handoff_channel = '0;
    for (int c = Channels - 1; c >= 0; c--) begin
      if (handoff_free_q[c]) begin
        handoff_found   = 1'b1;
        handoff_channel = ChannelWidth'(c);
      end
    end
  end

  assign words_o = words_from_desc(handoff_req_i.desc);
  assign req_o = handoff_state_q == HandoffWrite && handoff_found_q && !kill_i;
  assign we_o = req_o && grant_i;

  // Hold the chosen channel against register writes until the row is written. Its pool
  // bit covers the take and pick cycles, and the start's control event stalls descriptor
  // accesses from the row write until GO shows.
  assign own_o = handoff_state_q == HandoffWrite && handoff_found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_state_q <= HandoffIdle;
      handoff_free_q <= '0;
      handoff_found_q <= 1'b0;
      channel_o <= '0;
      lane_o <= '0;
      slot_o <= '0;
      handoff_done_q <= 1'b0;
      handoff_ok_q <= 1'b0;
    end else begin
      handoff_done_q <= 1'b0;
      unique case (handoff_state_q)
        HandoffIdle: begin
          if (handoff_req_i.valid && !kill_i) begin
            handoff_free_q  <= free_i;
            handoff_state_q <= HandoffPick;
          end
        end
        HandoffPick: begin
          handoff_found_q <= handoff_found;
          channel_o <= handoff_channel;
          lane_o <= channel_lane(handoff_channel);
          slot_o <= channel_slot(handoff_channel);
          handoff_state_q <= HandoffWrite;
        end
        HandoffWrite: begin
          if (!handoff_found_q || we_o || kill_i) begin
            handoff_done_q <= 1'b1;
            handoff_ok_q <= we_o;
            handoff_state_q <= HandoffDone;
          end
        end
        default: begin
          handoff_state_q <= HandoffIdle;
        end
      endcase
    end
  end

  assign handoff_rsp_o = '{
          done: handoff_done_q,
          ok: handoff_ok_q,
          channel: handoff_ok_q ? channel_o : '0
      };

  `OLT_ASSERT(
      request_held_a,
      handoff_state_q == HandoffIdle || handoff_state_q == HandoffDone || handoff_req_i.valid,
      clk_i, rst_ni)
  `OLT_ASSERT(free_channel_a, !we_o || channel_o < ChannelWidth'(Channels), clk_i, rst_ni)

endmodule
