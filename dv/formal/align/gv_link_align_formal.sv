// =============================================================================
// gv_link_align_formal.sv : proof harness of the lane frame stores
// =============================================================================

module gv_link_align_formal
  import gv_pkg::*;
(
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_run_en,
  input logic              i_evt_marker,
  input logic [ TAG_W-1:0] i_evt_tag,
  input logic [LANE_W-1:0] i_lane_data,
  input logic              i_lane_valid,
  input logic              i_lane_start
);

  localparam int unsigned SLOT_W = $clog2(FRAME_SLOTS);

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  // Lane 0 carries any traffic and the other lanes are idle. Markers are free,
  // and the unit itself drops those closer than eight clocks.
  logic                                 marker_open;
  logic                                 open;
  logic         [TAG_W-1:0]             open_tag;
  logic                                 open_seq_ok;
  logic                                 open_first;
  aligned_evt_t                         evt;
  logic                                 marker_drop;
  logic                                 marker_idle;
  logic                                 tag_seq;
  logic         [LANES-1:0][N_LCNT-1:0] lane_inc;

  gv_link_align u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_run_en     (i_run_en),
    .i_evt_marker (i_evt_marker),
    .i_evt_tag    (i_evt_tag),
    .i_evt_bank   (1'b0),
    .i_lane_data  ({{(LANES - 1) * LANE_W{1'b0}}, i_lane_data}),
    .i_lane_valid ({{(LANES - 1) {1'b0}}, i_lane_valid}),
    .i_lane_start ({{(LANES - 1) {1'b0}}, i_lane_start}),
    .o_marker_open(marker_open),
    .o_open       (open),
    .o_open_tag   (open_tag),
    .o_open_seq_ok(open_seq_ok),
    .o_open_first (open_first),
    .o_evt        (evt),
    .o_marker_drop(marker_drop),
    .o_marker_idle(marker_idle),
    .o_tag_seq    (tag_seq),
    .o_lane_inc   (lane_inc)
  );

  // ===========================================================================
  // Slot bookkeeping of lane 0
  // ===========================================================================

  logic [FRAME_SLOTS-1:0]                  slot_fill;
  logic [FRAME_SLOTS-1:0]                  slot_held;
  logic [FRAME_SLOTS-1:0]                  slot_done;
  logic [FRAME_SLOTS-1:0]                  slot_current;
  logic [FRAME_SLOTS-1:0]                  slot_verdict;
  logic [FRAME_SLOTS-1:0][OPEN_EVENTS-1:0] slot_refs;
  logic [FRAME_SLOTS-1:0]                  done_expected_r;

  always_comb begin
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      slot_fill[f] = u_dut.g_lane[0].u_lane.slot_state_r[f] == 2'd1;
      slot_held[f] = u_dut.g_lane[0].u_lane.slot_state_r[f] == 2'd2;
      slot_done[f] = u_dut.g_lane[0].u_lane.slot_state_r[f] == 2'd3;
      slot_current[f] = u_dut.g_lane[0].u_lane.reuse_slot &&
          (u_dut.g_lane[0].u_lane.cur_slot_r == SLOT_W'(f));
      slot_verdict[f] = u_dut.g_lane[0].u_lane.vd_valid_r &&
          (u_dut.g_lane[0].u_lane.vd_slot_r == SLOT_W'(f));
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        slot_refs[f][k] = u_dut.g_lane[0].u_lane.held_r[k] &&
            (u_dut.g_lane[0].u_lane.held_slot_r[k] == SLOT_W'(f));
      end
    end
  end

  // A released slot is done for exactly one edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_expected_r <= '0;
    end else begin
      done_expected_r <= u_dut.g_lane[0].u_lane.release_slot & ~(
          {FRAME_SLOTS{u_dut.g_lane[0].u_lane.new_stored}} &
          (FRAME_SLOTS'(1) << u_dut.g_lane[0].u_lane.new_slot));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (first_r) assume (!i_rst_n);

    if (!first_r && i_rst_n) begin
      // The frame in progress and the frame awaiting its verdict fill two
      // different slots, and no other slot is filling
      assert (slot_fill == (slot_current | slot_verdict));
      assert (!((slot_current & slot_verdict) != '0));

      // A held slot belongs to exactly one event, and every event's frame is held
      for (int f = 0; f < FRAME_SLOTS; f++) begin
        assert (slot_held[f] == (slot_refs[f] != '0));
        assert ($countones(slot_refs[f]) <= 1);
      end

      // A done slot was released at the last edge, and nothing else is taken
      assert (slot_done == done_expected_r);

      // A new frame takes a free slot or the slot of the frame it truncates
      if (u_dut.g_lane[0].u_lane.new_stored && !u_dut.g_lane[0].u_lane.reuse_slot) begin
        assert (u_dut.g_lane[0].u_lane.slot_free[u_dut.g_lane[0].u_lane.new_slot]);
      end

      // A held frame never outlives its event
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        if (u_dut.g_lane[0].u_lane.held_r[k]) assert (u_dut.ev_open_r[k] || u_dut.ev_read_r[k]);
      end
    end
  end

  // The full-store rule: a start word that finds all four slots taken. The
  // proof shows it unreachable, and the cover task searches for a trace.
  always_comb begin
    if (!first_r && i_rst_n) begin
`ifdef GV_FULL_STORE_COVER
      cover (u_dut.g_lane[0].u_lane.no_room);
`else
      assert (!u_dut.g_lane[0].u_lane.no_room);
`endif
    end
  end

endmodule
