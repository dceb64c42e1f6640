// Code SRAM proof harness

module olt_codemem_fv
  import olt_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input olt_code_req_t [     NumLanes-1:0] lane_req_i,
    input olt_code_req_t                     acq_req_i,
    input olt_csr_req_t                      csr_req_i,
    input logic          [CodeAddrWidth-1:0] tracked_addr_i,
    input logic          [             31:0] free_data_i,
    input logic          [              3:0] tracked_port_i,
    input logic          [              4:0] tracked_bit_i
);

  localparam int unsigned QueueDepth = 3;
  localparam int unsigned OpenWidth = 2;
  localparam int unsigned AgeWidth = 2;
  localparam int unsigned LatencyMax = 2;
  localparam int unsigned NumPorts = NumLanes + 1;
  localparam int unsigned AcqPort = NumLanes;
  localparam int unsigned WordWidth = 32;

  logic          [NumLanes-1:0] lane_ready;
  olt_code_rsp_t [NumLanes-1:0] lane_rsp;
  logic                         acq_ready;
  olt_code_rsp_t                acq_rsp;
  olt_csr_rsp_t                 csr_rsp;

  olt_codemem u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_req_i  (lane_req_i),
      .lane_ready_o(lane_ready),
      .lane_rsp_o  (lane_rsp),
      .acq_req_i   (acq_req_i),
      .acq_ready_o (acq_ready),
      .acq_rsp_o   (acq_rsp),
      .csr_req_i   (csr_req_i),
      .csr_rsp_o   (csr_rsp)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Requesters hold a request until it is taken
  olt_code_req_t [NumLanes-1:0] lane_req_q;
  olt_code_req_t acq_req_q;
  olt_csr_req_t csr_req_q;
  logic [NumLanes-1:0] lane_wait_q;
  logic acq_wait_q;
  logic csr_wait_q;

  always_ff @(posedge clk_i) begin
    lane_req_q <= lane_req_i;
    acq_req_q  <= acq_req_i;
    csr_req_q  <= csr_req_i;
    for (int l = 0; l < NumLanes; l++) begin
      lane_wait_q[l] <= rst_ni && lane_req_i[l].valid && !lane_ready[l];
    end
    acq_wait_q <= rst_ni && acq_req_i.valid && !acq_ready;
    csr_wait_q <= rst_ni && csr_req_i.valid && !csr_rsp.ready;
  end

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      assume (!lane_wait_q[l] || lane_req_i[l] == lane_req_q[l]);
    end
    assume (!acq_wait_q || acq_req_i == acq_req_q);
    assume (!csr_wait_q || csr_req_i == csr_req_q);
  end

  // Track one code word through the RAM, at an address the solver picks and keeps
  logic [CodeAddrWidth-1:0] tracked_addr;
  logic [CodeAddrWidth-1:0] tracked_addr_q;

  assign tracked_addr = tracked_addr_i;

  always_ff @(posedge clk_i) begin
    tracked_addr_q <= tracked_addr_i;
  end

  logic [3:0] tracked_port_q;
  logic [4:0] tracked_bit_q;

  always_ff @(posedge clk_i) begin
    tracked_port_q <= tracked_port_i;
    tracked_bit_q  <= tracked_bit_i;
  end

  always_comb begin
    assume (first_q || tracked_addr_i == tracked_addr_q);
    assume (first_q || tracked_port_i == tracked_port_q);
    assume (first_q || tracked_bit_i == tracked_bit_q);
    assume (tracked_port_i < 4'(NumPorts));
  end

  logic known_q;
  logic word_q;
  logic [CodeAddrWidth-1:0] csr_word;

  assign csr_word = csr_req_i.addr[CodeAddrWidth+1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
      word_q  <= '0;
    end else if (u_dut.apb_grant && csr_req_i.write && csr_word == tracked_addr) begin
      known_q <= 1'b1;
      word_q  <= csr_req_i.wdata[tracked_bit_i];
    end
  end

  // Shadow queue per port: tag, age and expected data of each request taken
  logic [NumPorts-1:0] taken;
  logic [NumPorts-1:0] answered;
  logic [NumPorts-1:0][SlotWidth-1:0] taken_tag;
  logic [NumPorts-1:0][CodeAddrWidth-1:0] taken_addr;
  logic [NumPorts-1:0][SlotWidth-1:0] rsp_tag;
  logic [NumPorts-1:0][WordWidth-1:0] rsp_data;

  for (genvar l = 0; l < NumLanes; l++) begin : g_port
    assign taken[l]      = lane_req_i[l].valid && lane_ready[l];
    assign taken_tag[l]  = lane_req_i[l].tag;
    assign taken_addr[l] = lane_req_i[l].addr;
    assign answered[l]   = lane_rsp[l].valid;
    assign rsp_tag[l]    = lane_rsp[l].tag;
    assign rsp_data[l]   = lane_rsp[l].data;
  end

  logic [NumLanes-1:0] lane_valid_now;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_valid
    assign lane_valid_now[l] = lane_req_i[l].valid;
  end

  assign taken[AcqPort]      = acq_req_i.valid && acq_ready;
  assign taken_tag[AcqPort]  = acq_req_i.tag;
  assign taken_addr[AcqPort] = acq_req_i.addr;
  assign answered[AcqPort]   = acq_rsp.valid;
  assign rsp_tag[AcqPort]    = acq_rsp.tag;
  assign rsp_data[AcqPort]   = acq_rsp.data;

  logic [NumPorts-1:0][OpenWidth-1:0] count_q;
  logic [NumPorts-1:0][QueueDepth-1:0][SlotWidth-1:0] tag_q;
  logic [NumPorts-1:0][QueueDepth-1:0][AgeWidth-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      tag_q   <= '0;
      age_q   <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic [OpenWidth-1:0] count;
        logic [QueueDepth-1:0][SlotWidth-1:0] tags;
        logic [QueueDepth-1:0][AgeWidth-1:0] ages;
        count = count_q[p];
        tags  = tag_q[p];
        for (int e = 0; e < QueueDepth; e++) begin
          ages[e] = (age_q[p][e] == '1) ? age_q[p][e] : age_q[p][e] + 1'b1;
        end
        if (answered[p] && count != '0) begin
          for (int e = 0; e < QueueDepth - 1; e++) begin
            tags[e] = tags[e+1];
            ages[e] = ages[e+1];
          end
          count = count - 1'b1;
        end
        if (taken[p] && count < OpenWidth'(QueueDepth)) begin
          tags[count] = taken_tag[p];
          ages[count] = AgeWidth'(1);
          count       = count + 1'b1;
        end
        count_q[p] <= count;
        tag_q[p]   <= tags;
        age_q[p]   <= ages;
      end
    end
  end

  // Expected bit of the tracked port, in the same order
  logic [QueueDepth-1:0] check_q;
  logic [QueueDepth-1:0] data_q;
  logic [ OpenWidth-1:0] tracked_count;

  assign tracked_count = count_q[tracked_port_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
      data_q  <= '0;
    end else begin
      logic [ OpenWidth-1:0] count;
      logic [QueueDepth-1:0] checks;
      logic [QueueDepth-1:0] datas;
      count  = tracked_count;
      checks = check_q;
      datas  = data_q;
      if (answered[tracked_port_i] && count != '0) begin
        for (int e = 0; e < QueueDepth - 1; e++) begin
          checks[e] = checks[e+1];
          datas[e]  = datas[e+1];
        end
        count = count - 1'b1;
      end
      if (taken[tracked_port_i] && count < OpenWidth'(QueueDepth)) begin
        checks[count] = known_q && taken_addr[tracked_port_i] == tracked_addr;
        datas[count]  = word_q;
      end
      check_q <= checks;
      data_q  <= datas;
    end
  end

`ifndef OLT_FV_DATA
  // Responses in request order with their tags, none lost or duplicated
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    cm_rsp_in_order_a :
    assert property (@(posedge clk_i) !rst_ni || !answered[p]
        || (count_q[p] != '0 && rsp_tag[p] == tag_q[p][0]));

    cm_rsp_latency_a :
    assert property (@(posedge clk_i) !rst_ni || count_q[p] == '0
        || age_q[p][0] < AgeWidth'(LatencyMax) || answered[p]);

    cm_shadow_room_a :
    assert property (@(posedge clk_i) !rst_ni || count_q[p] < OpenWidth'(QueueDepth));

  end

  // A waiting lane request is offered to the arbiter in every cycle, so its wait is the
  // arbiter's, and its answer follows 2 cycles after it is taken
  cm_lane_offer_a :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.lane_offer
      == (lane_valid_now & ~lane_ready)));
`endif

  // One APB access at a time, answered once
  logic [1:0] csr_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_open_q <= '0;
    end else begin
      csr_open_q <= csr_open_q + 2'(u_dut.apb_grant) - 2'(csr_rsp.ready);
    end
  end

`ifndef OLT_FV_DATA
  // An APB window access asks the arbiter at once and is answered 2 cycles after its grant,
  // so its stall is the arbiter wait plus 3 cycles
  logic [1:0] apb_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_granted_q <= '0;
    end else begin
      apb_granted_q <= {apb_granted_q[0], u_dut.apb_grant};
    end
  end

  cm_apb_latency_a :
  assert property (@(posedge clk_i) !rst_ni || (csr_rsp.ready == apb_granted_q[1]
      && (!csr_req_i.valid || csr_open_q != '0 || csr_rsp.ready || u_dut.apb_grant
      || u_dut.apb_offer)));

  cm_apb_once_a :
  assert property (@(posedge clk_i) !rst_ni || (csr_open_q <= 2'd1 && (!csr_rsp.ready
      || (csr_open_q == 2'd1 && csr_req_i.valid))));
`endif

`ifdef OLT_FV_DATA
  // Read data is the last word written, checked on one bit the solver picks
  cm_rsp_data_a :
  assert property (@(posedge clk_i) !rst_ni || !answered[tracked_port_i] || tracked_count == '0
      || !check_q[0] || rsp_data[tracked_port_i][tracked_bit_i] == data_q[0]);

  // No write can come between an APB read's grant and its answer
  cm_apb_data_a :
  assert property (@(posedge clk_i) !rst_ni || !csr_rsp.ready || csr_req_i.write || !known_q
      || csr_word != tracked_addr || csr_rsp.rdata[tracked_bit_i] == word_q);
`endif

endmodule
