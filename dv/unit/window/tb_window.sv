// =============================================================================
// tb_window.sv : table window and lane table unit test
// =============================================================================

module tb_window;
  import gv_pkg::*;
  import tb_rng_pkg::*;

  localparam int unsigned TREE_LANES = 2;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned RANDOM_OPS = 20000;
  localparam int unsigned RSP_CLOCKS = 3;

  // Table window layout, in words of the byte address / 4
  localparam int LANE0 = 'h10000;
  localparam int LANE_WORDS = 2048;
  localparam int TREE_WORDS = 128;
  localparam int LEAF0 = 1024;
  localparam int CLASS_OFF = 1280;
  localparam int GLOBAL0 = 'hC000;
  localparam int CUT0 = 'hC040;
  localparam int TRIG0 = 'hC100;
  localparam int PRESCALE0 = 'hC200;
  localparam int LANE_END = LANE0 + 32 * LANE_WORDS;

  // Track parameter words, mapped but never accessed by this test
  localparam int TRACK0 = 'hC300;
  localparam int TRACK_WORDS = 8;

  // Bits a word keeps, the others read as zero
  localparam bit [31:0] SPLIT_BITS = 32'hFFFF_FFFF;
  localparam bit [31:0] THR_BITS = 32'h81FF_FFFF;
  localparam bit [31:0] CLASS_BITS = 32'h0000_FFFF;

  // ===========================================================================
  // Clock and unit
  // ===========================================================================

  logic                                                                           clk;
  logic                                                                           rst_n;
  logic                                                                           bank_sel;
  tbl_req_t                                                                       tbl_req;
  tbl_rsp_t                                                                       tbl_rsp;
  logic                                                                           evt_bank;
  logic                                                                           swap_refuse;
  logic                                                                           swap_commit;
  swap_state_t                                                                    swap_state;
  logic        [TREE_LANES-1:0][     LEVELS-1:0]                                  rd_en;
  logic        [TREE_LANES-1:0][     LEVELS-1:0]                                  rd_bank;
  logic        [TREE_LANES-1:0][     LEVELS-1:0][   NODE_ADDR_W-1:0]              rd_addr;
  logic        [TREE_LANES-1:0]                                                   leaf_rd_en;
  logic        [TREE_LANES-1:0]                                                   leaf_rd_bank;
  node_t       [TREE_LANES-1:0]                                                   rd_root;
  node_pair_t  [TREE_LANES-1:0][     LEVELS-1:1]                                  rd_pair;
  leaf_row_t   [TREE_LANES-1:0]                                                   rd_leaf;
  logic        [TREE_LANES-1:0][            1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] class_out;
  logic        [           1:0][    N_CLASS-1:0][       SCORE_W-1:0]              base_out;
  cut_t        [           1:0][     N_CUTS-1:0]                                  cut_out;
  trig_t       [           1:0][     N_TRIG-1:0]                                  trig_out;
  logic        [           1:0][     N_TRIG-1:0][    PRESCALE_W-1:0]              prescale_out;

  // Leaf row addresses
  logic        [TREE_LANES-1:0][NODE_ADDR_W-1:0]                                  leaf_rd_addr;

  initial clk = 1'b0;
  always #5 clk = !clk;

  gv_model_bank #(
    .TREE_LANES(TREE_LANES)
  ) u_model_bank (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_bank_sel    (bank_sel),
    .i_tbl_req     (tbl_req),
    .o_tbl_rsp     (tbl_rsp),
    .i_run_en      (1'b0),
    .i_run_stop    (1'b0),
    .i_evt_marker  (1'b0),
    .i_evt_tag     ('0),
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

  // ===========================================================================
  // Reference model, written from the table window of the specification
  // ===========================================================================

  typedef enum int {
    W_REFUSED,
    W_SPLIT,
    W_THR,
    W_LEAF,
    W_CLASS,
    W_BASE,
    W_CUT_THR,
    W_CUT_CFG,
    W_TRIG_LO,
    W_TRIG_HI,
    W_TRIG_MODE,
    W_PRESCALE,
    W_TRACK
  } word_e;

  // Known contents per bank and word
  bit          [31:0] m_word        [2][int];
  longint             cycle = 0;
  int unsigned        n_reads;
  int unsigned        n_writes;
  int unsigned        n_refused;
  int unsigned        n_tree_checks;

  function automatic void fail(input string what, input string expected, input string seen);
    $fatal(1, "[cycle %0d] %s\n  expected: %s\n  seen:     %s", cycle, what, expected, seen);
  endfunction

  function automatic word_e word_kind(input int word);
    int lane;
    int offset;
    if (word >= LANE0 && word < LANE_END) begin
      lane   = (word - LANE0) / LANE_WORDS;
      offset = (word - LANE0) % LANE_WORDS;
      if (lane >= int'(TREE_LANES)) return W_REFUSED;
      if (offset < LEAF0) begin
        if (offset % TREE_WORDS >= 126) return W_REFUSED;
        return (offset % 2 == 0) ? W_SPLIT : W_THR;
      end
      if (offset < CLASS_OFF) return W_LEAF;
      if (offset == CLASS_OFF) return W_CLASS;
      return W_REFUSED;
    end
    if (word >= GLOBAL0 + 0 && word < GLOBAL0 + 4) return W_BASE;
    if (word >= CUT0 && word < CUT0 + 128) return (word % 2 == 0) ? W_CUT_THR : W_CUT_CFG;
    if (word >= TRIG0 && word < TRIG0 + 256) begin
      case (word % 4)
        0: return W_TRIG_LO;
        1: return W_TRIG_HI;
        2: return W_TRIG_MODE;
        default: return W_REFUSED;
      endcase
    end
    if (word >= PRESCALE0 && word < PRESCALE0 + 64) return W_PRESCALE;
    if (word >= TRACK0 && word < TRACK0 + TRACK_WORDS) return W_TRACK;
    return W_REFUSED;
  endfunction

  function automatic bit [31:0] word_bits(input word_e kind);
    case (kind)
      W_SPLIT:     return SPLIT_BITS;
      W_THR:       return THR_BITS;
      W_LEAF:      return 32'hFFFF_FFFF;
      W_CLASS:     return CLASS_BITS;
      W_BASE:      return 32'h00FF_FFFF;
      W_CUT_THR:   return 32'h00FF_FFFF;
      W_CUT_CFG:   return 32'h0000_03FF;
      W_TRIG_LO:   return 32'hFFFF_FFFF;
      W_TRIG_HI:   return 32'hFFFF_FFFF;
      W_TRIG_MODE: return 32'h0000_0001;
      W_PRESCALE:  return 32'h0000_FFFF;
      default:     return 32'h0;
    endcase
  endfunction

  // Word of node n at level k of tree t in lane l, half 0 split or 1 threshold
  function automatic int node_word(input int l, input int t, input int k, input int n,
                                   input int half);
    return LANE0 + LANE_WORDS * l + TREE_WORDS * t + 2 * ((1 << k) - 1 + n) + half;
  endfunction

  function automatic int leaf_word(input int l, input int t, input int n);
    return LANE0 + LANE_WORDS * l + LEAF0 + 32 * t + n;
  endfunction

  // Node fields from its two words
  function automatic node_t node_of(input bit [31:0] split, input bit [31:0] thr);
    node_t node;
    node.fidx_a     = split[7:0];
    node.fidx_b     = split[15:8];
    node.weight_a   = split[23:16];
    node.weight_b   = split[31:24];
    node.thr        = thr[24:0];
    node.dflt_right = thr[31];
    return node;
  endfunction

  function automatic bit node_known(input bit bank, input int l, input int t, input int k,
                                    input int n);
    return m_word[bank].exists(node_word(l, t, k, n, 0)) &&
      m_word[bank].exists(node_word(l, t, k, n, 1));
  endfunction

  function automatic node_t model_node(input bit bank, input int l, input int t, input int k,
                                       input int n);
    return node_of(m_word[bank][node_word(l, t, k, n, 0)], m_word[bank][node_word(l, t, k, n, 1)]);
  endfunction

  // ===========================================================================
  // Host requests and responses
  // ===========================================================================

  typedef struct {
    longint    due;
    bit        write;
    int        word;
    bit        err;
    bit        known;
    bit [31:0] rdata;
  } pending_t;

  pending_t pending[$];

  // One request in the coming clock, checked against the model when it is answered
  task automatic request(input bit write, input int word, input bit [31:0] wdata);
    pending_t p;
    word_e    kind;
    bit       bank;
    kind    = word_kind(word);
    bank    = !bank_sel;
    p.due   = cycle + RSP_CLOCKS;
    p.write = write;
    p.word  = word;
    p.err   = (kind == W_REFUSED);
    p.known = !write && !p.err && m_word[bank].exists(word);
    p.rdata = p.known ? m_word[bank][word] : 32'h0;
    if (write && !p.err) m_word[bank][word] = wdata & word_bits(kind);
    pending.push_back(p);
    if (write) n_writes++;
    else n_reads++;
    if (p.err) n_refused++;

    tbl_req.valid = 1'b1;
    tbl_req.write = write;
    tbl_req.addr  = TBL_ADDR_W'(word);
    tbl_req.wdata = wdata;
    @(negedge clk);
    tbl_req.valid = 1'b0;
    tbl_req.write = 1'(rnd());
    tbl_req.addr  = TBL_ADDR_W'(rnd());
    tbl_req.wdata = rnd();
  endtask

  // Requests at least two clocks apart, the closest spacing the window takes.
  // An idle count of 0 picks a random one.
  task automatic access (input bit write, input int word, input bit [31:0] wdata,
                         input int unsigned idle_clocks = 0);
    int unsigned idle;
    idle = (idle_clocks != 0) ? idle_clocks : (chance(25) ? 1 + rnd() % 5 : 1);
    request(write, word, wdata);
    repeat (idle) @(negedge clk);
  endtask

  task automatic drain();
    while (pending.size() != 0) @(negedge clk);
    @(negedge clk);
  endtask

  // Response of this clock
  function automatic void check_response();
    pending_t p;
    if (tbl_rsp.valid !== 1'b1) begin
      if (pending.size() != 0 && pending[0].due <= cycle) begin
        fail($sformatf("response to word 0x%05h", pending[0].word), "valid", "none");
      end
      return;
    end
    if (pending.size() == 0 || pending[0].due != cycle) begin
      fail("response", "none", "valid");
    end
    p = pending.pop_front();
    if (tbl_rsp.err !== p.err) begin
      fail($sformatf("error of word 0x%05h", p.word), $sformatf("%b", p.err), $sformatf(
           "%b", tbl_rsp.err));
    end
    if (p.known && tbl_rsp.rdata !== p.rdata) begin
      fail($sformatf("read of word 0x%05h", p.word), $sformatf("0x%08h", p.rdata), $sformatf(
           "0x%08h", tbl_rsp.rdata));
    end
  endfunction

  // ===========================================================================
  // Tree reads
  // ===========================================================================

  typedef struct {
    longint due;
    int     lane;
    int     tree;
    int     level;
    int     parent;
    bit     bank;
  } tree_read_t;

  tree_read_t tree_reads[$];

  // Level k of a tree reads the pair of its parent n, and level 6 the leaf row
  function automatic void tree_read(input int l, input int t, input int k, input int parent,
                                    input bit bank);
    tree_read_t r;
    r.due    = cycle + 1;
    r.lane   = l;
    r.tree   = t;
    r.level  = k;
    r.parent = parent;
    r.bank   = bank;
    if (k == 0) begin
      rd_en[l][0]   = 1'b1;
      rd_bank[l][0] = bank;
      rd_addr[l][0] = NODE_ADDR_W'(t);
    end else if (k < LEVELS) begin
      rd_en[l][k]   = 1'b1;
      rd_bank[l][k] = bank;
      rd_addr[l][k] = NODE_ADDR_W'((t << (k - 1)) | parent);
    end else begin
      leaf_rd_en[l]   = 1'b1;
      leaf_rd_bank[l] = bank;
      leaf_rd_addr[l] = NODE_ADDR_W'((t << (LEVELS - 1)) | parent);
    end
    tree_reads.push_back(r);
  endfunction

  function automatic void check_tree_reads();
    tree_read_t r;
    node_pair_t pair;
    node_t      root;
    leaf_row_t  row;
    int         word;
    while (tree_reads.size() != 0 && tree_reads[0].due == cycle) begin
      r = tree_reads.pop_front();
      if (r.level == 0) begin
        if (!node_known(r.bank, r.lane, r.tree, 0, 0)) continue;
        root = model_node(r.bank, r.lane, r.tree, 0, 0);
        if (rd_root[r.lane] !== root) begin
          fail($sformatf("root of lane %0d tree %0d bank %0d", r.lane, r.tree, r.bank), $sformatf(
               "%h", root), $sformatf("%h", rd_root[r.lane]));
        end
      end else if (r.level < LEVELS) begin
        if (!node_known(
            r.bank, r.lane, r.tree, r.level, 2 * r.parent
          ) || !node_known(
            r.bank, r.lane, r.tree, r.level, 2 * r.parent + 1
          )) begin
          continue;
        end
        pair.left  = model_node(r.bank, r.lane, r.tree, r.level, 2 * r.parent);
        pair.right = model_node(r.bank, r.lane, r.tree, r.level, 2 * r.parent + 1);
        if (rd_pair[r.lane][r.level] !== pair) begin
          fail($sformatf(
               "pair of lane %0d tree %0d level %0d parent %0d bank %0d",
               r.lane,
               r.tree,
               r.level,
               r.parent,
               r.bank
               ), $sformatf("%h", pair), $sformatf("%h", rd_pair[r.lane][r.level]));
        end
      end else begin
        word = leaf_word(r.lane, r.tree, r.parent);
        if (!m_word[r.bank].exists(word)) continue;
        row = leaf_row_t'(m_word[r.bank][word]);
        if (rd_leaf[r.lane] !== row) begin
          fail($sformatf(
               "leaf row of lane %0d tree %0d node %0d bank %0d", r.lane, r.tree, r.parent, r.bank),
               $sformatf("%h", row), $sformatf("%h", rd_leaf[r.lane]));
        end
      end
      n_tree_checks++;
    end
  endfunction

  function automatic void check_class();
    bit [31:0] word;
    for (int b = 0; b < 2; b++) begin
      for (int l = 0; l < int'(TREE_LANES); l++) begin
        if (!m_word[b].exists(LANE0 + LANE_WORDS * l + CLASS_OFF)) continue;
        word = m_word[b][LANE0+LANE_WORDS*l+CLASS_OFF];
        if (class_out[l][b] !== word[15:0]) begin
          fail($sformatf("class numbers of lane %0d bank %0d", l, b), $sformatf("%h", word[15:0]),
               $sformatf("%h", class_out[l][b]));
        end
      end
    end
  endfunction

  // Model-wide tables of both banks at the unit's outputs
  function automatic bit global_known(input bit bank, input int word, output bit [31:0] value);
    value = '0;
    if (!m_word[bank].exists(word)) return 1'b0;
    value = m_word[bank][word];
    return 1'b1;
  endfunction

  function automatic void check_global();
    bit [31:0] value;
    bit [31:0] high;
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < int'(N_CLASS); c++) begin
        if (global_known(b, GLOBAL0 + c, value) && base_out[b][c] !== value[23:0]) begin
          fail($sformatf("base score %0d bank %0d", c, b), $sformatf("%h", value[23:0]), $sformatf(
               "%h", base_out[b][c]));
        end
      end
      for (int j = 0; j < int'(N_CUTS); j++) begin
        if (global_known(b, CUT0 + 2 * j, value) && cut_out[b][j].thr !== value[23:0]) begin
          fail($sformatf("cut %0d threshold bank %0d", j, b), $sformatf("%h", value[23:0]),
               $sformatf("%h", cut_out[b][j].thr));
        end
        if (global_known(
            b, CUT0 + 2 * j + 1, value
          ) &&
            {cut_out[b][j].op_lt, cut_out[b][j].src_feat, cut_out[b][j].idx} !== value[9:0]) begin
          fail($sformatf("cut %0d configuration bank %0d", j, b), $sformatf("%h", value[9:0]),
               $sformatf("%h", {cut_out[b][j].op_lt, cut_out[b][j].src_feat, cut_out[b][j].idx}));
        end
      end
      for (int i = 0; i < int'(N_TRIG); i++) begin
        if (global_known(b, TRIG0 + 4 * i, value) && trig_out[b][i].mask[31:0] !== value) begin
          fail($sformatf("trigger %0d mask 31:0 bank %0d", i, b), $sformatf("%h", value), $sformatf(
               "%h", trig_out[b][i].mask[31:0]));
        end
        if (global_known(b, TRIG0 + 4 * i + 1, high) && trig_out[b][i].mask[63:32] !== high) begin
          fail($sformatf("trigger %0d mask 63:32 bank %0d", i, b), $sformatf("%h", high), $sformatf(
               "%h", trig_out[b][i].mask[63:32]));
        end
        if (global_known(b, TRIG0 + 4 * i + 2, value) && trig_out[b][i].mode_or !== value[0]) begin
          fail($sformatf("trigger %0d mode bank %0d", i, b), $sformatf("%b", value[0]), $sformatf(
               "%b", trig_out[b][i].mode_or));
        end
        if (global_known(b, PRESCALE0 + i, value) && prescale_out[b][i] !== value[15:0]) begin
          fail($sformatf("prescale %0d bank %0d", i, b), $sformatf("%h", value[15:0]), $sformatf(
               "%h", prescale_out[b][i]));
        end
      end
    end
  endfunction

  // Random reads of the bank that the window does not address, one a clock
  // per lane, walking random paths
  bit tree_traffic;

  function automatic void drive_tree_reads();
    rd_en = '0;
    rd_bank = '0;
    rd_addr = '0;
    leaf_rd_en = '0;
    leaf_rd_bank = '0;
    leaf_rd_addr = '0;
    if (!tree_traffic || !rst_n) return;
    for (int l = 0; l < int'(TREE_LANES); l++) begin
      int k;
      int parent;
      k = int'(rnd() % (LEVELS + 1));
      parent = 0;
      if (k == LEVELS) parent = int'(rnd() % (1 << (LEVELS - 1)));
      else if (k != 0) parent = int'(rnd() % (1 << (k - 1)));
      tree_read(l, int'(rnd() % TREES_PER_LANE), k, parent, bank_sel);
    end
  endfunction

  // Edge step: outputs sampled before each rising edge, inputs set after it
  always @(negedge clk) begin
    if (rst_n) begin
      check_response();
      check_tree_reads();
      if (pending.size() == 0) begin
        check_class();
        check_global();
      end
    end else begin
      pending.delete();
      tree_reads.delete();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    #1 drive_tree_reads();
  end

  // ===========================================================================
  // Words of the window
  // ===========================================================================

  int valid_words[$];

  function automatic void list_words();
    for (int l = 0; l < int'(TREE_LANES); l++) begin
      for (int t = 0; t < int'(TREES_PER_LANE); t++) begin
        for (int k = 0; k < int'(LEVELS); k++) begin
          for (int n = 0; n < (1 << k); n++) begin
            valid_words.push_back(node_word(l, t, k, n, 0));
            valid_words.push_back(node_word(l, t, k, n, 1));
          end
        end
        for (int n = 0; n < 32; n++) valid_words.push_back(leaf_word(l, t, n));
      end
      valid_words.push_back(LANE0 + LANE_WORDS * l + CLASS_OFF);
    end
    for (int w = GLOBAL0; w < PRESCALE0 + 64; w++) begin
      if (word_kind(w) != W_REFUSED) valid_words.push_back(w);
    end
  endfunction

  // Refused words next to the listed ones and across the window
  function automatic int refused_word();
    int lane;
    case (rnd() % 10)
      0: return int'(rnd() % GLOBAL0);
      1:
      return LANE0 + LANE_WORDS * int'(rnd() % TREE_LANES) + TREE_WORDS * int'(rnd() % 8) +
             126 + int'(rnd() % 2);
      2:
      return LANE0 + LANE_WORDS * int'(rnd() % TREE_LANES) + CLASS_OFF + 1 +
             int'(rnd() % (LANE_WORDS - CLASS_OFF - 1));
      3: begin
        lane = int'(TREE_LANES) + int'(rnd() % (32 - TREE_LANES));
        return LANE0 + LANE_WORDS * lane + int'(rnd() % LANE_WORDS);
      end
      4: return GLOBAL0 + 4 + int'(rnd() % (CUT0 - GLOBAL0 - 4));
      5: return TRIG0 + 4 * int'(rnd() % 64) + 3;
      6: begin
        if (chance(50)) return PRESCALE0 + 64 + int'(rnd() % (TRACK0 - PRESCALE0 - 64));
        return TRACK0 + TRACK_WORDS + int'(rnd() % (LANE0 - TRACK0 - TRACK_WORDS));
      end
      7: return CUT0 + 128 + int'(rnd() % (TRIG0 - CUT0 - 128));
      8: return LANE0 - 1;
      default: return LANE0 + LANE_WORDS * int'(rnd() % TREE_LANES) + LANE_WORDS - 1;
    endcase
  endfunction

  function automatic int random_valid_word();
    return valid_words[rnd()%valid_words.size()];
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  task automatic reset_for(input int unsigned clocks);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every word of the addressed bank written once in random order, then read back
  task automatic fill_bank();
    int order[$];
    order = valid_words;
    order.shuffle();
    foreach (order[i]) access (1'b1, order[i], rnd());
    order.shuffle();
    foreach (order[i]) access (1'b0, order[i], 32'h0);
    drain();
  endtask

  // Single words of one node of a pair rewritten in random order, each pair read
  // back whole, at the closest request spacing and with gaps
  task automatic test_pair_words();
    int words[$];
    int l;
    int t;
    int k;
    int n;
    for (int rep = 0; rep < 400; rep++) begin
      l = int'(rnd() % TREE_LANES);
      t = int'(rnd() % TREES_PER_LANE);
      k = int'(rnd() % LEVELS);
      n = int'(rnd() % (1 << k)) & ~1;
      words.delete();
      for (int s = 0; s < ((k == 0) ? 1 : 2); s++) begin
        for (int h = 0; h < 2; h++) words.push_back(node_word(l, t, k, n + s, h));
      end
      words.shuffle();
      for (int i = 0; i < 1 + int'(rnd() % 2); i++) begin
        access (1'b1, words[i], rnd(), chance(50) ? 1 : 0);
        if (chance(50)) access (1'b0, words[rnd()%words.size()], 32'h0, 1);
      end
      foreach (words[i]) access (1'b0, words[i], 32'h0, 1);
    end
    drain();
  endtask

  task automatic test_refused();
    int word;
    for (int i = 0; i < 600; i++) begin
      word = refused_word();
      if (word_kind(word) != W_REFUSED)
        fail("refused word list", "refused", $sformatf("0x%05h", word));
      access (chance(50), word, rnd());
    end
    drain();
    foreach (valid_words[i]) if (chance(10)) access (1'b0, valid_words[i], 32'h0);
    drain();
  endtask

  task automatic test_random();
    int word;
    for (int i = 0; i < int'(RANDOM_OPS); i++) begin
      word = chance(90) ? random_valid_word() : refused_word();
      access (chance(50), word, rnd());
      if (chance(1)) begin
        drain();
        bank_sel = !bank_sel;
        @(negedge clk);
      end
      if (chance(1)) begin
        drain();
        reset_for(1 + rnd() % 3);
      end
    end
    drain();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rng_seed(32'h6A09_E667);
    tbl_req = '0;
    bank_sel = 1'b0;
    tree_traffic = 1'b0;
    rst_n = 1'b0;
    list_words();
    @(negedge clk);
    reset_for(4);

    // Bank 1, then bank 0 while events read bank 1
    fill_bank();
    bank_sel = 1'b1;
    tree_traffic = 1'b1;
    @(negedge clk);
    fill_bank();
    test_pair_words();

    // Back to bank 1, with bank 0 under tree reads
    bank_sel = 1'b0;
    @(negedge clk);
    test_pair_words();
    test_refused();
    test_random();
    reset_for(2);
    test_random();

    $display("%0d reads, %0d writes, %0d refused, %0d tree reads checked", n_reads, n_writes,
             n_refused, n_tree_checks);
    $display("TEST PASSED (%0d cycles)", cycle);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
