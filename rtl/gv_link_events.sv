// =============================================================================
// gv_link_events.sv : marker rules, open events and read strobes
// =============================================================================

module gv_link_events
  import gv_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_run_en,
  input  logic                                    i_evt_marker,
  input  logic [      TAG_W-1:0]                  i_evt_tag,
  input  logic                                    i_evt_bank,
  output logic                                    o_open_ready,
  output logic [      TAG_W-1:0]                  o_tag_next,
  output logic                                    o_run_first,
  output logic [OPEN_EVENTS-1:0]                  o_alloc_sel,
  output logic [OPEN_EVENTS-1:0]                  o_ev_open,
  output logic [OPEN_EVENTS-1:0][      TAG_W-1:0] o_ev_tag,
  output logic [OPEN_EVENTS-1:0][OPEN_EVENTS-1:0] o_ev_older,
  output logic [OPEN_EVENTS-1:0]                  o_ev_last,
  output logic [OPEN_EVENTS-1:0]                  o_ev_read,
  output logic                                    o_open,
  output logic [      TAG_W-1:0]                  o_open_tag,
  output logic                                    o_open_seq_ok,
  output logic                                    o_open_first,
  output logic                                    o_rd_valid,
  output logic [      TAG_W-1:0]                  o_rd_tag,
  output logic                                    o_rd_bank,
  output logic                                    o_rd_seq_err,
  output logic                                    o_rd_first,
  output logic                                    o_marker_drop,
  output logic                                    o_marker_idle,
  output logic                                    o_tag_seq
);

  // ===========================================================================
  // Local constants
  // ===========================================================================

  localparam int unsigned GAP_W = $clog2(MARKER_SPACING);
  localparam int unsigned AGE_W = $clog2(READ_AT + 1);

  // A trailer is checked one edge after it is sampled, so an event stays open
  // to it up to age 24 and is read at age 25
  localparam int unsigned AGE_OPEN = TRAILER_LAST + 1;
  localparam int unsigned AGE_LAST = READ_AT - 1;

  typedef logic [OPEN_EVENTS-1:0] ev_mask_t;

  // ===========================================================================
  // Marker rules
  // ===========================================================================

  // The spacing rule is kept as a registered qualifier (open_ready_r), which
  // the lane receivers and the swap unit combine with the marker themselves.
  logic [GAP_W-1:0] gap_r;
  logic [GAP_W-1:0] gap_nxt;
  logic             open_ready_r;
  logic             run_first_r;
  logic             run_first_nxt;
  logic [TAG_W-1:0] tag_next_r;
  logic [TAG_W-1:0] tag_next_nxt;
  logic             marker_open;
  logic             marker_drop;
  logic             marker_idle;
  logic             seq_err;

  always_comb begin
    marker_idle = i_evt_marker & ~i_run_en;
    marker_drop = i_evt_marker & i_run_en & ~open_ready_r;
    marker_open = i_evt_marker & i_run_en & open_ready_r;
    seq_err     = marker_open & ~run_first_r & (i_evt_tag != tag_next_r);

    // Spacing counts from the last opening marker, whatever RUN_EN does
    if (marker_open) begin
      gap_nxt = GAP_W'(MARKER_SPACING - 1);
    end else if (gap_r != '0) begin
      gap_nxt = gap_r - GAP_W'(1);
    end else begin
      gap_nxt = gap_r;
    end

    // First event of a run
    if (!i_run_en) begin
      run_first_nxt = 1'b1;
    end else if (marker_open) begin
      run_first_nxt = 1'b0;
    end else begin
      run_first_nxt = run_first_r;
    end

    tag_next_nxt = marker_open ? i_evt_tag + TAG_W'(1) : tag_next_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r         <= '0;
      open_ready_r  <= 1'b1;
      run_first_r   <= 1'b1;
      tag_next_r    <= '0;
      o_open        <= 1'b0;
      o_open_tag    <= '0;
      o_open_seq_ok <= 1'b0;
      o_open_first  <= 1'b0;
      o_marker_drop <= 1'b0;
      o_marker_idle <= 1'b0;
      o_tag_seq     <= 1'b0;
    end else begin
      gap_r         <= gap_nxt;
      open_ready_r  <= (gap_nxt == '0);
      run_first_r   <= run_first_nxt;
      tag_next_r    <= tag_next_nxt;
      o_open        <= marker_open;
      o_open_tag    <= marker_open ? i_evt_tag : '0;
      o_open_seq_ok <= marker_open & ~seq_err;
      o_open_first  <= marker_open & run_first_r;
      o_marker_drop <= marker_drop;
      o_marker_idle <= marker_idle;
      o_tag_seq     <= seq_err;
    end
  end

  assign o_open_ready = open_ready_r;
  assign o_tag_next   = tag_next_r;
  assign o_run_first  = run_first_r;

  // ===========================================================================
  // Open events
  // ===========================================================================

  ev_mask_t                                    alloc_sel_r;
  ev_mask_t                                    ev_alloc;
  ev_mask_t                                    ev_alloc_r;
  ev_mask_t                                    ev_valid_r;
  ev_mask_t                                    ev_valid_nxt;
  ev_mask_t                                    ev_open_r;
  ev_mask_t                                    ev_open_nxt;
  ev_mask_t                                    ev_last_r;
  ev_mask_t                                    ev_last_nxt;
  ev_mask_t                                    ev_read_r;
  logic     [OPEN_EVENTS-1:0][      AGE_W-1:0] ev_age_r;
  logic     [OPEN_EVENTS-1:0][      AGE_W-1:0] ev_age_nxt;
  logic     [OPEN_EVENTS-1:0][OPEN_EVENTS-1:0] ev_older_r;
  logic     [OPEN_EVENTS-1:0][OPEN_EVENTS-1:0] ev_older_nxt;
  logic     [OPEN_EVENTS-1:0][      TAG_W-1:0] ev_tag_r;
  ev_mask_t                                    ev_bank_r;
  ev_mask_t                                    ev_seq_err_r;
  ev_mask_t                                    ev_first_r;

  // Entries are taken in ring order. An entry lives 25 clocks and markers are at
  // least 8 apart, so the next entry is always free when a marker opens an event.
  always_comb begin
    ev_alloc = {OPEN_EVENTS{marker_open}} & alloc_sel_r;

    for (int k = 0; k < OPEN_EVENTS; k++) begin
      ev_valid_nxt[k] = ev_alloc[k] | (ev_valid_r[k] & (ev_age_r[k] != AGE_W'(READ_AT)));
      ev_open_nxt[k]  = ev_alloc[k] | (ev_open_r[k] & (ev_age_r[k] != AGE_W'(AGE_OPEN)));
      ev_last_nxt[k]  = ev_valid_r[k] & (ev_age_r[k] == AGE_W'(AGE_LAST - 1));
      ev_age_nxt[k]   = ev_alloc[k] ? AGE_W'(1) : ev_age_r[k] + AGE_W'(ev_valid_r[k]);
    end

    // Age order, entry j older than entry k
    ev_older_nxt = ev_older_r;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      if (ev_alloc[k]) begin
        for (int j = 0; j < OPEN_EVENTS; j++) begin
          ev_older_nxt[j][k] = (j != k);
          ev_older_nxt[k][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_sel_r <= ev_mask_t'(1);
      ev_alloc_r  <= '0;
      ev_valid_r  <= '0;
      ev_open_r   <= '0;
      ev_last_r   <= '0;
      ev_read_r   <= '0;
      ev_age_r    <= '0;
      ev_older_r  <= '0;
    end else begin
      if (marker_open) alloc_sel_r <= {alloc_sel_r[OPEN_EVENTS-2:0], alloc_sel_r[OPEN_EVENTS-1]};
      ev_alloc_r <= ev_alloc;
      ev_valid_r <= ev_valid_nxt;
      ev_open_r  <= ev_open_nxt;
      ev_last_r  <= ev_last_nxt;
      ev_read_r  <= ev_last_r;
      ev_age_r   <= ev_age_nxt;
      ev_older_r <= ev_older_nxt;
    end
  end

  // The bank of a marker comes registered from the swap unit one edge later,
  // and is needed only at the read. Tag, bank and run start select state in
  // the lanes and further down, so they are reset.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      if (ev_alloc[k]) ev_seq_err_r[k] <= seq_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_tag_r   <= '0;
      ev_bank_r  <= '0;
      ev_first_r <= '0;
    end else begin
      for (int k = 0; k < OPEN_EVENTS; k++) begin
        if (ev_alloc[k]) begin
          ev_tag_r[k]   <= i_evt_tag;
          ev_first_r[k] <= run_first_r;
        end
        if (ev_alloc_r[k]) ev_bank_r[k] <= i_evt_bank;
      end
    end
  end

  assign o_alloc_sel = alloc_sel_r;
  assign o_ev_open   = ev_open_r;
  assign o_ev_tag    = ev_tag_r;
  assign o_ev_older  = ev_older_r;
  assign o_ev_last   = ev_last_r;
  assign o_ev_read   = ev_read_r;

  // ===========================================================================
  // Read strobe and event fields
  // ===========================================================================

  logic [TAG_W-1:0] rd_tag_nxt;
  logic             rd_bank_nxt;
  logic             rd_seq_err_nxt;
  logic             rd_first_nxt;

  always_comb begin
    rd_tag_nxt     = '0;
    rd_bank_nxt    = 1'b0;
    rd_seq_err_nxt = 1'b0;
    rd_first_nxt   = 1'b0;
    for (int k = 0; k < OPEN_EVENTS; k++) begin
      rd_tag_nxt |= ev_last_r[k] ? ev_tag_r[k] : '0;
      rd_bank_nxt |= ev_last_r[k] & ev_bank_r[k];
      rd_seq_err_nxt |= ev_last_r[k] & ev_seq_err_r[k];
      rd_first_nxt |= ev_last_r[k] & ev_first_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_valid   <= 1'b0;
      o_rd_tag     <= '0;
      o_rd_bank    <= 1'b0;
      o_rd_seq_err <= 1'b0;
      o_rd_first   <= 1'b0;
    end else begin
      o_rd_valid   <= |ev_last_r;
      o_rd_tag     <= rd_tag_nxt;
      o_rd_bank    <= rd_bank_nxt;
      o_rd_seq_err <= rd_seq_err_nxt;
      o_rd_first   <= rd_first_nxt;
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
  logic [READ_AT-2:0] open_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_hist_r <= '0;
    end else begin
      open_hist_r <= {open_hist_r[READ_AT-3:0], o_open};
    end
  end

  a_read_per_open :
  assert property (o_rd_valid == open_hist_r[READ_AT-2]);

  a_events_in_flight :
  assert property ($countones({o_open, open_hist_r}) <= OPEN_EVENTS);

  a_alloc_free :
  assert property (marker_open |-> !(|(ev_valid_r & alloc_sel_r)));

  a_alloc_onehot :
  assert property ($onehot(alloc_sel_r));

  a_ready_is_gap :
  assert property (open_ready_r == (gap_r == '0));

  // An event is open from its open strobe for AGE_OPEN clocks
  a_open_count :
  assert property ($countones(ev_open_r) == $countones({o_open, open_hist_r[AGE_OPEN-2:0]}));

  a_read_single :
  assert property (o_rd_valid |=> !o_rd_valid);

  a_last_onehot :
  assert property ($onehot0(ev_last_r));

  a_read_onehot :
  assert property ($onehot0(ev_read_r));

  a_read_valid :
  assert property (ev_read_r == (ev_valid_r & ~ev_open_r));
`endif

endmodule
