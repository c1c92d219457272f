// =============================================================================
// gv_pair.sv : pairwise delta-eta, delta-phi and mass-squared entries
// =============================================================================

module gv_pair
  import gv_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_valid,  // present at SORT_AT
  input  obj_t  [     LEAD_OBJS-1:0] i_lead,
  output logic                       o_valid,  // present at START_AT
  output feat_t [N_FEAT-F_PAIR0-1:0] o_pair    // for the load at START_AT
);

  localparam int unsigned STAGES = START_AT - SORT_AT;

  // ===========================================================================
  // Deltas
  // ===========================================================================

  logic [N_PAIRS-1:0]                 pair_valid;
  logic [N_PAIRS-1:0][MASS_ARG_W-1:0] deta;
  logic [N_PAIRS-1:0][MASS_ARG_W-1:0] dphi;

  for (genvar p = 0; p < N_PAIRS; p++) begin : g_delta
    assign pair_valid[p] = i_lead[PAIRS[p].a].valid && i_lead[PAIRS[p].b].valid;
    assign deta[p]       = deta_abs(i_lead[PAIRS[p].a].eta, i_lead[PAIRS[p].b].eta);
    assign dphi[p]       = dphi_abs(i_lead[PAIRS[p].a].phi, i_lead[PAIRS[p].b].phi);
  end

  // Held from the event until the next, which is at least 8 clocks later
  logic [N_PAIRS-1:0]                 pair_valid_r;
  logic [N_PAIRS-1:0][MASS_ARG_W-1:0] deta_r;
  logic [N_PAIRS-1:0][MASS_ARG_W-1:0] dphi_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pair_valid_r <= pair_valid;
      deta_r       <= deta;
      dphi_r       <= dphi;
    end
  end

  // ===========================================================================
  // Event strobe
  // ===========================================================================

  logic [STAGES-1:0] strobe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) strobe_r <= '0;
    else strobe_r <= {strobe_r[STAGES-2:0], i_valid};
  end

  assign o_valid = strobe_r[STAGES-1];

  // ===========================================================================
  // Mass squared
  // ===========================================================================

  logic [N_PAIRS-1:0][MASS_EXP_W+MASS_MANT_W-1:0] code;

  for (genvar p = 0; p < N_PAIRS; p++) begin : g_mass
    gv_pair_mass u_mass (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_pt_a (i_lead[PAIRS[p].a].pt),
      .i_pt_b (i_lead[PAIRS[p].b].pt),
      .i_deta (deta[p]),
      .i_dphi (dphi[p]),
      .o_code (code[p])
    );
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < N_PAIRS; p++) begin
      o_pair[3*p+PAIR_DETA].valid = pair_valid_r[p];
      o_pair[3*p+PAIR_DETA].key   = pair_valid_r[p] ? KEY_W'(deta_r[p]) : '0;
      o_pair[3*p+PAIR_DPHI].valid = pair_valid_r[p];
      o_pair[3*p+PAIR_DPHI].key   = pair_valid_r[p] ? KEY_W'(dphi_r[p]) : '0;
      o_pair[3*p+PAIR_MASS].valid = pair_valid_r[p];
      o_pair[3*p+PAIR_MASS].key   = pair_valid_r[p] ? KEY_W'(code[p]) : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_event_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(|strobe_r[STAGES-2:0]));

  for (genvar p = 0; p < N_PAIRS; p++) begin : g_check
    a_dphi_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> dphi_r[p] <= MASS_ARG_W'(2048));

    a_collinear_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && pair_valid_r[p] && ((deta_r[p] == '0) && (dphi_r[p] == '0)) |-> code[p] == '0);
  end
`endif

endmodule
