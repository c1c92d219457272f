// =============================================================================
// fakeram7_128x64.sv : ASAP7 128x64 SRAM macro for simulation
// =============================================================================

module fakeram7_128x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 6:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);

  gv_fakeram_1rw_model #(
    .WORDS(128),
    .BITS (64)
  ) u_model (
    .i_clk  (clk),
    .i_ce   (ce_in),
    .i_we   (we_in),
    .i_addr (addr_in),
    .i_wdata(wd_in),
    .o_rdata(rd_out)
  );

endmodule
