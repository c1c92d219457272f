// =============================================================================
// tb_align_model_pkg.sv : transaction model of lane alignment
// =============================================================================

package tb_align_model_pkg;

  import gv_pkg::*;

  // ===========================================================================
  // Stimulus and frame types
  // ===========================================================================

  typedef logic [FRAME_WORDS-1:0][LANE_W-1:0] frame_t;

  // Inputs sampled at one edge, sized for the 16-lane build
  typedef struct packed {
    logic                             rst_n;
    logic                             run_en;
    logic                             marker;
    logic [TAG_W-1:0]                 tag;
    logic                             bank;
    logic [LANES_MAX-1:0]             valid;
    logic [LANES_MAX-1:0]             start;
    logic [LANES_MAX-1:0][LANE_W-1:0] data;
  } cyc_t;

  // Counter occurrence kinds, lane kinds follow the LCNT order
  localparam int OCC_MARKER_DROP = 6;
  localparam int OCC_MARKER_IDLE = 7;
  localparam int OCC_TAG_SEQ = 8;
  localparam int OCC_KINDS = 9;

  typedef struct {
    int kind;
    int lane;
    int at;
  } occ_t;

  // Rule hit statistics
  typedef enum int {
    HIT_CRC,
    HIT_NO_MATCH,
    HIT_EARLY,
    HIT_HELD,
    HIT_DUPLICATE,
    HIT_IN_PROGRESS,
    HIT_TRUNC,
    HIT_ORPHAN,
    HIT_KINDS
  } hit_e;

  // Summary of one read
  typedef struct {
    int                          t0;
    logic [TAG_W-1:0]            tag;
    logic                        bank;
    logic                        seq_err;
    logic                        first;
    logic [LANES_MAX-1:0]        good;
    lane_flags_t [LANES_MAX-1:0] flags;
  } read_rec_t;

  // ===========================================================================
  // Lanes of a build
  // ===========================================================================

  // The 12-lane input puts its object lanes 8 to 11 on lanes 12 to 15, and
  // every object lane sends dense frames. The track lanes are 8 to 11.
  function automatic int lane_total(int obj_lanes);
    return (obj_lanes == 12) ? 16 : 12;
  endfunction

  function automatic bit is_track(int lane);
    return lane >= 8 && lane < 12;
  endfunction

  function automatic bit is_dense(int obj_lanes, int lane);
    return obj_lanes == 12 && !is_track(lane);
  endfunction

  // Object lane of a lane, or -1 for a track lane
  function automatic int object_lane(int lane);
    if (is_track(lane)) return -1;
    return (lane < 8) ? lane : lane - 4;
  endfunction

  // Object words of a frame
  function automatic int frame_objects(int obj_lanes, int lane);
    return is_dense(obj_lanes, lane) ? 8 : 7;
  endfunction

  // ===========================================================================
  // CRC-16, bit-serial
  // ===========================================================================

  function automatic logic [15:0] crc_bit(input logic [15:0] crc, input logic din);
    logic feedback;
    feedback = crc[15] ^ din;
    crc      = {crc[14:0], 1'b0};
    if (feedback) crc = crc ^ 16'h1021;
    return crc;
  endfunction

  function automatic logic [15:0] frame_crc(input frame_t frame);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int w = 0; w < OBJ_WORDS; w++) begin
      for (int b = LANE_W - 1; b >= 0; b--) crc = crc_bit(crc, frame[w][b]);
    end
    for (int b = LANE_W - 1; b >= CRC_W; b--) crc = crc_bit(crc, frame[OBJ_WORDS][b]);
    return crc;
  endfunction

  // Dense frame: tag in bits 19:16 of words 0 to 3, CRC in bits 19:16 of
  // words 4 to 7, most significant nibble first. The CRC covers the lane
  // number and then every bit of the eight words except the CRC nibbles.
  function automatic logic [15:0] dense_crc(input frame_t frame, input int lane);
    logic [15:0] crc;
    logic [ 3:0] number;
    crc    = 16'hFFFF;
    number = 4'(lane);
    for (int b = 3; b >= 0; b--) crc = crc_bit(crc, number[b]);
    for (int w = 0; w < 8; w++) begin
      for (int b = LANE_W - 1; b >= 0; b--) begin
        if (w < 4 || b < 16 || b > 19) crc = crc_bit(crc, frame[w][b]);
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] dense_tag(input frame_t frame);
    return {frame[0][19:16], frame[1][19:16], frame[2][19:16], frame[3][19:16]};
  endfunction

  function automatic logic [15:0] dense_crc_field(input frame_t frame);
    return {frame[4][19:16], frame[5][19:16], frame[6][19:16], frame[7][19:16]};
  endfunction

  // Object words as read, the tag and CRC nibbles cleared
  function automatic frame_t dense_objects(input frame_t frame);
    for (int w = 0; w < 8; w++) frame[w][19:16] = 4'h0;
    return frame;
  endfunction

  function automatic logic [15:0] text_crc(input string text);
    logic [15:0] crc;
    logic [ 7:0] char;
    crc = 16'hFFFF;
    for (int i = 0; i < text.len(); i++) begin
      char = text[i];
      for (int b = 7; b >= 0; b--) crc = crc_bit(crc, char[b]);
    end
    return crc;
  endfunction

  // ===========================================================================
  // One event as the model sees it
  // ===========================================================================

  class align_event;
    int                     t0;
    int                     lanes;
    logic   [    TAG_W-1:0] tag;
    logic                   bank;
    logic                   seq_err;
    logic                   first;
    logic   [LANES_MAX-1:0] held;
    logic   [LANES_MAX-1:0] flag_crc;
    logic   [LANES_MAX-1:0] flag_tag;
    logic   [LANES_MAX-1:0] flag_skew;
    frame_t                 frame     [LANES_MAX];

    function new(int t0, logic [TAG_W-1:0] tag, logic bank, int lanes);
      this.t0    = t0;
      this.lanes = lanes;
      this.tag   = tag;
      this.bank  = bank;
      held       = '0;
      flag_crc   = '0;
      flag_tag   = '0;
      flag_skew  = '0;
      seq_err    = 1'b0;
      first      = 1'b0;
    endfunction

    function bit is_open(int at);
      return (at >= t0) && (at <= t0 + int'(TRAILER_LAST));
    endfunction

    function bit in_window(int start_at);
      return (start_at >= t0) && (start_at <= t0 + int'(SKEW_MAX));
    endfunction

    function logic good(int lane);
      return held[lane] && !flag_tag[lane];
    endfunction

    // Reported flags, all zero on a good lane and on a lane outside the build
    function lane_flags_t flags(int lane);
      lane_flags_t f;
      f = '0;
      if (lane < lanes && !good(lane)) begin
        f.skew   = flag_skew[lane];
        f.tag    = flag_tag[lane];
        f.crc    = flag_crc[lane];
        f.absent = !(flag_skew[lane] || flag_tag[lane] || flag_crc[lane]);
      end
      return f;
    endfunction

    function read_rec_t summary();
      read_rec_t r;
      r.t0      = t0;
      r.tag     = tag;
      r.bank    = bank;
      r.seq_err = seq_err;
      r.first   = first;
      for (int l = 0; l < LANES_MAX; l++) begin
        r.good[l]  = good(l);
        r.flags[l] = flags(l);
      end
      return r;
    endfunction
  endclass

  // ===========================================================================
  // Alignment model, stepped once per clock edge
  // ===========================================================================

  class align_model;
    localparam int LOG_DEPTH = 14;

    int                     obj_lanes;
    int                     lanes;

    // Markers and runs
    bit                     have_last;
    int                     last_open;
    bit                     first_pending;
    logic       [TAG_W-1:0] prev_tag;
    align_event             events        [        $];
    int                     opened;
    int                     dropped;

    // Lane assembly
    bit                     in_frame      [LANES_MAX];
    int                     start_at      [LANES_MAX];
    int                     words_in      [LANES_MAX];
    frame_t                 partial       [LANES_MAX];

    // Counter occurrences since the last drain
    occ_t                   occ           [        $];
    int                     hits          [HIT_KINDS];

    // Recent history for failure reports
    string                  lane_log      [LANES_MAX] [$];
    string                  marker_log    [        $];

    function new(int obj_lanes);
      this.obj_lanes = obj_lanes;
      lanes          = lane_total(obj_lanes);
      opened         = 0;
      dropped        = 0;
      foreach (hits[i]) hits[i] = 0;
      reset();
    endfunction

    function void reset();
      have_last     = 0;
      last_open     = 0;
      first_pending = 1;
      prev_tag      = '0;
      events.delete();
      for (int l = 0; l < LANES_MAX; l++) begin
        in_frame[l] = 0;
        start_at[l] = 0;
        words_in[l] = 0;
      end
    endfunction

    // History
    function void note_lane(int lane, string text);
      lane_log[lane].push_back(text);
      if (lane_log[lane].size() > LOG_DEPTH) void'(lane_log[lane].pop_front());
    endfunction

    function void note_marker(string text);
      marker_log.push_back(text);
      if (marker_log.size() > LOG_DEPTH) void'(marker_log.pop_front());
    endfunction

    function void dump(int lane);
      $display("  recent markers:");
      foreach (marker_log[i]) $display("    %s", marker_log[i]);
      if (lane >= 0) begin
        $display("  recent frames on lane %0d:", lane);
        foreach (lane_log[lane][i]) $display("    %s", lane_log[lane][i]);
      end
    endfunction

    function void add_occ(int kind, int lane, int at);
      occ_t o;
      o.kind = kind;
      o.lane = lane;
      o.at   = at;
      occ.push_back(o);
    endfunction

    // Expected outputs present at an edge, from the state after the edge before
    function align_event due_read(int at);
      foreach (events[i]) if (events[i].t0 + int'(READ_AT) == at) return events[i];
      return null;
    endfunction

    function align_event due_open(int at);
      if (events.size() != 0 && events[events.size()-1].t0 + 1 == at)
        return events[events.size()-1];
      return null;
    endfunction

    // =========================================================================
    // Edge step
    // =========================================================================

    function void step(int at, cyc_t x);
      if (!x.rst_n) begin
        if (events.size() != 0)
          note_marker($sformatf("c=%0d reset drops %0d events", at, events.size()));
        dropped += events.size();
        reset();
        return;
      end

      // Release events read at an earlier edge
      while (events.size() != 0 && events[0].t0 + int'(READ_AT) <= at) begin
        events.delete(0);
      end

      if (x.marker) marker(at, x.tag, x.bank, x.run_en);
      if (!x.run_en) first_pending = 1;

      for (int l = 0; l < lanes; l++) begin
        if (x.valid[l]) lane_word(at, l, x.start[l], x.data[l]);
      end

      // Frame still arriving at the last trailer edge
      foreach (events[i]) begin
        if (events[i].t0 + int'(TRAILER_LAST) == at) begin
          for (int l = 0; l < lanes; l++) begin
            if (in_frame[l]) begin
              events[i].flag_skew[l] = 1'b1;
              hits[HIT_IN_PROGRESS]++;
              note_lane(l, $sformatf(
                        "c=%0d frame from c=%0d in progress, skew for tag %04h",
                        at,
                        start_at[l],
                        events[i].tag
                        ));
            end
          end
        end
      end
    endfunction

    // Marker rules
    function void marker(int at, logic [TAG_W-1:0] tag, logic bank, logic run_en);
      align_event ev;
      if (!run_en) begin
        add_occ(OCC_MARKER_IDLE, -1, at);
        note_marker($sformatf("c=%0d marker tag %04h idle", at, tag));
        return;
      end
      if (have_last && at - last_open < int'(MARKER_SPACING)) begin
        add_occ(OCC_MARKER_DROP, -1, at);
        note_marker($sformatf("c=%0d marker tag %04h dropped", at, tag));
        return;
      end
      ev         = new(at, tag, bank, lanes);
      ev.first   = first_pending;
      ev.seq_err = !first_pending && (tag != TAG_W'(prev_tag + 1'b1));
      if (ev.seq_err) add_occ(OCC_TAG_SEQ, -1, at);
      prev_tag      = tag;
      first_pending = 0;
      have_last     = 1;
      last_open     = at;
      opened++;
      events.push_back(ev);
      begin
        string text;
        text = $sformatf("c=%0d marker tag %04h bank %0d opens", at, tag, bank);
        if (ev.first) text = {text, " first"};
        if (ev.seq_err) text = {text, " seq_err"};
        note_marker(text);
      end
    endfunction

    // Frame assembly
    function void lane_word(int at, int lane, logic start, logic [LANE_W-1:0] data);
      if (start) begin
        if (in_frame[lane]) begin
          add_occ(LCNT_TRUNC, lane, at);
          hits[HIT_TRUNC]++;
          note_lane(lane, $sformatf("c=%0d start truncates frame from c=%0d", at, start_at[lane]));
        end
        in_frame[lane]   = 1;
        start_at[lane]   = at;
        words_in[lane]   = 1;
        partial[lane][0] = data;
      end else if (in_frame[lane]) begin
        partial[lane][words_in[lane]] = data;
        words_in[lane]++;
        if (words_in[lane] == FRAME_WORDS) begin
          in_frame[lane] = 0;
          trailer(at, lane);
        end
      end else begin
        add_occ(LCNT_STRAY, lane, at);
        hits[HIT_ORPHAN]++;
        note_lane(lane, $sformatf("c=%0d orphan word", at));
      end
    endfunction

    // Attribution at the trailer
    function void trailer(int at, int lane);
      frame_t                 frame;
      int                     s;
      logic       [TAG_W-1:0] tag;
      logic       [      3:0] lane_field;
      bit                     crc_ok;
      align_event             match;
      string                  head;

      frame = partial[lane];
      s     = start_at[lane];
      if (is_dense(obj_lanes, lane)) begin
        // No lane field, the lane number is in the CRC instead
        tag        = dense_tag(frame);
        lane_field = 4'(lane);
        crc_ok     = dense_crc(frame, lane) == dense_crc_field(frame);
        frame      = dense_objects(frame);
      end else begin
        tag              = frame[OBJ_WORDS][63:48];
        lane_field       = frame[OBJ_WORDS][47:44];
        crc_ok           = frame_crc(frame) == frame[OBJ_WORDS][15:0];
        frame[OBJ_WORDS] = '0;
      end
      match = null;
      foreach (events[i]) begin
        if (match == null && events[i].is_open(at) && events[i].tag == tag) match = events[i];
      end
      head = $sformatf("c=%0d trailer s=%0d tag %04h lane field %0d", at, s, tag, lane_field);

      // Rule 1
      if (!crc_ok) begin
        foreach (events[i]) begin
          if (events[i].is_open(at) && events[i].in_window(s)) events[i].flag_crc[lane] = 1'b1;
        end
        hits[HIT_CRC]++;
        note_lane(lane, {head, " crc wrong"});

        // Rule 2
      end else if (lane_field != 4'(lane) || match == null) begin
        foreach (events[i]) begin
          if (events[i].is_open(at) && events[i].in_window(s)) events[i].flag_tag[lane] = 1'b1;
        end
        add_occ(LCNT_STRAY, lane, at);
        hits[HIT_NO_MATCH]++;
        note_lane(lane, {head, " no match, stray"});

        // Rule 3a
      end else if (s < match.t0) begin
        match.flag_skew[lane] = 1'b1;
        hits[HIT_EARLY]++;
        note_lane(lane, $sformatf("%s early for T=%0d", head, match.t0));

        // Rule 3b
      end else if (!match.held[lane]) begin
        match.held[lane]  = 1'b1;
        match.frame[lane] = frame;
        hits[HIT_HELD]++;
        note_lane(lane, $sformatf("%s held for T=%0d", head, match.t0));

        // Rule 3c
      end else begin
        match.flag_tag[lane] = 1'b1;
        hits[HIT_DUPLICATE]++;
        note_lane(lane, $sformatf("%s duplicate for T=%0d", head, match.t0));
      end
    endfunction
  endclass

  // ===========================================================================
  // Counter pulse tracking
  // ===========================================================================

  // The DUT may present an increment up to LAG edges after its occurrence.
  // Gated counters count only while the run is enabled, so an occurrence whose
  // lag span sees RUN_EN change may or may not be counted.
  class count_track;
    string name;
    int    lag;
    bit    gated;
    int    dut;
    int    sure;
    int    unsure;
    int    pending[$];
    int    total;

    function new(string name, int lag, bit gated);
      this.name  = name;
      this.lag   = lag;
      this.gated = gated;
      total      = 0;
      clear();
    endfunction

    function void clear();
      dut    = 0;
      sure   = 0;
      unsure = 0;
      pending.delete();
    endfunction

    function void add(int at);
      pending.push_back(at);
      total++;
    endfunction

    // Returns an empty string when the count is within bounds
    function string check(int at, logic pulse, logic [63:0] run_ring);
      int high;
      if (pulse === 1'b1) dut++;
      else if (pulse !== 1'b0) return $sformatf("%s pulse is %b", name, pulse);

      while (pending.size() != 0 && pending[0] + lag <= at) begin
        int n;
        int ones;
        n    = pending.pop_front();
        ones = 0;
        for (int k = n; k <= n + lag; k++) ones += int'(run_ring[k%64]);
        if (!gated || ones == lag + 1) sure++;
        else if (ones != 0) unsure++;
      end

      high = sure + unsure;
      foreach (pending[i]) begin
        int ones;
        ones = 0;
        for (int k = pending[i]; k <= at; k++) ones += int'(run_ring[k%64]);
        if (!gated || ones != 0) high++;
      end

      if (dut > high) return $sformatf("%s counted %0d, expected at most %0d", name, dut, high);
      if (dut < sure) return $sformatf("%s counted %0d, expected at least %0d", name, dut, sure);
      return "";
    endfunction
  endclass

endpackage
