// =============================================================================
// gv_lane_tables.sv : node, leaf and class storage of one lane
// =============================================================================

module gv_lane_tables
  import gv_pkg::*;
#(
  parameter bit MULTICLASS_EN = 1'b1
) (
  input  logic                                                         i_clk,
  input  logic                                                         i_rst_n,
  input  logic      [     LEVELS-1:0]                                  i_rd_en,
  input  logic      [     LEVELS-1:0]                                  i_rd_bank,
  input  logic      [     LEVELS-1:0][   NODE_ADDR_W-1:0]              i_rd_addr,
  output node_t     [     LEVELS-1:0]                                  o_rd_node,
  output leaf_row_t                                                    o_rd_leaf,
  output logic      [            1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] o_class,
  input  logic      [     LEVELS-1:0]                                  i_host_node_en,
  input  logic                                                         i_host_leaf_en,
  input  logic                                                         i_host_class_en,
  input  logic                                                         i_host_write,
  input  logic                                                         i_host_bank,
  input  logic      [NODE_ADDR_W-1:0]                                  i_host_addr,
  input  logic      [           31:0]                                  i_host_wdata,
  output logic      [           31:0]                                  o_host_rdata
);

  localparam int unsigned NODE_W = $bits(node_t);
  localparam int unsigned ROW_W = $bits(leaf_row_t);
  localparam int unsigned CLASS_WORD = TREES_PER_LANE * CLASS_W;
  localparam int unsigned ROW_ADDR_W = TREE_W + LEVELS - 1;

  // ===========================================================================
  // Levels 0 to 2 in flops
  // ===========================================================================

  node_t [FLOP_LEVELS-1:0] host_node;

  for (genvar k = 0; k < FLOP_LEVELS; k++) begin : g_flop_level
    localparam int unsigned DEPTH = TREES_PER_LANE << k;
    localparam int unsigned ADDR_W = TREE_W + k;

    node_t [       1:0][DEPTH-1:0] node_r;
    node_t                         rd_node_r;
    logic  [ADDR_W-1:0]            rd_addr;
    logic  [ADDR_W-1:0]            host_addr;

    assign rd_addr   = i_rd_addr[k][ADDR_W-1:0];
    assign host_addr = i_host_addr[ADDR_W-1:0];

    always_ff @(posedge i_clk) begin
      if (i_host_node_en[k] && i_host_write) begin
        node_r[i_host_bank][host_addr] <= node_t'(i_host_wdata[NODE_W-1:0]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en[k]) begin
        rd_node_r <= node_r[i_rd_bank[k]][rd_addr];
      end
    end

    assign o_rd_node[k] = rd_node_r;
    assign host_node[k] = node_r[i_host_bank][host_addr];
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
  // Levels 3 to 5 and leaf rows in RAM
  // ===========================================================================

  logic [LEVELS-1:FLOP_LEVELS][      1:0][NODE_W-1:0] ram_node;
  logic [                 1:0][ROW_W-1:0]             ram_row;

  for (genvar k = FLOP_LEVELS; k < LEVELS; k++) begin : g_ram_level
    localparam int unsigned DEPTH = TREES_PER_LANE << k;
    localparam int unsigned ADDR_W = TREE_W + k;

    logic rd_bank_r;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic tree_en;
      logic host_en;

      assign tree_en = i_rd_en[k] && (i_rd_bank[k] == 1'(b));
      assign host_en = i_host_node_en[k] && (i_host_bank == 1'(b));

      // The tree read wins the port. The host never addresses a bank that events
      // read, and the assertion below checks it.
      gv_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(NODE_W)
      ) u_ram (
        .i_clk  (i_clk),
        .i_en   (tree_en || host_en),
        .i_we   (host_en && i_host_write && !tree_en),
        .i_addr (tree_en ? i_rd_addr[k][ADDR_W-1:0] : i_host_addr[ADDR_W-1:0]),
        .i_wdata(i_host_wdata[NODE_W-1:0]),
        .o_rdata(ram_node[k][b])
      );

`ifndef SYNTHESIS
      a_port_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tree_en && host_en));
`endif
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en[k]) begin
        rd_bank_r <= i_rd_bank[k];
      end
    end

    assign o_rd_node[k] = node_t'(ram_node[k][rd_bank_r]);
  end

  // Leaf rows share the level-5 address
  logic leaf_bank_r;

  for (genvar b = 0; b < 2; b++) begin : g_leaf_bank
    logic tree_en;
    logic host_en;

    assign tree_en = i_rd_en[LEVELS-1] && (i_rd_bank[LEVELS-1] == 1'(b));
    assign host_en = i_host_leaf_en && (i_host_bank == 1'(b));

    gv_ram_1rw #(
      .DEPTH(TREES_PER_LANE << (LEVELS - 1)),
      .WIDTH(ROW_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_en   (tree_en || host_en),
      .i_we   (host_en && i_host_write && !tree_en),
      .i_addr (tree_en ? i_rd_addr[LEVELS-1][ROW_ADDR_W-1:0] : i_host_addr[ROW_ADDR_W-1:0]),
      .i_wdata(i_host_wdata[ROW_W-1:0]),
      .o_rdata(ram_row[b])
    );

`ifndef SYNTHESIS
    a_port_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tree_en && host_en));
`endif
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en[LEVELS-1]) begin
      leaf_bank_r <= i_rd_bank[LEVELS-1];
    end
  end

  assign o_rd_leaf = leaf_row_t'(ram_row[leaf_bank_r]);

  // ===========================================================================
  // Host read data
  // ===========================================================================

  logic [                31:0] flop_rdata;
  logic [                31:0] flop_rdata_r;
  logic [LEVELS-1:FLOP_LEVELS] host_node_rd_r;
  logic                        host_leaf_rd_r;
  logic                        host_bank_r;
  logic [                31:0] ram_rdata;

  // Flop tables are read into a register to match the RAM read latency
  always_comb begin
    flop_rdata = '0;
    for (int k = 0; k < FLOP_LEVELS; k++) begin
      if (i_host_node_en[k]) begin
        flop_rdata = flop_rdata | 32'(host_node[k]);
      end
    end
    if (i_host_class_en) begin
      flop_rdata = flop_rdata | 32'(host_class);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_node_rd_r <= '0;
      host_leaf_rd_r <= 1'b0;
    end else begin
      host_node_rd_r <= i_host_write ? '0 : i_host_node_en[LEVELS-1:FLOP_LEVELS];
      host_leaf_rd_r <= i_host_leaf_en && !i_host_write;
    end
  end

  always_ff @(posedge i_clk) begin
    flop_rdata_r <= i_host_write ? '0 : flop_rdata;
    host_bank_r  <= i_host_bank;
  end

  always_comb begin
    ram_rdata = '0;
    for (int k = FLOP_LEVELS; k < LEVELS; k++) begin
      if (host_node_rd_r[k]) begin
        ram_rdata = ram_rdata | 32'(ram_node[k][host_bank_r]);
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
`endif

endmodule
