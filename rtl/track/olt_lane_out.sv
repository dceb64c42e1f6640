// Lane dump, measurement and merge outputs

module olt_lane_out
  import olt_pkg::*;
  import olt_track_pkg::*;
#(
    parameter int unsigned LaneIndex = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Stage 1 values of the sample
    input logic                            s1_meas_i,
    input logic                            s1_merge_i,
    input logic                            s1_act_i,
    input logic         [   SlotWidth-1:0] s1_slot_i,
    input logic         [LatencyWidth-1:0] s1_count_i,
    // Only the measured fields and the last dump's count are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input olt_ctx_dyn_t                    s1_dyn_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input olt_lock_t                       s1_lock_i,
    input logic         [    Cn0Width-1:0] s1_cn0_i,
    input logic         [    GenWidth-1:0] s1_carr_gen_i,
    input logic         [    GenWidth-1:0] s1_code_gen_i,
    input logic signed  [   RateWidth-1:0] s1_carr_rate_i,
    input logic         [   RateWidth-1:0] s1_code_rate_i,

    // Stage 5 values of a dumping pass
    input logic                                s5_dump_i,
    input logic           [     SlotWidth-1:0] s5_slot_i,
    input logic           [    CountWidth-1:0] s5_count_i,
    input olt_ctx_acc_t                        s5_acc_i,
    input logic           [      GenWidth-1:0] s5_carr_gen_i,
    input logic           [      GenWidth-1:0] s5_code_gen_i,
    input logic signed    [     RateWidth-1:0] s5_carr_rate_i,
    input logic           [     RateWidth-1:0] s5_code_rate_i,
    input logic           [    EpochWidth-1:0] s5_int_len_i,
    input olt_disc_e                           s5_disc_i,
    input olt_loop_mode_e                      s5_carr_mode_i,
    input olt_loop_mode_e                      s5_code_mode_i,
    input logic           [CfgSelectWidth-1:0] s5_cfg_select_i,
    input logic                                s5_commit_i,

    // Dumps
    output logic      dump_valid_o,
    output olt_dump_t dump_o,

    // Measurement entries
    output logic            meas_we_o,
    output olt_meas_entry_t meas_entry_o,

    // Merges
    output logic                    merge_valid_o,
    output logic                    latency_valid_o,
    output logic [LatencyWidth-1:0] latency_o
);

  localparam logic [LaneWidth-1:0] Lane = LaneWidth'(LaneIndex);

  // Form the measurement entry from the values this sample uses
  olt_meas_entry_t entry;

  always_comb begin
    entry = '0;
    entry.channel = lane_channel(Lane, s1_slot_i);
    if (s1_act_i) begin
      entry.valid = 1'b1;
      entry.code_frac = s1_dyn_i.frac;
      entry.chip = s1_dyn_i.chip;
      entry.epoch_count = s1_dyn_i.epoch;
      entry.sec_index = s1_dyn_i.sec;
      entry.carr_phase = s1_dyn_i.carr_phase;
      entry.carr_cycles = s1_dyn_i.carr_cycles;
      entry.lock = s1_lock_i;
      entry.cn0 = s1_cn0_i;
      entry.carr_gen = s1_carr_gen_i;
      entry.code_gen = s1_code_gen_i;
      entry.carr_rate = s1_carr_rate_i;
      entry.code_rate = s1_code_rate_i;
    end
  end

  // Register the stage 2 outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_we_o <= 1'b0;
      merge_valid_o <= 1'b0;
      latency_valid_o <= 1'b0;
    end else begin
      meas_we_o <= s1_meas_i && !kill_i;
      merge_valid_o <= s1_merge_i && !kill_i;
      latency_valid_o <= s1_merge_i && s1_dyn_i.awaiting && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    meas_entry_o <= entry;
    latency_o <= s1_count_i + LatencyWidth'(1) - s1_dyn_i.dump_count;
  end

  // Assemble the dump of stage 5
  always_comb begin
    dump_o = '0;
    dump_o.channel = lane_channel(Lane, s5_slot_i);
    dump_o.count = s5_count_i;
    dump_o.corr = s5_acc_i.corr;
    dump_o.saturated = s5_acc_i.saturated;
    dump_o.first = s5_acc_i.first;
    dump_o.carr_gen = s5_carr_gen_i;
    dump_o.code_gen = s5_code_gen_i;
    dump_o.carr_rate = s5_carr_rate_i;
    dump_o.code_rate = s5_code_rate_i;
    dump_o.int_len = s5_int_len_i;
    dump_o.disc = s5_disc_i;
    dump_o.carr_mode = s5_carr_mode_i;
    dump_o.code_mode = s5_code_mode_i;
    dump_o.cfg_select = s5_cfg_select_i;
    dump_o.commit = s5_commit_i;
  end

  assign dump_valid_o = s5_dump_i;

endmodule
