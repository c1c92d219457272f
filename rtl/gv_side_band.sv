// =============================================================================
// gv_side_band.sv : event side band from feature hold to lane results
// =============================================================================

module gv_side_band
  import gv_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  logic      i_start,
  input  evt_info_t i_info,
  output evt_info_t o_info
);

  localparam int unsigned HOLD_DEPTH = FEAT_AT - START_AT;

  logic      [HOLD_DEPTH-1:0] hold_r;
  logic                       hold_first;
  logic                       leaf_valid;
  evt_info_t                  leaf_data;
  logic                       leaf_control_valid;
  logic                       leaf_bank;
  logic                       leaf_run_first;

  // ===========================================================================
  // Delay lines
  // ===========================================================================

  // First clock of the feature hold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      hold_r <= HOLD_DEPTH'({hold_r, i_start});
    end
  end

  assign hold_first = hold_r[HOLD_DEPTH-1];

  gv_delay #(
    .WIDTH($bits(evt_info_t)),
    .DEPTH(LEAF_AT - FEAT_AT)
  ) u_leaf_info (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(hold_first),
    .i_data (i_info),
    .o_valid(leaf_valid),
    .o_data (leaf_data)
  );

  // Reset bank and run start
  gv_delay #(
    .WIDTH     (2),
    .DEPTH     (LEAF_AT - FEAT_AT),
    .RESET_DATA(1'b1)
  ) u_leaf_control (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(hold_first),
    .i_data ({i_info.bank, i_info.run_first}),
    .o_valid(leaf_control_valid),
    .o_data ({leaf_bank, leaf_run_first})
  );

  // ===========================================================================
  // Merge
  // ===========================================================================

  always_comb begin
    o_info           = leaf_data;
    o_info.valid     = leaf_valid;
    o_info.bank      = leaf_bank;
    o_info.run_first = leaf_run_first;
  end

  logic unused_side;
  assign unused_side = leaf_control_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ctrl_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaf_control_valid == leaf_valid);
`endif

endmodule
