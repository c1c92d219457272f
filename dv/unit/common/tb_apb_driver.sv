// =============================================================================
// tb_apb_driver.sv : APB4 master and bus checker shared by the register benches
// =============================================================================

// The bench drives transfers from one thread at falling edges. At each
// check_point, one unit before a rising edge, it calls sample() with its number
// of that edge; sample() checks the bus rules that hold for every access and
// records the outcome of the transfer, and the bench's own model checks PSLVERR
// and PRDATA against the register map. Other stimulus changes at drive_point,
// one unit after the falling edge.
interface tb_apb_driver #(
  parameter int unsigned MAX_WAITS = 8
) (
  input logic clk
);
  import gv_pkg::*;

  typedef enum int unsigned {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  // Master side
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [APB_ADDR_W-1:0] paddr;
  logic        [          31:0] pwdata;
  logic        [           3:0] pstrb;
  logic        [           2:0] pprot;

  // Slave side
  logic        [          31:0] prdata;
  logic                         pready;
  logic                         pslverr;

  // Transfer on the bus and its outcome
  phase_e                       phase;
  bit                           write;
  bit          [          19:0] addr;
  bit          [          31:0] wdata;
  bit          [           3:0] strb;
  bit                           done;  // completed, or abandoned by reset
  bit                           abandoned;
  bit                           err;
  bit          [          31:0] rdata;
  longint                       setup_edge;
  longint                       done_edge;
  int unsigned                  waits;  // access clocks with PREADY low so far
  int unsigned                  access_index;  // access clock of the edge sampled last, from 0
  bit                           completing;  // the transfer completes at the edge sampled last
  longint                       edge_now;  // edge sampled last
  longint                       next_edge;  // edge that samples what is driven now

  function automatic string describe();
    if (phase == PHASE_IDLE && done_edge < 0) return "none";
    if (write) return $sformatf("write 0x%05h data 0x%08h strb 0x%h", addr, wdata, strb);
    return $sformatf("read 0x%05h", addr);
  endfunction

  function automatic void fail(input string what);
    $fatal(1, "[edge %0d] APB: %s\n  transfer: %s", edge_now, what, describe());
  endfunction

  // ===========================================================================
  // Bench timing
  // ===========================================================================

  event drive_point;
  event check_point;

  task automatic mark_points();
    forever begin
      @(negedge clk);
      #1;
      ->drive_point;
      #3;
      ->check_point;
    end
  endtask

  initial mark_points();

  // PWDATA of a read changes at every clock of the transfer, since APB leaves
  // it free. Its own xorshift keeps the benches' random streams unchanged.
  bit [31:0] read_noise = 32'h2545_F491;

  always @(drive_point) begin
    read_noise ^= read_noise << 13;
    read_noise ^= read_noise >> 17;
    read_noise ^= read_noise << 5;
    if (phase != PHASE_IDLE && !write && !done) pwdata = read_noise;
  end

  // End of test: the line the test runner looks for, and the cycle watchdog
  task automatic pass(input longint cycles);
    $display("TEST PASSED (%0d cycles)", cycles);
    $finish;
  endtask

  task automatic watchdog(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", cycles);
  endtask

  // ===========================================================================
  // Master
  // ===========================================================================

  // Idle bus. The noise fills the fields of an unselected bus, which the slave ignores.
  function automatic void release_bus(input bit [31:0] noise = '0);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = noise[31];
    paddr   = noise[19:0];
    pwdata  = {noise[15:0], noise[31:16]};
    pstrb   = noise[23:20];
    pprot   = noise[26:24];
    phase   = PHASE_IDLE;
  endfunction

  function automatic void init();
    release_bus();
    write = 1'b0;
    addr = '0;
    wdata = '0;
    strb = '0;
    done = 1'b1;
    abandoned = 1'b0;
    err = 1'b0;
    rdata = '0;
    setup_edge = -1;
    done_edge = -1;
    waits = 0;
    access_index = 0;
    completing = 1'b0;
    edge_now = -1;
    next_edge = 0;
  endfunction

  // Setup phase for the coming edge. A read has no strobe and noise on PWDATA,
  // which changes again at every drive_point of the transfer.
  function automatic void drive_setup(input bit wr, input bit [19:0] a, input bit [31:0] d,
                                      input bit [3:0] s, input bit [31:0] noise);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = wr;
    paddr = a;
    pwdata = wr ? d : noise;
    pstrb = wr ? s : 4'h0;
    pprot = noise[2:0];
    write = wr;
    addr = a;
    wdata = d;
    strb = s;
    done = 1'b0;
    abandoned = 1'b0;
    err = 1'b0;
    rdata = '0;
    waits = 0;
    access_index = 0;
    setup_edge = next_edge;
    phase = PHASE_SETUP;
  endfunction

  // Setup phase at edge setup_at: the coming edge when negative, the edge
  // after one idle clock when 0. Then the access phase is driven, and the task
  // returns at the falling edge after the setup edge.
  task automatic start(input bit wr, input bit [19:0] a, input bit [31:0] d,
                       input bit [3:0] s = 4'hF, input longint setup_at = -1,
                       input bit [31:0] noise = '0);
    if (setup_at == 0) setup_at = next_edge + 1;
    while (setup_at >= 0 && next_edge < setup_at) @(negedge clk);
    if (setup_at >= 0 && next_edge != setup_at) begin
      fail($sformatf("setup edge %0d already passed, next edge %0d", setup_at, next_edge));
    end
    drive_setup(wr, a, d, s, noise);
    @(negedge clk);
    penable = 1'b1;
    phase   = PHASE_ACCESS;
  endtask

  // Waits for the completion, then frees the bus at the falling edge after it
  task automatic finish(input bit [31:0] noise = '0);
    int unsigned clocks;
    clocks = 0;
    while (!done) begin
      @(negedge clk);
      clocks++;
      if (clocks > MAX_WAITS + 1) fail("transfer never completes");
    end
    release_bus(noise);
  endtask

  task automatic transfer(input bit wr, input bit [19:0] a, input bit [31:0] d,
                          input bit [3:0] s = 4'hF, input longint setup_at = -1,
                          input bit [31:0] noise = '0);
    start(wr, a, d, s, setup_at, noise);
    finish(noise);
  endtask

  // ===========================================================================
  // Checker
  // ===========================================================================

  // Bus rules for the edge about to be taken, and the transfer's outcome at it
  function automatic void sample (input longint edge_at, input logic rst_n);
    edge_now   = edge_at;
    next_edge  = edge_at + 1;
    completing = 1'b0;
    if (!rst_n) begin
      if (pready !== 1'b0 || pslverr !== 1'b0) begin
        fail($sformatf("PREADY %b PSLVERR %b in reset", pready, pslverr));
      end
      if (phase != PHASE_IDLE && !done) begin
        done = 1'b1;
        abandoned = 1'b1;
        err = 1'b1;
        done_edge = edge_at;
      end
      return;
    end
    if ($isunknown({pready, pslverr, prdata})) begin
      fail($sformatf("unknown output: PREADY %b PSLVERR %b PRDATA %h", pready, pslverr, prdata));
    end
    if (pslverr && !pready) fail("PSLVERR without PREADY");
    if (pready && !(phase == PHASE_ACCESS && psel && penable && !done)) begin
      fail("PREADY outside an access phase");
    end
    if ((!pready || pwrite) && prdata !== '0) begin
      fail($sformatf("PRDATA 0x%08h without a read completion", prdata));
    end
    if (phase == PHASE_ACCESS && !done) begin
      access_index = waits;
      completing   = pready;
      if (pready) begin
        done      = 1'b1;
        err       = pslverr;
        rdata     = prdata;
        done_edge = edge_at;
      end else begin
        waits++;
      end
    end
  endfunction

endinterface
