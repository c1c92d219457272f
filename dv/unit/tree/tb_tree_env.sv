// =============================================================================
// tb_tree_env.sv : model bank and tree lanes under one bench
// =============================================================================

module tb_tree_env
  import gv_pkg::*;
  import tb_tree_pkg::*;
#(
  parameter int unsigned TREE_LANES    = 4,
  parameter bit          MULTICLASS_EN = 1'b1,
  parameter int unsigned SALT          = 0,
  parameter int unsigned FULL_EVENTS   = 2000,
  parameter string       LABEL         = "tree"
) (
  input  logic i_clk,
  output logic o_done
);

  typedef tree_bench#(
    .TREE_LANES   (TREE_LANES),
    .MULTICLASS_EN(MULTICLASS_EN),
    .FULL_EVENTS  (FULL_EVENTS)
  ) bench_t;

  bench_t                                                                         bench;

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic                                                                           rst_n;
  logic                                                                           bank_sel;
  tbl_req_t                                                                       tbl_req;
  tbl_rsp_t                                                                       tbl_rsp;
  logic        [     TAG_W-1:0]                                                   evt_tag;
  logic                                                                           evt_bank;
  logic        [TREE_LANES-1:0][     LEVELS-1:0]                                  rd_en;
  logic        [TREE_LANES-1:0][     LEVELS-1:0]                                  rd_bank;
  logic        [TREE_LANES-1:0][     LEVELS-1:0][   NODE_ADDR_W-1:0]              rd_addr;
  logic        [TREE_LANES-1:0]                                                   leaf_rd_en;
  logic        [TREE_LANES-1:0]                                                   leaf_rd_bank;
  logic        [TREE_LANES-1:0][NODE_ADDR_W-1:0]                                  leaf_rd_addr;
  node_t       [TREE_LANES-1:0]                                                   rd_root;
  node_pair_t  [TREE_LANES-1:0][     LEVELS-1:1]                                  rd_pair;
  leaf_row_t   [TREE_LANES-1:0]                                                   rd_leaf;
  logic        [TREE_LANES-1:0][            1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] class_out;
  logic        [           1:0][    N_CLASS-1:0][       SCORE_W-1:0]              base_out;
  cut_t        [           1:0][     N_CUTS-1:0]                                  cut_out;
  trig_t       [           1:0][     N_TRIG-1:0]                                  trig_out;
  logic        [           1:0][     N_TRIG-1:0][    PRESCALE_W-1:0]              prescale_out;
  logic                                                                           start_early;
  logic                                                                           start_bank;
  feat_vec_t   [    LEVELS-1:0]                                                   feat;
  logic        [TREE_LANES-1:0]                                                   lane_valid;
  logic                                                                           swap_refuse;
  logic                                                                           swap_commit;
  swap_state_t                                                                    swap_state;
  lane_sum_t   [TREE_LANES-1:0]                                                   lane_sum;

  gv_model_bank #(
    .TREE_LANES   (TREE_LANES),
    .MULTICLASS_EN(MULTICLASS_EN)
  ) u_bank (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_bank_sel    (bank_sel),
    .i_tbl_req     (tbl_req),
    .o_tbl_rsp     (tbl_rsp),
    .i_run_en      (1'b0),
    .i_run_stop    (1'b0),
    .i_evt_marker  (1'b0),
    .i_evt_tag     (evt_tag),
    .i_open_ready  (1'b0),
    .i_tag_next    ('0),
    .i_run_first   (1'b0),
    .o_evt_bank    (evt_bank),
    .i_open        (1'b0),
    .i_open_tag    ('0),
    .i_dec_valid   (1'b0),
    .i_swap_cmd    ('0),
    .o_swap_refuse (swap_refuse),
    .o_swap_commit (swap_commit),
    .o_swap_state  (swap_state),
    .i_rd_en       (rd_en),
    .i_rd_bank     (rd_bank),
    .i_rd_addr     (rd_addr),
    .i_leaf_rd_en  (leaf_rd_en),
    .i_leaf_rd_bank(leaf_rd_bank),
    .i_leaf_rd_addr(leaf_rd_addr),
    .o_rd_root     (rd_root),
    .o_rd_pair     (rd_pair),
    .o_rd_leaf     (rd_leaf),
    .o_class       (class_out),
    .o_base        (base_out),
    .o_cut         (cut_out),
    .o_trig        (trig_out),
    .o_prescale    (prescale_out)
  );

  for (genvar l = 0; l < TREE_LANES; l++) begin : g_lane
    gv_tree_lane u_lane (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_start_early (start_early),
      .i_start_bank  (start_bank),
      .i_feat        (feat),
      .o_rd_en       (rd_en[l]),
      .o_rd_bank     (rd_bank[l]),
      .o_rd_addr     (rd_addr[l]),
      .o_leaf_rd_en  (leaf_rd_en[l]),
      .o_leaf_rd_bank(leaf_rd_bank[l]),
      .o_leaf_rd_addr(leaf_rd_addr[l]),
      .i_rd_root     (rd_root[l]),
      .i_rd_pair     (rd_pair[l]),
      .i_rd_leaf     (rd_leaf[l]),
      .i_class       (class_out[l]),
      .o_valid       (lane_valid[l]),
      .o_sum         (lane_sum[l])
    );
  end

  // ===========================================================================
  // Edge step
  // ===========================================================================

  // The bench samples the outputs present at each rising edge and sets the
  // inputs for the next one. Scenario steps run at the falling edge.
  always @(posedge i_clk) begin
    if (bench != null) begin
      bench.s_tbl_rsp      = tbl_rsp;
      bench.s_evt_bank     = evt_bank;
      bench.s_rd_en        = rd_en;
      bench.s_rd_bank      = rd_bank;
      bench.s_rd_addr      = rd_addr;
      bench.s_leaf_rd_en   = leaf_rd_en;
      bench.s_leaf_rd_bank = leaf_rd_bank;
      bench.s_leaf_rd_addr = leaf_rd_addr;
      bench.s_class        = class_out;
      bench.s_base         = base_out;
      bench.s_cut          = cut_out;
      bench.s_trig         = trig_out;
      bench.s_prescale     = prescale_out;
      bench.s_lane_valid   = lane_valid;
      bench.s_lane_sum     = lane_sum;
      bench.edge_step();
      rst_n       <= bench.d_rst_n;
      bank_sel    <= bench.d_bank_sel;
      tbl_req     <= bench.d_tbl_req;
      evt_tag     <= bench.d_evt_tag;
      start_early <= bench.d_start_early;
      start_bank  <= bench.d_start_bank;
      feat        <= bench.d_feat;
    end
  end

  task automatic tick();
    @(negedge i_clk);
  endtask

  // ===========================================================================
  // Scenario steps
  // ===========================================================================

  task automatic wait_host_idle();
    while (bench.host_q.size() != 0 || bench.restore_q.size() != 0 || bench.pend_valid) tick();
  endtask

  task automatic wait_events_done();
    while (bench.any_live()) tick();
  endtask

  // Events spaced gap_max clocks apart at most (0 is a start every 8 clocks).
  // The early start comes one clock ahead of the start, and neither may fall
  // in a reset.
  task automatic run_events(input int count, input int gap_max, input bit mixed_bank,
                            input bit traffic, input int resets, input vec_mode_e fixed_mode,
                            input bit use_fixed);
    int next_start;
    int reset_at[$];
    int prev_start;
    for (int i = 0; i < resets; i++) reset_at.push_back(bench.rnd_range(1, count - 1));
    next_start = bench.cyc + 3;
    prev_start = -100;
    for (int i = 0; i < count; i++) begin
      bit bank;
      foreach (reset_at[r]) begin
        if (reset_at[r] == i && bench.cyc > bench.rst_to) begin
          bench.rst_from = bench.cyc + bench.rnd_range(3, 30);
          bench.rst_to   = bench.rst_from + bench.rnd_range(0, 5);
          bench.cov_mid_resets++;
        end
      end
      forever begin
        while (bench.cyc + 3 < next_start) begin
          if (traffic && bench.host_q.size() == 0) bench.host_job(!bench.bank_sel_want);
          tick();
        end
        if (next_start >= bench.rst_from && next_start <= bench.rst_to + 1) begin
          next_start = bench.rst_to + 2 + (bench.chance(50) ? 0 : bench.rnd_range(1, 12));
          continue;
        end
        break;
      end
      if (mixed_bank) bank = 1'(bench.rnd32());
      else if (bench.rst_from > bench.cyc && next_start >= bench.rst_from) bank = 1'b0;
      else bank = bench.bank_sel_want;
      bench.add_event(next_start, bank, use_fixed ? fixed_mode : bench.pick_mode());
      if (next_start - prev_start == HOLD) bench.cov_back_to_back++;
      prev_start = next_start;
      next_start += HOLD + (gap_max > 0 ? bench.rnd_range(0, gap_max) : 0);
    end
    wait_events_done();
  endtask

  // Change the active bank with nothing in flight, then read through the window
  task automatic switch_bank(input bit bank);
    wait_host_idle();
    wait_events_done();
    bench.bank_sel_want = bank;
    bench.next_req_edge = bench.cyc + 1;
    for (int i = 0; i < 24; i++) begin
      int word;
      word = bench.random_valid_word();
      if (i == 0)
        word = bench.node_word(
          bench.rnd_range(0, int'(TREE_LANES) - 1), bench.rnd_range(0, 7), 0, bench.rnd_range(0, 1)
        );
      bench.push_read(word);
      if (bench.bank_known[!bank] && bench.bank_known[bank] && bench.model_read(
          0, word
        ) != bench.model_read(
          1, word
        )) begin
        bench.cov_window_checks++;
      end
    end
    wait_host_idle();
  endtask

  task automatic load_window();
    bit bank;
    bank = !bench.bank_sel_want;
    bench.host_gap_max = 0;
    bench.gen_bank(bank);
    wait_host_idle();
    bench.bank_known[bank] = 1'b1;
    bench.gen_refused_sweep();
    bench.gen_readback();
    wait_host_idle();
    bench.host_gap_max = 3;
  endtask

  // Single-word node writes of sibling pairs on every level of the window
  // bank, each read back at once with the pair's other words
  task automatic merge_pairs();
    bit bank;
    wait_host_idle();
    bank = !bench.bank_sel_want;
    bench.host_gap_max = 0;
    for (int level = 0; level < int'(LEVELS); level++) begin
      repeat (6) begin
        bench.gen_merge(bank, bench.rnd_range(0, int'(TREE_LANES) - 1), bench.rnd_range(0, 7),
                        level, bench.rnd_range(2, 6));
      end
    end
    wait_host_idle();
    bench.host_gap_max = 3;
  endtask

  // Requests whose response edge falls after a reset get no response
  task automatic abandon_request(input bit write);
    int word;
    wait_host_idle();
    wait_events_done();
    repeat (4) tick();
    word = bench.random_valid_word();
    if (write) bench.push_random_write(!bench.bank_sel_want, word);
    else bench.push_read(word);
    while (!bench.pend_valid) tick();
    bench.rst_from = bench.pend_due - 1;
    bench.rst_to   = bench.rst_from + bench.rnd_range(0, 3);
    bench.push_read(word);
    bench.push_read(bench.random_valid_word());
    wait_host_idle();
    repeat (8) tick();
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  typedef enum int {
    P_LOAD,
    P_SWITCH,
    P_EVENTS,
    P_READBACK,
    P_ABANDON,
    P_TABLES,
    P_MERGE,
    P_BANK0
  } phase_kind_e;

  typedef struct {
    phase_kind_e kind;
    int          count;
    int          gap;
    bit          mixed;
    bit          traffic;
    int          resets;
    vec_mode_e   mode;
    bit          fixed;
    bit          flag;
  } phase_t;

  phase_t phases[$];

  function automatic void add_phase(input phase_kind_e kind, input bit flag = 1'b0);
    phase_t p;
    p.kind    = kind;
    p.flag    = flag;
    p.count   = 0;
    p.gap     = 0;
    p.mixed   = 1'b0;
    p.traffic = 1'b0;
    p.resets  = 0;
    p.mode    = V_RANDOM;
    p.fixed   = 1'b0;
    phases.push_back(p);
  endfunction

  function automatic void add_events(input int count, input int gap, input bit mixed,
                                     input bit traffic, input int resets,
                                     input vec_mode_e mode = V_RANDOM, input bit fixed = 1'b0);
    phase_t p;
    p.kind    = P_EVENTS;
    p.flag    = 1'b0;
    p.count   = count;
    p.gap     = gap;
    p.mixed   = mixed;
    p.traffic = traffic;
    p.resets  = resets;
    p.mode    = mode;
    p.fixed   = fixed;
    phases.push_back(p);
  endfunction

  function automatic void plan();
    // Load bank 1 through the window, then bank 0
    add_phase(P_LOAD);
    add_phase(P_SWITCH, 1'b1);
    add_phase(P_LOAD);
    add_phase(P_TABLES);

    // Directed events on bank 1
    add_events(8, 20, 1'b0, 1'b0, 0, V_INVALID, 1'b1);
    add_events(60, 4, 1'b0, 1'b0, 0, V_EDGE, 1'b1);
    add_events(200, 24, 1'b0, 1'b0, 0);
    add_events(200, 0, 1'b0, 1'b0, 0);

    // Pair words rewritten one at a time in bank 0, then bank 0 active
    add_phase(P_MERGE);
    add_phase(P_SWITCH, 1'b0);
    add_events(60, 4, 1'b0, 1'b0, 0, V_EXTREME, 1'b1);
    add_events(200, 0, 1'b0, 1'b0, 0);

    // Full occupancy with the window bank rewritten under traffic
    add_events(int'(FULL_EVENTS), 0, 1'b0, 1'b1, 0);
    add_phase(P_SWITCH, 1'b1);
    add_events(int'(FULL_EVENTS), 0, 1'b0, 1'b1, 0);

    // Events of either bank, as during a swap, with the window idle
    add_phase(P_READBACK);
    add_events(600, 0, 1'b1, 1'b0, 0);
    add_events(200, 6, 1'b1, 1'b0, 0);

    // Reset in mid-event with bank 1 active, which returns the selection to bank 0
    add_events(300, 0, 1'b0, 1'b0, 1);
    add_phase(P_BANK0);
    add_phase(P_READBACK);

    // Resets under events and window traffic, bank 0 active
    add_events(1000, 0, 1'b0, 1'b1, 6);
    add_events(300, 3, 1'b0, 1'b1, 4);
    add_phase(P_ABANDON, 1'b0);
    add_phase(P_ABANDON, 1'b1);

    // Final read-back of both banks
    add_phase(P_READBACK);
    add_phase(P_MERGE);
    add_phase(P_SWITCH, 1'b1);
    add_phase(P_READBACK);
    add_events(200, 0, 1'b0, 1'b0, 0);
    add_phase(P_TABLES);
  endfunction

  task automatic run_phase(input phase_t p);
    case (p.kind)
      P_LOAD: load_window();
      P_SWITCH: switch_bank(p.flag);
      P_EVENTS: run_events(p.count, p.gap, p.mixed, p.traffic, p.resets, p.mode, p.fixed);
      P_READBACK: begin
        bench.gen_readback();
        wait_host_idle();
      end
      P_ABANDON: abandon_request(p.flag);
      P_MERGE: merge_pairs();
      P_TABLES: begin
        wait_host_idle();
        repeat (QUIET_AFTER + 4) tick();
        bench.check_tables(1'b0);
        bench.check_tables(1'b1);
      end
      default: begin
        wait_host_idle();
        if (bench.bank_sel_want != 1'b0) $fatal(1, "%s: testbench error, no reset taken", LABEL);
      end
    endcase
  endtask

  task automatic run_all();
    // Power-up reset is set up before the first edge
    while (bench.cyc < bench.rst_to + 1) tick();
    bench.checks_on = 1'b1;
    plan();
    foreach (phases[i]) run_phase(phases[i]);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    o_done      = 1'b0;
    bench       = new(LABEL, seed, SALT);
    rst_n       = bench.d_rst_n;
    bank_sel    = bench.d_bank_sel;
    tbl_req     = bench.d_tbl_req;
    evt_tag     = bench.d_evt_tag;
    start_early = bench.d_start_early;
    start_bank  = bench.d_start_bank;
    feat        = bench.d_feat;
    $display("%s: seed %0d, %0d lanes, multi-class %0d", LABEL, seed, TREE_LANES, MULTICLASS_EN);
    run_all();
    bench.check_coverage();
    o_done = 1'b1;
  end

endmodule
