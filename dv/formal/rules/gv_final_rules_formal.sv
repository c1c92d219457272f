// =============================================================================
// gv_final_rules_formal.sv : proof harness of the trigger rule counts
// =============================================================================

module gv_final_rules_formal
  import gv_pkg::*;
#(
  parameter int unsigned WINDOW_MAX = RULE_W_MAX
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_event,
  input logic i_run_first
);

  localparam int unsigned GAP_W = $clog2(MARKER_SPACING);
  rule_t [N_RULES-1:0] rule_r;

  localparam int unsigned COUNT_W = $bits(rule_r[0].window);

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  // The rules are run constants, held here for the whole trace with every
  // window from 1 to WINDOW_MAX. Events are at least eight clocks apart.
  logic      [GAP_W-1:0] gap_r;
  logic                  push;
  evt_info_t             info;

  always_ff @(posedge i_clk) begin
    rule_r <= rule_r;
  end

  assign push = i_event && (gap_r == '0) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else begin
      gap_r <= push ? GAP_W'(MARKER_SPACING - 1) : (gap_r != '0) ? gap_r - 1'b1 : gap_r;
    end
  end

  always_comb begin
    info           = '0;
    info.valid     = push;
    info.run_first = i_run_first;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  // The candidate of each event is cut to a free value in the proof script,
  // so the rules are proved for any run of candidates.
  logic                          dec_valid;
  logic                          dec_accept;
  logic          [    TAG_W-1:0] dec_tag;
  logic                          rec_valid;
  decision_rec_t                 rec;
  logic          [EVT_NUM_W-1:0] rec_number;
  logic                          busy;

  gv_final u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_latency    (LATENCY_W'(NATURAL_LATENCY)),
    .i_veto_mask  ('0),
    .i_accept_mask('0),
    .i_rule       (rule_r),
    .i_prescale   ('0),
    .i_open       (1'b0),
    .i_info       (info),
    .i_scores     ('0),
    .i_raw        ('0),
    .o_dec_valid  (dec_valid),
    .o_dec_accept (dec_accept),
    .o_dec_tag    (dec_tag),
    .o_rec_valid  (rec_valid),
    .o_rec        (rec),
    .o_rec_number (rec_number),
    .o_busy       (busy)
  );

  // ===========================================================================
  // Reference history
  // ===========================================================================

  // Bit k is the accept of the event k + 1 before the next one. A run starts,
  // and reset leaves, a history of accepts.
  logic [RULE_W_MAX-1:0] history_r;
  logic                  restart_r;
  logic                  restart;
  logic                  accept;

  assign restart = i_run_first || restart_r;
  assign accept  = u_dut.accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '1;
      restart_r <= 1'b1;
    end else if (push) begin
      history_r <= {restart ? {(RULE_W_MAX - 1) {1'b1}} : history_r[RULE_W_MAX-2:0], accept};
      restart_r <= 1'b0;
    end
  end

  // Entry k is the number of accepts among the first k bits of the history.
  // It is kept as a register that shifts with the history and is tied to the
  // history bit by bit below, because the induction cannot finish when it
  // has to match two long chains of additions offset by one bit.
  logic [RULE_W_MAX:0][COUNT_W-1:0] below_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= RULE_W_MAX; k++) below_r[k] <= COUNT_W'(k);
    end else if (push) begin
      below_r[0] <= '0;
      for (int k = 1; k <= RULE_W_MAX; k++) begin
        below_r[k] <= COUNT_W'(accept) + (restart ? COUNT_W'(k - 1) : below_r[k-1]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [N_RULES-1:0][COUNT_W-1:0] window_count;
  logic [N_RULES-1:0][COUNT_W-1:0] shifted_count;

  always_comb begin
    for (int r = 0; r < N_RULES; r++) begin
      window_count[r]  = below_r[rule_r[r].window-1'b1];
      shifted_count[r] = below_r[rule_r[r].window] - COUNT_W'(history_r[0]);
    end
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    for (int r = 0; r < N_RULES; r++) begin
      assume ((rule_r[r].window >= 1) && (rule_r[r].window <= COUNT_W'(WINDOW_MAX)));
    end

    if (!first_r && i_rst_n) begin
      assert (u_dut.history_r == history_r);
      assert (u_dut.restart_r == restart_r);

      // The reference counts are those of the history
      assert (below_r[0] == '0);
      for (int k = 0; k < RULE_W_MAX; k++) begin
        assert (below_r[k+1] == below_r[k] + COUNT_W'(history_r[k]));
      end

      for (int r = 0; r < N_RULES; r++) begin
        // The running count at each event is the accepts among the last W - 1
        if (push && !restart) begin
          assert (u_dut.rule_count_r[r] == window_count[r]);
        end

        // No window of W events holds more than N accepts
        if (push && rule_r[r].enable && accept) begin
          assert (32'(restart ? rule_r[r].window - 1'b1 : window_count[r]) + 1 <=
                  32'(rule_r[r].max_accepts));
        end

        // The count between events, one step at a time. Until the step the
        // count is that of the history before its newest bit.
        if (!restart_r && !u_dut.rule_shift_r && !u_dut.rule_step_r) begin
          assert (u_dut.rule_count_r[r] == window_count[r]);
        end
        if (!restart_r && (u_dut.rule_shift_r || u_dut.rule_step_r)) begin
          assert (u_dut.rule_count_r[r] == shifted_count[r]);
        end
        if (!restart_r && u_dut.rule_step_r) begin
          assert (u_dut.rule_leave_r[r] == history_r[rule_r[r].window-1'b1]);
        end
      end
      if (!restart_r && u_dut.rule_step_r) assert (u_dut.rule_enter_r == history_r[0]);
      if (u_dut.rule_shift_r) assert (!u_dut.rule_step_r && (gap_r == GAP_W'(MARKER_SPACING - 1)));
      if (u_dut.rule_step_r) assert (gap_r == GAP_W'(MARKER_SPACING - 2));
    end
  end

endmodule
