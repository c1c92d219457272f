// =============================================================================
// tb_readout.sv : record FIFO and DAQ stream unit test
// =============================================================================

module tb_readout;
  import gv_pkg::*;

  // Lanes 12 to 15 carry flags only in the 12-lane input
  parameter int unsigned OBJ_LANES = 8;

  localparam bit DENSE = (OBJ_LANES == 12);
  localparam int unsigned PHASES = 9;
  localparam int unsigned RESET_LEN = 3;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned FIFO_RECORDS = 32;
  localparam int unsigned EMPTY_BOUND = 3;

  // Ready patterns
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS,
    READY_BLOCKED
  } ready_e;

  typedef struct {
    int     records;
    int     spacing_min;
    int     spacing_max;
    ready_e ready;
    int     ready_percent;
    int     stall_max;
    int     water_percent;
    int     clear_percent;
    int     reset_percent;
  } phase_t;

  typedef struct {
    logic [DAQ_W-1:0] data;
    bit               last;
    int               written;
  } beat_t;

  // ===========================================================================
  // Clock and unit under test
  // ===========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            rec_valid;
  decision_rec_t                   rec;
  logic          [  EVT_NUM_W-1:0] rec_number;
  logic          [DAQ_COUNT_W-1:0] water_high;
  logic          [DAQ_COUNT_W-1:0] water_low;
  logic                            cnt_clr;
  logic          [      DAQ_W-1:0] tdata;
  logic                            tvalid;
  logic                            tready;
  logic                            tlast;
  logic                            busy;
  logic          [DAQ_COUNT_W-1:0] held;
  logic          [      CNT_W-1:0] drops;

  initial clk = 1'b1;
  always #2 clk = ~clk;

  gv_readout u_readout (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_rec_valid (rec_valid),
    .i_rec       (rec),
    .i_rec_number(rec_number),
    .i_water_high(water_high),
    .i_water_low (water_low),
    .i_cnt_clr   (cnt_clr),
    .o_tdata     (tdata),
    .o_tvalid    (tvalid),
    .i_tready    (tready),
    .o_tlast     (tlast),
    .o_busy      (busy),
    .o_held      (held),
    .o_drops     (drops)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Beat layout of the decision record, written out field by field
  function automatic logic [DAQ_W-1:0] model_beat(input decision_rec_t r, input logic [31:0] number,
                                                  input int b);
    logic [DAQ_W-1:0] data;
    data = '0;
    if (b == 0) begin
      data[127:112] = r.tag;
      for (int l = 0; l < 8; l++) begin
        data[80+4*l+3] = r.lane_flags[l].skew;
        data[80+4*l+2] = r.lane_flags[l].tag;
        data[80+4*l+1] = r.lane_flags[l].crc;
        data[80+4*l]   = r.lane_flags[l].absent;
      end
      for (int k = 0; k < N_RULES; k++) data[76+k] = r.rule_veto[k];
      data[75]   = r.seq_err;
      data[74]   = r.bank;
      data[73]   = r.vetoed;
      data[72]   = r.accept;
      data[63:0] = r.raw;
    end else if (b == 1) begin
      data[63:0] = r.prescaled;
      for (int k = 0; k < 32; k++) begin
        data[64+k] = r.scores[0][(k<SCORE_W)?k : SCORE_W-1];
        data[96+k] = r.scores[1][(k<SCORE_W)?k : SCORE_W-1];
      end
    end else if (b == 2) begin
      for (int k = 0; k < 32; k++) begin
        data[k]    = r.scores[2][(k < SCORE_W) ? k : SCORE_W-1];
        data[32+k] = r.scores[3][(k < SCORE_W) ? k : SCORE_W-1];
      end
      data[95:64] = number;
    end else begin
      for (int i = 0; i < 4; i++) begin
        data[4*i+3] = r.lane_flags[8+i].skew;
        data[4*i+2] = r.lane_flags[8+i].tag;
        data[4*i+1] = r.lane_flags[8+i].crc;
        data[4*i]   = r.lane_flags[8+i].absent;
      end
      data[27:16] = r.vertex.z_pv;
      data[48:32] = r.vertex.peak;
      data[60:56] = r.vertex.assoc_count;
      for (int i = 0; i < 4; i++) begin
        data[64+4*i+3] = r.lane_flags[12+i].skew;
        data[64+4*i+2] = r.lane_flags[12+i].tag;
        data[64+4*i+1] = r.lane_flags[12+i].crc;
        data[64+4*i]   = r.lane_flags[12+i].absent;
      end
    end
    return data;
  endfunction

  beat_t beats[$];
  int    m_held;
  bit    m_busy;
  int    m_drops;

  task automatic model_reset();
    beats.delete();
    m_held  = 0;
    m_busy  = 1'b0;
    m_drops = 0;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  phase_t phases[PHASES];

  task automatic make_phases();
    // Ready always high at full rate
    phases[0] = '{2000, 8, 8, READY_ALWAYS, 100, 0, 0, 1, 0};
    // Random ready, half the time
    phases[1] = '{3000, 8, 12, READY_RANDOM, 50, 0, 2, 1, 0};
    // Long stalls
    phases[2] = '{3000, 8, 10, READY_STALLS, 100, 400, 2, 1, 0};
    // Ready low for thousands of events
    phases[3] = '{4000, 8, 8, READY_BLOCKED, 0, 0, 0, 0, 0};
    // Hysteresis: stalls with frequent DAQ_WATER changes
    phases[4] = '{3000, 8, 9, READY_STALLS, 90, 300, 30, 0, 0};
    // CNT_CLR against drops at every edge
    phases[5] = '{3000, 8, 8, READY_RANDOM, 8, 0, 1, 20, 0};
    // Resets under traffic, with stalls
    phases[6] = '{3000, 8, 12, READY_STALLS, 80, 200, 2, 2, 1};
    // Resets with a nearly blocked stream
    phases[7] = '{2000, 8, 8, READY_RANDOM, 20, 0, 2, 2, 1};
    // Random ready at a high rate
    phases[8] = '{3000, 8, 8, READY_RANDOM, 80, 0, 2, 1, 0};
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

  // Coverage
  int n_records;
  int n_beats;
  int n_drops;
  int n_full_leave;
  int n_clear_drop;
  int n_busy_rise;
  int n_busy_fall;
  int n_full;
  int n_empty_bound;
  int n_resets;
  int n_reset_mid;
  int n_first_record;
  int n_stall_hold;

  initial begin
    int               phase;
    int               done;
    int               next_record;
    int               stall_left;
    int               run_left;
    int               reset_left;
    int               after_reset;
    int               empty_due;
    logic [     31:0] number;
    bit               hold_last;
    logic [DAQ_W-1:0] data_last;
    bit               tlast_last;
    bit               busy_last;

    make_phases();
    model_reset();
    rst_n       = 1'b0;
    rec_valid   = 1'b0;
    rec         = '0;
    rec_number  = '0;
    water_high  = 6'd24;
    water_low   = 6'd8;
    cnt_clr     = 1'b0;
    tready      = 1'b0;
    phase       = 0;
    done        = 0;
    next_record = 10;
    stall_left  = 0;
    run_left    = 0;
    reset_left  = 4;
    after_reset = -1;
    empty_due   = -1;
    number      = '0;
    hold_last   = 1'b0;
    data_last   = '0;
    tlast_last  = 1'b0;
    busy_last   = 1'b0;

    // Inputs for edge n are placed at the falling edge before it, and the
    // outputs sampled at edge n are checked there too
    for (int n = 1; phase < PHASES || beats.size() > 0; n++) begin
      bit    in_reset;
      bit    take;
      bit    leave;
      bit    arrive;
      bit    drop;
      beat_t front;
      @(negedge clk);

      // State after the previous edge
      if (rst_n) begin
        if (held !== DAQ_COUNT_W'(m_held) || busy !== m_busy || drops !== CNT_W'(m_drops)) begin
          $fatal(1, "edge %0d: held/busy/drops expected %0d/%0b/%0d seen %0d/%0b/%0d", n - 1,
                 m_held, m_busy, m_drops, held, busy, drops);
        end
        if (m_busy && !busy_last) n_busy_rise++;
        if (!m_busy && busy_last) n_busy_fall++;
        busy_last = m_busy;
      end

      // Reset, a few clocks at random under traffic
      in_reset = 1'b0;
      if (reset_left > 0) begin
        in_reset = 1'b1;
        reset_left--;
      end else if (phase < PHASES && phases[phase].reset_percent > 0 && $urandom_range(
          0, 999
        ) < phases[phase].reset_percent) begin
        in_reset   = 1'b1;
        reset_left = RESET_LEN - 1;
        n_resets++;
        if (tvalid && !tlast) n_reset_mid++;
      end
      rst_n = !in_reset;

      // Ready
      if (phase >= PHASES) begin
        tready = 1'b1;
      end else begin
        case (phases[phase].ready)
          READY_ALWAYS:  tready = 1'b1;
          READY_RANDOM:  tready = ($urandom_range(0, 99) < phases[phase].ready_percent);
          READY_BLOCKED: tready = 1'b0;
          default: begin
            if (stall_left > 0) begin
              stall_left--;
              tready = 1'b0;
            end else if (run_left > 0) begin
              run_left--;
              tready = ($urandom_range(0, 99) < phases[phase].ready_percent);
            end else begin
              stall_left = $urandom_range(1, phases[phase].stall_max);
              run_left   = $urandom_range(1, 3 * phases[phase].stall_max);
              tready     = 1'b0;
            end
          end
        endcase
      end

      // Record, always at the first edge after a reset
      rec_valid = 1'b0;
      if (phase < PHASES && !in_reset && (n >= next_record || n == after_reset)) begin
        rec_valid = 1'b1;
        rec = decision_rec_t'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
        if (!DENSE) begin
          for (int l = 12; l < 16; l++) rec.lane_flags[l] = '0;
        end
        number = ($urandom_range(0, 9) == 0) ? $urandom : number + 1;
        rec_number = number;
        next_record = n + $urandom_range(phases[phase].spacing_min, phases[phase].spacing_max);
        if (n == after_reset) n_first_record++;
        done++;
        if (done == phases[phase].records) begin
          phase++;
          done = 0;
        end
      end
      if (in_reset) after_reset = n + reset_left + 1;

      // DAQ_WATER, any values, with LOW above HIGH now and then
      if (phase < PHASES && $urandom_range(0, 999) < 10 * phases[phase].water_percent) begin
        case ($urandom_range(
          0, 5
        ))
          0: water_high = 6'd0;
          1: water_high = 6'd32;
          2: water_high = 6'($urandom_range(33, 63));
          default: water_high = 6'($urandom_range(1, 31));
        endcase
        case ($urandom_range(
          0, 4
        ))
          0: water_low = 6'd0;
          1: water_low = water_high;
          2: water_low = 6'($urandom_range(0, 63));
          default: water_low = 6'($urandom_range(0, water_high));
        endcase
      end
      if (phase >= PHASES) begin
        water_high = 6'd24;
        water_low  = 6'd8;
      end

      // CNT_CLR, often on a drop
      cnt_clr = 1'b0;
      if (phase < PHASES && $urandom_range(0, 99) < phases[phase].clear_percent) cnt_clr = 1'b1;

      // Outputs sampled at this edge
      #1;
      if (!rst_n) begin
        if (tvalid !== 1'b0 || busy !== 1'b0) $fatal(1, "edge %0d: tvalid or busy in reset", n);
        model_reset();
        hold_last = 1'b0;
        empty_due = -1;
        continue;
      end
      if (!tvalid && (tdata !== '0 || tlast !== 1'b0)) begin
        $fatal(1, "edge %0d: tdata or tlast not zero while tvalid is low", n);
      end
      if (hold_last) begin
        if (tvalid !== 1'b1 || tdata !== data_last || tlast !== tlast_last) begin
          $fatal(1, "edge %0d: beat changed or withdrawn before tready", n);
        end
        n_stall_hold++;
      end
      if (tvalid) begin
        if (beats.size() == 0) $fatal(1, "edge %0d: a beat with no record held", n);
        front = beats[0];
        if (tdata !== front.data || tlast !== front.last) begin
          $fatal(1, "edge %0d: beat expected %h last %0b seen %h last %0b", n, front.data,
                 front.last, tdata, tlast);
        end
      end else if (beats.size() > 0 && beats[0].written + EMPTY_BOUND <= n) begin
        $fatal(1, "edge %0d: beat written at edge %0d not presented", n, beats[0].written);
      end
      if (empty_due == n) begin
        if (!tvalid) $fatal(1, "edge %0d: record into an empty FIFO not presented", n);
        n_empty_bound++;
        empty_due = -1;
      end

      // Model update at this edge
      take   = tvalid && tready;
      leave  = take && tlast;
      drop   = rec_valid && (m_held == FIFO_RECORDS);
      arrive = rec_valid && !drop;
      if (take) begin
        void'(beats.pop_front());
        n_beats++;
      end
      if (arrive) begin
        if (m_held == 0) empty_due = n + EMPTY_BOUND;
        for (int b = 0; b < REC_BEATS; b++) begin
          beat_t beat;
          beat.data    = model_beat(rec, rec_number, b);
          beat.last    = (b == REC_BEATS - 1);
          beat.written = n + b;
          beats.push_back(beat);
        end
        n_records++;
      end
      if (drop) n_drops++;
      if (drop && leave) n_full_leave++;
      if (drop && cnt_clr) n_clear_drop++;
      if (m_held == FIFO_RECORDS) n_full++;
      m_held = m_held + int'(arrive) - int'(leave);
      if (cnt_clr) m_drops = 0;
      else if (drop) m_drops++;
      if (m_held >= int'(water_high)) m_busy = 1'b1;
      else if (m_held <= int'(water_low)) m_busy = 1'b0;
      hold_last  = tvalid && !tready;
      data_last  = tdata;
      tlast_last = tlast;
    end

    if (n_drops == 0 || n_full_leave == 0 || n_clear_drop == 0 || n_busy_rise < 10 ||
        n_busy_fall < 10 || n_empty_bound == 0 || n_reset_mid == 0 || n_first_record < 3 ||
        n_stall_hold == 0 || n_resets < 3) begin
      $fatal(
        1,
        "coverage hole: drops %0d full+leave %0d clear+drop %0d busy %0d/%0d empty %0d reset mid %0d first %0d hold %0d resets %0d",
        n_drops, n_full_leave, n_clear_drop, n_busy_rise, n_busy_fall, n_empty_bound, n_reset_mid,
        n_first_record, n_stall_hold, n_resets);
    end
    $display("%0d records, %0d beats, %0d drops, %0d resets (%0d in a record)", n_records, n_beats,
             n_drops, n_resets, n_reset_mid);
    $display("busy rises %0d, falls %0d, full and leave %0d, clear and drop %0d", n_busy_rise,
             n_busy_fall, n_full_leave, n_clear_drop);
    $display("empty-FIFO bound met %0d times, records at the first edge after reset %0d",
             n_empty_bound, n_first_record);
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
