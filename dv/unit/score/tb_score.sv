// =============================================================================
// tb_score.sv : score adder tree unit test
// =============================================================================

module tb_score;
  import gv_pkg::*;

  localparam int unsigned LANES_FULL = 32;
  localparam int unsigned LANES_SMALL = 8;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;
  localparam longint SCORE_MAX = (64'sd1 <<< (SCORE_W - 1)) - 1;
  localparam longint SCORE_MIN = -(64'sd1 <<< (SCORE_W - 1));
  localparam longint LEAF_MAX = (64'sd1 <<< (LEAF_W - 1)) - 1;
  localparam longint LEAF_MIN = -(64'sd1 <<< (LEAF_W - 1));
  localparam longint LANE_SUM_MAX = (64'sd1 <<< (LANE_SUM_W - 1)) - 1;
  localparam longint LANE_SUM_MIN = -(64'sd1 <<< (LANE_SUM_W - 1));

  // Builds under test
  localparam int unsigned BUILDS = 4;
  localparam int unsigned FULL_MULTI = 0;
  localparam int unsigned FULL_SINGLE = 1;
  localparam int unsigned SMALL_MULTI = 2;
  localparam int unsigned SMALL_SINGLE = 3;

  // Stimulus kinds
  typedef enum int {
    K_TREES,
    K_RANDOM,
    K_MAX_POS,
    K_MAX_NEG,
    K_EDGE,
    K_SPLIT,
    K_KINDS
  } kind_e;

  // ===========================================================================
  // Clock, reset and units under test
  // ===========================================================================

  logic                                                 clk;
  logic                                                 rst_n;
  evt_info_t                                            info;
  lane_sum_t [LANES_FULL-1:0]                           sum;
  logic      [           1:0][N_CLASS-1:0][SCORE_W-1:0] base;

  evt_info_t [    BUILDS-1:0]                           out_info;
  scores_t   [    BUILDS-1:0]                           out_scores;

  initial clk = 1'b1;
  always #1 clk = ~clk;

  gv_score #(
    .TREE_LANES   (LANES_FULL),
    .MULTICLASS_EN(1'b1)
  ) u_full_multi (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_info  (info),
    .i_sum   (sum),
    .i_base  (base),
    .o_info  (out_info[FULL_MULTI]),
    .o_scores(out_scores[FULL_MULTI])
  );

  gv_score #(
    .TREE_LANES   (LANES_FULL),
    .MULTICLASS_EN(1'b0)
  ) u_full_single (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_info  (info),
    .i_sum   (sum),
    .i_base  (base),
    .o_info  (out_info[FULL_SINGLE]),
    .o_scores(out_scores[FULL_SINGLE])
  );

  gv_score #(
    .TREE_LANES   (LANES_SMALL),
    .MULTICLASS_EN(1'b1)
  ) u_small_multi (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_info  (info),
    .i_sum   (sum[LANES_SMALL-1:0]),
    .i_base  (base),
    .o_info  (out_info[SMALL_MULTI]),
    .o_scores(out_scores[SMALL_MULTI])
  );

  gv_score #(
    .TREE_LANES   (LANES_SMALL),
    .MULTICLASS_EN(1'b0)
  ) u_small_single (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_info  (info),
    .i_sum   (sum[LANES_SMALL-1:0]),
    .i_base  (base),
    .o_info  (out_info[SMALL_SINGLE]),
    .o_scores(out_scores[SMALL_SINGLE])
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  function automatic longint sat(input longint value);
    if (value > SCORE_MAX) return SCORE_MAX;
    if (value < SCORE_MIN) return SCORE_MIN;
    return value;
  endfunction

  function automatic longint sext(input logic [63:0] value, input int unsigned width);
    longint result;
    result = longint'(value << (64 - width)) >>> (64 - width);
    return result;
  endfunction

  // Unsaturated class totals: B_c plus every leaf of class c
  function automatic void model_total(
    input lane_sum_t [LANES_FULL-1:0] lanes, input logic [N_CLASS-1:0][SCORE_W-1:0] bases,
    input int unsigned n_lanes, input bit multi, output longint total[N_CLASS]);
    for (int c = 0; c < N_CLASS; c++) total[c] = sext(64'(bases[c]), SCORE_W);
    for (int l = 0; l < n_lanes; l++) begin
      for (int c = 0; c < N_CLASS; c++) begin
        total[multi?c : 0] += sext(64'(lanes[l].class_sum[c]), LANE_SUM_W);
      end
      total[multi?int'(lanes[l].last_class) : 0] += sext(64'(lanes[l].last_leaf), LEAF_W);
    end
    if (!multi) for (int c = 1; c < N_CLASS; c++) total[c] = 0;
  endfunction

  function automatic scores_t model_scores(input longint total[N_CLASS], input bit multi);
    scores_t scores;
    for (int c = 0; c < N_CLASS; c++) begin
      scores[c] = (multi || c == 0) ? SCORE_W'(sat(total[c])) : '0;
    end
    return scores;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic logic [LEAF_W-1:0] rand_leaf(input int unsigned style);
    case (style)
      0: return LEAF_W'($urandom);
      1: return LEAF_W'(LEAF_MAX);
      2: return LEAF_W'(LEAF_MIN);
      default: return LEAF_W'($urandom_range(0, 64) - 32);
    endcase
  endfunction

  // Seven trees and a last tree per lane, with a class pattern per event
  task automatic make_trees(input int unsigned pattern, input int unsigned style,
                            input int unsigned fixed_class);
    for (int l = 0; l < LANES_FULL; l++) begin
      longint class_total[N_CLASS];
      for (int c = 0; c < N_CLASS; c++) class_total[c] = 0;
      for (int t = 0; t < TREES_PER_LANE; t++) begin
        logic        [LEAF_W-1:0] leaf;
        int unsigned              tree_class;
        leaf = rand_leaf(style);
        case (pattern)
          0: tree_class = fixed_class;
          1: tree_class = $urandom_range(0, N_CLASS - 1);
          2: tree_class = (8 * l + t) % N_CLASS;
          3: tree_class = (l < LANES_FULL / 2) ? 0 : N_CLASS - 1;
          default: tree_class = (t < 4) ? 1 : 2;
        endcase
        if (t < TREES_PER_LANE - 1) begin
          class_total[tree_class] += sext(64'(leaf), LEAF_W);
        end else begin
          sum[l].last_leaf  = leaf;
          sum[l].last_class = CLASS_W'(tree_class);
        end
      end
      for (int c = 0; c < N_CLASS; c++) sum[l].class_sum[c] = LANE_SUM_W'(class_total[c]);
    end
  endtask

  task automatic make_random_sums();
    for (int l = 0; l < LANES_FULL; l++) begin
      for (int c = 0; c < N_CLASS; c++) begin
        int pick;
        pick = $urandom_range(0, 3);
        case (pick)
          0: sum[l].class_sum[c] = LANE_SUM_W'(LANE_SUM_MAX);
          1: sum[l].class_sum[c] = LANE_SUM_W'(LANE_SUM_MIN);
          default: sum[l].class_sum[c] = LANE_SUM_W'($urandom);
        endcase
      end
      sum[l].last_leaf  = rand_leaf($urandom_range(0, 2));
      sum[l].last_class = CLASS_W'($urandom);
    end
  endtask

  function automatic logic [SCORE_W-1:0] rand_base();
    int pick;
    pick = $urandom_range(0, 5);
    case (pick)
      0: return SCORE_W'(SCORE_MAX);
      1: return SCORE_W'(SCORE_MIN);
      2: return SCORE_W'($urandom_range(0, 200) - 100);
      default: return SCORE_W'($urandom);
    endcase
  endfunction

  task automatic fill_base(input logic [SCORE_W-1:0] value, input bit random);
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < N_CLASS; c++) base[b][c] = random ? rand_base() : value;
    end
  endtask

  // Place class totals of the full multi-class build exactly on and around the
  // saturation limits by choosing the base of the event's bank.
  task automatic aim_edges();
    longint total  [N_CLASS];
    longint target;
    int     pick;
    base[info.bank] = '0;
    model_total(sum, base[info.bank], LANES_FULL, 1'b1, total);
    for (int c = 0; c < N_CLASS; c++) begin
      pick = $urandom_range(0, 5);
      case (pick)
        0: target = SCORE_MAX;
        1: target = SCORE_MAX + 1;
        2: target = SCORE_MIN;
        3: target = SCORE_MIN - 1;
        4: target = 0;
        default: target = -1;
      endcase
      if (target - total[c] <= SCORE_MAX && target - total[c] >= SCORE_MIN) begin
        base[info.bank][c] = SCORE_W'(target - total[c]);
      end
    end
  endtask

  task automatic make_stimulus(input kind_e kind);
    info.valid      = ($urandom_range(0, 7) != 0);
    info.tag        = TAG_W'($urandom);
    info.bank       = 1'($urandom);
    info.seq_err    = 1'($urandom);
    info.run_first  = 1'($urandom);
    info.lane_flags = $bits(info.lane_flags)'({$urandom, $urandom});
    info.vertex     = $bits(info.vertex)'({$urandom, $urandom});
    case (kind)
      K_TREES: begin
        make_trees($urandom_range(0, 4), $urandom_range(0, 3), $urandom_range(0, N_CLASS - 1));
        fill_base('0, 1'b1);
      end
      K_RANDOM: begin
        make_random_sums();
        fill_base('0, 1'b1);
      end
      K_MAX_POS: begin
        make_trees(($urandom_range(0, 1) != 0) ? 0 : 2, 1, $urandom_range(0, N_CLASS - 1));
        fill_base(SCORE_W'(SCORE_MAX), 1'b0);
      end
      K_MAX_NEG: begin
        make_trees(($urandom_range(0, 1) != 0) ? 0 : 2, 2, $urandom_range(0, N_CLASS - 1));
        fill_base(SCORE_W'(SCORE_MIN), 1'b0);
      end
      K_EDGE: begin
        make_trees($urandom_range(0, 4), $urandom_range(0, 3), $urandom_range(0, N_CLASS - 1));
        fill_base('0, 1'b1);
        aim_edges();
      end
      default: begin
        make_trees(2 + $urandom_range(0, 2), 0, 0);
        fill_base('0, 1'b1);
      end
    endcase
  endtask

  // ===========================================================================
  // Expected values, two edges behind the inputs
  // ===========================================================================

  typedef struct {
    bit        valid;
    evt_info_t info;
    scores_t   scores[BUILDS];
    longint    total[BUILDS][N_CLASS];
    kind_e     kind;
    int        edge_n;
  } expect_t;

  expect_t pipe     [     3];
  int      hits_high[BUILDS];
  int      hits_low [BUILDS];

  function automatic expect_t model_event(input kind_e kind, input int edge_n);
    expect_t ex;
    ex.valid  = info.valid && rst_n;
    ex.info   = info;
    ex.kind   = kind;
    ex.edge_n = edge_n;
    for (int b = 0; b < BUILDS; b++) begin
      bit          multi;
      int unsigned n_lanes;
      longint      total   [N_CLASS];
      multi   = (b == FULL_MULTI) || (b == SMALL_MULTI);
      n_lanes = (b < SMALL_MULTI) ? LANES_FULL : LANES_SMALL;
      model_total(sum, base[info.bank], n_lanes, multi, total);
      ex.scores[b] = model_scores(total, multi);
      for (int c = 0; c < N_CLASS; c++) ex.total[b][c] = total[c];
    end
    return ex;
  endfunction

  task automatic check(input expect_t ex, input int edge_n);
    for (int b = 0; b < BUILDS; b++) begin
      if (out_info[b].valid !== ex.valid) begin
        $fatal(1, "edge %0d build %0d: info valid expected %0b seen %0b (stimulus edge %0d)",
               edge_n, b, ex.valid, out_info[b].valid, ex.edge_n);
      end
      if (!ex.valid) continue;
      if (out_info[b] !== ex.info) begin
        $fatal(1, "edge %0d build %0d: info expected %h seen %h", edge_n, b, ex.info, out_info[b]);
      end
      for (int c = 0; c < N_CLASS; c++) begin
        if (out_scores[b][c] !== ex.scores[b][c]) begin
          $fatal(1, "edge %0d build %0d class %0d: kind %0d bank %0b total %0d, exp %0d seen %0d",
                 edge_n, b, c, ex.kind, ex.info.bank, ex.total[b][c], sext(
                 64'(ex.scores[b][c]), SCORE_W), sext(64'(out_scores[b][c]), SCORE_W));
        end
        if (ex.total[b][c] > SCORE_MAX) hits_high[b]++;
        if (ex.total[b][c] < SCORE_MIN) hits_low[b]++;
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int edge_n;

  initial begin
    edge_n = 0;
    forever begin
      @(posedge clk);
      edge_n++;
      if (edge_n > WATCHDOG) $fatal(1, "watchdog: %0d clocks", edge_n);
    end
  end

  int kind_count[K_KINDS];

  initial begin
    int n;
    bit rst_now;
    rst_n = 1'b0;
    info  = '0;
    sum   = '0;
    base  = '0;
    for (int s = 0; s < 3; s++) pipe[s].valid = 1'b0;
    for (int b = 0; b < BUILDS; b++) begin
      hits_high[b] = 0;
      hits_low[b]  = 0;
    end

    // Inputs and checks for edge n are placed at the falling edge before it
    for (n = 0; n < CYCLES; n++) begin
      kind_e kind;
      @(negedge clk);
      if (n >= 4) check(pipe[n%3], n);

      // One reset in mid-traffic, at least two edges long
      rst_now = (n < 3) || (n >= CYCLES / 2 && n < CYCLES / 2 + 3);
      rst_n   = !rst_now;
      if (rst_now) begin
        pipe[(n+1)%3].valid = 1'b0;
        pipe[(n+2)%3].valid = 1'b0;
      end

      kind = kind_e'($urandom_range(0, K_KINDS - 1));
      kind_count[kind]++;
      make_stimulus(kind);
      pipe[(n+2)%3] = model_event(kind, n);
      if (!rst_n) pipe[(n+2)%3].valid = 1'b0;
    end

    for (int b = 0; b < BUILDS; b++) begin
      if (hits_high[b] == 0 || hits_low[b] == 0) begin
        $fatal(1, "build %0d: saturation not reached (high %0d, low %0d)", b, hits_high[b],
               hits_low[b]);
      end
      $display("build %0d: %0d high and %0d low saturations", b, hits_high[b], hits_low[b]);
    end
    for (int k = 0; k < K_KINDS; k++) $display("kind %0d: %0d events", k, kind_count[k]);
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
