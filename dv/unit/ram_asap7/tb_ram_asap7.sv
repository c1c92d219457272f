// =============================================================================
// tb_ram_asap7.sv : RAM wrapper check on the ASAP7 macro models
// =============================================================================

module tb_ram_asap7;

  timeunit 1ns; timeprecision 1ps;

  // ===========================================================================
  // Shapes
  // ===========================================================================

  // Three rows of 64x25 macros behind the single port, two columns of 128x64
  // register files behind the two-port wrapper
  tb_ram #(
    .SP_DEPTH       (192),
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

  // Pair tables of tree levels 3 to 5 and the leaf rows. Level 3 fills half of
  // its 64x28 macros, with the top address bit tied.
  tb_ram #(
    .SP_DEPTH       (32),
    .SP_WIDTH       (112),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(5),
    .STANDALONE     (1'b0)
  ) u_level3 ();

  tb_ram #(
    .SP_DEPTH       (64),
    .SP_WIDTH       (112),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(6),
    .STANDALONE     (1'b0)
  ) u_level4 ();

  tb_ram #(
    .SP_DEPTH       (128),
    .SP_WIDTH       (112),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(7),
    .STANDALONE     (1'b0)
  ) u_level5 ();

  tb_ram #(
    .SP_DEPTH       (256),
    .SP_WIDTH       (32),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(8),
    .STANDALONE     (1'b0)
  ) u_leaf ();

  // Spy buffer input and record arrays
  tb_ram #(
    .SP_DEPTH       (2048),
    .SP_WIDTH       (928),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(11),
    .STANDALONE     (1'b0)
  ) u_spy_in ();

  tb_ram #(
    .SP_DEPTH       (512),
    .SP_WIDTH       (384),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(8),
    .STANDALONE     (1'b0)
  ) u_spy_rec ();

  // ===========================================================================
  // Macro plan
  // ===========================================================================

  int unsigned errors;

  task automatic check_plan(input string name, input int unsigned depth, input int unsigned width,
                            input int unsigned rows, input int unsigned columns,
                            input int unsigned plan_depth, input int unsigned plan_width,
                            input int unsigned plan_rows, input int unsigned plan_columns);
    if (depth != plan_depth || width != plan_width || rows != plan_rows ||
        columns != plan_columns) begin
      errors++;
      $display("ERROR %s: %0d rows x %0d columns of %0dx%0d, planned %0d x %0d of %0dx%0d", name,
               rows, columns, depth, width, plan_rows, plan_columns, plan_depth, plan_width);
    end else begin
      $display("%s: %0d rows x %0d columns of %0dx%0d", name, rows, columns, depth, width);
    end
  endtask

  initial begin
    errors = 0;
    check_plan("192x24", u_check.u_single.g_macro.MACRO_DEPTH, u_check.u_single.g_macro.MACRO_WIDTH,
               u_check.u_single.g_macro.ROWS, u_check.u_single.g_macro.COLUMNS, 64, 25, 3, 1);
    check_plan("512x48", u_columns.u_single.g_macro.MACRO_DEPTH,
               u_columns.u_single.g_macro.MACRO_WIDTH, u_columns.u_single.g_macro.ROWS,
               u_columns.u_single.g_macro.COLUMNS, 256, 32, 2, 2);
    check_plan("level 3", u_level3.u_single.g_macro.MACRO_DEPTH,
               u_level3.u_single.g_macro.MACRO_WIDTH, u_level3.u_single.g_macro.ROWS,
               u_level3.u_single.g_macro.COLUMNS, 64, 28, 1, 4);
    check_plan("level 4", u_level4.u_single.g_macro.MACRO_DEPTH,
               u_level4.u_single.g_macro.MACRO_WIDTH, u_level4.u_single.g_macro.ROWS,
               u_level4.u_single.g_macro.COLUMNS, 64, 28, 1, 4);
    check_plan("level 5", u_level5.u_single.g_macro.MACRO_DEPTH,
               u_level5.u_single.g_macro.MACRO_WIDTH, u_level5.u_single.g_macro.ROWS,
               u_level5.u_single.g_macro.COLUMNS, 128, 64, 1, 2);
    check_plan("leaf rows", u_leaf.u_single.g_macro.MACRO_DEPTH,
               u_leaf.u_single.g_macro.MACRO_WIDTH, u_leaf.u_single.g_macro.ROWS,
               u_leaf.u_single.g_macro.COLUMNS, 256, 32, 1, 1);
    check_plan("spy input", u_spy_in.u_single.g_macro.MACRO_DEPTH,
               u_spy_in.u_single.g_macro.MACRO_WIDTH, u_spy_in.u_single.g_macro.ROWS,
               u_spy_in.u_single.g_macro.COLUMNS, 2048, 39, 1, 24);
    check_plan("spy record", u_spy_rec.u_single.g_macro.MACRO_DEPTH,
               u_spy_rec.u_single.g_macro.MACRO_WIDTH, u_spy_rec.u_single.g_macro.ROWS,
               u_spy_rec.u_single.g_macro.COLUMNS, 256, 256, 2, 2);

    wait (u_check.done && u_columns.done && u_level3.done && u_level4.done && u_level5.done &&
          u_leaf.done && u_spy_in.done && u_spy_rec.done);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d macro plan errors", errors);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
