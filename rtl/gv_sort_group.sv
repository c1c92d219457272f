// =============================================================================
// gv_sort_group.sv : leading objects of one object type
// =============================================================================

module gv_sort_group
  import gv_pkg::*;
  import gv_sort_pkg::*;
#(
  parameter int unsigned N    = 16,
  parameter int unsigned LEAD = 2
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_compared,
  input  obj_t [              N-1:0] i_obj,
  output obj_t [           LEAD-1:0] o_lead,
  output logic [$clog2(N + 1) - 1:0] o_count
);

  localparam int unsigned COUNT_W = $clog2(N + 1);

  logic [          pair_count(N)-1:0] beat;
  obj_t [                      N-1:0] compared_obj;
  logic [compared_count_width(N)-1:0] compared_count;

  gv_sort_pairs #(
    .N(N)
  ) u_pairs (
    .i_clk  (i_clk),
    .i_obj  (i_obj),
    .o_beat (beat),
    .o_obj  (compared_obj),
    .o_count(compared_count)
  );

  gv_sort_select #(
    .N   (N),
    .LEAD(LEAD)
  ) u_select (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_compared),
    .i_beat (beat),
    .i_obj  (compared_obj),
    .i_count(compared_count),
    .o_lead (o_lead),
    .o_count(o_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [1:0] out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= '0;
    else out_valid_r <= {out_valid_r[0], i_compared};
  end

  // Leaders valid up to the count, in order
  for (genvar r = 0; r < LEAD; r++) begin : g_lead_check
    a_lead_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r[1] |-> (o_lead[r].valid == (o_count > COUNT_W'(r))));

    if (r > 0) begin : g_order
      logic        ahead_valid;
      logic        lead_valid;
      logic [15:0] ahead_pt;
      logic [15:0] lead_pt;

      assign ahead_valid = o_lead[r-1].valid;
      assign lead_valid  = o_lead[r].valid;
      assign ahead_pt    = o_lead[r-1].pt;
      assign lead_pt     = o_lead[r].pt;

      a_lead_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_valid_r[1] && lead_valid |-> (ahead_valid && (ahead_pt >= lead_pt)));
    end
  end
`endif

endmodule
