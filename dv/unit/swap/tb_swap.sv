// =============================================================================
// tb_swap.sv : model swap unit testbench
// =============================================================================

module tb_swap;
  import gv_pkg::*;
  import tb_rng_pkg::*;

  localparam int unsigned TREE_LANES = 2;
  localparam int unsigned LANES = lane_count(OBJ_LANES_STD);
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned RANDOM_STEPS = 4000;

  // Register and window addresses
  localparam bit [19:0] A_CTRL = 20'h008;
  localparam bit [19:0] A_STATUS = 20'h00C;
  localparam bit [19:0] A_LATENCY = 20'h010;
  localparam bit [19:0] A_BANK_SEL = 20'h014;
  localparam bit [19:0] A_SWAP_CTRL = 20'h018;
  localparam bit [19:0] A_SWAP_STATUS = 20'h01C;
  localparam bit [19:0] A_PRESCALE0 = 20'(4 * 'hC200);
  localparam bit [19:0] A_TRACK0 = 20'(4 * 'hC300);
  localparam int unsigned TRACK_WORDS = 8;

  localparam bit [31:0] ARM = 32'h0001_0000;
  localparam bit [31:0] CANCEL = 32'h0002_0000;

  // Refusal codes, as numbered in the register description
  localparam bit [2:0] C_NONE = 3'd0;
  localparam bit [2:0] C_NOT_AHEAD = 3'd1;
  localparam bit [2:0] C_NO_MARKER = 3'd2;
  localparam bit [2:0] C_BUSY = 3'd3;
  localparam bit [2:0] C_NOT_ARMED = 3'd4;
  localparam bit [2:0] C_BAD_CMD = 3'd5;

  // ===========================================================================
  // Clock and units
  // ===========================================================================

  logic                                                                             clk;
  logic                                                                             rst_n;
  logic                                                                             run_en;
  logic          [ LATENCY_W-1:0]                                                   latency;
  logic                                                                             bank_sel;
  tbl_req_t                                                                         tbl_req;
  tbl_rsp_t                                                                         tbl_rsp;
  logic                                                                             busy;
  logic                                                                             dec_valid;
  logic                                                                             evt_marker;
  logic          [     TAG_W-1:0]                                                   evt_tag;
  logic                                                                             evt_bank;
  logic                                                                             open_ready;
  logic          [     TAG_W-1:0]                                                   tag_next;
  logic                                                                             run_first;
  logic                                                                             open;
  logic          [     TAG_W-1:0]                                                   open_tag;
  aligned_evt_t                                                                     aligned;
  logic                                                                             marker_drop;
  logic                                                                             marker_idle;
  logic                                                                             tag_seq;
  logic          [     LANES-1:0][     N_LCNT-1:0]                                  lane_inc;
  logic                                                                             run_stop;
  swap_cmd_t                                                                        swap_cmd;
  logic                                                                             swap_refuse;
  logic                                                                             swap_commit;
  swap_state_t                                                                      swap_state;
  logic          [TREE_LANES-1:0][     LEVELS-1:0]                                  rd_en;
  logic          [TREE_LANES-1:0][     LEVELS-1:0]                                  rd_bank;
  logic          [TREE_LANES-1:0][     LEVELS-1:0][   NODE_ADDR_W-1:0]              rd_addr;
  logic          [TREE_LANES-1:0]                                                   leaf_rd_en;
  logic          [TREE_LANES-1:0]                                                   leaf_rd_bank;
  node_t         [TREE_LANES-1:0]                                                   rd_root;
  node_pair_t    [TREE_LANES-1:0][     LEVELS-1:1]                                  rd_pair;
  leaf_row_t     [TREE_LANES-1:0]                                                   rd_leaf;
  logic          [TREE_LANES-1:0][            1:0][TREES_PER_LANE-1:0][CLASS_W-1:0] class_out;
  logic          [           1:0][    N_CLASS-1:0][       SCORE_W-1:0]              base_out;
  cut_t          [           1:0][     N_CUTS-1:0]                                  cut_out;
  trig_t         [           1:0][     N_TRIG-1:0]                                  trig_out;
  logic          [           1:0][     N_TRIG-1:0][    PRESCALE_W-1:0]              prescale_out;
  track_params_t [           1:0]                                                   track_out;

  // Leaf row reads, never driven here
  logic          [TREE_LANES-1:0][NODE_ADDR_W-1:0]                                  leaf_rd_addr;

  assign leaf_rd_en   = '0;
  assign leaf_rd_bank = '0;
  assign leaf_rd_addr = '0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_apb_driver bus (clk);

  tb_csr_dut #(
    .TREE_LANES(TREE_LANES)
  ) u_csr (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb        (bus),
    .run_en     (run_en),
    .latency    (latency),
    .bank_sel   (bank_sel),
    .tbl_req    (tbl_req),
    .tbl_rsp    (tbl_rsp),
    .busy       (busy),
    .open       (open),
    .open_tag   (open_tag),
    .marker_drop(marker_drop),
    .marker_idle(marker_idle),
    .tag_seq    (tag_seq),
    .lane_inc   (lane_inc),
    .run_stop   (run_stop),
    .swap_cmd   (swap_cmd),
    .swap_refuse(swap_refuse),
    .swap_commit(swap_commit),
    .swap_state (swap_state)
  );

  gv_link_align u_link_align (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_run_en     (run_en),
    .i_evt_marker (evt_marker),
    .i_evt_tag    (evt_tag),
    .i_evt_bank   (evt_bank),
    .i_lane_data  ('0),
    .i_lane_valid ('0),
    .i_lane_start ('0),
    .o_open_ready (open_ready),
    .o_tag_next   (tag_next),
    .o_run_first  (run_first),
    .o_open       (open),
    .o_open_tag   (open_tag),
    .o_evt        (aligned),
    .o_marker_drop(marker_drop),
    .o_marker_idle(marker_idle),
    .o_tag_seq    (tag_seq),
    .o_lane_inc   (lane_inc)
  );

  gv_model_bank #(
    .TREE_LANES(TREE_LANES)
  ) u_model_bank (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_bank_sel    (bank_sel),
    .i_tbl_req     (tbl_req),
    .o_tbl_rsp     (tbl_rsp),
    .i_run_en      (run_en),
    .i_run_stop    (run_stop),
    .i_evt_marker  (evt_marker),
    .i_evt_tag     (evt_tag),
    .i_open_ready  (open_ready),
    .i_tag_next    (tag_next),
    .i_run_first   (run_first),
    .o_evt_bank    (evt_bank),
    .i_open        (open),
    .i_open_tag    (open_tag),
    .i_dec_valid   (dec_valid),
    .i_swap_cmd    (swap_cmd),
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
    .o_prescale    (prescale_out),
    .o_track_params(track_out)
  );

  // ===========================================================================
  // Reference model, written from the swap rules of the specification
  // ===========================================================================

  typedef struct {
    longint    marker;
    longint    decision;
    bit        bank;
    bit [15:0] tag;
  } event_t;

  // Registers
  bit                 m_run_en;
  bit          [ 7:0] m_latency;
  bit                 m_bank_sel;
  bit                 m_run_event;
  bit                 m_armed;
  bit                 m_done;
  bit                 m_cancelled;
  bit          [ 2:0] m_code;
  bit          [15:0] m_tag;

  // Marker history
  longint             m_last_open;
  bit                 m_spaced;
  bit                 m_seen;
  bit          [15:0] m_newest;
  bit                 m_prev_valid;
  bit          [15:0] m_prev_tag;

  // Event opened at the previous edge, judged for the commit at this one
  bit                 m_pend;
  bit                 m_pend_prev_valid;
  bit          [15:0] m_pend_prev_tag;
  bit          [15:0] m_pend_tag;

  event_t             m_flight            [$];
  event_t             m_reads             [$];
  event_t             m_starts            [$];
  bit          [31:0] m_table             [2] [int];
  bit                 model_valid;

  // Statistics for the end report
  int unsigned        n_commits;
  int unsigned        n_arms;
  int unsigned        n_codes             [8];
  int unsigned        n_cancels;
  int unsigned        n_table_refused;
  int unsigned        n_track_served;
  int unsigned        n_track_refused;
  int unsigned        n_track_checks;
  int unsigned        n_new_before_commit;

  function automatic bit at_or_after(input bit [15:0] tag, input bit [15:0] base);
    bit [15:0] d = tag - base;
    return d < 16'h8000;
  endfunction

  // Bits a window word keeps, the others read as zero
  function automatic bit [31:0] table_bits(input int word);
    int first;
    first = int'(A_TRACK0 >> 2);
    if (word == first) return 32'h03FF_0077;
    if (word > first && word < first + int'(TRACK_WORDS)) return 32'h0000_0FFF;
    return 32'h0000_FFFF;
  endfunction

  function automatic bit is_track_word(input bit [19:0] addr);
    return addr >= A_TRACK0 && addr < A_TRACK0 + 20'(4 * TRACK_WORDS);
  endfunction

  function automatic void model_reset();
    m_run_en = 1'b0;
    m_latency = 8'd58;
    m_bank_sel = 1'b0;
    m_run_event = 1'b0;
    m_armed = 1'b0;
    m_done = 1'b0;
    m_cancelled = 1'b0;
    m_code = C_NONE;
    m_tag = '0;
    m_spaced = 1'b1;
    m_last_open = -100;
    m_seen = 1'b0;
    m_newest = '0;
    m_prev_valid = 1'b0;
    m_prev_tag = '0;
    m_pend = 1'b0;
    m_flight.delete();
    m_reads.delete();
    m_starts.delete();
  endfunction

  // An event in flight on the bank the window addresses
  function automatic bit model_drain();
    foreach (m_flight[i]) if (m_flight[i].bank != m_bank_sel) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit [31:0] model_status();
    return {
      26'd0,
      m_run_event || (m_pend && m_run_en),
      model_drain(),
      m_armed,
      m_bank_sel,
      m_flight.size() != 0,
      m_run_en
    };
  endfunction

  function automatic bit [31:0] model_swap_status();
    return {m_tag, 9'd0, m_code, m_cancelled, m_done, model_drain(), m_armed};
  endfunction

  // ===========================================================================
  // Bus and marker drive
  // ===========================================================================

  // Window state at the setup edge of the transfer on the bus
  bit                 req_lock;
  bit                 req_window_bank;

  // Edges since the bus last carried a transfer
  int unsigned        bus_quiet;

  // Bank the design gave each opened event, by marker edge
  bit                 dut_bank           [longint];

  // Markers every mk_period clocks from mk_next, tags counting from mk_tag
  bit                 mk_on;
  longint             mk_next;
  int unsigned        mk_period;
  bit          [15:0] mk_tag;
  bit                 mk_override;
  bit          [15:0] mk_override_tag;
  bit                 mk_random_gap;
  int unsigned        mk_corrupt_percent;
  bit                 rst_plan;

  longint             cycle;

  // The bank of a marker leaves the swap unit one edge after the marker
  bit                 bank_due_valid;
  bit                 bank_due;
  longint             bank_due_cycle;
  string              step_name;

  function automatic void fail(input string what, input string expected, input string seen);
    $fatal(1, "[edge %0d, %s] %s\n  expected: %s\n  seen:     %s", cycle, step_name, what,
           expected, seen);
  endfunction

  function automatic void drive();
    // Marker
    evt_marker = 1'b0;
    evt_tag = 16'(rnd());
    if (mk_on && cycle == mk_next) begin
      evt_marker = 1'b1;
      evt_tag = mk_tag;
      if (mk_override) begin
        evt_tag = mk_override_tag;
        mk_override = 1'b0;
      end else if (chance(mk_corrupt_percent)) begin
        evt_tag = 16'(rnd());
      end
      mk_tag++;
      mk_next += mk_random_gap ? longint'(6 + rnd() % 14) : longint'(mk_period);
    end

    // Decisions and busy from the events in flight
    dec_valid = 1'b0;
    foreach (m_flight[i]) if (m_flight[i].decision == cycle) dec_valid = 1'b1;
    busy = (m_flight.size() != 0);

    // Tree starts of level 0 on the event's bank
    rd_en = '0;
    rd_bank = '0;
    rd_addr = '0;
    foreach (m_starts[i]) begin
      if (cycle >= m_starts[i].marker + START_AT &&
          cycle < m_starts[i].marker + START_AT + TREES_PER_LANE) begin
        for (int l = 0; l < TREE_LANES; l++) begin
          rd_en[l][0]   = 1'b1;
          rd_bank[l][0] = m_starts[i].bank;
          rd_addr[l][0] = NODE_ADDR_W'(cycle - m_starts[i].marker - START_AT);
        end
      end
    end

    // Reset, and noise on the bus while no transfer is driven
    rst_n = !rst_plan;
    if (!bus.psel) bus.release_bus(rnd());
  endfunction

  // ===========================================================================
  // Edge check and model update
  // ===========================================================================

  function automatic void check_state();
    if (!model_valid || !rst_n) return;
    if (swap_state.armed !== m_armed || swap_state.done !== m_done ||
        swap_state.cancelled !== m_cancelled || swap_state.code !== m_code ||
        swap_state.tag !== m_tag || swap_state.drain !== model_drain()) begin
      fail("swap state", $sformatf(
           "armed %b drain %b done %b cancelled %b code %0d tag 0x%04h",
           m_armed,
           model_drain(),
           m_done,
           m_cancelled,
           m_code,
           m_tag
           ), $sformatf(
           "armed %b drain %b done %b cancelled %b code %0d tag 0x%04h",
           swap_state.armed,
           swap_state.drain,
           swap_state.done,
           swap_state.cancelled,
           swap_state.code,
           swap_state.tag
           ));
    end
    if (bank_sel !== m_bank_sel || run_en !== m_run_en) begin
      fail("BANK_SEL or RUN_EN", $sformatf("%b %b", m_bank_sel, m_run_en), $sformatf(
           "%b %b", bank_sel, run_en));
    end

    if (bus_quiet >= 2) check_track_params();

    // Aligned read at marker + 25 with the event's bank
    if (m_reads.size() != 0 && m_reads[0].marker + READ_AT == cycle) begin
      if (aligned.info.valid !== 1'b1 || aligned.info.bank !== m_reads[0].bank ||
          aligned.info.tag !== m_reads[0].tag) begin
        fail("aligned read", $sformatf("valid 1 bank %b tag 0x%04h", m_reads[0].bank, m_reads[0].tag
             ), $sformatf(
             "valid %b bank %b tag 0x%04h", aligned.info.valid, aligned.info.bank, aligned.info.tag
             ));
      end
      void'(m_reads.pop_front());
    end else if (aligned.info.valid !== 1'b0) begin
      fail("aligned read", "none", $sformatf("tag 0x%04h", aligned.info.tag));
    end
  endfunction

  // Every track parameter of both banks whose word the bench has written
  function automatic void check_track_params();
    int                   first;
    track_params_t        seen;
    bit            [31:0] value;
    first = int'(A_TRACK0 >> 2);
    for (int b = 0; b < 2; b++) begin
      seen = track_out[b];
      if (m_table[b].exists(first)) begin
        value = m_table[b][first];
        if (seen.min_stubs !== value[2:0] || seen.max_chi2 !== value[6:4] ||
            seen.weight_clip !== value[25:16]) begin
          fail($sformatf("bank %0d track selection", b), $sformatf(
               "stubs %0d chi2 %0d clip %0d", value[2:0], value[6:4], value[25:16]), $sformatf(
               "stubs %0d chi2 %0d clip %0d", seen.min_stubs, seen.max_chi2, seen.weight_clip));
        end
        n_track_checks++;
      end
      for (int r = 0; r < int'(ETA_REGIONS) - 1; r++) begin
        if (m_table[b].exists(
            first + 1 + r
          ) && seen.eta_bound[r] !== m_table[b][first+1+r][ETA_BOUND_W-1:0]) begin
          fail($sformatf("bank %0d eta bound %0d", b, r), $sformatf(
               "%0d", m_table[b][first+1+r][ETA_BOUND_W-1:0]), $sformatf("%0d", seen.eta_bound[r]));
        end
      end
      for (int r = 0; r < int'(ETA_REGIONS); r++) begin
        if (m_table[b].exists(
            first + 4 + r
          ) && seen.assoc_window[r] !== m_table[b][first+4+r][ASSOC_WIN_W-1:0]) begin
          fail($sformatf("bank %0d association window %0d", b, r), $sformatf(
               "%0d", m_table[b][first+4+r][ASSOC_WIN_W-1:0]), $sformatf("%0d", seen.assoc_window[r]
               ));
        end
      end
    end
  endfunction

  function automatic void edge_update();
    bit            mopen;
    bit            bank;
    bit            commit;
    bit            complete;
    bit            ok;
    bit     [31:0] data;
    bit            stop;
    bit            run_en_next;
    bit            arm_ok;
    bit            cancel_ok;
    bit     [ 2:0] code;
    bit     [15:0] ahead;
    bit            run_const_ok;
    int            word;
    event_t        evt;

    check_state();
    bus_quiet = bus.psel ? 0 : bus_quiet + 1;
    bus.sample(cycle, rst_n);

    if (!rst_n) begin
      model_reset();
      model_valid = 1'b1;
      bank_due_valid = 1'b0;
      cycle++;
      return;
    end
    if (!model_valid) begin
      cycle++;
      return;
    end

    if (bank_due_valid) begin
      if (evt_bank !== bank_due) begin
        fail("bank of the marker at the edge before", $sformatf("%b", bank_due), $sformatf(
             "%b", evt_bank));
      end
      dut_bank[bank_due_cycle] = evt_bank;
    end

    // Marker rules
    mopen = evt_marker && m_run_en && m_spaced;

    // Commit with the second of two in-sequence events at or after the armed tag
    commit = m_armed && m_pend && m_pend_prev_valid && (m_pend_tag == m_pend_prev_tag + 16'd1) &&
        at_or_after(m_pend_prev_tag, m_tag) && at_or_after(m_pend_tag, m_tag);

    // Transfer completing at this edge
    complete = bus.completing;
    ok = 1'b1;
    data = '0;
    stop = 1'b0;
    run_en_next = m_run_en;
    arm_ok = 1'b0;
    cancel_ok = 1'b0;
    code = C_NONE;
    run_const_ok = !m_run_en && (m_flight.size() == 0) && !model_drain();
    if (complete) begin
      if (bus.addr >= 20'h10000) begin
        ok   = !req_lock;
        word = int'(bus.addr >> 2);
        if (ok && !bus.write && m_table[req_window_bank].exists(word)) begin
          data = m_table[req_window_bank][word];
        end else if (ok && !bus.write) begin
          data = bus.prdata;
        end
        if (ok && bus.write) m_table[req_window_bank][word] = bus.wdata & table_bits(word);
        if (!ok) n_table_refused++;
        if (is_track_word(bus.addr) && ok) n_track_served++;
        if (is_track_word(bus.addr) && !ok) n_track_refused++;
      end else if (bus.write) begin
        case (bus.addr)
          A_CTRL: begin
            run_en_next = bus.wdata[0];
            stop = m_run_en && !bus.wdata[0];
          end
          A_LATENCY: begin
            ok = run_const_ok && bus.wdata >= 58 && bus.wdata <= 255;
            if (ok) m_latency = bus.wdata[7:0];
          end
          A_BANK_SEL: begin
            ok = run_const_ok;
          end
          A_SWAP_CTRL: begin
            // Registered state only: markers up to the wait-state edge are in
            // m_seen and m_newest, a marker at this edge is not
            ahead = bus.wdata[15:0] - m_newest;
            if (bus.wdata[16] && bus.wdata[17]) begin
              code = C_BAD_CMD;
            end else if (bus.wdata[16]) begin
              if (!m_run_en || !m_seen) code = C_NO_MARKER;
              else if (m_armed || model_drain()) code = C_BUSY;
              else if (!(ahead >= 16'd1 && ahead <= 16'h7FFF)) code = C_NOT_AHEAD;
              arm_ok = (code == C_NONE);
            end else if (bus.wdata[17]) begin
              if (!m_armed || commit) code = C_NOT_ARMED;
              cancel_ok = (code == C_NONE);
            end
            ok = (code == C_NONE);
          end
          default: fail("testbench address", "", $sformatf("0x%05h", bus.addr));
        endcase
      end else begin
        case (bus.addr)
          A_STATUS: data = model_status();
          A_BANK_SEL: data = 32'(m_bank_sel);
          A_SWAP_CTRL: data = 32'(m_tag);
          A_SWAP_STATUS: data = model_swap_status();
          A_CTRL: data = 32'(m_run_en);
          default: fail("testbench address", "", $sformatf("0x%05h", bus.addr));
        endcase
      end
      if (bus.pslverr !== !ok || bus.prdata !== (bus.write ? 32'h0 : (ok ? data : 32'h0))) begin
        fail($sformatf("%s 0x%05h data 0x%08h", bus.write ? "write" : "read", bus.addr, bus.wdata),
             $sformatf("PSLVERR %b PRDATA 0x%08h", !ok, ok && !bus.write ? data : 32'h0), $sformatf(
             "PSLVERR %b PRDATA 0x%08h", bus.pslverr, bus.prdata));
      end
      if (ok && bus.write && bus.addr == A_BANK_SEL) m_bank_sel = bus.wdata[0];
    end else if (bus.psel && !bus.penable) begin
      // Setup phase: the window is judged against the state at this edge
      req_lock = m_armed || model_drain();
      req_window_bank = !m_bank_sel;
    end

    // Bank at the marker, armed also by an arm accepted at this edge
    bank = m_bank_sel ^
      (m_armed ? at_or_after(evt_tag, m_tag) : (arm_ok && at_or_after(evt_tag, bus.wdata[15:0])));
    bank_due_valid = mopen;
    bank_due = bank;
    bank_due_cycle = cycle;

    // Swap state
    if (commit) begin
      m_bank_sel = !m_bank_sel;
      m_armed = 1'b0;
      m_done = 1'b1;
      n_commits++;
    end
    if (complete && bus.addr == A_SWAP_CTRL && bus.write && (bus.wdata[16] || bus.wdata[17])) begin
      m_code = code;
      n_codes[code]++;
    end
    if (arm_ok) begin
      m_armed = 1'b1;
      m_tag = bus.wdata[15:0];
      m_done = 1'b0;
      m_cancelled = 1'b0;
      n_arms++;
    end
    if (cancel_ok || (stop && m_armed && !commit)) begin
      m_armed = 1'b0;
      m_cancelled = 1'b1;
      n_cancels++;
    end

    // Events
    m_run_event = run_en_next && (m_run_event || (m_pend && m_run_en));
    m_pend = mopen;
    if (mopen) begin
      m_pend_prev_valid = m_prev_valid;
      m_pend_prev_tag = m_prev_tag;
      m_pend_tag = evt_tag;
      m_prev_valid = 1'b1;
      m_prev_tag = evt_tag;
      m_newest = evt_tag;
      m_last_open = cycle;
      evt.marker = cycle;
      evt.decision = cycle + longint'(m_latency);
      evt.bank = bank;
      evt.tag = evt_tag;
      m_flight.push_back(evt);
      m_reads.push_back(evt);
      m_starts.push_back(evt);
      if (bank != m_bank_sel) n_new_before_commit++;
    end
    if (!m_run_en) m_prev_valid = mopen;
    m_seen   = !stop && (m_seen || mopen);
    m_spaced = (cycle + 1 - m_last_open) >= MARKER_SPACING;
    m_run_en = run_en_next;
    while (m_flight.size() != 0 && m_flight[0].decision <= cycle) void'(m_flight.pop_front());
    while (m_starts.size() != 0 && m_starts[0].marker + START_AT + TREES_PER_LANE <= cycle + 1) begin
      void'(m_starts.pop_front());
    end
    cycle++;
  endfunction

  always @(bus.drive_point) drive();
  always @(bus.check_point) edge_update();

  // ===========================================================================
  // Sequence helpers
  // ===========================================================================

  // Wait states: one for a SWAP_CTRL write, none for another register access
  function automatic int unsigned reg_waits(input bit write, input bit [19:0] addr);
    return (write && addr == A_SWAP_CTRL) ? 1 : 0;
  endfunction

  // One transfer with its setup phase at edge setup_at, or at once when negative
  task automatic apb(input bit write, input bit [19:0] addr, input bit [31:0] data,
                     input longint setup_at, output bit err, output bit [31:0] rdata);
    bus.transfer(write, addr, data, 4'hF, setup_at, rnd());
    if (addr < 20'h10000 && bus.waits != reg_waits(write, addr)) begin
      fail($sformatf("%s 0x%05h wait states", write ? "write" : "read", addr), $sformatf(
           "%0d", reg_waits(write, addr)), $sformatf("%0d", bus.waits));
    end
    err   = bus.err;
    rdata = bus.rdata;
  endtask

  task automatic wr(input bit [19:0] addr, input bit [31:0] data, input bit refused = 1'b0);
    bit        err;
    bit [31:0] rdata;
    apb(1'b1, addr, data, -1, err, rdata);
    if (err !== refused)
      fail($sformatf("write 0x%05h 0x%08h", addr, data), $sformatf("PSLVERR %b", refused),
           $sformatf("PSLVERR %b", err));
  endtask

  // Register write whose access phase completes at the given edge
  task automatic wr_at(input longint complete_at, input bit [19:0] addr, input bit [31:0] data,
                       input bit refused);
    longint setup_at;
    setup_at = complete_at - 1 - longint'(reg_waits(1'b1, addr));
    if (cycle > setup_at) fail("testbench: edge already passed", "", "");
    wr_setup(setup_at, addr, data, refused);
    if (bus.done_edge != complete_at) begin
      fail("completing edge", $sformatf("%0d", complete_at), $sformatf("%0d", bus.done_edge));
    end
  endtask

  // Write with its setup phase at the given edge
  task automatic wr_setup(input longint setup_at, input bit [19:0] addr, input bit [31:0] data,
                          input bit refused);
    bit        err;
    bit [31:0] rdata;
    apb(1'b1, addr, data, setup_at, err, rdata);
    if (err !== refused)
      fail($sformatf("write 0x%05h 0x%08h", addr, data), $sformatf("PSLVERR %b", refused),
           $sformatf("PSLVERR %b", err));
  endtask

  task automatic rd_expect(input bit [19:0] addr, input bit [31:0] expected,
                           input bit refused = 1'b0);
    bit        err;
    bit [31:0] rdata;
    apb(1'b0, addr, 32'h0, -1, err, rdata);
    if (err !== refused || (!refused && rdata !== expected)) begin
      fail($sformatf("read 0x%05h", addr), $sformatf("PSLVERR %b data 0x%08h", refused, expected),
           $sformatf("PSLVERR %b data 0x%08h", err, rdata));
    end
  endtask

  task automatic rd(input bit [19:0] addr);
    bit        err;
    bit [31:0] rdata;
    apb(1'b0, addr, 32'h0, -1, err, rdata);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_for(input int unsigned cycles);
    rst_plan = 1'b1;
    idle(cycles);
    rst_plan = 1'b0;
    mk_on = 1'b0;
  endtask

  // Markers from the next edge on
  task automatic markers(input bit [15:0] first_tag, input int unsigned period,
                         input int unsigned offset = 1);
    mk_on = 1'b1;
    mk_tag = first_tag;
    mk_period = period;
    mk_next = cycle + longint'(offset);
    mk_random_gap = 1'b0;
  endtask

  // Edge of the marker that will carry the tag, counted from the schedule
  function automatic longint marker_edge(input bit [15:0] tag);
    return mk_next + longint'($signed(16'(tag - mk_tag))) * longint'(mk_period);
  endfunction

  task automatic wait_edge(input longint edge_at);
    while (cycle <= edge_at) @(negedge clk);
  endtask

  task automatic wait_idle();
    while (m_flight.size() != 0) @(negedge clk);
    idle(2);
  endtask

  task automatic expect_swap(input bit [31:0] value, input string label);
    step_name = label;
    rd_expect(A_SWAP_STATUS, value);
  endtask

  // Disable the run, drain, select a bank and start a new run with markers
  task automatic new_run(input bit bank, input bit [15:0] first_tag, input int unsigned period,
                         input int unsigned latency_value = 58);
    mk_on = 1'b0;
    mk_random_gap = 1'b0;
    wr(A_CTRL, 32'h0);
    wait_idle();
    wr(A_LATENCY, 32'(latency_value));
    wr(A_BANK_SEL, 32'(bank));
    wr(A_CTRL, 32'h1);
    markers(first_tag, period);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic test_refusals();
    step_name = "refusals";
    reset_for(3);
    wr(A_LATENCY, 32'd255);

    // Run disabled, then enabled with no marker yet
    wr(A_SWAP_CTRL, ARM | 32'h0010, 1'b1);
    expect_swap({16'h0, 9'd0, C_NO_MARKER, 4'b0000}, "arm with the run disabled");
    wr(A_CTRL, 32'h1);
    wr(A_SWAP_CTRL, ARM | 32'h0010, 1'b1);
    expect_swap({16'h0, 9'd0, C_NO_MARKER, 4'b0000}, "arm before the first marker");

    // Cancel with nothing armed, and both commands
    wr(A_SWAP_CTRL, CANCEL, 1'b1);
    expect_swap({16'h0, 9'd0, C_NOT_ARMED, 4'b0000}, "cancel with nothing armed");
    wr(A_SWAP_CTRL, ARM | CANCEL | 32'h0010, 1'b1);
    expect_swap({16'h0, 9'd0, C_BAD_CMD, 4'b0000}, "arm and cancel together");

    // A write with neither bit changes nothing
    wr(A_SWAP_CTRL, 32'h0000_1234);
    expect_swap({16'h0, 9'd0, C_BAD_CMD, 4'b0000}, "no command");
    rd_expect(A_SWAP_CTRL, 32'h0);

    // Newest tag 0x0100 after one event
    markers(16'h0100, 400);
    idle(3);
    mk_on = 1'b0;
    wr(A_SWAP_CTRL, ARM | 32'h0100, 1'b1);
    expect_swap({16'h0, 9'd0, C_NOT_AHEAD, 4'b0000}, "arm for the newest tag");
    wr(A_SWAP_CTRL, ARM | 32'h00FF, 1'b1);
    expect_swap({16'h0, 9'd0, C_NOT_AHEAD, 4'b0000}, "arm behind the newest tag");
    wr(A_SWAP_CTRL, ARM | 32'h8100, 1'b1);
    expect_swap({16'h0, 9'd0, C_NOT_AHEAD, 4'b0000}, "arm half the tag space ahead");

    // Accepted arm at the farthest tag ahead, then BUSY for another arm
    wr(A_SWAP_CTRL, ARM | 32'h80FF);
    expect_swap({16'h80FF, 9'd0, C_NONE, 4'b0001}, "arm 0x7FFF ahead");
    rd_expect(A_SWAP_CTRL, 32'h80FF);
    rd_expect(A_STATUS, 32'h0000_002B);
    wr(A_SWAP_CTRL, ARM | 32'h0101, 1'b1);
    expect_swap({16'h80FF, 9'd0, C_BUSY, 4'b0001}, "arm while armed");

    // Cancel clears ARMED and CODE, sets CANCELLED
    wr(A_SWAP_CTRL, CANCEL);
    expect_swap({16'h80FF, 9'd0, C_NONE, 4'b1000}, "cancel");
    rd_expect(A_STATUS, 32'h0000_0023);
    wr(A_SWAP_CTRL, CANCEL, 1'b1);
    expect_swap({16'h80FF, 9'd0, C_NOT_ARMED, 4'b1000}, "second cancel");

    // Arm for newest + 1 is accepted and clears CANCELLED
    wr(A_SWAP_CTRL, ARM | 32'h0101);
    expect_swap({16'h0101, 9'd0, C_NONE, 4'b0001}, "arm for newest + 1");

    // Disabling the run cancels, then an arm is refused for NO_MARKER
    wr(A_CTRL, 32'h0);
    expect_swap({16'h0101, 9'd0, C_NONE, 4'b1000}, "run disabled while armed");
    wr(A_SWAP_CTRL, ARM | 32'h0102, 1'b1);
    expect_swap({16'h0101, 9'd0, C_NO_MARKER, 4'b1000}, "arm after the run is disabled");
    wait_idle();
  endtask

  task automatic test_wrap();
    step_name = "wrap";
    new_run(1'b0, 16'hFFEE, 8);
    wait_edge(marker_edge(16'hFFF0));
    mk_on = 1'b0;
    wr(A_SWAP_CTRL, ARM | 32'h0005);
    expect_swap({16'h0005, 9'd0, C_NONE, 4'b0001}, "arm across the wrap");

    // Events up to 0x0004 keep bank 0, from 0x0005 on bank 1
    mk_on   = 1'b1;
    mk_next = cycle + 2;
    mk_tag  = 16'hFFF1;
    wait_edge(marker_edge(16'h0006) + 1);
    rd_expect(A_BANK_SEL, 32'h1);
    rd_expect(A_SWAP_STATUS, {16'h0005, 9'd0, C_NONE, 4'b0110});
    wait_edge(marker_edge(16'h0004) + 60);
    rd_expect(A_SWAP_STATUS, {16'h0005, 9'd0, C_NONE, 4'b0100});
  endtask

  // Edges of a SWAP_CTRL write, counted from its setup edge
  localparam int unsigned AT_SETUP = 0;
  localparam int unsigned AT_WAIT = 1;
  localparam int unsigned AT_COMPLETE = 2;

  function automatic string edge_name(input int unsigned at);
    return (at == AT_SETUP) ? "setup" : (at == AT_WAIT) ? "wait-state" : "completing";
  endfunction

  // Bank the design gave the event whose marker is at the edge
  task automatic expect_bank(input longint edge_at, input bit bank, input string label);
    wait_edge(edge_at + 1);
    if (!dut_bank.exists(edge_at))
      fail({label, ": no event opened"}, $sformatf("edge %0d", edge_at), "none");
    if (dut_bank[edge_at] !== bank) begin
      fail({label, ": bank"}, $sformatf("%b", bank), $sformatf("%b", dut_bank[edge_at]));
    end
  endtask

  // SWAP_STATUS CODE and ARMED, the rest of the word is checked against the model
  task automatic expect_code(input bit [2:0] code, input bit armed, input string label);
    bit        err;
    bit [31:0] rdata;
    step_name = label;
    apb(1'b0, A_SWAP_STATUS, 32'h0, -1, err, rdata);
    if (rdata[6:4] !== code || rdata[0] !== armed) begin
      fail("SWAP_STATUS CODE and ARMED", $sformatf("%0d %b", code, armed), $sformatf(
           "%0d %b", rdata[6:4], rdata[0]));
    end
  endtask

  // Arm for tag X with a marker of tag X + delta at one edge of the write. The
  // newest tag before it is X - 2, and the markers after it carry X and X + 1.
  // From the specification (section 13.2): a marker at the setup or wait-state
  // edge counts as seen and takes the unarmed bank, so only X - 1 leaves X
  // ahead. A marker at the completing edge is not checked: the arm is accepted
  // against X - 2, and the marker takes the new bank when its tag is at or
  // after X. An accepted arm commits with the in-sequence pair X, X + 1.
  task automatic test_arm_marker_edge(input int unsigned at, input int delta);
    bit     [15:0] x;
    longint        m;
    bit            accepted;
    bit            marker_new;
    x = 16'h2000 + 16'(16'h100 * (3 * at + 1 + delta));
    step_name = $sformatf(
      "arm X, marker X %s %0d at the %s edge",
      (delta < 0) ? "-" : "+",
      (delta < 0) ? -delta : delta,
      edge_name(
        at
      )
    );
    new_run(1'b0, x - 16'd6, 9);
    m = marker_edge(x - 16'd1);
    wait_edge(marker_edge(x - 16'd2));
    mk_override = 1'b1;
    mk_override_tag = x + 16'(delta);
    accepted = (at == AT_COMPLETE) || (delta < 0);
    marker_new = (at == AT_COMPLETE) && (delta >= 0);
    wr_setup(m - longint'(at), A_SWAP_CTRL, ARM | 32'(x), !accepted);
    expect_bank(m, marker_new, step_name);
    expect_code(accepted ? C_NONE : C_NOT_AHEAD, accepted, step_name);

    // The next two events carry X and X + 1
    wait_edge(m + 19);
    expect_bank(m + 9, accepted, {step_name, ", event X"});
    expect_bank(m + 18, accepted, {step_name, ", event X + 1"});
    rd_expect(A_BANK_SEL, 32'(accepted));
  endtask

  // Arm with the first marker of the run at one edge of the write: at the setup
  // or wait-state edge it is the marker NO_MARKER asks for, at the completing
  // edge it is not, and it keeps the old bank either way.
  task automatic test_arm_first_marker(input int unsigned at);
    bit     [15:0] x;
    longint        m;
    bit            accepted;
    x = 16'h4000 + 16'(16'h100 * at);
    step_name = $sformatf("arm with the first marker of the run at the %s edge", edge_name(at));
    new_run(1'b0, x - 16'd1, 9);
    mk_next = cycle + 6;
    m = mk_next;
    accepted = (at != AT_COMPLETE);
    wr_setup(m - longint'(at), A_SWAP_CTRL, ARM | 32'(x), !accepted);
    expect_bank(m, 1'b0, step_name);
    expect_code(accepted ? C_NONE : C_NO_MARKER, accepted, step_name);
    wait_edge(m + 10);
    expect_bank(m + 9, accepted, {step_name, ", event X"});
  endtask

  task automatic test_corrupt_tag();
    step_name = "corrupt tag";
    new_run(1'b1, 16'h0100, 8, 150);
    idle(20);
    wr(A_SWAP_CTRL, ARM | 32'h1000);

    // One corrupt tag at or after the armed tag moves only its own event
    mk_override = 1'b1;
    mk_override_tag = 16'h4101;
    idle(12);
    rd_expect(A_SWAP_STATUS, {16'h1000, 9'd0, C_NONE, 4'b0011});
    rd_expect(A_STATUS, 32'h0000_003F);

    // Two single corrupt tags in sequence with each other but not consecutive
    idle(30);
    mk_override = 1'b1;
    mk_override_tag = 16'h1001;
    idle(30);
    rd_expect(A_BANK_SEL, 32'h1);
    rd_expect(A_SWAP_STATUS, {16'h1000, 9'd0, C_NONE, 4'b0011});

    // Table access refused while armed, track parameters included
    wr(A_PRESCALE0, 32'h1, 1'b1);
    rd_expect(A_PRESCALE0, 32'h0, 1'b1);
    wr(A_TRACK0, 32'h0064_0025, 1'b1);
    rd_expect(A_TRACK0 + 4, 32'h0, 1'b1);

    // Cancel during traffic, the new-bank events hold DRAIN to their decisions
    wr(A_SWAP_CTRL, CANCEL);
    rd_expect(A_SWAP_STATUS, {16'h1000, 9'd0, C_NONE, 4'b1010});
    wr(A_PRESCALE0, 32'h2, 1'b1);
    wr(A_TRACK0 + 20, 32'h0000_0030, 1'b1);
    idle(120);
    rd_expect(A_SWAP_STATUS, {16'h1000, 9'd0, C_NONE, 4'b1000});
    wr(A_PRESCALE0 + 4, 32'h0000_0033);
    rd_expect(A_PRESCALE0 + 4, 32'h0000_0033);
  endtask

  // Commit, DONE, and DRAIN to the decision edge of the last old-bank event
  task automatic test_commit_drain(input int unsigned latency_value);
    longint last_old;
    longint clear_at;
    step_name = $sformatf("commit and drain, LATENCY %0d", latency_value);
    new_run(1'b0, 16'h3000, 8, latency_value);
    wr(A_PRESCALE0 + 8, 32'h0000_0011);

    // Track parameters of the shadow bank, which the commit makes active
    wr(A_TRACK0, 32'hFFFF_FFFF);
    wr(A_TRACK0 + 16, 32'h0000_0123);
    rd_expect(A_TRACK0, 32'h03FF_0077);
    idle(4);
    wr(A_SWAP_CTRL, ARM | 32'h3008);
    wait_edge(marker_edge(16'h3009));
    rd_expect(A_SWAP_STATUS, {16'h3008, 9'd0, C_NONE, 4'b0110});
    rd_expect(A_STATUS, 32'h0000_0037);

    // Nothing armed, but draining
    wr(A_SWAP_CTRL, ARM | 32'h3100, 1'b1);
    rd_expect(A_SWAP_STATUS, {16'h3008, 9'd0, C_BUSY, 4'b0110});
    wr(A_TRACK0 + 16, 32'h0000_0456, 1'b1);
    rd_expect(A_TRACK0 + 16, 32'h0, 1'b1);

    // Last old-bank event is 0x3007, decided at its marker + LATENCY
    last_old = marker_edge(16'h3009) - 16;
    clear_at = last_old + longint'(latency_value);

    // A window access set up at the clearing edge is refused, one edge later it is served
    wr_setup(clear_at, A_PRESCALE0 + 8, 32'h0000_0022, 1'b1);
    wait_edge(clear_at);
    wr(A_PRESCALE0 + 12, 32'h0000_0044);
    rd_expect(A_SWAP_STATUS, {16'h3008, 9'd0, C_BUSY, 4'b0100});

    // The window now addresses bank 0, so bank 1's word is out of view
    rd(A_PRESCALE0 + 8);

    // A track word written now goes to bank 0 and leaves the active bank's
    wr(A_TRACK0 + 16, 32'h0000_0456);
    rd_expect(A_TRACK0 + 16, 32'h0000_0456);
    idle(2);
    if (track_out[1].assoc_window[0] !== 12'h123 || track_out[0].assoc_window[0] !== 12'h456) begin
      fail("association window 0 of banks 1 and 0", "0x123 0x456", $sformatf(
           "0x%03h 0x%03h", track_out[1].assoc_window[0], track_out[0].assoc_window[0]));
    end
  endtask

  // Table access set up exactly at the edge after DRAIN clears
  task automatic test_drain_edge();
    longint        clear_at;
    bit            err;
    bit     [31:0] rdata;
    step_name = "drain edge";
    new_run(1'b0, 16'h5000, 8);
    idle(4);
    wr(A_SWAP_CTRL, ARM | 32'h5004);
    wait_edge(marker_edge(16'h5005));
    clear_at = marker_edge(16'h5005) - 16 + longint'(m_latency);
    wait_edge(clear_at - 10);
    rd_expect(A_STATUS, 32'h0000_0037);
    apb(1'b0, A_SWAP_STATUS, 32'h0, clear_at - 1, err, rdata);
    if (rdata[1] !== 1'b1) fail("DRAIN read at the decision edge", "1", "0");
    apb(1'b1, A_PRESCALE0 + 16, 32'h0000_0055, clear_at + 1, err, rdata);
    if (err !== 1'b0) fail("window access after DRAIN", "served", "refused");
  endtask

  task automatic test_reset_cases();
    // Reset while armed
    step_name = "reset while armed";
    new_run(1'b0, 16'h6000, 8);
    idle(4);
    wr(A_SWAP_CTRL, ARM | 32'h6010);
    idle(7);
    reset_for(2);
    rd_expect(A_SWAP_STATUS, 32'h0);
    wr(A_PRESCALE0, 32'h0000_0066);

    // Reset while draining, window served at the first edge after reset
    step_name = "reset while draining";
    new_run(1'b0, 16'h7000, 8, 200);
    idle(4);
    wr(A_SWAP_CTRL, ARM | 32'h7002);
    wait_edge(marker_edge(16'h7004));
    rd_expect(A_SWAP_STATUS, {16'h7002, 9'd0, C_NONE, 4'b0110});
    mk_on = 1'b0;
    rst_plan = 1'b1;
    idle(1);
    rst_plan = 1'b0;
    wr(A_PRESCALE0, 32'h0000_0077);
    rd_expect(A_SWAP_STATUS, 32'h0);
    rd_expect(A_BANK_SEL, 32'h0);
    rd_expect(A_PRESCALE0, 32'h0000_0077);
  endtask

  // A commit meeting a cancel or a run disable at its edge
  task automatic test_commit_meets(input bit use_cancel);
    longint at;
    step_name = use_cancel ? "cancel at the commit edge" : "disable at the commit edge";
    new_run(1'b0, 16'h8000, 8);
    idle(4);
    wr(A_SWAP_CTRL, ARM | 32'h8002);
    at = marker_edge(16'h8003) + 1;
    if (use_cancel) begin
      wr_at(at, A_SWAP_CTRL, CANCEL, 1'b1);
      rd_expect(A_SWAP_STATUS, {16'h8002, 9'd0, C_NOT_ARMED, 4'b0110});
    end else begin
      wr_at(at, A_CTRL, 32'h0, 1'b0);
      rd_expect(A_SWAP_STATUS, {16'h8002, 9'd0, C_NONE, 4'b0110});

      // Run constants stay refused through the drain with the run disabled
      wr(A_BANK_SEL, 32'h0, 1'b1);
      wr(A_LATENCY, 32'd99, 1'b1);
      rd_expect(A_STATUS, 32'h0000_0016);
      wait_idle();
      rd_expect(A_STATUS, 32'h0000_0004);
      wr(A_LATENCY, 32'd99);
    end
    rd_expect(A_BANK_SEL, 32'h1);
  endtask

  // A cancel with a marker at any of its edges leaves that marker on the armed rule
  task automatic test_cancel_at_marker(input int unsigned at);
    longint m;
    step_name = $sformatf("cancel with a marker at its %s edge", edge_name(at));
    new_run(1'b0, 16'h9000, 8);
    idle(4);
    wr(A_SWAP_CTRL, ARM | 32'h9002);
    m = marker_edge(16'h9002);
    wr_setup(m - longint'(at), A_SWAP_CTRL, CANCEL, 1'b0);
    expect_bank(m, 1'b1, step_name);
    rd_expect(A_SWAP_STATUS, {16'h9002, 9'd0, C_NONE, 4'b1010});
    rd_expect(A_BANK_SEL, 32'h0);
  endtask

  task automatic test_random();
    bit [15:0] tag;
    int unsigned kind;
    step_name = "random";
    $display("edge %0d: random traffic", cycle);
    new_run(1'b0, 16'(rnd()), 8);
    mk_random_gap = 1'b1;
    mk_corrupt_percent = 4;
    for (int n = 0; n < RANDOM_STEPS; n++) begin
      kind = rnd() % 100;
      if (kind < 30) begin
        tag = m_newest + 16'(rnd() % 6) - 16'd1;
        if (chance(5)) tag = 16'(rnd());
        bus_any(1'b1, A_SWAP_CTRL, ARM | 32'(tag));
      end else if (kind < 38) begin
        rd(A_SWAP_STATUS);
      end else if (kind < 44) begin
        bus_any(1'b1, A_SWAP_CTRL, (chance(20) ? ARM : 32'h0) | CANCEL | 32'(rnd() % 16));
      end else if (kind < 52) begin
        bus_any(chance(50), A_PRESCALE0 + 20'(4 * (rnd() % 8)), 32'(rnd()));
      end else if (kind < 60) begin
        bus_any(chance(50), A_TRACK0 + 20'(4 * (rnd() % TRACK_WORDS)), 32'(rnd()));
      end else if (kind < 68) begin
        rd(A_STATUS);
      end else if (kind < 71) begin
        bus_any(1'b1, A_CTRL, 32'(!m_run_en || chance(70)));
        if (!mk_on || chance(50)) begin
          mk_on   = 1'b1;
          mk_next = cycle + 1 + longint'(rnd() % 8);
        end
      end else if (kind < 73) begin
        bus_any(1'b1, A_BANK_SEL, 32'(rnd() % 2));
      end else if (kind < 75) begin
        bus_any(1'b1, A_LATENCY, 32'(57 + rnd() % 150));
      end else if (kind < 76) begin
        reset_for(1 + rnd() % 2);
        wr(A_CTRL, 32'h1);
        mk_on   = 1'b1;
        mk_next = cycle + 1 + longint'(rnd() % 8);
      end else begin
        idle(1 + rnd() % 12);
      end
    end
    mk_on = 1'b0;
    mk_corrupt_percent = 0;
    wait_idle();
  endtask

  task automatic bus_any(input bit write, input bit [19:0] addr, input bit [31:0] data);
    bit        err;
    bit [31:0] rdata;
    apb(write, addr, data, -1, err, rdata);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rng_seed(32'h2545_F491);
    cycle = 0;
    model_valid = 1'b0;
    rst_n = 1'b0;
    bus.init();
    evt_marker = 1'b0;
    evt_tag = '0;
    dec_valid = 1'b0;
    busy = 1'b0;
    rd_en = '0;
    rd_bank = '0;
    rd_addr = '0;
    rst_plan = 1'b1;
    mk_on = 1'b0;
    mk_override = 1'b0;
    mk_random_gap = 1'b0;
    mk_corrupt_percent = 0;
    m_last_open = -100;
    bus_quiet = 0;
    model_reset();

    test_refusals();
    test_wrap();
    for (int unsigned at = AT_SETUP; at <= AT_COMPLETE; at++) begin
      for (int delta = -1; delta <= 1; delta++) test_arm_marker_edge(at, delta);
      test_arm_first_marker(at);
    end
    test_corrupt_tag();
    test_commit_drain(58);
    test_commit_drain(255);
    test_drain_edge();
    test_commit_meets(1'b1);
    test_commit_meets(1'b0);
    for (int unsigned at = AT_SETUP; at <= AT_COMPLETE; at++) test_cancel_at_marker(at);
    test_reset_cases();
    test_random();

    $display("%0d arms, %0d commits, %0d cancels, %0d events on the new bank before a commit",
             n_arms, n_commits, n_cancels, n_new_before_commit);
    $display("refusal codes: NOT_AHEAD %0d NO_MARKER %0d BUSY %0d NOT_ARMED %0d BAD_CMD %0d",
             n_codes[1], n_codes[2], n_codes[3], n_codes[4], n_codes[5]);
    $display("%0d window accesses refused", n_table_refused);
    $display("track parameter words: %0d accesses served, %0d refused, %0d bank checks",
             n_track_served, n_track_refused, n_track_checks);
    if (n_track_served == 0 || n_track_refused == 0 || n_track_checks == 0) begin
      fail("track parameter coverage", "served, refused and checked", "one of them never");
    end
    bus.pass(cycle);
  end

  initial bus.watchdog(WATCHDOG_CYCLES);

endmodule
