// Acquisition cell array and drain

module olt_acq_array
  import olt_pkg::*;
  import olt_acq_pkg::*;
#(
    parameter int unsigned Cells = NumCells
) (
    input logic clk_i,
    input logic rst_ni,
    input olt_acq_types#(Cells)::item_t item_i,
    output olt_acq_types#(Cells)::drain_t drain_o,
    output logic idle_o
);

  `include "olt_assert.svh"

  typedef olt_acq_types#(Cells)::tag_t tag_t;
  typedef olt_acq_types#(Cells)::item_t item_t;
  typedef olt_acq_types#(Cells)::drain_t drain_t;

  typedef struct packed {
    logic valid;
    logic shift;
    logic clear;
    logic last;
    logic rep;
    logic signed [WipeWidth-1:0] zi;
    logic signed [WipeWidth-1:0] zq;
  } bcast_t;

  localparam int unsigned DrainLength = Cells / NumDrains;
  localparam int unsigned DrainIndexWidth = $clog2(DrainLength);
  localparam int unsigned NumGroups = Cells / GroupSize;
  localparam int unsigned Branches = (NumGroups < NumBranches) ? NumGroups : NumBranches;
  localparam int unsigned LeavesPerBranch = NumGroups / Branches;
  localparam bit NcohMacro = (Cells * NcohWidth > 4096);
  localparam int unsigned MagLatency = 3;

  // Broadcast tree root
  item_t  root_q;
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
    end else begin
      root_q <= item_i;
    end
  end

  // Broadcast branches and leaves, each leaf driving one group of cells. Every copy is kept,
  // because synthesis would otherwise merge the identical registers into one driver of all cells.
  bcast_t branch_q[ Branches];
  bcast_t leaf_q  [NumGroups];

  for (genvar b = 0; b < Branches; b++) begin : g_branch
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        branch_q[b] <= '0;
      end else begin
        branch_q[b] <= root_bcast;
      end
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_leaf
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        leaf_q[g] <= '0;
      end else begin
        leaf_q[g] <= branch_q[g/LeavesPerBranch];
      end
    end
  end

  // Local copy for the drain schedule, as late as the leaves
  bcast_t head_q[TreeLatency];
  tag_t   tag_q [TreeLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '{default: '0};
      tag_q  <= '{default: '0};
    end else begin
      head_q[0] <= root_bcast;
      tag_q[0]  <= root_q.tag;
      for (int k = 1; k < TreeLatency; k++) begin
        head_q[k] <= head_q[k-1];
        tag_q[k]  <= tag_q[k-1];
      end
    end
  end

  // Drain schedule
  logic drain_start;
  logic hold_busy_q;
  logic [DrainIndexWidth-1:0] drain_count_q;
  tag_t drain_tag_q;
  logic drain_active;

  assign drain_start = head_q[TreeLatency-1].valid && head_q[TreeLatency-1].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_busy_q   <= 1'b0;
      drain_count_q <= '0;
      drain_tag_q   <= '0;
    end else if (drain_start) begin
      hold_busy_q   <= 1'b1;
      drain_count_q <= '0;
      drain_tag_q   <= tag_q[TreeLatency-1];
    end else if (hold_busy_q) begin
      drain_count_q <= drain_count_q + 1'b1;
      if (drain_count_q == DrainIndexWidth'(DrainLength - 1)) begin
        hold_busy_q <= 1'b0;
      end
    end
  end

  // Hold shift tree, with a local copy delayed alike for the chain heads
  logic ctl_branch_q[Branches];
  logic ctl_leaf_q[NumGroups];
  logic [TreeLatency-1:0] ctl_head_q;
  logic head_shift;

  for (genvar b = 0; b < Branches; b++) begin : g_ctl_branch
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctl_branch_q[b] <= 1'b0;
      end else begin
        ctl_branch_q[b] <= hold_busy_q;
      end
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_ctl_leaf
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctl_leaf_q[g] <= 1'b0;
      end else begin
        ctl_leaf_q[g] <= ctl_branch_q[g/LeavesPerBranch];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_head_q <= '0;
    end else begin
      ctl_head_q <= {ctl_head_q[TreeLatency-2:0], hold_busy_q};
    end
  end

  assign head_shift = ctl_head_q[TreeLatency-1];

  // Cells, kept as arrays so each step is one loop over the code phases
  logic rep_q[Cells];
  logic signed [CohWidth-1:0] acc_i_q[Cells];
  logic signed [CohWidth-1:0] acc_q_q[Cells];
  logic signed [CohWidth-1:0] hold_i_q[Cells];
  logic signed [CohWidth-1:0] hold_q_q[Cells];

  function automatic logic signed [CohWidth-1:0] signed_sample(
      input logic negate, input logic signed [WipeWidth-1:0] value);
    return negate ? -CohWidth'(value) : CohWidth'(value);
  endfunction

  // Shift the replica register
  always_ff @(posedge clk_i) begin
    for (int c = Cells - 1; c > 0; c--) begin
      if (leaf_q[c/GroupSize].shift) begin
        rep_q[c] <= rep_q[c-1];
      end
    end
    if (leaf_q[0].shift) begin
      rep_q[0] <= leaf_q[0].rep;
    end
  end

  // Accumulate, hand over at the period end and shift the holding chains
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Cells; c++) begin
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
      if (ctl_leaf_q[c/GroupSize] && !(leaf_q[c/GroupSize].valid && leaf_q[c/GroupSize].last)) begin
        hold_i_q[c] <= ((c % DrainLength) == DrainLength - 1) ? '0 : hold_i_q[(c+1)%Cells];
        hold_q_q[c] <= ((c % DrainLength) == DrainLength - 1) ? '0 : hold_q_q[(c+1)%Cells];
      end
    end
  end

  // Non-coherent sum addresses: read two cycles after a head leaves, ahead of its magnitude
  logic [MagLatency-1:0] mag_delay_q;
  logic [DrainIndexWidth-1:0] read_index_q;
  logic [DrainIndexWidth-1:0] out_index_q;
  logic read_en;
  logic mag_done;

  assign read_en  = mag_delay_q[MagLatency-2] && !drain_tag_q.first;
  assign mag_done = mag_delay_q[MagLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_delay_q  <= '0;
      read_index_q <= '0;
    end else begin
      mag_delay_q <= {mag_delay_q[MagLatency-2:0], head_shift};
      if (drain_start) begin
        read_index_q <= '0;
      end else if (mag_delay_q[MagLatency-2]) begin
        read_index_q <= read_index_q + 1'b1;
      end
    end
  end

  // Drain pipelines, each with its own bank of non-coherent sums
  logic [NumDrains-1:0] mag_valid;
  logic [NumDrains-1:0][MagWidth-1:0] mag;
  logic [NumDrains-1:0][NcohWidth-1:0] ncoh_old;
  logic [NumDrains-1:0][NcohWidth-1:0] ncoh_new;
  drain_t drain_q;

  for (genvar s = 0; s < NumDrains; s++) begin : g_drain
    olt_acq_mag u_mag (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(head_shift),
        .i_i    (hold_i_q[s*DrainLength]),
        .q_i    (hold_q_q[s*DrainLength]),
        .valid_o(mag_valid[s]),
        .mag_o  (mag[s])
    );

    olt_ram_1r1w #(
        .Width(NcohWidth),
        .Depth(DrainLength),
        .Macro(NcohMacro)
    ) u_ncoh (
        .clk_i  (clk_i),
        .we_i   (drain_q.valid),
        .waddr_i(drain_q.index),
        .wdata_i(drain_q.value[s]),
        .re_i   (read_en),
        .raddr_i(read_index_q),
        .rdata_o(ncoh_old[s])
    );

    assign ncoh_new[s] = (drain_tag_q.first ? '0 : ncoh_old[s]) + NcohWidth'(mag[s]);
  end

  // Drain output, also the write-back of the sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q <= '0;
      drain_q <= '0;
    end else begin
      drain_q.valid <= mag_done;
      drain_q.index <= out_index_q;
      drain_q.value <= ncoh_new;
      drain_q.tag   <= drain_tag_q;
      if (drain_start) begin
        out_index_q <= '0;
      end else if (mag_done) begin
        out_index_q <= out_index_q + 1'b1;
      end
    end
  end

  assign drain_o = drain_q;

  // Activity of the tree and the drain
  assign drain_active = hold_busy_q || (ctl_head_q != '0) || (mag_delay_q != '0) || drain_q.valid;

  always_comb begin
    idle_o = !drain_active && !root_q.valid && !root_q.shift && !root_q.clear;
    for (int k = 0; k < TreeLatency; k++) begin
      if (head_q[k].valid || head_q[k].shift || head_q[k].clear) begin
        idle_o = 1'b0;
      end
    end
  end

  `OLT_ASSERT_NEVER(drain_overrun_a, drain_start && drain_active, clk_i, rst_ni)
  `OLT_ASSERT(heads_match_mag_a, mag_valid == {NumDrains{mag_done}}, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(ncoh_read_meets_write_a,
                    read_en && drain_q.valid && (read_index_q == drain_q.index), clk_i, rst_ni)

endmodule
