// DMA ring state

module olt_dma_ring
  import olt_pkg::*;
  import olt_dma_pkg::*;
#(
    parameter int unsigned RecordBlocks = DumpBlocks
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  olt_dma_cfg_t                       cfg_i,
    input  logic                               layout_write_i,
    input  logic                               size_write_i,
    output olt_dma_status_t                    status_o,
    input  logic                               srst_req_i,
    output logic                               srst_busy_o,
    input  logic                               idle_i,
    output logic                               flush_o,
    output logic                               accept_o,
    output logic                               refuse_o,
    output logic                               halted_o,
    output logic            [AxiAddrWidth-1:0] addr_o,
    input  logic                               alloc_i,
    input  logic                               drop_i,
    input  olt_dma_resp_t                      resp_i,
    output logic                               irq_o,
    output logic                               error_o
);

  `include "olt_assert.svh"

  // A measurement record is 49 blocks, so its block index needs six bits above the record index
  localparam int unsigned ScaledWidth = IdxWidth + 6 + BlockShift;
  localparam int unsigned AddrStages = (RecordBlocks == 1) ? 2 : 3;
  localparam int unsigned SettleWidth = 2;

  logic [IdxWidth-1:0] alloc_q;
  logic [IdxWidth-1:0] alloc_next_q;
  logic [IdxWidth-1:0] wr_q;
  logic [IdxWidth-1:0] wr_next;
  logic room_q;
  logic settled;
  logic open;
  logic busy_q;
  logic halted_q;
  logic error_q;
  logic [1:0] bresp_q;
  logic record_failed_q;
  logic [31:0] drop_count_q;
  logic [1:0] drop_inc_q;
  logic [7:0] pending_q;
  logic [31:0] wait_q;
  logic irq_q;
  logic error_pulse_q;

  // Step an index with wrap at SIZE
  function automatic logic [IdxWidth-1:0] step(logic [IdxWidth-1:0] idx, logic [IdxWidth-1:0] size);
    logic [IdxWidth:0] next;
    next = {1'b0, idx} + 1'b1;
    return (next >= {1'b0, size}) ? '0 : next[IdxWidth-1:0];
  endfunction

  assign wr_next = step(wr_q, cfg_i.size);

  // Check for room one stage ahead
  // The next index and the room flag trail alloc_q by one and two cycles. Every alloc, flush or
  // layout write restarts the settle count, which outlasts both, so a decision never sees them stale.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_next_q <= '0;
      room_q       <= 1'b0;
    end else begin
      alloc_next_q <= step(alloc_q, cfg_i.size);
      room_q       <= (alloc_next_q != cfg_i.rd_idx) && (cfg_i.size >= 16'd2);
    end
  end

  // Take or refuse a record only once the address and room have settled
  assign open = cfg_i.enable && !halted_q && !busy_q;
  assign accept_o = settled && open && room_q;
  assign refuse_o = settled && !(open && room_q);
  assign halted_o = halted_q;

  // Record address, BASE + index x record size
  logic [ ScaledWidth-1:0] scaled;
  logic [ SettleWidth-1:0] settle_q;
  logic [AxiAddrWidth-1:0] addr_q;

  if (RecordBlocks == 1) begin : g_unit_blocks
    logic [IdxWidth-1:0] index_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q <= '0;
      end else begin
        index_q <= alloc_q;
      end
    end

    assign scaled = ScaledWidth'({index_q, {BlockShift{1'b0}}});
  end else begin : g_meas_blocks
    // Scale by 49 blocks as 32 + 16 + 1, one add per stage
    logic [IdxWidth+5:0] partial_q;
    logic [IdxWidth-1:0] index_q;
    logic [IdxWidth+5:0] blocks_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        partial_q <= '0;
        index_q   <= '0;
        blocks_q  <= '0;
      end else begin
        partial_q <= {alloc_q, 5'd0} + {1'b0, alloc_q, 4'd0};
        index_q   <= alloc_q;
        blocks_q  <= partial_q + (IdxWidth + 6)'(index_q);
      end
    end

    assign scaled = {blocks_q, {BlockShift{1'b0}}};

    `OLT_ASSERT(meas_blocks_a, RecordBlocks == 49, clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q   <= '0;
      settle_q <= '0;
    end else begin
      addr_q <= {cfg_i.base, {BlockShift{1'b0}}} + AxiAddrWidth'(scaled);
      if (alloc_i || layout_write_i || flush_o) begin
        settle_q <= '0;
      end else if (settle_q != SettleWidth'(AddrStages)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  assign addr_o  = addr_q;
  assign settled = (settle_q == SettleWidth'(AddrStages));

  // Write responses
  logic first_error;
  logic record_done;
  logic record_failed;
  logic publish;
  logic late_drop;

  assign first_error = resp_i.valid && resp_i.resp[1] && !halted_q && !busy_q;
  assign record_done = resp_i.valid && resp_i.last && !busy_q;
  assign record_failed = record_failed_q || first_error;
  assign publish = record_done && !record_failed && !halted_q;
  assign late_drop = record_done && !record_failed && halted_q;

  // Count drops, saturating, one cycle after they happen
  logic [32:0] drop_sum;

  assign drop_sum = {1'b0, drop_count_q} + 33'(drop_inc_q);

  // Interrupt coalescing
  logic [7:0] irq_count;
  logic count_hit;
  logic timeout_hit;
  logic notify;

  assign irq_count = (cfg_i.irq_count == '0) ? 8'd1 : cfg_i.irq_count;
  assign count_hit = publish && ((pending_q + 1'b1) >= irq_count);
  assign timeout_hit = (pending_q != '0) && (cfg_i.irq_timeout != '0) && (wait_q <= 32'd1);
  assign notify = count_hit || timeout_hit;

  // Soft reset ends once this ring has nothing in flight
  assign flush_o = busy_q && idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      alloc_q         <= '0;
      wr_q            <= '0;
      halted_q        <= 1'b0;
      error_q         <= 1'b0;
      bresp_q         <= '0;
      record_failed_q <= 1'b0;
      drop_count_q    <= '0;
      drop_inc_q      <= '0;
      pending_q       <= '0;
      wait_q          <= '0;
      irq_q           <= 1'b0;
      error_pulse_q   <= 1'b0;
    end else begin
      irq_q         <= notify && !flush_o;
      error_pulse_q <= first_error;
      drop_inc_q    <= 2'(drop_i) + 2'(late_drop);

      if (drop_sum[32]) begin
        drop_count_q <= '1;
      end else begin
        drop_count_q <= drop_sum[31:0];
      end

      if (flush_o) begin
        busy_q          <= 1'b0;
        alloc_q         <= '0;
        wr_q            <= '0;
        halted_q        <= 1'b0;
        error_q         <= 1'b0;
        bresp_q         <= '0;
        record_failed_q <= 1'b0;
        pending_q       <= '0;
        wait_q          <= '0;
      end else begin
        if (srst_req_i) begin
          busy_q <= 1'b1;
        end

        // A new SIZE starts both indices over
        if (size_write_i) begin
          alloc_q <= '0;
        end else if (alloc_i) begin
          alloc_q <= alloc_next_q;
        end

        if (first_error) begin
          halted_q <= 1'b1;
          error_q  <= 1'b1;
          bresp_q  <= resp_i.resp;
        end

        if (record_done) begin
          record_failed_q <= 1'b0;
        end else if (first_error) begin
          record_failed_q <= 1'b1;
        end

        if (size_write_i) begin
          wr_q <= '0;
        end else if (publish) begin
          wr_q <= wr_next;
        end

        // Start the timeout on the oldest unnotified record
        if (notify) begin
          pending_q <= '0;
        end else if (publish) begin
          pending_q <= pending_q + 1'b1;
        end

        if (pending_q == '0) begin
          wait_q <= cfg_i.irq_timeout;
        end else if (wait_q != '0) begin
          wait_q <= wait_q - 1'b1;
        end
      end
    end
  end

  assign srst_busy_o = busy_q;
  assign irq_o = irq_q;
  assign error_o = error_pulse_q;

  assign status_o.wr_idx = wr_q;
  assign status_o.bresp = bresp_q;
  assign status_o.halted = halted_q;
  assign status_o.error = error_q;
  assign status_o.drop_count = drop_count_q;

  `OLT_ASSERT(alloc_accepted_a, !alloc_i || accept_o, clk_i, rst_ni)
  `OLT_ASSERT(drop_refused_a, !drop_i || refuse_o, clk_i, rst_ni)
  `OLT_ASSERT(size_write_idle_a, !size_write_i || (!cfg_i.enable && !alloc_i && !resp_i.valid),
              clk_i, rst_ni)
  `OLT_ASSERT(settle_covers_room_a, !settled || (alloc_next_q == step(alloc_q, cfg_i.size)), clk_i,
              rst_ni)
  `OLT_ASSERT(drop_not_alloc_a, !(alloc_i && drop_i), clk_i, rst_ni)
  `OLT_ASSERT(wr_behind_alloc_a, !publish || (wr_q != alloc_q), clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(resp_valid_known_a, resp_i.valid, clk_i, rst_ni)

  // Decide on RD_IDX as it stood one cycle earlier
  `OLT_ASSERT(room_rule_a, settled && open && (cfg_i.size >= 16'd2) |-> accept_o == (step(
                           alloc_q, cfg_i.size) != $past(cfg_i.rd_idx)), clk_i, rst_ni)

endmodule
