// Front-end definitions

package olt_dfe_pkg;

  // Sample formats
  localparam int unsigned RawWidth = 4;
  localparam int unsigned SampleWidth = 12;
  localparam int unsigned SampleFrac = 6;
  localparam int signed SampleMax = 2047;

  // DC removal
  localparam int unsigned DcWidth = 28;
  localparam int unsigned DcFrac = 24;
  localparam int unsigned DcDiffWidth = DcWidth + 1;
  localparam int unsigned DcShiftWidth = 5;
  localparam int unsigned DcShiftMax = 24;

  // Pulse blanker
  localparam int unsigned MagWidth = SampleWidth + 1;
  localparam int unsigned BlankThreshWidth = 12;
  localparam int unsigned HoldoffWidth = 16;
  localparam int unsigned BlankCountWidth = 32;
  localparam int unsigned SeqWidth = 32;
  localparam int unsigned NumComponents = 2;

  // Notch sections
  localparam int unsigned NumNotches = 2;
  localparam int unsigned NotchPhaseWidth = 24;
  localparam int unsigned StepWidth = 16;
  localparam int unsigned RhoShiftWidth = 4;
  localparam int unsigned RhoShiftMin = 1;
  localparam int unsigned RhoShiftMax = 8;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned StateWidth = 16;
  localparam int unsigned KWidth = 15;
  localparam int unsigned ProductWidth = 32;
  localparam int unsigned KShift = 18;
  localparam int unsigned SineIndexWidth = 10;
  localparam int unsigned SineFracWidth = 10;
  localparam int unsigned SineDiffWidth = 10;

  // Requantization
  localparam int unsigned ReqThreshWidth = 10;
  localparam int unsigned NumReqThresh = 3;

  // AGC histogram
  localparam int unsigned NumHistBins = 8;
  localparam int unsigned HistCountWidth = 16;
  localparam int unsigned HistWindow = 40000;
  localparam int unsigned HistWindowWidth = 16;

  // Register offsets, low 8 bits of the address
  localparam logic [7:0] RegDcCtrl = 8'h00;
  localparam logic [7:0] RegDcEstI = 8'h04;
  localparam logic [7:0] RegDcEstQ = 8'h08;
  localparam logic [7:0] RegBlankCtrl = 8'h10;
  localparam logic [7:0] RegBlankHoldoff = 8'h14;
  localparam logic [7:0] RegBlankCount = 8'h18;
  localparam logic [7:0] RegNotchBase = 8'h20;
  localparam logic [7:0] RegNotchCtrl = 8'h0;
  localparam logic [7:0] RegNotchStep = 8'h4;
  localparam logic [7:0] RegNotchPhase = 8'h8;
  localparam logic [7:0] RegNotchCoef = 8'hC;
  localparam logic [7:0] RegReqThresh = 8'h40;
  localparam logic [7:0] RegHistCtrl = 8'h50;
  localparam logic [7:0] RegHistSeq = 8'h54;
  localparam logic [7:0] RegHistBinBase = 8'h60;

  // Reset values
  localparam logic [DcShiftWidth-1:0] DcShiftReset = 5'd16;
  localparam logic [BlankThreshWidth-1:0] BlankThreshReset = 12'hFFF;
  localparam logic [RhoShiftWidth-1:0] RhoShiftReset = 4'd5;
  localparam logic [StepWidth-1:0] StepReset = 16'd64;
  localparam logic [ReqThreshWidth-1:0] ReqThresh1Reset = 10'd32;
  localparam logic [ReqThreshWidth-1:0] ReqThresh2Reset = 10'd96;
  localparam logic [ReqThreshWidth-1:0] ReqThresh3Reset = 10'd160;

  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } olt_dfe_sample_t;

  typedef struct packed {
    logic signed [CoefWidth-1:0] s;
    logic signed [CoefWidth-1:0] c;
  } olt_dfe_coef_t;

  typedef struct packed {
    logic enable;
    logic adapt;
    logic [RhoShiftWidth-1:0] rho_shift;
    logic [StepWidth-1:0] step;
  } olt_dfe_notch_cfg_t;

  // Settings that travel with a sample through the pipeline
  typedef struct packed {
    logic blank_enable;
    logic [BlankThreshWidth-1:0] blank_thresh;
    logic [HoldoffWidth-1:0] blank_holdoff;
    olt_dfe_notch_cfg_t [NumNotches-1:0] notch;
    logic [NumReqThresh-1:0][ReqThreshWidth-1:0] req_thresh;
  } olt_dfe_path_cfg_t;

  typedef struct packed {
    logic dc_enable;
    logic [DcShiftWidth-1:0] dc_shift;
    logic hist_enable;
    olt_dfe_path_cfg_t path;
  } olt_dfe_cfg_t;

  // Read-only state seen by the registers
  typedef struct packed {
    logic [NumComponents-1:0][DcWidth-1:0] dc_est;
    logic [BlankCountWidth-1:0] blank_count;
    logic [NumNotches-1:0][NotchPhaseWidth-1:0] phase;
    olt_dfe_coef_t [NumNotches-1:0] coef;
    logic [NumNotches-1:0] notch_busy;
    logic [SeqWidth-1:0] hist_seq;
    logic [NumHistBins-1:0][NumComponents-1:0][HistCountWidth-1:0] hist_bins;
  } olt_dfe_status_t;

endpackage
