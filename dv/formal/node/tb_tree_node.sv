// =============================================================================
// tb_tree_node.sv : exhaustive weight sweep of the node compare
// =============================================================================

module tb_tree_node;

  import gv_pkg::*;

  localparam int EXACT_W = 32;
  localparam int WEIGHT_PAIRS = 1 << (2 * WEIGHT_W);
  localparam int LIMIT_KEYS = 4;
  localparam int RANDOM_KEYS = 4;
  localparam int KEY_PAIRS = LIMIT_KEYS * LIMIT_KEYS + RANDOM_KEYS;
  localparam int VALID_CASES = 4;
  localparam int THR_CASES = 6;
  localparam int LIMIT_THRS = 10;
  localparam int CASES = KEY_PAIRS * THR_CASES + LIMIT_THRS + VALID_CASES;
  localparam int THR_MIN = -(1 << (NODE_THR_W - 1));
  localparam int THR_MAX = (1 << (NODE_THR_W - 1)) - 1;
  localparam int SUM_MIN = -16776960;
  localparam int SUM_MAX = 16645890;

  logic  clk;
  logic  en;
  node_t node;
  feat_t feat_a;
  feat_t feat_b;
  logic  right;

  initial clk = 1'b0;
  always #1 clk = !clk;

  gv_tree_node u_dut (
    .i_clk   (clk),
    .i_en    (en),
    .i_node  (node),
    .i_feat_a(feat_a),
    .i_feat_b(feat_b),
    .o_right (right)
  );

  // ===========================================================================
  // Reference and random source
  // ===========================================================================

  // Fields are copied to sized locals before any sign extension
  function automatic int exact_sum(input node_t nd, input feat_t fa, input feat_t fb);
    logic signed [WEIGHT_W-1:0] weight_a;
    logic signed [WEIGHT_W-1:0] weight_b;
    weight_a = nd.weight_a;
    weight_b = nd.weight_b;
    return int'(weight_a) * int'({16'h0000, fa.key}) + int'(weight_b) * int'({16'h0000, fb.key});
  endfunction

  function automatic int thr_value(input node_t nd);
    logic signed [NODE_THR_W-1:0] thr;
    thr = nd.thr;
    return int'(thr);
  endfunction

  function automatic int weight_value(input logic [WEIGHT_W-1:0] weight);
    logic signed [WEIGHT_W-1:0] value;
    value = weight;
    return int'(value);
  endfunction

  function automatic logic expect_right(input node_t nd, input feat_t fa, input feat_t fb);
    logic used_a;
    logic used_b;
    used_a = (nd.weight_a != '0);
    used_b = (nd.weight_b != '0);
    if ((used_a && !fa.valid) || (used_b && !fb.valid)) return nd.dflt_right;
    return exact_sum(nd, fa, fb) >= thr_value(nd);
  endfunction

  longint unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  function automatic logic [KEY_W-1:0] limit_key(input int index);
    case (index)
      0:       return 16'h0000;
      1:       return 16'h0001;
      2:       return 16'hFFFE;
      default: return 16'hFFFF;
    endcase
  endfunction

  function automatic int limit_thr(input int index);
    case (index)
      0:       return THR_MIN;
      1:       return THR_MAX;
      2:       return SUM_MIN;
      3:       return SUM_MIN + 1;
      4:       return SUM_MAX;
      5:       return SUM_MAX + 1;
      6:       return 0;
      7:       return 1;
      8:       return -1;
      default: return SUM_MIN - 1;
    endcase
  endfunction

  function automatic int clamp_thr(input longint value);
    if (value < THR_MIN) return THR_MIN;
    if (value > THR_MAX) return THR_MAX;
    return int'(value);
  endfunction

  // ===========================================================================
  // Case of each clock
  // ===========================================================================

  // Case c of weight pair w. Each key pair meets the thresholds one below, at
  // and one above its sum, a limit and a random value, and a random threshold
  // with an invalid feature whose weight is zero. Both keys at 65535 then meet
  // every limit. The last cases make a used or unused feature invalid under
  // random keys.
  function automatic void make_case(input int pair, input int index, output node_t nd,
                                    output feat_t fa, output feat_t fb);
    int key_pair;
    int thr_case;
    int sum;
    nd.weight_a   = pair[WEIGHT_W-1:0];
    nd.weight_b   = pair[2*WEIGHT_W-1:WEIGHT_W];
    nd.fidx_a     = FEAT_IDX_W'(rnd32());
    nd.fidx_b     = FEAT_IDX_W'(rnd32());
    nd.dflt_right = 1'(rnd32());
    fa.valid      = 1'b1;
    fb.valid      = 1'b1;
    if (index < KEY_PAIRS * THR_CASES) begin
      key_pair = index / THR_CASES;
      thr_case = index % THR_CASES;
      if (key_pair < LIMIT_KEYS * LIMIT_KEYS) begin
        fa.key = limit_key(key_pair / LIMIT_KEYS);
        fb.key = limit_key(key_pair % LIMIT_KEYS);
      end else begin
        fa.key = KEY_W'(rnd32());
        fb.key = KEY_W'(rnd32());
      end
      sum = exact_sum(nd, fa, fb);
      case (thr_case)
        0: nd.thr = NODE_THR_W'(clamp_thr(longint'(sum) - 1));
        1: nd.thr = NODE_THR_W'(sum);
        2: nd.thr = NODE_THR_W'(clamp_thr(longint'(sum) + 1));
        3: nd.thr = NODE_THR_W'(limit_thr(int'(rnd32() % LIMIT_THRS)));
        4: nd.thr = NODE_THR_W'(rnd32());
        default: begin
          nd.thr = NODE_THR_W'(rnd32());
          if (nd.weight_a == '0) fa.valid = 1'b0;
          if (nd.weight_b == '0) fb.valid = 1'b0;
        end
      endcase
    end else if (index < KEY_PAIRS * THR_CASES + LIMIT_THRS) begin
      fa.key = 16'hFFFF;
      fb.key = 16'hFFFF;
      nd.thr = NODE_THR_W'(limit_thr(index - KEY_PAIRS * THR_CASES));
    end else begin
      fa.key   = KEY_W'(rnd32());
      fb.key   = KEY_W'(rnd32());
      fa.valid = index[0];
      fb.valid = index[1];
      sum      = exact_sum(nd, fa, fb);
      nd.thr   = (rnd32() % 2 == 0) ? NODE_THR_W'(sum) : NODE_THR_W'(rnd32());
    end
  endfunction

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // Clocks without a select carry random inputs, which the stage must not take
  int    pair;
  int    index;
  bit    checked;
  bit    done;
  node_t node_r;
  feat_t feat_a_r;
  feat_t feat_b_r;
  bit    valid_r;
  node_t node_rr;
  feat_t feat_a_rr;
  feat_t feat_b_rr;
  bit    valid_rr;
  int    limit_hits;
  int    equal_hits;
  int    dflt_hits;
  int    unused_hits;

  always @(posedge clk) begin
    node_t nd;
    feat_t fa;
    feat_t fb;

    // Inputs set after edge e are sampled at edge e + 1, and their result is
    // sampled at edge e + 2
    if (valid_rr) begin
      if (right !== expect_right(node_rr, feat_a_rr, feat_b_rr)) begin
        $display("tb_tree_node: wa %0d wb %0d ka %0d kb %0d valid %0d%0d thr %0d dflt %0d",
                 weight_value(node_rr.weight_a), weight_value(node_rr.weight_b), feat_a_rr.key,
                 feat_b_rr.key, feat_a_rr.valid, feat_b_rr.valid, thr_value(node_rr),
                 node_rr.dflt_right);
        $display("  expected %0d seen %0d (exact sum %0d)", expect_right(
                 node_rr, feat_a_rr, feat_b_rr), right, exact_sum(node_rr, feat_a_rr, feat_b_rr));
        $fatal(1, "tb_tree_node: node direction mismatch");
      end
      checked = 1'b1;
    end

    node_rr   <= node_r;
    feat_a_rr <= feat_a_r;
    feat_b_rr <= feat_b_r;
    valid_rr  <= valid_r;

    // Next inputs
    if (done) begin
      en      <= 1'b0;
      valid_r <= 1'b0;
    end else if (rnd32() % 16 == 0) begin
      en      <= 1'b0;
      node    <= node_t'($bits(node_t)'({rnd32(), rnd32()}));
      feat_a  <= feat_t'($bits(feat_t)'(rnd32()));
      feat_b  <= feat_t'($bits(feat_t)'(rnd32()));
      valid_r <= 1'b0;
    end else begin
      make_case(pair, index, nd, fa, fb);
      if (exact_sum(nd, fa, fb) == thr_value(nd)) equal_hits++;
      if (thr_value(nd) == SUM_MIN || thr_value(nd) == SUM_MAX) begin
        if (exact_sum(nd, fa, fb) == thr_value(nd)) limit_hits++;
      end
      if ((nd.weight_a != '0 && !fa.valid) || (nd.weight_b != '0 && !fb.valid)) dflt_hits++;
      else if (!fa.valid || !fb.valid) unused_hits++;
      en       <= 1'b1;
      node     <= nd;
      feat_a   <= fa;
      feat_b   <= fb;
      node_r   <= nd;
      feat_a_r <= fa;
      feat_b_r <= fb;
      valid_r  <= 1'b1;
      index = index + 1;
      if (index == CASES) begin
        index = 0;
        pair  = pair + 1;
        if (pair == WEIGHT_PAIRS) done = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Start and end
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state   = {32'h6A09_E667, seed} ^ 64'hBB67_AE85_84CA_A73B;
    pair        = 0;
    index       = 0;
    checked     = 1'b0;
    done        = 1'b0;
    valid_r     = 1'b0;
    valid_rr    = 1'b0;
    en          = 1'b0;
    node        = '0;
    feat_a      = '0;
    feat_b      = '0;
    limit_hits  = 0;
    equal_hits  = 0;
    dflt_hits   = 0;
    unused_hits = 0;
    wait (done);
    repeat (3) @(posedge clk);
    if (!checked) $fatal(1, "tb_tree_node: no result checked");
    if (limit_hits == 0 || equal_hits == 0 || dflt_hits == 0 || unused_hits == 0) begin
      $fatal(1, "tb_tree_node: case not reached (limit %0d equal %0d default %0d unused %0d)",
             limit_hits, equal_hits, dflt_hits, unused_hits);
    end
    $display("tb_tree_node: %0d weight pairs, %0d cases each", WEIGHT_PAIRS, CASES);
    $display("tb_tree_node: sum at a limit threshold %0d, sum equal to threshold %0d", limit_hits,
             equal_hits);
    $display("tb_tree_node: used invalid feature %0d, unused invalid feature %0d", dflt_hits,
             unused_hits);
    $display("TEST PASSED");
    $finish;
  end

endmodule
