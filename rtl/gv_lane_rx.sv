// =============================================================================
// gv_lane_rx.sv : one input lane, frame storage and checks
// =============================================================================

module gv_lane_rx
  import gv_pkg::*;
  import gv_link_pkg::*;
#(
  parameter  int unsigned LANE   = 0,
  parameter  frame_e      FORMAT = FRAME_STD,
  localparam int unsigned WORDS  = stored_words(FORMAT)
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  input  logic                                      i_run_en,
  input  logic                                      i_valid,
  input  logic                                      i_start,
  input  logic        [     LANE_W-1:0]             i_data,
  // Marker qualifiers and open events
  input  logic                                      i_marker,
  input  logic                                      i_open_ready,
  input  event_mask_t                               i_alloc_select,
  input  event_mask_t                               i_event_open,
  input  logic        [OPEN_EVENTS-1:0][ TAG_W-1:0] i_event_tag,
  input  event_mask_t [OPEN_EVENTS-1:0]             i_event_older,
  input  event_mask_t                               i_event_last,
  input  event_mask_t                               i_event_read,
  output logic                                      o_good,
  output lane_flags_t                               o_flags,
  output logic        [      WORDS-1:0][LANE_W-1:0] o_words,
  output logic        [     N_LCNT-1:0]             o_increment
);

  localparam logic [LANE_ID_W-1:0] LANE_ID = LANE_ID_W'(LANE);
  localparam bit DENSE = FORMAT == FRAME_DENSE;
  localparam int unsigned DENSE_TAG_WORDS = TAG_W / DENSE_FIELD_W;

  // The tag and CRC nibbles of a dense word are not object data, so they are
  // stored as zero.
  localparam logic [LANE_W-1:0] STORE_MASK = DENSE ?
      ~(LANE_W'({DENSE_FIELD_W{1'b1}}) << DENSE_FIELD_LSB) : '1;

  // ===========================================================================
  // Entry opened by the marker
  // ===========================================================================

  // The marker rule is formed here from its registered qualifiers, so no
  // marker logic of another unit sits in front of the frame stores.
  event_mask_t event_alloc;

  assign event_alloc = {OPEN_EVENTS{i_marker & i_run_en & i_open_ready}} & i_alloc_select;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic              in_valid_r;
  logic              in_start_r;
  logic              in_run_r;
  logic [LANE_W-1:0] in_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_start_r <= 1'b0;
      in_run_r   <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_start_r <= i_start;
      in_run_r   <= i_run_en;
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r <= i_data;
  end

  // ===========================================================================
  // Event and verdict state
  // ===========================================================================

  event_mask_t                   early_r;
  event_mask_t                   early_nxt;
  event_mask_t                   crc_flag_r;
  event_mask_t                   crc_flag_nxt;
  event_mask_t                   tag_flag_r;
  event_mask_t                   tag_flag_nxt;
  event_mask_t                   skew_flag_r;
  event_mask_t                   skew_flag_nxt;
  event_mask_t                   held_r;
  event_mask_t                   held_nxt;
  frame_slot_t [OPEN_EVENTS-1:0] held_slot_r;
  frame_slot_t [OPEN_EVENTS-1:0] held_slot_nxt;

  logic                          verdict_valid_r;
  logic                          verdict_valid_nxt;
  frame_slot_t                   verdict_slot_r;
  frame_slot_t                   verdict_slot_nxt;
  logic                          verdict_hold_r;
  logic                          verdict_hold_nxt;
  event_mask_t                   verdict_crc_set_r;
  event_mask_t                   verdict_crc_set_nxt;
  event_mask_t                   verdict_tag_set_r;
  event_mask_t                   verdict_tag_set_nxt;
  event_mask_t                   verdict_skew_set_r;
  event_mask_t                   verdict_skew_set_nxt;
  event_mask_t                   verdict_hold_set_r;
  event_mask_t                   verdict_hold_set_nxt;
  logic                          verdict_read_crc_nxt;
  logic                          verdict_read_tag_nxt;
  logic                          verdict_read_skew_nxt;
  logic                          verdict_read_hold_r;
  logic                          verdict_read_hold_nxt;

  // ===========================================================================
  // Frame assembly
  // ===========================================================================

  logic                          busy_r;
  logic                          busy_nxt;
  frame_slot_t                   fill_slot_r;
  frame_slot_t                   fill_slot_nxt;
  word_index_t                   word_count_r;
  word_index_t                   word_count_nxt;
  logic        [      CRC_W-1:0] crc_r;
  logic        [      CRC_W-1:0] crc_nxt;

  slot_state_e [FRAME_SLOTS-1:0] slot_state_r;
  slot_state_e [FRAME_SLOTS-1:0] slot_state_nxt;

  logic                          start_word;
  logic                          next_word;
  logic                          orphan;
  logic                          object_word;
  logic                          trailer;
  logic                          truncate;
  logic        [FRAME_SLOTS-1:0] slot_free;
  frame_slot_t                   first_free;
  frame_slot_t                   new_slot;
  logic                          write_enable;
  frame_slot_t                   write_slot;
  word_index_t                   write_index;

  always_comb begin
    start_word  = in_valid_r & in_start_r;
    next_word   = in_valid_r & ~in_start_r;
    orphan      = next_word & ~busy_r;
    trailer     = next_word & busy_r & (word_count_r == word_index_t'(OBJ_WORDS));
    object_word = next_word & busy_r & (word_count_r != word_index_t'(OBJ_WORDS));
    truncate    = start_word & busy_r;

    // A slot that the verdict at this edge discards is free for a start word
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      slot_free[f] = (slot_state_r[f] == SLOT_FREE) |
                     (verdict_valid_r & ~verdict_hold_r & (verdict_slot_r == frame_slot_t'(f)));
    end
    first_free = '0;
    for (int f = FRAME_SLOTS - 1; f >= 0; f--) begin
      if (slot_free[f]) first_free = frame_slot_t'(f);
    end

    // A truncated frame hands its slot to the new one. Markers at least 8
    // clocks apart leave at most three slots taken at any other start word, so
    // a free slot is always found.
    new_slot      = busy_r ? fill_slot_r : first_free;

    write_enable  = start_word | object_word | (DENSE & trailer);
    write_slot    = start_word ? new_slot : fill_slot_r;
    write_index   = start_word ? '0 : word_count_r;

    busy_nxt      = start_word | (busy_r & ~trailer);
    fill_slot_nxt = start_word ? new_slot : fill_slot_r;
    if (start_word) begin
      word_count_nxt = word_index_t'(1);
    end else if (object_word) begin
      word_count_nxt = word_count_r + word_index_t'(1);
    end else if (trailer) begin
      word_count_nxt = '0;
    end else begin
      word_count_nxt = word_count_r;
    end
  end

  // Running CRC
  if (DENSE) begin : g_dense_crc
    // The lane number opens the CRC, and words 4 to 7 leave out their CRC
    // nibble. The eighth word is checked without a step, as a trailer is.
    localparam logic [CRC_W-1:0] LANE_CRC_INIT = crc16_lane(CRC_INIT, LANE_ID);

    logic             full_word;
    logic [CRC_W-1:0] crc_state;

    always_comb begin
      full_word = start_word | (object_word & (word_count_r < word_index_t'(DENSE_TAG_WORDS)));
      crc_state = start_word ? LANE_CRC_INIT : crc_r;
      crc_nxt   = crc_r;
      if (full_word) begin
        crc_nxt = crc16_word(crc_state, in_data_r);
      end else if (object_word) begin
        crc_nxt = crc16_dense(crc_r, in_data_r);
      end
    end
  end else begin : g_crc
    always_comb begin
      crc_nxt = crc_r;
      if (start_word) begin
        crc_nxt = crc16_word(CRC_INIT, in_data_r);
      end else if (object_word) begin
        crc_nxt = crc16_word(crc_r, in_data_r);
      end
    end
  end

  // Slot words
  logic [FRAME_SLOTS-1:0][WORDS-1:0][LANE_W-1:0] slot_word_r;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      for (int w = 0; w < WORDS; w++) begin
        if (write_enable && write_slot == frame_slot_t'(f) && write_index == word_index_t'(w)) begin
          slot_word_r[f][w] <= in_data_r & STORE_MASK;
        end
      end
    end
  end

  // ===========================================================================
  // Trailer check and attribution
  // ===========================================================================

  logic [TAG_W-1:0] frame_tag;
  logic             crc_ok;
  logic             lane_ok;

  if (DENSE) begin : g_dense_check
    // Tag and CRC nibbles, gathered as the words arrive
    logic         [              TAG_W-1:0] tag_r;
    logic         [CRC_W-DENSE_FIELD_W-1:0] crc_field_r;
    dense_field_t                           field;

    assign field = in_data_r[DENSE_FIELD_LSB+:DENSE_FIELD_W];

    always_ff @(posedge i_clk) begin
      for (int w = 0; w < DENSE_TAG_WORDS; w++) begin
        if (write_enable && write_index == word_index_t'(w)) begin
          tag_r[TAG_W-DENSE_FIELD_W*(w+1)+:DENSE_FIELD_W] <= field;
        end
      end
      for (int w = DENSE_TAG_WORDS; w < DENSE_WORDS - 1; w++) begin
        if (write_enable && write_index == word_index_t'(w)) begin
          crc_field_r[CRC_W-DENSE_FIELD_W*(w-DENSE_TAG_WORDS+2)+:DENSE_FIELD_W] <= field;
        end
      end
    end

    // The frame has no lane field, so a frame on the wrong lane fails the CRC,
    // which covers the lane number.
    assign frame_tag = tag_r;
    assign crc_ok    = crc16_dense(crc_r, in_data_r) == {crc_field_r, field};
    assign lane_ok   = 1'b1;
  end else begin : g_trailer_check
    trailer_t                    trailer_word;
    logic     [LANE_W-CRC_W-1:0] trailer_data;

    always_comb begin
      trailer_word = trailer_t'(in_data_r);
      trailer_data = {trailer_word.tag, trailer_word.lane, trailer_word.reserved};
      frame_tag    = trailer_word.tag;
      crc_ok       = crc16_trailer(crc_r, trailer_data) == trailer_word.crc;
      lane_ok      = trailer_word.lane == LANE_ID;
    end
  end

  event_mask_t match;
  event_mask_t oldest;
  event_mask_t window;
  event_mask_t older_match;
  logic        hit;
  logic        early_hit;
  logic        duplicate;
  logic        stray_frame;
  logic        by_tag;
  logic        tag_hold;
  logic        tag_skew;
  logic        tag_duplicate;
  logic        last_window;
  logic        last_oldest;
  event_mask_t tag_set;

  always_comb begin
    // Oldest open event with the frame's tag
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      match[k] = i_event_open[k] & (i_event_tag[k] == frame_tag);
    end
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      for (int j = 0; j < OPEN_EVENTS; j++) begin
        older_match[j] = match[j] & i_event_older[j][k];
      end
      oldest[k] = match[k] & ~|older_match;
    end
    hit = |match;
    early_hit = |(oldest & early_r);
    duplicate = |(oldest & held_r);
    window = i_event_open & ~early_r;
    last_window = |(window & i_event_last);
    last_oldest = |(oldest & i_event_last);

    stray_frame = trailer & ~(lane_ok & hit);
    by_tag = trailer & lane_ok & hit;
    tag_skew = by_tag & early_hit;
    tag_duplicate = by_tag & ~early_hit & duplicate;
    tag_hold = by_tag & ~early_hit & ~duplicate;
    tag_set = ({OPEN_EVENTS{stray_frame}} & window) | ({OPEN_EVENTS{tag_duplicate}} & oldest);

    // The CRC result comes last, so it gates the verdict at the end
    verdict_valid_nxt = trailer;
    verdict_slot_nxt = fill_slot_r;
    verdict_hold_nxt = crc_ok & tag_hold;
    verdict_crc_set_nxt = (trailer & ~crc_ok) ? window : '0;
    verdict_tag_set_nxt = crc_ok ? tag_set : '0;
    verdict_skew_set_nxt = (crc_ok & tag_skew) ? oldest : '0;
    verdict_hold_set_nxt = (crc_ok & tag_hold) ? oldest : '0;
    verdict_read_crc_nxt = trailer & ~crc_ok & last_window;
    verdict_read_tag_nxt = crc_ok & ((stray_frame & last_window) | (tag_duplicate & last_oldest));
    verdict_read_skew_nxt = crc_ok & tag_skew & last_oldest;
    verdict_read_hold_nxt = crc_ok & tag_hold & last_oldest;
  end

  // ===========================================================================
  // Verdict applied to the open events
  // ===========================================================================

  always_comb begin
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      early_nxt[k] = event_alloc[k] ? busy_nxt : (early_r[k] & ~start_word);
    end

    crc_flag_nxt  = (crc_flag_r | verdict_crc_set_r) & ~i_event_read;
    tag_flag_nxt  = (tag_flag_r | verdict_tag_set_r) & ~i_event_read;
    skew_flag_nxt = (skew_flag_r | verdict_skew_set_r) & ~i_event_read;
    held_nxt      = (held_r | verdict_hold_set_r) & ~i_event_read;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      held_slot_nxt[k] = verdict_hold_set_r[k] ? verdict_slot_r : held_slot_r[k];
    end
  end

  // Slot states
  logic [FRAME_SLOTS-1:0] release_slot;

  always_comb begin
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      release_slot[f] = verdict_read_hold_r & (verdict_slot_r == frame_slot_t'(f));
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        release_slot[f] |= i_event_read[k] & held_r[k] & (held_slot_r[k] == frame_slot_t'(f));
      end
    end

    // A released slot stays taken for one more edge, so a start word sampled at
    // the read edge still finds the frame held.
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      slot_state_nxt[f] = slot_state_r[f];
      if (start_word && new_slot == frame_slot_t'(f)) begin
        slot_state_nxt[f] = SLOT_FILL;
      end else if (release_slot[f]) begin
        slot_state_nxt[f] = SLOT_DONE;
      end else if (verdict_valid_r && verdict_slot_r == frame_slot_t'(f)) begin
        slot_state_nxt[f] = verdict_hold_r ? SLOT_HELD : SLOT_FREE;
      end else if (slot_state_r[f] == SLOT_DONE) begin
        slot_state_nxt[f] = SLOT_FREE;
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  // The read is formed one edge ahead, with the verdict of a trailer checked in
  // this clock merged in, so every read output leaves on a register.
  logic                          read_active;
  logic                          read_crc;
  logic                          read_tag;
  logic                          read_skew;
  logic                          read_held;
  logic                          read_bad;
  frame_slot_t                   read_slot;
  logic                          read_good_nxt;
  lane_flags_t                   read_flags_nxt;
  logic        [FRAME_SLOTS-1:0] read_select_nxt;

  always_comb begin
    read_active = |i_event_last;
    read_crc    = |(crc_flag_nxt & i_event_last) | verdict_read_crc_nxt;
    read_tag    = |(tag_flag_nxt & i_event_last) | verdict_read_tag_nxt;
    read_skew   = |(skew_flag_nxt & i_event_last) | verdict_read_skew_nxt | busy_nxt;
    read_held   = |(held_nxt & i_event_last);
    read_slot   = '0;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      read_slot |= i_event_last[k] ? held_slot_nxt[k] : '0;
    end
    if (!read_held) read_slot = verdict_slot_nxt;

    read_good_nxt = read_active & (read_held | verdict_read_hold_nxt) & ~read_tag;
    read_bad = read_active & ~read_good_nxt;

    read_flags_nxt.crc    = read_bad & read_crc;
    read_flags_nxt.tag    = read_bad & read_tag;
    read_flags_nxt.skew   = read_bad & read_skew;
    read_flags_nxt.absent = read_bad & ~(read_crc | read_tag | read_skew);

    for (int f = 0; f < FRAME_SLOTS; f++) begin
      read_select_nxt[f] = read_good_nxt & (read_slot == frame_slot_t'(f));
    end
  end

  logic                          read_good_r;
  lane_flags_t                   read_flags_r;
  logic        [FRAME_SLOTS-1:0] read_select_r;

  assign o_good  = read_good_r;
  assign o_flags = read_flags_r;

  // Slot words behind a one-hot select of registers
  always_comb begin
    o_words = '0;
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      o_words |= read_select_r[f] ? slot_word_r[f] : '0;
    end
  end

  // ===========================================================================
  // Counter pulses
  // ===========================================================================

  logic [N_LCNT-1:0] increment_r;
  logic [N_LCNT-1:0] increment_nxt;

  always_comb begin
    increment_nxt              = '0;
    increment_nxt[LCNT_ABSENT] = read_flags_r.absent;
    increment_nxt[LCNT_CRC]    = read_flags_r.crc;
    increment_nxt[LCNT_TAG]    = read_flags_r.tag;
    increment_nxt[LCNT_SKEW]   = read_flags_r.skew;
    increment_nxt[LCNT_STRAY]  = in_run_r & (orphan | (crc_ok & stray_frame));
    increment_nxt[LCNT_TRUNC]  = in_run_r & truncate;
  end

  assign o_increment = increment_r;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r              <= 1'b0;
      fill_slot_r         <= '0;
      word_count_r        <= '0;
      slot_state_r        <= {FRAME_SLOTS{SLOT_FREE}};
      early_r             <= '0;
      crc_flag_r          <= '0;
      tag_flag_r          <= '0;
      skew_flag_r         <= '0;
      held_r              <= '0;
      held_slot_r         <= '0;
      verdict_valid_r     <= 1'b0;
      verdict_slot_r      <= '0;
      verdict_hold_r      <= 1'b0;
      verdict_crc_set_r   <= '0;
      verdict_tag_set_r   <= '0;
      verdict_skew_set_r  <= '0;
      verdict_hold_set_r  <= '0;
      verdict_read_hold_r <= 1'b0;
      read_good_r         <= 1'b0;
      read_flags_r        <= '0;
      read_select_r       <= '0;
      increment_r         <= '0;
    end else begin
      busy_r              <= busy_nxt;
      fill_slot_r         <= fill_slot_nxt;
      word_count_r        <= word_count_nxt;
      slot_state_r        <= slot_state_nxt;
      early_r             <= early_nxt;
      crc_flag_r          <= crc_flag_nxt;
      tag_flag_r          <= tag_flag_nxt;
      skew_flag_r         <= skew_flag_nxt;
      held_r              <= held_nxt;
      held_slot_r         <= held_slot_nxt;
      verdict_valid_r     <= verdict_valid_nxt;
      verdict_slot_r      <= verdict_slot_nxt;
      verdict_hold_r      <= verdict_hold_nxt;
      verdict_crc_set_r   <= verdict_crc_set_nxt;
      verdict_tag_set_r   <= verdict_tag_set_nxt;
      verdict_skew_set_r  <= verdict_skew_set_nxt;
      verdict_hold_set_r  <= verdict_hold_set_nxt;
      verdict_read_hold_r <= verdict_read_hold_nxt;
      read_good_r         <= read_good_nxt;
      read_flags_r        <= read_flags_nxt;
      read_select_r       <= read_select_nxt;
      increment_r         <= increment_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    crc_r <= crc_nxt;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic [FRAME_SLOTS-1:0]                  slot_filling;
  logic [FRAME_SLOTS-1:0][OPEN_EVENTS-1:0] slot_refs;

  always_comb begin
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      slot_filling[f] = slot_state_r[f] == SLOT_FILL;
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        slot_refs[f][k] = held_r[k] & (held_slot_r[k] == frame_slot_t'(f));
      end
    end
  end

  // Filling slots
  a_fill_count :
  assert property ($countones(slot_filling) == 32'(busy_r) + 32'(verdict_valid_r));

  a_alloc_free :
  assert property (start_word && !busy_r |-> slot_free[new_slot]);

  a_reuse_fill :
  assert property (busy_r |-> slot_state_r[fill_slot_r] == SLOT_FILL);

  a_fill_slots :
  assert property (!(busy_r && verdict_valid_r && (fill_slot_r == verdict_slot_r)));

  for (genvar f = 0; f < FRAME_SLOTS; f++) begin : g_slot_life
    a_fill_owned :
    assert property ((slot_state_r[f] == SLOT_FILL) ==
      ((busy_r && (fill_slot_r == frame_slot_t'(f))) ||
       (verdict_valid_r && (verdict_slot_r == frame_slot_t'(f)))));

    a_done_once :
    assert property (slot_state_r[f] == SLOT_DONE |=> slot_state_r[f] != SLOT_DONE);
  end

  // Held slots
  for (genvar f = 0; f < FRAME_SLOTS; f++) begin : g_slot_assert
    a_held_owned :
    assert property ((slot_state_r[f] == SLOT_HELD) == (slot_refs[f] != '0));

    a_held_once :
    assert property ($onehot0(slot_refs[f]));
  end

  // Held frames and their events
  for (genvar k = 0; k < OPEN_EVENTS; k++) begin : g_event_assert
    a_held_alive :
    assert property (held_r[k] |-> i_event_open[k] || i_event_read[k]);
  end

  a_verdict_spacing :
  assert property (verdict_valid_r |-> !trailer);

  // Dense frames
  if (DENSE) begin : g_dense_assert
    word_index_t words_seen_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || trailer) words_seen_r <= '0;
      else if (start_word) words_seen_r <= word_index_t'(1);
      else if (next_word && busy_r) words_seen_r <= words_seen_r + word_index_t'(1);
    end

    a_dense_eighth :
    assert property (trailer == (next_word && busy_r && (words_seen_r == word_index_t'(FRAME_WORDS - 1))));

    a_dense_last_stored :
    assert property (trailer |=> slot_word_r[verdict_slot_r][DENSE_WORDS-1] == ($past(
      in_data_r
    ) & STORE_MASK));

    a_dense_no_lane_field :
    assert property (trailer |-> stray_frame == !hit);

    for (genvar w = 0; w < WORDS; w++) begin : g_word_assert
      a_dense_field_zero :
      assert property (o_words[w][DENSE_FIELD_LSB+:DENSE_FIELD_W] == '0);
    end
  end
`endif

endmodule
