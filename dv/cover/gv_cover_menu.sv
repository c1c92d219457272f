// =============================================================================
// gv_cover_menu.sv : cover points of the cut operators
// =============================================================================

module gv_cover_menu
  import gv_pkg::*;
(
  input logic                          i_clk,
  input logic                          i_rst_n,
  input logic                          i_valid,
  input logic                          i_bank,
  input cut_t [       1:0][N_CUTS-1:0] i_cut,
  input logic [N_CUTS-1:0]             i_cut_pass
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Index 2 * source + operator: score >=, score <, feature >=, feature <
  logic [3:0] passed;
  logic [3:0] failed;

  // Feature cuts on the track group, and on indices past the vector
  logic       track_passed;
  logic       track_failed;
  logic       past_end_failed;

  always_comb begin
    passed          = '0;
    failed          = '0;
    track_passed    = 1'b0;
    track_failed    = 1'b0;
    past_end_failed = 1'b0;
    for (int j = 0; j < N_CUTS; j++) begin
      for (int kind = 0; kind < 4; kind++) begin
        if ({i_cut[i_bank][j].src_feat, i_cut[i_bank][j].op_lt} == 2'(kind)) begin
          passed[kind] |= i_cut_pass[j];
          failed[kind] |= !i_cut_pass[j];
        end
      end
      if (i_cut[i_bank][j].src_feat && (32'(i_cut[i_bank][j].idx) >= F_TRACK0)) begin
        if (32'(i_cut[i_bank][j].idx) < N_FEAT) begin
          track_passed |= i_cut_pass[j];
          track_failed |= !i_cut_pass[j];
        end else begin
          past_end_failed |= !i_cut_pass[j];
        end
      end
    end
  end

  c_score_ge_pass :
  cover property (i_valid && passed[0]);

  c_score_ge_fail :
  cover property (i_valid && failed[0]);

  c_score_lt_pass :
  cover property (i_valid && passed[1]);

  c_score_lt_fail :
  cover property (i_valid && failed[1]);

  c_feature_ge_pass :
  cover property (i_valid && passed[2]);

  c_feature_ge_fail :
  cover property (i_valid && failed[2]);

  c_feature_lt_pass :
  cover property (i_valid && passed[3]);

  c_feature_lt_fail :
  cover property (i_valid && failed[3]);

  c_track_feature_pass :
  cover property (i_valid && track_passed);

  c_track_feature_fail :
  cover property (i_valid && track_failed);

  c_past_end_fail :
  cover property (i_valid && past_end_failed);

endmodule

bind gv_menu gv_cover_menu u_cover (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_valid   (i_info.valid),
  .i_bank    (i_info.bank),
  .i_cut     (i_cut),
  .i_cut_pass(cut_pass)
);
