// =============================================================================
// gv_cover_lane_rx.sv : cover points of frame checks and skew
// =============================================================================

module gv_cover_lane_rx (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_run,
  input logic i_truncate,
  input logic i_orphan,
  input logic i_stray_frame,
  input logic i_crc_ok,
  input logic i_tag_dup,
  input logic i_trailer,
  input logic i_busy,
  input logic i_read,
  input logic i_good,
  input logic i_late_hold
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Frames
  // ===========================================================================

  c_truncated :
  cover property (i_run && i_truncate);

  c_orphan_word :
  cover property (i_run && i_orphan);

  c_stray_frame :
  cover property (i_run && i_crc_ok && i_stray_frame);

  c_duplicate :
  cover property (i_crc_ok && i_tag_dup);

  // ===========================================================================
  // Late lane
  // ===========================================================================

  // The last trailer that still counts is checked at the edge before the read
  c_late_at_limit :
  cover property (i_read && i_late_hold && i_good);

  // A frame still arriving at the read, its trailer one clock later
  logic past_busy_r;

  always_ff @(posedge i_clk) begin
    past_busy_r <= i_read && i_busy && !i_good;
  end

  c_late_past_limit :
  cover property (past_busy_r && i_trailer);

endmodule

bind gv_lane_rx gv_cover_lane_rx u_cover (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_run        (in_run_r),
  .i_truncate   (truncate),
  .i_orphan     (orphan),
  .i_stray_frame(stray_frame),
  .i_crc_ok     (crc_ok),
  .i_tag_dup    (tag_duplicate),
  .i_trailer    (trailer),
  .i_busy       (busy_r),
  .i_read       (read_good_r || (read_flags_r != '0)),
  .i_good       (o_good),
  .i_late_hold  (verdict_read_hold_r)
);
