// =============================================================================
// gv_menu_feat_cut.sv : feature cuts and pending feature results
// =============================================================================

module gv_menu_feat_cut
  import gv_pkg::*;
(
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  evt_info_t                          i_feat_info,
  input  feat_vec_t                          i_feat,
  input  cut_t      [       1:0][N_CUTS-1:0] i_cut,
  input  logic                               i_score_valid,
  output logic      [N_CUTS-1:0]             o_pass
);

  // The feature cuts are spread over the hold, one group per clock, so only a
  // group's worth of feature selects is built.
  localparam int unsigned GROUPS = MARKER_SPACING;
  localparam int unsigned GROUP_CUTS = N_CUTS / GROUPS;
  localparam int unsigned HOLD_POS_W = $clog2(GROUPS);
  localparam int unsigned LAST_POS = GROUPS - 1;
  localparam int unsigned FEAT_SPAN = 1 << FEAT_IDX_W;

  // Feature results wait from the start of the hold to the score
  localparam int unsigned FEAT_WAIT = SCORE_AT - FEAT_AT;
  localparam int unsigned PEND_HOLD = (FEAT_WAIT + MARKER_SPACING - 1) / MARKER_SPACING;
  localparam int unsigned PEND_PTR_W = $clog2(PEND_HOLD);
  localparam int unsigned PEND_DEPTH = 1 << PEND_PTR_W;

  // ===========================================================================
  // Feature hold tracking
  // ===========================================================================

  // A hold lasts one marker spacing, so a valid sample after a full hold
  // starts the next event even when the two holds touch. The position is
  // taken from registers alone, because the valid bit arrives late and the
  // position selects the cut group.
  logic                  hold_r;
  logic [HOLD_POS_W-1:0] hold_pos_r;
  logic                  hold_restart;
  logic                  hold_first;
  logic [HOLD_POS_W-1:0] hold_pos;

  assign hold_restart = !hold_r || (hold_pos_r == HOLD_POS_W'(LAST_POS));
  assign hold_first   = i_feat_info.valid && hold_restart;
  assign hold_pos     = hold_restart ? '0 : hold_pos_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= 1'b0;
      hold_pos_r <= '0;
    end else begin
      hold_r <= i_feat_info.valid;
      if (i_feat_info.valid) hold_pos_r <= hold_pos;
    end
  end

  // ===========================================================================
  // Feature cuts, one group per hold clock
  // ===========================================================================

  cut_t  [           1:0][    GROUPS-1:0][GROUP_CUTS-1:0] table_cut;
  cut_t  [           1:0][GROUP_CUTS-1:0]                 pos_cut;
  cut_t  [GROUP_CUTS-1:0]                                 group_cut;
  logic                                                   sel_valid_r;
  logic  [HOLD_POS_W-1:0]                                 sel_pos_r;
  feat_t [GROUP_CUTS-1:0]                                 sel_feat_r;
  logic  [GROUP_CUTS-1:0]                                 sel_op_lt_r;
  logic  [GROUP_CUTS-1:0][     KEY_W-1:0]                 sel_thr_r;
  logic  [GROUP_CUTS-1:0]                                 group_pass;

  // The group is selected in both banks first, so the late bank bit drives
  // one group's selects, not those of every cut.
  assign table_cut  = i_cut;
  assign pos_cut[0] = table_cut[0][hold_pos];
  assign pos_cut[1] = table_cut[1][hold_pos];
  assign group_cut  = pos_cut[i_feat_info.bank];

  // Indices past the vector select an entry that is never valid
  feat_t [FEAT_SPAN-1:0] feat_span;

  assign feat_span = {{((FEAT_SPAN - N_FEAT) * $bits(feat_t)) {1'b0}}, i_feat};

  // The selected feature is registered before its compare, because the cut
  // select, the 144:1 feature select and the compare do not fit one clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= i_feat_info.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_pos_r <= hold_pos;
    for (int k = 0; k < GROUP_CUTS; k++) begin
      sel_feat_r[k]  <= feat_span[group_cut[k].idx];
      sel_op_lt_r[k] <= group_cut[k].op_lt;
      sel_thr_r[k]   <= group_cut[k].thr[KEY_W-1:0];
    end
  end

  always_comb begin
    for (int k = 0; k < GROUP_CUTS; k++) begin
      group_pass[k] = sel_feat_r[k].valid &&
        (sel_op_lt_r[k] ? (sel_feat_r[k].key < sel_thr_r[k]) : (sel_feat_r[k].key >= sel_thr_r[k]));
    end
  end

  // ===========================================================================
  // Pending feature results
  // ===========================================================================

  // An entry is filled over the hold and counts once its last group is in
  logic [PEND_DEPTH-1:0][N_CUTS-1:0] pend_r;
  logic [PEND_PTR_W-1:0]             pend_wr_r;
  logic [PEND_PTR_W-1:0]             pend_rd_r;
  logic [  PEND_PTR_W:0]             pend_count_r;
  logic                              pend_push;
  logic                              pend_pop;
  logic [    N_CUTS-1:0]             pend_head;

  assign pend_push = sel_valid_r && (sel_pos_r == HOLD_POS_W'(LAST_POS));
  assign pend_pop  = i_score_valid;
  assign pend_head = pend_r[pend_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_wr_r    <= '0;
      pend_rd_r    <= '0;
      pend_count_r <= '0;
    end else begin
      if (pend_push) pend_wr_r <= pend_wr_r + 1'b1;
      if (pend_pop) pend_rd_r <= pend_rd_r + 1'b1;
      pend_count_r <= pend_count_r + (PEND_PTR_W + 1)'(pend_push) - (PEND_PTR_W + 1)'(pend_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid_r) pend_r[pend_wr_r][GROUP_CUTS*sel_pos_r+:GROUP_CUTS] <= group_pass;
  end

  assign o_pass = pend_head;

  // Only the valid bit and the bank of the feature event are needed
  evt_info_t unused_feat_info;

  assign unused_feat_info = i_feat_info;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  // The entry being filled needs a free slot
  a_pend_overflow :
  assert property (sel_valid_r && (sel_pos_r == '0) |-> (pend_count_r < (PEND_PTR_W + 1)'(PEND_DEPTH)));

  a_pend_underflow :
  assert property (pend_pop |-> (pend_count_r != '0));

  // Every event's feature results are used exactly when its score arrives
  a_pend_age :
  assert property (pend_push |-> ##(FEAT_WAIT-LAST_POS-1) pend_pop);

  a_hold_length :
  assert property (hold_first |=> i_feat_info.valid [* LAST_POS]);

  a_hold_bank :
  assert property (i_feat_info.valid && !hold_first |-> $stable(i_feat_info.bank));
`endif

endmodule
