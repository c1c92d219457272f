// =============================================================================
// gv_sort.sv : leading-object selection by pT
// =============================================================================

module gv_sort
  import gv_pkg::*;
#(
  parameter int unsigned OBJ_LANES = OBJ_LANES_STD
) (
  input  logic          i_clk,
  input  logic          i_rst_n,
  input  evt_info_t     i_info,
  input  unpacked_evt_t i_obj,
  output evt_info_t     o_info,
  output sorted_evt_t   o_sorted
);

  localparam int unsigned GROUPS = 4;
  localparam int unsigned STAGES = 3;
  localparam int unsigned JETS = jet_count(OBJ_LANES);
  localparam int unsigned EGAM = egam_count(OBJ_LANES);
  localparam int unsigned MUON = muon_count(OBJ_LANES);
  localparam int unsigned TAU = tau_count(OBJ_LANES);

  // ===========================================================================
  // Object groups
  // ===========================================================================

  // Jets, e/gamma, muons and taus
  function automatic int unsigned group_size(input int unsigned g);
    case (g)
      0:       return JETS;
      1:       return EGAM;
      2:       return MUON;
      default: return TAU;
    endcase
  endfunction

  function automatic int unsigned group_lead(input int unsigned g);
    case (g)
      0:       return LEAD_JETS;
      1:       return LEAD_EGAM;
      2:       return LEAD_MUON;
      default: return LEAD_TAU;
    endcase
  endfunction

  function automatic int unsigned group_lead0(input int unsigned g);
    case (g)
      0:       return LEAD_J0;
      1:       return LEAD_E0;
      2:       return LEAD_M0;
      default: return LEAD_T0;
    endcase
  endfunction

  // ===========================================================================
  // Event pipeline
  // ===========================================================================

  logic      [STAGES-1:0]             valid_r;
  logic      [STAGES-1:0]             bank_r;
  logic      [STAGES-1:0]             run_first_r;
  evt_info_t [STAGES-1:0]             info_r;
  obj_t      [STAGES-1:0][N_SUMS-1:0] sums_r;

  // Reset control bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      bank_r      <= '0;
      run_first_r <= '0;
    end else begin
      valid_r     <= {valid_r[STAGES-2:0], i_info.valid};
      bank_r      <= {bank_r[STAGES-2:0], i_info.bank};
      run_first_r <= {run_first_r[STAGES-2:0], i_info.run_first};
    end
  end

  always_ff @(posedge i_clk) begin
    info_r <= {info_r[STAGES-2:0], i_info};
    sums_r <= {sums_r[STAGES-2:0], i_obj.sums};
  end

  // ===========================================================================
  // Per-type sorters
  // ===========================================================================

  obj_t [LEAD_OBJS-1:0] lead;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned N = group_size(g);
    localparam int unsigned LEAD = group_lead(g);
    localparam int unsigned LEAD0 = group_lead0(g);

    obj_t [              N-1:0] group_obj;
    logic [$clog2(N + 1) - 1:0] count;

    if (g == 0) begin : g_jet
      assign group_obj = i_obj.jet[N-1:0];
    end else if (g == 1) begin : g_egam
      assign group_obj = i_obj.egam[N-1:0];
    end else if (g == 2) begin : g_muon
      assign group_obj = i_obj.muon[N-1:0];
    end else begin : g_tau
      assign group_obj = i_obj.tau[N-1:0];
    end

    gv_sort_group #(
      .N   (N),
      .LEAD(LEAD)
    ) u_group (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_compared(valid_r[0]),
      .i_obj     (group_obj),
      .o_lead    (lead[LEAD0+:LEAD]),
      .o_count   (count)
    );
  end

  // Entries past this build's counts are tied to zero upstream
  if (OBJ_LANES == OBJ_LANES_STD) begin : g_std_unused
    logic unused_obj;

    assign unused_obj = ^{
      i_obj.jet[N_JETS_MAX-1:JETS],
      i_obj.egam[N_EGAM_MAX-1:EGAM],
      i_obj.muon[N_MUON_MAX-1:MUON],
      i_obj.tau[N_TAU_MAX-1:TAU]
    };
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  always_comb begin
    o_sorted        = '0;
    o_sorted.lead   = lead;
    o_sorted.n_jet  = $bits(o_sorted.n_jet)'(g_group[0].count);
    o_sorted.n_egam = $bits(o_sorted.n_egam)'(g_group[1].count);
    o_sorted.n_muon = $bits(o_sorted.n_muon)'(g_group[2].count);
    o_sorted.n_tau  = $bits(o_sorted.n_tau)'(g_group[3].count);
    o_sorted.sums   = sums_r[STAGES-1];
  end

  always_comb begin
    o_info           = info_r[STAGES-1];
    o_info.valid     = valid_r[STAGES-1];
    o_info.bank      = bank_r[STAGES-1];
    o_info.run_first = run_first_r[STAGES-1];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if (OBJ_LANES != OBJ_LANES_STD && OBJ_LANES != OBJ_LANES_DENSE) begin : g_bad_lanes
    $error("gv_sort: OBJ_LANES must be 8 or 12");
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_info.valid));

  logic [GROUPS-1:0][5:0] out_count;

  assign out_count = {
    6'(o_sorted.n_tau), 6'(o_sorted.n_muon), 6'(o_sorted.n_egam), 6'(o_sorted.n_jet)
  };

  for (genvar g = 0; g < GROUPS; g++) begin : g_out_check
    localparam int unsigned N = group_size(g);
    localparam int unsigned LEAD = group_lead(g);
    localparam int unsigned LEAD0 = group_lead0(g);

    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info.valid |-> (out_count[g] <= 6'(N)));

    // Leading object validity and order
    for (genvar r = 0; r < LEAD; r++) begin : g_rank
      logic lead_valid;

      assign lead_valid = o_sorted.lead[LEAD0+r].valid;

      a_lead_valid :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_info.valid |-> (lead_valid == (out_count[g] > 6'(r))));

      if (r > 0) begin : g_order
        logic        ahead_valid;
        logic [15:0] lead_pt;
        logic [15:0] ahead_pt;

        assign ahead_valid = o_sorted.lead[LEAD0+r-1].valid;
        assign lead_pt     = o_sorted.lead[LEAD0+r].pt;
        assign ahead_pt    = o_sorted.lead[LEAD0+r-1].pt;

        a_lead_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_info.valid && lead_valid |-> (ahead_valid && (ahead_pt >= lead_pt)));
      end
    end
  end
`endif

endmodule
