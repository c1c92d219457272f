// =============================================================================
// gv_link_align_formal.sv : proof harness of the lane frame stores
// =============================================================================

module gv_link_align_formal
  import gv_pkg::*;
  import gv_link_pkg::*;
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

  localparam int unsigned LANES = lane_count(OBJ_LANES_STD);
  localparam int unsigned SLOT_W = $clog2(FRAME_SLOTS);
  localparam int unsigned EVENT_W = $clog2(OPEN_EVENTS);
  localparam int unsigned AGE_W = 5;

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  // Lane 0 carries any traffic and the other lanes are idle. A lane reads only
  // the shared event entries, which no lane drives, so lane 0 stands for every
  // lane. Markers, RUN_EN and reset are free, and the unit itself drops
  // markers closer than eight clocks.
  logic                                 open_ready;
  logic         [TAG_W-1:0]             tag_next;
  logic                                 run_first;
  logic                                 open;
  logic         [TAG_W-1:0]             open_tag;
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
    .o_open_ready (open_ready),
    .o_tag_next   (tag_next),
    .o_run_first  (run_first),
    .o_open       (open),
    .o_open_tag   (open_tag),
    .o_evt        (evt),
    .o_marker_drop(marker_drop),
    .o_marker_idle(marker_idle),
    .o_tag_seq    (tag_seq),
    .o_lane_inc   (lane_inc)
  );

  // ===========================================================================
  // Unit state
  // ===========================================================================

  logic [    EVENT_W-1:0]            write_pointer;
  logic [    EVENT_W-1:0]            newest;
  logic [    EVENT_W-1:0]            behind           [OPEN_EVENTS];
  logic [OPEN_EVENTS-1:0]            event_valid;
  logic [OPEN_EVENTS-1:0][AGE_W-1:0] event_age;

  logic                              start_word;
  logic                              busy;
  logic [            2:0]            word_count;
  logic [OPEN_EVENTS-1:0]            early;
  logic [OPEN_EVENTS-1:0]            held;
  logic [OPEN_EVENTS-1:0]            verdict_hold_set;
  logic                              verdict_valid;
  logic                              verdict_hold;

  always_comb begin
    write_pointer = '0;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      if (u_dut.u_events.o_alloc_select_r[k]) write_pointer = EVENT_W'(k);
    end
    newest = write_pointer - EVENT_W'(1);
    event_valid = u_dut.u_events.event_valid_r;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      behind[k] = EVENT_W'(k + 1);
      event_age[k] = AGE_W'(u_dut.u_events.event_age_r[k]);
    end

    start_word       = u_dut.g_lane[0].u_lane.start_word;
    busy             = u_dut.g_lane[0].u_lane.busy_r;
    word_count       = 3'(u_dut.g_lane[0].u_lane.word_count_r);
    early            = u_dut.g_lane[0].u_lane.early_r;
    held             = u_dut.g_lane[0].u_lane.held_r;
    verdict_hold_set = u_dut.g_lane[0].u_lane.verdict_hold_set_r;
    verdict_valid    = u_dut.g_lane[0].u_lane.verdict_valid_r;
    verdict_hold     = u_dut.g_lane[0].u_lane.verdict_hold_r;
  end

  // ===========================================================================
  // Slot bookkeeping of lane 0
  // ===========================================================================

  logic [FRAME_SLOTS-1:0]                  slot_fill;
  logic [FRAME_SLOTS-1:0]                  slot_held;
  logic [FRAME_SLOTS-1:0]                  slot_done;
  logic [FRAME_SLOTS-1:0]                  slot_current;
  logic [FRAME_SLOTS-1:0]                  slot_verdict;
  logic [FRAME_SLOTS-1:0]                  slot_free;
  logic [FRAME_SLOTS-1:0][OPEN_EVENTS-1:0] slot_refs;
  logic [FRAME_SLOTS-1:0]                  done_expected_r;

  always_comb begin
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      slot_fill[f] = u_dut.g_lane[0].u_lane.slot_state_r[f] == SLOT_FILL;
      slot_held[f] = u_dut.g_lane[0].u_lane.slot_state_r[f] == SLOT_HELD;
      slot_done[f] = u_dut.g_lane[0].u_lane.slot_state_r[f] == SLOT_DONE;
      slot_current[f] = busy && (u_dut.g_lane[0].u_lane.fill_slot_r == SLOT_W'(f));
      slot_verdict[f] = verdict_valid && (u_dut.g_lane[0].u_lane.verdict_slot_r == SLOT_W'(f));
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        slot_refs[f][k] = held[k] && (u_dut.g_lane[0].u_lane.held_slot_r[k] == SLOT_W'(f));
      end
    end
    slot_free = u_dut.g_lane[0].u_lane.slot_free;
  end

  // A released slot is done for exactly one edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_expected_r <= '0;
    end else begin
      done_expected_r <= u_dut.g_lane[0].u_lane.release_slot & ~(
          {FRAME_SLOTS{start_word}} &
          (FRAME_SLOTS'(1) << u_dut.g_lane[0].u_lane.new_slot));
    end
  end

  // ===========================================================================
  // Slot properties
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
      if (start_word && !busy) begin
        assert (slot_free[u_dut.g_lane[0].u_lane.new_slot]);
      end

      // A held frame never outlives its event
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        if (held[k]) assert (u_dut.u_events.o_event_open_r[k] || u_dut.u_events.o_event_read_r[k]);
      end
    end
  end

  // ===========================================================================
  // Store bound
  // ===========================================================================

  // A start word with no frame in progress finds at most three slots taken.
  // The cover task reaches three.
  always_comb begin
    if (!first_r && i_rst_n) begin
`ifdef GV_STORE_COVER
      cover (start_word && !busy && $countones(slot_free) == 1);
`else
      if (start_word && !busy) assert ($countones(slot_free) >= 1);
`endif
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // Events sit in the ring from the oldest to the newest at least eight clocks
  // apart. A taken slot belongs to a held frame (age 10 or more), to a verdict
  // that will hold it (age 9 or more), or to the read of the last edge, after
  // which no event is older than 18. Three events at most fit those ages.
  always_comb begin
    if (!first_r && i_rst_n) begin
      // Age windows of an entry
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        if (event_valid[k]) assert (event_age[k] >= AGE_W'(1) && event_age[k] <= AGE_W'(READ_AT));
        assert (u_dut.u_events.o_event_open_r[k] == (event_valid[k] && event_age[k] <= AGE_W'(READ_AT - 1)));
        assert (u_dut.u_events.o_event_last_r[k] == (event_valid[k] && event_age[k] == AGE_W'(READ_AT - 1)));
        assert (u_dut.u_events.o_event_read_r[k] == (event_valid[k] && event_age[k] == AGE_W'(READ_AT)));
      end

      // Ring order and spacing
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        if (event_valid[k] && behind[k] != write_pointer) begin
          assert (event_valid[behind[k]]);
          assert (event_age[k] >= event_age[behind[k]] + AGE_W'(MARKER_SPACING));
        end
      end
      if (event_valid[newest] && event_age[newest] < AGE_W'(MARKER_SPACING)) begin
        assert (AGE_W'(u_dut.u_events.gap_r) == AGE_W'(MARKER_SPACING) - event_age[newest]);
      end else begin
        assert (u_dut.u_events.gap_r == '0);
      end

      // Registered spacing qualifier and the one-hot entry pointer
      assert (u_dut.u_events.o_open_ready_r == (u_dut.u_events.gap_r == '0));
      assert ($countones(u_dut.u_events.o_alloc_select_r) == 1);

      // Age order
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        assert (!u_dut.u_events.o_event_older_r[k][k]);
        for (int j = 0; j < OPEN_EVENTS; j++) begin
          if (j != k && event_valid[j] && event_valid[k]) begin
            assert (u_dut.u_events.o_event_older_r[j][k] == (event_age[j] > event_age[k]));
          end
        end
      end

      // Frame in progress
      assert (busy == (word_count != '0));
      assert (!(verdict_valid && busy));

      // A frame that started within an event's life is younger than the event
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        if (busy && event_valid[k] && !early[k])
          assert (event_age[k] >= AGE_W'(word_count) + AGE_W'(1));
      end

      // A verdict that holds names one event, which holds no frame yet
      assert ($countones(verdict_hold_set) <= 1);
      assert ((verdict_hold_set != '0) == (verdict_valid && verdict_hold));
      assert ((verdict_hold_set & held) == '0);
      assert (u_dut.g_lane[0].u_lane.verdict_read_hold_r == ((verdict_hold_set & u_dut.u_events.o_event_read_r) != '0));

      // Ages of the events that hold a frame or are about to
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        if (verdict_hold_set[k]) assert (event_valid[k] && event_age[k] >= AGE_W'(FRAME_WORDS + 1));
        if (held[k]) assert (event_valid[k] && event_age[k] >= AGE_W'(FRAME_WORDS + 2));
      end

      // A done slot follows the read of the last edge
      assert ($countones(slot_done) <= 1);
      if (slot_done != '0) begin
        for (int k = 0; k < OPEN_EVENTS; k++) begin
          if (event_valid[k]) assert (event_age[k] <= AGE_W'(READ_AT + 1 - MARKER_SPACING));
        end
      end
    end
  end

endmodule
