// =============================================================================
// tb_spy.sv : spy buffer unit test through the register block
// =============================================================================

module tb_spy;
  import gv_pkg::*;
  import tb_rng_pkg::*;

  parameter bit TRACK_EN = 1'b1;
  parameter int unsigned OBJ_LANES = 8;

  // The 12-lane input has 96 object slots, 16 lanes and a second entry page
  localparam bit DENSE = (OBJ_LANES == 12);
  localparam int unsigned PAGE1_SLOT0 = 56;
  localparam int unsigned PAGE1_WORDS = 80;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned MAX_WAITS = 8;
  localparam int unsigned ENTRIES = 512;
  localparam int unsigned WORDS = 188;
  localparam int unsigned WORD_GAP = 131;
  localparam int unsigned ENTRY_BYTES = 'h400;

  // Event timing, edges after the marker
  localparam int unsigned OPEN_AT = 1;
  localparam int unsigned IN_AT = 25;
  localparam int unsigned REC_AT = 57;

  localparam logic [19:0] A_SPY_CTRL = 20'h048;
  localparam logic [19:0] A_SPY_STATUS = 20'h04C;
  localparam logic [19:0] A_SPY_PAGE = 20'h05C;
  localparam logic [19:0] A_SPY = 20'h80000;
  localparam bit [31:0] FREEZE = 32'h1;
  localparam bit [31:0] RELEASE = 32'h2;

  // ===========================================================================
  // Clock and DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  logic                          open;
  logic                          in_valid;
  spy_in_t                       in_data;
  logic                          rec_valid;
  decision_rec_t                 rec;
  logic          [EVT_NUM_W-1:0] rec_number;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_apb_driver #(.MAX_WAITS(MAX_WAITS)) bus (clk);

  tb_csr_dut #(
    .TRACK_EN (TRACK_EN),
    .OBJ_LANES(OBJ_LANES)
  ) dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .apb       (bus),
    .open      (open),
    .spy_valid (in_valid),
    .spy_in    (in_data),
    .rec_valid (rec_valid),
    .rec       (rec),
    .rec_number(rec_number)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  typedef struct {
    longint             marker;
    spy_in_t            in;
    decision_rec_t      rec;
    bit [EVT_NUM_W-1:0] number;
    bit                 captured;
    int                 entry;
  } event_t;

  event_t        events       [$];
  int            event_at     [longint];  // marker edge to event index
  bit     [31:0] event_number;

  // Slots 56 to 95 and lanes 12 to 15 are zero outside the 12-lane input, as
  // the top level drives them
  function automatic spy_in_t random_in();
    bit      [$bits(spy_in_t)+31:0] bits;
    spy_in_t                        in;
    for (int b = 0; b < $bits(spy_in_t); b += 32) bits[b+:32] = rnd();
    in = spy_in_t'(bits[$bits(spy_in_t)-1:0]);
    if (!DENSE) begin
      for (int k = PAGE1_SLOT0; k < SLOTS_MAX; k++) in.words[k] = '0;
      for (int l = 12; l < 16; l++) in.lane_flags[l] = '0;
    end
    return in;
  endfunction

  function automatic decision_rec_t random_rec();
    bit            [$bits(decision_rec_t)+31:0] bits;
    decision_rec_t                              r;
    for (int b = 0; b < $bits(decision_rec_t); b += 32) bits[b+:32] = rnd();
    r = decision_rec_t'(bits[$bits(decision_rec_t)-1:0]);
    if (!DENSE) begin
      for (int l = 12; l < 16; l++) r.lane_flags[l] = '0;
    end
    return r;
  endfunction

  function automatic event_t new_event(input longint marker);
    event_t e;
    e.marker = marker;
    e.in = random_in();
    e.rec = random_rec();
    e.rec.tag = e.in.tag;
    e.rec.bank = e.in.bank;
    e.number = event_number;
    e.captured = 1'b0;
    e.entry = -1;
    return e;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  longint cycle;  // number of the next rising edge
  bit     m_running;
  bit     m_freezing;
  bit     m_frozen;
  longint m_frozen_at;
  bit     m_page;
  int     m_captured;
  int     m_held;
  int     m_newest;
  int     m_entry_event                            [ENTRIES];
  bit     m_entry_rec                              [ENTRIES];

  function automatic void model_reset();
    m_running = 1'b1;
    m_freezing = 1'b0;
    m_frozen = 1'b0;
    m_frozen_at = -1;
    m_page = 1'b0;
    m_captured = 0;
    m_held = 0;
    m_newest = 0;
    foreach (m_entry_event[e]) m_entry_event[e] = -1;
    foreach (m_entry_rec[e]) m_entry_rec[e] = 1'b0;
  endfunction

  function automatic bit [31:0] model_status();
    return {7'd0, 9'(m_newest), 3'd0, 11'(m_held), m_frozen, m_freezing};
  endfunction

  // Record beat from the record table of the interface specification
  function automatic bit [127:0] beat(input decision_rec_t r, input bit [31:0] number, input int b);
    bit [127:0] d;
    d = '0;
    case (b)
      0: begin
        d[127:112] = r.tag;
        d[111:80] = r.lane_flags[7:0];
        d[79:76] = r.rule_veto;
        d[75] = r.seq_err;
        d[74] = r.bank;
        d[73] = r.vetoed;
        d[72] = r.accept;
        d[63:0] = r.raw;
      end
      1: begin
        d[63:0]   = r.prescaled;
        d[95:64]  = {{8{r.scores[0][23]}}, r.scores[0]};
        d[127:96] = {{8{r.scores[1][23]}}, r.scores[1]};
      end
      2: begin
        d[31:0]  = {{8{r.scores[2][23]}}, r.scores[2]};
        d[63:32] = {{8{r.scores[3][23]}}, r.scores[3]};
        d[95:64] = number;
      end
      default: begin
        d[15:0]  = r.lane_flags[11:8];
        d[27:16] = r.vertex.z_pv;
        d[48:32] = r.vertex.peak;
        d[60:56] = r.vertex.assoc_count;
        d[79:64] = r.lane_flags[15:12];
      end
    endcase
    return d;
  endfunction

  function automatic bit [31:0] entry_word(input int entry, input bit page, input int word);
    event_t e;
    e = events[m_entry_event[entry]];
    if (page) return e.in.words[PAGE1_SLOT0+word/2][(word%2)*32+:32];
    if (word < 112) return e.in.words[word/2][(word%2)*32+:32];
    if (word == 112) return {14'd0, e.in.seq_err, e.in.bank, e.in.tag};
    if (word == 113) return e.in.lane_flags[7:0];
    if (word < 130) return beat(e.rec, e.number, (word - 114) / 4) [((word-114)%4)*32+:32];
    // Track lanes: none stored without them
    if (!TRACK_EN) return (word == 130) ? {e.in.lane_flags[15:12], 16'h0} : '0;
    if (word == 130) return {e.in.lane_flags[15:12], e.in.lane_flags[11:8]};
    return e.in.tracks[(word-132)/2][((word-132)%2)*32+:32];
  endfunction

  // Spy read as the model sees it at the setup edge
  function automatic bit model_spy_read(input bit [19:0] addr, output bit [31:0] data);
    int entry;
    int word;
    entry = int'(addr[18:10]);
    word  = int'(addr[9:2]);
    data  = '0;
    if (!m_frozen || entry >= m_held) return 1'b0;
    if (m_page ? word >= PAGE1_WORDS : (word >= WORDS || word == WORD_GAP)) return 1'b0;
    if (m_entry_event[entry] < 0 || !m_entry_rec[entry])
      $fatal(1, "model: held entry %0d empty", entry);
    data = entry_word(entry, m_page, word);
    return 1'b1;
  endfunction

  function automatic bit model_command_ok(input bit [31:0] data);
    if (data[0] == data[1]) return 1'b0;
    return data[0] ? m_running : m_frozen;
  endfunction

  // Model update at one edge, with any accepted command completing at it
  function automatic void model_edge(input bit freeze, input bit release_cmd);
    longint last;
    bit     running_before;
    running_before = m_running;

    if (release_cmd) begin
      m_running = 1'b1;
      m_frozen = 1'b0;
      m_page = 1'b0;
      m_captured = 0;
      m_held = 0;
      m_newest = 0;
      foreach (m_entry_event[e]) m_entry_event[e] = -1;
      foreach (m_entry_rec[e]) m_entry_rec[e] = 1'b0;
    end

    // A marker here is captured when capture was running before the edge or restarts at it
    if (event_at.exists(cycle) && (running_before || release_cmd)) begin
      events[event_at[cycle]].captured = 1'b1;
      events[event_at[cycle]].entry = m_captured % ENTRIES;
      m_captured++;
    end
    if (event_at.exists(cycle - IN_AT) && events[event_at[cycle-IN_AT]].captured) begin
      m_newest = events[event_at[cycle-IN_AT]].entry;
      m_entry_event[m_newest] = event_at[cycle-IN_AT];
      m_entry_rec[m_newest] = 1'b0;
      if (m_held < ENTRIES) m_held++;
    end
    if (event_at.exists(cycle - REC_AT) && events[event_at[cycle-REC_AT]].captured) begin
      m_entry_rec[events[event_at[cycle-REC_AT]].entry] = 1'b1;
    end

    if (freeze) begin
      m_running = 1'b0;
      m_freezing = 1'b1;
      last = cycle + 1;
      foreach (event_at[t]) begin
        if (t <= cycle && t + REC_AT > cycle && events[event_at[t]].captured) begin
          if (t + REC_AT > last) last = t + REC_AT;
        end
      end
      m_frozen_at = last;
    end else if (m_freezing && cycle == m_frozen_at) begin
      m_freezing = 1'b0;
      m_frozen   = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Traffic and per-edge checker
  // ===========================================================================

  bit                 traffic;
  int unsigned        spacing_min;
  int unsigned        spacing_max;
  longint             next_marker;
  longint             last_marker;
  bit                 xfer_ok;
  bit          [31:0] xfer_expected;
  bit                 model_valid;
  int                 reads_checked;
  int                 markers_at_freeze;
  bit                 page_frozen_at_setup;

  function automatic void fail(input string what);
    $fatal(1, "[edge %0d] %s", cycle, what);
  endfunction

  // Strobes for the coming edge from the events in flight
  function automatic void drive_events();
    open = 1'b0;
    in_valid = 1'b0;
    in_data = random_in();
    rec_valid = 1'b0;
    rec = random_rec();
    rec_number = rnd();
    if (!rst_n) return;
    if (traffic && cycle >= next_marker) begin
      last_marker = cycle;
      event_at[cycle] = events.size();
      events.push_back(new_event(cycle));
      event_number++;
      next_marker = cycle + longint'(spacing_min + rnd() % (spacing_max - spacing_min + 1));
    end
    open = event_at.exists(cycle - OPEN_AT);
    if (event_at.exists(cycle - IN_AT)) begin
      in_valid = 1'b1;
      in_data  = events[event_at[cycle-IN_AT]].in;
    end
    if (event_at.exists(cycle - REC_AT)) begin
      rec_valid  = 1'b1;
      rec        = events[event_at[cycle-REC_AT]].rec;
      rec_number = events[event_at[cycle-REC_AT]].number;
    end
  endfunction

  // The spy window is checked at the setup edge, registers at the completing edge
  function automatic void edge_update();
    bit freeze;
    bit release_cmd;
    bit page_write;
    freeze = 1'b0;
    release_cmd = 1'b0;
    page_write = 1'b0;
    bus.sample(cycle, rst_n);
    if (rst_n && bus.psel && !bus.penable && bus.addr >= A_SPY) begin
      xfer_ok = model_spy_read(bus.addr, xfer_expected) && !bus.write;
    end
    if (rst_n && bus.psel && !bus.penable) page_frozen_at_setup = m_frozen;
    if (bus.completing) begin
      if (bus.addr == A_SPY_STATUS && !bus.write) begin
        xfer_ok = 1'b1;
        xfer_expected = model_status();
      end else if (bus.addr == A_SPY_CTRL && bus.write) begin
        xfer_ok = model_command_ok(bus.wdata);
        xfer_expected = '0;
        freeze = xfer_ok && bus.wdata[0];
        release_cmd = xfer_ok && bus.wdata[1];
      end else if (bus.addr == A_SPY_PAGE) begin
        // The page exists only in the 12-lane input and moves only while frozen
        xfer_ok = DENSE && (!bus.write || page_frozen_at_setup);
        xfer_expected = (xfer_ok && !bus.write) ? 32'(m_page) : '0;
        page_write = xfer_ok && bus.write;
      end
      if (bus.pslverr !== !xfer_ok ||
          bus.prdata !== (xfer_ok && !bus.write ? xfer_expected : 32'h0)) begin
        fail($sformatf(
             "%s 0x%05h data 0x%08h: expected PSLVERR %b PRDATA 0x%08h, seen %b 0x%08h",
             bus.write ? "write" : "read",
             bus.addr,
             bus.wdata,
             !xfer_ok,
             xfer_expected,
             bus.pslverr,
             bus.prdata
             ));
      end
      if (bus.addr >= A_SPY && xfer_ok) reads_checked++;
    end
    if (!rst_n) begin
      model_reset();
      model_valid = 1'b1;
      event_at.delete();
    end else begin
      model_edge(freeze, release_cmd);
      if (page_write) m_page = bus.wdata[0];
    end
    cycle++;
  endfunction

  always @(bus.drive_point) drive_events();
  always @(bus.check_point) edge_update();

  // ===========================================================================
  // APB master
  // ===========================================================================

  task automatic apb(input bit write, input bit [19:0] addr, input bit [31:0] wdata,
                     output bit [31:0] rdata, input longint setup_edge = 0);
    xfer_ok = 1'b0;
    xfer_expected = '0;
    bus.transfer(write, addr, wdata, 4'hF, setup_edge);
    if (addr < A_SPY && bus.waits != 0) begin
      fail($sformatf("register access with %0d wait states", bus.waits));
    end
    if (addr >= A_SPY && (bus.waits < 1 || bus.waits > 4)) begin
      fail($sformatf("spy access with %0d wait states", bus.waits));
    end
    rdata = bus.rdata;
  endtask

  task automatic wr(input bit [19:0] addr, input bit [31:0] data, input longint setup_edge = 0);
    bit [31:0] unused;
    apb(1'b1, addr, data, unused, setup_edge);
  endtask

  task automatic rd(input bit [19:0] addr, output bit [31:0] data, input longint setup_edge = 0);
    apb(1'b0, addr, '0, data, setup_edge);
  endtask

  task automatic expect_err(input bit refused);
    if (bus.err !== refused) fail($sformatf("PSLVERR %b, expected %b", bus.err, refused));
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_for(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    traffic = 1'b0;
    last_marker = -100;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start_traffic(input int unsigned low, input int unsigned high);
    spacing_min = low;
    spacing_max = high;
    next_marker = cycle + 2;
    if (next_marker < last_marker + longint'(low)) next_marker = last_marker + longint'(low);
    traffic = 1'b1;
  endtask

  function automatic bit [19:0] spy_addr(input int entry, input int word);
    return 20'(A_SPY + ENTRY_BYTES * entry + 4 * word);
  endfunction

  // A page write while frozen, read back
  task automatic set_page(input bit page);
    bit [31:0] data;
    wr(A_SPY_PAGE, 32'(page));
    expect_err(1'b0);
    rd(A_SPY_PAGE, data);
    if (data != 32'(page))
      fail($sformatf("SPY_PAGE reads 0x%08h after a write of %0d", data, page));
  endtask

  // Polls SPY_STATUS until FROZEN
  task automatic wait_frozen();
    bit [31:0] status;
    int        polls;
    polls = 0;
    do begin
      rd(A_SPY_STATUS, status);
      polls++;
      if (polls > 400) fail("FROZEN never set");
    end while (!status[1]);
  endtask

  // Every word of some entries, a few words of every held entry, and the refusals
  task automatic read_frozen(input int full_entries);
    bit [31:0] data;
    int        held;
    held = m_held;
    if (!m_frozen) fail("read_frozen while not frozen");
    for (int n = 0; n < full_entries && held > 0; n++) begin
      int entry;
      entry = (n == 0) ? m_newest : (n == 1) ? (m_newest + 1) % held : int'(rnd() % held);
      for (int w = 0; w < ENTRY_BYTES / 4; w++) rd(spy_addr(entry, w), data);
      if (DENSE) begin
        set_page(1'b1);
        for (int w = 0; w < ENTRY_BYTES / 4; w++) rd(spy_addr(entry, w), data);
        set_page(1'b0);
      end
    end
    for (int entry = 0; entry < held; entry++) begin
      rd(spy_addr(entry, 112), data);
      rd(spy_addr(entry, 122), data);
      rd(spy_addr(entry, 130), data);
      rd(spy_addr(entry, 132 + int'(rnd() % 56)), data);
      rd(spy_addr(entry, int'(rnd() % WORDS)), data);
    end
    if (DENSE) begin
      set_page(1'b1);
      for (int entry = 0; entry < held; entry++) begin
        rd(spy_addr(entry, 0), data);
        rd(spy_addr(entry, PAGE1_WORDS - 1), data);
        rd(spy_addr(entry, int'(rnd() % 256)), data);
      end
      rd(spy_addr(0, PAGE1_WORDS), data);
      expect_err(1'b1);
      rd(spy_addr(0, WORD_GAP), data);
      expect_err(1'b1);
      if (held < ENTRIES) begin
        rd(spy_addr(held, 0), data);
        expect_err(1'b1);
      end
      // Bits above the page field are ignored
      wr(A_SPY_PAGE, 32'hFFFF_FFFE);
      expect_err(1'b0);
      rd(A_SPY_PAGE, data);
      if (data != 0) fail($sformatf("SPY_PAGE 0x%08h after a write of 0xFFFFFFFE", data));
      set_page(1'b1);
    end
    if (held < ENTRIES) begin
      rd(spy_addr(held, 0), data);
      expect_err(1'b1);
      rd(spy_addr(ENTRIES - 1, 113), data);
      expect_err(1'b1);
    end
    wr(spy_addr(0, 0), 32'h1234_5678);
    expect_err(1'b1);
    wr(A_SPY_CTRL, FREEZE);
    expect_err(1'b1);
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  task automatic test_refusals_running();
    bit [31:0] data;
    rd(A_SPY_STATUS, data);
    wr(A_SPY_PAGE, 32'h1);
    expect_err(1'b1);
    rd(A_SPY_PAGE, data);
    expect_err(!DENSE);
    rd(spy_addr(0, 0), data);
    expect_err(1'b1);
    wr(A_SPY_CTRL, RELEASE);
    expect_err(1'b1);
    wr(A_SPY_CTRL, 32'h3);
    expect_err(1'b1);
    wr(A_SPY_CTRL, 32'h0);
    expect_err(1'b1);
    wr(spy_addr(3, 5), 32'h1);
    expect_err(1'b1);
  endtask

  // Freeze after about a hundred events, with the buffer not yet full
  task automatic test_freeze_partial();
    bit [31:0] data;
    start_traffic(8, 14);
    while (events.size() < 100) begin
      rd(A_SPY_STATUS, data);
      idle(rnd() % 20);
    end
    wr(A_SPY_CTRL, FREEZE);
    expect_err(1'b0);
    rd(spy_addr(0, 0), data);
    expect_err(1'b1);
    wr(A_SPY_PAGE, 32'h1);
    expect_err(1'b1);
    wait_frozen();
    if (m_held < 90 || m_held >= ENTRIES) fail($sformatf("unexpected held count %0d", m_held));
    read_frozen(4);
  endtask

  // Release on a marker edge, then fill past the wrap at full occupancy and
  // freeze on a marker edge or the edge before it
  task automatic test_full(input bit on_marker);
    longint    m;
    bit [31:0] data;
    traffic = 1'b0;
    idle(2);
    next_marker = cycle + 6;
    if (next_marker < last_marker + 8) next_marker = last_marker + 8;
    spacing_min = 8;
    spacing_max = 8;
    traffic = 1'b1;
    wr(A_SPY_CTRL, RELEASE, next_marker - 1);
    if (bus.done_edge != events[events.size()-1].marker) fail("release not on a marker edge");
    expect_err(1'b0);
    while (events.size() < markers_at_freeze) idle(8);
    while (next_marker < cycle + 3) idle(1);
    m = next_marker;
    wr(A_SPY_CTRL, FREEZE, on_marker ? m - 1 : m - 2);
    expect_err(1'b0);
    idle(2);
    if (events[event_at[m]].captured != on_marker) fail("marker at the freeze edge misclassified");
    if (!events[event_at[m-8]].captured) fail("marker before the freeze not captured");
    rd(A_SPY_STATUS, data);
    wait_frozen();
    if (m_held != ENTRIES) fail($sformatf("held %0d at full occupancy", m_held));
    read_frozen(6);
  endtask

  // With nothing in flight FROZEN follows one edge after the freeze
  task automatic test_freeze_idle();
    bit [31:0] data;
    longint    f;
    traffic = 1'b0;
    idle(80);
    wr(A_SPY_CTRL, RELEASE);
    expect_err(1'b0);
    idle(4);
    wr(A_SPY_CTRL, FREEZE);
    f = bus.done_edge;
    rd(A_SPY_STATUS, data, f + 1);
    if (data != 32'h2) fail($sformatf("SPY_STATUS at f+2: 0x%08h", data));
    rd(spy_addr(0, 0), data);
    expect_err(1'b1);
    wr(A_SPY_CTRL, RELEASE);
    expect_err(1'b0);
  endtask

  // Reset while freezing and while frozen, then capture again from entry 0
  task automatic test_reset();
    bit [31:0] data;
    start_traffic(8, 11);
    idle(300);
    wr(A_SPY_CTRL, FREEZE);
    idle(20);
    if (!m_freezing) fail("not freezing before the reset");
    reset_for(3);
    rd(A_SPY_STATUS, data);
    if (data != 0) fail("SPY_STATUS not cleared by reset");
    start_traffic(8, 11);
    idle(500);
    wr(A_SPY_CTRL, FREEZE);
    wait_frozen();
    reset_for(2);
    rd(A_SPY_STATUS, data);
    start_traffic(8, 9);
    idle(400);
    traffic = 1'b0;
    wr(A_SPY_CTRL, FREEZE);
    wait_frozen();
    read_frozen(3);
  endtask

  // Status reads and commands at random under traffic
  task automatic test_random(input int ops);
    bit [31:0] data;
    int        kind;
    start_traffic(8, 16);
    for (int n = 0; n < ops; n++) begin
      kind = int'(rnd() % 100);
      if (kind < 40) begin
        rd(A_SPY_STATUS, data);
      end else if (kind < 60) begin
        rd(spy_addr(int'(rnd() % ENTRIES), int'(rnd() % 256)), data);
      end else if (kind < 65) begin
        if (m_frozen && m_held > 0) rd(spy_addr(int'(rnd() % m_held), int'(rnd() % 256)), data);
      end else if (kind < 72) begin
        wr(A_SPY_CTRL, chance(80) ? (chance(50) ? FREEZE : RELEASE) : rnd() % 4);
      end else if (kind < 75) begin
        if (chance(50)) wr(A_SPY_PAGE, rnd() % 4);
        else rd(A_SPY_PAGE, data);
      end else if (kind < 99) begin
        idle(1 + rnd() % 40);
      end else begin
        reset_for(1 + rnd() % 3);
        start_traffic(8, 16);
      end
    end
    traffic = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rng_seed(32'h6C07_8965);
    rst_n = 1'b0;
    bus.init();
    traffic = 1'b0;
    spacing_min = 8;
    spacing_max = 8;
    next_marker = 0;
    last_marker = -100;
    model_valid = 1'b0;
    cycle = 0;
    event_number = 0;
    reads_checked = 0;
    markers_at_freeze = 0;
    model_reset();

    reset_for(4);
    test_refusals_running();
    test_freeze_partial();
    markers_at_freeze = events.size() + 600;
    test_full(1'b1);
    markers_at_freeze = events.size() + 530;
    test_full(1'b0);
    test_freeze_idle();
    test_reset();
    test_random(1500);

    $display("%0d events, %0d spy words checked", events.size(), reads_checked);
    bus.pass(cycle);
  end

  initial bus.watchdog(WATCHDOG_CYCLES);

endmodule
