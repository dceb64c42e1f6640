// Acquisition unit testbench top

module tb_acq
  import olt_pkg::*;
  import olt_acq_pkg::*;
#(
    parameter int unsigned Cells = NumCells
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame
    input logic                  frame_valid_i,
    input logic [ SlotWidth-1:0] slot_i,
    input logic [CountWidth-1:0] frame_count_i,
    input logic [           2:0] band0_i_i,
    input logic [           2:0] band0_q_i,
    input logic [           2:0] band1_i_i,
    input logic [           2:0] band1_q_i,

    // Registers
    input  logic                    csr_valid_i,
    input  logic                    csr_write_i,
    input  logic [ApbAddrWidth-1:0] csr_addr_i,
    input  logic [            31:0] csr_wdata_i,
    output logic                    csr_ready_o,
    output logic                    csr_err_o,
    output logic [            31:0] csr_rdata_o,
    input  logic                    srst_req_i,
    output logic                    srst_busy_o,

    // Code SRAM port
    output logic                     code_req_valid_o,
    output logic [    SlotWidth-1:0] code_req_tag_o,
    output logic [CodeAddrWidth-1:0] code_req_addr_o,
    input  logic                     code_ready_i,
    input  logic                     code_rsp_valid_i,
    input  logic [    SlotWidth-1:0] code_rsp_tag_i,
    input  logic [             31:0] code_rsp_data_i,

    // Hand-off
    output logic                    ho_valid_o,
    output logic [   ChipWidth-1:0] ho_start_chip_o,
    output logic [   FracWidth-1:0] ho_start_frac_o,
    output logic [  CountWidth-1:0] ho_start_count_o,
    output logic [   RateWidth-1:0] ho_carr_rate_o,
    output logic [   RateWidth-1:0] ho_code_rate_o,
    output logic [   LfsrWidth-1:0] ho_lfsr1_state_o,
    output logic [   LfsrWidth-1:0] ho_lfsr2_state_o,
    output logic                    ho_start_at_count_o,
    output logic [  EpochWidth-1:0] ho_int_len_o,
    input  logic                    ho_done_i,
    input  logic                    ho_ok_i,
    input  logic [ChannelWidth-1:0] ho_channel_i,

    // Events and probes
    output logic                  done_o,
    output logic                  handoff_fail_o,
    output logic                  cap_done_o,
    output logic [CountWidth-1:0] cap_count_o,
    output logic [ FracWidth-1:0] cap_frac_o,
    output logic                  array_clock_en_o,
    output logic [          31:0] peak_edges_o,
    output logic [          31:0] snap_edges_o,

    // Drain into the peak logic
    output logic                  drain_valid_o,
    output logic [          31:0] drain_index_o,
    output logic                  drain_refine_o,

    // Peak logic result in the register layout
    output logic [  NumPeaks-1:0][31:0] result_pos_o,
    output logic [  NumPeaks-1:0][31:0] result_freq_o,
    output logic [  NumPeaks-1:0][31:0] result_mag_o,
    output logic [            31:0]     result_floor_o,
    output logic [  CountWidth-1:0]     result_count_o,
    output logic [   FracWidth-1:0]     result_frac_o,
    output logic                        result_detect_o,
    output logic                        result_run_o
);

  olt_frame_t frame;
  olt_csr_req_t csr_req;
  olt_csr_rsp_t csr_rsp;
  olt_code_req_t code_req;
  olt_code_rsp_t code_rsp;
  olt_handoff_req_t handoff_req;
  olt_handoff_rsp_t handoff_rsp;

  assign frame.valid = frame_valid_i;
  assign frame.epoch = 1'b0;
  assign frame.count = frame_count_i;
  assign frame.band[0].i = band0_i_i;
  assign frame.band[0].q = band0_q_i;
  assign frame.band[1].i = band1_i_i;
  assign frame.band[1].q = band1_q_i;

  assign csr_req.valid = csr_valid_i;
  assign csr_req.write = csr_write_i;
  assign csr_req.addr = csr_addr_i;
  assign csr_req.wdata = csr_wdata_i;
  assign csr_ready_o = csr_rsp.ready;
  assign csr_err_o = csr_rsp.err;
  assign csr_rdata_o = csr_rsp.rdata;

  assign code_req_valid_o = code_req.valid;
  assign code_req_tag_o = code_req.tag;
  assign code_req_addr_o = code_req.addr;
  assign code_rsp.valid = code_rsp_valid_i;
  assign code_rsp.tag = code_rsp_tag_i;
  assign code_rsp.data = code_rsp_data_i;

  assign ho_valid_o = handoff_req.valid;
  assign ho_start_chip_o = handoff_req.desc.start.start_chip;
  assign ho_start_frac_o = handoff_req.desc.start.start_frac;
  assign ho_start_count_o = handoff_req.desc.start.start_count;
  assign ho_carr_rate_o = handoff_req.desc.update.carr_rate;
  assign ho_code_rate_o = handoff_req.desc.update.code_rate;
  assign ho_lfsr1_state_o = handoff_req.desc.start.lfsr[0].state;
  assign ho_lfsr2_state_o = handoff_req.desc.start.lfsr[1].state;
  assign ho_start_at_count_o = handoff_req.desc.start.start_at_count;
  assign ho_int_len_o = handoff_req.desc.update.int_len;
  assign handoff_rsp.done = ho_done_i;
  assign handoff_rsp.ok = ho_ok_i;
  assign handoff_rsp.channel = ho_channel_i;

  olt_acq #(
      .Cells(Cells)
  ) u_acq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .frame_i       (frame),
      .slot_i        (slot_i),
      .csr_req_i     (csr_req),
      .csr_rsp_o     (csr_rsp),
      .srst_req_i    (srst_req_i),
      .srst_busy_o   (srst_busy_o),
      .code_req_o    (code_req),
      .code_ready_i  (code_ready_i),
      .code_rsp_i    (code_rsp),
      .handoff_req_o (handoff_req),
      .handoff_rsp_i (handoff_rsp),
      .done_o        (done_o),
      .handoff_fail_o(handoff_fail_o)
  );

  // Capture probe for the model's alignment
  assign cap_done_o = u_acq.cap_done;
  assign cap_count_o = u_acq.cap_count;
  assign cap_frac_o = u_acq.cap_frac;

  // Clock gate probe of the replay path and cells
  assign array_clock_en_o = u_acq.array_run || !u_acq.replay_idle || !u_acq.array_idle;

  // Count the edges of the peak and snapshot clocks
  logic [31:0] peak_edges_q;
  logic [31:0] snap_edges_q;

  always_ff @(posedge u_acq.u_peak.peak_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_edges_q <= '0;
    end else begin
      peak_edges_q <= peak_edges_q + 32'd1;
    end
  end

  always_ff @(posedge u_acq.u_acqbuf.snap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_edges_q <= '0;
    end else begin
      snap_edges_q <= snap_edges_q + 32'd1;
    end
  end

  assign peak_edges_o = peak_edges_q;
  assign snap_edges_o = snap_edges_q;

  // Probe the drain at the peak logic's port
  assign drain_valid_o = u_acq.u_peak.drain_i.valid;
  assign drain_index_o = 32'(u_acq.u_peak.drain_i.index);
  assign drain_refine_o = u_acq.u_peak.drain_i.tag.refine;

  // Probe the result at the peak logic's port, as the registers show it
  olt_acq_result_t result;

  assign result = u_acq.u_peak.result_o;

  for (genvar k = 0; k < NumPeaks; k++) begin : g_result
    olt_acq_peak_t peak;

    assign peak = result.peak[k];
    assign result_pos_o[k] = peak.valid ? {9'd0, peak.bin, 1'b0, peak.phase} : '0;
    assign result_freq_o[k] = peak.valid ? 32'(peak.freq) : '0;
    assign result_mag_o[k] = peak.valid ? 32'(peak.mag) : '0;
  end

  assign result_floor_o = result.floor_value;
  assign result_count_o = result.cap_count;
  assign result_frac_o = result.cap_frac;
  assign result_detect_o = result.detect;
  assign result_run_o = result.run;

endmodule
