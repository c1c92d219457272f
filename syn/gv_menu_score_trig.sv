// =============================================================================
// gv_menu_score_trig.sv : score cuts with trigger bits, for layout
// =============================================================================

module gv_menu_score_trig
  import gv_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  evt_info_t                          i_info,
  input  scores_t                            i_scores,
  input  cut_t      [       1:0][N_CUTS-1:0] i_cut,
  input  trig_t     [       1:0][N_TRIG-1:0] i_trig,
  input  logic      [N_CUTS-1:0]             i_feat_pass,
  output evt_info_t                          o_info,
  output scores_t                            o_scores,
  output logic      [N_TRIG-1:0]             o_raw
);

  logic [N_CUTS-1:0] cut_pass;

  gv_menu_score_cut u_score_cut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_info     (i_info),
    .i_scores   (i_scores),
    .i_cut      (i_cut),
    .i_feat_pass(i_feat_pass),
    .o_cut_pass (cut_pass),
    .o_info     (o_info),
    .o_scores   (o_scores)
  );

  gv_menu_trig u_trig (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (i_info.valid),
    .i_bank    (i_info.bank),
    .i_cut_pass(cut_pass),
    .i_trig    (i_trig),
    .o_raw     (o_raw)
  );

endmodule
