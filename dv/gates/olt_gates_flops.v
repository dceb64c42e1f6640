// ASAP7 flops as Yosys flop cells, for the two-state Verilator build

// Flop with asynchronous reset and set, reset first as in olt_gates_cells.v
module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output QN;
  input D, RESETN, SETN, CLK;
  wire q;

  \$_DFFSR_PNN_ _TECHMAP_REPLACE_ (.C(CLK), .S(SETN), .R(RESETN), .D(D), .Q(q));
  assign QN = ~q;
endmodule

// Flops on the rising edge
module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  wire q;

  \$_DFF_P_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(q));
  assign QN = ~q;
endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  wire q;

  \$_DFF_P_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(q));
  assign QN = ~q;
endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  wire q;

  \$_DFF_P_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(q));
  assign QN = ~q;
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;

  \$_DFF_P_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(Q));
endmodule

// Flops on the falling edge
module DFFLQNx1_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  wire q;

  \$_DFF_N_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(q));
  assign QN = ~q;
endmodule

module DFFLQNx2_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  wire q;

  \$_DFF_N_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(q));
  assign QN = ~q;
endmodule

module DFFLQNx3_ASAP7_75t_R (QN, D, CLK);
  output QN;
  input D, CLK;
  wire q;

  \$_DFF_N_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(q));
  assign QN = ~q;
endmodule

module DFFLQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;

  \$_DFF_N_ _TECHMAP_REPLACE_ (.C(CLK), .D(D), .Q(Q));
endmodule
