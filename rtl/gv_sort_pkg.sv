// =============================================================================
// gv_sort_pkg.sv : pair indexing and bit counts of the sorter
// =============================================================================

package gv_sort_pkg;

  // Widest bit count of one adder tree, and its result width
  localparam int unsigned COUNT_TREE = 16;
  localparam int unsigned COUNT_TREE_W = $clog2(COUNT_TREE + 1);

  // Valid count of n objects after the compare stage: the count itself, or
  // the counts of the two halves when n needs more than one tree
  function automatic int unsigned compared_count_width(input int unsigned n);
    return n > COUNT_TREE ? 2 * COUNT_TREE_W : $clog2(n + 1);
  endfunction

  // Compares of an all-pairs matrix over n objects
  function automatic int unsigned pair_count(input int unsigned n);
    return n * (n - 1) / 2;
  endfunction

  // Upper-triangle pair index, i < j
  function automatic int unsigned pair_index(input int unsigned n, input int unsigned i,
                                             input int unsigned j);
    return i * n - i * (i + 1) / 2 + (j - i - 1);
  endfunction

  // Balanced four-level adder tree
  function automatic logic [COUNT_TREE_W-1:0] count_ones(input logic [COUNT_TREE-1:0] bits);
    logic [7:0][1:0] count2;
    logic [3:0][2:0] count4;
    logic [1:0][3:0] count8;
    for (int i = 0; i < 8; i++) count2[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 4; i++) count4[i] = {1'b0, count2[2*i]} + {1'b0, count2[2*i+1]};
    for (int i = 0; i < 2; i++) count8[i] = {1'b0, count4[2*i]} + {1'b0, count4[2*i+1]};
    return {1'b0, count8[0]} + {1'b0, count8[1]};
  endfunction

endpackage
