// =============================================================================
// gv_tree_node_formal.sv : proof harness of the node compare lemmas
// =============================================================================

module gv_tree_node_formal
  import gv_pkg::*;
(
  input logic  i_clk,
  input logic  i_en,
  input node_t i_node,
  input feat_t i_feat_a,
  input feat_t i_feat_b
);

  localparam int unsigned DIGITS = WEIGHT_W / 2;
  localparam int unsigned OPERANDS = 2 * DIGITS + 2;
  localparam int unsigned DEPTH = csa_depth(OPERANDS);
  localparam int unsigned FIELD_W = KEY_W + 2;
  localparam int unsigned EXACT_W = 32;

  typedef logic [NODE_SUM_W-1:0] sum_t;
  typedef logic signed [EXACT_W-1:0] exact_t;

  localparam exact_t KEY_MAX = exact_t'((1 << KEY_W) - 1);
  localparam exact_t PRODUCT_MIN = -exact_t'(1 << (WEIGHT_W - 1)) * KEY_MAX;
  localparam exact_t PRODUCT_MAX = exact_t'((1 << (WEIGHT_W - 1)) - 1) * KEY_MAX;

  // ===========================================================================
  // Row arithmetic
  // ===========================================================================

  // Every product row carries 2^(KEY_W + 1) in place of its sign extension
  function automatic sum_t row_offset();
    sum_t offset;
    offset = '0;
    for (int j = 0; j < DIGITS; j++) offset += sum_t'(1) << (KEY_W + 1 + 2 * j);
    return offset;
  endfunction

  localparam sum_t ROW_OFFSET = row_offset();
  localparam sum_t TOP_DIGIT = sum_t'(1) << (2 * (DIGITS - 1));

  // Radix-4 digit j of a weight, w[2j-1] + w[2j] - 2 w[2j+1]
  function automatic exact_t digit(input logic [WEIGHT_W-1:0] weight, input int j);
    exact_t value;
    value = exact_t'(weight[2*j]) - (exact_t'(weight[2*j+1]) << 1);
    if (j > 0) value += exact_t'(weight[2*j-1]);
    return value;
  endfunction

  // Row j of a weight: the digit times the key plus 2^(KEY_W + 1), less one for
  // a negative digit, with the previous digit's one at bit 2j - 2. The digit
  // times the key is written bit by bit, because a multiply defeats the solver.
  function automatic sum_t digit_row(input logic [WEIGHT_W-1:0] weight, input logic [KEY_W-1:0] key,
                                     input int j);
    logic [FIELD_W-1:0] field;
    sum_t               row;
    field = (FIELD_W'(1) << (KEY_W + 1)) - FIELD_W'(weight[2*j+1]);
    if ((j > 0) && weight[2*j-1]) field += FIELD_W'(key);
    if (weight[2*j]) field += FIELD_W'(key);
    if (weight[2*j+1]) field -= FIELD_W'(key) << 1;
    row = sum_t'(field) << (2 * j);
    if (j > 0) row += sum_t'(weight[2*j-1]) << (2 * j - 2);
    return row;
  endfunction

  function automatic exact_t digit_sum(input logic [WEIGHT_W-1:0] weight);
    exact_t value;
    value = '0;
    for (int j = 0; j < DIGITS; j++) value += digit(weight, j) << (2 * j);
    return value;
  endfunction

  function automatic exact_t product(input logic [WEIGHT_W-1:0] weight,
                                     input logic [KEY_W-1:0] key);
    return exact_t'(signed'(weight)) * exact_t'(signed'({1'b0, key}));
  endfunction

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic right;

  gv_tree_node u_dut (
    .i_clk   (i_clk),
    .i_en    (i_en),
    .i_node  (i_node),
    .i_feat_a(i_feat_a),
    .i_feat_b(i_feat_b),
    .o_right (right)
  );

  // ===========================================================================
  // Sums of the unit's rows
  // ===========================================================================

  logic   [    1:0][WEIGHT_W-1:0] weight;
  logic   [    1:0][   KEY_W-1:0] key;
  exact_t [    1:0]               weight_product;
  sum_t   [    1:0]               top_sign;
  exact_t                         threshold;
  sum_t   [    1:0]               booth_sum;
  sum_t                           thr_bias_sum;
  sum_t   [DEPTH:0]               level_sum;

  assign weight = {u_dut.weight_b_r, u_dut.weight_a_r};
  assign key = {u_dut.key_b_r, u_dut.key_a_r};
  assign threshold = EXACT_W'(signed'(u_dut.thr_r));
  assign thr_bias_sum = u_dut.row[2*DIGITS] + u_dut.row[2*DIGITS+1];

  for (genvar x = 0; x < 2; x++) begin : g_weight
    assign weight_product[x] = product(weight[x], key[x]);
    assign top_sign[x] = weight[x][WEIGHT_W-1] ? TOP_DIGIT : '0;

    always_comb begin
      booth_sum[x] = '0;
      for (int j = 0; j < DIGITS; j++) booth_sum[x] += u_dut.row[DIGITS*x+j];
    end
  end

  for (genvar v = 0; v <= DEPTH; v++) begin : g_level_sum
    always_comb begin
      level_sum[v] = '0;
      for (int i = 0; i < csa_level_rows(OPERANDS, v); i++) begin
        level_sum[v] += u_dut.row[csa_level_offset(OPERANDS, v)+i];
      end
    end
  end

  // ===========================================================================
  // Register stage
  // ===========================================================================

  logic  past_valid_r = 1'b0;
  logic  past_en_r;
  node_t past_node_r;
  feat_t past_feat_a_r;
  feat_t past_feat_b_r;
  logic  past_dflt;

  always_ff @(posedge i_clk) begin
    past_valid_r  <= 1'b1;
    past_en_r     <= i_en;
    past_node_r   <= i_node;
    past_feat_a_r <= i_feat_a;
    past_feat_b_r <= i_feat_b;
  end

  assign past_dflt = ((past_node_r.weight_a != '0) && !past_feat_a_r.valid) ||
    ((past_node_r.weight_b != '0) && !past_feat_b_r.valid);

  // ===========================================================================
  // Lemmas
  // ===========================================================================

  // Product rows
  for (genvar x = 0; x < 2; x++) begin : g_rows
    for (genvar j = 0; j < DIGITS; j++) begin : g_digit
      always_comb begin
        a_digit : assert (u_dut.row[DIGITS*x+j] == digit_row(weight[x], key[x], j));
      end
    end

    always_comb begin
      a_digit_sum : assert (digit_sum(weight[x]) == exact_t'(signed'(weight[x])));
    end

    always_comb begin
      a_booth : assert (booth_sum[x] == sum_t'(weight_product[x]) + ROW_OFFSET - top_sign[x]);
      a_range : assert ((weight_product[x] >= PRODUCT_MIN) && (weight_product[x] <= PRODUCT_MAX));
    end
  end

  // Threshold and bias rows
  sum_t thr_bias_expected;

  assign thr_bias_expected = sum_t'(-threshold) - (ROW_OFFSET << 1) + top_sign[0] + top_sign[1];

  always_comb begin
    a_bias : assert (thr_bias_sum == thr_bias_expected);
  end

  // Operands by kind
  always_comb begin
    a_operands : assert (level_sum[0] == booth_sum[0] + booth_sum[1] + thr_bias_sum);
  end

  // Carry-save levels
  for (genvar v = 0; v < DEPTH; v++) begin : g_level
    always_comb begin
      a_level : assert (level_sum[v] == level_sum[v+1]);
    end
  end

  // Sign prefix
  always_comb begin
    a_prefix : assert (u_dut.sum_negative == level_sum[DEPTH][NODE_SUM_W-1]);
  end

  // Direction from the registered node
  logic exact_right;

  assign exact_right = (weight_product[0] + weight_product[1] >= threshold);

  always_comb begin
    a_compare : assert (right == (u_dut.take_dflt_r ? u_dut.dflt_right_r : exact_right));
  end

  // Register stage
  always_comb begin
    if (past_valid_r && past_en_r) begin
      a_capture :
      assert ((u_dut.weight_a_r == past_node_r.weight_a) &&
        (u_dut.weight_b_r == past_node_r.weight_b) && (u_dut.key_a_r == past_feat_a_r.key) &&
        (u_dut.key_b_r == past_feat_b_r.key) && (u_dut.thr_r == past_node_r.thr) &&
        (u_dut.take_dflt_r == past_dflt) && (u_dut.dflt_right_r == past_node_r.dflt_right));
    end
  end

endmodule
