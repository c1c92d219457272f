// =============================================================================
// gv_ram_1r1w_contract.sv : RAM wrapper model for the readout proof
// =============================================================================

// Stands in for gv_ram_1r1w. Read data is defined only in the clock after an
// enabled read and is left free at any other time, so a reader that relied on
// the RAM holding its output would fail the proof.
module gv_ram_1r1w #(
  parameter  int unsigned DEPTH  = 128,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [ WIDTH-1:0] o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [ WIDTH-1:0] i_wdata
);

  logic [WIDTH-1:0] mem_r     [DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic             read_r;
  logic [WIDTH-1:0] undefined;

  // Words start at zero, so that bits that are only ever written with zero
  // drop out of the proof. A read of a word never written would show a
  // missing beat marker.
  initial begin
    for (int a = 0; a < DEPTH; a++) mem_r[a] = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_we) mem_r[i_waddr] <= i_wdata;
  end

  always_ff @(posedge i_clk) begin
    read_r <= i_re;
    if (i_re) rdata_r <= mem_r[i_raddr];
  end

  // Left undriven, so the proof takes any value
  assign o_rdata = read_r ? rdata_r : undefined;

  always @(posedge i_clk) begin
    if (i_re) assert (32'(i_raddr) < DEPTH);
    if (i_we) assert (32'(i_waddr) < DEPTH);
  end

endmodule
