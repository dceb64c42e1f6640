// Front-end DC removal

module olt_dfe_dc
  import olt_pkg::*;
  import olt_dfe_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             valid_i,
    input  olt_raw_sample_t                                  raw_i,
    input  logic                                             enable_i,
    input  logic            [ DcShiftWidth-1:0]              shift_i,
    output logic                                             valid_o,
    output olt_dfe_sample_t                                  sample_o,
    output logic            [NumComponents-1:0][DcWidth-1:0] est_o
);

  `include "olt_assert.svh"

  localparam int unsigned RoundShift = DcFrac - SampleFrac;

  logic                    valid_q;
  logic                    update_q;
  logic                    enable_q;
  logic [DcShiftWidth-1:0] shift_q;
  logic [ SampleWidth-1:0] out_d    [NumComponents];
  logic [ SampleWidth-1:0] out_q    [NumComponents];

  for (genvar comp = 0; comp < NumComponents; comp++) begin : g_comp
    logic signed [   RawWidth-1:0] raw;
    logic signed [DcDiffWidth-1:0] scaled;
    logic signed [DcDiffWidth-1:0] diff_d;
    logic signed [DcDiffWidth-1:0] rounded;
    logic signed [DcDiffWidth-1:0] diff_q;
    logic signed [    DcWidth-1:0] shifted_q;
    logic signed [    DcWidth-1:0] est_q;
    logic signed [DcDiffWidth-1:0] est_wide;

    assign raw = (comp == 0) ? raw_i.i : raw_i.q;

    // Subtract the estimate, with and without the rounding half
    assign scaled = {raw[RawWidth-1], raw, {DcFrac{1'b0}}};
    assign est_wide = DcDiffWidth'(est_q);
    assign diff_d = scaled - est_wide;
    assign rounded = (scaled | DcDiffWidth'(1 << (RoundShift - 1))) - est_wide;
    assign out_d[comp] = enable_i ? SampleWidth'(rounded >>> RoundShift) : SampleWidth'($signed(
        {raw, {SampleFrac{1'b0}}}
    ));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        diff_q <= '0;
        shifted_q <= '0;
        est_q <= '0;
      end else begin
        if (valid_i) begin
          diff_q <= diff_d;
        end
        if (valid_q) begin
          shifted_q <= DcWidth'(diff_q >>> shift_q);
        end
        if (update_q) begin
          est_q <= enable_q ? est_q + shifted_q : '0;
        end
      end
    end

    assign est_o[comp] = est_q;

    // Estimate stays inside the raw range
    `OLT_ASSERT(EstRange_A, (est_q >= -(28'sd8 <<< DcFrac)) && (est_q <= (28'sd7 <<< DcFrac)),
                clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      update_q <= 1'b0;
      enable_q <= 1'b0;
      shift_q <= '0;
      out_q <= '{default: '0};
    end else begin
      valid_q  <= valid_i;
      update_q <= valid_q;
      if (valid_i) begin
        enable_q <= enable_i;
        shift_q <= shift_i;
        out_q <= out_d;
      end
    end
  end

  assign valid_o = valid_q;
  assign sample_o.i = out_q[0];
  assign sample_o.q = out_q[1];

  `OLT_ASSERT(ShiftRange_A, valid_i |-> (shift_i <= DcShiftWidth'(DcShiftMax)), clk_i, rst_ni)

endmodule
