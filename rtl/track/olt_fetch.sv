// Start and ARM fetches from the shadow

module olt_fetch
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
    input logic [SlotWidth-1:0] slot_i,

    // Lane events of the read stage, in slot_i
    input logic [Lanes-1:0]                take_go_i,
    input logic [Lanes-1:0]                take_stop_i,
    input logic [Lanes-1:0]                stage_take_i,
    input logic [Lanes-1:0][ NumSlots-1:0] starting_i,
    // Lane events of later stages
    input logic [Lanes-1:0]                start_done_i,
    input logic [Lanes-1:0]                start_late_i,
    input logic [Lanes-1:0][SlotWidth-1:0] start_slot_i,
    input logic [Lanes-1:0]                commit_done_i,
    input logic [Lanes-1:0][SlotWidth-1:0] commit_slot_i,

    // Dumps written by the lanes and handed to the loop engine
    input logic [       Lanes-1:0]                     dump_valid_i,
    input logic [   SlotWidth-1:0]                     dump_slot_i,
    input logic [       Lanes-1:0][CfgSelectWidth-1:0] dump_select_i,
    input logic                                        handover_i,
    input logic [ChannelWidth-1:0]                     handover_channel_i,

    // Start fetch on the shadow port of each bank
    output logic            [NumBanks-1:0]                fetch_req_o,
    output logic            [NumBanks-1:0][LaneWidth-1:0] fetch_lane_o,
    output logic            [NumBanks-1:0][SlotWidth-1:0] fetch_slot_o,
    input  logic            [NumBanks-1:0]                fetch_grant_i,
    input  logic            [NumBanks-1:0]                fetch_done_i,
    input  olt_desc_words_t [NumBanks-1:0]                fetch_row_i,

    // ARM fetch of the register port
    input logic                            arm_done_i,
    input logic            [LaneWidth-1:0] arm_lane_i,
    input logic            [SlotWidth-1:0] arm_slot_i,
    input olt_desc_words_t                 arm_row_i,

    // Staging registers and armed stores of the lanes
    output olt_stage_t [Lanes-1:0]                stage_o,
    output logic       [Lanes-1:0]                armed_we_o,
    output logic       [Lanes-1:0][SlotWidth-1:0] armed_slot_o,
    output olt_armed_t                            armed_o,

    // Loop configuration into the loop engine
    output olt_cfg_write_t cfg_write_o
);

  `include "olt_assert.svh"

  // A consumed staging register keeps its fields until the lane's last stage
  localparam int unsigned HoldCycles = NumStages;
  localparam int unsigned HoldWidth = $clog2(HoldCycles + 1);

  typedef logic [Lanes-1:0][NumSlots-1:0] channel_vec_t;
  typedef logic [Lanes-1:0][NumSlots-1:0][CfgSelectWidth-1:0] select_vec_t;

  // The loop configuration goes to the loop engine, not to the lane
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic olt_armed_t boundary_fields(olt_update_grp_t update,
                                                 logic [CfgSelectWidth-1:0] select);
    olt_armed_t armed;
    armed.carr_rate = update.carr_rate;
    armed.code_rate = update.code_rate;
    armed.load_carr = update.load_carr;
    armed.load_code = update.load_code;
    armed.int_len = update.int_len;
    armed.spacing = update.spacing;
    armed.carr_mode = update.carr_mode;
    armed.code_mode = update.code_mode;
    armed.cfg_select = select;
    return armed;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fetch requests raised by the take
  channel_vec_t request_q;
  olt_stage_t [Lanes-1:0] stage_q;
  logic [Lanes-1:0][HoldWidth-1:0] hold_q;
  logic [Lanes-1:0] inflight_q;
  logic [Lanes-1:0] lane_free;

  for (genvar l = 0; l < Lanes; l++) begin : g_free
    assign lane_free[l] = !stage_q[l].valid && hold_q[l] == '0 && !inflight_q[l] &&
        request_q[l] != '0;
  end

  // Pick the lowest lane of each bank with a free staging register, then its lowest slot
  for (genvar b = 0; b < NumBanks; b++) begin : g_pick
    always_comb begin
      logic [LaneWidth-1:0] lane;
      fetch_req_o[b] = 1'b0;
      lane = LaneWidth'(b * LanesPerBank);
      for (int l = LanesPerBank - 1; l >= 0; l--) begin
        if (lane_free[b*LanesPerBank+l]) begin
          fetch_req_o[b] = 1'b1;
          lane = LaneWidth'(b * LanesPerBank + l);
        end
      end
      fetch_lane_o[b] = lane;
      fetch_slot_o[b] = '0;
      for (int s = NumSlots - 1; s >= 0; s--) begin
        if (request_q[lane][s]) begin
          fetch_slot_o[b] = SlotWidth'(s);
        end
      end
      if (kill_i) begin
        fetch_req_o[b] = 1'b0;
      end
    end
  end

  // Fetch of each bank from grant to row
  logic [NumBanks-1:0][LaneWidth-1:0] done_lane_q;
  logic [NumBanks-1:0][SlotWidth-1:0] done_slot_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (fetch_grant_i[b]) begin
        done_lane_q[b] <= fetch_lane_o[b];
        done_slot_q[b] <= fetch_slot_o[b];
      end
    end
  end

  // Row that writes the configuration this cycle
  logic row_valid;
  logic row_start;
  logic [LaneWidth-1:0] row_lane;
  logic [SlotWidth-1:0] row_slot;
  olt_desc_t row_desc;

  always_comb begin
    row_valid = arm_done_i;
    row_start = 1'b0;
    row_lane  = arm_lane_i;
    row_slot  = arm_slot_i;
    row_desc  = desc_from_words(arm_row_i);
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (fetch_done_i[b]) begin
        row_valid = 1'b1;
        row_start = 1'b1;
        row_lane  = done_lane_q[b];
        row_slot  = done_slot_q[b];
        row_desc  = desc_from_words(fetch_row_i[b]);
      end
    end
    if (kill_i) begin
      row_valid = 1'b0;
    end
  end

  // Configuration entries in use, per channel
  logic [Lanes-1:0][NumSlots-1:0] live_q;
  logic [Lanes-1:0][NumSlots-1:0] staged_q;
  logic [Lanes-1:0][NumSlots-1:0] armed_q;
  logic [Lanes-1:0][NumSlots-1:0] queued_q;
  select_vec_t current_sel_q;
  select_vec_t staged_sel_q;
  select_vec_t armed_sel_q;
  select_vec_t queued_sel_q;
  logic release_q;
  logic [ChannelWidth-1:0] release_channel_q;

  // Choose the entry that neither the running integration, a queued dump, an armed
  // commit nor a staged start names
  logic [NumCfgEntries-1:0] used;
  logic [CfgSelectWidth-1:0] row_select;

  always_comb begin
    used = '0;
    if (live_q[row_lane][row_slot]) begin
      used[current_sel_q[row_lane][row_slot]] = 1'b1;
    end
    if (staged_q[row_lane][row_slot]) begin
      used[staged_sel_q[row_lane][row_slot]] = 1'b1;
    end
    if (armed_q[row_lane][row_slot]) begin
      used[armed_sel_q[row_lane][row_slot]] = 1'b1;
    end
    if (queued_q[row_lane][row_slot]) begin
      used[queued_sel_q[row_lane][row_slot]] = 1'b1;
    end
    row_select = '0;
    for (int e = NumCfgEntries - 1; e >= 0; e--) begin
      if (!used[e]) begin
        row_select = CfgSelectWidth'(e);
      end
    end
  end

  // Loop configuration and armed store writes
  logic cfg_valid_q;
  logic [ChannelWidth-1:0] cfg_channel_q;
  logic [CfgSelectWidth-1:0] cfg_select_q;
  olt_loop_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_valid_q <= 1'b0;
      armed_we_o  <= '0;
    end else begin
      cfg_valid_q <= row_valid;
      armed_we_o  <= '0;
      if (row_valid && !row_start) begin
        armed_we_o[row_lane] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid) begin
      cfg_channel_q <= lane_channel(row_lane, row_slot);
      cfg_select_q <= row_select;
      cfg_q <= row_desc.update.loop_cfg;
      armed_o <= boundary_fields(row_desc.update, row_select);
      for (int unsigned l = 0; l < Lanes; l++) begin
        armed_slot_o[l] <= row_slot;
      end
    end
  end

  assign cfg_write_o = '{
          valid: cfg_valid_q,
          channel: cfg_channel_q,
          select: cfg_select_q,
          cfg: cfg_q
      };

  // Staging registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      hold_q <= '0;
      inflight_q <= '0;
      request_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (hold_q[l] != '0) begin
          hold_q[l] <= hold_q[l] - HoldWidth'(1);
        end
        if (stage_take_i[l]) begin
          stage_q[l].valid <= 1'b0;
          hold_q[l] <= HoldWidth'(HoldCycles);
        end
        if (take_stop_i[l]) begin
          request_q[l][slot_i] <= 1'b0;
        end
        if (take_go_i[l]) begin
          request_q[l][slot_i] <= 1'b1;
        end
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fetch_grant_i[b]) begin
          inflight_q[fetch_lane_o[b]] <= 1'b1;
          request_q[fetch_lane_o[b]][fetch_slot_o[b]] <= 1'b0;
        end
        if (fetch_done_i[b]) begin
          inflight_q[done_lane_q[b]] <= 1'b0;
        end
      end
      if (row_valid && row_start) begin
        stage_q[row_lane] <= '{
            valid: 1'b1,
            slot: row_slot,
            start: row_desc.start,
            update: boundary_fields(row_desc.update, row_select)
        };
      end
      if (kill_i) begin
        for (int unsigned l = 0; l < Lanes; l++) begin
          stage_q[l].valid <= 1'b0;
        end
        hold_q <= '0;
        request_q <= '0;
      end
    end
  end

  assign stage_o = stage_q;

  // Entry tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      staged_q <= '0;
      armed_q <= '0;
      queued_q <= '0;
      current_sel_q <= '0;
      staged_sel_q <= '0;
      armed_sel_q <= '0;
      queued_sel_q <= '0;
      release_q <= 1'b0;
      release_channel_q <= '0;
    end else begin
      // Queued dumps stay reserved one cycle past the hand-over, while the loop engine
      // reads their entry
      release_q <= handover_i;
      release_channel_q <= handover_channel_i;
      if (release_q) begin
        queued_q[channel_lane(release_channel_q)][channel_slot(release_channel_q)] <= 1'b0;
      end
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (dump_valid_i[l]) begin
          queued_q[l][dump_slot_i] <= 1'b1;
          queued_sel_q[l][dump_slot_i] <= dump_select_i[l];
        end
        if (stage_take_i[l] && !starting_i[l][slot_i]) begin
          staged_q[l][slot_i] <= 1'b0;
        end
        if (take_stop_i[l]) begin
          live_q[l][slot_i]   <= 1'b0;
          staged_q[l][slot_i] <= 1'b0;
          armed_q[l][slot_i]  <= 1'b0;
        end
        if (start_done_i[l]) begin
          staged_q[l][start_slot_i[l]] <= 1'b0;
          if (start_late_i[l]) begin
            armed_q[l][start_slot_i[l]] <= 1'b0;
          end else begin
            live_q[l][start_slot_i[l]] <= 1'b1;
            current_sel_q[l][start_slot_i[l]] <= staged_sel_q[l][start_slot_i[l]];
          end
        end
        if (commit_done_i[l]) begin
          armed_q[l][commit_slot_i[l]] <= 1'b0;
          current_sel_q[l][commit_slot_i[l]] <= armed_sel_q[l][commit_slot_i[l]];
        end
      end
      if (row_valid && row_start) begin
        staged_q[row_lane][row_slot] <= 1'b1;
        staged_sel_q[row_lane][row_slot] <= row_select;
      end
      if (row_valid && !row_start) begin
        armed_q[row_lane][row_slot] <= 1'b1;
        armed_sel_q[row_lane][row_slot] <= row_select;
      end
      if (kill_i) begin
        live_q   <= '0;
        staged_q <= '0;
        armed_q  <= '0;
        queued_q <= '0;
      end
    end
  end

  `OLT_ASSERT(one_config_write_a, $onehot0({arm_done_i, fetch_done_i}), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(no_free_entry_a, row_valid && used == '1, clk_i, rst_ni)
  `OLT_ASSERT(select_range_a,
              !cfg_write_o.valid || cfg_write_o.select < CfgSelectWidth'(NumCfgEntries), clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // A commit reads an armed entry written after the channel's last commit or stop, and a
  // load consumes a staging register filled after its own take
  channel_vec_t armed_fresh_q;
  channel_vec_t filled_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_fresh_q  <= '0;
      filled_fresh_q <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (take_go_i[l] || take_stop_i[l]) begin
          filled_fresh_q[l][slot_i] <= 1'b0;
        end
        if (take_stop_i[l]) begin
          armed_fresh_q[l][slot_i] <= 1'b0;
        end
        if (start_done_i[l] && start_late_i[l]) begin
          armed_fresh_q[l][start_slot_i[l]] <= 1'b0;
        end
        if (commit_done_i[l]) begin
          armed_fresh_q[l][commit_slot_i[l]] <= 1'b0;
        end
      end
      if (row_valid && row_start) begin
        filled_fresh_q[row_lane][row_slot] <= 1'b1;
      end
      if (row_valid && !row_start) begin
        armed_fresh_q[row_lane][row_slot] <= 1'b1;
      end
      if (kill_i) begin
        armed_fresh_q  <= '0;
        filled_fresh_q <= '0;
      end
    end
  end

  logic [Lanes-1:0] field_late;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      field_late[l] = (commit_done_i[l] && !armed_fresh_q[l][commit_slot_i[l]]) ||
          (stage_take_i[l] && starting_i[l][slot_i] && !take_stop_i[l] &&
           !(filled_fresh_q[l][slot_i] && stage_q[l].slot == slot_i));
    end
  end

  `OLT_ASSERT_NEVER(field_arrived_a, field_late != '0, clk_i, rst_ni)
`endif

endmodule
