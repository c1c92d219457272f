// =============================================================================
// gv_menu_trig.sv : trigger bits from the cut results
// =============================================================================

module gv_menu_trig
  import gv_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_valid,
  input  logic                           i_bank,
  input  logic  [N_CUTS-1:0]             i_cut_pass,
  input  trig_t [       1:0][N_TRIG-1:0] i_trig,
  output logic  [N_TRIG-1:0]             o_raw
);

  // ===========================================================================
  // Trigger bits
  // ===========================================================================

  logic [N_CUTS-1:0] cut_pass;
  logic [N_TRIG-1:0] fire;

  assign cut_pass = i_cut_pass;

  for (genvar i = 0; i < N_TRIG; i++) begin : g_trig
    trig_t              trigger;
    logic  [N_CUTS-1:0] hits;

    assign trigger = i_trig[i_bank][i];
    assign hits = cut_pass & trigger.mask;
    assign fire[i] = (trigger.mask != '0) &&
        (trigger.mode_or ? (hits != '0) : (hits == trigger.mask));
  end

  // ===========================================================================
  // Raw bit register
  // ===========================================================================

  logic [N_TRIG-1:0] raw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_r <= '0;
    end else begin
      raw_r <= i_valid ? fire : '0;
    end
  end

  assign o_raw = raw_r;

endmodule
