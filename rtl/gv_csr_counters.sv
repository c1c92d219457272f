// =============================================================================
// gv_csr_counters.sv : event, accept, marker and lane error counters
// =============================================================================

module gv_csr_counters
  import gv_pkg::*;
  import gv_csr_pkg::*;
#(
  parameter  bit          TRACK_EN  = 1'b1,
  parameter  int unsigned OBJ_LANES = OBJ_LANES_STD,
  localparam int unsigned LANES     = lane_count(OBJ_LANES)
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_clr,
  input  logic                             i_open,
  input  logic                             i_accept,
  input  logic                             i_marker_drop,
  input  logic                             i_marker_idle,
  input  logic                             i_tag_seq,
  input  logic [    LANES-1:0][N_LCNT-1:0] i_lane_inc,
  input  logic [  INDEX_W-1:0]             i_rd_index,
  input  logic [LANE_ID_W-1:0]             i_rd_lane,
  output logic [   WORD_W-1:0]             o_events,
  output logic [   WORD_W-1:0]             o_accepts,
  output logic [   WORD_W-1:0]             o_marker_rdata,
  output logic [   WORD_W-1:0]             o_lane_rdata
);

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Lanes with counters. Without track lanes, lanes 8 to 11 hold no counter
  // and read zero, and the lanes above them take the rows below.
  localparam int unsigned RX_LANES = TRACK_EN ? LANES : LANES - TRACK_LANES;

  function automatic bit lane_counted(input int unsigned lane);
    return TRACK_EN || (lane < TRACK_LANE0) || (lane >= TRACK_LANE0 + TRACK_LANES);
  endfunction

  function automatic int unsigned counter_row(input int unsigned lane);
    return (TRACK_EN || (lane < TRACK_LANE0)) ? lane : lane - TRACK_LANES;
  endfunction

  // Marker counters, in address order
  localparam int unsigned MCNT_DROP = 0;
  localparam int unsigned MCNT_IDLE = 1;
  localparam int unsigned MCNT_TAG_SEQ = 2;
  localparam int unsigned N_MCNT = 3;

  logic [  WORD_W-1:0]                         events_r;
  logic [  WORD_W-1:0]                         accepts_r;
  logic [  N_MCNT-1:0][WORD_W-1:0]             marker_cnt_r;
  logic [RX_LANES-1:0][N_LCNT-1:0][WORD_W-1:0] lane_cnt_r;
  logic [  N_MCNT-1:0]                         marker_inc;

  assign marker_inc[MCNT_DROP]    = i_marker_drop;
  assign marker_inc[MCNT_IDLE]    = i_marker_idle;
  assign marker_inc[MCNT_TAG_SEQ] = i_tag_seq;

  // Saturating increment
  function automatic logic [WORD_W-1:0] sat_inc(input logic [WORD_W-1:0] value, input logic inc);
    return (inc && !(&value)) ? value + WORD_W'(1) : value;
  endfunction

  // Clear wins over an increment at the same edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      events_r     <= '0;
      accepts_r    <= '0;
      marker_cnt_r <= '0;
      lane_cnt_r   <= '0;
    end else begin
      events_r  <= events_r + WORD_W'(i_open);
      accepts_r <= accepts_r + WORD_W'(i_accept);
      for (int c = 0; c < N_MCNT; c++) begin
        marker_cnt_r[c] <= sat_inc(marker_cnt_r[c], marker_inc[c]);
      end
      for (int l = 0; l < LANES; l++) begin
        if (lane_counted(l)) begin
          for (int c = 0; c < N_LCNT; c++) begin
            lane_cnt_r[counter_row(l)][c] <=
              sat_inc(lane_cnt_r[counter_row(l)][c], i_lane_inc[l][c]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read selection
  // ===========================================================================

  logic [    N_LCNT-1:0][WORD_W-1:0] lane_row;
  logic [LCNT_SEL_W-1:0]             lane_counter;

  always_comb begin
    o_marker_rdata = '0;
    for (int c = 0; c < N_MCNT; c++) begin
      if (i_rd_index == IDX_MARKER_DROP + INDEX_W'(c)) o_marker_rdata = marker_cnt_r[c];
    end
  end

  assign lane_counter = i_rd_index[LCNT_SEL_W-1:0];

  always_comb begin
    lane_row = '0;
    for (int l = 0; l < LANES; l++) begin
      if (lane_counted(l) && (i_rd_lane == LANE_ID_W'(l))) lane_row = lane_cnt_r[counter_row(l)];
    end
  end

  assign o_lane_rdata = (32'(lane_counter) < N_LCNT) ? lane_row[lane_counter] : '0;

  assign o_events     = events_r;
  assign o_accepts    = accepts_r;

  if (!TRACK_EN) begin : g_no_track
    logic unused_track_inc;
    assign unused_track_inc = ^i_lane_inc[TRACK_LANE0+TRACK_LANES-1:TRACK_LANE0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_clear_to_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clr |=> (events_r == '0) && (accepts_r == '0) && (marker_cnt_r == '0) && (lane_cnt_r == '0));

  for (genvar c = 0; c < N_MCNT; c++) begin : g_marker_check
    a_marker_held_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&marker_cnt_r[c]) && !i_clr |=> (&marker_cnt_r[c]));
  end

  for (genvar l = 0; l < RX_LANES; l++) begin : g_lane_check
    for (genvar c = 0; c < N_LCNT; c++) begin : g_counter
      a_lane_held_full :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (&lane_cnt_r[l][c]) && !i_clr |=> (&lane_cnt_r[l][c]));
    end
  end
`endif

endmodule
