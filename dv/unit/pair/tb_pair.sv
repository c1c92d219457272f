// =============================================================================
// tb_pair.sv : pairwise feature unit testbench
// =============================================================================

module tb_pair;
  import gv_pkg::*;

  localparam int STAGES = START_AT - SORT_AT;
  localparam int PAIR_ENTRIES = F_TRACK0 - F_PAIR0;
  localparam string DIR = "build/test/pair";

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  logic clk;
  logic rst_n;
  int   cycle;
  int   max_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle > max_cycles)
      $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                       valid_in;
  obj_t  [   LEAD_OBJS-1:0]                   lead_in;
  logic  [      LEVELS-1:0]                   load_in;
  feat_t [      LEVELS-1:0][PAIR_ENTRIES-1:0] copy_out;
  feat_t [PAIR_ENTRIES-1:0]                   pair_out;

  gv_pair u_pair (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(valid_in),
    .i_lead (lead_in),
    .i_load (load_in),
    .o_copy (copy_out)
  );

  // Copy loads as gv_feat gives them: copy 0 when the mass code is ready, copy
  // k two edges after copy k - 1
  logic [STAGES+2*LEVELS-2:0] load_sr;

  always_ff @(posedge clk) begin
    if (!rst_n) load_sr <= '0;
    else load_sr <= {load_sr[STAGES+2*LEVELS-3:0], valid_in};
  end

  for (genvar k = 0; k < LEVELS; k++) begin : g_load
    assign load_in[k] = load_sr[STAGES-1+2*k];
  end

  assign pair_out = copy_out[0];

  // ===========================================================================
  // Stimulus file
  // ===========================================================================

  typedef struct {
    int                       number;
    obj_t [LEAD_OBJS-1:0]     lead;
    feat_t [PAIR_ENTRIES-1:0] expected;
  } event_t;

  int file;
  int dump;
  int events_total;
  int events_read;

  function automatic int read_hex();
    int value;
    if ($fscanf(file, "%h", value) != 1) $fatal(1, "stimulus file ends early");
    return value;
  endfunction

  function automatic event_t read_event();
    event_t evt;
    evt.number = events_read;
    for (int o = 0; o < LEAD_OBJS; o++) begin
      evt.lead[o].valid = 1'(read_hex());
      evt.lead[o].pt    = 16'(read_hex());
      evt.lead[o].eta   = 12'(read_hex());
      evt.lead[o].phi   = 12'(read_hex());
      evt.lead[o].qual  = 20'(read_hex());
    end
    for (int p = 0; p < N_PAIRS; p++) begin
      evt.expected[3*p+PAIR_DETA].valid = 1'(read_hex());
      evt.expected[3*p+PAIR_DPHI].valid = evt.expected[3*p+PAIR_DETA].valid;
      evt.expected[3*p+PAIR_MASS].valid = evt.expected[3*p+PAIR_DETA].valid;
      evt.expected[3*p+PAIR_DETA].key   = KEY_W'(read_hex());
      evt.expected[3*p+PAIR_DPHI].key   = KEY_W'(read_hex());
      evt.expected[3*p+PAIR_MASS].key   = KEY_W'(read_hex());
    end
    events_read++;
    return evt;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  typedef struct {
    int     due;
    event_t evt;
  } pending_t;

  pending_t pending        [$];
  pending_t held           [$];
  int       driven;
  int       events_checked;
  int       pairs_valid;
  int       invalid_seen;
  int       wrap_seen;
  int       resets;

  function automatic string obj_str(input obj_t obj);
    return $sformatf("{v=%0d pt=%0d eta=%03h phi=%03h}", obj.valid, obj.pt, obj.eta, obj.phi);
  endfunction

  task automatic check_outputs(input int m);
    event_t evt;
    logic   expect_valid;
    int     a;
    int     b;
    // Copy k of an event is loaded 2k edges after copy 0, and copy 0 one edge
    // after its code is ready
    foreach (held[i]) begin
      for (int k = 1; k < LEVELS; k++) begin
        if (held[i].due + 1 + 2 * k == m && copy_out[k] !== held[i].evt.expected) begin
          $fatal(1, "step %0d copy %0d of event %0d differs from its copy 0", m, k,
                 held[i].evt.number);
        end
      end
    end
    while (held.size() > 0 && held[0].due + 1 + 2 * (LEVELS - 1) <= m) void'(held.pop_front());

    expect_valid = (pending.size() > 0) && (pending[0].due + 1 == m);
    if (!expect_valid) return;

    held.push_back(pending[0]);
    evt = pending.pop_front().evt;
    for (int f = 0; f < PAIR_ENTRIES; f++) begin
      if (pair_out[f] !== evt.expected[f]) begin
        a = int'(PAIRS[f/3].a);
        b = int'(PAIRS[f/3].b);
        $display("  event %0d pair %0d: a %s", evt.number, f / 3, obj_str(evt.lead[a]));
        $display("  event %0d pair %0d: b %s", evt.number, f / 3, obj_str(evt.lead[b]));
        $display("  expected valid %0d key %04h, seen valid %0d key %04h", evt.expected[f].valid,
                 evt.expected[f].key, pair_out[f].valid, pair_out[f].key);
        $fatal(1, "step %0d entry %0d (pair %0d field %0d) mismatch", m, F_PAIR0 + f, f / 3, f % 3);
      end
    end

    for (int p = 0; p < N_PAIRS; p++) begin
      if (pair_out[3*p+PAIR_MASS].valid) begin
        $fdisplay(dump, "%0h %0h %0h", evt.number, p, pair_out[3*p+PAIR_MASS].key);
        pairs_valid++;
        if (evt.lead[PAIRS[p].a].phi - evt.lead[PAIRS[p].b].phi > 12'd2048) wrap_seen++;
      end else begin
        invalid_seen++;
      end
    end
    events_checked++;
  endtask

  // One clock: check what the last edge produced, then drive the next inputs
  task automatic step(input logic valid, input event_t evt, input logic reset_n);
    pending_t        item;
    logic     [63:0] bits;
    @(negedge clk);
    check_outputs(driven);

    // Events in flight at a reset edge are gone
    if (!reset_n) begin
      pending.delete();
      held.delete();
    end

    valid_in = valid && reset_n;
    rst_n    = reset_n;
    if (valid && reset_n) begin
      lead_in  = evt.lead;
      item.due = driven + STAGES;
      item.evt = evt;
      pending.push_back(item);
    end else begin
      // Random objects between events, which the unit must not take
      for (int o = 0; o < LEAD_OBJS; o++) begin
        bits       = {$urandom, $urandom};
        lead_in[o] = bits[$bits(obj_t)-1:0];
      end
    end
    driven++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    int          pairs;
    int          min_pairs;
    int          status;
    int          gap;
    int          idle;
    string       vectors;
    string       dump_name;
    event_t      evt;
    event_t      none;
    event_t      replay;
    logic        have_replay;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 50_000;
    if (!$value$plusargs("min_pairs=%d", min_pairs)) min_pairs = pairs / 2;
    void'($urandom(seed));
    vectors   = $sformatf("%s/pair_s%0d.txt", DIR, seed);
    dump_name = $sformatf("%s/dump_s%0d.txt", DIR, seed);
    $display("tb_pair: seed %0d, %0d random pairs", seed, pairs);

    status = $system(
      $sformatf(
        "python3 dv/scripts/pair_vectors.py --seed %0d --pairs %0d --out %s", seed, pairs, vectors
      )
    );
    if (status != 0) $fatal(1, "pair_vectors.py failed with status %0d", status);
    file = $fopen(vectors, "r");
    if (file == 0) $fatal(1, "cannot open %s", vectors);
    if ($fscanf(file, "%d", events_total) != 1) $fatal(1, "cannot read the event count");
    dump = $fopen(dump_name, "w");
    if (dump == 0) $fatal(1, "cannot open %s", dump_name);
    max_cycles     = 20 * events_total + 1000;

    driven         = 0;
    events_read    = 0;
    events_checked = 0;
    pairs_valid    = 0;
    invalid_seen   = 0;
    wrap_seen      = 0;
    resets         = 0;
    have_replay    = 1'b0;
    none           = '{default: '0};
    rst_n          = 1'b0;
    valid_in       = 1'b0;
    lead_in        = '0;

    for (int c = 0; c < 4; c++) step(1'b0, none, 1'b0);

    while (events_read < events_total || have_replay) begin
      if (have_replay) begin
        evt         = replay;
        have_replay = 1'b0;
      end else begin
        evt = read_event();
      end
      step(1'b1, evt, 1'b1);

      // Now and then a reset while the event is in flight, then the lost event
      // again on the first clock after it
      if (evt.number % 997 == 500 && !have_replay && evt.number != replay.number) begin
        idle = $urandom_range(STAGES - 2);
        for (int c = 0; c < idle; c++) step(1'b0, none, 1'b1);
        step(1'b0, none, 1'b0);
        resets++;
        replay      = evt;
        have_replay = 1'b1;
        continue;
      end

      gap = ($urandom_range(9) == 0) ? $urandom_range(12, 8) : 8;
      for (int c = 1; c < gap; c++) step(1'b0, none, 1'b1);
    end
    for (int c = 0; c < 2 * STAGES + 2 * LEVELS; c++) step(1'b0, none, 1'b1);
    $fclose(file);
    $fclose(dump);

    $display("tb_pair: %0d events checked, %0d valid and %0d invalid pairs, %0d across the wrap",
             events_checked, pairs_valid, invalid_seen, wrap_seen);
    $display("tb_pair: %0d resets with an event in flight", resets);
    if (events_checked != events_total)
      $fatal(1, "%0d events checked out of %0d", events_checked, events_total);
    if (invalid_seen == 0 || wrap_seen == 0 || resets == 0)
      $fatal(1, "invalid pairs, wrapped pairs or a reset in flight not reached");

    status = $system(
      $sformatf(
        "python3 dv/scripts/mass_accuracy.py --vectors %s --dump %s --min-pairs %0d",
        vectors,
        dump_name,
        min_pairs
      )
    );
    if (status != 0) $fatal(1, "mass_accuracy.py failed with status %0d", status);
    $display("TEST PASSED");
    $finish;
  end

endmodule
