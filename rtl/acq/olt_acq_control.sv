// Acquisition registers, sequencer and replica

module olt_acq_control
  import olt_pkg::*;
  import olt_acq_pkg::*;
#(
    parameter int unsigned Cells = NumCells
) (
    input logic clk_i,
    input logic rst_ni,

    // Registers and soft reset
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o,
    input  logic         srst_req_i,
    output logic         srst_busy_o,

    // Configuration and command
    output olt_acq_cfg_t cfg_o,
    output logic         start_o,
    output logic         busy_o,
    output logic         refused_o,

    // Code SRAM port
    output olt_code_req_t code_req_o,
    input  logic          code_ready_i,
    input  olt_code_rsp_t code_rsp_i,

    // Capture buffer
    output logic                      cap_req_o,
    output logic [SnapIndexWidth-1:0] cap_len_o,
    output logic                      step_req_o,
    output logic [ StepWaitWidth-1:0] step_gap_o,
    input  logic                      cap_done_i,
    input  logic [    CountWidth-1:0] cap_count_i,
    input  logic [     FracWidth-1:0] cap_frac_i,
    input  logic                      restart_i,
    output logic                      rd_en_o,
    output logic [ SnapAddrWidth-1:0] rd_addr_o,

    // Replay path and cell array
    output olt_acq_types#(Cells)::issue_t issue_o,
    output logic array_run_o,
    input logic replay_idle_i,
    input logic array_idle_i,

    // Peak logic
    output olt_acq_peak_cmd_e                     peak_cmd_o,
    output logic                                  multi_o,
    output logic                                  run_o,
    output logic                                  peak_wake_o,
    input  logic                                  peak_ack_i,
    input  logic              [HalfChipWidth-1:0] win_phase_i,
    input  logic              [     BinWidth-1:0] win_bin_i,
    input  logic signed       [    FreqWidth-1:0] win_freq_i,
    input  olt_acq_result_t                       result_i,
    input  logic                                  ho_done_i,
    input  logic                                  ho_ok_i,
    input  logic              [ ChannelWidth-1:0] ho_channel_i,
    input  logic                                  handoff_busy_i,

    // Interrupt events
    output logic done_o,
    output logic handoff_fail_o
);

  `include "olt_assert.svh"

  // Soft reset, held until the code port, the hand-off port and the cells are quiet
  logic srst_busy_q;
  logic replica_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srst_busy_q <= 1'b0;
    end else if (srst_req_i) begin
      srst_busy_q <= 1'b1;
    end else if (replica_idle && !handoff_busy_i && replay_idle_i && array_idle_i) begin
      srst_busy_q <= 1'b0;
    end
  end

  assign srst_busy_o = srst_busy_q;

  // Registers
  logic done;
  logic cfg_write;
  logic [31:0] cycles;

  olt_acq_csr u_csr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr_req_i   (csr_req_i),
      .csr_rsp_o   (csr_rsp_o),
      .cfg_o       (cfg_o),
      .start_o     (start_o),
      .write_o     (cfg_write),
      .busy_i      (busy_o),
      .done_i      (done),
      .refused_i   (refused_o),
      .restart_i   (restart_i),
      .cycles_i    (cycles),
      .result_i    (result_i),
      .ho_done_i   (ho_done_i),
      .ho_ok_i     (ho_ok_i),
      .ho_channel_i(ho_channel_i)
  );

  // Replica generator
  logic rep_start;
  logic [HalfChipWidth-1:0] rep_start_half;
  logic rep_valid;
  logic rep_bit;
  logic rep_ready;

  olt_acq_replica u_replica (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (srst_req_i),
      .code_src_i  (cfg_o.code_src),
      .boc_i       (cfg_o.boc),
      .code_len_i  (cfg_o.code_len),
      .mem_slot_i  (cfg_o.mem_slot),
      .lfsr_i      (cfg_o.lfsr),
      .start_i     (rep_start),
      .start_half_i(rep_start_half),
      .valid_o     (rep_valid),
      .bit_o       (rep_bit),
      .ready_i     (rep_ready),
      .code_req_o  (code_req_o),
      .code_ready_i(code_ready_i),
      .code_rsp_i  (code_rsp_i),
      .idle_o      (replica_idle)
  );

  // Sequencer
  olt_acq_ctrl #(
      .Cells(Cells)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (srst_req_i),
      .start_i         (start_o),
      .cfg_i           (cfg_o),
      .busy_o          (busy_o),
      .done_o          (done),
      .refused_o       (refused_o),
      .cycles_o        (cycles),
      .cap_req_o       (cap_req_o),
      .cap_len_o       (cap_len_o),
      .step_req_o      (step_req_o),
      .step_gap_o      (step_gap_o),
      .cap_done_i      (cap_done_i),
      .cap_count_i     (cap_count_i),
      .cap_frac_i      (cap_frac_i),
      .rd_en_o         (rd_en_o),
      .rd_addr_o       (rd_addr_o),
      .rep_start_o     (rep_start),
      .rep_start_half_o(rep_start_half),
      .rep_valid_i     (rep_valid),
      .rep_bit_i       (rep_bit),
      .rep_ready_o     (rep_ready),
      .issue_o         (issue_o),
      .array_run_o     (array_run_o),
      .replay_idle_i   (replay_idle_i),
      .array_idle_i    (array_idle_i),
      .peak_cmd_o      (peak_cmd_o),
      .multi_o         (multi_o),
      .run_o           (run_o),
      .peak_ack_i      (peak_ack_i),
      .win_phase_i     (win_phase_i),
      .win_bin_i       (win_bin_i),
      .win_freq_i      (win_freq_i)
  );

  // Wake the peak logic through a search, while the array runs, and in the cycle after the
  // configuration takes a write, because the peak logic keeps registered copies of it
  logic csr_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_write_q <= 1'b0;
    end else begin
      csr_write_q <= cfg_write;
    end
  end

  assign peak_wake_o = busy_o || array_run_o || !replay_idle_i || !array_idle_i || csr_write_q;

  // Interrupt events
  assign done_o = done || refused_o;
  assign handoff_fail_o = ho_done_i && !ho_ok_i;

  `OLT_ASSERT_NEVER(start_during_reset_a, start_o && srst_busy_q, clk_i, rst_ni)

endmodule
