// =============================================================================
// gv_vertex_pkg.sv : types shared by the vertex units
// =============================================================================

package gv_vertex_pkg;
  import gv_pkg::*;

  localparam int unsigned REGION_W = $clog2(ETA_REGIONS);
  localparam int unsigned TRACK_IDX_W = $clog2(N_TRACKS);
  localparam int unsigned TRACK_PT_W = 16;

  // Histogram input of one track, the weight zero when the track is not usable
  typedef struct packed {
    logic [Z_BIN_W-1:0]        bin;
    logic [TRACK_WEIGHT_W-1:0] weight;
  } track_hist_t;

  // Track fields held from the selection to the feature register
  typedef struct packed {
    logic                   usable;
    logic [REGION_W-1:0]    region;
    logic [TRACK_PT_W-1:0]  pt;
    logic [11:0]            eta;
    logic [11:0]            phi;
    logic signed [Z0_W-1:0] z0;
  } track_held_t;

  // Window of three bins with its sum, offset and heaviest bin
  typedef struct packed {
    logic [WINDOW_SUM_W-1:0] sum;
    logic [Z_BIN_W-1:0]      window;
    logic signed [1:0]       offset;
    logic [Z_BIN_W-1:0]      vertex_bin;
  } window_t;

  // A track ranked by usable and pT, and the two leading tracks of a group
  typedef struct packed {
    logic                   usable;
    logic [TRACK_PT_W-1:0]  pt;
    logic [TRACK_IDX_W-1:0] index;
  } lead_cand_t;

  typedef struct packed {
    lead_cand_t first;
    lead_cand_t second;
  } lead_pair_t;

  // A leading track as it enters the features
  typedef struct packed {
    logic                   valid;
    logic [TRACK_PT_W-1:0]  pt;
    logic [11:0]            eta;
    logic [11:0]            phi;
    logic signed [Z0_W-1:0] z0;
  } lead_track_t;

endpackage
