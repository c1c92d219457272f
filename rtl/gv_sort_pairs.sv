// =============================================================================
// gv_sort_pairs.sv : all-pairs pT compare of one object type
// =============================================================================

module gv_sort_pairs
  import gv_pkg::*;
  import gv_sort_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input  logic                               i_clk,
  input  obj_t [                      N-1:0] i_obj,
  output logic [          pair_count(N)-1:0] o_beat,
  output obj_t [                      N-1:0] o_obj,
  output logic [compared_count_width(N)-1:0] o_count
);

  localparam int unsigned COMPARES = pair_count(N);
  localparam int unsigned COUNT_W = compared_count_width(N);

  // ===========================================================================
  // Valid count
  // ===========================================================================

  logic [2*COUNT_TREE-1:0] valid_bits;
  logic [     COUNT_W-1:0] count_nxt;

  always_comb begin
    valid_bits = '0;
    for (int i = 0; i < N; i++) valid_bits[i] = i_obj[i].valid;
  end

  // Two halves, added in the next stage
  if (N > COUNT_TREE) begin : g_count_wide
    assign count_nxt = {
      count_ones(valid_bits[2*COUNT_TREE-1:COUNT_TREE]), count_ones(valid_bits[COUNT_TREE-1:0])
    };
  end else begin : g_count
    logic unused_bits;

    assign count_nxt   = COUNT_W'(count_ones(valid_bits[COUNT_TREE-1:0]));
    assign unused_bits = ^valid_bits[2*COUNT_TREE-1:COUNT_TREE];
  end

  // ===========================================================================
  // Upper-triangle compares
  // ===========================================================================

  logic [COMPARES-1:0] beat_nxt;

  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = i + 1; j < N; j++) begin : g_col
      localparam int unsigned PAIR = pair_index(N, i, j);

      logic        valid_i;
      logic        valid_j;
      logic [15:0] pt_i;
      logic [15:0] pt_j;

      assign valid_i = i_obj[i].valid;
      assign valid_j = i_obj[j].valid;
      assign pt_i    = i_obj[i].pt;
      assign pt_j    = i_obj[j].pt;

      // Ties go to the lower slot
      assign beat_nxt[PAIR] = (valid_i && !valid_j) || ((valid_i == valid_j) && (pt_i >= pt_j));
    end
  end

  // ===========================================================================
  // Stage register
  // ===========================================================================

  logic [COMPARES-1:0] beat_r;
  obj_t [       N-1:0] obj_r;
  logic [ COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    beat_r  <= beat_nxt;
    obj_r   <= i_obj;
    count_r <= count_nxt;
  end

  assign o_beat  = beat_r;
  assign o_obj   = obj_r;
  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (N < 2 || N > 2 * COUNT_TREE) begin : g_bad_size
    $error("gv_sort_pairs: N must be 2 to 32");
  end

`ifndef SYNTHESIS
  // The compares order the objects, with no cycle among any three
  logic transitive;

  always_comb begin
    logic beat_ij;
    logic beat_jk;
    logic beat_ik;
    transitive = 1'b1;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        for (int k = j + 1; k < N; k++) begin
          beat_ij = beat_nxt[pair_index(N, i, j)];
          beat_jk = beat_nxt[pair_index(N, j, k)];
          beat_ik = beat_nxt[pair_index(N, i, k)];
          transitive &= !(beat_ij == beat_jk && beat_ik != beat_ij);
        end
      end
    end
  end

  a_order_transitive :
  assert property (@(posedge i_clk) transitive);
`endif

endmodule
