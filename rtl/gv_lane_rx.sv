// =============================================================================
// gv_lane_rx.sv : one input lane, frame storage and checks
// =============================================================================

module gv_lane_rx
  import gv_pkg::*;
#(
  parameter int unsigned LANE = 0
) (
  input  logic                                           i_clk,
  input  logic                                           i_rst_n,
  input  logic                                           i_run_en,
  input  logic                                           i_valid,
  input  logic                                           i_start,
  input  logic        [     LANE_W-1:0]                  i_data,
  // Marker qualifiers and open events
  input  logic                                           i_marker,
  input  logic                                           i_open_ready,
  input  logic        [OPEN_EVENTS-1:0]                  i_alloc_sel,
  input  logic        [OPEN_EVENTS-1:0]                  i_ev_open,
  input  logic        [OPEN_EVENTS-1:0][      TAG_W-1:0] i_ev_tag,
  input  logic        [OPEN_EVENTS-1:0][OPEN_EVENTS-1:0] i_ev_older,
  input  logic        [OPEN_EVENTS-1:0]                  i_ev_last,
  input  logic        [OPEN_EVENTS-1:0]                  i_ev_read,
  output logic                                           o_good,
  output lane_flags_t                                    o_flags,
  output logic        [  OBJ_WORDS-1:0][     LANE_W-1:0] o_words,
  output logic        [     N_LCNT-1:0]                  o_inc
);

  // ===========================================================================
  // Local types and constants
  // ===========================================================================

  localparam int unsigned SLOT_W = $clog2(FRAME_SLOTS);
  localparam int unsigned WORD_IDX_W = $clog2(FRAME_WORDS);
  localparam logic [2:0] LANE_ID = 3'(LANE);

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_FILL = 2'd1,
    SLOT_HELD = 2'd2,
    SLOT_DONE = 2'd3
  } slot_state_e;

  typedef logic [OPEN_EVENTS-1:0] ev_mask_t;

  // ===========================================================================
  // Entry opened by the marker
  // ===========================================================================

  // The marker rule is applied here from its registered qualifiers, so that no
  // marker logic of another unit sits in front of the frame stores.
  ev_mask_t ev_alloc;

  assign ev_alloc = {OPEN_EVENTS{i_marker & i_run_en & i_open_ready}} & i_alloc_sel;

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

  ev_mask_t                                  early_r;
  ev_mask_t                                  early_nxt;
  ev_mask_t                                  crc_flag_r;
  ev_mask_t                                  crc_flag_nxt;
  ev_mask_t                                  tag_flag_r;
  ev_mask_t                                  tag_flag_nxt;
  ev_mask_t                                  skew_flag_r;
  ev_mask_t                                  skew_flag_nxt;
  ev_mask_t                                  held_r;
  ev_mask_t                                  held_nxt;
  logic        [OPEN_EVENTS-1:0][SLOT_W-1:0] held_slot_r;
  logic        [OPEN_EVENTS-1:0][SLOT_W-1:0] held_slot_nxt;

  logic                                      vd_valid_r;
  logic                                      vd_valid_nxt;
  logic        [     SLOT_W-1:0]             vd_slot_r;
  logic        [     SLOT_W-1:0]             vd_slot_nxt;
  logic                                      vd_hold_r;
  logic                                      vd_hold_nxt;
  ev_mask_t                                  vd_crc_set_r;
  ev_mask_t                                  vd_crc_set_nxt;
  ev_mask_t                                  vd_tag_set_r;
  ev_mask_t                                  vd_tag_set_nxt;
  ev_mask_t                                  vd_skew_set_r;
  ev_mask_t                                  vd_skew_set_nxt;
  ev_mask_t                                  vd_hold_set_r;
  ev_mask_t                                  vd_hold_set_nxt;
  logic                                      vd_rd_crc_nxt;
  logic                                      vd_rd_tag_nxt;
  logic                                      vd_rd_skew_nxt;
  logic                                      vd_rd_hold_r;
  logic                                      vd_rd_hold_nxt;

  // ===========================================================================
  // Frame assembly
  // ===========================================================================

  logic                                      busy_r;
  logic                                      busy_nxt;
  logic        [     SLOT_W-1:0]             cur_slot_r;
  logic        [     SLOT_W-1:0]             cur_slot_nxt;
  logic        [ WORD_IDX_W-1:0]             word_cnt_r;
  logic        [ WORD_IDX_W-1:0]             word_cnt_nxt;
  logic        [      CRC_W-1:0]             crc_r;
  logic        [      CRC_W-1:0]             crc_nxt;

  slot_state_e [FRAME_SLOTS-1:0]             slot_state_r;
  slot_state_e [FRAME_SLOTS-1:0]             slot_state_nxt;

  logic                                      start_word;
  logic                                      next_word;
  logic                                      orphan;
  logic                                      obj_word;
  logic                                      trailer;
  logic                                      truncate;
  logic        [FRAME_SLOTS-1:0]             slot_free;
  logic        [     SLOT_W-1:0]             first_free;
  logic        [     SLOT_W-1:0]             new_slot;
  logic                                      wr_en;
  logic        [     SLOT_W-1:0]             wr_slot;
  logic        [ WORD_IDX_W-1:0]             wr_idx;

  always_comb begin
    start_word = in_valid_r & in_start_r;
    next_word  = in_valid_r & ~in_start_r;
    orphan     = next_word & ~busy_r;
    trailer    = next_word & busy_r & (word_cnt_r == WORD_IDX_W'(OBJ_WORDS));
    obj_word   = next_word & busy_r & (word_cnt_r != WORD_IDX_W'(OBJ_WORDS));
    truncate   = start_word & busy_r;

    // A slot whose frame is discarded by the verdict at this edge is free for a start word
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      slot_free[f] = (slot_state_r[f] == SLOT_FREE) |
                     (vd_valid_r & ~vd_hold_r & (vd_slot_r == SLOT_W'(f)));
    end
    first_free = '0;
    for (int f = FRAME_SLOTS - 1; f >= 0; f--) begin
      if (slot_free[f]) first_free = SLOT_W'(f);
    end

    // A truncated frame hands its slot to the new one. Markers at least 8
    // clocks apart leave at most three slots taken at any other start word, so
    // a free slot is always found.
    new_slot     = busy_r ? cur_slot_r : first_free;

    wr_en        = start_word | obj_word;
    wr_slot      = start_word ? new_slot : cur_slot_r;
    wr_idx       = start_word ? '0 : word_cnt_r;

    busy_nxt     = start_word | (busy_r & ~trailer);
    cur_slot_nxt = start_word ? new_slot : cur_slot_r;
    if (start_word) begin
      word_cnt_nxt = WORD_IDX_W'(1);
    end else if (obj_word) begin
      word_cnt_nxt = word_cnt_r + WORD_IDX_W'(1);
    end else if (trailer) begin
      word_cnt_nxt = '0;
    end else begin
      word_cnt_nxt = word_cnt_r;
    end
  end

  // Running CRC
  always_comb begin
    crc_nxt = crc_r;
    if (start_word) begin
      crc_nxt = crc16_word(CRC_INIT, in_data_r);
    end else if (obj_word) begin
      crc_nxt = crc16_word(crc_r, in_data_r);
    end
  end

  // Slot words
  logic [FRAME_SLOTS-1:0][OBJ_WORDS-1:0][LANE_W-1:0] slot_word_r;

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      for (int w = 0; w < OBJ_WORDS; w++) begin
        if (wr_en && wr_slot == SLOT_W'(f) && wr_idx == WORD_IDX_W'(w)) begin
          slot_word_r[f][w] <= in_data_r;
        end
      end
    end
  end

  // ===========================================================================
  // Trailer check and attribution
  // ===========================================================================

  trailer_t                    trailer_word;
  logic     [LANE_W-CRC_W-1:0] trailer_data;
  logic                        crc_ok;
  logic                        lane_ok;
  ev_mask_t                    match;
  ev_mask_t                    oldest;
  ev_mask_t                    window;
  ev_mask_t                    older_match;
  logic                        hit;
  logic                        early_hit;
  logic                        dup;
  logic                        stray_frame;
  logic                        by_tag;
  logic                        tag_hold;
  logic                        tag_skew;
  logic                        tag_dup;
  logic                        last_window;
  logic                        last_oldest;
  ev_mask_t                    tag_set;

  always_comb begin
    trailer_word = trailer_t'(in_data_r);
    trailer_data = {trailer_word.tag, trailer_word.lane, trailer_word.reserved};
    crc_ok       = crc16_trailer(crc_r, trailer_data) == trailer_word.crc;
    lane_ok      = trailer_word.lane == LANE_ID;

    // Oldest open event with the frame's tag
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      match[k] = i_ev_open[k] & (i_ev_tag[k] == trailer_word.tag);
    end
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      for (int j = 0; j < OPEN_EVENTS; j++) begin
        older_match[j] = match[j] & i_ev_older[j][k];
      end
      oldest[k] = match[k] & ~|older_match;
    end
    hit             = |match;
    early_hit       = |(oldest & early_r);
    dup             = |(oldest & held_r);
    window          = i_ev_open & ~early_r;
    last_window     = |(window & i_ev_last);
    last_oldest     = |(oldest & i_ev_last);

    stray_frame     = trailer & ~(lane_ok & hit);
    by_tag          = trailer & lane_ok & hit;
    tag_skew        = by_tag & early_hit;
    tag_dup         = by_tag & ~early_hit & dup;
    tag_hold        = by_tag & ~early_hit & ~dup;
    tag_set         = ({OPEN_EVENTS{stray_frame}} & window) | ({OPEN_EVENTS{tag_dup}} & oldest);

    // The CRC result comes last, so it gates the verdict at the end
    vd_valid_nxt    = trailer;
    vd_slot_nxt     = cur_slot_r;
    vd_hold_nxt     = crc_ok & tag_hold;
    vd_crc_set_nxt  = (trailer & ~crc_ok) ? window : '0;
    vd_tag_set_nxt  = crc_ok ? tag_set : '0;
    vd_skew_set_nxt = (crc_ok & tag_skew) ? oldest : '0;
    vd_hold_set_nxt = (crc_ok & tag_hold) ? oldest : '0;
    vd_rd_crc_nxt   = trailer & ~crc_ok & last_window;
    vd_rd_tag_nxt   = crc_ok & ((stray_frame & last_window) | (tag_dup & last_oldest));
    vd_rd_skew_nxt  = crc_ok & tag_skew & last_oldest;
    vd_rd_hold_nxt  = crc_ok & tag_hold & last_oldest;
  end

  // ===========================================================================
  // Verdict applied to the open events
  // ===========================================================================

  always_comb begin
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      early_nxt[k] = ev_alloc[k] ? busy_nxt : (early_r[k] & ~start_word);
    end

    crc_flag_nxt  = (crc_flag_r | vd_crc_set_r) & ~i_ev_read;
    tag_flag_nxt  = (tag_flag_r | vd_tag_set_r) & ~i_ev_read;
    skew_flag_nxt = (skew_flag_r | vd_skew_set_r) & ~i_ev_read;
    held_nxt      = (held_r | vd_hold_set_r) & ~i_ev_read;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      held_slot_nxt[k] = vd_hold_set_r[k] ? vd_slot_r : held_slot_r[k];
    end
  end

  // Slot states
  logic [FRAME_SLOTS-1:0] release_slot;

  always_comb begin
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      release_slot[f] = vd_rd_hold_r & (vd_slot_r == SLOT_W'(f));
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        release_slot[f] |= i_ev_read[k] & held_r[k] & (held_slot_r[k] == SLOT_W'(f));
      end
    end

    // A released slot stays taken for one more edge, so a start word sampled at
    // the read edge still finds the frame held.
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      slot_state_nxt[f] = slot_state_r[f];
      if (start_word && new_slot == SLOT_W'(f)) begin
        slot_state_nxt[f] = SLOT_FILL;
      end else if (release_slot[f]) begin
        slot_state_nxt[f] = SLOT_DONE;
      end else if (vd_valid_r && vd_slot_r == SLOT_W'(f)) begin
        slot_state_nxt[f] = vd_hold_r ? SLOT_HELD : SLOT_FREE;
      end else if (slot_state_r[f] == SLOT_DONE) begin
        slot_state_nxt[f] = SLOT_FREE;
      end
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  // The read is formed one edge ahead, with the verdict of the trailer checked
  // in this clock merged in, so that every read output leaves on a register.
  logic                          rd_active;
  logic                          rd_crc;
  logic                          rd_tag;
  logic                          rd_skew;
  logic                          rd_held;
  logic                          rd_bad;
  logic        [     SLOT_W-1:0] rd_slot;
  logic                          rd_good_nxt;
  lane_flags_t                   rd_flags_nxt;
  logic        [FRAME_SLOTS-1:0] rd_mask_nxt;

  always_comb begin
    rd_active = |i_ev_last;
    rd_crc    = |(crc_flag_nxt & i_ev_last) | vd_rd_crc_nxt;
    rd_tag    = |(tag_flag_nxt & i_ev_last) | vd_rd_tag_nxt;
    rd_skew   = |(skew_flag_nxt & i_ev_last) | vd_rd_skew_nxt | busy_nxt;
    rd_held   = |(held_nxt & i_ev_last);
    rd_slot   = '0;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      rd_slot |= i_ev_last[k] ? held_slot_nxt[k] : '0;
    end
    if (!rd_held) rd_slot = vd_slot_nxt;

    rd_good_nxt = rd_active & (rd_held | vd_rd_hold_nxt) & ~rd_tag;
    rd_bad = rd_active & ~rd_good_nxt;

    rd_flags_nxt.crc    = rd_bad & rd_crc;
    rd_flags_nxt.tag    = rd_bad & rd_tag;
    rd_flags_nxt.skew   = rd_bad & rd_skew;
    rd_flags_nxt.absent = rd_bad & ~(rd_crc | rd_tag | rd_skew);

    for (int f = 0; f < FRAME_SLOTS; f++) begin
      rd_mask_nxt[f] = rd_good_nxt & (rd_slot == SLOT_W'(f));
    end
  end

  logic                          rd_good_r;
  lane_flags_t                   rd_flags_r;
  logic        [FRAME_SLOTS-1:0] rd_mask_r;

  assign o_good  = rd_good_r;
  assign o_flags = rd_flags_r;

  // Slot words behind a one-hot select of registers
  always_comb begin
    o_words = '0;
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      o_words |= rd_mask_r[f] ? slot_word_r[f] : '0;
    end
  end

  // ===========================================================================
  // Counter pulses
  // ===========================================================================

  logic [N_LCNT-1:0] inc_r;
  logic [N_LCNT-1:0] inc_nxt;

  always_comb begin
    inc_nxt = '0;
    inc_nxt[LCNT_ABSENT] = rd_flags_r.absent;
    inc_nxt[LCNT_CRC]    = rd_flags_r.crc;
    inc_nxt[LCNT_TAG]    = rd_flags_r.tag;
    inc_nxt[LCNT_SKEW]   = rd_flags_r.skew;
    inc_nxt[LCNT_STRAY]  = in_run_r & (orphan | (crc_ok & stray_frame));
    inc_nxt[LCNT_TRUNC]  = in_run_r & truncate;
  end

  assign o_inc = inc_r;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      cur_slot_r    <= '0;
      word_cnt_r    <= '0;
      slot_state_r  <= {FRAME_SLOTS{SLOT_FREE}};
      early_r       <= '0;
      crc_flag_r    <= '0;
      tag_flag_r    <= '0;
      skew_flag_r   <= '0;
      held_r        <= '0;
      held_slot_r   <= '0;
      vd_valid_r    <= 1'b0;
      vd_slot_r     <= '0;
      vd_hold_r     <= 1'b0;
      vd_crc_set_r  <= '0;
      vd_tag_set_r  <= '0;
      vd_skew_set_r <= '0;
      vd_hold_set_r <= '0;
      vd_rd_hold_r  <= 1'b0;
      rd_good_r     <= 1'b0;
      rd_flags_r    <= '0;
      rd_mask_r     <= '0;
      inc_r         <= '0;
    end else begin
      busy_r        <= busy_nxt;
      cur_slot_r    <= cur_slot_nxt;
      word_cnt_r    <= word_cnt_nxt;
      slot_state_r  <= slot_state_nxt;
      early_r       <= early_nxt;
      crc_flag_r    <= crc_flag_nxt;
      tag_flag_r    <= tag_flag_nxt;
      skew_flag_r   <= skew_flag_nxt;
      held_r        <= held_nxt;
      held_slot_r   <= held_slot_nxt;
      vd_valid_r    <= vd_valid_nxt;
      vd_slot_r     <= vd_slot_nxt;
      vd_hold_r     <= vd_hold_nxt;
      vd_crc_set_r  <= vd_crc_set_nxt;
      vd_tag_set_r  <= vd_tag_set_nxt;
      vd_skew_set_r <= vd_skew_set_nxt;
      vd_hold_set_r <= vd_hold_set_nxt;
      vd_rd_hold_r  <= vd_rd_hold_nxt;
      rd_good_r     <= rd_good_nxt;
      rd_flags_r    <= rd_flags_nxt;
      rd_mask_r     <= rd_mask_nxt;
      inc_r         <= inc_nxt;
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

  logic [FRAME_SLOTS-1:0] slot_filling;
  logic [FRAME_SLOTS-1:0][OPEN_EVENTS-1:0] slot_refs;

  always_comb begin
    for (int f = 0; f < FRAME_SLOTS; f++) begin
      slot_filling[f] = slot_state_r[f] == SLOT_FILL;
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        slot_refs[f][k] = held_r[k] & (held_slot_r[k] == SLOT_W'(f));
      end
    end
  end

  // Filling slots are the frame in progress and the frame awaiting its verdict
  a_fill_count :
  assert property ($countones(slot_filling) == 32'(busy_r) + 32'(vd_valid_r));

  // A start word with no frame in progress finds a free slot
  a_alloc_free :
  assert property (start_word && !busy_r |-> slot_free[new_slot]);

  a_reuse_fill :
  assert property (busy_r |-> slot_state_r[cur_slot_r] == SLOT_FILL);

  // The frame in progress and the frame awaiting its verdict are the only
  // filling slots, and a released slot is done for one edge only
  a_fill_slots :
  assert property (!(busy_r && vd_valid_r && (cur_slot_r == vd_slot_r)));

  for (genvar f = 0; f < FRAME_SLOTS; f++) begin : g_slot_life
    a_fill_owned :
    assert property ((slot_state_r[f] == SLOT_FILL) ==
      ((busy_r && (cur_slot_r == SLOT_W'(f))) || (vd_valid_r && (vd_slot_r == SLOT_W'(f)))));

    a_done_once :
    assert property (slot_state_r[f] == SLOT_DONE |=> slot_state_r[f] != SLOT_DONE);
  end

  for (genvar f = 0; f < FRAME_SLOTS; f++) begin : g_slot_assert
    // A held frame belongs to exactly one event, and a frame held by an event is held
    a_held_owned :
    assert property ((slot_state_r[f] == SLOT_HELD) == (slot_refs[f] != '0));

    a_held_once :
    assert property ($onehot0(slot_refs[f]));
  end

  // A held frame never outlives its event's read
  for (genvar k = 0; k < OPEN_EVENTS; k++) begin : g_event_assert
    a_held_alive :
    assert property (held_r[k] |-> i_ev_open[k] || i_ev_read[k]);
  end

  a_verdict_spacing :
  assert property (vd_valid_r |-> !trailer);
`endif

endmodule
