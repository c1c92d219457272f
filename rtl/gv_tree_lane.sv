// =============================================================================
// gv_tree_lane.sv : eight-tree walk and per-class leaf sums
// =============================================================================

module gv_tree_lane
  import gv_pkg::*;
(
  input  logic                                                          i_clk,
  input  logic                                                          i_rst_n,
  input  logic                                                          i_start_early,
  input  logic                                                          i_start_bank,
  input  feat_vec_t  [     LEVELS-1:0]                                  i_feat,
  output logic       [     LEVELS-1:0]                                  o_rd_en,
  output logic       [     LEVELS-1:0]                                  o_rd_bank,
  output logic       [     LEVELS-1:0][   NODE_ADDR_W-1:0]              o_rd_addr,
  output logic                                                          o_leaf_rd_en,
  output logic                                                          o_leaf_rd_bank,
  output logic       [NODE_ADDR_W-1:0]                                  o_leaf_rd_addr,
  input  node_t                                                         i_rd_root,
  input  node_pair_t [     LEVELS-1:1]                                  i_rd_pair,
  input  leaf_row_t                                                     i_rd_leaf,
  input  logic       [            1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] i_class,
  output logic                                                          o_valid,
  output lane_sum_t                                                     o_sum
);

  localparam int unsigned LAST_LEVEL = LEVELS - 1;
  localparam logic [TREE_W-1:0] LAST_TREE = TREE_W'(TREES_PER_LANE - 1);

  // ===========================================================================
  // Tree sequencer
  // ===========================================================================

  // The level-0 read of every tree comes straight from these registers, loaded
  // from the start one clock ahead of the first root read. A start shared by
  // every lane would otherwise reach the lane tables through the read select,
  // past their input budget.
  logic              root_en_r;
  logic [TREE_W-1:0] root_tree_r;
  logic              root_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_en_r   <= 1'b0;
      root_tree_r <= '0;
    end else if (i_start_early) begin
      root_en_r   <= 1'b1;
      root_tree_r <= '0;
    end else if (root_en_r) begin
      root_en_r   <= (root_tree_r != LAST_TREE);
      root_tree_r <= root_tree_r + TREE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_early) begin
      root_bank_r <= i_start_bank;
    end
  end

  // ===========================================================================
  // Level walk
  // ===========================================================================

  // Level k reads its node (the root, or the sibling pair of its parent) in
  // one clock, selects the node and both features in the next, and combines
  // in the third, which is also the read clock of level k + 1.
  logic  [LEVELS-1:0]                  rd_en;
  logic  [LEVELS-1:0]                  rd_bank;
  logic  [LEVELS-1:0][NODE_ADDR_W-1:0] rd_addr;

  logic  [LEVELS-1:0]                  select_en_r;
  logic  [LEVELS-1:0]                  select_bank_r;
  logic  [LEVELS-1:0][NODE_ADDR_W-1:0] select_addr_r;

  logic  [LEVELS-1:0]                  combine_en_r;
  logic  [LEVELS-1:0]                  combine_bank_r;
  logic  [LEVELS-1:0][NODE_ADDR_W-1:0] combine_addr_r;

  node_t [LEVELS-1:0]                  node;
  logic  [LEVELS-1:0][NODE_ADDR_W-1:0] node_addr;
  feat_t [LEVELS-1:0]                  feat_a;
  feat_t [LEVELS-1:0]                  feat_b;
  logic  [LEVELS-1:0]                  go_right;
  logic  [LEVELS-2:0]                  dir_r;

  assign rd_en[0] = root_en_r;
  assign rd_bank[0] = root_bank_r;
  assign rd_addr[0] = NODE_ADDR_W'(root_tree_r);

  // A pair is addressed by its parent, which level k - 1 combines meanwhile
  assign rd_en[LEVELS-1:1] = combine_en_r[LEVELS-2:0];
  assign rd_bank[LEVELS-1:1] = combine_bank_r[LEVELS-2:0];
  assign rd_addr[LEVELS-1:1] = combine_addr_r[LEVELS-2:0];

  assign o_rd_en = rd_en;
  assign o_rd_bank = rd_bank;
  assign o_rd_addr = rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_en_r  <= '0;
      combine_en_r <= '0;
    end else begin
      select_en_r  <= rd_en;
      combine_en_r <= select_en_r;
    end
  end

  // Node select
  assign node[0] = i_rd_root;
  assign node_addr[0] = select_addr_r[0];

  for (genvar k = 1; k < LEVELS; k++) begin : g_child
    assign node[k] = dir_r[k-1] ? i_rd_pair[k].right : i_rd_pair[k].left;
    assign node_addr[k] = {select_addr_r[k][NODE_ADDR_W-2:0], dir_r[k-1]};
  end

  // Feature select. Indices 0 to 127 go through a 128-to-1 select on the low
  // index bits, beside a 16-to-1 select of the track group, and the top bit
  // picks one of them. Indices past the track group select an entry that is
  // never valid, with key 0.
  localparam int unsigned LOW_ENTRIES = 1 << (FEAT_IDX_W - 1);
  localparam int unsigned HIGH_ENTRIES = N_FEAT - LOW_ENTRIES;
  localparam int unsigned HIGH_W = $clog2(HIGH_ENTRIES);

  function automatic feat_t feature_select(input feat_vec_t copy,
                                           input logic [FEAT_IDX_W-1:0] index);
    feat_t                  low;
    feat_t                  high;
    feat_t                  selected;
    logic  [FEAT_IDX_W-1:0] high_index;
    high_index = FEAT_IDX_W'(LOW_ENTRIES) | FEAT_IDX_W'(index[HIGH_W-1:0]);
    low        = copy[index[FEAT_IDX_W-2:0]];
    high       = copy[high_index];
    selected   = '0;
    if (!index[FEAT_IDX_W-1]) begin
      selected = low;
    end else if (index[FEAT_IDX_W-2:HIGH_W] == '0) begin
      selected = high;
    end
    return selected;
  endfunction

  if (N_FEAT <= LOW_ENTRIES || HIGH_ENTRIES != (1 << HIGH_W)) begin : g_select_check
    $error("the feature select needs a power-of-two group above the low entries");
  end

  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      feat_a[k] = feature_select(i_feat[k], node[k].fidx_a);
      feat_b[k] = feature_select(i_feat[k], node[k].fidx_b);
    end
  end

  for (genvar k = 0; k < LEVELS; k++) begin : g_node
    gv_tree_node u_node (
      .i_clk   (i_clk),
      .i_en    (select_en_r[k]),
      .i_node  (node[k]),
      .i_feat_a(feat_a[k]),
      .i_feat_b(feat_b[k]),
      .o_right (go_right[k])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LEVELS; k++) begin
      if (rd_en[k]) begin
        select_bank_r[k] <= rd_bank[k];
        select_addr_r[k] <= rd_addr[k];
      end
      if (select_en_r[k]) begin
        combine_bank_r[k] <= select_bank_r[k];
        combine_addr_r[k] <= node_addr[k];
      end
    end
    for (int k = 0; k < LEVELS - 1; k++) begin
      if (combine_en_r[k]) begin
        dir_r[k] <= go_right[k];
      end
    end
  end

  // ===========================================================================
  // Leaf select
  // ===========================================================================

  // The leaf row is read in level 5's select clock, from the node address
  assign o_leaf_rd_en   = select_en_r[LAST_LEVEL];
  assign o_leaf_rd_bank = select_bank_r[LAST_LEVEL];
  assign o_leaf_rd_addr = node_addr[LAST_LEVEL];

  logic [ TREE_W-1:0] leaf_tree;
  logic               leaf_en_r;
  logic               last_r;
  logic [ TREE_W-1:0] leaf_tree_r;
  logic [ LEAF_W-1:0] leaf_r;
  logic [CLASS_W-1:0] leaf_class_r;

  assign leaf_tree = combine_addr_r[LAST_LEVEL][NODE_ADDR_W-1-:TREE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_en_r <= 1'b0;
      last_r    <= 1'b0;
    end else begin
      leaf_en_r <= combine_en_r[LAST_LEVEL];
      last_r    <= combine_en_r[LAST_LEVEL] && (leaf_tree == LAST_TREE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (combine_en_r[LAST_LEVEL]) begin
      leaf_tree_r  <= leaf_tree;
      leaf_r       <= go_right[LAST_LEVEL] ? i_rd_leaf.right : i_rd_leaf.left;
      leaf_class_r <= i_class[combine_bank_r[LAST_LEVEL]][leaf_tree];
    end
  end

  // ===========================================================================
  // Class sums of trees 0 to 6
  // ===========================================================================

  logic [LANE_SUM_W-1:0]                 leaf_ext;
  logic [   N_CLASS-1:0][LANE_SUM_W-1:0] sum_nxt;
  logic [   N_CLASS-1:0][LANE_SUM_W-1:0] sum_r;

  assign leaf_ext = {{(LANE_SUM_W - LEAF_W) {leaf_r[LEAF_W-1]}}, leaf_r};

  always_comb begin
    for (int c = 0; c < N_CLASS; c++) begin
      sum_nxt[c] = (leaf_tree_r == '0) ? '0 : sum_r[c];
      if (leaf_class_r == CLASS_W'(c)) begin
        sum_nxt[c] = sum_nxt[c] + leaf_ext;
      end
    end
  end

  // Unlike the other data registers, the sums are reset. Tree 0 of each event
  // drops the old sum through a select, but synthesis merges that select into
  // the adder's gates, where an x in the old sum does not cancel. Without the
  // reset, a netlist simulation started from x keeps x in the sums.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else if (leaf_en_r && (leaf_tree_r != LAST_TREE)) begin
      sum_r <= sum_nxt;
    end
  end

  assign o_valid          = last_r;
  assign o_sum.class_sum  = sum_r;
  assign o_sum.last_leaf  = leaf_r;
  assign o_sum.last_class = leaf_class_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned LANE_DEPTH = LEAF_AT - START_AT;
  localparam int unsigned LEAF_READ = 2 * LEVELS - 1;

  // Early start and its bank, index d is d clocks ago
  logic [LANE_DEPTH+1:1] chk_early_r;
  logic [LANE_DEPTH+1:1] chk_early_bank_r;
  logic [  LANE_DEPTH:0] chk_start;
  logic [  LANE_DEPTH:0] chk_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_early_r <= '0;
    end else begin
      chk_early_r <= {chk_early_r[LANE_DEPTH:1], i_start_early};
    end
    chk_early_bank_r <= {chk_early_bank_r[LANE_DEPTH:1], i_start_bank};
  end

  // The start of the plan, one clock after the early start
  assign chk_start = chk_early_r;
  assign chk_bank  = chk_early_bank_r;

  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_early |-> !(|chk_early_r[TREES_PER_LANE-1:1]));

  // Level k of tree t reads at 2k + t, the root at address t and a pair at
  // (t << (k - 1)) | n, n being the parent
  for (genvar k = 0; k < LEVELS; k++) begin : g_chk_level
    localparam int unsigned PATH_BITS = (k == 0) ? 0 : k - 1;

    a_rd_en_plan :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_en[k] == (|chk_start[2*k+TREES_PER_LANE-1:2*k]));

    for (genvar t = 0; t < TREES_PER_LANE; t++) begin : g_tree
      a_rd_tree :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chk_start[2*k+t] |-> ((o_rd_addr[k] >> PATH_BITS) == NODE_ADDR_W'(t)));

      a_rd_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chk_start[2*k+t] |-> (o_rd_bank[k] == chk_bank[2*k+t]));
    end
  end

  // Read addresses one and two clocks ago
  logic [2:1][LEVELS-1:0][NODE_ADDR_W-1:0] chk_addr_r;

  always_ff @(posedge i_clk) begin
    chk_addr_r[1] <= o_rd_addr;
    chk_addr_r[2] <= chk_addr_r[1];
  end

  // A read address is the one of the level above, two clocks earlier, with
  // that level's direction appended (none at level 1, whose pair is the root's)
  a_rd_pair_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_en[1] |-> (o_rd_addr[1] == chk_addr_r[2][0]));

  for (genvar k = 2; k < LEVELS; k++) begin : g_chk_path
    a_rd_path :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_en[k] |-> ((o_rd_addr[k] >> 1) == chk_addr_r[2][k-1]));
  end

  // The leaf row of tree t is read at 11 + t, one clock after level 5's pair
  a_leaf_rd_en_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_leaf_rd_en == (|chk_start[LEAF_READ+TREES_PER_LANE-1:LEAF_READ]));

  a_leaf_rd_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_leaf_rd_en |-> ((o_leaf_rd_addr >> 1) == chk_addr_r[1][LAST_LEVEL]));

  for (genvar t = 0; t < TREES_PER_LANE; t++) begin : g_chk_leaf
    a_leaf_rd_tree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_start[LEAF_READ+t] |-> ((o_leaf_rd_addr >> (LEVELS - 1)) == NODE_ADDR_W'(t)));

    a_leaf_rd_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_start[LEAF_READ+t] |-> (o_leaf_rd_bank == chk_bank[LEAF_READ+t]));
  end

  a_valid_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == chk_start[LANE_DEPTH]);
`endif

endmodule
