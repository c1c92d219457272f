// =============================================================================
// gv_vertex_assoc.sv : leading tracks, association and track features
// =============================================================================

module gv_vertex_assoc
  import gv_pkg::*;
  import gv_vertex_pkg::*;
(
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  input  logic                                            i_valid,
  input  track_held_t [    N_TRACKS-1:0]                  i_track,
  input  logic        [ ETA_REGIONS-1:0][ASSOC_WIN_W-1:0] i_assoc_window,
  input  logic                                            i_exists,
  input  logic signed [        Z0_W-1:0]                  i_z_pv,
  input  logic        [WINDOW_SUM_W-1:0]                  i_peak,
  output track_feat_t                                     o_track_feat,
  output vertex_sum_t                                     o_vertex
);

  localparam int unsigned PT_SUM_W = TRACK_PT_W + $clog2(N_TRACKS);
  localparam int unsigned Z_LIMIT_W = Z0_W + 2;
  localparam int unsigned DZ_W = Z0_W + 1;
  localparam int unsigned LEAD_PAIRS = N_TRACKS / 2;
  localparam int unsigned LEAD_GROUPS = LEAD_PAIRS / 2;
  localparam int unsigned LEAD_LEVELS = $clog2(LEAD_GROUPS);
  localparam int unsigned LEAD_SLOTS = 1 << LEAD_LEVELS;
  localparam int unsigned STAGES = VERTEX_AT - TRACK_USE_AT;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [KEY_W-1:0] saturate(input logic [PT_SUM_W-1:0] sum);
    return (sum[PT_SUM_W-1:KEY_W] != '0) ? {KEY_W{1'b1}} : sum[KEY_W-1:0];
  endfunction

  function automatic feat_t make_feat(input logic valid, input logic [KEY_W-1:0] key);
    feat_t feat;
    feat.valid = valid;
    feat.key   = valid ? key : '0;
    return feat;
  endfunction

  // Balanced adder tree over the bits, padded to a power of two
  function automatic logic [TRACK_COUNT_W-1:0] count_ones(input logic [N_TRACKS-1:0] bits);
    localparam int unsigned PADDED = 1 << $clog2(N_TRACKS);
    logic [PADDED-1:0][TRACK_COUNT_W:0] count;
    count = '0;
    for (int t = 0; t < N_TRACKS; t++) count[t] = (TRACK_COUNT_W + 1)'(bits[t]);
    for (int span = 1; span < PADDED; span *= 2) begin
      for (int i = 0; i < PADDED; i += 2 * span) count[i] = count[i] + count[i+span];
    end
    return count[0][TRACK_COUNT_W-1:0];
  endfunction

  // Usable first, then higher pT. The lower group holds the lower track
  // numbers, so it wins every tie.
  function automatic logic beats(input logic [TRACK_PT_W:0] low, input logic [TRACK_PT_W:0] high);
    return low >= high;
  endfunction

  function automatic lead_pair_t merge(input lead_pair_t low, input lead_pair_t high);
    lead_pair_t best;
    if (beats({low.first.usable, low.first.pt}, {high.first.usable, high.first.pt})) begin
      best.first = low.first;
      if (beats({low.second.usable, low.second.pt}, {high.first.usable, high.first.pt}))
        best.second = low.second;
      else best.second = high.first;
    end else begin
      best.first = high.first;
      if (beats({low.first.usable, low.first.pt}, {high.second.usable, high.second.pt}))
        best.second = low.first;
      else best.second = high.second;
    end
    return best;
  endfunction

  // ===========================================================================
  // Event valid
  // ===========================================================================

  // Bit n is the event's valid present at TRACK_USE_AT + 1 + n
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], i_valid};
  end

  // ===========================================================================
  // Present at 27: association limits, usable count and pT, leading pairs
  // ===========================================================================

  // The track data is held until the next event, so every register below
  // keeps its event's value at least until the features are registered
  logic [N_TRACKS-1:0][Z_LIMIT_W-1:0] low_r;
  logic [N_TRACKS-1:0][Z_LIMIT_W-1:0] high_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < N_TRACKS; t++) begin
      low_r[t]  <= Z_LIMIT_W'(i_track[t].z0) - Z_LIMIT_W'(i_assoc_window[i_track[t].region]);
      high_r[t] <= Z_LIMIT_W'(i_track[t].z0) + Z_LIMIT_W'(i_assoc_window[i_track[t].region]);
    end
  end

  logic [N_TRACKS-1:0]               usable;
  logic [N_TRACKS-1:0][PT_SUM_W-1:0] usable_pt;
  logic [PT_SUM_W-1:0]               usable_save_sum;
  logic [PT_SUM_W-1:0]               usable_save_carry;

  for (genvar t = 0; t < N_TRACKS; t++) begin : g_usable
    assign usable[t]    = i_track[t].usable;
    assign usable_pt[t] = usable[t] ? PT_SUM_W'(i_track[t].pt) : '0;
  end

  gv_vertex_csa #(
    .OPERANDS(N_TRACKS),
    .WIDTH   (PT_SUM_W)
  ) u_usable_csa (
    .i_operand(usable_pt),
    .o_sum    (usable_save_sum),
    .o_carry  (usable_save_carry)
  );

  logic [TRACK_COUNT_W-1:0] usable_count_r;
  logic [     PT_SUM_W-1:0] usable_sum_r;
  logic [     PT_SUM_W-1:0] usable_carry_r;

  always_ff @(posedge i_clk) begin
    usable_count_r <= count_ones(usable);
    usable_sum_r   <= usable_save_sum;
    usable_carry_r <= usable_save_carry;
  end

  // Two leading tracks of each group of four
  lead_pair_t [LEAD_GROUPS-1:0] group_nxt;
  lead_pair_t [LEAD_GROUPS-1:0] group_r;

  lead_cand_t [N_TRACKS-1:0] cand;
  lead_pair_t [LEAD_PAIRS-1:0] pair;

  for (genvar t = 0; t < N_TRACKS; t++) begin : g_cand
    assign cand[t].usable = i_track[t].usable;
    assign cand[t].pt     = i_track[t].pt;
    assign cand[t].index  = TRACK_IDX_W'(t);
  end

  for (genvar p = 0; p < LEAD_PAIRS; p++) begin : g_pair
    logic low_first;

    assign low_first = beats(
      {cand[2*p].usable, cand[2*p].pt}, {cand[2*p+1].usable, cand[2*p+1].pt}
    );
    assign pair[p].first = low_first ? cand[2*p] : cand[2*p+1];
    assign pair[p].second = low_first ? cand[2*p+1] : cand[2*p];
  end

  always_comb begin
    for (int g = 0; g < LEAD_GROUPS; g++) group_nxt[g] = merge(pair[2*g], pair[2*g+1]);
  end

  always_ff @(posedge i_clk) begin
    group_r <= group_nxt;
  end

  // ===========================================================================
  // Present at 28: leading tracks and the usable pT sum
  // ===========================================================================

  // Empty slots rank below every track, so they never win a merge
  lead_pair_t              lead_top;
  lead_track_t [      1:0] lead_nxt;
  lead_track_t [      1:0] lead_r;
  logic        [KEY_W-1:0] usable_pt_r;

  always_comb begin
    lead_pair_t [LEAD_SLOTS-1:0] slot;
    slot = '0;
    slot[LEAD_GROUPS-1:0] = group_r;
    for (int span = 1; span < LEAD_SLOTS; span *= 2) begin
      for (int i = 0; i < LEAD_SLOTS; i += 2 * span) slot[i] = merge(slot[i], slot[i+span]);
    end
    lead_top = slot[0];
  end

  always_comb begin
    lead_nxt[0].valid = lead_top.first.usable;
    lead_nxt[0].pt    = lead_top.first.pt;
    lead_nxt[0].eta   = i_track[lead_top.first.index].eta;
    lead_nxt[0].phi   = i_track[lead_top.first.index].phi;
    lead_nxt[0].z0    = i_track[lead_top.first.index].z0;
    lead_nxt[1].valid = lead_top.second.usable;
    lead_nxt[1].pt    = lead_top.second.pt;
    lead_nxt[1].eta   = i_track[lead_top.second.index].eta;
    lead_nxt[1].phi   = i_track[lead_top.second.index].phi;
    lead_nxt[1].z0    = i_track[lead_top.second.index].z0;
  end

  always_ff @(posedge i_clk) begin
    lead_r      <= lead_nxt;
    usable_pt_r <= saturate(usable_sum_r + usable_carry_r);
  end

  // ===========================================================================
  // Present at 32: association and distances of the leading tracks
  // ===========================================================================

  // The association bits and the masked pT are registered before the sum,
  // because z_PV and the pT arrive from other units late in the clock
  logic signed [Z_LIMIT_W-1:0] z_pv_wide;
  logic        [ N_TRACKS-1:0] assoc;

  assign z_pv_wide = Z_LIMIT_W'(i_z_pv);

  for (genvar t = 0; t < N_TRACKS; t++) begin : g_assoc
    logic signed [Z_LIMIT_W-1:0] low;
    logic signed [Z_LIMIT_W-1:0] high;

    assign low = low_r[t];
    assign high = high_r[t];
    assign assoc[t] = i_exists && usable[t] && (low <= z_pv_wide) && (z_pv_wide <= high);
  end

  // |z0 - z_PV| is at most 4064, so it fits Z0_W bits unsigned
  logic [1:0][Z0_W-1:0] lead_dz;

  for (genvar k = 0; k < 2; k++) begin : g_lead_dz
    logic signed [DZ_W-1:0] diff;

    assign diff = DZ_W'(lead_r[k].z0) - DZ_W'(i_z_pv);
    assign lead_dz[k] = diff[DZ_W-1] ? Z0_W'(-diff) : Z0_W'(diff);
  end

  logic [N_TRACKS-1:0]                 assoc_r;
  logic [N_TRACKS-1:0][TRACK_PT_W-1:0] assoc_pt_r;
  logic [         1:0][      Z0_W-1:0] lead_dz_r;

  always_ff @(posedge i_clk) begin
    assoc_r   <= assoc;
    lead_dz_r <= lead_dz;
    for (int t = 0; t < N_TRACKS; t++) assoc_pt_r[t] <= assoc[t] ? i_track[t].pt : '0;
  end

  // ===========================================================================
  // Present at 33: associated count and pT sum
  // ===========================================================================

  logic [     N_TRACKS-1:0][PT_SUM_W-1:0] assoc_pt;
  logic [     PT_SUM_W-1:0]               assoc_save_sum;
  logic [     PT_SUM_W-1:0]               assoc_save_carry;
  logic [TRACK_COUNT_W-1:0]               assoc_count;
  logic [        KEY_W-1:0]               assoc_pt_key;

  for (genvar t = 0; t < N_TRACKS; t++) begin : g_assoc_pt
    assign assoc_pt[t] = PT_SUM_W'(assoc_pt_r[t]);
  end

  gv_vertex_csa #(
    .OPERANDS(N_TRACKS),
    .WIDTH   (PT_SUM_W)
  ) u_assoc_csa (
    .i_operand(assoc_pt),
    .o_sum    (assoc_save_sum),
    .o_carry  (assoc_save_carry)
  );

  assign assoc_count  = count_ones(assoc_r);
  assign assoc_pt_key = saturate(assoc_save_sum + assoc_save_carry);

  // ===========================================================================
  // Feature keys and vertex summary
  // ===========================================================================

  track_feat_t feat_nxt;
  track_feat_t feat_r;
  vertex_sum_t vertex_nxt;
  vertex_sum_t vertex_r;

  always_comb begin
    logic [KEY_W-1:0] peak_key;
    logic             any_usable;
    peak_key = (i_peak > WINDOW_SUM_W'({KEY_W{1'b1}})) ? {KEY_W{1'b1}} : i_peak[KEY_W-1:0];
    any_usable = (usable_count_r != '0);

    feat_nxt = '0;
    feat_nxt[TF_ZPV] = make_feat(i_exists, z0_key(i_z_pv));
    feat_nxt[TF_PEAK] = make_feat(i_exists, peak_key);
    feat_nxt[TF_ASSOC_N] = make_feat(i_exists, KEY_W'(assoc_count));
    feat_nxt[TF_ASSOC_PT] = make_feat(i_exists, assoc_pt_key);
    feat_nxt[TF_USABLE_N] = make_feat(any_usable, KEY_W'(usable_count_r));
    feat_nxt[TF_USABLE_PT] = make_feat(any_usable, usable_pt_r);
    for (int k = 0; k < 2; k++) begin
      feat_nxt[TF_LEAD0+4*k+LEAD_PT] = make_feat(lead_r[k].valid, lead_r[k].pt);
      feat_nxt[TF_LEAD0+4*k+LEAD_ETA] = make_feat(lead_r[k].valid, eta_key(lead_r[k].eta));
      feat_nxt[TF_LEAD0+4*k+LEAD_PHI] = make_feat(lead_r[k].valid, phi_key(lead_r[k].phi));
      feat_nxt[TF_LEAD0+4*k+LEAD_DZ] = make_feat(lead_r[k].valid && i_exists, KEY_W'(lead_dz_r[k]));
    end

    vertex_nxt.z_pv        = i_z_pv;
    vertex_nxt.peak        = i_peak;
    vertex_nxt.assoc_count = assoc_count;
  end

  // Held until the next event's features. An event in flight at a reset
  // never reaches them.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && valid_r[STAGES-2]) begin
      feat_r   <= feat_nxt;
      vertex_r <= vertex_nxt;
    end
  end

  assign o_track_feat = feat_r;
  assign o_vertex     = vertex_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(valid_r));

  logic out_valid;

  assign out_valid = valid_r[STAGES-1];

  a_assoc_le_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> (o_vertex.assoc_count <= o_track_feat[TF_USABLE_N].key[TRACK_COUNT_W-1:0]));

  a_assoc_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> (o_vertex.assoc_count <= TRACK_COUNT_W'(N_TRACKS)));

  a_no_vertex :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && !o_track_feat[TF_ZPV].valid |->
      (o_vertex == '0) && !o_track_feat[TF_PEAK].valid && !o_track_feat[TF_ASSOC_N].valid &&
      !o_track_feat[TF_ASSOC_PT].valid);

  a_vertex_needs_usable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && o_track_feat[TF_ZPV].valid |-> o_track_feat[TF_USABLE_N].valid);

  a_lead_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid && lead_r[1].valid |-> lead_r[0].valid && (lead_r[0].pt >= lead_r[1].pt));

  a_lead_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> (lead_r[0].valid == (usable_count_r != '0)) &&
                  (lead_r[1].valid == (usable_count_r > TRACK_COUNT_W'(1))));

  a_never_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid |-> (o_track_feat[N_TRACK_FEAT-1:TF_LEAD1+4] == '0));

  a_output_hold :
  assert property (@(posedge i_clk) !(i_rst_n && valid_r[STAGES-2]) |=> $stable(
    o_track_feat
  ) && $stable(
    o_vertex
  ));

  // Two different tracks lead
  a_lead_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[0] && lead_top.second.usable |-> (lead_top.first.index != lead_top.second.index));
`endif

endmodule
