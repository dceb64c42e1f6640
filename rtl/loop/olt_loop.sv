// Loop engine

module olt_loop
  import olt_pkg::*;
  import olt_loop_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              srst_req_i,
    input  logic              dump_valid_i,
    output logic              dump_ready_o,
    input  olt_dump_t         dump_i,
    input  olt_cfg_write_t    cfg_write_i,
    output olt_commit_taken_t commit_taken_o,
    output logic              update_valid_o,
    output olt_update_t       update_o,
    output logic              rec_valid_o,
    input  logic              rec_ready_i,
    output olt_dump_rec_t     rec_o,
    input  olt_csr_req_t      csr_req_i,
    output olt_csr_rsp_t      csr_rsp_o,
    output logic              drop_o
);

  // Engine to units
  logic gate_en;
  logic start;
  olt_corr_t [NumTaps-1:0] corr;
  olt_disc_e disc;
  logic first;
  logic zero;
  logic hold;
  logic carr_reseed;
  logic code_reseed;
  olt_hist_t hist;
  olt_lock_state_t lock;
  logic [EpochWidth-1:0] integration_time;
  logic time_change;
  logic [7:0] cn0_window;
  olt_loop_cfg_t cfg;
  olt_dump_t buffer;
  olt_loop_integ_t integ;

  // CORDIC
  olt_cordic_req_t disc_cordic_req;
  olt_cordic_req_t lock_cordic_req;
  olt_cordic_req_t cordic_req;
  logic cordic_rsp_valid;
  olt_cordic_rsp_t cordic_rsp;

  // Unit results
  logic signed [DiscWidth-1:0] phase_disc;
  logic signed [DiscWidth-1:0] freq_disc;
  logic freq_hold;
  logic signed [DiscWidth-1:0] code_disc;
  logic signed [DiscWidth-1:0] phase_final;
  logic signed [DiscWidth-1:0] freq_final;
  logic signed [DiscWidth-1:0] code_final;
  olt_hist_t hist_final;
  olt_lock_state_t lock_final;
  logic signed [RateWidth-1:0] carr_rate;
  logic carr_apply;
  logic [RateWidth-1:0] code_rate;
  logic code_apply;
  olt_loop_integ_t integ_final;

  // Service grid, RAMs, state, update and record
  olt_loop_engine u_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .srst_req_i        (srst_req_i),
      .dump_valid_i      (dump_valid_i),
      .dump_ready_o      (dump_ready_o),
      .dump_i            (dump_i),
      .cfg_write_i       (cfg_write_i),
      .commit_taken_o    (commit_taken_o),
      .update_valid_o    (update_valid_o),
      .update_o          (update_o),
      .rec_valid_o       (rec_valid_o),
      .rec_ready_i       (rec_ready_i),
      .rec_o             (rec_o),
      .csr_req_i         (csr_req_i),
      .csr_rsp_o         (csr_rsp_o),
      .drop_o            (drop_o),
      .gate_en_o         (gate_en),
      .start_o           (start),
      .corr_o            (corr),
      .disc_o            (disc),
      .first_o           (first),
      .zero_o            (zero),
      .hold_o            (hold),
      .carr_reseed_o     (carr_reseed),
      .code_reseed_o     (code_reseed),
      .hist_o            (hist),
      .lock_o            (lock),
      .integration_time_o(integration_time),
      .time_change_o     (time_change),
      .cn0_window_o      (cn0_window),
      .cfg_o             (cfg),
      .buffer_o          (buffer),
      .integ_o           (integ),
      .disc_cordic_req_i (disc_cordic_req),
      .lock_cordic_req_i (lock_cordic_req),
      .cordic_req_o      (cordic_req),
      .cordic_rsp_valid_i(cordic_rsp_valid),
      .cordic_rsp_i      (cordic_rsp),
      .phase_final_i     (phase_final),
      .freq_final_i      (freq_final),
      .code_final_i      (code_final),
      .hist_final_i      (hist_final),
      .lock_final_i      (lock_final),
      .carr_rate_i       (carr_rate),
      .carr_apply_i      (carr_apply),
      .code_rate_i       (code_rate),
      .code_apply_i      (code_apply),
      .integ_final_i     (integ_final)
  );

  // Discriminators
  olt_loop_disc u_disc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .gate_en_i         (gate_en),
      .flush_i           (1'b0),
      .start_i           (start),
      .corr_i            (corr),
      .zero_i            (zero),
      .disc_i            (disc),
      .hist_i            (hist),
      .integration_time_i(integration_time),
      .time_change_i     (time_change),
      .cordic_req_o      (disc_cordic_req),
      .cordic_rsp_i      (cordic_rsp),
      .phase_o           (phase_disc),
      .freq_o            (freq_disc),
      .freq_hold_o       (freq_hold),
      .code_o            (code_disc),
      .phase_final_o     (phase_final),
      .freq_final_o      (freq_final),
      .code_final_o      (code_final),
      .hist_o            (hist_final)
  );

  // Lock detectors and C/N0
  olt_lock_cn0 u_lock (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .gate_en_i         (gate_en),
      .flush_i           (1'b0),
      .start_i           (start),
      .prompt_i          (corr[TapPrompt]),
      .zero_i            (zero),
      .first_i           (first),
      .disc_i            (disc),
      .cn0_window_i      (cn0_window),
      .state_i           (lock),
      .integration_time_i(integration_time),
      .time_change_i     (time_change),
      .cfg_i             (cfg),
      .phase_i           (phase_disc),
      .freq_i            (freq_disc),
      .freq_hold_i       (freq_hold),
      .cordic_req_o      (lock_cordic_req),
      .cordic_rsp_i      (cordic_rsp),
      .state_o           (lock_final)
  );

  // Loop filters, held on a zero-power or first dump
  olt_loop_filter u_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .gate_en_i    (gate_en),
      .flush_i      (1'b0),
      .start_i      (start),
      .hold_i       (hold),
      .carr_reseed_i(carr_reseed),
      .code_reseed_i(code_reseed),
      .dump_i       (buffer),
      .cfg_i        (cfg),
      .phase_i      (phase_disc),
      .freq_i       (freq_disc),
      .code_i       (code_disc),
      .integ_i      (integ),
      .carr_rate_o  (carr_rate),
      .carr_apply_o (carr_apply),
      .code_rate_o  (code_rate),
      .code_apply_o (code_apply),
      .integ_o      (integ_final)
  );

  // Shared CORDIC
  olt_cordic u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .gate_en_i  (gate_en),
      .req_i      (cordic_req),
      .rsp_valid_o(cordic_rsp_valid),
      .rsp_o      (cordic_rsp)
  );

endmodule
