// Tracking channels

module olt_ctx
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic srst_req_i,
    output logic srst_busy_o,

    // Frame and slot
    input olt_frame_t                 frame_i,
    input logic       [SlotWidth-1:0] slot_i,

    // Register port
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o,

    // Code SRAM ports
    output olt_code_req_t [Lanes-1:0] code_req_o,
    input  logic          [Lanes-1:0] code_ready_i,
    input  olt_code_rsp_t [Lanes-1:0] code_rsp_i,

    // Dumps and updates
    output logic        dump_valid_o,
    input  logic        dump_ready_i,
    output olt_dump_t   dump_o,
    input  logic        update_valid_i,
    input  olt_update_t update_i,

    // Loop configuration entries and commits taken by the loop engine
    output olt_cfg_write_t    cfg_write_o,
    input  olt_commit_taken_t commit_taken_i,

    // Measurement latch
    output logic                               meas_valid_o,
    output olt_meas_hdr_t                      meas_hdr_o,
    input  logic                               meas_rd_en_i,
    input  logic            [ChannelWidth-1:0] meas_rd_idx_i,
    output olt_meas_entry_t                    meas_rd_data_o,
    input  logic                               meas_release_i,

    // Acquisition hand-off
    input  olt_handoff_req_t handoff_req_i,
    output olt_handoff_rsp_t handoff_rsp_o,

    // Interrupt events
    output logic late_start_o,
    output logic refused_o,
    output logic epoch_drop_o
);

  `include "olt_assert.svh"

  // Lane links
  logic kill;
  olt_frame_tag_t [NumStages-1:0] frame_line;
  logic meas_en;
  logic [Lanes-1:0] go;
  logic [Lanes-1:0] stop;
  logic [Lanes-1:0] arm;
  logic [Lanes-1:0] take_go;
  logic [Lanes-1:0] take_stop;
  logic [Lanes-1:0] commit_done;
  logic [Lanes-1:0][SlotWidth-1:0] commit_slot;
  logic [Lanes-1:0] start_done;
  logic [Lanes-1:0] start_late;
  logic [Lanes-1:0] start_short;
  olt_min_int_t [Lanes-1:0] start_min_int;
  logic [Lanes-1:0][SlotWidth-1:0] start_slot;
  olt_ch_state_e [Lanes-1:0][NumSlots-1:0] state;
  logic [Lanes-1:0][NumSlots-1:0] starting;
  olt_stage_t [Lanes-1:0] stage;
  logic [Lanes-1:0] stage_take;
  logic [Lanes-1:0] armed_we;
  logic [Lanes-1:0][SlotWidth-1:0] armed_slot;
  olt_armed_t armed;
  logic [Lanes-1:0] count_we;
  logic [Lanes-1:0][SlotWidth-1:0] count_slot;
  logic [Lanes-1:0][CountWidth-1:0] count_value;
  logic [Lanes-1:0][NumSlots-1:0] arm_early;
  olt_int_len_t [Lanes-1:0][NumSlots-1:0] arm_int_len;
  logic [Lanes-1:0] update_we;
  logic [SlotWidth-1:0] update_slot;
  olt_pending_t update;
  logic [Lanes-1:0] dump_valid;
  logic [Lanes-1:0][SlotWidth-1:0] dump_slot;
  olt_dump_t [Lanes-1:0] dump;
  logic [Lanes-1:0] meas_we;
  // Lanes run in lockstep, so the slot and count of lane 0 stand for all
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes-1:0][SlotWidth-1:0] meas_slot;
  logic [Lanes-1:0][CountWidth-1:0] meas_count;
  logic [Lanes-1:0][SlotWidth-1:0] merge_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  olt_meas_entry_t [Lanes-1:0] meas_entry;
  logic [Lanes-1:0] merge_valid;
  logic [Lanes-1:0] latency_valid;
  logic [Lanes-1:0][LatencyWidth-1:0] latency;

  // Lanes
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    olt_lane #(
        .LaneIndex(l)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .kill_i         (kill),
        .slot_i         (slot_i),
        .frame_valid_i  (frame_i.valid),
        .samples_i      (frame_i.band),
        .frame_line_i   (frame_line),
        .meas_en_i      (meas_en),
        .go_i           (go[l]),
        .stop_i         (stop[l]),
        .arm_i          (arm[l]),
        .take_go_o      (take_go[l]),
        .take_stop_o    (take_stop[l]),
        .commit_done_o  (commit_done[l]),
        .commit_slot_o  (commit_slot[l]),
        .start_done_o   (start_done[l]),
        .start_late_o   (start_late[l]),
        .start_short_o  (start_short[l]),
        .start_min_int_o(start_min_int[l]),
        .start_slot_o   (start_slot[l]),
        .state_o        (state[l]),
        .starting_o     (starting[l]),
        .stage_i        (stage[l]),
        .stage_take_o   (stage_take[l]),
        .armed_we_i     (armed_we[l]),
        .armed_slot_i   (armed_slot[l]),
        .armed_i        (armed),
        .count_we_o     (count_we[l]),
        .count_slot_o   (count_slot[l]),
        .count_o        (count_value[l]),
        .arm_early_i    (arm_early[l]),
        .arm_int_len_i  (arm_int_len[l]),
        .update_we_i    (update_we[l]),
        .update_slot_i  (update_slot),
        .update_i       (update),
        .dump_valid_o   (dump_valid[l]),
        .dump_slot_o    (dump_slot[l]),
        .dump_o         (dump[l]),
        .meas_we_o      (meas_we[l]),
        .meas_slot_o    (meas_slot[l]),
        .meas_count_o   (meas_count[l]),
        .meas_entry_o   (meas_entry[l]),
        .merge_valid_o  (merge_valid[l]),
        .merge_slot_o   (merge_slot[l]),
        .latency_valid_o(latency_valid[l]),
        .latency_o      (latency[l]),
        .code_req_o     (code_req_o[l]),
        .code_ready_i   (code_ready_i[l]),
        .code_rsp_i     (code_rsp_i[l])
    );
  end

  // Shared logic of all lanes
  olt_ctx_shared #(
      .Lanes(Lanes)
  ) u_shared (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .srst_req_i          (srst_req_i),
      .srst_busy_o         (srst_busy_o),
      .frame_i             (frame_i),
      .slot_i              (slot_i),
      .csr_req_i           (csr_req_i),
      .csr_rsp_o           (csr_rsp_o),
      .dump_valid_o        (dump_valid_o),
      .dump_ready_i        (dump_ready_i),
      .dump_o              (dump_o),
      .update_valid_i      (update_valid_i),
      .update_i            (update_i),
      .cfg_write_o         (cfg_write_o),
      .commit_taken_i      (commit_taken_i),
      .meas_valid_o        (meas_valid_o),
      .meas_hdr_o          (meas_hdr_o),
      .meas_rd_en_i        (meas_rd_en_i),
      .meas_rd_idx_i       (meas_rd_idx_i),
      .meas_rd_data_o      (meas_rd_data_o),
      .meas_release_i      (meas_release_i),
      .handoff_req_i       (handoff_req_i),
      .handoff_rsp_o       (handoff_rsp_o),
      .late_start_o        (late_start_o),
      .refused_o           (refused_o),
      .epoch_drop_o        (epoch_drop_o),
      .kill_o              (kill),
      .frame_line_o        (frame_line),
      .meas_en_o           (meas_en),
      .lane_go_o           (go),
      .lane_stop_o         (stop),
      .lane_arm_o          (arm),
      .lane_stage_o        (stage),
      .lane_armed_we_o     (armed_we),
      .lane_armed_slot_o   (armed_slot),
      .lane_armed_o        (armed),
      .lane_arm_early_o    (arm_early),
      .lane_arm_int_len_o  (arm_int_len),
      .lane_update_we_o    (update_we),
      .lane_update_slot_o  (update_slot),
      .lane_update_o       (update),
      .lane_take_go_i      (take_go),
      .lane_take_stop_i    (take_stop),
      .lane_commit_done_i  (commit_done),
      .lane_commit_slot_i  (commit_slot),
      .lane_start_done_i   (start_done),
      .lane_start_late_i   (start_late),
      .lane_start_short_i  (start_short),
      .lane_start_min_int_i(start_min_int),
      .lane_start_slot_i   (start_slot),
      .lane_state_i        (state),
      .lane_starting_i     (starting),
      .lane_stage_take_i   (stage_take),
      .lane_count_we_i     (count_we),
      .lane_count_slot_i   (count_slot),
      .lane_count_i        (count_value),
      .lane_dump_valid_i   (dump_valid),
      .lane_dump_slot_i    (dump_slot[0]),
      .lane_dump_i         (dump),
      .lane_meas_we_i      (meas_we),
      .lane_meas_slot_i    (meas_slot[0]),
      .lane_meas_count_i   (meas_count[0]),
      .lane_meas_entry_i   (meas_entry),
      .lane_merge_valid_i  (merge_valid),
      .lane_merge_slot_i   (merge_slot[0]),
      .lane_latency_valid_i(latency_valid),
      .lane_latency_i      (latency)
  );

  `OLT_ASSERT(lanes_lockstep_a, dump_valid == '0 || dump_slot[0] == dump_slot[Lanes-1], clk_i,
              rst_ni)

endmodule
