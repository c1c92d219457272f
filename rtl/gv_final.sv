// =============================================================================
// gv_final.sv : prescales, vetoes, record and latency line
// =============================================================================

module gv_final
  import gv_pkg::*;
(
  input  logic                                                  i_clk,
  input  logic                                                  i_rst_n,
  input  logic      [LATENCY_W-1:0]                             i_latency,
  input  logic      [   N_TRIG-1:0]                             i_veto_mask,
  input  logic      [   N_TRIG-1:0]                             i_accept_mask,
  // Trigger rules are not implemented yet, so every rule flag is zero
  /* verilator lint_off UNUSEDSIGNAL */
  input  rule_t     [  N_RULES-1:0]                             i_rule,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [          1:0][N_TRIG-1:0][PRESCALE_W-1:0] i_prescale,
  input  logic                                                  i_open,
  input  evt_info_t                                             i_info,
  input  scores_t                                               i_scores,
  input  logic      [   N_TRIG-1:0]                             i_raw,
  output logic                                                  o_dec_valid,
  output logic                                                  o_dec_accept,
  output logic      [    TAG_W-1:0]                             o_dec_tag,
  output logic                                                  o_rec_valid,
  output dec_rec_t                                              o_rec,
  output logic      [EVT_NUM_W-1:0]                             o_rec_number,
  output logic                                                  o_busy
);

  // Decisions held between the record and the port at the largest LATENCY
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
  logic [N_TRIG-1:0][PRESCALE_W-1:0] fire_pos_r;
  logic [N_TRIG-1:0][PRESCALE_W-1:0] fire_pos_nxt;
  logic [N_TRIG-1:0]                 prescaled;

  assign count_clear = i_info.run_first || (i_info.bank != last_bank_r);

  for (genvar i = 0; i < N_TRIG; i++) begin : g_prescale
    logic [PRESCALE_W-1:0] scale;
    logic [PRESCALE_W-1:0] fire_pos;
    logic                  enabled;
    logic                  reached;

    assign scale = i_prescale[i_info.bank][i];
    assign fire_pos = count_clear ? PRESCALE_W'(1) : fire_pos_r[i];
    assign enabled = (scale != '0);
    assign reached = enabled && (fire_pos >= scale);

    assign prescaled[i] = i_raw[i] && reached;

    always_comb begin
      fire_pos_nxt[i] = fire_pos;
      if (i_raw[i] && enabled) begin
        fire_pos_nxt[i] = reached ? PRESCALE_W'(1) : fire_pos + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_bank_r <= 1'b0;
      fire_pos_r  <= {N_TRIG{PRESCALE_W'(1)}};
    end else if (i_info.valid) begin
      last_bank_r <= i_info.bank;
      fire_pos_r  <= fire_pos_nxt;
    end
  end

  // ===========================================================================
  // Vetoes, accept mask and record
  // ===========================================================================

  logic     vetoed;
  logic     accept;
  dec_rec_t rec_nxt;

  assign vetoed = (i_raw & i_veto_mask) != '0;
  assign accept = ((prescaled & i_accept_mask) != '0) && !vetoed;

  always_comb begin
    rec_nxt            = '0;
    rec_nxt.tag        = i_info.tag;
    rec_nxt.lane_flags = i_info.lane_flags;
    rec_nxt.seq_err    = i_info.seq_err;
    rec_nxt.bank       = i_info.bank;
    rec_nxt.vetoed     = vetoed;
    rec_nxt.accept     = accept;
    rec_nxt.raw        = i_raw;
    rec_nxt.prescaled  = prescaled;
    rec_nxt.scores     = i_scores;
  end

  logic                     rec_valid_r;
  dec_rec_t                 rec_r;
  logic     [EVT_NUM_W-1:0] rec_number_r;
  logic     [EVT_NUM_W-1:0] rec_count_r;

  // Every event opened since reset reaches this stage once and in order, so the
  // record count is the event number
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r  <= 1'b0;
      rec_number_r <= '0;
      rec_count_r  <= '0;
    end else begin
      rec_valid_r <= i_info.valid;
      if (i_info.valid) begin
        rec_number_r <= rec_count_r;
        rec_count_r  <= rec_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_info.valid) rec_r <= rec_nxt;
  end

  assign o_rec_valid  = rec_valid_r;
  assign o_rec        = rec_r;
  assign o_rec_number = rec_number_r;

  // ===========================================================================
  // Latency line
  // ===========================================================================

  // Each decision waits with its due time on a free-running clock count. The
  // wait never reaches the count's wrap, so an equality compare is enough.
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
  logic             dec_valid_r;
  logic             dec_accept_r;
  logic [TAG_W-1:0] dec_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r  <= 1'b0;
      dec_accept_r <= 1'b0;
      dec_tag_r    <= '0;
    end else begin
      dec_valid_r  <= line_pop;
      dec_accept_r <= line_pop && line_accept_r[line_rd_r];
      dec_tag_r    <= line_pop ? line_tag_r[line_rd_r] : '0;
    end
  end

  // A decision due at the first reset edge belongs to a discarded event
  assign o_dec_valid  = dec_valid_r && i_rst_n;
  assign o_dec_accept = dec_accept_r && i_rst_n;
  assign o_dec_tag    = i_rst_n ? dec_tag_r : '0;

  // ===========================================================================
  // Busy
  // ===========================================================================

  // Busy covers the open edge straight from i_open, then runs to the decision
  // edge of the newest open event. It does not count records, so an event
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

  assign o_busy = i_open || busy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LATENCY_W-1:0] line_wait;
  logic [LATENCY_W-1:0] line_tail_due;
  logic [ LINE_PTR_W:0] records_open_r;

  assign line_wait     = line_due_r[line_rd_r] - now_r;
  assign line_tail_due = line_due_r[line_wr_r-1'b1];

  // Records not yet decided, counted apart from the line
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

  a_latency_const :
  assert property (o_busy && $past(o_busy) |-> $stable(i_latency));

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
  assert property (!o_busy |-> (records_open_r == '0) && !o_rec_valid);

  a_dec_spacing :
  assert property (o_dec_valid |=> !o_dec_valid [* (MARKER_SPACING - 1)]);

  a_dec_zero :
  assert property (!o_dec_valid |-> !o_dec_accept && (o_dec_tag == '0));

  a_info_known :
  assert property (!$isunknown({o_dec_valid, o_rec_valid, o_busy}));
`endif

endmodule
