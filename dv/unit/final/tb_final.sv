// =============================================================================
// tb_final.sv : prescales, vetoes, rules and latency line unit test
// =============================================================================

module tb_final;
  import gv_pkg::*;

  localparam int unsigned PHASES = 16;
  localparam int unsigned RESET_LEN = 3;
  localparam int unsigned WATCHDOG = 400000;

  typedef struct {
    int                                     latency;
    int                                     events;
    int                                     spacing_max;
    int                                     reset_event;
    int                                     bank_flip;
    int                                     run_start;
    int                                     start;
    logic [N_TRIG-1:0]                      veto;
    logic [N_TRIG-1:0]                      accept;
    logic [1:0][N_TRIG-1:0][PRESCALE_W-1:0] prescale;
    int                                     fire_percent[N_TRIG];
    rule_t [N_RULES-1:0]                    rules;
  } phase_t;

  typedef struct {
    int                marker;
    int                phase;
    int                latency;
    bit                dropped;
    int                drop_at;
    evt_info_t         info;
    scores_t           scores;
    logic [N_TRIG-1:0] raw;
    decision_rec_t     rec;
  } event_t;

  // ===========================================================================
  // Clock and unit under test
  // ===========================================================================

  logic                                                      clk;
  logic                                                      rst_n;
  logic          [LATENCY_W-1:0]                             latency;
  logic          [   N_TRIG-1:0]                             veto_mask;
  logic          [   N_TRIG-1:0]                             accept_mask;
  rule_t         [  N_RULES-1:0]                             rule;
  logic          [          1:0][N_TRIG-1:0][PRESCALE_W-1:0] prescale;
  logic                                                      open;
  evt_info_t                                                 info;
  scores_t                                                   scores;
  logic          [   N_TRIG-1:0]                             raw;
  logic                                                      decision_valid;
  logic                                                      decision_accept;
  logic          [    TAG_W-1:0]                             decision_tag;
  logic                                                      rec_valid;
  decision_rec_t                                             rec;
  logic                                                      busy;
  logic                                                      done;
  logic                                                      accepted;

  initial clk = 1'b1;
  always #2 clk = ~clk;

  gv_final u_final (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_latency    (latency),
    .i_veto_mask  (veto_mask),
    .i_accept_mask(accept_mask),
    .i_rule       (rule),
    .i_prescale   (prescale),
    .i_open       (open),
    .i_info       (info),
    .i_scores     (scores),
    .i_raw        (raw),
    .o_dec_valid  (decision_valid),
    .o_dec_accept (decision_accept),
    .o_dec_tag    (decision_tag),
    .o_done       (done),
    .o_accepted   (accepted),
    .o_rec_valid  (rec_valid),
    .o_rec        (rec),
    .o_rec_number (),
    .o_busy       (busy)
  );

  // The decision strobes for the other units equal the port outside reset
  a_done_is_valid :
  assert property (@(posedge clk) rst_n |->
    (done == decision_valid) && (accepted == decision_accept));

  // ===========================================================================
  // Reference model, one event at a time in event order
  // ===========================================================================

  int count[N_TRIG];
  bit have_last;
  bit last_bank;
  int n_pass_p0;
  int n_pass_p1;
  int n_pass_big;
  int n_bank_clear;
  int n_run_clear;
  int n_vetoed;
  int n_accept;

  // Rule history, newest first: 0 not accepted, 1 accepted, 2 counted as
  // accepted because it lies before the run or the reset
  localparam int unsigned VIRTUAL = 2;

  int history[$];
  bit history_fresh;
  int n_rule_stop[N_RULES];
  int n_rule_pass[N_RULES];
  int n_stop_virtual;
  int n_multi_flag;
  int n_w1;
  int n_w256;
  int n_n0;
  int n_n_ge_w;
  int n_reset_window;

  function automatic void history_fill();
    history.delete();
    for (int k = 0; k < RULE_W_MAX; k++) history.push_back(VIRTUAL);
  endfunction

  task automatic model_reset();
    for (int i = 0; i < N_TRIG; i++) count[i] = 0;
    have_last = 1'b0;
    last_bank = 1'b0;
    history_fresh = 1'b1;
  endtask

  // Accepts among the previous W - 1 events, and whether a virtual one counted
  function automatic int rule_count(input int window, output int virtual_held);
    int total;
    total = 0;
    virtual_held = 0;
    for (int k = 0; k < window - 1; k++) begin
      if (history[k] != 0) total++;
      if (history[k] == VIRTUAL) virtual_held++;
    end
    return total;
  endfunction

  task automatic model_event(inout event_t ev, input phase_t ph);
    logic [N_TRIG-1:0] passed;
    if (ev.info.run_first || (have_last && ev.info.bank != last_bank)) begin
      for (int i = 0; i < N_TRIG; i++) count[i] = 0;
      if (ev.info.run_first) n_run_clear++;
      else n_bank_clear++;
    end
    have_last = 1'b1;
    last_bank = ev.info.bank;
    passed    = '0;
    for (int i = 0; i < N_TRIG; i++) begin
      int p;
      p = int'(ph.prescale[ev.info.bank][i]);
      if (!ev.raw[i] || p == 0) continue;
      if (count[i] + 1 >= p) begin
        passed[i] = 1'b1;
        count[i]  = 0;
        if (p == 1) n_pass_p1++;
        if (p >= 100) n_pass_big++;
      end else begin
        count[i]++;
      end
    end
    for (int i = 0; i < N_TRIG; i++)
      if (ev.raw[i] && ph.prescale[ev.info.bank][i] == 0) n_pass_p0++;
    ev.rec            = '0;
    ev.rec.tag        = ev.info.tag;
    ev.rec.lane_flags = ev.info.lane_flags;
    ev.rec.vertex     = ev.info.vertex;
    ev.rec.seq_err    = ev.info.seq_err;
    ev.rec.bank       = ev.info.bank;
    ev.rec.vetoed     = (ev.raw & ph.veto) != '0;
    ev.rec.accept     = ((passed & ph.accept) != '0) && !ev.rec.vetoed;
    ev.rec.raw        = ev.raw;
    ev.rec.prescaled  = passed;
    ev.rec.scores     = ev.scores;

    // Trigger rules
    if (ev.info.run_first || history_fresh) begin
      if (!ev.info.run_first) begin
        for (int k = 0; k < history.size(); k++) if (history[k] == 1) n_reset_window++;
      end
      history_fill();
      history_fresh = 1'b0;
    end
    for (int r = 0; r < N_RULES; r++) begin
      int window;
      int limit;
      int held;
      int virtual_held;
      if (!ph.rules[r].enable) continue;
      window = int'(ph.rules[r].window);
      limit  = int'(ph.rules[r].max_accepts);
      held   = rule_count(window, virtual_held);
      if (window == 1) n_w1++;
      if (window == RULE_W_MAX) n_w256++;
      if (limit == 0) n_n0++;
      if (limit >= window) n_n_ge_w++;
      if (ev.rec.accept && held >= limit) begin
        ev.rec.rule_veto[r] = 1'b1;
        n_rule_stop[r]++;
        if (held - virtual_held < limit) n_stop_virtual++;
      end else if (ev.rec.accept) begin
        n_rule_pass[r]++;
      end
    end
    if ($countones(ev.rec.rule_veto) > 1) n_multi_flag++;
    if (ev.rec.rule_veto != '0) ev.rec.accept = 1'b0;
    history.push_front(int'(ev.rec.accept));
    void'(history.pop_back());

    if (ev.rec.vetoed) n_vetoed++;
    if (ev.rec.accept) n_accept++;
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  phase_t phases[PHASES];
  event_t events[$];

  function automatic logic [N_TRIG-1:0] sparse_mask(input int bits);
    logic [N_TRIG-1:0] mask;
    mask = '0;
    for (int k = 0; k < bits; k++) mask[$urandom_range(0, N_TRIG-1)] = 1'b1;
    return mask;
  endfunction

  // Prescale values: 0, 1, small, and one large value on a bit that always fires
  function automatic logic [PRESCALE_W-1:0] rand_prescale(input int i);
    int pick;
    if (i == 0) return 16'd0;
    if (i == 1) return 16'd1;
    if (i == 2) return 16'd500;
    pick = $urandom_range(0, 5);
    case (pick)
      0: return 16'd0;
      1: return 16'd1;
      2: return 16'd2;
      3: return 16'd3;
      4: return 16'($urandom_range(4, 12));
      default: return 16'($urandom_range(1, 40));
    endcase
  endfunction

  // Rule settings: W from 1 to 256 with the ends often, N from 0 to 511 around W
  function automatic rule_t rand_rule();
    rule_t rule;
    int    window;
    int    limit;
    case ($urandom_range(
      0, 5
    ))
      0: window = 1;
      1: window = RULE_W_MAX;
      2: window = $urandom_range(2, 16);
      default: window = $urandom_range(1, RULE_W_MAX);
    endcase
    case ($urandom_range(
      0, 6
    ))
      0: limit = 0;
      1: limit = 1;
      2: limit = window;
      3: limit = (window > 1) ? window - 1 : 0;
      4: limit = $urandom_range(window, 511);
      default: limit = $urandom_range(0, window);
    endcase
    rule.enable      = 1'b1;
    rule.window      = 9'(window);
    rule.max_accepts = 9'(limit);
    return rule;
  endfunction

  function automatic rule_t fixed_rule(input int window, input int limit);
    rule_t rule;
    rule.enable      = 1'b1;
    rule.window      = 9'(window);
    rule.max_accepts = 9'(limit);
    return rule;
  endfunction

  task automatic make_rules(input int p);
    // Disabled rules carry any value, refused or not
    for (int r = 0; r < N_RULES; r++) begin
      phases[p].rules[r]        = rule_t'($urandom);
      phases[p].rules[r].enable = 1'b0;
    end
    case (p)
      0: ;
      1: phases[p].rules[$urandom_range(0, N_RULES-1)] = rand_rule();
      3: phases[p].rules[0] = fixed_rule(1, 0);
      4: phases[p].rules[3] = fixed_rule(RULE_W_MAX, $urandom_range(1, 40));
      5: begin
        phases[p].rules[1] = fixed_rule(50, 50);
        phases[p].rules[2] = fixed_rule(20, 511);
        phases[p].rules[3] = fixed_rule(1, 1);
      end
      10: begin
        phases[p].rules[0] = fixed_rule(2, 1);
        phases[p].rules[2] = fixed_rule(1, 1);
      end
      11: begin
        phases[p].rules[0] = fixed_rule(RULE_W_MAX, 200);
        phases[p].rules[1] = fixed_rule(7, 2);
        phases[p].rules[2] = fixed_rule(1, 1);
        phases[p].rules[3] = fixed_rule(64, 10);
      end
      12: begin
        phases[p].rules[1] = fixed_rule(RULE_W_MAX, 0);
        phases[p].rules[3] = rand_rule();
      end
      15: begin
        phases[p].rules[0] = fixed_rule(32, 8);
        phases[p].rules[2] = fixed_rule(200, 60);
      end
      default: begin
        for (int r = 0; r < N_RULES; r++) begin
          if ($urandom_range(0, 3) != 0) phases[p].rules[r] = rand_rule();
        end
      end
    endcase
  endtask

  // Candidates on most events: bit 1 passes every fire and is never vetoed
  task automatic busy_candidates(input int p);
    phases[p].accept[1] = 1'b1;
    phases[p].veto[1]   = 1'b0;
    for (int b = 0; b < 2; b++) phases[p].prescale[b][1] = 16'd1;
    phases[p].fire_percent[1] = 85;
  endtask

  task automatic make_phase(input int p);
    int lat_list[PHASES] = '{58, 100, 255, 58, 255, 0, 0, 100, 58, 255, 58, 0, 255, 58, 100, 0};
    phases[p].latency     = (lat_list[p] != 0) ? lat_list[p] : $urandom_range(58, 255);
    phases[p].events      = (p < 3) ? 3000 : 1200;
    phases[p].spacing_max = (p < 3 || p >= 8) ? MARKER_SPACING : 40;
    phases[p].reset_event = (p >= 7 && p <= 9 || p == 15) ? 600 + $urandom_range(0, 20) : -1;
    phases[p].bank_flip   = (p < 3) ? 1000 : 150;
    phases[p].run_start   = (p < 3) ? 1500 : (p == 13 || p == 14) ? 40 : 250;
    case (p % 4)
      0: phases[p].veto = '0;
      1: phases[p].veto = sparse_mask(1);
      2: phases[p].veto = sparse_mask(3);
      default: phases[p].veto = sparse_mask(6);
    endcase
    // Bits 0 and 2 fire on every event, so a veto on either would veto every
    // event of the phase and leave its rules untested
    phases[p].veto[0] = 1'b0;
    phases[p].veto[2] = 1'b0;
    case (p % 3)
      0: phases[p].accept = '1;
      1: phases[p].accept = sparse_mask(8);
      default: phases[p].accept = {$urandom, $urandom};
    endcase
    if (p == 6) phases[p].accept = '0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < N_TRIG; i++) phases[p].prescale[b][i] = rand_prescale(i);
    end
    for (int i = 0; i < N_TRIG; i++) begin
      int pick;
      pick = $urandom_range(0, 3);
      case (pick)
        0: phases[p].fire_percent[i] = 100;
        1: phases[p].fire_percent[i] = 50;
        2: phases[p].fire_percent[i] = 10;
        default: phases[p].fire_percent[i] = 1;
      endcase
    end
    phases[p].fire_percent[0] = 100;
    phases[p].fire_percent[1] = 50;
    phases[p].fire_percent[2] = 100;

    // A veto bit that fires on most events would leave the phase without a
    // candidate, so its rules would go untested
    for (int i = 0; i < N_TRIG; i++) begin
      if (phases[p].veto[i] && phases[p].fire_percent[i] > 10) phases[p].fire_percent[i] = 10;
    end
    make_rules(p);
    if (p != 0 && p != 6) busy_candidates(p);
  endtask

  // Events of one phase, with a bank that changes now and then and an
  // occasional first event of a run
  task automatic make_events(input int p, inout int marker, inout int tag);
    bit bank;
    bank = 1'($urandom);
    phases[p].start = marker;
    marker += 4;
    for (int k = 0; k < phases[p].events; k++) begin
      event_t ev;
      if ($urandom_range(1, phases[p].bank_flip) == 1) bank = !bank;
      ev.marker          = marker;
      ev.phase           = p;
      ev.latency         = phases[p].latency;
      ev.dropped         = 1'b0;
      ev.drop_at         = 0;
      ev.info.valid      = 1'b1;
      ev.info.tag        = TAG_W'(tag);
      ev.info.bank       = bank;
      ev.info.seq_err    = ($urandom_range(0, 31) == 0);
      ev.info.run_first  = (k == 0) || ($urandom_range(1, phases[p].run_start) == 1);
      ev.info.lane_flags = {$urandom, $urandom};
      ev.info.vertex     = {$urandom, $urandom};
      ev.scores          = {$urandom, $urandom, $urandom};
      for (int i = 0; i < N_TRIG; i++) begin
        ev.raw[i] = ($urandom_range(1, 100) <= phases[p].fire_percent[i]);
      end
      ev.rec = '0;
      events.push_back(ev);
      tag++;
      if (k == phases[p].reset_event) begin
        // Reset while events are in flight; a marker at the first edge after it
        int reset_at;
        reset_at = marker + 30;
        for (int e = 0; e < events.size(); e++) begin
          if (events[e].marker + events[e].latency > reset_at) begin
            events[e].dropped = 1'b1;
            events[e].drop_at = reset_at;
          end
        end
        marker = reset_at + RESET_LEN;
      end else if ($urandom_range(0, 3) == 0) begin
        marker += $urandom_range(MARKER_SPACING, phases[p].spacing_max);
      end else begin
        marker += MARKER_SPACING;
      end
    end
    marker += phases[p].latency + 20;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int edge_n;

  initial begin
    edge_n = 0;
    forever begin
      @(posedge clk);
      edge_n++;
      if (edge_n > WATCHDOG) $fatal(1, "watchdog: %0d clocks", edge_n);
    end
  end

  function automatic bit live(input event_t ev, input int n);
    return !ev.dropped || (n < ev.drop_at);
  endfunction

  initial begin
    int marker;
    int tag;
    int last_edge;
    int phase_now;
    int first_ev;
    int decisions;
    int accepts;
    int reset_edges[$];

    marker = 10;
    tag    = 'hFFF0;
    for (int p = 0; p < PHASES; p++) begin
      make_phase(p);
      make_events(p, marker, tag);
    end
    last_edge = marker + 10;
    foreach (events[e]) begin
      if (!events[e].dropped) continue;
      if (reset_edges.size() == 0 || reset_edges[$] != events[e].drop_at) begin
        reset_edges.push_back(events[e].drop_at);
      end
    end

    model_reset();
    rst_n       = 1'b0;
    open        = 1'b0;
    info        = '0;
    raw         = '0;
    scores      = '0;
    phase_now   = 0;
    first_ev    = 0;
    decisions   = 0;
    accepts     = 0;
    latency     = LATENCY_W'(phases[0].latency);
    veto_mask   = phases[0].veto;
    accept_mask = phases[0].accept;
    prescale    = phases[0].prescale;
    rule        = phases[0].rules;

    // Inputs and checks for edge n are placed at the falling edge before it
    for (int n = 0; n <= last_edge; n++) begin
      bit               decision_exp;
      bit               accept_exp;
      logic [TAG_W-1:0] tag_exp;
      bit               busy_exp;
      bit               rec_exp;
      bit               in_reset;
      @(negedge clk);

      while (first_ev < events.size() && events[first_ev].marker + LATENCY_MAX + 1 < n) first_ev++;

      // Expected outputs from every event that can still be seen
      decision_exp    = 1'b0;
      accept_exp = 1'b0;
      tag_exp    = '0;
      busy_exp   = 1'b0;
      rec_exp    = 1'b0;
      for (int e = first_ev; e < events.size() && events[e].marker < n; e++) begin
        event_t ev;
        bit     in_flight;
        ev = events[e];
        in_flight = (n >= ev.marker + 1) && (n <= ev.marker + ev.latency);
        if (in_flight && (!ev.dropped || n <= ev.drop_at)) busy_exp = 1'b1;
        if (ev.dropped && n > ev.drop_at) continue;
        if (n == ev.marker + ev.latency) begin
          if (decision_exp) $fatal(1, "test bench error: two decisions at edge %0d", n);
          decision_exp    = 1'b1;
          accept_exp = ev.rec.accept;
          tag_exp    = ev.rec.tag;
        end
        if (n == ev.marker + FINAL_AT) begin
          rec_exp = 1'b1;
          if (rec_valid !== 1'b1 || rec !== ev.rec) begin
            $fatal(1,
                   "edge %0d event %0d (marker %0d tag %h): record expected %h seen valid %0b %h",
                   n, e, ev.marker, ev.info.tag, ev.rec, rec_valid, rec);
          end
        end
      end

      if (n > 0) begin
        if (decision_valid !== decision_exp || decision_accept !== accept_exp ||
            decision_tag !== tag_exp) begin
          $fatal(1,
                 "edge %0d: decision expected %0b/%0b/%h seen %0b/%0b/%h (phase %0d latency %0d)",
                 n, decision_exp, accept_exp, tag_exp, decision_valid, decision_accept,
                 decision_tag, phase_now, latency);
        end
        if (!rec_exp && rec_valid !== 1'b0) begin
          $fatal(1, "edge %0d: no record expected, seen one", n);
        end
      end
      if (decision_exp) begin
        decisions++;
        if (accept_exp) accepts++;
      end

      // Reset
      in_reset = (n < 4);
      foreach (reset_edges[r]) begin
        if (n >= reset_edges[r] && n < reset_edges[r] + RESET_LEN) in_reset = 1'b1;
      end
      rst_n = !in_reset;
      if (in_reset) model_reset();

      // Run constants, changed only when nothing is in flight
      if (phase_now + 1 < PHASES && n == phases[phase_now+1].start) begin
        if (busy_exp) $fatal(1, "test bench error: phase change while busy at edge %0d", n);
        phase_now++;
        latency     = LATENCY_W'(phases[phase_now].latency);
        veto_mask   = phases[phase_now].veto;
        accept_mask = phases[phase_now].accept;
        prescale    = phases[phase_now].prescale;
        rule        = phases[phase_now].rules;
      end

      // Open pulse, record inputs, noise elsewhere
      open   = 1'b0;
      info   = '0;
      info.bank = 1'($urandom);
      info.run_first = 1'($urandom);
      info.tag = TAG_W'($urandom);
      raw    = {$urandom, $urandom};
      scores = {$urandom, $urandom, $urandom};
      for (int e = first_ev; e < events.size() && events[e].marker < n; e++) begin
        if (!live(events[e], n)) continue;
        if (n == events[e].marker + 1) open = 1'b1;
        if (n == events[e].marker + MENU_AT) begin
          model_event(events[e], phases[events[e].phase]);
          info   = events[e].info;
          raw    = events[e].raw;
          scores = events[e].scores;
        end
      end

      // Busy from the edge after the open pulse, which the register block
      // adds itself
      #1;
      if (n > 0 && (busy || open) !== busy_exp) begin
        $fatal(1, "edge %0d: busy or open expected %0b seen %0b", n, busy_exp, busy || open);
      end
    end

    if (n_pass_p0 == 0 || n_pass_p1 == 0 || n_pass_big == 0 || n_bank_clear == 0 ||
        n_run_clear == 0 || n_vetoed == 0 || n_accept == 0 || reset_edges.size() < 4) begin
      $fatal(1,
             "coverage hole: p0 %0d p1 %0d big %0d bank %0d run %0d veto %0d accept %0d reset %0d",
             n_pass_p0, n_pass_p1, n_pass_big, n_bank_clear, n_run_clear, n_vetoed, n_accept,
             reset_edges.size());
    end
    for (int r = 0; r < N_RULES; r++) begin
      if (n_rule_stop[r] == 0 || n_rule_pass[r] == 0) begin
        $fatal(1, "coverage hole: rule %0d stopped %0d passed %0d", r, n_rule_stop[r],
               n_rule_pass[r]);
      end
    end
    if (n_stop_virtual == 0 || n_multi_flag == 0 || n_w1 == 0 || n_w256 == 0 || n_n0 == 0 ||
        n_n_ge_w == 0 || n_reset_window == 0) begin
      $fatal(1,
             "coverage hole: run start %0d multi %0d W=1 %0d W=256 %0d N=0 %0d N>=W %0d reset %0d",
             n_stop_virtual, n_multi_flag, n_w1, n_w256, n_n0, n_n_ge_w, n_reset_window);
    end
    $display("%0d events, %0d decisions, %0d accepts, %0d resets", events.size(), decisions,
             accepts, reset_edges.size());
    $display("fires on P=0 %0d, passes on P=1 %0d, on P>=100 %0d", n_pass_p0, n_pass_p1,
             n_pass_big);
    $display("bank clears %0d, run clears %0d, vetoed %0d", n_bank_clear, n_run_clear, n_vetoed);
    $display("rule stops %0d %0d %0d %0d, at run start %0d, several flags %0d", n_rule_stop[0],
             n_rule_stop[1], n_rule_stop[2], n_rule_stop[3], n_stop_virtual, n_multi_flag);
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
