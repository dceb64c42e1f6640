// Hand-off and APB ownership checker

module olt_handoff_sva
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned AnswerBound = 12
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              kill_i,
    input logic             [    NumLanes-1:0][NumSlots-1:0] starting_i,
    input logic             [    NumLanes-1:0][NumSlots-1:0] active_i,
    input olt_csr_req_t                                      csr_req_i,
    input olt_csr_rsp_t                                      csr_rsp_o,
    input olt_handoff_req_t                                  handoff_req_i,
    input olt_handoff_rsp_t                                  handoff_rsp_o,
    input logic                                              shadow_ready_i,
    input logic                                              csr_shadow_write_o,
    input logic             [   LaneWidth-1:0]               csr_lane_o,
    input logic             [   SlotWidth-1:0]               csr_slot_o,
    input logic                                              handoff_we_o,
    input logic             [ChannelWidth-1:0]               handoff_channel_o,
    input logic             [    NumLanes-1:0][NumSlots-1:0] pool_o,
    input logic             [    NumLanes-1:0][NumSlots-1:0] go_pend_o,
    input logic                                              event_valid_o,
    input logic             [ChannelWidth-1:0]               event_channel_o
);

  typedef logic [NumChannels-1:0] channel_set_t;

  // Decode the register accesses that the checks follow
  logic csr_open_q;
  logic csr_first;
  logic pool_word_write;
  logic [1:0] pool_word;
  logic desc_access;
  logic [ApbAddrWidth-1:0] desc_offset;
  logic [ChannelWidth-1:0] desc_channel;

  assign csr_first = csr_req_i.valid && !csr_open_q;
  assign pool_word = csr_req_i.addr[3:2];
  assign pool_word_write = csr_first && csr_req_i.write && csr_req_i.addr[ApbAddrWidth-1:4] ==
      (CtxBase[ApbAddrWidth-1:4] + 1'b1) && pool_word != 2'd3;
  assign desc_offset = csr_req_i.addr - DescBase;
  assign desc_access = csr_req_i.addr >= DescBase &&
      desc_offset < ApbAddrWidth'(NumChannels) * DescStride;
  assign desc_channel = desc_offset[ChannelWidth+6:7];

  // Pool bits as the register rules give them
  channel_set_t ref_pool_q;
  channel_set_t ref_pool_d;
  channel_set_t pool_set;
  channel_set_t pool_cleared;
  logic [3*32-1:0] pool_padded;

  always_comb begin
    pool_padded = (3 * 32)'(ref_pool_q);
    pool_padded[32*pool_word+:32] = csr_req_i.wdata;
    ref_pool_d = pool_word_write ? pool_padded[NumChannels-1:0] : ref_pool_q;
    pool_set = pool_word_write ? ref_pool_d & ~ref_pool_q : '0;
    pool_cleared = pool_word_write ? ref_pool_q & ~ref_pool_d : '0;
    if (handoff_we_o) begin
      ref_pool_d[handoff_channel_o] = 1'b0;
    end
  end

  // Follow each hand-off from its take to its answer
  logic handoff_open_q;
  logic handoff_take;
  channel_set_t pool_flat;
  logic handoff_wait;
  channel_set_t idle_now;
  channel_set_t snap_q;
  channel_set_t apb_cleared_q;
  channel_set_t owned_q;
  logic kill_seen_q;
  logic loaded_q;
  logic [ChannelWidth-1:0] loaded_channel_q;
  logic desc_write_q;
  logic [ChannelWidth-1:0] desc_channel_q;

  assign handoff_take = handoff_req_i.valid && !handoff_open_q && !kill_i;
  assign handoff_wait = handoff_req_i.valid && !handoff_rsp_o.done && shadow_ready_i && !kill_i;
  assign idle_now = ~(go_pend_o | starting_i | active_i);
  assign pool_flat = pool_o;

  // The hand-off owns the lowest pooled idle channel of its take from the take until that
  // channel's GO is pending, or until a soft reset or an answer without a load
  logic owner_open_q;
  logic owner_now;
  channel_set_t take_free;
  channel_set_t owner_set;
  channel_set_t go_flat;
  logic [ChannelWidth-1:0] owner_channel;

  assign take_free = ref_pool_q & idle_now;
  assign owner_set = handoff_take ? take_free : snap_q;
  assign go_flat   = go_pend_o;

  always_comb begin
    owner_channel = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (owner_set[c]) begin
        owner_channel = ChannelWidth'(c);
      end
    end
  end

  assign owner_now = !kill_i && (handoff_take ? take_free != '0 :
      owner_open_q && !(loaded_q && go_flat[owner_channel]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_open_q <= 1'b0;
      ref_pool_q <= '0;
      handoff_open_q <= 1'b0;
      snap_q <= '0;
      apb_cleared_q <= '0;
      owned_q <= '0;
      kill_seen_q <= 1'b0;
      loaded_q <= 1'b0;
      loaded_channel_q <= '0;
      desc_write_q <= 1'b0;
      desc_channel_q <= '0;
      owner_open_q <= 1'b0;
    end else begin
      csr_open_q <= csr_req_i.valid && !csr_rsp_o.ready;
      ref_pool_q <= ref_pool_d;
      if (csr_first) begin
        desc_write_q   <= csr_req_i.write && desc_access;
        desc_channel_q <= desc_channel;
      end
      owner_open_q <= owner_now && !(handoff_rsp_o.done && !handoff_rsp_o.ok);
      if (handoff_take) begin
        handoff_open_q <= 1'b1;
        snap_q <= ref_pool_q & idle_now;
        apb_cleared_q <= pool_cleared;
        kill_seen_q <= 1'b0;
        loaded_q <= 1'b0;
      end else begin
        apb_cleared_q <= apb_cleared_q | pool_cleared;
        kill_seen_q   <= kill_seen_q || kill_i;
      end
      if (handoff_rsp_o.done) begin
        handoff_open_q <= 1'b0;
      end
      if (handoff_we_o) begin
        loaded_q <= 1'b1;
        loaded_channel_q <= handoff_channel_o;
      end
      owned_q <= (owned_q & ~pool_set) |
          (handoff_we_o ? channel_set_t'(1) << handoff_channel_o : '0);
    end
  end

  // Exclusive ownership: APB writes no descriptor of a pooled channel
  ho_apb_no_row_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_shadow_write_o |-> !ref_pool_q[lane_channel(
      csr_lane_o, csr_slot_o
  )])
  else $error("assertion %m failed");

  ho_apb_no_ctrl_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o |-> !ref_pool_q[event_channel_o])
  else $error("assertion %m failed");

  ho_apb_refused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_rsp_o.ready && desc_write_q && ref_pool_q[desc_channel_q] |-> csr_rsp_o.err)
  else $error("assertion %m failed");

  // Exclusive ownership: from the take until its GO is pending, APB writes no descriptor
  // word and no GO, stop or ARM of the channel that the hand-off owns
  ho_owned_no_row_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_shadow_write_o && owner_now |-> lane_channel(
      csr_lane_o, csr_slot_o
  ) != owner_channel)
  else $error("assertion %m failed");

  ho_owned_no_ctrl_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_o && owner_now |-> event_channel_o != owner_channel)
  else $error("assertion %m failed");

  ho_owned_refused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      csr_rsp_o.ready && desc_write_q && owner_now && desc_channel_q == owner_channel |->
      csr_rsp_o.err)
  else $error("assertion %m failed");

  ho_load_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_we_o |-> idle_now[handoff_channel_o])
  else $error("assertion %m failed");

  // Exclusive ownership: a hand-off loads only a pooled idle channel, the lowest
  ho_load_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_we_o |-> snap_q[handoff_channel_o])
  else $error("assertion %m failed");

  ho_load_lowest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_we_o |-> (snap_q & ~(~channel_set_t'(0) << handoff_channel_o)) == '0)
  else $error("assertion %m failed");

  ho_load_still_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_we_o && !apb_cleared_q[handoff_channel_o] |->
      ref_pool_q[handoff_channel_o] && idle_now[handoff_channel_o])
  else $error("assertion %m failed");

  ho_load_clears_pool_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff_we_o |=> !pool_flat[$past(
      handoff_channel_o
  )])
  else $error("assertion %m failed");

  // Pool bits follow APB writes and hand-off loads only
  ho_pool_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_flat == ref_pool_q)
  else $error("assertion %m failed");

  ho_load_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_we_o |-> !owned_q[handoff_channel_o])
  else $error("assertion %m failed");

  // Answers
  ho_none_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_open_q && snap_q == '0 |-> !handoff_we_o && !(handoff_rsp_o.done && handoff_rsp_o.ok))
  else $error("assertion %m failed");

  ho_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_rsp_o.done && snap_q != '0 && !kill_seen_q && !kill_i |-> handoff_rsp_o.ok)
  else $error("assertion %m failed");

  ho_answer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_rsp_o.done |-> handoff_open_q && handoff_rsp_o.ok == loaded_q &&
      handoff_rsp_o.channel == (loaded_q ? loaded_channel_q : '0))
  else $error("assertion %m failed");

  // Progress: answered within AnswerBound cycles of a waiting cycle with the port ready
  ho_answer_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handoff_wait |-> ##[1:AnswerBound] (handoff_rsp_o.done || kill_i))
  else $error("assertion %m failed");

endmodule
