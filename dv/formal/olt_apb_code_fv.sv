// APB code SRAM window stall proof harness

module olt_apb_code_fv
  import olt_pkg::*;
  import olt_regs_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 psel_i,
    input logic                                 penable_i,
    input logic                                 pwrite_i,
    input logic         [     ApbAddrWidth-1:0] paddr_i,
    input logic         [                 31:0] pwdata_i,
    input logic         [                  3:0] pstrb_i,
    input logic         [                  2:0] pprot_i,
    input olt_csr_rsp_t [         NumUnits-1:0] unit_rsp_i,
    input logic         [          NumSrst-1:0] srst_busy_i,
    input logic         [           NumIrq-1:0] irq_event_i,
    input olt_code_req_t [         NumLanes-1:0] lane_req_i,
    input olt_code_req_t                        acq_req_i
);

  localparam int unsigned StallBound = 10;
  localparam int unsigned StallWidth = 4;

  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  olt_csr_req_t [NumUnits-1:0] unit_req;
  olt_csr_rsp_t code_rsp;
  logic time_enable;
  logic [NumSrst-1:0] srst_req;
  logic irq;

  olt_regs u_regs (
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
      .code_csr_rsp_i(code_rsp),
      .acq_csr_req_o (unit_req[UnitAcq]),
      .acq_csr_rsp_i (unit_rsp_i[UnitAcq]),
      .time_enable_o (time_enable),
      .srst_req_o    (srst_req),
      .srst_busy_i   (srst_busy_i),
      .irq_event_i   (irq_event_i),
      .irq_o         (irq)
  );

  logic [NumLanes-1:0] lane_ready;
  olt_code_rsp_t [NumLanes-1:0] lane_rsp;
  logic acq_ready;
  olt_code_rsp_t acq_rsp;

  olt_codemem u_codemem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_req_i  (lane_req_i),
      .lane_ready_o(lane_ready),
      .lane_rsp_o  (lane_rsp),
      .acq_req_i   (acq_req_i),
      .acq_ready_o (acq_ready),
      .acq_rsp_o   (acq_rsp),
      .csr_req_i   (unit_req[UnitCode]),
      .csr_rsp_o   (code_rsp)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // APB manager: setup, then access held until ready
  logic setup_q;
  logic waiting_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic pwrite_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic [NumSrst-1:0] srst_busy_q;
  logic [NumSrst-1:0] srst_req_q;

  always_ff @(posedge clk_i) begin
    setup_q     <= rst_ni && psel_i && !penable_i;
    waiting_q   <= rst_ni && psel_i && penable_i && !pready;
    paddr_q     <= paddr_i;
    pwrite_q    <= pwrite_i;
    pwdata_q    <= pwdata_i;
    pstrb_q     <= pstrb_i;
    srst_busy_q <= srst_busy_i;
    srst_req_q  <= srst_req;
  end

  always_comb begin
    if (setup_q || waiting_q) begin
      assume (psel_i && penable_i && paddr_i == paddr_q && pwrite_i == pwrite_q
          && pwdata_i == pwdata_q && pstrb_i == pstrb_q);
    end else begin
      assume (!penable_i);
    end
  end

  // Other units answer only a request, and a soft reset runs only after its request
  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      assume (!unit_rsp_i[u].ready || unit_req[u].valid);
    end
    assume (first_q ? srst_busy_i == '0 : (srst_busy_i & ~srst_busy_q & ~srst_req_q) == '0);
  end

  // Lanes and acquisition hold a request until it is taken, at any rate
  olt_code_req_t [NumLanes-1:0] lane_req_q;
  olt_code_req_t acq_req_q;
  logic [NumLanes-1:0] lane_wait_q;
  logic acq_wait_q;

  always_ff @(posedge clk_i) begin
    lane_req_q <= lane_req_i;
    acq_req_q  <= acq_req_i;
    for (int l = 0; l < NumLanes; l++) begin
      lane_wait_q[l] <= rst_ni && lane_req_i[l].valid && !lane_ready[l];
    end
    acq_wait_q <= rst_ni && acq_req_i.valid && !acq_ready;
  end

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      assume (!lane_wait_q[l] || lane_req_i[l] == lane_req_q[l]);
    end
    assume (!acq_wait_q || acq_req_i == acq_req_q);
  end

  // Count the wait states of a code SRAM window transfer
  logic code_window;
  logic access;
  logic [StallWidth-1:0] stall_q;

  assign code_window = paddr_i[ApbAddrWidth-1:16] == 4'h1;
  assign access = psel_i && penable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (access && !pready && stall_q != '1) begin
      stall_q <= stall_q + 1'b1;
    end else if (!access || pready) begin
      stall_q <= '0;
    end
  end

  // A code SRAM window transfer ends with at most 10 wait states
  apb_code_stall_a :
  assert property (@(posedge clk_i) !rst_ni || !(access && code_window)
      || stall_q < StallWidth'(StallBound) || pready);

  apb_code_stall_reached_c :
  cover property (@(posedge clk_i) rst_ni && access && code_window && pready
      && stall_q == StallWidth'(StallBound));

endmodule
