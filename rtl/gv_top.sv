// =============================================================================
// gv_top.sv : Gravina-BDT top level
// =============================================================================

module gv_top
  import gv_pkg::*;
#(
  parameter  int unsigned TREE_LANES    = 32,
  parameter  bit          PAIRWISE_EN   = 1'b1,
  parameter  bit          SPY_EN        = 1'b1,
  parameter  bit          MULTICLASS_EN = 1'b1,
  parameter  bit          TRACK_EN      = 1'b1,
  parameter  int unsigned OBJ_LANES     = OBJ_LANES_STD,
  localparam int unsigned LANES         = lane_count(OBJ_LANES)
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic                              i_evt_marker,
  input  logic [     TAG_W-1:0]             i_evt_tag,
  input  logic [     LANES-1:0][LANE_W-1:0] i_lane_data,
  input  logic [     LANES-1:0]             i_lane_valid,
  input  logic [     LANES-1:0]             i_lane_start,
  output logic                              o_dec_valid,
  output logic                              o_dec_accept,
  output logic [     TAG_W-1:0]             o_dec_tag,
  output logic [     DAQ_W-1:0]             o_daq_tdata,
  output logic                              o_daq_tvalid,
  input  logic                              i_daq_tready,
  output logic                              o_daq_tlast,
  output logic                              o_daq_busy,
  input  logic                              i_apb_psel,
  input  logic                              i_apb_penable,
  input  logic                              i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]             i_apb_paddr,
  input  logic [          31:0]             i_apb_pwdata,
  input  logic [           3:0]             i_apb_pstrb,
  input  logic [           2:0]             i_apb_pprot,
  output logic [          31:0]             o_apb_prdata,
  output logic                              o_apb_pready,
  output logic                              o_apb_pslverr
);

  if (OBJ_LANES != OBJ_LANES_STD && OBJ_LANES != OBJ_LANES_DENSE) begin : g_bad_obj_lanes
    $fatal(1, "gv_top: OBJ_LANES %0d is neither 8 nor 12", OBJ_LANES);
  end

  // ===========================================================================
  // Control and status
  // ===========================================================================

  logic                                                                         run_en;
  logic          [ LATENCY_W-1:0]                                               latency;
  logic                                                                         bank_sel;
  logic          [    N_TRIG-1:0]                                               veto_mask;
  logic          [    N_TRIG-1:0]                                               accept_mask;
  rule_t         [   N_RULES-1:0]                                               rule;
  tbl_req_t                                                                     tbl_req;
  tbl_rsp_t                                                                     tbl_rsp;
  logic                                                                         busy;

  // Marker and alignment
  logic                                                                         evt_bank;
  logic                                                                         open;
  logic          [     TAG_W-1:0]                                               open_tag;
  logic                                                                         open_ready;
  logic          [     TAG_W-1:0]                                               tag_next;
  logic                                                                         run_first;
  aligned_evt_t                                                                 aligned;
  logic                                                                         marker_drop;
  logic                                                                         marker_idle;
  logic                                                                         tag_seq;
  logic          [     LANES-1:0][ N_LCNT-1:0]                                  lane_inc;

  // Objects and features
  evt_info_t                                                                    unpack_info;
  unpacked_evt_t                                                                unpacked;
  evt_info_t                                                                    sort_info;
  sorted_evt_t                                                                  sorted;
  logic                                                                         tree_start_early;
  logic                                                                         tree_start;
  logic                                                                         tree_start_bank;
  evt_info_t                                                                    feat_info;
  feat_vec_t     [    LEVELS-1:0]                                               feat;

  // Vertex
  track_params_t [           1:0]                                               track_params;
  track_feat_t                                                                  track_feat;
  vertex_sum_t                                                                  vertex;

  // Tree lanes
  logic          [TREE_LANES-1:0][ LEVELS-1:0]                                  rd_en;
  logic          [TREE_LANES-1:0][ LEVELS-1:0]                                  rd_bank;
  logic          [TREE_LANES-1:0][ LEVELS-1:0][   NODE_ADDR_W-1:0]              rd_addr;
  node_t         [TREE_LANES-1:0]                                               rd_root;
  node_pair_t    [TREE_LANES-1:0][ LEVELS-1:1]                                  rd_pair;
  leaf_row_t     [TREE_LANES-1:0]                                               rd_leaf;
  logic          [TREE_LANES-1:0][        1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] lane_class;
  logic          [TREE_LANES-1:0]                                               lane_valid;
  lane_sum_t     [TREE_LANES-1:0]                                               lane_sum;

  // Model-wide tables
  logic          [           1:0][N_CLASS-1:0][       SCORE_W-1:0]              base;
  cut_t          [           1:0][ N_CUTS-1:0]                                  cut;
  trig_t         [           1:0][ N_TRIG-1:0]                                  trig;
  logic          [           1:0][ N_TRIG-1:0][    PRESCALE_W-1:0]              prescale;

  // Scores, menu, decision
  evt_info_t                                                                    leaf_info;
  evt_info_t                                                                    score_info;
  scores_t                                                                      scores;
  evt_info_t                                                                    menu_info;
  scores_t                                                                      menu_scores;
  logic          [    N_TRIG-1:0]                                               raw;

  // Model swap
  logic                                                                         run_stop;
  swap_cmd_t                                                                    swap_cmd;
  logic                                                                         swap_refuse;
  logic                                                                         swap_commit;
  swap_state_t                                                                  swap_state;

  // Decision record
  logic                                                                         decision_done;
  logic                                                                         decision_accepted;
  logic                                                                         rec_valid;
  decision_rec_t                                                                rec;
  logic          [ EVT_NUM_W-1:0]                                               rec_number;

  // Spy view of the aligned read
  spy_in_t                                                                      spy_in;

  always_comb begin
    spy_in.seq_err    = aligned.info.seq_err;
    spy_in.bank       = aligned.info.bank;
    spy_in.tag        = aligned.info.tag;
    spy_in.lane_flags = aligned.info.lane_flags;
    spy_in.words      = aligned.words;
    spy_in.tracks     = aligned.tracks;
  end

  // Readout
  logic [DAQ_COUNT_W-1:0] daq_water_high;
  logic [DAQ_COUNT_W-1:0] daq_water_low;
  logic cnt_clr;
  logic [DAQ_COUNT_W-1:0] daq_held;
  logic daq_held_busy;
  logic [CNT_W-1:0] daq_drops;

  // ===========================================================================
  // Host registers
  // ===========================================================================

  gv_csr #(
    .TREE_LANES   (TREE_LANES),
    .PAIRWISE_EN  (PAIRWISE_EN),
    .SPY_EN       (SPY_EN),
    .MULTICLASS_EN(MULTICLASS_EN),
    .TRACK_EN     (TRACK_EN),
    .OBJ_LANES    (OBJ_LANES)
  ) u_csr (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_psel       (i_apb_psel),
    .i_penable    (i_apb_penable),
    .i_pwrite     (i_apb_pwrite),
    .i_paddr      (i_apb_paddr),
    .i_pwdata     (i_apb_pwdata),
    .i_pstrb      (i_apb_pstrb),
    .i_pprot      (i_apb_pprot),
    .o_prdata     (o_apb_prdata),
    .o_pready     (o_apb_pready),
    .o_pslverr    (o_apb_pslverr),
    .o_run_en     (run_en),
    .o_latency    (latency),
    .o_bank_sel   (bank_sel),
    .o_veto_mask  (veto_mask),
    .o_accept_mask(accept_mask),
    .o_rule       (rule),
    .o_tbl_req    (tbl_req),
    .i_tbl_rsp    (tbl_rsp),
    .i_busy       (busy),
    .i_open       (open),
    .i_open_tag   (open_tag),
    .i_accept     (decision_accepted),
    .i_marker_drop(marker_drop),
    .i_marker_idle(marker_idle),
    .i_tag_seq    (tag_seq),
    .i_lane_inc   (lane_inc),
    .i_raw_valid  (menu_info.valid),
    .i_raw        (raw),
    .i_spy_valid  (aligned.info.valid),
    .i_spy_in     (spy_in),
    .i_rec_valid  (rec_valid),
    .i_rec        (rec),
    .i_rec_number (rec_number),
    .o_water_high (daq_water_high),
    .o_water_low  (daq_water_low),
    .o_cnt_clr    (cnt_clr),
    .i_daq_held   (daq_held),
    .i_daq_busy   (daq_held_busy),
    .i_daq_drops  (daq_drops),
    .o_run_stop   (run_stop),
    .o_swap_cmd   (swap_cmd),
    .i_swap_refuse(swap_refuse),
    .i_swap_commit(swap_commit),
    .i_swap_state (swap_state)
  );

  // ===========================================================================
  // Alignment and features
  // ===========================================================================

  gv_link_align #(
    .OBJ_LANES(OBJ_LANES),
    .TRACK_EN (TRACK_EN)
  ) u_link_align (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_run_en     (run_en),
    .i_evt_marker (i_evt_marker),
    .i_evt_tag    (i_evt_tag),
    .i_evt_bank   (evt_bank),
    .i_lane_data  (i_lane_data),
    .i_lane_valid (i_lane_valid),
    .i_lane_start (i_lane_start),
    .o_open_ready (open_ready),
    .o_tag_next   (tag_next),
    .o_run_first  (run_first),
    .o_open       (open),
    .o_open_tag   (open_tag),
    .o_evt        (aligned),
    .o_marker_drop(marker_drop),
    .o_marker_idle(marker_idle),
    .o_tag_seq    (tag_seq),
    .o_lane_inc   (lane_inc)
  );

  gv_unpack #(
    .OBJ_LANES(OBJ_LANES)
  ) u_unpack (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_evt  (aligned),
    .o_info (unpack_info),
    .o_obj  (unpacked)
  );

  gv_sort #(
    .OBJ_LANES(OBJ_LANES)
  ) u_sort (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_info  (unpack_info),
    .i_obj   (unpacked),
    .o_info  (sort_info),
    .o_sorted(sorted)
  );

  if (TRACK_EN) begin : g_vertex
    gv_vertex u_vertex (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_evt         (aligned),
      .i_track_params(track_params),
      .o_track_feat  (track_feat),
      .o_vertex      (vertex)
    );
  end else begin : g_no_vertex
    track_params_t [1:0] unused_track_params;

    assign track_feat          = '0;
    assign vertex              = '0;
    assign unused_track_params = track_params;
  end

  gv_feat #(
    .PAIRWISE_EN(PAIRWISE_EN),
    .TRACK_EN   (TRACK_EN)
  ) u_feat (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_info       (sort_info),
    .i_sorted     (sorted),
    .i_track_feat (track_feat),
    .i_vertex     (vertex),
    .o_start_early(tree_start_early),
    .o_start      (tree_start),
    .o_start_bank (tree_start_bank),
    .o_info       (feat_info),
    .o_feat       (feat)
  );

  // ===========================================================================
  // Model tables and tree lanes
  // ===========================================================================

  logic [TREE_LANES-1:0]                  leaf_rd_en;
  logic [TREE_LANES-1:0]                  leaf_rd_bank;
  logic [TREE_LANES-1:0][NODE_ADDR_W-1:0] leaf_rd_addr;

  gv_model_bank #(
    .TREE_LANES   (TREE_LANES),
    .MULTICLASS_EN(MULTICLASS_EN),
    .TRACK_EN     (TRACK_EN)
  ) u_model_bank (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_bank_sel    (bank_sel),
    .i_tbl_req     (tbl_req),
    .o_tbl_rsp     (tbl_rsp),
    .i_run_en      (run_en),
    .i_run_stop    (run_stop),
    .i_evt_marker  (i_evt_marker),
    .i_evt_tag     (i_evt_tag),
    .i_open_ready  (open_ready),
    .i_tag_next    (tag_next),
    .i_run_first   (run_first),
    .o_evt_bank    (evt_bank),
    .i_open        (open),
    .i_open_tag    (open_tag),
    .i_dec_valid   (decision_done),
    .i_swap_cmd    (swap_cmd),
    .o_swap_refuse (swap_refuse),
    .o_swap_commit (swap_commit),
    .o_swap_state  (swap_state),
    .i_rd_en       (rd_en),
    .i_rd_bank     (rd_bank),
    .i_rd_addr     (rd_addr),
    .i_leaf_rd_en  (leaf_rd_en),
    .i_leaf_rd_bank(leaf_rd_bank),
    .i_leaf_rd_addr(leaf_rd_addr),
    .o_rd_root     (rd_root),
    .o_rd_pair     (rd_pair),
    .o_rd_leaf     (rd_leaf),
    .o_class       (lane_class),
    .o_base        (base),
    .o_cut         (cut),
    .o_trig        (trig),
    .o_prescale    (prescale),
    .o_track_params(track_params)
  );

  for (genvar lane = 0; lane < TREE_LANES; lane++) begin : g_lane
    gv_tree_lane u_tree_lane (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_early (tree_start_early),
      .i_start_bank  (tree_start_bank),
      .i_feat        (feat),
      .o_rd_en       (rd_en[lane]),
      .o_rd_bank     (rd_bank[lane]),
      .o_rd_addr     (rd_addr[lane]),
      .o_leaf_rd_en  (leaf_rd_en[lane]),
      .o_leaf_rd_bank(leaf_rd_bank[lane]),
      .o_leaf_rd_addr(leaf_rd_addr[lane]),
      .i_rd_root     (rd_root[lane]),
      .i_rd_pair     (rd_pair[lane]),
      .i_rd_leaf     (rd_leaf[lane]),
      .i_class       (lane_class[lane]),
      .o_valid       (lane_valid[lane]),
      .o_sum         (lane_sum[lane])
    );
  end

  // Event side band from the feature hold to the lane results
  gv_side_band u_side_band (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_start(tree_start),
    .i_info (feat_info),
    .o_info (leaf_info)
  );

  // ===========================================================================
  // Scores, menu and decision
  // ===========================================================================

  gv_score #(
    .TREE_LANES   (TREE_LANES),
    .MULTICLASS_EN(MULTICLASS_EN)
  ) u_score (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_info  (leaf_info),
    .i_sum   (lane_sum),
    .i_base  (base),
    .o_info  (score_info),
    .o_scores(scores)
  );

  gv_menu u_menu (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_feat_info(feat_info),
    .i_feat     (feat[0]),
    .i_info     (score_info),
    .i_scores   (scores),
    .i_cut      (cut),
    .i_trig     (trig),
    .o_info     (menu_info),
    .o_scores   (menu_scores),
    .o_raw      (raw)
  );

  gv_final u_final (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_latency    (latency),
    .i_veto_mask  (veto_mask),
    .i_accept_mask(accept_mask),
    .i_rule       (rule),
    .i_prescale   (prescale),
    .i_open       (open),
    .i_info       (menu_info),
    .i_scores     (menu_scores),
    .i_raw        (raw),
    .o_dec_valid  (o_dec_valid),
    .o_dec_accept (o_dec_accept),
    .o_dec_tag    (o_dec_tag),
    .o_done       (decision_done),
    .o_accepted   (decision_accepted),
    .o_rec_valid  (rec_valid),
    .o_rec        (rec),
    .o_rec_number (rec_number),
    .o_busy       (busy)
  );

  // ===========================================================================
  // Readout
  // ===========================================================================

  gv_readout u_readout (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rec_valid (rec_valid),
    .i_rec       (rec),
    .i_rec_number(rec_number),
    .i_water_high(daq_water_high),
    .i_water_low (daq_water_low),
    .i_cnt_clr   (cnt_clr),
    .o_tdata     (o_daq_tdata),
    .o_tvalid    (o_daq_tvalid),
    .i_tready    (i_daq_tready),
    .o_tlast     (o_daq_tlast),
    .o_busy      (o_daq_busy),
    .o_held_busy (daq_held_busy),
    .o_held      (daq_held),
    .o_drops     (daq_drops)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Opened events and the bank chosen at their markers, one bit per clock
  // since the open, for the edge and bank checks
  logic [FINAL_AT-1:1] open_hist_r;
  logic [FINAL_AT-1:1] bank_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_hist_r <= '0;
      bank_hist_r <= '0;
    end else begin
      open_hist_r <= {open_hist_r[FINAL_AT-2:1], open};
      bank_hist_r <= {bank_hist_r[FINAL_AT-2:1], evt_bank};
    end
  end

  // Opened events and their tags by clock, over the longest LATENCY. The
  // history is cleared when LATENCY changes, because every event in it was
  // decided under the old value before the write was accepted.
  localparam int unsigned DECISION_HIST = 1 << LATENCY_W;

  logic [    LATENCY_W-1:0]            decision_pos_r;
  logic [    LATENCY_W-1:0]            decision_latency_r;
  logic [DECISION_HIST-1:0]            decision_open_r;
  logic [DECISION_HIST-1:0][TAG_W-1:0] decision_tag_r;
  logic [    LATENCY_W-1:0]            decision_due_pos;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_pos_r     <= '0;
      decision_latency_r <= LATENCY_W'(NATURAL_LATENCY);
      decision_open_r    <= '0;
    end else begin
      if (latency != decision_latency_r) decision_open_r <= '0;
      decision_open_r[decision_pos_r] <= open;
      decision_pos_r                  <= decision_pos_r + 1'b1;
      decision_latency_r              <= latency;
    end
  end

  always_ff @(posedge i_clk) begin
    decision_tag_r[decision_pos_r] <= open_tag;
  end

  // Entry of the event opened LATENCY - 1 clocks ago, so marked LATENCY ago
  assign decision_due_pos = decision_pos_r - (decision_latency_r - 1'b1);

  // Every lane result meets its event's side band at gv_score
  a_lane_result_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lane_valid == {TREE_LANES{leaf_info.valid}});

  a_tree_start_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tree_start == open_hist_r[START_AT-1]);

  a_leaf_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaf_info.valid == open_hist_r[LEAF_AT-1]);

  a_score_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    score_info.valid == open_hist_r[SCORE_AT-1]);

  a_menu_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) menu_info.valid == open_hist_r[MENU_AT-1]);

  // The rate counters take the raw bits from the menu
  a_rate_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) menu_info.valid == open_hist_r[RATE_AT-1]);

  a_record_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid == open_hist_r[FINAL_AT-1]);

  a_spy_read_after_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open |-> ##(READ_AT - 1) aligned.info.valid);

  a_record_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aligned.info.valid |-> ##(FINAL_AT - READ_AT) rec_valid);

  // One decision at exactly marker + LATENCY, with the tag of its event
  a_decision_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid == decision_open_r[decision_due_pos]);

  a_decision_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec_valid |-> (o_dec_tag == decision_tag_r[decision_due_pos]));

  // Every stage that selects by bank takes the bank of its event's marker
  for (genvar pos = 0; pos < MARKER_SPACING; pos++) begin : g_hold_bank
    a_feat_cut_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_hist_r[FEAT_AT-1+pos] |->
      feat_info.valid && (feat_info.bank == bank_hist_r[FEAT_AT-1+pos]));
  end

  a_base_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_hist_r[LEAF_AT-1] |-> (leaf_info.bank == bank_hist_r[LEAF_AT-1]));

  a_cut_trig_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_hist_r[SCORE_AT-1] |-> (score_info.bank == bank_hist_r[SCORE_AT-1]));

  a_prescale_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_hist_r[MENU_AT-1] |-> (menu_info.bank == bank_hist_r[MENU_AT-1]));

  if (TRACK_EN) begin : g_vertex_bank
    a_vertex_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_hist_r[TRACK_USE_AT-1] |->
      g_vertex.u_vertex.track_valid && (g_vertex.u_vertex.track_bank == bank_hist_r[TRACK_USE_AT-1]));
  end

  a_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&lane_valid) || !(|lane_valid));

  // Every copy of the marker rule opens the same events in the same clock.
  // Without track lanes the receivers from 8 on serve lanes 12 to 15.
  localparam int unsigned RECEIVERS = TRACK_EN ? LANES : LANES - TRACK_LANES;

  for (genvar receiver = 0; receiver < RECEIVERS; receiver++) begin : g_marker_copy
    a_marker_copy_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_link_align.g_lane[receiver].u_lane.event_alloc == u_link_align.u_events.event_alloc);
  end

  a_marker_copy_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    u_model_bank.u_swap.marker_open == u_link_align.u_events.marker_open);

  // Bank and run start keep their reset value at every stage until the first
  // event after reset
  logic opened_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_r <= 1'b0;
    end else if (open) begin
      opened_r <= 1'b1;
    end
  end

  a_side_band_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !opened_r |-> !(|{
    unpack_info.bank,
    unpack_info.run_first,
    sort_info.bank,
    sort_info.run_first,
    tree_start_bank,
    feat_info.bank,
    feat_info.run_first,
    leaf_info.bank,
    leaf_info.run_first,
    score_info.bank,
    score_info.run_first,
    menu_info.bank,
    menu_info.run_first
  }));
`endif

endmodule
