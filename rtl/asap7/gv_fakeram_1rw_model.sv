// =============================================================================
// gv_fakeram_1rw_model.sv : simulation model of the ASAP7 SRAM macros
// =============================================================================

module gv_fakeram_1rw_model #(
  parameter  int unsigned WORDS  = 64,
  parameter  int unsigned BITS   = 25,
  localparam int unsigned ADDR_W = $clog2(WORDS)
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [  BITS-1:0] i_wdata,
  output logic [  BITS-1:0] o_rdata
);

  logic [BITS-1:0] mem_r[WORDS];

`ifdef FORMAL
  // Left undriven, so a proof takes any value
  logic [BITS-1:0] idle_data;
`endif

  // Random read data is at most 256 bits wide
  if (BITS > 256) begin : g_bad_width
    $fatal(1, "gv_fakeram_1rw_model: %0d bits is wider than the random word", BITS);
  end

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
  end

  // The macro library defines read data only after a read. After an idle or a
  // write clock this model returns random data, so no reader relies on a hold.
  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      o_rdata <= mem_r[i_addr];
    end else begin
`ifdef FORMAL
      o_rdata <= idle_data;
`else
      o_rdata <= BITS'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
`endif
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}));
`endif

endmodule
