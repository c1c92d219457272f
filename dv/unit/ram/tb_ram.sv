// =============================================================================
// tb_ram.sv : random check of the RAM wrappers against a model
// =============================================================================

module tb_ram #(
  parameter int unsigned SP_DEPTH        = 48,
  parameter int unsigned SP_WIDTH        = 24,
  parameter int unsigned TP_DEPTH        = 64,
  parameter int unsigned TP_WIDTH        = 128,
  parameter int unsigned SP_MACRO_ADDR_W = $clog2(SP_DEPTH),
  parameter int unsigned SP_ADDR_COPIES  = 1,
  parameter bit          STANDALONE      = 1'b1
);

  timeunit 1ns; timeprecision 1ps;

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned SP_ADDR_W = $clog2(SP_DEPTH);
  localparam int unsigned TP_ADDR_W = $clog2(TP_DEPTH);
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RANDOM_W = 32 * (((SP_WIDTH > TP_WIDTH) ? SP_WIDTH : TP_WIDTH) + 31) / 32;

  // ===========================================================================
  // Clock and DUT
  // ===========================================================================

  logic                 clk;

  logic                 sp_en;
  logic                 sp_we;
  logic [SP_ADDR_W-1:0] sp_addr;
  logic [ SP_WIDTH-1:0] sp_wdata;
  logic [ SP_WIDTH-1:0] sp_rdata;

  logic                 tp_re;
  logic [TP_ADDR_W-1:0] tp_raddr;
  logic [ TP_WIDTH-1:0] tp_rdata;
  logic                 tp_we;
  logic [TP_ADDR_W-1:0] tp_waddr;
  logic [ TP_WIDTH-1:0] tp_wdata;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gv_ram_1rw #(
    .DEPTH      (SP_DEPTH),
    .WIDTH      (SP_WIDTH),
    .ADDR_COPIES(SP_ADDR_COPIES)
  ) u_single (
    .i_clk  (clk),
    .i_en   ({SP_ADDR_COPIES{sp_en}}),
    .i_we   ({SP_ADDR_COPIES{sp_we}}),
    .i_addr ({SP_ADDR_COPIES{sp_addr}}),
    .i_wdata(sp_wdata),
    .o_rdata(sp_rdata)
  );

  gv_ram_1r1w #(
    .DEPTH(TP_DEPTH),
    .WIDTH(TP_WIDTH)
  ) u_dual (
    .i_clk  (clk),
    .i_re   (tp_re),
    .i_raddr(tp_raddr),
    .o_rdata(tp_rdata),
    .i_we   (tp_we),
    .i_waddr(tp_waddr),
    .i_wdata(tp_wdata)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================

  logic        [ SP_WIDTH-1:0] sp_model        [SP_DEPTH];
  bit                          sp_written      [SP_DEPTH];
  logic        [ SP_WIDTH-1:0] sp_expect;
  bit                          sp_expect_set;
  bit                          sp_compare;
  logic        [ SP_WIDTH-1:0] sp_idle_word    [       2];
  bit                          sp_idle_set     [       2];
  bit                          sp_idle_compare;
  logic        [SP_ADDR_W-1:0] sp_last_addr;

  logic        [ TP_WIDTH-1:0] tp_model        [TP_DEPTH];
  bit                          tp_written      [TP_DEPTH];
  logic        [ TP_WIDTH-1:0] tp_expect;
  bit                          tp_expect_set;
  bit                          tp_compare;

  int unsigned                 errors;
  int unsigned                 sp_checks;
  int unsigned                 sp_undefined;
  int unsigned                 sp_idle_checks;
  int unsigned                 sp_idle_matches;
  int unsigned                 sp_writes;
  int unsigned                 tp_checks;
  int unsigned                 tp_undefined;
  int unsigned                 tp_collisions;
  bit                          done;

  function automatic logic [RANDOM_W-1:0] random_bits();
    logic [RANDOM_W-1:0] value;
    for (int w = 0; w < RANDOM_W / 32; w++) begin
      value[w*32+:32] = $urandom();
    end
    return value;
  endfunction

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  // Inputs change on the falling edge. Outputs are checked there too, one
  // clock after the access that produced them.
  task automatic step();
    @(negedge clk);

    // Single-port check
    if (sp_compare) begin
      sp_checks++;
      if (sp_rdata !== sp_expect) begin
        errors++;
        $display("ERROR 1rw: rdata %h, expected %h", sp_rdata, sp_expect);
      end
    end

    // Idle read data must not be the word at the address, nor the word that a
    // macro of the last row would read there
    if (sp_idle_compare) begin
      sp_idle_checks++;
      for (int c = 0; c < 2; c++) begin
        if (sp_idle_set[c] && sp_rdata === sp_idle_word[c]) begin
          sp_idle_matches++;
          break;
        end
      end
    end

    // Two-port check
    if (tp_compare) begin
      tp_checks++;
      if (tp_rdata !== tp_expect) begin
        errors++;
        $display("ERROR 1r1w: rdata %h, expected %h", tp_rdata, tp_expect);
      end
    end
  endtask

  task automatic drive_random(input int unsigned phase);
    int unsigned sp_pick;
    int unsigned tp_pick;

    // Single port: idle, read or write
    sp_pick  = $urandom_range(0, 9);
    sp_en    = (sp_pick >= 3);
    sp_we    = (sp_pick >= 7) || (phase == 0);
    sp_addr  = SP_ADDR_W'($urandom_range(0, SP_DEPTH - 1));
    sp_wdata = SP_WIDTH'(random_bits());

    // Two port, with forced collisions
    tp_pick  = $urandom_range(0, 9);
    tp_re    = (tp_pick >= 4);
    tp_we    = ($urandom_range(0, 9) >= 5) || (phase == 0);
    tp_raddr = TP_ADDR_W'($urandom_range(0, TP_DEPTH - 1));
    tp_waddr = (tp_pick == 9) ? tp_raddr : TP_ADDR_W'($urandom_range(0, TP_DEPTH - 1));
    tp_wdata = TP_WIDTH'(random_bits());
  endtask

  // Model update for the access about to be sampled at the next rising edge
  task automatic model_access();
    // Single port: data only after a read
    sp_idle_compare = !sp_en && !sp_we;
    if (sp_idle_compare) begin
      logic [SP_ADDR_W-1:0] low_mask;
      logic [SP_ADDR_W-1:0] row_addr;

      low_mask = SP_ADDR_W'((1 << SP_MACRO_ADDR_W) - 1);
      row_addr = (sp_addr & low_mask) | (sp_last_addr & ~low_mask);
      sp_idle_set[0] = sp_written[sp_addr];
      sp_idle_word[0] = sp_model[sp_addr];
      sp_idle_set[1] = sp_written[row_addr];
      sp_idle_word[1] = sp_model[row_addr];
    end
    if (sp_en) begin
      sp_last_addr = sp_addr;
    end
    sp_expect_set = sp_en && !sp_we && sp_written[sp_addr];
    if (sp_expect_set) begin
      sp_expect = sp_model[sp_addr];
    end else begin
      sp_undefined++;
    end
    if (sp_en && sp_we) begin
      sp_writes++;
      sp_model[sp_addr]   = sp_wdata;
      sp_written[sp_addr] = 1'b1;
    end
    sp_compare = sp_expect_set;

    // Two port: no data on a collision
    if (tp_re && tp_we && tp_waddr == tp_raddr) begin
      tp_collisions++;
    end
    tp_expect_set = tp_re && !(tp_we && tp_waddr == tp_raddr) && tp_written[tp_raddr];
    if (tp_expect_set) begin
      tp_expect = tp_model[tp_raddr];
    end else begin
      tp_undefined++;
    end
    if (tp_we) begin
      tp_model[tp_waddr]   = tp_wdata;
      tp_written[tp_waddr] = 1'b1;
    end
    tp_compare = tp_expect_set;
  endtask

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    errors = 0;
    done = 1'b0;
    sp_compare = 1'b0;
    sp_idle_compare = 1'b0;
    sp_last_addr = '0;
    tp_compare = 1'b0;
    sp_expect_set = 1'b0;
    tp_expect_set = 1'b0;
    for (int a = 0; a < SP_DEPTH; a++) begin
      sp_written[a] = 1'b0;
    end
    for (int a = 0; a < TP_DEPTH; a++) begin
      tp_written[a] = 1'b0;
    end

    sp_en = 1'b0;
    tp_re = 1'b0;
    tp_we = 1'b0;
    repeat (2) step();

    // Mostly writes first, then mixed traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      drive_random((cycle < 64) ? 0 : 1);
      model_access();
      step();
    end

    $display("1rw %0dx%0d: %0d checks, %0d undefined, %0d writes", SP_DEPTH, SP_WIDTH, sp_checks,
             sp_undefined, sp_writes);
    $display("1r1w %0dx%0d: %0d checks, %0d undefined, %0d collisions", TP_DEPTH, TP_WIDTH,
             tp_checks, tp_undefined, tp_collisions);
    $display("1rw %0dx%0d idle: %0d checks, %0d held words", SP_DEPTH, SP_WIDTH, sp_idle_checks,
             sp_idle_matches);
    if (sp_idle_matches * 4 > sp_idle_checks) begin
      errors++;
      $display("ERROR 1rw: read data after an idle clock is a stored word");
    end
    if (sp_idle_checks < CYCLES / 20 || sp_checks < CYCLES / 4 || sp_undefined < CYCLES / 8 || tp_collisions < CYCLES / 50) begin
      errors++;
      $display("ERROR: too little coverage");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end

    // Under a parent testbench, the parent ends the run
    done = 1'b1;
    if (STANDALONE) begin
      $display("TEST PASSED");
      $finish(0);
    end
  end

endmodule
