// =============================================================================
// gv_tree_lane.sv : eight-tree walk and per-class leaf sums
// =============================================================================

module gv_tree_lane
  import gv_pkg::*;
(
  input  logic                                                    i_clk,
  input  logic                                                    i_rst_n,
  input  logic                                                    i_start,
  input  logic                                                    i_start_bank,
  input  feat_vec_t [LEVELS-1:0]                                  i_feat,
  output logic      [LEVELS-1:0]                                  o_rd_en,
  output logic      [LEVELS-1:0]                                  o_rd_bank,
  output logic      [LEVELS-1:0][   NODE_ADDR_W-1:0]              o_rd_addr,
  input  node_t     [LEVELS-1:0]                                  i_rd_node,
  input  leaf_row_t                                               i_rd_leaf,
  input  logic      [       1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] i_class,
  output logic                                                    o_valid,
  output lane_sum_t                                               o_sum
);

  localparam int unsigned LAST_LEVEL = LEVELS - 1;
  localparam logic [TREE_W-1:0] LAST_TREE = TREE_W'(TREES_PER_LANE - 1);

  // ===========================================================================
  // Tree sequencer
  // ===========================================================================

  logic              seq_active_r;
  logic [TREE_W-1:0] seq_tree_r;
  logic              seq_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_active_r <= 1'b0;
      seq_tree_r   <= '0;
    end else if (i_start) begin
      seq_active_r <= 1'b1;
      seq_tree_r   <= TREE_W'(1);
    end else if (seq_active_r) begin
      seq_active_r <= (seq_tree_r != LAST_TREE);
      seq_tree_r   <= seq_tree_r + TREE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      seq_bank_r <= i_start_bank;
    end
  end

  // ===========================================================================
  // Level walk
  // ===========================================================================

  logic  [LEVELS-1:0]                  rd_en;
  logic  [LEVELS-1:0]                  rd_bank;
  logic  [LEVELS-1:0][NODE_ADDR_W-1:0] rd_addr;

  logic  [LEVELS-1:1]                  walk_en_r;
  logic  [LEVELS-1:1]                  walk_bank_r;
  logic  [LEVELS-1:1][NODE_ADDR_W-1:0] walk_addr_r;

  logic  [LEVELS-1:0]                  cmp_en_r;
  logic  [LEVELS-1:0]                  cmp_bank_r;
  logic  [LEVELS-1:0][NODE_ADDR_W-1:0] cmp_addr_r;

  feat_t [LEVELS-1:0]                  sel_feat;
  logic  [LEVELS-1:0]                  go_right;

  // Tree 0 reads level 0 straight from the start pulse
  assign rd_en[0] = i_start | seq_active_r;
  assign rd_bank[0] = i_start ? i_start_bank : seq_bank_r;
  assign rd_addr[0] = NODE_ADDR_W'(i_start ? '0 : seq_tree_r);

  assign rd_en[LEVELS-1:1] = walk_en_r;
  assign rd_bank[LEVELS-1:1] = walk_bank_r;
  assign rd_addr[LEVELS-1:1] = walk_addr_r;

  assign o_rd_en = rd_en;
  assign o_rd_bank = rd_bank;
  assign o_rd_addr = rd_addr;

  // Node compare
  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      sel_feat[k] = i_feat[k][i_rd_node[k].fidx];
      if (sel_feat[k].valid) begin
        go_right[k] = (sel_feat[k].key >= i_rd_node[k].thr);
      end else begin
        go_right[k] = i_rd_node[k].dflt_right;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_en_r  <= '0;
      walk_en_r <= '0;
    end else begin
      cmp_en_r  <= rd_en;
      walk_en_r <= cmp_en_r[LEVELS-2:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LEVELS; k++) begin
      if (rd_en[k]) begin
        cmp_bank_r[k] <= rd_bank[k];
        cmp_addr_r[k] <= rd_addr[k];
      end
    end
    for (int k = 1; k < LEVELS; k++) begin
      if (cmp_en_r[k-1]) begin
        walk_bank_r[k] <= cmp_bank_r[k-1];
        walk_addr_r[k] <= {cmp_addr_r[k-1][NODE_ADDR_W-2:0], go_right[k-1]};
      end
    end
  end

  // ===========================================================================
  // Leaf select
  // ===========================================================================

  logic [ TREE_W-1:0] leaf_tree;
  logic               leaf_en_r;
  logic               last_r;
  logic [ TREE_W-1:0] leaf_tree_r;
  logic [ LEAF_W-1:0] leaf_r;
  logic [CLASS_W-1:0] leaf_class_r;

  assign leaf_tree = cmp_addr_r[LAST_LEVEL][NODE_ADDR_W-1-:TREE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_en_r <= 1'b0;
      last_r    <= 1'b0;
    end else begin
      leaf_en_r <= cmp_en_r[LAST_LEVEL];
      last_r    <= cmp_en_r[LAST_LEVEL] && (leaf_tree == LAST_TREE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_en_r[LAST_LEVEL]) begin
      leaf_tree_r  <= leaf_tree;
      leaf_r       <= go_right[LAST_LEVEL] ? i_rd_leaf.right : i_rd_leaf.left;
      leaf_class_r <= i_class[cmp_bank_r[LAST_LEVEL]][leaf_tree];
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
  localparam int unsigned WALK_SPAN = 2 * (LEVELS - 1) + TREES_PER_LANE;

  // Start and bank history, index d is d clocks ago
  logic [ LANE_DEPTH:1] chk_start_r;
  logic [WALK_SPAN-1:1] chk_bank_r;
  logic [ LANE_DEPTH:0] chk_start;
  logic [WALK_SPAN-1:0] chk_bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_start_r <= '0;
    end else begin
      chk_start_r <= chk_start[LANE_DEPTH-1:0];
    end
    chk_bank_r <= chk_bank[WALK_SPAN-2:0];
  end

  assign chk_start = {chk_start_r, i_start};
  assign chk_bank  = {chk_bank_r, i_start_bank};

  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !(|chk_start[TREES_PER_LANE-1:1]));

  for (genvar k = 0; k < LEVELS; k++) begin : g_chk_level
    a_rd_en_plan :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_en[k] == (|chk_start[2*k+TREES_PER_LANE-1:2*k]));

    for (genvar t = 0; t < TREES_PER_LANE; t++) begin : g_tree
      a_rd_tree :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chk_start[2*k+t] |-> ((o_rd_addr[k] >> k) == NODE_ADDR_W'(t)));

      a_rd_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chk_start[2*k+t] |-> (o_rd_bank[k] == chk_bank[2*k+t]));
    end
  end

  a_valid_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == chk_start[LANE_DEPTH]);
`endif

endmodule
