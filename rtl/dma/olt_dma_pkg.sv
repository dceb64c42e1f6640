// DMA unit definitions

package olt_dma_pkg;

  import olt_pkg::*;

  // Rings
  localparam int unsigned NumRings = 2;
  localparam int unsigned RingDump = 0;
  localparam int unsigned RingMeas = 1;
  localparam int unsigned IdxWidth = 16;

  // Beats and staging rows
  localparam int unsigned BeatWidth = AxiDataWidth;
  localparam int unsigned BeatBytes = BeatWidth / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned RowWidth = 256;
  localparam int unsigned BeatsPerRow = RowWidth / BeatWidth;
  localparam int unsigned BeatIdxWidth = $clog2(BeatsPerRow);
  localparam int unsigned LenWidth = $clog2(AxiMaxBeats);
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageBeatWidth = $clog2(PageBytes / BeatBytes);

  // Records are placed on 64-byte blocks
  localparam int unsigned BlockShift = 6;
  localparam int unsigned DumpBlocks = DumpRecordBytes >> BlockShift;
  localparam int unsigned MeasBlocks = MeasRecordBytes >> BlockShift;
  localparam int unsigned DumpBeats = DumpRecordBytes / BeatBytes;
  localparam int unsigned DumpRows = DumpRecordBytes * 8 / RowWidth;
  localparam int unsigned MeasBeats = MeasRecordBytes / BeatBytes;
  localparam int unsigned MeasBeatWidth = $clog2(MeasBeats + 1);
  localparam int unsigned MeasHeaderRows = MeasHeaderBytes * 8 / RowWidth;
  localparam int unsigned MeasRows = MeasRecordBytes * 8 / RowWidth;
  localparam int unsigned MeasRowWidth = $clog2(MeasRows + 1);

  // Staging RAM
  localparam int unsigned StageRecords = 128;
  localparam int unsigned StageRows = StageRecords * DumpRows;
  localparam int unsigned StageRecWidth = $clog2(StageRecords);
  localparam int unsigned StageCountWidth = $clog2(StageRecords + 1);

  // Outstanding bursts
  localparam int unsigned BurstPtrWidth = $clog2(AxiMaxOutstanding) + 1;

  // Ring register word offsets
  typedef enum logic [3:0] {
    RegBaseLo     = 4'h0,
    RegBaseHi     = 4'h1,
    RegSize       = 4'h2,
    RegWrIdx      = 4'h3,
    RegRdIdx      = 4'h4,
    RegCtrl       = 4'h5,
    RegIrqTimeout = 4'h6,
    RegStatus     = 4'h7,
    RegDropCount  = 4'h8
  } olt_dma_reg_e;

  // Ring configuration from the register file
  typedef struct packed {
    logic [AxiAddrWidth-1:BlockShift] base;
    logic [IdxWidth-1:0] size;
    logic [IdxWidth-1:0] rd_idx;
    logic enable;
    logic [7:0] irq_count;
    logic [31:0] irq_timeout;
  } olt_dma_cfg_t;

  // Ring status to the register file
  typedef struct packed {
    logic [IdxWidth-1:0] wr_idx;
    logic [1:0] bresp;
    logic halted;
    logic error;
    logic [31:0] drop_count;
  } olt_dma_status_t;

  // Burst request from a ring source
  typedef struct packed {
    logic valid;
    logic [AxiAddrWidth-1:0] addr;
    logic [LenWidth-1:0] len;
    logic last;
  } olt_dma_burst_t;

  // Write response routed to one ring
  typedef struct packed {
    logic valid;
    logic last;
    logic [1:0] resp;
  } olt_dma_resp_t;

endpackage
