// =============================================================================
// gv_sort_select.sv : rank and select of the leading objects
// =============================================================================

module gv_sort_select
  import gv_pkg::*;
  import gv_sort_pkg::*;
#(
  parameter int unsigned N    = 16,
  parameter int unsigned LEAD = 2
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic                               i_valid,
  input  logic [          pair_count(N)-1:0] i_beat,
  input  obj_t [                      N-1:0] i_obj,
  input  logic [compared_count_width(N)-1:0] i_count,
  output obj_t [                   LEAD-1:0] o_lead,
  output logic [        $clog2(N + 1) - 1:0] o_count
);

  localparam int unsigned COUNT_W = $clog2(N + 1);

  // ===========================================================================
  // Beaten-by rows
  // ===========================================================================

  // Row j has bit i set when object i ranks ahead of object j
  logic [N-1:0][2*COUNT_TREE-1:0] beaten_by;

  always_comb begin
    beaten_by = '0;
    for (int j = 0; j < N; j++) begin
      for (int i = 0; i < N; i++) begin
        if (i < j) begin
          beaten_by[j][i] = i_beat[pair_index(N, i, j)];
        end else if (i > j) begin
          beaten_by[j][i] = !i_beat[pair_index(N, j, i)];
        end
      end
    end
  end

  // ===========================================================================
  // Rank, stage 2 and 3
  // ===========================================================================

  logic [LEAD-1:0][N-1:0] select;

  if (N > COUNT_TREE) begin : g_rank_split
    // Stage 2 counts the two 16-bit halves of a row apart, to keep the adder
    // depth of a 16-object rank, and registers which value below LEAD each
    // half has. Stage 3 combines the halves in two gate levels ahead of the
    // select.
    logic [N-1:0][LEAD-1:0] low_is_nxt;
    logic [N-1:0][LEAD-1:0] high_is_nxt;
    logic [N-1:0][LEAD-1:0] low_is_r;
    logic [N-1:0][LEAD-1:0] high_is_r;

    for (genvar j = 0; j < N; j++) begin : g_row
      logic [COUNT_TREE_W-1:0] low_count;
      logic [COUNT_TREE_W-1:0] high_count;

      assign low_count  = count_ones(beaten_by[j][COUNT_TREE-1:0]);
      assign high_count = count_ones(beaten_by[j][2*COUNT_TREE-1:COUNT_TREE]);

      for (genvar r = 0; r < LEAD; r++) begin : g_value
        assign low_is_nxt[j][r]  = (low_count == COUNT_TREE_W'(r));
        assign high_is_nxt[j][r] = (high_count == COUNT_TREE_W'(r));
      end
    end

    always_ff @(posedge i_clk) begin
      low_is_r  <= low_is_nxt;
      high_is_r <= high_is_nxt;
    end

    always_comb begin
      select = '0;
      for (int r = 0; r < LEAD; r++) begin
        for (int j = 0; j < N; j++) begin
          for (int x = 0; x <= r; x++) begin
            select[r][j] |= low_is_r[j][x] && high_is_r[j][r-x];
          end
        end
      end
    end
  end else begin : g_rank
    logic [LEAD-1:0][N-1:0] select_nxt;
    logic [LEAD-1:0][N-1:0] select_r;
    logic                   unused_rows;

    for (genvar j = 0; j < N; j++) begin : g_row
      logic [COUNT_TREE_W-1:0] rank;

      assign rank = count_ones(beaten_by[j][COUNT_TREE-1:0]);

      for (genvar r = 0; r < LEAD; r++) begin : g_select
        assign select_nxt[r][j] = (rank == COUNT_TREE_W'(r));
      end
    end

    always_ff @(posedge i_clk) begin
      select_r <= select_nxt;
    end

    assign select      = select_r;
    assign unused_rows = ^beaten_by;
  end

  // ===========================================================================
  // Payload and count
  // ===========================================================================

  logic [COUNT_W-1:0] count;

  // Halves of a wide count from the compare stage
  if (N > COUNT_TREE) begin : g_count_wide
    logic [COUNT_TREE_W-1:0] low_count;
    logic [COUNT_TREE_W-1:0] high_count;

    assign {high_count, low_count} = i_count;
    assign count                   = COUNT_W'(low_count) + COUNT_W'(high_count);
  end else begin : g_count
    assign count = i_count;
  end

  obj_t [N-1:0]              obj_r;
  logic [  1:0][COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    obj_r   <= i_obj;
    count_r <= {count_r[0], count};
  end

  assign o_count = count_r[1];

  // ===========================================================================
  // AND-OR select, stage 3
  // ===========================================================================

  obj_t [LEAD-1:0] lead_nxt;
  obj_t [LEAD-1:0] lead_r;

  always_comb begin
    lead_nxt = '0;
    for (int r = 0; r < LEAD; r++) begin
      for (int j = 0; j < N; j++) begin
        lead_nxt[r] |= obj_r[j] & {$bits(obj_t) {select[r][j]}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lead_r <= lead_nxt;
  end

  assign o_lead = lead_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (LEAD < 1 || LEAD > N || N > 2 * COUNT_TREE) begin : g_bad_size
    $error("gv_sort_select: N must be up to 32 and LEAD 1 to N");
  end

`ifndef SYNTHESIS
  // Full ranks, from the beat matrix
  logic [N-1:0][COUNT_W-1:0] rank_full;
  logic [N-1:0]              rank_seen;

  always_comb begin
    rank_seen = '0;
    for (int j = 0; j < N; j++) begin
      rank_full[j] = '0;
      for (int i = 0; i < N; i++) rank_full[j] += COUNT_W'(beaten_by[j][i]);
      for (int r = 0; r < N; r++) rank_seen[r] |= (rank_full[j] == COUNT_W'(r));
    end
  end

  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid;
  end

  // Every rank is taken once
  a_rank_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (&rank_seen));

  // Valid objects take the ranks below their count
  for (genvar j = 0; j < N; j++) begin : g_rank_check
    a_rank_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_obj[j].valid == (rank_full[j] < count)));
  end

  // One object per leading rank
  for (genvar r = 0; r < LEAD; r++) begin : g_select_check
    logic [N-1:0] select_row;

    assign select_row = select[r];

    a_select_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> $onehot(select_row));
  end
`endif

endmodule
