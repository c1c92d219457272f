// =============================================================================
// gv_cover_rate.sv : cover points of the rate boundary
// =============================================================================

module gv_cover_rate
  import gv_pkg::*;
(
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_hit,
  input logic [N_TRIG-1:0] i_fire
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); c_boundary :
  cover property (i_hit);

  c_boundary_at_fire :
  cover property (i_hit && (i_fire != '0));

endmodule

bind gv_rate gv_cover_rate u_cover (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n),
  .i_hit  (hit_r),
  .i_fire (fire)
);
