// Flip-flops of the ASAP7 RVT library with nonblocking updates, for Verilator.

`define WAC_GATE_FLOP(name, out, edge_kind, inverted) \
module name (out, D, CLK); \
  output logic out; \
  input logic D, CLK; \
  always_ff @(edge_kind CLK) out <= inverted D; \
endmodule

`WAC_GATE_FLOP(DFFHQNx1_ASAP7_75t_R, QN, posedge, ~)
`WAC_GATE_FLOP(DFFHQNx2_ASAP7_75t_R, QN, posedge, ~)
`WAC_GATE_FLOP(DFFHQNx3_ASAP7_75t_R, QN, posedge, ~)
`WAC_GATE_FLOP(DFFHQx4_ASAP7_75t_R, Q, posedge, )
`WAC_GATE_FLOP(DFFLQNx1_ASAP7_75t_R, QN, negedge, ~)
`WAC_GATE_FLOP(DFFLQNx2_ASAP7_75t_R, QN, negedge, ~)
`WAC_GATE_FLOP(DFFLQNx3_ASAP7_75t_R, QN, negedge, ~)
`WAC_GATE_FLOP(DFFLQx4_ASAP7_75t_R, Q, negedge, )

// SETN wins when both are low, as in the platform model.
module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output logic QN;
  input logic D, RESETN, SETN, CLK;

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule
