// =============================================================================
// gv_ram_1r1w_miter.sv : two-port wrapper against its mutant
// =============================================================================

// The proof's configuration takes u_gold from library gold and u_gate from
// library gate, which hold the same module names from the repository and from
// the mutated copy
module gv_ram_1r1w_miter #(
  parameter  int unsigned DEPTH  = 128,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              i_clk,
  input logic              i_re,
  input logic [ADDR_W-1:0] i_raddr,
  input logic              i_we,
  input logic [ADDR_W-1:0] i_waddr,
  input logic [ WIDTH-1:0] i_wdata
);

  logic [WIDTH-1:0] gold_rdata;
  logic [WIDTH-1:0] gate_rdata;

  gv_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_gold (
    .i_clk  (i_clk),
    .i_re   (i_re),
    .i_raddr(i_raddr),
    .o_rdata(gold_rdata),
    .i_we   (i_we),
    .i_waddr(i_waddr),
    .i_wdata(i_wdata)
  );

  gv_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_gate (
    .i_clk  (i_clk),
    .i_re   (i_re),
    .i_raddr(i_raddr),
    .o_rdata(gate_rdata),
    .i_we   (i_we),
    .i_waddr(i_waddr),
    .i_wdata(i_wdata)
  );

  // ===========================================================================
  // Watched word
  // ===========================================================================

  // The watched address starts free and never changes, so the solver picks
  // the word. Read data is compared in the clock after a read of that word
  // once it has been written, unless the read met a write of the same word.
  logic [ADDR_W-1:0] watch_r;
  logic              written_r;
  logic              compare_r;

  initial begin
    written_r = 1'b0;
    compare_r = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    watch_r <= watch_r;
    if (i_we && i_waddr == watch_r) begin
      written_r <= 1'b1;
    end
    compare_r <= i_re && i_raddr == watch_r && !(i_we && i_waddr == watch_r) && written_r;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    assume (watch_r <= ADDR_W'(DEPTH - 1));
    if (i_re) assume (i_raddr <= ADDR_W'(DEPTH - 1));
    if (i_we) assume (i_waddr <= ADDR_W'(DEPTH - 1));
  end

  always @(posedge i_clk) begin
    if (compare_r) assert (gate_rdata == gold_rdata);
    cover (compare_r);
  end

endmodule
