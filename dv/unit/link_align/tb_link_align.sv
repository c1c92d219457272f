// =============================================================================
// tb_link_align.sv : unit testbench of gv_link_align
// =============================================================================

module tb_link_align
  import gv_pkg::*;
  import tb_align_model_pkg::*;
  import tb_align_stim_pkg::*;
#(
  parameter int unsigned OBJ_LANES = OBJ_LANES_STD
);

  localparam int LANES = lane_count(OBJ_LANES);
  localparam bit DENSE_BUILD = OBJ_LANES == OBJ_LANES_DENSE;

  localparam int PERIOD = 10;
  localparam int WATCHDOG_EDGES = 300000;
  localparam int PULSE_LAG = 8;
  localparam int TAG_SEQ_LAG = 28;
  localparam int DRAIN = 48;

  // Two units take the same inputs, one with track lanes and one without
  localparam int DUTS = 2;
  localparam bit DUT_TRACK_EN[DUTS] = '{1'b1, 1'b0};

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                 clk;
  logic                                 rst_n;
  logic                                 run_en;
  logic                                 evt_marker;
  logic         [TAG_W-1:0]             evt_tag;
  logic                                 evt_bank;
  logic         [LANES-1:0][LANE_W-1:0] lane_data;
  logic         [LANES-1:0]             lane_valid;
  logic         [LANES-1:0]             lane_start;
  logic         [ DUTS-1:0]             open_ready;
  logic         [TAG_W-1:0]             tag_next    [DUTS];
  logic         [ DUTS-1:0]             run_first;
  logic         [ DUTS-1:0]             open;
  logic         [TAG_W-1:0]             open_tag    [DUTS];
  aligned_evt_t                         evt         [DUTS];
  logic         [ DUTS-1:0]             marker_drop;
  logic         [ DUTS-1:0]             marker_idle;
  logic         [ DUTS-1:0]             tag_seq;
  logic         [LANES-1:0][N_LCNT-1:0] lane_inc    [DUTS];

  for (genvar d = 0; d < DUTS; d++) begin : g_dut
    gv_link_align #(
      .OBJ_LANES(OBJ_LANES),
      .TRACK_EN (DUT_TRACK_EN[d])
    ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_run_en     (run_en),
      .i_evt_marker (evt_marker),
      .i_evt_tag    (evt_tag),
      .i_evt_bank   (evt_bank),
      .i_lane_data  (lane_data),
      .i_lane_valid (lane_valid),
      .i_lane_start (lane_start),
      .o_open_ready (open_ready[d]),
      .o_tag_next   (tag_next[d]),
      .o_run_first  (run_first[d]),
      .o_open       (open[d]),
      .o_open_tag   (open_tag[d]),
      .o_evt        (evt[d]),
      .o_marker_drop(marker_drop[d]),
      .o_marker_idle(marker_idle[d]),
      .o_tag_seq    (tag_seq[d]),
      .o_lane_inc   (lane_inc[d])
    );

    // The registered qualifiers give the marker rule at the marker edge
    a_marker_open :
    assert property (@(posedge clk) rst_n && $past(
      rst_n
    ) |-> (open[d] == $past(
      evt_marker && run_en && open_ready[d]
    )));
  end

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // ===========================================================================
  // Checker state
  // ===========================================================================

  // Hand-worked expectation for one lane of one event
  typedef struct {
    int          t0;
    int          lane;
    logic        good;
    lane_flags_t mask;
    lane_flags_t flags;
  } hand_t;

  align_model              model;
  count_track              track_stray     [DUTS] [LANES];
  count_track              track_trunc     [DUTS] [LANES];
  count_track              track_drop      [DUTS];
  count_track              track_idle      [DUTS];
  count_track              track_seq       [DUTS];
  tb_rng                   rng;
  int unsigned             seed;
  int                      now;
  int                      dut;
  string                   scenario;
  logic        [     63:0] run_ring;
  logic        [TAG_W-1:0] next_tag;
  bit                      in_reset;

  // Per scenario
  hand_t                   hand_rel        [   $];
  hand_t                   hand_abs        [   $];
  bit                      expect_all_good;
  int                      scen_reads;
  int                      scen_bad_lanes;
  int                      total_reads;

  // ===========================================================================
  // Failure report
  // ===========================================================================

  function automatic void fail(string what, int lane, string expected, string seen);
    $display("FAIL [%s] edge %0d, unit with OBJ_LANES %0d TRACK_EN %0d: %s", scenario, now,
             OBJ_LANES, DUT_TRACK_EN[dut], what);
    $display("  expected: %s", expected);
    $display("  seen:     %s", seen);
    model.dump(lane);
    $fatal(1, "gv_link_align mismatch, seed %0d", seed);
  endfunction

  function automatic string flag_text(lane_flags_t f);
    return $sformatf("skew %0d tag %0d crc %0d absent %0d", f.skew, f.tag, f.crc, f.absent);
  endfunction

  // ===========================================================================
  // Per-edge checks
  // ===========================================================================

  function automatic void check_hand(align_event ev, read_rec_t exp);
    for (int i = 0; i < hand_abs.size(); i++) begin
      if (hand_abs[i].t0 == ev.t0) begin
        int l;
        l = hand_abs[i].lane;
        if (exp.good[l] != hand_abs[i].good || (exp.flags[l] & hand_abs[i].mask) != hand_abs[i].flags) begin
          fail($sformatf("model disagrees with hand-worked case, T=%0d lane %0d", ev.t0, l), l,
               $sformatf(
               "good %0d, flags %b under mask %b",
               hand_abs[i].good,
               hand_abs[i].flags,
               hand_abs[i].mask
               ), $sformatf("model good %0d %s", exp.good[l], flag_text(exp.flags[l])));
        end
      end
    end
    if (expect_all_good && exp.good[LANES-1:0] != '1) begin
      fail($sformatf("scenario expects every lane good, T=%0d", ev.t0), -1, "every lane good",
           $sformatf("model lane_good %04h", exp.good));
    end
  endfunction

  // A lane left out of the build is never good and never flagged
  function automatic read_rec_t expected_read(align_event ev, int d);
    read_rec_t exp;
    exp = ev.summary();
    if (!DUT_TRACK_EN[d]) begin
      for (int l = 0; l < LANES; l++) begin
        if (!is_track(l)) continue;
        exp.good[l]  = 1'b0;
        exp.flags[l] = '0;
      end
    end
    return exp;
  endfunction

  // Slot of object lane k word w is (words per frame) * k + w, track t of
  // track lane l word w is 7 * (l - 8) + w
  function automatic logic [LANE_W-1:0] read_word(aligned_evt_t e, int lane, int word);
    if (is_track(lane)) return e.tracks[7*(lane-8)+word];
    return e.words[frame_objects(OBJ_LANES, lane)*object_lane(lane)+word];
  endfunction

  // Flag counter pulses of the event read at the previous edge
  lane_flags_t [LANES-1:0] pulse_due[DUTS];

  function automatic void check_read(int d);
    align_event   ev;
    read_rec_t    exp;
    aligned_evt_t seen;
    dut  = d;
    seen = evt[d];
    ev   = model.due_read(now);
    for (int l = 0; l < LANES; l++) begin
      if (lane_inc[d][l][LCNT_SKEW:LCNT_ABSENT] !== pulse_due[d][l]) begin
        fail($sformatf("lane %0d flag counter pulses at T+26", l), l, $sformatf(
             "%b (skew tag crc absent)", pulse_due[d][l]), $sformatf(
             "%b", lane_inc[d][l][LCNT_SKEW:LCNT_ABSENT]));
      end
    end
    pulse_due[d] = '0;
    if (ev != null) begin
      exp = expected_read(ev, d);
      for (int l = 0; l < LANES; l++) pulse_due[d][l] = exp.flags[l];
    end

    if (ev == null) begin
      if (seen.info.valid !== 1'b0) begin
        fail("read with no event due", -1, "info.valid 0", $sformatf(
             "info.valid %b tag %04h", seen.info.valid, seen.info.tag));
      end
      return;
    end

    exp = expected_read(ev, d);
    if (d == 0) begin
      check_hand(ev, ev.summary());
      scen_reads++;
      total_reads++;
    end

    if (seen.info.valid !== 1'b1) begin
      fail($sformatf("event T=%0d tag %04h not read at T+25", ev.t0, ev.tag), -1, "info.valid 1",
           $sformatf("info.valid %b", seen.info.valid));
    end
    if (seen.info.tag !== exp.tag || seen.info.bank !== exp.bank ||
        seen.info.seq_err !== exp.seq_err || seen.info.run_first !== exp.first ||
        seen.info.vertex !== '0) begin
      fail($sformatf("event T=%0d info", ev.t0), -1, $sformatf(
           "tag %04h bank %0d seq_err %0d run_first %0d vertex 0",
           exp.tag,
           exp.bank,
           exp.seq_err,
           exp.first
           ), $sformatf(
           "tag %04h bank %0d seq_err %0d run_first %0d vertex %h",
           seen.info.tag,
           seen.info.bank,
           seen.info.seq_err,
           seen.info.run_first,
           seen.info.vertex
           ));
    end

    // Words of a lane that is not good read zero
    for (int l = 0; l < LANES; l++) begin
      if (d == 0 && !exp.good[l]) scen_bad_lanes++;
      if (seen.lane_good[l] !== exp.good[l] || seen.info.lane_flags[l] !== exp.flags[l]) begin
        fail($sformatf("event T=%0d tag %04h lane %0d", ev.t0, ev.tag, l), l, $sformatf(
             "good %0d %s", exp.good[l], flag_text(exp.flags[l])), $sformatf(
             "good %b %s", seen.lane_good[l], flag_text(seen.info.lane_flags[l])));
      end
      for (int w = 0; w < frame_objects(OBJ_LANES, l); w++) begin
        logic [LANE_W-1:0] want;
        want = exp.good[l] ? ev.frame[l][w] : '0;
        if (read_word(seen, l, w) !== want) begin
          fail($sformatf("event T=%0d lane %0d word %0d", ev.t0, l, w), l, $sformatf("%016h", want),
               $sformatf("%016h", read_word(seen, l, w)));
        end
      end
    end

    // Slots and lanes outside the build read zero
    for (int k = OBJ_LANES * frame_objects(OBJ_LANES, 0); k < SLOTS_MAX; k++) begin
      if (seen.words[k] !== '0) begin
        fail($sformatf("event T=%0d slot %0d outside the build", ev.t0, k), -1, "zero", $sformatf(
             "%016h", seen.words[k]));
      end
    end
    for (int l = LANES; l < LANES_MAX; l++) begin
      if (seen.lane_good[l] !== 1'b0 || seen.info.lane_flags[l] !== '0) begin
        fail($sformatf("event T=%0d lane %0d outside the build", ev.t0, l), -1, "good 0, flags 0",
             $sformatf("good %b %s", seen.lane_good[l], flag_text(seen.info.lane_flags[l])));
      end
    end
  endfunction

  function automatic void check_open(int d);
    align_event ev;
    dut = d;
    ev  = model.due_open(now);
    if (ev == null) begin
      if (open[d] !== 1'b0)
        fail("o_open with no event opened", -1, "o_open 0", $sformatf("o_open %b", open[d]));
      return;
    end
    if (open[d] !== 1'b1 || open_tag[d] !== ev.tag) begin
      fail($sformatf("open of event T=%0d", ev.t0), -1, $sformatf("o_open 1 tag %04h", ev.tag),
           $sformatf("o_open %b tag %04h", open[d], open_tag[d]));
    end
  endfunction

  function automatic void clear_counts();
    for (int d = 0; d < DUTS; d++) begin
      for (int l = 0; l < LANES; l++) begin
        track_stray[d][l].clear();
        track_trunc[d][l].clear();
      end
      track_drop[d].clear();
      track_idle[d].clear();
      track_seq[d].clear();
    end
  endfunction

  function automatic void check_one(count_track t, logic pulse, int lane);
    string msg;
    msg = t.check(now, pulse, run_ring);
    if (msg != "") fail("counter pulses", lane, "count within the model's bounds", msg);
  endfunction

  // A lane left out of the build counts nothing
  function automatic void take_occurrences();
    foreach (model.occ[i]) begin
      for (int d = 0; d < DUTS; d++) begin
        int l;
        l = model.occ[i].lane;
        case (model.occ[i].kind)
          LCNT_STRAY: if (DUT_TRACK_EN[d] || !is_track(l)) track_stray[d][l].add(model.occ[i].at);
          LCNT_TRUNC: if (DUT_TRACK_EN[d] || !is_track(l)) track_trunc[d][l].add(model.occ[i].at);
          OCC_MARKER_DROP: track_drop[d].add(model.occ[i].at);
          OCC_MARKER_IDLE: track_idle[d].add(model.occ[i].at);
          OCC_TAG_SEQ: track_seq[d].add(model.occ[i].at);
          default: $fatal(1, "unknown occurrence kind %0d", model.occ[i].kind);
        endcase
      end
    end
    model.occ.delete();
  endfunction

  function automatic void check_counts(int d);
    dut = d;
    for (int l = 0; l < LANES; l++) begin
      check_one(track_stray[d][l], lane_inc[d][l][LCNT_STRAY], l);
      check_one(track_trunc[d][l], lane_inc[d][l][LCNT_TRUNC], l);
    end
    check_one(track_drop[d], marker_drop[d], -1);
    check_one(track_idle[d], marker_idle[d], -1);
    check_one(track_seq[d], tag_seq[d], -1);
  endfunction

  // Outputs present at this edge come from the state after the edge before,
  // pulses may also react to this edge's inputs.
  function automatic void check_edge(cyc_t x);
    run_ring[now%64] = x.run_en;
    for (int d = 0; d < DUTS; d++) begin
      dut = d;
      if (x.rst_n) begin
        check_read(d);
        check_open(d);
      end else if (in_reset && (open[d] !== 1'b0 || evt[d].info.valid !== 1'b0)) begin
        fail("output during reset", -1, "o_open 0, info.valid 0", $sformatf(
             "o_open %b, info.valid %b", open[d], evt[d].info.valid));
      end
    end
    in_reset = !x.rst_n;
    model.step(now, x);
    if (x.rst_n) begin
      take_occurrences();
      for (int d = 0; d < DUTS; d++) check_counts(d);
    end else begin
      model.occ.delete();
      clear_counts();
    end
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  // The bank of a marker reaches the unit one edge after the marker, as the
  // swap unit registers it
  logic marker_bank = 1'b0;

  task automatic drive(cyc_t x);
    rst_n       = x.rst_n;
    run_en      = x.run_en;
    evt_marker  = x.marker;
    evt_tag     = x.tag;
    evt_bank    = marker_bank;
    marker_bank = x.bank;
    lane_valid  = x.valid[LANES-1:0];
    lane_start  = x.start[LANES-1:0];
    lane_data   = x.data[LANES-1:0];
  endtask

  task automatic play(tb_stim sb, string name);
    int base;
    int opened_before;
    int dropped_before;
    int hits_before[HIT_KINDS];
    base           = now;
    opened_before  = model.opened;
    dropped_before = model.dropped;
    hits_before    = model.hits;
    scenario       = name;
    scen_reads     = 0;
    scen_bad_lanes = 0;
    hand_abs.delete();
    foreach (hand_rel[i]) begin
      hand_t h;
      h    = hand_rel[i];
      h.t0 = h.t0 + base;
      hand_abs.push_back(h);
    end
    hand_rel.delete();

    for (int k = 0; k < sb.length(); k++) begin
      @(negedge clk);
      drive(sb.cyc[k]);
      #1;
      check_edge(sb.cyc[k]);
      now++;
      if (now > WATCHDOG_EDGES) $fatal(1, "watchdog: %0d edges", now);
    end

    // Every counter must have settled after the drain
    for (int d = 0; d < DUTS; d++) begin
      for (int l = 0; l < LANES; l++) begin
        if (track_stray[d][l].pending.size() != 0 || track_trunc[d][l].pending.size() != 0) begin
          $fatal(1, "scenario %s ends with counter occurrences pending", name);
        end
      end
      if (track_drop[d].pending.size() != 0 || track_idle[d].pending.size() != 0 ||
          track_seq[d].pending.size() != 0) begin
        $fatal(1, "scenario %s ends with counter occurrences pending", name);
      end
    end
    if (model.opened - opened_before != scen_reads + model.dropped - dropped_before) begin
      $fatal(1, "scenario %s: %0d events opened, %0d read, %0d dropped by reset", name,
             model.opened - opened_before, scen_reads, model.dropped - dropped_before);
    end
    $display("[%s] %0d edges, %0d events read, %0d lanes not good", name, sb.length(), scen_reads,
             scen_bad_lanes);
    $display(
      "  frames: %0d held, %0d crc, %0d no match, %0d early, %0d duplicate, %0d in progress",
      model.hits[HIT_HELD] - hits_before[HIT_HELD], model.hits[HIT_CRC] - hits_before[HIT_CRC],
      model.hits[HIT_NO_MATCH] - hits_before[HIT_NO_MATCH],
      model.hits[HIT_EARLY] - hits_before[HIT_EARLY],
      model.hits[HIT_DUPLICATE] - hits_before[HIT_DUPLICATE],
      model.hits[HIT_IN_PROGRESS] - hits_before[HIT_IN_PROGRESS]);
    $display("  words: %0d truncations, %0d orphans",
             model.hits[HIT_TRUNC] - hits_before[HIT_TRUNC],
             model.hits[HIT_ORPHAN] - hits_before[HIT_ORPHAN]);
    expect_all_good = 0;
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic logic [TAG_W-1:0] take_tag();
    logic [TAG_W-1:0] t;
    t        = next_tag;
    next_tag = next_tag + 1'b1;
    return t;
  endfunction

  function automatic logic coin();
    return 1'(rng.below(2));
  endfunction

  // A lane field that names no lane of the build, or another lane where every
  // field names one
  function automatic int out_of_range(int lane);
    if (LANES < 16) return rng.range(LANES, 15);
    return (lane + rng.range(1, LANES - 1)) % LANES;
  endfunction

  function automatic int max_free(tb_stim sb);
    int m;
    m = 0;
    foreach (sb.lane_free[l]) if (sb.lane_free[l] > m) m = sb.lane_free[l];
    return m;
  endfunction

  function automatic void hand(int t0, int lane, logic good, lane_flags_t mask = '0,
                               lane_flags_t flags = '0);
    hand_t h;
    h.t0    = t0;
    h.lane  = lane;
    h.good  = good;
    h.mask  = mask;
    h.flags = flags;
    hand_rel.push_back(h);
  endfunction

  localparam lane_flags_t F_NONE = 4'b0000;
  localparam lane_flags_t F_ABSENT = 4'b0001;
  localparam lane_flags_t F_CRC = 4'b0010;
  localparam lane_flags_t F_TAG = 4'b0100;
  localparam lane_flags_t F_SKEW = 4'b1000;

  // ===========================================================================
  // Model self-check on hand-worked cases
  // ===========================================================================

  typedef int occ_count_t[OCC_KINDS][LANES];

  function automatic void model_only(tb_stim sb, ref read_rec_t reads[$], ref occ_count_t counts);
    align_model m;
    m = new(OBJ_LANES);
    reads.delete();
    foreach (counts[k, l]) counts[k][l] = 0;
    for (int at = 0; at < sb.length(); at++) begin
      align_event ev;
      ev = m.due_read(at);
      if (ev != null && sb.cyc[at].rst_n) reads.push_back(ev.summary());
      m.step(at, sb.cyc[at]);
      foreach (m.occ[i]) begin
        if (m.occ[i].kind < OCC_MARKER_DROP) begin
          if (sb.cyc[at].run_en) counts[m.occ[i].kind][m.occ[i].lane]++;
        end else begin
          counts[m.occ[i].kind][0]++;
        end
      end
      m.occ.delete();
    end
  endfunction

  function automatic void self_lane(string name, read_rec_t reads[$], logic [TAG_W-1:0] tag,
                                    int lane, logic good, lane_flags_t flags);
    foreach (reads[i]) begin
      if (reads[i].tag == tag) begin
        if (reads[i].good[lane] != good || reads[i].flags[lane] != flags) begin
          $fatal(
            1,
            "model self-check %s: tag %04h lane %0d expected good %0d flags %b, model good %0d flags %b",
            name, tag, lane, good, flags, reads[i].good[lane], reads[i].flags[lane]);
        end
        return;
      end
    end
    $fatal(1, "model self-check %s: tag %04h never read", name, tag);
  endfunction

  function automatic void self_count(string name, occ_count_t counts, int kind, int lane,
                                     int value);
    if (counts[kind][lane] != value) begin
      $fatal(1, "model self-check %s: count kind %0d lane %0d expected %0d, model %0d", name, kind,
             lane, value, counts[kind][lane]);
    end
  endfunction

  function automatic void model_self_check();
    tb_stim     sb;
    read_rec_t  reads  [$];
    occ_count_t counts;
    frame_t     f;

    // CRC reference values
    f    = '0;
    f[0] = 64'h9012_3F9C_1000_0042;
    f[1] = 64'h9004_50C8_F000_0010;
    f[7] = 64'h1234_4000_0000_0000;
    if (text_crc("123456789") != 16'h29B1)
      $fatal(1, "crc of 123456789 is %04h", text_crc("123456789"));
    if (frame_crc(f) != 16'h2320) $fatal(1, "crc of the worked frame is %04h", frame_crc(f));

    // The same frame with the lane field of release 1.2 (lane 2 in bits 47:44)
    f[7] = 64'h1234_2000_0000_0000;
    if (frame_crc(f) != 16'h7AF2) $fatal(1, "crc of the lane 2 frame is %04h", frame_crc(f));

    // Duplicate: frame for 10 carries tag 11, skew 8 on every lane
    sb = new(rng, 1'b1, OBJ_LANES);
    for (int e = 0; e < 5; e++) begin
      logic [TAG_W-1:0] tag;
      tag = TAG_W'(8 + e);
      sb.marker(8 * e, tag, 1'b0);
      for (int l = 0; l < LANES; l++) begin
        void'(sb.place(l, 8 * e + 8, sb.frame(l, (l == 3 && tag == 10) ? 16'd11 : tag), 0));
      end
    end
    sb.pad(DRAIN);
    model_only(sb, reads, counts);
    self_lane("duplicate", reads, 16'd10, 3, 1'b0, F_ABSENT);
    self_lane("duplicate", reads, 16'd11, 3, 1'b0, F_TAG);
    self_lane("duplicate", reads, 16'd9, 3, 1'b1, F_NONE);
    self_lane("duplicate", reads, 16'd12, 3, 1'b1, F_NONE);
    self_lane("duplicate", reads, 16'd10, 2, 1'b1, F_NONE);
    self_count("duplicate", counts, LCNT_STRAY, 3, 0);
    if (reads.size() != 5 || !reads[0].first || reads[1].first || reads[1].seq_err) begin
      $fatal(1, "model self-check duplicate: run_first or seq_err wrong");
    end

    // Skew 16 is good, skew 17 is late on every event
    sb = new(rng, 1'b1, OBJ_LANES);
    for (int e = 0; e < 6; e++) begin
      sb.marker(8 * e, TAG_W'(100 + e), 1'b1);
      void'(sb.place(0, 8 * e + 16, sb.frame(0, TAG_W'(100 + e)), 0));
      void'(sb.place(1, 8 * e + 17, sb.frame(1, TAG_W'(100 + e)), 0));
    end
    sb.pad(DRAIN);
    model_only(sb, reads, counts);
    for (int e = 0; e < 6; e++) self_lane("skew 16", reads, TAG_W'(100 + e), 0, 1'b1, F_NONE);
    self_lane("skew 17", reads, 16'd100, 1, 1'b0, F_SKEW);
    for (int e = 1; e < 6; e++)
    self_lane("skew 17", reads, TAG_W'(100 + e), 1, 1'b0, F_SKEW | F_TAG);
    self_count("skew 17", counts, LCNT_STRAY, 1, 6);
    self_lane("skew 17", reads, 16'd100, 2, 1'b0, F_ABSENT);

    // Early frames
    sb = new(rng, 1'b1, OBJ_LANES);
    sb.marker(16, 16'd200, 1'b0);
    void'(sb.place(0, 9, sb.frame(0, 16'd200), 0));
    void'(sb.place(1, 8, sb.frame(1, 16'd200), 0));
    void'(sb.place(2, 20, sb.frame(2, 16'd200), 0));
    void'(sb.place(3, 9, sb.frame(3, 16'd200), 0));
    void'(sb.place(3, 20, sb.frame(3, 16'd200), 0));
    sb.pad(DRAIN);
    model_only(sb, reads, counts);
    self_lane("early", reads, 16'd200, 0, 1'b0, F_SKEW);
    self_lane("early", reads, 16'd200, 1, 1'b0, F_ABSENT);
    self_lane("early", reads, 16'd200, 2, 1'b1, F_NONE);
    self_lane("early", reads, 16'd200, 3, 1'b1, F_NONE);
    self_count("early", counts, LCNT_STRAY, 1, 1);
    self_count("early", counts, LCNT_STRAY, 0, 0);

    // Gaps around the last trailer edge
    sb = new(rng, 1'b1, OBJ_LANES);
    sb.marker(0, 16'd300, 1'b0);
    void'(sb.place(0, 5, sb.frame(0, 16'd300), 11));
    void'(sb.place(1, 5, sb.frame(1, 16'd300), 12));
    void'(sb.place(2, 16, sb.frame(2, 16'd300), 0));
    void'(sb.place(3, 16, sb.frame(3, 16'd300), 1));
    sb.pad(DRAIN);
    model_only(sb, reads, counts);
    self_lane("gaps", reads, 16'd300, 0, 1'b1, F_NONE);
    self_lane("gaps", reads, 16'd300, 1, 1'b0, F_SKEW);
    self_lane("gaps", reads, 16'd300, 2, 1'b1, F_NONE);
    self_lane("gaps", reads, 16'd300, 3, 1'b0, F_SKEW);
    self_lane("gaps", reads, 16'd300, 4, 1'b0, F_ABSENT);
    self_count("gaps", counts, LCNT_STRAY, 1, 1);
    self_count("gaps", counts, LCNT_STRAY, 3, 1);

    // CRC error flags every open event whose window holds the start
    sb = new(rng, 1'b1, OBJ_LANES);
    for (int e = 0; e < 3; e++) sb.marker(8 * e, TAG_W'(400 + e), 1'b0);
    void'(sb.place(0, 4, sb.frame(0, 16'd400), 0));
    void'(sb.place(0, 12, sb.flip(sb.frame(0, 16'd401)), 0));
    void'(sb.place(0, 20, sb.frame(0, 16'd402), 0));
    void'(sb.place(1, 12, sb.frame(1, 16'd400), 0));
    void'(sb.place(1, 20, sb.flip(sb.frame(1, 16'd401)), 0));
    void'(sb.place(1, 28, sb.frame(1, 16'd402), 0));
    sb.pad(DRAIN);
    model_only(sb, reads, counts);
    self_lane("crc", reads, 16'd400, 0, 1'b1, F_NONE);
    self_lane("crc", reads, 16'd401, 0, 1'b0, F_CRC);
    self_lane("crc", reads, 16'd402, 0, 1'b1, F_NONE);
    self_lane("crc", reads, 16'd400, 1, 1'b1, F_NONE);
    // Frame for 402 is still arriving at 401's last trailer edge
    self_lane("crc", reads, 16'd401, 1, 1'b0, F_CRC | F_SKEW);
    self_lane("crc", reads, 16'd402, 1, 1'b1, F_NONE);

    // Marker spacing, idle markers and runs
    sb = new(rng, 1'b0, OBJ_LANES);
    sb.marker(5, 16'd49, 1'b0);
    sb.run_from(10, 1'b1);
    sb.marker(10, 16'd50, 1'b0);
    sb.marker(17, 16'd51, 1'b0);
    sb.marker(18, 16'd51, 1'b1);
    sb.marker(26, 16'd53, 1'b0);
    sb.run_from(27, 1'b0);
    sb.run_from(30, 1'b1);
    sb.marker(31, 16'd54, 1'b0);
    sb.marker(34, 16'd99, 1'b1);
    sb.pad(DRAIN);
    model_only(sb, reads, counts);
    self_count("markers", counts, OCC_MARKER_IDLE, 0, 1);
    self_count("markers", counts, OCC_MARKER_DROP, 0, 2);
    self_count("markers", counts, OCC_TAG_SEQ, 0, 1);
    if (reads.size() != 4 || reads[0].tag != 50 || !reads[0].first || reads[1].tag != 51 || reads[1].first ||
        reads[1].seq_err || !reads[1].bank || reads[2].tag != 53 || !reads[2].seq_err || reads[3].tag != 99 ||
        !reads[3].first || reads[3].seq_err) begin
      $fatal(1, "model self-check markers: wrong events");
    end

    if (!DENSE_BUILD) begin
      // Release 1.1 trailers on every object lane, then lane fields naming
      // another lane, from object to track lanes and back
      sb = new(rng, 1'b1, OBJ_LANES);
      sb.marker(0, 16'd600, 1'b0);
      sb.marker(24, 16'd601, 1'b0);
      for (int l = 0; l < LANES; l++) begin
        f = sb.frame(l, 16'd600);
        if (!is_track(l)) f = sb.legacy(f, l);
        void'(sb.place(l, 2, f, 0));
      end
      void'(sb.place(4, 26, sb.retag(4, sb.frame(4, 16'd601), 16'd601, 4'd8), 0));
      void'(sb.place(8, 26, sb.retag(8, sb.frame(8, 16'd601), 16'd601, 4'd4), 0));
      void'(sb.place(11, 26, sb.retag(11, sb.frame(11, 16'd601), 16'd601, 4'd0), 0));
      void'(sb.place(0, 26, sb.frame(0, 16'd601), 0));
      void'(sb.place(9, 26, sb.frame(9, 16'd601), 0));
      sb.pad(DRAIN);
      model_only(sb, reads, counts);
      self_lane("1.1 trailer", reads, 16'd600, 0, 1'b1, F_NONE);
      for (int l = 1; l < TRACK_LANE0; l++)
      self_lane("1.1 trailer", reads, 16'd600, l, 1'b0, F_TAG);
      for (int l = TRACK_LANE0; l < TRACK_LANE0 + TRACK_LANES; l++)
      self_lane("1.1 trailer", reads, 16'd600, l, 1'b1, F_NONE);
      self_lane("lane field", reads, 16'd601, 4, 1'b0, F_TAG);
      self_lane("lane field", reads, 16'd601, 8, 1'b0, F_TAG);
      self_lane("lane field", reads, 16'd601, 11, 1'b0, F_TAG);
      self_lane("lane field", reads, 16'd601, 0, 1'b1, F_NONE);
      self_lane("lane field", reads, 16'd601, 9, 1'b1, F_NONE);
      self_lane("lane field", reads, 16'd601, 1, 1'b0, F_ABSENT);
      self_count("lane field", counts, LCNT_STRAY, 0, 0);
      self_count("lane field", counts, LCNT_STRAY, 3, 1);
      self_count("lane field", counts, LCNT_STRAY, 4, 2);
      self_count("lane field", counts, LCNT_STRAY, 8, 1);
      self_count("lane field", counts, LCNT_STRAY, 9, 0);
      self_count("lane field", counts, LCNT_STRAY, 11, 1);
    end else begin
      dense_self_check();
    end

    // Truncated bursts and orphans
    sb = new(rng, 1'b1, OBJ_LANES);
    for (int k = 0; k < 4; k++) sb.fragment(0, 2 * k, 2);
    sb.marker(8, 16'd500, 1'b0);
    void'(sb.place(0, 8, sb.frame(0, 16'd500), 0));
    sb.word(1, 3, 1'b0, 64'd1);
    sb.word(1, 4, 1'b0, 64'd2);
    sb.pad(DRAIN);
    model_only(sb, reads, counts);
    self_count("truncation", counts, LCNT_TRUNC, 0, 4);
    self_count("truncation", counts, LCNT_STRAY, 1, 2);
    self_lane("truncation", reads, 16'd500, 0, 1'b1, F_NONE);

    $display("model self-check passed");
  endfunction

  // Dense frames of the 12-lane input. The worked frame and its CRC come from
  // an implementation of the frame rules outside this testbench.
  function automatic void dense_self_check();
    tb_stim     sb;
    read_rec_t  reads    [$];
    occ_count_t counts;
    frame_t     f;
    frame_t     worked;
    frame_t     standard;

    // Lane 2, tag 1234, the two jets of the standard worked frame
    worked    = '0;
    worked[0] = 64'h9012_3F9C_1001_0042;
    worked[1] = 64'h9004_50C8_F002_0010;
    worked[2] = 64'h0000_0000_0003_0000;
    worked[3] = 64'h0000_0000_0004_0000;
    worked[4] = 64'h0000_0000_000D_0000;
    worked[6] = 64'h0000_0000_000B_0000;
    if (dense_crc(worked, 2) != 16'hD0B0)
      $fatal(1, "dense crc of the worked frame is %04h", dense_crc(worked, 2));
    if (dense_crc(worked, 3) != 16'hC34C)
      $fatal(1, "dense crc of the worked frame on lane 3 is %04h", dense_crc(worked, 3));
    if (dense_tag(worked) != 16'h1234 || dense_crc_field(worked) != 16'hD0B0)
      $fatal(
        1,
        "dense fields of the worked frame are %04h %04h",
        dense_tag(
          worked
        ),
        dense_crc_field(
          worked
        )
      );
    sb = new(rng, 1'b1, OBJ_LANES);
    f = '0;
    f[0] = 64'h9012_3F9C_1000_0042;
    f[1] = 64'h9004_50C8_F000_0010;
    if (sb.dense_seal(sb.dense_set_tag(f, 16'h1234), 2) != worked)
      $fatal(1, "dense frame builder disagrees with the worked frame");

    // Standard worked frame, read as dense on lane 2: tag 0000, CRC field 0000
    // against D3B7
    standard    = f;
    standard[7] = 64'h1234_2000_0000_7AF2;
    if (dense_crc(standard, 2) != 16'hD3B7 || dense_tag(standard) != 16'h0000)
      $fatal(
        1,
        "standard frame read as dense: crc %04h tag %04h",
        dense_crc(
          standard, 2
        ),
        dense_tag(
          standard
        )
      );

    // Faults per lane over four events 24 edges apart
    sb = new(rng, 1'b1, OBJ_LANES);
    for (int e = 0; e < 4; e++) begin
      logic [TAG_W-1:0] tag;
      tag = TAG_W'(700 + e);
      sb.marker(24 * e, tag, 1'b0);
      for (int l = 0; l < LANES; l++) begin
        int gaps;
        gaps = 0;
        f    = sb.frame(l, tag);
        case (l)
          0: f = sb.tag_nibble(0, f, e, 1'b1);
          1: f = sb.tag_nibble(1, f, e, 1'b0);
          2: f = (e == 3) ? standard : sb.crc_nibble(f);
          3: f = sb.retag(3, f, tag, 4'(12 + e));
          8: if (e == 0) f = worked;
          13: gaps = 9;
          14: sb.fragment(14, 24 * e, 3);
          default: ;
        endcase
        void'(sb.place(l, 24 * e + 4, f, gaps));
      end
    end
    sb.pad(DRAIN);
    model_only(sb, reads, counts);
    for (int e = 0; e < 4; e++) begin
      logic [TAG_W-1:0] tag;
      tag = TAG_W'(700 + e);
      self_lane("dense tag nibble", reads, tag, 0, 1'b0, F_TAG);
      self_lane("dense tag nibble, not sealed", reads, tag, 1, 1'b0, F_CRC);
      self_lane("dense crc nibble", reads, tag, 2, 1'b0, F_CRC);
      self_lane("dense wrong lane", reads, tag, 3, 1'b0, F_CRC);
      self_lane("dense frame on a track lane", reads, tag, 8, e != 0, (e == 0) ? F_CRC : F_NONE);
      self_lane("dense gaps", reads, tag, 13, 1'b1, F_NONE);
      self_lane("dense truncation", reads, tag, 14, 1'b1, F_NONE);
      for (int l = 4; l < LANES; l++) begin
        if (l != 8 && l != 13 && l != 14) self_lane("dense good", reads, tag, l, 1'b1, F_NONE);
      end
    end
    self_count("dense tag nibble", counts, LCNT_STRAY, 0, 4);
    self_count("dense tag nibble, not sealed", counts, LCNT_STRAY, 1, 0);
    self_count("dense truncation", counts, LCNT_TRUNC, 14, 4);
    self_count("dense gaps", counts, LCNT_STRAY, 13, 0);
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // Every skew on every lane, then late lanes while the others are on time
  function automatic tb_stim scen_skew();
    tb_stim sb;
    int     at;
    sb = new(rng, 1'b1, OBJ_LANES);
    at = 4;
    for (int d = 0; d <= 24; d++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int skew[LANES];
        bit single;
        single = (d > int'(SKEW_MAX)) && lane[0];
        foreach (skew[l]) skew[l] = rng.range(0, SKEW_MAX);
        for (int e = 0; e < 5; e++) begin
          int               t0;
          logic [TAG_W-1:0] tag;
          t0  = at + 8 * e;
          tag = take_tag();
          sb.marker(t0, tag, coin());
          for (int l = 0; l < LANES; l++) begin
            int s;
            bit pushed;
            s = skew[l];
            if (l == lane && (!single || e == 2)) s = d;
            pushed = sb.lane_free[l] > t0 + s;
            void'(sb.place(l, t0 + s, sb.frame(l, tag), 0));
            if (l == lane && d <= int'(SKEW_MAX) && !pushed) hand(t0, l, 1'b1);
          end
        end
        at = max_free(sb) + rng.range(1, 12);
      end
    end
    sb.pad(DRAIN);
    return sb;
  endfunction

  // Frames that start before their marker, some ending on the marker edge
  function automatic tb_stim scen_early();
    tb_stim sb;
    sb = new(rng, 1'b1, OBJ_LANES);
    for (int e = 0; e < 300; e++) begin
      int               t0;
      logic [TAG_W-1:0] tag;
      t0  = 30 + 24 * e;
      tag = take_tag();
      sb.marker(t0, tag, coin());
      for (int l = 0; l < LANES; l++) begin
        int off;
        if (e < LANES && l == e) off = -7;
        else if (e >= LANES && e < 2 * LANES && l == e - LANES) off = -8;
        else if (rng.percent(40)) off = -rng.range(1, 10);
        else off = rng.range(0, SKEW_MAX);
        if (sb.lane_free[l] <= t0 + off) begin
          int t;
          t = sb.place(l, t0 + off, sb.frame(l, tag), 0);
          if (off == -7) hand(t0, l, 1'b0, F_SKEW, F_SKEW);
          if (t < t0 && rng.percent(50))
            void'(sb.place(l, t0 + rng.range(0, 8), sb.frame(l, tag), 0));
        end
      end
    end
    sb.pad(DRAIN);
    return sb;
  endfunction

  // CRC, tag, lane field errors, missing and doubled frames
  function automatic tb_stim scen_errors();
    tb_stim             sb;
    int                 at;
    int                 skew  [LANES];
    logic   [TAG_W-1:0] saved;

    sb    = new(rng, 1'b0, OBJ_LANES);
    saved = next_tag;

    // Duplicate case: new run with tags 8 to 12, skew 8, lane 3 sends tag 11 for 10
    sb.run_from(4, 1'b1);
    for (int e = 0; e < 5; e++) begin
      logic [TAG_W-1:0] tag;
      tag = TAG_W'(8 + e);
      sb.marker(4 + 8 * e, tag, coin());
      for (int l = 0; l < LANES; l++) begin
        void'(sb.place(l, 12 + 8 * e, sb.frame(l, (l == 3 && tag == 10) ? 16'd11 : tag), 0));
      end
    end
    hand(20, 3, 1'b0, '1, F_ABSENT);
    hand(28, 3, 1'b0, '1, F_TAG);
    hand(36, 3, 1'b1);
    next_tag = 13;
    at       = max_free(sb) + 8;

    for (int e = 0; e < 800; e++) begin
      logic [TAG_W-1:0] tag;
      if (e % 50 == 0) foreach (skew[l]) skew[l] = rng.range(0, SKEW_MAX);
      tag = take_tag();
      sb.marker(at, tag, coin());
      for (int l = 0; l < LANES; l++) begin
        frame_t f;
        int     pick;
        f    = sb.frame(l, tag);
        pick = rng.range(0, 99);
        if (pick < 5) f = sb.flip(f);
        else if (pick < 8) f = sb.retag(l, f, tag ^ TAG_W'(rng.range(16, 32767)), 4'(l));
        else if (pick < 11) f = sb.retag(l, f, rng.percent(50) ? tag + 1'b1 : tag - 1'b1, 4'(l));
        else if (pick < 13) f = sb.retag(l, f, tag, 4'((l + rng.range(1, LANES - 1)) % LANES));
        else if (pick < 14) f = sb.retag(l, f, tag, 4'(out_of_range(l)));
        else if (pick < 16 && sb.dense(l))
          f = (pick < 15) ? sb.crc_nibble(f) : sb.tag_nibble(l, f, rng.range(0, 3), 1'b1);
        else if (pick < 16 && !is_track(l)) f = sb.legacy(f, l);
        if (pick >= 16 && pick < 20) continue;
        void'(sb.place(l, at + skew[l], f, 0));
        if (pick >= 20 && pick < 22) void'(sb.place(l, at + skew[l], f, 0));
      end
      at += rng.percent(70) ? 8 : rng.range(9, 16);
    end
    next_tag = saved;
    sb.pad(DRAIN);
    return sb;
  endfunction

  // Dense frame faults, standard frames on the dense lanes and dense frames
  // on the track lanes
  function automatic tb_stim scen_dense();
    localparam int EVENTS = 800;
    tb_stim sb;
    int     at;
    int     skew     [ LANES];
    int     t0s      [EVENTS];
    bit     crc_hand [EVENTS] [LANES];
    bit     low_retag[EVENTS] [LANES];
    sb = new(rng, 1'b1, OBJ_LANES);

    // Standard frames that pass the dense CRC, one with a tag that no open
    // event carries and one with the tag of its event, on lanes 0 and 3
    // because no odd-parity lane number can match
    begin
      logic [TAG_W-1:0] tag_first;
      logic [TAG_W-1:0] tag_second;
      tag_first  = take_tag();
      tag_second = take_tag();
      sb.marker(8, tag_first, 1'b0);
      sb.marker(32, tag_second, 1'b1);
      for (int l = 0; l < LANES; l++) begin
        frame_t f;
        f = sb.frame(l, tag_first);
        if (l == 0) f = sb.std_dense_match(0, tag_first, tag_first ^ 16'h8000);
        void'(sb.place(l, 10, f, 0));
        f = sb.frame(l, tag_second);
        if (l == 3) f = sb.std_dense_match(3, tag_second, tag_second);
        void'(sb.place(l, 34, f, 0));
      end
      hand(8, 0, 1'b0, '1, F_TAG);
      hand(32, 3, 1'b1);
    end

    at = max_free(sb) + 8;
    for (int e = 0; e < EVENTS; e++) begin
      logic [TAG_W-1:0] tag;
      if (e % 40 == 0) foreach (skew[l]) skew[l] = rng.range(0, SKEW_MAX);
      tag = take_tag();
      sb.marker(at, tag, coin());
      for (int l = 0; l < LANES; l++) begin
        frame_t f;
        int     pick;
        int     gaps;
        bit     crc_wrong;
        f               = sb.frame(l, tag);
        pick            = rng.range(0, 99);
        gaps            = rng.percent(10) ? rng.range(0, 2) : 0;
        crc_wrong       = 0;
        low_retag[e][l] = 0;
        if (sb.dense(l)) begin
          if (pick < 6) begin
            f         = sb.crc_nibble(f);
            crc_wrong = 1;
          end else if (pick < 18) begin
            f               = sb.tag_nibble(l, f, pick % 4, 1'b1);
            low_retag[e][l] = pick % 4 == 3;
          end else if (pick < 22) begin
            f         = sb.tag_nibble(l, f, pick % 4, 1'b0);
            crc_wrong = 1;
          end else if (pick < 26) begin
            f         = sb.retag(l, f, tag, 4'((l + rng.range(1, LANES - 1)) % LANES));
            crc_wrong = 1;
          end else if (pick < 32) begin
            f = sb.std_frame(l, tag);
          end
        end else if (pick < 8) begin
          f = sb.dense_frame(l, tag);
        end
        crc_hand[e][l] = crc_wrong && sb.lane_free[l] <= at + skew[l] &&
            skew[l] + 7 + gaps <= int'(TRAILER_LAST);
        void'(sb.place(l, at + skew[l], f, gaps));
      end
      t0s[e] = at;
      at += rng.percent(70) ? 8 : rng.range(9, 16);
    end

    // A wrong low tag nibble can give a neighbour's tag, so a lane with such a
    // frame near the event is left to the model
    for (int e = 0; e < EVENTS; e++) begin
      for (int l = 0; l < LANES; l++) begin
        bit near;
        near = 0;
        for (int n = e - 3; n <= e + 3; n++) begin
          if (n >= 0 && n < EVENTS && low_retag[n][l]) near = 1;
        end
        if (crc_hand[e][l] && !near) hand(t0s[e], l, 1'b0, F_CRC, F_CRC);
      end
    end
    sb.pad(DRAIN);
    return sb;
  endfunction

  // Lane fields naming another lane, on object and track lanes, and events
  // with release 1.1 trailers on the object lanes
  function automatic tb_stim scen_lane_field();
    localparam int DIRECTED = 6;
    int     wrong_lane [DIRECTED] = '{4, 8, 0, 11, 9, 3};
    int     wrong_field[DIRECTED] = '{8, 4, 11, 0, 10, 2};
    tb_stim sb;
    int     at;
    sb = new(rng, 1'b1, OBJ_LANES);
    at = 8;
    for (int e = 0; e < 240; e++) begin
      logic [TAG_W-1:0] tag;
      bit               legacy;
      int               bad;
      int               field;
      tag    = take_tag();
      legacy = (e >= DIRECTED) && (e % 5 == 4);
      sb.marker(at, tag, coin());
      if (e < DIRECTED) begin
        bad   = wrong_lane[e];
        field = wrong_field[e];
      end else begin
        bad   = rng.range(0, LANES - 1);
        field = rng.percent(20) ? out_of_range(bad) : (bad + rng.range(1, LANES - 1)) % LANES;
      end
      for (int l = 0; l < LANES; l++) begin
        frame_t f;
        f = sb.frame(l, tag);
        if (legacy && !sb.dense(l) && !is_track(l)) begin
          f = sb.legacy(f, l);
          if (l == 0) hand(at, l, 1'b1);
          else hand(at, l, 1'b0, '1, F_TAG);
        end else if (!legacy && l == bad) begin
          // A dense frame sealed for another lane fails the CRC
          f = sb.retag(l, f, tag, 4'(field));
          hand(at, l, 1'b0, '1, sb.dense(l) ? F_CRC : F_TAG);
        end else begin
          hand(at, l, 1'b1);
        end
        void'(sb.place(l, at + rng.range(0, 8), f, rng.range(0, 1)));
      end
      at += 24;
    end
    sb.pad(DRAIN);
    return sb;
  endfunction

  // Bursts of starts with no trailer, orphan words, then good frames
  function automatic tb_stim scen_truncate();
    tb_stim sb;
    int     at;
    bit     late[LANES];
    sb = new(rng, 1'b1, OBJ_LANES);
    at = 20;
    foreach (late[l]) late[l] = 0;
    for (int e = 0; e < 300; e++) begin
      logic [TAG_W-1:0] tag;
      tag = take_tag();
      sb.marker(at, tag, coin());
      for (int l = 0; l < LANES; l++) begin
        int d;
        int b;
        d = rng.range(0, SKEW_MAX);
        b = at + d - 8 - rng.range(0, 3);
        if (rng.percent(30) && d >= 8 && b >= sb.lane_free[l]) begin
          for (int k = 0; k < 4; k++) sb.fragment(l, b + 2 * k, 2);
          void'(sb.place(l, at + d, sb.frame(l, tag), 0));
          if (!late[l]) hand(at, l, 1'b1);
          late[l] = 0;
        end else begin
          int t;
          t       = sb.place(l, at + d, sb.frame(l, tag), 0);
          late[l] = t > at + int'(TRAILER_LAST);
          if (rng.percent(10)) begin
            int n;
            n = rng.range(1, 3);
            for (int k = 1; k <= n; k++) sb.word(l, t + k, 1'b0, sb.next_word());
          end
        end
      end
      at += rng.range(16, 32);
    end
    sb.pad(DRAIN);
    return sb;
  endfunction

  // A lane babbles for a while, random words or replayed frames
  function automatic tb_stim scen_babble();
    tb_stim             sb;
    int                 t0s [    $];
    logic   [TAG_W-1:0] tags[    $];
    int                 skew[LANES];
    int                 n;
    sb = new(rng, 1'b1, OBJ_LANES);
    n  = 600;
    for (int e = 0; e < n; e++) begin
      t0s.push_back(10 + 8 * e);
      tags.push_back(take_tag());
      sb.marker(t0s[e], tags[e], coin());
    end
    foreach (skew[l]) skew[l] = rng.range(0, SKEW_MAX);

    for (int l = 0; l < LANES; l++) begin
      int babble_end;
      int good_after [$];
      babble_end = 0;
      for (int e = 0; e < n; e++) begin
        // Start a babble of 60 to 200 edges on this lane now and then
        if (rng.percent(2) && t0s[e] >= babble_end) begin
          int c0;
          int c1;
          bit replay;
          c0 = (sb.lane_free[l] > t0s[e]) ? sb.lane_free[l] : t0s[e];
          c1 = c0 + rng.range(60, 200);
          // Events still open when the babble starts can be flagged by it
          while (good_after.size() != 0 && good_after[good_after.size()-1] + int'(TRAILER_LAST) >= c0) begin
            void'(good_after.pop_back());
          end
          replay = rng.percent(50);
          for (int c = c0; c < c1;) begin
            if (replay && rng.percent(60)) begin
              frame_t f;
              int     k;
              int     pick;
              pick = e + int'((c - t0s[e]) / 8) + rng.range(-2, 1);
              if (pick < 0) pick = 0;
              if (pick >= n) pick = n - 1;
              f = sb.frame(l, tags[pick]);
              k = rng.percent(80) ? FRAME_WORDS : rng.range(1, FRAME_WORDS - 1);
              for (int w = 0; w < k && c < c1; w++) begin
                sb.word(l, c, w == 0, f[w]);
                c++;
              end
            end else begin
              sb.word(l, c, rng.percent(20), sb.next_word());
              c++;
            end
          end
          babble_end = c1;
        end
        if (t0s[e] + skew[l] >= babble_end) begin
          void'(sb.place(l, t0s[e] + skew[l], sb.frame(l, tags[e]), 0));
          if (babble_end != 0 && t0s[e] >= babble_end + 8) good_after.push_back(t0s[e]);
        end
      end
      foreach (good_after[i]) hand(good_after[i], l, 1'b1);
    end
    sb.pad(DRAIN);
    return sb;
  endfunction

  // Close markers, idle markers, run changes in traffic, tag jumps
  function automatic tb_stim scen_markers();
    tb_stim             sb;
    int                 at;
    int                 t0s [    $];
    logic   [TAG_W-1:0] tags[    $];
    int                 skew[LANES];
    logic   [TAG_W-1:0] tag;

    sb = new(rng, 1'b0, OBJ_LANES);

    // Marker while disabled, then the run starts at a marker edge
    sb.marker(4, take_tag(), coin());
    sb.run_from(12, 1'b1);
    sb.marker(12, take_tag(), coin());
    // Run off and on again within 8 edges of the last open
    sb.run_from(14, 1'b0);
    sb.run_from(16, 1'b1);
    sb.marker(18, take_tag(), coin());
    sb.marker(20, take_tag(), coin());
    // Run ends at a marker edge
    sb.run_from(28, 1'b0);
    sb.marker(28, take_tag(), coin());
    sb.run_from(33, 1'b1);
    sb.marker(40, take_tag(), coin());
    sb.marker(47, take_tag(), coin());
    t0s.push_back(40);
    tags.push_back(sb.cyc[40].tag);
    at  = 48;
    tag = next_tag;

    for (int e = 0; e < 600; e++) begin
      int pick;
      t0s.push_back(at);
      tags.push_back(tag);
      sb.marker(at, tag, coin());
      if (rng.percent(4)) begin
        int off;
        int on;
        off = at + rng.range(-2, 3);
        on  = off + rng.range(1, 40);
        sb.run_from(off, 1'b0);
        sb.run_from(on, 1'b1);
      end

      pick = rng.range(0, 99);
      if (pick < 85) tag = tag + 1'b1;
      else if (pick < 90) tag = TAG_W'(rng.below(65536));
      else if (pick < 94) tag = tag;
      else if (pick < 97) tag = tag - 1'b1;
      else tag = tag + TAG_W'(2);

      pick = rng.range(0, 99);
      if (pick < 60) at += 8;
      else if (pick < 75) at += rng.range(9, 24);
      else if (pick < 90) at += rng.range(1, 7);
      else at += rng.range(25, 40);
      if (at > sb.length()) sb.grow(at);
    end
    next_tag = tag;

    for (int l = 0; l < LANES; l++) begin
      foreach (t0s[e]) begin
        if (e % 40 == 0) skew[l] = rng.range(0, SKEW_MAX);
        if (rng.percent(90)) void'(sb.place(l, t0s[e] + skew[l], sb.frame(l, tags[e]), 0));
      end
    end
    sb.run_from(sb.length(), 1'b1);
    sb.pad(DRAIN);
    return sb;
  endfunction

  // Back-to-back events at full occupancy, every lane good
  function automatic tb_stim scen_full();
    tb_stim sb;
    int     at;
    sb = new(rng, 1'b0, OBJ_LANES);
    at = 8;

    // Constant skew per lane per run
    for (int run = 0; run < 6; run++) begin
      int skew[LANES];
      foreach (skew[l]) skew[l] = (run == 0) ? 0 : (run == 1) ? SKEW_MAX : rng.range(0, SKEW_MAX);
      sb.run_from(at, 1'b1);
      for (int e = 0; e < 250; e++) begin
        logic [TAG_W-1:0] tag;
        tag = take_tag();
        sb.marker(at, tag, coin());
        for (int l = 0; l < LANES; l++) void'(sb.place(l, at + skew[l], sb.frame(l, tag), 0));
        at += 8;
      end
      at = max_free(sb) + 4;
      sb.run_from(at, 1'b0);
      at += 4;
    end
    sb.run_from(at, 1'b1);

    // Skew drifting per event, gaps inside frames, an occasional longer spacing
    begin
      int until_gap;
      until_gap = rng.range(12, 30);
      for (int e = 0; e < 1500; e++) begin
        logic [TAG_W-1:0] tag;
        tag = take_tag();
        sb.marker(at, tag, coin());
        for (int l = 0; l < LANES; l++) begin
          int low;
          int d;
          int gaps;
          low = sb.lane_free[l] - at;
          if (low < 0) low = 0;
          d = rng.percent(70) ? low :
            low + rng.range(0, int'(SKEW_MAX) - low < 3 ? int'(SKEW_MAX) - low : 3);
          gaps = rng.percent(20) ? rng.range(0, int'(SKEW_MAX) - d) : 0;
          void'(sb.place(l, at + d, sb.frame(l, tag), gaps));
        end
        until_gap--;
        if (until_gap == 0) begin
          until_gap = rng.range(12, 30);
          at += 8 + rng.range(8, 24);
        end else begin
          at += 8;
        end
      end
    end
    sb.pad(DRAIN);
    expect_all_good = 1;
    return sb;
  endfunction

  // Resets in traffic, marker and lane words in the first edge after reset
  function automatic tb_stim scen_reset();
    tb_stim sb;
    int     at;
    sb = new(rng, 1'b1, OBJ_LANES);
    at = 8;
    for (int blk = 0; blk < 16; blk++) begin
      int               r0;
      int               r1;
      int               skew    [LANES];
      int               variant;
      logic [TAG_W-1:0] tag;
      variant = blk % 3;
      r0      = at + rng.range(40, 120);
      r1      = r0 + ((variant == 2) ? 1 : rng.range(2, 6));
      foreach (skew[l]) skew[l] = rng.range(0, SKEW_MAX);

      // Traffic runs into and through the reset
      while (at < r1) begin
        tag = take_tag();
        sb.marker(at, tag, coin());
        for (int l = 0; l < LANES; l++) begin
          if (l < 4) void'(sb.place(l, at + skew[l], sb.frame(l, tag), 0, r1));
          else void'(sb.place(l, at + skew[l], sb.frame(l, tag), 0));
        end
        at += 8;
      end
      sb.reset_at(r0, r1 - r0);
      if (variant == 0) begin
        sb.run_from(r0, 1'b0);
        sb.run_from(r1 + rng.range(1, 3), 1'b1);
      end

      // First edge after reset
      at  = r1;
      tag = take_tag();
      sb.marker(at, tag, coin());
      for (int l = 0; l < LANES; l++)
      void'(sb.place(l, at + (l < 4 ? 0 : skew[l]), sb.frame(l, tag), 0));
      if (variant != 0) begin
        for (int l = 0; l < 4; l++) hand(at, l, 1'b1);
      end
      at += 8;
      for (int e = 0; e < 15; e++) begin
        tag = take_tag();
        sb.marker(at, tag, coin());
        for (int l = 0; l < LANES; l++) void'(sb.place(l, at + skew[l], sb.frame(l, tag), 0));
        at += 8;
      end
      at = max_free(sb) + rng.range(0, 10);
    end
    sb.run_from(sb.length(), 1'b1);
    sb.pad(DRAIN);
    return sb;
  endfunction

  // Gaps inside frames, trailers around the last in-window edge
  function automatic tb_stim scen_gaps();
    tb_stim sb;
    int     at;
    bit     late[LANES];
    sb = new(rng, 1'b1, OBJ_LANES);
    at = 8;
    foreach (late[l]) late[l] = 0;
    for (int e = 0; e < 500; e++) begin
      logic [TAG_W-1:0] tag;
      tag = take_tag();
      sb.marker(at, tag, coin());
      for (int l = 0; l < LANES; l++) begin
        int d;
        int last;
        int gaps;
        int t;
        d    = rng.range(0, SKEW_MAX);
        last = rng.percent(50) ? rng.range(20, 25) : rng.range(d + 7, 24);
        gaps = last - d - 7;
        if (gaps < 0) gaps = 0;
        // A late frame of the event before can flag this one, so only
        // lanes whose previous frame was on time are hand-checked.
        if (sb.lane_free[l] <= at + d) begin
          t = sb.place(l, at + d, sb.frame(l, tag), gaps);
          if (t > at + int'(TRAILER_LAST)) hand(at, l, 1'b0, F_SKEW, F_SKEW);
          else if (!late[l]) hand(at, l, 1'b1);
          late[l] = t > at + int'(TRAILER_LAST);
        end else begin
          late[l] = 1;
        end
      end
      at += rng.range(8, 24);
    end
    sb.pad(DRAIN);
    return sb;
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    tb_stim sb;

    // Inputs idle and reset asserted from time zero
    rst_n      = 1'b0;
    run_en     = 1'b0;
    evt_marker = 1'b0;
    evt_tag    = '0;
    evt_bank   = 1'b0;
    lane_valid = '0;
    lane_start = '0;
    lane_data  = '0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng      = new(seed);
    model    = new(OBJ_LANES);
    now      = 0;
    run_ring = '0;
    in_reset = 0;
    // Tags start close to the wrap, so the first scenario crosses it
    next_tag = 16'hFF00 | TAG_W'(rng.below(256));
    for (int d = 0; d < DUTS; d++) begin
      for (int l = 0; l < LANES; l++) begin
        track_stray[d][l] = new($sformatf("STRAY lane %0d", l), PULSE_LAG, 1);
        track_trunc[d][l] = new($sformatf("TRUNC lane %0d", l), PULSE_LAG, 1);
      end
      track_drop[d] = new("MARKER_DROP", PULSE_LAG, 0);
      track_idle[d] = new("MARKER_IDLE", PULSE_LAG, 0);
      track_seq[d]  = new("TAG_SEQ", TAG_SEQ_LAG, 0);
      pulse_due[d]  = '0;
    end
    dut             = 0;
    expect_all_good = 0;
    total_reads     = 0;
    $display("seed %0d", seed);

    model_self_check();

    // Power-on reset
    sb = new(rng, 1'b0, OBJ_LANES);
    sb.reset_at(0, 4);
    sb.pad(4);
    play(sb, "power-on reset");

    play(scen_skew(), "skew sweep");
    play(scen_early(), "early frames");
    play(scen_errors(), "errors");
    play(scen_lane_field(), "lane fields");
    play(scen_truncate(), "truncated bursts");
    play(scen_babble(), "babbling lane");
    play(scen_markers(), "markers and runs");
    play(scen_full(), "full occupancy");
    play(scen_reset(), "reset in traffic");
    play(scen_gaps(), "gaps in frames");
    if (DENSE_BUILD) play(scen_dense(), "dense frames");

    $display("%0d events read over %0d edges", total_reads, now);
    $display("counter occurrences: MARKER_DROP %0d, MARKER_IDLE %0d, TAG_SEQ %0d",
             track_drop[0].total, track_idle[0].total, track_seq[0].total);
    $display("TEST PASSED");
    $finish;
  end

  // Wall-clock guard against a stuck simulation
  initial begin
    #(PERIOD * (WATCHDOG_EDGES + 1000));
    $fatal(1, "watchdog: simulation time limit");
  end

endmodule
