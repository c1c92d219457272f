// =============================================================================
// gv_link_events.sv : marker rules, open events and read strobes
// =============================================================================

module gv_link_events
  import gv_pkg::*;
  import gv_link_pkg::*;
(
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  input  logic                                     i_run_en,
  input  logic                                     i_evt_marker,
  input  logic        [      TAG_W-1:0]            i_evt_tag,
  input  logic                                     i_evt_bank,
  output logic                                     o_open_ready_r,
  output logic        [      TAG_W-1:0]            o_tag_next_r,
  output logic                                     o_run_first_r,
  output event_mask_t                              o_alloc_select_r,
  output event_mask_t                              o_event_open_r,
  output logic        [OPEN_EVENTS-1:0][TAG_W-1:0] o_event_tag_r,
  output event_mask_t [OPEN_EVENTS-1:0]            o_event_older_r,
  output event_mask_t                              o_event_last_r,
  output event_mask_t                              o_event_read_r,
  output logic                                     o_open_r,
  output logic        [      TAG_W-1:0]            o_open_tag_r,
  output logic                                     o_read_valid_r,
  output logic        [      TAG_W-1:0]            o_read_tag_r,
  output logic                                     o_read_bank_r,
  output logic                                     o_read_sequence_error_r,
  output logic                                     o_read_first_r,
  output logic                                     o_marker_drop_r,
  output logic                                     o_marker_idle_r,
  output logic                                     o_tag_sequence_r
);

  // ===========================================================================
  // Local constants
  // ===========================================================================

  // A trailer is checked one edge after it is sampled, so an event stays open
  // to trailers up to age 24 and is read at age 25.
  localparam int unsigned AGE_OPEN = TRAILER_LAST + 1;
  localparam int unsigned AGE_LAST = READ_AT - 1;

  // ===========================================================================
  // Marker rules
  // ===========================================================================

  // The spacing rule leaves this unit only as the registered qualifier
  // o_open_ready_r, and every reader forms the open of a marker at its own
  // edge, so no marker logic sits in front of another unit's registers.
  marker_gap_t             gap_r;
  marker_gap_t             gap_nxt;
  logic                    run_first_nxt;
  logic        [TAG_W-1:0] tag_next_nxt;
  logic                    marker_open;
  logic                    marker_drop;
  logic                    marker_idle;
  logic                    sequence_error;

  always_comb begin
    marker_idle    = i_evt_marker & ~i_run_en;
    marker_drop    = i_evt_marker & i_run_en & ~o_open_ready_r;
    marker_open    = i_evt_marker & i_run_en & o_open_ready_r;
    sequence_error = marker_open & ~o_run_first_r & (i_evt_tag != o_tag_next_r);

    // Spacing counts from the last opening marker, whatever RUN_EN does
    if (marker_open) begin
      gap_nxt = marker_gap_t'(MARKER_SPACING - 1);
    end else if (gap_r != '0) begin
      gap_nxt = gap_r - marker_gap_t'(1);
    end else begin
      gap_nxt = gap_r;
    end

    // First event of a run
    if (!i_run_en) begin
      run_first_nxt = 1'b1;
    end else if (marker_open) begin
      run_first_nxt = 1'b0;
    end else begin
      run_first_nxt = o_run_first_r;
    end

    tag_next_nxt = marker_open ? i_evt_tag + TAG_W'(1) : o_tag_next_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r            <= '0;
      o_open_ready_r   <= 1'b1;
      o_run_first_r    <= 1'b1;
      o_tag_next_r     <= '0;
      o_open_r         <= 1'b0;
      o_open_tag_r     <= '0;
      o_marker_drop_r  <= 1'b0;
      o_marker_idle_r  <= 1'b0;
      o_tag_sequence_r <= 1'b0;
    end else begin
      gap_r            <= gap_nxt;
      o_open_ready_r   <= (gap_nxt == '0);
      o_run_first_r    <= run_first_nxt;
      o_tag_next_r     <= tag_next_nxt;
      o_open_r         <= marker_open;
      o_open_tag_r     <= marker_open ? i_evt_tag : '0;
      o_marker_drop_r  <= marker_drop;
      o_marker_idle_r  <= marker_idle;
      o_tag_sequence_r <= sequence_error;
    end
  end

  // ===========================================================================
  // Open events
  // ===========================================================================

  event_mask_t                   event_alloc;
  event_mask_t                   event_alloc_r;
  event_mask_t                   event_valid_r;
  event_mask_t                   event_valid_nxt;
  event_mask_t                   event_open_nxt;
  event_mask_t                   event_last_nxt;
  event_age_t  [OPEN_EVENTS-1:0] event_age_r;
  event_age_t  [OPEN_EVENTS-1:0] event_age_nxt;
  event_mask_t [OPEN_EVENTS-1:0] event_older_nxt;
  event_mask_t                   event_bank_r;
  event_mask_t                   event_sequence_error_r;
  event_mask_t                   event_first_r;

  // Entries are taken in ring order. An entry lives 25 clocks and markers are
  // at least 8 apart, so the next entry is always free when a marker opens.
  always_comb begin
    event_alloc = {OPEN_EVENTS{marker_open}} & o_alloc_select_r;

    for (int k = 0; k < OPEN_EVENTS; k++) begin
      event_valid_nxt[k] = event_alloc[k] |
                           (event_valid_r[k] & (event_age_r[k] != event_age_t'(READ_AT)));
      event_open_nxt[k]  = event_alloc[k] |
                           (o_event_open_r[k] & (event_age_r[k] != event_age_t'(AGE_OPEN)));
      event_last_nxt[k] = event_valid_r[k] & (event_age_r[k] == event_age_t'(AGE_LAST - 1));
      event_age_nxt[k]   = event_alloc[k] ? event_age_t'(1) :
                           event_age_r[k] + event_age_t'(event_valid_r[k]);
    end

    // Age order, entry j older than entry k
    event_older_nxt = o_event_older_r;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      if (event_alloc[k]) begin
        for (int j = 0; j < OPEN_EVENTS; j++) begin
          event_older_nxt[j][k] = (j != k);
          event_older_nxt[k][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_alloc_select_r <= event_mask_t'(1);
      event_alloc_r    <= '0;
      event_valid_r    <= '0;
      o_event_open_r   <= '0;
      o_event_last_r   <= '0;
      o_event_read_r   <= '0;
      event_age_r      <= '0;
      o_event_older_r  <= '0;
    end else begin
      if (marker_open) begin
        o_alloc_select_r <= {o_alloc_select_r[OPEN_EVENTS-2:0], o_alloc_select_r[OPEN_EVENTS-1]};
      end
      event_alloc_r   <= event_alloc;
      event_valid_r   <= event_valid_nxt;
      o_event_open_r  <= event_open_nxt;
      o_event_last_r  <= event_last_nxt;
      o_event_read_r  <= o_event_last_r;
      event_age_r     <= event_age_nxt;
      o_event_older_r <= event_older_nxt;
    end
  end

  // Event fields
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      if (event_alloc[k]) event_sequence_error_r[k] <= sequence_error;
    end
  end

  // Tag, bank and run start select state in the lanes and further down, so
  // they are reset. The bank of a marker arrives one edge after it, registered
  // by the swap unit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event_tag_r <= '0;
      event_bank_r  <= '0;
      event_first_r <= '0;
    end else begin
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        if (event_alloc[k]) begin
          o_event_tag_r[k] <= i_evt_tag;
          event_first_r[k] <= o_run_first_r;
        end
        if (event_alloc_r[k]) event_bank_r[k] <= i_evt_bank;
      end
    end
  end

  // ===========================================================================
  // Read strobe and event fields
  // ===========================================================================

  logic [TAG_W-1:0] read_tag_nxt;
  logic             read_bank_nxt;
  logic             read_sequence_error_nxt;
  logic             read_first_nxt;

  always_comb begin
    read_tag_nxt            = '0;
    read_bank_nxt           = 1'b0;
    read_sequence_error_nxt = 1'b0;
    read_first_nxt          = 1'b0;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      read_tag_nxt |= o_event_last_r[k] ? o_event_tag_r[k] : '0;
      read_bank_nxt |= o_event_last_r[k] & event_bank_r[k];
      read_sequence_error_nxt |= o_event_last_r[k] & event_sequence_error_r[k];
      read_first_nxt |= o_event_last_r[k] & event_first_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_valid_r          <= 1'b0;
      o_read_tag_r            <= '0;
      o_read_bank_r           <= 1'b0;
      o_read_sequence_error_r <= 1'b0;
      o_read_first_r          <= 1'b0;
    end else begin
      o_read_valid_r          <= |o_event_last_r;
      o_read_tag_r            <= read_tag_nxt;
      o_read_bank_r           <= read_bank_nxt;
      o_read_sequence_error_r <= read_sequence_error_nxt;
      o_read_first_r          <= read_first_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Opens seen at T+1, shifted to the read at T+25
  logic [READ_AT-2:0] open_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_history_r <= '0;
    end else begin
      open_history_r <= {open_history_r[READ_AT-3:0], o_open_r};
    end
  end

  a_read_per_open :
  assert property (o_read_valid_r == open_history_r[READ_AT-2]);

  a_events_in_flight :
  assert property ($countones({o_open_r, open_history_r}) <= OPEN_EVENTS);

  a_alloc_free :
  assert property (marker_open |-> !(|(event_valid_r & o_alloc_select_r)));

  a_alloc_onehot :
  assert property ($onehot(o_alloc_select_r));

  a_ready_is_gap :
  assert property (o_open_ready_r == (gap_r == '0));

  // Open for AGE_OPEN clocks from the open strobe
  a_open_count :
  assert property ($countones(
    o_event_open_r
  ) == $countones(
    {o_open_r, open_history_r[AGE_OPEN-2:0]}
  ));

  a_read_single :
  assert property (o_read_valid_r |=> !o_read_valid_r);

  a_last_onehot :
  assert property ($onehot0(o_event_last_r));

  a_read_onehot :
  assert property ($onehot0(o_event_read_r));

  a_read_valid :
  assert property (o_event_read_r == (event_valid_r & ~o_event_open_r));
`endif

endmodule
