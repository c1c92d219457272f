// =============================================================================
// tb_vertex_ref_pkg.sv : vertex reference written from the specification
// =============================================================================

package tb_vertex_ref_pkg;
  import gv_pkg::*;

  localparam int TRACKS = 28;
  localparam int BINS = 64;
  localparam int TRACK_TYPE = 6;
  localparam int FEATS = 16;

  // Expected outputs and the steps that lead to them
  typedef struct {
    bit          usable[TRACKS];
    int          bin[TRACKS];
    int          weight[TRACKS];
    int          region[TRACKS];
    bit          assoc[TRACKS];
    int          bin_sum[BINS];
    int          window_sum[BINS];
    int          offset[BINS];
    int          best_window;
    int          peak;
    bit          exists;
    int          z_pv;
    int          usable_count;
    int          usable_pt;
    int          assoc_count;
    int          assoc_pt;
    int          lead[2];
    int          lead_dz[2];
    track_feat_t feat;
    vertex_sum_t vertex;
  } vertex_result_t;

  // ===========================================================================
  // Field access
  // ===========================================================================

  function automatic int signed_field(input logic [63:0] word, input int msb, input int lsb);
    int width;
    int value;
    width = msb - lsb + 1;
    value = int'((word >> lsb) & ((64'd1 << width) - 1));
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  function automatic int unsigned_field(input logic [63:0] word, input int msb, input int lsb);
    return int'((word >> lsb) & ((64'd1 << (msb - lsb + 1)) - 1));
  endfunction

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int abs_int(input int a);
    return (a < 0) ? -a : a;
  endfunction

  function automatic feat_t entry(input bit valid, input int key);
    feat_t feat;
    feat.valid = valid;
    feat.key   = valid ? 16'(key) : 16'd0;
    return feat;
  endfunction

  // ===========================================================================
  // Evaluation of one event with its own bank's parameters
  // ===========================================================================

  function automatic vertex_result_t evaluate(input aligned_evt_t evt, input track_params_t params);
    /* verilator no_inline_task */
    vertex_result_t        r;
    logic           [63:0] word;
    int                    pt       [TRACKS];
    int                    z0       [TRACKS];
    int                    eta      [TRACKS];
    int                    phi      [TRACKS];
    int                    lane;
    int                    eta_abs;
    int                    best_bin;
    bit                    found;

    // Usable tracks, bins, weights and eta regions
    for (int t = 0; t < TRACKS; t++) begin
      word = evt.tracks[t];
      lane = 8 + t / 7;
      pt[t] = unsigned_field(word, 59, 44);
      eta[t] = signed_field(word, 43, 32);
      phi[t] = unsigned_field(word, 31, 20);
      z0[t] = signed_field(word, 11, 0);
      r.usable[t] = word[63] && (unsigned_field(word, 62, 60) == TRACK_TYPE) &&
        evt.lane_good[lane] && (unsigned_field(word, 14, 12) >= int'(params.min_stubs)) &&
        (unsigned_field(word, 17, 15) <= int'(params.max_chi2));
      r.bin[t] = (z0[t] + 2048) / 64;
      r.weight[t] = min_int(pt[t], int'(params.weight_clip));
      eta_abs = abs_int(eta[t]);
      if (eta_abs < int'(params.eta_bound[0])) r.region[t] = 0;
      else if (eta_abs < int'(params.eta_bound[1])) r.region[t] = 1;
      else if (eta_abs < int'(params.eta_bound[2])) r.region[t] = 2;
      else r.region[t] = 3;
    end

    // Histogram
    foreach (r.bin_sum[b]) r.bin_sum[b] = 0;
    for (int t = 0; t < TRACKS; t++) if (r.usable[t]) r.bin_sum[r.bin[t]] += r.weight[t];

    // Windows, and the heaviest bin of each: the middle first, then the lower
    for (int w = 0; w < BINS; w++) begin
      r.window_sum[w] = r.bin_sum[w];
      best_bin        = w;
      if (w > 0) begin
        r.window_sum[w] += r.bin_sum[w-1];
        if (r.bin_sum[w-1] > r.bin_sum[best_bin]) best_bin = w - 1;
      end
      if (w < BINS - 1) begin
        r.window_sum[w] += r.bin_sum[w+1];
        if (r.bin_sum[w+1] > r.bin_sum[best_bin]) best_bin = w + 1;
      end
      r.offset[w] = best_bin - w;
    end

    // Arg-max, the lowest window on a tie
    r.best_window = 0;
    for (int w = 1; w < BINS; w++) begin
      if (r.window_sum[w] > r.window_sum[r.best_window]) r.best_window = w;
    end
    r.peak   = r.window_sum[r.best_window];
    r.exists = (r.peak > 0);
    r.z_pv   = r.exists ? -2048 + 64 * (r.best_window + r.offset[r.best_window]) + 32 : 0;
    if (!r.exists) r.peak = 0;

    // Association by eta region
    r.usable_count = 0;
    r.usable_pt    = 0;
    r.assoc_count  = 0;
    r.assoc_pt     = 0;
    for (int t = 0; t < TRACKS; t++) begin
      r.assoc[t] = r.exists && r.usable[t] &&
        (abs_int(z0[t] - r.z_pv) <= int'(params.assoc_window[r.region[t]]));
      if (r.usable[t]) begin
        r.usable_count++;
        r.usable_pt += pt[t];
      end
      if (r.assoc[t]) begin
        r.assoc_count++;
        r.assoc_pt += pt[t];
      end
    end

    // Two leading usable tracks, the lower track number on equal pT
    for (int k = 0; k < 2; k++) begin
      r.lead[k] = -1;
      for (int t = 0; t < TRACKS; t++) begin
        found = r.usable[t] && !(k == 1 && t == r.lead[0]);
        if (found && (r.lead[k] < 0 || pt[t] > pt[r.lead[k]])) r.lead[k] = t;
      end
      r.lead_dz[k] = (r.lead[k] >= 0) ? abs_int(z0[r.lead[k]] - r.z_pv) : 0;
    end

    // Features
    r.feat    = '0;
    r.feat[0] = entry(r.exists, r.z_pv + 2048);
    r.feat[1] = entry(r.exists, min_int(r.peak, 65535));
    r.feat[2] = entry(r.exists, r.assoc_count);
    r.feat[3] = entry(r.exists, min_int(r.assoc_pt, 65535));
    r.feat[4] = entry(r.usable_count > 0, r.usable_count);
    r.feat[5] = entry(r.usable_count > 0, min_int(r.usable_pt, 65535));
    for (int k = 0; k < 2; k++) begin
      if (r.lead[k] >= 0) begin
        r.feat[6+4*k]   = entry(1'b1, pt[r.lead[k]]);
        r.feat[6+4*k+1] = entry(1'b1, eta[r.lead[k]] + 2048);
        r.feat[6+4*k+2] = entry(1'b1, phi[r.lead[k]]);
        r.feat[6+4*k+3] = entry(r.exists, r.lead_dz[k]);
      end
    end

    r.vertex.z_pv        = 12'(r.z_pv);
    r.vertex.peak        = 17'(r.peak);
    r.vertex.assoc_count = 5'(r.assoc_count);
    return r;
  endfunction

endpackage
