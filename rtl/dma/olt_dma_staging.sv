// Dump record staging

module olt_dma_staging
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          read_slot_i,
    input  logic                          running_i,
    input  logic                          rec_valid_i,
    input  olt_dump_rec_t                 rec_i,
    output logic                          rec_ready_o,
    input  logic                          hold_off_i,
    input  logic                          flush_i,
    output logic                          head_valid_o,
    input  logic                          decide_i,
    input  logic                          accept_i,
    output logic                          beat_valid_o,
    output logic          [BeatWidth-1:0] beat_o,
    input  logic                          beat_pop_i,
    output logic                          idle_o
);

  `include "olt_assert.svh"

  localparam int unsigned RowAddrWidth = $clog2(StageRows);
  localparam int unsigned DecisionDepth = 8;
  localparam int unsigned DecisionPtrWidth = $clog2(DecisionDepth) + 1;

  // Incoming record
  logic [DumpRows-1:0][RowWidth-1:0] hold_q;
  logic hold_valid_q;
  logic hold_half_q;
  logic write_row;
  logic write_done;
  logic take;
  logic [StageRecWidth-1:0] wr_rec_q;
  logic [StageCountWidth-1:0] count_q;
  logic [StageCountWidth-1:0] undecided_q;
  logic free;

  // Write in even cycles and read in odd cycles
  assign write_row = !read_slot_i && hold_valid_q;
  assign write_done = write_row && hold_half_q;
  assign rec_ready_o = running_i && !hold_off_i && (count_q < StageCountWidth'(StageRecords))
      && (!hold_valid_q || write_done);
  assign take = rec_valid_i && rec_ready_o;

  always_ff @(posedge clk_i) begin
    if (take) begin
      hold_q <= rec_i;
    end
  end

  // Decisions taken at the head, one flag per record
  logic [DecisionDepth-1:0] accept_q;
  logic [DecisionPtrWidth-1:0] decide_ptr_q;
  logic [DecisionPtrWidth-1:0] read_ptr_q;
  logic decisions_full;
  logic decision_pending;
  logic head_accepted;

  assign decisions_full = (decide_ptr_q - read_ptr_q) == DecisionPtrWidth'(DecisionDepth);
  assign decision_pending = (decide_ptr_q != read_ptr_q);
  assign head_accepted = accept_q[read_ptr_q[DecisionPtrWidth-2:0]];
  assign head_valid_o = (undecided_q != '0) && !decisions_full;

  always_ff @(posedge clk_i) begin
    if (decide_i) begin
      accept_q[decide_ptr_q[DecisionPtrWidth-2:0]] <= accept_i;
    end
  end

  // Read the rows of accepted records and skip dropped ones
  logic [StageRecWidth-1:0] rd_rec_q;
  logic rd_half_q;
  logic rd_pending_q;
  logic read_row;
  logic [1:0] rows_held;
  logic skip;

  assign read_row = read_slot_i && decision_pending && head_accepted
      && ((rows_held + 2'(rd_pending_q)) < 2'd2);
  assign skip = decision_pending && !head_accepted;
  assign free = skip || (read_row && rd_half_q);

  // Staging RAM
  logic ram_en;
  logic [RowAddrWidth-1:0] ram_addr;
  logic [RowWidth-1:0] ram_rdata;

  assign ram_en   = write_row || read_row;
  assign ram_addr = write_row ? {wr_rec_q, hold_half_q} : {rd_rec_q, rd_half_q};

  olt_ram_1p #(
      .Width(RowWidth),
      .Depth(StageRows)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (write_row),
      .addr_i (ram_addr),
      .wdata_i(hold_q[hold_half_q]),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_half_q  <= 1'b0;
      wr_rec_q     <= '0;
      count_q      <= '0;
      undecided_q  <= '0;
      decide_ptr_q <= '0;
      read_ptr_q   <= '0;
      rd_rec_q     <= '0;
      rd_half_q    <= 1'b0;
      rd_pending_q <= 1'b0;
    end else if (flush_i) begin
      hold_valid_q <= 1'b0;
      hold_half_q  <= 1'b0;
      wr_rec_q     <= '0;
      count_q      <= '0;
      undecided_q  <= '0;
      decide_ptr_q <= '0;
      read_ptr_q   <= '0;
      rd_rec_q     <= '0;
      rd_half_q    <= 1'b0;
      rd_pending_q <= 1'b0;
    end else begin
      // Fill the RAM from the hold register
      if (take) begin
        hold_valid_q <= 1'b1;
        hold_half_q  <= 1'b0;
      end else if (write_done) begin
        hold_valid_q <= 1'b0;
      end

      if (write_row && !hold_half_q) begin
        hold_half_q <= 1'b1;
      end

      if (write_done) begin
        wr_rec_q <= wr_rec_q + 1'b1;
      end

      count_q <= count_q + StageCountWidth'(take) - StageCountWidth'(free);
      undecided_q <= undecided_q + StageCountWidth'(write_done) - StageCountWidth'(decide_i);

      if (decide_i) begin
        decide_ptr_q <= decide_ptr_q + 1'b1;
      end

      // Drain the decided records in order
      if (read_row) begin
        rd_half_q <= !rd_half_q;
      end

      if (free) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        rd_rec_q   <= rd_rec_q + 1'b1;
      end

      rd_pending_q <= read_row;
    end
  end

  olt_dma_rows u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_i      (rd_pending_q && !flush_i),
      .row_i       (ram_rdata),
      .count_o     (rows_held),
      .beat_valid_o(beat_valid_o),
      .beat_o      (beat_o),
      .beat_pop_i  (beat_pop_i)
  );

  // Nothing staged, read or buffered
  assign idle_o = (count_q == '0) && !rd_pending_q && (rows_held == '0);

  `OLT_ASSERT(decide_at_head_a, !decide_i || head_valid_o, clk_i, rst_ni)
  `OLT_ASSERT(count_bound_a, count_q <= StageCountWidth'(StageRecords), clk_i, rst_ni)
  `OLT_ASSERT(undecided_bound_a, undecided_q <= count_q, clk_i, rst_ni)
  `OLT_ASSERT(slots_alternate_a, !(write_row && read_row), clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(rec_valid_known_a, rec_valid_i, clk_i, rst_ni)

endmodule
