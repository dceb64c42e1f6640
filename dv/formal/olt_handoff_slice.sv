// Hand-off and register slice of the tracking channels

module olt_handoff_slice
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Lanes
    input logic [SlotWidth-1:0]               slot_i,
    input logic [ NumLanes-1:0]               take_go_i,
    input logic [ NumLanes-1:0]               take_stop_i,
    input logic [ NumLanes-1:0][NumSlots-1:0] starting_i,
    input logic [ NumLanes-1:0][NumSlots-1:0] active_i,

    // Register port
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o,

    // Acquisition hand-off
    input  olt_handoff_req_t handoff_req_i,
    output olt_handoff_rsp_t handoff_rsp_o,

    // Shadow port
    input  logic                               shadow_ready_i,
    input  logic                               csr_grant_i,
    input  logic                               csr_row_done_i,
    input  olt_desc_words_t                    csr_row_i,
    output logic                               csr_shadow_read_o,
    output logic                               csr_shadow_write_o,
    output logic                               csr_shadow_fetch_o,
    output logic            [   LaneWidth-1:0] csr_lane_o,
    output logic            [   SlotWidth-1:0] csr_slot_o,
    input  logic                               handoff_grant_i,
    output logic                               handoff_req_o,
    output logic                               handoff_we_o,
    output logic            [ChannelWidth-1:0] handoff_channel_o,

    // Flags
    output logic [    NumLanes-1:0][NumSlots-1:0] pool_o,
    output logic [    NumLanes-1:0][NumSlots-1:0] go_pend_o,
    output logic [    NumLanes-1:0][NumSlots-1:0] stop_pend_o,
    output logic [    NumLanes-1:0][NumSlots-1:0] stopping_o,
    output logic                                  event_valid_o,
    output logic [ChannelWidth-1:0]               event_channel_o
);

  typedef logic [NumLanes-1:0][NumSlots-1:0] channel_vec_t;

  // Lane state seen by the registers
  olt_ch_state_e [NumLanes-1:0][NumSlots-1:0] state_visible;
  channel_vec_t go_visible;
  channel_vec_t arm_set;
  channel_vec_t arm_ready;
  channel_vec_t late;
  channel_vec_t refused;
  channel_vec_t loaded;
  channel_vec_t arm_early;
  olt_min_int_t [NumLanes-1:0][NumSlots-1:0] run_min_int;
  olt_int_len_t [NumLanes-1:0][NumSlots-1:0] arm_int_len;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      assign state_visible[l][s] = (active_i[l][s] && !stopping_o[l][s]) ? ChActive : ChIdle;
    end
  end

  // Register access
  logic handoff_own;
  channel_vec_t pool_write;
  logic pool_write_en;
  channel_vec_t late_clear;
  channel_vec_t refused_clear;
  logic arm_early_valid;
  olt_int_len_t arm_early_int_len;
  logic event_go;
  logic event_arm;
  logic events_busy;
  logic latency_read;
  logic arm_fetch_done;
  logic [DescWordWidth-1:0] csr_word;

  olt_ctx_csr u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .csr_req_i        (csr_req_i),
      .csr_rsp_o        (csr_rsp_o),
      .go_i             (go_visible),
      .arm_i            (arm_set),
      .pool_i           (pool_o),
      .late_i           (late),
      .refused_i        (refused),
      .state_i          (state_visible),
      .events_busy_i    (events_busy),
      .handoff_own_i    (handoff_own),
      .handoff_channel_i(handoff_channel_o),
      .pool_write_o     (pool_write),
      .pool_write_en_o  (pool_write_en),
      .late_clear_o     (late_clear),
      .refused_clear_o  (refused_clear),
      .event_valid_o    (event_valid_o),
      .event_channel_o  (event_channel_o),
      .event_go_o       (event_go),
      .event_arm_o      (event_arm),
      .loaded_i         (loaded),
      .run_min_int_i    (run_min_int),
      .load_done_i      ('0),
      .load_slot_i      ('0),
      .load_refused_i   ('0),
      .load_min_int_i   ('0),
      .arm_early_o      (arm_early_valid),
      .early_int_len_o  (arm_early_int_len),
      .latency_max_i    ('0),
      .latency_read_o   (latency_read),
      .shadow_ready_i   (shadow_ready_i),
      .shadow_read_o    (csr_shadow_read_o),
      .shadow_write_o   (csr_shadow_write_o),
      .shadow_fetch_o   (csr_shadow_fetch_o),
      .lane_o           (csr_lane_o),
      .slot_o           (csr_slot_o),
      .word_o           (csr_word),
      .grant_i          (csr_grant_i),
      .row_done_i       (csr_row_done_i),
      .row_i            (csr_row_i),
      .arm_fetch_done_o (arm_fetch_done)
  );

  // Hand-off
  logic [LaneWidth-1:0] handoff_lane;
  logic [SlotWidth-1:0] handoff_slot;
  olt_desc_words_t handoff_words;

  olt_handoff u_handoff (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .handoff_req_i(handoff_req_i),
      .handoff_rsp_o(handoff_rsp_o),
      .free_i       (pool_o & ~go_pend_o & ~starting_i & ~active_i),
      .req_o        (handoff_req_o),
      .grant_i      (handoff_grant_i),
      .we_o         (handoff_we_o),
      .own_o        (handoff_own),
      .channel_o    (handoff_channel_o),
      .lane_o       (handoff_lane),
      .slot_o       (handoff_slot),
      .words_o      (handoff_words)
  );

  // Channel flags, with loads and commits left out
  logic late_start;
  logic refused_irq;

  olt_ctx_flags u_flags (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .kill_i             (kill_i),
      .slot_i             (slot_i),
      .take_go_i          (take_go_i),
      .take_stop_i        (take_stop_i),
      .commit_done_i      ('0),
      .commit_slot_i      ('0),
      .start_done_i       ('0),
      .start_late_i       ('0),
      .start_short_i      ('0),
      .start_min_int_i    ('0),
      .start_slot_i       ('0),
      .starting_i         (starting_i),
      .active_i           (active_i),
      .event_valid_i      (event_valid_o),
      .event_channel_i    (event_channel_o),
      .event_go_i         (event_go),
      .event_arm_i        (event_arm),
      .pool_write_i       (pool_write),
      .pool_write_en_i    (pool_write_en),
      .late_clear_i       (late_clear),
      .refused_clear_i    (refused_clear),
      .arm_early_i        (arm_early_valid),
      .arm_early_int_len_i(arm_early_int_len),
      .handoff_we_i       (handoff_we_o),
      .handoff_channel_i  (handoff_channel_o),
      .commit_taken_i     ('0),
      .go_pend_o          (go_pend_o),
      .stop_pend_o        (stop_pend_o),
      .arm_o              (arm_set),
      .arm_ready_o        (arm_ready),
      .pool_o             (pool_o),
      .late_o             (late),
      .refused_o          (refused),
      .loaded_o           (loaded),
      .run_min_int_o      (run_min_int),
      .arm_early_o        (arm_early),
      .arm_int_len_o      (arm_int_len),
      .go_o               (go_visible),
      .stopping_o         (stopping_o),
      .events_busy_o      (events_busy),
      .late_start_o       (late_start),
      .refused_irq_o      (refused_irq)
  );

endmodule
