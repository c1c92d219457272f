// =============================================================================
// gv_vertex_hist.sv : z0 bin sums of one part of the histogram
// =============================================================================

module gv_vertex_hist
  import gv_pkg::*;
  import gv_vertex_pkg::*;
#(
  parameter int unsigned BIN0 = 0,
  parameter int unsigned BINS = Z_BINS / 4
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  input  logic                                      i_valid,
  input  track_hist_t [N_TRACKS-1:0]                i_hist,
  output logic        [    BINS-1:0][BIN_SUM_W-1:0] o_bin_sum
);

  // ===========================================================================
  // Present at 27: masked weights and carry-save reduction
  // ===========================================================================

  logic [BINS-1:0][BIN_SUM_W-1:0] save_sum_r;
  logic [BINS-1:0][BIN_SUM_W-1:0] save_carry_r;

  for (genvar b = 0; b < BINS; b++) begin : g_bin
    localparam logic [Z_BIN_W-1:0] BIN = Z_BIN_W'(BIN0 + b);

    logic [ N_TRACKS-1:0][BIN_SUM_W-1:0] masked;
    logic [BIN_SUM_W-1:0]                save_sum;
    logic [BIN_SUM_W-1:0]                save_carry;

    for (genvar t = 0; t < N_TRACKS; t++) begin : g_track
      assign masked[t] = (i_hist[t].bin == BIN) ? BIN_SUM_W'(i_hist[t].weight) : '0;
    end

    // Every bin sum is below 2^BIN_SUM_W, at most N_TRACKS full weights
    gv_vertex_csa #(
      .OPERANDS(N_TRACKS),
      .WIDTH   (BIN_SUM_W)
    ) u_csa (
      .i_operand(masked),
      .o_sum    (save_sum),
      .o_carry  (save_carry)
    );

    always_ff @(posedge i_clk) begin
      save_sum_r[b]   <= save_sum;
      save_carry_r[b] <= save_carry;
    end
  end

  // ===========================================================================
  // Present at 28: carry-propagate add
  // ===========================================================================

  logic [BINS-1:0][BIN_SUM_W-1:0] bin_sum_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BINS; b++) bin_sum_r[b] <= save_sum_r[b] + save_carry_r[b];
  end

  assign o_bin_sum = bin_sum_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[0], i_valid};
  end

  // Weight of the tracks whose bin lies in this part, and the sum of its bins
  logic [31:0] part_weight;
  logic [31:0] part_sum;

  always_comb begin
    part_weight = '0;
    for (int t = 0; t < N_TRACKS; t++) begin
      if ((32'(i_hist[t].bin) - BIN0) < BINS) part_weight += 32'(i_hist[t].weight);
    end
    part_sum = '0;
    for (int b = 0; b < BINS; b++) part_sum += 32'(o_bin_sum[b]);
  end

  // Held inputs, so the weight two clocks back is still the same event's
  a_weight_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> (part_sum == $past(
    part_weight, 2
  )));

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(valid_r));
`endif

endmodule
