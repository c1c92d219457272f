// =============================================================================
// gv_pair_mass.sv : mass-squared code of one object pair
// =============================================================================

module gv_pair_mass
  import gv_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic                              i_valid,
  input  logic [                      15:0] i_pt_a,
  input  logic [                      15:0] i_pt_b,
  input  logic [            MASS_ARG_W-1:0] i_deta,
  input  logic [            MASS_ARG_W-1:0] i_dphi,
  output logic [MASS_EXP_W+MASS_MANT_W-1:0] o_code    // unregistered, after stage 4
);

  localparam int unsigned PRODUCT_W = 32;
  localparam int unsigned LEAD_W = $clog2(PRODUCT_W);
  localparam int unsigned SUM_W = MASS_TERM_W + 1;
  localparam int unsigned SHIFT_W = $clog2(SUM_W - MASS_NORM_W + 1);
  localparam int unsigned PARTIAL_W = MASS_EXP_W + 1;
  localparam int unsigned ROUND_W = MASS_MANT_W + 1;

  // Two normalized 16-bit values give a product with its leading one at bit 30
  // or 31.
  localparam int unsigned PRODUCT_TOP = 2 * MASS_NORM_W - 2;

  // Leading-one position (0 for zero)
  function automatic logic [LEAD_W-1:0] lead_one(input logic [PRODUCT_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int i = 0; i < PRODUCT_W; i++) begin
      if (value[i]) position = LEAD_W'(i);
    end
    return position;
  endfunction

  // ===========================================================================
  // Stage 1: pT product and table lookups
  // ===========================================================================

  logic [PRODUCT_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    product_r <= PRODUCT_W'(i_pt_a) * PRODUCT_W'(i_pt_b);
  end

  logic [MASS_KEXP_W-1:0] sinh_exponent;
  logic [MASS_KEXP_W-1:0] sin_exponent;
  logic [MASS_TERM_W-1:0] sinh_mantissa;
  logic [MASS_TERM_W-1:0] sin_mantissa;

  gv_mass_term #(
    .SIN(1'b0)
  ) u_sinh (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_argument(i_deta),
    .o_exponent(sinh_exponent),
    .o_mantissa(sinh_mantissa)
  );

  gv_mass_term #(
    .SIN(1'b1)
  ) u_sin (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_argument(i_dphi),
    .o_exponent(sin_exponent),
    .o_mantissa(sin_mantissa)
  );

  // ===========================================================================
  // Stage 2: term order and product normalization
  // ===========================================================================

  logic                   sin_larger;
  logic [MASS_KEXP_W-1:0] exponent_gap;
  logic                   sin_base_r;
  logic [MASS_KEXP_W-1:0] shift_r;
  logic [MASS_KEXP_W-1:0] base_exponent_r;
  logic [MASS_NORM_W-1:0] normalized_product_r;
  logic [     LEAD_W-1:0] product_lead_r;
  logic                   product_zero_r;
  logic [     LEAD_W-1:0] product_lead;
  logic [MASS_NORM_W-1:0] normalized_product;

  assign product_lead = lead_one(product_r);
  assign normalized_product = MASS_NORM_W'((product_r << (LEAD_W'(PRODUCT_W - 1) - product_lead)) >>
    (PRODUCT_W - MASS_NORM_W));

  // Delta-eta term wins a tie
  assign sin_larger = sin_exponent > sinh_exponent;
  assign exponent_gap = sin_larger ? sin_exponent - sinh_exponent : sinh_exponent - sin_exponent;

  always_ff @(posedge i_clk) begin
    sin_base_r           <= sin_larger;
    shift_r              <= exponent_gap;
    base_exponent_r      <= sin_larger ? sin_exponent : sinh_exponent;
    normalized_product_r <= normalized_product;
    product_lead_r       <= product_lead;
    product_zero_r       <= (product_r == '0);
  end

  // ===========================================================================
  // Stage 3: term sum
  // ===========================================================================

  logic [MASS_TERM_W-1:0] base_mantissa;
  logic [MASS_TERM_W-1:0] other_mantissa;
  logic [      SUM_W-1:0] sum;
  logic [    SHIFT_W-1:0] sum_shift;

  assign base_mantissa  = sin_base_r ? sin_mantissa : sinh_mantissa;
  assign other_mantissa = sin_base_r ? sinh_mantissa : sin_mantissa;
  assign sum            = SUM_W'(base_mantissa) + SUM_W'(other_mantissa >> shift_r);

  always_comb begin
    sum_shift = '0;
    for (int i = 0; i < SUM_W - MASS_NORM_W; i++) begin
      if (sum[MASS_NORM_W+i]) sum_shift = SHIFT_W'(i + 1);
    end
  end

  logic [MASS_NORM_W-1:0] normalized_sum_r;
  logic [    SHIFT_W-1:0] sum_shift_r;
  logic [MASS_KEXP_W-1:0] base_exponent_3_r;
  logic [MASS_NORM_W-1:0] normalized_product_3_r;
  logic [     LEAD_W-1:0] product_lead_3_r;
  logic                   zero_3_r;

  always_ff @(posedge i_clk) begin
    normalized_sum_r       <= MASS_NORM_W'(sum >> sum_shift);
    sum_shift_r            <= sum_shift;
    base_exponent_3_r      <= base_exponent_r;
    normalized_product_3_r <= normalized_product_r;
    product_lead_3_r       <= product_lead_r;
    zero_3_r               <= product_zero_r || (sum == '0);
  end

  // ===========================================================================
  // Stage 4: product and exponent
  // ===========================================================================

  logic [2*MASS_NORM_W-1:0] full_r;
  logic [    PARTIAL_W-1:0] partial_exponent_r;
  logic                     zero_4_r;

  always_ff @(posedge i_clk) begin
    full_r <= (2 * MASS_NORM_W)'(normalized_sum_r) * (2 * MASS_NORM_W)'(normalized_product_3_r);
    partial_exponent_r <= PARTIAL_W'(product_lead_3_r) + PARTIAL_W'(sum_shift_r) +
      PARTIAL_W'(base_exponent_3_r) + PARTIAL_W'(MASS_CODE_OFS + PRODUCT_TOP);
    zero_4_r <= zero_3_r;
  end

  // ===========================================================================
  // Stage 5: rounding, into the first feature copy
  // ===========================================================================

  logic                 top;
  logic [  ROUND_W-1:0] kept;
  logic                 round_bit;
  logic [    ROUND_W:0] rounded;
  logic [PARTIAL_W-1:0] exponent_full;

  assign top           = full_r[2*MASS_NORM_W-1];
  assign kept          = top ? full_r[2*MASS_NORM_W-1-:ROUND_W] : full_r[2*MASS_NORM_W-2-:ROUND_W];
  assign round_bit     = top ? full_r[2*MASS_NORM_W-1-ROUND_W] : full_r[2*MASS_NORM_W-2-ROUND_W];
  assign rounded       = {1'b0, kept} + (ROUND_W + 1)'(round_bit);

  // Rounding carry into the exponent
  assign exponent_full = partial_exponent_r + PARTIAL_W'(top) + PARTIAL_W'(rounded[ROUND_W]);

  assign o_code        = zero_4_r ? '0 : {exponent_full[MASS_EXP_W-1:0], rounded[MASS_MANT_W-1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Stage occupancy for the checks
  logic [3:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[2:0], i_valid};
  end

  a_product_norm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[1] |-> product_zero_r || normalized_product_r[MASS_NORM_W-1]);

  a_sum_norm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[2] |-> zero_3_r || normalized_sum_r[MASS_NORM_W-1]);

  a_full_norm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> zero_4_r || (full_r[2*MASS_NORM_W-1-:2] != 2'b00));

  // Exponent inside its field
  a_exp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] && !zero_4_r |-> exponent_full > '0 && exponent_full < PARTIAL_W'(1 << MASS_EXP_W));

  a_zero_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> (o_code == '0) == zero_4_r);
`endif

endmodule
