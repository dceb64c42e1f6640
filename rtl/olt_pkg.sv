// Olot-GNSS shared definitions

package olt_pkg;

  // Array sizes
  localparam int unsigned NumLanes = 8;
  localparam int unsigned NumSlots = 12;
  localparam int unsigned NumChannels = NumLanes * NumSlots;
  localparam int unsigned NumBands = 2;
  localparam int unsigned NumTaps = 5;
  localparam int unsigned LaneWidth = 3;
  localparam int unsigned SlotWidth = 4;
  localparam int unsigned ChannelWidth = 7;

  // Word widths
  localparam int unsigned CountWidth = 64;
  localparam int unsigned AccWidth = 24;
  localparam int unsigned ChipWidth = 14;
  localparam int unsigned FracWidth = 32;
  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned RateWidth = 32;
  localparam int unsigned CycleWidth = 32;
  localparam int unsigned GenWidth = 4;
  localparam int unsigned EpochWidth = 5;
  localparam int unsigned SecIndexWidth = 10;
  localparam int unsigned SecLenWidth = 11;
  localparam int unsigned LfsrWidth = 14;
  localparam int unsigned StagesWidth = 4;
  localparam int unsigned SpacingWidth = 6;
  localparam int unsigned MemSlotWidth = 6;
  localparam int unsigned SecSlotWidth = 5;
  localparam int unsigned Cn0Width = 16;
  localparam int unsigned DiscWidth = 16;

  // Loop configuration entries per channel in the loop engine
  localparam int unsigned NumCfgEntries = 3;
  localparam int unsigned CfgSelectWidth = 2;

  // Code generator lead and chip history (chips each side of the prompt)
  localparam int unsigned CodeLead = 21;
  localparam int unsigned HistoryLength = 2 * CodeLead + 1;
  localparam int unsigned MaxSpacing = 40;
  localparam logic [RateWidth-1:0] MaxCodeRate = 32'h428F_5C28;

  // Start rules, in frames
  localparam int unsigned StartLeadMin = 128;
  localparam int unsigned PrerollFrames = 2 * CodeLead;

  // Fixed latencies seen at the ports, in cycles
  localparam int unsigned FrameLatency = 24;
  localparam int unsigned CtrlLatency = 2;

  // Code SRAM
  localparam int unsigned CodeWords = 16384;
  localparam int unsigned CodeAddrWidth = 14;
  localparam int unsigned NumPrimarySlots = 48;
  localparam int unsigned PrimarySlotWords = 320;
  localparam int unsigned NumSecondarySlots = 32;
  localparam int unsigned SecondarySlotWords = 32;
  localparam int unsigned SecondaryBase = NumPrimarySlots * PrimarySlotWords;

  // Bus widths
  localparam int unsigned ApbAddrWidth = 20;
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 64;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiMaxOutstanding = 8;
  localparam int unsigned AxiMaxBeats = 16;

  // Record sizes, in bytes
  localparam int unsigned DumpRecordBytes = 64;
  localparam int unsigned MeasHeaderBytes = 64;
  localparam int unsigned MeasEntryBytes = 32;
  localparam int unsigned MeasRecordBytes = MeasHeaderBytes + NumChannels * MeasEntryBytes;

  // Register ranges (byte addresses)
  localparam logic [ApbAddrWidth-1:0] RegsBase = 20'h0_0000;
  localparam logic [ApbAddrWidth-1:0] TimeBase = 20'h0_0100;
  localparam logic [ApbAddrWidth-1:0] DmaBase = 20'h0_0200;
  localparam logic [ApbAddrWidth-1:0] Dfe0Base = 20'h0_0300;
  localparam logic [ApbAddrWidth-1:0] Dfe1Base = 20'h0_0400;
  localparam logic [ApbAddrWidth-1:0] AcqBase = 20'h0_0500;
  localparam logic [ApbAddrWidth-1:0] CtxBase = 20'h0_0600;
  localparam logic [ApbAddrWidth-1:0] LoopBase = 20'h0_0700;
  localparam logic [ApbAddrWidth-1:0] DescBase = 20'h0_1000;
  localparam logic [ApbAddrWidth-1:0] DescStride = 20'h0_0080;
  localparam logic [ApbAddrWidth-1:0] CodeRamBase = 20'h1_0000;

  // Interrupt status bits
  localparam int unsigned IrqSlip = 0;
  localparam int unsigned IrqLateStart = 1;
  localparam int unsigned IrqDumpRing = 2;
  localparam int unsigned IrqMeasRing = 3;
  localparam int unsigned IrqDumpError = 4;
  localparam int unsigned IrqMeasError = 5;
  localparam int unsigned IrqEpochDrop = 6;
  localparam int unsigned IrqAcqDone = 7;
  localparam int unsigned IrqHandoffFail = 8;
  localparam int unsigned IrqHist0 = 9;
  localparam int unsigned IrqHist1 = 10;
  localparam int unsigned IrqTimeMark = 11;
  localparam int unsigned IrqDumpDrop = 12;
  localparam int unsigned IrqRefused = 13;
  localparam int unsigned NumIrq = 14;

  // Soft reset bits
  localparam int unsigned SrstTrack = 0;
  localparam int unsigned SrstAcq = 1;
  localparam int unsigned SrstDumpRing = 2;
  localparam int unsigned SrstMeasRing = 3;
  localparam int unsigned NumSrst = 4;

  // Tap order
  localparam int unsigned TapVeryEarly = 0;
  localparam int unsigned TapEarly = 1;
  localparam int unsigned TapPrompt = 2;
  localparam int unsigned TapLate = 3;
  localparam int unsigned TapVeryLate = 4;

  typedef enum logic {
    CodeLfsr = 1'b0,
    CodeMemory = 1'b1
  } olt_code_src_e;

  typedef enum logic {
    DiscCostas = 1'b0,
    DiscFourQuadrant = 1'b1
  } olt_disc_e;

  typedef enum logic {
    LoopHardware = 1'b0,
    LoopFirmware = 1'b1
  } olt_loop_mode_e;

  typedef enum logic [1:0] {
    ChIdle = 2'd0,
    ChWait = 2'd1,
    ChActive = 2'd2
  } olt_ch_state_e;

  // Sample stream
  typedef struct packed {
    logic signed [3:0] q;
    logic signed [3:0] i;
  } olt_raw_sample_t;

  typedef struct packed {
    logic signed [2:0] q;
    logic signed [2:0] i;
  } olt_sample_t;

  typedef struct packed {
    logic valid;
    logic epoch;
    logic [CountWidth-1:0] count;
    olt_sample_t [NumBands-1:0] band;
  } olt_frame_t;

  // Descriptor, start group
  typedef struct packed {
    logic [LfsrWidth-1:0] taps;
    logic [StagesWidth-1:0] stages;
    logic [LfsrWidth-1:0] init;
    logic [ChipWidth-1:0] reset_chip;
    logic [LfsrWidth-1:0] state;
  } olt_lfsr_cfg_t;

  typedef struct packed {
    logic band;
    olt_code_src_e code_src;
    logic boc;
    olt_disc_e disc;
    logic start_at_count;
    logic [MemSlotWidth-1:0] mem_slot;
    logic [SecSlotWidth-1:0] sec_slot;
    logic [ChipWidth-1:0] code_len;
    logic [SecLenWidth-1:0] sec_len;
    olt_lfsr_cfg_t [1:0] lfsr;
    logic [ChipWidth-1:0] start_chip;
    logic [EpochWidth-1:0] start_epoch;
    logic [SecIndexWidth-1:0] start_sec;
    logic [FracWidth-1:0] start_frac;
    logic [PhaseWidth-1:0] start_phase;
    logic [CountWidth-1:0] start_count;
  } olt_start_grp_t;

  // Loop configuration, kept per channel in the loop engine
  typedef struct packed {
    logic [EpochWidth-1:0] code_ms;
    logic [15:0] fli_thresh;
    logic [7:0] lock_count;
    logic [7:0] cn0_window;
    logic [15:0] cn0_off;
    logic [15:0] cn0_on;
    logic [15:0] pli_thresh;
    logic [15:0] aid_ratio;
    logic [15:0] dll_k2;
    logic [15:0] dll_k1;
    logic [15:0] fll_k2;
    logic [15:0] fll_k1;
    logic [15:0] pll_k3;
    logic [15:0] pll_k2;
    logic [15:0] pll_k1;
  } olt_loop_cfg_t;

  // Descriptor, update group
  typedef struct packed {
    logic signed [RateWidth-1:0] carr_rate;
    logic [RateWidth-1:0] code_rate;
    logic load_carr;
    logic load_code;
    logic [EpochWidth-1:0] int_len;
    logic [SpacingWidth-1:0] spacing;
    olt_loop_mode_e carr_mode;
    olt_loop_mode_e code_mode;
    olt_loop_cfg_t loop_cfg;
  } olt_update_grp_t;

  typedef struct packed {
    olt_start_grp_t start;
    olt_update_grp_t update;
  } olt_desc_t;

  // Correlations, I in the low half
  typedef struct packed {
    logic signed [AccWidth-1:0] q;
    logic signed [AccWidth-1:0] i;
  } olt_corr_t;

  typedef struct packed {
    logic code;
    logic freq;
    logic phase;
  } olt_lock_t;

  // Dump from the lanes to the loop engine
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [CountWidth-1:0] count;
    olt_corr_t [NumTaps-1:0] corr;
    logic saturated;
    logic [GenWidth-1:0] carr_gen;
    logic [GenWidth-1:0] code_gen;
    logic signed [RateWidth-1:0] carr_rate;
    logic [RateWidth-1:0] code_rate;
    logic [EpochWidth-1:0] int_len;
    olt_disc_e disc;
    olt_loop_mode_e carr_mode;
    olt_loop_mode_e code_mode;
    // Loop configuration entry of the integration
    logic [CfgSelectWidth-1:0] cfg_select;
    // Last dump before a commit
    logic commit;
    // Integration that began at the start sample
    logic first;
  } olt_dump_t;

  // Loop configuration written into the loop engine by a descriptor fetch
  typedef struct packed {
    logic valid;
    logic [ChannelWidth-1:0] channel;
    logic [CfgSelectWidth-1:0] select;
    olt_loop_cfg_t cfg;
  } olt_cfg_write_t;

  // Commit dump taken by the loop engine, which lets ARM clear
  typedef struct packed {
    logic valid;
    logic [ChannelWidth-1:0] channel;
  } olt_commit_taken_t;

  // NCO update from the loop engine to the lanes
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic signed [RateWidth-1:0] carr_rate;
    logic carr_apply;
    logic [RateWidth-1:0] code_rate;
    logic code_apply;
    logic [GenWidth-1:0] carr_gen;
    logic [GenWidth-1:0] code_gen;
    olt_lock_t lock;
    logic [Cn0Width-1:0] cn0;
  } olt_update_t;

  // Dump record in memory, word 0 in the low bits
  typedef struct packed {
    logic [RateWidth-1:0] code_rate;
    logic signed [RateWidth-1:0] carr_rate;
    logic [15:0] rsvd6;
    logic signed [DiscWidth-1:0] code_disc;
    logic signed [DiscWidth-1:0] freq_disc;
    logic signed [DiscWidth-1:0] phase_disc;
    logic [15:0] rsvd5;
    olt_corr_t [NumTaps-1:0] corr;
    logic [15:0] rsvd1;
    logic [Cn0Width-1:0] cn0;
    logic [3:0] rsvd0;
    logic first;
    olt_loop_mode_e code_mode;
    olt_loop_mode_e carr_mode;
    logic [EpochWidth-1:0] int_len;
    logic [GenWidth-1:0] code_gen;
    logic [GenWidth-1:0] carr_gen;
    logic zero_power;
    olt_lock_t lock;
    logic saturated;
    logic [ChannelWidth-1:0] channel;
    logic [CountWidth-1:0] count;
  } olt_dump_rec_t;

  // Measurement entry in memory, word 0 in the low bits
  typedef struct packed {
    logic [RateWidth-1:0] code_rate;
    logic signed [RateWidth-1:0] carr_rate;
    logic [7:0] rsvd2b;
    logic [GenWidth-1:0] code_gen;
    logic [GenWidth-1:0] carr_gen;
    logic [Cn0Width-1:0] cn0;
    logic [4:0] rsvd2a;
    olt_lock_t lock;
    logic valid;
    logic [ChannelWidth-1:0] channel;
    logic [5:0] rsvd2;
    logic [SecIndexWidth-1:0] sec_index;
    logic signed [CycleWidth-1:0] carr_cycles;
    logic [PhaseWidth-1:0] carr_phase;
    logic [10:0] rsvd0b;
    logic [EpochWidth-1:0] epoch_count;
    logic [1:0] rsvd0a;
    logic [ChipWidth-1:0] chip;
    logic [FracWidth-1:0] code_frac;
  } olt_meas_entry_t;

  // Measurement record header in memory, word 0 in the low bits
  typedef struct packed {
    logic [255:0] rsvd4;
    logic [31:0] rsvd3;
    logic [NumChannels-1:0] valid;
    logic [31:0] dropped;
    logic [31:0] seq_number;
    logic [CountWidth-1:0] count;
  } olt_meas_hdr_t;

  // Register access from olt_regs to a unit
  typedef struct packed {
    logic valid;
    logic write;
    logic [ApbAddrWidth-1:0] addr;
    logic [31:0] wdata;
  } olt_csr_req_t;

  typedef struct packed {
    logic ready;
    logic err;
    logic [31:0] rdata;
  } olt_csr_rsp_t;

  // Code SRAM access, one requester port
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] tag;
    logic [CodeAddrWidth-1:0] addr;
  } olt_code_req_t;

  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] tag;
    logic [31:0] data;
  } olt_code_rsp_t;

  // Hand-off from acquisition to the channel pool
  typedef struct packed {
    logic valid;
    olt_desc_t desc;
  } olt_handoff_req_t;

  typedef struct packed {
    logic done;
    logic ok;
    logic [ChannelWidth-1:0] channel;
  } olt_handoff_rsp_t;

  // Dump-to-update latency probe, one event per merge
  typedef struct packed {
    logic valid;
    logic [ChannelWidth-1:0] channel;
    logic [CountWidth-1:0] count;
  } olt_merge_probe_t;

  // Carrier table, twice the cosine and sine at (octant + 0.5) x 45 degrees
  function automatic logic signed [2:0] carrier_cos(logic [2:0] octant);
    unique case (octant)
      3'd0, 3'd7: return 3'sd2;
      3'd1, 3'd6: return 3'sd1;
      3'd2, 3'd5: return -3'sd1;
      default: return -3'sd2;
    endcase
  endfunction

  function automatic logic signed [2:0] carrier_sin(logic [2:0] octant);
    unique case (octant)
      3'd0, 3'd3: return 3'sd1;
      3'd1, 3'd2: return 3'sd2;
      3'd4, 3'd7: return -3'sd1;
      default: return -3'sd2;
    endcase
  endfunction

  // UPD_CTRL rules: INT_LEN 1 to 20, SPACING 1 to 40 and CODE_MS x INT_LEN at most 20 ms. A
  // table of the longest INT_LEN for each CODE_MS keeps a multiplier off the APB write path.
  function automatic logic upd_ctrl_allowed(logic [EpochWidth-1:0] code_ms,
                                            logic [EpochWidth-1:0] int_len,
                                            logic [SpacingWidth-1:0] spacing);
    logic [EpochWidth-1:0] int_len_max;
    if (code_ms <= EpochWidth'(1)) begin
      int_len_max = EpochWidth'(20);
    end else if (code_ms == EpochWidth'(2)) begin
      int_len_max = EpochWidth'(10);
    end else if (code_ms == EpochWidth'(3)) begin
      int_len_max = EpochWidth'(6);
    end else if (code_ms == EpochWidth'(4)) begin
      int_len_max = EpochWidth'(5);
    end else if (code_ms == EpochWidth'(5)) begin
      int_len_max = EpochWidth'(4);
    end else if (code_ms == EpochWidth'(6)) begin
      int_len_max = EpochWidth'(3);
    end else if (code_ms <= EpochWidth'(10)) begin
      int_len_max = EpochWidth'(2);
    end else if (code_ms <= EpochWidth'(20)) begin
      int_len_max = EpochWidth'(1);
    end else begin
      int_len_max = '0;
    end
    return int_len != '0 && int_len <= int_len_max && spacing != '0 &&
        spacing <= SpacingWidth'(40);
  endfunction

endpackage
