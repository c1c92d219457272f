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
  input logic i_track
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

  // LATENCY is a run constant, held here for the whole trace. An event reaches
  // the unit at its edge T+56, at least eight clocks after the one before.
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
  logic                     dec_valid;
  logic                     dec_accept;
  logic     [    TAG_W-1:0] dec_tag;
  logic                     rec_valid;
  dec_rec_t                 rec;
  logic     [EVT_NUM_W-1:0] rec_number;
  logic                     busy;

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
  // Due edges
  // ===========================================================================

  // Bit k is an event that reached the unit k + 1 edges ago. Its record is
  // sampled one edge after it reaches the unit, at T+56, so its decision is
  // due LATENCY - 56 edges after that.
  logic [WAIT_MAX:0] pushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
    end else begin
      pushed_r <= {pushed_r[WAIT_MAX-1:0], push};
    end
  end

  // One tracked event carries its tag and the accept cut for it
  localparam int unsigned SLOT_W = $clog2(LINE_DEPTH);
  localparam int unsigned COUNT_W = SLOT_W + 1;

  logic                 tracked_r;
  logic [    TAG_W-1:0] tracked_tag_r;
  logic                 tracked_accept_r;
  logic [LATENCY_W-1:0] tracked_wait_r;
  logic [   SLOT_W-1:0] tracked_slot_r;
  logic [LATENCY_W-1:0] wait_edges;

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

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // Edges since each line entry was written, and the entries waiting
  logic [LINE_DEPTH-1:0][LATENCY_W-1:0] slot_age_r;
  logic [   COUNT_W-1:0]                waiting;
  logic [LINE_DEPTH-1:0]                in_line;
  logic [LINE_DEPTH-1:0][   SLOT_W-1:0] position;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LINE_DEPTH; j++) begin
      slot_age_r[j] <= (push && (u_dut.line_wr_r == SLOT_W'(j))) ? '0 : slot_age_r[j] + 1'b1;
    end
  end

  always_comb begin
    waiting = '0;
    for (int k = 0; k < WAIT_MAX; k++) begin
      if ((LATENCY_W'(k) < wait_edges) && pushed_r[k]) waiting = waiting + 1'b1;
    end
    for (int j = 0; j < LINE_DEPTH; j++) begin
      position[j] = SLOT_W'(j) - u_dut.line_rd_r;
      in_line[j]  = COUNT_W'(position[j]) < u_dut.line_count_r;
    end
  end

  always_comb begin
    if (!first_r && i_rst_n) begin
      assert (u_dut.line_count_r == waiting);
      assert (SLOT_W'(u_dut.line_wr_r - u_dut.line_rd_r) == SLOT_W'(u_dut.line_count_r));
      for (int j = 0; j < LINE_DEPTH; j++) begin
        if (in_line[j]) begin
          assert (slot_age_r[j] < wait_edges);
          assert (pushed_r[slot_age_r[j]]);
          assert (LATENCY_W'(u_dut.line_due_r[j] - u_dut.now_r) == wait_edges - 1'b1 - slot_age_r[j]);
          if (in_line[SLOT_W'(j+1)] && (position[SLOT_W'(j+1)] != '0)) begin
            assert (slot_age_r[SLOT_W'(j+1)] < slot_age_r[j]);
          end
        end
      end

      // Events at least eight edges apart
      for (int k = 0; k < WAIT_MAX; k++) begin
        for (int d = 1; d < MARKER_SPACING; d++) begin
          if (k + d <= WAIT_MAX) assert (!(pushed_r[k] && pushed_r[k+d]));
        end
        if ((k < MARKER_SPACING - 1) && pushed_r[k])
          assert (gap_r == GAP_W'(MARKER_SPACING - 1 - k));
      end
      if (pushed_r[MARKER_SPACING-2:0] == '0) assert (gap_r == '0);

      // The tracked event in the line
      if (tracked_r) begin
        assert (tracked_wait_r <= wait_edges);
        assert (pushed_r[wait_edges-tracked_wait_r]);
        if (tracked_wait_r != '0) begin
          assert (in_line[tracked_slot_r]);
          assert (slot_age_r[tracked_slot_r] == wait_edges - tracked_wait_r);
          assert (u_dut.line_tag_r[tracked_slot_r] == tracked_tag_r);
          assert (u_dut.line_accept_r[tracked_slot_r] == tracked_accept_r);
        end
      end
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
      assert (dec_valid == pushed_r[wait_edges]);
      if (!dec_valid) assert (!dec_accept && (dec_tag == '0));
      if (tracked_r && (tracked_wait_r == '0)) begin
        assert (dec_valid && (dec_tag == tracked_tag_r) && (dec_accept == tracked_accept_r));
      end

      // The line never fills
      assert (u_dut.line_count_r <= COUNT_W'(LINE_HOLD));
      if (u_dut.line_push && !u_dut.line_pop) assert (u_dut.line_count_r < COUNT_W'(LINE_DEPTH));
    end
  end

endmodule
