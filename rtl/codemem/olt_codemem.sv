// Code SRAM and its arbiter

module olt_codemem
  import olt_pkg::*;
(
    input logic clk_i,
    // Assertions use the asynchronous reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Lane ports
    input  olt_code_req_t [NumLanes-1:0] lane_req_i,
    output logic          [NumLanes-1:0] lane_ready_o,
    output olt_code_rsp_t [NumLanes-1:0] lane_rsp_o,

    // Acquisition port
    input  olt_code_req_t acq_req_i,
    output logic          acq_ready_o,
    output olt_code_rsp_t acq_rsp_o,

    // APB window
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o
);

  `include "olt_assert.svh"

  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned BankDepth = CodeWords / NumBanks;
  localparam int unsigned RowWidth = $clog2(BankDepth);
  localparam int unsigned WordWidth = 32;
  // APB wait: the arbiter's 7 cycles, then the grant and read cycles
  localparam int unsigned ApbWaitMax = 10;

  typedef enum logic [1:0] {
    SourceLane,
    SourceAcq,
    SourceApb
  } olt_source_e;

  typedef struct packed {
    logic valid;
    logic write;
    olt_source_e source;
    logic [LaneWidth-1:0] lane;
    logic [SlotWidth-1:0] tag;
    logic [CodeAddrWidth-1:0] addr;
    logic [WordWidth-1:0] wdata;
  } olt_access_t;

  typedef struct packed {
    logic valid;
    logic write;
    olt_source_e source;
    logic [LaneWidth-1:0] lane;
    logic [SlotWidth-1:0] tag;
    logic [BankWidth-1:0] bank;
  } olt_read_t;

  // Arbitration
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_offer;
  logic [NumLanes-1:0] lane_pick;
  logic [NumLanes-1:0] lane_ready_q;
  logic [NumLanes-1:0] lane_grant;
  logic acq_offer;
  logic acq_pick;
  logic acq_ready_q;
  logic acq_grant;
  logic apb_offer;
  logic apb_pick;
  logic apb_grant_q;
  logic apb_grant;
  logic apb_busy_q;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_valid
    assign lane_valid[l] = lane_req_i[l].valid;
  end

  // The arbiter picks the owner of the next cycle, so every ready leaves a flop. A request
  // taken in this cycle is left out of the pick, because its port may drop valid next cycle.
  assign lane_offer = lane_valid & ~lane_ready_q;
  assign acq_offer  = acq_req_i.valid && !acq_ready_q;
  assign apb_offer  = csr_req_i.valid && !apb_busy_q && !apb_grant_q;

  olt_code_arbiter u_arbiter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_valid_i(lane_offer),
      .acq_valid_i (acq_offer),
      .apb_valid_i (apb_offer),
      .lane_grant_o(lane_pick),
      .acq_grant_o (acq_pick),
      .apb_grant_o (apb_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_ready_q <= '0;
      acq_ready_q  <= 1'b0;
      apb_grant_q  <= 1'b0;
    end else begin
      lane_ready_q <= lane_pick;
      acq_ready_q  <= acq_pick;
      apb_grant_q  <= apb_pick;
    end
  end

  assign lane_ready_o = lane_ready_q;
  assign acq_ready_o  = acq_ready_q;

  // Owner of this cycle
  assign lane_grant   = lane_ready_q & lane_valid;
  assign acq_grant    = acq_ready_q && acq_req_i.valid;
  assign apb_grant    = apb_grant_q;

  // Select the granted request
  olt_access_t access_d;
  olt_access_t access_q;

  always_comb begin
    access_d = '0;
    if (acq_grant) begin
      access_d.valid = 1'b1;
      access_d.source = SourceAcq;
      access_d.tag = acq_req_i.tag;
      access_d.addr = acq_req_i.addr;
    end else if (apb_grant) begin
      access_d.valid  = 1'b1;
      access_d.write  = csr_req_i.write;
      access_d.source = SourceApb;
      access_d.addr   = csr_req_i.addr[CodeAddrWidth+1:2];
      access_d.wdata  = csr_req_i.wdata;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_grant[l]) begin
          access_d.valid = 1'b1;
          access_d.source = SourceLane;
          access_d.lane = LaneWidth'(l);
          access_d.tag = lane_req_i[l].tag;
          access_d.addr = lane_req_i[l].addr;
        end
      end
    end
  end

  // Banks
  logic [BankWidth-1:0] access_bank;
  logic [RowWidth-1:0] access_row;
  logic [NumBanks-1:0][WordWidth-1:0] bank_rdata;

  assign access_bank = access_q.addr[CodeAddrWidth-1:RowWidth];
  assign access_row  = access_q.addr[RowWidth-1:0];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    olt_ram_1p #(
        .Width(WordWidth),
        .Depth(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (access_q.valid && access_bank == BankWidth'(b)),
        .we_i   (access_q.write),
        .addr_i (access_row),
        .wdata_i(access_q.wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  // Track the access to its response
  olt_read_t read_q;
  logic [WordWidth-1:0] read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
      read_q <= '0;
      apb_busy_q <= 1'b0;
    end else begin
      access_q <= access_d;
      read_q <= '{
          valid: access_q.valid,
          write: access_q.write,
          source: access_q.source,
          lane: access_q.lane,
          tag: access_q.tag,
          bank: access_bank
      };
      if (apb_grant) begin
        apb_busy_q <= 1'b1;
      end else if (read_q.valid && read_q.source == SourceApb) begin
        apb_busy_q <= 1'b0;
      end
    end
  end

  assign read_data = bank_rdata[read_q.bank];

  // Responses two cycles after the grant
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_rsp
    assign lane_rsp_o[l] = '{
            valid: read_q.valid && read_q.source == SourceLane && read_q.lane == LaneWidth'(l),
            tag: read_q.tag,
            data: read_data
        };
  end

  assign acq_rsp_o = '{
          valid: read_q.valid && read_q.source == SourceAcq,
          tag: read_q.tag,
          data: read_data
      };

  assign csr_rsp_o = '{
          ready: read_q.valid && read_q.source == SourceApb,
          err: 1'b0,
          rdata: read_q.write ? '0 : read_data
      };

  // Page bits are decoded by the register file
  logic unused_csr_addr;
  assign unused_csr_addr = ^{csr_req_i.addr[ApbAddrWidth-1:CodeAddrWidth+2], csr_req_i.addr[1:0]};

`ifndef SYNTHESIS
  // APB window wait
  int unsigned apb_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_wait_q <= 0;
    end else begin
      apb_wait_q <= (csr_req_i.valid && !csr_rsp_o.ready) ? apb_wait_q + 1 : 0;
    end
  end

  `OLT_ASSERT(apb_wait_bound_a, apb_wait_q <= ApbWaitMax, clk_i, rst_ni)
`endif

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_check
    `OLT_ASSERT_STABLE_VALID(lane_req_stable_a, lane_req_i[l].valid, lane_ready_o[l], lane_req_i[l],
                             clk_i, rst_ni)
    `OLT_ASSERT_KNOWN(lane_valid_known_a, lane_req_i[l].valid, clk_i, rst_ni)
  end

  // A picked requester still holds its request in the granted cycle
  `OLT_ASSERT_NEVER(lane_pick_dropped_a, |(lane_ready_q & ~lane_valid), clk_i, rst_ni)
  `OLT_ASSERT_NEVER(acq_pick_dropped_a, acq_ready_q && !acq_req_i.valid, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(apb_pick_dropped_a, apb_grant_q && !csr_req_i.valid, clk_i, rst_ni)

  `OLT_ASSERT_STABLE_VALID(acq_req_stable_a, acq_req_i.valid, acq_ready_o, acq_req_i, clk_i, rst_ni)
  `OLT_ASSERT_NEVER(apb_grant_busy_a, apb_grant && apb_busy_q, clk_i, rst_ni)
  `OLT_ASSERT(apb_valid_held_a, apb_busy_q |-> csr_req_i.valid, clk_i, rst_ni)

endmodule
