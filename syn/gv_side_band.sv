// =============================================================================
// gv_side_band.sv : event side band delay lines of gv_top, for layout
// =============================================================================

module gv_side_band
  import gv_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  logic      i_start,
  input  evt_info_t i_info,
  output logic      o_valid,
  output evt_info_t o_info
);

  // The same three lines as in gv_top, from the tree start to the lane results
  logic      hold_first;
  logic      unused_data;
  logic      ctrl_valid;
  logic      bank;
  logic      run_first;
  evt_info_t info;

  gv_delay #(
    .WIDTH(1),
    .DEPTH(FEAT_AT - START_AT)
  ) u_hold_first (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_start),
    .i_data (1'b0),
    .o_valid(hold_first),
    .o_data (unused_data)
  );

  gv_delay #(
    .WIDTH($bits(evt_info_t)),
    .DEPTH(LEAF_AT - FEAT_AT)
  ) u_leaf_info (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(hold_first),
    .i_data (i_info),
    .o_valid(o_valid),
    .o_data (info)
  );

  gv_delay #(
    .WIDTH     (2),
    .DEPTH     (LEAF_AT - FEAT_AT),
    .RESET_DATA(1'b1)
  ) u_leaf_ctrl (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(hold_first),
    .i_data ({i_info.bank, i_info.run_first}),
    .o_valid(ctrl_valid),
    .o_data ({bank, run_first})
  );

  always_comb begin
    o_info           = info;
    o_info.bank      = bank;
    o_info.run_first = run_first;
  end

  logic unused_ctrl;
  assign unused_ctrl = ctrl_valid;

endmodule
