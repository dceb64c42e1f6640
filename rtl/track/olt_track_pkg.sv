// Tracking engine definitions

package olt_track_pkg;

  import olt_pkg::*;

  // Generator lead and fill
  localparam int unsigned RewindChips = CodeLead;
  localparam int unsigned RewindWidth = 5;
  localparam int unsigned PrerollOps = HistoryLength;
  localparam int unsigned PrerollWidth = 6;

  // Tap offset d x rate and the tap code phase with 32 fractional bits
  localparam int unsigned OffsetWidth = SpacingWidth + RateWidth;
  localparam int unsigned TapWidth = OffsetWidth + 2;
  localparam int unsigned TapIntWidth = TapWidth - FracWidth;

  // Descriptor words stored in the shadow, start group then update group
  localparam int unsigned NumStartWords = 14;
  localparam int unsigned NumUpdateWords = 10;
  localparam int unsigned NumDescWords = NumStartWords + NumUpdateWords;
  localparam int unsigned DescWordWidth = $clog2(NumDescWords);
  localparam int unsigned UpdateWordBase = NumStartWords;

  // Shadow word indices
  localparam int unsigned WordSignal = 0;
  localparam int unsigned WordCodeLen = 1;
  localparam int unsigned WordLfsr1Taps = 2;
  localparam int unsigned WordLfsr1Init = 3;
  localparam int unsigned WordLfsr1State = 4;
  localparam int unsigned WordLfsr2Taps = 5;
  localparam int unsigned WordLfsr2Init = 6;
  localparam int unsigned WordLfsr2State = 7;
  localparam int unsigned WordStartChip = 8;
  localparam int unsigned WordStartSec = 9;
  localparam int unsigned WordStartFrac = 10;
  localparam int unsigned WordStartPhase = 11;
  localparam int unsigned WordStartCountLo = 12;
  localparam int unsigned WordStartCountHi = 13;
  localparam int unsigned WordCarrRate = 14;
  localparam int unsigned WordCodeRate = 15;
  localparam int unsigned WordUpdCtrl = 16;
  localparam int unsigned WordLoopCfg0 = 17;
  localparam int unsigned WordLoopCfg6 = 23;

  // Descriptor byte offsets inside a channel's window
  localparam logic [6:0] OffsetChCtrl = 7'h00;
  localparam logic [6:0] OffsetStartFirst = 7'h04;
  localparam logic [6:0] OffsetStartLast = 7'h38;
  localparam logic [6:0] OffsetUpdateFirst = 7'h40;
  localparam logic [6:0] OffsetUpdateLast = 7'h64;

  // Channel register offsets in the 0x600 page
  localparam logic [7:0] OffsetChActive = 8'h00;
  localparam logic [7:0] OffsetChPool = 8'h10;
  localparam logic [7:0] OffsetChLate = 8'h20;
  localparam logic [7:0] OffsetLatencyMax = 8'h30;
  localparam logic [7:0] OffsetChRefused = 8'h40;

  // Width of the dump-to-merge latency kept per channel, in frames
  localparam int unsigned LatencyWidth = 16;

  // Fetch needs of a channel's code word buffers
  typedef struct packed {
    logic sec_next;
    logic sec_cur;
    logic pri_next;
    logic pri_cur;
  } olt_need_t;

  typedef enum logic {
    WordPrimary   = 1'b0,
    WordSecondary = 1'b1
  } olt_word_kind_e;

  // Per-sample state, written back every pass
  typedef struct packed {
    logic [PhaseWidth-1:0] carr_phase;
    logic signed [RateWidth-1:0] carr_rate;
    logic signed [CycleWidth-1:0] carr_cycles;
    logic [ChipWidth-1:0] chip;
    logic [FracWidth-1:0] frac;
    logic [RateWidth-1:0] code_rate;
    logic [EpochWidth-1:0] epoch;
    logic [SecIndexWidth-1:0] sec;
    olt_lock_t lock;
    logic [Cn0Width-1:0] cn0;
    logic [LatencyWidth-1:0] dump_count;
    logic awaiting;
    logic [ChipWidth-1:0] gen_chip;
    logic [SecIndexWidth-1:0] gen_sec;
    logic [RewindWidth-1:0] gen_back;
    logic [1:0][LfsrWidth-1:0] lfsr;
    logic [HistoryLength-1:0] history;
    olt_need_t need;
    logic [RewindWidth-1:0] rewind;
    logic [PrerollWidth-1:0] preroll;
    logic prerolling;
  } olt_ctx_dyn_t;

  // Accumulators and the saturation flag of the running integration
  typedef struct packed {
    logic first;
    logic saturated;
    olt_corr_t [NumTaps-1:0] corr;
  } olt_ctx_acc_t;

  // LFSR configuration without the state
  typedef struct packed {
    logic [LfsrWidth-1:0]   taps;
    logic [StagesWidth-1:0] stages;
    logic [LfsrWidth-1:0]   init;
    logic [ChipWidth-1:0]   reset_chip;
  } olt_lfsr_def_t;

  // Code source fields that the word fetch uses
  typedef struct packed {
    olt_code_src_e code_src;
    logic [MemSlotWidth-1:0] mem_slot;
    logic [SecSlotWidth-1:0] sec_slot;
    logic [ChipWidth-1:0] code_len;
    logic [SecLenWidth-1:0] sec_len;
  } olt_fetch_cfg_t;

  // Start group fields used while running
  typedef struct packed {
    logic band;
    olt_code_src_e code_src;
    logic boc;
    olt_disc_e disc;
    logic [MemSlotWidth-1:0] mem_slot;
    logic [SecSlotWidth-1:0] sec_slot;
    logic [ChipWidth-1:0] code_len;
    logic [SecLenWidth-1:0] sec_len;
    olt_lfsr_def_t [1:0] lfsr;
    logic [CountWidth-1:0] start_count;
  } olt_ctx_sig_t;

  // Update group fields in force for the running integration
  typedef struct packed {
    logic [EpochWidth-1:0] int_len;
    logic [SpacingWidth-1:0] spacing;
    olt_loop_mode_e carr_mode;
    olt_loop_mode_e code_mode;
    logic [CfgSelectWidth-1:0] cfg_select;
  } olt_ctx_upd_t;

  // Boundary fields of an armed channel, fetched when ARM is accepted
  typedef struct packed {
    logic signed [RateWidth-1:0] carr_rate;
    logic [RateWidth-1:0] code_rate;
    logic load_carr;
    logic load_code;
    logic [EpochWidth-1:0] int_len;
    logic [SpacingWidth-1:0] spacing;
    olt_loop_mode_e carr_mode;
    olt_loop_mode_e code_mode;
    logic [CfgSelectWidth-1:0] cfg_select;
  } olt_armed_t;

  // Start fields carried from the shadow to a lane's read stage
  typedef struct packed {
    logic valid;
    logic [SlotWidth-1:0] slot;
    olt_start_grp_t start;
    // Every update-group field is taken at a start, whatever the load bits
    olt_armed_t update;
  } olt_stage_t;

  // Pending loop update of one channel
  typedef struct packed {
    logic signed [RateWidth-1:0] carr_rate;
    logic carr_apply;
    logic [RateWidth-1:0] code_rate;
    logic code_apply;
    logic [GenWidth-1:0] carr_gen;
    logic [GenWidth-1:0] code_gen;
    olt_lock_t lock;
    logic [Cn0Width-1:0] cn0;
  } olt_pending_t;

  // Frame seen by a pipeline stage, with the counts a start compares against
  typedef struct packed {
    logic valid;
    logic epoch;
    logic [CountWidth-1:0] count;
    logic [CountWidth-1:0] count_fill;
    logic [CountWidth-1:0] count_start;
  } olt_frame_tag_t;

  // Pipeline stages of a lane, from the read stage to the last write-back
  localparam int unsigned NumStages = 10;

  // Shortest integration in chips, so that one channel's dumps are at least 76 frames apart
  localparam int unsigned MinIntChips = 20;

  // Shadow descriptor words of one channel
  typedef logic [NumDescWords-1:0][31:0] olt_desc_words_t;

  // Smallest INT_LEN that a running code length allows, and an INT_LEN as the rule reads it
  typedef logic [EpochWidth-1:0] olt_min_int_t;
  typedef logic [EpochWidth-1:0] olt_int_len_t;

  // Find the smallest INT_LEN for which INT_LEN x L reaches MinIntChips (the table is for 20); a
  // length of 0 never runs, because its start is refused
  function automatic olt_min_int_t min_int_len(logic [ChipWidth-1:0] code_len);
    if (code_len >= ChipWidth'(MinIntChips)) begin
      return olt_min_int_t'(1);
    end
    case (code_len[4:0])
      5'd0, 5'd1: return olt_min_int_t'(20);
      5'd2: return olt_min_int_t'(10);
      5'd3: return olt_min_int_t'(7);
      5'd4: return olt_min_int_t'(5);
      5'd5, 5'd6: return olt_min_int_t'(4);
      5'd7, 5'd8, 5'd9: return olt_min_int_t'(3);
      default: return olt_min_int_t'(2);
    endcase
  endfunction

  // Take an INT_LEN of 0 as 1
  function automatic olt_int_len_t effective_int_len(logic [EpochWidth-1:0] int_len);
    return int_len == '0 ? olt_int_len_t'(1) : int_len;
  endfunction

  // INT_LEN x L below MinIntChips
  function automatic logic integration_short(olt_int_len_t int_len, olt_min_int_t min_int);
    return int_len < min_int;
  endfunction

  // Lane of a channel, exact for channels below 128
  /* verilator lint_off UNUSEDSIGNAL */
  // The low product bits only round the quotient
  function automatic logic [LaneWidth-1:0] channel_lane(logic [ChannelWidth-1:0] channel);
    logic [ChannelWidth+7:0] product;
    product = (ChannelWidth + 8)'(channel) * (ChannelWidth + 8)'(171);
    return product[ChannelWidth+6-:LaneWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot of a channel
  function automatic logic [SlotWidth-1:0] channel_slot(logic [ChannelWidth-1:0] channel);
    logic [LaneWidth-1:0] lane;
    logic [ChannelWidth-1:0] base;
    lane = channel_lane(channel);
    base = ChannelWidth'({lane, 3'b000}) + ChannelWidth'({lane, 2'b00});
    return SlotWidth'(channel - base);
  endfunction

  // Channel of a lane and slot
  function automatic logic [ChannelWidth-1:0] lane_channel(logic [LaneWidth-1:0] lane,
                                                           logic [SlotWidth-1:0] slot);
    return ChannelWidth'({lane, 3'b000}) + ChannelWidth'({lane, 2'b00}) + ChannelWidth'(slot);
  endfunction

  // Reserved bits of each stored word read as zero
  function automatic logic [31:0] desc_word_mask(int unsigned word);
    unique case (word)
      WordSignal: return 32'h001F_3F1F;
      WordCodeLen: return 32'h07FF_3FFF;
      WordLfsr1Taps, WordLfsr2Taps: return 32'h000F_3FFF;
      WordLfsr1Init, WordLfsr2Init: return 32'h3FFF_3FFF;
      WordLfsr1State, WordLfsr2State: return 32'h0000_3FFF;
      WordStartChip: return 32'h001F_3FFF;
      WordStartSec: return 32'h0000_03FF;
      WordUpdCtrl: return 32'hFB3F_1F03;
      WordLoopCfg6: return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Shadow word of a descriptor byte offset, valid when mapped
  function automatic logic [DescWordWidth:0] desc_word_index(logic [6:0] offset);
    logic [4:0] word;
    word = offset[6:2];
    if (offset >= OffsetStartFirst && offset <= OffsetStartLast) begin
      return (DescWordWidth + 1)'({1'b1, DescWordWidth'(word - 5'd1)});
    end else if (offset >= OffsetUpdateFirst && offset <= OffsetUpdateLast) begin
      return (DescWordWidth + 1)'({1'b1, DescWordWidth'(word - 5'd16 + 5'(UpdateWordBase))});
    end
    return '0;
  endfunction

  // Decode the stored words into the descriptor
  function automatic olt_desc_t desc_from_words(olt_desc_words_t words);
    olt_desc_t desc;
    desc = '0;
    desc.start.band = words[WordSignal][0];
    desc.start.code_src = olt_code_src_e'(words[WordSignal][1]);
    desc.start.boc = words[WordSignal][2];
    desc.start.disc = olt_disc_e'(words[WordSignal][3]);
    desc.start.start_at_count = words[WordSignal][4];
    desc.start.mem_slot = words[WordSignal][13:8];
    desc.start.sec_slot = words[WordSignal][20:16];
    desc.start.code_len = words[WordCodeLen][13:0];
    desc.start.sec_len = words[WordCodeLen][26:16];
    for (int unsigned i = 0; i < 2; i++) begin
      desc.start.lfsr[i].taps = words[WordLfsr1Taps+3*i][13:0];
      desc.start.lfsr[i].stages = words[WordLfsr1Taps+3*i][19:16];
      desc.start.lfsr[i].init = words[WordLfsr1Init+3*i][13:0];
      desc.start.lfsr[i].reset_chip = words[WordLfsr1Init+3*i][29:16];
      desc.start.lfsr[i].state = words[WordLfsr1State+3*i][13:0];
    end
    desc.start.start_chip = words[WordStartChip][13:0];
    desc.start.start_epoch = words[WordStartChip][20:16];
    desc.start.start_sec = words[WordStartSec][9:0];
    desc.start.start_frac = words[WordStartFrac];
    desc.start.start_phase = words[WordStartPhase];
    desc.start.start_count = {words[WordStartCountHi], words[WordStartCountLo]};
    desc.update.carr_rate = words[WordCarrRate];
    desc.update.code_rate = words[WordCodeRate];
    desc.update.load_carr = words[WordUpdCtrl][0];
    desc.update.load_code = words[WordUpdCtrl][1];
    desc.update.int_len = words[WordUpdCtrl][12:8];
    desc.update.spacing = words[WordUpdCtrl][21:16];
    desc.update.carr_mode = olt_loop_mode_e'(words[WordUpdCtrl][24]);
    desc.update.code_mode = olt_loop_mode_e'(words[WordUpdCtrl][25]);
    desc.update.loop_cfg = olt_loop_cfg_t'({
      words[WordUpdCtrl][31:27],
      words[WordLoopCfg6][15:0],
      words[WordLoopCfg0+5],
      words[WordLoopCfg0+4],
      words[WordLoopCfg0+3],
      words[WordLoopCfg0+2],
      words[WordLoopCfg0+1],
      words[WordLoopCfg0]
    });
    return desc;
  endfunction

  // Encode a descriptor into stored words
  function automatic olt_desc_words_t words_from_desc(olt_desc_t desc);
    olt_desc_words_t words;
    logic [6*32-1:0] loop_bits;
    words = '0;
    words[WordSignal] = {
      11'd0,
      desc.start.sec_slot,
      2'd0,
      desc.start.mem_slot,
      3'd0,
      desc.start.start_at_count,
      desc.start.disc,
      desc.start.boc,
      desc.start.code_src,
      desc.start.band
    };
    words[WordCodeLen] = {5'd0, desc.start.sec_len, 2'd0, desc.start.code_len};
    for (int unsigned i = 0; i < 2; i++) begin
      words[WordLfsr1Taps+3*i] = {12'd0, desc.start.lfsr[i].stages, 2'd0, desc.start.lfsr[i].taps};
      words[WordLfsr1Init+3*i] = {
        2'd0, desc.start.lfsr[i].reset_chip, 2'd0, desc.start.lfsr[i].init
      };
      words[WordLfsr1State+3*i] = {18'd0, desc.start.lfsr[i].state};
    end
    words[WordStartChip] = {11'd0, desc.start.start_epoch, 2'd0, desc.start.start_chip};
    words[WordStartSec] = {22'd0, desc.start.start_sec};
    words[WordStartFrac] = desc.start.start_frac;
    words[WordStartPhase] = desc.start.start_phase;
    words[WordStartCountLo] = desc.start.start_count[31:0];
    words[WordStartCountHi] = desc.start.start_count[63:32];
    words[WordCarrRate] = desc.update.carr_rate;
    words[WordCodeRate] = desc.update.code_rate;
    words[WordUpdCtrl] = {
      desc.update.loop_cfg.code_ms,
      1'd0,
      desc.update.code_mode,
      desc.update.carr_mode,
      2'd0,
      desc.update.spacing,
      3'd0,
      desc.update.int_len,
      6'd0,
      desc.update.load_code,
      desc.update.load_carr
    };
    loop_bits = (6 * 32)'(desc.update.loop_cfg);
    for (int unsigned i = 0; i < 6; i++) begin
      words[WordLoopCfg0+i] = loop_bits[32*i+:32];
    end
    words[WordLoopCfg6] = {16'd0, desc.update.loop_cfg.fli_thresh};
    return words;
  endfunction

endpackage
