// Acquisition replica generator

module olt_acq_replica
  import olt_pkg::*;
  import olt_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Configuration
    input olt_code_src_e                    code_src_i,
    input logic                             boc_i,
    input logic          [   ChipWidth-1:0] code_len_i,
    input logic          [MemSlotWidth-1:0] mem_slot_i,
    input olt_lfsr_cfg_t [             1:0] lfsr_i,

    // Start at a half-chip
    input logic                     start_i,
    input logic [HalfChipWidth-1:0] start_half_i,

    // Half-chip stream
    output logic valid_o,
    output logic bit_o,
    input  logic ready_i,

    // Code SRAM port
    output olt_code_req_t code_req_o,
    input  logic          code_ready_i,
    input  olt_code_rsp_t code_rsp_i,
    output logic          idle_o
);

  `include "olt_assert.svh"

  typedef enum logic [1:0] {
    RepIdle,
    RepForward,
    RepRun
  } rep_state_e;

  localparam int unsigned WordIndexWidth = ChipWidth - 5;
  localparam int unsigned FifoCountWidth = 3;

  rep_state_e state_q;
  logic [ChipWidth-1:0] chip_q;
  logic [ChipWidth-1:0] target_q;
  logic half_q;
  logic [LfsrWidth-1:0] state1_q;
  logic [LfsrWidth-1:0] state2_q;
  logic [2:0] generation_q;

  logic [ChipWidth-1:0] chip_next;
  logic take;

  assign chip_next = (chip_q == code_len_i - ChipWidth'(1)) ? '0 : chip_q + ChipWidth'(1);

  // Memory-code prefetch
  logic [WordIndexWidth-1:0] req_word_q;
  logic [FifoCountWidth-1:0] outstanding_q;
  logic [FifoCountWidth-1:0] fifo_count_q;
  logic [1:0] fifo_head_q;
  logic [1:0] fifo_tail_q;
  logic [ReplicaFifoDepth-1:0][31:0] fifo_q;
  logic req_fire;
  logic rsp_take;
  logic pop;
  logic [CodeAddrWidth-1:0] slot_base;
  logic [WordIndexWidth-1:0] req_word_next;
  logic [ChipWidth:0] req_word_end;

  assign slot_base = (CodeAddrWidth'(mem_slot_i) << 8) + (CodeAddrWidth'(mem_slot_i) << 6);
  assign req_word_end = {1'b0, req_word_q + WordIndexWidth'(1), 5'd0};
  assign req_word_next = (req_word_end >= (ChipWidth + 1)'(code_len_i)) ? '0 :
      req_word_q + WordIndexWidth'(1);

  // Keep a request until it is taken, even across a restart, so the port
  // sees a stable handshake. A stale response is dropped by its generation.
  logic req_valid_q;
  logic [SlotWidth-1:0] req_tag_q;
  logic [CodeAddrWidth-1:0] req_addr_q;
  logic req_issue;

  assign req_issue = (state_q == RepRun) && (code_src_i == CodeMemory) && !req_valid_q &&
      !start_i && !clear_i &&
      ((outstanding_q + fifo_count_q) < FifoCountWidth'(ReplicaFifoDepth));
  assign code_req_o.valid = req_valid_q;
  assign code_req_o.tag = req_tag_q;
  assign code_req_o.addr = req_addr_q;
  assign req_fire = req_valid_q && code_ready_i;
  assign rsp_take = code_rsp_i.valid && (code_rsp_i.tag == {1'b0, generation_q});

  // Output half-chip
  logic chip_value;

  always_comb begin
    if (code_src_i == CodeMemory) begin
      chip_value = fifo_q[fifo_head_q][chip_q[4:0]];
      valid_o = (state_q == RepRun) && (fifo_count_q != '0) && !start_i;
    end else begin
      chip_value = lfsr_chip(state1_q, state2_q, lfsr_i);
      valid_o = (state_q == RepRun) && !start_i;
    end
  end

  assign bit_o = chip_value ^ (boc_i & half_q);
  assign take = valid_o && ready_i;
  assign pop = take && half_q && (code_src_i == CodeMemory) &&
      ((chip_q[4:0] == 5'd31) || (chip_next == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RepIdle;
      chip_q <= '0;
      target_q <= '0;
      half_q <= 1'b0;
      state1_q <= '0;
      state2_q <= '0;
      generation_q <= '0;
      req_word_q <= '0;
      req_valid_q <= 1'b0;
      req_tag_q <= '0;
      req_addr_q <= '0;
      outstanding_q <= '0;
      fifo_count_q <= '0;
      fifo_head_q <= '0;
      fifo_tail_q <= '0;
    end else begin
      // Track responses in flight whatever the state
      outstanding_q <= outstanding_q + FifoCountWidth'(req_issue) -
          FifoCountWidth'(code_rsp_i.valid);
      fifo_count_q <= fifo_count_q + FifoCountWidth'(rsp_take) - FifoCountWidth'(pop);
      if (rsp_take) begin
        fifo_tail_q <= fifo_tail_q + 2'd1;
      end
      if (pop) begin
        fifo_head_q <= fifo_head_q + 2'd1;
      end
      if (req_fire) begin
        req_valid_q <= 1'b0;
      end
      if (req_issue) begin
        req_valid_q <= 1'b1;
        req_tag_q   <= {1'b0, generation_q};
        req_addr_q  <= slot_base + CodeAddrWidth'(req_word_q);
        req_word_q  <= req_word_next;
      end

      if (clear_i) begin
        state_q <= RepIdle;
        generation_q <= generation_q + 3'd1;
        fifo_count_q <= '0;
        fifo_head_q <= '0;
        fifo_tail_q <= '0;
      end else if (start_i) begin
        generation_q <= generation_q + 3'd1;
        fifo_count_q <= '0;
        fifo_head_q <= '0;
        fifo_tail_q <= '0;
        half_q <= start_half_i[0];
        if (code_src_i == CodeMemory) begin
          chip_q <= start_half_i[HalfChipWidth-1:1];
          req_word_q <= start_half_i[HalfChipWidth-1:6];
          state_q <= RepRun;
        end else begin
          chip_q   <= '0;
          target_q <= start_half_i[HalfChipWidth-1:1];
          state1_q <= lfsr_init(lfsr_i[0].init, lfsr_i[0].stages);
          state2_q <= lfsr_init(lfsr_i[1].init, lfsr_i[1].stages);
          state_q  <= RepForward;
        end
      end else begin
        case (state_q)
          RepForward: begin
            if (chip_q == target_q) begin
              state_q <= RepRun;
            end else begin
              chip_q   <= chip_next;
              state1_q <= lfsr_advance(state1_q, lfsr_i[0], chip_next);
              state2_q <= lfsr_advance(state2_q, lfsr_i[1], chip_next);
            end
          end
          RepRun: begin
            if (take) begin
              half_q <= ~half_q;
              if (half_q) begin
                chip_q   <= chip_next;
                state1_q <= lfsr_advance(state1_q, lfsr_i[0], chip_next);
                state2_q <= lfsr_advance(state2_q, lfsr_i[1], chip_next);
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      fifo_q[fifo_tail_q] <= code_rsp_i.data;
    end
  end

  assign idle_o = (outstanding_q == '0);

`ifndef SYNTHESIS
  // Words finished since the last start, and whether the FIFO has been full since then
  logic [1:0] pops_q;
  logic primed_q;
  logic mem_running;

  assign mem_running = state_q == RepRun && code_src_i == CodeMemory && !start_i && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pops_q   <= '0;
      primed_q <= 1'b0;
    end else if (start_i || clear_i) begin
      pops_q   <= '0;
      primed_q <= 1'b0;
    end else begin
      if (pop && pops_q != '1) begin
        pops_q <= pops_q + 2'd1;
      end
      if (fifo_count_q == FifoCountWidth'(ReplicaFifoDepth)) begin
        primed_q <= 1'b1;
      end
    end
  end

  // The code SRAM grants acquisition at least one cycle in eight, which these rely on
  `OLT_ASSERT(
      rep_primed_a,
      mem_running && pop && pops_q == 2'd2 |-> primed_q || fifo_count_q == FifoCountWidth'(ReplicaFifoDepth),
      clk_i, rst_ni)
  `OLT_ASSERT(rep_keeps_up_a, mem_running && primed_q |-> valid_o, clk_i, rst_ni)
`endif

  `OLT_ASSERT_NEVER(fifo_overflow_a,
                    rsp_take && (fifo_count_q == FifoCountWidth'(ReplicaFifoDepth)), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(response_unexpected_a, code_rsp_i.valid && (outstanding_q == '0), clk_i, rst_ni)
  `OLT_ASSERT_STABLE_VALID(request_stable_a, code_req_o.valid, code_ready_i, code_req_o.addr,
                           clk_i, rst_ni)

endmodule
