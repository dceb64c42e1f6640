// Reset from an unknown state on the netlists

`timescale 1ns / 1ps

module tb_gates_reset;

  parameter integer ResetCycles = 16;
  parameter integer CheckCycles = 400;

  reg         clk;
  reg         rst_n;
  reg         psel;
  reg         penable;
  reg  [19:0] paddr;

  wire        pready;
  wire [31:0] prdata;
  wire        pslverr;
  wire [ 3:0] awid;
  wire [39:0] awaddr;
  wire [ 7:0] awlen;
  wire [ 2:0] awsize;
  wire [ 1:0] awburst;
  wire        awlock;
  wire [ 3:0] awcache;
  wire [ 2:0] awprot;
  wire [ 3:0] awqos;
  wire        awvalid;
  wire [63:0] wdata;
  wire [ 7:0] wstrb;
  wire        wlast;
  wire        wvalid;
  wire        bready;
  wire [ 3:0] arid;
  wire [39:0] araddr;
  wire [ 7:0] arlen;
  wire [ 2:0] arsize;
  wire [ 1:0] arburst;
  wire        arlock;
  wire [ 3:0] arcache;
  wire [ 2:0] arprot;
  wire [ 3:0] arqos;
  wire        arvalid;
  wire        rready;
  wire        irq;
  wire        pps;

  integer     cycle;
  integer     checks;
  integer     errors;

  olt_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .band0_valid_i  (1'b0),
    .band0_i_i      (4'd0),
    .band0_q_i      (4'd0),
    .band1_valid_i  (1'b0),
    .band1_i_i      (4'd0),
    .band1_q_i      (4'd0),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (1'b0),
    .paddr_i        (paddr),
    .pwdata_i       (32'd0),
    .pstrb_i        (4'd0),
    .pprot_i        (3'd0),
    .pready_o       (pready),
    .prdata_o       (prdata),
    .pslverr_o      (pslverr),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    .m_axi_awlock_o (awlock),
    .m_axi_awcache_o(awcache),
    .m_axi_awprot_o (awprot),
    .m_axi_awqos_o  (awqos),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(1'b1),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (1'b1),
    .m_axi_bid_i    (4'd0),
    .m_axi_bresp_i  (2'd0),
    .m_axi_bvalid_i (1'b0),
    .m_axi_bready_o (bready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    .m_axi_arlock_o (arlock),
    .m_axi_arcache_o(arcache),
    .m_axi_arprot_o (arprot),
    .m_axi_arqos_o  (arqos),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(1'b0),
    .m_axi_rid_i    (4'd0),
    .m_axi_rdata_i  (64'd0),
    .m_axi_rresp_i  (2'd0),
    .m_axi_rlast_i  (1'b0),
    .m_axi_rvalid_i (1'b0),
    .m_axi_rready_o (rready),
    .irq_o          (irq),
    .pps_o          (pps),
    .time_mark_i    (1'b0)
  );

  // Clock of 480 MHz
  initial clk = 1'b0;
  always #1.0415 clk = !clk;

  // Report one control output that is not 0 or 1
  task check;
    input [8*16-1:0] name;
    input value;
    begin
      checks = checks + 1;
      if (value !== 1'b0 && value !== 1'b1) begin
        errors = errors + 1;
        if (errors <= 20) $display("gates_reset: cycle %0d: %0s is %b", cycle, name, value);
      end
    end
  endtask

  initial begin
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 20'd0;
    checks  = 0;
    errors  = 0;

    // Hold reset with the clock running
    $display("gates_reset: reset low for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    $display("gates_reset: reset released, checking %0d cycles", CheckCycles);

    // Sample every control output between edges, and read one register halfway
    for (cycle = 1; cycle <= CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == CheckCycles / 2) begin
        psel = 1'b1;
      end else if (cycle == CheckCycles / 2 + 1) begin
        penable = 1'b1;
      end else if (penable && pready) begin
        psel    = 1'b0;
        penable = 1'b0;
        $display("gates_reset: cycle %0d: APB read of 0x%05h gave 0x%08h", cycle, paddr, prdata);
      end
      check("pready_o", pready);
      check("pslverr_o", pslverr);
      check("m_axi_awvalid_o", awvalid);
      check("m_axi_wvalid_o", wvalid);
      check("m_axi_bready_o", bready);
      check("m_axi_arvalid_o", arvalid);
      check("m_axi_rready_o", rready);
      check("irq_o", irq);
      check("pps_o", pps);
    end

    if (errors == 0) begin
      $display("gates_reset: pass, %0d checks of 9 outputs over %0d cycles", checks, CheckCycles);
    end else begin
      $display("gates_reset: FAIL, %0d of %0d checks unknown", errors, checks);
      $fatal(1, "gates_reset: control outputs unknown after reset");
    end
    $finish;
  end

endmodule
