// Lane signal, start, accumulator and update banks

module olt_lane_ctx_acc
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,
    input logic gate_en_i,

    // Slot of the read stage
    input logic [SlotWidth-1:0] slot_i,

    // Reads, each addressed so that its word arrives in the stage that uses it
    input  logic                          s0_valid_i,
    input  logic                          s1_valid_i,
    input  logic                          s2_valid_i,
    input  logic                          s3_valid_i,
    output logic                          s1_band_o,
    output logic                          s1_boc_o,
    output olt_disc_e                     s1_disc_o,
    output logic         [CountWidth-1:0] s2_start_o,
    output olt_ctx_sig_t                  s3_gen_o,
    output olt_ctx_acc_t                  s3_acc_o,
    output olt_ctx_upd_t                  s4_upd_o,

    // Write-backs
    input logic                          s5_valid_i,
    input logic                          s5_load_i,
    input logic                          s5_run_i,
    input logic                          s5_last_i,
    input olt_ctx_acc_t                  s5_acc_i,
    input logic                          s6_valid_i,
    input logic                          s6_load_i,
    input logic                          s6_refused_i,
    input logic                          s6_take_i,
    input logic                          s6_commit_i,
    input logic         [CountWidth-1:0] s6_start_i,
    input olt_ctx_sig_t                  s6_sig_i,
    input olt_ctx_upd_t                  s6_upd_i
);

  `include "olt_assert.svh"

  // Banks of this partition are written back by stage 6 at the latest
  localparam int unsigned LastStage = 6;

  // Signal fields of the read stage
  typedef struct packed {
    logic band;
    logic boc;
    olt_disc_e disc;
  } sel_t;

  // Generator fields of the signal configuration
  typedef struct packed {
    olt_fetch_cfg_t fetch;
    olt_lfsr_def_t [1:0] lfsr;
  } gen_t;

  sel_t ctx_sel;
  gen_t ctx_gen;
  // No bank of this partition is read or written in stage 4
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LastStage:0][SlotWidth-1:0] stage_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic acc_we;
  olt_ctx_acc_t acc_wdata;
  logic sig_we;
  logic start_we;
  logic [CountWidth-1:0] start_wdata;
  logic upd_we;

  // Slot of each stage, on the free clock so that every lane presents the same slot. The dynamic
  // state banks hold a copy of this line up to stage 9.
  logic [LastStage:1][SlotWidth-1:0] slot_q;

  always_ff @(posedge clk_i) begin
    slot_q[1] <= slot_i;
    for (int unsigned k = 2; k <= LastStage; k++) begin
      slot_q[k] <= slot_q[k-1];
    end
  end

  assign stage_slot = {slot_q, slot_i};

  // Stage 5: clear the accumulators at a load or a dump, and mark the integration a load begins
  assign acc_we = s5_valid_i && (s5_load_i || s5_run_i);

  always_comb begin
    acc_wdata = (s5_load_i || s5_last_i) ? '0 : s5_acc_i;
    acc_wdata.first = s5_load_i || (!s5_last_i && s5_acc_i.first);
  end

  // Stage 6: write back a load or a commit
  logic s6_start_ok;

  assign s6_start_ok = s6_load_i && !s6_refused_i;
  assign sig_we = s6_valid_i && s6_start_ok;
  assign upd_we = s6_valid_i && (s6_start_ok || s6_commit_i);

  // The take keeps its frame's count plus the start lead for the late check at the load
  assign start_we = s6_valid_i && (s6_start_ok || s6_take_i);
  assign start_wdata = s6_take_i ? s6_start_i : s6_sig_i.start_count;

  // Gate the banks' clock with the lane's enable. The dynamic state banks and the lane datapath
  // have their own gates on the same enable, so no gated clock crosses between layouts.
  logic lane_clk;

  olt_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i (gate_en_i),
      .clk_o(lane_clk)
  );

  olt_bank_ram #(
      .Width($bits(sel_t))
  ) u_sel (
      .clk_i  (lane_clk),
      .rst_ni (rst_ni),
      .we_i   (sig_we),
      .waddr_i(stage_slot[6]),
      .wdata_i({s6_sig_i.band, s6_sig_i.boc, s6_sig_i.disc}),
      .re_i   (s0_valid_i),
      .raddr_i(stage_slot[0]),
      .rdata_o(ctx_sel)
  );

  olt_bank_ram #(
      .Width(CountWidth)
  ) u_start (
      .clk_i  (lane_clk),
      .rst_ni (rst_ni),
      .we_i   (start_we),
      .waddr_i(stage_slot[6]),
      .wdata_i(start_wdata),
      .re_i   (s1_valid_i),
      .raddr_i(stage_slot[1]),
      .rdata_o(s2_start_o)
  );

  olt_bank_ram #(
      .Width($bits(gen_t))
  ) u_gen (
      .clk_i(lane_clk),
      .rst_ni(rst_ni),
      .we_i(sig_we),
      .waddr_i(stage_slot[6]),
      .wdata_i({
        s6_sig_i.code_src,
        s6_sig_i.mem_slot,
        s6_sig_i.sec_slot,
        s6_sig_i.code_len,
        s6_sig_i.sec_len,
        s6_sig_i.lfsr
      }),
      .re_i(s2_valid_i),
      .raddr_i(stage_slot[2]),
      .rdata_o(ctx_gen)
  );

  olt_bank_ram #(
      .Width($bits(olt_ctx_acc_t))
  ) u_acc (
      .clk_i  (lane_clk),
      .rst_ni (rst_ni),
      .we_i   (acc_we),
      .waddr_i(stage_slot[5]),
      .wdata_i(acc_wdata),
      .re_i   (s2_valid_i),
      .raddr_i(stage_slot[2]),
      .rdata_o(s3_acc_o)
  );

  olt_bank_ram #(
      .Width($bits(olt_ctx_upd_t))
  ) u_upd (
      .clk_i  (lane_clk),
      .rst_ni (rst_ni),
      .we_i   (upd_we),
      .waddr_i(stage_slot[6]),
      .wdata_i(s6_upd_i),
      .re_i   (s3_valid_i),
      .raddr_i(stage_slot[3]),
      .rdata_o(s4_upd_o)
  );

  assign s1_band_o = ctx_sel.band;
  assign s1_boc_o  = ctx_sel.boc;
  assign s1_disc_o = ctx_sel.disc;

  always_comb begin
    s3_gen_o = '0;
    s3_gen_o.code_src = ctx_gen.fetch.code_src;
    s3_gen_o.mem_slot = ctx_gen.fetch.mem_slot;
    s3_gen_o.sec_slot = ctx_gen.fetch.sec_slot;
    s3_gen_o.code_len = ctx_gen.fetch.code_len;
    s3_gen_o.sec_len = ctx_gen.fetch.sec_len;
    s3_gen_o.lfsr = ctx_gen.lfsr;
  end

  // Context hazard: a bank is open for a slot from its read until the stage that writes it
  // back, and is never read for that slot while open. The tracking runs on the free clock and
  // forgets every pass when the lane clock stops, because only idle passes are then in flight.
  localparam int unsigned NumBanks = 5;
  localparam int unsigned BankSel = 0;
  localparam int unsigned BankStart = 1;
  localparam int unsigned BankGen = 2;
  localparam int unsigned BankAcc = 3;
  localparam int unsigned BankUpd = 4;

  logic [NumBanks-1:0] bank_read;
  logic [NumBanks-1:0][SlotWidth-1:0] bank_read_slot;
  logic [NumBanks-1:0] bank_done;
  logic [NumBanks-1:0][SlotWidth-1:0] bank_done_slot;
  logic [NumBanks-1:0][NumSlots-1:0] bank_open_q;

  assign bank_read[BankSel] = s0_valid_i;
  assign bank_read[BankStart] = s1_valid_i;
  assign bank_read[BankGen] = s2_valid_i;
  assign bank_read[BankAcc] = s2_valid_i;
  assign bank_read[BankUpd] = s3_valid_i;
  assign bank_read_slot[BankSel] = stage_slot[0];
  assign bank_read_slot[BankStart] = stage_slot[1];
  assign bank_read_slot[BankGen] = stage_slot[2];
  assign bank_read_slot[BankAcc] = stage_slot[2];
  assign bank_read_slot[BankUpd] = stage_slot[3];

  assign bank_done[BankSel] = s6_valid_i;
  assign bank_done[BankStart] = s6_valid_i;
  assign bank_done[BankGen] = s6_valid_i;
  assign bank_done[BankAcc] = s5_valid_i;
  assign bank_done[BankUpd] = s6_valid_i;
  assign bank_done_slot[BankSel] = stage_slot[6];
  assign bank_done_slot[BankStart] = stage_slot[6];
  assign bank_done_slot[BankGen] = stage_slot[6];
  assign bank_done_slot[BankAcc] = stage_slot[5];
  assign bank_done_slot[BankUpd] = stage_slot[6];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_open_q <= '0;
    end else if (kill_i || !gate_en_i) begin
      bank_open_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_done[b]) begin
          bank_open_q[b][bank_done_slot[b]] <= 1'b0;
        end
        if (bank_read[b]) begin
          bank_open_q[b][bank_read_slot[b]] <= 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `OLT_ASSERT(read_after_writeback_a,
                !(gate_en_i && bank_read[b]) || !bank_open_q[b][bank_read_slot[b]], clk_i, rst_ni)
  end

endmodule
