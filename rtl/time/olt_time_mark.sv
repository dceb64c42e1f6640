// Time-mark capture

module olt_time_mark
  import olt_pkg::*;
(
    input  logic                  clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  time_mark_i,
    input  logic                  running_i,
    input  logic [ SlotWidth-1:0] slot_i,
    input  logic [CountWidth-1:0] count_i,
    input  logic                  release_i,
    output logic                  valid_o,
    output logic                  overrun_o,
    output logic [ SlotWidth-1:0] slot_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  event_o
);

  `include "olt_assert.svh"

  // Two cycles from the first flop's sample to the edge detector
  localparam int unsigned SyncDelay = 2;

  typedef struct packed {
    logic running;
    logic [SlotWidth-1:0] slot;
    logic [CountWidth-1:0] count;
  } olt_position_t;

  logic mark_sync;
  logic mark_prev_q;
  logic edge_seen;

  olt_sync_2ff u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (time_mark_i),
      .q_o   (mark_sync)
  );

  assign edge_seen = mark_sync && !mark_prev_q;

  // Delay the frame position by the synchronizer depth
  olt_position_t [SyncDelay-1:0] position_q;
  olt_position_t position_now;
  logic capture;
  logic overrun;

  assign position_now = '{running: running_i, slot: slot_i, count: count_i};

  // An edge counts only if frames ran from the sampled cycle to now
  assign capture = edge_seen && position_q[SyncDelay-1].running && position_q[0].running &&
      running_i && (!valid_o || release_i);
  assign overrun = edge_seen && position_q[SyncDelay-1].running && position_q[0].running &&
      running_i && valid_o && !release_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_prev_q <= 1'b0;
      position_q <= '0;
      valid_o <= 1'b0;
      overrun_o <= 1'b0;
      slot_o <= '0;
      count_o <= '0;
      event_o <= 1'b0;
    end else begin
      mark_prev_q <= mark_sync;
      position_q <= {position_q[SyncDelay-2:0], position_now};
      event_o <= capture;

      // Keep the first capture until it is read
      if (capture) begin
        valid_o <= 1'b1;
        slot_o  <= position_q[SyncDelay-1].slot;
        count_o <= position_q[SyncDelay-1].count;
      end else if (release_i) begin
        valid_o <= 1'b0;
      end

      if (release_i) begin
        overrun_o <= 1'b0;
      end else if (overrun) begin
        overrun_o <= 1'b1;
      end
    end
  end

  `OLT_ASSERT(capture_in_frame_a, capture |-> position_q[SyncDelay-1].slot < SlotWidth'(NumSlots),
              clk_i, rst_ni)

endmodule
