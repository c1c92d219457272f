// =============================================================================
// gv_menu.sv : score and feature cuts, trigger bits
// =============================================================================

module gv_menu
  import gv_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  evt_info_t                          i_feat_info,
  input  feat_vec_t                          i_feat,
  input  evt_info_t                          i_info,
  input  scores_t                            i_scores,
  input  cut_t      [       1:0][N_CUTS-1:0] i_cut,
  input  trig_t     [       1:0][N_TRIG-1:0] i_trig,
  output evt_info_t                          o_info,
  output scores_t                            o_scores,
  output logic      [N_TRIG-1:0]             o_raw
);

  // ===========================================================================
  // Feature cuts
  // ===========================================================================

  logic [N_CUTS-1:0] feat_pass;

  gv_menu_feat_cut u_feat_cut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_feat_info  (i_feat_info),
    .i_feat       (i_feat),
    .i_cut        (i_cut),
    .i_score_valid(i_info.valid),
    .o_pass       (feat_pass)
  );

  // ===========================================================================
  // Score cuts
  // ===========================================================================

  logic [N_CUTS-1:0] cut_pass;

  gv_menu_score_cut u_score_cut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_info     (i_info),
    .i_scores   (i_scores),
    .i_cut      (i_cut),
    .i_feat_pass(feat_pass),
    .o_cut_pass (cut_pass),
    .o_info     (o_info),
    .o_scores   (o_scores)
  );

  // ===========================================================================
  // Trigger bits
  // ===========================================================================

  gv_menu_trig u_trig (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (i_info.valid),
    .i_bank    (i_info.bank),
    .i_cut_pass(cut_pass),
    .i_trig    (i_trig),
    .o_raw     (o_raw)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // One-clock event latency
  a_info_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_info.valid |=> o_info.valid);

  // Trigger bits only with their event
  a_raw_in_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_info.valid |-> (o_raw == '0));
`endif

endmodule
