// =============================================================================
// gv_tree_lane_head.sv : tree lane sequencer and first levels, for layout
// =============================================================================

module gv_tree_lane_head
  import gv_pkg::*;
#(
  parameter int unsigned SPLIT = 3
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_start_early,
  input  logic                                    i_start_bank,
  input  feat_vec_t  [SPLIT-1:0]                  i_feat,
  output logic       [  SPLIT:0]                  o_rd_en,
  output logic       [  SPLIT:0]                  o_rd_bank,
  output logic       [  SPLIT:0][NODE_ADDR_W-1:0] o_rd_addr,
  input  node_t                                   i_rd_root,
  input  node_pair_t [SPLIT-1:1]                  i_rd_pair,
  output logic                                    o_right
);

  if (SPLIT < 2 || SPLIT > LEVELS - 2) begin : g_split_check
    $error("the head ends between levels 1 and %0d", LEVELS - 3);
  end

  // ===========================================================================
  // Levels past the split held at zero
  // ===========================================================================

  feat_vec_t  [LEVELS-1:0]                  feat;
  node_pair_t [LEVELS-1:1]                  pair;
  logic       [LEVELS-1:0]                  rd_en;
  logic       [LEVELS-1:0]                  rd_bank;
  logic       [LEVELS-1:0][NODE_ADDR_W-1:0] rd_addr;

  always_comb begin
    feat            = '0;
    feat[SPLIT-1:0] = i_feat;
    pair            = '0;
    pair[SPLIT-1:1] = i_rd_pair;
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
    .o_leaf_rd_en  (),
    .o_leaf_rd_bank(),
    .o_leaf_rd_addr(),
    .i_rd_root     (i_rd_root),
    .i_rd_pair     (pair),
    .i_rd_leaf     ('0),
    .i_class       ('0),
    .o_valid       (),
    .o_sum         ()
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_rd_en   = rd_en[SPLIT:0];
  assign o_rd_bank = rd_bank[SPLIT:0];
  assign o_rd_addr = rd_addr[SPLIT:0];

  // The last head level's direction register has no port of the lane. Its
  // value a clock later, the low address bit one level down, keeps that
  // level's compare from being removed as unused.
  assign o_right   = rd_addr[SPLIT+1][0];

endmodule
