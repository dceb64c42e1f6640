// Loop engine control and storage

module olt_loop_engine
  import olt_pkg::*;
  import olt_loop_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   srst_req_i,
    input  logic                                   dump_valid_i,
    output logic                                   dump_ready_o,
    input  olt_dump_t                              dump_i,
    input  olt_cfg_write_t                         cfg_write_i,
    output olt_commit_taken_t                      commit_taken_o,
    output logic                                   update_valid_o,
    output olt_update_t                            update_o,
    output logic                                   rec_valid_o,
    input  logic                                   rec_ready_i,
    output olt_dump_rec_t                          rec_o,
    input  olt_csr_req_t                           csr_req_i,
    output olt_csr_rsp_t                           csr_rsp_o,
    output logic                                   drop_o,
    output logic                                   gate_en_o,
    output logic                                   start_o,
    output olt_corr_t                [NumTaps-1:0] corr_o,
    output olt_disc_e                              disc_o,
    output logic                                   first_o,
    output logic                                   zero_o,
    output logic                                   hold_o,
    output logic                                   carr_reseed_o,
    output logic                                   code_reseed_o,
    output olt_hist_t                              hist_o,
    output olt_lock_state_t                        lock_o,
    output logic                  [EpochWidth-1:0] integration_time_o,
    output logic                                   time_change_o,
    output logic                  [           7:0] cn0_window_o,
    output olt_loop_cfg_t                          cfg_o,
    output olt_dump_t                              buffer_o,
    output olt_loop_integ_t                        integ_o,
    input  olt_cordic_req_t                        disc_cordic_req_i,
    input  olt_cordic_req_t                        lock_cordic_req_i,
    output olt_cordic_req_t                        cordic_req_o,
    input  logic                                   cordic_rsp_valid_i,
    input  olt_cordic_rsp_t                        cordic_rsp_i,
    input  logic signed           [ DiscWidth-1:0] phase_final_i,
    input  logic signed           [ DiscWidth-1:0] freq_final_i,
    input  logic signed           [ DiscWidth-1:0] code_final_i,
    input  olt_hist_t                              hist_final_i,
    input  olt_lock_state_t                        lock_final_i,
    input  logic signed           [ RateWidth-1:0] carr_rate_i,
    input  logic                                   carr_apply_i,
    input  logic                  [ RateWidth-1:0] code_rate_i,
    input  logic                                   code_apply_i,
    input  olt_loop_integ_t                        integ_final_i
);

  `include "olt_assert.svh"

  localparam int unsigned DumpWidth = $bits(olt_dump_t);
  localparam logic [ApbAddrWidth-1:0] DropCountAddr = LoopBase;
  localparam int unsigned ClearDelay = 1024;
  localparam int unsigned ClearDelayWidth = $clog2(ClearDelay + 1);

  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [TagWidth-1:0] tag;
    logic zero;
    logic [EpochWidth-1:0] integration_time;
    logic time_change;
  } top_stage_t;

  // Pipeline clock, gated while the engine holds no dump and none waits
  logic pipe_clk;
  logic gate_en;

  // Service grid
  logic [GridPhaseWidth-1:0] phase_q;
  logic running_q;
  logic accept;
  logic [TagWidth-1:0] tag_q;

  // Pipeline
  logic [LastStage:0] valid_q;
  top_stage_t [LastStage:0] stage_q;
  olt_dump_t dump_q;

  // Per-channel state
  logic [NumChannels-1:0] chan_valid_q;
  logic state_en;
  logic state_we;
  logic [StateAddrWidth-1:0] state_addr;
  olt_loop_state_t state_wdata;
  olt_loop_state_t state_rdata;
  logic [StateWidth-1:0] state_rdata_raw;

  // Dump buffer
  logic buffer_re;
  logic [TagWidth-1:0] buffer_raddr;
  logic [DumpWidth-1:0] buffer_rdata_raw;
  olt_dump_t buffer_rdata;

  // Configuration RAM and the copy of each dump's entry
  logic [CfgAddrWidth-1:0] cfg_waddr;
  logic [CfgAddrWidth-1:0] cfg_raddr;
  logic [CfgAddrWidth-1:0] cfg_accept_addr;
  logic [CfgWidth-1:0] cfg_rdata_raw;
  olt_loop_cfg_t cfg_rdata;
  logic cfg_hold_re;
  logic [TagWidth-1:0] cfg_hold_raddr;
  logic [CfgWidth-1:0] cfg_hold_rdata_raw;
  olt_loop_cfg_t cfg_hold_rdata;

  // Stage 0 decisions
  logic chan_valid;
  logic zero_power;
  logic carr_reseed;
  logic code_reseed;
  logic clear_all;
  olt_hist_t hist_eff;
  olt_lock_state_t lock_eff;

  // Stage 1 integration time
  logic [EpochWidth-1:0] prev_time_q;
  logic [EpochWidth-1:0] code_ms;
  logic [EpochWidth-1:0] int_len;
  logic [2*EpochWidth-1:0] time_product;
  logic [EpochWidth-1:0] integration_time;
  logic time_change;

  // Outputs
  logic update_valid_q;
  olt_update_t update_q;
  olt_dump_rec_t rec_q;
  logic drop_q;
  logic [31:0] drop_count_q;
  olt_csr_rsp_t csr_rsp_q;

  // Accept one dump per service interval
  assign dump_ready_o = running_q && (phase_q == '0);
  assign accept = dump_valid_i && dump_ready_o;

  // Open the gate for a waiting dump and keep it open until the last stage has emptied. The
  // enable is latched while the clock is low, so the accept edge already passes.
  assign gate_en = dump_valid_i || (valid_q != '0);

  olt_clk_gate u_pipe_gate (
      .clk_i(clk_i),
      .en_i (gate_en),
      .clk_o(pipe_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      running_q <= 1'b0;
      tag_q <= '0;
      valid_q <= '0;
    end else begin
      phase_q   <= phase_q + 1'b1;
      running_q <= 1'b1;
      valid_q   <= {valid_q[LastStage-1:0], accept};
      if (accept) begin
        tag_q <= tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (accept) begin
      dump_q <= dump_i;
      stage_q[0].channel <= dump_i.channel;
      stage_q[0].tag <= tag_q;
    end
    stage_q[0].zero <= '0;
    stage_q[0].integration_time <= '0;
    stage_q[0].time_change <= '0;
    for (int unsigned s = 1; s <= LastStage; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
    stage_q[1].zero <= zero_power;
    stage_q[2].integration_time <= integration_time;
    stage_q[2].time_change <= time_change;
  end

  // Report a commit dump in its accept cycle
  assign commit_taken_o.valid = accept && dump_i.commit;
  assign commit_taken_o.channel = dump_i.channel;

  // Write configuration entries whenever they arrive
  assign cfg_waddr = cfg_addr(cfg_write_i.channel, cfg_write_i.select);
  assign cfg_raddr = cfg_addr(dump_q.channel, dump_q.cfg_select);
  assign cfg_accept_addr = cfg_addr(dump_i.channel, dump_i.cfg_select);

  // Read the dump's entry in the cycle after the accept. A fetch may rewrite the entry from
  // the next cycle on while the dump is still in the pipeline, so the entry is copied by tag
  // and never read again.
  olt_ram_1r1w #(
      .Width(CfgWidth),
      .Depth(CfgDepth),
      .Macro(1'b1)
  ) u_cfg (
      .clk_i  (clk_i),
      .we_i   (cfg_write_i.valid),
      .waddr_i(cfg_waddr),
      .wdata_i(cfg_write_i.cfg),
      .re_i   (valid_q[0]),
      .raddr_i(cfg_raddr),
      .rdata_o(cfg_rdata_raw)
  );

  assign cfg_rdata = olt_loop_cfg_t'(cfg_rdata_raw);

  olt_ram_1r1w #(
      .Width(CfgWidth),
      .Depth(BufferDepth)
  ) u_cfg_hold (
      .clk_i  (clk_i),
      .we_i   (valid_q[1]),
      .waddr_i(stage_q[1].tag),
      .wdata_i(cfg_rdata_raw),
      .re_i   (cfg_hold_re),
      .raddr_i(cfg_hold_raddr),
      .rdata_o(cfg_hold_rdata_raw)
  );

  assign cfg_hold_re = valid_q[StageConfig] || valid_q[StageLateConfig];
  assign cfg_hold_raddr = valid_q[StageConfig] ? stage_q[StageConfig].tag :
      stage_q[StageLateConfig].tag;
  assign cfg_hold_rdata = olt_loop_cfg_t'(cfg_hold_rdata_raw);

  // Keep the dump for the filter and the record. It is read back where the units need it
  // instead of being carried along the pipeline.
  olt_ram_1r1w #(
      .Width(DumpWidth),
      .Depth(BufferDepth)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(tag_q),
      .wdata_i(dump_i),
      .re_i   (buffer_re),
      .raddr_i(buffer_raddr),
      .rdata_o(buffer_rdata_raw)
  );

  assign buffer_re = valid_q[StageLateConfig] || valid_q[StageRecordRead];
  assign buffer_raddr = valid_q[StageLateConfig] ? stage_q[StageLateConfig].tag :
      stage_q[StageRecordRead].tag;

  assign buffer_rdata = olt_dump_t'(buffer_rdata_raw);

  // Schedule the state RAM: read at accept and before the filter, write at the end
  logic state_cmd_en_q;
  logic state_cmd_we_q;
  logic [StateAddrWidth-1:0] state_cmd_addr_q;

  // Register the pipeline's commands one cycle ahead so that the macro pins start at flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_cmd_en_q   <= 1'b0;
      state_cmd_we_q   <= 1'b0;
      state_cmd_addr_q <= '0;
    end else begin
      state_cmd_en_q <= valid_q[StageStateRead-1] || valid_q[StageWrite-1];
      state_cmd_we_q <= valid_q[StageWrite-1];
      state_cmd_addr_q <= valid_q[StageStateRead-1] ?
          StateAddrWidth'(stage_q[StageStateRead-1].channel) :
          StateAddrWidth'(stage_q[StageWrite-1].channel);
    end
  end

  // Dumps are taken in grid phase 0 only, where no pipeline command falls, so the phase
  // rather than the accept picks the address
  assign state_en   = accept || state_cmd_en_q;
  assign state_we   = state_cmd_we_q;
  assign state_addr = (phase_q == '0) ? StateAddrWidth'(dump_i.channel) : state_cmd_addr_q;

  olt_ram_1p #(
      .Width(StateWidth),
      .Depth(NumChannels)
  ) u_state (
      .clk_i  (clk_i),
      .en_i   (state_en),
      .we_i   (state_we),
      .addr_i (state_addr),
      .wdata_i(state_wdata),
      .rdata_o(state_rdata_raw)
  );

  assign state_rdata = olt_loop_state_t'(state_rdata_raw);

  // Decide reseeds and clears
  always_comb begin
    chan_valid = chan_valid_q[stage_q[0].channel];
    zero_power = 1'b1;
    for (int unsigned t = 0; t < NumTaps; t++) begin
      if ((dump_q.corr[t].i != '0) || (dump_q.corr[t].q != '0)) begin
        zero_power = 1'b0;
      end
    end
    carr_reseed = (dump_q.carr_mode == LoopHardware) &&
        (!chan_valid || (dump_q.carr_gen != state_rdata.carr_gen) ||
         (state_rdata.carr_mode == LoopFirmware));
    code_reseed = (dump_q.code_mode == LoopHardware) &&
        (!chan_valid || (dump_q.code_gen != state_rdata.code_gen) ||
         (state_rdata.code_mode == LoopFirmware));
    clear_all = !chan_valid || carr_reseed || code_reseed || dump_q.first;

    hist_eff.hvalid = state_rdata.hvalid && !clear_all && !zero_power;
    hist_eff.hist_i = state_rdata.hist_i;
    hist_eff.hist_q = state_rdata.hist_q;

    lock_eff.pcnt = clear_all ? '0 : state_rdata.pcnt;
    lock_eff.fcnt = clear_all ? '0 : state_rdata.fcnt;
    lock_eff.lock = clear_all ? '0 : state_rdata.lock;
    lock_eff.cn0 = clear_all ? '0 : state_rdata.cn0;
    lock_eff.wcnt = clear_all ? '0 : state_rdata.wcnt;
    lock_eff.wshift = state_rdata.wshift;
    lock_eff.sum_i = clear_all ? '0 : state_rdata.sum_i;
    lock_eff.sum_q = clear_all ? '0 : state_rdata.sum_q;
    lock_eff.power = clear_all ? '0 : state_rdata.power;
  end

  // Form the integration time once the configuration entry has been read. Its change rule
  // reaches the units in stage 2, ahead of the first use of the windows and the history.
  always_ff @(posedge pipe_clk) begin
    if (valid_q[0]) begin
      prev_time_q <= state_rdata.int_len;
    end
  end

  always_comb begin
    code_ms = (cfg_rdata.code_ms == '0) ? EpochWidth'(1) : cfg_rdata.code_ms;
    int_len = (dump_q.int_len == '0) ? EpochWidth'(1) : dump_q.int_len;
    time_product = (2 * EpochWidth)'(code_ms) * (2 * EpochWidth)'(int_len);
    integration_time = (time_product[2*EpochWidth-1:EpochWidth] != '0) ? '1 :
        time_product[EpochWidth-1:0];
    time_change = integration_time != prev_time_q;
  end

  // Drive the units
  assign gate_en_o = gate_en;
  assign start_o = valid_q[0];
  assign corr_o = dump_q.corr;
  assign disc_o = dump_q.disc;
  assign first_o = dump_q.first;
  assign zero_o = zero_power;
  assign hold_o = zero_power || dump_q.first;
  assign carr_reseed_o = carr_reseed;
  assign code_reseed_o = code_reseed;
  assign hist_o = hist_eff;
  assign lock_o = lock_eff;
  assign integration_time_o = stage_q[2].integration_time;
  assign time_change_o = stage_q[2].time_change;
  assign cn0_window_o = cfg_rdata.cn0_window;
  assign cfg_o = cfg_hold_rdata;
  assign buffer_o = buffer_rdata;
  assign integ_o = olt_loop_integ_t'({
    state_rdata.vel, state_rdata.acc, state_rdata.cint, state_rdata.cref
  });

  // Share the CORDIC between the discriminators and the lock detectors
  assign cordic_req_o = disc_cordic_req_i | lock_cordic_req_i;

  // Assemble the state word
  always_comb begin
    state_wdata.vel = integ_final_i.vel;
    state_wdata.acc = integ_final_i.acc;
    state_wdata.cint = integ_final_i.cint;
    state_wdata.cref = integ_final_i.cref;
    state_wdata.hvalid = hist_final_i.hvalid && !buffer_rdata.first;
    state_wdata.hist_i = hist_final_i.hist_i;
    state_wdata.hist_q = hist_final_i.hist_q;
    state_wdata.pcnt = lock_final_i.pcnt;
    state_wdata.fcnt = lock_final_i.fcnt;
    state_wdata.lock = lock_final_i.lock;
    state_wdata.cn0 = lock_final_i.cn0;
    state_wdata.wcnt = lock_final_i.wcnt;
    state_wdata.wshift = lock_final_i.wshift;
    state_wdata.sum_i = lock_final_i.sum_i;
    state_wdata.sum_q = lock_final_i.sum_q;
    state_wdata.power = lock_final_i.power;
    state_wdata.carr_gen = buffer_rdata.carr_gen;
    state_wdata.code_gen = buffer_rdata.code_gen;
    state_wdata.carr_mode = buffer_rdata.carr_mode;
    state_wdata.code_mode = buffer_rdata.code_mode;
    state_wdata.int_len = stage_q[StageWrite].integration_time;
  end

  // Clear the channel valid vector a fixed time after a tracking soft reset. Dumps taken
  // before the reset still pass through the pipeline and must see the old state, and the
  // first dump of a restarted channel comes far later.
  logic [ClearDelayWidth-1:0] clear_count_q;
  logic clear_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_count_q <= '0;
    end else if (srst_req_i) begin
      clear_count_q <= ClearDelayWidth'(ClearDelay);
    end else if (clear_count_q != '0) begin
      clear_count_q <= clear_count_q - 1'b1;
    end
  end

  assign clear_valid = clear_count_q == ClearDelayWidth'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_valid_q <= '0;
    end else if (clear_valid) begin
      chan_valid_q <= '0;
    end else if (valid_q[StageWrite]) begin
      chan_valid_q[stage_q[StageWrite].channel] <= 1'b1;
    end
  end

  // Send the update and offer the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= valid_q[StageWrite];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[StageWrite]) begin
      update_q.channel <= stage_q[StageWrite].channel;
      update_q.carr_rate <= carr_rate_i;
      update_q.carr_apply <= carr_apply_i;
      update_q.code_rate <= code_rate_i;
      update_q.code_apply <= code_apply_i;
      update_q.carr_gen <= buffer_rdata.carr_gen;
      update_q.code_gen <= buffer_rdata.code_gen;
      update_q.lock <= lock_final_i.lock;
      update_q.cn0 <= lock_final_i.cn0;

      rec_q <= '0;
      rec_q.count <= buffer_rdata.count;
      rec_q.channel <= stage_q[StageWrite].channel;
      rec_q.saturated <= buffer_rdata.saturated;
      rec_q.lock <= lock_final_i.lock;
      rec_q.zero_power <= stage_q[StageWrite].zero;
      rec_q.first <= buffer_rdata.first;
      rec_q.carr_gen <= buffer_rdata.carr_gen;
      rec_q.code_gen <= buffer_rdata.code_gen;
      rec_q.int_len <= buffer_rdata.int_len;
      rec_q.carr_mode <= buffer_rdata.carr_mode;
      rec_q.code_mode <= buffer_rdata.code_mode;
      rec_q.cn0 <= lock_final_i.cn0;
      rec_q.corr <= buffer_rdata.corr;
      rec_q.phase_disc <= phase_final_i;
      rec_q.freq_disc <= freq_final_i;
      rec_q.code_disc <= code_final_i;
      rec_q.carr_rate <= carr_rate_i;
      rec_q.code_rate <= code_rate_i;
    end
  end

  assign update_valid_o = update_valid_q;
  assign update_o = update_q;
  assign rec_valid_o = update_valid_q;
  assign rec_o = rec_q;

  // Count records the DMA could not take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
      drop_count_q <= '0;
    end else begin
      drop_q <= update_valid_q && !rec_ready_i;
      if (update_valid_q && !rec_ready_i && (drop_count_q != '1)) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
    end
  end

  assign drop_o = drop_q;

  // Answer register accesses one cycle after they arrive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_rsp_q <= '0;
    end else begin
      csr_rsp_q <= '0;
      if (csr_req_i.valid && !csr_rsp_q.ready) begin
        csr_rsp_q.ready <= 1'b1;
        if (csr_req_i.write ||
            (csr_req_i.addr[ApbAddrWidth-1:2] != DropCountAddr[ApbAddrWidth-1:2])) begin
          csr_rsp_q.err <= 1'b1;
        end else begin
          csr_rsp_q.rdata <= drop_count_q;
        end
      end
    end
  end

  assign csr_rsp_o = csr_rsp_q;

  // Shared resources see one use per cycle
  `OLT_ASSERT_NEVER(state_cmd_phase_a, state_cmd_en_q && phase_q == '0, clk_i, rst_ni)
  `OLT_ASSERT(state_cmd_match_a,
              state_cmd_en_q == (valid_q[StageStateRead] || valid_q[StageWrite]), clk_i, rst_ni)
  `OLT_ASSERT(state_port_a, $onehot0({accept, valid_q[StageStateRead], valid_q[StageWrite]}),
              clk_i, rst_ni)
  `OLT_ASSERT(buffer_port_a, $onehot0({valid_q[StageLateConfig], valid_q[StageRecordRead]}), clk_i,
              rst_ni)
  `OLT_ASSERT(cfg_hold_port_a, $onehot0({valid_q[StageConfig], valid_q[StageLateConfig]}), clk_i,
              rst_ni)
  `OLT_ASSERT(
      cfg_write_range_a,
      !cfg_write_i.valid || ((int'(cfg_write_i.channel) < NumChannels) && (int'(cfg_write_i.select) < NumCfgEntries)),
      clk_i, rst_ni)
  `OLT_ASSERT(
      cfg_read_range_a,
      !accept || ((int'(dump_i.channel) < NumChannels) && (int'(dump_i.cfg_select) < NumCfgEntries)),
      clk_i, rst_ni)
  `OLT_ASSERT(commit_at_accept_a, !commit_taken_o.valid || accept, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(clear_in_flight_a, clear_valid && valid_q != '0, clk_i, rst_ni)

  // A dump's entry is not rewritten between its accept and its read
  `OLT_ASSERT_NEVER(cfg_accept_write_a,
                    accept && cfg_write_i.valid && (cfg_waddr == cfg_accept_addr), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(cfg_read_write_a, valid_q[0] && cfg_write_i.valid && (cfg_waddr == cfg_raddr),
                    clk_i, rst_ni)
  `OLT_ASSERT(cordic_port_a, !(disc_cordic_req_i.valid && lock_cordic_req_i.valid), clk_i, rst_ni)
  `OLT_ASSERT(cordic_idle_a, disc_cordic_req_i.valid || (disc_cordic_req_i == '0), clk_i, rst_ni)
  `OLT_ASSERT(cordic_idle_lock_a, lock_cordic_req_i.valid || (lock_cordic_req_i == '0), clk_i, rst_ni)

  // CORDIC results arrive where the units take them
  `OLT_ASSERT(
      cordic_schedule_a,
      !(valid_q[StagePromptAngle+CordicLatency] || valid_q[StageEarlyMag+CordicLatency] || valid_q[StageLateMag+CordicLatency] || valid_q[StageFllAngle+CordicLatency]) || cordic_rsp_valid_i,
      clk_i, rst_ni)

  // The register rules keep the integration time within the tables
  `OLT_ASSERT(integration_time_a, !valid_q[1] || (time_product[2*EpochWidth-1:EpochWidth] == '0),
              clk_i, rst_ni)

  // Dumps and register requests hold while they wait
  `OLT_ASSERT_STABLE_VALID(dump_stable_a, dump_valid_i, dump_ready_o, dump_i, clk_i, rst_ni)
  `OLT_ASSERT(csr_held_a, !(csr_rsp_q.ready && !csr_req_i.valid), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Copy the gated values on every edge of the free-running clock, as $past would. Each hold
  // check then samples one bit instead of the wide stage registers, which Verilator would copy
  // on every evaluation.
  top_stage_t [LastStage:0] stage_last_q;
  olt_dump_t dump_last_q;
  logic [EpochWidth-1:0] prev_time_last_q;
  logic signed [DiscWidth-1:0] phase_last_q;
  logic signed [DiscWidth-1:0] freq_last_q;
  logic signed [DiscWidth-1:0] code_last_q;
  olt_hist_t hist_last_q;
  olt_lock_state_t lock_last_q;
  olt_loop_integ_t integ_last_q;
  logic signed [RateWidth-1:0] carr_rate_last_q;
  logic [RateWidth-1:0] code_rate_last_q;
  olt_cordic_rsp_t cordic_rsp_last_q;

  always_ff @(posedge clk_i) begin
    stage_last_q <= stage_q;
    dump_last_q <= dump_q;
    prev_time_last_q <= prev_time_q;
    phase_last_q <= phase_final_i;
    freq_last_q <= freq_final_i;
    code_last_q <= code_final_i;
    hist_last_q <= hist_final_i;
    lock_last_q <= lock_final_i;
    integ_last_q <= integ_final_i;
    carr_rate_last_q <= carr_rate_i;
    code_rate_last_q <= code_rate_i;
    cordic_rsp_last_q <= cordic_rsp_i;
  end

  // Compare each group with its copy. The results are public so that Verilator keeps them as
  // signals and does not fold the wide compares back into the assertions.
  logic top_held  /* verilator public_flat_rd */;
  logic time_held  /* verilator public_flat_rd */;
  logic disc_held  /* verilator public_flat_rd */;
  logic lock_held  /* verilator public_flat_rd */;
  logic filter_held  /* verilator public_flat_rd */;
  logic cordic_held  /* verilator public_flat_rd */;

  assign top_held = stage_q == stage_last_q && dump_q == dump_last_q;
  assign time_held = prev_time_q == prev_time_last_q;
  assign disc_held = phase_final_i == phase_last_q && freq_final_i == freq_last_q
      && code_final_i == code_last_q && hist_final_i == hist_last_q;
  assign lock_held = lock_final_i == lock_last_q;
  assign filter_held = integ_final_i == integ_last_q && carr_rate_i == carr_rate_last_q
      && code_rate_i == code_rate_last_q;
  assign cordic_held = cordic_rsp_i == cordic_rsp_last_q;

  // Nothing in the pipeline moves on an edge that the gate held back
  `OLT_ASSERT(gate_hold_top_a, $past(gate_en) || top_held, clk_i, rst_ni)
  `OLT_ASSERT(gate_hold_time_a, $past(gate_en) || time_held, clk_i, rst_ni)
  `OLT_ASSERT(gate_hold_disc_a, $past(gate_en) || disc_held, clk_i, rst_ni)
  `OLT_ASSERT(gate_hold_lock_a, $past(gate_en) || lock_held, clk_i, rst_ni)
  `OLT_ASSERT(gate_hold_filter_a, $past(gate_en) || filter_held, clk_i, rst_ni)
  `OLT_ASSERT(gate_hold_cordic_a, $past(gate_en) || cordic_held, clk_i, rst_ni)
  `OLT_ASSERT(gate_open_a, !(accept || (valid_q != '0)) || gate_en, clk_i, rst_ni)

  // Track in-flight channels and their age
  logic [NumChannels-1:0] inflight_q;
  logic [BufferDepth-1:0][7:0] age_q;
  logic [BufferDepth-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      pending_q <= '0;
      age_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BufferDepth; b++) begin
        if (pending_q[b]) begin
          age_q[b] <= age_q[b] + 1'b1;
        end
      end
      if (valid_q[StageWrite]) begin
        inflight_q[stage_q[StageWrite].channel] <= 1'b0;
        pending_q[stage_q[StageWrite].tag] <= 1'b0;
      end
      if (accept) begin
        inflight_q[dump_i.channel] <= 1'b1;
        pending_q[tag_q] <= 1'b1;
        age_q[tag_q] <= '0;
      end
    end
  end

  `OLT_ASSERT(channel_once_a, !(accept && inflight_q[dump_i.channel]), clk_i, rst_ni)
  `OLT_ASSERT(tag_free_a, !(accept && pending_q[tag_q]), clk_i, rst_ni)
  for (genvar b = 0; b < BufferDepth; b++) begin : gen_age
    `OLT_ASSERT(latency_bound_a, !pending_q[b] || (age_q[b] < 8'(MaxLatency)), clk_i, rst_ni)
  end
`endif

endmodule
