// =============================================================================
// gv_readout_formal.sv : proof harness of the record FIFO and DAQ stream
// =============================================================================

module gv_readout_formal
  import gv_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_offer,
  input logic [            1:0] i_symbol,
  input logic [DAQ_COUNT_W-1:0] i_water_high,
  input logic [DAQ_COUNT_W-1:0] i_water_low,
  input logic                   i_cnt_clr,
  input logic                   i_tready
);

  // Record symbols of the two-symbol argument
  localparam logic [1:0] SYM_OTHER = 2'd0;
  localparam logic [1:0] SYM_A = 2'd1;
  localparam logic [1:0] SYM_B = 2'd2;
  localparam int unsigned RECORDS = DAQ_RECORDS;
  localparam int unsigned BEAT_W = 2;
  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(REC_BEATS - 1);

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // A record holds its value for its four write clocks, so records are at
  // least four clocks apart here. Events are eight apart in the block, so
  // this covers more traffic than the block can send.
  logic                          first_r = 1'b1;
  logic          [          1:0] gap_r;
  logic          [          1:0] symbol_r;
  logic                          rec_valid;
  decision_rec_t                 rec;
  logic          [EVT_NUM_W-1:0] rec_number;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  assign rec_valid = i_offer && (gap_r == '0) && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (rec_valid) begin
      gap_r    <= 2'd3;
      symbol_r <= i_symbol;
    end else if (gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  logic [1:0] symbol;

  assign symbol = rec_valid ? i_symbol : symbol_r;

  // Only the symbol and one marker bit per beat are non-zero
  always_comb begin
    rec                    = '0;
    rec.tag                = TAG_W'(symbol);
    rec.accept             = 1'b1;
    rec.prescaled          = N_TRIG'(1);
    rec.scores[0]          = SCORE_W'(symbol);
    rec.scores[3]          = SCORE_W'(1);
    rec.vertex.peak        = WINDOW_SUM_W'(symbol);
    rec.vertex.assoc_count = TRACK_COUNT_W'(1);
    rec_number             = EVT_NUM_W'(symbol);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic [      DAQ_W-1:0] tdata;
  logic                   tvalid;
  logic                   tlast;
  logic                   busy;
  logic [DAQ_COUNT_W-1:0] held;
  logic [      CNT_W-1:0] drops;

  gv_readout u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rec_valid (rec_valid),
    .i_rec       (rec),
    .i_rec_number(rec_number),
    .i_water_high(i_water_high),
    .i_water_low (i_water_low),
    .i_cnt_clr   (i_cnt_clr),
    .o_tdata     (tdata),
    .o_tvalid    (tvalid),
    .i_tready    (i_tready),
    .o_tlast     (tlast),
    .o_busy      (busy),
    .o_held      (held),
    .o_drops     (drops)
  );

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  logic                   take;
  logic [     BEAT_W-1:0] out_beat_r;
  logic                   leave;
  logic                   accept;
  logic                   drop;
  logic [DAQ_COUNT_W-1:0] held_r;
  logic [DAQ_COUNT_W-1:0] held_nxt;
  logic                   busy_r;
  logic [      CNT_W-1:0] drops_r;

  assign take     = tvalid && i_tready;
  assign leave    = take && (out_beat_r == BEAT_LAST);
  assign accept   = rec_valid && (held_r != DAQ_COUNT_W'(RECORDS));
  assign drop     = rec_valid && (held_r == DAQ_COUNT_W'(RECORDS));
  assign held_nxt = held_r + DAQ_COUNT_W'(accept) - DAQ_COUNT_W'(leave);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beat_r <= '0;
      held_r     <= '0;
      busy_r     <= 1'b0;
    end else begin
      if (take) out_beat_r <= (out_beat_r == BEAT_LAST) ? '0 : out_beat_r + 1'b1;
      held_r <= held_nxt;
      if (held_nxt >= i_water_high) begin
        busy_r <= 1'b1;
      end else if (held_nxt <= i_water_low) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cnt_clr) begin
      drops_r <= '0;
    end else if (drop) begin
      drops_r <= drops_r + 1'b1;
    end
  end

  // ===========================================================================
  // Symbols in and out
  // ===========================================================================

  // A is the first marked record taken in and B a later one. Marked records
  // are offered only when they will be taken in.
  logic       a_in_r;
  logic       b_in_r;
  logic       a_out_r;
  logic       b_out_r;
  logic [1:0] out_symbol_r;
  logic [1:0] out_symbol;

  always @(posedge i_clk) begin
    if (rec_valid && (i_symbol != SYM_OTHER)) assume (accept);
    if (rec_valid && (i_symbol == SYM_A)) assume (!a_in_r);
    if (rec_valid && (i_symbol == SYM_B)) assume (a_in_r && !b_in_r);
    if (rec_valid) assume (i_symbol != 2'd3);
  end

  // The symbol of the record on the port, read from its beat 0
  assign out_symbol = (out_beat_r == '0) ? tdata[113:112] : out_symbol_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_in_r  <= 1'b0;
      b_in_r  <= 1'b0;
      a_out_r <= 1'b0;
      b_out_r <= 1'b0;
    end else begin
      if (rec_valid && (i_symbol == SYM_A)) a_in_r <= 1'b1;
      if (rec_valid && (i_symbol == SYM_B)) b_in_r <= 1'b1;
      if (leave && (out_symbol == SYM_A)) a_out_r <= 1'b1;
      if (leave && (out_symbol == SYM_B)) b_out_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && (out_beat_r == '0)) out_symbol_r <= tdata[113:112];
  end

  // Expected beat of a record with a given symbol, from the record layout
  function automatic logic [DAQ_W-1:0] beat_word(input logic [1:0] beat, input logic [1:0] sym);
    logic [DAQ_W-1:0] word;
    word = '0;
    case (beat)
      2'd0: begin
        word[127:112] = 16'(sym);
        word[72]      = 1'b1;
      end
      2'd1: begin
        word[0]     = 1'b1;
        word[95:64] = 32'(sym);
      end
      2'd2: begin
        word[32]    = 1'b1;
        word[95:64] = 32'(sym);
      end
      default: begin
        word[56]    = 1'b1;
        word[48:32] = 17'(sym);
      end
    endcase
    return word;
  endfunction

  // ===========================================================================
  // First presentation
  // ===========================================================================

  // A record that arrives with nothing held is on the port three edges later
  logic [2:0] present_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_due_r <= '0;
    end else begin
      present_due_r <= {present_due_r[1:0], accept && (held_r == '0)};
    end
  end


  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // Where each held beat is: in the RAM, being fetched, in the output queue,
  // already taken, or not yet written. Words are numbered by RAM address.
  localparam int unsigned WORDS = DAQ_RECORDS * REC_BEATS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned FILL_W = 8;

  logic [WORD_W-1:0] a_word_r;
  logic [WORD_W-1:0] b_word_r;
  logic [FILL_W-1:0] beats_written;
  logic [FILL_W-1:0] beats_queued;
  logic [WORD_W-1:0] head_word;
  logic [WORD_W-1:0] second_word;
  logic [WORD_W-1:0] fetch_word;
  logic [WORD_W-1:0] next_word;
  logic [WORD_W-1:0] oldest_word;
  logic [WORD_W-1:0] a_offset;
  logic [WORD_W-1:0] b_offset;

  always_ff @(posedge i_clk) begin
    if (rec_valid && (i_symbol == SYM_A) && accept) a_word_r <= u_dut.write_word_r;
    if (rec_valid && (i_symbol == SYM_B) && accept) b_word_r <= u_dut.write_word_r;
  end

  function automatic logic [WORD_W-1:0] word_back(input logic [WORD_W-1:0] word,
                                                  input int unsigned back);
    return WORD_W'((int'(word) + WORDS - back) % WORDS);
  endfunction

  // Symbol of the record that owns a word, while that record is held
  function automatic logic [1:0] word_symbol(input logic [WORD_W-1:0] word);
    logic [1:0] sym;
    sym = SYM_OTHER;
    for (int k = 0; k < REC_BEATS; k++) begin
      if (a_in_r && !a_out_r && (word == WORD_W'((int'(a_word_r) + k) % WORDS))) sym = SYM_A;
      if (b_in_r && !b_out_r && (word == WORD_W'((int'(b_word_r) + k) % WORDS))) sym = SYM_B;
    end
    return sym;
  endfunction

  assign beats_written = FILL_W'(u_dut.write_more_r ? (REC_BEATS - int'(u_dut.write_beat_r)) : 0);
  assign beats_queued  = FILL_W'(u_dut.words_r) + FILL_W'(u_dut.fetch_r) + FILL_W'(u_dut.head_valid_r) +
      FILL_W'(u_dut.second_valid_r) + FILL_W'(out_beat_r) + beats_written;
  assign fetch_word = word_back(u_dut.read_word_r, 1);
  assign second_word = word_back(u_dut.read_word_r, 1 + int'(u_dut.fetch_r));
  assign head_word = word_back(
    u_dut.read_word_r, 1 + int'(u_dut.fetch_r) + int'(u_dut.second_valid_r)
  );
  assign next_word     = u_dut.head_valid_r ? head_word : u_dut.fetch_r ? fetch_word : u_dut.read_word_r;
  assign oldest_word = word_back(next_word, int'(out_beat_r));
  assign a_offset = word_back(a_word_r, int'(oldest_word));
  assign b_offset = word_back(b_word_r, int'(oldest_word));

  always @(posedge i_clk) begin
    if (!first_r && i_rst_n) begin
      assert (u_dut.held_r == held_r);
      assert (beats_queued == FILL_W'(REC_BEATS) * FILL_W'(held_r));
      assert (u_dut.words_r <= WORDS);
      assert ((u_dut.write_word_r < WORDS) && (u_dut.read_word_r < WORDS));
      assert (WORD_W'((int'(u_dut.write_word_r) + WORDS - int'(u_dut.read_word_r)) % WORDS) ==
              WORD_W'(int'(u_dut.words_r) % WORDS));
      assert (int'(u_dut.read_word_r) % REC_BEATS == int'(u_dut.read_beat_r));
      assert (int'(u_dut.write_word_r) % REC_BEATS == (u_dut.write_more_r ? int'(u_dut.write_beat_r) : 0));
      if (u_dut.second_valid_r) assert (u_dut.head_valid_r);
      if (u_dut.head_valid_r) begin
        assert (int'(head_word) % REC_BEATS == int'(out_beat_r));
        assert (u_dut.head_last_r == (out_beat_r == BEAT_LAST));
        assert (u_dut.head_data_r == beat_word(out_beat_r, word_symbol(head_word)));
      end
      if (u_dut.second_valid_r) begin
        assert (u_dut.second_last_r == (int'(second_word) % REC_BEATS == REC_BEATS - 1));
        assert (u_dut.second_data_r == beat_word(
          2'(int'(second_word) % REC_BEATS), word_symbol(second_word)
        ));
      end
      if (u_dut.fetch_r) begin
        assert (u_dut.fetch_last_r == (int'(fetch_word) % REC_BEATS == REC_BEATS - 1));
        assert (u_dut.u_ram.read_r);
        assert (u_dut.u_ram.rdata_r == beat_word(
          2'(int'(fetch_word) % REC_BEATS), word_symbol(fetch_word)
        ));
      end
      if (!u_dut.head_valid_r)
        assert (!u_dut.fetch_r || (out_beat_r == 2'(int'(fetch_word) % REC_BEATS)));
      for (int w = 0; w < WORDS; w++) begin
        if (WORD_W'((w + WORDS - int'(u_dut.read_word_r)) % WORDS) < WORD_W'(u_dut.words_r % WORDS) ||
            ((u_dut.words_r == WORDS) && 1'b1)) begin
          assert (u_dut.u_ram.mem_r[w] == beat_word(2'(w % REC_BEATS), word_symbol(WORD_W'(w))));
        end
      end
      assert (out_beat_r <= BEAT_LAST);
      if (out_beat_r != '0) assert (out_symbol_r == word_symbol(next_word));

      // The marked records sit in arrival order among the held records
      if (a_in_r) assert (int'(a_word_r) % REC_BEATS == 0);
      if (b_in_r) assert ((int'(b_word_r) % REC_BEATS == 0) && a_in_r);
      if (b_out_r) assert (a_out_r && b_in_r);
      if (a_out_r) assert (a_in_r);
      if (a_in_r && !a_out_r) assert (FILL_W'(a_offset) < FILL_W'(REC_BEATS) * FILL_W'(held_r));
      if (b_in_r && !b_out_r) assert (FILL_W'(b_offset) < FILL_W'(REC_BEATS) * FILL_W'(held_r));
      if (a_in_r && !a_out_r && b_in_r) assert (a_offset < b_offset);
      if (u_dut.write_more_r) begin
        assert (gap_r == 2'(REC_BEATS - int'(u_dut.write_beat_r)));
        assert (symbol_r == word_symbol(word_back(u_dut.write_word_r, int'(u_dut.write_beat_r))));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic             past_valid_r;
  logic             tvalid_r;
  logic             tready_r;
  logic [DAQ_W-1:0] tdata_r;
  logic             tlast_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n && !first_r;
    tvalid_r     <= tvalid;
    tready_r     <= i_tready;
    tdata_r      <= tdata;
    tlast_r      <= tlast;
  end

  always @(posedge i_clk) begin
    if (first_r) assume (!i_rst_n);

    if (!i_rst_n) begin
      assert (!tvalid && !busy);
    end

    if (!first_r && i_rst_n) begin
      // Held count, busy and drops
      assert (held == held_r);
      assert (busy == busy_r);
      assert (drops == drops_r);
      assert (held_r <= DAQ_COUNT_W'(RECORDS));

      // Stream rules
      if (!tvalid) assert ((tdata == '0) && !tlast);
      if (tvalid) assert (tlast == (out_beat_r == BEAT_LAST));
      if (tvalid) assert (tdata == beat_word(out_beat_r, out_symbol));
      if (present_due_r[2]) assert (tvalid);

      // Nothing leaves that was not held
      if (leave) assert (held_r != '0);

      // Order, loss and duplication of the two marked records
      if (leave && (out_symbol == SYM_A)) assert (a_in_r && !a_out_r);
      if (leave && (out_symbol == SYM_B)) assert (b_in_r && !b_out_r && a_out_r);
      if (a_in_r && !a_out_r) assert (held_r != '0);
      if (b_in_r && !b_out_r) assert (held_r > DAQ_COUNT_W'(!a_out_r));
    end

    // Reachability of the cases above
    if (!first_r && i_rst_n) begin
      cover (leave && (out_symbol == SYM_B));
      cover (drop && (held_r == DAQ_COUNT_W'(RECORDS)) && leave);
      cover (busy && (held_r < i_water_high));
      cover (tvalid && !i_tready && (out_beat_r == 2'd1));
    end

    // A beat once offered stays, unchanged, until it is taken
    if (past_valid_r && i_rst_n && tvalid_r && !tready_r) begin
      assert (tvalid);
      assert (tdata == tdata_r);
      assert (tlast == tlast_r);
    end
  end

endmodule
