// =============================================================================
// gv_cover_score.sv : cover points of classes and saturation
// =============================================================================

module gv_cover_score
  import gv_pkg::*;
#(
  parameter int unsigned TREE_LANES = 32
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input logic                       i_valid,
  input lane_sum_t [TREE_LANES-1:0] i_sum,
  input logic                       i_mid_valid,
  input logic                       i_sat_high,
  input logic                       i_sat_low
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Classes, a lane sum or a last tree of each class
  // ===========================================================================

  logic [N_CLASS-1:0] summed;
  logic [N_CLASS-1:0] last_tree;

  always_comb begin
    summed    = '0;
    last_tree = '0;
    for (int c = 0; c < N_CLASS; c++) begin
      for (int l = 0; l < TREE_LANES; l++) begin
        summed[c] |= (i_sum[l].class_sum[c] != '0);
        last_tree[c] |= (i_sum[l].last_class == CLASS_W'(c)) && (i_sum[l].last_leaf != '0);
      end
    end
  end

  c_class0_sum :
  cover property (i_valid && summed[0]);

  c_class0_last_tree :
  cover property (i_valid && last_tree[0]);

  c_class1_sum :
  cover property (i_valid && summed[1]);

  c_class1_last_tree :
  cover property (i_valid && last_tree[1]);

  c_class2_sum :
  cover property (i_valid && summed[2]);

  c_class2_last_tree :
  cover property (i_valid && last_tree[2]);

  c_class3_sum :
  cover property (i_valid && summed[3]);

  c_class3_last_tree :
  cover property (i_valid && last_tree[3]);

  // ===========================================================================
  // Saturation
  // ===========================================================================

  c_saturate_high :
  cover property (i_mid_valid && i_sat_high);

  c_saturate_low :
  cover property (i_mid_valid && i_sat_low);

endmodule

bind gv_score gv_cover_score #(
  .TREE_LANES(TREE_LANES)
) u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_valid    (i_info.valid),
  .i_sum      (i_sum),
  .i_mid_valid(mid_valid_r),
  .i_sat_high (|sat_high),
  .i_sat_low  (|sat_low)
);
