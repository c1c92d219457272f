// =============================================================================
// gv_swap.sv : model swap armed on an event tag
// =============================================================================

module gv_swap
  import gv_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_bank_sel,
  input  logic                    i_run_en,
  input  logic                    i_run_stop,
  input  logic                    i_evt_marker,
  input  logic        [TAG_W-1:0] i_evt_tag,
  input  logic                    i_open_ready,
  input  logic        [TAG_W-1:0] i_tag_next,
  input  logic                    i_run_first,
  output logic                    o_evt_bank,
  input  logic                    i_open,
  input  logic        [TAG_W-1:0] i_open_tag,
  input  logic                    i_dec_valid,
  input  swap_cmd_t               i_cmd,
  output logic                    o_refuse,
  output logic                    o_commit,
  output swap_state_t             o_state
);

  // Most events in flight at once
  localparam int unsigned FLIGHT_MAX = (LATENCY_MAX + MARKER_SPACING - 1) / MARKER_SPACING;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_MAX + 1);
  localparam logic [TAG_W-1:0] HALF_RANGE = TAG_W'(1) << (TAG_W - 1);

  // Tag at or after base
  function automatic logic at_or_after(input logic [TAG_W-1:0] tag, input logic [TAG_W-1:0] base);
    logic [TAG_W-1:0] diff;
    diff = tag - base;
    return diff < HALF_RANGE;
  endfunction

  // Armed tag strictly ahead
  function automatic logic ahead(input logic [TAG_W-1:0] armed, input logic [TAG_W-1:0] newest);
    logic [TAG_W-1:0] diff;
    diff = armed - newest;
    return (diff != '0) && (diff < HALF_RANGE);
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic                                    armed_r;
  logic                                    done_r;
  logic                                    cancelled_r;
  swap_code_e                              code_r;
  logic       [   TAG_W-1:0]               tag_r;
  logic                                    seen_r;
  logic       [   TAG_W-1:0]               newest_r;
  logic                                    previous_after_r;
  logic                                    commit_r;
  logic                                    drain_r;
  logic                                    event_bank_r;
  logic       [FLIGHT_W-1:0]               flight_r;
  logic       [         1:0][FLIGHT_W-1:0] last_position_r;

  logic                                    armed_nxt;
  logic                                    done_nxt;
  logic                                    cancelled_nxt;
  swap_code_e                              code_nxt;
  logic       [   TAG_W-1:0]               tag_nxt;
  logic                                    seen_nxt;
  logic       [   TAG_W-1:0]               newest_nxt;
  logic                                    previous_after_nxt;
  logic                                    commit_nxt;
  logic                                    drain_nxt;
  logic       [FLIGHT_W-1:0]               flight_nxt;
  logic       [         1:0][FLIGHT_W-1:0] last_position_nxt;

  // ===========================================================================
  // Bank choice and commit
  // ===========================================================================

  logic                                    marker_open;
  logic                                    sequence_ok;
  logic                                    arm_ok;
  logic                                    after_armed;
  logic                                    after_command;
  logic                                    event_new;
  logic                                    event_bank;
  logic                                    commit;
  logic                                    drain;

  // Alignment unit marker rule
  assign marker_open = i_evt_marker && i_run_en && i_open_ready;
  assign sequence_ok = i_run_first || (i_evt_tag == i_tag_next);

  // A marker at the completing edge of an accepted arm is already armed
  assign after_armed = at_or_after(i_evt_tag, tag_r);
  assign after_command = at_or_after(i_evt_tag, i_cmd.tag);
  assign event_bank = i_bank_sel ^ event_new;
  assign o_evt_bank = event_bank_r;

  // The tag compare is qualified by an opening marker, because the tag is
  // undriven between markers.
  assign event_new = marker_open && (armed_r ? after_armed : (arm_ok && after_command));

  // The commit is formed at the marker edge of the second in-sequence event
  // at or after the armed tag and registered, so it leaves this unit on a flop.
  assign commit_nxt = armed_nxt && marker_open && sequence_ok && previous_after_nxt && at_or_after(
    i_evt_tag, tag_nxt
  );
  assign commit = commit_r;
  assign o_commit = commit;

  // The drain takes the window bank after a commit at this edge. A BANK_SEL
  // write is accepted only with nothing in flight, so it never moves the drain.
  assign drain_nxt = (last_position_nxt[!(i_bank_sel^commit)] != '0);
  assign drain = drain_r;

  // ===========================================================================
  // Commands
  // ===========================================================================

  swap_code_e code;
  logic       command_valid;
  logic       ahead_newest;
  logic       cancel_ok;
  logic       stop_cancel;

  // The checks read registered state only, as it stands after the wait-state
  // edge, so no marker or tag input reaches PSLVERR.
  assign command_valid = i_cmd.arm || i_cmd.cancel;
  assign ahead_newest  = ahead(i_cmd.tag, newest_r);

  always_comb begin
    code = SWAP_OK;
    if (i_cmd.arm && i_cmd.cancel) begin
      code = SWAP_BAD_CMD;
    end else if (i_cmd.arm) begin
      if (!i_run_en || !seen_r) begin
        code = SWAP_NO_MARKER;
      end else if (armed_r || drain) begin
        code = SWAP_BUSY;
      end else if (!ahead_newest) begin
        code = SWAP_NOT_AHEAD;
      end
    end else if (i_cmd.cancel) begin
      if (!armed_r || commit) begin
        code = SWAP_NOT_ARMED;
      end
    end
  end

  assign o_refuse    = (code != SWAP_OK);
  assign arm_ok      = i_cmd.arm && !o_refuse;
  assign cancel_ok   = i_cmd.cancel && !o_refuse;
  assign stop_cancel = i_run_stop && armed_r && !commit;

  // ===========================================================================
  // Next state
  // ===========================================================================

  always_comb begin
    armed_nxt          = arm_ok || (armed_r && !commit && !cancel_ok && !stop_cancel);
    done_nxt           = commit || (done_r && !arm_ok);
    cancelled_nxt      = cancel_ok || stop_cancel || (cancelled_r && !arm_ok);
    code_nxt           = command_valid ? code : code_r;
    tag_nxt            = arm_ok ? i_cmd.tag : tag_r;
    seen_nxt           = !i_run_stop && (seen_r || marker_open);
    newest_nxt         = marker_open ? i_evt_tag : newest_r;

    // The newest event at an accepted arm is before the armed tag
    previous_after_nxt = previous_after_r;
    if (arm_ok) begin
      previous_after_nxt = 1'b0;
    end else if (i_open) begin
      previous_after_nxt = at_or_after(i_open_tag, tag_r);
    end
  end

  // Newest position of each bank. The count relies on decisions leaving in
  // marker order.
  always_comb begin
    flight_nxt = flight_r + FLIGHT_W'(marker_open) - FLIGHT_W'(i_dec_valid);
    for (int b = 0; b < 2; b++) begin
      last_position_nxt[b] = last_position_r[b];
      if (i_dec_valid && (last_position_r[b] != '0)) begin
        last_position_nxt[b] = last_position_r[b] - FLIGHT_W'(1);
      end
      if (marker_open && (event_bank == 1'(b))) begin
        last_position_nxt[b] = flight_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r          <= 1'b0;
      done_r           <= 1'b0;
      cancelled_r      <= 1'b0;
      code_r           <= SWAP_OK;
      tag_r            <= '0;
      seen_r           <= 1'b0;
      newest_r         <= '0;
      previous_after_r <= 1'b0;
      commit_r         <= 1'b0;
      drain_r          <= 1'b0;
      event_bank_r     <= 1'b0;
      flight_r         <= '0;
      last_position_r  <= '0;
    end else begin
      armed_r          <= armed_nxt;
      done_r           <= done_nxt;
      cancelled_r      <= cancelled_nxt;
      code_r           <= code_nxt;
      tag_r            <= tag_nxt;
      seen_r           <= seen_nxt;
      newest_r         <= newest_nxt;
      previous_after_r <= previous_after_nxt;
      commit_r         <= commit_nxt;
      drain_r          <= drain_nxt;
      event_bank_r     <= event_bank;
      flight_r         <= flight_nxt;
      last_position_r  <= last_position_nxt;
    end
  end

  always_comb begin
    o_state.armed     = armed_r;
    o_state.drain     = drain;
    o_state.done      = done_r;
    o_state.cancelled = cancelled_r;
    o_state.code      = code_r;
    o_state.tag       = tag_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Flight count and bank positions
  a_flight_max :
  assert property (flight_r <= FLIGHT_W'(FLIGHT_MAX));

  a_decision_in_flight :
  assert property (i_dec_valid |-> (flight_r != '0) || marker_open);

  a_last_position_in_flight :
  assert property ((last_position_r[0] <= flight_r) && (last_position_r[1] <= flight_r));

  // Newest event, larger position
  a_last_position_newest :
  assert property ((flight_r != '0) |->
    (last_position_r[0] == flight_r) || (last_position_r[1] == flight_r));

  a_armed_in_run :
  assert property (armed_r |-> i_run_en);

  a_unarmed_bank :
  assert property (!armed_r && !arm_ok |-> (event_bank == i_bank_sel));

  // Marker at the arm edge
  a_arm_marker_bank :
  assert property (arm_ok && marker_open |-> (event_bank == (i_bank_sel ^ after_command)));

  // Arms only ahead of newest
  a_arm_ahead_of_newest :
  assert property (arm_ok |-> seen_r && ahead(i_cmd.tag, newest_r));

  a_commit_ends_arm :
  assert property (commit |=> !armed_r && done_r);

  // Command outcomes in status
  logic [TAG_W-1:0] command_tag_r;
  logic [TAG_W+2:0] kept_state;
  logic [TAG_W+2:0] kept_state_r;

  assign kept_state = {o_state.armed, o_state.done, o_state.cancelled, o_state.tag};

  always_ff @(posedge i_clk) begin
    command_tag_r <= i_cmd.tag;
    kept_state_r  <= kept_state;
  end

  a_arm_taken :
  assert property (i_cmd.arm && !o_refuse |=> o_state.armed && (o_state.tag == command_tag_r) &&
    (o_state.code == SWAP_OK) && !o_state.done && !o_state.cancelled);

  a_cancel_taken :
  assert property (i_cmd.cancel && !o_refuse |=> !o_state.armed && o_state.cancelled &&
    (o_state.code == SWAP_OK));

  a_refused_kept :
  assert property (o_refuse && !commit && !i_run_stop |=> (o_state.code != SWAP_OK) &&
    (kept_state == kept_state_r));

  // Registered commit and drain
  a_commit_at_open :
  assert property (commit_r == (armed_r && i_open && previous_after_r && at_or_after(
    i_open_tag, tag_r
  ) && $past(
    sequence_ok
  )));

  a_drain_now :
  assert property (drain_r == (last_position_r[!i_bank_sel] != '0));

  a_state_known :
  assert property (!$isunknown({o_refuse, o_commit, o_evt_bank, o_state}));
`endif

endmodule
