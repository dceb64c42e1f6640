// Hand-off and APB ownership proof harness

module olt_handoff_fv
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned PortWait = 9,
    parameter int unsigned UsedChannels = 4
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               kill_i,
    input logic            [   SlotWidth-1:0] slot_i,
    input logic                               take_go_i,
    input logic                               take_stop_i,
    input logic            [UsedChannels-1:0] used_starting_i,
    input logic            [UsedChannels-1:0] used_active_i,
    input olt_csr_req_t                       csr_req_i,
    input logic                               handoff_valid_i,
    input logic                               shadow_ready_i,
    input logic                               csr_grant_i,
    input olt_desc_words_t                    csr_row_i,
    input logic                               handoff_grant_i
);

  localparam int unsigned ReadyCycles = 48;
  localparam int unsigned AnswerBound = PortWait + 3;

  typedef logic [NumChannels-1:0] channel_set_t;

  olt_handoff_req_t handoff_req;
  olt_handoff_rsp_t handoff_rsp;
  olt_csr_rsp_t csr_rsp;
  logic csr_row_done;
  logic csr_shadow_read;
  logic csr_shadow_write;
  logic csr_shadow_fetch;
  logic [LaneWidth-1:0] csr_lane;
  logic [SlotWidth-1:0] csr_slot;
  logic handoff_port_req;
  logic handoff_we;
  logic [ChannelWidth-1:0] handoff_channel;
  logic [NumLanes-1:0][NumSlots-1:0] pool;
  logic [NumLanes-1:0][NumSlots-1:0] go_pend;
  logic [NumLanes-1:0][NumSlots-1:0] stop_pend;
  logic [NumLanes-1:0][NumSlots-1:0] stopping;
  logic event_valid;
  logic [ChannelWidth-1:0] event_channel;

  assign handoff_req = '{valid: handoff_valid_i, desc: '0};

  // Only the first channels of lane 0 are used, so the others stay idle and unpooled
  logic [NumLanes-1:0] take_go;
  logic [NumLanes-1:0] take_stop;
  logic [NumLanes-1:0][NumSlots-1:0] starting_i;
  logic [NumLanes-1:0][NumSlots-1:0] active_i;

  assign take_go = NumLanes'(take_go_i);
  assign take_stop = NumLanes'(take_stop_i);
  assign starting_i = (NumLanes * NumSlots)'(used_starting_i);
  assign active_i = (NumLanes * NumSlots)'(used_active_i);

  olt_handoff_slice u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .kill_i            (kill_i),
      .slot_i            (slot_i),
      .take_go_i         (take_go),
      .take_stop_i       (take_stop),
      .starting_i        (starting_i),
      .active_i          (active_i),
      .csr_req_i         (csr_req_i),
      .csr_rsp_o         (csr_rsp),
      .handoff_req_i     (handoff_req),
      .handoff_rsp_o     (handoff_rsp),
      .shadow_ready_i    (shadow_ready_i),
      .csr_grant_i       (csr_grant_i),
      .csr_row_done_i    (csr_row_done),
      .csr_row_i         (csr_row_i),
      .csr_shadow_read_o (csr_shadow_read),
      .csr_shadow_write_o(csr_shadow_write),
      .csr_shadow_fetch_o(csr_shadow_fetch),
      .csr_lane_o        (csr_lane),
      .csr_slot_o        (csr_slot),
      .handoff_grant_i   (handoff_grant_i),
      .handoff_req_o     (handoff_port_req),
      .handoff_we_o      (handoff_we),
      .handoff_channel_o (handoff_channel),
      .pool_o            (pool),
      .go_pend_o         (go_pend),
      .stop_pend_o       (stop_pend),
      .stopping_o        (stopping),
      .event_valid_o     (event_valid),
      .event_channel_o   (event_channel)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Follow the register accesses, the pool bits and each hand-off
  logic csr_open_q;
  logic csr_first;
  logic pool_word_write;
  logic desc_access;
  logic [ApbAddrWidth-1:0] desc_offset;
  logic [ChannelWidth-1:0] desc_channel;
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
      .go_pend_i          (go_pend),
      .csr_req_i          (csr_req_i),
      .csr_rsp_i          (csr_rsp),
      .handoff_req_i      (handoff_req),
      .handoff_rsp_i      (handoff_rsp),
      .handoff_we_i       (handoff_we),
      .handoff_channel_i  (handoff_channel),
      .csr_open_o         (csr_open_q),
      .csr_first_o        (csr_first),
      .pool_word_write_o  (pool_word_write),
      .desc_access_o      (desc_access),
      .desc_offset_o      (desc_offset),
      .desc_channel_o     (desc_channel),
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

  // Keep what the assumptions and the bounds look back on
  logic csr_ready_q;
  olt_csr_req_t csr_req_q;
  logic [2:0] pool_write_age_q;
  logic load_last_q;
  logic [ChannelWidth-1:0] load_last_channel_q;
  logic ctrl_go_q;
  logic [$clog2(ReadyCycles+1)-1:0] ready_count_q;
  logic [$clog2(PortWait+2)-1:0] port_wait_q;
  logic [$clog2(AnswerBound+2)-1:0] answer_wait_q;
  logic handoff_valid_q;
  logic handoff_done_q;
  logic csr_grant_q;
  logic [NumLanes-1:0] take_go_q;
  logic [SlotWidth-1:0] slot_q;
  channel_set_t busy_q;
  channel_set_t pool_flat;

  assign pool_flat = pool;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      csr_ready_q <= 1'b0;
      pool_write_age_q <= '0;
      load_last_q <= 1'b0;
      load_last_channel_q <= '0;
      ctrl_go_q <= 1'b0;
      ready_count_q <= '0;
      port_wait_q <= '0;
      answer_wait_q <= '0;
      handoff_valid_q <= 1'b0;
      handoff_done_q <= 1'b0;
      csr_grant_q <= 1'b0;
      take_go_q <= '0;
      slot_q <= '0;
      busy_q <= '0;
    end else begin
      csr_ready_q <= csr_rsp.ready;
      csr_req_q   <= csr_req_i;
      pool_write_age_q <= {pool_write_age_q[1:0], pool_word_write};
      if (csr_first) begin
        ctrl_go_q <= csr_req_i.write && desc_access && desc_offset[6:2] == '0 && csr_req_i.wdata[0];
      end
      load_last_q <= handoff_we;
      load_last_channel_q <= handoff_channel;

      // Waits of the shadow port and of the answer
      if (ready_count_q != ($clog2(ReadyCycles + 1))'(ReadyCycles)) begin
        ready_count_q <= ready_count_q + 1'b1;
      end
      port_wait_q <= (handoff_port_req && shadow_ready_i && !handoff_grant_i) ?
          port_wait_q + 1'b1 : '0;
      answer_wait_q <= (handoff_valid_i && !handoff_rsp.done && shadow_ready_i && !kill_i) ?
          answer_wait_q + 1'b1 : '0;
      handoff_valid_q <= handoff_valid_i;
      handoff_done_q <= handoff_rsp.done;
      csr_grant_q <= csr_grant_i;
      take_go_q <= take_go;
      slot_q <= slot_i;
      busy_q <= starting_i | active_i;
    end
  end

  // Register port: a request is held until ready and drops for a cycle after it, and no
  // request is offered while the tracking soft reset runs
  always_comb begin
    if (first_q || csr_ready_q) begin
      assume (!csr_req_i.valid);
    end else if (csr_open_q) begin
      assume (csr_req_i == csr_req_q);
    end
    assume (!(kill_i && csr_req_i.valid));
    if (csr_req_i.valid && csr_req_i.write && csr_req_i.addr[ApbAddrWidth-1:8] ==
        CtxBase[ApbAddrWidth-1:8]) begin
      assume (csr_req_i.addr[7:2] != 6'h05 && csr_req_i.addr[7:2] != 6'h06);
      assume (csr_req_i.addr[7:2] != 6'h04 || csr_req_i.wdata[31:UsedChannels] == '0);
    end
    if (csr_req_i.valid && desc_access) begin
      assume (desc_channel < ChannelWidth'(UsedChannels));
    end
  end

  // Acquisition holds its request until the answer and drops it for a cycle after
  always_comb begin
    if (first_q || handoff_done_q) begin
      assume (!handoff_valid_i);
    end else if (handoff_valid_q) begin
      assume (handoff_valid_i);
    end
  end

  // Shadow port: ready within 48 cycles of reset and then for good, grants only what is
  // requested, and grants a waiting hand-off within PortWait cycles
  logic shadow_ready_q;

  always_ff @(posedge clk_i) begin
    shadow_ready_q <= rst_ni && shadow_ready_i;
  end

  always_comb begin
    if (shadow_ready_q || ready_count_q == ($clog2(ReadyCycles + 1))'(ReadyCycles)) begin
      assume (shadow_ready_i);
    end
    assume (!csr_grant_i ||
        ((csr_shadow_read || csr_shadow_write || csr_shadow_fetch) && shadow_ready_i && !kill_i));
    assume (csr_row_done == csr_grant_q);
    assume (!handoff_grant_i || (handoff_port_req && shadow_ready_i));
    assume (!(handoff_port_req && shadow_ready_i && !handoff_grant_i && port_wait_q >= ($clog2(
        PortWait + 2
    ))'(PortWait)));
  end

  // Lanes: take a start or stop only as shown, a start only of an idle channel, and a
  // channel leaves idle only after its start is taken
  channel_set_t taken_last;

  always_comb begin
    taken_last = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (take_go_q[l]) begin
        taken_last[lane_channel(LaneWidth'(l), slot_q)] = 1'b1;
      end
    end
  end

  always_comb begin
    assume (slot_i < SlotWidth'(NumSlots));
    for (int unsigned l = 0; l < NumLanes; l++) begin
      assume (!take_go[l] || (go_pend[l][slot_i] && !stopping[l][slot_i] &&
          !starting_i[l][slot_i] && !active_i[l][slot_i]));
      assume (!take_stop[l] || stop_pend[l][slot_i]);
    end
    assume (first_q || ((starting_i | active_i) & ~busy_q & ~taken_last) == '0);
  end

  // Exclusive ownership: APB writes no descriptor of a pooled channel
  ho_apb_no_row_write_a :
  assert property (@(posedge clk_i) !rst_ni || !(csr_shadow_write && ref_pool_q[lane_channel(
      csr_lane, csr_slot
  )]));

  ho_apb_no_ctrl_event_a :
  assert property (@(posedge clk_i) !rst_ni || !(event_valid && ref_pool_q[event_channel]));

  ho_apb_refused_a :
  assert property (@(posedge clk_i) !rst_ni ||
      !(csr_rsp.ready && desc_write_q && ref_pool_q[desc_channel_q] && !csr_rsp.err));

  // Exclusive ownership: from the take until its GO is pending, APB writes no descriptor
  // word and no GO, stop or ARM of the channel that the hand-off owns
  ho_owned_no_row_write_a :
  assert property (@(posedge clk_i) !rst_ni || !(csr_shadow_write && owner_now && lane_channel(
      csr_lane, csr_slot
  ) == owner_channel));

  ho_owned_no_ctrl_event_a :
  assert property (@(posedge clk_i) !rst_ni ||
      !(event_valid && owner_now && event_channel == owner_channel));

  ho_owned_refused_a :
  assert property (@(posedge clk_i) !rst_ni || !(csr_rsp.ready && desc_write_q && owner_now &&
      desc_channel_q == owner_channel && !csr_rsp.err));

  ho_load_idle_a :
  assert property (@(posedge clk_i) !rst_ni || !handoff_we || idle_now[handoff_channel]);

  // Exclusive ownership: a hand-off loads only a pooled idle channel
  ho_load_free_a :
  assert property (@(posedge clk_i) !rst_ni || !handoff_we || snap_q[handoff_channel]);

  ho_load_lowest_a :
  assert property (@(posedge clk_i) !rst_ni || !handoff_we ||
      (snap_q & ~(~channel_set_t'(0) << handoff_channel)) == '0);

  ho_load_still_free_a :
  assert property (@(posedge clk_i) !rst_ni || !handoff_we || apb_cleared_q[handoff_channel] ||
      (ref_pool_q[handoff_channel] && idle_now[handoff_channel]));

  ho_load_clears_pool_a :
  assert property (@(posedge clk_i) !rst_ni || !load_last_q || !pool_flat[load_last_channel_q]);

  // Pool bits follow APB writes and hand-off loads only
  ho_pool_exact_a :
  assert property (@(posedge clk_i) !rst_ni || pool_flat == ref_pool_q);

  ho_load_once_a :
  assert property (@(posedge clk_i) !rst_ni || !handoff_we || !owned_q[handoff_channel]);

  ho_none_free_a :
  assert property (@(posedge clk_i) !rst_ni || !handoff_open_q || snap_q != '0 ||
      !(handoff_we || (handoff_rsp.done && handoff_rsp.ok)));

  ho_found_a :
  assert property (@(posedge clk_i) !rst_ni || !handoff_rsp.done || handoff_rsp.ok ||
      snap_q == '0 || kill_seen_q || kill_i);

  ho_answer_a :
  assert property (@(posedge clk_i) !rst_ni || !handoff_rsp.done ||
      (handoff_open_q && handoff_rsp.ok == loaded_q &&
      handoff_rsp.channel == (loaded_q ? loaded_channel_q : '0)));

  // Register port: with the request gap, no access starts in the two cycles after a CH_POOL write
  ho_pool_write_gap_a :
  assert property (@(posedge clk_i) !rst_ni || !(csr_first && pool_write_age_q[1:0] != '0));

  // Progress: answered within PortWait + 3 cycles of a request with the port ready
  ho_answer_bound_a :
  assert property (@(posedge clk_i) !rst_ni || answer_wait_q <= ($clog2(
      AnswerBound + 2
  ))'(AnswerBound));

  // Reach the cases the properties are about
  ho_race_load_c :
  cover property (@(posedge clk_i) rst_ni && handoff_we && apb_cleared_q[handoff_channel]);

  ho_race_refused_c :
  cover property (@(posedge clk_i) rst_ni && csr_rsp.ready && csr_rsp.err && ctrl_go_q &&
      owner_now && desc_channel_q == owner_channel && apb_cleared_q[owner_channel]);

  ho_none_free_c :
  cover property (@(posedge clk_i) rst_ni && handoff_rsp.done && !handoff_rsp.ok && !kill_seen_q);

  ho_apb_refused_c :
  cover property (@(posedge clk_i) rst_ni && csr_rsp.ready && desc_write_q &&
      ref_pool_q[desc_channel_q]);

  ho_second_load_c :
  cover property (@(posedge clk_i) rst_ni && handoff_we && owned_q != '0);

  ho_pool_write_gap_c :
  cover property (@(posedge clk_i) rst_ni && csr_first && pool_write_age_q[2]);

  ho_answer_bound_c :
  cover property (@(posedge clk_i) rst_ni && handoff_rsp.done && answer_wait_q == ($clog2(
      AnswerBound + 2
  ))'(AnswerBound));

endmodule
