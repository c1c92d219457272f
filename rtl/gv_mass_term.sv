// =============================================================================
// gv_mass_term.sv : one mass-squared term from its segment tables
// =============================================================================

module gv_mass_term
  import gv_pkg::*;
  import gv_mass_pkg::*;
#(
  parameter bit SIN = 1'b0
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_valid,
  input  logic [ MASS_ARG_W-1:0] i_argument,
  output logic [MASS_KEXP_W-1:0] o_exponent,  // one clock after i_argument
  output logic [MASS_TERM_W-1:0] o_mantissa   // two clocks after i_argument
);

  localparam int unsigned SEGMENTS = SIN ? MASS_SIN_SEGS : MASS_SINH_SEGS;
  localparam int unsigned SQUARE_W = 2 * MASS_OFS_W;
  localparam int unsigned SUM_W = MASS_BASE_W + MASS_EXTRA_W + 3;

  // ===========================================================================
  // Table lookup
  // ===========================================================================

  function automatic mass_seg_t segment(input logic [MASS_SEG_W-1:0] index);
    if (32'(index) >= SEGMENTS) return '0;
    return SIN ? MASS_SIN_SEG[index] : MASS_SINH_SEG[index];
  endfunction

  function automatic mass_seg_t direct(input logic [MASS_OFS_W-1:0] index);
    return SIN ? MASS_SIN_DIRECT[index] : MASS_SINH_DIRECT[index];
  endfunction

  logic      [MASS_SEG_W-1:0] segment_number;
  logic      [MASS_OFS_W-1:0] offset;
  mass_seg_t                  entry_nxt;

  assign segment_number = i_argument[MASS_ARG_W-1:MASS_OFS_W];
  assign offset         = i_argument[MASS_OFS_W-1:0];

  // The offset is kept for direct entries, whose slope and curve are zero.
  assign entry_nxt      = (segment_number == '0) ? direct(offset) : segment(segment_number);

  mass_seg_t                  entry_r;
  logic      [MASS_OFS_W-1:0] offset_r;
  logic      [  SQUARE_W-1:0] square_r;

  always_ff @(posedge i_clk) begin
    entry_r  <= entry_nxt;
    offset_r <= offset;
    square_r <= SQUARE_W'(offset) * SQUARE_W'(offset);
  end

  assign o_exponent = entry_r.exp;

  // ===========================================================================
  // Quadratic segment
  // ===========================================================================

  // Base, slope and curve rows
  logic signed [SUM_W-1:0] base_row;
  logic signed [SUM_W-1:0] slope_rows;
  logic signed [SUM_W-1:0] curve_rows;
  logic signed [SUM_W-1:0] sum;

  assign base_row   = SUM_W'({entry_r.base, {MASS_EXTRA_W{1'b0}}});
  assign slope_rows = SUM_W'(offset_r) * SUM_W'(entry_r.slope);
  assign curve_rows = $signed(SUM_W'(square_r)) * SUM_W'(entry_r.curve);
  assign sum        = base_row + slope_rows + curve_rows;

  logic [MASS_TERM_W-1:0] mantissa_r;

  always_ff @(posedge i_clk) begin
    mantissa_r <= sum[MASS_EXTRA_W+:MASS_TERM_W];
  end

  assign o_mantissa = mantissa_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [            1:0] valid_r;
  logic [MASS_KEXP_W-1:0] mantissa_exponent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[0], i_valid};
  end

  always_ff @(posedge i_clk) mantissa_exponent_r <= entry_r.exp;

  // Sin argument range
  if (SIN) begin : g_sin_check
    a_arg_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_argument <= MASS_ARG_W'(2048));
  end

  a_sum_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> !sum[SUM_W-1]);

  // The mantissa is zero only for a zero argument, and otherwise has its
  // leading one at bit 15, 16 or 17.
  a_mant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] |-> ((o_mantissa == '0) == (mantissa_exponent_r == '0)) &&
      ((o_mantissa == '0) || (o_mantissa >= MASS_TERM_W'(1 << (MASS_NORM_W - 1)))));
`endif

endmodule
