// =============================================================================
// fakeram7_256x34.sv : ASAP7 256x34 SRAM macro for simulation
// =============================================================================

module fakeram7_256x34 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [33:0] wd_in,
  output logic [33:0] rd_out
);

  gv_fakeram_1rw_model #(
    .WORDS(256),
    .BITS (34)
  ) u_model (
    .i_clk  (clk),
    .i_ce   (ce_in),
    .i_we   (we_in),
    .i_addr (addr_in),
    .i_wdata(wd_in),
    .o_rdata(rd_out)
  );

endmodule
