// Hand-off and APB ownership reference

module olt_handoff_ref
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               kill_i,
    input  logic             [    NumLanes-1:0][ NumSlots-1:0] starting_i,
    input  logic             [    NumLanes-1:0][ NumSlots-1:0] active_i,
    input  logic             [    NumLanes-1:0][ NumSlots-1:0] go_pend_i,
    input  olt_csr_req_t                                       csr_req_i,
    input  olt_csr_rsp_t                                       csr_rsp_i,
    input  olt_handoff_req_t                                   handoff_req_i,
    input  olt_handoff_rsp_t                                   handoff_rsp_i,
    input  logic                                               handoff_we_i,
    input  logic             [ChannelWidth-1:0]                handoff_channel_i,
    output logic                                               csr_open_o,
    output logic                                               csr_first_o,
    output logic                                               pool_word_write_o,
    output logic                                               desc_access_o,
    output logic             [ApbAddrWidth-1:0]                desc_offset_o,
    output logic             [ChannelWidth-1:0]                desc_channel_o,
    output logic                                               desc_write_o,
    output logic             [ChannelWidth-1:0]                desc_last_channel_o,
    output logic             [ NumChannels-1:0]                ref_pool_o,
    output logic             [ NumChannels-1:0]                idle_o,
    output logic                                               handoff_open_o,
    output logic             [ NumChannels-1:0]                snap_o,
    output logic             [ NumChannels-1:0]                apb_cleared_o,
    output logic             [ NumChannels-1:0]                owned_o,
    output logic                                               kill_seen_o,
    output logic                                               loaded_o,
    output logic             [ChannelWidth-1:0]                loaded_channel_o,
    output logic                                               owner_now_o,
    output logic             [ChannelWidth-1:0]                owner_channel_o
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
    if (handoff_we_i) begin
      ref_pool_d[handoff_channel_i] = 1'b0;
    end
  end

  // Follow each hand-off from its take to its answer
  logic handoff_open_q;
  logic handoff_take;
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
  assign idle_now = ~(go_pend_i | starting_i | active_i);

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
  assign go_flat   = go_pend_i;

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
      csr_open_q <= csr_req_i.valid && !csr_rsp_i.ready;
      ref_pool_q <= ref_pool_d;
      if (csr_first) begin
        desc_write_q   <= csr_req_i.write && desc_access;
        desc_channel_q <= desc_channel;
      end
      owner_open_q <= owner_now && !(handoff_rsp_i.done && !handoff_rsp_i.ok);

      // Hand-off take, loads and answer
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
      if (handoff_rsp_i.done) begin
        handoff_open_q <= 1'b0;
      end
      if (handoff_we_i) begin
        loaded_q <= 1'b1;
        loaded_channel_q <= handoff_channel_i;
      end
      owned_q <= (owned_q & ~pool_set) |
          (handoff_we_i ? channel_set_t'(1) << handoff_channel_i : '0);
    end
  end

  assign csr_open_o = csr_open_q;
  assign csr_first_o = csr_first;
  assign pool_word_write_o = pool_word_write;
  assign desc_access_o = desc_access;
  assign desc_offset_o = desc_offset;
  assign desc_channel_o = desc_channel;
  assign desc_write_o = desc_write_q;
  assign desc_last_channel_o = desc_channel_q;
  assign ref_pool_o = ref_pool_q;
  assign idle_o = idle_now;
  assign handoff_open_o = handoff_open_q;
  assign snap_o = snap_q;
  assign apb_cleared_o = apb_cleared_q;
  assign owned_o = owned_q;
  assign kill_seen_o = kill_seen_q;
  assign loaded_o = loaded_q;
  assign loaded_channel_o = loaded_channel_q;
  assign owner_now_o = owner_now;
  assign owner_channel_o = owner_channel;

endmodule
