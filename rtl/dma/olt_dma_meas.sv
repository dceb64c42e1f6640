// Measurement record source

module olt_dma_meas
  import olt_pkg::*;
  import olt_dma_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               meas_valid_i,
    input  olt_meas_hdr_t                      meas_hdr_i,
    output logic                               meas_rd_en_o,
    output logic            [ChannelWidth-1:0] meas_rd_idx_o,
    input  olt_meas_entry_t                    meas_rd_data_i,
    output logic                               meas_release_o,
    input  logic                               accept_i,
    input  logic            [AxiAddrWidth-1:0] addr_i,
    input  logic                               refuse_i,
    input  logic                               halted_i,
    input  logic                               busy_i,
    input  logic                               idle_i,
    output logic                               alloc_o,
    output logic                               drop_o,
    output olt_dma_burst_t                     req_o,
    input  logic                               grant_i,
    output logic                               beat_valid_o,
    output logic            [   BeatWidth-1:0] beat_o,
    input  logic                               beat_pop_i,
    output logic                               active_o,
    output logic                               idle_o
);

  `include "olt_assert.svh"

  localparam logic [ChannelWidth-1:0] LastEntry = ChannelWidth'(Channels - 1);
  localparam int unsigned PageShift = $clog2(PageBytes);

  typedef enum logic {
    MeasIdle,
    MeasRun
  } meas_state_e;

  meas_state_e state_q;
  logic wait_low_q;
  logic released_q;
  logic release_q;
  logic start;
  logic abandon;
  logic finish;

  // Record start
  assign start   = (state_q == MeasIdle) && meas_valid_i && !wait_low_q && !busy_i;
  assign drop_o  = start && refuse_i;
  assign alloc_o = start && accept_i;

  // Bursts
  logic [ AxiAddrWidth-1:0] burst_addr_q;
  logic [MeasBeatWidth-1:0] remaining_q;
  logic [  PageBeatWidth:0] page_room;
  logic [MeasBeatWidth-1:0] beats;

  assign page_room = (PageBeatWidth + 1)'(PageBytes / BeatBytes)
      - (PageBeatWidth + 1)'(burst_addr_q[PageBeatWidth+BeatShift-1:BeatShift]);

  always_comb begin
    beats = MeasBeatWidth'(AxiMaxBeats);
    if (remaining_q < beats) begin
      beats = remaining_q;
    end
    if (page_room < (PageBeatWidth + 1)'(beats)) begin
      beats = MeasBeatWidth'(page_room);
    end
  end

  // Step within the 4 KB page and take the page increment only on a carry
  logic [PageShift:0] offset_next;
  logic [AxiAddrWidth-1:PageShift] page_next;
  logic [AxiAddrWidth-1:0] next_addr;

  assign offset_next = {1'b0, burst_addr_q[PageShift-1:0]}
      + (PageShift + 1)'({beats, {BeatShift{1'b0}}});
  assign page_next = burst_addr_q[AxiAddrWidth-1:PageShift] + 1'b1;
  assign next_addr = offset_next[PageShift] ? {page_next, offset_next[PageShift-1:0]}
      : {burst_addr_q[AxiAddrWidth-1:PageShift], offset_next[PageShift-1:0]};

  assign req_o.valid = (state_q == MeasRun) && (remaining_q != '0) && !halted_i && !busy_i;
  assign req_o.addr = burst_addr_q;
  assign req_o.len = LenWidth'(beats - 1'b1);
  assign req_o.last = (remaining_q == beats);

  // Rows: header halves, then one entry per row
  logic [MeasRowWidth-1:0] row_q;
  logic [ChannelWidth-1:0] entry_q;
  logic rd_pending_q;
  logic rd_last_q;
  logic [1:0] rows_held;
  logic room;
  logic push_header;
  logic push_blank;
  logic entry_present;
  logic read_entry;
  logic push;
  logic [RowWidth-1:0] push_row;
  logic [MeasHeaderRows-1:0][RowWidth-1:0] header_rows;

  assign header_rows = meas_hdr_i;
  assign room = (state_q == MeasRun) && !abandon && ((rows_held + 2'(rd_pending_q)) < 2'd2);
  assign push_header = room && (row_q < MeasRowWidth'(MeasHeaderRows));
  assign read_entry = room && !push_header && (row_q < MeasRowWidth'(MeasRows)) && entry_present;
  assign push = push_header || push_blank || (rd_pending_q && (state_q == MeasRun));
  assign push_row = push_header ? header_rows[row_q[0]] : (push_blank ? '0 : meas_rd_data_i);

  // Write the entries of channels that the build lacks as zero, without reading the latch
  if (Channels < NumChannels) begin : g_blank
    assign entry_present = (entry_q < ChannelWidth'(Channels));
    assign push_blank = room && !push_header && !rd_pending_q
        && (row_q < MeasRowWidth'(MeasRows)) && !entry_present;
  end else begin : g_no_blank
    assign entry_present = 1'b1;
    assign push_blank = 1'b0;
  end

  assign meas_rd_en_o = read_entry;
  assign meas_rd_idx_o = entry_q;

  // Abandon on halt or soft reset once this ring has nothing in flight
  assign abandon = (state_q == MeasRun) && (halted_i || busy_i) && idle_i;
  assign finish = (state_q == MeasRun) && (remaining_q == '0)
      && (row_q == MeasRowWidth'(MeasRows)) && !rd_pending_q && (rows_held == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= MeasIdle;
      wait_low_q   <= 1'b0;
      released_q   <= 1'b0;
      release_q    <= 1'b0;
      burst_addr_q <= '0;
      remaining_q  <= '0;
      row_q        <= '0;
      entry_q      <= '0;
      rd_pending_q <= 1'b0;
      rd_last_q    <= 1'b0;
    end else begin
      release_q    <= 1'b0;
      rd_pending_q <= read_entry;
      rd_last_q    <= read_entry && (entry_q == LastEntry);

      if (!meas_valid_i) begin
        wait_low_q <= 1'b0;
      end

      // Release the latch at a drop, after the last entry, or at an abandon
      if (drop_o || (rd_pending_q && rd_last_q && (state_q == MeasRun))
          || (abandon && !released_q)) begin
        release_q  <= 1'b1;
        released_q <= 1'b1;
        wait_low_q <= 1'b1;
      end

      if (alloc_o) begin
        state_q      <= MeasRun;
        released_q   <= 1'b0;
        burst_addr_q <= addr_i;
        remaining_q  <= MeasBeatWidth'(MeasBeats);
        row_q        <= '0;
        entry_q      <= '0;
      end else if (abandon || finish) begin
        state_q      <= MeasIdle;
        remaining_q  <= '0;
        rd_pending_q <= 1'b0;
        rd_last_q    <= 1'b0;
      end else begin
        if (grant_i) begin
          burst_addr_q <= next_addr;
          remaining_q  <= remaining_q - beats;
        end

        if (push_header || push_blank || read_entry) begin
          row_q <= row_q + 1'b1;
        end

        if (read_entry || push_blank) begin
          entry_q <= entry_q + 1'b1;
        end
      end
    end
  end

  assign meas_release_o = release_q;
  assign active_o = (state_q == MeasRun);
  assign idle_o = (state_q == MeasIdle) && !release_q && !wait_low_q;

  olt_dma_rows u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abandon),
      .push_i      (push && !abandon),
      .row_i       (push_row),
      .count_o     (rows_held),
      .beat_valid_o(beat_valid_o),
      .beat_o      (beat_o),
      .beat_pop_i  (beat_pop_i)
  );

  `OLT_ASSERT(grant_on_request_a, !grant_i || req_o.valid, clk_i, rst_ni)
  `OLT_ASSERT(read_while_held_a, !meas_rd_en_o || meas_valid_i, clk_i, rst_ni)
  `OLT_ASSERT(burst_in_page_a, !req_o.valid || ((PageBeatWidth + 1)'(beats) <= page_room), clk_i,
              rst_ni)
  `OLT_ASSERT(no_abandon_with_pending_pop_a, !(abandon && beat_pop_i), clk_i, rst_ni)
  `OLT_ASSERT(header_stable_a, !(meas_valid_i && $past(meas_valid_i)) || $stable(meas_hdr_i),
              clk_i, rst_ni)

endmodule
