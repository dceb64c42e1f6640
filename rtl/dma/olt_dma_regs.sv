// DMA ring registers

module olt_dma_regs
  import olt_pkg::*;
  import olt_dma_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  olt_csr_req_t                   csr_req_i,
    output olt_csr_rsp_t                   csr_rsp_o,
    input  logic            [NumRings-1:0] srst_busy_i,
    input  logic            [NumRings-1:0] flush_i,
    input  olt_dma_status_t [NumRings-1:0] status_i,
    input  logic            [NumRings-1:0] in_flight_i,
    output olt_dma_cfg_t    [NumRings-1:0] cfg_o,
    output logic            [NumRings-1:0] layout_write_o,
    output logic            [NumRings-1:0] size_write_o
);

  `include "olt_assert.svh"

  localparam int unsigned RingSelBit = 6;
  localparam int unsigned WordLsb = 2;
  localparam logic [ApbAddrWidth-1:8] DmaPage = DmaBase[ApbAddrWidth-1:8];
  localparam logic [IdxWidth-1:0] SizeMin = 16'd2;

  olt_dma_cfg_t [NumRings-1:0] cfg_q;
  olt_csr_rsp_t rsp_q;

  logic ring;
  logic [3:0] word;
  olt_dma_reg_e reg_sel;
  logic mapped;
  logic take;
  logic refuse;
  logic [31:0] rdata;
  olt_dma_cfg_t cfg_sel;
  olt_dma_status_t status_sel;
  logic layout_locked;
  logic [31:0] wdata;

  // Decode the access
  assign ring = csr_req_i.addr[RingSelBit];
  assign word = csr_req_i.addr[RingSelBit-1:WordLsb];
  assign reg_sel = olt_dma_reg_e'(word);
  assign mapped = (csr_req_i.addr[ApbAddrWidth-1:8] == DmaPage) && !csr_req_i.addr[7]
      && (word <= RegDropCount);
  assign cfg_sel = cfg_q[ring];
  assign status_sel = status_i[ring];
  assign layout_locked = cfg_sel.enable || in_flight_i[ring];
  assign wdata = csr_req_i.wdata;

  // Hold an access to a ring in soft reset until the reset ends
  assign take = csr_req_i.valid && !rsp_q.ready && !(mapped && srst_busy_i[ring]);

  // Read data and write rules
  always_comb begin
    rdata  = '0;
    refuse = 1'b0;
    if (!mapped) begin
      refuse = 1'b1;
    end else begin
      unique case (reg_sel)
        RegBaseLo: begin
          rdata  = {cfg_sel.base[31:BlockShift], {BlockShift{1'b0}}};
          refuse = csr_req_i.write && layout_locked;
        end
        RegBaseHi: begin
          rdata  = 32'(cfg_sel.base[AxiAddrWidth-1:32]);
          refuse = csr_req_i.write && layout_locked;
        end
        RegSize: begin
          rdata = 32'(cfg_sel.size);
          refuse = csr_req_i.write && (layout_locked || (wdata < 32'(SizeMin))
              || (wdata[31:IdxWidth] != '0));
        end
        RegWrIdx: begin
          rdata  = 32'(status_sel.wr_idx);
          refuse = csr_req_i.write;
        end
        RegRdIdx: begin
          rdata  = 32'(cfg_sel.rd_idx);
          refuse = csr_req_i.write && (wdata >= 32'(cfg_sel.size));
        end
        RegCtrl: begin
          rdata = {16'd0, cfg_sel.irq_count, 7'd0, cfg_sel.enable};
        end
        RegIrqTimeout: begin
          rdata = cfg_sel.irq_timeout;
        end
        RegStatus: begin
          rdata  = {28'd0, status_sel.bresp, status_sel.halted, status_sel.error};
          refuse = csr_req_i.write;
        end
        RegDropCount: begin
          rdata  = status_sel.drop_count;
          refuse = csr_req_i.write;
        end
        default: begin
          refuse = 1'b1;
        end
      endcase
    end
  end

  // Apply writes
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic write_here;

    assign write_here = take && csr_req_i.write && !refuse && (ring == 1'(r));
    assign layout_write_o[r] = write_here
        && ((reg_sel == RegBaseLo) || (reg_sel == RegBaseHi) || (reg_sel == RegSize));
    assign size_write_o[r] = write_here && (reg_sel == RegSize);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[r] <= '0;
      end else if (flush_i[r]) begin
        cfg_q[r].rd_idx <= '0;
      end else if (write_here) begin
        unique case (reg_sel)
          RegBaseLo: cfg_q[r].base[31:BlockShift] <= wdata[31:BlockShift];
          RegBaseHi: cfg_q[r].base[AxiAddrWidth-1:32] <= wdata[AxiAddrWidth-33:0];
          RegSize: begin
            cfg_q[r].size   <= wdata[IdxWidth-1:0];
            cfg_q[r].rd_idx <= '0;
          end
          RegRdIdx: cfg_q[r].rd_idx <= wdata[IdxWidth-1:0];
          RegCtrl: begin
            cfg_q[r].enable    <= wdata[0];
            cfg_q[r].irq_count <= wdata[15:8];
          end
          RegIrqTimeout: cfg_q[r].irq_timeout <= wdata;
          default: ;
        endcase
      end
    end
  end

  // Answer one cycle after the access is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= take;
      rsp_q.err   <= take && refuse;
      rsp_q.rdata <= (take && !refuse && !csr_req_i.write) ? rdata : '0;
    end
  end

  assign csr_rsp_o = rsp_q;
  assign cfg_o = cfg_q;

  `OLT_ASSERT(rsp_needs_req_a, !rsp_q.ready || csr_req_i.valid, clk_i, rst_ni)
  `OLT_ASSERT(layout_fixed_while_enabled_a,
              !(layout_write_o[0] && cfg_q[0].enable) && !(layout_write_o[1] && cfg_q[1].enable),
              clk_i, rst_ni)
  `OLT_ASSERT_KNOWN(req_valid_known_a, csr_req_i.valid, clk_i, rst_ni)

endmodule
