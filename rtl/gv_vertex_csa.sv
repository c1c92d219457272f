// =============================================================================
// gv_vertex_csa.sv : carry-save reduction of many operands to two
// =============================================================================

module gv_vertex_csa
  import gv_pkg::*;
#(
  parameter int unsigned OPERANDS = 28,
  parameter int unsigned WIDTH    = 16
) (
  input  logic [OPERANDS-1:0][WIDTH-1:0] i_operand,
  output logic [   WIDTH-1:0]            o_sum,
  output logic [   WIDTH-1:0]            o_carry
);

  localparam int unsigned DEPTH = csa_depth(OPERANDS);
  localparam int unsigned ROWS = csa_level_offset(OPERANDS, DEPTH) + 2;
  localparam int unsigned LAST = csa_level_offset(OPERANDS, DEPTH);

  logic [ROWS-1:0][WIDTH-1:0] row;

  assign row[OPERANDS-1:0] = i_operand;

  // 3:2 compressor levels. The caller sizes WIDTH for the whole sum, so the
  // carries dropped at the top bit are zero.
  for (genvar v = 0; v < DEPTH; v++) begin : g_level
    localparam int unsigned IN0 = csa_level_offset(OPERANDS, v);
    localparam int unsigned OUT0 = csa_level_offset(OPERANDS, v + 1);
    localparam int unsigned GROUPS = csa_level_rows(OPERANDS, v) / 3;
    localparam int unsigned SPARE = csa_level_rows(OPERANDS, v) % 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;

      assign a = row[IN0+3*g];
      assign b = row[IN0+3*g+1];
      assign c = row[IN0+3*g+2];
      assign row[OUT0+2*g] = a ^ b ^ c;
      assign row[OUT0+2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar s = 0; s < SPARE; s++) begin : g_spare
      assign row[OUT0+2*GROUPS+s] = row[IN0+3*GROUPS+s];
    end
  end

  assign o_sum   = row[LAST];
  assign o_carry = row[LAST+1];

endmodule
