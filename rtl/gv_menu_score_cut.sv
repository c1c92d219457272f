// =============================================================================
// gv_menu_score_cut.sv : score cuts and menu event register
// =============================================================================

module gv_menu_score_cut
  import gv_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  evt_info_t                          i_info,
  input  scores_t                            i_scores,
  input  cut_t      [       1:0][N_CUTS-1:0] i_cut,
  input  logic      [N_CUTS-1:0]             i_feat_pass,
  output logic      [N_CUTS-1:0]             o_cut_pass,
  output evt_info_t                          o_info,
  output scores_t                            o_scores
);

  // ===========================================================================
  // Score cuts and cut results
  // ===========================================================================

  for (genvar j = 0; j < N_CUTS; j++) begin : g_score_cut
    cut_t                      cut;
    logic signed [SCORE_W-1:0] score;
    logic signed [SCORE_W-1:0] threshold;
    logic                      score_pass;

    assign cut = i_cut[i_info.bank][j];
    assign score = i_scores[cut.idx[CLASS_W-1:0]];
    assign threshold = cut.thr;
    assign score_pass = cut.op_lt ? (score < threshold) : (score >= threshold);
    assign o_cut_pass[j] = cut.src_feat ? i_feat_pass[j] : score_pass;
  end

  // ===========================================================================
  // Event and score register
  // ===========================================================================

  logic      info_valid_r;
  logic      info_bank_r;
  logic      info_run_first_r;
  evt_info_t info_r;
  scores_t   scores_r;

  // Reset control bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_valid_r     <= 1'b0;
      info_bank_r      <= 1'b0;
      info_run_first_r <= 1'b0;
    end else begin
      info_valid_r     <= i_info.valid;
      info_bank_r      <= i_info.bank;
      info_run_first_r <= i_info.run_first;
    end
  end

  always_ff @(posedge i_clk) begin
    info_r   <= i_info;
    scores_r <= i_scores;
  end

  always_comb begin
    o_info           = info_r;
    o_info.valid     = info_valid_r;
    o_info.bank      = info_bank_r;
    o_info.run_first = info_run_first_r;
  end

  assign o_scores = scores_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_info_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_info.valid));
`endif

endmodule
