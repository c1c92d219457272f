// =============================================================================
// tb_tree.sv : unit testbench of the tree lanes and model bank
// =============================================================================

module tb_tree;

  localparam int WATCHDOG_EDGES = 1_500_000;

  logic clk;
  logic done_multi;
  logic done_single;
  int   edges;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Builds under test
  // ===========================================================================

  tb_tree_env #(
    .TREE_LANES   (8),
    .MULTICLASS_EN(1'b1),
    .SALT         (1),
    .FULL_EVENTS  (4000),
    .LABEL        ("lanes8")
  ) u_multi (
    .i_clk (clk),
    .o_done(done_multi)
  );

  tb_tree_env #(
    .TREE_LANES   (4),
    .MULTICLASS_EN(1'b0),
    .SALT         (2),
    .FULL_EVENTS  (2000),
    .LABEL        ("lanes4_single")
  ) u_single (
    .i_clk (clk),
    .o_done(done_single)
  );

  // ===========================================================================
  // Watchdog and end of test
  // ===========================================================================

  initial edges = 0;

  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > WATCHDOG_EDGES) $fatal(1, "tb_tree: watchdog after %0d edges", edges);
  end

  // The done flags start from random values, so they are read after the first edge
  initial begin
    @(posedge clk);
    wait (done_multi === 1'b1 && done_single === 1'b1);
    $display("tb_tree: %0d edges", edges);
    $display("TEST PASSED");
    $finish;
  end

endmodule
