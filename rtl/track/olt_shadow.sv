// Shadow descriptor store

module olt_shadow
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned NumBanks = 2,
    parameter int unsigned LanesPerBank = Lanes / NumBanks
) (
    input logic clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic kill_i,

    // End of the clear after reset
    output logic ready_o,

    // Start sample written back by the lanes
    input logic [Lanes-1:0]                 count_we_i,
    input logic [Lanes-1:0][ SlotWidth-1:0] count_slot_i,
    input logic [Lanes-1:0][CountWidth-1:0] count_i,

    // Hand-off row write
    input  logic                            handoff_req_i,
    input  logic            [LaneWidth-1:0] handoff_lane_i,
    input  logic            [SlotWidth-1:0] handoff_slot_i,
    input  olt_desc_words_t                 handoff_row_i,
    output logic                            handoff_grant_o,

    // Register access: row read, word write or ARM fetch
    input  logic                                csr_read_i,
    input  logic                                csr_write_i,
    input  logic                                csr_fetch_i,
    input  logic            [    LaneWidth-1:0] csr_lane_i,
    input  logic            [    SlotWidth-1:0] csr_slot_i,
    input  logic            [DescWordWidth-1:0] csr_word_i,
    input  logic            [             31:0] csr_wdata_i,
    output logic                                csr_grant_o,
    output logic                                csr_done_o,
    output olt_desc_words_t                     csr_row_o,

    // Start fetch of each bank
    input  logic            [NumBanks-1:0]                fetch_req_i,
    input  logic            [NumBanks-1:0][LaneWidth-1:0] fetch_lane_i,
    input  logic            [NumBanks-1:0][SlotWidth-1:0] fetch_slot_i,
    output logic            [NumBanks-1:0]                fetch_grant_o,
    output logic            [NumBanks-1:0]                fetch_done_o,
    output olt_desc_words_t [NumBanks-1:0]                fetch_row_o
);

  `include "olt_assert.svh"

  localparam int unsigned RowWidth = $bits(olt_desc_words_t);
  localparam int unsigned Rows = LanesPerBank * NumSlots;
  localparam int unsigned RowAddrWidth = $clog2(Rows);
  localparam int unsigned BankSelect = $clog2(LanesPerBank);
  localparam int unsigned BankLaneWidth = (LanesPerBank > 1) ? BankSelect : 1;

  // The lane bit above the lane's index in its bank selects the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bank_of(logic [LaneWidth-1:0] lane);
    return (NumBanks > 1) ? lane[BankSelect] : 1'b0;
  endfunction

  function automatic logic [RowAddrWidth-1:0] row_of(logic [LaneWidth-1:0] lane,
                                                     logic [SlotWidth-1:0] slot);
    logic [BankLaneWidth-1:0] index;
    index = (LanesPerBank > 1) ? lane[BankLaneWidth-1:0] : '0;
    return RowAddrWidth'({index, 3'b000}) + RowAddrWidth'({index, 2'b00}) + RowAddrWidth'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Clear every row after reset, one row of each bank per cycle
  logic [RowAddrWidth-1:0] clear_row_q;
  logic clearing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_row_q <= '0;
      clearing_q  <= 1'b1;
    end else if (clearing_q) begin
      clear_row_q <= clear_row_q + RowAddrWidth'(1);
      clearing_q  <= clear_row_q != RowAddrWidth'(Rows - 1);
    end
  end

  assign ready_o = !clearing_q;

  // Start count write-backs waiting for the port. A load that completes reports S even when
  // the tracking soft reset follows it, so a write-back is taken and written during the reset.
  logic [Lanes-1:0] wb_valid_q;
  logic [Lanes-1:0][SlotWidth-1:0] wb_slot_q;
  logic [Lanes-1:0][CountWidth-1:0] wb_count_q;
  logic [Lanes-1:0] wb_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (count_we_i[l]) begin
          wb_valid_q[l] <= 1'b1;
        end else if (wb_start[l]) begin
          wb_valid_q[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (count_we_i[l]) begin
        wb_slot_q[l]  <= count_slot_i[l];
        wb_count_q[l] <= count_i[l];
      end
    end
  end

  // Port arbitration of each bank
  logic csr_bank;
  logic [NumBanks-1:0] csr_win;
  logic [NumBanks-1:0] fetch_free;
  logic [NumBanks-1:0] fetch_win;
  logic [NumBanks-1:0] rmw_q;
  logic [NumBanks-1:0] starved_q;
  logic cfg_turn_q;

  logic csr_req;

  assign csr_bank = bank_of(csr_lane_i);
  assign csr_req  = csr_read_i || csr_write_i || csr_fetch_i;

  // Per-bank port state
  logic [NumBanks-1:0] bank_en;
  logic [NumBanks-1:0] bank_we;
  logic [NumBanks-1:0][RowAddrWidth-1:0] bank_addr;
  olt_desc_words_t [NumBanks-1:0] bank_wdata;
  olt_desc_words_t [NumBanks-1:0] bank_rdata;
  logic [NumBanks-1:0] bank_wb;
  logic [NumBanks-1:0][BankLaneWidth-1:0] bank_wb_lane;
  logic [NumBanks-1:0] bank_handoff;

  // Write-backs first, then the hand-off, then the register port
  for (genvar b = 0; b < NumBanks; b++) begin : g_arbiter
    logic [LanesPerBank-1:0] wb_bank;

    assign wb_bank = wb_valid_q[b*LanesPerBank+:LanesPerBank];

    always_comb begin
      bank_wb[b] = 1'b0;
      bank_wb_lane[b] = '0;
      for (int l = LanesPerBank - 1; l >= 0; l--) begin
        if (wb_bank[l]) begin
          bank_wb[b] = 1'b1;
          bank_wb_lane[b] = BankLaneWidth'(l);
        end
      end
      if (clearing_q || rmw_q[b]) begin
        bank_wb[b] = 1'b0;
      end
      bank_handoff[b] = !clearing_q && !rmw_q[b] && !bank_wb[b] && handoff_req_i &&
          bank_of(handoff_lane_i) == 1'(b);
      csr_win[b] = !clearing_q && !rmw_q[b] && !bank_wb[b] && !bank_handoff[b] && csr_req &&
          csr_bank == 1'(b) && !(starved_q[b] && fetch_req_i[b]) && !kill_i;
      fetch_free[b] = !clearing_q && !rmw_q[b] && !bank_wb[b] && !bank_handoff[b] &&
          !csr_win[b] && fetch_req_i[b] && !kill_i;
    end
  end

  // One configuration write a cycle: the ARM fetch first, then the banks in turn
  logic csr_cfg;

  assign csr_cfg = csr_fetch_i && csr_win != '0;

  if (NumBanks > 1) begin : g_turn
    always_comb begin
      fetch_win = '0;
      if (!csr_cfg) begin
        if (fetch_free[cfg_turn_q]) begin
          fetch_win[cfg_turn_q] = 1'b1;
        end else if (fetch_free[!cfg_turn_q]) begin
          fetch_win[!cfg_turn_q] = 1'b1;
        end
      end
    end
  end else begin : g_single
    assign fetch_win = csr_cfg ? '0 : fetch_free;
  end

  assign csr_grant_o   = csr_win != '0;
  assign fetch_grant_o = fetch_win;

  // Row operations in flight, one per bank
  typedef struct packed {
    logic wb;
    logic [LaneWidth-1:0] lane;
    logic [SlotWidth-1:0] slot;
    logic csr;
    logic fetch;
    logic [DescWordWidth-1:0] word;
    logic [31:0] wdata;
    logic [CountWidth-1:0] count;
  } bank_op_t;

  bank_op_t [NumBanks-1:0] op_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [LaneWidth-1:0] wb_lane;
    olt_desc_words_t merged;

    if (LanesPerBank > 1) begin : g_wb_lane
      assign wb_lane = LaneWidth'({1'(b), bank_wb_lane[b]});
    end else begin : g_wb_lane_single
      assign wb_lane = LaneWidth'(b);
    end

    // Merge the write into the row read in the cycle before
    always_comb begin
      merged = bank_rdata[b];
      if (op_q[b].wb) begin
        merged[WordStartCountLo] = op_q[b].count[31:0];
        merged[WordStartCountHi] = op_q[b].count[CountWidth-1:32];
      end else begin
        merged[op_q[b].word] = op_q[b].wdata & desc_word_mask(32'(op_q[b].word));
      end
    end

    always_comb begin
      bank_en[b] = 1'b0;
      bank_we[b] = 1'b0;
      bank_addr[b] = '0;
      bank_wdata[b] = '0;
      if (clearing_q) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = clear_row_q;
      end else if (rmw_q[b]) begin
        bank_en[b] = 1'b1;
        bank_we[b] = 1'b1;
        bank_addr[b] = row_of(op_q[b].lane, op_q[b].slot);
        bank_wdata[b] = merged;
      end else if (bank_wb[b]) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = row_of(wb_lane, wb_slot_q[wb_lane]);
      end else if (bank_handoff[b]) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = row_of(handoff_lane_i, handoff_slot_i);
        for (int unsigned w = 0; w < NumDescWords; w++) begin
          bank_wdata[b][w] = handoff_row_i[w] & desc_word_mask(w);
        end
      end else if (csr_win[b]) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = row_of(csr_lane_i, csr_slot_i);
      end else if (fetch_win[b]) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = row_of(fetch_lane_i[b], fetch_slot_i[b]);
      end
    end

    olt_ram_1p #(
        .Width(RowWidth),
        .Depth(Rows),
        .Macro(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (bank_en[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );

    // The write half of a read-modify-write follows its read, whatever else waits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rmw_q[b] <= 1'b0;
        op_q[b] <= '0;
        starved_q[b] <= 1'b0;
      end else begin
        op_q[b].csr <= csr_win[b];
        op_q[b].fetch <= fetch_win[b];
        op_q[b].wb <= bank_wb[b];
        rmw_q[b] <= bank_wb[b] || (csr_win[b] && csr_write_i);
        if (bank_wb[b]) begin
          op_q[b].lane  <= wb_lane;
          op_q[b].slot  <= wb_slot_q[wb_lane];
          op_q[b].count <= wb_count_q[wb_lane];
        end else if (csr_win[b]) begin
          op_q[b].lane  <= csr_lane_i;
          op_q[b].slot  <= csr_slot_i;
          op_q[b].word  <= csr_word_i;
          op_q[b].wdata <= csr_wdata_i;
        end
        if (fetch_win[b] || !fetch_req_i[b]) begin
          starved_q[b] <= 1'b0;
        end else if (csr_win[b]) begin
          starved_q[b] <= 1'b1;
        end
      end
    end

    for (genvar l = 0; l < LanesPerBank; l++) begin : g_wb_start
      assign wb_start[b*LanesPerBank+l] = bank_wb[b] && bank_wb_lane[b] == BankLaneWidth'(l);
    end

    assign fetch_done_o[b] = op_q[b].fetch;
    assign fetch_row_o[b]  = bank_rdata[b];

    `OLT_ASSERT_NEVER(fetch_during_rmw_a, fetch_win[b] && rmw_q[b], clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_turn_q <= 1'b0;
    end else if (fetch_win != '0) begin
      cfg_turn_q <= !fetch_win[cfg_turn_q];
    end
  end

  // Register results: the row of a read or fetch, or the end of a write
  logic csr_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_bank_q <= 1'b0;
    end else if (csr_grant_o) begin
      csr_bank_q <= csr_bank;
    end
  end

  assign csr_done_o = op_q[csr_bank_q].csr;
  assign csr_row_o  = bank_rdata[csr_bank_q];

  `OLT_ASSERT_NEVER(count_lost_a, (count_we_i & wb_valid_q & ~wb_start) != '0, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Write-backs taken up to the soft reset's first cycle are written before it ends
  logic kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= 1'b0;
    end else begin
      kill_q <= kill_i;
    end
  end

  `OLT_ASSERT_NEVER(count_after_kill_a, kill_q && !kill_i && (wb_valid_q != '0 || rmw_q != '0),
                    clk_i, rst_ni)
  `OLT_ASSERT_NEVER(count_in_kill_a, kill_q && count_we_i != '0, clk_i, rst_ni)
`endif
  `OLT_ASSERT_NEVER(two_cfg_fetches_a, csr_cfg && fetch_win != '0, clk_i, rst_ni)
  `OLT_ASSERT(one_fetch_grant_a, $onehot0(fetch_win), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(handoff_in_clear_a, clearing_q && handoff_grant_o, clk_i, rst_ni)

  assign handoff_grant_o = bank_handoff != '0;

endmodule
