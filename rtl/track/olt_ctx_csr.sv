// Tracking register access

module olt_ctx_csr
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    input logic rst_ni,

    // Register port
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o,

    // Channel flags
    input logic          [Lanes-1:0][NumSlots-1:0] go_i,
    input logic          [Lanes-1:0][NumSlots-1:0] arm_i,
    input logic          [Lanes-1:0][NumSlots-1:0] pool_i,
    input logic          [Lanes-1:0][NumSlots-1:0] late_i,
    input logic          [Lanes-1:0][NumSlots-1:0] refused_i,
    input olt_ch_state_e [Lanes-1:0][NumSlots-1:0] state_i,
    input logic                                    events_busy_i,

    // Channel that a hand-off holds until its row write
    input logic                    handoff_own_i,
    input logic [ChannelWidth-1:0] handoff_channel_i,

    // Flag writes and control events
    output logic [       Lanes-1:0][NumSlots-1:0] pool_write_o,
    output logic                                  pool_write_en_o,
    output logic [       Lanes-1:0][NumSlots-1:0] late_clear_o,
    output logic [       Lanes-1:0][NumSlots-1:0] refused_clear_o,
    output logic                                  event_valid_o,
    output logic [ChannelWidth-1:0]               event_channel_o,
    output logic                                  event_go_o,
    output logic                                  event_arm_o,

    // Short-integration check of an ARM: the running L of a loaded channel, or a load in
    // its last stage now, and the record of an ARM accepted before the load
    input  logic         [       Lanes-1:0][ NumSlots-1:0] loaded_i,
    input  olt_min_int_t [       Lanes-1:0][ NumSlots-1:0] run_min_int_i,
    input  logic         [       Lanes-1:0]                load_done_i,
    input  logic         [       Lanes-1:0][SlotWidth-1:0] load_slot_i,
    input  logic         [       Lanes-1:0]                load_refused_i,
    input  olt_min_int_t [       Lanes-1:0]                load_min_int_i,
    output logic                                           arm_early_o,
    output logic         [ChannelWidth-1:0]                arm_early_channel_o,
    output olt_int_len_t                                   early_int_len_o,

    // Latency maximum
    input  logic [LatencyWidth-1:0] latency_max_i,
    output logic                    latency_read_o,

    // Shadow port
    input  logic                                shadow_ready_i,
    output logic                                shadow_read_o,
    output logic                                shadow_write_o,
    output logic                                shadow_fetch_o,
    output logic            [    LaneWidth-1:0] lane_o,
    output logic            [    SlotWidth-1:0] slot_o,
    output logic            [DescWordWidth-1:0] word_o,
    input  logic                                grant_i,
    input  logic                                row_done_i,
    input  olt_desc_words_t                     row_i,
    output logic                                arm_fetch_done_o
);

  `include "olt_assert.svh"

  localparam int unsigned Channels = Lanes * NumSlots;

  localparam int unsigned AccessBound = 64;
  localparam logic [ApbAddrWidth-1:0] DescEnd = DescBase + ApbAddrWidth'(Channels) * DescStride;

  typedef enum logic [2:0] {
    CsrIdle,
    CsrRead,
    CsrWrite,
    CsrFetch,
    CsrData,
    CsrAck
  } csr_state_e;

  csr_state_e csr_state_q;
  logic csr_err_q;
  logic [31:0] csr_rdata_q;

  // Address decode
  logic [ApbAddrWidth-1:0] csr_addr;
  logic csr_page;
  logic csr_desc;
  logic [ChannelWidth-1:0] csr_channel;
  logic [6:0] csr_offset;
  logic [DescWordWidth:0] csr_word_index;
  logic [1:0] vector_word;

  assign csr_addr = csr_req_i.addr;
  assign csr_page = csr_addr[ApbAddrWidth-1:8] == CtxBase[ApbAddrWidth-1:8];
  assign csr_desc = csr_addr >= DescBase && csr_addr < DescEnd;
  assign csr_channel = ChannelWidth'(csr_addr[13:7] - 7'(DescBase >> 7));
  assign csr_offset = {csr_addr[6:2], 2'b00};
  assign csr_word_index = desc_word_index(csr_offset);
  assign vector_word = csr_addr[3:2];

  // Hold the decoded descriptor access from its first cycle on. The shadow, the fetch
  // and the flags see only these flops, so the APB address never reaches their state in
  // the cycle it arrives.
  logic [ChannelWidth-1:0] channel_q;
  logic [LaneWidth-1:0] lane_q;
  logic [SlotWidth-1:0] slot_q;
  logic [DescWordWidth-1:0] word_q;
  logic ctrl_q;
  logic write_refused_q;
  logic desc_write_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q <= '0;
      lane_q <= '0;
      slot_q <= '0;
      word_q <= '0;
      ctrl_q <= 1'b0;
      write_refused_q <= 1'b0;
    end else if (csr_state_q == CsrIdle) begin
      channel_q <= csr_channel;
      lane_q <= channel_lane(csr_channel);
      slot_q <= channel_slot(csr_channel);
      word_q <= csr_word_index[DescWordWidth-1:0];
      ctrl_q <= csr_offset == OffsetChCtrl;
      write_refused_q <= desc_write_refused;
    end
  end

  assign lane_o = lane_q;
  assign slot_o = slot_q;
  assign word_o = word_q;

  // Decide an access in its first cycle
  logic csr_accept;
  logic csr_arm_fetch;
  logic csr_done_now;
  logic csr_err_now;
  logic [31:0] csr_rdata_now;
  logic upd_ctrl_bad;
  logic [Channels-1:0] flat_pool;
  logic [Channels-1:0] flat_arm;
  logic [Channels-1:0] flat_go;

  // Descriptor accesses wait for control events on their way, so ARM and GO checks see
  // them; the channel registers answer at once
  assign csr_accept = csr_state_q == CsrIdle && csr_req_i.valid &&
      !(csr_desc && (events_busy_i || !shadow_ready_i));
  assign flat_pool = pool_i;
  assign flat_arm = arm_i;
  assign flat_go = go_i;

  // Writes to a pooled channel or to the one a hand-off holds are refused
  logic channel_locked;

  assign channel_locked = flat_pool[csr_channel] ||
      (handoff_own_i && handoff_channel_i == csr_channel);

  // Register view of a channel: a start or stop on its way already shows
  olt_ch_state_e visible_state;

  always_comb begin
    visible_state = state_i[channel_lane(csr_channel)][channel_slot(csr_channel)];
    if (!flat_go[csr_channel]) begin
      visible_state = ChIdle;
    end else if (visible_state == ChIdle) begin
      visible_state = ChWait;
    end
  end

  // Refuse UPD_CTRL values that break its rules
  assign upd_ctrl_bad = !upd_ctrl_allowed(
      csr_req_i.wdata[31:27], csr_req_i.wdata[12:8], csr_req_i.wdata[21:16]
  );

  always_comb begin
    logic [Channels-1:0] flat;
    logic [3*32-1:0] padded;
    csr_done_now = 1'b0;
    csr_arm_fetch = 1'b0;
    csr_err_now = 1'b0;
    csr_rdata_now = '0;
    event_valid_o = 1'b0;
    event_channel_o = '0;
    event_go_o = 1'b0;
    event_arm_o = 1'b0;
    pool_write_o = pool_i;
    pool_write_en_o = 1'b0;
    late_clear_o = '0;
    refused_clear_o = '0;
    latency_read_o = 1'b0;
    flat = '0;
    if (csr_accept && csr_page) begin
      csr_done_now = 1'b1;
      unique case (csr_addr[7:0] & 8'hF0)
        OffsetChActive: flat = flat_go;
        OffsetChPool: flat = flat_pool;
        OffsetChLate: flat = late_i;
        OffsetChRefused: flat = refused_i;
        default: flat = '0;
      endcase
      padded = (3 * 32)'(flat);
      if (csr_addr[7:2] == OffsetLatencyMax[7:2]) begin
        csr_err_now    = csr_req_i.write;
        latency_read_o = !csr_req_i.write;
        csr_rdata_now  = 32'(latency_max_i);
      end else if (vector_word == 2'd3 ||
                   (csr_addr[7:4] > 4'h2 && (csr_addr[7:0] & 8'hF0) != OffsetChRefused)) begin
        csr_err_now = 1'b1;
      end else begin
        csr_rdata_now = padded[32*vector_word+:32];
        if (csr_req_i.write) begin
          unique case (csr_addr[7:0] & 8'hF0)
            OffsetChPool: begin
              padded[32*vector_word+:32] = csr_req_i.wdata;
              pool_write_o = padded[Channels-1:0];
              pool_write_en_o = 1'b1;
            end
            OffsetChLate: begin
              padded = '0;
              padded[32*vector_word+:32] = csr_req_i.wdata;
              late_clear_o = padded[Channels-1:0];
            end
            OffsetChRefused: begin
              padded = '0;
              padded[32*vector_word+:32] = csr_req_i.wdata;
              refused_clear_o = padded[Channels-1:0];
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
        if (channel_locked) begin
          csr_err_now = 1'b1;
        end else if (csr_req_i.wdata[1] && !flat_go[csr_channel]) begin
          csr_err_now = 1'b1;
        end else if (csr_req_i.wdata[1:0] == 2'b11 && !flat_arm[csr_channel]) begin
          // A new ARM fetches the boundary fields before the write is answered
          csr_done_now  = 1'b0;
          csr_arm_fetch = 1'b1;
        end else begin
          event_valid_o = 1'b1;
          event_channel_o = csr_channel;
          event_go_o = csr_req_i.wdata[0];
          event_arm_o = csr_req_i.wdata[1];
        end
      end else begin
        csr_rdata_now = {26'd0, visible_state, 2'd0, flat_arm[csr_channel], flat_go[csr_channel]};
      end
    end else if (csr_accept && !(csr_desc && csr_word_index[DescWordWidth])) begin
      csr_done_now = 1'b1;
      csr_err_now  = 1'b1;
    end

    // Send the accepted ARM on once its boundary fields are in the armed store
    if (arm_fetch_done_o) begin
      event_valid_o = 1'b1;
      event_channel_o = channel_q;
      event_go_o = 1'b1;
      event_arm_o = 1'b1;
    end
  end

  // Descriptor word access once its port is free
  logic [DescWordWidth-1:0] csr_word;

  assign csr_word = csr_word_index[DescWordWidth-1:0];
  assign desc_write_refused = channel_locked ||
      (csr_word >= DescWordWidth'(UpdateWordBase) && flat_arm[csr_channel]) ||
      (csr_word == DescWordWidth'(WordUpdCtrl) && upd_ctrl_bad) ||
      (csr_word == DescWordWidth'(WordCodeRate) && csr_req_i.wdata > MaxCodeRate);
  assign shadow_read_o = csr_state_q == CsrRead;
  assign shadow_write_o = csr_state_q == CsrWrite && !write_refused_q;
  assign shadow_fetch_o = csr_state_q == CsrFetch;

  // Check the armed INT_LEN against the running L once the row is read. A load in its
  // last stage now is not in the flags yet, so its outcome and L come from the lane. Only
  // INT_LEN of the row is used.
  /* verilator lint_off UNUSEDSIGNAL */
  olt_desc_t arm_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  olt_int_len_t arm_int_len;
  logic arm_same_load;
  olt_min_int_t arm_min_int;
  logic arm_checked;
  logic arm_short;
  logic arm_refused;

  assign arm_desc = desc_from_words(row_i);
  assign arm_int_len = effective_int_len(arm_desc.update.int_len);
  assign arm_same_load = load_done_i[lane_q] && load_slot_i[lane_q] == slot_q;
  assign arm_min_int = arm_same_load ? load_min_int_i[lane_q] : run_min_int_i[lane_q][slot_q];
  assign arm_checked = arm_same_load || loaded_i[lane_q][slot_q];
  assign arm_short = arm_checked && integration_short(arm_int_len, arm_min_int);
  assign arm_refused = (arm_same_load && load_refused_i[lane_q]) || !flat_go[channel_q] ||
      arm_short;
  assign arm_fetch_done_o = csr_state_q == CsrData && ctrl_q && !arm_refused;

  // An ARM accepted before the load leaves its INT_LEN for the load to check
  assign arm_early_o = arm_fetch_done_o && !arm_checked;
  assign arm_early_channel_o = channel_q;
  assign early_int_len_o = arm_int_len;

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
          end else if (csr_arm_fetch) begin
            csr_state_q <= CsrFetch;
          end else if (csr_accept) begin
            csr_state_q <= csr_req_i.write ? CsrWrite : CsrRead;
          end
        end
        CsrRead, CsrFetch: begin
          if (grant_i) begin
            csr_state_q <= CsrData;
          end
        end
        CsrWrite: begin
          if (write_refused_q) begin
            csr_state_q <= CsrAck;
            csr_err_q   <= 1'b1;
            csr_rdata_q <= '0;
          end else if (grant_i) begin
            csr_state_q <= CsrData;
          end
        end
        CsrData: begin
          csr_state_q <= CsrAck;
          csr_err_q   <= ctrl_q && !arm_fetch_done_o;
          csr_rdata_q <= csr_req_i.write ? '0 : row_i[word_o];
        end
        default: begin
          csr_state_q <= CsrIdle;
        end
      endcase
    end
  end

  assign csr_rsp_o = '{ready: csr_state_q == CsrAck, err: csr_err_q, rdata: csr_rdata_q};

  // Register accesses answer within the bound of the APB stall
  logic [$clog2(AccessBound+1)-1:0] access_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_wait_q <= '0;
    end else if (!csr_req_i.valid || csr_rsp_o.ready) begin
      access_wait_q <= '0;
    end else if (access_wait_q != '1) begin
      access_wait_q <= access_wait_q + 1'b1;
    end
  end

  `OLT_ASSERT(access_bound_a, access_wait_q < ($clog2(AccessBound + 1))'(AccessBound - 1), clk_i,
              rst_ni)
  `OLT_ASSERT(arm_row_arrived_a, !arm_fetch_done_o || row_done_i, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(arm_early_channel_a, arm_early_o && event_channel_o != channel_q, clk_i, rst_ni)
  `OLT_ASSERT(held_channel_a, csr_state_q == CsrIdle || channel_q == csr_channel, clk_i, rst_ni)
  `OLT_ASSERT(csr_row_arrived_a, csr_state_q != CsrData || row_done_i, clk_i, rst_ni)
  `OLT_ASSERT(csr_request_held_a, csr_state_q == CsrIdle || csr_req_i.valid, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(csr_ready_known_a, csr_rsp_o.ready, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(held_row_write_a,
                    shadow_write_o && handoff_own_i && handoff_channel_i == channel_q, clk_i,
                    rst_ni)
  `OLT_ASSERT_NEVER(held_ctrl_event_a,
                    event_valid_o && handoff_own_i && handoff_channel_i == event_channel_o, clk_i,
                    rst_ni)

  // The hand-off proof assumes the request gap after every ready. Without it a CH_POOL write
  // that follows the ready of a GO write at once pools the channel a cycle before the GO is
  // pending, so a hand-off could take it. The pool write gap follows from the request gap.
  `OLT_ASSERT(pool_write_gap_a,
              pool_write_en_o |=> !(csr_state_q == CsrIdle && csr_req_i.valid) ##1
                  !(csr_state_q == CsrIdle && csr_req_i.valid), clk_i, rst_ni)
  `OLT_ASSERT(request_gap_a, csr_rsp_o.ready |=> !csr_req_i.valid, clk_i, rst_ni)

endmodule
