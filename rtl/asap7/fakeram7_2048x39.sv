// =============================================================================
// fakeram7_2048x39.sv : ASAP7 2048x39 SRAM macro for simulation
// =============================================================================

module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  gv_fakeram_1rw_model #(
    .WORDS(2048),
    .BITS (39)
  ) u_model (
    .i_clk  (clk),
    .i_ce   (ce_in),
    .i_we   (we_in),
    .i_addr (addr_in),
    .i_wdata(wd_in),
    .o_rdata(rd_out)
  );

endmodule
