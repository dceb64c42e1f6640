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

  // Follow the pool bits and each hand-off
  logic desc_write_q;
  logic [ChannelWidth-1:0] desc_channel_q;
  channel_set_t ref_pool_q;
  channel_set_t idle_now;
  logic handoff_open_q;
  channel_set_t snap_q;
  channel_set_t apb_cleared_q;
  channel_set_t owned_q;
  logic kill_seen_q;
  logic loaded_q;
  logic [ChannelWidth-1:0] loaded_channel_q;
  logic owner_now;
  logic [ChannelWidth-1:0] owner_channel;

  olt_handoff_ref u_ref (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .kill_i             (kill_i),
      .starting_i         (starting_i),
      .active_i           (active_i),
      .go_pend_i          (go_pend_o),
      .csr_req_i          (csr_req_i),
      .csr_rsp_i          (csr_rsp_o),
      .handoff_req_i      (handoff_req_i),
      .handoff_rsp_i      (handoff_rsp_o),
      .handoff_we_i       (handoff_we_o),
      .handoff_channel_i  (handoff_channel_o),
      .csr_open_o         (),
      .csr_first_o        (),
      .pool_word_write_o  (),
      .desc_access_o      (),
      .desc_offset_o      (),
      .desc_channel_o     (),
      .desc_write_o       (desc_write_q),
      .desc_last_channel_o(desc_channel_q),
      .ref_pool_o         (ref_pool_q),
      .idle_o             (idle_now),
      .handoff_open_o     (handoff_open_q),
      .snap_o             (snap_q),
      .apb_cleared_o      (apb_cleared_q),
      .owned_o            (owned_q),
      .kill_seen_o        (kill_seen_q),
      .loaded_o           (loaded_q),
      .loaded_channel_o   (loaded_channel_q),
      .owner_now_o        (owner_now),
      .owner_channel_o    (owner_channel)
  );

  logic handoff_wait;
  channel_set_t pool_flat;

  assign handoff_wait = handoff_req_i.valid && !handoff_rsp_o.done && shadow_ready_i && !kill_i;
  assign pool_flat = pool_o;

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
