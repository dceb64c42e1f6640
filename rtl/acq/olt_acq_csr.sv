// Acquisition registers

module olt_acq_csr
  import olt_pkg::*;
  import olt_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register port
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o,

    // Engine
    output olt_acq_cfg_t                       cfg_o,
    output logic                               start_o,
    output logic                               write_o,
    input  logic                               busy_i,
    input  logic                               done_i,
    input  logic                               refused_i,
    input  logic                               restart_i,
    input  logic            [            31:0] cycles_i,
    input  olt_acq_result_t                    result_i,
    input  logic                               ho_done_i,
    input  logic                               ho_ok_i,
    input  logic            [ChannelWidth-1:0] ho_channel_i
);

  `include "olt_assert.svh"

olt_acq_cfg_t cfg_q;
  logic done_q;
  logic error_q;
  logic refused_q;
  logic ho_done_q;
  logic ho_ok_q;
  logic [ChannelWidth-1:0] ho_channel_q;
  logic ready_q;
  logic err_q;
  logic [31:0] rdata_q;
  logic start_q;

  logic access;
  logic [7:0] offset;
  logic is_write;
  logic start_write;
  logic [31:0] wdata;

  assign access = csr_req_i.valid && !ready_q;
  assign offset = {csr_req_i.addr[7:2], 2'b00};
  assign is_write = access && csr_req_i.write;
  assign wdata = csr_req_i.wdata;
  assign start_write = is_write && (offset == RegCmd) && wdata[0];

  // Read mux and access checks
  logic [31:0] read_value;
  logic mapped;
  logic writable;
  olt_acq_peak_t read_peak;

  logic unused_peak_valid;

  assign read_peak = result_i.peak[offset[5:4]-2'd1];

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    writable = 1'b1;
    case (offset)
      RegCmd: read_value = '0;
      RegCfg: begin
        read_value[0] = cfg_q.band;
        read_value[1] = cfg_q.code_src;
        read_value[2] = cfg_q.boc;
        read_value[3] = cfg_q.ho_en;
        read_value[6:4] = cfg_q.shift;
        read_value[13:8] = cfg_q.mem_slot;
      end
      RegCodeLen: read_value[13:0] = cfg_q.code_len;
      RegLfsr1Taps: read_value = {12'd0, cfg_q.lfsr[0].stages, 2'd0, cfg_q.lfsr[0].taps};
      RegLfsr1Init: read_value = {2'd0, cfg_q.lfsr[0].reset_chip, 2'd0, cfg_q.lfsr[0].init};
      RegLfsr2Taps: read_value = {12'd0, cfg_q.lfsr[1].stages, 2'd0, cfg_q.lfsr[1].taps};
      RegLfsr2Init: read_value = {2'd0, cfg_q.lfsr[1].reset_chip, 2'd0, cfg_q.lfsr[1].init};
      RegPrewipeRate: read_value = cfg_q.prewipe_rate;
      RegResampleRate: read_value = cfg_q.resample_rate;
      RegBinCentre: read_value = cfg_q.bin_centre;
      RegBinStep: read_value = cfg_q.bin_step;
      RegDwell: read_value = {11'd0, cfg_q.ncoh, 4'd0, cfg_q.coh_len, cfg_q.num_bins};
      RegDetect: read_value = {9'd0, cfg_q.excl, cfg_q.thresh};
      RegHoSignal: begin
        read_value[0] = cfg_q.ho_disc;
        read_value[14:4] = cfg_q.ho_sec_len;
        read_value[20:16] = cfg_q.ho_sec_slot;
      end
      RegHoUpd: begin
        read_value[12:8] = cfg_q.ho_int_len;
        read_value[21:16] = cfg_q.ho_spacing;
        read_value[24] = cfg_q.ho_carr_mode;
        read_value[25] = cfg_q.ho_code_mode;
        read_value[31:27] = cfg_q.ho_loop_cfg.code_ms;
      end
      RegHoCarrRate: read_value = cfg_q.ho_carr_rate;
      RegHoCarrStep: read_value = cfg_q.ho_carr_step;
      RegHoCodeRate: read_value = cfg_q.ho_code_rate;
      RegHoCodeStep: read_value = cfg_q.ho_code_step;
      RegHoLoopCfg0: read_value = {cfg_q.ho_loop_cfg.pll_k2, cfg_q.ho_loop_cfg.pll_k1};
      RegHoLoopCfg1: read_value = {cfg_q.ho_loop_cfg.fll_k1, cfg_q.ho_loop_cfg.pll_k3};
      RegHoLoopCfg2: read_value = {cfg_q.ho_loop_cfg.dll_k1, cfg_q.ho_loop_cfg.fll_k2};
      RegHoLoopCfg3: read_value = {cfg_q.ho_loop_cfg.aid_ratio, cfg_q.ho_loop_cfg.dll_k2};
      RegHoLoopCfg4: read_value = {cfg_q.ho_loop_cfg.cn0_on, cfg_q.ho_loop_cfg.pli_thresh};
      RegHoLoopCfg5: begin
        read_value = {
          cfg_q.ho_loop_cfg.lock_count, cfg_q.ho_loop_cfg.cn0_window, cfg_q.ho_loop_cfg.cn0_off
        };
      end
      RegHoLoopCfg6: read_value[15:0] = cfg_q.ho_loop_cfg.fli_thresh;
      RegStatus: begin
        writable = 1'b0;
        read_value[0] = busy_i;
        read_value[1] = done_q;
        read_value[2] = error_q;
        read_value[3] = refused_q;
        read_value[4] = result_i.detect;
        read_value[5] = ho_done_q;
        read_value[6] = ho_ok_q;
        read_value[7] = result_i.run;
        read_value[14:8] = ho_channel_q;
        read_value[15] = restart_i;
      end
      RegNoiseFloor: begin
        writable   = 1'b0;
        read_value = result_i.floor_value;
      end
      RegCaptureLo: begin
        writable   = 1'b0;
        read_value = result_i.cap_count[31:0];
      end
      RegCaptureHi: begin
        writable   = 1'b0;
        read_value = result_i.cap_count[63:32];
      end
      RegCaptureFrac: begin
        writable   = 1'b0;
        read_value = result_i.cap_frac;
      end
      RegSearchCycles: begin
        writable   = 1'b0;
        read_value = cycles_i;
      end
      default: begin
        writable = 1'b0;
        if ((offset >= RegPeakBase) && (offset <= RegPeakEnd) && (offset[3:2] != 2'd3)) begin
          case (offset[3:2])
            2'd0: read_value = {9'd0, read_peak.bin, 1'b0, read_peak.phase};
            2'd1: read_value = 32'(read_peak.freq);
            default: read_value = 32'(read_peak.mag);
          endcase
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Check HO_UPD by the rules of UPD_CTRL
  logic ho_upd_allowed;
  assign ho_upd_allowed = upd_ctrl_allowed(wdata[31:27], wdata[12:8], wdata[21:16]);

  logic refuse;
  assign refuse = !mapped || (csr_req_i.write && !writable) ||
      (csr_req_i.write && busy_i && (offset != RegCmd)) ||
      (csr_req_i.write && (offset == RegHoUpd) && !ho_upd_allowed);

  // Hold an accepted write for a cycle. The configuration takes it from these flops, so that
  // the APB decode in front of the port does not fan out to every configuration register.
  logic write_q;
  logic [7:0] write_offset_q;
  logic [31:0] write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_offset_q <= '0;
      write_data_q <= '0;
    end else begin
      write_q <= is_write && !refuse;
      if (csr_req_i.valid) begin
        write_offset_q <= offset;
        write_data_q   <= wdata;
      end
    end
  end

  // Register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      cfg_q.shift <= ShiftReset;
    end else if (write_q) begin
      case (write_offset_q)
        RegCfg: begin
          cfg_q.band <= write_data_q[0];
          cfg_q.code_src <= olt_code_src_e'(write_data_q[1]);
          cfg_q.boc <= write_data_q[2];
          cfg_q.ho_en <= write_data_q[3];
          cfg_q.shift <= write_data_q[6:4];
          cfg_q.mem_slot <= write_data_q[13:8];
        end
        RegCodeLen: cfg_q.code_len <= write_data_q[13:0];
        RegLfsr1Taps: begin
          cfg_q.lfsr[0].taps   <= write_data_q[13:0];
          cfg_q.lfsr[0].stages <= write_data_q[19:16];
        end
        RegLfsr1Init: begin
          cfg_q.lfsr[0].init <= write_data_q[13:0];
          cfg_q.lfsr[0].reset_chip <= write_data_q[29:16];
        end
        RegLfsr2Taps: begin
          cfg_q.lfsr[1].taps   <= write_data_q[13:0];
          cfg_q.lfsr[1].stages <= write_data_q[19:16];
        end
        RegLfsr2Init: begin
          cfg_q.lfsr[1].init <= write_data_q[13:0];
          cfg_q.lfsr[1].reset_chip <= write_data_q[29:16];
        end
        RegPrewipeRate: cfg_q.prewipe_rate <= write_data_q;
        RegResampleRate: cfg_q.resample_rate <= write_data_q;
        RegBinCentre: cfg_q.bin_centre <= write_data_q;
        RegBinStep: cfg_q.bin_step <= write_data_q;
        RegDwell: begin
          cfg_q.num_bins <= write_data_q[7:0];
          cfg_q.coh_len <= write_data_q[11:8];
          cfg_q.ncoh <= write_data_q[20:16];
        end
        RegDetect: begin
          cfg_q.thresh <= write_data_q[15:0];
          cfg_q.excl   <= write_data_q[22:16];
        end
        RegHoSignal: begin
          cfg_q.ho_disc <= olt_disc_e'(write_data_q[0]);
          cfg_q.ho_sec_len <= write_data_q[14:4];
          cfg_q.ho_sec_slot <= write_data_q[20:16];
        end
        RegHoUpd: begin
          cfg_q.ho_int_len <= write_data_q[12:8];
          cfg_q.ho_spacing <= write_data_q[21:16];
          cfg_q.ho_carr_mode <= olt_loop_mode_e'(write_data_q[24]);
          cfg_q.ho_code_mode <= olt_loop_mode_e'(write_data_q[25]);
          cfg_q.ho_loop_cfg.code_ms <= write_data_q[31:27];
        end
        RegHoCarrRate: cfg_q.ho_carr_rate <= write_data_q;
        RegHoCarrStep: cfg_q.ho_carr_step <= write_data_q;
        RegHoCodeRate: cfg_q.ho_code_rate <= write_data_q;
        RegHoCodeStep: cfg_q.ho_code_step <= write_data_q;
        RegHoLoopCfg0: {cfg_q.ho_loop_cfg.pll_k2, cfg_q.ho_loop_cfg.pll_k1} <= write_data_q;
        RegHoLoopCfg1: {cfg_q.ho_loop_cfg.fll_k1, cfg_q.ho_loop_cfg.pll_k3} <= write_data_q;
        RegHoLoopCfg2: {cfg_q.ho_loop_cfg.dll_k1, cfg_q.ho_loop_cfg.fll_k2} <= write_data_q;
        RegHoLoopCfg3: {cfg_q.ho_loop_cfg.aid_ratio, cfg_q.ho_loop_cfg.dll_k2} <= write_data_q;
        RegHoLoopCfg4: {cfg_q.ho_loop_cfg.cn0_on, cfg_q.ho_loop_cfg.pli_thresh} <= write_data_q;
        RegHoLoopCfg5: begin
          {cfg_q.ho_loop_cfg.lock_count, cfg_q.ho_loop_cfg.cn0_window,
           cfg_q.ho_loop_cfg.cn0_off} <= write_data_q;
        end
        RegHoLoopCfg6: cfg_q.ho_loop_cfg.fli_thresh <= write_data_q[15:0];
        default: ;
      endcase
    end
  end

  // Status and response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      error_q <= 1'b0;
      refused_q <= 1'b0;
      ho_done_q <= 1'b0;
      ho_ok_q <= 1'b0;
      ho_channel_q <= '0;
      ready_q <= 1'b0;
      err_q <= 1'b0;
      rdata_q <= '0;
      start_q <= 1'b0;
    end else begin
      ready_q <= access;
      err_q   <= access && refuse;
      rdata_q <= (access && !csr_req_i.write && !refuse) ? read_value : '0;
      start_q <= 1'b0;

      if (start_write && !refuse) begin
        if (busy_i || start_q) begin
          error_q <= 1'b1;
        end else begin
          start_q <= 1'b1;
          done_q <= 1'b0;
          error_q <= 1'b0;
          refused_q <= 1'b0;
          ho_done_q <= 1'b0;
          ho_ok_q <= 1'b0;
          ho_channel_q <= '0;
        end
      end
      if (done_i) begin
        done_q <= 1'b1;
      end
      if (refused_i) begin
        refused_q <= 1'b1;
      end
      if (ho_done_i) begin
        ho_done_q <= 1'b1;
        ho_ok_q <= ho_ok_i;
        ho_channel_q <= ho_channel_i;
      end
    end
  end

  assign csr_rsp_o.ready = ready_q;
  assign csr_rsp_o.err = err_q;
  assign csr_rsp_o.rdata = rdata_q;
  assign cfg_o = cfg_q;
  assign start_o = start_q;
  assign write_o = write_q;

  assign unused_peak_valid = read_peak.valid;

  `OLT_ASSERT_NEVER(start_and_done_a, start_q && done_i, clk_i, rst_ni)

endmodule
