// =============================================================================
// cells_dff.v : ASAP7 flop mapping with a separate reset gate
// =============================================================================

// The flow reads the flop types that dfflegalize may keep from lines that start
// with module, which an escaped name does not match, so they are listed here.
/*
module $_DFF_P_
module $_SDFF_PN0_
module $_SDFF_PN1_
module $_SDFF_PP0_
module $_SDFF_PP1_
*/

// The active-low reset is a library gate in front of the flop, so that ABC
// cannot merge it into the next-state logic. Merged, the reset did not clear
// every flop in a netlist simulation started from x, because the old state
// reached the merged gates on two paths and its x did not cancel. An
// active-high synchronous reset is a clear that the logic makes, often with
// thousands of flops behind it, so it stays in the logic that ABC maps and
// buffers.

// A library gate is no load that ABC can see, and an enable that yosys takes
// for a reset can reach a thousand gates. Each reset gate therefore takes its
// reset through its own kept buffer or inverter, which ABC maps as an output
// of its own and buffers by fanout. The keep stops opt_merge from joining
// them again. This costs one cell per flop, a buffer or a copy of the gate
// that drives the reset.

module \$_DFF_P_ (
  input  D,
  input  C,
  output Q
);
  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
    .CLK(C),
    .D  (D),
    .Q  (Q)
  );
endmodule

module \$_SDFF_PN0_ (
  input  D,
  input  C,
  input  R,
  output Q
);
  wire reset_n;
  wire gated;

  (* keep *)
  \$_BUF_ reset_buffer (
    .A(R),
    .Y(reset_n)
  );

  AND2x2_ASAP7_75t_R reset_gate (
    .A(D),
    .B(reset_n),
    .Y(gated)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
    .CLK(C),
    .D  (gated),
    .Q  (Q)
  );
endmodule

module \$_SDFF_PN1_ (
  input  D,
  input  C,
  input  R,
  output Q
);
  wire reset;
  wire gated;

  (* keep *)
  \$_NOT_ reset_invert (
    .A(R),
    .Y(reset)
  );

  OR2x2_ASAP7_75t_R reset_gate (
    .A(D),
    .B(reset),
    .Y(gated)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
    .CLK(C),
    .D  (gated),
    .Q  (Q)
  );
endmodule

module \$_SDFF_PP0_ (
  input  D,
  input  C,
  input  R,
  output Q
);
  wire gated;

  \$_ANDNOT_ clear_gate (
    .A(D),
    .B(R),
    .Y(gated)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
    .CLK(C),
    .D  (gated),
    .Q  (Q)
  );
endmodule

module \$_SDFF_PP1_ (
  input  D,
  input  C,
  input  R,
  output Q
);
  wire gated;

  \$_OR_ clear_gate (
    .A(D),
    .B(R),
    .Y(gated)
  );

  DFFHQx4_ASAP7_75t_R _TECHMAP_REPLACE_ (
    .CLK(C),
    .D  (gated),
    .Q  (Q)
  );
endmodule
