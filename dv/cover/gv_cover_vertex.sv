// =============================================================================
// gv_cover_vertex.sv : cover points of track selection and vertex
// =============================================================================

module gv_cover_vertex
  import gv_pkg::*;
(
  input logic                i_clk,
  input logic                i_rst_n,
  input aligned_evt_t        i_evt,
  input track_params_t [1:0] i_params,
  input track_feat_t         i_feat,
  input vertex_sum_t         i_vertex
);

  localparam int unsigned DELAY = VERTEX_AT - READ_AT;
  localparam int unsigned TRACKS_PER_LANE = OBJ_WORDS;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Track selection at the aligned read
  // ===========================================================================

  // The vertex is worked out here again from the unit's inputs, so that each
  // point below is hit only when the unit's output at VERTEX_AT agrees.

  track_params_t                          params;
  logic          [N_TRACKS-1:0]           ok_present;
  logic          [N_TRACKS-1:0]           ok_type;
  logic          [N_TRACKS-1:0]           ok_stubs;
  logic          [N_TRACKS-1:0]           ok_chi2;
  logic          [N_TRACKS-1:0]           usable;
  logic          [N_TRACKS-1:0][     1:0] region;
  logic          [N_TRACKS-1:0][Z0_W-1:0] z0;

  always_comb begin
    params = i_params[i_evt.info.bank];
    for (int t = 0; t < N_TRACKS; t++) begin
      obj_word_t word;
      track_qual_t qual;
      logic [11:0] eta_abs;
      word = obj_word_t'(i_evt.tracks[t]);
      qual = track_qual_t'(word.qual);
      ok_present[t] = word.present;
      ok_type[t] = (word.otype == OBJ_TRACK);
      ok_stubs[t] = (qual.stubs >= params.min_stubs);
      ok_chi2[t] = (qual.chi2 <= params.max_chi2);
      usable[t] = ok_present[t] && ok_type[t] && i_evt.lane_good[TRACK_LANE0+t/TRACKS_PER_LANE] &&
        ok_stubs[t] && ok_chi2[t];
      z0[t] = qual.z0;
      eta_abs = word.eta[11] ? 12'(-word.eta) : word.eta;
      if (eta_abs < params.eta_bound[0]) region[t] = 2'd0;
      else if (eta_abs < params.eta_bound[1]) region[t] = 2'd1;
      else if (eta_abs < params.eta_bound[2]) region[t] = 2'd2;
      else region[t] = 2'd3;
    end
  end

  // ===========================================================================
  // Bins, windows and the arg-max
  // ===========================================================================

  logic [      Z_BINS-1:0][   BIN_SUM_W-1:0] bin_sum;
  logic [      Z_BINS-1:0][WINDOW_SUM_W-1:0] window_sum;
  logic [      Z_BINS-1:0][             1:0] offset;
  logic [     Z_BIN_W-1:0]                   winner;
  logic [WINDOW_SUM_W-1:0]                   peak;
  logic [             6:0]                   ties;
  logic [     Z_BIN_W-1:0]                   vertex_bin;

  // Offset codes
  localparam logic [1:0] OFS_MINUS = 2'd1;
  localparam logic [1:0] OFS_ZERO = 2'd0;
  localparam logic [1:0] OFS_PLUS = 2'd2;

  always_comb begin
    bin_sum = '0;
    for (int t = 0; t < N_TRACKS; t++) begin
      obj_word_t word;
      word = obj_word_t'(i_evt.tracks[t]);
      if (usable[t]) begin
        bin_sum[z0_bin(z0[t])] +=
          BIN_SUM_W'((word.pt > 16'(params.weight_clip)) ? 16'(params.weight_clip) : word.pt);
      end
    end
    for (int w = 0; w < Z_BINS; w++) begin
      logic [BIN_SUM_W-1:0] lower;
      logic [BIN_SUM_W-1:0] upper;
      lower = (w > 0) ? bin_sum[w-1] : '0;
      upper = (w < Z_BINS - 1) ? bin_sum[w+1] : '0;
      window_sum[w] = WINDOW_SUM_W'(lower) + WINDOW_SUM_W'(bin_sum[w]) + WINDOW_SUM_W'(upper);
      if (bin_sum[w] >= lower && bin_sum[w] >= upper) offset[w] = OFS_ZERO;
      else if (lower >= upper) offset[w] = OFS_MINUS;
      else offset[w] = OFS_PLUS;
    end
    winner = '0;
    peak   = window_sum[0];
    for (int w = 1; w < Z_BINS; w++) begin
      if (window_sum[w] > peak) begin
        winner = Z_BIN_W'(w);
        peak   = window_sum[w];
      end
    end
    ties = '0;
    for (int w = 0; w < Z_BINS; w++) ties += 7'(window_sum[w] == peak);
    case (offset[winner])
      OFS_MINUS: vertex_bin = winner - 1'b1;
      OFS_PLUS:  vertex_bin = winner + 1'b1;
      default:   vertex_bin = winner;
    endcase
  end

  // ===========================================================================
  // Cases of the event, carried to the unit's output
  // ===========================================================================

  typedef struct packed {
    logic                    valid;
    logic                    exists;
    logic [Z0_W-1:0]         z_pv;
    logic [WINDOW_SUM_W-1:0] peak;
    logic [1:0]              offset;
    logic                    first_bin;
    logic                    last_bin;
    logic                    tie;
    logic                    no_usable;
    logic [4:0]              reject;
    logic [ETA_REGIONS-1:0]  region;
  } vertex_case_t;

  vertex_case_t             case_in;
  vertex_case_t [DELAY-1:0] case_r;

  // Reject bits: present, type, lane, stubs, chi2
  always_comb begin
    logic any_usable;
    logic frames;
    logic lane_refused;
    any_usable = |usable;
    frames = 1'b0;
    lane_refused = 1'b0;
    for (int l = 0; l < TRACK_LANES; l++) begin
      lane_flags_t flags;
      flags = i_evt.info.lane_flags[TRACK_LANE0+l];
      frames |= i_evt.lane_good[TRACK_LANE0+l];
      lane_refused |= flags.crc || flags.tag || flags.skew;
    end
    case_in = '0;
    case_in.valid = i_evt.info.valid;
    case_in.exists = (peak != '0);
    case_in.z_pv = case_in.exists ? bin_centre(vertex_bin) : '0;
    case_in.peak = case_in.exists ? peak : '0;
    case_in.offset = offset[winner];
    case_in.first_bin = case_in.exists && (vertex_bin == '0);
    case_in.last_bin = case_in.exists && (vertex_bin == Z_BIN_W'(Z_BINS - 1));
    case_in.tie = case_in.exists && (ties > 7'd1);
    case_in.no_usable = frames && !any_usable;
    case_in.reject[4] = lane_refused && any_usable;
    for (int t = 0; t < N_TRACKS; t++) begin
      logic rest;
      rest = i_evt.lane_good[TRACK_LANE0+t/TRACKS_PER_LANE];
      case_in.reject[0] |= rest && !ok_present[t] && ok_type[t] && ok_stubs[t] && ok_chi2[t];
      case_in.reject[1] |= rest && ok_present[t] && !ok_type[t] && ok_stubs[t] && ok_chi2[t];
      case_in.reject[2] |= rest && ok_present[t] && ok_type[t] && !ok_stubs[t] && ok_chi2[t];
      case_in.reject[3] |= rest && ok_present[t] && ok_type[t] && ok_stubs[t] && !ok_chi2[t];
      if (usable[t] && case_in.exists) case_in.region[region[t]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      case_r <= '0;
    end else begin
      case_r <= {case_r[DELAY-2:0], case_in};
    end
  end

  // The unit's summary and validity bits agree with the event's case
  vertex_case_t seen;
  logic         agree;

  always_comb begin
    seen = case_r[DELAY-1];
    agree = seen.valid && (i_vertex.z_pv == seen.z_pv) && (i_vertex.peak == seen.peak) &&
      (i_feat[TF_ZPV].valid == seen.exists);
  end

  // ===========================================================================
  // Vertex position and offset
  // ===========================================================================

  c_vertex_bin_first :
  cover property (agree && seen.first_bin);

  c_vertex_bin_last :
  cover property (agree && seen.last_bin);

  c_offset_minus :
  cover property (agree && seen.exists && (seen.offset == OFS_MINUS));

  c_offset_zero :
  cover property (agree && seen.exists && (seen.offset == OFS_ZERO));

  c_offset_plus :
  cover property (agree && seen.exists && (seen.offset == OFS_PLUS));

  c_window_tie :
  cover property (agree && seen.tie);

  c_no_usable :
  cover property (agree && seen.no_usable && !i_feat[TF_USABLE_N].valid);

  // ===========================================================================
  // Selection rules failing alone
  // ===========================================================================

  // Tracks of a lane that is not good read as zero at the aligned read, so
  // the lane rule is covered by a refused track frame (crc, tag or skew) in
  // an event with usable tracks on the other lanes.

  c_reject_present :
  cover property (agree && seen.reject[0]);

  c_reject_type :
  cover property (agree && seen.reject[1]);

  c_reject_stubs :
  cover property (agree && seen.reject[2]);

  c_reject_chi2 :
  cover property (agree && seen.reject[3]);

  c_reject_lane :
  cover property (agree && seen.reject[4]);

  // ===========================================================================
  // Association window of every eta region
  // ===========================================================================

  c_region0_window :
  cover property (agree && seen.region[0]);

  c_region1_window :
  cover property (agree && seen.region[1]);

  c_region2_window :
  cover property (agree && seen.region[2]);

  c_region3_window :
  cover property (agree && seen.region[3]);

endmodule

bind gv_vertex gv_cover_vertex u_cover (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .i_evt   (i_evt),
  .i_params(i_track_params),
  .i_feat  (o_track_feat),
  .i_vertex(o_vertex)
);
