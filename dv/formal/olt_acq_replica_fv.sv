// Acquisition replica FIFO proof harness

module olt_acq_replica_fv
  import olt_pkg::*;
  import olt_acq_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                clear_i,
    input logic                                boc_i,
    input logic          [      ChipWidth-1:0] code_len_i,
    input logic          [   MemSlotWidth-1:0] mem_slot_i,
    input olt_lfsr_cfg_t [                1:0] lfsr_i,
    input logic                                start_i,
    input logic          [  HalfChipWidth-1:0] start_half_i,
    input logic                                ready_i,
    input logic                                code_ready_i,
    input logic          [               31:0] code_data_i
);

  localparam int unsigned GrantWait = 8;
  localparam int unsigned WaitWidth = 4;
  localparam int unsigned Latency = 2;
  localparam int unsigned MinCodeLen = 256;

  // Prove at code lengths of 256 to 287 chips: eight whole words and a last word of every length from 0 to
  // 31 chips. A longer code adds whole words only, but the proofs do not reach it.
  localparam int unsigned MaxCodeLen = 287;

  // Encoding of the generator's run state, which slang does not reach by a hierarchical name
  localparam logic [1:0] RunState = 2'd2;

  logic valid;
  logic bit_value;
  olt_code_req_t code_req;
  olt_code_rsp_t code_rsp;
  logic idle;

  olt_acq_replica u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .code_src_i  (CodeMemory),
      .boc_i       (boc_i),
      .code_len_i  (code_len_i),
      .mem_slot_i  (mem_slot_i),
      .lfsr_i      (lfsr_i),
      .start_i     (start_i),
      .start_half_i(start_half_i),
      .valid_o     (valid),
      .bit_o       (bit_value),
      .ready_i     (ready_i),
      .code_req_o  (code_req),
      .code_ready_i(code_ready_i),
      .code_rsp_i  (code_rsp),
      .idle_o      (idle)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Hold the code configuration of a search
  logic [ChipWidth-1:0] code_len_q;
  logic [MemSlotWidth-1:0] mem_slot_q;

  always_ff @(posedge clk_i) begin
    code_len_q <= code_len_i;
    mem_slot_q <= mem_slot_i;
  end

  always_comb begin
    assume (first_q || (code_len_i == code_len_q && mem_slot_i == mem_slot_q));
    assume (code_len_i >= ChipWidth'(MinCodeLen) && code_len_i <= ChipWidth'(MaxCodeLen));
    assume (mem_slot_i < MemSlotWidth'(NumPrimarySlots));
    assume (!start_i || start_half_i < {code_len_i, 1'b0});
  end

  // Code SRAM port: a request is taken at most 8 cycles after it is first offered, and is
  // answered 2 cycles after it is taken
  logic [WaitWidth-1:0] port_wait_q;
  logic [Latency-1:0] rsp_valid_q;
  logic [Latency-1:0][SlotWidth-1:0] rsp_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_wait_q <= '0;
      rsp_valid_q <= '0;
      rsp_tag_q   <= '0;
    end else begin
      port_wait_q <= (code_req.valid && !code_ready_i) ? port_wait_q + 1'b1 : '0;
      rsp_valid_q <= {rsp_valid_q[0], code_req.valid && code_ready_i};
      rsp_tag_q   <= {rsp_tag_q[0], code_req.tag};
    end
  end

  assign code_rsp = '{valid: rsp_valid_q[Latency-1], tag: rsp_tag_q[Latency-1], data: code_data_i};

  always_comb begin
    assume (!code_ready_i || code_req.valid);
    assume (port_wait_q < WaitWidth'(GrantWait) || code_ready_i);
  end

  // Words finished since the last start, and whether the FIFO has been full since then
  logic [1:0] pops_q;
  logic primed_q;
  logic running;
  logic fifo_full;

  assign running = u_dut.state_q == RunState && !start_i && !clear_i;
  assign fifo_full = u_dut.fifo_count_q == 3'(ReplicaFifoDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pops_q   <= '0;
      primed_q <= 1'b0;
    end else if (start_i || clear_i) begin
      pops_q   <= '0;
      primed_q <= 1'b0;
    end else begin
      if (u_dut.pop && pops_q != '1) begin
        pops_q <= pops_q + 1'b1;
      end
      if (fifo_full) begin
        primed_q <= 1'b1;
      end
    end
  end

  // Once full, the FIFO never runs dry, whatever the replay takes
  rep_keeps_up_a :
  assert property (@(posedge clk_i) !rst_ni || !running || !primed_q || valid);

  // The FIFO is full before the third word of a start is finished
  rep_primed_a :
  assert property (@(posedge clk_i) !rst_ni || !running || !u_dut.pop || pops_q != 2'd2
      || primed_q || fifo_full);

endmodule
