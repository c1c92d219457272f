// =============================================================================
// tb_ram_asap7.sv : RAM wrapper check on the ASAP7 macro models
// =============================================================================

// Two rows of 64x25 macros behind the single port, two columns of 128x64
// register files behind the two-port wrapper
module tb_ram_asap7;

  tb_ram #(
    .SP_DEPTH(128),
    .SP_WIDTH(24),
    .TP_DEPTH(128),
    .TP_WIDTH(96),
    .SP_MACRO_ADDR_W(6)
  ) u_check ();

endmodule
