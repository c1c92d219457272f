// =============================================================================
// gv_vertex_peak.sv : window sums, offsets and arg-max of the windows
// =============================================================================

module gv_vertex_peak
  import gv_pkg::*;
  import gv_vertex_pkg::*;
(
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_valid,
  input  logic        [      Z_BINS-1:0][BIN_SUM_W-1:0] i_bin_sum,
  output logic                                          o_exists,
  output logic signed [        Z0_W-1:0]                o_z_pv,
  output logic        [WINDOW_SUM_W-1:0]                o_peak
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned FIRST_GROUPS = Z_BINS / GROUP;
  localparam int unsigned SECOND_GROUPS = FIRST_GROUPS / GROUP;

  // Largest sum of four windows ordered by number, the lowest on a tie. All
  // six compares run side by side, so two tree levels cost one compare.
  function automatic window_t pick(input window_t [GROUP-1:0] cand);
    logic    [GROUP-1:0][GROUP-1:0] ge;
    logic    [GROUP-1:0]            win;
    window_t                        chosen;
    ge = '0;
    for (int i = 0; i < GROUP; i++) begin
      for (int j = i + 1; j < GROUP; j++) ge[i][j] = (cand[i].sum >= cand[j].sum);
    end
    for (int i = 0; i < GROUP; i++) begin
      win[i] = 1'b1;
      for (int j = 0; j < GROUP; j++) begin
        if (j < i) win[i] &= !ge[j][i];
        else if (j > i) win[i] &= ge[i][j];
      end
    end
    chosen = '0;
    for (int i = 0; i < GROUP; i++) chosen |= cand[i] & {$bits(window_t) {win[i]}};
    return chosen;
  endfunction

  // ===========================================================================
  // Present at 29: window sums and offsets
  // ===========================================================================

  // Neighbour compares, shared by the two windows that hold each bin pair
  logic [Z_BINS-2:0] above_next;
  logic [Z_BINS-2:0] below_next;

  for (genvar b = 0; b < Z_BINS - 1; b++) begin : g_pair
    assign above_next[b] = (i_bin_sum[b] > i_bin_sum[b+1]);
    assign below_next[b] = (i_bin_sum[b] < i_bin_sum[b+1]);
  end

  window_t [Z_BINS-1:0] window_nxt;
  window_t [Z_BINS-1:0] window_r;

  for (genvar w = 0; w < Z_BINS; w++) begin : g_window
    logic        [BIN_SUM_W-1:0] lower;
    logic        [BIN_SUM_W-1:0] upper;
    logic                        mid_ge_lower;
    logic                        mid_ge_upper;
    logic                        lower_ge_upper;
    logic signed [          1:0] offset;

    // Missing end bins count as empty, which can never beat a bin that exists
    if (w == 0) begin : g_first
      assign lower          = '0;
      assign mid_ge_lower   = 1'b1;
      assign lower_ge_upper = (i_bin_sum[w+1] == '0);
    end else begin : g_lower
      assign lower        = i_bin_sum[w-1];
      assign mid_ge_lower = !above_next[w-1];
    end

    if (w == Z_BINS - 1) begin : g_last
      assign upper          = '0;
      assign mid_ge_upper   = 1'b1;
      assign lower_ge_upper = 1'b1;
    end else begin : g_upper
      assign upper        = i_bin_sum[w+1];
      assign mid_ge_upper = !below_next[w];
    end

    if ((w != 0) && (w != Z_BINS - 1)) begin : g_inner
      assign lower_ge_upper = (lower >= upper);
    end

    // The middle bin wins a tie, then the lower one
    always_comb begin
      if (mid_ge_lower && mid_ge_upper) offset = 2'sd0;
      else if (lower_ge_upper) offset = -2'sd1;
      else offset = 2'sd1;
    end

    assign window_nxt[w].sum = WINDOW_SUM_W'(lower) + WINDOW_SUM_W'(i_bin_sum[w]) +
                               WINDOW_SUM_W'(upper);
    assign window_nxt[w].window = Z_BIN_W'(w);
    assign window_nxt[w].offset = offset;
    assign window_nxt[w].vertex_bin = Z_BIN_W'(w + int'(offset));
  end

  always_ff @(posedge i_clk) begin
    window_r <= window_nxt;
  end

  // ===========================================================================
  // Present at 30: arg-max over groups of four, twice
  // ===========================================================================

  window_t [ FIRST_GROUPS-1:0] first_best;
  window_t [SECOND_GROUPS-1:0] second_best_r;

  for (genvar g = 0; g < FIRST_GROUPS; g++) begin : g_first_group
    assign first_best[g] = pick(window_r[GROUP*g+:GROUP]);
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < SECOND_GROUPS; g++) second_best_r[g] <= pick(first_best[GROUP*g+:GROUP]);
  end

  // ===========================================================================
  // Present at 31: last arg-max, vertex position and peak
  // ===========================================================================

  window_t                        best;
  logic                           exists_nxt;
  logic                           exists_r;
  logic signed [        Z0_W-1:0] z_pv_r;
  logic        [WINDOW_SUM_W-1:0] peak_r;

  assign best = pick(second_best_r);
  assign exists_nxt = (best.sum != '0);

  always_ff @(posedge i_clk) begin
    exists_r <= exists_nxt;
    z_pv_r   <= exists_nxt ? bin_centre(best.vertex_bin) : '0;
    peak_r   <= best.sum;
  end

  assign o_exists = exists_r;
  assign o_z_pv   = z_pv_r;
  assign o_peak   = peak_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Bit n is the event's valid present at the unit's input plus n + 1 clocks
  logic [4:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[3:0], i_valid};
  end

  window_t best_r;

  always_ff @(posedge i_clk) begin
    best_r <= best;
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(valid_r));

  // Offsets are -1, 0 or +1, and the end windows never point outside
  for (genvar w = 0; w < Z_BINS; w++) begin : g_window_check
    a_offset_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] |-> (window_r[w].offset != -2'sd2) &&
                     (int'(window_r[w].vertex_bin) == w + int'(window_r[w].offset)));

    if (w == 0) begin : g_first
      a_first_inside :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[2] |-> (window_r[w].offset != -2'sd1));
    end

    if (w == Z_BINS - 1) begin : g_last
      a_last_inside :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[2] |-> (window_r[w].offset != 2'sd1));
    end

    // The chosen window's sum is not below any other, and is above every
    // lower window's. The window sums are held until the next event.
    a_peak_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[4] |-> (best_r.sum >= window_r[w].sum) &&
                     ((w >= int'(best_r.window)) || (best_r.sum > window_r[w].sum)));
  end

  a_peak_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[4] |-> (o_peak == best_r.sum) && (o_exists == (o_peak != '0)) &&
                   (o_z_pv == (o_exists ? bin_centre(
    best_r.vertex_bin
  ) : '0)) && (int'(best_r.vertex_bin) == int'(best_r.window) + int'(best_r.offset)));
`endif

endmodule
