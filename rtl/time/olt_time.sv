// Time base, frame alignment, PPS and time mark

module olt_time
  import olt_pkg::*;
  import olt_time_pkg::*;
#(
    // Preset the count of frame 0 at every enable (verification only, zero in a product build)
    parameter logic [CountWidth-1:0] CountStart = '0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    input  logic enable_i,

    // Sample streams
    input logic            [NumBands-1:0] band_valid_i,
    input olt_raw_sample_t [NumBands-1:0] band_sample_i,

    // Front-end round trip
    output logic                           raw_valid_o,
    output olt_raw_sample_t [NumBands-1:0] raw_sample_o,
    input  logic            [NumBands-1:0] dfe_valid_i,
    input  olt_sample_t     [NumBands-1:0] dfe_sample_i,

    // Frame to the lanes
    output olt_frame_t                 frame_o,
    output logic       [SlotWidth-1:0] slot_o,

    // Registers, events and pins
    input  olt_csr_req_t csr_req_i,
    output olt_csr_rsp_t csr_rsp_o,
    output logic         slip_o,
    input  logic         time_mark_i,
    output logic         time_mark_o,
    output logic         pps_o
);

  `include "olt_assert.svh"

  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(NumSlots - 1);
  localparam int unsigned HalfWidth = CountWidth / 2;
  localparam int unsigned NumQuarters = 4;
  localparam int unsigned QuarterWidth = CountWidth / NumQuarters;
  localparam int unsigned QuarterIndexWidth = $clog2(NumQuarters);

  // Reset release of the block
  // Assertions use the synchronized reset in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  olt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign rst_no = rst_n;

  // Frame lock to band 0
  logic locked_q;
  logic running;
  logic [SlotWidth-1:0] slot_q;
  logic window_end;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_next_q;
  logic count_carry_q;

  assign running = enable_i && (locked_q || band_valid_i[0]);
  assign window_end = running && slot_q == LastSlot;

  // The next frame number is prepared in quarter-word steps early in the frame, so the
  // count itself is only loaded and every reader sees an exact value in every cycle.
  logic [QuarterIndexWidth-1:0] quarter;
  logic [QuarterWidth:0] count_step;

  assign quarter = slot_q[QuarterIndexWidth-1:0];
  assign count_step = {1'b0, count_q[quarter*QuarterWidth+:QuarterWidth]} +
      (QuarterWidth + 1)'(slot_q == '0 ? 1'b1 : count_carry_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      slot_q <= '0;
      count_q <= CountStart;
      count_next_q <= CountStart + 1'b1;
      count_carry_q <= 1'b0;
    end else if (!running) begin
      locked_q <= 1'b0;
      slot_q <= '0;
      count_q <= CountStart;
      count_next_q <= CountStart + 1'b1;
      count_carry_q <= 1'b0;
    end else begin
      locked_q <= 1'b1;
      slot_q   <= window_end ? '0 : slot_q + 1'b1;
      if (window_end) begin
        count_q <= count_next_q;
      end

      // Step one quarter per slot in slots 0 to 3
      if (slot_q < SlotWidth'(NumQuarters)) begin
        {count_carry_q, count_next_q[quarter*QuarterWidth+:QuarterWidth]} <= count_step;
      end
    end
  end

  // First strobe of each band in the window
  logic [NumBands-1:0] strobe;
  logic [NumBands-1:0] seen_q;
  logic [NumBands-1:0] extra;
  logic [NumBands-1:0] missing;
  olt_raw_sample_t [NumBands-1:0] hold_q;
  olt_raw_sample_t [NumBands-1:0] window_sample;

  always_comb begin
    for (int b = 0; b < NumBands; b++) begin
      strobe[b]  = running && band_valid_i[b];
      extra[b]   = strobe[b] && seen_q[b];
      missing[b] = window_end && !seen_q[b] && !strobe[b];
      if (seen_q[b]) begin
        window_sample[b] = hold_q[b];
      end else if (strobe[b]) begin
        window_sample[b] = band_sample_i[b];
      end else begin
        window_sample[b] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
      hold_q <= '0;
    end else begin
      for (int b = 0; b < NumBands; b++) begin
        if (!running || window_end) begin
          seen_q[b] <= 1'b0;
        end else if (strobe[b]) begin
          seen_q[b] <= 1'b1;
        end
        if (strobe[b] && !seen_q[b]) begin
          hold_q[b] <= band_sample_i[b];
        end
      end
    end
  end

  // Slip counters
  logic [NumBands-1:0][SlipWidth-1:0] slip_count_q;
  logic slip_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slip_count_q <= '0;
      slip_q <= 1'b0;
    end else begin
      for (int b = 0; b < NumBands; b++) begin
        if ((extra[b] || missing[b]) && slip_count_q[b] != '1) begin
          slip_count_q[b] <= slip_count_q[b] + 1'b1;
        end
      end
      slip_q <= |(extra | missing);
    end
  end

  assign slip_o = slip_q;

  // Register state
  logic [CountWidth-1:0] epoch_start_q;
  logic [31:0] epoch_period_q;
  logic epoch_enable_q;
  logic [CountWidth-1:0] pps_start_q;
  logic [31:0] pps_period_q;
  logic [31:0] pps_width_q;
  logic [SlotWidth-1:0] pps_slot_q;
  logic pps_enable_q;
  logic [HalfWidth-1:0] count_hi_q;

  // Measurement epoch
  logic epoch_arm;
  logic epoch_hit;

  olt_time_seq #(
      .PeriodWidth(32),
      .Lead       (SeqLead)
  ) u_epoch (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .running_i(running),
      .enable_i (epoch_enable_q),
      .arm_i    (epoch_arm),
      .check_i  (running && slot_q == '0),
      .count_i  (count_q),
      .start_i  (epoch_start_q),
      .period_i (epoch_period_q),
      .hit_o    (epoch_hit)
  );

  // Raw stage, 12 cycles after the window start
  logic window_epoch_q;
  logic raw_valid_q;
  logic raw_full_q;
  logic raw_epoch_q;
  logic [CountWidth-1:0] raw_count_q;
  olt_raw_sample_t [NumBands-1:0] raw_sample_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      window_epoch_q <= 1'b0;
      raw_valid_q <= 1'b0;
      raw_full_q <= 1'b0;
      raw_epoch_q <= 1'b0;
      raw_count_q <= '0;
      raw_sample_q <= '0;
    end else if (!running) begin
      window_epoch_q <= 1'b0;
      raw_valid_q <= 1'b0;
      raw_full_q <= 1'b0;
      raw_epoch_q <= 1'b0;
    end else begin
      raw_valid_q <= window_end;
      if (window_end) begin
        window_epoch_q <= 1'b0;
        raw_full_q <= 1'b1;
        raw_epoch_q <= window_epoch_q || epoch_hit;
        raw_count_q <= count_q;
        raw_sample_q <= window_sample;
      end else if (epoch_hit) begin
        window_epoch_q <= 1'b1;
      end
    end
  end

  assign raw_valid_o  = raw_valid_q;
  assign raw_sample_o = raw_sample_q;

  // Frame stage, 24 cycles after the window start
  logic [NumBands-1:0] dfe_got_q;
  olt_sample_t [NumBands-1:0] dfe_hold_q;
  olt_frame_t frame_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      dfe_got_q <= '0;
      dfe_hold_q <= '0;
      frame_q <= '0;
    end else if (!running) begin
      dfe_got_q <= '0;
      frame_q.valid <= 1'b0;
      frame_q.epoch <= 1'b0;
    end else begin
      for (int b = 0; b < NumBands; b++) begin
        if (window_end) begin
          dfe_got_q[b] <= 1'b0;
          if (dfe_valid_i[b]) begin
            frame_q.band[b] <= dfe_sample_i[b];
          end else if (dfe_got_q[b]) begin
            frame_q.band[b] <= dfe_hold_q[b];
          end else begin
            frame_q.band[b] <= '0;
          end
        end else if (dfe_valid_i[b]) begin
          dfe_got_q[b]  <= 1'b1;
          dfe_hold_q[b] <= dfe_sample_i[b];
        end
      end
      if (window_end) begin
        frame_q.valid <= raw_full_q;
        frame_q.epoch <= raw_full_q && raw_epoch_q;
        frame_q.count <= raw_count_q;
      end
    end
  end

  assign frame_o = frame_q;
  assign slot_o  = slot_q;

  // PPS
  logic pps_arm;

  olt_pps #(
      .PeriodWidth(32),
      .WidthWidth (32),
      .Lead       (SeqLead)
  ) u_pps (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .time_enable_i(enable_i),
      .running_i    (running),
      .enable_i     (pps_enable_q),
      .arm_i        (pps_arm),
      .slot_i       (slot_q),
      .count_i      (count_q),
      .start_i      (pps_start_q),
      .start_slot_i (pps_slot_q),
      .period_i     (pps_period_q),
      .width_i      (pps_width_q),
      .pps_o        (pps_o)
  );

  // Time mark
  logic tm_release;
  logic tm_valid;
  logic tm_overrun;
  logic [SlotWidth-1:0] tm_slot;
  logic [CountWidth-1:0] tm_count;

  olt_time_mark u_time_mark (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .time_mark_i(time_mark_i),
      .running_i  (running),
      .slot_i     (slot_q),
      .count_i    (count_q),
      .release_i  (tm_release),
      .valid_o    (tm_valid),
      .overrun_o  (tm_overrun),
      .slot_o     (tm_slot),
      .count_o    (tm_count),
      .event_o    (time_mark_o)
  );

  // Register access answers one cycle after the request appears
  logic csr_ready_q;
  logic csr_access;
  logic csr_write;
  logic csr_read;
  logic [7:2] csr_offset;
  logic [31:0] wdata;
  logic csr_err;
  logic [31:0] csr_rdata;

  assign csr_access = csr_req_i.valid && csr_ready_q;
  assign csr_offset = csr_req_i.addr[7:2];
  assign wdata = csr_req_i.wdata;

  always_comb begin
    csr_err   = 1'b0;
    csr_rdata = '0;
    unique case ({
      csr_offset, 2'b00
    })
      CountLoOffset: begin
        csr_rdata = count_q[HalfWidth-1:0];
        csr_err   = csr_req_i.write;
      end
      CountHiOffset: begin
        csr_rdata = count_hi_q;
        csr_err   = csr_req_i.write;
      end
      SlipCountOffset: begin
        csr_rdata = {slip_count_q[1], slip_count_q[0]};
        csr_err   = csr_req_i.write;
      end
      EpochStartLoOffset: begin
        csr_rdata = epoch_start_q[HalfWidth-1:0];
        csr_err   = csr_req_i.write && epoch_enable_q;
      end
      EpochStartHiOffset: begin
        csr_rdata = epoch_start_q[CountWidth-1:HalfWidth];
        csr_err   = csr_req_i.write && epoch_enable_q;
      end
      EpochPeriodOffset: begin
        csr_rdata = epoch_period_q;
        csr_err = csr_req_i.write &&
            (epoch_enable_q || wdata < EpochPeriodMin || wdata > EpochPeriodMax);
      end
      EpochCtrlOffset: csr_rdata = 32'(epoch_enable_q);
      PpsStartLoOffset: begin
        csr_rdata = pps_start_q[HalfWidth-1:0];
        csr_err   = csr_req_i.write && pps_enable_q;
      end
      PpsStartHiOffset: begin
        csr_rdata = pps_start_q[CountWidth-1:HalfWidth];
        csr_err   = csr_req_i.write && pps_enable_q;
      end
      PpsPeriodOffset: begin
        csr_rdata = pps_period_q;
        csr_err   = csr_req_i.write && (pps_enable_q || wdata == '0);
      end
      PpsWidthOffset: begin
        csr_rdata = pps_width_q;
        csr_err   = csr_req_i.write && (pps_enable_q || wdata == '0);
      end
      PpsCtrlOffset: begin
        csr_rdata = {20'b0, pps_slot_q, 7'b0, pps_enable_q};
        csr_err = csr_req_i.write && (wdata[11:8] > LastSlot ||
            (pps_enable_q && wdata[0] && wdata[11:8] != pps_slot_q));
      end
      TmStatusOffset: begin
        csr_rdata = {20'b0, tm_slot, 6'b0, tm_overrun, tm_valid};
        csr_err   = csr_req_i.write;
      end
      TmCountLoOffset: begin
        csr_rdata = tm_count[HalfWidth-1:0];
        csr_err   = csr_req_i.write;
      end
      TmCountHiOffset: begin
        csr_rdata = tm_count[CountWidth-1:HalfWidth];
        csr_err   = csr_req_i.write;
      end
      default: csr_err = 1'b1;
    endcase
  end

  assign csr_write = csr_access && csr_req_i.write && !csr_err;
  assign csr_read = csr_access && !csr_req_i.write && !csr_err;
  // A refused read is an unmapped one, whose read data is already zero, and olt_regs zeroes the
  // read data of every write, so the write checks stay off the read path to olt_regs
  assign csr_rsp_o = '{ready: csr_ready_q, err: csr_err, rdata: csr_rdata};

  assign epoch_arm = csr_write && csr_offset == EpochCtrlOffset[7:2] && wdata[0] && !epoch_enable_q;
  assign pps_arm = csr_write && csr_offset == PpsCtrlOffset[7:2] && wdata[0] && !pps_enable_q;
  assign tm_release = csr_read && csr_offset == TmCountHiOffset[7:2];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      csr_ready_q <= 1'b0;
      count_hi_q <= '0;
      epoch_start_q <= '0;
      epoch_period_q <= EpochPeriodMax;
      epoch_enable_q <= 1'b0;
      pps_start_q <= '0;
      pps_period_q <= PpsPeriodReset;
      pps_width_q <= PpsWidthReset;
      pps_slot_q <= '0;
      pps_enable_q <= 1'b0;
    end else begin
      csr_ready_q <= csr_req_i.valid && !csr_ready_q;
      if (csr_read && csr_offset == CountLoOffset[7:2]) begin
        count_hi_q <= count_q[CountWidth-1:HalfWidth];
      end
      if (csr_write) begin
        unique case ({
          csr_offset, 2'b00
        })
          EpochStartLoOffset: epoch_start_q[HalfWidth-1:0] <= wdata;
          EpochStartHiOffset: epoch_start_q[CountWidth-1:HalfWidth] <= wdata;
          EpochPeriodOffset: epoch_period_q <= wdata;
          EpochCtrlOffset: epoch_enable_q <= wdata[0];
          PpsStartLoOffset: pps_start_q[HalfWidth-1:0] <= wdata;
          PpsStartHiOffset: pps_start_q[CountWidth-1:HalfWidth] <= wdata;
          PpsPeriodOffset: pps_period_q <= wdata;
          PpsWidthOffset: pps_width_q <= wdata;
          PpsCtrlOffset: begin
            pps_enable_q <= wdata[0];
            pps_slot_q   <= wdata[11:8];
          end
          default: ;
        endcase
      end
    end
  end

  // Address bits outside the page are decoded by the register file
  logic unused_addr;
  assign unused_addr = ^{csr_req_i.addr[ApbAddrWidth-1:8], csr_req_i.addr[1:0]};

  // A sample still in the front end when the time base stops returns while it is stopped and is
  // dropped with its frame
  `OLT_ASSERT(dfe_in_window_a, |dfe_valid_i && running |-> slot_q != LastSlot, clk_i, rst_n)
  `OLT_ASSERT(count_next_a, slot_q < SlotWidth'(NumQuarters) || count_next_q == count_q + 1'b1,
              clk_i, rst_n)
  `OLT_ASSERT(slot_in_range_a, slot_q <= LastSlot, clk_i, rst_n)
  `OLT_ASSERT(raw_period_a, raw_valid_q |=> !raw_valid_q, clk_i, rst_n)
  `OLT_ASSERT(frame_slot_zero_a, $rose(frame_q.valid) |-> slot_q == '0, clk_i, rst_n)
  `OLT_ASSERT(csr_stable_a, csr_req_i.valid && !csr_ready_q |=> csr_req_i.valid, clk_i, rst_n)
  `OLT_ASSERT_NEVER(refused_read_zero_a,
                    csr_access && !csr_req_i.write && csr_err && csr_rdata != '0, clk_i, rst_n)
  `OLT_ASSERT_KNOWN(frame_valid_known_a, frame_q.valid, clk_i, rst_n)
  `OLT_ASSERT_KNOWN(pps_known_a, pps_o, clk_i, rst_n)

endmodule
