// =============================================================================
// gv_lane_slice.sv : tree lane with its tables, for layout
// =============================================================================

module gv_lane_slice
  import gv_pkg::*;
#(
  parameter bit MULTICLASS_EN = 1'b1
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_start,
  input  logic                        i_start_bank,
  input  feat_vec_t [     LEVELS-1:0] i_feat,
  output logic                        o_valid,
  output lane_sum_t                   o_sum,
  input  logic      [     LEVELS-1:0] i_host_node_en,
  input  logic                        i_host_leaf_en,
  input  logic                        i_host_class_en,
  input  logic                        i_host_write,
  input  logic                        i_host_bank,
  input  logic      [NODE_ADDR_W-1:0] i_host_addr,
  input  logic                        i_host_node_word,
  input  logic      [           31:0] i_host_wdata,
  output logic      [           31:0] o_host_rdata
);

  logic       [     LEVELS-1:0]                                  rd_en;
  logic       [     LEVELS-1:0]                                  rd_bank;
  logic       [     LEVELS-1:0][   NODE_ADDR_W-1:0]              rd_addr;
  logic                                                          leaf_rd_en;
  logic                                                          leaf_rd_bank;
  logic       [NODE_ADDR_W-1:0]                                  leaf_rd_addr;
  node_t                                                         rd_root;
  node_pair_t [     LEVELS-1:1]                                  rd_pair;
  leaf_row_t                                                     rd_leaf;
  logic       [            1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] lane_class;

  gv_tree_lane u_tree_lane (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start       (i_start),
    .i_start_bank  (i_start_bank),
    .i_feat        (i_feat),
    .o_rd_en       (rd_en),
    .o_rd_bank     (rd_bank),
    .o_rd_addr     (rd_addr),
    .o_leaf_rd_en  (leaf_rd_en),
    .o_leaf_rd_bank(leaf_rd_bank),
    .o_leaf_rd_addr(leaf_rd_addr),
    .i_rd_root     (rd_root),
    .i_rd_pair     (rd_pair),
    .i_rd_leaf     (rd_leaf),
    .i_class       (lane_class),
    .o_valid       (o_valid),
    .o_sum         (o_sum)
  );

  gv_lane_tables #(
    .MULTICLASS_EN(MULTICLASS_EN)
  ) u_tables (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rd_en         (rd_en),
    .i_rd_bank       (rd_bank),
    .i_rd_addr       (rd_addr),
    .i_leaf_rd_en    (leaf_rd_en),
    .i_leaf_rd_bank  (leaf_rd_bank),
    .i_leaf_rd_addr  (leaf_rd_addr),
    .o_rd_root       (rd_root),
    .o_rd_pair       (rd_pair),
    .o_rd_leaf       (rd_leaf),
    .o_class         (lane_class),
    .i_host_node_en  (i_host_node_en),
    .i_host_leaf_en  (i_host_leaf_en),
    .i_host_class_en (i_host_class_en),
    .i_host_write    (i_host_write),
    .i_host_bank     (i_host_bank),
    .i_host_addr     (i_host_addr),
    .i_host_node_word(i_host_node_word),
    .i_host_wdata    (i_host_wdata),
    .o_host_rdata    (o_host_rdata)
  );

endmodule
