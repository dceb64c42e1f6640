// Tracking lane of twelve slots

module olt_lane
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned LaneIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Frame and slot
    input logic           [SlotWidth-1:0] slot_i,
    input logic                           frame_valid_i,
    input olt_sample_t    [ NumBands-1:0] samples_i,
    // Each stage looks at its own frame fields
    /* verilator lint_off UNUSEDSIGNAL */
    input olt_frame_tag_t [NumStages-1:0] frame_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           meas_en_i,

    // Channel control in the read stage
    input  logic                          go_i,
    input  logic                          stop_i,
    input  logic                          arm_i,
    output logic                          take_go_o,
    output logic                          take_stop_o,
    output logic                          commit_done_o,
    output logic          [SlotWidth-1:0] commit_slot_o,
    output logic                          start_done_o,
    output logic                          start_late_o,
    output logic                          start_short_o,
    output olt_min_int_t                  start_min_int_o,
    output logic          [SlotWidth-1:0] start_slot_o,
    output olt_ch_state_e [ NumSlots-1:0] state_o,
    output logic          [ NumSlots-1:0] starting_o,

    // Staged start, armed fields and the start count write-back
    input  olt_stage_t                    stage_i,
    output logic                          stage_take_o,
    input  logic                          armed_we_i,
    input  logic         [ SlotWidth-1:0] armed_slot_i,
    input  olt_armed_t                    armed_i,
    output logic                          count_we_o,
    output logic         [ SlotWidth-1:0] count_slot_o,
    output logic         [CountWidth-1:0] count_o,
    input  logic         [  NumSlots-1:0] arm_early_i,
    input  olt_int_len_t [  NumSlots-1:0] arm_int_len_i,

    // Loop updates
    input logic                         update_we_i,
    input logic         [SlotWidth-1:0] update_slot_i,
    input olt_pending_t                 update_i,

    // Dumps
    output logic                      dump_valid_o,
    output logic      [SlotWidth-1:0] dump_slot_o,
    output olt_dump_t                 dump_o,

    // Measurement entries
    output logic                             meas_we_o,
    output logic            [ SlotWidth-1:0] meas_slot_o,
    output logic            [CountWidth-1:0] meas_count_o,
    output olt_meas_entry_t                  meas_entry_o,

    // Merges
    output logic                    merge_valid_o,
    output logic [   SlotWidth-1:0] merge_slot_o,
    output logic                    latency_valid_o,
    output logic [LatencyWidth-1:0] latency_o,

    // Code SRAM port
    output olt_code_req_t code_req_o,
    input  logic          code_ready_i,
    input  olt_code_rsp_t code_rsp_i
);

  // Lane enable and stage slots
  logic gate_en;
  logic [NumStages-1:0][SlotWidth-1:0] stage_slot;

  // Bank reads
  olt_ctx_dyn_t ctx_dyn;
  logic ctx_band;
  logic ctx_boc;
  olt_disc_e ctx_disc;
  logic [OffsetWidth-1:0] ctx_offset;
  logic [CountWidth-1:0] ctx_start;
  olt_ctx_sig_t ctx_gen;
  olt_ctx_acc_t ctx_acc;
  olt_ctx_upd_t ctx_upd;

  // Bank writes and stage valids
  logic s0_valid;
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic s5_valid;
  logic s5_load;
  logic s5_run;
  logic s5_last;
  olt_ctx_acc_t s5_acc;
  logic s6_valid;
  logic s6_load;
  logic s6_refused;
  logic s6_run;
  logic s6_take;
  logic s6_commit;
  olt_ctx_dyn_t s6_dyn;
  olt_ctx_dyn_t s6_load_dyn;
  olt_ctx_sig_t s6_sig;
  olt_ctx_upd_t s6_upd;
  logic [OffsetWidth-1:0] s9_offset;

  // Pipeline and datapaths
  olt_lane_core #(
      .LaneIndex(LaneIndex)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (kill_i),
      .slot_i         (slot_i),
      .frame_valid_i  (frame_valid_i),
      .samples_i      (samples_i),
      .frame_line_i   (frame_line_i),
      .meas_en_i      (meas_en_i),
      .go_i           (go_i),
      .stop_i         (stop_i),
      .arm_i          (arm_i),
      .take_go_o      (take_go_o),
      .take_stop_o    (take_stop_o),
      .commit_done_o  (commit_done_o),
      .commit_slot_o  (commit_slot_o),
      .start_done_o   (start_done_o),
      .start_late_o   (start_late_o),
      .start_short_o  (start_short_o),
      .start_min_int_o(start_min_int_o),
      .start_slot_o   (start_slot_o),
      .state_o        (state_o),
      .starting_o     (starting_o),
      .stage_i        (stage_i),
      .stage_take_o   (stage_take_o),
      .armed_we_i     (armed_we_i),
      .armed_slot_i   (armed_slot_i),
      .armed_i        (armed_i),
      .count_we_o     (count_we_o),
      .count_slot_o   (count_slot_o),
      .count_o        (count_o),
      .arm_early_i    (arm_early_i),
      .arm_int_len_i  (arm_int_len_i),
      .update_we_i    (update_we_i),
      .update_slot_i  (update_slot_i),
      .update_i       (update_i),
      .dump_valid_o   (dump_valid_o),
      .dump_slot_o    (dump_slot_o),
      .dump_o         (dump_o),
      .meas_we_o      (meas_we_o),
      .meas_slot_o    (meas_slot_o),
      .meas_count_o   (meas_count_o),
      .meas_entry_o   (meas_entry_o),
      .merge_valid_o  (merge_valid_o),
      .merge_slot_o   (merge_slot_o),
      .latency_valid_o(latency_valid_o),
      .latency_o      (latency_o),
      .code_req_o     (code_req_o),
      .code_ready_i   (code_ready_i),
      .code_rsp_i     (code_rsp_i),
      .gate_en_o      (gate_en),
      .stage_slot_i   (stage_slot),
      .s0_valid_o     (s0_valid),
      .s1_valid_o     (s1_valid),
      .s2_valid_o     (s2_valid),
      .s3_valid_o     (s3_valid),
      .ctx_dyn_i      (ctx_dyn),
      .ctx_band_i     (ctx_band),
      .ctx_boc_i      (ctx_boc),
      .ctx_disc_i     (ctx_disc),
      .ctx_offset_i   (ctx_offset),
      .ctx_start_i    (ctx_start),
      .ctx_gen_i      (ctx_gen),
      .ctx_acc_i      (ctx_acc),
      .ctx_upd_i      (ctx_upd),
      .s5_valid_o     (s5_valid),
      .s5_load_o      (s5_load),
      .s5_run_o       (s5_run),
      .s5_last_o      (s5_last),
      .s5_acc_o       (s5_acc),
      .s6_valid_o     (s6_valid),
      .s6_load_o      (s6_load),
      .s6_refused_o   (s6_refused),
      .s6_run_o       (s6_run),
      .s6_take_o      (s6_take),
      .s6_commit_o    (s6_commit),
      .s6_dyn_o       (s6_dyn),
      .s6_load_dyn_o  (s6_load_dyn),
      .s6_sig_o       (s6_sig),
      .s6_upd_o       (s6_upd),
      .s9_offset_o    (s9_offset)
  );

  // Context banks
  olt_lane_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .gate_en_i    (gate_en),
      .slot_i       (slot_i),
      .stage_slot_o (stage_slot),
      .s0_valid_i   (s0_valid),
      .s1_valid_i   (s1_valid),
      .s2_valid_i   (s2_valid),
      .s3_valid_i   (s3_valid),
      .s1_dyn_o     (ctx_dyn),
      .s1_band_o    (ctx_band),
      .s1_boc_o     (ctx_boc),
      .s1_disc_o    (ctx_disc),
      .s1_offset_o  (ctx_offset),
      .s2_start_o   (ctx_start),
      .s3_gen_o     (ctx_gen),
      .s3_acc_o     (ctx_acc),
      .s4_upd_o     (ctx_upd),
      .s5_valid_i   (s5_valid),
      .s5_load_i    (s5_load),
      .s5_run_i     (s5_run),
      .s5_last_i    (s5_last),
      .s5_acc_i     (s5_acc),
      .s6_valid_i   (s6_valid),
      .s6_load_i    (s6_load),
      .s6_refused_i (s6_refused),
      .s6_run_i     (s6_run),
      .s6_take_i    (s6_take),
      .s6_commit_i  (s6_commit),
      .s6_start_i   (frame_line_i[6].count_start),
      .s6_dyn_i     (s6_dyn),
      .s6_load_dyn_i(s6_load_dyn),
      .s6_sig_i     (s6_sig),
      .s6_upd_i     (s6_upd),
      .s9_offset_i  (s9_offset)
  );

endmodule
