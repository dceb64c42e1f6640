// Acquisition replay path and cell array

module olt_acq_cells
  import olt_pkg::*;
  import olt_acq_pkg::*;
#(
    parameter int unsigned Cells = NumCells
) (
    input logic clk_i,
    input logic rst_ni,

    // Sequencer
    input olt_acq_types#(Cells)::issue_t issue_i,
    input logic array_run_i,
    output logic replay_idle_o,
    output logic array_idle_o,

    // Snapshot read data
    input logic [31:0] rd_data_i,

    // Drain towards the peak logic
    output olt_acq_types#(Cells)::drain_t drain_o
);

  typedef olt_acq_types#(Cells)::item_t item_t;

  // Clock of the replay path and the cells. It runs while the sequencer replays or drains and
  // until the last item and drain have left, so every gated register is idle when it stops.
  logic array_clk;

  olt_clk_gate u_array_gate (
      .clk_i(clk_i),
      .en_i (array_run_i || !replay_idle_o || !array_idle_o),
      .clk_o(array_clk)
  );

  // Replay wipe-off
  item_t item;

  olt_acq_replay #(
      .Cells(Cells)
  ) u_replay (
      .clk_i    (array_clk),
      .rst_ni   (rst_ni),
      .issue_i  (issue_i),
      .rd_data_i(rd_data_i),
      .item_o   (item),
      .idle_o   (replay_idle_o)
  );

  // Cells
  olt_acq_array #(
      .Cells(Cells)
  ) u_array (
      .clk_i  (array_clk),
      .rst_ni (rst_ni),
      .item_i (item),
      .drain_o(drain_o),
      .idle_o (array_idle_o)
  );

endmodule
