// =============================================================================
// fakeram7_64x21.sv : ASAP7 64x21 SRAM macro for simulation
// =============================================================================

module fakeram7_64x21 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [20:0] wd_in,
  output logic [20:0] rd_out
);

  gv_fakeram_1rw_model #(
    .WORDS(64),
    .BITS (21)
  ) u_model (
    .i_clk  (clk),
    .i_ce   (ce_in),
    .i_we   (we_in),
    .i_addr (addr_in),
    .i_wdata(wd_in),
    .o_rdata(rd_out)
  );

endmodule
