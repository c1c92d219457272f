// =============================================================================
// gv_vertex_select.sv : usable tracks, z0 bins and weights
// =============================================================================

module gv_vertex_select
  import gv_pkg::*;
  import gv_vertex_pkg::*;
(
  input  logic                                             i_clk,
  input  logic                                             i_rst_n,
  input  aligned_evt_t                                     i_evt,
  input  track_params_t [            1:0]                  i_track_params,
  output logic                                             o_valid,
  output logic                                             o_bank,
  output track_hist_t   [   N_TRACKS-1:0]                  o_hist,
  output track_held_t   [   N_TRACKS-1:0]                  o_track,
  output logic          [ETA_REGIONS-1:0][ASSOC_WIN_W-1:0] o_assoc_window
);

  // ===========================================================================
  // Parameters of the event's bank
  // ===========================================================================

  track_params_t params;

  assign params = i_track_params[i_evt.info.bank];

  // ===========================================================================
  // Track selection
  // ===========================================================================

  track_hist_t [N_TRACKS-1:0] hist_nxt;
  track_held_t [N_TRACKS-1:0] track_nxt;

  for (genvar t = 0; t < N_TRACKS; t++) begin : g_track
    localparam int unsigned LANE = TRACK_LANE0 + t / OBJ_WORDS;

    obj_word_t                        word;
    track_qual_t                      qual;
    logic                             usable;
    logic                             clipped;
    logic        [              11:0] eta_abs;
    logic        [TRACK_WEIGHT_W-1:0] weight;
    logic        [      REGION_W-1:0] region;
    logic        [               1:0] unused_qual;

    // Charge and the reserved bit
    assign unused_qual = {qual.charge_neg, qual.reserved};

    assign word = obj_word_t'(i_evt.tracks[t]);
    assign qual = track_qual_t'(word.qual);

    assign usable = word.present && (word.otype == OBJ_TRACK) && i_evt.lane_good[LANE] &&
                    (qual.stubs >= params.min_stubs) && (qual.chi2 <= params.max_chi2);

    assign clipped = (word.pt > TRACK_PT_W'(params.weight_clip));
    assign weight = clipped ? params.weight_clip : word.pt[TRACK_WEIGHT_W-1:0];

    // Magnitude of the two's complement eta, -2048 giving 2048
    assign eta_abs = word.eta[11] ? (12'd0 - word.eta) : word.eta;

    // First bound that the magnitude is below, as written
    always_comb begin
      if (eta_abs < params.eta_bound[0]) begin
        region = REGION_W'(0);
      end else if (eta_abs < params.eta_bound[1]) begin
        region = REGION_W'(1);
      end else if (eta_abs < params.eta_bound[2]) begin
        region = REGION_W'(2);
      end else begin
        region = REGION_W'(3);
      end
    end

    assign hist_nxt[t].bin     = z0_bin(qual.z0);
    assign hist_nxt[t].weight  = usable ? weight : '0;

    assign track_nxt[t].usable = usable;
    assign track_nxt[t].region = region;
    assign track_nxt[t].pt     = word.pt;
    assign track_nxt[t].eta    = word.eta;
    assign track_nxt[t].phi    = word.phi;
    assign track_nxt[t].z0     = qual.z0;
  end

  // ===========================================================================
  // Held registers
  // ===========================================================================

  // Every later stage of the unit reads these until the next event, which
  // comes at least MARKER_SPACING clocks later
  track_hist_t [   N_TRACKS-1:0]                  hist_r;
  track_held_t [   N_TRACKS-1:0]                  track_r;
  logic        [ETA_REGIONS-1:0][ASSOC_WIN_W-1:0] assoc_window_r;

  always_ff @(posedge i_clk) begin
    if (i_evt.info.valid) begin
      hist_r         <= hist_nxt;
      track_r        <= track_nxt;
      assoc_window_r <= params.assoc_window;
    end
  end

  // Valid and bank are control state of the later stages, so they are reset
  logic valid_r;
  logic bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      bank_r  <= 1'b0;
    end else begin
      valid_r <= i_evt.info.valid;
      if (i_evt.info.valid) bank_r <= i_evt.info.bank;
    end
  end

  assign o_valid        = valid_r;
  assign o_bank         = bank_r;
  assign o_hist         = hist_r;
  assign o_track        = track_r;
  assign o_assoc_window = assoc_window_r;

  // Aligned read fields of the object path
  logic      [            SLOTS_MAX-1:0][LANE_W-1:0] unused_words;
  logic      [LANES_MAX-TRACK_LANES-1:0]             unused_object_good;
  evt_info_t                                         unused_info;

  assign unused_words = i_evt.words;
  assign unused_object_good = {
    i_evt.lane_good[LANES_MAX-1:DENSE_LANE0], i_evt.lane_good[TRACK_LANE0-1:0]
  };
  assign unused_info = i_evt.info;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  // Events are at least MARKER_SPACING clocks apart, which the held
  // registers rely on
  logic [MARKER_SPACING-2:0] recent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) recent_r <= '0;
    else recent_r <= {recent_r[MARKER_SPACING-3:0], i_evt.info.valid};
  end

  a_event_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.info.valid |-> !(|recent_r));

  // The parameters in use are those of the event's own bank
  a_event_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_bank == $past(
    i_evt.info.bank
  )) && (o_assoc_window == $past(
    params.assoc_window
  )));

  for (genvar t = 0; t < N_TRACKS; t++) begin : g_track_check
    a_weight_usable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !o_track[t].usable |-> (o_hist[t].weight == '0));

    a_weight_clip :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_track[t].usable |->
        (o_hist[t].weight == ((o_track[t].pt < TRACK_PT_W'($past(
      params.weight_clip
    ))) ? TRACK_WEIGHT_W'(o_track[t].pt) : $past(
      params.weight_clip
    ))));
  end
`endif

endmodule
