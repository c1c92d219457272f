// =============================================================================
// gv_cover_readout.sv : cover points of the record FIFO and stream
// =============================================================================

module gv_cover_readout
  import gv_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic [DAQ_COUNT_W-1:0] i_held,
  input logic                   i_drop,
  input logic                   i_busy,
  input logic                   i_tvalid,
  input logic                   i_tready,
  input logic                   i_tlast
);

  localparam int unsigned BEAT_W = $clog2(REC_BEATS);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ===========================================================================
  // Beat of the record at the head of the stream
  // ===========================================================================

  logic [BEAT_W-1:0] beat_r;
  logic              busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      busy_r <= 1'b0;
    end else begin
      busy_r <= i_busy;
      if (i_tvalid && i_tready) beat_r <= i_tlast ? '0 : beat_r + 1'b1;
    end
  end

  // ===========================================================================
  // FIFO and busy
  // ===========================================================================

  c_fifo_full :
  cover property (32'(i_held) == DAQ_RECORDS);

  c_drop :
  cover property (i_drop);

  c_busy_set :
  cover property (i_busy && !busy_r);

  c_busy_clear :
  cover property (!i_busy && busy_r);

  // ===========================================================================
  // Stalls
  // ===========================================================================

  c_stall_beat0 :
  cover property (i_tvalid && !i_tready && (beat_r == BEAT_W'(0)));

  c_stall_beat1 :
  cover property (i_tvalid && !i_tready && (beat_r == BEAT_W'(1)));

  c_stall_beat2 :
  cover property (i_tvalid && !i_tready && (beat_r == BEAT_W'(2)));

  c_stall_beat3 :
  cover property (i_tvalid && !i_tready && (beat_r == BEAT_W'(3)));

endmodule

bind gv_readout gv_cover_readout u_cover (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .i_held  (held_r),
  .i_drop  (drop),
  .i_busy  (busy_r),
  .i_tvalid(o_tvalid),
  .i_tready(i_tready),
  .i_tlast (o_tlast)
);
