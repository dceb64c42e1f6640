// APB register file and interrupt

module olt_regs
  import olt_pkg::*;
  import olt_regs_pkg::*;
(
    input logic clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 subordinate
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [            31:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [            31:0] prdata_o,
    output logic                    pslverr_o,

    // Unit register ports
    output olt_csr_req_t                time_csr_req_o,
    input  olt_csr_rsp_t                time_csr_rsp_i,
    output olt_csr_req_t                dma_csr_req_o,
    input  olt_csr_rsp_t                dma_csr_rsp_i,
    output olt_csr_req_t [NumBands-1:0] dfe_csr_req_o,
    input  olt_csr_rsp_t [NumBands-1:0] dfe_csr_rsp_i,
    output olt_csr_req_t                ctx_csr_req_o,
    input  olt_csr_rsp_t                ctx_csr_rsp_i,
    output olt_csr_req_t                loop_csr_req_o,
    input  olt_csr_rsp_t                loop_csr_rsp_i,
    output olt_csr_req_t                code_csr_req_o,
    input  olt_csr_rsp_t                code_csr_rsp_i,
    output olt_csr_req_t                acq_csr_req_o,
    input  olt_csr_rsp_t                acq_csr_rsp_i,

    // Global control
    output logic               time_enable_o,
    output logic [NumSrst-1:0] srst_req_o,
    input  logic [NumSrst-1:0] srst_busy_i,
    input  logic [ NumIrq-1:0] irq_event_i,
    output logic               irq_o
);

  `include "olt_assert.svh"

  localparam logic [ApbAddrWidth-1:0] DescEnd = DescBase + ApbAddrWidth'(NumChannels) * DescStride;
  localparam int unsigned PageMsb = ApbAddrWidth - 1;
  localparam int unsigned PageLsb = 8;
  localparam int unsigned CodeLsb = 16;
  localparam int unsigned UnitWaitMax = 64;

  // Address decode
  function automatic olt_decode_t decode(logic [ApbAddrWidth-1:0] addr);
    olt_decode_t result;
    logic [PageMsb-PageLsb:0] page;
    result = '{target: TargetNone, unit: '0};
    page   = addr[PageMsb:PageLsb];
    if (addr[PageMsb:CodeLsb] == CodeRamBase[PageMsb:CodeLsb]) begin
      result.target = TargetUnit;
      result.unit[UnitCode] = 1'b1;
    end else if (addr >= DescBase && addr < DescEnd) begin
      result.target = TargetUnit;
      result.unit[UnitCtx] = 1'b1;
    end else if (page == RegsBase[PageMsb:PageLsb]) begin
      result.target = TargetGlobal;
    end else if (page == TimeBase[PageMsb:PageLsb]) begin
      result.target = TargetUnit;
      result.unit[UnitTime] = 1'b1;
    end else if (page == DmaBase[PageMsb:PageLsb]) begin
      result.target = TargetUnit;
      result.unit[UnitDma] = 1'b1;
    end else if (page == Dfe0Base[PageMsb:PageLsb]) begin
      result.target = TargetUnit;
      result.unit[UnitDfe0] = 1'b1;
    end else if (page == Dfe1Base[PageMsb:PageLsb]) begin
      result.target = TargetUnit;
      result.unit[UnitDfe1] = 1'b1;
    end else if (page == AcqBase[PageMsb:PageLsb]) begin
      result.target = TargetUnit;
      result.unit[UnitAcq] = 1'b1;
    end else if (page == CtxBase[PageMsb:PageLsb]) begin
      result.target = TargetUnit;
      result.unit[UnitCtx] = 1'b1;
    end else if (page == LoopBase[PageMsb:PageLsb]) begin
      result.target = TargetUnit;
      result.unit[UnitLoop] = 1'b1;
    end
    return result;
  endfunction

  // APB phases
  logic setup;
  logic access;
  logic strobe_err;
  olt_decode_t decoded;

  assign setup      = psel_i && !penable_i;
  assign access     = psel_i && penable_i;
  assign strobe_err = pwrite_i && (pstrb_i != 4'hF);
  assign decoded    = decode(paddr_i);

  // Transfer state
  logic pready_q;
  logic answered_q;
  logic err_q;
  logic [31:0] rdata_q;

  // Global registers
  logic ctrl_enable_q;
  logic [NumSrst-1:0] srst_req_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic irq_q;
  logic [NumSrst-1:0] srst_active;

  assign srst_active = srst_req_q | srst_busy_i;

  // Unit stall while its soft reset runs
  logic [NumUnits-1:0] unit_stall;

  always_comb begin
    unit_stall = '0;
    unit_stall[UnitCtx] = srst_active[SrstTrack];
    unit_stall[UnitLoop] = srst_active[SrstTrack];
    unit_stall[UnitAcq] = srst_active[SrstAcq];
    unique case (paddr_i[7:6])
      2'd0: unit_stall[UnitDma] = srst_active[SrstDumpRing];
      2'd1: unit_stall[UnitDma] = srst_active[SrstMeasRing];
      default: unit_stall[UnitDma] = srst_active[SrstDumpRing] || srst_active[SrstMeasRing];
    endcase
  end

  // Unit requests
  olt_csr_req_t [NumUnits-1:0] unit_req;
  olt_csr_rsp_t [NumUnits-1:0] unit_rsp;
  logic [NumUnits-1:0] unit_valid;
  logic [NumUnits-1:0] unit_done;
  logic idle_slot;

  // A request is offered from the setup cycle on, so a unit that registers its ready
  // still completes the transfer in the second access cycle.
  assign idle_slot = psel_i && !answered_q && !pready_q;
  assign unit_valid = (decoded.target == TargetUnit && !strobe_err && idle_slot) ?
      (decoded.unit & ~unit_stall) : '0;

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit
    assign unit_req[u]  = '{valid: unit_valid[u], write: pwrite_i, addr: paddr_i, wdata: pwdata_i};
    assign unit_done[u] = unit_valid[u] && unit_rsp[u].ready;
  end

  assign time_csr_req_o = unit_req[UnitTime];
  assign dma_csr_req_o = unit_req[UnitDma];
  assign dfe_csr_req_o[0] = unit_req[UnitDfe0];
  assign dfe_csr_req_o[1] = unit_req[UnitDfe1];
  assign ctx_csr_req_o = unit_req[UnitCtx];
  assign loop_csr_req_o = unit_req[UnitLoop];
  assign code_csr_req_o = unit_req[UnitCode];
  assign acq_csr_req_o = unit_req[UnitAcq];

  assign unit_rsp[UnitTime] = time_csr_rsp_i;
  assign unit_rsp[UnitDma] = dma_csr_rsp_i;
  assign unit_rsp[UnitDfe0] = dfe_csr_rsp_i[0];
  assign unit_rsp[UnitDfe1] = dfe_csr_rsp_i[1];
  assign unit_rsp[UnitCtx] = ctx_csr_rsp_i;
  assign unit_rsp[UnitLoop] = loop_csr_rsp_i;
  assign unit_rsp[UnitCode] = code_csr_rsp_i;
  assign unit_rsp[UnitAcq] = acq_csr_rsp_i;

  // Local accesses and refusals answer in the first access cycle
  logic local_now;
  logic local_err;
  logic local_write;
  logic [7:2] local_offset;
  logic [31:0] local_rdata;

  assign local_now = access && idle_slot && (decoded.target != TargetUnit || strobe_err);
  assign local_offset = paddr_i[7:2];

  always_comb begin
    local_err   = 1'b0;
    local_rdata = '0;
    if (decoded.target != TargetGlobal || strobe_err) begin
      local_err = 1'b1;
    end else begin
      unique case ({
        local_offset, 2'b00
      })
        IdOffset: begin
          local_rdata = IdValue;
          local_err   = pwrite_i;
        end
        CtrlOffset: local_rdata = 32'(ctrl_enable_q);
        SoftResetOffset: local_rdata = 32'(srst_active);
        IrqStatusOffset: local_rdata = 32'(irq_status_q);
        IrqEnableOffset: local_rdata = 32'(irq_enable_q);
        default: local_err = 1'b1;
      endcase
    end
  end

  assign local_write = local_now && pwrite_i && !local_err;

  // Collect the result
  logic result_now;
  logic result_err;
  logic [31:0] result_rdata;
  logic complete;

  always_comb begin
    result_now   = local_now;
    result_err   = local_err;
    result_rdata = local_rdata;
    for (int u = 0; u < NumUnits; u++) begin
      if (unit_done[u]) begin
        result_now   = 1'b1;
        result_err   = unit_rsp[u].err;
        result_rdata = unit_rsp[u].rdata;
      end
    end
  end

  assign complete = access && (result_now || answered_q) && !pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      answered_q <= 1'b0;
      err_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      pready_q   <= complete;
      answered_q <= (answered_q || result_now) && !complete && !pready_q;
      if (result_now) begin
        err_q   <= result_err;
        rdata_q <= result_err || pwrite_i ? '0 : result_rdata;
      end
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pready_q && err_q;
  assign prdata_o  = pready_q ? rdata_q : '0;

  // Global register writes
  logic write_ctrl;
  logic write_srst;
  logic write_status;
  logic write_enable;

  assign write_ctrl   = local_write && local_offset == CtrlOffset[7:2];
  assign write_srst   = local_write && local_offset == SoftResetOffset[7:2];
  assign write_status = local_write && local_offset == IrqStatusOffset[7:2];
  assign write_enable = local_write && local_offset == IrqEnableOffset[7:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
      srst_req_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (write_ctrl) begin
        ctrl_enable_q <= pwdata_i[0];
      end

      // Start a soft reset only on a bit that is not already running
      srst_req_q   <= write_srst ? pwdata_i[NumSrst-1:0] & ~srst_active : '0;

      // Events win over a clear in the same cycle
      irq_status_q <= (irq_status_q & ~(write_status ? pwdata_i[NumIrq-1:0] : '0)) | irq_event_i;
      if (write_enable) begin
        irq_enable_q <= pwdata_i[NumIrq-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign time_enable_o = ctrl_enable_q;
  assign srst_req_o = srst_req_q;
  assign irq_o = irq_q;

  // Protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^pprot_i;

`ifndef SYNTHESIS
  // Unit answer time, stalls excluded
  int unsigned unit_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_wait_q <= 0;
    end else if (|unit_valid && !(|unit_done)) begin
      unit_wait_q <= unit_wait_q + 1;
    end else begin
      unit_wait_q <= 0;
    end
  end

  `OLT_ASSERT(unit_answer_bound_a, unit_wait_q < UnitWaitMax, clk_i, rst_ni)
`endif

  `OLT_ASSERT(access_follows_setup_a, setup |=> access, clk_i, rst_ni)
  `OLT_ASSERT(apb_stable_a, access && !pready_q |=> psel_i && $stable(paddr_i) && $stable(pwrite_i)
                            && $stable(pwdata_i), clk_i, rst_ni)
  `OLT_ASSERT(no_ready_outside_access_a, pready_q |-> $past(access), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(two_units_a, !$onehot0(unit_valid), clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(pready_known_a, pready_o, clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(irq_known_a, irq_o, clk_i, rst_ni)

endmodule
