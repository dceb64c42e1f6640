// Front end of one band

module olt_dfe
  import olt_pkg::*;
  import olt_dfe_pkg::*;
(
    input  logic            clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            raw_valid_i,
    input  olt_raw_sample_t raw_sample_i,
    output logic            sample_valid_o,
    output olt_sample_t     sample_o,
    input  olt_csr_req_t    csr_req_i,
    output olt_csr_rsp_t    csr_rsp_o,
    output logic            hist_o
);

  `include "olt_assert.svh"

  localparam int unsigned Latency = 6;

  olt_dfe_cfg_t                            cfg;
  olt_dfe_path_cfg_t                       sample_cfg_q;
  olt_dfe_status_t                         status;
  logic              [     NumNotches-1:0] phase_we;
  logic              [NotchPhaseWidth-1:0] phase_wdata;

  logic                                    dc_valid;
  olt_dfe_sample_t                         dc_sample;
  logic                                    blank_valid;
  olt_dfe_sample_t                         blank_sample;
  logic                                    blank;
  logic              [       NumNotches:0] notch_valid;
  olt_dfe_sample_t   [       NumNotches:0] notch_sample;
  logic              [       NumNotches:0] notch_blank;

  // Registers
  olt_dfe_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .csr_req_i    (csr_req_i),
      .csr_rsp_o    (csr_rsp_o),
      .status_i     (status),
      .cfg_o        (cfg),
      .phase_we_o   (phase_we),
      .phase_wdata_o(phase_wdata)
  );

  // Hold the configuration for the sample in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_cfg_q <= '0;
    end else if (raw_valid_i) begin
      sample_cfg_q <= cfg.path;
    end
  end

  // AGC histogram
  olt_dfe_hist u_hist (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (raw_valid_i),
      .raw_i   (raw_sample_i),
      .enable_i(cfg.hist_enable),
      .bins_o  (status.hist_bins),
      .seq_o   (status.hist_seq),
      .done_o  (hist_o)
  );

  // DC removal
  olt_dfe_dc u_dc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (raw_valid_i),
      .raw_i   (raw_sample_i),
      .enable_i(cfg.dc_enable),
      .shift_i (cfg.dc_shift),
      .valid_o (dc_valid),
      .sample_o(dc_sample),
      .est_o   (status.dc_est)
  );

  // Pulse blanker
  olt_dfe_blanker u_blanker (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (dc_valid),
      .sample_i (dc_sample),
      .enable_i (sample_cfg_q.blank_enable),
      .thresh_i (sample_cfg_q.blank_thresh),
      .holdoff_i(sample_cfg_q.blank_holdoff),
      .valid_o  (blank_valid),
      .sample_o (blank_sample),
      .blank_o  (blank),
      .count_o  (status.blank_count)
  );

  // Notch sections, both adapting on the cascade output
  assign notch_valid[0]  = blank_valid;
  assign notch_sample[0] = blank_sample;
  assign notch_blank[0]  = blank;

  for (genvar n = 0; n < NumNotches; n++) begin : g_notch
    olt_dfe_notch u_notch (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (raw_valid_i),
        .cfg_i        (sample_cfg_q.notch[n]),
        .valid_i      (notch_valid[n]),
        .sample_i     (notch_sample[n]),
        .blank_i      (notch_blank[n]),
        .valid_o      (notch_valid[n+1]),
        .sample_o     (notch_sample[n+1]),
        .blank_o      (notch_blank[n+1]),
        .error_valid_i(notch_valid[NumNotches]),
        .error_i      (notch_sample[NumNotches]),
        .phase_we_i   (phase_we[n]),
        .phase_wdata_i(phase_wdata),
        .phase_o      (status.phase[n]),
        .coef_o       (status.coef[n]),
        .busy_o       (status.notch_busy[n])
    );
  end

  // Requantization
  olt_dfe_requant u_requant (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (notch_valid[NumNotches]),
      .sample_i(notch_sample[NumNotches]),
      .blank_i (notch_blank[NumNotches]),
      .thresh_i(sample_cfg_q.req_thresh),
      .valid_o (sample_valid_o),
      .sample_o(sample_o)
  );

`ifndef SYNTHESIS
  // Track input strobes for the latency and spacing checks
  logic [Latency-1:0] strobe_history_q;
  logic [3:0] strobe_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_history_q <= '0;
      strobe_gap_q <= 4'(NumSlots);
    end else begin
      strobe_history_q <= {strobe_history_q[Latency-2:0], raw_valid_i};
      if (raw_valid_i) begin
        strobe_gap_q <= 4'd1;
      end else if (strobe_gap_q != 4'(NumSlots)) begin
        strobe_gap_q <= strobe_gap_q + 1'b1;
      end
    end
  end
`endif

  `OLT_ASSERT(OutputLatency_A, sample_valid_o == strobe_history_q[Latency-1], clk_i, rst_ni)
  `OLT_ASSERT_NEVER(SampleSpacing_A, raw_valid_i && (strobe_gap_q != 4'(NumSlots)), clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(SampleKnown_A, sample_valid_o ? sample_o : '0, clk_i, rst_ni)

endmodule
