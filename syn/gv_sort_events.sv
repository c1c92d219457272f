// =============================================================================
// gv_sort_events.sv : event and sum registers of the sort, for layout
// =============================================================================

module gv_sort_events
  import gv_pkg::*;
#(
  parameter int unsigned OBJ_LANES = OBJ_LANES_DENSE
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  evt_info_t              i_info,
  input  obj_t      [N_SUMS-1:0] i_sums,
  output evt_info_t              o_info,
  output obj_t      [N_SUMS-1:0] o_sums
);

  // ===========================================================================
  // Typed objects held at zero
  // ===========================================================================

  unpacked_evt_t obj;
  sorted_evt_t   sorted;

  always_comb begin
    obj      = '0;
    obj.sums = i_sums;
  end

  // The groups drive no port here, so a flat synthesis keeps only the event
  // side band and the sums, which no group unit holds
  gv_sort #(
    .OBJ_LANES(OBJ_LANES)
  ) u_sort (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_info  (i_info),
    .i_obj   (obj),
    .o_info  (o_info),
    .o_sorted(sorted)
  );

  // Leading objects and counts, laid out in the group units
  logic unused_sorted;

  assign o_sums        = sorted.sums;
  assign unused_sorted = ^{sorted.lead, sorted.n_jet, sorted.n_egam, sorted.n_muon, sorted.n_tau};

endmodule
