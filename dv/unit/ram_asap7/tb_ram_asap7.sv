// =============================================================================
// tb_ram_asap7.sv : RAM wrapper check on the ASAP7 macro models
// =============================================================================

module tb_ram_asap7;

  timeunit 1ns; timeprecision 1ps;

  // Two rows of 64x25 macros behind the single port, two columns of 128x64
  // register files behind the two-port wrapper
  tb_ram #(
    .SP_DEPTH       (128),
    .SP_WIDTH       (24),
    .TP_DEPTH       (128),
    .TP_WIDTH       (96),
    .SP_MACRO_ADDR_W(6),
    .STANDALONE     (1'b0)
  ) u_check ();

  // Two rows of two 256x32 columns behind the single port, two columns of
  // 64x64 register files behind the two-port wrapper
  tb_ram #(
    .SP_DEPTH       (512),
    .SP_WIDTH       (48),
    .TP_DEPTH       (64),
    .TP_WIDTH       (128),
    .SP_MACRO_ADDR_W(8),
    .STANDALONE     (1'b0)
  ) u_columns ();

  initial begin
    wait (u_check.done && u_columns.done);
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
