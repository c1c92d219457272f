// =============================================================================
// tb_menu.sv : menu cuts and trigger bits unit test
// =============================================================================

module tb_menu;
  import gv_pkg::*;

  localparam int unsigned PHASES = 12;
  localparam int unsigned PHASE_EVENTS = 1500;
  localparam int unsigned EVENTS = PHASES * PHASE_EVENTS;
  localparam int unsigned RESETS = 3;
  localparam int unsigned RESET_LEN = 3;
  localparam int unsigned WATCHDOG = EVENTS * 40 + 10000;
  localparam int unsigned HOLD_LEN = MARKER_SPACING;
  localparam longint SCORE_MAX = (64'sd1 <<< (SCORE_W - 1)) - 1;
  localparam longint SCORE_MIN = -(64'sd1 <<< (SCORE_W - 1));

  // Table styles
  typedef enum int {
    S_MIXED,
    S_ALL_PASS,
    S_ALL_FAIL,
    S_INVALID_FEAT,
    S_FEAT_ONLY,
    S_SCORE_EDGES,
    S_TRACK_FEAT,
    S_PAST_END,
    S_STYLES
  } style_e;

  // Track group entries that gv_feat never makes valid
  localparam int unsigned NEVER_VALID0 = N_FEAT - 2;

  typedef struct {
    int        marker;
    bit        dropped;
    int        drop_at;
    int        phase;
    evt_info_t info;
    feat_vec_t feat;
    scores_t   scores;
  } event_t;

  typedef struct {
    style_e                  style;
    int                      start;
    cut_t [1:0][N_CUTS-1:0]  cut;
    trig_t [1:0][N_TRIG-1:0] trig;
  } phase_t;

  // ===========================================================================
  // Clock and unit under test
  // ===========================================================================

  logic                               clk;
  logic                               rst_n;
  evt_info_t                          feat_info;
  feat_vec_t                          feat;
  evt_info_t                          info;
  scores_t                            scores;
  cut_t      [       1:0][N_CUTS-1:0] cut;
  trig_t     [       1:0][N_TRIG-1:0] trig;
  evt_info_t                          out_info;
  scores_t                            out_scores;
  logic      [N_TRIG-1:0]             out_raw;

  initial clk = 1'b1;
  always #1 clk = ~clk;

  gv_menu u_menu (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_feat_info(feat_info),
    .i_feat     (feat),
    .i_info     (info),
    .i_scores   (scores),
    .i_cut      (cut),
    .i_trig     (trig),
    .o_info     (out_info),
    .o_scores   (out_scores),
    .o_raw      (out_raw)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  int n_feat_fail_invalid;
  int n_fire_and;
  int n_fire_or;
  int n_empty_mask;
  int n_op_lt_pass;
  int n_op_ge_pass;
  int n_track_pass;
  int n_track_fail;
  int n_past_end_fail;

  function automatic logic [N_CUTS-1:0] model_cuts(input event_t ev, input phase_t ph);
    logic [N_CUTS-1:0] pass;
    for (int j = 0; j < N_CUTS; j++) begin
      cut_t c;
      c = ph.cut[ev.info.bank][j];
      if (c.src_feat) begin
        feat_t       f;
        int unsigned key;
        int unsigned thr;
        f = '0;
        if (32'(c.idx) < N_FEAT) f = ev.feat[c.idx];
        key = 32'(f.key);
        thr = 32'(c.thr[15:0]);
        if (!f.valid) begin
          pass[j] = 1'b0;
          n_feat_fail_invalid++;
        end else begin
          pass[j] = c.op_lt ? (key < thr) : (key >= thr);
        end
        if (32'(c.idx) >= N_FEAT) n_past_end_fail++;
        else if (32'(c.idx) >= F_TRACK0 && pass[j]) n_track_pass++;
        else if (32'(c.idx) >= F_TRACK0) n_track_fail++;
      end else begin
        longint score;
        longint thr;
        score   = longint'($signed(ev.scores[c.idx[1:0]]));
        thr     = longint'($signed(c.thr));
        pass[j] = c.op_lt ? (score < thr) : (score >= thr);
      end
      if (pass[j] && c.op_lt) n_op_lt_pass++;
      if (pass[j] && !c.op_lt) n_op_ge_pass++;
    end
    return pass;
  endfunction

  function automatic logic [N_TRIG-1:0] model_raw(input event_t ev, input phase_t ph);
    logic [N_CUTS-1:0] pass;
    logic [N_TRIG-1:0] raw;
    pass = model_cuts(ev, ph);
    for (int i = 0; i < N_TRIG; i++) begin
      trig_t t;
      int    members;
      int    passing;
      t       = ph.trig[ev.info.bank][i];
      members = 0;
      passing = 0;
      for (int j = 0; j < N_CUTS; j++) begin
        if (t.mask[j]) begin
          members++;
          if (pass[j]) passing++;
        end
      end
      if (members == 0) begin
        raw[i] = 1'b0;
        n_empty_mask++;
      end else if (t.mode_or) begin
        raw[i] = (passing > 0);
        if (raw[i]) n_fire_or++;
      end else begin
        raw[i] = (passing == members);
        if (raw[i]) n_fire_and++;
      end
    end
    return raw;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  event_t events  [];
  phase_t phases  [PHASES];
  int     reset_at[RESETS];

  function automatic logic [N_CUTS-1:0] rand_mask();
    logic [N_CUTS-1:0] mask;
    int                pick;
    mask = '0;
    pick = $urandom_range(0, 7);
    case (pick)
      0: mask = '0;
      1, 2: mask[$urandom_range(0, N_CUTS-1)] = 1'b1;
      3, 4:
      for (int k = 0; k < 2 + $urandom_range(0, 2); k++) mask[$urandom_range(0, N_CUTS-1)] = 1'b1;
      5: mask = {$urandom, $urandom};
      6: mask = '1;
      default: mask = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
    endcase
    return mask;
  endfunction

  function automatic logic [SCORE_W-1:0] edge_value();
    int pick;
    pick = $urandom_range(0, 5);
    case (pick)
      0: return SCORE_W'(SCORE_MAX);
      1: return SCORE_W'(SCORE_MAX - 1);
      2: return SCORE_W'(SCORE_MIN);
      3: return SCORE_W'(SCORE_MIN + 1);
      4: return '0;
      default: return SCORE_W'(-1);
    endcase
  endfunction

  // Mostly entries of the vector, some of the track group and some past the end
  function automatic logic [FEAT_IDX_W-1:0] rand_index();
    case ($urandom_range(
      0, 7
    ))
      0: return FEAT_IDX_W'($urandom_range(F_TRACK0, N_FEAT - 1));
      1: return FEAT_IDX_W'($urandom_range(N_FEAT, (1 << FEAT_IDX_W) - 1));
      default: return FEAT_IDX_W'($urandom_range(0, N_FEAT - 1));
    endcase
  endfunction

  function automatic cut_t rand_cut(input style_e style, input int j);
    cut_t c;
    c.idx   = rand_index();
    c.op_lt = 1'($urandom);
    case (style)
      S_ALL_PASS: begin
        c.src_feat = 1'b0;
        c.op_lt    = 1'b0;
        c.thr      = SCORE_W'(SCORE_MIN);
      end
      S_ALL_FAIL: begin
        c.src_feat = 1'b0;
        c.op_lt    = 1'b1;
        c.thr      = SCORE_W'(SCORE_MIN);
      end
      S_INVALID_FEAT: begin
        // Thresholds that any valid key would pass
        c.src_feat = 1'b1;
        c.op_lt    = j[0];
        c.thr      = {8'($urandom), c.op_lt ? 16'hFFFF : 16'h0000};
      end
      S_FEAT_ONLY: begin
        c.src_feat = 1'b1;
        c.thr      = {8'($urandom), 16'($urandom_range(0, 16))};
        if ($urandom_range(0, 7) == 0)
          c.thr[15:0] = ($urandom_range(0, 1) != 0) ? 16'hFFFF : 16'h0000;
      end
      S_SCORE_EDGES: begin
        c.src_feat = 1'b0;
        c.thr      = edge_value();
      end
      S_TRACK_FEAT: begin
        c.src_feat = 1'b1;
        c.idx      = FEAT_IDX_W'($urandom_range(F_TRACK0, N_FEAT - 1));
        c.thr      = {8'($urandom), 16'($urandom_range(0, 16))};
      end
      S_PAST_END: begin
        // Thresholds that any valid key would pass, on entries that do not exist
        c.src_feat = 1'b1;
        c.idx      = FEAT_IDX_W'($urandom_range(N_FEAT, (1 << FEAT_IDX_W) - 1));
        c.op_lt    = j[0];
        c.thr      = {8'($urandom), c.op_lt ? 16'hFFFF : 16'h0000};
      end
      default: begin
        c.src_feat = 1'($urandom);
        if (c.src_feat) begin
          c.thr = {8'($urandom), 16'($urandom_range(0, 16))};
        end else begin
          c.thr = SCORE_W'($urandom_range(0, 40) - 20);
        end
        if ($urandom_range(0, 15) == 0) c.thr = edge_value();
      end
    endcase
    return c;
  endfunction

  task automatic make_phase(input int p, input int start);
    phases[p].style = (p < S_STYLES) ? style_e'(p) : style_e'($urandom_range(0, S_STYLES - 1));
    phases[p].start = start;
    for (int b = 0; b < 2; b++) begin
      for (int j = 0; j < N_CUTS; j++) phases[p].cut[b][j] = rand_cut(phases[p].style, j);
      for (int i = 0; i < N_TRIG; i++) begin
        phases[p].trig[b][i].mode_or = 1'($urandom);
        phases[p].trig[b][i].mask    = rand_mask();
      end
    end
  endtask

  function automatic event_t make_event(input int marker, input int p, input int tag);
    event_t ev;
    ev.marker          = marker;
    ev.dropped         = 1'b0;
    ev.drop_at         = 0;
    ev.phase           = p;
    ev.info.valid      = 1'b1;
    ev.info.tag        = TAG_W'(tag);
    ev.info.bank       = 1'($urandom);
    ev.info.seq_err    = 1'($urandom);
    ev.info.run_first  = 1'($urandom);
    ev.info.lane_flags = $bits(ev.info.lane_flags)'({$urandom, $urandom});
    ev.info.vertex     = $bits(ev.info.vertex)'({$urandom, $urandom});
    for (int f = 0; f < N_FEAT; f++) begin
      ev.feat[f].valid = ($urandom_range(0, 4) != 0);
      if (phases[p].style == S_PAST_END) ev.feat[f].valid = 1'b1;
      ev.feat[f].key = KEY_W'($urandom_range(0, 16));
      if ($urandom_range(0, 15) == 0)
        ev.feat[f].key = ($urandom_range(0, 1) != 0) ? 16'hFFFF : 16'h0000;
      if (phases[p].style == S_INVALID_FEAT) ev.feat[f].valid = 1'b0;
      if (!ev.feat[f].valid && $urandom_range(0, 1) == 1) ev.feat[f].key = KEY_W'($urandom);
      if (f >= NEVER_VALID0) ev.feat[f] = '0;
    end
    for (int c = 0; c < N_CLASS; c++) begin
      ev.scores[c] = SCORE_W'($urandom_range(0, 40) - 20);
      if (phases[p].style == S_SCORE_EDGES || $urandom_range(0, 15) == 0)
        ev.scores[c] = edge_value();
    end
    return ev;
  endfunction

  // Phases are separated by an idle gap, so tables change with nothing in flight
  task automatic make_schedule();
    int marker;
    int tag;
    events = new[EVENTS];
    marker = 10;
    tag    = 0;
    for (int p = 0; p < PHASES; p++) begin
      make_phase(p, marker);
      marker += 5;
      for (int k = 0; k < PHASE_EVENTS; k++) begin
        events[p*PHASE_EVENTS+k] = make_event(marker, p, tag);
        tag++;
        marker += ($urandom_range(0, 3) != 0) ? MARKER_SPACING : $urandom_range(9, 30);
      end
      marker += MENU_AT + 10;
    end

    // Resets end just before the hold of a chosen event, which is kept, and
    // drop every event already in flight.
    for (int r = 0; r < RESETS; r++) begin
      int chosen;
      int first_high;
      chosen      = (r + 1) * EVENTS / (RESETS + 1) + 7;
      first_high  = events[chosen].marker + FEAT_AT;
      reset_at[r] = first_high - RESET_LEN;
      for (int e = 0; e < EVENTS; e++) begin
        int marker;
        marker = events[e].marker;
        if (marker + FEAT_AT < first_high && marker + MENU_AT > reset_at[r]) begin
          events[e].dropped = 1'b1;
          events[e].drop_at = reset_at[r];
        end
      end
    end
  endtask

  // A dropped event is driven until its reset starts
  function automatic bit driven(input event_t ev, input int n);
    return !ev.dropped || (n < ev.drop_at);
  endfunction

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

  initial begin
    int hold_ev;
    int score_ev;
    int check_ev;
    int phase_now;
    int last_edge;
    int checked;

    make_schedule();
    rst_n     = 1'b0;
    feat_info = '0;
    feat      = '0;
    info      = '0;
    scores    = '0;
    cut       = phases[0].cut;
    trig      = phases[0].trig;
    hold_ev   = 0;
    score_ev  = 0;
    check_ev  = 0;
    phase_now = 0;
    checked   = 0;
    last_edge = events[EVENTS-1].marker + MENU_AT + 5;

    // Inputs and checks for edge n are placed at the falling edge before it
    for (int n = 0; n <= last_edge; n++) begin
      logic [N_TRIG-1:0] raw_exp;
      bit                in_reset;
      bit                hold_now;
      bit                score_now;
      bit                check_now;
      @(negedge clk);

      // Output check
      while (check_ev < EVENTS && events[check_ev].marker + MENU_AT < n) check_ev++;
      check_now = (check_ev < EVENTS) && (events[check_ev].marker + MENU_AT == n);
      if (check_now && !events[check_ev].dropped) begin
        event_t ev;
        ev      = events[check_ev];
        raw_exp = model_raw(ev, phases[ev.phase]);
        if (out_info !== ev.info || out_scores !== ev.scores || out_raw !== raw_exp) begin
          $fatal(1, "edge %0d event %0d marker %0d phase %0d style %0d bank %0b scores %h: %s", n,
                 check_ev, ev.marker, ev.phase, phases[ev.phase].style, ev.info.bank, ev.scores,
                 $sformatf("expected raw %h info %h, seen raw %h info %h scores %h", raw_exp,
                           ev.info, out_raw, out_info, out_scores));
        end
        checked++;
      end else if (n > 0 && (out_info.valid !== 1'b0 || out_raw !== '0)) begin
        $fatal(1, "edge %0d: no event expected, seen valid %0b raw %h", n, out_info.valid, out_raw);
      end

      // Reset
      in_reset = (n < 4);
      for (int r = 0; r < RESETS; r++) begin
        if (n >= reset_at[r] && n < reset_at[r] + RESET_LEN) in_reset = 1'b1;
      end
      rst_n = !in_reset;

      // Tables
      if (phase_now + 1 < PHASES && n == phases[phase_now+1].start) phase_now++;
      cut  = phases[phase_now].cut;
      trig = phases[phase_now].trig;

      // Feature hold, noise outside it
      while (hold_ev < EVENTS && events[hold_ev].marker + FEAT_AT + HOLD_LEN <= n) hold_ev++;
      feat_info      = '0;
      feat_info.tag  = TAG_W'($urandom);
      feat_info.bank = 1'($urandom);
      for (int f = 0; f < N_FEAT; f++) feat[f] = 17'($urandom);
      hold_now = (hold_ev < EVENTS) && (events[hold_ev].marker + FEAT_AT <= n);
      if (hold_now && driven(events[hold_ev], n)) begin
        feat_info            = events[hold_ev].info;
        feat_info.seq_err    = 1'($urandom);
        feat_info.lane_flags = $bits(feat_info.lane_flags)'({$urandom, $urandom});
        feat_info.vertex     = $bits(feat_info.vertex)'({$urandom, $urandom});
        feat                 = events[hold_ev].feat;
      end

      // Scores, noise outside the event
      while (score_ev < EVENTS && events[score_ev].marker + SCORE_AT < n) score_ev++;
      info      = '0;
      info.bank = 1'($urandom);
      info.tag  = TAG_W'($urandom);
      scores    = {$urandom, $urandom, $urandom};
      score_now = (score_ev < EVENTS) && (events[score_ev].marker + SCORE_AT == n);
      if (score_now && driven(events[score_ev], n)) begin
        info   = events[score_ev].info;
        scores = events[score_ev].scores;
      end
    end

    if (n_fire_and == 0 || n_fire_or == 0 || n_empty_mask == 0 || n_feat_fail_invalid == 0 ||
        n_op_lt_pass == 0 || n_op_ge_pass == 0) begin
      $fatal(1, "coverage hole: and %0d or %0d empty %0d invalid %0d lt %0d ge %0d", n_fire_and,
             n_fire_or, n_empty_mask, n_feat_fail_invalid, n_op_lt_pass, n_op_ge_pass);
    end
    if (n_track_pass == 0 || n_track_fail == 0 || n_past_end_fail == 0) begin
      $fatal(1, "coverage hole: track group passes %0d fails %0d, past the end %0d", n_track_pass,
             n_track_fail, n_past_end_fail);
    end
    $display("checked %0d events, AND fires %0d, OR fires %0d, empty masks %0d", checked,
             n_fire_and, n_fire_or, n_empty_mask);
    $display("invalid feature fails %0d, lt passes %0d, ge passes %0d", n_feat_fail_invalid,
             n_op_lt_pass, n_op_ge_pass);
    $display("track group cuts passed %0d, failed %0d; cuts past the end %0d", n_track_pass,
             n_track_fail, n_past_end_fail);
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
