// =============================================================================
// fakeram7_2048x39.sv : simulation model of the ASAP7 2048x39 SRAM macro
// =============================================================================

module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  localparam int unsigned WORDS = 2048;
  localparam int unsigned BITS = 39;

  logic [BITS-1:0] mem_r[WORDS];

`ifdef FORMAL
  // Left undriven, so a proof takes any value
  logic [BITS-1:0] idle_data;
`endif

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  // The macro library defines rd_out only after a read. After an idle or a
  // write clock this model returns random data, so no reader relies on a hold.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
`ifdef FORMAL
      rd_out <= idle_data;
`else
      rd_out <= BITS'({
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
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));
`endif

endmodule
