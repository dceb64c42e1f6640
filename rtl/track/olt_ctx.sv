// Tracking channels

module olt_ctx
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input  logic clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic srst_req_i,
    output logic srst_busy_o,

    // Frame and slot
    input olt_frame_t                 frame_i,
    input logic       [SlotWidth-1:0] slot_i,

    // Register port
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o,

    // Code SRAM ports
    output olt_code_req_t [NumLanes-1:0] code_req_o,
    input  logic          [NumLanes-1:0] code_ready_i,
    input  olt_code_rsp_t [NumLanes-1:0] code_rsp_i,

    // Dumps and updates
    output logic        dump_valid_o,
    input  logic        dump_ready_i,
    output olt_dump_t   dump_o,
    input  logic        update_valid_i,
    input  olt_update_t update_i,

    // Measurement latch
    output logic                               meas_valid_o,
    output olt_meas_hdr_t                      meas_hdr_o,
    input  logic                               meas_rd_en_i,
    input  logic            [ChannelWidth-1:0] meas_rd_idx_i,
    output olt_meas_entry_t                    meas_rd_data_o,
    input  logic                               meas_release_i,

    // Acquisition hand-off
    input  olt_handoff_req_t handoff_req_i,
    output olt_handoff_rsp_t handoff_rsp_o,

    // Interrupt events
    output logic late_start_o,
    output logic epoch_drop_o
);

  `include "olt_assert.svh"

  // A register write completes on PREADY, one cycle after ready, and reaches the
  // read stage CtrlLatency cycles later
  localparam int unsigned CsrEventStages = CtrlLatency + 1;
  localparam int unsigned HandoffEventStages = CtrlLatency;
  localparam int unsigned KillCycles = NumSlots;
  localparam logic [ApbAddrWidth-1:0] DescEnd = DescBase + ApbAddrWidth'(NumChannels) * DescStride;

  typedef logic [NumLanes-1:0][NumSlots-1:0] channel_vec_t;

  typedef struct packed {
    logic valid;
    logic [ChannelWidth-1:0] channel;
    logic go;
    logic arm;
  } ctrl_event_t;

  typedef struct packed {
    logic valid;
    logic [ChannelWidth-1:0] channel;
  } start_event_t;

  // Tracking soft reset
  logic [$clog2(KillCycles+1)-1:0] kill_count_q;
  logic kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_count_q <= '0;
    end else if (srst_req_i) begin
      kill_count_q <= ($clog2(KillCycles + 1))'(KillCycles);
    end else if (kill_count_q != '0) begin
      kill_count_q <= kill_count_q - 1'b1;
    end
  end

  assign kill = srst_req_i || kill_count_q != '0;
  assign srst_busy_o = kill_count_q != '0;

  // Frame seen by each pipeline stage
  olt_frame_tag_t [NumStages-1:0] frame_line;
  olt_frame_tag_t [NumStages-1:1] frame_line_q;
  logic [32:0] fill_low_q;
  logic [32:0] start_low_q;

  always_comb begin
    frame_line = '0;
    frame_line[0].valid = frame_i.valid;
    frame_line[0].epoch = frame_i.epoch;
    frame_line[0].count = frame_i.count;
    for (int unsigned k = 1; k < NumStages; k++) begin
      frame_line[k] = frame_line_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_line_q <= '0;
      fill_low_q   <= '0;
      start_low_q  <= '0;
    end else begin
      frame_line_q[1] <= frame_line[0];
      fill_low_q <= {1'b0, frame_i.count[31:0]} + 33'(PrerollOps);
      start_low_q <= {1'b0, frame_i.count[31:0]} + 33'(StartLeadMin);
      frame_line_q[2] <= frame_line_q[1];
      frame_line_q[2].count_fill <= {
        frame_line_q[1].count[CountWidth-1:32] + 32'(fill_low_q[32]), fill_low_q[31:0]
      };
      frame_line_q[2].count_start <= {
        frame_line_q[1].count[CountWidth-1:32] + 32'(start_low_q[32]), start_low_q[31:0]
      };
      for (int unsigned k = 3; k < NumStages; k++) begin
        frame_line_q[k] <= frame_line_q[k-1];
      end
    end
  end

  // Channel flags
  channel_vec_t go_pend_q;
  channel_vec_t stop_pend_q;
  channel_vec_t arm_q;
  channel_vec_t pool_q;
  channel_vec_t late_q;
  channel_vec_t starting;
  channel_vec_t active;
  olt_ch_state_e [NumLanes-1:0][NumSlots-1:0] state;

  // Lane links
  logic [NumLanes-1:0] take_go;
  logic [NumLanes-1:0] take_stop;
  logic [NumLanes-1:0] commit_done;
  logic [NumLanes-1:0][SlotWidth-1:0] commit_slot;
  logic [NumLanes-1:0] start_done;
  logic [NumLanes-1:0] start_late;
  logic [NumLanes-1:0][SlotWidth-1:0] start_slot;
  logic [NumLanes-1:0] desc_re;
  logic [NumLanes-1:0][SlotWidth-1:0] desc_slot;
  olt_desc_words_t [NumLanes-1:0] desc_words;
  logic [NumLanes-1:0] count_we;
  logic [NumLanes-1:0][SlotWidth-1:0] count_slot;
  logic [NumLanes-1:0][CountWidth-1:0] count_value;
  logic [NumLanes-1:0] dump_valid;
  logic [NumLanes-1:0][SlotWidth-1:0] dump_slot;
  olt_dump_t [NumLanes-1:0] dump;
  logic [NumLanes-1:0] meas_we;
  // Lanes run in lockstep, so the slot and count of lane 0 stand for all
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumLanes-1:0][SlotWidth-1:0] meas_slot;
  logic [NumLanes-1:0][CountWidth-1:0] meas_count;
  logic [NumLanes-1:0][SlotWidth-1:0] merge_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  olt_meas_entry_t [NumLanes-1:0] meas_entry;
  logic [NumLanes-1:0] merge_valid;
  logic [NumLanes-1:0] latency_valid;
  logic [NumLanes-1:0][LatencyWidth-1:0] latency;
  logic meas_en;

  // Loop updates into the lanes' pending buffers
  logic [LaneWidth-1:0] update_lane;
  logic [SlotWidth-1:0] update_slot;
  olt_pending_t update;

  assign update_lane = channel_lane(update_i.channel);
  assign update_slot = channel_slot(update_i.channel);
  assign update = '{
          carr_rate: update_i.carr_rate,
          carr_apply: update_i.carr_apply,
          code_rate: update_i.code_rate,
          code_apply: update_i.code_apply,
          carr_gen: update_i.carr_gen,
          code_gen: update_i.code_gen,
          lock: update_i.lock,
          cn0: update_i.cn0
      };

  // Lanes
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    olt_lane #(
        .LaneIndex(l)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .kill_i         (kill),
        .slot_i         (slot_i),
        .frame_valid_i  (frame_i.valid),
        .samples_i      (frame_i.band),
        .frame_line_i   (frame_line),
        .meas_en_i      (meas_en),
        .go_i           (go_pend_q[l][slot_i]),
        .stop_i         (stop_pend_q[l][slot_i]),
        .arm_i          (arm_q[l][slot_i]),
        .take_go_o      (take_go[l]),
        .take_stop_o    (take_stop[l]),
        .commit_done_o  (commit_done[l]),
        .commit_slot_o  (commit_slot[l]),
        .start_done_o   (start_done[l]),
        .start_late_o   (start_late[l]),
        .start_slot_o   (start_slot[l]),
        .state_o        (state[l]),
        .starting_o     (starting[l]),
        .desc_re_o      (desc_re[l]),
        .desc_slot_o    (desc_slot[l]),
        .desc_words_i   (desc_words[l]),
        .count_we_o     (count_we[l]),
        .count_slot_o   (count_slot[l]),
        .count_o        (count_value[l]),
        .update_we_i    (update_valid_i && update_lane == LaneWidth'(l) && !kill),
        .update_slot_i  (update_slot),
        .update_i       (update),
        .dump_valid_o   (dump_valid[l]),
        .dump_slot_o    (dump_slot[l]),
        .dump_o         (dump[l]),
        .meas_we_o      (meas_we[l]),
        .meas_slot_o    (meas_slot[l]),
        .meas_count_o   (meas_count[l]),
        .meas_entry_o   (meas_entry[l]),
        .merge_valid_o  (merge_valid[l]),
        .merge_slot_o   (merge_slot[l]),
        .latency_valid_o(latency_valid[l]),
        .latency_o      (latency[l]),
        .code_req_o     (code_req_o[l]),
        .code_ready_i   (code_ready_i[l]),
        .code_rsp_i     (code_rsp_i[l])
    );

    for (genvar s = 0; s < NumSlots; s++) begin : g_active
      assign active[l][s] = state[l][s] != ChIdle;
    end
  end

  // Shadow descriptors
  logic handoff_we;
  logic [LaneWidth-1:0] handoff_lane_q;
  logic [SlotWidth-1:0] handoff_slot_q;
  olt_desc_words_t handoff_words;
  logic csr_desc_re;
  logic csr_desc_we;
  logic [LaneWidth-1:0] csr_lane;
  logic [SlotWidth-1:0] csr_slot;
  logic [DescWordWidth-1:0] csr_word;
  logic [31:0] csr_desc_rdata;
  logic [NumLanes-1:0] shadow_write_busy;
  logic shadow_ready;

  olt_shadow u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lane_re_i      (desc_re),
      .lane_slot_i    (desc_slot),
      .lane_words_o   (desc_words),
      .count_we_i     (count_we),
      .count_slot_i   (count_slot),
      .count_i        (count_value),
      .handoff_we_i   (handoff_we),
      .handoff_lane_i (handoff_lane_q),
      .handoff_slot_i (handoff_slot_q),
      .handoff_words_i(handoff_words),
      .csr_re_i       (csr_desc_re),
      .csr_we_i       (csr_desc_we),
      .csr_lane_i     (csr_lane),
      .csr_slot_i     (csr_slot),
      .csr_word_i     (csr_word),
      .csr_wdata_i    (csr_req_i.wdata),
      .csr_rdata_o    (csr_desc_rdata),
      .write_busy_o   (shadow_write_busy),
      .ready_o        (shadow_ready)
  );

  // Dump queue
  logic dump_overflow;

  olt_dump_queue u_dump_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (kill),
      .lane_valid_i(dump_valid),
      .lane_slot_i (dump_slot[0]),
      .lane_dump_i (dump),
      .dump_valid_o(dump_valid_o),
      .dump_ready_i(dump_ready_i),
      .dump_o      (dump_o),
      .overflow_o  (dump_overflow)
  );

  // Measurement latch
  logic epoch_start;
  logic meas_take;
  logic meas_take_q;

  assign epoch_start = frame_i.valid && frame_i.epoch && slot_i == '0 && !kill;

  olt_meas_latch u_meas_latch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (kill),
      .epoch_i       (epoch_start),
      .epoch_count_i (frame_i.count),
      .take_o        (meas_take),
      .drop_o        (epoch_drop_o),
      .lane_we_i     (meas_we),
      .lane_slot_i   (meas_slot[0]),
      .lane_count_i  (meas_count[0]),
      .lane_entry_i  (meas_entry),
      .meas_valid_o  (meas_valid_o),
      .meas_hdr_o    (meas_hdr_o),
      .meas_rd_en_i  (meas_rd_en_i),
      .meas_rd_idx_i (meas_rd_idx_i),
      .meas_rd_data_o(meas_rd_data_o),
      .meas_release_i(meas_release_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_take_q <= 1'b0;
    end else if (kill) begin
      meas_take_q <= 1'b0;
    end else if (frame_i.valid && slot_i == '0) begin
      meas_take_q <= meas_take;
    end
  end

  assign meas_en = frame_i.valid && frame_i.epoch && (slot_i == '0 ? meas_take : meas_take_q);

  // Register access
  typedef enum logic [2:0] {
    CsrIdle,
    CsrRead,
    CsrReadData,
    CsrWrite,
    CsrAck
  } csr_state_e;

  csr_state_e csr_state_q;
  logic csr_err_q;
  logic [31:0] csr_rdata_q;
  ctrl_event_t [CsrEventStages-1:0] csr_event_q;
  start_event_t [HandoffEventStages-1:0] handoff_event_q;
  logic events_busy;

  logic [ApbAddrWidth-1:0] csr_addr;
  logic csr_page;
  logic csr_desc;
  logic [ChannelWidth-1:0] csr_channel;
  logic [6:0] csr_offset;
  logic [DescWordWidth:0] csr_word_index;
  logic [1:0] vector_word;
  logic [LatencyWidth-1:0] latency_max_q;
  logic latency_read;

  assign csr_addr = csr_req_i.addr;
  assign csr_page = csr_addr[ApbAddrWidth-1:8] == CtxBase[ApbAddrWidth-1:8];
  assign csr_desc = csr_addr >= DescBase && csr_addr < DescEnd;
  assign csr_channel = ChannelWidth'(csr_addr[13:7] - 7'(DescBase >> 7));
  assign csr_offset = {csr_addr[6:2], 2'b00};
  assign csr_word_index = desc_word_index(csr_offset);
  assign csr_lane = channel_lane(csr_channel);
  assign csr_slot = channel_slot(csr_channel);
  assign csr_word = csr_word_index[DescWordWidth-1:0];
  assign vector_word = csr_addr[3:2];

  always_comb begin
    events_busy = 1'b0;
    for (int unsigned k = 0; k < CsrEventStages; k++) begin
      events_busy = events_busy || csr_event_q[k].valid;
    end
    for (int unsigned k = 0; k < HandoffEventStages; k++) begin
      events_busy = events_busy || handoff_event_q[k].valid;
    end
  end

  // Idle means neither started nor about to start
  // A channel with a stop on its way counts as idle, as its GO already reads 0
  function automatic logic channel_idle(channel_vec_t go_pend, channel_vec_t stop_pend,
                                        channel_vec_t starting_now, channel_vec_t active_now,
                                        logic [ChannelWidth-1:0] ch);
    logic [NumChannels-1:0] busy;
    busy = go_pend | ((starting_now | active_now) & ~stop_pend);
    return !busy[ch];
  endfunction

  // Decide an access in its first cycle
  logic csr_accept;
  logic csr_done_now;
  logic csr_err_now;
  logic [31:0] csr_rdata_now;
  ctrl_event_t csr_event_now;
  channel_vec_t pool_write;
  logic pool_write_en;
  channel_vec_t late_clear;
  logic upd_ctrl_bad;
  logic [NumChannels-1:0] flat_pool;
  logic [NumChannels-1:0] flat_arm;
  logic [NumChannels-1:0] flat_go;

  // Descriptor accesses wait for control events on their way, so ARM and GO checks see
  // them; the channel registers answer at once
  assign csr_accept = csr_state_q == CsrIdle && csr_req_i.valid &&
      !(csr_desc && (events_busy || !shadow_ready));
  assign flat_pool = pool_q;
  assign flat_arm = arm_q;
  assign flat_go = go_pend_q | ((starting | active) & ~stop_pend_q);

  // Register view of a channel: a start or stop on its way already shows
  olt_ch_state_e visible_state;

  always_comb begin
    visible_state = state[csr_lane][csr_slot];
    if (!flat_go[csr_channel]) begin
      visible_state = ChIdle;
    end else if (visible_state == ChIdle) begin
      visible_state = ChWait;
    end
  end
  assign upd_ctrl_bad = csr_req_i.wdata[12:8] == '0 || csr_req_i.wdata[12:8] > 5'd20 ||
      csr_req_i.wdata[21:16] == '0 || csr_req_i.wdata[21:16] > 6'd40;

  always_comb begin
    logic [NumChannels-1:0] flat;
    logic [3*32-1:0] padded;
    csr_done_now = 1'b0;
    csr_err_now = 1'b0;
    csr_rdata_now = '0;
    csr_event_now = '0;
    pool_write = pool_q;
    pool_write_en = 1'b0;
    late_clear = '0;
    latency_read = 1'b0;
    flat = '0;
    if (csr_accept && csr_page) begin
      csr_done_now = 1'b1;
      unique case (csr_addr[7:0] & 8'hF0)
        OffsetChActive: flat = flat_go;
        OffsetChPool: flat = pool_q;
        OffsetChLate: flat = late_q;
        default: flat = '0;
      endcase
      padded = (3 * 32)'(flat);
      if (csr_addr[7:0] == OffsetLatencyMax) begin
        csr_err_now   = csr_req_i.write;
        latency_read  = !csr_req_i.write;
        csr_rdata_now = 32'(latency_max_q);
      end else if (vector_word == 2'd3 || csr_addr[7:4] > 4'h2) begin
        csr_err_now = 1'b1;
      end else begin
        csr_rdata_now = padded[32*vector_word+:32];
        if (csr_req_i.write) begin
          unique case (csr_addr[7:0] & 8'hF0)
            OffsetChPool: begin
              padded[32*vector_word+:32] = csr_req_i.wdata;
              pool_write = padded[NumChannels-1:0];
              pool_write_en = 1'b1;
            end
            OffsetChLate: begin
              padded = '0;
              padded[32*vector_word+:32] = csr_req_i.wdata;
              late_clear = padded[NumChannels-1:0];
            end
            default: csr_err_now = 1'b1;
          endcase
        end
      end
      if (csr_err_now || csr_req_i.write) begin
        csr_rdata_now = '0;
      end
    end else if (csr_accept && csr_desc && csr_offset == OffsetChCtrl) begin
      csr_done_now = 1'b1;
      if (csr_req_i.write) begin
        if (flat_pool[csr_channel]) begin
          csr_err_now = 1'b1;
        end else if (csr_req_i.wdata[1] && channel_idle(
                go_pend_q, stop_pend_q, starting, active, csr_channel
            )) begin
          csr_err_now = 1'b1;
        end else begin
          csr_event_now = '{
              valid: 1'b1,
              channel: csr_channel,
              go: csr_req_i.wdata[0],
              arm: csr_req_i.wdata[1]
          };
        end
      end else begin
        csr_rdata_now = {26'd0, visible_state, 2'd0, flat_arm[csr_channel], flat_go[csr_channel]};
      end
    end else if (csr_accept && !(csr_desc && csr_word_index[DescWordWidth])) begin
      csr_done_now = 1'b1;
      csr_err_now  = 1'b1;
    end
  end

  // Descriptor word access once its port is free
  logic desc_write_refused;

  // Descriptor words wait while a start is taking them, so a read after the start
  // sees the START_COUNT it wrote back
  logic [NumChannels-1:0] flat_starting;
  logic desc_port_free;

  assign flat_starting = starting;
  assign desc_port_free = !flat_starting[csr_channel];
  assign csr_desc_re = csr_state_q == CsrRead && !desc_re[csr_lane] && desc_port_free;
  assign desc_write_refused = flat_pool[csr_channel] ||
      (csr_word >= DescWordWidth'(UpdateWordBase) && flat_arm[csr_channel]) ||
      (csr_word == DescWordWidth'(WordUpdCtrl) && upd_ctrl_bad) ||
      (csr_word == DescWordWidth'(WordCodeRate) && csr_req_i.wdata > MaxCodeRate);
  assign csr_desc_we = csr_state_q == CsrWrite && !shadow_write_busy[csr_lane] &&
      desc_port_free && !desc_write_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_state_q <= CsrIdle;
      csr_err_q   <= 1'b0;
      csr_rdata_q <= '0;
    end else begin
      unique case (csr_state_q)
        CsrIdle: begin
          if (csr_done_now) begin
            csr_state_q <= CsrAck;
            csr_err_q   <= csr_err_now;
            csr_rdata_q <= csr_rdata_now;
          end else if (csr_accept) begin
            csr_state_q <= csr_req_i.write ? CsrWrite : CsrRead;
          end
        end
        CsrRead: begin
          if (csr_desc_re) begin
            csr_state_q <= CsrReadData;
          end
        end
        CsrReadData: begin
          csr_state_q <= CsrAck;
          csr_err_q   <= 1'b0;
          csr_rdata_q <= csr_desc_rdata;
        end
        CsrWrite: begin
          if (!shadow_write_busy[csr_lane] && desc_port_free) begin
            csr_state_q <= CsrAck;
            csr_err_q   <= desc_write_refused;
            csr_rdata_q <= '0;
          end
        end
        default: begin
          csr_state_q <= CsrIdle;
        end
      endcase
    end
  end

  assign csr_rsp_o = '{ready: csr_state_q == CsrAck, err: csr_err_q, rdata: csr_rdata_q};

  // Hand-off
  logic [ChannelWidth-1:0] handoff_channel_q;

  olt_handoff u_handoff (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill),
      .handoff_req_i(handoff_req_i),
      .handoff_rsp_o(handoff_rsp_o),
      .free_i       (pool_q & ~go_pend_q & ~starting & ~active),
      .lane_busy_i  (count_we | {NumLanes{!shadow_ready}}),
      .we_o         (handoff_we),
      .channel_o    (handoff_channel_q),
      .lane_o       (handoff_lane_q),
      .slot_o       (handoff_slot_q),
      .words_o      (handoff_words)
  );

  // Control events on their way to the read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_event_q <= '0;
      handoff_event_q <= '0;
    end else begin
      csr_event_q[0] <= csr_event_now;
      for (int unsigned k = 1; k < CsrEventStages; k++) begin
        csr_event_q[k] <= csr_event_q[k-1];
      end
      handoff_event_q[0] <= '{valid: handoff_we, channel: handoff_channel_q};
      for (int unsigned k = 1; k < HandoffEventStages; k++) begin
        handoff_event_q[k] <= handoff_event_q[k-1];
      end
    end
  end

  // Flag updates
  ctrl_event_t  csr_apply;
  start_event_t handoff_apply;

  assign csr_apply = csr_event_q[CsrEventStages-1];
  assign handoff_apply = handoff_event_q[HandoffEventStages-1];

  logic [NumChannels-1:0] go_next;
  logic [NumChannels-1:0] stop_next;
  logic [NumChannels-1:0] arm_next;
  logic [NumChannels-1:0] pool_next;
  logic [NumChannels-1:0] late_next;
  logic [NumChannels-1:0] go_flat;
  logic idle_now;

  always_comb begin
    idle_now  = 1'b0;
    go_next   = go_pend_q;
    go_flat   = go_pend_q;
    stop_next = stop_pend_q;
    arm_next  = arm_q;
    pool_next = pool_write_en ? pool_write : pool_q;
    late_next = late_q & ~late_clear;

    // Lane takes in the read stage
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (take_go[l]) begin
        go_next[lane_channel(LaneWidth'(l), slot_i)] = 1'b0;
      end
      if (take_stop[l]) begin
        stop_next[lane_channel(LaneWidth'(l), slot_i)] = 1'b0;
        arm_next[lane_channel(LaneWidth'(l), slot_i)]  = 1'b0;
      end
    end

    // Register writes of GO and ARM
    if (csr_apply.valid) begin
      idle_now = channel_idle(go_pend_q, stop_pend_q, starting, active, csr_apply.channel);
      if (csr_apply.go) begin
        if (idle_now) begin
          go_next[csr_apply.channel] = 1'b1;
        end else if (csr_apply.arm) begin
          arm_next[csr_apply.channel] = 1'b1;
        end
      end else begin
        arm_next[csr_apply.channel] = 1'b0;
        if (go_flat[csr_apply.channel]) begin
          go_next[csr_apply.channel] = 1'b0;
        end else if (!idle_now) begin
          stop_next[csr_apply.channel] = 1'b1;
        end
      end
    end

    // Hand-off start
    if (handoff_apply.valid) begin
      go_next[handoff_apply.channel] = 1'b1;
    end
    if (handoff_we) begin
      pool_next[handoff_channel_q] = 1'b0;
    end

    // Commits and refused starts clear ARM
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (commit_done[l]) begin
        arm_next[lane_channel(LaneWidth'(l), commit_slot[l])] = 1'b0;
      end
      if (start_done[l] && start_late[l]) begin
        arm_next[lane_channel(LaneWidth'(l), start_slot[l])]  = 1'b0;
        late_next[lane_channel(LaneWidth'(l), start_slot[l])] = 1'b1;
      end
    end

    if (kill) begin
      go_next   = '0;
      stop_next = '0;
      arm_next  = '0;
    end

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_pend_q <= '0;
      stop_pend_q <= '0;
      arm_q <= '0;
      pool_q <= '0;
      late_q <= '0;
    end else begin
      go_pend_q <= go_next;
      stop_pend_q <= stop_next;
      arm_q <= arm_next;
      pool_q <= pool_next;
      late_q <= late_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_start_o <= 1'b0;
    end else begin
      late_start_o <= (start_done & start_late) != '0;
    end
  end

  // Latency maximum and merge probe
  olt_merge_probe_t merge_probe  /* verilator public_flat_rd */;

  olt_merge_monitor u_merge_monitor (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (kill),
      .latency_valid_i(latency_valid),
      .latency_i      (latency),
      .latency_read_i (latency_read),
      .latency_max_o  (latency_max_q),
      .merge_valid_i  (merge_valid),
      .merge_slot_i   (merge_slot[0]),
      .merge_count_i  (frame_line[2].count),
      .merge_probe_o  (merge_probe)
  );

  `OLT_ASSERT(csr_request_held_a, csr_state_q == CsrIdle || csr_req_i.valid, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(dump_overflow_a, dump_overflow, clk_i, rst_ni)
  `OLT_ASSERT(lanes_lockstep_a, dump_valid == '0 || dump_slot[0] == dump_slot[NumLanes-1], clk_i,
              rst_ni)
  `OLT_ASSERT_KNOWN(csr_ready_known_a, csr_rsp_o.ready, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(dump_valid_known_a, dump_valid_o, clk_i, rst_ni)

endmodule
