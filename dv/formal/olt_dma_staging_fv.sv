// Free dump staging for the DMA proofs

module olt_dma_staging
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          read_slot_i,
    input  logic                          running_i,
    input  logic                          rec_valid_i,
    input  olt_dump_rec_t                 rec_i,
    output logic                          rec_ready_o,
    input  logic                          hold_off_i,
    input  logic                          flush_i,
    output logic                          head_valid_o,
    input  logic                          decide_i,
    input  logic                          accept_i,
    output logic                          beat_valid_o,
    output logic          [BeatWidth-1:0] beat_o,
    input  logic                          beat_pop_i,
    output logic                          idle_o
);

  // Offer a head record and beats in any cycle
  (* anyseq *) logic head_free;
  (* anyseq *) logic beat_free;

  assign rec_ready_o  = 1'b0;
  assign head_valid_o = head_free;
  assign beat_valid_o = beat_free;
  assign beat_o       = '0;
  assign idle_o       = !head_free && !beat_free;

endmodule
