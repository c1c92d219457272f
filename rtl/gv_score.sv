// =============================================================================
// gv_score.sv : class score adder tree with saturation
// =============================================================================

module gv_score
  import gv_pkg::*;
#(
  parameter int unsigned TREE_LANES    = 32,
  parameter bit          MULTICLASS_EN = 1'b1
) (
  input  logic                                                 i_clk,
  input  logic                                                 i_rst_n,
  input  evt_info_t                                            i_info,
  input  lane_sum_t [TREE_LANES-1:0]                           i_sum,
  input  logic      [           1:0][N_CLASS-1:0][SCORE_W-1:0] i_base,
  output evt_info_t                                            o_info,
  output scores_t                                              o_scores
);

  // ===========================================================================
  // Operands and widths
  // ===========================================================================

  // A single-class build folds every class sum of a lane into class 0, so a
  // lane that still splits its trees by class is scored correctly.
  localparam int unsigned CLASSES = MULTICLASS_EN ? N_CLASS : 1;
  localparam int unsigned LANE_TERMS = MULTICLASS_EN ? 1 : N_CLASS;
  localparam int unsigned LEAF_TERM0 = TREE_LANES * LANE_TERMS;
  localparam int unsigned BASE_TERM = LEAF_TERM0 + TREE_LANES;
  localparam int unsigned OPERANDS = BASE_TERM + 1;

  // Width of the largest total
  function automatic int unsigned total_width();
    longint unsigned bound;
    bound = longint'(LEAF_TERM0) * (64'd1 << (LANE_SUM_W - 1));
    bound += longint'(TREE_LANES) * (64'd1 << (LEAF_W - 1));
    bound += 64'd1 << (SCORE_W - 1);
    return $clog2(bound) + 1;
  endfunction

  localparam int unsigned TOTAL_W = total_width();

  // ===========================================================================
  // Carry-save tree shape
  // ===========================================================================

  localparam int unsigned DEPTH = csa_depth(OPERANDS);
  localparam int unsigned ROWS = csa_level_offset(OPERANDS, DEPTH) + 2;
  localparam int unsigned LAST = csa_level_offset(OPERANDS, DEPTH);

  localparam logic signed [TOTAL_W-1:0] SCORE_MAX = TOTAL_W'((64'sd1 <<< (SCORE_W - 1)) - 1);
  localparam logic signed [TOTAL_W-1:0] SCORE_MIN = -TOTAL_W'(64'sd1 <<< (SCORE_W - 1));

  // ===========================================================================
  // Stage 1: operand routing and carry-save reduction
  // ===========================================================================

  logic [N_CLASS-1:0][SCORE_W-1:0] base;

  assign base = i_base[i_info.bank];

  logic [CLASSES-1:0][TOTAL_W-1:0] save_sum_r;
  logic [CLASSES-1:0][TOTAL_W-1:0] save_carry_r;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic [ROWS-1:0][TOTAL_W-1:0] row;

    // Lane class sums
    for (genvar l = 0; l < TREE_LANES; l++) begin : g_lane
      for (genvar k = 0; k < LANE_TERMS; k++) begin : g_term
        assign row[LANE_TERMS*l+k] = TOTAL_W'($signed(i_sum[l].class_sum[c+k]));
      end

      // Last tree, routed by class
      logic [TOTAL_W-1:0] leaf;

      assign leaf = TOTAL_W'($signed(i_sum[l].last_leaf));

      if (MULTICLASS_EN) begin : g_route
        assign row[LEAF_TERM0+l] = (i_sum[l].last_class == CLASS_W'(c)) ? leaf : '0;
      end else begin : g_single
        assign row[LEAF_TERM0+l] = leaf;
      end
    end

    assign row[BASE_TERM] = TOTAL_W'($signed(base[c]));

    // 3:2 compressor levels
    for (genvar v = 0; v < DEPTH; v++) begin : g_level
      localparam int unsigned IN0 = csa_level_offset(OPERANDS, v);
      localparam int unsigned OUT0 = csa_level_offset(OPERANDS, v + 1);
      localparam int unsigned GROUPS = csa_level_rows(OPERANDS, v) / 3;
      localparam int unsigned SPARE = csa_level_rows(OPERANDS, v) % 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic [TOTAL_W-1:0] a;
        logic [TOTAL_W-1:0] b;
        logic [TOTAL_W-1:0] d;

        assign a = row[IN0+3*g];
        assign b = row[IN0+3*g+1];
        assign d = row[IN0+3*g+2];
        assign row[OUT0+2*g] = a ^ b ^ d;
        assign row[OUT0+2*g+1] = ((a & b) | (a & d) | (b & d)) << 1;
      end

      // Leftover rows pass through
      for (genvar s = 0; s < SPARE; s++) begin : g_spare
        assign row[OUT0+2*GROUPS+s] = row[IN0+3*GROUPS+s];
      end
    end

    always_ff @(posedge i_clk) begin
      save_sum_r[c]   <= row[LAST];
      save_carry_r[c] <= row[LAST+1];
    end
  end

  // Single-class unused inputs
  if (!MULTICLASS_EN) begin : g_unused
    logic [TREE_LANES-1:0][CLASS_W-1:0] unused_class;
    logic [N_CLASS-1:1][SCORE_W-1:0]    unused_base;

    for (genvar l = 0; l < TREE_LANES; l++) begin : g_lane
      assign unused_class[l] = i_sum[l].last_class;
    end
    assign unused_base = base[N_CLASS-1:1];
  end

  // ===========================================================================
  // Stage 2: carry-propagate add and saturation
  // ===========================================================================

  // The range test compares the bits from the score sign up, to keep a second
  // compare off the path after the add.
  logic    [CLASSES-1:0][TOTAL_W-1:0] total;
  logic    [CLASSES-1:0]              in_range;
  logic    [CLASSES-1:0]              sat_high;
  logic    [CLASSES-1:0]              sat_low;
  scores_t                            scores_nxt;
  scores_t                            scores_r;

  always_comb begin
    scores_nxt = '0;
    for (int c = 0; c < CLASSES; c++) begin
      total[c] = save_sum_r[c] + save_carry_r[c];
      in_range[c] = (total[c][TOTAL_W-1:SCORE_W-1] == '0) || (total[c][TOTAL_W-1:SCORE_W-1] == '1);
      sat_high[c] = !in_range[c] && !total[c][TOTAL_W-1];
      sat_low[c] = !in_range[c] && total[c][TOTAL_W-1];
      if (sat_high[c]) begin
        scores_nxt[c] = SCORE_MAX[SCORE_W-1:0];
      end else if (sat_low[c]) begin
        scores_nxt[c] = SCORE_MIN[SCORE_W-1:0];
      end else begin
        scores_nxt[c] = total[c][SCORE_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    scores_r <= scores_nxt;
  end

  assign o_scores = scores_r;

  // ===========================================================================
  // Event side band
  // ===========================================================================

  logic      mid_valid_r;
  logic      out_valid_r;
  logic      mid_bank_r;
  logic      out_bank_r;
  logic      mid_run_first_r;
  logic      out_run_first_r;
  evt_info_t mid_info_r;
  evt_info_t out_info_r;

  // Reset control bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_valid_r     <= 1'b0;
      out_valid_r     <= 1'b0;
      mid_bank_r      <= 1'b0;
      out_bank_r      <= 1'b0;
      mid_run_first_r <= 1'b0;
      out_run_first_r <= 1'b0;
    end else begin
      mid_valid_r     <= i_info.valid;
      out_valid_r     <= mid_valid_r;
      mid_bank_r      <= i_info.bank;
      out_bank_r      <= mid_bank_r;
      mid_run_first_r <= i_info.run_first;
      out_run_first_r <= mid_run_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mid_info_r <= i_info;
    out_info_r <= mid_info_r;
  end

  always_comb begin
    o_info           = out_info_r;
    o_info.valid     = out_valid_r;
    o_info.bank      = out_bank_r;
    o_info.run_first = out_run_first_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_check
    logic [TOTAL_W-1:0] score_wide;

    assign score_wide = TOTAL_W'($signed(o_scores[c]));

    a_sat_high :
    assert property ($signed(total[c]) > SCORE_MAX |=> (o_scores[c] == SCORE_MAX[SCORE_W-1:0]));

    a_sat_low :
    assert property ($signed(total[c]) < SCORE_MIN |=> (o_scores[c] == SCORE_MIN[SCORE_W-1:0]));

    a_exact :
    assert property (in_range[c] |=> (score_wide == $past(total[c])));
  end

  if (!MULTICLASS_EN) begin : g_single_check
    a_single_class :
    assert property (o_scores[N_CLASS-1:1] == '0);
  end

  a_info_known :
  assert property (!$isunknown(o_info.valid));
`endif

endmodule
