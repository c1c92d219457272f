// =============================================================================
// fakeram7_256x256.sv : simulation model of the ASAP7 256x256 SRAM macro
// =============================================================================

module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned BITS = 256;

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
