// =============================================================================
// gv_cover_tree.sv : cover points of node evaluation per level
// =============================================================================

module gv_cover_tree
  import gv_pkg::*;
(
  input logic               i_clk,
  input logic               i_rst_n,
  input logic  [LEVELS-1:0] i_select_en,
  input node_t [LEVELS-1:0] i_node,
  input feat_t [LEVELS-1:0] i_feat_a,
  input feat_t [LEVELS-1:0] i_feat_b
);

  localparam logic signed [NODE_SUM_W-1:0] SUM_MIN = -NODE_SUM_W'(16776960);
  localparam logic signed [NODE_SUM_W-1:0] SUM_MAX = NODE_SUM_W'(16645890);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Node evaluation of each level's select clock
  // ===========================================================================

  logic [LEVELS-1:0]                 used_a;
  logic [LEVELS-1:0]                 used_b;
  logic [LEVELS-1:0]                 invalid_a;
  logic [LEVELS-1:0]                 invalid_b;
  logic [LEVELS-1:0]                 take_dflt;
  logic [LEVELS-1:0]                 compared;
  logic [LEVELS-1:0]                 oblique;
  logic [LEVELS-1:0]                 right;
  logic [LEVELS-1:0][NODE_SUM_W-1:0] sum;

  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      used_a[k] = (i_node[k].weight_a != '0);
      used_b[k] = (i_node[k].weight_b != '0);
      invalid_a[k] = used_a[k] && !i_feat_a[k].valid;
      invalid_b[k] = used_b[k] && !i_feat_b[k].valid;
      take_dflt[k] = i_select_en[k] && (invalid_a[k] || invalid_b[k]);
      compared[k] = i_select_en[k] && !invalid_a[k] && !invalid_b[k];
      oblique[k] = compared[k] && used_a[k] && used_b[k];
      sum[k] = NODE_SUM_W'(i_node[k].weight_a) * NODE_SUM_W'(signed'({1'b0, i_feat_a[k].key})) +
        NODE_SUM_W'(i_node[k].weight_b) * NODE_SUM_W'(signed'({1'b0, i_feat_b[k].key}));
      right[k] = ($signed(sum[k]) >= NODE_SUM_W'(i_node[k].thr));
    end
  end

  // ===========================================================================
  // Default direction at every level
  // ===========================================================================

  c_level0_default_left :
  cover property (take_dflt[0] && !i_node[0].dflt_right);

  c_level0_default_right :
  cover property (take_dflt[0] && i_node[0].dflt_right);

  c_level1_default_left :
  cover property (take_dflt[1] && !i_node[1].dflt_right);

  c_level1_default_right :
  cover property (take_dflt[1] && i_node[1].dflt_right);

  c_level2_default_left :
  cover property (take_dflt[2] && !i_node[2].dflt_right);

  c_level2_default_right :
  cover property (take_dflt[2] && i_node[2].dflt_right);

  c_level3_default_left :
  cover property (take_dflt[3] && !i_node[3].dflt_right);

  c_level3_default_right :
  cover property (take_dflt[3] && i_node[3].dflt_right);

  c_level4_default_left :
  cover property (take_dflt[4] && !i_node[4].dflt_right);

  c_level4_default_right :
  cover property (take_dflt[4] && i_node[4].dflt_right);

  c_level5_default_left :
  cover property (take_dflt[5] && !i_node[5].dflt_right);

  c_level5_default_right :
  cover property (take_dflt[5] && i_node[5].dflt_right);

  // ===========================================================================
  // Cause of a default, and an unused invalid feature
  // ===========================================================================

  logic dflt_by_a;
  logic dflt_by_b;
  logic unused_invalid_a;
  logic unused_invalid_b;

  always_comb begin
    dflt_by_a        = 1'b0;
    dflt_by_b        = 1'b0;
    unused_invalid_a = 1'b0;
    unused_invalid_b = 1'b0;
    for (int k = 0; k < LEVELS; k++) begin
      dflt_by_a |= i_select_en[k] && invalid_a[k] && !invalid_b[k];
      dflt_by_b |= i_select_en[k] && invalid_b[k] && !invalid_a[k];
      unused_invalid_a |= compared[k] && used_b[k] && !used_a[k] && !i_feat_a[k].valid;
      unused_invalid_b |= compared[k] && used_a[k] && !used_b[k] && !i_feat_b[k].valid;
    end
  end

  c_default_invalid_a :
  cover property (dflt_by_a);

  c_default_invalid_b :
  cover property (dflt_by_b);

  c_unused_invalid_a :
  cover property (unused_invalid_a);

  c_unused_invalid_b :
  cover property (unused_invalid_b);

  // ===========================================================================
  // Sums at their limits
  // ===========================================================================

  logic sum_negative;
  logic sum_min;
  logic sum_max;

  always_comb begin
    sum_negative = 1'b0;
    sum_min      = 1'b0;
    sum_max      = 1'b0;
    for (int k = 0; k < LEVELS; k++) begin
      sum_negative |= compared[k] && sum[k][NODE_SUM_W-1];
      sum_min |= compared[k] && (sum[k] == SUM_MIN);
      sum_max |= compared[k] && (sum[k] == SUM_MAX);
    end
  end

  c_sum_negative :
  cover property (sum_negative);

  c_sum_min :
  cover property (sum_min);

  c_sum_max :
  cover property (sum_max);

  // ===========================================================================
  // Oblique nodes both ways at every level
  // ===========================================================================

  c_level0_oblique_left :
  cover property (oblique[0] && !right[0]);

  c_level0_oblique_right :
  cover property (oblique[0] && right[0]);

  c_level1_oblique_left :
  cover property (oblique[1] && !right[1]);

  c_level1_oblique_right :
  cover property (oblique[1] && right[1]);

  c_level2_oblique_left :
  cover property (oblique[2] && !right[2]);

  c_level2_oblique_right :
  cover property (oblique[2] && right[2]);

  c_level3_oblique_left :
  cover property (oblique[3] && !right[3]);

  c_level3_oblique_right :
  cover property (oblique[3] && right[3]);

  c_level4_oblique_left :
  cover property (oblique[4] && !right[4]);

  c_level4_oblique_right :
  cover property (oblique[4] && right[4]);

  c_level5_oblique_left :
  cover property (oblique[5] && !right[5]);

  c_level5_oblique_right :
  cover property (oblique[5] && right[5]);

  // ===========================================================================
  // Track entries decided by the compare at every level
  // ===========================================================================

  logic [LEVELS-1:0] track_used;

  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      track_used[k] = compared[k] &&
        ((used_a[k] && (i_node[k].fidx_a >= FEAT_IDX_W'(F_TRACK0)) && (i_node[k].fidx_a < FEAT_IDX_W'(N_FEAT))) ||
         (used_b[k] && (i_node[k].fidx_b >= FEAT_IDX_W'(F_TRACK0)) && (i_node[k].fidx_b < FEAT_IDX_W'(N_FEAT))));
    end
  end

  c_level0_track_left :
  cover property (track_used[0] && !right[0]);

  c_level0_track_right :
  cover property (track_used[0] && right[0]);

  c_level1_track_left :
  cover property (track_used[1] && !right[1]);

  c_level1_track_right :
  cover property (track_used[1] && right[1]);

  c_level2_track_left :
  cover property (track_used[2] && !right[2]);

  c_level2_track_right :
  cover property (track_used[2] && right[2]);

  c_level3_track_left :
  cover property (track_used[3] && !right[3]);

  c_level3_track_right :
  cover property (track_used[3] && right[3]);

  c_level4_track_left :
  cover property (track_used[4] && !right[4]);

  c_level4_track_right :
  cover property (track_used[4] && right[4]);

  c_level5_track_left :
  cover property (track_used[5] && !right[5]);

  c_level5_track_right :
  cover property (track_used[5] && right[5]);

endmodule

bind gv_tree_lane gv_cover_tree u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_select_en(select_en_r),
  .i_node     (node),
  .i_feat_a   (feat_a),
  .i_feat_b   (feat_b)
);
