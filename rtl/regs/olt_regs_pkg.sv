// Register file definitions

package olt_regs_pkg;

  import olt_pkg::*;

  localparam logic [31:0] IdValue = 32'h4F4C_5401;

  // Global register offsets
  localparam logic [7:0] IdOffset = 8'h00;
  localparam logic [7:0] CtrlOffset = 8'h04;
  localparam logic [7:0] SoftResetOffset = 8'h08;
  localparam logic [7:0] IrqStatusOffset = 8'h0C;
  localparam logic [7:0] IrqEnableOffset = 8'h10;

  // Unit register ports in the order of the request vector
  localparam int unsigned UnitTime = 0;
  localparam int unsigned UnitDma = 1;
  localparam int unsigned UnitDfe0 = 2;
  localparam int unsigned UnitDfe1 = 3;
  localparam int unsigned UnitCtx = 4;
  localparam int unsigned UnitLoop = 5;
  localparam int unsigned UnitCode = 6;
  localparam int unsigned UnitAcq = 7;
  localparam int unsigned NumUnits = 8;

  typedef enum logic [1:0] {
    TargetNone   = 2'd0,
    TargetGlobal = 2'd1,
    TargetUnit   = 2'd2
  } olt_target_e;

  typedef struct packed {
    olt_target_e target;
    logic [NumUnits-1:0] unit;
  } olt_decode_t;

endpackage
