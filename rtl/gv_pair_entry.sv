// =============================================================================
// gv_pair_entry.sv : one pair's deltas and level copies
// =============================================================================

module gv_pair_entry
  import gv_pkg::*;
(
  input  logic                                                i_clk,
  input  logic                                                i_rst_n,
  input  logic                                                i_valid,
  input  logic                                                i_valid_a,
  input  logic                                                i_valid_b,
  input  logic  [                      11:0]                  i_eta_a,
  input  logic  [                      11:0]                  i_eta_b,
  input  logic  [                      11:0]                  i_phi_a,
  input  logic  [                      11:0]                  i_phi_b,
  input  logic  [                LEVELS-1:0]                  i_load,
  output logic  [            MASS_ARG_W-1:0]                  o_deta,
  output logic  [            MASS_ARG_W-1:0]                  o_dphi,
  input  logic  [MASS_EXP_W+MASS_MANT_W-1:0]                  i_code,
  output feat_t [                LEVELS-1:0][PAIR_FIELDS-1:0] o_copy
);

  localparam int unsigned STAGES = START_AT - SORT_AT;

  // ===========================================================================
  // Deltas
  // ===========================================================================

  logic                  pair_valid;
  logic [MASS_ARG_W-1:0] deta;
  logic [MASS_ARG_W-1:0] dphi;

  assign pair_valid = i_valid_a && i_valid_b;
  assign deta       = deta_abs(i_eta_a, i_eta_b);
  assign dphi       = dphi_abs(i_phi_a, i_phi_b);

  assign o_deta     = deta;
  assign o_dphi     = dphi;

  // Held until the next event
  logic                  pair_valid_r;
  logic [MASS_ARG_W-1:0] deta_r;
  logic [MASS_ARG_W-1:0] dphi_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pair_valid_r <= pair_valid;
      deta_r       <= deta;
      dphi_r       <= dphi;
    end
  end

  // ===========================================================================
  // Level copies
  // ===========================================================================

  // Copy 0 takes the mass code straight from the rounding of the fourth
  // stage, so it is placed in the same layout unit as the mass engine.
  feat_t [PAIR_FIELDS-1:0]                  entry;
  feat_t [     LEVELS-1:0][PAIR_FIELDS-1:0] copy_r;

  always_comb begin
    entry[PAIR_DETA].valid = pair_valid_r;
    entry[PAIR_DETA].key   = pair_valid_r ? KEY_W'(deta_r) : '0;
    entry[PAIR_DPHI].valid = pair_valid_r;
    entry[PAIR_DPHI].key   = pair_valid_r ? KEY_W'(dphi_r) : '0;
    entry[PAIR_MASS].valid = pair_valid_r;
    entry[PAIR_MASS].key   = pair_valid_r ? KEY_W'(i_code) : '0;
  end

  // Data copies, not reset
  always_ff @(posedge i_clk) begin
    if (i_load[0]) copy_r[0] <= entry;
    for (int k = 1; k < LEVELS; k++) begin
      if (i_load[k]) copy_r[k] <= copy_r[k-1];
    end
  end

  assign o_copy = copy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Event strobe for the checks
  logic [STAGES-1:0] strobe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) strobe_r <= '0;
    else strobe_r <= {strobe_r[STAGES-2:0], i_valid};
  end

  a_event_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(|strobe_r[STAGES-2:0]));

  // Copy 0 loads its own event
  a_load_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load[0] == strobe_r[STAGES-1]);

  a_dphi_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    strobe_r[STAGES-1] |-> dphi_r <= MASS_ARG_W'(2048));

  a_collinear_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    strobe_r[STAGES-1] && pair_valid_r && ((deta_r == '0) && (dphi_r == '0)) |-> i_code == '0);
`endif

endmodule
