// =============================================================================
// gv_lane_tables.sv : node, leaf and class storage of one lane
// =============================================================================

module gv_lane_tables
  import gv_pkg::*;
#(
  parameter bit MULTICLASS_EN = 1'b1
) (
  input  logic                                                          i_clk,
  input  logic                                                          i_rst_n,
  input  logic       [     LEVELS-1:0]                                  i_rd_en,
  input  logic       [     LEVELS-1:0]                                  i_rd_bank,
  input  logic       [     LEVELS-1:0][   NODE_ADDR_W-1:0]              i_rd_addr,
  input  logic                                                          i_leaf_rd_en,
  input  logic                                                          i_leaf_rd_bank,
  input  logic       [NODE_ADDR_W-1:0]                                  i_leaf_rd_addr,
  output node_t                                                         o_rd_root,
  output node_pair_t [     LEVELS-1:1]                                  o_rd_pair,
  output leaf_row_t                                                     o_rd_leaf,
  output logic       [            1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] o_class,
  input  logic       [     LEVELS-1:0]                                  i_host_node_en,
  input  logic                                                          i_host_leaf_en,
  input  logic                                                          i_host_class_en,
  input  logic                                                          i_host_write,
  input  logic                                                          i_host_bank,
  input  logic       [NODE_ADDR_W-1:0]                                  i_host_addr,
  input  logic                                                          i_host_node_word,
  input  logic       [           31:0]                                  i_host_wdata,
  output logic       [           31:0]                                  o_host_rdata
);

  localparam int unsigned PAIR_W = $bits(node_pair_t);
  localparam int unsigned ROW_W = $bits(leaf_row_t);
  localparam int unsigned CLASS_WORD = TREES_PER_LANE * CLASS_W;
  localparam int unsigned ROW_ADDR_W = TREE_W + LEVELS - 1;

  // ===========================================================================
  // Host request
  // ===========================================================================

  // A node write to a RAM level reads its pair in the request clock and writes
  // the merged pair in the next, from these registers. The table window leaves
  // that clock free of requests.
  logic                        host_req;
  logic [LEVELS-1:FLOP_LEVELS] host_merge_r;
  logic [LEVELS-1:FLOP_LEVELS] host_node_rd_r;
  logic                        host_leaf_rd_r;
  logic                        host_bank_r;
  logic [     NODE_ADDR_W-1:0] host_addr_r;
  logic                        host_word_r;
  logic [                31:0] host_wdata_r;

  assign host_req = |{i_host_node_en, i_host_leaf_en, i_host_class_en};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_merge_r   <= '0;
      host_node_rd_r <= '0;
      host_leaf_rd_r <= 1'b0;
    end else begin
      host_merge_r   <= i_host_write ? i_host_node_en[LEVELS-1:FLOP_LEVELS] : '0;
      host_node_rd_r <= i_host_write ? '0 : i_host_node_en[LEVELS-1:FLOP_LEVELS];
      host_leaf_rd_r <= i_host_leaf_en && !i_host_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_req) begin
      host_bank_r  <= i_host_bank;
      host_addr_r  <= i_host_addr;
      host_word_r  <= i_host_node_word;
      host_wdata_r <= i_host_wdata;
    end
  end

  // ===========================================================================
  // Levels 0 to 2 in flops
  // ===========================================================================

  node_t [FLOP_LEVELS-1:0] host_node;

  for (genvar k = 0; k < FLOP_LEVELS; k++) begin : g_flop_level
    localparam int unsigned NODES = TREES_PER_LANE << k;
    localparam int unsigned ADDR_W = TREE_W + k;

    node_t [       1:0][NODES-1:0] node_r;
    logic  [ADDR_W-1:0]            host_addr;

    assign host_addr    = i_host_addr[ADDR_W-1:0];
    assign host_node[k] = node_r[i_host_bank][host_addr];

    // Flop levels merge in the request clock
    always_ff @(posedge i_clk) begin
      if (i_host_node_en[k] && i_host_write) begin
        node_r[i_host_bank][host_addr] <= node_merge(host_node[k], i_host_node_word, i_host_wdata);
      end
    end

    if (k == 0) begin : g_root
      node_t rd_root_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en[k]) begin
          rd_root_r <= node_r[i_rd_bank[k]][i_rd_addr[k][ADDR_W-1:0]];
        end
      end

      assign o_rd_root = rd_root_r;
    end else begin : g_pair
      node_pair_t              rd_pair_r;
      logic       [ADDR_W-2:0] rd_addr;

      assign rd_addr = i_rd_addr[k][ADDR_W-2:0];

      always_ff @(posedge i_clk) begin
        if (i_rd_en[k]) begin
          rd_pair_r.left  <= node_r[i_rd_bank[k]][{rd_addr, 1'b0}];
          rd_pair_r.right <= node_r[i_rd_bank[k]][{rd_addr, 1'b1}];
        end
      end

      assign o_rd_pair[k] = rd_pair_r;
    end
  end

  // ===========================================================================
  // Class numbers
  // ===========================================================================

  logic [CLASS_WORD-1:0] host_class;

  if (MULTICLASS_EN) begin : g_class
    logic [1:0][CLASS_WORD-1:0] class_r;

    always_ff @(posedge i_clk) begin
      if (i_host_class_en && i_host_write) begin
        class_r[i_host_bank] <= i_host_wdata[CLASS_WORD-1:0];
      end
    end

    assign o_class    = class_r;
    assign host_class = class_r[i_host_bank];
  end else begin : g_no_class
    assign o_class    = '0;
    assign host_class = '0;
  end

  // ===========================================================================
  // Levels 3 to 5 in RAM
  // ===========================================================================

  logic       [LEVELS-1:FLOP_LEVELS][1:0][PAIR_W-1:0] ram_pair;
  node_pair_t [LEVELS-1:FLOP_LEVELS]                  host_pair;

  for (genvar k = FLOP_LEVELS; k < LEVELS; k++) begin : g_ram_level
    localparam int unsigned WORDS = TREES_PER_LANE << (k - 1);
    localparam int unsigned ADDR_W = TREE_W + k - 1;

    node_pair_t              merged;
    logic       [ADDR_W-1:0] host_addr;
    logic                    rd_bank_r;

    // Merge of the host word into the pair read in the request clock
    assign host_pair[k] = node_pair_t'(ram_pair[k][host_bank_r]);

    always_comb begin
      merged = host_pair[k];
      if (host_addr_r[0]) begin
        merged.right = node_merge(host_pair[k].right, host_word_r, host_wdata_r);
      end else begin
        merged.left = node_merge(host_pair[k].left, host_word_r, host_wdata_r);
      end
    end

    assign host_addr = host_merge_r[k] ? host_addr_r[ADDR_W:1] : i_host_addr[ADDR_W:1];

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic tree_en;
      logic host_en;
      logic merge_en;

      assign tree_en  = i_rd_en[k] && (i_rd_bank[k] == 1'(b));
      assign host_en  = i_host_node_en[k] && (i_host_bank == 1'(b));
      assign merge_en = host_merge_r[k] && (host_bank_r == 1'(b));

      // The tree read wins the port. The host never addresses a bank that events
      // read, which a_port_free checks.
      gv_ram_1rw #(
        .DEPTH(WORDS),
        .WIDTH(PAIR_W)
      ) u_ram (
        .i_clk  (i_clk),
        .i_en   (tree_en || host_en || merge_en),
        .i_we   (merge_en && !tree_en),
        .i_addr (tree_en ? i_rd_addr[k][ADDR_W-1:0] : host_addr),
        .i_wdata(merged),
        .o_rdata(ram_pair[k][b])
      );
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en[k]) begin
        rd_bank_r <= i_rd_bank[k];
      end
    end

    assign o_rd_pair[k] = node_pair_t'(ram_pair[k][rd_bank_r]);
  end

  // ===========================================================================
  // Leaf rows in RAM
  // ===========================================================================

  logic [1:0][ROW_W-1:0] ram_row;
  logic                  leaf_bank_r;

  for (genvar b = 0; b < 2; b++) begin : g_leaf_bank
    logic tree_en;
    logic host_en;

    assign tree_en = i_leaf_rd_en && (i_leaf_rd_bank == 1'(b));
    assign host_en = i_host_leaf_en && (i_host_bank == 1'(b));

    gv_ram_1rw #(
      .DEPTH(TREES_PER_LANE << (LEVELS - 1)),
      .WIDTH(ROW_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (tree_en || host_en),
      .i_we   (host_en && i_host_write && !tree_en),
      .i_addr (tree_en ? i_leaf_rd_addr[ROW_ADDR_W-1:0] : i_host_addr[ROW_ADDR_W-1:0]),
      .i_wdata(i_host_wdata[ROW_W-1:0]),
      .o_rdata(ram_row[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_leaf_rd_en) begin
      leaf_bank_r <= i_leaf_rd_bank;
    end
  end

  assign o_rd_leaf = leaf_row_t'(ram_row[leaf_bank_r]);

  // ===========================================================================
  // Host read data
  // ===========================================================================

  logic [31:0] flop_rdata;
  logic [31:0] flop_rdata_r;
  logic [31:0] ram_rdata;

  // Flop tables are read into a register to match the RAM read latency
  always_comb begin
    flop_rdata = '0;
    for (int k = 0; k < FLOP_LEVELS; k++) begin
      if (i_host_node_en[k]) begin
        flop_rdata = flop_rdata | node_word(host_node[k], i_host_node_word);
      end
    end
    if (i_host_class_en) begin
      flop_rdata = flop_rdata | 32'(host_class);
    end
  end

  always_ff @(posedge i_clk) begin
    flop_rdata_r <= i_host_write ? '0 : flop_rdata;
  end

  always_comb begin
    ram_rdata = '0;
    for (int k = FLOP_LEVELS; k < LEVELS; k++) begin
      if (host_node_rd_r[k]) begin
        ram_rdata = ram_rdata |
          node_word(host_addr_r[0] ? host_pair[k].right : host_pair[k].left, host_word_r);
      end
    end
    if (host_leaf_rd_r) begin
      ram_rdata = ram_rdata | 32'(ram_row[host_bank_r]);
    end
  end

  assign o_host_rdata = flop_rdata_r | ram_rdata;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar k = 0; k < FLOP_LEVELS; k++) begin : g_chk_flop
    a_bank_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rd_en[k] && i_host_node_en[k] && i_host_write && (i_rd_bank[k] == i_host_bank)));
  end

  a_host_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
    {i_host_node_en, i_host_leaf_en, i_host_class_en}
  ));

  // A merge owns the RAM port in the clock after its request
  a_host_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_req |=> !host_req);

  // Tree reads and host accesses never meet on a RAM port
  for (genvar k = FLOP_LEVELS; k < LEVELS; k++) begin : g_chk_ram
    for (genvar b = 0; b < 2; b++) begin : g_bank
      a_port_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(g_ram_level[k].g_bank[b].tree_en &&
        (g_ram_level[k].g_bank[b].host_en || g_ram_level[k].g_bank[b].merge_en)));
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_chk_leaf
    a_port_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(g_leaf_bank[b].tree_en && g_leaf_bank[b].host_en));
  end
`endif

endmodule
