// =============================================================================
// gv_swap_formal.sv : proof harness of the model swap
// =============================================================================

module gv_swap_formal
  import gv_pkg::*;
(
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_marker,
  input logic [TAG_W-1:0] i_tag,
  input logic             i_decision,
  input logic             i_ctrl_write,
  input logic             i_run_value,
  input logic             i_bank_write,
  input logic             i_bank_value,
  input logic             i_arm,
  input logic             i_cancel,
  input logic [TAG_W-1:0] i_arm_tag
);

  localparam int unsigned FLIGHT_MAX = (LATENCY_MAX + MARKER_SPACING - 1) / MARKER_SPACING;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_MAX + 1);
  localparam int unsigned GAP_W = $clog2(MARKER_SPACING);
  localparam logic [TAG_W-1:0] HALF_RANGE = TAG_W'(1) << (TAG_W - 1);

  function automatic logic at_or_after(input logic [TAG_W-1:0] tag, input logic [TAG_W-1:0] base);
    return TAG_W'(tag - base) < HALF_RANGE;
  endfunction

  function automatic logic ahead(input logic [TAG_W-1:0] tag, input logic [TAG_W-1:0] base);
    return (tag != base) && (TAG_W'(tag - base) < HALF_RANGE);
  endfunction

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // ===========================================================================
  // Registers and markers around the unit
  // ===========================================================================

  // One APB transfer completes at a time: a CTRL write, a BANK_SEL write or a
  // SWAP_CTRL write
  logic             run_en_r;
  logic             run_stop;
  logic             bank_sel_r;
  logic             commit;
  logic             marker_open;
  logic [GAP_W-1:0] gap_r;
  logic             run_first_r;
  logic [TAG_W-1:0] last_tag_r;
  logic             open_r;
  logic [TAG_W-1:0] open_tag_r;
  logic             open_seq_ok_r;
  logic             bank_write;

  assign run_stop    = i_ctrl_write && run_en_r && !i_run_value;
  assign marker_open = i_marker && run_en_r && (gap_r == '0) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_en_r      <= 1'b0;
      bank_sel_r    <= 1'b0;
      gap_r         <= '0;
      run_first_r   <= 1'b1;
      last_tag_r    <= '0;
      open_r        <= 1'b0;
      open_tag_r    <= '0;
      open_seq_ok_r <= 1'b0;
    end else begin
      if (i_ctrl_write) run_en_r <= i_run_value;
      if (commit) begin
        bank_sel_r <= !bank_sel_r;
      end else if (bank_write) begin
        bank_sel_r <= i_bank_value;
      end
      gap_r <= marker_open ? GAP_W'(MARKER_SPACING - 1) : (gap_r != '0) ? gap_r - 1'b1 : gap_r;
      if (!run_en_r) begin
        run_first_r <= 1'b1;
      end else if (marker_open) begin
        run_first_r <= 1'b0;
      end
      if (marker_open) last_tag_r <= i_tag;
      open_r        <= marker_open;
      open_tag_r    <= marker_open ? i_tag : '0;
      open_seq_ok_r <= marker_open && (run_first_r || (i_tag == TAG_W'(last_tag_r + 1'b1)));
    end
  end

  // ===========================================================================
  // Events in flight
  // ===========================================================================

  // Banks of the events in flight, oldest in place 0. Decisions leave in
  // marker order, never at their own marker edge.
  logic [FLIGHT_MAX-1:0] flight_bank_r;
  logic [  FLIGHT_W-1:0] flight_r;
  logic                  decision;
  logic                  evt_bank;
  logic                  bank_expect;
  logic                  window_busy;

  assign decision = i_decision && (flight_r != '0) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_r + FLIGHT_W'(marker_open) - FLIGHT_W'(decision);
      if (decision) flight_bank_r <= flight_bank_r >> 1;
      if (marker_open) flight_bank_r[flight_r-FLIGHT_W'(decision)] <= bank_expect;
    end
  end

  always_comb begin
    window_busy = 1'b0;
    for (int k = 0; k < FLIGHT_MAX; k++) begin
      if ((FLIGHT_W'(k) < flight_r) && (flight_bank_r[k] != bank_sel_r)) window_busy = 1'b1;
    end
  end

  // BANK_SEL is a run constant
  assign bank_write = i_bank_write && !run_en_r && (flight_r == '0);

  // ===========================================================================
  // Unit
  // ===========================================================================

  swap_cmd_t   cmd;
  logic        refuse;
  swap_state_t state;

  assign cmd.arm    = i_arm && i_rst_n;
  assign cmd.cancel = i_cancel && i_rst_n;
  assign cmd.tag    = i_arm_tag;

  gv_swap u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_bank_sel  (bank_sel_r),
    .i_run_en    (run_en_r),
    .i_run_stop  (run_stop),
    .i_evt_marker(i_marker && i_rst_n),
    .i_evt_tag   (i_tag),
    .i_open_ready(gap_r == '0),
    .i_tag_next  (TAG_W'(last_tag_r + 1'b1)),
    .i_run_first (run_first_r),
    .o_evt_bank  (evt_bank),
    .i_open      (open_r),
    .i_open_tag  (open_tag_r),
    .i_dec_valid (decision),
    .i_cmd       (cmd),
    .o_refuse    (refuse),
    .o_commit    (commit),
    .o_state     (state)
  );

  // ===========================================================================
  // Swap rules
  // ===========================================================================

  logic                   armed_r;
  logic       [TAG_W-1:0] armed_tag_r;
  logic                   seen_r;
  logic       [TAG_W-1:0] newest_r;
  logic                   prev_after_r;
  logic                   arm_taken;
  logic                   cancel_taken;
  logic                   commit_due;
  swap_code_e             code;

  // Refusal code in the order of priority of the rules, from registered state
  // only. A marker at the command's edge is not yet seen, and an arm taken at
  // that edge already applies to it.
  always_comb begin
    code = SWAP_OK;
    if (cmd.arm && cmd.cancel) begin
      code = SWAP_BAD_CMD;
    end else if (cmd.arm) begin
      if (!run_en_r || !seen_r) begin
        code = SWAP_NO_MARKER;
      end else if (armed_r || window_busy) begin
        code = SWAP_BUSY;
      end else if (!ahead(cmd.tag, newest_r)) begin
        code = SWAP_NOT_AHEAD;
      end
    end else if (cmd.cancel && (!armed_r || commit_due)) begin
      code = SWAP_NOT_ARMED;
    end
  end

  // The second of two in-sequence events of the run at or after the armed tag
  assign commit_due = armed_r && open_r && open_seq_ok_r && prev_after_r && at_or_after(
    open_tag_r, armed_tag_r
  );
  assign arm_taken = cmd.arm && !refuse;
  assign cancel_taken = cmd.cancel && !refuse;

  // Bank of each event from its own tag, given by the unit one edge later
  assign bank_expect = bank_sel_r ^ (armed_r ? at_or_after(
    i_tag, armed_tag_r
  ) : arm_taken && at_or_after(
    i_tag, cmd.tag
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r      <= 1'b0;
      armed_tag_r  <= '0;
      seen_r       <= 1'b0;
      newest_r     <= '0;
      prev_after_r <= 1'b0;
    end else begin
      if (arm_taken) begin
        armed_r     <= 1'b1;
        armed_tag_r <= cmd.tag;
      end else if (commit || cancel_taken || run_stop) begin
        armed_r <= 1'b0;
      end
      seen_r <= run_en_r && !run_stop && (seen_r || marker_open);
      if (marker_open) newest_r <= i_tag;
      if (!run_en_r || arm_taken) begin
        prev_after_r <= 1'b0;
      end else if (open_r) begin
        prev_after_r <= at_or_after(open_tag_r, armed_tag_r);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic                   past_valid_r;
  logic                   marker_open_r;
  logic                   bank_expect_r;
  logic                   cmd_valid_r;
  logic                   arm_taken_r;
  logic                   cancel_taken_r;
  logic       [TAG_W-1:0] cmd_tag_r;
  swap_code_e             code_r;

  always_ff @(posedge i_clk) begin
    past_valid_r   <= i_rst_n && !first_r;
    marker_open_r  <= marker_open;
    bank_expect_r  <= bank_expect;
    cmd_valid_r    <= cmd.arm || cmd.cancel;
    arm_taken_r    <= arm_taken;
    cancel_taken_r <= cancel_taken;
    cmd_tag_r      <= cmd.tag;
    code_r         <= code;
  end

  always @(posedge i_clk) begin
    if (first_r) assume (!i_rst_n);

    // One transfer at a time, and no more events in flight than LATENCY_MAX allows
    assume (!((i_arm || i_cancel) && (i_ctrl_write || i_bank_write)));
    assume (!(i_ctrl_write && i_bank_write));
    if (flight_r == FLIGHT_W'(FLIGHT_MAX)) assume (!marker_open || decision);

    if (!first_r && i_rst_n) begin
      // Commit, drain and the armed state
      assert (commit == commit_due);
      assert (state.armed == armed_r);
      assert (state.drain == window_busy);
      if (armed_r) assert (state.tag == armed_tag_r);

      // One outcome per command
      if (!(cmd.arm || cmd.cancel)) assert (!refuse);
      assert (refuse == (code != SWAP_OK));
    end

    if (past_valid_r && i_rst_n) begin
      if (marker_open_r) assert (evt_bank == bank_expect_r);
      if (cmd_valid_r) assert (state.code == code_r);
      if (arm_taken_r)
        assert (state.armed && (state.tag == cmd_tag_r) && !state.done && !state.cancelled);
      if (cancel_taken_r) assert (!state.armed && state.cancelled);
    end

    // Reachability of the cases above
    if (!first_r && i_rst_n) begin
      cover (commit);
      cover (commit && cmd.cancel);
      cover (commit && run_stop);
      cover (state.drain && !armed_r);
      cover (refuse && (code == SWAP_NOT_AHEAD));
      cover (refuse && (code == SWAP_BUSY) && !armed_r);
      cover (arm_taken && marker_open);
      cover (marker_open && armed_r && !at_or_after(i_tag, armed_tag_r));
    end
  end

endmodule
