// Time base sample count proof harness

module olt_time_fv
  import olt_pkg::*;
  import olt_time_pkg::*;
#(
    parameter logic [CountWidth-1:0] CountStart = '0
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           enable_i,
    input logic            [NumBands-1:0] band_valid_i,
    input olt_raw_sample_t [NumBands-1:0] band_sample_i,
    input logic            [NumBands-1:0] dfe_valid_i,
    input olt_sample_t     [NumBands-1:0] dfe_sample_i,
    input olt_csr_req_t                   csr_req_i,
    input logic                           time_mark_i
);

  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(NumSlots - 1);
  localparam int unsigned HalfWidth = CountWidth / 2;
  localparam int unsigned FrameLatencyFrames = 2;
  localparam int unsigned MarkDelay = 3;
  localparam int unsigned NumQuarters = 4;
  localparam int unsigned QuarterWidth = CountWidth / NumQuarters;

  logic block_rst_n;
  logic raw_valid;
  olt_raw_sample_t [NumBands-1:0] raw_sample;
  olt_frame_t frame;
  logic [SlotWidth-1:0] slot;
  olt_csr_rsp_t csr_rsp;
  logic slip;
  logic time_mark;
  logic pps;

  olt_time #(
      .CountStart(CountStart)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rst_no       (block_rst_n),
      .enable_i     (enable_i),
      .band_valid_i (band_valid_i),
      .band_sample_i(band_sample_i),
      .raw_valid_o  (raw_valid),
      .raw_sample_o (raw_sample),
      .dfe_valid_i  (dfe_valid_i),
      .dfe_sample_i (dfe_sample_i),
      .frame_o      (frame),
      .slot_o       (slot),
      .csr_req_i    (csr_req_i),
      .csr_rsp_o    (csr_rsp),
      .slip_o       (slip),
      .time_mark_i  (time_mark_i),
      .time_mark_o  (time_mark),
      .pps_o        (pps)
  );

  // Hold reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Keep CTRL.ENABLE clear in reset and in the first cycle after it, because olt_regs shares the
  // block reset and sets the bit at the earliest from a write in that cycle
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge block_rst_n) begin
    if (!block_rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_comb begin
    assume (out_of_reset_q || !enable_i);
    assume (csr_req_i.addr[1:0] == '0);
  end

  // Place the cycle on the frame grid: frame 0 starts with the first band-0 strobe after the
  // enable, numbered CountStart, and every 12 cycles start the next frame. The age counts frames
  // since the start up to 2, because the frame number wraps after 2^64 frames.
  logic started;
  logic started_q;
  logic [SlotWidth-1:0] grid_slot;
  logic [SlotWidth-1:0] grid_slot_q;
  logic [CountWidth-1:0] grid_frame;
  logic [CountWidth-1:0] grid_frame_q;
  logic [1:0] grid_age;
  logic [1:0] grid_age_q;

  always_comb begin
    started = enable_i && (started_q || band_valid_i[0]);
    grid_slot = '0;
    grid_frame = CountStart;
    grid_age = '0;
    if (started && started_q) begin
      grid_age = grid_age_q;
      if (grid_slot_q == LastSlot) begin
        grid_frame = grid_frame_q + 1'b1;
        grid_age   = grid_age_q == 2'(FrameLatencyFrames) ? grid_age_q : grid_age_q + 1'b1;
      end else begin
        grid_slot  = grid_slot_q + 1'b1;
        grid_frame = grid_frame_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge block_rst_n) begin
    if (!block_rst_n) begin
      started_q <= 1'b0;
      grid_slot_q <= '0;
      grid_frame_q <= '0;
      grid_age_q <= '0;
    end else begin
      started_q <= started;
      grid_slot_q <= grid_slot;
      grid_frame_q <= grid_frame;
      grid_age_q <= grid_age;
    end
  end

  // Keep the sample count of the previous cycle
  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] count_prev_q;

  assign count = u_dut.count_q;

  always_ff @(posedge clk_i) begin
    count_prev_q <= count;
  end

  // Track the upper half that a COUNT_LO read captures
  logic count_read;
  logic count_lo_read;
  logic count_hi_read;
  logic captured_q;
  logic [HalfWidth-1:0] captured_hi_q;

  assign count_read = block_rst_n && csr_req_i.valid && csr_rsp.ready && !csr_req_i.write;
  assign count_lo_read = count_read && csr_req_i.addr[7:0] == CountLoOffset;
  assign count_hi_read = count_read && csr_req_i.addr[7:0] == CountHiOffset;

  always_ff @(posedge clk_i or negedge block_rst_n) begin
    if (!block_rst_n) begin
      captured_q <= 1'b0;
      captured_hi_q <= '0;
    end else if (count_lo_read) begin
      captured_q <= started;
      captured_hi_q <= grid_frame[CountWidth-1:HalfWidth];
    end
  end

  // Keep the grid position and the time-mark input of the last cycles
  logic [MarkDelay:0] mark_input_q;
  logic [MarkDelay-1:0] mark_started_q;
  logic [MarkDelay-1:0][SlotWidth-1:0] mark_slot_q;
  logic [MarkDelay-1:0][CountWidth-1:0] mark_frame_q;

  always_ff @(posedge clk_i or negedge block_rst_n) begin
    if (!block_rst_n) begin
      mark_input_q <= '0;
      mark_started_q <= '0;
      mark_slot_q <= '0;
      mark_frame_q <= '0;
    end else begin
      mark_input_q <= {mark_input_q[MarkDelay-1:0], time_mark_i};
      mark_started_q <= {mark_started_q[MarkDelay-2:0], started};
      mark_slot_q <= {mark_slot_q[MarkDelay-2:0], grid_slot};
      mark_frame_q <= {mark_frame_q[MarkDelay-2:0], grid_frame};
    end
  end

  // Auxiliary invariants that tie the time base's state to the grid, so that induction need not
  // reach back to the start of a frame
  logic [CountWidth-1:0] count_plus_one;
  logic quarters_done;
  logic low_ones;

  assign count_plus_one = count + 1'b1;

  // Check the quarters that slots 0 to 3 have stepped so far, and their carry
  always_comb begin
    quarters_done = 1'b1;
    low_ones = 1'b1;
    for (int q = 0; q < NumQuarters; q++) begin
      if (SlotWidth'(q) < slot) begin
        quarters_done &= u_dut.count_next_q[q*QuarterWidth+:QuarterWidth]
            == count_plus_one[q*QuarterWidth+:QuarterWidth];
        low_ones &= &count[q*QuarterWidth+:QuarterWidth];
      end
    end
  end

  tb_grid_match_a :
  assert property (@(posedge clk_i) !block_rst_n || (started_q == u_dut.locked_q
      && grid_age_q <= 2'(FrameLatencyFrames) && grid_slot_q <= LastSlot
      && u_dut.slot_q <= LastSlot));

  tb_count_quarters_a :
  assert property (@(posedge clk_i) !block_rst_n || !started || slot == '0
      || slot > SlotWidth'(NumQuarters) || (quarters_done && u_dut.count_carry_q == low_ones));

  tb_raw_count_a :
  assert property (@(posedge clk_i) !block_rst_n || !started
      || (u_dut.raw_full_q == (grid_age != '0)
      && (grid_age == '0 || u_dut.raw_count_q == grid_frame - 1'b1)));

  tb_count_hi_match_a :
  assert property (@(posedge clk_i) !block_rst_n || !captured_q
      || u_dut.count_hi_q == captured_hi_q);

  // The slot is the position of the cycle in its frame
  tb_slot_a :
  assert property (@(posedge clk_i) !block_rst_n || !started || slot == grid_slot);

  // The sample count is CountStart in the first frame after the enable
  tb_count_start_a :
  assert property (@(posedge clk_i) !block_rst_n || !started || started_q || count == CountStart);

  // The sample count steps by exactly one into each later frame
  tb_count_step_a :
  assert property (@(posedge clk_i) !block_rst_n || !started || !started_q || grid_slot != '0
      || count == count_prev_q + 1'b1);

  // The sample count holds for the rest of the frame
  tb_count_hold_a :
  assert property (@(posedge clk_i) !block_rst_n || !started || !started_q || grid_slot == '0
      || count == count_prev_q);

  // The sample count is the frame number
  tb_count_frame_a :
  assert property (@(posedge clk_i) !block_rst_n || !started || count == grid_frame);

  // The next count is ready from slot 4 on (the design's count_next_a)
  tb_count_next_a :
  assert property (@(posedge clk_i) !block_rst_n || !started || slot < SlotWidth'(NumQuarters)
      || u_dut.count_next_q == count + 1'b1);

  // A COUNT_LO read returns the low half of the frame that holds its answer cycle
  tb_count_lo_a :
  assert property (@(posedge clk_i) !count_lo_read || !started
      || (!csr_rsp.err && csr_rsp.rdata == grid_frame[HalfWidth-1:0]));

  // A COUNT_HI read returns the upper half of the frame of the last COUNT_LO read
  tb_count_hi_a :
  assert property (@(posedge clk_i) !count_hi_read || !captured_q
      || (!csr_rsp.err && csr_rsp.rdata == captured_hi_q));

  // The lanes see each frame with its count 24 cycles after its window starts, and see no frame
  // while the time base is stopped
  tb_frame_count_a :
  assert property (@(posedge clk_i) !block_rst_n || !started
      || (frame.valid == (grid_age == 2'(FrameLatencyFrames))
      && (!frame.valid || frame.count == grid_frame - CountWidth'(FrameLatencyFrames))));

  tb_frame_stopped_a :
  assert property (@(posedge clk_i) !block_rst_n || !frame.valid || started_q);

  // A time mark is raised 3 cycles after the input was first seen high, only when the time base
  // ran in that cycle and the two after it, and holds the frame and slot of that cycle
  tb_mark_count_a :
  assert property (@(posedge clk_i) !block_rst_n || !time_mark
      || (mark_input_q[MarkDelay:MarkDelay-1] == 2'b01 && &mark_started_q
      && u_dut.tm_count == mark_frame_q[MarkDelay-1]
      && u_dut.tm_slot == mark_slot_q[MarkDelay-1]));

endmodule
