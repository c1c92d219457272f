// =============================================================================
// gv_final_rules_formal.sv : proof harness of the trigger rule counts
// =============================================================================

module gv_final_rules_formal
  import gv_pkg::*;
#(
  parameter int unsigned WINDOW_MAX = 16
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

  // Accepts among the first length bits of a history
  function automatic logic [COUNT_W-1:0] ones_below(input logic [RULE_W_MAX-1:0] bits,
                                                    input int unsigned length);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int k = 0; k < WINDOW_MAX; k++) begin
      if ((k < length) && bits[k]) total = total + 1'b1;
    end
    return total;
  endfunction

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
  logic                     dec_valid;
  logic                     dec_accept;
  logic     [    TAG_W-1:0] dec_tag;
  logic                     rec_valid;
  dec_rec_t                 rec;
  logic     [EVT_NUM_W-1:0] rec_number;
  logic                     busy;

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

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge i_clk) begin
    if (first_r) assume (!i_rst_n);
    for (int r = 0; r < N_RULES; r++) begin
      assume ((rule_r[r].window >= 1) && (rule_r[r].window <= COUNT_W'(WINDOW_MAX)));
    end

    if (!first_r && i_rst_n) begin
      assert (u_dut.history_r == history_r);
      assert (u_dut.restart_r == restart_r);

      for (int r = 0; r < N_RULES; r++) begin
        // The running count at each event is the accepts among the last W - 1
        if (push && !restart) begin
          assert (u_dut.rule_count_r[r] == ones_below(history_r, rule_r[r].window - 1));
        end

        // No window of W events holds more than N accepts
        if (push && rule_r[r].enable) begin
          assert (32'(ones_below(restart ? '1 : history_r, rule_r[r].window - 1)) + 32'(accept) <=
                  32'(rule_r[r].max_accepts) || !accept);
        end

        // The count between events, one step at a time
        if (!restart_r && !u_dut.rule_shift_r && !u_dut.rule_step_r) begin
          assert (u_dut.rule_count_r[r] == ones_below(history_r, rule_r[r].window - 1));
        end
        if (!restart_r && (u_dut.rule_shift_r || u_dut.rule_step_r)) begin
          assert (u_dut.rule_count_r[r] == ones_below(history_r >> 1, rule_r[r].window - 1));
        end
        if (!restart_r && u_dut.rule_step_r) begin
          assert (u_dut.rule_enter_r == history_r[0]);
          assert (u_dut.rule_leave_r[r] == history_r[rule_r[r].window-1]);
        end
      end
      if (u_dut.rule_shift_r) assert (!u_dut.rule_step_r && (gap_r == GAP_W'(MARKER_SPACING - 1)));
      if (u_dut.rule_step_r) assert (gap_r == GAP_W'(MARKER_SPACING - 2));
    end
  end

endmodule
