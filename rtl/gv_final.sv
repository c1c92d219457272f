// =============================================================================
// gv_final.sv : prescales, vetoes, trigger rules and latency line
// =============================================================================

module gv_final
  import gv_pkg::*;
(
  input  logic                                                      i_clk,
  input  logic                                                      i_rst_n,
  input  logic          [LATENCY_W-1:0]                             i_latency,
  input  logic          [   N_TRIG-1:0]                             i_veto_mask,
  input  logic          [   N_TRIG-1:0]                             i_accept_mask,
  input  rule_t         [  N_RULES-1:0]                             i_rule,
  input  logic          [          1:0][N_TRIG-1:0][PRESCALE_W-1:0] i_prescale,
  input  logic                                                      i_open,
  input  evt_info_t                                                 i_info,
  input  scores_t                                                   i_scores,
  input  logic          [   N_TRIG-1:0]                             i_raw,
  output logic                                                      o_dec_valid,
  output logic                                                      o_dec_accept,
  output logic          [    TAG_W-1:0]                             o_dec_tag,
  output logic                                                      o_done,
  output logic                                                      o_accepted,
  output logic                                                      o_rec_valid,
  output decision_rec_t                                             o_rec,
  output logic          [EVT_NUM_W-1:0]                             o_rec_number,
  output logic                                                      o_busy
);

  // Line depth at largest LATENCY
  localparam int unsigned LINE_HOLD =
      (LATENCY_MAX - FINAL_AT + MARKER_SPACING - 1) / MARKER_SPACING + 1;
  localparam int unsigned LINE_PTR_W = $clog2(LINE_HOLD);
  localparam int unsigned LINE_DEPTH = 1 << LINE_PTR_W;

  // ===========================================================================
  // Prescales
  // ===========================================================================

  // Each counter holds C + 1, the position of the next fire since the last
  // pass, so the pass test is one compare against P with no decrement ahead
  // of it.
  logic                              last_bank_r;
  logic                              count_clear;
  logic [N_TRIG-1:0][PRESCALE_W-1:0] fire_position_r;
  logic [N_TRIG-1:0][PRESCALE_W-1:0] fire_position_nxt;
  logic [N_TRIG-1:0]                 prescaled;

  assign count_clear = i_info.run_first || (i_info.bank != last_bank_r);

  for (genvar i = 0; i < N_TRIG; i++) begin : g_prescale
    logic [PRESCALE_W-1:0] scale;
    logic [PRESCALE_W-1:0] fire_position;
    logic                  enabled;
    logic                  reached;

    assign scale = i_prescale[i_info.bank][i];
    assign fire_position = count_clear ? PRESCALE_W'(1) : fire_position_r[i];
    assign enabled = (scale != '0);
    assign reached = enabled && (fire_position >= scale);

    assign prescaled[i] = i_raw[i] && reached;

    always_comb begin
      fire_position_nxt[i] = fire_position;
      if (i_raw[i] && enabled) begin
        fire_position_nxt[i] = reached ? PRESCALE_W'(1) : fire_position + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_bank_r <= 1'b0;
      fire_position_r <= {N_TRIG{PRESCALE_W'(1)}};
    end else if (i_info.valid) begin
      last_bank_r <= i_info.bank;
      fire_position_r <= fire_position_nxt;
    end
  end

  // ===========================================================================
  // Vetoes, accept mask and trigger rules
  // ===========================================================================

  localparam int unsigned RULE_COUNT_W = $bits(i_rule[0].window);
  localparam int unsigned HISTORY_INDEX_W = $clog2(RULE_W_MAX);

  logic                                    vetoed;
  logic                                    candidate;
  logic                                    restart;
  logic                                    restart_r;
  logic [   N_RULES-1:0]                   rule_stop;
  logic [   N_RULES-1:0]                   rule_veto;
  logic                                    accept;
  logic [RULE_W_MAX-1:0]                   history_r;
  logic [   N_RULES-1:0][RULE_COUNT_W-1:0] rule_count_r;
  logic [   N_RULES-1:0][RULE_COUNT_W-1:0] rule_full;
  logic [   N_RULES-1:0]                   rule_leave_r;
  logic                                    rule_enter_r;
  logic                                    rule_shift_r;
  logic                                    rule_step_r;

  assign vetoed    = (i_raw & i_veto_mask) != '0;
  assign candidate = ((prescaled & i_accept_mask) != '0) && !vetoed;

  // The first event after reset sees a full history, as the first event of a
  // run does.
  assign restart   = i_info.run_first || restart_r;

  // Accepts among the previous W - 1 events. A full history holds W - 1, so
  // at a restart the stop test reduces to W > N.
  for (genvar r = 0; r < N_RULES; r++) begin : g_rule
    assign rule_full[r] = i_rule[r].window - 1'b1;
    assign rule_stop[r] = restart ? (i_rule[r].window > i_rule[r].max_accepts) :
        (rule_count_r[r] >= i_rule[r].max_accepts);
    assign rule_veto[r] = i_rule[r].enable && candidate && rule_stop[r];
  end

  assign accept = candidate && (rule_veto == '0);

  // History bit k is the accept of the event k + 1 before the next one. The
  // counts follow the shift over two clocks, the entering and leaving bits
  // first and then their difference. Events are 8 clocks apart, so the count
  // settles long before the next decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r    <= 1'b1;
      history_r    <= '1;
      rule_count_r <= '0;
      rule_shift_r <= 1'b0;
      rule_step_r  <= 1'b0;
    end else begin
      rule_shift_r <= i_info.valid;
      rule_step_r  <= rule_shift_r;
      if (i_info.valid) begin
        restart_r <= 1'b0;
        history_r <= {restart ? {(RULE_W_MAX - 1) {1'b1}} : history_r[RULE_W_MAX-2:0], accept};
        if (restart) rule_count_r <= rule_full;
      end else if (rule_step_r) begin
        for (int r = 0; r < N_RULES; r++) begin
          rule_count_r[r] <= rule_count_r[r] + RULE_COUNT_W'(rule_enter_r) -
              RULE_COUNT_W'(rule_leave_r[r]);
        end
      end
    end
  end

  // The bit that leaves rule r's window is W - 1 back after the shift. Both
  // bits are reset, because the counts read them under the reset step strobe.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rule_enter_r <= 1'b0;
      rule_leave_r <= '0;
    end else if (rule_shift_r) begin
      rule_enter_r <= history_r[0];
      for (int r = 0; r < N_RULES; r++) begin
        rule_leave_r[r] <= history_r[rule_full[r][HISTORY_INDEX_W-1:0]];
      end
    end
  end

  // ===========================================================================
  // Record
  // ===========================================================================

  decision_rec_t record_nxt;

  always_comb begin
    record_nxt            = '0;
    record_nxt.tag        = i_info.tag;
    record_nxt.lane_flags = i_info.lane_flags;
    record_nxt.vertex     = i_info.vertex;
    record_nxt.rule_veto  = rule_veto;
    record_nxt.seq_err    = i_info.seq_err;
    record_nxt.bank       = i_info.bank;
    record_nxt.vetoed     = vetoed;
    record_nxt.accept     = accept;
    record_nxt.raw        = i_raw;
    record_nxt.prescaled  = prescaled;
    record_nxt.scores     = i_scores;
  end

  logic                          record_valid_r;
  decision_rec_t                 record_r;
  logic          [EVT_NUM_W-1:0] record_number_r;
  logic          [EVT_NUM_W-1:0] record_count_r;

  // Record count as event number
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r  <= 1'b0;
      record_number_r <= '0;
      record_count_r  <= '0;
    end else begin
      record_valid_r <= i_info.valid;
      if (i_info.valid) begin
        record_number_r <= record_count_r;
        record_count_r  <= record_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_info.valid) record_r <= record_nxt;
  end

  assign o_rec_valid  = record_valid_r;
  assign o_rec        = record_r;
  assign o_rec_number = record_number_r;

  // ===========================================================================
  // Latency line
  // ===========================================================================

  // Due times on a free-running count. The wait never reaches the count's
  // wrap, so an equality compare is enough.
  logic [LATENCY_W-1:0] now_r;
  logic [LATENCY_W-1:0] push_due;

  assign push_due = now_r + (i_latency - LATENCY_W'(FINAL_AT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  logic [LINE_DEPTH-1:0][LATENCY_W-1:0] line_due_r;
  logic [LINE_DEPTH-1:0]                line_accept_r;
  logic [LINE_DEPTH-1:0][    TAG_W-1:0] line_tag_r;
  logic [LINE_PTR_W-1:0]                line_wr_r;
  logic [LINE_PTR_W-1:0]                line_rd_r;
  logic [  LINE_PTR_W:0]                line_count_r;
  logic                                 line_push;
  logic                                 line_pop;

  assign line_push = i_info.valid;
  assign line_pop  = (line_count_r != '0) && (line_due_r[line_rd_r] == now_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_wr_r    <= '0;
      line_rd_r    <= '0;
      line_count_r <= '0;
    end else begin
      if (line_push) line_wr_r <= line_wr_r + 1'b1;
      if (line_pop) line_rd_r <= line_rd_r + 1'b1;
      line_count_r <= line_count_r + (LINE_PTR_W + 1)'(line_push) - (LINE_PTR_W + 1)'(line_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_push) begin
      line_due_r[line_wr_r]    <= push_due;
      line_accept_r[line_wr_r] <= accept;
      line_tag_r[line_wr_r]    <= i_info.tag;
    end
  end

  // Decision port
  logic             decision_valid_r;
  logic             decision_accept_r;
  logic [TAG_W-1:0] decision_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_valid_r  <= 1'b0;
      decision_accept_r <= 1'b0;
      decision_tag_r    <= '0;
    end else begin
      decision_valid_r  <= line_pop;
      decision_accept_r <= line_pop && line_accept_r[line_rd_r];
      decision_tag_r    <= line_pop ? line_tag_r[line_rd_r] : '0;
    end
  end

  // A decision due at the first reset edge belongs to a discarded event. The
  // other units take the registers without the reset gate, so that no reset
  // path leaves this unit towards them.
  assign o_dec_valid  = decision_valid_r && i_rst_n;
  assign o_dec_accept = decision_accept_r && i_rst_n;
  assign o_dec_tag    = i_rst_n ? decision_tag_r : '0;
  assign o_done       = decision_valid_r;
  assign o_accepted   = decision_accept_r;

  // ===========================================================================
  // Busy
  // ===========================================================================

  // Busy until the newest decision. The register block adds the open edge
  // itself from the open strobe. Busy does not count records, so an event
  // lost upstream can never hold it high.
  logic                 busy_r;
  logic [LATENCY_W-1:0] busy_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      busy_end_r <= '0;
    end else if (i_open) begin
      busy_r     <= 1'b1;
      busy_end_r <= now_r + i_latency - 1'b1;
    end else if (busy_r && (now_r == busy_end_r)) begin
      busy_r <= 1'b0;
    end
  end

  assign o_busy = busy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LATENCY_W-1:0] line_wait;
  logic [LATENCY_W-1:0] line_tail_due;
  logic [ LINE_PTR_W:0] records_open_r;

  assign line_wait     = line_due_r[line_rd_r] - now_r;
  assign line_tail_due = line_due_r[line_wr_r-1'b1];

  // Records awaiting their decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      records_open_r <= '0;
    end else begin
      records_open_r <= records_open_r + (LINE_PTR_W + 1)'(o_rec_valid) -
          (LINE_PTR_W + 1)'(o_dec_valid);
    end
  end

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_latency_range :
  assert property (i_info.valid |-> (i_latency >= LATENCY_W'(NATURAL_LATENCY)));

  logic in_flight;

  assign in_flight = i_open || busy_r;

  a_latency_const :
  assert property (in_flight && $past(in_flight) |-> $stable(i_latency));

  a_line_overflow :
  assert property (line_push && !line_pop |-> (line_count_r < (LINE_PTR_W + 1)'(LINE_DEPTH)));

  a_line_underflow :
  assert property (line_pop |-> (line_count_r != '0));

  // The head is never past due, which would hold it for a full wrap
  a_line_due :
  assert property ((line_count_r != '0) |-> (line_wait <= (i_latency - LATENCY_W'(FINAL_AT))));

  a_line_order :
  assert property (line_push && (line_count_r != '0) |->
    ((push_due - line_tail_due) >= LATENCY_W'(MARKER_SPACING)));

  a_one_decision :
  assert property (o_dec_valid |-> (records_open_r != '0));

  a_none_left :
  assert property (!in_flight |-> (records_open_r == '0) && !o_rec_valid);

  a_decision_spacing :
  assert property (o_dec_valid |=> !o_dec_valid [* (MARKER_SPACING - 1)]);

  a_decision_zero :
  assert property (!o_dec_valid |-> !o_dec_accept && (o_dec_tag == '0));

  a_info_known :
  assert property (!$isunknown({o_dec_valid, o_rec_valid, o_busy}));

  // Rule checks against direct counts
  function automatic int unsigned window_count(input logic [RULE_W_MAX-1:0] bits,
                                               input int unsigned length);
    int unsigned total;
    total = 0;
    for (int k = 0; k < RULE_W_MAX; k++) begin
      if (k < length && bits[k]) total++;
    end
    return total;
  endfunction

  logic [RULE_W_MAX-1:0] run_history_r;
  logic [RULE_W_MAX-1:0] run_history;

  assign run_history = restart ? '0 : run_history_r;

  always_ff @(posedge i_clk) begin
    if (i_info.valid) run_history_r <= {run_history[RULE_W_MAX-2:0], accept};
  end

  // Run events so far. Events before a run count as accepts, as they do in
  // the history loaded at a restart.
  int unsigned run_events_r;
  int unsigned run_events;

  assign run_events = restart ? 0 : run_events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_events_r <= 0;
    end else if (i_info.valid) begin
      run_events_r <= (run_events < RULE_W_MAX) ? run_events + 1 : run_events;
    end
  end

  a_rule_settled :
  assert property (i_info.valid |-> !rule_shift_r && !rule_step_r);

  for (genvar r = 0; r < N_RULES; r++) begin : g_rule_check
    int unsigned window;
    int unsigned in_window;
    int unsigned before_run;
    int unsigned held;
    logic        full;

    assign window = int'(i_rule[r].window);
    assign in_window = window_count(run_history, window - 1) + int'(accept);

    // Accepts in the last W - 1
    assign before_run = (window > run_events + 1) ? window - 1 - run_events : 0;
    assign held = window_count(run_history, window - 1) + before_run;
    assign full = (window >= 1) && (held >= int'(i_rule[r].max_accepts));

    a_rule_legal :
    assert property (i_info.valid && i_rule[r].enable |-> (window >= 1) && (window <= RULE_W_MAX));

    a_rule_count :
    assert property (i_info.valid && !restart && (window >= 1) && (window <= RULE_W_MAX) |->
      (int'(rule_count_r[r]) == window_count(
      history_r, window - 1
    )));

    a_rule_window :
    assert property (i_info.valid && i_rule[r].enable |->
      (in_window <= int'(i_rule[r].max_accepts)));

    a_rule_flag :
    assert property (i_info.valid |-> rule_veto[r] == (i_rule[r].enable && candidate && full));
  end
`endif

endmodule
