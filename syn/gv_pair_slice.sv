// =============================================================================
// gv_pair_slice.sv : pair entry with its mass engine, for layout
// =============================================================================

module gv_pair_slice
  import gv_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_valid,
  input  logic                                i_valid_a,
  input  logic                                i_valid_b,
  input  logic  [      15:0]                  i_pt_a,
  input  logic  [      15:0]                  i_pt_b,
  input  logic  [      11:0]                  i_eta_a,
  input  logic  [      11:0]                  i_eta_b,
  input  logic  [      11:0]                  i_phi_a,
  input  logic  [      11:0]                  i_phi_b,
  input  logic  [LEVELS-1:0]                  i_load,
  output feat_t [LEVELS-1:0][PAIR_FIELDS-1:0] o_copy
);

  logic [            MASS_ARG_W-1:0] deta;
  logic [            MASS_ARG_W-1:0] dphi;
  logic [MASS_EXP_W+MASS_MANT_W-1:0] code;

  gv_pair_entry u_entry (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (i_valid),
    .i_valid_a(i_valid_a),
    .i_valid_b(i_valid_b),
    .i_eta_a  (i_eta_a),
    .i_eta_b  (i_eta_b),
    .i_phi_a  (i_phi_a),
    .i_phi_b  (i_phi_b),
    .i_load   (i_load),
    .o_deta   (deta),
    .o_dphi   (dphi),
    .i_code   (code),
    .o_copy   (o_copy)
  );

  gv_pair_mass u_mass (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_pt_a (i_pt_a),
    .i_pt_b (i_pt_b),
    .i_deta (deta),
    .i_dphi (dphi),
    .o_code (code)
  );

endmodule
