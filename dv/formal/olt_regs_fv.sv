// Register file proof harness

module olt_regs_fv
  import olt_pkg::*;
  import olt_regs_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            psel_i,
    input logic                            penable_i,
    input logic                            pwrite_i,
    input logic         [ApbAddrWidth-1:0] paddr_i,
    input logic         [            31:0] pwdata_i,
    input logic         [             3:0] pstrb_i,
    input logic         [             2:0] pprot_i,
    input olt_csr_rsp_t [    NumUnits-1:0] unit_rsp_i,
    input logic         [     NumSrst-1:0] srst_busy_i,
    input logic         [      NumIrq-1:0] irq_event_i
);

  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  olt_csr_req_t [NumUnits-1:0] unit_req;
  logic time_enable;
  logic [NumSrst-1:0] srst_req;
  logic irq;

  olt_regs u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .time_csr_req_o(unit_req[UnitTime]),
      .time_csr_rsp_i(unit_rsp_i[UnitTime]),
      .dma_csr_req_o (unit_req[UnitDma]),
      .dma_csr_rsp_i (unit_rsp_i[UnitDma]),
      .dfe_csr_req_o ({unit_req[UnitDfe1], unit_req[UnitDfe0]}),
      .dfe_csr_rsp_i ({unit_rsp_i[UnitDfe1], unit_rsp_i[UnitDfe0]}),
      .ctx_csr_req_o (unit_req[UnitCtx]),
      .ctx_csr_rsp_i (unit_rsp_i[UnitCtx]),
      .loop_csr_req_o(unit_req[UnitLoop]),
      .loop_csr_rsp_i(unit_rsp_i[UnitLoop]),
      .code_csr_req_o(unit_req[UnitCode]),
      .code_csr_rsp_i(unit_rsp_i[UnitCode]),
      .acq_csr_req_o (unit_req[UnitAcq]),
      .acq_csr_rsp_i (unit_rsp_i[UnitAcq]),
      .time_enable_o (time_enable),
      .srst_req_o    (srst_req),
      .srst_busy_i   (srst_busy_i),
      .irq_event_i   (irq_event_i),
      .irq_o         (irq)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Keep the previous cycle of inputs and state
  logic setup_q;
  logic waiting_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic pwrite_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic [NumSrst-1:0] srst_req_q;
  logic [NumSrst-1:0] srst_busy_q;
  logic [NumSrst-1:0] srst_active_q;
  logic [NumIrq-1:0] irq_event_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic ctrl_enable_q;
  logic live_q;

  always_ff @(posedge clk_i) begin
    setup_q       <= rst_ni && psel_i && !penable_i;
    waiting_q     <= rst_ni && psel_i && penable_i && !pready;
    paddr_q       <= paddr_i;
    pwrite_q      <= pwrite_i;
    pwdata_q      <= pwdata_i;
    pstrb_q       <= pstrb_i;
    srst_req_q    <= srst_req;
    srst_busy_q   <= srst_busy_i;
    srst_active_q <= srst_req | srst_busy_i;
    irq_event_q   <= irq_event_i;
    irq_status_q  <= u_dut.irq_status_q;
    irq_enable_q  <= u_dut.irq_enable_q;
    ctrl_enable_q <= u_dut.ctrl_enable_q;
    live_q        <= rst_ni;
  end

  // APB manager: setup, then access held until ready
  always_comb begin
    if (setup_q || waiting_q) begin
      assume (psel_i && penable_i && paddr_i == paddr_q && pwrite_i == pwrite_q
          && pwdata_i == pwdata_q && pstrb_i == pstrb_q);
    end else begin
      assume (!penable_i);
    end
  end

  // Units answer only a request, and a soft reset runs only after its request
  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      assume (!unit_rsp_i[u].ready || unit_req[u].valid);
    end
    assume (first_q ? srst_busy_i == '0 : (srst_busy_i & ~srst_busy_q & ~srst_req_q) == '0);
  end

  // Decode the unit and soft reset an address belongs to
  logic [NumSrst-1:0] target_srst;
  logic code_window;
  logic descriptor;
  logic [ApbAddrWidth-1:8] page;

  assign code_window = paddr_i[ApbAddrWidth-1:16] == 4'h1;
  assign descriptor = paddr_i >= 20'h0_1000 && paddr_i < 20'h0_4000;
  assign page = paddr_i[ApbAddrWidth-1:8];

  always_comb begin
    target_srst = '0;
    if (!code_window) begin
      target_srst[SrstTrack] = descriptor || page == 12'h006;
      target_srst[SrstAcq] = page == 12'h005;
      target_srst[SrstDumpRing] = page == 12'h002 && paddr_i[7:6] == 2'd0;
      target_srst[SrstMeasRing] = page == 12'h002 && paddr_i[7:6] == 2'd1;
    end
  end

  logic strobe_low;
  logic [NumUnits-1:0] unit_valid;

  assign strobe_low = pwrite_i && pstrb_i != 4'hF;

  for (genvar u = 0; u < NumUnits; u++) begin : g_valid
    assign unit_valid[u] = unit_req[u].valid;
  end

  // Completion rules
  regs_slverr_with_ready_a :
  assert property (@(posedge clk_i) !rst_ni || !pslverr || pready);

  regs_ready_in_access_a :
  assert property (@(posedge clk_i) !rst_ni || !pready || (psel_i && penable_i));

  regs_refused_read_zero_a :
  assert property (@(posedge clk_i) !rst_ni || !pslverr || prdata == '0);

  // A refused write reaches no unit and leaves every global register alone
  regs_strobe_low_no_unit_a :
  assert property (@(posedge clk_i) !rst_ni || !strobe_low || unit_valid == '0);

  regs_refused_write_a :
  assert property (@(posedge clk_i) !rst_ni || !live_q || !(pready && pslverr && pwrite_q)
      || (u_dut.ctrl_enable_q == ctrl_enable_q && u_dut.irq_enable_q == irq_enable_q
      && srst_req == '0 && u_dut.irq_status_q == (irq_status_q | irq_event_q)));

  // An event in the clearing cycle leaves its bit set
  regs_w1c_event_wins_a :
  assert property (@(posedge clk_i) !rst_ni || !live_q
      || (irq_event_q & ~u_dut.irq_status_q) == '0);

  // Exclusive unit requests
  regs_one_unit_a :
  assert property (@(posedge clk_i) !rst_ni || (unit_valid & (unit_valid - 1'b1)) == '0);

  // No access completes while its unit's soft reset is pending or running,
  // except a write that the register file refuses by itself
  regs_srst_stall_strobe_ok_a :
  assert property (@(posedge clk_i) !rst_ni || !pready || strobe_low
      || ((srst_active_q | srst_req | srst_busy_i) & target_srst) == '0);


endmodule
