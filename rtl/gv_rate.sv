// =============================================================================
// gv_rate.sv : trigger rate counters with boundary snapshots
// =============================================================================

module gv_rate
  import gv_pkg::*;
#(
  localparam int unsigned TRIGGER_INDEX_W = $clog2(N_TRIG)
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_raw_valid,
  input  logic [         N_TRIG-1:0] i_raw,
  input  logic                       i_period_we,
  input  logic [          CNT_W-1:0] i_period_wdata,
  input  logic [          CNT_W-1:0] i_period,
  input  logic [TRIGGER_INDEX_W-1:0] i_rd_index,
  output logic [          CNT_W-1:0] o_rate,
  output logic [          CNT_W-1:0] o_snap_seq
);

  // ===========================================================================
  // Boundary timer
  // ===========================================================================

  localparam logic [CNT_W-1:0] ONE = CNT_W'(1);
  localparam logic [CNT_W-1:0] TWO = CNT_W'(2);

  // The boundary flag is registered one edge ahead, to keep its compare off
  // the path into the 64 counters. A zero count means the timer is stopped.
  logic [CNT_W-1:0] left_r;
  logic [CNT_W-1:0] left_nxt;
  logic             hit_r;
  logic             hit_nxt;

  always_comb begin
    left_nxt = left_r;
    hit_nxt  = 1'b0;
    if (i_period_we) begin
      left_nxt = i_period_wdata;
      hit_nxt  = (i_period_wdata == ONE);
    end else if (hit_r) begin
      left_nxt = i_period;
      hit_nxt  = (i_period == ONE);
    end else if (left_r != '0) begin
      left_nxt = left_r - ONE;
      hit_nxt  = (left_r == TWO);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
      hit_r  <= 1'b0;
    end else begin
      left_r <= left_nxt;
      hit_r  <= hit_nxt;
    end
  end

  // ===========================================================================
  // Counters and snapshots
  // ===========================================================================

  logic [N_TRIG-1:0]            fire;
  logic [N_TRIG-1:0][CNT_W-1:0] count_r;
  logic [N_TRIG-1:0][CNT_W-1:0] rate_r;
  logic [ CNT_W-1:0]            snap_seq_r;

  assign fire = i_raw_valid ? i_raw : '0;

  // A fire at the boundary edge counts towards the new period.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      rate_r     <= '0;
      snap_seq_r <= '0;
    end else begin
      for (int i = 0; i < N_TRIG; i++) begin
        count_r[i] <= (hit_r ? '0 : count_r[i]) + CNT_W'(fire[i]);
      end
      if (hit_r) begin
        rate_r     <= count_r;
        snap_seq_r <= snap_seq_r + ONE;
      end
    end
  end

  assign o_rate     = rate_r[i_rd_index];
  assign o_snap_seq = snap_seq_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Period count
  a_hit_at_one :
  assert property (hit_r == (left_r == ONE));

  a_stopped_quiet :
  assert property ((left_r == '0) |-> !hit_r);

  a_write_loads :
  assert property (i_period_we |=> left_r == $past(i_period_wdata));

  a_period_kept :
  assert property (hit_r && !i_period_we |=> left_r == $past(i_period));

  a_snap_on_hit :
  assert property (hit_r |=> snap_seq_r == $past(snap_seq_r) + ONE);

  a_snap_only_on_hit :
  assert property (!hit_r |=> $stable(snap_seq_r) && $stable(rate_r));

  a_restart_with_edge :
  assert property (hit_r |=> count_r[0] == CNT_W'($past(fire[0])));

  a_known :
  assert property (!$isunknown({hit_r, left_r, snap_seq_r}));
`endif

endmodule
