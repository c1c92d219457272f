// =============================================================================
// gv_link_align.sv : marker rules, lane alignment and aligned read
// =============================================================================

module gv_link_align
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
  output logic                                 o_open_ready,
  output logic         [TAG_W-1:0]             o_tag_next,
  output logic                                 o_run_first,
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

  // ===========================================================================
  // Marker rules and open events
  // ===========================================================================

  logic [OPEN_EVENTS-1:0]                  alloc_sel;
  logic [OPEN_EVENTS-1:0]                  ev_open;
  logic [OPEN_EVENTS-1:0][      TAG_W-1:0] ev_tag;
  logic [OPEN_EVENTS-1:0][OPEN_EVENTS-1:0] ev_older;
  logic [OPEN_EVENTS-1:0]                  ev_last;
  logic [OPEN_EVENTS-1:0]                  ev_read;
  logic                                    open_ready;
  logic                                    rd_valid;
  logic [      TAG_W-1:0]                  rd_tag;
  logic                                    rd_bank;
  logic                                    rd_seq_err;
  logic                                    rd_first;

  gv_link_events u_events (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_run_en     (i_run_en),
    .i_evt_marker (i_evt_marker),
    .i_evt_tag    (i_evt_tag),
    .i_evt_bank   (i_evt_bank),
    .o_open_ready (open_ready),
    .o_tag_next   (o_tag_next),
    .o_run_first  (o_run_first),
    .o_alloc_sel  (alloc_sel),
    .o_ev_open    (ev_open),
    .o_ev_tag     (ev_tag),
    .o_ev_older   (ev_older),
    .o_ev_last    (ev_last),
    .o_ev_read    (ev_read),
    .o_open       (o_open),
    .o_open_tag   (o_open_tag),
    .o_open_seq_ok(o_open_seq_ok),
    .o_open_first (o_open_first),
    .o_rd_valid   (rd_valid),
    .o_rd_tag     (rd_tag),
    .o_rd_bank    (rd_bank),
    .o_rd_seq_err (rd_seq_err),
    .o_rd_first   (rd_first),
    .o_marker_drop(o_marker_drop),
    .o_marker_idle(o_marker_idle),
    .o_tag_seq    (o_tag_seq)
  );

  assign o_open_ready = open_ready;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic        [LANES-1:0]                            lane_good;
  lane_flags_t [LANES-1:0]                            lane_flags;
  logic        [LANES-1:0][OBJ_WORDS-1:0][LANE_W-1:0] lane_words;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    gv_lane_rx #(
      .LANE(l)
    ) u_lane (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run_en    (i_run_en),
      .i_valid     (i_lane_valid[l]),
      .i_start     (i_lane_start[l]),
      .i_data      (i_lane_data[l]),
      .i_marker    (i_evt_marker),
      .i_open_ready(open_ready),
      .i_alloc_sel (alloc_sel),
      .i_ev_open   (ev_open),
      .i_ev_tag    (ev_tag),
      .i_ev_older  (ev_older),
      .i_ev_last   (ev_last),
      .i_ev_read   (ev_read),
      .o_good      (lane_good[l]),
      .o_flags     (lane_flags[l]),
      .o_words     (lane_words[l]),
      .o_inc       (o_lane_inc[l])
    );
  end

  // ===========================================================================
  // Aligned read
  // ===========================================================================

  always_comb begin
    o_evt.info.valid      = rd_valid;
    o_evt.info.tag        = rd_tag;
    o_evt.info.bank       = rd_bank;
    o_evt.info.seq_err    = rd_seq_err;
    o_evt.info.run_first  = rd_first;
    o_evt.info.lane_flags = lane_flags;
    o_evt.lane_good       = lane_good;
    for (int l = 0; l < LANES; l++) begin
      for (int w = 0; w < OBJ_WORDS; w++) begin
        o_evt.words[OBJ_WORDS*l+w] = lane_words[l][w];
      end
    end
  end

endmodule
