// =============================================================================
// gv_pair.sv : pairwise delta-eta, delta-phi and mass-squared entries
// =============================================================================

module gv_pair
  import gv_pkg::*;
(
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  logic                                        i_valid,  // at SORT_AT
  input  obj_t  [LEAD_OBJS-1:0]                       i_lead,
  input  logic  [   LEVELS-1:0]                       i_load,   // copy k at START_AT + 2k
  output feat_t [   LEVELS-1:0][F_TRACK0-F_PAIR0-1:0] o_copy
);

  // ===========================================================================
  // Pairs
  // ===========================================================================

  for (genvar p = 0; p < N_PAIRS; p++) begin : g_pair
    logic  [            MASS_ARG_W-1:0]                  deta;
    logic  [            MASS_ARG_W-1:0]                  dphi;
    logic  [MASS_EXP_W+MASS_MANT_W-1:0]                  code;
    feat_t [                LEVELS-1:0][PAIR_FIELDS-1:0] copy;

    gv_pair_entry u_entry (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_valid_a(i_lead[PAIRS[p].a].valid),
      .i_valid_b(i_lead[PAIRS[p].b].valid),
      .i_eta_a(i_lead[PAIRS[p].a].eta),
      .i_eta_b(i_lead[PAIRS[p].b].eta),
      .i_phi_a(i_lead[PAIRS[p].a].phi),
      .i_phi_b(i_lead[PAIRS[p].b].phi),
      .i_load(i_load),
      .o_deta(deta),
      .o_dphi(dphi),
      .i_code(code),
      .o_copy(copy)
    );

    gv_pair_mass u_mass (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_pt_a (i_lead[PAIRS[p].a].pt),
      .i_pt_b (i_lead[PAIRS[p].b].pt),
      .i_deta (deta),
      .i_dphi (dphi),
      .o_code (code)
    );

    for (genvar k = 0; k < LEVELS; k++) begin : g_level
      assign o_copy[k][PAIR_FIELDS*p+:PAIR_FIELDS] = copy[k];
    end
  end

endmodule
