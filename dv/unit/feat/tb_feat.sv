// =============================================================================
// tb_feat.sv : feature vector unit testbench
// =============================================================================

module tb_feat;
  import gv_pkg::*;

  localparam int MAX_CYCLES = 100_000;
  localparam int HIST = 32;
  localparam int BUILDS = 3;

  // Builds: both options, no pairwise unit, no track entries
  localparam bit [BUILDS-1:0] PAIRWISE = 3'b101;
  localparam bit [BUILDS-1:0] TRACKS = 3'b011;

  // Clock edges from the event at the input (present at T+29)
  localparam int START_EARLY_OFS = 3;
  localparam int START_OFS = 4;
  localparam int HOLD_FIRST = 5;
  localparam int HOLD_LAST = 12;

  // Track entries and vertex summary, present at T+33 to T+40
  localparam int TRACK_FIRST = 4;
  localparam int TRACK_LAST = 11;
  localparam int TRACK_STORED = 14;

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  // ===========================================================================
  // Devices under test, one per build
  // ===========================================================================

  evt_info_t                            info_in;
  sorted_evt_t                          sorted_in;
  track_feat_t                          track_in;
  vertex_sum_t                          vertex_in;
  logic        [BUILDS-1:0]             start_early;
  logic        [BUILDS-1:0]             start;
  logic        [BUILDS-1:0]             start_bank;
  evt_info_t   [BUILDS-1:0]             info_out;
  feat_vec_t   [BUILDS-1:0][LEVELS-1:0] feat_out;

  for (genvar b = 0; b < BUILDS; b++) begin : g_build
    gv_feat #(
      .PAIRWISE_EN(PAIRWISE[b]),
      .TRACK_EN   (TRACKS[b])
    ) u_feat (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_info       (info_in),
      .i_sorted     (sorted_in),
      .i_track_feat (track_in),
      .i_vertex     (vertex_in),
      .o_start_early(start_early[b]),
      .o_start      (start[b]),
      .o_start_bank (start_bank[b]),
      .o_info       (info_out[b]),
      .o_feat       (feat_out[b])
    );
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  function automatic feat_t entry(input bit valid, input int key);
    feat_t feat;
    feat.valid = valid;
    feat.key   = valid ? 16'(key) : 16'd0;
    return feat;
  endfunction

  // Offset binary: the most negative eta maps to 0
  function automatic int eta_value(input logic [11:0] eta);
    return int'($signed(eta)) + 2048;
  endfunction

  function automatic feat_vec_t model_feat(input sorted_evt_t evt, input track_feat_t track);
    /* verilator no_inline_task */
    feat_vec_t vec;
    obj_t      obj;
    obj_t      other;
    bit        valid;
    int        ht;
    int        lepton;
    for (int i = 0; i < N_FEAT; i++) vec[i] = entry(0, 0);
    for (int o = 0; o < 10; o++) begin
      obj        = evt.lead[o];
      vec[4*o]   = entry(obj.valid, int'(obj.pt));
      vec[4*o+1] = entry(obj.valid, eta_value(obj.eta));
      vec[4*o+2] = entry(obj.valid, int'(obj.phi));
      vec[4*o+3] = entry(obj.valid, int'(obj.qual[15:0]));
    end
    vec[40] = entry(1, int'(evt.n_jet));
    vec[41] = entry(1, int'(evt.n_egam));
    vec[42] = entry(1, int'(evt.n_muon));
    vec[43] = entry(1, int'(evt.n_tau));
    for (int k = 0; k < 8; k++) vec[44+k] = entry(evt.sums[k].valid, int'(evt.sums[k].pt));
    ht     = 0;
    lepton = 0;
    for (int o = 0; o < 4; o++) if (evt.lead[o].valid) ht += int'(evt.lead[o].pt);
    for (int o = 4; o < 8; o++) if (evt.lead[o].valid) lepton += int'(evt.lead[o].pt);
    vec[52] = entry(1, (ht > 65535) ? 65535 : ht);
    vec[53] = entry(1, (lepton > 65535) ? 65535 : lepton);
    vec[54] = entry(evt.sums[2].valid, int'(evt.sums[2].phi));
    vec[55] = entry(evt.sums[3].valid, int'(evt.sums[3].phi));

    // Mass keys are checked against m2 by mass_ok, not by value
    for (int p = 0; p < N_PAIRS; p++) begin
      obj                        = evt.lead[PAIRS[p].a];
      other                      = evt.lead[PAIRS[p].b];
      valid                      = obj.valid && other.valid;
      vec[F_PAIR0+3*p+PAIR_DETA] = entry(valid, deta_model(obj.eta, other.eta));
      vec[F_PAIR0+3*p+PAIR_DPHI] = entry(valid, dphi_model(int'(obj.phi), int'(other.phi)));
      vec[F_PAIR0+3*p+PAIR_MASS] = entry(valid, 0);
    end

    // Track entries pass through, but for the last two, which are never valid
    for (int t = 0; t < TRACK_STORED; t++) vec[F_TRACK0+t] = track[t];
    return vec;
  endfunction

  // m2 in pT LSB squared, from the pair's fields
  function automatic real mass_model(input obj_t a, input obj_t b);
    real deta;
    real dphi;
    deta = real'(deta_model(a.eta, b.eta)) / 256.0;
    dphi = real'(dphi_model(int'(a.phi), int'(b.phi))) * 2.0 * 3.141592653589793 / 4096.0;
    return 2.0 * real'(a.pt) * real'(b.pt) * ($cosh(deta) - $cos(dphi));
  endfunction

  function automatic real code_value(input logic [15:0] code);
    if (code[15:9] == '0) return 0.0;
    return real'(512 + int'(code[8:0])) / 512.0 * $pow(2.0, real'(int'(code[15:9]) - 64));
  endfunction

  // Zero exactly when m2 is zero, and within 2^-7 when both pT exceed 8 LSB
  function automatic bit mass_ok(input obj_t a, input obj_t b, input logic [15:0] code);
    real exact;
    real seen;
    real error;
    int  deta;
    int  dphi;
    deta  = deta_model(a.eta, b.eta);
    dphi  = dphi_model(int'(a.phi), int'(b.phi));
    exact = mass_model(a, b);
    seen  = code_value(code);
    if (a.pt == 0 || b.pt == 0 || (deta == 0 && dphi == 0)) return code == '0;
    if (code == '0) return 1'b0;
    error = (seen > exact) ? (seen - exact) / exact : (exact - seen) / exact;
    return (a.pt <= 8 || b.pt <= 8) || error <= 1.0 / 128.0;
  endfunction

  function automatic int lead_sum(input sorted_evt_t evt, input int first, input int last);
    int sum;
    sum = 0;
    for (int o = first; o <= last; o++) if (evt.lead[o].valid) sum += int'(evt.lead[o].pt);
    return sum;
  endfunction

  function automatic int dphi_model(input int a, input int b);
    int d;
    d = ((a - b) % 4096 + 4096) % 4096;
    return (d > 2048) ? 4096 - d : d;
  endfunction

  function automatic int deta_model(input logic [11:0] a, input logic [11:0] b);
    int d;
    d = int'($signed(a)) - int'($signed(b));
    return (d < 0) ? -d : d;
  endfunction

  function automatic string obj_str(input obj_t obj);
    return $sformatf("{v=%0d pt=%0d eta=%03h phi=%03h q=%05h}", obj.valid, obj.pt, obj.eta, obj.phi,
                     obj.qual);
  endfunction

  function automatic string sorted_str(input sorted_evt_t evt);
    /* verilator no_inline_task */
    string text;
    text = $sformatf("n=%0d/%0d/%0d/%0d", evt.n_jet, evt.n_egam, evt.n_muon, evt.n_tau);
    for (int o = 0; o < LEAD_OBJS; o++)
    text = {text, $sformatf("\n    lead %0d %s", o, obj_str(evt.lead[o]))};
    for (int k = 0; k < N_SUMS; k++)
    text = {text, $sformatf("\n    sum %0d %s", k, obj_str(evt.sums[k]))};
    return text;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef enum int {
    PT_RANDOM,
    PT_HIGH,
    PT_FULL,
    PT_EDGE,
    PT_NONE,
    PT_KINDS
  } pt_kind_e;

  function automatic logic [15:0] random_pt(input pt_kind_e kind);
    case (kind)
      PT_HIGH: return 16'($urandom_range(65535, 16384));
      PT_FULL: return 16'hFFFF;
      PT_EDGE: return 16'($urandom_range(16384, 16383 - 2));
      default: return 16'($urandom) >> $urandom_range(15);
    endcase
  endfunction

  function automatic obj_t random_obj(input pt_kind_e kind);
    obj_t        obj;
    logic [63:0] bits;
    bits      = {$urandom, $urandom};
    obj       = bits[$bits(obj_t)-1:0];
    obj.valid = (kind == PT_NONE) ? 1'b0 : (kind == PT_FULL) ? 1'b1 : ($urandom_range(3) != 0);
    obj.pt    = random_pt(kind);
    return obj;
  endfunction

  function automatic sorted_evt_t random_sorted(input pt_kind_e kind);
    /* verilator no_inline_task */
    sorted_evt_t evt;
    for (int o = 0; o < LEAD_OBJS; o++) evt.lead[o] = random_obj(kind);
    for (int k = 0; k < N_SUMS; k++) evt.sums[k] = random_obj(kind);
    // Counts over the range of the 12-lane input
    evt.n_jet  = 6'($urandom_range(N_JETS_MAX));
    evt.n_egam = 5'($urandom_range(N_EGAM_MAX));
    evt.n_muon = 5'($urandom_range(N_MUON_MAX));
    evt.n_tau  = 5'($urandom_range(N_TAU_MAX));

    // HT of exactly 65535 and 65536
    if (kind == PT_EDGE) begin
      for (int o = 0; o < 8; o++) evt.lead[o].valid = 1'b1;
      evt.lead[3].pt = 16'(65535 - int'(evt.lead[0].pt) - int'(evt.lead[1].pt) -
                           int'(evt.lead[2].pt) + $urandom_range(1));
      evt.lead[7].pt = 16'(65535 - int'(evt.lead[4].pt) - int'(evt.lead[5].pt) -
                           int'(evt.lead[6].pt) + $urandom_range(1));
    end
    return evt;
  endfunction

  typedef enum int {
    TRACK_RANDOM,
    TRACK_ALL,
    TRACK_NONE,
    TRACK_KINDS
  } track_kind_e;

  // Invalid entries have key 0, as the vertex unit gives them, except the two
  // never-valid entries, which get anything
  function automatic track_feat_t random_track(input track_kind_e kind);
    track_feat_t track;
    for (int t = 0; t < N_TRACK_FEAT; t++) begin
      track[t].valid = (kind == TRACK_ALL) || (kind == TRACK_RANDOM && $urandom_range(3) != 0);
      case ($urandom_range(
        7
      ))
        0: track[t].key = 16'hFFFF;
        1: track[t].key = 16'h0000;
        default: track[t].key = 16'($urandom);
      endcase
      if (t >= TRACK_STORED) track[t] = 17'($urandom);
      else if (!track[t].valid) track[t].key = '0;
    end
    return track;
  endfunction

  function automatic vertex_sum_t random_vertex(input track_kind_e kind);
    vertex_sum_t vertex;
    vertex = 34'({$urandom, $urandom});
    if (kind == TRACK_NONE) vertex = '0;
    return vertex;
  endfunction

  function automatic track_kind_e pick_track_kind();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 70) return TRACK_RANDOM;
    if (roll < 85) return TRACK_ALL;
    return TRACK_NONE;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  typedef struct {
    int          step;
    sorted_evt_t sorted;
    evt_info_t   info;
    track_feat_t track;
    vertex_sum_t vertex;
    feat_vec_t   feat;
  } event_t;

  event_t events             [     $];
  int     driven;
  int     last_event_step;
  int     entries_checked;
  int     masses_checked;
  int     events_checked;
  int     ht_saturated;
  int     ht_exact_max;
  int     lepton_saturated;
  int     lepton_exact_max;
  int     track_valid_checked[LEVELS];
  int     vertex_checked;
  int     early_checked;

  function automatic int event_at(input int first, input int last);
    foreach (events[i]) begin
      if (events[i].step >= first && events[i].step <= last) return i;
    end
    return -1;
  endfunction

  task automatic check_outputs(input int m);
    event_t    evt;
    feat_vec_t expected;
    obj_t      pair_a;
    obj_t      pair_b;
    int        mass;
    int        idx;
    logic      exp_start;
    logic      exp_valid;
    evt_info_t exp_info;
    for (int b = 0; b < BUILDS; b++) begin
      // Early start, present at T+32, where the tree lanes take the bank
      idx       = event_at(m - START_EARLY_OFS, m - START_EARLY_OFS);
      exp_start = (idx >= 0);
      if (start_early[b] !== exp_start) begin
        $fatal(1, "step %0d build %0d o_start_early: expected %0d, seen %0d", m, b, exp_start,
               start_early[b]);
      end
      if (exp_start && start_bank[b] !== events[idx].info.bank) begin
        $display("  stimulus tag %04h", events[idx].info.tag);
        $display("  expected %0d, seen %0d", events[idx].info.bank, start_bank[b]);
        $fatal(1, "step %0d build %0d o_start_bank mismatch with the early start", m, b);
      end
      if (exp_start && b == 0) early_checked++;

      // Start pulse, present at T+33
      idx       = event_at(m - START_OFS, m - START_OFS);
      exp_start = (idx >= 0);
      if (start[b] !== exp_start)
        $fatal(1, "step %0d build %0d o_start: expected %0d, seen %0d", m, b, exp_start, start[b]);
      if (exp_start && start_bank[b] !== events[idx].info.bank) begin
        $display("  stimulus tag %04h", events[idx].info.tag);
        $display("  expected %0d, seen %0d", events[idx].info.bank, start_bank[b]);
        $fatal(1, "step %0d build %0d o_start_bank mismatch", m, b);
      end

      // Event info, present at T+34 to T+41
      idx       = event_at(m - HOLD_LAST, m - HOLD_FIRST);
      exp_valid = (idx >= 0);
      if (info_out[b].valid !== exp_valid) begin
        $display("  expected %0d, seen %0d", exp_valid, info_out[b].valid);
        $fatal(1, "step %0d build %0d o_info.valid mismatch", m, b);
      end
      if (exp_valid) begin
        // The vertex summary replaces the info's own field from the hold on
        exp_info        = events[idx].info;
        exp_info.vertex = TRACKS[b] ? events[idx].vertex : '0;
        if (info_out[b] !== exp_info) begin
          $display("  expected %p", exp_info);
          $display("  seen     %p", info_out[b]);
          $fatal(1, "step %0d build %0d o_info mismatch", m, b);
        end
        if (b == 0 && exp_info.vertex != '0) vertex_checked++;
      end

      // Copy k, present at T+34+2k to T+41+2k
      for (int k = 0; k < LEVELS; k++) begin
        idx = event_at(m - HOLD_LAST - 2 * k, m - HOLD_FIRST - 2 * k);
        if (idx < 0) continue;
        evt = events[idx];
        expected = evt.feat;
        for (int p = 0; p < N_PAIRS; p++) begin
          mass   = F_PAIR0 + 3 * p + PAIR_MASS;
          pair_a = evt.sorted.lead[PAIRS[p].a];
          pair_b = evt.sorted.lead[PAIRS[p].b];
          if (PAIRWISE[b] && expected[mass].valid && feat_out[b][k][mass].valid === 1'b1) begin
            if (!mass_ok(pair_a, pair_b, feat_out[b][k][mass].key)) begin
              $display("  stimulus tag %04h %s", evt.info.tag, sorted_str(evt.sorted));
              $display("  m2 %g, code %04h (%g)", mass_model(pair_a, pair_b),
                       feat_out[b][k][mass].key, code_value(feat_out[b][k][mass].key));
              $fatal(1, "step %0d copy %0d pair %0d mass code out of bounds", m, k, p);
            end
            expected[mass].key = feat_out[b][k][mass].key;
            masses_checked++;
          end
        end

        // A build without an option keeps that option's entries invalid
        if (!PAIRWISE[b]) begin
          for (int f = F_PAIR0; f < F_TRACK0; f++) expected[f] = '0;
        end
        if (!TRACKS[b]) begin
          for (int f = F_TRACK0; f < N_FEAT; f++) expected[f] = '0;
        end
        if (b == 0) begin
          for (int f = F_TRACK0; f < N_FEAT; f++) begin
            if (expected[f].valid) track_valid_checked[k]++;
          end
        end

        if (feat_out[b][k] !== expected) begin
          for (int f = 0; f < N_FEAT; f++) begin
            if (feat_out[b][k][f] !== expected[f]) begin
              $display("  stimulus tag %04h %s", evt.info.tag, sorted_str(evt.sorted));
              $display("  expected valid %0d key %04h, seen valid %0d key %04h", expected[f].valid,
                       expected[f].key, feat_out[b][k][f].valid, feat_out[b][k][f].key);
              $fatal(1, "step %0d build %0d copy %0d entry %0d mismatch, clock %0d of the hold", m,
                     b, k, f, m - evt.step - HOLD_FIRST - 2 * k);
            end
          end
        end
        entries_checked += N_FEAT;
        if (b == 0 && k == LEVELS - 1 && m == evt.step + HOLD_LAST + 2 * k) events_checked++;
      end
    end
  endtask

  // One clock: check what the last edge produced, then drive the next inputs
  task automatic step(input logic valid, input pt_kind_e kind, input track_kind_e track_kind,
                      input logic reset_n);
    int             m;
    int             idx;
    event_t         evt;
    logic   [127:0] bits;
    @(negedge clk);
    m = driven;
    check_outputs(m);

    // Events in flight at a reset edge are gone
    if (!reset_n) events.delete();
    while (events.size() > 0 && events[0].step < m - HIST) void'(events.pop_front());

    bits           = {$urandom, $urandom, $urandom, $urandom};
    evt.step       = m;
    evt.info       = bits[$bits(evt_info_t)-1:0];
    evt.info.valid = valid;
    evt.sorted     = random_sorted(kind);
    evt.track      = random_track(track_kind);
    evt.vertex     = random_vertex(track_kind);
    evt.feat       = model_feat(evt.sorted, evt.track);

    info_in        = evt.info;
    sorted_in      = evt.sorted;
    rst_n          = reset_n;

    // The vertex unit's hold of an event, noise outside it
    idx            = event_at(m - TRACK_LAST, m - TRACK_FIRST);
    if (idx >= 0) begin
      track_in  = events[idx].track;
      vertex_in = events[idx].vertex;
    end else begin
      for (int t = 0; t < N_TRACK_FEAT; t++) track_in[t] = 17'($urandom);
      vertex_in = 34'({$urandom, $urandom});
    end

    if (valid && reset_n) begin
      if (m - last_event_step < 8) $fatal(1, "testbench spacing below 8 at step %0d", m);
      last_event_step = m;
      events.push_back(evt);
      if (lead_sum(evt.sorted, 0, 3) > 65535) ht_saturated++;
      if (lead_sum(evt.sorted, 0, 3) == 65535) ht_exact_max++;
      if (lead_sum(evt.sorted, 4, 7) > 65535) lepton_saturated++;
      if (lead_sum(evt.sorted, 4, 7) == 65535) lepton_exact_max++;
    end
    driven++;
  endtask

  typedef struct {
    logic        valid;
    pt_kind_e    kind;
    track_kind_e track_kind;
    logic        reset_n;
  } cycle_t;

  cycle_t plan[$];

  function automatic void plan_cycle(input logic valid, input pt_kind_e kind, input logic reset_n);
    cycle_t item;
    item.valid      = valid;
    item.kind       = kind;
    item.track_kind = pick_track_kind();
    item.reset_n    = reset_n;
    plan.push_back(item);
  endfunction

  function automatic pt_kind_e pick_kind();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 55) return PT_RANDOM;
    if (roll < 75) return PT_HIGH;
    if (roll < 82) return PT_FULL;
    if (roll < 92) return PT_EDGE;
    return PT_NONE;
  endfunction

  function automatic void plan_events(input int count, input int spacing_min,
                                      input int spacing_max);
    int gap;
    for (int e = 0; e < count; e++) begin
      plan_cycle(1'b1, (e < PT_KINDS) ? pt_kind_e'(e) : pick_kind(), 1'b1);
      gap = $urandom_range(spacing_max, spacing_min);
      for (int c = 1; c < gap; c++) plan_cycle(1'b0, pick_kind(), 1'b1);
    end
  endfunction

  // ===========================================================================
  // Package delta functions
  // ===========================================================================

  task automatic check_dphi(input int a, input int b);
    int seen;
    int expected;
    seen     = int'(dphi_abs(12'(a), 12'(b)));
    expected = dphi_model(a, b);
    if (seen != expected)
      $fatal(1, "dphi_abs(%0d, %0d): expected %0d, seen %0d", a, b, expected, seen);
  endtask

  task automatic check_deltas();
    int          seen;
    int          expected;
    logic [11:0] a;
    logic [11:0] b;

    // Across the wrap and at half a turn
    if (dphi_abs(12'd4095, 12'd1) != 12'd2) $fatal(1, "dphi_abs(4095, 1) is not 2");
    if (dphi_abs(12'd1, 12'd4095) != 12'd2) $fatal(1, "dphi_abs(1, 4095) is not 2");
    if (dphi_abs(12'd0, 12'd2048) != 12'd2048) $fatal(1, "dphi_abs(0, 2048) is not 2048");
    if (dphi_abs(12'd2047, 12'd4095) != 12'd2048) $fatal(1, "dphi_abs(2047, 4095) is not 2048");
    if (dphi_abs(12'd0, 12'd2049) != 12'd2047) $fatal(1, "dphi_abs(0, 2049) is not 2047");
    if (dphi_abs(12'd5, 12'd5) != 12'd0) $fatal(1, "dphi_abs(5, 5) is not 0");

    for (int i = 0; i < 4096; i++) begin
      check_dphi(i, 0);
      check_dphi(i, 4095);
      check_dphi(i, 2048);
    end
    for (int i = 0; i < 100_000; i++) check_dphi($urandom_range(4095), $urandom_range(4095));

    for (int i = 0; i < 100_000; i++) begin
      a        = 12'($urandom);
      b        = (i % 2 == 0) ? 12'h800 : 12'($urandom);
      seen     = int'(deta_abs(a, b));
      expected = deta_model(a, b);
      if (seen != expected)
        $fatal(1, "deta_abs(%03h, %03h): expected %0d, seen %0d", a, b, expected, seen);
    end
    if (deta_abs(12'h7FF, 12'h800) != 12'd4095) $fatal(1, "deta_abs(2047, -2048) is not 4095");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_feat: seed %0d", seed);

    check_deltas();
    $display("tb_feat: dphi_abs and deta_abs checks done");

    driven           = 0;
    last_event_step  = -100;
    entries_checked  = 0;
    masses_checked   = 0;
    events_checked   = 0;
    ht_saturated     = 0;
    ht_exact_max     = 0;
    lepton_saturated = 0;
    lepton_exact_max = 0;
    rst_n            = 1'b0;
    info_in          = '0;
    sorted_in        = '0;
    track_in         = '0;
    vertex_in        = '0;
    vertex_checked   = 0;
    early_checked    = 0;
    for (int k = 0; k < LEVELS; k++) track_valid_checked[k] = 0;

    for (int c = 0; c < 4; c++) plan_cycle(1'b0, PT_RANDOM, 1'b0);

    // Every 8 clocks, then with gaps
    plan_events(2000, 8, 8);
    plan_events(500, 8, 20);

    // Reset in mid-traffic, then an event on the first clock after it
    plan_events(3, 8, 8);
    plan_cycle(1'b1, PT_RANDOM, 1'b1);
    for (int c = 0; c < 5; c++) plan_cycle(1'b0, PT_RANDOM, 1'b1);
    plan_cycle(1'b0, PT_RANDOM, 1'b0);
    plan_cycle(1'b0, PT_RANDOM, 1'b0);
    plan_events(1000, 8, 8);

    for (int c = 0; c < 30; c++) plan_cycle(1'b0, PT_RANDOM, 1'b1);

    foreach (plan[i]) step(plan[i].valid, plan[i].kind, plan[i].track_kind, plan[i].reset_n);

    $display("tb_feat: %0d events checked through copy %0d, %0d entries compared", events_checked,
             LEVELS - 1, entries_checked);
    $display("tb_feat: HT saturated %0d, exactly 65535 %0d; lepton saturated %0d, exactly %0d",
             ht_saturated, ht_exact_max, lepton_saturated, lepton_exact_max);
    $display("tb_feat: %0d mass code checks against m2", masses_checked);
    $display("tb_feat: valid track entries checked in copies 0 to 5: %0d %0d %0d %0d %0d %0d",
             track_valid_checked[0], track_valid_checked[1], track_valid_checked[2],
             track_valid_checked[3], track_valid_checked[4], track_valid_checked[5]);
    $display("tb_feat: %0d clocks of non-zero vertex summary checked", vertex_checked);
    foreach (track_valid_checked[k]) begin
      if (track_valid_checked[k] < 10_000)
        $fatal(
          1, "too few valid track entries checked in copy %0d: %0d", k, track_valid_checked[k]
        );
    end
    $display("tb_feat: %0d early starts checked", early_checked);
    if (vertex_checked < 1000) $fatal(1, "too few vertex summaries checked: %0d", vertex_checked);
    if (early_checked < 3000) $fatal(1, "too few early starts checked: %0d", early_checked);
    if (events_checked < 3000) $fatal(1, "too few events checked: %0d", events_checked);
    if (masses_checked < 10_000) $fatal(1, "too few mass codes checked: %0d", masses_checked);
    if (ht_saturated == 0 || ht_exact_max == 0 || lepton_saturated == 0 || lepton_exact_max == 0)
      $fatal(1, "saturation edge not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
