// =============================================================================
// gv_sort_select_leads.sv : 16-object sort select at both lead counts
// =============================================================================

module gv_sort_select_leads
  import gv_pkg::*;
  import gv_sort_pkg::*;
#(
  localparam int unsigned N       = COUNT_TREE,
  localparam int unsigned PAIRS   = pair_count(N),
  localparam int unsigned COUNT_W = $clog2(N + 1)
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic [          1:0]              i_valid,
  input  logic [          1:0][  PAIRS-1:0] i_beat,
  input  obj_t [          1:0][      N-1:0] i_obj,
  input  logic [          1:0][COUNT_W-1:0] i_count,
  output obj_t [LEAD_EGAM-1:0]              o_lead_two,
  output obj_t [LEAD_JETS-1:0]              o_lead_four,
  output logic [          1:0][COUNT_W-1:0] o_count
);

  // Sixteen objects with two leads (e/gamma of the 8-lane input, muons and
  // taus of the 12-lane input) and with four leads (jets of the 8-lane input)
  gv_sort_select #(
    .N   (N),
    .LEAD(LEAD_EGAM)
  ) u_two (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid[0]),
    .i_beat (i_beat[0]),
    .i_obj  (i_obj[0]),
    .i_count(i_count[0]),
    .o_lead (o_lead_two),
    .o_count(o_count[0])
  );

  gv_sort_select #(
    .N   (N),
    .LEAD(LEAD_JETS)
  ) u_four (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid[1]),
    .i_beat (i_beat[1]),
    .i_obj  (i_obj[1]),
    .i_count(i_count[1]),
    .o_lead (o_lead_four),
    .o_count(o_count[1])
  );

endmodule
