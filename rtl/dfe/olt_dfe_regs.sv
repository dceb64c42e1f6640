// Front-end registers

module olt_dfe_regs
  import olt_pkg::*;
  import olt_dfe_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  olt_csr_req_t                          csr_req_i,
    output olt_csr_rsp_t                          csr_rsp_o,
    input  olt_dfe_status_t                       status_i,
    output olt_dfe_cfg_t                          cfg_o,
    output logic            [     NumNotches-1:0] phase_we_o,
    output logic            [NotchPhaseWidth-1:0] phase_wdata_o
);

  `include "olt_assert.svh"

  localparam olt_dfe_notch_cfg_t NotchReset = '{
      enable: 1'b0,
      adapt: 1'b0,
      rho_shift: RhoShiftReset,
      step: StepReset
  };

  localparam olt_dfe_cfg_t CfgReset = '{
      dc_enable: 1'b1,
      dc_shift: DcShiftReset,
      hist_enable: 1'b0,
      path: '{
          blank_enable: 1'b0,
          blank_thresh: BlankThreshReset,
          blank_holdoff: '0,
          notch: {NotchReset, NotchReset},
          req_thresh: {ReqThresh3Reset, ReqThresh2Reset, ReqThresh1Reset}
      }
  };

  olt_dfe_cfg_t                  cfg_q;
  olt_dfe_cfg_t                  cfg_d;
  logic                          ack_q;
  logic                          err_q;
  logic         [          31:0] rdata_q;
  logic                          access;
  logic         [           7:0] offset;
  logic         [          29:0] wdata;
  logic                          write_ok;
  logic                          err_d;
  logic         [          31:0] rdata_d;
  logic         [NumNotches-1:0] phase_we;

  assign access = csr_req_i.valid && !ack_q;
  assign offset = {csr_req_i.addr[7:2], 2'b00};
  assign wdata  = csr_req_i.wdata[29:0];

  // Decode reads and check writes
  always_comb begin
    rdata_d = '0;
    err_d = 1'b0;
    cfg_d = cfg_q;
    phase_we = '0;

    unique case (offset)
      RegDcCtrl: begin
        rdata_d[0] = cfg_q.dc_enable;
        rdata_d[12:8] = cfg_q.dc_shift;
        if (csr_req_i.write) begin
          err_d = (wdata[12:8] > DcShiftWidth'(DcShiftMax));
          cfg_d.dc_enable = wdata[0];
          cfg_d.dc_shift = wdata[12:8];
        end
      end
      RegDcEstI: begin
        rdata_d = 32'($signed(status_i.dc_est[0]));
        err_d   = csr_req_i.write;
      end
      RegDcEstQ: begin
        rdata_d = 32'($signed(status_i.dc_est[1]));
        err_d   = csr_req_i.write;
      end
      RegBlankCtrl: begin
        rdata_d[0] = cfg_q.path.blank_enable;
        rdata_d[27:16] = cfg_q.path.blank_thresh;
        if (csr_req_i.write) begin
          cfg_d.path.blank_enable = wdata[0];
          cfg_d.path.blank_thresh = wdata[27:16];
        end
      end
      RegBlankHoldoff: begin
        rdata_d[15:0] = cfg_q.path.blank_holdoff;
        if (csr_req_i.write) begin
          cfg_d.path.blank_holdoff = wdata[15:0];
        end
      end
      RegBlankCount: begin
        rdata_d = status_i.blank_count;
        err_d   = csr_req_i.write;
      end
      RegReqThresh: begin
        rdata_d[29:0] = cfg_q.path.req_thresh;
        if (csr_req_i.write) begin
          cfg_d.path.req_thresh = wdata[29:0];
        end
      end
      RegHistCtrl: begin
        rdata_d[0] = cfg_q.hist_enable;
        if (csr_req_i.write) begin
          cfg_d.hist_enable = wdata[0];
        end
      end
      RegHistSeq: begin
        rdata_d = status_i.hist_seq;
        err_d   = csr_req_i.write;
      end
      default: begin
        err_d = 1'b1;
      end
    endcase

    // Notch sections
    for (int n = 0; n < NumNotches; n++) begin
      if (offset[7:4] == RegNotchBase[7:4] + 4'(n)) begin
        err_d = 1'b0;
        unique case (offset[3:0])
          RegNotchCtrl[3:0]: begin
            rdata_d[0] = cfg_q.path.notch[n].enable;
            rdata_d[1] = cfg_q.path.notch[n].adapt;
            rdata_d[11:8] = cfg_q.path.notch[n].rho_shift;
            if (csr_req_i.write) begin
              err_d = (wdata[11:8] < RhoShiftWidth'(RhoShiftMin))
                   || (wdata[11:8] > RhoShiftWidth'(RhoShiftMax));
              cfg_d.path.notch[n].enable = wdata[0];
              cfg_d.path.notch[n].adapt = wdata[1];
              cfg_d.path.notch[n].rho_shift = wdata[11:8];
            end
          end
          RegNotchStep[3:0]: begin
            rdata_d[15:0] = cfg_q.path.notch[n].step;
            if (csr_req_i.write) begin
              cfg_d.path.notch[n].step = wdata[15:0];
            end
          end
          RegNotchPhase[3:0]: begin
            rdata_d[NotchPhaseWidth-1:0] = status_i.phase[n];
            if (csr_req_i.write) begin
              err_d = cfg_q.path.notch[n].enable || status_i.notch_busy[n];
              phase_we[n] = 1'b1;
            end
          end
          RegNotchCoef[3:0]: begin
            rdata_d = status_i.coef[n];
            err_d   = csr_req_i.write;
          end
          default: begin
            err_d = 1'b1;
          end
        endcase
      end
    end

    // Histogram read bins
    if (offset[7:5] == RegHistBinBase[7:5]) begin
      rdata_d = status_i.hist_bins[offset[4:2]];
      err_d   = csr_req_i.write;
    end

    if (err_d) begin
      rdata_d = '0;
    end
  end

  assign write_ok = access && csr_req_i.write && !err_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q   <= CfgReset;
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= access;
      if (access) begin
        err_q   <= err_d;
        rdata_q <= rdata_d;
      end
      if (write_ok) begin
        cfg_q <= cfg_d;
      end
    end
  end

  assign csr_rsp_o.ready = ack_q;
  assign csr_rsp_o.err = err_q;
  assign csr_rsp_o.rdata = rdata_q;
  assign cfg_o = cfg_q;
  assign phase_we_o = write_ok ? phase_we : '0;
  assign phase_wdata_o = wdata[NotchPhaseWidth-1:0];

  `OLT_ASSERT(RequestHeld_A, (csr_req_i.valid && !ack_q) |=> csr_req_i.valid, clk_i, rst_ni)
  `OLT_ASSERT(ReadyPulse_A, ack_q |=> !ack_q, clk_i, rst_ni)

endmodule
