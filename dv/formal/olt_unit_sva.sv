// Concurrent assertions for the arbiter, code SRAM, register file and requantizer

`include "olt_assert.svh"

module olt_code_arbiter_sva
  import olt_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumLanes-1:0] lane_valid_i,
    input logic                acq_valid_i,
    input logic                apb_valid_i,
    input logic [NumLanes-1:0] lane_grant_o,
    input logic                acq_grant_o,
    input logic                apb_grant_o
);

  localparam int unsigned LaneWaitBound = 10;
  localparam int unsigned TurnWaitBound = 7;
  localparam logic [1:0] SharedCycle = 2'd3;

  // Count cycles since reset, four to a round
  logic [1:0] cycle_q;
  logic shared_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign shared_cycle = cycle_q == SharedCycle;

  // Remember which of acquisition and APB had the last fourth cycle either used
  logic apb_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_due_q <= 1'b0;
    end else if (shared_cycle && acq_grant_o) begin
      apb_due_q <= 1'b1;
    end else if (shared_cycle && apb_grant_o) begin
      apb_due_q <= 1'b0;
    end
  end

  `OLT_ASSERT(arb_one_owner_a, $onehot0({lane_grant_o, acq_grant_o, apb_grant_o}), clk_i, rst_ni)
  `OLT_ASSERT(
      arb_grant_requested_a,
      (lane_grant_o & ~lane_valid_i) == '0 && (!acq_grant_o || acq_valid_i) && (!apb_grant_o || apb_valid_i),
      clk_i, rst_ni)
  `OLT_ASSERT(arb_lane_cycle_a, !shared_cycle && (|lane_valid_i) |-> |lane_grant_o, clk_i, rst_ni)
  `OLT_ASSERT(arb_shared_cycle_a, shared_cycle && (acq_valid_i || apb_valid_i)
                                  |-> acq_grant_o || apb_grant_o, clk_i, rst_ni)
  `OLT_ASSERT(arb_shared_turn_a, shared_cycle && acq_valid_i && apb_valid_i
                                 |-> apb_grant_o == apb_due_q && acq_grant_o == !apb_due_q, clk_i,
              rst_ni)
  `OLT_ASSERT(arb_lane_cycle_unused_a,
              !shared_cycle && (apb_grant_o || acq_grant_o)
              |-> !(|lane_valid_i) && (apb_grant_o || !apb_valid_i), clk_i, rst_ni)

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    `OLT_ASSERT(arb_lane_wait_a,
                lane_valid_i[l] |-> ##[0:LaneWaitBound] (lane_grant_o[l] || !lane_valid_i[l]),
                clk_i, rst_ni)
  end

  `OLT_ASSERT(arb_acq_wait_a, acq_valid_i |-> ##[0:TurnWaitBound] (acq_grant_o || !acq_valid_i),
              clk_i, rst_ni)
  `OLT_ASSERT(arb_apb_wait_a, apb_valid_i |-> ##[0:TurnWaitBound] (apb_grant_o || !apb_valid_i),
              clk_i, rst_ni)

endmodule

module olt_codemem_sva
  import olt_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input olt_code_req_t [NumLanes-1:0] lane_req_i,
    input logic          [NumLanes-1:0] lane_ready_o,
    input olt_code_rsp_t [NumLanes-1:0] lane_rsp_o,
    input olt_code_req_t                acq_req_i,
    input logic                         acq_ready_o,
    input olt_code_rsp_t                acq_rsp_o,
    input olt_csr_req_t                 csr_req_i,
    input olt_csr_rsp_t                 csr_rsp_o,
    input logic                         apb_grant
);

  localparam int unsigned Latency = 2;
  localparam int unsigned NumPorts = NumLanes + 1;
  localparam int unsigned LaneStallMax = 125;
  localparam int unsigned ApbStallMax = 10;

  logic [NumPorts-1:0] taken;
  logic [NumPorts-1:0][SlotWidth-1:0] taken_tag;
  logic [NumPorts-1:0][CodeAddrWidth-1:0] taken_addr;
  olt_code_rsp_t [NumPorts-1:0] rsp;

  for (genvar l = 0; l < NumLanes; l++) begin : g_port
    assign taken[l]      = lane_req_i[l].valid && lane_ready_o[l];
    assign taken_tag[l]  = lane_req_i[l].tag;
    assign taken_addr[l] = lane_req_i[l].addr;
    assign rsp[l]        = lane_rsp_o[l];
  end

  assign taken[NumLanes]      = acq_req_i.valid && acq_ready_o;
  assign taken_tag[NumLanes]  = acq_req_i.tag;
  assign taken_addr[NumLanes] = acq_req_i.addr;
  assign rsp[NumLanes]        = acq_rsp_o;

  // Model the words written over APB
  logic [31:0] word_q[CodeWords];
  logic [CodeWords-1:0] known_q;
  logic [CodeAddrWidth-1:0] csr_word;

  assign csr_word = csr_req_i.addr[CodeAddrWidth+1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (apb_grant && csr_req_i.write) begin
      known_q[csr_word] <= 1'b1;
      word_q[csr_word]  <= csr_req_i.wdata;
    end
  end

  // Carry the expected word along with each request
  logic [NumPorts-1:0][Latency-1:0] check_q;
  logic [NumPorts-1:0][Latency-1:0][31:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        check_q[p]  <= {check_q[p][0], taken[p] && known_q[taken_addr[p]]};
        expect_q[p] <= {expect_q[p][0], word_q[taken_addr[p]]};
      end
    end
  end

  // Responses in request order with their tags, none lost or duplicated
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    `OLT_ASSERT(cm_rsp_in_order_a,
                taken[p] |-> ##Latency(rsp[p].valid && rsp[p].tag == $past(taken_tag[p], Latency)),
                clk_i, rst_ni)
    `OLT_ASSERT(cm_rsp_requested_a, rsp[p].valid |-> $past(taken[p], Latency), clk_i, rst_ni)
    `OLT_ASSERT(cm_rsp_data_a,
                rsp[p].valid && check_q[p][Latency-1] |-> rsp[p].data == expect_q[p][Latency-1],
                clk_i, rst_ni)
  end

  // A lane request is taken within 125 cycles, and an APB window access is answered within
  // 10 cycles
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_stall
    `OLT_ASSERT(cm_lane_answer_a,
                lane_req_i[l].valid |-> ##[0:LaneStallMax] (lane_ready_o[l] || !lane_req_i[l].valid),
                clk_i, rst_ni)
  end

  `OLT_ASSERT(cm_apb_stall_a,
              csr_req_i.valid |-> ##[0:ApbStallMax] (csr_rsp_o.ready || !csr_req_i.valid), clk_i,
              rst_ni)

  `OLT_ASSERT(cm_apb_latency_a, apb_grant |-> ##Latency csr_rsp_o.ready, clk_i, rst_ni)

  // One APB access at a time, answered once with the word last written
  `OLT_ASSERT(cm_apb_once_a, apb_grant |-> ##Latency csr_rsp_o.ready, clk_i, rst_ni)
  `OLT_ASSERT(cm_apb_requested_a, csr_rsp_o.ready |-> $past(apb_grant, Latency) && csr_req_i.valid,
              clk_i, rst_ni)
  `OLT_ASSERT(
      cm_apb_data_a,
      csr_rsp_o.ready && !csr_req_i.write && known_q[csr_word] |-> csr_rsp_o.rdata == word_q[csr_word],
      clk_i, rst_ni)

endmodule

module olt_regs_sva
  import olt_pkg::*;
  import olt_regs_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [            31:0] prdata_o,
    input logic [             3:0] pstrb_i,
    input logic                    pready_o,
    input logic                    pslverr_o,
    input logic [     NumSrst-1:0] srst_req_o,
    input logic [     NumSrst-1:0] srst_busy_i,
    input logic [      NumIrq-1:0] irq_event_i,
    input logic [      NumIrq-1:0] irq_status_q,
    input logic [      NumIrq-1:0] irq_enable_q,
    input logic                    ctrl_enable_q,
    input logic [    NumUnits-1:0] unit_valid
);

  // Decode the soft reset that owns an address
  logic [NumSrst-1:0] target_srst;
  logic [NumSrst-1:0] srst_active;
  logic code_window;
  logic descriptor;
  logic [ApbAddrWidth-1:8] page;
  logic strobe_low;

  assign code_window = paddr_i[ApbAddrWidth-1:16] == 4'h1;
  assign descriptor = paddr_i >= 20'h0_1000 && paddr_i < 20'h0_4000;
  assign page = paddr_i[ApbAddrWidth-1:8];
  assign srst_active = srst_req_o | srst_busy_i;
  assign strobe_low = pwrite_i && pstrb_i != 4'hF;

  always_comb begin
    target_srst = '0;
    if (!code_window) begin
      target_srst[SrstTrack] = descriptor || page == 12'h006;
      target_srst[SrstAcq] = page == 12'h005;
      target_srst[SrstDumpRing] = page == 12'h002 && paddr_i[7:6] == 2'd0;
      target_srst[SrstMeasRing] = page == 12'h002 && paddr_i[7:6] == 2'd1;
    end
  end

  `OLT_ASSERT(regs_slverr_with_ready_a, pslverr_o |-> pready_o, clk_i, rst_ni)
  `OLT_ASSERT(regs_ready_in_access_a, pready_o |-> psel_i && penable_i, clk_i, rst_ni)
  `OLT_ASSERT(regs_refused_read_zero_a, pslverr_o |-> prdata_o == '0, clk_i, rst_ni)
  `OLT_ASSERT(regs_srst_stall_strobe_ok_a, pready_o && !strobe_low |-> ((srst_active | $past
                                           (srst_active)) & target_srst) == '0, clk_i, rst_ni)
  `OLT_ASSERT(regs_strobe_low_no_unit_a, strobe_low |-> unit_valid == '0, clk_i, rst_ni)
  `OLT_ASSERT(regs_refused_write_a, pready_o && pslverr_o && pwrite_i && $past(rst_ni)
                                    |-> ctrl_enable_q == $past(ctrl_enable_q)
                                    && irq_enable_q == $past(irq_enable_q)
                                    && srst_req_o == '0 && irq_status_q == ($past(irq_status_q)
                                    | $past(irq_event_i)), clk_i, rst_ni)
  `OLT_ASSERT(regs_w1c_event_wins_a, $past(rst_ni) |-> ($past(irq_event_i) & ~irq_status_q) == '0,
              clk_i, rst_ni)
  `OLT_ASSERT(regs_one_unit_a, $onehot0(unit_valid), clk_i, rst_ni)

  // A code SRAM window transfer ends with at most 10 wait states
  `OLT_ASSERT(apb_code_stall_a, psel_i && !penable_i && code_window |-> ##[1:11] pready_o, clk_i,
              rst_ni)


endmodule

module olt_dfe_requant_sva
  import olt_pkg::*;
  import olt_dfe_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            valid_i,
    input olt_dfe_sample_t sample_i,
    input logic            blank_i,
    input logic            valid_o,
    input olt_sample_t     sample_o
);

  `OLT_ASSERT(rq_range_a, sample_o.i >= -3'sd3 && sample_o.q >= -3'sd3, clk_i, rst_ni)
  `OLT_ASSERT(rq_blank_zero_a, valid_i && blank_i |=> valid_o && sample_o == '0, clk_i, rst_ni)
  `OLT_ASSERT(rq_sign_a, valid_i && !blank_i |=> (sample_o.i == '0 || (sample_o.i < 0) == ($past
                         (sample_i.i) < 0)) && (sample_o.q == '0 || (sample_o.q < 0) == ($past
                         (sample_i.q) < 0)), clk_i, rst_ni)

endmodule

module olt_dump_queue_sva
  import olt_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic      [       NumLanes-1:0] lane_valid_i,
    input logic      [      SlotWidth-1:0] lane_slot_i,
    input olt_dump_t [       NumLanes-1:0] lane_dump_i,
    input logic                            dump_valid_o,
    input logic                            dump_ready_i,
    input olt_dump_t                       dump_o,
    input logic      [ NumLanes-1:0][NumSlots-1:0] queued_i,
    input logic                            head_valid_i
);

  localparam int unsigned DrainBound = NumChannels * 8 + NumSlots;
  localparam int unsigned Depth = NumChannels;
  localparam int unsigned IndexWidth = $clog2(Depth);

  // Every accepted dump in arrival order, lanes of one cycle in lane order
  olt_dump_t ring_q[Depth];
  logic [IndexWidth-1:0] head_q;
  logic [IndexWidth:0] count_q;
  logic [NumLanes-1:0][NumSlots-1:0] queued_q;
  longint unsigned arrival_q[Depth];
  longint unsigned cycle_q;
  logic take;

  assign take = dump_valid_o && dump_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      count_q <= '0;
      queued_q <= '0;
      cycle_q <= 0;
    end else begin
      logic [IndexWidth:0] count;
      logic [IndexWidth-1:0] head;
      logic [NumLanes-1:0][NumSlots-1:0] queued;
      count  = count_q;
      head   = head_q;
      queued = queued_q;
      if (take && count != '0) begin
        queued[dump_o.channel/NumSlots][dump_o.channel%NumSlots] = 1'b0;
        head  = (head == IndexWidth'(Depth - 1)) ? '0 : head + 1'b1;
        count = count - 1'b1;
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_valid_i[l] && !queued_q[l][lane_slot_i]) begin
          ring_q[(int'(head)+int'(count))%Depth] <= lane_dump_i[l];
          arrival_q[(int'(head)+int'(count))%Depth] <= cycle_q;
          queued[l][lane_slot_i] = 1'b1;
          count = count + 1'b1;
        end
      end
      cycle_q <= cycle_q + 1;
      head_q <= head;
      count_q <= count;
      queued_q <= queued;
    end
  end

  // Nothing made up or duplicated, in arrival order and unchanged
  `OLT_ASSERT(dq_once_a, take |-> count_q != '0, clk_i, rst_ni)
  `OLT_ASSERT(dq_order_a, take && count_q != '0 |-> dump_o == ring_q[head_q], clk_i, rst_ni)

  // Nothing lost: the oldest dump leaves within the drain bound of its arrival
  `OLT_ASSERT(dq_drain_a, count_q != '0 |-> cycle_q - arrival_q[head_q] <= DrainBound, clk_i,
              rst_ni)

  // Nothing lost inside: a drained queue holds no dump that arrived and has not left
  logic empty;
  logic full;

  assign empty = queued_i == '0 && !head_valid_i && !dump_valid_o;
  assign full  = queued_i == '1;

  `OLT_ASSERT(dq_kept_a, empty |-> count_q == '0, clk_i, rst_ni)

  // Count fills and drains for the bench report
  logic filled_q;
  int unsigned fills_q;
  int unsigned drains_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= 1'b0;
      fills_q  <= 0;
      drains_q <= 0;
    end else if (full && !filled_q) begin
      filled_q <= 1'b1;
      fills_q  <= fills_q + 1;
    end else if (empty && filled_q) begin
      filled_q <= 1'b0;
      drains_q <= drains_q + 1;
    end
  end

  `OLT_COVER(dq_fill_c, full, clk_i, rst_ni)
  `OLT_COVER(dq_drain_c, filled_q && empty, clk_i, rst_ni)

endmodule
