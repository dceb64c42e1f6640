// Lane start load and commit fields

module olt_lane_start
  import olt_pkg::*;
  import olt_track_pkg::*;
(
    input logic clk_i,
    input logic lane_clk_i,
    input logic rst_ni,

    // Armed store, written by the ARM fetch
    input logic                       armed_we_i,
    input logic       [SlotWidth-1:0] armed_slot_i,
    input olt_armed_t                 armed_i,

    // Stage 4: a commit reads its armed entry
    input logic                 s4_commit_i,
    input logic [SlotWidth-1:0] s4_slot_i,

    // Stage 5: the staging register holds its fields until the load's last stage, and the
    // lane has checked its valid bit at the read stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  olt_stage_t                  stage_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        s5_load_i,
    input  logic       [ SlotWidth-1:0] s5_slot_i,
    input  logic       [CountWidth-1:0] s5_lead_count_i,
    output olt_armed_t                  s5_update_o,

    // Stage 6: start values and the late and short checks, with the INT_LEN that
    // an ARM accepted before the load carries
    input  logic         [SlotWidth-1:0] s6_slot_i,
    input  logic         [ NumSlots-1:0] arm_early_i,
    input  olt_int_len_t [ NumSlots-1:0] arm_int_len_i,
    output olt_ctx_dyn_t                 s6_dyn_o,
    output olt_ctx_sig_t                 s6_sig_o,
    output logic                         s6_late_o,
    output logic                         s6_short_o,
    output olt_min_int_t                 s6_min_int_o,
    output logic                         s6_count_we_o
);

  `include "olt_assert.svh"

  // Armed boundary fields, on the free clock so that an ARM write never waits for the lane
  // clock
  olt_armed_t armed;

  olt_ram_1r1w #(
      .Width($bits(olt_armed_t)),
      .Depth(NumSlots),
      .Macro(1'b1)
  ) u_armed (
      .clk_i  (clk_i),
      .we_i   (armed_we_i),
      .waddr_i(armed_slot_i),
      .wdata_i(armed_i),
      .re_i   (s4_commit_i),
      .raddr_i(s4_slot_i),
      .rdata_o(armed)
  );

  // Take every update field at a load and the armed entry at a commit
  assign s5_update_o = s5_load_i ? stage_i.update : armed;

  // Start values from the staged start group
  olt_start_grp_t start;
  olt_ctx_dyn_t   start_dyn;
  olt_ctx_sig_t   start_sig;

  assign start = stage_i.start;

  always_comb begin
    start_dyn = '0;
    start_dyn.carr_phase = start.start_phase;
    start_dyn.carr_rate = stage_i.update.carr_rate;
    start_dyn.chip = start.start_chip;
    start_dyn.frac = start.start_frac;
    start_dyn.code_rate = stage_i.update.code_rate;
    start_dyn.epoch = start.start_epoch;
    start_dyn.sec = start.start_sec;
    start_dyn.gen_chip = start.start_chip;
    start_dyn.gen_sec = start.start_sec;
    start_dyn.lfsr[0] = start.lfsr[0].state;
    start_dyn.lfsr[1] = start.lfsr[1].state;
    start_dyn.rewind = RewindWidth'(RewindChips);
    start_sig.band = start.band;
    start_sig.code_src = start.code_src;
    start_sig.boc = start.boc;
    start_sig.disc = start.disc;
    start_sig.mem_slot = start.mem_slot;
    start_sig.sec_slot = start.sec_slot;
    start_sig.code_len = start.code_len;
    start_sig.sec_len = start.sec_len;
    for (int unsigned i = 0; i < 2; i++) begin
      start_sig.lfsr[i].taps = start.lfsr[i].taps;
      start_sig.lfsr[i].stages = start.lfsr[i].stages;
      start_sig.lfsr[i].init = start.lfsr[i].init;
      start_sig.lfsr[i].reset_chip = start.lfsr[i].reset_chip;
    end

    // Start at START_COUNT, or at the take frame's count plus the start lead
    start_sig.start_count = start.start_at_count ? start.start_count : s5_lead_count_i;
  end

  // Compare the start sample with the start lead in two halves over two stages
  logic count_hi_less_q;
  logic count_hi_equal_q;
  logic count_lo_less_q;
  logic start_at_count_q;

  always_ff @(posedge lane_clk_i) begin
    count_hi_less_q <= start.start_count[CountWidth-1:32] < s5_lead_count_i[CountWidth-1:32];
    count_hi_equal_q <= start.start_count[CountWidth-1:32] == s5_lead_count_i[CountWidth-1:32];
    count_lo_less_q <= start.start_count[31:0] < s5_lead_count_i[31:0];
    start_at_count_q <= start.start_at_count;
    s6_dyn_o <= start_dyn;
    s6_sig_o <= start_sig;
  end

  assign s6_late_o = start_at_count_q && (count_hi_less_q || (count_hi_equal_q && count_lo_less_q));

  // Check INT_LEN x L of the loaded fields, then of an ARM written before the load
  logic own_short_q;

  always_ff @(posedge lane_clk_i) begin
    own_short_q <= start.code_len == '0 || integration_short(
        effective_int_len(stage_i.update.int_len), min_int_len(start.code_len)
    );
    s6_min_int_o <= min_int_len(start.code_len);
  end

  assign s6_short_o = own_short_q || (arm_early_i[s6_slot_i] && integration_short(
      arm_int_len_i[s6_slot_i], s6_min_int_o
  ));
  assign s6_count_we_o = !start_at_count_q;

`ifndef SYNTHESIS
  // Reduce the slot check to one bit, to avoid sampling the whole staging register on every
  // evaluation. The bit is public so that Verilator keeps it as a signal.
  logic stage_fields_held  /* verilator public_flat_rd */;

  assign stage_fields_held = !s5_load_i || stage_i.slot == s5_slot_i;
`endif

  `OLT_ASSERT(armed_write_read_a, !(armed_we_i && s4_commit_i && armed_slot_i == s4_slot_i), clk_i,
              rst_ni)
  `OLT_ASSERT(stage_fields_held_a, stage_fields_held, lane_clk_i, rst_ni)

endmodule
