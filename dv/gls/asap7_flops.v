// =============================================================================
// asap7_flops.v : ASAP7 flop models for Verilator
// =============================================================================

// The library models are UDP tables, which Verilator does not read. Only the
// flop types that the flow maps to are given here, beside the flow's own dff.v.

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
