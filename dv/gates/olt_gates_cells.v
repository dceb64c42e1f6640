// Sequential ASAP7 cells for gate-level simulation

// Flop with asynchronous reset and set, inverted output
module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output QN;
  input D, RESETN, SETN, CLK;
  reg q;

  // Give an unknown reset or set an unknown state, so that it is not taken as released
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (RESETN === 1'b0) q <= 1'b0;
    else if (SETN === 1'b0) q <= 1'b1;
    else if (RESETN !== 1'b1 || SETN !== 1'b1) q <= 1'bx;
    else q <= D;

  assign QN = ~q;
endmodule

module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg q;

  always @(posedge CLK) q <= D;

  assign QN = ~q;
endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;

  DFFHQNx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .CLK(CLK));
endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;

  DFFHQNx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .CLK(CLK));
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg q;

  always @(posedge CLK) q <= D;

  assign Q = q;
endmodule

// Flops on the falling edge
module DFFLQNx1_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  reg q;

  always @(negedge CLK) q <= D;

  assign QN = ~q;
endmodule

module DFFLQNx2_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;

  DFFLQNx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .CLK(CLK));
endmodule

module DFFLQNx3_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;

  DFFLQNx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .CLK(CLK));
endmodule

module DFFLQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg q;

  always @(negedge CLK) q <= D;

  assign Q = q;
endmodule

// Scan flops, inverted output
module SDFHx1_ASAP7_75t_R (QN, D, SE, SI, CLK);
  output QN;
  input D, SE, SI, CLK;
  reg q;

  always @(posedge CLK) q <= SE ? SI : D;

  assign QN = ~q;
endmodule

module SDFHx2_ASAP7_75t_R (QN, D, SE, SI, CLK);
  output QN;
  input D, SE, SI, CLK;

  SDFHx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .SE(SE), .SI(SI), .CLK(CLK));
endmodule

module SDFHx3_ASAP7_75t_R (QN, D, SE, SI, CLK);
  output QN;
  input D, SE, SI, CLK;

  SDFHx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .SE(SE), .SI(SI), .CLK(CLK));
endmodule

module SDFHx4_ASAP7_75t_R (QN, D, SE, SI, CLK);
  output QN;
  input D, SE, SI, CLK;

  SDFHx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .SE(SE), .SI(SI), .CLK(CLK));
endmodule

// Latches, open while the clock is high (DHL) or low (DLL)
module DHLx1_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg q;

  always @(CLK or D) if (CLK) q = D;

  assign Q = q;
endmodule

module DHLx2_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;

  DHLx1_ASAP7_75t_R u_latch (.Q(Q), .D(D), .CLK(CLK));
endmodule

module DHLx3_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;

  DHLx1_ASAP7_75t_R u_latch (.Q(Q), .D(D), .CLK(CLK));
endmodule

module DLLx1_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg q;

  always @(CLK or D) if (!CLK) q = D;

  assign Q = q;
endmodule

module DLLx2_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;

  DLLx1_ASAP7_75t_R u_latch (.Q(Q), .D(D), .CLK(CLK));
endmodule

module DLLx3_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;

  DLLx1_ASAP7_75t_R u_latch (.Q(Q), .D(D), .CLK(CLK));
endmodule

// Clock gate, enable latched while the clock is low
module ICGx1_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;
  reg enable;

  always @(CLK or ENA or SE) if (!CLK) enable = ENA | SE;

  assign GCLK = CLK & enable;
endmodule

module ICGx2_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

module ICGx2p67DC_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

module ICGx3_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

module ICGx4DC_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

module ICGx4_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

module ICGx5_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

module ICGx5p33DC_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

module ICGx6p67DC_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

module ICGx8DC_ASAP7_75t_R (GCLK, ENA, SE, CLK);
  output GCLK;
  input ENA, SE, CLK;

  ICGx1_ASAP7_75t_R u_gate (.GCLK(GCLK), .ENA(ENA), .SE(SE), .CLK(CLK));
endmodule

// Scan flops on the falling edge
module SDFLx1_ASAP7_75t_R (QN, D, SE, SI, CLK);
  output QN;
  input D, SE, SI, CLK;
  reg q;

  always @(negedge CLK) q <= SE ? SI : D;

  assign QN = ~q;
endmodule

module SDFLx2_ASAP7_75t_R (QN, D, SE, SI, CLK);
  output QN;
  input D, SE, SI, CLK;

  SDFLx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .SE(SE), .SI(SI), .CLK(CLK));
endmodule

module SDFLx3_ASAP7_75t_R (QN, D, SE, SI, CLK);
  output QN;
  input D, SE, SI, CLK;

  SDFLx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .SE(SE), .SI(SI), .CLK(CLK));
endmodule

module SDFLx4_ASAP7_75t_R (QN, D, SE, SI, CLK);
  output QN;
  input D, SE, SI, CLK;

  SDFLx1_ASAP7_75t_R u_flop (.QN(QN), .D(D), .SE(SE), .SI(SI), .CLK(CLK));
endmodule
