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

  // Spy buffer input arrays with and without the track lanes, on four address
  // copies as the spy drives them, and the record array. The readout FIFO rides
  // on the two-port side of the first.
  tb_ram #(
    .SP_DEPTH       (2048),
    .SP_WIDTH       (1376),
    .TP_DEPTH       (128),
    .TP_WIDTH       (128),
    .SP_MACRO_ADDR_W(11),
    .SP_ADDR_COPIES (4),
    .STANDALONE     (1'b0)
  ) u_spy_in ();

  tb_ram #(
    .SP_DEPTH       (2048),
    .SP_WIDTH       (928),
    .TP_DEPTH       (16),
    .TP_WIDTH       (32),
    .SP_MACRO_ADDR_W(11),
    .SP_ADDR_COPIES (4),
    .STANDALONE     (1'b0)
  ) u_spy_in_notrack ();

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

  // Columns on each address copy of the spy input arrays, as the wrapper
  // connects them
  int unsigned spy_load[4];
  int unsigned notrack_load[4];

  for (genvar c = 0; c < 36; c++) begin : g_spy_load
    initial spy_load[u_spy_in.u_single.g_macro.g_row[0].g_column[c].COPY]++;
  end

  for (genvar c = 0; c < 24; c++) begin : g_notrack_load
    initial notrack_load[u_spy_in_notrack.u_single.g_macro.g_row[0].g_column[c].COPY]++;
  end

  task automatic check_copies(input string name, input int unsigned load[4],
                              input int unsigned planned);
    foreach (load[a]) begin
      if (load[a] != planned) begin
        errors++;
        $display("ERROR %s: address copy %0d drives %0d columns, planned %0d", name, a, load[a],
                 planned);
      end
    end
  endtask

  // Column widths of a plan in column order, the shapes of the wrapper's table
  // taken in turn
  localparam int unsigned SHAPES = 8;

  function automatic string column_widths(input logic [SHAPES-1:0][7:0] plan,
                                          input int unsigned shape_width[SHAPES]);
    string text;
    text = "";
    for (int s = 0; s < SHAPES; s++) begin
      for (int c = 0; c < int'(plan[s]); c++) begin
        text = (text == "") ? $sformatf("%0d", shape_width[s]) :
          $sformatf("%s %0d", text, shape_width[s]);
      end
    end
    return text;
  endfunction

  function automatic string repeated(input int unsigned width, input int unsigned count);
    string text;
    text = $sformatf("%0d", width);
    for (int c = 1; c < int'(count); c++) text = $sformatf("%s %0d", text, width);
    return text;
  endfunction

  `define GV_PLAN(inst) \
    inst.u_single.MACRO_DEPTH, inst.u_single.g_macro.ROWS, inst.u_single.g_macro.COLUMNS, \
    column_widths(inst.u_single.PLAN, inst.u_single.SHAPE_WIDTH)

  initial begin
    errors = 0;
    check_plan("192x24", `GV_PLAN(u_check), 64, 3, 1, "25");
    check_plan("512x48", `GV_PLAN(u_columns), 256, 2, 2, "32 32");
    check_plan("level 3", `GV_PLAN(u_level3), 64, 1, 5, "28 25 21 21 21");
    check_plan("level 4", `GV_PLAN(u_level4), 64, 1, 5, "28 25 21 21 21");
    check_plan("level 5", `GV_PLAN(u_level5), 128, 1, 2, "64 64");
    check_plan("leaf rows", `GV_PLAN(u_leaf), 256, 1, 1, "32");
    check_plan("spy input", `GV_PLAN(u_spy_in), 2048, 1, 36, repeated(39, 36));
    check_plan("spy input, no tracks", `GV_PLAN(u_spy_in_notrack), 2048, 1, 24, repeated(39, 24));
    check_plan("spy record", `GV_PLAN(u_spy_rec), 256, 2, 2, "256 256");
    check_plan("256x33", `GV_PLAN(u_odd), 256, 1, 1, "34");
    check_plan("64x300", `GV_PLAN(u_wide), 64, 1, 11, {repeated(28, 10), " 21"});

    wait (u_check.done && u_columns.done && u_level3.done && u_level4.done && u_level5.done &&
          u_leaf.done && u_spy_in.done && u_spy_in_notrack.done && u_spy_rec.done && u_odd.done &&
          u_wide.done);
    check_copies("spy input", spy_load, 9);
    check_copies("spy input, no tracks", notrack_load, 6);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d macro plan errors", errors);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
