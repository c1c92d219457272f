// =============================================================================
// gv_cover_tree.sv : cover points of default directions per level
// =============================================================================

module gv_cover_tree
  import gv_pkg::*;
(
  input logic               i_clk,
  input logic               i_rst_n,
  input logic  [LEVELS-1:0] i_cmp_en,
  input feat_t [LEVELS-1:0] i_sel_feat,
  input node_t [LEVELS-1:0] i_node
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); c_level0_default_left :
  cover property (i_cmp_en[0] && !i_sel_feat[0].valid && !i_node[0].dflt_right);

  c_level0_default_right :
  cover property (i_cmp_en[0] && !i_sel_feat[0].valid && i_node[0].dflt_right);

  c_level1_default_left :
  cover property (i_cmp_en[1] && !i_sel_feat[1].valid && !i_node[1].dflt_right);

  c_level1_default_right :
  cover property (i_cmp_en[1] && !i_sel_feat[1].valid && i_node[1].dflt_right);

  c_level2_default_left :
  cover property (i_cmp_en[2] && !i_sel_feat[2].valid && !i_node[2].dflt_right);

  c_level2_default_right :
  cover property (i_cmp_en[2] && !i_sel_feat[2].valid && i_node[2].dflt_right);

  c_level3_default_left :
  cover property (i_cmp_en[3] && !i_sel_feat[3].valid && !i_node[3].dflt_right);

  c_level3_default_right :
  cover property (i_cmp_en[3] && !i_sel_feat[3].valid && i_node[3].dflt_right);

  c_level4_default_left :
  cover property (i_cmp_en[4] && !i_sel_feat[4].valid && !i_node[4].dflt_right);

  c_level4_default_right :
  cover property (i_cmp_en[4] && !i_sel_feat[4].valid && i_node[4].dflt_right);

  c_level5_default_left :
  cover property (i_cmp_en[5] && !i_sel_feat[5].valid && !i_node[5].dflt_right);

  c_level5_default_right :
  cover property (i_cmp_en[5] && !i_sel_feat[5].valid && i_node[5].dflt_right);

endmodule

bind gv_tree_lane gv_cover_tree u_cover (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_cmp_en  (cmp_en_r),
  .i_sel_feat(sel_feat),
  .i_node    (i_rd_node)
);
