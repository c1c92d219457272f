// =============================================================================
// gv_tree_lane_tail.sv : tree lane last levels and class sums, for layout
// =============================================================================

module gv_tree_lane_tail
  import gv_pkg::*;
#(
  parameter int unsigned SPLIT = 3
) (
  input  logic                                                           i_clk,
  input  logic                                                           i_rst_n,
  input  logic                                                           i_start_early,
  input  logic                                                           i_start_bank,
  input  logic                                                           i_right,
  input  feat_vec_t  [  LEVELS-1:SPLIT]                                  i_feat,
  output logic       [LEVELS-1:SPLIT+1]                                  o_rd_en,
  output logic       [LEVELS-1:SPLIT+1]                                  o_rd_bank,
  output logic       [LEVELS-1:SPLIT+1][   NODE_ADDR_W-1:0]              o_rd_addr,
  output logic                                                           o_leaf_rd_en,
  output logic                                                           o_leaf_rd_bank,
  output logic       [ NODE_ADDR_W-1:0]                                  o_leaf_rd_addr,
  input  node_pair_t [  LEVELS-1:SPLIT]                                  i_rd_pair,
  input  leaf_row_t                                                      i_rd_leaf,
  input  logic       [             1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] i_class,
  output logic                                                           o_valid,
  output lane_sum_t                                                      o_sum
);

  if (SPLIT < 2 || SPLIT > LEVELS - 2) begin : g_split_check
    $error("the tail starts between levels 2 and %0d", LEVELS - 2);
  end

  // ===========================================================================
  // Levels before the split held at zero
  // ===========================================================================

  // The last level before the split reads a node with a used weight and an
  // invalid feature, so its direction is the default bit, taken from i_right.
  // That keeps the pair select of the first tail level, which a constant
  // direction would remove.
  node_t                                    dflt_node;
  feat_vec_t  [LEVELS-1:0]                  feat;
  node_pair_t [LEVELS-1:1]                  pair;
  logic       [LEVELS-1:0]                  rd_en;
  logic       [LEVELS-1:0]                  rd_bank;
  logic       [LEVELS-1:0][NODE_ADDR_W-1:0] rd_addr;

  always_comb begin
    dflt_node            = '0;
    dflt_node.weight_a   = WEIGHT_W'(1);
    dflt_node.dflt_right = i_right;

    feat                 = '0;
    feat[LEVELS-1:SPLIT] = i_feat;
    pair                 = '0;
    pair[SPLIT-1]        = '{right: dflt_node, left: dflt_node};
    pair[LEVELS-1:SPLIT] = i_rd_pair;
  end

  gv_tree_lane u_lane (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start_early (i_start_early),
    .i_start_bank  (i_start_bank),
    .i_feat        (feat),
    .o_rd_en       (rd_en),
    .o_rd_bank     (rd_bank),
    .o_rd_addr     (rd_addr),
    .o_leaf_rd_en  (o_leaf_rd_en),
    .o_leaf_rd_bank(o_leaf_rd_bank),
    .o_leaf_rd_addr(o_leaf_rd_addr),
    .i_rd_root     ('0),
    .i_rd_pair     (pair),
    .i_rd_leaf     (i_rd_leaf),
    .i_class       (i_class),
    .o_valid       (o_valid),
    .o_sum         (o_sum)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_rd_en   = rd_en[LEVELS-1:SPLIT+1];
  assign o_rd_bank = rd_bank[LEVELS-1:SPLIT+1];
  assign o_rd_addr = rd_addr[LEVELS-1:SPLIT+1];

endmodule
