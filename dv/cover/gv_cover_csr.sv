// =============================================================================
// gv_cover_csr.sv : cover points of table and spy refusals
// =============================================================================

module gv_cover_csr
  import gv_pkg::*;
  import gv_csr_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_setup,
  input logic                   i_pwrite,
  input logic [           31:0] i_pwdata,
  input logic                   i_in_table,
  input logic                   i_in_spy,
  input logic                   i_swap_lock,
  input logic                   i_page_main,
  input logic                   i_page_lane,
  input logic [    INDEX_W-1:0] i_index,
  input logic [  LANE_ID_W-1:0] i_lane,
  input logic                   i_spy_frozen,
  input logic [ SPY_HELD_W-1:0] i_spy_held,
  input logic [SPY_ENTRY_W-1:0] i_spy_entry,
  input logic [ SPY_WORD_W-1:0] i_spy_word,
  input logic                   i_write_ok,
  input logic                   i_spy_freeze_r,
  input logic                   i_spy_release_r,
  input logic                   i_spy_running
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Table window
  // ===========================================================================

  c_table_refused :
  cover property (i_setup && i_in_table && i_swap_lock);

  c_table_served :
  cover property (i_setup && i_in_table && !i_swap_lock);

  // ===========================================================================
  // Spy window and SPY_CTRL
  // ===========================================================================

  logic spy_read;
  logic spy_ctrl;

  assign spy_read = i_setup && i_in_spy && !i_pwrite;
  assign spy_ctrl = i_setup && i_page_main && (i_index == INDEX_W'(IDX_SPY_CTRL)) && i_pwrite;

  c_spy_read_running :
  cover property (spy_read && !i_spy_frozen);

  c_spy_read_word_past :
  cover property (spy_read && i_spy_frozen && (i_spy_word >= SPY_WORD_W'(SPY_WORDS)));

  c_spy_read_not_held :
  cover property (spy_read && i_spy_frozen && (SPY_HELD_W'(i_spy_entry) >= i_spy_held));

  c_spy_read_gap :
  cover property (spy_read && i_spy_frozen && (i_spy_word == SPY_WORD_W'(SPY_WORD_GAP)));

  c_spy_read_served :
  cover property (spy_read && i_spy_frozen && (i_spy_word < SPY_WORD_W'(SPY_WORDS)) &&
                  (SPY_HELD_W'(i_spy_entry) < i_spy_held));

  c_spy_write :
  cover property (i_setup && i_in_spy && i_pwrite);

  c_spy_ctrl_both :
  cover property (spy_ctrl && i_pwdata[SPY_FREEZE] && i_pwdata[SPY_RELEASE]);

  c_spy_ctrl_neither :
  cover property (spy_ctrl && !i_pwdata[SPY_FREEZE] && !i_pwdata[SPY_RELEASE]);

  c_freeze_not_running :
  cover property (i_write_ok && i_spy_freeze_r && !i_spy_running);

  c_release_not_frozen :
  cover property (i_write_ok && i_spy_release_r && !i_spy_frozen);

  // ===========================================================================
  // Lane counters
  // ===========================================================================

  c_lane_track_read :
  cover property (i_setup && i_page_lane && !i_pwrite && (32'(i_lane) >= TRACK_LANE0) &&
                  (32'(i_lane) < TRACK_LANE0 + TRACK_LANES));

  // Lanes 12 to 15, unmapped unless OBJ_LANES is 12
  c_lane_past :
  cover property (i_setup && i_page_lane && (32'(i_lane) >= TRACK_LANE0 + TRACK_LANES));

endmodule

bind gv_csr gv_cover_csr u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_setup        (setup),
  .i_pwrite       (i_pwrite),
  .i_pwdata       (i_pwdata),
  .i_in_table     (in_table),
  .i_in_spy       (in_spy),
  .i_swap_lock    (swap_lock),
  .i_page_main    (page_main),
  .i_page_lane    (page_lane),
  .i_index        (index),
  .i_lane         (lane),
  .i_spy_frozen   (spy_frozen),
  .i_spy_held     (spy_held),
  .i_spy_entry    (spy_entry),
  .i_spy_word     (spy_word),
  .i_write_ok     (write_ok),
  .i_spy_freeze_r (spy_freeze_r),
  .i_spy_release_r(spy_release_r),
  .i_spy_running  (spy_running)
);
