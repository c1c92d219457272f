// =============================================================================
// gv_sort.sv : leading-object selection by pT
// =============================================================================

module gv_sort
  import gv_pkg::*;
(
  input  logic          i_clk,
  input  logic          i_rst_n,
  input  evt_info_t     i_info,
  input  unpacked_evt_t i_obj,
  output evt_info_t     o_info,
  output sorted_evt_t   o_sorted
);

  // ===========================================================================
  // Object groups
  // ===========================================================================

  localparam int unsigned GROUPS = 4;
  localparam int unsigned SORT_OBJECTS = N_JETS + N_EGAM + N_MUON + N_TAU;
  localparam int unsigned GROUP_MAX = 16;
  localparam int unsigned COUNT_W = $clog2(GROUP_MAX + 1);
  localparam int unsigned STAGES = 3;
  localparam int unsigned SMALL_COUNT_W = $clog2(N_MUON + 1);

  // Jets, e/gamma, muons and taus
  function automatic int unsigned group_size(input int unsigned g);
    case (g)
      0:       return N_JETS;
      1:       return N_EGAM;
      2:       return N_MUON;
      default: return N_TAU;
    endcase
  endfunction

  function automatic int unsigned group_base(input int unsigned g);
    int unsigned base;
    base = 0;
    for (int unsigned h = 0; h < g; h++) base += group_size(h);
    return base;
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

  // Balanced four-level adder tree
  function automatic logic [COUNT_W-1:0] count_ones(input logic [GROUP_MAX-1:0] bits);
    logic [7:0][1:0] count2;
    logic [3:0][2:0] count4;
    logic [1:0][3:0] count8;
    for (int i = 0; i < 8; i++) count2[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 4; i++) count4[i] = {1'b0, count2[2*i]} + {1'b0, count2[2*i+1]};
    for (int i = 0; i < 2; i++) count8[i] = {1'b0, count4[2*i]} + {1'b0, count4[2*i+1]};
    return {1'b0, count8[0]} + {1'b0, count8[1]};
  endfunction

  // Upper-triangle pair index
  function automatic int unsigned pair_index(input int unsigned n, input int unsigned i,
                                             input int unsigned j);
    return i * n - i * (i + 1) / 2 + (j - i - 1);
  endfunction

  obj_t [SORT_OBJECTS-1:0] objects;

  assign objects = {i_obj.tau, i_obj.muon, i_obj.egam, i_obj.jet};

  // ===========================================================================
  // Payload and control pipeline
  // ===========================================================================

  logic      [STAGES-1:0]                                valid_r;
  logic      [STAGES-1:0]                                bank_r;
  logic      [STAGES-1:0]                                run_first_r;
  evt_info_t [STAGES-1:0]                                info_r;
  obj_t      [       1:0][      N_SUMS-1:0]              sums_r;
  obj_t      [       1:0][SORT_OBJECTS-1:0]              objects_r;
  logic      [       1:0][      GROUPS-1:0][COUNT_W-1:0] count_r;
  logic      [GROUPS-1:0][     COUNT_W-1:0]              count_nxt;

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
    sums_r <= {sums_r[0], i_obj.sums};
    objects_r <= {objects_r[0], objects};
    count_r <= {count_r[0], count_nxt};
  end

  // ===========================================================================
  // Per-group compare, rank and select
  // ===========================================================================

  obj_t [LEAD_OBJS-1:0] lead_nxt;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned N = group_size(g);
    localparam int unsigned BASE = group_base(g);
    localparam int unsigned LEAD = group_lead(g);
    localparam int unsigned LEAD0 = group_lead0(g);
    localparam int unsigned PAIR_COUNT = N * (N - 1) / 2;

    logic [N-1:0] valid_in;

    for (genvar i = 0; i < N; i++) begin : g_valid
      assign valid_in[i] = objects[BASE+i].valid;
    end

    always_comb begin
      logic [GROUP_MAX-1:0] bits;
      bits = '0;
      bits[N-1:0] = valid_in;
      count_nxt[g] = count_ones(bits);
    end

    // Stage 1: upper-triangle compares
    logic [PAIR_COUNT-1:0] beat_nxt;
    logic [PAIR_COUNT-1:0] beat_r;

    for (genvar i = 0; i < N; i++) begin : g_row
      for (genvar j = i + 1; j < N; j++) begin : g_col
        localparam int unsigned PAIR = pair_index(N, i, j);

        logic        valid_i;
        logic        valid_j;
        logic [15:0] pt_i;
        logic [15:0] pt_j;

        assign valid_i = objects[BASE+i].valid;
        assign valid_j = objects[BASE+j].valid;
        assign pt_i = objects[BASE+i].pt;
        assign pt_j = objects[BASE+j].pt;

        // Ties go to the lower slot
        assign beat_nxt[PAIR] = (valid_i && !valid_j) || ((valid_i == valid_j) && (pt_i >= pt_j));
      end
    end

    always_ff @(posedge i_clk) begin
      beat_r <= beat_nxt;
    end

    // Stage 2: rank by beat count
    logic [LEAD-1:0][N-1:0] select_nxt;
    logic [LEAD-1:0][N-1:0] select_r;

    for (genvar j = 0; j < N; j++) begin : g_rank
      logic [GROUP_MAX-1:0] beaten_by;
      logic [  COUNT_W-1:0] rank;

      always_comb begin
        beaten_by = '0;
        for (int i = 0; i < N; i++) begin
          if (i < j) begin
            beaten_by[i] = beat_r[pair_index(N, i, j)];
          end else if (i > j) begin
            beaten_by[i] = !beat_r[pair_index(N, j, i)];
          end
        end
      end

      assign rank = count_ones(beaten_by);

      for (genvar r = 0; r < LEAD; r++) begin : g_select
        assign select_nxt[r][j] = (rank == COUNT_W'(r));
      end
    end

    always_ff @(posedge i_clk) begin
      select_r <= select_nxt;
    end

    // Stage 3: AND-OR select
    for (genvar r = 0; r < LEAD; r++) begin : g_lead
      always_comb begin
        lead_nxt[LEAD0+r] = '0;
        for (int j = 0; j < N; j++) begin
          lead_nxt[LEAD0+r] |= objects_r[1][BASE+j] & {$bits(obj_t) {select_r[r][j]}};
        end
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  sorted_evt_t sorted_nxt;
  sorted_evt_t sorted_r;

  always_comb begin
    sorted_nxt.lead   = lead_nxt;
    sorted_nxt.n_jet  = count_r[1][0];
    sorted_nxt.n_egam = count_r[1][1];
    sorted_nxt.n_muon = count_r[1][2][SMALL_COUNT_W-1:0];
    sorted_nxt.n_tau  = count_r[1][3][SMALL_COUNT_W-1:0];
    sorted_nxt.sums   = sums_r[1];
  end

  always_ff @(posedge i_clk) begin
    sorted_r <= sorted_nxt;
  end

  assign o_sorted = sorted_r;

  always_comb begin
    o_info           = info_r[STAGES-1];
    o_info.valid     = valid_r[STAGES-1];
    o_info.bank      = bank_r[STAGES-1];
    o_info.run_first = run_first_r[STAGES-1];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_info.valid));

  logic [GROUPS-1:0][COUNT_W-1:0] out_count;

  assign out_count = {
    COUNT_W'(o_sorted.n_tau), COUNT_W'(o_sorted.n_muon), o_sorted.n_egam, o_sorted.n_jet
  };

  for (genvar g = 0; g < GROUPS; g++) begin : g_out_check
    localparam int unsigned N = group_size(g);
    localparam int unsigned LEAD = group_lead(g);
    localparam int unsigned LEAD0 = group_lead0(g);

    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_info.valid |-> (out_count[g] <= COUNT_W'(N)));

    // Leading object validity and order
    for (genvar r = 0; r < LEAD; r++) begin : g_rank
      logic lead_valid;

      assign lead_valid = o_sorted.lead[LEAD0+r].valid;

      a_lead_valid :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_info.valid |-> (lead_valid == (out_count[g] > COUNT_W'(r))));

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

    // One object per rank
    for (genvar r = 0; r < LEAD; r++) begin : g_select_check
      logic [N-1:0] select;

      assign select = g_group[g].select_r[r];

      a_select_onehot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> $onehot(select));
    end
  end
`endif

endmodule
