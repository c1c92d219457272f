// =============================================================================
// gv_link_align.sv : marker rules, lane alignment and aligned read
// =============================================================================

module gv_link_align
  import gv_pkg::*;
  import gv_link_pkg::*;
#(
  parameter bit TRACK_EN = 1'b1
) (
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
  output aligned_evt_t                         o_evt,
  output logic                                 o_marker_drop,
  output logic                                 o_marker_idle,
  output logic                                 o_tag_seq,
  output logic         [LANES-1:0][N_LCNT-1:0] o_lane_inc
);

  // ===========================================================================
  // Marker rules and open events
  // ===========================================================================

  event_mask_t                              alloc_select;
  event_mask_t                              event_open;
  logic        [OPEN_EVENTS-1:0][TAG_W-1:0] event_tag;
  event_mask_t [OPEN_EVENTS-1:0]            event_older;
  event_mask_t                              event_last;
  event_mask_t                              event_read;
  logic                                     read_valid;
  logic        [      TAG_W-1:0]            read_tag;
  logic                                     read_bank;
  logic                                     read_sequence_error;
  logic                                     read_first;

  gv_link_events u_events (
    .i_clk                  (i_clk),
    .i_rst_n                (i_rst_n),
    .i_run_en               (i_run_en),
    .i_evt_marker           (i_evt_marker),
    .i_evt_tag              (i_evt_tag),
    .i_evt_bank             (i_evt_bank),
    .o_open_ready_r         (o_open_ready),
    .o_tag_next_r           (o_tag_next),
    .o_run_first_r          (o_run_first),
    .o_alloc_select_r       (alloc_select),
    .o_event_open_r         (event_open),
    .o_event_tag_r          (event_tag),
    .o_event_older_r        (event_older),
    .o_event_last_r         (event_last),
    .o_event_read_r         (event_read),
    .o_open_r               (o_open),
    .o_open_tag_r           (o_open_tag),
    .o_read_valid_r         (read_valid),
    .o_read_tag_r           (read_tag),
    .o_read_bank_r          (read_bank),
    .o_read_sequence_error_r(read_sequence_error),
    .o_read_first_r         (read_first),
    .o_marker_drop_r        (o_marker_drop),
    .o_marker_idle_r        (o_marker_idle),
    .o_tag_sequence_r       (o_tag_seq)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic        [LANES-1:0]                            lane_good;
  lane_flags_t [LANES-1:0]                            lane_flags;
  logic        [LANES-1:0][OBJ_WORDS-1:0][LANE_W-1:0] lane_words;

  // Track lanes left out of the build have no receiver
  localparam int unsigned RECEIVED_LANES = TRACK_EN ? LANES : TRACK_LANE0;

  for (genvar l = 0; l < RECEIVED_LANES; l++) begin : g_lane
    gv_lane_rx #(
      .LANE(l)
    ) u_lane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run_en      (i_run_en),
      .i_valid       (i_lane_valid[l]),
      .i_start       (i_lane_start[l]),
      .i_data        (i_lane_data[l]),
      .i_marker      (i_evt_marker),
      .i_open_ready  (o_open_ready),
      .i_alloc_select(alloc_select),
      .i_event_open  (event_open),
      .i_event_tag   (event_tag),
      .i_event_older (event_older),
      .i_event_last  (event_last),
      .i_event_read  (event_read),
      .o_good        (lane_good[l]),
      .o_flags       (lane_flags[l]),
      .o_words       (lane_words[l]),
      .o_increment   (o_lane_inc[l])
    );
  end

  for (genvar l = RECEIVED_LANES; l < LANES; l++) begin : g_lane_off
    assign lane_good[l]  = 1'b0;
    assign lane_flags[l] = '0;
    assign lane_words[l] = '0;
    assign o_lane_inc[l] = '0;

    logic unused_lane;
    assign unused_lane = ^{i_lane_data[l], i_lane_valid[l], i_lane_start[l]};
  end

  // ===========================================================================
  // Aligned read
  // ===========================================================================

  always_comb begin
    o_evt.info.valid      = read_valid;
    o_evt.info.tag        = read_tag;
    o_evt.info.bank       = read_bank;
    o_evt.info.seq_err    = read_sequence_error;
    o_evt.info.run_first  = read_first;
    o_evt.info.lane_flags = lane_flags;
    o_evt.info.vertex     = '0;
    o_evt.lane_good       = lane_good;
    for (int l = 0; l < OBJ_LANES; l++) begin
      for (int w = 0; w < OBJ_WORDS; w++) begin
        o_evt.words[OBJ_WORDS*l+w] = lane_words[l][w];
      end
    end
    for (int l = 0; l < TRACK_LANES; l++) begin
      for (int w = 0; w < OBJ_WORDS; w++) begin
        o_evt.tracks[OBJ_WORDS*l+w] = lane_words[TRACK_LANE0+l][w];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Flags only on a lane that is not good, and words only on a good lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane_assert
    a_flags_not_good :
    assert property (!(lane_good[l] && (lane_flags[l] != '0)));

    a_words_good :
    assert property (!lane_good[l] |-> lane_words[l] == '0);

    a_read_lane :
    assert property (!read_valid |-> !lane_good[l] && (lane_flags[l] == '0));
  end

  // A received lane is good or flagged at every read
  for (genvar l = 0; l < RECEIVED_LANES; l++) begin : g_verdict_assert
    a_read_verdict :
    assert property (read_valid |-> lane_good[l] || (lane_flags[l] != '0));
  end
`endif

endmodule
