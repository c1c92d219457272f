// =============================================================================
// gv_cover_swap.sv : cover points of the model swap
// =============================================================================

module gv_cover_swap
  import gv_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_run_stop,
  input logic       i_commit,
  input logic       i_armed,
  input logic       i_drain,
  input logic       i_cancelled,
  input swap_code_e i_code
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Previous state
  // ===========================================================================

  swap_code_e code_r;
  logic       armed_r;
  logic       drain_r;
  logic       cancelled_r;
  logic       stop_cancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r        <= SWAP_OK;
      armed_r       <= 1'b0;
      drain_r       <= 1'b0;
      cancelled_r   <= 1'b0;
      stop_cancel_r <= 1'b0;
    end else begin
      code_r        <= i_code;
      armed_r       <= i_armed;
      drain_r       <= i_drain;
      cancelled_r   <= i_cancelled;
      stop_cancel_r <= i_run_stop && i_armed && !i_commit;
    end
  end

  // ===========================================================================
  // Refusal codes, counted as SWAP_STATUS.CODE takes them
  // ===========================================================================

  c_code_not_ahead :
  cover property ((i_code == SWAP_NOT_AHEAD) && (code_r != SWAP_NOT_AHEAD));

  c_code_no_marker :
  cover property ((i_code == SWAP_NO_MARKER) && (code_r != SWAP_NO_MARKER));

  c_code_busy :
  cover property ((i_code == SWAP_BUSY) && (code_r != SWAP_BUSY));

  c_code_not_armed :
  cover property ((i_code == SWAP_NOT_ARMED) && (code_r != SWAP_NOT_ARMED));

  c_code_bad_cmd :
  cover property ((i_code == SWAP_BAD_CMD) && (code_r != SWAP_BAD_CMD));

  // ===========================================================================
  // Arm, commit and cancel
  // ===========================================================================

  c_arm :
  cover property (i_armed && !armed_r);

  c_commit :
  cover property (i_commit);

  c_cancel :
  cover property (armed_r && !i_armed && i_cancelled && !cancelled_r && !stop_cancel_r);

  c_run_disable_cancel :
  cover property (i_run_stop && i_armed && !i_commit);

  c_drain_set :
  cover property (i_drain && !drain_r);

  c_drain_clear :
  cover property (!i_drain && drain_r);

endmodule

bind gv_swap gv_cover_swap u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_run_stop (i_run_stop),
  .i_commit   (o_commit),
  .i_armed    (o_state.armed),
  .i_drain    (o_state.drain),
  .i_cancelled(o_state.cancelled),
  .i_code     (o_state.code)
);
