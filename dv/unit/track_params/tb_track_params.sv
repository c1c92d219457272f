// =============================================================================
// tb_track_params.sv : track parameter and cut words of the model bank
// =============================================================================

module tb_track_params;
  import gv_pkg::*;
  import tb_rng_pkg::*;

  localparam int unsigned TREE_LANES = 1;
  localparam int unsigned BUILDS = 2;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned RANDOM_OPS = 30_000;
  localparam int unsigned RSP_CLOCKS = 3;

  // Builds: track lanes in, track lanes left out
  localparam bit [BUILDS-1:0] TRACKS = 2'b01;

  // Model-wide words of the table window, in words of the byte address / 4
  localparam int CUT0 = 'hC040;
  localparam int PRESCALE0 = 'hC200;
  localparam int TRACK0 = 'hC300;
  localparam int TRACK_WORDS = 8;
  localparam int LANE0 = 'h10000;

  // Bits a word keeps, the others read as zero
  localparam bit [31:0] SELECT_BITS = 32'h03FF_0077;
  localparam bit [31:0] CODE_BITS = 32'h0000_0FFF;
  localparam bit [31:0] CUT_THR_BITS = 32'h00FF_FFFF;
  localparam bit [31:0] CUT_CFG_BITS = 32'h0000_03FF;
  localparam bit [31:0] PRESCALE_BITS = 32'h0000_FFFF;

  // ===========================================================================
  // Clock and units
  // ===========================================================================

  logic clk;
  logic rst_n;
  logic bank_sel;
  tbl_req_t tbl_req;
  tbl_rsp_t [BUILDS-1:0] tbl_rsp;
  cut_t [BUILDS-1:0][1:0][N_CUTS-1:0] cut_out;
  logic [BUILDS-1:0][1:0][N_TRIG-1:0][PRESCALE_W-1:0] prescale_out;
  track_params_t [BUILDS-1:0][1:0] track_out;

  initial clk = 1'b0;
  always #5 clk = !clk;

  for (genvar b = 0; b < BUILDS; b++) begin : g_build
    gv_model_bank #(
      .TREE_LANES(TREE_LANES),
      .TRACK_EN  (TRACKS[b])
    ) u_model_bank (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_bank_sel    (bank_sel),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp[b]),
      .i_run_en      (1'b0),
      .i_run_stop    (1'b0),
      .i_evt_marker  (1'b0),
      .i_evt_tag     ('0),
      .i_open_ready  (1'b0),
      .i_tag_next    ('0),
      .i_run_first   (1'b0),
      .o_evt_bank    (),
      .i_open        (1'b0),
      .i_open_tag    ('0),
      .i_dec_valid   (1'b0),
      .i_swap_cmd    ('0),
      .o_swap_refuse (),
      .o_swap_commit (),
      .o_swap_state  (),
      .i_rd_en       ('0),
      .i_rd_bank     ('0),
      .i_rd_addr     ('0),
      .i_leaf_rd_en  ('0),
      .i_leaf_rd_bank('0),
      .i_leaf_rd_addr('0),
      .o_rd_root     (),
      .o_rd_pair     (),
      .o_rd_leaf     (),
      .o_class       (),
      .o_base        (),
      .o_cut         (cut_out[b]),
      .o_trig        (),
      .o_prescale    (prescale_out[b]),
      .o_track_params(track_out[b])
    );
  end

  // ===========================================================================
  // Reference model, written from the table window of the specification
  // ===========================================================================

  typedef enum int {
    W_REFUSED,
    W_TRACK_SELECT,
    W_TRACK_CODE,
    W_CUT_THR,
    W_CUT_CFG,
    W_PRESCALE
  } word_e;

  // Known contents per build, bank and word
  bit          [31:0] m_word         [BUILDS] [2][int];
  longint             cycle = 0;
  int unsigned        n_reads;
  int unsigned        n_writes;
  int unsigned        n_refused;
  int unsigned        n_track_reads  [BUILDS];
  int unsigned        n_param_checks;
  int unsigned        n_resets;

  function automatic void fail(input string what, input string expected, input string seen);
    $fatal(1, "[cycle %0d] %s\n  expected: %s\n  seen:     %s", cycle, what, expected, seen);
  endfunction

  function automatic word_e word_kind(input int word);
    if (word == TRACK0) return W_TRACK_SELECT;
    if (word > TRACK0 && word < TRACK0 + TRACK_WORDS) return W_TRACK_CODE;
    if (word >= CUT0 && word < CUT0 + 2 * N_CUTS) return (word % 2 == 0) ? W_CUT_THR : W_CUT_CFG;
    if (word >= PRESCALE0 && word < PRESCALE0 + N_TRIG) return W_PRESCALE;
    return W_REFUSED;
  endfunction

  function automatic bit [31:0] word_bits(input word_e kind);
    case (kind)
      W_TRACK_SELECT: return SELECT_BITS;
      W_TRACK_CODE:   return CODE_BITS;
      W_CUT_THR:      return CUT_THR_BITS;
      W_CUT_CFG:      return CUT_CFG_BITS;
      W_PRESCALE:     return PRESCALE_BITS;
      default:        return 32'h0;
    endcase
  endfunction

  function automatic bit is_track(input word_e kind);
    return kind == W_TRACK_SELECT || kind == W_TRACK_CODE;
  endfunction

  // A build without track lanes stores no track word, and each reads zero
  function automatic bit word_known(input int b, input bit bank, input int word,
                                    output bit [31:0] value);
    value = '0;
    if (is_track(word_kind(word)) && !TRACKS[b]) return 1'b1;
    if (!m_word[b][bank].exists(word)) return 1'b0;
    value = m_word[b][bank][word];
    return 1'b1;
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

  pending_t pending[BUILDS][$];

  // One request in the coming clock, checked against the model when it is answered
  task automatic request(input bit write, input int word, input bit [31:0] wdata);
    pending_t p;
    word_e    kind;
    bit       bank;
    kind = word_kind(word);
    bank = !bank_sel;
    for (int b = 0; b < int'(BUILDS); b++) begin
      p.due   = cycle + RSP_CLOCKS;
      p.write = write;
      p.word  = word;
      p.err   = (kind == W_REFUSED);
      p.known = !write && !p.err && word_known(b, bank, word, p.rdata);
      if (write && !p.err && (TRACKS[b] || !is_track(kind))) begin
        m_word[b][bank][word] = wdata & word_bits(kind);
      end
      if (p.known && is_track(kind)) n_track_reads[b]++;
      pending[b].push_back(p);
    end
    if (write) n_writes++;
    else n_reads++;
    if (kind == W_REFUSED) n_refused++;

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

  // Requests at least two clocks apart, the closest spacing the window takes
  task automatic access (input bit write, input int word, input bit [31:0] wdata);
    request(write, word, wdata);
    repeat (chance(25) ? 1 + rnd() % 4 : 1) @(negedge clk);
  endtask

  function automatic bit idle();
    for (int b = 0; b < int'(BUILDS); b++) if (pending[b].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain();
    while (!idle()) @(negedge clk);
    @(negedge clk);
  endtask

  function automatic void check_response(input int b);
    pending_t p;
    if (tbl_rsp[b].valid !== 1'b1) begin
      if (pending[b].size() != 0 && pending[b][0].due <= cycle) begin
        fail($sformatf("build %0d response to word 0x%05h", b, pending[b][0].word), "valid",
             "none");
      end
      return;
    end
    if (pending[b].size() == 0 || pending[b][0].due != cycle) begin
      fail($sformatf("build %0d response", b), "none", "valid");
    end
    p = pending[b].pop_front();
    if (tbl_rsp[b].err !== p.err) begin
      fail($sformatf("build %0d error of word 0x%05h", b, p.word), $sformatf("%b", p.err),
           $sformatf("%b", tbl_rsp[b].err));
    end
    if (p.known && tbl_rsp[b].rdata !== p.rdata) begin
      fail($sformatf("build %0d read of word 0x%05h", b, p.word), $sformatf("0x%08h", p.rdata),
           $sformatf("0x%08h", tbl_rsp[b].rdata));
    end
  endfunction

  // ===========================================================================
  // Table outputs
  // ===========================================================================

  // Every field of a bank's parameters whose word is known
  function automatic void check_params(input int b, input bit bank);
    bit            [31:0] value;
    track_params_t        seen;
    seen = track_out[b][bank];
    if (word_known(b, bank, TRACK0, value)) begin
      if (seen.min_stubs !== value[2:0] || seen.max_chi2 !== value[6:4] ||
          seen.weight_clip !== value[25:16]) begin
        fail($sformatf("build %0d bank %0d track selection", b, bank), $sformatf(
             "stubs %0d chi2 %0d clip %0d", value[2:0], value[6:4], value[25:16]), $sformatf(
             "stubs %0d chi2 %0d clip %0d", seen.min_stubs, seen.max_chi2, seen.weight_clip));
      end
      n_param_checks++;
    end
    for (int r = 0; r < int'(ETA_REGIONS) - 1; r++) begin
      if (word_known(b, bank, TRACK0 + 1 + r, value) && seen.eta_bound[r] !== value[11:0]) begin
        fail($sformatf("build %0d bank %0d eta bound %0d", b, bank, r), $sformatf("%0d", value[11:0]
             ), $sformatf("%0d", seen.eta_bound[r]));
      end
    end
    for (int r = 0; r < int'(ETA_REGIONS); r++) begin
      if (word_known(b, bank, TRACK0 + 4 + r, value) && seen.assoc_window[r] !== value[11:0]) begin
        fail($sformatf("build %0d bank %0d association window %0d", b, bank, r), $sformatf(
             "%0d", value[11:0]), $sformatf("%0d", seen.assoc_window[r]));
      end
    end
  endfunction

  function automatic void check_cuts(input int b, input bit bank);
    bit   [31:0] value;
    cut_t        seen;
    for (int j = 0; j < int'(N_CUTS); j++) begin
      seen = cut_out[b][bank][j];
      if (word_known(
          b, bank, CUT0 + 2 * j + 1, value
        ) &&
          (seen.idx !== value[7:0] || seen.src_feat !== value[8] || seen.op_lt !== value[9])) begin
        fail($sformatf("build %0d bank %0d cut %0d configuration", b, bank, j), $sformatf(
             "index %0d src %0d op %0d", value[7:0], value[8], value[9]), $sformatf(
             "index %0d src %0d op %0d", seen.idx, seen.src_feat, seen.op_lt));
      end
      if (word_known(b, bank, CUT0 + 2 * j, value) && seen.thr !== value[23:0]) begin
        fail($sformatf("build %0d bank %0d cut %0d threshold", b, bank, j), $sformatf(
             "%h", value[23:0]), $sformatf("%h", seen.thr));
      end
    end
    for (int i = 0; i < int'(N_TRIG); i++) begin
      if (word_known(
          b, bank, PRESCALE0 + i, value
        ) && prescale_out[b][bank][i] !== value[15:0]) begin
        fail($sformatf("build %0d bank %0d prescale %0d", b, bank, i), $sformatf("%h", value[15:0]),
             $sformatf("%h", prescale_out[b][bank][i]));
      end
    end
  endfunction

  // Edge step: outputs sampled before each rising edge, inputs set after it
  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < int'(BUILDS); b++) begin
        check_response(b);
        if (idle()) begin
          for (int bank = 0; bank < 2; bank++) begin
            check_params(b, 1'(bank));
            check_cuts(b, 1'(bank));
          end
        end
      end
    end else begin
      for (int b = 0; b < int'(BUILDS); b++) pending[b].delete();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Words
  // ===========================================================================

  int valid_words[$];

  function automatic void list_words();
    for (int w = CUT0; w < TRACK0 + TRACK_WORDS; w++) begin
      if (word_kind(w) != W_REFUSED) valid_words.push_back(w);
    end
  endfunction

  // One of the eight track words
  function automatic int track_word();
    return TRACK0 + int'(rnd() % TRACK_WORDS);
  endfunction

  // Refused words around the track words and the prescales
  function automatic int refused_word();
    case (rnd() % 4)
      0: return PRESCALE0 + N_TRIG + int'(rnd() % (TRACK0 - PRESCALE0 - N_TRIG));
      1: return TRACK0 + TRACK_WORDS + int'(rnd() % 8);
      2: return TRACK0 + TRACK_WORDS + int'(rnd() % (LANE0 - TRACK0 - TRACK_WORDS));
      default: return TRACK0 - 1;
    endcase
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  task automatic reset_for(input int unsigned clocks);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
    n_resets++;
  endtask

  // Every track word of the addressed bank written, then read back, in order
  // and then in random order
  task automatic fill_track_words();
    int order[$];
    for (int w = 0; w < TRACK_WORDS; w++) access (1'b1, TRACK0 + w, rnd());
    for (int w = 0; w < TRACK_WORDS; w++) access (1'b0, TRACK0 + w, 32'h0);
    for (int w = 0; w < TRACK_WORDS; w++) order.push_back(TRACK0 + w);
    order.shuffle();
    foreach (order[i])
      access (1'b1, order[i], chance(50) ? rnd() : rnd() & word_bits(word_kind(order[i])));
    order.shuffle();
    foreach (order[i]) access (1'b0, order[i], 32'h0);
    drain();
  endtask

  // Cut configuration words with every index, source and operator
  task automatic cut_words();
    for (int j = 0; j < int'(N_CUTS); j++) begin
      access (1'b1, CUT0 + 2 * j + 1,
              (rnd() & ~32'h3FF) | 32'((4 * j + int'(rnd() % 4)) % 256) | (rnd() & 32'h300));
      access (1'b1, CUT0 + 2 * j, rnd());
    end
    for (int j = 0; j < int'(N_CUTS); j++) access (1'b0, CUT0 + 2 * j + 1, 32'h0);
    drain();
  endtask

  task automatic test_random();
    int word;
    int pick;
    for (int i = 0; i < int'(RANDOM_OPS); i++) begin
      pick = int'(rnd() % 10);
      if (pick < 5) word = track_word();
      else if (pick < 9) word = valid_words[rnd()%valid_words.size()];
      else word = refused_word();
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
    rng_seed(32'hBB67_AE85);
    tbl_req = '0;
    bank_sel = 1'b0;
    rst_n = 1'b0;
    n_reads = 0;
    n_writes = 0;
    n_refused = 0;
    n_param_checks = 0;
    n_resets = 0;
    for (int b = 0; b < int'(BUILDS); b++) n_track_reads[b] = 0;
    list_words();
    @(negedge clk);
    reset_for(4);

    // Bank 1, then bank 0, each with the other bank's words in place
    fill_track_words();
    cut_words();
    bank_sel = 1'b1;
    @(negedge clk);
    fill_track_words();
    cut_words();

    // Contents survive a reset, and a read in the first clock after it sees them
    reset_for(3);
    for (int w = 0; w < TRACK_WORDS; w++) access (1'b0, TRACK0 + w, 32'h0);
    drain();
    bank_sel = 1'b0;
    reset_for(1);
    for (int w = 0; w < TRACK_WORDS; w++) access (1'b0, TRACK0 + w, 32'h0);
    drain();

    test_random();

    if (n_param_checks == 0 || n_track_reads[0] < 1000 || n_track_reads[1] < 1000 ||
        n_refused == 0 || n_resets < 3)
      $fatal(
        1,
        "too few checks: parameters %0d, track reads %0d and %0d, refused %0d, resets %0d",
        n_param_checks,
        n_track_reads[0],
        n_track_reads[1],
        n_refused,
        n_resets
      );
    $display("%0d reads, %0d writes, %0d refused, %0d resets", n_reads, n_writes, n_refused,
             n_resets);
    $display("track word reads checked %0d, without track lanes %0d; parameter checks %0d",
             n_track_reads[0], n_track_reads[1], n_param_checks);
    $display("TEST PASSED (%0d cycles)", cycle);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
