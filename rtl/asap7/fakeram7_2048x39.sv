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

  // The macro library leaves rd_out undefined while ce_in is low. This model
  // holds it, which the RAM wrapper relies on.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
      end
      rd_out <= mem_r[addr_in];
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
