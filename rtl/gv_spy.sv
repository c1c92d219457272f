// =============================================================================
// gv_spy.sv : 512-event spy buffer of inputs and decisions
// =============================================================================

module gv_spy
  import gv_pkg::*;
#(
  parameter bit          TRACK_EN  = 1'b1,
  parameter int unsigned OBJ_LANES = OBJ_LANES_STD
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_open,
  input  logic                            i_in_valid,
  input  spy_in_t                         i_in,
  input  logic                            i_rec_valid,
  input  decision_rec_t                   i_rec,
  input  logic          [  EVT_NUM_W-1:0] i_rec_number,
  input  logic                            i_freeze,
  input  logic                            i_release,
  input  logic                            i_rd_valid,
  input  logic          [SPY_ENTRY_W-1:0] i_rd_entry,
  input  logic          [ SPY_WORD_W-1:0] i_rd_word,
  input  logic                            i_rd_page,
  output logic                            o_rd_valid,
  output logic          [           31:0] o_rd_data,
  output logic                            o_running,
  output logic                            o_freezing,
  output logic                            o_frozen,
  output logic          [SPY_ENTRY_W-1:0] o_newest,
  output logic          [ SPY_HELD_W-1:0] o_held
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned WORD_W = 32;

  // The decision half is the four record beats, written in one clock
  localparam int unsigned REC_WORDS = REC_BEATS * DAQ_W / WORD_W;
  localparam int unsigned REC_ROW_W = REC_BEATS * DAQ_W;
  localparam int unsigned REC_IDX_W = $clog2(REC_WORDS);
  localparam int unsigned REC_END = SPY_WORD_REC0 + REC_WORDS;

  // The input half holds the spy words below the record words, and those
  // from REC_END up, which are stored REC_WORDS lower. Storage word 4j + q
  // is in slot j of phase q, and the four phases are written on four edges,
  // so a read finds its word in one RAM row. The record words are a whole
  // number of slots, so a spy word and its stored word share the phase.
  // Without track lanes only the words below the record words are stored.
  // Page 1 of the 12-lane input follows page 0 in storage, and page 0 holds a
  // whole number of slots, so its words also keep their phase.
  localparam bit DENSE = (OBJ_LANES == OBJ_LANES_DENSE);
  localparam int unsigned PHASES = 4;
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned REC_SLOTS = REC_WORDS / PHASES;
  localparam int unsigned STORE_TRACK_FLAGS = SPY_WORD_TRACK_FLAGS - REC_WORDS;
  localparam int unsigned STORE_TRACK0 = SPY_WORD_TRACK0 - REC_WORDS;
  localparam int unsigned PAGE0_WORDS = SPY_WORDS - REC_WORDS;
  localparam int unsigned PAGE1_SLOT0 = SPY_WORD_TAG / 2;
  localparam int unsigned PAGE1_WORDS = 2 * (SLOTS_MAX - PAGE1_SLOT0);
  localparam int unsigned PAGE1_SLOTS = PAGE0_WORDS / PHASES;
  localparam int unsigned STORE_WORDS = DENSE ? PAGE0_WORDS + PAGE1_WORDS : PAGE0_WORDS;
  localparam int unsigned IN_WORDS = (TRACK_EN || DENSE) ? STORE_WORDS : SPY_WORD_REC0;
  localparam int unsigned SLOTS_PER_PHASE = (IN_WORDS + PHASES - 1) / PHASES;
  localparam int unsigned IN_ROW_W = SLOTS_PER_PHASE * WORD_W;
  localparam int unsigned IN_DEPTH = SPY_ENTRIES * PHASES;
  localparam int unsigned SLOT_W = SPY_WORD_W - PHASE_W;

  // Lane flags in the track flag word, lanes 12 to 15 in its upper half
  localparam int unsigned FLAG_LANES = DENSE ? LANES_MAX : DENSE_LANE0;

  // Address copies, so that no copy drives more than 9 of the 2048x39 macro
  // columns (36 columns, or 52 in the 12-lane input)
  localparam int unsigned IN_COPIES = DENSE ? 6 : 4;

  if (REC_END != SPY_WORD_TRACK_FLAGS || REC_WORDS % PHASES != 0 || PAGE0_WORDS % PHASES != 0)
  begin : g_bad_layout
    $fatal(1, "gv_spy: record words %0d to %0d do not fit the phases", SPY_WORD_REC0, REC_END);
  end

  // Clocks from the open strobe to the aligned read, and from there to the record
  localparam int unsigned OPEN_TO_READ = READ_AT - 1;
  localparam int unsigned READ_TO_REC = FINAL_AT - READ_AT;

  localparam logic [SPY_HELD_W-1:0] HELD_MAX = SPY_HELD_W'(SPY_ENTRIES);

  // ===========================================================================
  // Capture state
  // ===========================================================================

  logic running_r;
  logic freezing_r;
  logic frozen_r;
  logic mark_r;
  logic cmd_held;
  logic freeze_ok;
  logic release_ok;

  // FREEZE needs capture running and RELEASE needs FROZEN. gv_csr refuses the
  // same writes from the same state, and the check is repeated here so that no
  // path leaves the spy and returns to it through gv_csr.
  assign cmd_held   = (i_freeze && !running_r) || (i_release && !frozen_r);
  assign freeze_ok  = i_freeze && !cmd_held;
  assign release_ok = i_release && !cmd_held;

  // mark_r says whether a marker at the previous edge is captured: capture was
  // running before that edge, or a release completed at it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= 1'b1;
    end else begin
      mark_r <= running_r || release_ok;
    end
  end

  // ===========================================================================
  // Captured events in flight
  // ===========================================================================

  logic                    open_cap;
  logic [OPEN_TO_READ-1:0] to_read_r;
  logic [OPEN_TO_READ-1:0] to_read_nxt;
  logic                    in_write;
  logic [ READ_TO_REC-1:0] to_rec_r;
  logic [ READ_TO_REC-1:0] to_rec_nxt;
  logic                    rec_write;
  logic                    in_flight_nxt;

  assign open_cap      = i_open && mark_r;
  assign in_write      = to_read_r[OPEN_TO_READ-1] && i_in_valid;
  assign rec_write     = to_rec_r[READ_TO_REC-1] && i_rec_valid;

  assign to_read_nxt   = {to_read_r[OPEN_TO_READ-2:0], open_cap};
  assign to_rec_nxt    = {to_rec_r[READ_TO_REC-2:0], in_write};
  assign in_flight_nxt = (|to_read_nxt) || (|to_rec_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      to_read_r <= '0;
      to_rec_r  <= '0;
    end else begin
      to_read_r <= to_read_nxt;
      to_rec_r  <= to_rec_nxt;
    end
  end

  // ===========================================================================
  // Freeze and release
  // ===========================================================================

  // FROZEN follows the edge that writes the last captured record, or the edge
  // after the freeze when nothing captured is in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r  <= 1'b1;
      freezing_r <= 1'b0;
      frozen_r   <= 1'b0;
    end else if (freeze_ok) begin
      running_r  <= 1'b0;
      freezing_r <= 1'b1;
    end else if (release_ok) begin
      running_r <= 1'b1;
      frozen_r  <= 1'b0;
    end else if (freezing_r && !in_flight_nxt) begin
      freezing_r <= 1'b0;
      frozen_r   <= 1'b1;
    end
  end

  // ===========================================================================
  // Entry pointers and status
  // ===========================================================================

  logic [SPY_ENTRY_W-1:0] in_entry_r;
  logic [SPY_ENTRY_W-1:0] rec_entry_r;
  logic [SPY_ENTRY_W-1:0] newest_r;
  logic [ SPY_HELD_W-1:0] held_r;

  // An entry counts as held from the write of its input half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || release_ok) begin
      in_entry_r  <= '0;
      rec_entry_r <= '0;
      newest_r    <= '0;
      held_r      <= '0;
    end else begin
      if (in_write) begin
        in_entry_r <= in_entry_r + SPY_ENTRY_W'(1);
        newest_r   <= in_entry_r;
        if (held_r != HELD_MAX) held_r <= held_r + SPY_HELD_W'(1);
      end
      if (rec_write) begin
        rec_entry_r <= rec_entry_r + SPY_ENTRY_W'(1);
      end
    end
  end

  assign o_running  = running_r;
  assign o_freezing = freezing_r;
  assign o_frozen   = frozen_r;
  assign o_newest   = newest_r;
  assign o_held     = held_r;

  // ===========================================================================
  // Input half
  // ===========================================================================

  logic [           STORE_WORDS-1:0][  WORD_W-1:0] in_word;
  logic [PHASES*SLOTS_PER_PHASE-1:0][  WORD_W-1:0] row_word;
  logic [                PHASES-1:0][IN_ROW_W-1:0] in_row;
  logic [                PHASES-1:0][IN_ROW_W-1:0] stage_r;
  logic                                            stage_busy_r;
  logic [               PHASE_W-1:0]               phase_r;
  logic [           SPY_ENTRY_W-1:0]               stage_entry_r;

  // Spy words of the aligned read, in storage order
  always_comb begin
    in_word = '0;
    for (int k = 0; k < SPY_WORD_TAG; k++) begin
      in_word[k] = i_in.words[k/2][(k%2)*WORD_W+:WORD_W];
    end
    in_word[SPY_WORD_TAG] = WORD_W'({i_in.seq_err, i_in.bank, i_in.tag});
    in_word[SPY_WORD_FLAGS] = i_in.lane_flags[TRACK_LANE0-1:0];
    in_word[STORE_TRACK_FLAGS] = WORD_W'(i_in.lane_flags[FLAG_LANES-1:TRACK_LANE0]);
    for (int k = 0; k < 2 * N_TRACKS; k++) begin
      in_word[STORE_TRACK0+k] = i_in.tracks[k/2][(k%2)*WORD_W+:WORD_W];
    end
    if (DENSE) begin
      for (int k = 0; k < PAGE1_WORDS; k++) begin
        in_word[PAGE0_WORDS+k] = i_in.words[PAGE1_SLOT0+k/2][(k%2)*WORD_W+:WORD_W];
      end
    end

    // The 12-lane input stores page 0 whole, so track words and the flags of
    // lanes 8 to 11 are cleared here when the build has no track lanes
    if (DENSE && !TRACK_EN) begin
      in_word[STORE_TRACK_FLAGS][TRACK_LANES*$bits(lane_flags_t)-1:0] = '0;
      for (int k = 0; k < 2 * N_TRACKS; k++) in_word[STORE_TRACK0+k] = '0;
    end
  end

  if (DENSE && !TRACK_EN) begin : g_dense_no_track
    logic unused_track_in;
    assign unused_track_in = ^{i_in.tracks, i_in.lane_flags[DENSE_LANE0-1:TRACK_LANE0]};
  end

  // Slots and lanes that the build does not have
  if (!DENSE) begin : g_std_in
    logic unused_in;
    assign unused_in = ^{
      i_in.words[SLOTS_MAX-1:PAGE1_SLOT0], i_in.lane_flags[LANES_MAX-1:DENSE_LANE0], i_rd_page
    };
  end

  if (IN_WORDS < STORE_WORDS) begin : g_no_track
    logic unused_track;
    assign unused_track = ^in_word[STORE_WORDS-1:IN_WORDS];
  end

  always_comb begin
    row_word = '0;
    row_word[IN_WORDS-1:0] = in_word[IN_WORDS-1:0];
    for (int q = 0; q < PHASES; q++) begin
      for (int j = 0; j < SLOTS_PER_PHASE; j++) begin
        in_row[q][j*WORD_W+:WORD_W] = row_word[PHASES*j+q];
      end
    end
  end

  // The staged rows shift down one phase per write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_busy_r  <= 1'b0;
      phase_r       <= '0;
      stage_entry_r <= '0;
    end else if (in_write) begin
      stage_busy_r  <= 1'b1;
      phase_r       <= '0;
      stage_entry_r <= in_entry_r;
    end else if (stage_busy_r) begin
      phase_r <= phase_r + PHASE_W'(1);
      if (phase_r == PHASE_W'(PHASES - 1)) stage_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_write) begin
      stage_r <= in_row;
    end else begin
      stage_r <= {IN_ROW_W'(0), stage_r[PHASES-1:1]};
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic                                       rd_in;
  logic                                       rd_rec;
  logic [IN_COPIES-1:0]                       in_en;
  logic [IN_COPIES-1:0]                       in_we;
  logic [IN_COPIES-1:0][$clog2(IN_DEPTH)-1:0] in_addr;
  logic [ IN_ROW_W-1:0]                       in_rdata;
  logic [REC_ROW_W-1:0]                       rec_wdata;
  logic [REC_ROW_W-1:0]                       rec_rdata;

  // Reads come only while frozen, when no captured event is being written
  assign rd_in   = i_rd_valid && ((DENSE && i_rd_page) ||
      (i_rd_word < SPY_WORD_W'(SPY_WORD_REC0)) || (i_rd_word >= SPY_WORD_W'(REC_END)));
  assign rd_rec = i_rd_valid && !rd_in;

  // Each group of input RAM columns takes its address and enables from its own
  // copy of the busy flag. A single flag selecting the address or enabling
  // every macro misses setup at the macro pins, and the keep stops synthesis
  // from merging the copies.
  for (genvar g = 0; g < IN_COPIES; g++) begin : g_in_addr
    logic busy_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r <= 1'b0;
      end else if (in_write) begin
        busy_r <= 1'b1;
      end else if (stage_busy_r && phase_r == PHASE_W'(PHASES - 1)) begin
        busy_r <= 1'b0;
      end
    end

    assign in_en[g]   = busy_r || rd_in;
    assign in_we[g]   = busy_r;
    assign in_addr[g] = busy_r ? {stage_entry_r, phase_r} : {i_rd_entry, i_rd_word[PHASE_W-1:0]};
  end

  gv_ram_1rw #(
    .DEPTH      (IN_DEPTH),
    .WIDTH      (IN_ROW_W),
    .ADDR_COPIES(IN_COPIES)
  ) u_in_ram (
    .i_clk  (i_clk),
    .i_en   (in_en),
    .i_we   (in_we),
    .i_addr (in_addr),
    .i_wdata(stage_r[0]),
    .o_rdata(in_rdata)
  );

  always_comb begin
    for (int b = 0; b < REC_BEATS; b++) begin
      rec_wdata[b*DAQ_W+:DAQ_W] = rec_beat(i_rec, i_rec_number, b);
    end
  end

  gv_ram_1rw #(
    .DEPTH(SPY_ENTRIES),
    .WIDTH(REC_ROW_W)
  ) u_rec_ram (
    .i_clk  (i_clk),
    .i_en   (rec_write || rd_rec),
    .i_we   (rec_write),
    .i_addr (rec_write ? rec_entry_r : i_rd_entry),
    .i_wdata(rec_wdata),
    .o_rdata(rec_rdata)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic                  rd_valid_r;
  logic                  rd_in_r;
  logic [SPY_WORD_W-1:0] rd_word_r;
  logic [    SLOT_W-1:0] rd_slot;
  logic [ REC_IDX_W-1:0] rd_rec_word;
  logic [    WORD_W-1:0] rd_word_data;
  logic                  out_valid_r;
  logic [    WORD_W-1:0] out_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      rd_valid_r  <= i_rd_valid;
      out_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_in_r   <= rd_in;
      rd_word_r <= i_rd_word;
    end
  end

  // Spy words past the record words sit REC_SLOTS slots lower, and page 1
  // words PAGE1_SLOTS higher
  if (DENSE) begin : g_page
    logic rd_page_r;

    always_ff @(posedge i_clk) begin
      if (i_rd_valid) begin
        rd_page_r <= i_rd_page;
      end
    end

    always_comb begin
      if (rd_page_r) begin
        rd_slot = rd_word_r[SPY_WORD_W-1:PHASE_W] + SLOT_W'(PAGE1_SLOTS);
      end else if (rd_word_r < SPY_WORD_W'(SPY_WORD_REC0)) begin
        rd_slot = rd_word_r[SPY_WORD_W-1:PHASE_W];
      end else begin
        rd_slot = rd_word_r[SPY_WORD_W-1:PHASE_W] - SLOT_W'(REC_SLOTS);
      end
    end
  end else begin : g_one_page
    assign rd_slot = (rd_word_r < SPY_WORD_W'(SPY_WORD_REC0)) ? rd_word_r[SPY_WORD_W-1:PHASE_W] :
        rd_word_r[SPY_WORD_W-1:PHASE_W] - SLOT_W'(REC_SLOTS);
  end
  assign rd_rec_word = REC_IDX_W'(rd_word_r - SPY_WORD_W'(SPY_WORD_REC0));

  always_comb begin
    rd_word_data = '0;
    if (rd_in_r) begin
      if (32'(rd_slot) < SLOTS_PER_PHASE) rd_word_data = in_rdata[rd_slot*WORD_W+:WORD_W];
    end else begin
      rd_word_data = rec_rdata[rd_rec_word*WORD_W+:WORD_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      out_data_r <= rd_word_data;
    end
  end

  assign o_rd_valid = out_valid_r;
  assign o_rd_data  = out_valid_r ? out_data_r : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Capture state
  a_one_state :
  assert property ($onehot({running_r, freezing_r, frozen_r}));

  a_one_command :
  assert property (!(i_freeze && i_release));

  a_freeze_while_running :
  assert property (freeze_ok |-> running_r);

  a_release_while_frozen :
  assert property (release_ok |-> frozen_r);

  a_nothing_in_flight_at_release :
  assert property (release_ok |-> !(|to_read_r) && !(|to_rec_r) && !stage_busy_r);

  a_no_capture_while_frozen :
  assert property (frozen_r |-> !(|to_read_r) && !(|to_rec_r));

  a_read_while_frozen :
  assert property (i_rd_valid |-> frozen_r && !i_freeze && !i_release);

  a_read_of_held_entry :
  assert property (i_rd_valid && !(DENSE && i_rd_page) |-> ({2'b00, i_rd_entry} < held_r) &&
    (i_rd_word < SPY_WORD_W'(SPY_WORDS)) && (i_rd_word != SPY_WORD_W'(SPY_WORD_TRACK_FLAGS + 1)));

  a_read_of_page1 :
  assert property (i_rd_valid && DENSE && i_rd_page |->
    ({2'b00, i_rd_entry} < held_r) && (i_rd_word < SPY_WORD_W'(PAGE1_WORDS)));

  a_no_port_clash :
  assert property (!(stage_busy_r && rd_in) && !(rec_write && rd_rec));

  a_stage_free_at_read :
  assert property (in_write |-> !stage_busy_r);

  for (genvar g = 0; g < IN_COPIES; g++) begin : g_busy_check
    a_busy_copy :
    assert property (g_in_addr[g].busy_r == stage_busy_r);

    a_addr_copy :
    assert property (in_addr[g] == in_addr[0]);
  end

  a_read_latency :
  assert property (i_rd_valid |-> ##2 o_rd_valid);

  a_held_range :
  assert property (held_r <= HELD_MAX);

  a_record_after_input :
  assert property (rec_write |-> held_r != '0);

  // Tag and bank of each entry's input half, to check its decision against
  logic [SPY_ENTRIES-1:0][TAG_W-1:0] entry_tag_r;
  logic [SPY_ENTRIES-1:0]            entry_bank_r;

  always_ff @(posedge i_clk) begin
    if (in_write) begin
      entry_tag_r[in_entry_r]  <= i_in.tag;
      entry_bank_r[in_entry_r] <= i_in.bank;
    end
  end

  a_record_of_entry :
  assert property (rec_write |->
    (i_rec.tag == entry_tag_r[rec_entry_r]) && (i_rec.bank == entry_bank_r[rec_entry_r]));

  a_known :
  assert property (!$isunknown({running_r, freezing_r, frozen_r, held_r, newest_r, o_rd_valid}));
`endif

endmodule
