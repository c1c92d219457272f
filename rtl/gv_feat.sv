// =============================================================================
// gv_feat.sv : feature vector and per-level held copies
// =============================================================================

module gv_feat
  import gv_pkg::*;
#(
  parameter bit PAIRWISE_EN = 1'b1,
  parameter bit TRACK_EN    = 1'b1
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  evt_info_t                i_info,
  input  sorted_evt_t              i_sorted,
  input  track_feat_t              i_track_feat,
  input  vertex_sum_t              i_vertex,
  output logic                     o_start_early,
  output logic                     o_start,
  output logic                     o_start_bank,
  output evt_info_t                o_info,
  output feat_vec_t   [LEVELS-1:0] o_feat
);

  localparam int unsigned PAIR_ENTRIES = F_TRACK0 - F_PAIR0;
  localparam int unsigned TRACK_STORED = TF_LEAD1 + LEAD_DZ + 1;
  localparam int unsigned HOLD = MARKER_SPACING;
  localparam int unsigned START_DELAY = START_AT - SORT_AT - 1;
  localparam int unsigned LOAD_STAGES = START_DELAY + 2 * LEVELS - 1;
  localparam int unsigned SUM_W = KEY_W + 2;

  function automatic feat_t make_feat(input logic valid, input logic [KEY_W-1:0] key);
    feat_t feat;
    feat.valid = valid;
    feat.key   = valid ? key : '0;
    return feat;
  endfunction

  function automatic logic [KEY_W-1:0] saturate(input logic [SUM_W-1:0] sum);
    return (sum > SUM_W'({KEY_W{1'b1}})) ? {KEY_W{1'b1}} : sum[KEY_W-1:0];
  endfunction

  // ===========================================================================
  // Load strobes
  // ===========================================================================

  // Bit n is the event strobe present at SORT_AT + 1 + n
  logic [LOAD_STAGES-1:0] load_r;
  logic [     LEVELS-1:0] copy_load;
  logic                   info_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r       <= '0;
      info_valid_r <= 1'b0;
    end else begin
      load_r       <= {load_r[LOAD_STAGES-2:0], i_info.valid};
      info_valid_r <= |load_r[START_DELAY+HOLD-1:START_DELAY];
    end
  end

  for (genvar k = 0; k < LEVELS; k++) begin : g_copy_load
    assign copy_load[k] = load_r[START_DELAY+2*k];
  end

  assign o_start_early = load_r[START_DELAY-1];
  assign o_start       = copy_load[0];

  // ===========================================================================
  // Event capture
  // ===========================================================================

  feat_t [F_DERIVED0-1:0] raw_nxt;
  feat_t [           1:0] dir_nxt;

  always_comb begin
    for (int o = 0; o < LEAD_OBJS; o++) begin
      raw_nxt[F_RAW0+4*o+RAW_PT] = make_feat(i_sorted.lead[o].valid, i_sorted.lead[o].pt);
      raw_nxt[F_RAW0+4*o+RAW_ETA] =
        make_feat(i_sorted.lead[o].valid, eta_key(i_sorted.lead[o].eta));
      raw_nxt[F_RAW0+4*o+RAW_PHI] =
        make_feat(i_sorted.lead[o].valid, phi_key(i_sorted.lead[o].phi));
      raw_nxt[F_RAW0+4*o+RAW_QUAL] =
        make_feat(i_sorted.lead[o].valid, i_sorted.lead[o].qual[KEY_W-1:0]);
    end

    raw_nxt[F_COUNT0+0] = make_feat(1'b1, KEY_W'(i_sorted.n_jet));
    raw_nxt[F_COUNT0+1] = make_feat(1'b1, KEY_W'(i_sorted.n_egam));
    raw_nxt[F_COUNT0+2] = make_feat(1'b1, KEY_W'(i_sorted.n_muon));
    raw_nxt[F_COUNT0+3] = make_feat(1'b1, KEY_W'(i_sorted.n_tau));

    for (int k = 0; k < N_SUMS; k++) begin
      raw_nxt[F_SUM0+k] = make_feat(i_sorted.sums[k].valid, i_sorted.sums[k].pt);
    end

    dir_nxt[0] = make_feat(i_sorted.sums[SUM_MET].valid, phi_key(i_sorted.sums[SUM_MET].phi));
    dir_nxt[1] = make_feat(i_sorted.sums[SUM_MHT].valid, phi_key(i_sorted.sums[SUM_MHT].phi));
  end

  // Held until the next event, at least HOLD clocks
  feat_t     [F_DERIVED0-1:0] raw_r;
  feat_t     [           1:0] dir_r;
  evt_info_t                  info_r;

  always_ff @(posedge i_clk) begin
    if (i_info.valid) begin
      raw_r  <= raw_nxt;
      dir_r  <= dir_nxt;
      info_r <= i_info;
    end
  end

  // Bank and run start select state in the tree lanes and further down, so
  // they are reset
  logic bank_r;
  logic run_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r      <= 1'b0;
      run_first_r <= 1'b0;
    end else if (i_info.valid) begin
      bank_r      <= i_info.bank;
      run_first_r <= i_info.run_first;
    end
  end

  assign o_start_bank = bank_r;

  // ===========================================================================
  // Saturating sums
  // ===========================================================================

  // Raw pT keys are already zero for invalid objects
  function automatic logic [KEY_W-1:0] lead_pt(input feat_t [F_DERIVED0-1:0] raw,
                                               input int unsigned o);
    return raw[F_RAW0+4*o+RAW_PT].key;
  endfunction

  logic  [      1:0][KEY_W:0] ht_pair_r;
  logic  [      1:0][KEY_W:0] lepton_pair_r;
  logic  [SUM_W-1:0]          ht_total;
  logic  [SUM_W-1:0]          lepton_total;
  feat_t                      ht_lead_r;
  feat_t                      pt_lepton_r;

  always_ff @(posedge i_clk) begin
    ht_pair_r[0]     <= {1'b0, lead_pt(raw_r, LEAD_J0)} + {1'b0, lead_pt(raw_r, LEAD_J0 + 1)};
    ht_pair_r[1]     <= {1'b0, lead_pt(raw_r, LEAD_J0 + 2)} + {1'b0, lead_pt(raw_r, LEAD_J0 + 3)};
    lepton_pair_r[0] <= {1'b0, lead_pt(raw_r, LEAD_E0)} + {1'b0, lead_pt(raw_r, LEAD_E0 + 1)};
    lepton_pair_r[1] <= {1'b0, lead_pt(raw_r, LEAD_M0)} + {1'b0, lead_pt(raw_r, LEAD_M0 + 1)};
  end

  assign ht_total     = {1'b0, ht_pair_r[0]} + {1'b0, ht_pair_r[1]};
  assign lepton_total = {1'b0, lepton_pair_r[0]} + {1'b0, lepton_pair_r[1]};

  always_ff @(posedge i_clk) begin
    ht_lead_r   <= make_feat(1'b1, saturate(ht_total));
    pt_lepton_r <= make_feat(1'b1, saturate(lepton_total));
  end

  // ===========================================================================
  // Pairwise entries
  // ===========================================================================

  feat_t [LEVELS-1:0][PAIR_ENTRIES-1:0] pair_copy;

  // Each pair keeps its own level copies next to its mass engine
  if (PAIRWISE_EN) begin : g_pair
    gv_pair u_pair (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_info.valid),
      .i_lead (i_sorted.lead),
      .i_load (copy_load),
      .o_copy (pair_copy)
    );
  end else begin : g_pair_off
    // No storage, so the entries stay invalid from reset on
    assign pair_copy = '0;
  end

  // ===========================================================================
  // Track entries
  // ===========================================================================

  // Sampled from the vertex unit's hold at the copy-0 load, as the other
  // entries. The last two entries of the group are never valid and keep no
  // storage.
  feat_t       [LEVELS-1:0][N_TRACK_FEAT-1:0] track_copy;
  vertex_sum_t                                vertex;

  if (TRACK_EN) begin : g_track
    feat_t       [LEVELS-1:0][TRACK_STORED-1:0] track_r;
    vertex_sum_t                                vertex_r;
    logic                                       unused_track;

    assign unused_track = ^i_track_feat[N_TRACK_FEAT-1:TRACK_STORED];

    always_ff @(posedge i_clk) begin
      if (copy_load[0]) begin
        track_r[0] <= i_track_feat[TRACK_STORED-1:0];
        vertex_r   <= i_vertex;
      end
      for (int k = 1; k < LEVELS; k++) begin
        if (copy_load[k]) track_r[k] <= track_r[k-1];
      end
    end

    for (genvar k = 0; k < LEVELS; k++) begin : g_level
      assign track_copy[k][TRACK_STORED-1:0]            = track_r[k];
      assign track_copy[k][N_TRACK_FEAT-1:TRACK_STORED] = '0;
    end

    assign vertex = vertex_r;
  end else begin : g_track_off
    // No storage, so the entries stay invalid from reset on
    logic unused_track;

    assign track_copy   = '0;
    assign vertex       = '0;
    assign unused_track = ^{i_track_feat, i_vertex};
  end

  // ===========================================================================
  // Level copies
  // ===========================================================================

  // The copies are data and are not reset. Only the load strobes and the
  // output valid are.
  feat_t     [F_PAIR0-1:0]              base_nxt;
  feat_t     [ LEVELS-1:0][F_PAIR0-1:0] copy_r;
  evt_info_t                            out_info_r;

  assign base_nxt = {dir_r, pt_lepton_r, ht_lead_r, raw_r};

  logic out_bank_r;
  logic out_run_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_bank_r      <= 1'b0;
      out_run_first_r <= 1'b0;
    end else if (copy_load[0]) begin
      out_bank_r      <= bank_r;
      out_run_first_r <= run_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_load[0]) begin
      copy_r[0]  <= base_nxt;
      out_info_r <= info_r;
    end
    for (int k = 1; k < LEVELS; k++) begin
      if (copy_load[k]) copy_r[k] <= copy_r[k-1];
    end
  end

  for (genvar k = 0; k < LEVELS; k++) begin : g_feat_out
    assign o_feat[k] = {track_copy[k], pair_copy[k], copy_r[k]};
  end

  always_comb begin
    o_info           = out_info_r;
    o_info.valid     = info_valid_r;
    o_info.bank      = out_bank_r;
    o_info.run_first = out_run_first_r;
    o_info.vertex    = vertex;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Bit n-1 is set when copy k loaded n edges earlier
  logic [LEVELS-1:0][HOLD-1:0] since_load_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_load_r <= '0;
    end else begin
      for (int k = 0; k < LEVELS; k++) begin
        since_load_r[k] <= {since_load_r[k][HOLD-2:0], copy_load[k]};
      end
    end
  end

  // Copy k holds its event from the second to the eighth edge after its load
  logic [LEVELS-1:0] holding;

  for (genvar k = 0; k < LEVELS; k++) begin : g_holding
    assign holding[k] = |since_load_r[k][HOLD-1:1];
  end

  a_event_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_info.valid |-> !(|load_r[HOLD-2:0]));

  a_info_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holding[0] |-> $stable(o_info));

  a_info_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_info.valid == (|since_load_r[0]));

  for (genvar k = 0; k < LEVELS; k++) begin : g_copy_check
    a_copy_spacing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_load[k] |-> !(|since_load_r[k][HOLD-2:0]));

    a_copy_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) holding[k] |-> $stable(o_feat[k]));
  end

  if (!PAIRWISE_EN) begin : g_pair_off_check
    for (genvar k = 0; k < LEVELS; k++) begin : g_level
      a_pair_invalid :
      assert property (@(posedge i_clk) o_feat[k][F_TRACK0-1:F_PAIR0] == '0);
    end
  end

  for (genvar k = 0; k < LEVELS; k++) begin : g_track_check
    a_never_valid :
    assert property (@(posedge i_clk) o_feat[k][N_FEAT-1:F_TRACK0+TRACK_STORED] == '0);

    if (!TRACK_EN) begin : g_off
      a_track_invalid :
      assert property (@(posedge i_clk) o_feat[k][N_FEAT-1:F_TRACK0] == '0);
    end
  end

  // The vertex unit gives an invalid entry key 0
  if (TRACK_EN) begin : g_track_in_check
    for (genvar e = 0; e < TRACK_STORED; e++) begin : g_entry
      a_track_key_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        copy_load[0] && !i_track_feat[e].valid |-> (i_track_feat[e].key == '0));
    end
  end else begin : g_vertex_off_check
    a_vertex_zero :
    assert property (@(posedge i_clk) o_info.vertex == '0);
  end
`endif

endmodule
