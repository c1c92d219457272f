// =============================================================================
// gv_menu_formal.sv : proof harness of the pending feature results
// =============================================================================

module gv_menu_formal
  import gv_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_event,
  input logic i_bank,
  input logic i_track
);

  localparam int unsigned GROUPS = MARKER_SPACING;
  localparam int unsigned GROUP_CUTS = N_CUTS / GROUPS;
  localparam int unsigned FEAT_WAIT = SCORE_AT - FEAT_AT;
  localparam int unsigned PEND_HOLD = (FEAT_WAIT + MARKER_SPACING - 1) / MARKER_SPACING;
  localparam int unsigned PEND_PTR_W = $clog2(PEND_HOLD);
  localparam int unsigned GAP_W = $clog2(MARKER_SPACING);
  localparam int unsigned WAIT_W = $clog2(FEAT_WAIT + 1);

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  // An event's features are held for eight clocks from its edge T+34, and its
  // scores arrive at T+54. Events are at least eight clocks apart.
  logic                      start;
  logic      [    GAP_W-1:0] gap_r;
  logic      [FEAT_WAIT-1:0] started_r;
  logic                      bank_r;
  evt_info_t                 feat_info;
  evt_info_t                 info;

  assign start = i_event && (gap_r == '0) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r     <= '0;
      started_r <= '0;
    end else begin
      gap_r     <= start ? GAP_W'(MARKER_SPACING - 1) : (gap_r != '0) ? gap_r - 1'b1 : gap_r;
      started_r <= {started_r[FEAT_WAIT-2:0], start};
    end
    if (start) bank_r <= i_bank;
  end

  always_comb begin
    feat_info       = '0;
    feat_info.valid = start || (started_r[GROUPS-2:0] != '0);
    feat_info.bank  = start ? i_bank : bank_r;
    info            = '0;
    info.valid      = started_r[FEAT_WAIT-1];
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  // Each group's cut results are cut to free values in the proof script, so
  // the queue is proved for any results. Features, cuts and scores are tied
  // off.
  evt_info_t              out_info;
  scores_t                out_scores;
  logic      [N_TRIG-1:0] out_raw;

  gv_menu u_dut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_feat_info(feat_info),
    .i_feat     ('0),
    .i_info     (info),
    .i_scores   ('0),
    .i_cut      ('0),
    .i_trig     ('0),
    .o_info     (out_info),
    .o_scores   (out_scores),
    .o_raw      (out_raw)
  );

  // ===========================================================================
  // Tracked event
  // ===========================================================================

  // One event at a time is followed: its results are collected as its groups
  // are written, and must be the queue head when its scores arrive.
  logic              tracked_r;
  logic [WAIT_W-1:0] tracked_age_r;
  logic [N_CUTS-1:0] expected_r;
  logic [       2:0] group;

  assign group = 3'(tracked_age_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= 1'b0;
    end else if (start && i_track && !tracked_r) begin
      tracked_r     <= 1'b1;
      tracked_age_r <= WAIT_W'(1);
    end else if (tracked_r) begin
      tracked_age_r <= tracked_age_r + 1'b1;
      if (tracked_age_r == WAIT_W'(FEAT_WAIT)) tracked_r <= 1'b0;
      if ((tracked_age_r >= WAIT_W'(1)) && (tracked_age_r <= WAIT_W'(GROUPS))) begin
        expected_r[GROUP_CUTS*group+:GROUP_CUTS] <= u_dut.u_feat_cut.group_pass;
      end
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // The tracked event's entry, the groups already written to it, and the
  // entries of the older events still waiting for their scores
  localparam int unsigned PEND_DEPTH = 1 << PEND_PTR_W;

  logic [PEND_PTR_W-1:0] tracked_entry_r;
  logic [PEND_PTR_W-1:0] older;

  always_ff @(posedge i_clk) begin
    if (tracked_r && (tracked_age_r == WAIT_W'(1))) tracked_entry_r <= u_dut.u_feat_cut.pend_wr_r;
  end

  always_comb begin
    older = '0;
    for (int k = 0; k < FEAT_WAIT; k++) begin
      if ((k >= int'(tracked_age_r)) && started_r[k]) older = older + 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (!first_r && i_rst_n) begin
      assert (PEND_PTR_W'(u_dut.u_feat_cut.pend_wr_r - u_dut.u_feat_cut.pend_rd_r) == PEND_PTR_W'(u_dut.u_feat_cut.pend_count_r));
      if (tracked_r) begin
        assert ((tracked_age_r >= WAIT_W'(1)) && (tracked_age_r <= WAIT_W'(FEAT_WAIT)));
        assert (started_r[tracked_age_r-1]);
      end
      if (tracked_r && (tracked_age_r >= WAIT_W'(2))) begin
        assert (tracked_entry_r == PEND_PTR_W'(u_dut.u_feat_cut.pend_rd_r + older));
        for (int g = 0; g < GROUPS; g++) begin
          if (g + 1 < int'(tracked_age_r)) begin
            assert (u_dut.u_feat_cut.pend_r[tracked_entry_r][GROUP_CUTS*g+:GROUP_CUTS] ==
                    expected_r[GROUP_CUTS*g+:GROUP_CUTS]);
          end
        end
      end
      if (u_dut.u_feat_cut.sel_valid_r) begin
        assert (u_dut.u_feat_cut.sel_pos_r == 3'(started_r[0] ? 0 : started_r[1] ? 1 : started_r[2] ? 2 :
            started_r[3] ? 3 : started_r[4] ? 4 : started_r[5] ? 5 : started_r[6] ? 6 : 7));
      end
      assert (u_dut.u_feat_cut.sel_valid_r == (started_r[GROUPS-1:0] != '0));
      assert (u_dut.u_feat_cut.hold_r == (started_r[GROUPS-2:0] != '0) || (u_dut.u_feat_cut.hold_r && started_r[GROUPS-1]));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge i_clk) begin
    if (first_r) assume (!i_rst_n);

    if (!first_r && i_rst_n) begin
      // Order, loss and duplication
      if (tracked_r && (tracked_age_r == WAIT_W'(FEAT_WAIT))) begin
        assert (info.valid && (u_dut.u_feat_cut.pend_head == expected_r));
      end

      // The count is the events written and not yet scored
      assert (u_dut.u_feat_cut.pend_count_r == (PEND_PTR_W + 1)'($countones(
        started_r[FEAT_WAIT-1:GROUPS]
      )));
      if (u_dut.u_feat_cut.pend_pop) assert (u_dut.u_feat_cut.pend_count_r != '0);
      if (u_dut.u_feat_cut.sel_valid_r && (u_dut.u_feat_cut.sel_pos_r == '0)) begin
        assert (u_dut.u_feat_cut.pend_count_r < (PEND_PTR_W + 1)'(1 << PEND_PTR_W));
      end
    end
  end

endmodule
