// =============================================================================
// tb_rate.sv : rate counter and boundary snapshot unit test
// =============================================================================

module tb_rate;
  import gv_pkg::*;
  import tb_rng_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned RANDOM_OPS = 3000;
  localparam int unsigned MAX_WAITS = 8;

  localparam logic [19:0] A_CTRL = 20'h008;
  localparam logic [19:0] A_BOUNDARY = 20'h040;
  localparam logic [19:0] A_SNAP_SEQ = 20'h044;
  localparam logic [19:0] A_RATE0 = 20'h400;

  // ===========================================================================
  // Clock and DUT
  // ===========================================================================

  logic              clk;
  logic              rst_n;
  logic              raw_valid;
  logic [N_TRIG-1:0] raw;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_apb_driver #(.MAX_WAITS(MAX_WAITS)) bus (clk);

  tb_csr_dut dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .apb      (bus),
    .raw_valid(raw_valid),
    .raw      (raw)
  );

  // ===========================================================================
  // Reference model of the rate registers
  // ===========================================================================

  typedef bit [N_TRIG-1:0][31:0] rates_t;

  longint cycle;  // number of the next rising edge
  rates_t m_count;
  rates_t m_rate;
  bit [31:0] m_snap;
  bit [31:0] m_period;
  longint m_next;  // next boundary edge, -1 when stopped
  rates_t m_history[int];  // RATE values after boundary k
  int boundaries;

  function automatic void model_reset();
    m_count  = '0;
    m_rate   = '0;
    m_snap   = '0;
    m_period = '0;
    m_next   = -1;
    m_history.delete();
  endfunction

  // Fires sampled at the edge, then any BOUNDARY write completing at it
  function automatic void model_edge(input bit [N_TRIG-1:0] fire, input bit write,
                                     input bit [31:0] wdata);
    if (m_next == cycle) begin
      m_rate = m_count;
      for (int i = 0; i < N_TRIG; i++) m_count[i] = 32'(fire[i]);
      m_snap++;
      m_history[int'(m_snap)] = m_rate;
      m_next = cycle + longint'(m_period);
      boundaries++;
    end else begin
      for (int i = 0; i < N_TRIG; i++) m_count[i] += 32'(fire[i]);
    end
    if (write) begin
      m_period = wdata;
      m_next   = (wdata == 0) ? -1 : cycle + longint'(wdata);
    end
  endfunction

  function automatic bit [31:0] model_read(input bit [19:0] addr);
    if (addr >= A_RATE0 && addr < A_RATE0 + 4 * N_TRIG) return m_rate[(addr-A_RATE0)>>2];
    if (addr == A_SNAP_SEQ) return m_snap;
    if (addr == A_BOUNDARY) return m_period;
    return '0;
  endfunction

  // ===========================================================================
  // Per-edge checker and fire schedule
  // ===========================================================================

  bit          [N_TRIG-1:0] fire_at      [longint];
  int unsigned              fire_percent;
  bit                       model_valid;

  function automatic void fail(input string what);
    $fatal(1, "[edge %0d] %s", cycle, what);
  endfunction

  // Fires for the coming edge, from the schedule or at random
  function automatic void drive_fires();
    raw_valid = 1'b0;
    raw = '0;
    if (fire_at.exists(cycle)) begin
      raw_valid = 1'b1;
      raw = fire_at[cycle];
      fire_at.delete(cycle);
    end else if (fire_percent != 0 && chance(fire_percent)) begin
      raw_valid = 1'b1;
      raw = {rnd(), rnd()} & {rnd(), rnd()};
    end else if (chance(5)) begin
      // Raw bits without their strobe do not count
      raw = {rnd(), rnd()};
    end
  endfunction

  function automatic void edge_update();
    bit [N_TRIG-1:0] fire;
    bit              write;
    bit [      31:0] expected;

    fire  = raw_valid ? raw : '0;
    write = 1'b0;
    bus.sample(cycle, rst_n);
    if (bus.completing) begin
      if (bus.pslverr) fail($sformatf("access 0x%05h refused", bus.addr));
      if (!bus.write && model_valid) begin
        expected = model_read(bus.addr);
        if (bus.prdata !== expected) begin
          fail($sformatf("read 0x%05h: expected 0x%08h, seen 0x%08h", bus.addr, expected, bus.prdata
               ));
        end
      end
      write = bus.write && (bus.addr == A_BOUNDARY);
    end
    if (!rst_n) begin
      model_reset();
      model_valid = 1'b1;
    end else begin
      model_edge(fire, write, bus.wdata);
    end
    cycle++;
  endfunction

  always @(bus.drive_point) drive_fires();
  always @(bus.check_point) edge_update();

  // ===========================================================================
  // APB master
  // ===========================================================================

  // Setup phase at the edge numbered setup_edge, or after one idle clock when 0
  task automatic wr(input bit [19:0] addr, input bit [31:0] data, input longint setup_edge = 0);
    bus.transfer(1'b1, addr, data, 4'hF, setup_edge);
  endtask

  task automatic rd(input bit [19:0] addr, output bit [31:0] data);
    bus.transfer(1'b0, addr, '0, 4'hF, 0);
    data = bus.rdata;
  endtask

  task automatic rd_expect(input bit [19:0] addr, input bit [31:0] expected,
                           input longint setup_edge = 0);
    bus.transfer(1'b0, addr, '0, 4'hF, setup_edge);
    if (bus.rdata !== expected) begin
      fail($sformatf("directed read 0x%05h: expected 0x%08h, seen 0x%08h", addr, expected, bus.rdata
           ));
    end
  endtask

  // Returns at the falling edge before rising edge n
  task automatic wait_edge(input longint n);
    while (cycle < n) @(negedge clk);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_for(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic bit [N_TRIG-1:0] bit_of(input int unsigned i);
    return N_TRIG'(1) << i;
  endfunction

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  // Fires just before, at and just after a boundary edge
  task automatic test_fire_on_boundary();
    longint w;
    fire_percent = 0;
    wr(A_BOUNDARY, 32'd40);
    w = bus.done_edge;
    fire_at[w+39] = bit_of(5);
    fire_at[w+40] = bit_of(5) | bit_of(9);
    fire_at[w+41] = bit_of(5);
    fire_at[w+80] = bit_of(9);
    wait_edge(w + 42);
    rd_expect(A_SNAP_SEQ, 32'd1);
    rd_expect(A_RATE0 + 4 * 5, 32'd1);
    rd_expect(A_RATE0 + 4 * 9, 32'd0);
    wait_edge(w + 82);
    rd_expect(A_SNAP_SEQ, 32'd2);
    rd_expect(A_RATE0 + 4 * 5, 32'd2);
    rd_expect(A_RATE0 + 4 * 9, 32'd1);
    wait_edge(w + 122);
    rd_expect(A_RATE0 + 4 * 9, 32'd1);
    rd_expect(A_RATE0 + 4 * 5, 32'd0);
  endtask

  // BOUNDARY 0 stops the boundaries without restarting the counts
  task automatic test_boundary_off();
    bit [31:0] seq;
    longint    w;
    fire_percent = 0;
    wr(A_BOUNDARY, 32'd0);
    rd(A_SNAP_SEQ, seq);
    w = bus.done_edge;
    for (int k = 1; k <= 6; k++) fire_at[w+10*k] = bit_of(63) | bit_of(0);
    idle(200);
    rd_expect(A_SNAP_SEQ, seq);
    wr(A_BOUNDARY, 32'd25);
    w = bus.done_edge;
    fire_at[w+24] = bit_of(63);
    wait_edge(w + 26);
    rd_expect(A_SNAP_SEQ, seq + 1);
    rd_expect(A_RATE0 + 4 * 63, 32'd7);
    rd_expect(A_RATE0, 32'd6);
    wr(A_BOUNDARY, 32'd0);
    idle(100);
    rd_expect(A_SNAP_SEQ, seq + 1);
  endtask

  // A write completing at a boundary edge keeps that boundary
  task automatic test_write_at_boundary();
    longint    w;
    longint    b;
    bit [31:0] seq;
    fire_percent = 0;
    rd(A_SNAP_SEQ, seq);
    wr(A_BOUNDARY, 32'd30);
    w = bus.done_edge;
    b = w + 30;
    fire_at[b-1] = bit_of(17);
    fire_at[b] = bit_of(17);
    wr(A_BOUNDARY, 32'd50, b - 1);
    if (bus.done_edge != b) fail("write did not complete at the boundary edge");
    rd_expect(A_SNAP_SEQ, seq + 1);
    rd_expect(A_RATE0 + 4 * 17, 32'd1);
    rd_expect(A_SNAP_SEQ, seq + 1, b + 49);
    rd_expect(A_SNAP_SEQ, seq + 2, b + 51);
    rd_expect(A_RATE0 + 4 * 17, 32'd1);

    // Period 1 written at a boundary edge, then a write one edge before a boundary
    wr(A_BOUNDARY, 32'd20);
    w = bus.done_edge;
    wr(A_BOUNDARY, 32'd1, w + 19);
    idle(10);
    wr(A_BOUNDARY, 32'd9);
    w = bus.done_edge;
    rd(A_SNAP_SEQ, seq);
    wr(A_BOUNDARY, 32'd12, w + 7);
    if (bus.done_edge != w + 8) fail("write did not complete one edge before the boundary");
    rd_expect(A_SNAP_SEQ, seq);
    wait_edge(w + 8 + 12 + 1);
    rd_expect(A_SNAP_SEQ, seq + 1);
  endtask

  // Software reads SNAP_SEQ around the 64 RATE registers while fires go on
  task automatic test_consistent_reads();
    bit [31:0] seq_before;
    bit [31:0] seq_after;
    bit [31:0] values     [N_TRIG];
    int        retries;
    int        good;
    fire_percent = 20;
    wr(A_BOUNDARY, 32'd400);
    retries = 0;
    good = 0;
    while (good < 12) begin
      rd(A_SNAP_SEQ, seq_before);
      for (int i = 0; i < N_TRIG; i++) rd(20'(A_RATE0 + 4 * i), values[i]);
      rd(A_SNAP_SEQ, seq_after);
      if (seq_before != seq_after) begin
        retries++;
        if (retries > 40) fail("SNAP_SEQ never stable across 64 reads");
      end else begin
        good++;
        if (seq_before != 0) begin
          for (int i = 0; i < N_TRIG; i++) begin
            if (values[i] !== m_history[int'(seq_before)][i]) begin
              fail($sformatf(
                   "RATE %0d of period %0d: expected 0x%08h, seen 0x%08h",
                   i,
                   seq_before,
                   m_history[int'(seq_before)][i],
                   values[i]
                   ));
            end
          end
        end
      end
      idle(rnd() % 60);
    end
    if (retries == 0) fail("no read sequence crossed a boundary");
    $display("consistent reads: %0d good, %0d retried", good, retries);
    fire_percent = 0;
  endtask

  // CNT_CLR leaves the rate counters alone
  task automatic test_clear();
    bit [31:0] seq;
    bit [31:0] value;
    fire_percent = 30;
    wr(A_BOUNDARY, 32'd15);
    idle(100);
    wr(A_CTRL, 32'h2);
    rd(A_SNAP_SEQ, seq);
    if (seq == 0) fail("no boundary seq_before the clear");
    rd(A_RATE0 + 4 * 3, value);
    idle(40);
    fire_percent = 0;
  endtask

  // Counters near the wrap, preloaded because 2^32 fires are out of reach
  task automatic test_wrap();
    longint w;
    fire_percent = 0;
    wr(A_BOUNDARY, 32'd0);
    @(negedge clk);
    force dut.u_csr.u_rate.count_r = {N_TRIG{32'hFFFF_FFFE}};
    m_count = {N_TRIG{32'hFFFF_FFFE}};
    @(negedge clk);
    release dut.u_csr.u_rate.count_r;
    wr(A_BOUNDARY, 32'd20);
    w = bus.done_edge;
    fire_at[w+5] = '1;
    fire_at[w+6] = bit_of(1);
    fire_at[w+7] = bit_of(1);
    wait_edge(w + 22);
    rd_expect(A_RATE0, 32'hFFFF_FFFF);
    rd_expect(A_RATE0 + 4, 32'h0000_0001);
  endtask

  task automatic test_random();
    bit [31:0] data;
    int        kind;
    fire_percent = 15;
    for (int n = 0; n < RANDOM_OPS; n++) begin
      kind = int'(rnd() % 100);
      if (kind < 50) begin
        rd(20'(A_RATE0 + 4 * (rnd() % N_TRIG)), data);
      end else if (kind < 70) begin
        rd(A_SNAP_SEQ, data);
      end else if (kind < 80) begin
        data = chance(20) ? 32'd0 : 32'(1 + rnd() % 40);
        if (chance(5)) data = rnd();
        wr(A_BOUNDARY, data);
      end else if (kind < 85) begin
        rd(A_BOUNDARY, data);
      end else if (kind < 99) begin
        idle(1 + rnd() % 20);
      end else begin
        reset_for(1 + rnd() % 3);
      end
    end
    fire_percent = 0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rng_seed(32'h2545_F491);
    rst_n = 1'b0;
    bus.init();
    raw_valid = 1'b0;
    raw = '0;
    fire_percent = 0;
    model_valid = 1'b0;
    cycle = 0;
    boundaries = 0;
    model_reset();

    reset_for(4);
    rd_expect(A_SNAP_SEQ, 32'd0);
    rd_expect(A_RATE0, 32'd0);
    test_fire_on_boundary();
    test_boundary_off();
    test_write_at_boundary();
    test_consistent_reads();
    test_clear();
    test_wrap();

    // Reset in mid-period, then an access in the first cycle after it
    fire_percent = 30;
    wr(A_BOUNDARY, 32'd7);
    idle(30);
    reset_for(2);
    rd_expect(A_SNAP_SEQ, 32'd0);
    rd_expect(A_BOUNDARY, 32'd0);
    fire_percent = 0;

    test_random();

    $display("%0d boundaries checked", boundaries);
    bus.pass(cycle);
  end

  initial bus.watchdog(WATCHDOG_CYCLES);

endmodule
