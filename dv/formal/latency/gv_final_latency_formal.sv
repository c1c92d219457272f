// =============================================================================
// gv_final_latency_formal.sv : proof harness of the latency line
// =============================================================================

module gv_final_latency_formal
  import gv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_event,
  input logic i_symbol,
  input logic i_track,
  input logic i_quiet
);

  localparam int unsigned WAIT_MAX = LATENCY_MAX - FINAL_AT;
  localparam int unsigned LINE_HOLD = (WAIT_MAX + MARKER_SPACING - 1) / MARKER_SPACING + 1;
  localparam int unsigned LINE_DEPTH = 1 << $clog2(LINE_HOLD);
  localparam int unsigned GAP_W = $clog2(MARKER_SPACING);

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  // LATENCY is a run constant, held here for the whole trace. An event is
  // sampled by the unit at its edge T+57, at least eight clocks after the one
  // before, so its decision is due LATENCY - 57 edges later.
  logic      [LATENCY_W-1:0] latency_r;
  logic      [    GAP_W-1:0] gap_r;
  logic                      push;
  evt_info_t                 info;

  always_ff @(posedge i_clk) begin
    latency_r <= latency_r;
  end

  assign push = i_event && (gap_r == '0) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else begin
      gap_r <= push ? GAP_W'(MARKER_SPACING - 1) : (gap_r != '0) ? gap_r - 1'b1 : gap_r;
    end
  end

  always_comb begin
    info       = '0;
    info.valid = push;
    info.tag   = TAG_W'(i_symbol);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  // The accept of each event is cut to a free value in the proof script, so
  // the line is proved for any decision. The menu, prescale and rule inputs
  // are tied off.
  logic                          dec_valid;
  logic                          dec_accept;
  logic          [    TAG_W-1:0] dec_tag;
  logic                          rec_valid;
  decision_rec_t                 rec;
  logic          [EVT_NUM_W-1:0] rec_number;
  logic                          busy;

  gv_final u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_latency    (latency_r),
    .i_veto_mask  ('0),
    .i_accept_mask('0),
    .i_rule       ('0),
    .i_prescale   ('0),
    .i_open       (1'b0),
    .i_info       (info),
    .i_scores     ('0),
    .i_raw        ('0),
    .o_dec_valid  (dec_valid),
    .o_dec_accept (dec_accept),
    .o_dec_tag    (dec_tag),
    .o_rec_valid  (rec_valid),
    .o_rec        (rec),
    .o_rec_number (rec_number),
    .o_busy       (busy)
  );

  // ===========================================================================
  // Tracked edges
  // ===========================================================================

  // Two free choices are followed to their due edges: one event, with its tag
  // and the accept cut for it, and one edge at which no event was sampled.
  // Either can be any edge of the trace, so the decision of every event
  // leaves at its due edge and no decision leaves at any other.
  localparam int unsigned SLOT_W = $clog2(LINE_DEPTH);
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned SUM_W = LATENCY_W + 2;
  localparam int unsigned SPACING_W = $clog2(MARKER_SPACING);

  logic [LATENCY_W-1:0] wait_edges;
  logic                 tracked_r;
  logic [    TAG_W-1:0] tracked_tag_r;
  logic                 tracked_accept_r;
  logic [LATENCY_W-1:0] tracked_wait_r;
  logic [   SLOT_W-1:0] tracked_slot_r;
  logic                 quiet_r;
  logic [LATENCY_W-1:0] quiet_wait_r;

  assign wait_edges = latency_r - LATENCY_W'(FINAL_AT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
    end else begin
      if (push && i_track && !tracked_r) begin
        tracked_r        <= 1'b1;
        tracked_tag_r    <= info.tag;
        tracked_accept_r <= u_dut.accept;
        tracked_wait_r   <= wait_edges;
        tracked_slot_r   <= u_dut.line_wr_r;
      end else if (tracked_r) begin
        if (tracked_wait_r == '0) tracked_r <= 1'b0;
        tracked_wait_r <= tracked_wait_r - 1'b1;
      end
    end
  end

  // A reset edge samples no event, and may be chosen too
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !quiet_r) begin
      quiet_r      <= i_quiet && !push;
      quiet_wait_r <= wait_edges;
    end else begin
      if (quiet_wait_r == '0) quiet_r <= 1'b0;
      quiet_wait_r <= quiet_wait_r - 1'b1;
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // Each entry's edges left to its due edge, the entries written after it
  // and whether it is held
  logic [LINE_DEPTH-1:0][LATENCY_W-1:0] remaining;
  logic [LINE_DEPTH-1:0][   SLOT_W-1:0] newer;
  logic [LINE_DEPTH-1:0]                in_line;

  always_comb begin
    for (int j = 0; j < LINE_DEPTH; j++) begin
      remaining[j] = u_dut.line_due_r[j] - u_dut.now_r;
      newer[j]     = u_dut.line_wr_r - 1'b1 - SLOT_W'(j);
      in_line[j]   = COUNT_W'(newer[j]) < u_dut.line_count_r;
    end
  end

  // Every held entry is placed by its own wait and the entries written after
  // it, with no count of the events in flight, because matching a count
  // against a set of entries needs a pigeonhole argument that the solver does
  // not finish. An entry that k events have followed waits at least 8k edges
  // less than a new one would, less the edges that the next event must still
  // wait. The bound also limits the occupancy, and it is kept apart from the
  // read pointer so that a pop leaves it unchanged.
  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (SLOT_W'(u_dut.line_wr_r - u_dut.line_rd_r) == SLOT_W'(u_dut.line_count_r));
      assert (u_dut.line_count_r <= COUNT_W'(LINE_HOLD));

      for (int j = 0; j < LINE_DEPTH; j++) begin
        if (in_line[j]) begin
          assert (remaining[j] < wait_edges);
          assert (SUM_W'(remaining[j]) + (SUM_W'(newer[j]) + 1'b1 << SPACING_W) <=
                  SUM_W'(wait_edges) + SUM_W'(gap_r));
          if (newer[j] != '0) begin
            assert (SUM_W'(remaining[(j+1)%LINE_DEPTH]) >=
                    SUM_W'(remaining[j]) + SUM_W'(MARKER_SPACING));
          end
          if (quiet_r) assert (remaining[j] != quiet_wait_r - 1'b1);
        end
      end

      // The tracked event in the line
      if (tracked_r) begin
        assert (tracked_wait_r <= wait_edges);
        if (tracked_wait_r != '0) begin
          assert (in_line[tracked_slot_r]);
          assert (remaining[tracked_slot_r] == tracked_wait_r - 1'b1);
          assert (u_dut.line_tag_r[tracked_slot_r] == tracked_tag_r);
          assert (u_dut.line_accept_r[tracked_slot_r] == tracked_accept_r);
        end
      end
      if (quiet_r) assert (quiet_wait_r <= wait_edges);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume ((latency_r >= LATENCY_W'(NATURAL_LATENCY)) && (latency_r <= LATENCY_W'(LATENCY_MAX)));

    if (!i_rst_n) assert (!dec_valid && !dec_accept && (dec_tag == '0));

    if (!first_r && i_rst_n) begin
      // Exactly at the due edge, and at no other
      if (tracked_r && (tracked_wait_r == '0)) begin
        assert (dec_valid && (dec_tag == tracked_tag_r) && (dec_accept == tracked_accept_r));
      end
      if (quiet_r && (quiet_wait_r == '0)) assert (!dec_valid);
      if (!dec_valid) assert (!dec_accept && (dec_tag == '0));

      // The line never fills, and holds no more than the interface allows
      assert (SUM_W'(u_dut.line_count_r) <=
              (SUM_W'(wait_edges) + SUM_W'(MARKER_SPACING - 1) >> SPACING_W) + 1'b1);
      if (u_dut.line_push && !u_dut.line_pop) assert (u_dut.line_count_r < COUNT_W'(LINE_DEPTH));
    end
  end

endmodule
