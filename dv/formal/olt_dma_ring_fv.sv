// DMA ring index proof harness

module olt_dma_ring_fv
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input olt_dma_cfg_t  cfg_i,
    input logic          layout_write_i,
    input logic          size_write_i,
    input logic          srst_req_i,
    input logic          alloc_i,
    input logic          drop_i,
    input olt_dma_resp_t resp_i
);

  localparam logic [IdxWidth-1:0] SizeMax = 16'd5;
`ifdef OLT_FV_MEAS_RING
  localparam int unsigned Blocks = MeasBlocks;
`else
  localparam int unsigned Blocks = DumpBlocks;
`endif

  olt_dma_status_t status;
  logic busy;
  logic idle;
  logic flush;
  logic accept;
  logic refuse;
  logic halted;
  logic [AxiAddrWidth-1:0] addr;
  logic irq;
  logic error;

  olt_dma_ring #(
      .RecordBlocks(Blocks)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .layout_write_i(layout_write_i),
      .size_write_i  (size_write_i),
      .status_o      (status),
      .srst_req_i    (srst_req_i),
      .srst_busy_o   (busy),
      .idle_i        (idle),
      .flush_o       (flush),
      .accept_o      (accept),
      .refuse_o      (refuse),
      .halted_o      (halted),
      .addr_o        (addr),
      .alloc_i       (alloc_i),
      .drop_i        (drop_i),
      .resp_i        (resp_i),
      .irq_o         (irq),
      .error_o       (error)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Distance from one index forward to another around the ring
  function automatic logic [IdxWidth-1:0] ahead(logic [IdxWidth-1:0] from, logic [IdxWidth-1:0] to,
                                                logic [IdxWidth-1:0] size);
    return (to >= from) ? to - from : to + size - from;
  endfunction

  // Records in flight and records not yet read
  logic [3:0] in_flight_q;
  logic [IdxWidth-1:0] unread_q;
  logic [IdxWidth-1:0] consumed;
  olt_dma_cfg_t cfg_q;
  logic layout_write_q;
  logic size_write_q;
  logic flush_q;

`ifdef OLT_FV_MEAS_RING
  // A measurement record has many bursts, so the ring can be idle between them
  (* anyseq *) logic idle_between;

  assign idle = (in_flight_q == '0) || idle_between;
`else
  assign idle = (in_flight_q == '0);
`endif
  assign consumed = ahead(cfg_q.rd_idx, cfg_i.rd_idx, cfg_i.size);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      unread_q    <= '0;
    end else begin
      if (flush) begin
        in_flight_q <= '0;
      end else begin
        in_flight_q <= in_flight_q + 4'(alloc_i) - 4'(resp_i.valid && resp_i.last);
      end
      if (flush || size_write_i) begin
        unread_q <= '0;
      end else begin
        unread_q <= unread_q + IdxWidth'(alloc_i)
            - ((flush_q || size_write_q || first_q) ? '0 : consumed);
      end
    end
  end

  // RD_IDX as the unread count has seen it
  logic [IdxWidth-1:0] rd_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q <= '0;
    end else begin
      rd_seen_q <= (flush || size_write_i) ? '0 : cfg_i.rd_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q          <= cfg_i;
    layout_write_q <= layout_write_i;
    size_write_q   <= size_write_i;
    flush_q        <= flush;
  end

  // Register rules: BASE and SIZE change only by a write while the ring is disabled and has
  // nothing in flight, a SIZE write clears RD_IDX, and RD_IDX moves forward over published
  // records or clears with the ring
  always_comb begin
    assume (!layout_write_i || (!cfg_i.enable && in_flight_q == '0));
    assume (!size_write_i || layout_write_i);
    assume (cfg_i.size == 16'd0 || (cfg_i.size >= 16'd2 && cfg_i.size <= SizeMax));
    assume (cfg_i.rd_idx < cfg_i.size || cfg_i.rd_idx == '0);
    if (first_q) begin
      assume (cfg_i.size == '0 && cfg_i.rd_idx == '0 && !cfg_i.enable);
    end else begin
      if (cfg_i.base != cfg_q.base) begin
        assume (layout_write_q);
      end
      if (cfg_i.size != cfg_q.size) begin
        assume (size_write_q && cfg_i.size >= 16'd2);
      end
      if (flush_q || size_write_q) begin
        assume (cfg_i.rd_idx == '0);
      end else begin
        assume (consumed <= ahead(cfg_q.rd_idx, status.wr_idx, cfg_i.size));
      end
    end
  end

  // Scheduler contract: it places a record only when the ring accepts, drops only when it
  // refuses, and a dump record is one burst with one response
  always_comb begin
    assume (!alloc_i || accept);
    assume (!drop_i || refuse);
    assume (!(alloc_i && drop_i));
    assume (!resp_i.valid || in_flight_q != '0);
`ifndef OLT_FV_MEAS_RING
    assume (!resp_i.valid || resp_i.last);
`endif
    assume (in_flight_q < 4'd8 || !alloc_i);
  end

  // Note an error response anywhere in the record being answered
  logic record_error_q;
  logic good_end;

  assign good_end = resp_i.valid && resp_i.last && !resp_i.resp[1] && !record_error_q
      && !status.halted && !busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_error_q <= 1'b0;
    end else if (flush || (resp_i.valid && resp_i.last)) begin
      record_error_q <= 1'b0;
    end else if (resp_i.valid && resp_i.resp[1]) begin
      record_error_q <= 1'b1;
    end
  end

  // WR_IDX as it was, and whether the last response of a clean record came back
  logic [IdxWidth-1:0] wr_prev_q;
  logic [IdxWidth-1:0] wr_step;
  logic good_end_q;
  logic cleared_q;

  assign wr_step = (wr_prev_q + 1'b1 >= cfg_i.size) ? '0 : wr_prev_q + 1'b1;

  always_ff @(posedge clk_i) begin
    wr_prev_q  <= status.wr_idx;
    good_end_q <= good_end;
    cleared_q  <= !rst_ni || flush || size_write_i;
  end

  logic [IdxWidth-1:0] alloc_ahead;
  logic [IdxWidth-1:0] wr_ahead;

  assign alloc_ahead = ahead(rd_seen_q, u_dut.alloc_q, cfg_i.size);
  assign wr_ahead = ahead(rd_seen_q, status.wr_idx, cfg_i.size);

  // Indices stay inside the ring
  dma_idx_below_size_a :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.alloc_q < cfg_i.size
      && status.wr_idx < cfg_i.size) || (u_dut.alloc_q == '0 && status.wr_idx == '0));

  // WR_IDX never passes the allocation index
  dma_wr_behind_alloc_a :
  assert property (@(posedge clk_i) !rst_ni || cfg_i.size < 16'd2 || wr_ahead <= alloc_ahead);

  // At most SIZE - 1 records unread, so no record is written over an unread one
  dma_full_check_a :
  assert property (@(posedge clk_i) !rst_ni || cfg_i.size < 16'd2 || (unread_q < cfg_i.size
      && alloc_ahead == unread_q));

  // WR_IDX moves one record on, and only after the last response of a record that had no
  // error response
  dma_publish_on_last_a :
  assert property (@(posedge clk_i) !rst_ni || first_q || cleared_q || status.wr_idx == wr_prev_q
      || (good_end_q && status.wr_idx == wr_step));

  // RD_IDX one and two cycles back
  logic [IdxWidth-1:0] rd_prev_q;
  logic [IdxWidth-1:0] rd_prev2_q;
  logic [IdxWidth-1:0] alloc_step;
  logic open;

  always_ff @(posedge clk_i) begin
    rd_prev_q  <= cfg_i.rd_idx;
    rd_prev2_q <= rd_prev_q;
  end

  assign alloc_step = (u_dut.alloc_q + 1'b1 >= cfg_i.size) ? '0 : u_dut.alloc_q + 1'b1;
  assign open = cfg_i.enable && !status.halted && !busy && cfg_i.size >= 16'd2;

  // A decision at an open ring sees RD_IDX as it stood one cycle earlier, no older and no newer
  dma_room_rule_a :
  assert property (@(posedge clk_i) !rst_ni || !(accept || refuse) || !open
      || (accept == (alloc_step != rd_prev_q)));

  // The ring fills, wraps and refuses a record when full
  dma_ring_full_c :
  cover property (@(posedge clk_i) rst_ni && cfg_i.size == SizeMax
      && unread_q == SizeMax - 1'b1 && refuse && cfg_i.enable);

  // A record is placed in the first cycle that sees the room a RD_IDX write freed
  dma_room_edge_c :
  cover property (@(posedge clk_i) rst_ni && accept && alloc_i && rd_prev_q != rd_prev2_q
      && alloc_step == rd_prev2_q);

  dma_ring_wrap_c :
  cover property (@(posedge clk_i) rst_ni && status.wr_idx == '0 && u_dut.alloc_q == 16'd1
      && cfg_i.rd_idx == SizeMax - 1'b1 && cfg_i.size == SizeMax);

endmodule
