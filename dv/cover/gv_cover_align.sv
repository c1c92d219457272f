// =============================================================================
// gv_cover_align.sv : cover points of the lane flags
// =============================================================================

module gv_cover_align
  import gv_pkg::*;
(
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_valid,
  input lane_flags_t [LANES_MAX-1:0] i_flags
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Lane flags at the aligned read
  // ===========================================================================

  // Points are written out per lane because coverage merges the instances of
  // a generate loop into one point.

  c_lane0_absent :
  cover property (i_valid && i_flags[0].absent);

  c_lane0_crc :
  cover property (i_valid && i_flags[0].crc);

  c_lane0_tag :
  cover property (i_valid && i_flags[0].tag);

  c_lane0_skew :
  cover property (i_valid && i_flags[0].skew);

  c_lane1_absent :
  cover property (i_valid && i_flags[1].absent);

  c_lane1_crc :
  cover property (i_valid && i_flags[1].crc);

  c_lane1_tag :
  cover property (i_valid && i_flags[1].tag);

  c_lane1_skew :
  cover property (i_valid && i_flags[1].skew);

  c_lane2_absent :
  cover property (i_valid && i_flags[2].absent);

  c_lane2_crc :
  cover property (i_valid && i_flags[2].crc);

  c_lane2_tag :
  cover property (i_valid && i_flags[2].tag);

  c_lane2_skew :
  cover property (i_valid && i_flags[2].skew);

  c_lane3_absent :
  cover property (i_valid && i_flags[3].absent);

  c_lane3_crc :
  cover property (i_valid && i_flags[3].crc);

  c_lane3_tag :
  cover property (i_valid && i_flags[3].tag);

  c_lane3_skew :
  cover property (i_valid && i_flags[3].skew);

  c_lane4_absent :
  cover property (i_valid && i_flags[4].absent);

  c_lane4_crc :
  cover property (i_valid && i_flags[4].crc);

  c_lane4_tag :
  cover property (i_valid && i_flags[4].tag);

  c_lane4_skew :
  cover property (i_valid && i_flags[4].skew);

  c_lane5_absent :
  cover property (i_valid && i_flags[5].absent);

  c_lane5_crc :
  cover property (i_valid && i_flags[5].crc);

  c_lane5_tag :
  cover property (i_valid && i_flags[5].tag);

  c_lane5_skew :
  cover property (i_valid && i_flags[5].skew);

  c_lane6_absent :
  cover property (i_valid && i_flags[6].absent);

  c_lane6_crc :
  cover property (i_valid && i_flags[6].crc);

  c_lane6_tag :
  cover property (i_valid && i_flags[6].tag);

  c_lane6_skew :
  cover property (i_valid && i_flags[6].skew);

  c_lane7_absent :
  cover property (i_valid && i_flags[7].absent);

  c_lane7_crc :
  cover property (i_valid && i_flags[7].crc);

  c_lane7_tag :
  cover property (i_valid && i_flags[7].tag);

  c_lane7_skew :
  cover property (i_valid && i_flags[7].skew);

  c_lane8_absent :
  cover property (i_valid && i_flags[8].absent);

  c_lane8_crc :
  cover property (i_valid && i_flags[8].crc);

  c_lane8_tag :
  cover property (i_valid && i_flags[8].tag);

  c_lane8_skew :
  cover property (i_valid && i_flags[8].skew);

  c_lane9_absent :
  cover property (i_valid && i_flags[9].absent);

  c_lane9_crc :
  cover property (i_valid && i_flags[9].crc);

  c_lane9_tag :
  cover property (i_valid && i_flags[9].tag);

  c_lane9_skew :
  cover property (i_valid && i_flags[9].skew);

  c_lane10_absent :
  cover property (i_valid && i_flags[10].absent);

  c_lane10_crc :
  cover property (i_valid && i_flags[10].crc);

  c_lane10_tag :
  cover property (i_valid && i_flags[10].tag);

  c_lane10_skew :
  cover property (i_valid && i_flags[10].skew);

  c_lane11_absent :
  cover property (i_valid && i_flags[11].absent);

  c_lane11_crc :
  cover property (i_valid && i_flags[11].crc);

  c_lane11_tag :
  cover property (i_valid && i_flags[11].tag);

  c_lane11_skew :
  cover property (i_valid && i_flags[11].skew);

  // Lanes 12 to 15 exist in the 12-lane input only

  c_lane12_absent :
  cover property (i_valid && i_flags[12].absent);

  c_lane12_crc :
  cover property (i_valid && i_flags[12].crc);

  c_lane12_tag :
  cover property (i_valid && i_flags[12].tag);

  c_lane12_skew :
  cover property (i_valid && i_flags[12].skew);

  c_lane13_absent :
  cover property (i_valid && i_flags[13].absent);

  c_lane13_crc :
  cover property (i_valid && i_flags[13].crc);

  c_lane13_tag :
  cover property (i_valid && i_flags[13].tag);

  c_lane13_skew :
  cover property (i_valid && i_flags[13].skew);

  c_lane14_absent :
  cover property (i_valid && i_flags[14].absent);

  c_lane14_crc :
  cover property (i_valid && i_flags[14].crc);

  c_lane14_tag :
  cover property (i_valid && i_flags[14].tag);

  c_lane14_skew :
  cover property (i_valid && i_flags[14].skew);

  c_lane15_absent :
  cover property (i_valid && i_flags[15].absent);

  c_lane15_crc :
  cover property (i_valid && i_flags[15].crc);

  c_lane15_tag :
  cover property (i_valid && i_flags[15].tag);

  c_lane15_skew :
  cover property (i_valid && i_flags[15].skew);

endmodule

bind gv_link_align gv_cover_align u_cover (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n),
  .i_valid(o_evt.info.valid),
  .i_flags(o_evt.info.lane_flags)
);
