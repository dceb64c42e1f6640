// Time base definitions

package olt_time_pkg;

  // Register offsets inside the time base page
  localparam logic [7:0] CountLoOffset = 8'h00;
  localparam logic [7:0] CountHiOffset = 8'h04;
  localparam logic [7:0] SlipCountOffset = 8'h08;
  localparam logic [7:0] EpochStartLoOffset = 8'h10;
  localparam logic [7:0] EpochStartHiOffset = 8'h14;
  localparam logic [7:0] EpochPeriodOffset = 8'h18;
  localparam logic [7:0] EpochCtrlOffset = 8'h1C;
  localparam logic [7:0] PpsStartLoOffset = 8'h20;
  localparam logic [7:0] PpsStartHiOffset = 8'h24;
  localparam logic [7:0] PpsPeriodOffset = 8'h28;
  localparam logic [7:0] PpsWidthOffset = 8'h2C;
  localparam logic [7:0] PpsCtrlOffset = 8'h30;
  localparam logic [7:0] TmStatusOffset = 8'h34;
  localparam logic [7:0] TmCountLoOffset = 8'h38;
  localparam logic [7:0] TmCountHiOffset = 8'h3C;

  // Limits and reset values
  localparam logic [31:0] EpochPeriodMin = 32'd400_000;
  localparam logic [31:0] EpochPeriodMax = 32'd40_000_000;
  localparam logic [31:0] PpsPeriodReset = 32'd40_000_000;
  localparam logic [31:0] PpsWidthReset = 32'd480_000;

  // Frames between an enable write and the first term that it can hit
  localparam int unsigned SeqLead = 8;

  localparam int unsigned SlipWidth = 16;

endpackage
