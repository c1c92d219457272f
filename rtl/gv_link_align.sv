// =============================================================================
// gv_link_align.sv : marker rules, lane alignment and aligned read
// =============================================================================

module gv_link_align
  import gv_pkg::*;
  import gv_link_pkg::*;
#(
  parameter  int unsigned OBJ_LANES = OBJ_LANES_STD,
  parameter  bit          TRACK_EN  = 1'b1,
  localparam int unsigned LANES     = lane_count(OBJ_LANES)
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

  localparam int unsigned WORDS = lane_words(OBJ_LANES);
  localparam int unsigned SLOTS = slot_count(OBJ_LANES);
  localparam int unsigned OFF_LANE_END = TRACK_EN ? TRACK_LANE0 : TRACK_LANE0 + TRACK_LANES;
  localparam int unsigned RECEIVERS = LANES - (OFF_LANE_END - TRACK_LANE0);

  // Receiver r serves lane r, except in a build without track lanes, where the
  // receivers from 8 on serve lanes 12 to 15
  function automatic int unsigned receiver_lane(input int unsigned r);
    return (TRACK_EN || r < TRACK_LANE0) ? r : r + TRACK_LANES;
  endfunction

  logic        [LANES-1:0]                        lane_good;
  lane_flags_t [LANES-1:0]                        lane_flags;
  logic        [LANES-1:0][WORDS-1:0][LANE_W-1:0] lane_word;

  for (genvar r = 0; r < RECEIVERS; r++) begin : g_lane
    localparam int unsigned LANE = receiver_lane(r);
    localparam frame_e FORMAT = lane_format(OBJ_LANES, LANE);
    localparam int unsigned RX_WORDS = stored_words(FORMAT);

    gv_lane_rx #(
      .LANE  (LANE),
      .FORMAT(FORMAT)
    ) u_lane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run_en      (i_run_en),
      .i_valid       (i_lane_valid[LANE]),
      .i_start       (i_lane_start[LANE]),
      .i_data        (i_lane_data[LANE]),
      .i_marker      (i_evt_marker),
      .i_open_ready  (o_open_ready),
      .i_alloc_select(alloc_select),
      .i_event_open  (event_open),
      .i_event_tag   (event_tag),
      .i_event_older (event_older),
      .i_event_last  (event_last),
      .i_event_read  (event_read),
      .o_good        (lane_good[LANE]),
      .o_flags       (lane_flags[LANE]),
      .o_words       (lane_word[LANE][RX_WORDS-1:0]),
      .o_increment   (o_lane_inc[LANE])
    );

    // A track lane of the dense build has one word less than the object lanes
    for (genvar w = RX_WORDS; w < WORDS; w++) begin : g_word_off
      assign lane_word[LANE][w] = '0;
    end
  end

  for (genvar l = TRACK_LANE0; l < OFF_LANE_END; l++) begin : g_lane_off
    assign lane_good[l]  = 1'b0;
    assign lane_flags[l] = '0;
    assign lane_word[l]  = '0;
    assign o_lane_inc[l] = '0;

    logic unused_lane;
    assign unused_lane = ^{i_lane_data[l], i_lane_valid[l], i_lane_start[l]};
  end

  // ===========================================================================
  // Aligned read
  // ===========================================================================

  // Object lane k word w is slot WORDS * k + w. Lanes, flags and slots that
  // the build does not have read zero.
  always_comb begin
    o_evt                            = '0;
    o_evt.info.valid                 = read_valid;
    o_evt.info.tag                   = read_tag;
    o_evt.info.bank                  = read_bank;
    o_evt.info.seq_err               = read_sequence_error;
    o_evt.info.run_first             = read_first;
    o_evt.info.lane_flags[LANES-1:0] = lane_flags;
    o_evt.lane_good[LANES-1:0]       = lane_good;
    for (int k = 0; k < OBJ_LANES; k++) begin
      for (int w = 0; w < WORDS; w++) begin
        o_evt.words[WORDS*k+w] = lane_word[obj_lane_port(k)][w];
      end
    end
    for (int l = 0; l < TRACK_LANES; l++) begin
      for (int w = 0; w < OBJ_WORDS; w++) begin
        o_evt.tracks[OBJ_WORDS*l+w] = lane_word[TRACK_LANE0+l][w];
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
    assert property (!lane_good[l] |-> lane_word[l] == '0);

    a_read_lane :
    assert property (!read_valid |-> !lane_good[l] && (lane_flags[l] == '0));
  end

  // A received lane is good or flagged at every read
  for (genvar r = 0; r < RECEIVERS; r++) begin : g_verdict_assert
    localparam int unsigned LANE = receiver_lane(r);

    a_read_verdict :
    assert property (read_valid |-> lane_good[LANE] || (lane_flags[LANE] != '0));
  end

  // Nothing outside the build
  if (SLOTS < SLOTS_MAX) begin : g_slots_off_assert
    a_slots_off :
    assert property (o_evt.words[SLOTS_MAX-1:SLOTS] == '0);
  end

  if (LANES < LANES_MAX) begin : g_lanes_off_assert
    a_lanes_off :
    assert property ((o_evt.lane_good[LANES_MAX-1:LANES] == '0) &&
      (o_evt.info.lane_flags[LANES_MAX-1:LANES] == '0));
  end
`endif

endmodule
