// =============================================================================
// gv_cover_spy.sv : cover points of the spy buffer states
// =============================================================================

module gv_cover_spy
  import gv_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_running,
  input logic                  i_freezing,
  input logic                  i_frozen,
  input logic                  i_freeze,
  input logic                  i_release,
  input logic [SPY_HELD_W-1:0] i_held,
  input logic                  i_rd_valid,
  input logic [SPY_WORD_W-1:0] i_rd_word
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic       frozen_r;
  logic [1:0] freezing_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frozen_r       <= 1'b0;
      freezing_len_r <= '0;
    end else begin
      frozen_r <= i_frozen;
      if (!i_freezing) begin
        freezing_len_r <= '0;
      end else if (freezing_len_r != '1) begin
        freezing_len_r <= freezing_len_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // States
  // ===========================================================================

  c_running_full :
  cover property (i_running && (32'(i_held) == SPY_ENTRIES));

  c_freeze :
  cover property (i_freeze);

  // Records of captured events still to be written
  c_freezing_drain :
  cover property (i_freezing && (freezing_len_r == 2'd2));

  // Nothing captured in flight at the freeze
  c_frozen_at_once :
  cover property (i_frozen && !frozen_r && (freezing_len_r == 2'd1));

  c_frozen_after_drain :
  cover property (i_frozen && !frozen_r && (freezing_len_r > 2'd1));

  c_frozen_partial :
  cover property (i_frozen && !frozen_r && (32'(i_held) < SPY_ENTRIES));

  c_release :
  cover property (i_release);

  // ===========================================================================
  // Reads of the words past the record
  // ===========================================================================

  c_read_record_beat3 :
  cover property (i_rd_valid && (i_rd_word >= SPY_WORD_W'(SPY_WORD_REC0 + 4 * (REC_BEATS - 1))) &&
                  (i_rd_word < SPY_WORD_W'(SPY_WORD_TRACK_FLAGS)));

  c_read_track_flags :
  cover property (i_rd_valid && (i_rd_word == SPY_WORD_W'(SPY_WORD_TRACK_FLAGS)));

  c_read_track_last :
  cover property (i_rd_valid && (i_rd_word == SPY_WORD_W'(SPY_WORDS - 1)));

endmodule

bind gv_spy gv_cover_spy u_cover (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_running (o_running),
  .i_freezing(o_freezing),
  .i_frozen  (o_frozen),
  .i_freeze  (freeze_ok),
  .i_release (release_ok),
  .i_held    (o_held),
  .i_rd_valid(i_rd_valid),
  .i_rd_word (i_rd_word)
);
