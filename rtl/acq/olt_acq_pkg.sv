// Acquisition engine definitions

package olt_acq_pkg;

  import olt_pkg::*;

  // Cell array, whose size is a parameter of olt_acq with this default
  localparam int unsigned NumCells = 1024;
  localparam int unsigned NumDrains = 4;
  localparam int unsigned GroupSize = 16;
  localparam int unsigned NumBranches = 8;
  localparam int unsigned TreeLatency = 2;

  // Snapshot
  localparam int unsigned SnapSamples = 20480;
  localparam int unsigned SnapWords = SnapSamples / 4;
  localparam int unsigned SnapBankDepth = 256;
  localparam int unsigned SnapBanks = SnapWords / SnapBankDepth;
  localparam int unsigned SnapAddrWidth = 13;
  localparam int unsigned SnapIndexWidth = 15;
  localparam int unsigned SnapBankWidth = 5;
  localparam int unsigned SnapRowWidth = 8;

  // Datapath widths
  localparam int unsigned SampleWidth = 4;
  localparam int unsigned MixWidth = 5;
  localparam int unsigned ResampleSumWidth = 13;
  localparam int unsigned WipeWidth = 6;
  localparam int unsigned CohWidth = 20;
  localparam int unsigned MagWidth = 21;
  localparam int unsigned NcohWidth = 25;
  localparam int unsigned HalfChipWidth = 15;
  localparam int unsigned BinWidth = 7;
  localparam int unsigned NumBinsWidth = 8;
  localparam int unsigned FreqWidth = 10;
  localparam int unsigned CohLenWidth = 4;
  localparam int unsigned NcohCountWidth = 5;
  localparam int unsigned ShiftWidth = 3;
  localparam int unsigned ExclWidth = 7;
  localparam int unsigned ThreshWidth = 16;
  localparam int unsigned SumWidth = 48;
  localparam int unsigned CountProductWidth = 22;
  localparam int unsigned RecipShift = 40;
  localparam int unsigned NumPeaks = 4;

  // Limits
  localparam int unsigned MinCodeLen = 256;
  localparam int unsigned MaxMemCodeLen = 10230;
  localparam int unsigned MaxCohLen = 10;
  localparam int unsigned MaxNcoh = 16;
  localparam int unsigned MaxBins = 128;
  localparam int unsigned HandoffLead = 4096;

  // Capture gate. A frame reaches the resampler 13 cycles after its raw_valid cycle, and the
  // start pulse comes a cycle before the APB ready, so a frame may open the first capture 14
  // cycles after the pulse.
  localparam int unsigned CommandHold = 13;
  localparam int unsigned CommandHoldWidth = 4;
  localparam int unsigned CaptureGap = 4096;

  // The gap is counted on a frame index of the buffer's own, which wraps at twice the gap, so
  // that a restart of the time base cannot hold it
  localparam int unsigned GapCountWidth = 13;
  localparam int unsigned GapCloseLimit = 16;

  // A BOC search waits one capture gap per replay of the first run's last capture, at most
  // 32 passes x 128 bins + 2 replays
  localparam int unsigned CaptureGapShift = 12;
  localparam int unsigned ReplayCountWidth = 13;
  localparam int unsigned StepWaitWidth = ReplayCountWidth + CaptureGapShift;

  localparam int unsigned ReplicaFifoDepth = 4;

  // Register offsets within the acquisition range
  localparam logic [7:0] RegCmd = 8'h00;
  localparam logic [7:0] RegCfg = 8'h04;
  localparam logic [7:0] RegCodeLen = 8'h08;
  localparam logic [7:0] RegLfsr1Taps = 8'h0C;
  localparam logic [7:0] RegLfsr1Init = 8'h10;
  localparam logic [7:0] RegLfsr2Taps = 8'h14;
  localparam logic [7:0] RegLfsr2Init = 8'h18;
  localparam logic [7:0] RegPrewipeRate = 8'h1C;
  localparam logic [7:0] RegResampleRate = 8'h20;
  localparam logic [7:0] RegBinCentre = 8'h24;
  localparam logic [7:0] RegBinStep = 8'h28;
  localparam logic [7:0] RegDwell = 8'h2C;
  localparam logic [7:0] RegDetect = 8'h30;
  localparam logic [7:0] RegHoSignal = 8'h34;
  localparam logic [7:0] RegHoUpd = 8'h38;
  localparam logic [7:0] RegHoCarrRate = 8'h3C;
  localparam logic [7:0] RegHoCarrStep = 8'h40;
  localparam logic [7:0] RegHoCodeRate = 8'h44;
  localparam logic [7:0] RegHoCodeStep = 8'h48;
  localparam logic [7:0] RegHoLoopCfg0 = 8'h4C;
  localparam logic [7:0] RegHoLoopCfg1 = 8'h50;
  localparam logic [7:0] RegHoLoopCfg2 = 8'h54;
  localparam logic [7:0] RegHoLoopCfg3 = 8'h58;
  localparam logic [7:0] RegHoLoopCfg4 = 8'h5C;
  localparam logic [7:0] RegHoLoopCfg5 = 8'h60;
  localparam logic [7:0] RegHoLoopCfg6 = 8'h64;
  localparam logic [7:0] RegStatus = 8'h70;
  localparam logic [7:0] RegNoiseFloor = 8'h74;
  localparam logic [7:0] RegCaptureLo = 8'h78;
  localparam logic [7:0] RegCaptureHi = 8'h7C;
  localparam logic [7:0] RegCaptureFrac = 8'h80;
  localparam logic [7:0] RegSearchCycles = 8'h84;
  localparam logic [7:0] RegPeakBase = 8'h90;
  localparam logic [7:0] RegPeakEnd = 8'hCC;

  localparam logic [ShiftWidth-1:0] ShiftReset = 3'd3;

  // Configuration held by the register file
  typedef struct packed {
    logic band;
    olt_code_src_e code_src;
    logic boc;
    logic ho_en;
    logic [ShiftWidth-1:0] shift;
    logic [MemSlotWidth-1:0] mem_slot;
    logic [ChipWidth-1:0] code_len;
    olt_lfsr_cfg_t [1:0] lfsr;
    logic signed [RateWidth-1:0] prewipe_rate;
    logic [RateWidth-1:0] resample_rate;
    logic signed [RateWidth-1:0] bin_centre;
    logic signed [RateWidth-1:0] bin_step;
    logic [NumBinsWidth-1:0] num_bins;
    logic [CohLenWidth-1:0] coh_len;
    logic [NcohCountWidth-1:0] ncoh;
    logic [ThreshWidth-1:0] thresh;
    logic [ExclWidth-1:0] excl;
    olt_disc_e ho_disc;
    logic [SecLenWidth-1:0] ho_sec_len;
    logic [SecSlotWidth-1:0] ho_sec_slot;
    logic [EpochWidth-1:0] ho_int_len;
    logic [SpacingWidth-1:0] ho_spacing;
    olt_loop_mode_e ho_carr_mode;
    olt_loop_mode_e ho_code_mode;
    logic signed [RateWidth-1:0] ho_carr_rate;
    logic signed [RateWidth-1:0] ho_carr_step;
    logic [RateWidth-1:0] ho_code_rate;
    logic signed [RateWidth-1:0] ho_code_step;
    olt_loop_cfg_t ho_loop_cfg;
  } olt_acq_cfg_t;

  // One peak entry
  typedef struct packed {
    logic valid;
    logic [HalfChipWidth-1:0] phase;
    logic [BinWidth-1:0] bin;
    logic signed [FreqWidth-1:0] freq;
    logic [NcohWidth-1:0] mag;
  } olt_acq_peak_t;

  // Sequencer requests to the peak logic
  typedef enum logic [2:0] {
    PeakNone = 3'd0,
    PeakRunStart = 3'd1,
    PeakGridEnd = 3'd2,
    PeakRefineEnd = 3'd3,
    PeakRunEnd = 3'd4,
    PeakHandoff = 3'd5
  } olt_acq_peak_cmd_e;

  // Search result shown in the registers
  typedef struct packed {
    olt_acq_peak_t [NumPeaks-1:0] peak;
    logic [31:0] floor_value;
    logic [CountWidth-1:0] cap_count;
    logic [FracWidth-1:0] cap_frac;
    logic detect;
    logic run;
  } olt_acq_result_t;

  // Replayed sample as the broadcast tree carries it to the cells
  typedef struct packed {
    logic valid;
    logic shift;
    logic clear;
    logic last;
    logic rep;
    logic signed [WipeWidth-1:0] zi;
    logic signed [WipeWidth-1:0] zq;
  } olt_acq_bcast_t;

  // Types whose widths follow from the cell count, for every unit of the engine to share
  virtual class olt_acq_types #(
      parameter int unsigned Cells = NumCells
  );
    localparam int unsigned CellWidth = $clog2(Cells);
    localparam int unsigned PassWidth = HalfChipWidth - CellWidth;
    localparam int unsigned DrainIndexWidth = CellWidth - $clog2(NumDrains);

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
  endclass

  // LFSR stage mask, step and output, as in the tracking channels
  function automatic logic [LfsrWidth-1:0] lfsr_mask(input logic [StagesWidth-1:0] stages);
    return LfsrWidth'((15'd1 << stages) - 15'd1);
  endfunction

  function automatic logic [LfsrWidth-1:0] lfsr_step(input logic [LfsrWidth-1:0] state,
                                                     input logic [LfsrWidth-1:0] taps,
                                                     input logic [StagesWidth-1:0] stages);
    logic [LfsrWidth-1:0] mask;
    logic feedback;
    mask = lfsr_mask(stages);
    feedback = ^(state & taps & mask);
    return ({state[LfsrWidth-2:0], feedback}) & mask;
  endfunction

  function automatic logic lfsr_out(input logic [LfsrWidth-1:0] state,
                                    input logic [StagesWidth-1:0] stages);
    return state[stages-StagesWidth'(1)];
  endfunction

  // Code chip from the two LFSR states
  function automatic logic lfsr_chip(input logic [LfsrWidth-1:0] state1,
                                     input logic [LfsrWidth-1:0] state2,
                                     input olt_lfsr_cfg_t [1:0] cfg);
    return lfsr_out(state1, cfg[0].stages) ^ lfsr_out(state2, cfg[1].stages);
  endfunction

  // LFSR state of chip 0
  function automatic logic [LfsrWidth-1:0] lfsr_init(input logic [LfsrWidth-1:0] init,
                                                     input logic [StagesWidth-1:0] stages);
    return init & lfsr_mask(stages);
  endfunction

  // LFSR state for the chip after the given one
  function automatic logic [LfsrWidth-1:0] lfsr_advance(input logic [LfsrWidth-1:0] state,
                                                        input olt_lfsr_cfg_t cfg,
                                                        input logic [ChipWidth-1:0] next_chip);
    logic unused_state;
    unused_state = ^cfg.state;
    if (next_chip == '0 || (cfg.reset_chip != '0 && next_chip == cfg.reset_chip)) begin
      return lfsr_init(cfg.init, cfg.stages);
    end
    return lfsr_step(state, cfg.taps, cfg.stages);
  endfunction

endpackage
