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

  // Pair tables of tree levels 3 to 5 and the leaf rows. Levels 3 and 4 take
  // one 64x28, one 64x25 and three 64x21 columns, and level 3 fills half of
  // them with the top address bit tied.
  tb_ram #(
    .SP_DEPTH       (32),
    .SP_WIDTH       (116),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(5),
    .STANDALONE     (1'b0)
  ) u_level3 ();

  tb_ram #(
    .SP_DEPTH       (64),
    .SP_WIDTH       (116),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(6),
    .STANDALONE     (1'b0)
  ) u_level4 ();

  tb_ram #(
    .SP_DEPTH       (128),
    .SP_WIDTH       (116),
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
    .SP_WIDTH       (512),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(8),
    .STANDALONE     (1'b0)
  ) u_spy_rec ();

  // A 33-bit word on 256 words, and a long set of mixed 64-word columns
  tb_ram #(
    .SP_DEPTH       (256),
    .SP_WIDTH       (33),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(8),
    .STANDALONE     (1'b0)
  ) u_odd ();

  tb_ram #(
    .SP_DEPTH       (64),
    .SP_WIDTH       (300),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(6),
    .STANDALONE     (1'b0)
  ) u_wide ();

  // ===========================================================================
  // Macro plan
  // ===========================================================================

  int unsigned errors;

  // The plan is the macro depth, the rows, the columns and the widths of the
  // columns in order
  task automatic check_plan(input string name, input int unsigned depth, input int unsigned rows,
                            input int unsigned columns, input string widths,
                            input int unsigned plan_depth, input int unsigned plan_rows,
                            input int unsigned plan_columns, input string plan_widths);
    string seen;
    string planned;
    seen = $sformatf("rows %0d, columns %0d (%s), depth %0d", rows, columns, widths, depth);
    planned = $sformatf("rows %0d, columns %0d (%s), depth %0d", plan_rows, plan_columns,
                        plan_widths, plan_depth);
    if (seen != planned) begin
      errors++;
      $display("ERROR %s: %s, planned %s", name, seen, planned);
    end else begin
      $display("%s: %s", name, seen);
    end
  endtask

  // Plan of one wrapper, and the width of its column c in row 0
  `define GV_PLAN(inst) \
    inst.u_single.MACRO_DEPTH, inst.u_single.g_macro.ROWS, inst.u_single.g_macro.COLUMNS
  `define GV_COLUMN(inst, c) inst.u_single.g_macro.g_row[0].g_column[c].MACRO_WIDTH

  initial begin
    errors = 0;
    check_plan("192x24", `GV_PLAN(u_check), $sformatf("%0d", `GV_COLUMN(u_check, 0)), 64, 3, 1,
               "25");
    check_plan("512x48", `GV_PLAN(u_columns), $sformatf(
               "%0d %0d", `GV_COLUMN(u_columns, 0), `GV_COLUMN(u_columns, 1)), 256, 2, 2, "32 32");
    check_plan("level 3", `GV_PLAN(u_level3), $sformatf(
               "%0d %0d %0d %0d %0d",
               `GV_COLUMN(u_level3, 0),
               `GV_COLUMN(u_level3, 1),
               `GV_COLUMN(u_level3, 2),
               `GV_COLUMN(u_level3, 3),
               `GV_COLUMN(u_level3, 4)
               ), 64, 1, 5, "28 25 21 21 21");
    check_plan("level 4", `GV_PLAN(u_level4), $sformatf(
               "%0d %0d %0d %0d %0d",
               `GV_COLUMN(u_level4, 0),
               `GV_COLUMN(u_level4, 1),
               `GV_COLUMN(u_level4, 2),
               `GV_COLUMN(u_level4, 3),
               `GV_COLUMN(u_level4, 4)
               ), 64, 1, 5, "28 25 21 21 21");
    check_plan("level 5", `GV_PLAN(u_level5), $sformatf(
               "%0d %0d", `GV_COLUMN(u_level5, 0), `GV_COLUMN(u_level5, 1)), 128, 1, 2, "64 64");
    check_plan("leaf rows", `GV_PLAN(u_leaf), $sformatf("%0d", `GV_COLUMN(u_leaf, 0)), 256, 1, 1,
               "32");
    check_plan("spy input", `GV_PLAN(u_spy_in), $sformatf(
               "%0d to %0d", `GV_COLUMN(u_spy_in, 0), `GV_COLUMN(u_spy_in, 23)), 2048, 1, 24,
               "39 to 39");
    check_plan("spy record", `GV_PLAN(u_spy_rec), $sformatf(
               "%0d %0d", `GV_COLUMN(u_spy_rec, 0), `GV_COLUMN(u_spy_rec, 1)), 256, 2, 2,
               "256 256");
    check_plan("256x33", `GV_PLAN(u_odd), $sformatf("%0d", `GV_COLUMN(u_odd, 0)), 256, 1, 1, "34");
    check_plan(
      "64x300", `GV_PLAN(u_wide), $sformatf(
      "%0d to %0d %0d", `GV_COLUMN(u_wide, 0), `GV_COLUMN(u_wide, 9), `GV_COLUMN(u_wide, 10)), 64,
      1, 11, "28 to 28 21");

    wait (u_check.done && u_columns.done && u_level3.done && u_level4.done && u_level5.done &&
          u_leaf.done && u_spy_in.done && u_spy_rec.done && u_odd.done && u_wide.done);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d macro plan errors", errors);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
