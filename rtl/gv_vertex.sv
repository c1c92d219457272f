// =============================================================================
// gv_vertex.sv : primary vertex, track association and track features
// =============================================================================

module gv_vertex
  import gv_pkg::*;
  import gv_vertex_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  aligned_evt_t        i_evt,
  input  track_params_t [1:0] i_track_params,
  output track_feat_t         o_track_feat,
  output vertex_sum_t         o_vertex
);

  localparam int unsigned HIST_PARTS = 4;
  localparam int unsigned HIST_PART_BINS = Z_BINS / HIST_PARTS;

  // ===========================================================================
  // Track selection, present at TRACK_USE_AT
  // ===========================================================================

  logic                                           track_valid;
  logic                                           track_bank;
  track_hist_t [   N_TRACKS-1:0]                  track_hist;
  track_held_t [   N_TRACKS-1:0]                  track_held;
  logic        [ETA_REGIONS-1:0][ASSOC_WIN_W-1:0] assoc_window;

  gv_vertex_select u_select (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_evt         (i_evt),
    .i_track_params(i_track_params),
    .o_valid       (track_valid),
    .o_bank        (track_bank),
    .o_hist        (track_hist),
    .o_track       (track_held),
    .o_assoc_window(assoc_window)
  );

  // ===========================================================================
  // Histogram in four parts, present at BIN_SUM_AT
  // ===========================================================================

  logic [Z_BINS-1:0][BIN_SUM_W-1:0] bin_sum;

  for (genvar p = 0; p < HIST_PARTS; p++) begin : g_hist
    gv_vertex_hist #(
      .BIN0(p * HIST_PART_BINS),
      .BINS(HIST_PART_BINS)
    ) u_hist (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (track_valid),
      .i_hist   (track_hist),
      .o_bin_sum(bin_sum[p*HIST_PART_BINS+:HIST_PART_BINS])
    );
  end

  // ===========================================================================
  // Window sums and arg-max, present at PEAK_AT
  // ===========================================================================

  logic                           vertex_exists;
  logic signed [        Z0_W-1:0] z_pv;
  logic        [WINDOW_SUM_W-1:0] peak;

  gv_vertex_peak u_peak (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (track_valid),
    .i_bin_sum(bin_sum),
    .o_exists (vertex_exists),
    .o_z_pv   (z_pv),
    .o_peak   (peak)
  );

  // ===========================================================================
  // Association and features, present at VERTEX_AT
  // ===========================================================================

  gv_vertex_assoc u_assoc (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_valid       (track_valid),
    .i_track       (track_held),
    .i_assoc_window(assoc_window),
    .i_exists      (vertex_exists),
    .i_z_pv        (z_pv),
    .i_peak        (peak),
    .o_track_feat  (o_track_feat),
    .o_vertex      (o_vertex)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The bank in use from TRACK_USE_AT is the bank that the event arrived with
  a_track_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_valid |-> (track_bank == $past(
    i_evt.info.bank
  )));

  a_track_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
    i_rst_n
  ) |-> (track_valid == $past(
    i_evt.info.valid
  )));
`endif

endmodule
