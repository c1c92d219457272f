// =============================================================================
// tb_delay.sv : random check of the pipeline delay at three depths
// =============================================================================

module tb_delay;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned CONFIGS = 3;
  localparam int unsigned DEPTHS[CONFIGS] = '{0, 1, 5};
  localparam int unsigned CYCLES = 5000;
  localparam int unsigned HISTORY = 8;

  // ===========================================================================
  // Clock, reset and DUTs
  // ===========================================================================

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic [WIDTH-1:0] in_data;
  logic             out_valid[CONFIGS];
  logic [WIDTH-1:0] out_data [CONFIGS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar c = 0; c < CONFIGS; c++) begin : g_dut
    gv_delay #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTHS[c])
    ) u_delay (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_data (in_data),
      .o_valid(out_valid[c]),
      .o_data (out_data[c])
    );
  end

  // ===========================================================================
  // Reference history
  // ===========================================================================

  // Entry 0 holds the inputs sampled at the latest rising edge
  bit                      hist_valid  [HISTORY];
  bit                      hist_reset  [HISTORY];
  logic        [WIDTH-1:0] hist_data   [HISTORY];
  int unsigned             errors;
  int unsigned             valid_checks[CONFIGS];

  task automatic record_edge();
    for (int h = HISTORY - 1; h > 0; h--) begin
      hist_valid[h] = hist_valid[h-1];
      hist_reset[h] = hist_reset[h-1];
      hist_data[h]  = hist_data[h-1];
    end
    hist_valid[0] = in_valid;
    hist_reset[0] = !rst_n;
    hist_data[0]  = in_data;
  endtask

  // A registered output at depth D carries the input of D-1 edges ago, unless
  // a reset was sampled on any edge since then.
  task automatic check_outputs();
    for (int c = 0; c < CONFIGS; c++) begin
      bit               exp_valid;
      logic [WIDTH-1:0] exp_data;

      if (DEPTHS[c] == 0) begin
        exp_valid = in_valid;
        exp_data  = in_data;
      end else begin
        exp_valid = hist_valid[DEPTHS[c]-1];
        exp_data  = hist_data[DEPTHS[c]-1];
        for (int h = 0; h < int'(DEPTHS[c]); h++) begin
          if (hist_reset[h]) begin
            exp_valid = 1'b0;
          end
        end
      end

      if (out_valid[c] !== exp_valid) begin
        errors++;
        $display("ERROR depth %0d: valid %b, expected %b at %0t", DEPTHS[c], out_valid[c],
                 exp_valid, $time);
      end else if (exp_valid) begin
        valid_checks[c]++;
        if (out_data[c] !== exp_data) begin
          errors++;
          $display("ERROR depth %0d: data %h, expected %h at %0t", DEPTHS[c], out_data[c],
                   exp_data, $time);
        end
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    errors = 0;
    for (int c = 0; c < CONFIGS; c++) begin
      valid_checks[c] = 0;
    end
    for (int h = 0; h < HISTORY; h++) begin
      hist_valid[h] = 1'b0;
      hist_reset[h] = 1'b1;
      hist_data[h]  = '0;
    end

    // Reset with valid held high, so stale stages would show
    rst_n    = 1'b0;
    in_valid = 1'b1;
    in_data  = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      record_edge();
      @(negedge clk);
      check_outputs();

      // Reset pulses of one to three clocks under traffic
      if (cycle < 3) begin
        rst_n = 1'b0;
      end else if (rst_n && $urandom_range(0, 199) == 0) begin
        rst_n = 1'b0;
      end else if (!rst_n && $urandom_range(0, 1) == 0) begin
        rst_n = 1'b1;
      end
      in_valid = ($urandom_range(0, 2) != 0);
      in_data  = WIDTH'($urandom());

      // Zero depth is combinational, so check it again with the new inputs
      #1;
      check_outputs();
    end

    for (int c = 0; c < CONFIGS; c++) begin
      $display("depth %0d: %0d valid outputs checked", DEPTHS[c], valid_checks[c]);
      if (valid_checks[c] < CYCLES / 4) begin
        errors++;
        $display("ERROR depth %0d: too few valid outputs", DEPTHS[c]);
      end
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
