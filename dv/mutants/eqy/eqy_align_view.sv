// =============================================================================
// eqy_align_view.sv : alignment outputs with the event qualified by valid
// =============================================================================

module eqy_align_view
  import gv_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_run_en,
  input  logic                                 i_evt_marker,
  input  logic         [TAG_W-1:0]             i_evt_tag,
  input  logic                                 i_evt_bank,
  input  logic         [LANES-1:0][LANE_W-1:0] i_lane_data,
  input  logic         [LANES-1:0]             i_lane_valid,
  input  logic         [LANES-1:0]             i_lane_start,
  output logic                                 o_marker_open,
  output logic                                 o_open,
  output logic         [TAG_W-1:0]             o_open_tag,
  output logic                                 o_open_seq_ok,
  output logic                                 o_open_first,
  output aligned_evt_t                         o_evt,
  output logic                                 o_marker_drop,
  output logic                                 o_marker_idle,
  output logic                                 o_tag_seq,
  output logic         [LANES-1:0][N_LCNT-1:0] o_lane_inc
);

  aligned_evt_t evt;

  gv_link_align u_align (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_run_en     (i_run_en),
    .i_evt_marker (i_evt_marker),
    .i_evt_tag    (i_evt_tag),
    .i_evt_bank   (i_evt_bank),
    .i_lane_data  (i_lane_data),
    .i_lane_valid (i_lane_valid),
    .i_lane_start (i_lane_start),
    .o_marker_open(o_marker_open),
    .o_open       (o_open),
    .o_open_tag   (o_open_tag),
    .o_open_seq_ok(o_open_seq_ok),
    .o_open_first (o_open_first),
    .o_evt        (evt),
    .o_marker_drop(o_marker_drop),
    .o_marker_idle(o_marker_idle),
    .o_tag_seq    (o_tag_seq),
    .o_lane_inc   (o_lane_inc)
  );

  // Every reader of the aligned event takes it only with its valid
  assign o_evt = evt.info.valid ? evt : '0;

endmodule
