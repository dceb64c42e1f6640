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

  // Sizes that follow from the cell count
  localparam int unsigned CellWidth = $clog2(Cells);
  localparam int unsigned PassWidth = HalfChipWidth - CellWidth;
  localparam int unsigned DrainIndexWidth = CellWidth - $clog2(NumDrains);

  if ((Cells < NumDrains * GroupSize) || ((Cells & (Cells - 1)) != 0)) begin : g_cells_check
    $error("olt_acq: Cells must be a power of two of at least %0d", NumDrains * GroupSize);
  end

  // Labels of a coherent period, carried to the drain
  typedef struct packed {
    logic [PassWidth-1:0] pass;
    logic [BinWidth-1:0] bin;
    logic signed [FreqWidth-1:0] freq;
    logic first;
    logic final_period;
    logic refine;
    logic [CountWidth-1:0] cap_count;
    logic [FracWidth-1:0] cap_frac;
  } tag_t;

  // Replay issue towards the wipe-off stage
  typedef struct packed {
    logic valid;
    logic shift;
    logic clear;
    logic last;
    logic rep;
    logic [1:0] select;
    logic [2:0] phase;
    tag_t tag;
  } issue_t;

  // Replayed sample on its way to the cells
  typedef struct packed {
    logic valid;
    logic shift;
    logic clear;
    logic last;
    logic rep;
    logic signed [WipeWidth-1:0] zi;
    logic signed [WipeWidth-1:0] zq;
    tag_t tag;
  } item_t;

  // Drain output towards the peak logic
  typedef struct packed {
    logic valid;
    logic [DrainIndexWidth-1:0] index;
    logic [NumDrains-1:0][NcohWidth-1:0] value;
    tag_t tag;
  } drain_t;

  // Soft reset, held until the code port, the hand-off port and the cells are quiet
  logic clear;
  logic srst_busy_q;
  logic replica_idle;
  logic handoff_busy;
  logic replay_idle;
  logic array_idle;

  assign clear = srst_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srst_busy_q <= 1'b0;
    end else if (srst_req_i) begin
      srst_busy_q <= 1'b1;
    end else if (replica_idle && !handoff_busy && replay_idle && array_idle) begin
      srst_busy_q <= 1'b0;
    end
  end

  assign srst_busy_o = srst_busy_q;

  // Registers
  olt_acq_cfg_t cfg;
  logic start;
  logic busy;
  logic done;
  logic refused;
  logic restart;
  logic [31:0] cycles;
  olt_acq_result_t result;
  logic ho_done;
  logic ho_ok;
  logic [ChannelWidth-1:0] ho_channel;

  olt_acq_csr u_csr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr_req_i   (csr_req_i),
      .csr_rsp_o   (csr_rsp_o),
      .cfg_o       (cfg),
      .start_o     (start),
      .busy_i      (busy),
      .done_i      (done),
      .refused_i   (refused),
      .restart_i   (restart),
      .cycles_i    (cycles),
      .result_i    (result),
      .ho_done_i   (ho_done),
      .ho_ok_i     (ho_ok),
      .ho_channel_i(ho_channel)
  );

  // Capture buffer
  logic [CountWidth-1:0] live_count;
  logic cap_req;
  logic [SnapIndexWidth-1:0] cap_len;
  logic step_req;
  logic [StepWaitWidth-1:0] step_gap;
  logic cap_done;
  logic [CountWidth-1:0] cap_count;
  logic [FracWidth-1:0] cap_frac;
  logic rd_en;
  logic [SnapAddrWidth-1:0] rd_addr;
  logic [31:0] rd_data;

  olt_acqbuf u_acqbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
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

  // Replica generator
  logic rep_start;
  logic [HalfChipWidth-1:0] rep_start_half;
  logic rep_valid;
  logic rep_bit;
  logic rep_ready;

  olt_acq_replica u_replica (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .code_src_i  (cfg.code_src),
      .boc_i       (cfg.boc),
      .code_len_i  (cfg.code_len),
      .mem_slot_i  (cfg.mem_slot),
      .lfsr_i      (cfg.lfsr),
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
  issue_t issue;
  logic array_run;
  olt_acq_peak_cmd_e peak_cmd;
  logic multi;
  logic run;
  logic peak_ack;
  logic [HalfChipWidth-1:0] win_phase;
  logic [BinWidth-1:0] win_bin;
  logic signed [FreqWidth-1:0] win_freq;

  olt_acq_ctrl #(
      .Cells  (Cells),
      .issue_t(issue_t)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .start_i         (start),
      .cfg_i           (cfg),
      .busy_o          (busy),
      .done_o          (done),
      .refused_o       (refused),
      .cycles_o        (cycles),
      .cap_req_o       (cap_req),
      .cap_len_o       (cap_len),
      .step_req_o      (step_req),
      .step_gap_o      (step_gap),
      .cap_done_i      (cap_done),
      .cap_count_i     (cap_count),
      .cap_frac_i      (cap_frac),
      .rd_en_o         (rd_en),
      .rd_addr_o       (rd_addr),
      .rep_start_o     (rep_start),
      .rep_start_half_o(rep_start_half),
      .rep_valid_i     (rep_valid),
      .rep_bit_i       (rep_bit),
      .rep_ready_o     (rep_ready),
      .issue_o         (issue),
      .array_run_o     (array_run),
      .replay_idle_i   (replay_idle),
      .array_idle_i    (array_idle),
      .peak_cmd_o      (peak_cmd),
      .multi_o         (multi),
      .run_o           (run),
      .peak_ack_i      (peak_ack),
      .win_phase_i     (win_phase),
      .win_bin_i       (win_bin),
      .win_freq_i      (win_freq)
  );

  // Clock of the replay path and the cells. It runs while the sequencer replays or drains and
  // until the last item and drain have left, so every gated register is idle when it stops.
  logic array_clk;

  olt_clk_gate u_array_gate (
      .clk_i(clk_i),
      .en_i (array_run || !replay_idle || !array_idle),
      .clk_o(array_clk)
  );

  // Replay wipe-off
  item_t item;

  olt_acq_replay #(
      .issue_t(issue_t),
      .item_t (item_t)
  ) u_replay (
      .clk_i    (array_clk),
      .rst_ni   (rst_ni),
      .issue_i  (issue),
      .rd_data_i(rd_data),
      .item_o   (item),
      .idle_o   (replay_idle)
  );

  // Cells
  drain_t drain;

  olt_acq_array #(
      .Cells  (Cells),
      .tag_t  (tag_t),
      .item_t (item_t),
      .drain_t(drain_t)
  ) u_array (
      .clk_i  (array_clk),
      .rst_ni (rst_ni),
      .item_i (item),
      .drain_o(drain),
      .idle_o (array_idle)
  );

  // Wake the peak logic through a search, while the array runs, and in the cycle after a
  // register write, because the peak logic keeps registered copies of the configuration
  logic csr_write_q;
  logic peak_wake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_write_q <= 1'b0;
    end else begin
      csr_write_q <= csr_req_i.valid && csr_req_i.write;
    end
  end

  assign peak_wake = busy || array_run || !replay_idle || !array_idle || csr_write_q;

  // Peaks and hand-off
  olt_peak #(
      .Cells  (Cells),
      .tag_t  (tag_t),
      .drain_t(drain_t)
  ) u_peak (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wake_i       (peak_wake),
      .clear_i      (clear),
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

  assign done_o = done || refused;
  assign handoff_fail_o = ho_done && !ho_ok;

  `OLT_ASSERT_NEVER(start_during_reset_a, start && srst_busy_q, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(code_req_known_a, code_req_o.valid, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(handoff_req_known_a, handoff_req_o.valid, clk_i, rst_ni)

endmodule
