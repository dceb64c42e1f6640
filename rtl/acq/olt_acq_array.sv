// Acquisition cell array and drain

module olt_acq_array
  import olt_pkg::*;
  import olt_acq_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  olt_acq_item_t  item_i,
    output olt_acq_drain_t drain_o,
    output logic           idle_o
);

  `include "olt_assert.svh"

  typedef struct packed {
    logic valid;
    logic shift;
    logic clear;
    logic last;
    logic rep;
    logic signed [WipeWidth-1:0] zi;
    logic signed [WipeWidth-1:0] zq;
  } bcast_t;

  typedef struct packed {
    logic hold_shift;
    logic ring_shift;
  } drain_ctl_t;

  localparam int unsigned MagLatency = 3;

  // Broadcast tree, one root, eight branches, 64 leaves
  olt_acq_item_t root_q;
  bcast_t [NumBranches-1:0] branch_q;
  bcast_t leaf_q[NumGroups];
  olt_acq_tag_t tag_branch_q;
  olt_acq_tag_t tag_leaf_q;
  bcast_t root_bcast;

  assign root_bcast = '{
          valid: root_q.valid,
          shift: root_q.shift,
          clear: root_q.clear,
          last: root_q.last,
          rep: root_q.rep,
          zi: root_q.zi,
          zq: root_q.zq
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
      branch_q <= '0;
      leaf_q <= '{default: '0};
      tag_branch_q <= '0;
      tag_leaf_q <= '0;
    end else begin
      root_q <= item_i;
      for (int b = 0; b < NumBranches; b++) begin
        branch_q[b] <= root_bcast;
      end
      for (int g = 0; g < NumGroups; g++) begin
        leaf_q[g] <= branch_q[g/(NumGroups/NumBranches)];
      end
      tag_branch_q <= root_q.tag;
      tag_leaf_q   <= tag_branch_q;
    end
  end

  // Drain schedule
  logic drain_busy_q;
  logic [DrainIndexWidth:0] drain_count_q;
  olt_acq_tag_t drain_tag_q;
  logic [MagLatency-1:0] ring_delay_q;
  logic drain_start;
  logic hold_ctl;
  logic ring_ctl;

  assign drain_start = leaf_q[0].valid && leaf_q[0].last;
  assign hold_ctl = drain_busy_q && (drain_count_q < (DrainIndexWidth + 1)'(DrainLength));
  assign ring_ctl = ring_delay_q[MagLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_busy_q  <= 1'b0;
      drain_count_q <= '0;
      drain_tag_q   <= '0;
      ring_delay_q  <= '0;
    end else begin
      ring_delay_q <= {ring_delay_q[MagLatency-2:0], hold_ctl};
      if (drain_start) begin
        drain_busy_q  <= 1'b1;
        drain_count_q <= '0;
        drain_tag_q   <= tag_leaf_q;
      end else if (drain_busy_q) begin
        drain_count_q <= drain_count_q + 1'b1;
        if (drain_count_q == (DrainIndexWidth + 1)'(DrainLength + MagLatency + 4)) begin
          drain_busy_q <= 1'b0;
        end
      end
    end
  end

  // Drain control tree, matched by local delays for the heads
  drain_ctl_t [NumBranches-1:0] ctl_branch_q;
  drain_ctl_t ctl_leaf_q[NumGroups];
  drain_ctl_t ctl_local1_q;
  drain_ctl_t ctl_local2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_branch_q <= '0;
      ctl_leaf_q   <= '{default: '0};
      ctl_local1_q <= '0;
      ctl_local2_q <= '0;
    end else begin
      for (int b = 0; b < NumBranches; b++) begin
        ctl_branch_q[b] <= '{hold_shift: hold_ctl, ring_shift: ring_ctl};
      end
      for (int g = 0; g < NumGroups; g++) begin
        ctl_leaf_q[g] <= ctl_branch_q[g/(NumGroups/NumBranches)];
      end
      ctl_local1_q <= '{hold_shift: hold_ctl, ring_shift: ring_ctl};
      ctl_local2_q <= ctl_local1_q;
    end
  end

  // Cells, kept as arrays so each step is one loop over the 1,024 phases
  logic rep_q[NumCells];
  logic signed [CohWidth-1:0] acc_i_q[NumCells];
  logic signed [CohWidth-1:0] acc_q_q[NumCells];
  logic signed [CohWidth-1:0] hold_i_q[NumCells];
  logic signed [CohWidth-1:0] hold_q_q[NumCells];
  logic [NcohWidth-1:0] ncoh_q[NumCells];
  logic [NumDrains-1:0][NcohWidth-1:0] ring_new;

  function automatic logic signed [CohWidth-1:0] signed_sample(
      input logic negate, input logic signed [WipeWidth-1:0] value);
    return negate ? -CohWidth'(value) : CohWidth'(value);
  endfunction

  // Shift the replica register
  always_ff @(posedge clk_i) begin
    for (int c = NumCells - 1; c > 0; c--) begin
      if (leaf_q[c/GroupSize].shift) begin
        rep_q[c] <= rep_q[c-1];
      end
    end
    if (leaf_q[0].shift) begin
      rep_q[0] <= leaf_q[0].rep;
    end
  end

  // Accumulate and hand over at the period end
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCells; c++) begin
      if (leaf_q[c/GroupSize].clear) begin
        acc_i_q[c] <= '0;
        acc_q_q[c] <= '0;
      end else if (leaf_q[c/GroupSize].valid) begin
        if (leaf_q[c/GroupSize].last) begin
          acc_i_q[c]  <= '0;
          acc_q_q[c]  <= '0;
          hold_i_q[c] <= acc_i_q[c] + signed_sample(rep_q[c], leaf_q[c/GroupSize].zi);
          hold_q_q[c] <= acc_q_q[c] + signed_sample(rep_q[c], leaf_q[c/GroupSize].zq);
        end else begin
          acc_i_q[c] <= acc_i_q[c] + signed_sample(rep_q[c], leaf_q[c/GroupSize].zi);
          acc_q_q[c] <= acc_q_q[c] + signed_sample(rep_q[c], leaf_q[c/GroupSize].zq);
        end
      end
      if (ctl_leaf_q[c/GroupSize].hold_shift && !(leaf_q[c/GroupSize].valid &&
                                                  leaf_q[c/GroupSize].last)) begin
        hold_i_q[c] <= ((c % DrainLength) == DrainLength - 1) ? '0 : hold_i_q[(c+1)%NumCells];
        hold_q_q[c] <= ((c % DrainLength) == DrainLength - 1) ? '0 : hold_q_q[(c+1)%NumCells];
      end
    end
  end

  // Rotate the non-coherent ring
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCells; c++) begin
      if (ctl_leaf_q[c/GroupSize].ring_shift) begin
        ncoh_q[c] <= ((c % DrainLength) == DrainLength - 1) ? ring_new[c/DrainLength] :
            ncoh_q[(c+1)%NumCells];
      end
    end
  end

  // Magnitude pipelines and ring adders
  logic [NumDrains-1:0] mag_valid;
  logic [NumDrains-1:0][MagWidth-1:0] mag;
  logic [DrainIndexWidth-1:0] out_index_q;
  olt_acq_drain_t drain_q;

  for (genvar s = 0; s < NumDrains; s++) begin : g_drain
    olt_acq_mag u_mag (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(ctl_local2_q.hold_shift),
        .i_i    (hold_i_q[s*DrainLength]),
        .q_i    (hold_q_q[s*DrainLength]),
        .valid_o(mag_valid[s]),
        .mag_o  (mag[s])
    );

    assign ring_new[s] = (drain_tag_q.first ? '0 : ncoh_q[s*DrainLength]) + NcohWidth'(mag[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q <= '0;
      drain_q <= '0;
    end else begin
      drain_q.valid <= ctl_local2_q.ring_shift;
      drain_q.index <= out_index_q;
      drain_q.value <= ring_new;
      drain_q.tag   <= drain_tag_q;
      if (drain_start) begin
        out_index_q <= '0;
      end else if (ctl_local2_q.ring_shift) begin
        out_index_q <= out_index_q + 1'b1;
      end
    end
  end

  assign drain_o = drain_q;
  assign idle_o = !drain_busy_q && !root_q.valid && !root_q.shift && !leaf_q[0].valid &&
      !branch_q[0].valid && !drain_q.valid;


  `OLT_ASSERT_NEVER(drain_overrun_a, drain_start && drain_busy_q, clk_i, rst_ni)
  `OLT_ASSERT(ring_matches_mag_a, mag_valid == {NumDrains{ctl_local2_q.ring_shift}}, clk_i, rst_ni)

endmodule
