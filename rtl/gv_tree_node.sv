// =============================================================================
// gv_tree_node.sv : oblique node stage register and compare
// =============================================================================

module gv_tree_node
  import gv_pkg::*;
(
  input  logic  i_clk,
  input  logic  i_en,
  input  node_t i_node,
  input  feat_t i_feat_a,
  input  feat_t i_feat_b,
  output logic  o_right
);

  // ===========================================================================
  // Partial product shape
  // ===========================================================================

  // Radix-4 Booth digits of a weight, each times a key: 0, 1 or 2 times the key
  // with the digit's sign applied by inversion
  localparam int unsigned DIGITS = WEIGHT_W / 2;
  localparam int unsigned MAG_W = KEY_W + 1;
  localparam int unsigned OPERANDS = 2 * DIGITS + 2;
  localparam int unsigned ROW_THR = 2 * DIGITS;
  localparam int unsigned ROW_BIAS = 2 * DIGITS + 1;

  // Each product row has its sign bit inverted, which stands for the sign
  // extension once 2^(MAG_W + 2j) is taken off for every row. The bias holds
  // those offsets of both weights and the +1 of the negated threshold.
  function automatic logic [NODE_SUM_W-1:0] sum_bias();
    logic [NODE_SUM_W-1:0] offsets;
    offsets = NODE_SUM_W'(1);
    for (int j = 0; j < DIGITS; j++) begin
      offsets -= NODE_SUM_W'(2) << (MAG_W + 2 * j);
    end
    return offsets;
  endfunction

  localparam logic [NODE_SUM_W-1:0] SUM_BIAS = sum_bias();

  // The increments of the two top digits share bit 2 * (DIGITS - 1) of the bias
  localparam int unsigned TOP_INC = 2 * (DIGITS - 1);

  // Product rows of one weight. A negative digit adds the inverted magnitude,
  // and its +1 sits in the free low bits of the next digit's row.
  function automatic logic [DIGITS-1:0][NODE_SUM_W-1:0] booth_rows(
    input logic [WEIGHT_W-1:0] weight, input logic [KEY_W-1:0] key);
    logic [DIGITS-1:0][NODE_SUM_W-1:0] rows;
    logic [WEIGHT_W:0]                 bits;
    logic [       2:0]                 group;
    logic                              one;
    logic                              two;
    logic                              neg;
    logic                              neg_prev;
    logic [ MAG_W-1:0]                 mag;

    bits     = {weight, 1'b0};
    neg_prev = 1'b0;
    for (int j = 0; j < DIGITS; j++) begin
      group = bits[2*j+:3];
      one = group[1] ^ group[0];
      two = (group == 3'b100) || (group == 3'b011);
      neg = group[2];
      mag = one ? {1'b0, key} : (two ? {key, 1'b0} : '0);
      rows[j] = NODE_SUM_W'({!neg, mag ^ {MAG_W{neg}}}) << (2 * j);
      if (j > 0) begin
        rows[j][2*j-2] = neg_prev;
      end
      neg_prev = neg;
    end
    return rows;
  endfunction

  // ===========================================================================
  // Carry-save tree shape
  // ===========================================================================

  localparam int unsigned DEPTH = csa_depth(OPERANDS);
  localparam int unsigned ROWS = csa_level_offset(OPERANDS, DEPTH) + 2;
  localparam int unsigned LAST = csa_level_offset(OPERANDS, DEPTH);

  // ===========================================================================
  // Select stage register
  // ===========================================================================

  // The valid bits matter only through the default, so the default decision
  // is made here and kept as one bit
  logic                  take_dflt;
  logic                  take_dflt_r;
  logic                  dflt_right_r;
  logic [  WEIGHT_W-1:0] weight_a_r;
  logic [  WEIGHT_W-1:0] weight_b_r;
  logic [     KEY_W-1:0] key_a_r;
  logic [     KEY_W-1:0] key_b_r;
  logic [NODE_THR_W-1:0] thr_r;

  assign take_dflt = ((i_node.weight_a != '0) && !i_feat_a.valid) ||
    ((i_node.weight_b != '0) && !i_feat_b.valid);

  // The feature indices select the keys in the lane
  logic [2*FEAT_IDX_W-1:0] unused_fidx;

  assign unused_fidx = {i_node.fidx_a, i_node.fidx_b};

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      take_dflt_r  <= take_dflt;
      dflt_right_r <= i_node.dflt_right;
      weight_a_r   <= i_node.weight_a;
      weight_b_r   <= i_node.weight_b;
      key_a_r      <= i_feat_a.key;
      key_b_r      <= i_feat_b.key;
      thr_r        <= i_node.thr;
    end
  end

  // ===========================================================================
  // Combine stage: product rows, carry-save tree, sign
  // ===========================================================================

  logic [NODE_SUM_W-1:0]                 bias;
  logic [      ROWS-1:0][NODE_SUM_W-1:0] row;

  always_comb begin
    bias             = SUM_BIAS;
    bias[TOP_INC+:2] = 2'(weight_a_r[WEIGHT_W-1]) + 2'(weight_b_r[WEIGHT_W-1]);
  end

  assign row[DIGITS-1:0] = booth_rows(weight_a_r, key_a_r);
  assign row[2*DIGITS-1:DIGITS] = booth_rows(weight_b_r, key_b_r);
  assign row[ROW_THR] = ~{thr_r[NODE_THR_W-1], thr_r};
  assign row[ROW_BIAS] = bias;

  // 3:2 compressor levels
  for (genvar v = 0; v < DEPTH; v++) begin : g_level
    localparam int unsigned IN0 = csa_level_offset(OPERANDS, v);
    localparam int unsigned OUT0 = csa_level_offset(OPERANDS, v + 1);
    localparam int unsigned GROUPS = csa_level_rows(OPERANDS, v) / 3;
    localparam int unsigned SPARE = csa_level_rows(OPERANDS, v) % 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [NODE_SUM_W-1:0] a;
      logic [NODE_SUM_W-1:0] b;
      logic [NODE_SUM_W-1:0] d;

      assign a = row[IN0+3*g];
      assign b = row[IN0+3*g+1];
      assign d = row[IN0+3*g+2];
      assign row[OUT0+2*g] = a ^ b ^ d;
      assign row[OUT0+2*g+1] = ((a & b) | (a & d) | (b & d)) << 1;
    end

    for (genvar s = 0; s < SPARE; s++) begin : g_spare
      assign row[OUT0+2*GROUPS+s] = row[IN0+3*GROUPS+s];
    end
  end

  // Sign of the two last rows' sum. Only the carry into the top bit is needed,
  // so a prefix tree of generate and propagate replaces the adder.
  logic [NODE_SUM_W-1:0] save_sum;
  logic [NODE_SUM_W-1:0] save_carry;
  logic [NODE_SUM_W-2:0] generate_bits;
  logic [NODE_SUM_W-2:0] propagate_bits;
  logic                  sum_negative;

  assign save_sum   = row[LAST];
  assign save_carry = row[LAST+1];

  always_comb begin
    generate_bits  = save_sum[NODE_SUM_W-2:0] & save_carry[NODE_SUM_W-2:0];
    propagate_bits = save_sum[NODE_SUM_W-2:0] ^ save_carry[NODE_SUM_W-2:0];
    for (int span = 1; span < NODE_SUM_W - 1; span *= 2) begin
      generate_bits  = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & (propagate_bits << span);
    end
    sum_negative = save_sum[NODE_SUM_W-1] ^ save_carry[NODE_SUM_W-1] ^ generate_bits[NODE_SUM_W-2];
  end

  assign o_right = take_dflt_r ? dflt_right_r : !sum_negative;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Node evaluation in plain arithmetic
  logic signed [NODE_SUM_W-1:0] plain_sum;
  logic                         plain_dflt;
  logic                         plain_right;

  always_comb begin
    plain_dflt = ((i_node.weight_a != '0) && !i_feat_a.valid) ||
      ((i_node.weight_b != '0) && !i_feat_b.valid);
    plain_sum = NODE_SUM_W'(i_node.weight_a) * NODE_SUM_W'(signed'({1'b0, i_feat_a.key})) +
      NODE_SUM_W'(i_node.weight_b) * NODE_SUM_W'(signed'({1'b0, i_feat_b.key}));
    if (plain_dflt) begin
      plain_right = i_node.dflt_right;
    end else begin
      plain_right = (plain_sum >= NODE_SUM_W'(i_node.thr));
    end
  end

  if (SUM_BIAS[TOP_INC+:2] != 2'b00) begin : g_bias_check
    $error("the top digit increments need free bias bits");
  end

  a_right :
  assert property (i_en |=> (o_right == $past(plain_right)));
`endif

endmodule
