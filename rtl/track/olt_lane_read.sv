// Lane read stage and channel state

module olt_lane_read
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Lane clock
    input  logic fetch_busy_i,
    output logic lane_clk_o,
    output logic gate_en_o,
    output logic flush_o,

    // Frame and slot
    input logic                        frame_valid_i,
    input logic        [SlotWidth-1:0] slot_i,
    input olt_sample_t [ NumBands-1:0] samples_i,
    input logic                        meas_en_i,

    // Channel control and staged start
    input  logic                          go_i,
    input  logic                          stop_i,
    input  logic                          arm_i,
    input  logic                          stage_valid_i,
    input  logic          [SlotWidth-1:0] stage_slot_i,
    input  logic                          armed_we_i,
    output logic                          take_go_o,
    output logic                          take_stop_o,
    output logic                          stage_take_o,
    output olt_ch_state_e [ NumSlots-1:0] state_o,
    output logic          [ NumSlots-1:0] starting_o,

    // Loop updates
    input logic                         update_we_i,
    input logic         [SlotWidth-1:0] update_slot_i,
    input olt_pending_t                 update_i,

    // Stage 0 and the stage 1 registers
    output logic                         s0_valid_o,
    output logic                         s1_valid_o,
    output olt_ch_state_e                s1_state_o,
    output logic                         s1_take_o,
    output logic                         s1_load_o,
    output logic                         s1_stop_o,
    output logic                         s1_arm_o,
    output logic                         s1_update_o,
    output logic                         s1_meas_o,
    output logic          [GenWidth-1:0] s1_carr_gen_o,
    output logic          [GenWidth-1:0] s1_code_gen_o,
    output olt_sample_t   [NumBands-1:0] s1_samples_o,
    output olt_pending_t                 s1_pending_o,

    // Stage 6: channel state of the pass
    input logic                 s6_valid_i,
    input logic [SlotWidth-1:0] s6_slot_i,
    input logic                 s6_load_i,
    input logic                 s6_refused_i,
    input logic                 s6_stop_i,
    input logic                 s6_run_i,
    input logic                 s6_activate_i,
    input logic [ GenWidth-1:0] s6_carr_gen_i,
    input logic [ GenWidth-1:0] s6_code_gen_i
);

  `include "olt_assert.svh"

  localparam int unsigned PendingDepth = 2;

  // Per-channel state on the free clock, because the register port reads it
  olt_ch_state_e [NumSlots-1:0] state_q;
  logic [NumSlots-1:0] starting_q;
  logic [NumSlots-1:0][GenWidth-1:0] carr_gen_q;
  logic [NumSlots-1:0][GenWidth-1:0] code_gen_q;

  assign state_o = state_q;
  assign starting_o = starting_q;

  // Lane clock
  logic lane_clk;
  logic gate_busy;
  logic gate_en_q;
  logic [SlotWidth-1:0] gate_hold_q;
  logic [NumSlots-1:0] channel_busy;
  logic [PendingDepth-1:0] pending_valid_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      channel_busy[s] = state_q[s] != ChIdle || starting_q[s];
    end
  end

  // Run while a channel is busy or anything is on its way to the lane, and for one frame
  // after, so that the last pass finishes its write-backs
  assign gate_busy = channel_busy != '0 || go_i || stop_i || stage_valid_i || armed_we_i ||
      update_we_i || pending_valid_q != '0 || fetch_busy_i || meas_en_i || kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_hold_q <= '0;
    end else if (gate_busy) begin
      gate_hold_q <= SlotWidth'(NumSlots);
    end else if (gate_hold_q != '0) begin
      gate_hold_q <= gate_hold_q - SlotWidth'(1);
    end
  end

  // Register the enable, because it also drives the clock gates of the context bank layouts.
  // The gated clock then opens a cycle after the event, so the read stage's registers run on
  // the free clock and the gated pipeline starts at stage 2. The gate is open during reset, so
  // that the gated flops also take their reset at clock edges where a simulation starts the
  // reset net low and gives them no reset edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_en_q <= 1'b1;
    end else begin
      gate_en_q <= gate_busy || gate_hold_q != '0;
    end
  end

  assign gate_en_o = gate_en_q;
  assign lane_clk_o = lane_clk;

  // Clear the stage valid flags at the last edge before the gate closes. Only passes of idle
  // channels are then in flight, and the lane reopens with none. An event in that cycle keeps
  // the gate open and the passes, whose write-backs close the hazard tracking of the banks.
  assign flush_o = gate_hold_q == '0 && !gate_busy;

  olt_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i (gate_en_q),
      .clk_o(lane_clk)
  );

  // Pending loop updates, two entries tagged with their slot
  logic [PendingDepth-1:0][SlotWidth-1:0] pending_slot_q;
  olt_pending_t [PendingDepth-1:0] pending_q;
  logic [PendingDepth-1:0] pending_hit;
  logic [PendingDepth-1:0] pending_free;
  logic pending_write_index;
  olt_pending_t pending_read;

  // Stage 0: read stage
  logic s0_valid;
  logic s0_take_update;
  logic s0_load;

  assign s0_valid = frame_valid_i && !kill_i;
  assign s0_valid_o = s0_valid;
  assign take_go_o = s0_valid && go_i && state_q[slot_i] == ChIdle && !starting_q[slot_i];
  assign take_stop_o = s0_valid && stop_i;
  assign stage_take_o = s0_valid && stage_valid_i && stage_slot_i == slot_i;
  assign s0_load = stage_take_o && starting_q[slot_i] && !stop_i;

  always_comb begin
    pending_read = pending_q[0];
    for (int unsigned e = 0; e < PendingDepth; e++) begin
      pending_hit[e]  = s0_valid && pending_valid_q[e] && pending_slot_q[e] == slot_i;
      pending_free[e] = !pending_valid_q[e] || pending_hit[e];
    end
    if (pending_hit[1]) begin
      pending_read = pending_q[1];
    end
  end

  assign s0_take_update = pending_hit != '0;
  assign pending_write_index = !pending_free[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= '0;
    end else if (kill_i) begin
      pending_valid_q <= '0;
    end else begin
      pending_valid_q <= pending_valid_q & ~pending_hit;
      if (update_we_i) begin
        pending_valid_q[pending_write_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_we_i) begin
      pending_slot_q[pending_write_index] <= update_slot_i;
      pending_q[pending_write_index] <= update_i;
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_o  <= 1'b0;
      s1_take_o   <= 1'b0;
      s1_load_o   <= 1'b0;
      s1_stop_o   <= 1'b0;
      s1_update_o <= 1'b0;
      s1_meas_o   <= 1'b0;
    end else begin
      s1_valid_o  <= s0_valid;
      s1_take_o   <= take_go_o;
      s1_load_o   <= s0_load;
      s1_stop_o   <= take_stop_o && state_q[slot_i] != ChIdle;
      s1_update_o <= s0_take_update;
      s1_meas_o   <= s0_valid && meas_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_state_o <= state_q[slot_i];
    s1_arm_o <= arm_i;
    s1_carr_gen_o <= carr_gen_q[slot_i];
    s1_code_gen_o <= code_gen_q[slot_i];
    s1_samples_o <= samples_i;
    s1_pending_o <= pending_read;
  end

  // Channel flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumSlots{ChIdle}};
      starting_q <= '0;
      carr_gen_q <= '0;
      code_gen_q <= '0;
    end else if (kill_i) begin
      state_q <= {NumSlots{ChIdle}};
      starting_q <= '0;
    end else begin
      if (take_stop_o) begin
        starting_q[slot_i] <= 1'b0;
      end
      if (take_go_o) begin
        starting_q[slot_i] <= 1'b1;
      end
      if (s6_valid_i) begin
        if (s6_load_i) begin
          starting_q[s6_slot_i] <= 1'b0;
          state_q[s6_slot_i] <= s6_refused_i ? ChIdle : ChWait;
          if (!s6_refused_i) begin
            carr_gen_q[s6_slot_i] <= s6_carr_gen_i;
            code_gen_q[s6_slot_i] <= s6_code_gen_i;
          end
        end else if (s6_stop_i) begin
          state_q[s6_slot_i] <= ChIdle;
        end else if (s6_run_i) begin
          carr_gen_q[s6_slot_i] <= s6_carr_gen_i;
          code_gen_q[s6_slot_i] <= s6_code_gen_i;
          if (s6_activate_i) begin
            state_q[s6_slot_i] <= ChActive;
          end
        end
      end
    end
  end

  `OLT_ASSERT(slot_range_a, !s0_valid || slot_i < SlotWidth'(NumSlots), clk_i, rst_ni)
  `OLT_ASSERT(pending_overflow_a, !update_we_i || pending_free != '0, clk_i, rst_ni)
  `OLT_ASSERT(pending_one_hit_a, $onehot0(pending_hit), clk_i, rst_ni)
  // A read stage event reaches stage 2 at the next edge, and a busy channel's pass reads the
  // context banks at its own
  logic s0_event;

  assign s0_event = s0_valid && (take_go_o || stage_take_o || s0_take_update || meas_en_i);

  `OLT_ASSERT(gate_open_a, !$past(s0_event) || gate_en_q, clk_i, rst_ni)
  `OLT_ASSERT(gate_read_a, !(s0_valid && channel_busy[slot_i]) || gate_en_q, clk_i, rst_ni)

endmodule
