// Acquisition engine

module olt_acq
  import olt_pkg::*;
  import olt_acq_pkg::*;
#(
    parameter int unsigned Cells = NumCells
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame from the time base
    input olt_frame_t                 frame_i,
    input logic       [SlotWidth-1:0] slot_i,

    // Registers and soft reset
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o,
    input  logic         srst_req_i,
    output logic         srst_busy_o,

    // Code SRAM port
    output olt_code_req_t code_req_o,
    input  logic          code_ready_i,
    input  olt_code_rsp_t code_rsp_i,

    // Hand-off to the channel pool
    output olt_handoff_req_t handoff_req_o,
    input  olt_handoff_rsp_t handoff_rsp_i,

    // Interrupt events
    output logic done_o,
    output logic handoff_fail_o
);

  `include "olt_assert.svh"

  typedef olt_acq_types#(Cells)::issue_t issue_t;
  typedef olt_acq_types#(Cells)::drain_t drain_t;

  if ((Cells < NumDrains * GroupSize) || ((Cells & (Cells - 1)) != 0)) begin : g_cells_check
    $error("olt_acq: Cells must be a power of two of at least %0d", NumDrains * GroupSize);
  end

  // Registers, sequencer and replica generator
  olt_acq_cfg_t cfg;
  logic start;
  logic busy;
  logic refused;
  logic restart;
  logic cap_req;
  logic [SnapIndexWidth-1:0] cap_len;
  logic step_req;
  logic [StepWaitWidth-1:0] step_gap;
  logic cap_done;
  logic [CountWidth-1:0] cap_count;
  logic [FracWidth-1:0] cap_frac;
  logic rd_en;
  logic [SnapAddrWidth-1:0] rd_addr;
  issue_t issue;
  logic array_run;
  logic replay_idle;
  logic array_idle;
  olt_acq_peak_cmd_e peak_cmd;
  logic multi;
  logic run;
  logic peak_wake;
  logic peak_ack;
  logic [HalfChipWidth-1:0] win_phase;
  logic [BinWidth-1:0] win_bin;
  logic signed [FreqWidth-1:0] win_freq;
  olt_acq_result_t result;
  logic ho_done;
  logic ho_ok;
  logic [ChannelWidth-1:0] ho_channel;
  logic handoff_busy;

  olt_acq_control #(
      .Cells(Cells)
  ) u_control (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .csr_req_i     (csr_req_i),
      .csr_rsp_o     (csr_rsp_o),
      .srst_req_i    (srst_req_i),
      .srst_busy_o   (srst_busy_o),
      .cfg_o         (cfg),
      .start_o       (start),
      .busy_o        (busy),
      .refused_o     (refused),
      .code_req_o    (code_req_o),
      .code_ready_i  (code_ready_i),
      .code_rsp_i    (code_rsp_i),
      .cap_req_o     (cap_req),
      .cap_len_o     (cap_len),
      .step_req_o    (step_req),
      .step_gap_o    (step_gap),
      .cap_done_i    (cap_done),
      .cap_count_i   (cap_count),
      .cap_frac_i    (cap_frac),
      .restart_i     (restart),
      .rd_en_o       (rd_en),
      .rd_addr_o     (rd_addr),
      .issue_o       (issue),
      .array_run_o   (array_run),
      .replay_idle_i (replay_idle),
      .array_idle_i  (array_idle),
      .peak_cmd_o    (peak_cmd),
      .multi_o       (multi),
      .run_o         (run),
      .peak_wake_o   (peak_wake),
      .peak_ack_i    (peak_ack),
      .win_phase_i   (win_phase),
      .win_bin_i     (win_bin),
      .win_freq_i    (win_freq),
      .result_i      (result),
      .ho_done_i     (ho_done),
      .ho_ok_i       (ho_ok),
      .ho_channel_i  (ho_channel),
      .handoff_busy_i(handoff_busy),
      .done_o        (done_o),
      .handoff_fail_o(handoff_fail_o)
  );

  // Capture buffer
  logic [CountWidth-1:0] live_count;
  logic [31:0] rd_data;

  olt_acqbuf u_acqbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (srst_req_i),
      .frame_i        (frame_i),
      .slot_i         (slot_i),
      .live_count_o   (live_count),
      .search_i       (busy),
      .band_i         (cfg.band),
      .prewipe_rate_i (cfg.prewipe_rate),
      .resample_rate_i(cfg.resample_rate),
      .shift_i        (cfg.shift),
      .code_len_i     (cfg.code_len),
      .cmd_i          (start),
      .cap_req_i      (cap_req),
      .cap_cancel_i   (refused),
      .cap_len_i      (cap_len),
      .step_req_i     (step_req),
      .step_gap_i     (step_gap),
      .cap_done_o     (cap_done),
      .cap_count_o    (cap_count),
      .cap_frac_o     (cap_frac),
      .restart_o      (restart),
      .rd_en_i        (rd_en),
      .rd_addr_i      (rd_addr),
      .rd_data_o      (rd_data)
  );

  // Replay path and cells
  drain_t drain;

  olt_acq_cells #(
      .Cells(Cells)
  ) u_cells (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (issue),
      .array_run_i  (array_run),
      .replay_idle_o(replay_idle),
      .array_idle_o (array_idle),
      .rd_data_i    (rd_data),
      .drain_o      (drain)
  );

  // Peaks and hand-off
  olt_peak #(
      .Cells(Cells)
  ) u_peak (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wake_i       (peak_wake),
      .clear_i      (srst_req_i),
      .cfg_i        (cfg),
      .drain_i      (drain),
      .cmd_i        (peak_cmd),
      .multi_i      (multi),
      .run_i        (run),
      .ack_o        (peak_ack),
      .win_phase_o  (win_phase),
      .win_bin_o    (win_bin),
      .win_freq_o   (win_freq),
      .result_o     (result),
      .live_count_i (live_count),
      .restart_i    (restart),
      .handoff_req_o(handoff_req_o),
      .handoff_rsp_i(handoff_rsp_i),
      .ho_done_o    (ho_done),
      .ho_ok_o      (ho_ok),
      .ho_channel_o (ho_channel),
      .ho_busy_o    (handoff_busy)
  );

  `OLT_ASSERT_KNOWN(code_req_known_a, code_req_o.valid, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(handoff_req_known_a, handoff_req_o.valid, clk_i, rst_ni)

endmodule
